  // opportunistic refresh held back by a queued bank whose ACT waits

  localparam int WITHHELD_HOLD_RC = 0;
  localparam int WITHHELD_HOLD_FAW = 1;
  localparam int WITHHELD_HOLD_RRD = 2;
  localparam int WITHHELD_HOLD_BATCH = 3;
  localparam int WITHHELD_HOLD_FAW_READS = 4;
  localparam longint WITHHELD_WINDOW = 16;
  localparam longint WITHHELD_QUIET = 64;
  localparam int WITHHELD_POLL_GAP = 4;

  typedef struct {
    int pc;
    int bank;
    bit write;
    int depth;
    int gap;
  } withheld_stream_t;

  bit withheld_stop;
  int withheld_streams;
  int withheld_row_base;

  // column commands per bank of PC0, seen on the bus, and write units sent to each bank
  int withheld_columns[16];
  int withheld_outstanding[16];
  int withheld_writes[16];

  // Row misses to one bank, each unit on another row so that every one needs its own ACT. A write
  // is surely in its queue from its B handshake, so the busy bank takes writes, and its stream
  // keeps depth units between the handshake and their column command. With a gap the bank also
  // rests between units.
  task automatic withheld_stream(withheld_stream_t s);
    phc_axi_burst live[$];
    int row = withheld_row_base + 64 * s.bank;
    int sent = 0;
    int columns = withheld_columns[s.bank];
    withheld_streams++;
    while (!withheld_stop) begin
      int outstanding;
      while (live.size() != 0 && live[0].done) void'(live.pop_front());
      outstanding = s.write ? sent - (withheld_columns[s.bank] - columns) : live.size();
      withheld_outstanding[s.bank] = outstanding;
      if (outstanding < s.depth) begin
        phc_axi_burst burst = unit_burst(s.write, 8'(32 + s.bank + (s.write ? 16 : 0)),
                                         bank_addr(1'b0, s.pc, s.bank, row, $urandom_range(15)));
        row = (row + 1) % 32768;
        queue_burst(burst);
        live.push_back(burst);
        sent++;
        if (s.write) withheld_writes[s.bank]++;
        if (s.gap != 0) repeat ($urandom_range(s.gap)) @(posedge clk);
      end
      @(posedge clk);
    end
    withheld_streams--;
  endtask

  task automatic withheld_start(withheld_stream_t list[$]);
    withheld_stop = 1'b0;
    foreach (list[i]) begin
      automatic withheld_stream_t s = list[i];
      fork
        withheld_stream(s);
      join_none
    end
    @(posedge clk);
  endtask

  task automatic withheld_end();
    withheld_stop = 1'b1;
    while (withheld_streams != 0) @(posedge clk);
    wait_idle();
  endtask

  function automatic withheld_stream_t withheld_make(int pc, int bank, bit write, int depth,
                                                 int gap = 0);
    withheld_stream_t s;
    s.gap = gap;
    s.pc = pc;
    s.bank = bank;
    s.write = write;
    s.depth = depth;
    return s;
  endfunction

  // surely holding a queued unit over the window, and never open in it
  function automatic bit withheld_queued(int pc, int bank, longint from, longint to);
    longint reach = from - 1;
    bit moved = 1'b1;
    foreach (track_span[pc][bank][i])
    if (track_span[pc][bank][i].start <= to && track_span[pc][bank][i].maybe_end >= from) return 1'b0;
    while (moved && reach < to) begin
      moved = 1'b0;
      foreach (track_bank_unit[pc][bank][i]) begin
        track_unit_t u = track_unit[track_bank_unit[pc][bank][i]];
        if (u.insert_by <= reach + 1 && u.issue - 1 > reach) begin
          reach = u.issue - 1;
          moved = 1'b1;
        end
      end
    end
    return reach >= to;
  endfunction

  // surely holding a queued unit over the window, open or not
  function automatic bit withheld_has_unit(int pc, int bank, longint from, longint to);
    foreach (track_bank_unit[pc][bank][i]) begin
      track_unit_t u = track_unit[track_bank_unit[pc][bank][i]];
      if (u.insert_by <= from && u.issue - 1 >= to) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void withheld_dump(string label, int pc, longint from, longint to);
    foreach (sched_log[i])
    if (sched_log[i].pc == pc && sched_log[i].cycle >= from && sched_log[i].cycle <= to)
      $display("%s: [%0d] %s bank %0d", label, sched_log[i].cycle, sched_log[i].kind >= SCHED_COL ?
               $sformatf("column %0d", sched_log[i].kind - SCHED_COL) : $sformatf("row %0d", sched_log[i].kind),
               sched_log[i].bank);
  endfunction

  function automatic bit withheld_is_ref(sched_event_t e, int pc);
    return e.pc == pc && (e.kind == int'(PHC_ROW_REFPB) || e.kind == int'(PHC_ROW_REFAB));
  endfunction

  typedef struct {
    int withheld;
    int claims_queued;
    int refs;
    int longest_claim;
  } withheld_result_t;

  // Every REF is checked against the debt samples: a REF to a bank that is surely queued (any bank
  // for REFab) must be claimed, so the debt must reach max(P - 1, 1) by then or continuous mode
  // may be on. In idle-first order an idle candidate must be refreshed when the row bus is quiet,
  // the REF permitted and the debt below the claim level. The withheld samples are those with a
  // REF permitted, the debt below the claim level and the target surely queued and closed.
  function automatic withheld_result_t withheld_analyse(string label, int pc, int mode, int order,
                                                    int post, int pull, int cont_enable,
                                                    int cont_on, int cont_off);
    phc_dev_pkg::phc_timing_t t = sched_table();
    withheld_result_t r = '{0, 0, 0, 0};
    int claim_level = (post - 1 > 1) ? post - 1 : 1;
    bit all_bank = mode == int'(PHC_REF_ALL_BANK);
    int half = ((all_bank ? t.refi_ab : t.refi_pb) - 1) >> 1;
    bit cont_maybe = 1'b0;
    bit cont_maybe_at[$];
    longint ref_at[$];
    int ref_bank[$];
    int round_after[$];
    longint row_at[$];
    bit synced = 1'b0;
    bit [15:0] done = 16'h0;
    int round;
    int next_ref = 0;
    int next_row = 0;
    int last_sample = -1;
    longint claim_from = SCHED_NONE;
    int claim_refs = 0;
    int skipped = 0;
    int judged = 0;
    int opportunistic_queued = 0;

    // refresh commands, round record after each, row commands
    foreach (sched_log[i]) begin
      sched_event_t e = sched_log[i];
      if (e.pc != pc || e.kind >= SCHED_COL) continue;
      row_at.push_back(e.cycle);
      if (!withheld_is_ref(e, pc)) continue;
      if (e.kind == int'(PHC_ROW_REFPB)) begin
        round = withheld_round_after(e.cycle);
        synced = pc == 0 && round >= 0;
        if (synced) done = 16'(round);
      end
      ref_at.push_back(e.cycle);
      ref_bank.push_back(e.bank);
      round_after.push_back(synced ? int'(done) : -1);
    end
    foreach (sched_debts[i]) begin
      int debt = sched_debt(sched_debts[i], pc);
      if (cont_enable != 0 && debt >= cont_on - 1) cont_maybe = 1'b1;
      if (debt <= cont_off) cont_maybe = 1'b0;
      cont_maybe_at.push_back(cont_maybe);
    end

    // every REF against the last sample before it
    foreach (ref_at[k]) begin
      bit queued = 1'b0;
      r.refs++;
      while (last_sample + 1 < sched_debts.size() && sched_debts[last_sample+1].cycle < ref_at[k] - 2)
        last_sample++;
      if (all_bank) begin
        for (int b = 0; b < 16; b++) if (withheld_has_unit(pc, b, ref_at[k] - 4, ref_at[k])) queued = 1'b1;
      end else queued = withheld_has_unit(pc, ref_bank[k], ref_at[k] - 4, ref_at[k]);
      if (!queued || last_sample < 0 || ref_at[k] - sched_debts[last_sample].cycle > 40) continue;
      begin
        int debt = sched_debt(sched_debts[last_sample], pc);
        int ticks = 1 + int'((ref_at[k] - sched_debts[last_sample].cycle + 4) / longint'(half));
        if (debt + ticks < claim_level && !cont_maybe_at[last_sample]) begin
          opportunistic_queued++;
          if (opportunistic_queued <= 4)
            $display("%s: [%0d] %s of PC%0d bank %0d with a queued request, debt %0d at %0d",
                     label, ref_at[k], all_bank ? "REFab" : "REFpb", pc, ref_bank[k], debt,
                     sched_debts[last_sample].cycle);
        end else r.claims_queued++;
      end
    end
    check(opportunistic_queued == 0, $sformatf(
          "%s: %0d REF of PC%0d to a queued bank below the claim level", label,
          opportunistic_queued, pc));

    // samples, with the REF and row command pointers moving along
    foreach (sched_debts[i]) begin
      longint at = sched_debts[i].cycle;
      int debt = sched_debt(sched_debts[i], pc);
      bit permitted = debt > -pull && i > 0 && sched_debt(sched_debts[i-1], pc) > -pull;
      bit below = debt + 1 < claim_level && !cont_maybe_at[i];
      longint last_ref = SCHED_NONE;
      int counted;
      longint last_row = SCHED_NONE;
      int lowest = -1;
      int lowest_idle = -1;

      while (next_ref < ref_at.size() && ref_at[next_ref] <= at) next_ref++;
      while (next_row < row_at.size() && row_at[next_row] <= at) next_row++;
      round = -1;
      if (next_ref > 0) begin
        last_ref = ref_at[next_ref-1];
        round = round_after[next_ref-1];
      end
      if (next_row > 0) last_row = row_at[next_row-1];

      // DEBT counts a REF from the cycle after it is on the bus
      counted = next_ref;
      if (last_ref == at) counted--;

      // claim wait, from the first sample at the claim level to the next REF
      if (claim_from != SCHED_NONE && counted > claim_refs) begin
        int waited = int'(ref_at[counted-1] - claim_from);
        if (waited > r.longest_claim) r.longest_claim = waited;
        claim_from = SCHED_NONE;
        if (debt >= claim_level) begin
          claim_from = ref_at[counted-1];
          claim_refs = counted;
        end
      end
      if (debt >= claim_level && claim_from == SCHED_NONE) begin
        claim_from = at;
        claim_refs = counted;
      end

      if (last_ref >= at - WITHHELD_WINDOW || !permitted || !below) continue;
      if (all_bank) begin
        for (int b = 0; b < 16; b++)
        if (withheld_has_unit(pc, b, at - WITHHELD_WINDOW, at)) lowest = b;
        if (lowest >= 0) r.withheld++;
        continue;
      end

      if (round < 0) continue;
      for (int b = 15; b >= 0; b--) begin
        if (round[b]) continue;
        lowest = b;
        if (order == 1 && track_idle(pc, b, at - WITHHELD_WINDOW, at)) lowest_idle = b;
      end
      if (lowest_idle < 0 && lowest >= 0 && withheld_queued(pc, lowest, at - WITHHELD_WINDOW, at))
        r.withheld++;

      // idle-first order: an idle candidate waits through a quiet row bus
      if (order == 1 && last_row < at - WITHHELD_QUIET) begin
        bit all_permitted = 1'b1;
        for (int k = i; k >= 0 && sched_debts[k].cycle >= at - WITHHELD_QUIET; k--)
        if (sched_debt(sched_debts[k], pc) <= -pull || sched_debt(sched_debts[k], pc) + 1 >= claim_level ||
            cont_maybe_at[k])
          all_permitted = 1'b0;
        if (all_permitted) judged++;
        if (all_permitted)
          for (int b = 0; b < 16; b++)
          if (!round[b] && track_idle(pc, b, at - WITHHELD_QUIET, at)) begin
            skipped++;
            if (skipped <= 4)
              $display("%s: [%0d] PC%0d bank %0d idle and due in the round %h, no REFpb in %0d quiet cycles, debt %0d",
                       label, at, pc, b, round, WITHHELD_QUIET, debt);
            if (skipped == 1) withheld_dump(label, pc, at - 240, at);
            break;
          end
      end
    end
    if (order == 1 && !all_bank)
      $display("%s: %0d quiet samples judged on the idle-first rule, %0d with an idle candidate left",
               label, judged, skipped);
    check(skipped == 0, $sformatf(
          "%s: %0d samples with an idle candidate of PC%0d left unrefreshed on a quiet row bus",
          label, skipped, pc));
    if (claim_from != SCHED_NONE && sched_debts.size() != 0) begin
      int waited = int'(sched_debts[sched_debts.size()-1].cycle - claim_from);
      if (waited > r.longest_claim) r.longest_claim = waited;
    end
    check(r.longest_claim < half, $sformatf(
          "%s: a claim of PC%0d waited %0d cycles for its REF, half interval %0d", label, pc,
          r.longest_claim, half));
    return r;
  endfunction

  task automatic withheld_table(int hold);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(int'(point));
    case (hold)
      WITHHELD_HOLD_RC: t.rc = 200;
      WITHHELD_HOLD_FAW, WITHHELD_HOLD_FAW_READS: t.faw = 160;
      WITHHELD_HOLD_RRD: t.rrd_l = 120;
      default: ;
    endcase
    program_table(int'(point), t);
  endtask

  // busy banks for one hold: the withheld bank first
  function automatic void withheld_busy(int hold, int bank, ref withheld_stream_t list[$]);
    list.delete();
    if (hold == WITHHELD_HOLD_FAW_READS) begin
      list.push_back(withheld_make(0, bank, 1'b1, 2));
      for (int g = 1; g < 4; g++) list.push_back(withheld_make(0, (bank + 4 * g + 1) % 16, 1'b0, 2));
      return;
    end
    case (hold)
      WITHHELD_HOLD_RC: list.push_back(withheld_make(0, bank, 1'b1, 2, 120));
      WITHHELD_HOLD_FAW: begin
        list.push_back(withheld_make(0, bank, 1'b1, 2));
        for (int g = 1; g < 4; g++) list.push_back(withheld_make(0, (bank + 4 * g + 1) % 16, 1'b1, 2));
      end
      WITHHELD_HOLD_RRD: begin
        list.push_back(withheld_make(0, bank, 1'b1, 2));
        list.push_back(withheld_make(0, (bank / 4) * 4 + (bank + 1) % 4, 1'b1, 2));
      end
      default: begin
        list.push_back(withheld_make(0, bank, 1'b1, 2));
        for (int g = 1; g < 4; g++) list.push_back(withheld_make(0, (bank + 4 * g) % 16, 1'b0, 3));
      end
    endcase
  endfunction

  task automatic withheld_config(int mode, int order, int post, int pull, int cont_enable, int cont_on,
                               int cont_off, bit pd_enable, int pd_idle);
    set_refresh(mode, order, post, pull, cont_enable, cont_on, cont_off);
    apb_write(PHC_R_PD, 32'(pd_enable) | 32'(pd_idle) << 16);
    load_refresh(mode, post);
    check_rules("withheld", mode, post, pull, pd_enable, cont_enable, cont_on, cont_off);
  endtask

  // the traffic runs from an idle port, so the port tracking knows every queued unit
  task automatic withheld_phase(string label, int mode, int order, int post, int pull,
                              int cont_enable, int cont_on, int cont_off, withheld_stream_t list[$],
                              int cycles, int min_withheld);
    withheld_result_t r;
    bit [31:0] start_count[2][5];
    bit [31:0] end_count[2][5];
    wait_idle();
    sched_counters(start_count);
    sched_log.delete();
    sched_log_on = 1'b1;
    track_begin();
    sched_poll_start(WITHHELD_POLL_GAP);
    withheld_start(list);
    repeat (cycles) @(posedge clk);
    withheld_end();
    sched_poll_end();
    track_drain(5000);
    track_finish(sched_table());
    sched_log_on = 1'b0;
    sched_counters(end_count);
    sched_debt_bounds(label, post, pull);
    r = withheld_analyse(label, 0, mode, order, post, pull, cont_enable, cont_on, cont_off);
    $display("%s: %0d REF on PC0, %0d claimed with the bank queued, %0d withheld samples, longest claim wait %0d, FORCE %0d, PULLIN %0d, CONT %0d",
             label, r.refs, r.claims_queued, r.withheld, r.longest_claim,
             end_count[0][2] - start_count[0][2], end_count[0][3] - start_count[0][3], end_count[0][4] - start_count[0][4]);
    check(r.withheld >= min_withheld, $sformatf(
          "%s: %0d withheld samples, the stimulus never held a REF back", label, r.withheld));
    check(r.claims_queued > 0, $sformatf("%s: no claim reached a queued bank", label));
  endtask

  task automatic test_withheld(int hold, int order);
    string names[5] = '{"rc", "faw", "rrd", "batch", "faw_reads"};
    string label = $sformatf("withheld_%s_%s", names[hold], order == 1 ? "idle_first" : "fixed");
    withheld_stream_t list[$];
    int bank = $urandom_range(1, 14);
    withheld_row_base = $urandom_range(1000, 20000);
    backpressure(0, 100);
    withheld_table(hold);
    if (hold == WITHHELD_HOLD_BATCH) begin
      apb_write(PHC_R_SCH_WM, 32'd32 | 32'd30 << 8 | 32'd8 << 16);
      apb_write(PHC_R_SCH_AGE, 32'd4000);
    end
    withheld_config(int'(PHC_REF_PER_BANK), order, 8, 4, 0, 6, 1, 1'b0, 64);
    withheld_busy(hold, bank, list);
    $display("%s: withheld bank %0d, %0d streams", label, bank, list.size());
    withheld_phase(label, int'(PHC_REF_PER_BANK), order, 8, 4, 0, 6, 1, list, 30000, 10);
  endtask

  // all-bank mode, three banks with long tRC row misses keep the queue busy
  task automatic test_withheld_all_bank();
    withheld_stream_t list[$];
    int bank = $urandom_range(0, 12);
    withheld_row_base = $urandom_range(1000, 20000);
    backpressure(0, 100);
    withheld_table(WITHHELD_HOLD_RC);
    withheld_config(int'(PHC_REF_ALL_BANK), 1, 8, 4, 0, 6, 1, 1'b0, 64);
    for (int k = 0; k < 3; k++) list.push_back(withheld_make(0, bank + k, 1'b1, 2));
    withheld_phase("withheld_all_bank", int'(PHC_REF_ALL_BANK), 1, 8, 4, 0, 6, 1, list, 80000, 10);
  endtask

  // continuous mode and pull-in with their thresholds at the register limits
  task automatic test_withheld_limits();
    withheld_stream_t list[$];
    int bank = $urandom_range(1, 14);
    withheld_row_base = $urandom_range(1000, 20000);
    backpressure(0, 100);
    withheld_table(WITHHELD_HOLD_RC);
    list.push_back(withheld_make(0, bank, 1'b1, 2));

    withheld_config(int'(PHC_REF_PER_BANK), 0, 8, 5, 1, 8, -5, 1'b0, 64);
    withheld_phase("withheld_limits_pb_p8", int'(PHC_REF_PER_BANK), 0, 8, 5, 1, 8, -5, list, 20000, 10);
    withheld_config(int'(PHC_REF_PER_BANK), 1, 1, 8, 1, 1, -8, 1'b0, 64);
    withheld_phase("withheld_limits_pb_p1", int'(PHC_REF_PER_BANK), 1, 1, 8, 1, 1, -8, list, 20000, 1);
    list.push_back(withheld_make(0, (bank + 5) % 16, 1'b1, 2));
    withheld_config(int'(PHC_REF_ALL_BANK), 0, 8, 8, 1, 8, -8, 1'b0, 64);
    withheld_phase("withheld_limits_ab", int'(PHC_REF_ALL_BANK), 0, 8, 8, 1, 8, -8, list, 60000, 10);
  endtask

  // Live port view of PC0: the refresh order for stimulus timing, and the round record of every
  // REFpb from reset, which starts each round empty.
  int withheld_last_refpb;
  longint withheld_last_act[16];
  int withheld_pde_count;
  int withheld_sre_count;
  longint withheld_sre_at;
  bit [15:0] withheld_done;
  int withheld_round_at[longint];
  longint withheld_ctrl_at;
  bit withheld_freeze_watch;
  int withheld_frozen_handshakes;

  always @(posedge clk) begin
    int bank;
    bank = int'({row_bg[1:0], row_ba[1:0]});
    if (rst_n !== 1'b1) withheld_done = 16'h0;
    else if (dev_reset_n === 1'b1 && row_valid[0] === 1'b1) begin
      if (row_type[3:0] == PHC_ROW_REFPB) begin
        withheld_last_refpb = bank;
        withheld_done[bank] = 1'b1;
        if (withheld_done == 16'hffff) withheld_done = 16'h0;
        withheld_round_at[cycle_count] = int'(withheld_done);
      end
      if (row_type[3:0] == PHC_ROW_ACT) withheld_last_act[bank] = cycle_count;
      if (row_type[3:0] == PHC_ROW_PDE) withheld_pde_count++;
      if (row_type[3:0] == PHC_ROW_SRE) begin
        withheld_sre_count++;
        withheld_sre_at = cycle_count;
      end
    end
    if (rst_n === 1'b1 && apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == PHC_R_CTRL)
      withheld_ctrl_at = cycle_count;

    // handshakes from the third cycle after the CTRL access until SRE
    if (withheld_freeze_watch && cycle_count >= withheld_ctrl_at + 3 &&
        ((axi.awvalid && axi.awready) || (axi.wvalid && axi.wready) || (axi.arvalid && axi.arready)))
      withheld_frozen_handshakes++;
    if (dev_reset_n === 1'b1 && col_valid[0] === 1'b1) withheld_columns[int'({col_bg[1:0], col_ba[1:0]})]++;
  end

  // the round record after a REFpb, from the live view, whose cycle count may lag by one
  function automatic int withheld_round_after(longint at);
    for (longint c = at - 1; c <= at + 1; c++) if (withheld_round_at.exists(c)) return withheld_round_at[c];
    return -1;
  endfunction

  // Per-bank fixed order with the tRC hold. Each trial waits until the REFpb before the busy bank
  // has issued with a unit to that bank outstanding and its last ACT older than 40 cycles, so the
  // busy bank is the target and its REF is withheld. Then either the traffic stops and
  // power-down must follow once the block is idle (Frequency switch and power states, Idle
  // power-down), or a switch to the active point is started and its drain must complete.
  //
  // A drain trial ends only when every write of the busy bank has its column command. The B
  // response comes once a unit is posted, so the port goes idle with units still queued, and a
  // stream restarted over them would add its depth to the queue in every trial. At the CTRL write
  // at most depth units of the busy bank are then in the block, each a row miss, so SRE must follow
  // within depth + 1 tRC, P + 2 REFpb at tRFCpb for the debt and the ticks of the drain, and 200
  // cycles for PREA and the registered decisions.
  task automatic test_withheld_pending(bit switch_drain);
    string label = switch_drain ? "withheld_switch_drain" : "withheld_power_down";
    phc_dev_pkg::phc_timing_t t;
    withheld_stream_t list[$];
    int bank = $urandom_range(1, 14);
    int pd_idle = 8;
    int hits = 0;
    int longest = 0;
    int post = 8;
    int bound;
    int drain_bound;
    int unissued_base;
    withheld_row_base = $urandom_range(1000, 20000);
    withheld_last_refpb = -1;
    backpressure(0, 100);
    withheld_table(WITHHELD_HOLD_RC);
    withheld_config(int'(PHC_REF_PER_BANK), 0, post, 4, 0, 6, 1, !switch_drain, pd_idle);
    t = sched_table();
    bound = 9 * (t.refi_pb - 1) + pd_idle + t.pd + 200;
    list.push_back(withheld_make(0, bank, 1'b1, 2));
    drain_bound = (list[0].depth + 1) * t.rc + (post + 2) * t.rfc_pb + 200;
    unissued_base = withheld_writes[bank] - withheld_columns[bank];
    for (int trial = 0; trial < 12; trial++) begin
      longint stop_at;
      longint waited;
      bit withheld;
      int seen;
      withheld_start(list);
      repeat ($urandom_range(200, 600)) @(posedge clk);
      waited = 0;
      while (waited < 4000 && !(withheld_last_refpb == (bank + 15) % 16 &&
                                cycle_count - withheld_last_act[bank] > 40 && withheld_outstanding[bank] != 0)) begin
        @(posedge clk);
        waited++;
      end
      withheld = waited < 4000;
      if (withheld) hits++;
      stop_at = cycle_count;
      if (switch_drain) begin
        bit [31:0] debt;
        int seen_sre = withheld_sre_count;
        int unissued;
        int drained = 0;
        longint sre_after;
        longint settled = 0;
        apb_read(PHC_R_DEBT, debt);
        sched_log.delete();
        sched_log_on = 1'b1;
        stop_at = cycle_count;
        withheld_ctrl_at = 64'h3fff_ffff_ffff_ffff;
        withheld_frozen_handshakes = 0;
        withheld_freeze_watch = 1'b1;
        fork
          begin
            while (withheld_sre_count == seen_sre && cycle_count - stop_at < SWITCH_TIMEOUT) @(posedge clk);
            withheld_freeze_watch = 1'b0;
          end
        join_none
        unissued = withheld_writes[bank] - withheld_columns[bank] - unissued_base;
        switch_point(int'(point));
        sched_log_on = 1'b0;
        check(withheld_frozen_handshakes == 0, $sformatf(
              "%s trial %0d: %0d AXI handshakes between the third cycle after the CTRL access and SRE",
              label, trial, withheld_frozen_handshakes));
        if (trial == 0 || trial == 11) withheld_dump(label, 0, stop_at, withheld_sre_at);
        if (int'(cycle_count - stop_at) > longest) longest = int'(cycle_count - stop_at);
        foreach (sched_log[i])
        if (sched_log[i].pc == 0 && sched_log[i].kind >= SCHED_COL && sched_log[i].bank == bank &&
            sched_log[i].cycle >= withheld_ctrl_at && sched_log[i].cycle <= withheld_sre_at)
          drained++;
        sre_after = withheld_sre_count != seen_sre ? withheld_sre_at - withheld_ctrl_at : -1;
        $display("%s trial %0d: withheld %0d, DEBT %h, %0d units of bank %0d unissued before the CTRL write, %0d issued in the drain, %0d handshakes in the freeze, SRE %0d cycles after the CTRL write, switch done after %0d",
                 label, trial, withheld, debt, unissued, bank, drained, withheld_frozen_handshakes,
                 sre_after, cycle_count - stop_at);
        check(sre_after >= 0 && sre_after <= drain_bound, $sformatf(
              "%s trial %0d: SRE %0d cycles after the CTRL write, bound %0d", label, trial, sre_after,
              drain_bound));
        withheld_end();
        while (withheld_writes[bank] - withheld_columns[bank] != unissued_base && settled < 64'(SWITCH_TIMEOUT)) begin
          @(posedge clk);
          settled++;
        end
        check(withheld_writes[bank] - withheld_columns[bank] == unissued_base, $sformatf(
              "%s trial %0d: %0d writes of bank %0d without a column command %0d cycles after the port went idle",
              label, trial, withheld_writes[bank] - withheld_columns[bank] - unissued_base, bank, settled));
      end else begin
        withheld_end();
        seen = withheld_pde_count;
        stop_at = cycle_count;
        while (withheld_pde_count == seen && cycle_count - stop_at < 64'(bound)) @(posedge clk);
        if (int'(cycle_count - stop_at) > longest) longest = int'(cycle_count - stop_at);
        $display("%s trial %0d: withheld %0d, PDE %0d cycles after the last beat", label, trial,
                 withheld, cycle_count - stop_at);
        check(withheld_pde_count != seen, $sformatf(
              "%s trial %0d: no PDE within %0d cycles of an idle port", label, trial, bound));
        repeat ($urandom_range(50, 300)) @(posedge clk);
      end
    end
    $display("%s: %0d of 12 trials started from a withheld REFpb of bank %0d, longest wait %0d", label,
             hits, bank, longest);
    check(hits > 0, $sformatf("%s: no trial reached a withheld REFpb", label));
  endtask

`ifndef PHC_GATE
  // opportunistic refresh against a read queued just before it, judged from the scheduler's grant
  // and queues, which the gate-level netlist does not keep

  longint granted_refpb_cycle[$];
  int granted_refpb_bank[$];
  int granted_queued_refs;
  bit granted_watch;

  // Opportunistic REFpb grants of PC0 are compared with the queue contents of that cycle, and the
  // REFpb commands on the PC0 bus are recorded.
  always @(posedge clk) begin
    if (granted_watch && rst_n) begin
      if (u_dut.g_pc[0].u_sch.phc_sch_sel_ref && !u_dut.g_pc[0].u_sch.phc_ref_req_urgent &&
          u_dut.g_pc[0].u_sch.phc_ref_req_type == PHC_ROW_REFPB) begin
        int bank;
        int queued;
        bank = int'(u_dut.g_pc[0].u_sch.phc_sch_ref_bank);
        queued = 0;
        for (int i = 0; i < PHC_RQ_DEPTH; i++)
          if (u_dut.g_pc[0].u_sch.u_rq.u_queue.phc_sch_q_valid_q[i] &&
              int'(u_dut.g_pc[0].u_sch.u_rq.u_queue.phc_sch_q_bank_q[i*PHC_BANK_W+:PHC_BANK_W]) == bank)
            queued++;
        for (int i = 0; i < PHC_WQ_DEPTH; i++)
          if (u_dut.g_pc[0].u_sch.u_wq.u_queue.phc_sch_q_valid_q[i] &&
              int'(u_dut.g_pc[0].u_sch.u_wq.u_queue.phc_sch_q_bank_q[i*PHC_BANK_W+:PHC_BANK_W]) == bank)
            queued++;
        if (queued != 0) begin
          granted_queued_refs++;
          $display("[%0d] opportunistic REFpb of PC0 bank %0d granted with %0d queued units to it",
                   cycle_count, bank, queued);
        end
      end
      if (row_valid[0] === 1'b1 && row_type[3:0] == PHC_ROW_REFPB) begin
        granted_refpb_cycle.push_back(cycle_count);
        granted_refpb_bank.push_back(int'({row_bg[1:0], row_ba[1:0]}));
      end
    end
  end

  task automatic wait_refpb(output longint at, output int bank);
    int seen = granted_refpb_cycle.size();
    while (granted_refpb_cycle.size() == seen) @(posedge clk);
    at = granted_refpb_cycle[seen];
    bank = granted_refpb_bank[seen];
  endtask

  // Per-bank refresh in fixed order with the pull-in bound at its largest, so an idle channel takes
  // one pulled-in REFpb per interval, each to the next bank. Before the predicted REFpb a read is
  // sent to another bank of the target's bank group and then a read to the target itself, at a
  // swept offset. The long tRRD_L keeps the target's ACT back, so the scheduler has no row command
  // in the cycles around the refresh. An opportunistic REFpb must find its bank with no queued
  // request (Interface specification, Opportunistic refresh and claims).
  task automatic test_withheld_read_at_refpb();
    phc_dev_pkg::phc_timing_t t = sched_table();
    int row = $urandom_range(1000, 20000);
    int trials = 0;
    int late = 0;

    t.rrd_l = 20;
    set_refresh(int'(PHC_REF_PER_BANK), 0, 8, 8, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_PER_BANK), 8);
    program_table(int'(point), t);
    switch_point(int'(point));
    backpressure(0, 100);
    wait_idle();
    repeat (3000) @(posedge clk);

    granted_queued_refs = 0;
    granted_watch = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int offset = 1; offset <= 12; offset++) begin
        longint first_at;
        longint next_at;
        longint refresh_at;
        int first_bank;
        int next_bank;
        int refresh_bank;
        int target;
        phc_axi_burst near;
        phc_axi_burst hit;
        wait_refpb(first_at, first_bank);
        wait_refpb(next_at, next_bank);
        target = (next_bank + 1) % 16;
        while (cycle_count < next_at + (next_at - first_at) - longint'(offset) - 4) @(posedge clk);
        near = unit_burst(1'b0, 8'd1, mode0_addr(0, target / 4, (target % 4 + 1) % 4, row, 0));
        master.queue_read(near);
        repeat (3) @(posedge clk);
        hit = unit_burst(1'b0, 8'd2, mode0_addr(0, target / 4, target % 4, row, 1));
        master.queue_read(hit);
        wait_refpb(refresh_at, refresh_bank);
        await(near);
        await(hit);
        trials++;
        if (refresh_bank == target && refresh_at > hit.hs_time && refresh_at < hit.first_r_time)
          late++;
        $display("withheld_read_at_refpb: offset %0d, REFpb of banks %0d and %0d at %0d and %0d, read AR at %0d, REFpb of bank %0d at %0d",
                 offset, first_bank, next_bank, first_at, next_at, hit.hs_time, refresh_bank,
                 refresh_at);
        check(!near.bad && !hit.bad, "withheld_read_at_refpb: bad data or response");
        wait_idle();
      end
    end
    granted_watch = 1'b0;
    $display("withheld_read_at_refpb: %0d trials, %0d REFpb to the read's bank between its AR and R",
             trials, late);
    check(late != 0, "withheld_read_at_refpb: no REFpb met a read in flight, the stimulus missed");
    check(granted_queued_refs == 0, $sformatf(
          "withheld_read_at_refpb: %0d opportunistic REFpb granted to a bank with a queued request",
          granted_queued_refs));
  endtask
`endif

  task automatic withheld_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "withheld_rc_fixed": fork test_withheld(WITHHELD_HOLD_RC, 0); join
      "withheld_rc_idle_first": fork test_withheld(WITHHELD_HOLD_RC, 1); join
      "withheld_faw_idle_first": fork test_withheld(WITHHELD_HOLD_FAW, 1); join
      "withheld_faw_reads_idle_first": fork test_withheld(WITHHELD_HOLD_FAW_READS, 1); join
      "withheld_rrd_fixed": fork test_withheld(WITHHELD_HOLD_RRD, 0); join
      "withheld_batch_idle_first": fork test_withheld(WITHHELD_HOLD_BATCH, 1); join
      "withheld_all_bank": fork test_withheld_all_bank(); join
      "withheld_power_down": fork test_withheld_pending(1'b0); join
      "withheld_switch_drain": fork test_withheld_pending(1'b1); join
      "withheld_limits": fork test_withheld_limits(); join
`ifndef PHC_GATE
      "withheld_read_at_refpb": fork test_withheld_read_at_refpb(); join
`endif
      default: found = 1'b0;
    endcase
  endtask
