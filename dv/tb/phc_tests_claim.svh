  // row-hit streams into refresh claims, judged by the claim checker

  localparam int CLAIM_STREAM_DEPTH = 6;

  // REFWAIT values of a phase
  localparam int CLAIM_REFWAIT_RESET = 0;
  localparam int CLAIM_REFWAIT_ONE = 1;
  localparam int CLAIM_REFWAIT_LARGEST = 2;

  // stream mixes of a phase
  localparam int CLAIM_MIX_READS = 0;
  localparam int CLAIM_MIX_BANK1_WRITES = 1;
  localparam int CLAIM_MIX_WRITES = 2;

  // Streams to banks 0 and 1 of every group on both pseudo-channels, each to one row. The streams to
  // bank 1, or to every bank, write, so that a close can wait for write recovery.
  task automatic claim_streams_start(int mix);
    for (int pc = 0; pc < 2; pc++)
    for (int bg = 0; bg < 4; bg++)
    for (int ba = 0; ba < 2; ba++)
    sched_stream_start(
        mix == CLAIM_MIX_WRITES || (mix == CLAIM_MIX_BANK1_WRITES && ba == 1),
        8'(64 + pc * 8 + bg * 2 + ba),
        pc,
        bg,
        ba,
        $urandom_range(32767),
        CLAIM_STREAM_DEPTH,
        0
    );
  endtask

  // largest REFWAIT that keeps the debt bound of the mode, within the 8-bit field
  function automatic int claim_refwait_limit(phc_dev_pkg::phc_timing_t t, bit all_bank);
    int gap_pb = (t.rrd_s > t.rrefd) ? t.rrd_s : t.rrefd;
    int rp_seen = (t.rp > 2) ? t.rp : 2;
    int room;
    if (all_bank) room = ((t.refi_ab - 1) >> 1) - 2 - sched_closing(t) - rp_seen - t.rfc_ab;
    else room = ((t.refi_pb - 1) >> 1) - 2 - sched_closing(t) - rp_seen - gap_pb;
    return room < 255 ? room : 255;
  endfunction

  // One configuration at one point: P of 1, so that every tick raises a claim, pull-in 0 and fixed
  // or idle-first order. The table keeps its other fields, with tXS and tMRD shortened so that
  // refresh starts in time after SRX.
  task automatic claim_phase(string label, int target, bit all_bank, int order, int refwait_kind,
                             int mix, int ticks, output int delta[6]);
    int mode = all_bank ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(target);
    int refwait = t.refwait;
    int first_counts[6];
    int last_counts[6];
    int cycles;
    if (refwait_kind == CLAIM_REFWAIT_ONE) refwait = 1;
    if (refwait_kind == CLAIM_REFWAIT_LARGEST) refwait = claim_refwait_limit(t, all_bank);
    table_write(target, PHC_TF_REFWAIT, refwait);
    fit_table_srx(target, mode, 1, 0);
    set_refresh(mode, order, 1, 0, 0, 1, 0);
    dev_refresh_cfg(mode, 1);
    switch_point(target);
    check_rules(label, mode, 1, 0, 1'b0);
    t = sched_table();
    cycles = ticks * ((all_bank ? t.refi_ab : t.refi_pb) - 1);

    claim_counts(first_counts);
    claim_streams_start(mix);
    repeat (cycles) @(posedge clk);
    sched_stream_end();
    wait_idle();
    repeat (200) @(posedge clk);
    claim_counts(last_counts);
    foreach (delta[i]) delta[i] = last_counts[i] - first_counts[i];
    $display("%s: REFWAIT %0d, %0d cycles: %s", label, refwait, cycles, claim_counts_text(first_counts));
  endtask

  // Row hits go on to the end of REFWAIT. Each point and mode runs the reset REFWAIT and, in turn,
  // a REFWAIT of one or the largest the debt bound allows.
  task automatic test_claim_refwait_hits();
    int order[3] = '{1, 2, 0};
    int delta[6];
    backpressure(0, 100);
    foreach (order[i]) begin
      for (int all_bank = 0; all_bank < 2; all_bank++) begin
        for (int kind = 0; kind < 2; kind++) begin
          string label;
          int refwait_kind = kind == 0 ? CLAIM_REFWAIT_RESET :
              ((i + all_bank) % 2 == 0 ? CLAIM_REFWAIT_ONE : CLAIM_REFWAIT_LARGEST);
          label = $sformatf("claim_refwait_hits point %0d %s REFWAIT kind %0d", order[i],
                            all_bank != 0 ? "all-bank" : "per-bank", refwait_kind);
          claim_phase(label, order[i], all_bank[0], all_bank != 0 ? 0 : kind, refwait_kind,
                      kind == 1 ? CLAIM_MIX_BANK1_WRITES : CLAIM_MIX_READS, all_bank != 0 ? 6 : 48,
                      delta);
          check(delta[1] > 0, $sformatf(
                "%s: no claim found row hits queued in its last REFWAIT cycle (%0d claims)",
                label,
                delta[0]
                ));
        end
      end
    end
  endtask

  // The forced close comes in its first legal cycle. Read streams leave the close's timing met at
  // the end of REFWAIT, and write streams leave it waiting for write recovery. In all-bank mode a
  // claim can end in a read batch even with bank 1 written, so a phase with every stream writing
  // follows, in which row-hit writes go on to the end of REFWAIT.
  task automatic test_claim_close_earliest();
    int order[3] = '{2, 0, 1};
    string mix_name[3] = '{"reads", "reads and writes", "writes"};
    int delta[6];
    backpressure(0, 100);
    foreach (order[i]) begin
      for (int all_bank = 0; all_bank < 2; all_bank++) begin
        int met = 0;
        int unmet = 0;
        for (int mix = 0; mix < (all_bank != 0 ? 3 : 2); mix++) begin
          string label = $sformatf("claim_close_earliest point %0d %s %s", order[i],
                                   all_bank != 0 ? "all-bank" : "per-bank", mix_name[mix]);
          claim_phase(label, order[i], all_bank[0], all_bank != 0 ? 0 : 1 - mix, CLAIM_REFWAIT_RESET,
                      mix, all_bank != 0 ? 6 : 48, delta);
          met += delta[2];
          unmet += delta[3];
        end
        check(met > 0 && unmet > 0, $sformatf(
              "claim_close_earliest point %0d %s: %0d closes with timing met at the end of REFWAIT, %0d not yet met, both needed",
              order[i],
              all_bank != 0 ? "all-bank" : "per-bank",
              met,
              unmet
              ));
      end
    end
  endtask

  // claim length and the REF that ends each claim
  // The claim mask comes from the refresh checker's inputs and the queued units from the scheduler
  // checker's, read at the falling edge with the bus command they meet and stamped with the device
  // models' cycles, like the claim checker.

  localparam int CLAIM_LEN_UNITS = 17;
  localparam int CLAIM_LEN_ALL = 16;
  localparam int CLAIM_STREAM_TICKS = 40;
  localparam int CLAIM_STREAM_REFI = 40;
  localparam int CLAIM_STREAM_PENDING = 8;
  localparam int CLAIM_REF_STREAM_DEPTH = 3;
  localparam int CLAIM_REF_CYCLES = 3000;
  localparam int CLAIM_WAIT_CYCLES = 20000;
  localparam int CLAIM_WAIT_PENDING = 32;
  localparam int CLAIM_WAIT_WRITE_PCT = 70;

  typedef struct {
    int cycle;
    int bank;
    bit queued;
  } claim_ref_t;

  bit claim_len_on;
  int claim_len_bound;
  int claim_len_rrd_s;
  int claim_len_start[2][CLAIM_LEN_UNITS];
  bit claim_len_flagged[2][CLAIM_LEN_UNITS];
  logic [15:0] claim_len_q[2];
  claim_ref_t claim_len_ref[2][$];
  int claim_len_longest[2];
  int claim_len_late[2];
  int claim_len_acts_inside[2];
  int claim_len_acts_close[2];
  int claim_len_last_act[2];

  // longest claim of the debt-bound constraints, from the first claimed cycle to its REF on the bus
  function automatic int claim_longest(phc_dev_pkg::phc_timing_t t, bit all_bank, bit pd_enable);
    int exit_wait = pd_enable ? t.pd + t.xp + 1 : 0;
    int hits = t.refwait + sched_closing(t);
    int gap = all_bank ? t.rfc_ab : ((t.rrefd > t.rrd_s) ? t.rrefd : t.rrd_s);
    return ((hits > exit_wait) ? hits : exit_wait) + ((t.rp > 2) ? t.rp : 2) + gap + 1;
  endfunction

  function automatic void claim_len_begin(int bound, int rrd_s);
    claim_len_bound = bound;
    claim_len_rrd_s = rrd_s;
    for (int pc = 0; pc < 2; pc++) begin
      claim_len_q[pc] = '0;
      claim_len_ref[pc].delete();
      claim_len_longest[pc] = 0;
      claim_len_late[pc] = 0;
      claim_len_acts_inside[pc] = 0;
      claim_len_acts_close[pc] = 0;
      claim_len_last_act[pc] = phc_dev_pkg::NEVER_CYCLE;
      for (int u = 0; u < CLAIM_LEN_UNITS; u++) claim_len_flagged[pc][u] = 1'b0;
    end
    claim_len_on = 1'b1;
  endfunction

  function automatic logic [15:0] claim_len_mask(int unit);
    return unit == CLAIM_LEN_ALL ? 16'hffff : 16'(1) << unit;
  endfunction

  // banks with a unit in either queue
  function automatic logic [15:0] claim_len_queued(int pc);
    logic [PHC_RQ_DEPTH-1:0] rq_valid;
    logic [PHC_RQ_DEPTH*PHC_BANK_W-1:0] rq_bank;
    logic [PHC_WQ_DEPTH-1:0] wq_valid;
    logic [PHC_WQ_DEPTH*PHC_BANK_W-1:0] wq_bank;
    logic [15:0] queued = '0;
    if (pc == 0) begin
      rq_valid = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_rq_valid_vec;
      rq_bank = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_rq_bank_vec;
      wq_valid = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_wq_valid_vec;
      wq_bank = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_wq_bank_vec;
    end else begin
      rq_valid = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rq_valid_vec;
      rq_bank = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rq_bank_vec;
      wq_valid = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wq_valid_vec;
      wq_bank = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wq_bank_vec;
    end
    for (int i = 0; i < PHC_RQ_DEPTH; i++)
    if (rq_valid[i]) queued[rq_bank[i*PHC_BANK_W+:PHC_BANK_W]] = 1'b1;
    for (int i = 0; i < PHC_WQ_DEPTH; i++)
    if (wq_valid[i]) queued[wq_bank[i*PHC_BANK_W+:PHC_BANK_W]] = 1'b1;
    return queued;
  endfunction

  always @(negedge clk) claim_len_sample();

  task automatic claim_len_sample();
    logic [15:0] claim[2];
    if (!claim_len_on) return;
    claim[0] = u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_claim;
    claim[1] = u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_claim;
    for (int pc = 0; pc < 2; pc++) begin
      int now = claim_dev_cycle(pc) + 1;
      bit all_bank = claim_dev_all_bank(pc);
      bit row_on = row_valid[pc] === 1'b1;
      logic [3:0] kind = row_type[pc*4+:4];
      int bank = int'({row_bg[pc*2+:2], row_ba[pc*2+:2]});
      if (rst_n !== 1'b1 || dev_reset_n !== 1'b1) begin
        claim_len_q[pc] = '0;
        continue;
      end

      // start of each claim, and a claim held past the longest claim
      for (int u = 0; u < CLAIM_LEN_UNITS; u++) begin
        bit held = u == CLAIM_LEN_ALL ? all_bank && claim[pc] != '0 : !all_bank && claim[pc][u];
        bit was = u == CLAIM_LEN_ALL ? all_bank && claim_len_q[pc] != '0 :
            !all_bank && claim_len_q[pc][u];
        if (held && !was) begin
          claim_len_start[pc][u] = now;
          claim_len_flagged[pc][u] = 1'b0;
        end
        if (held && !claim_len_flagged[pc][u] && now - claim_len_start[pc][u] > claim_len_bound)
        begin
          claim_len_flagged[pc][u] = 1'b1;
          claim_len_late[pc]++;
          fail($sformatf(
               "pc%0d claim of %s from cycle %0d still has no REF at %0d, longest claim %0d cycles",
               pc, u == CLAIM_LEN_ALL ? "all banks" : $sformatf("bank %0d", u),
               claim_len_start[pc][u], now, claim_len_bound));
          claim_len_dump(pc, claim_len_start[pc][u] - 8);
        end
      end

      // the REF that ends a claim, which holds the mask in its bus cycle or the one before
      if (row_on && (kind == PHC_ROW_REFAB || kind == PHC_ROW_REFPB)) begin
        int unit = kind == PHC_ROW_REFAB ? CLAIM_LEN_ALL : bank;
        logic [15:0] mask = claim_len_mask(unit);
        if (((claim[pc] | claim_len_q[pc]) & mask) != '0) begin
          int length = now - claim_len_start[pc][unit];
          claim_len_ref[pc].push_back('{now, bank, (claim_len_queued(pc) & mask) != '0});
          if (length > claim_len_longest[pc]) claim_len_longest[pc] = length;
          if (length > claim_len_bound && !claim_len_flagged[pc][unit]) begin
            claim_len_late[pc]++;
            fail($sformatf("pc%0d claimed %s at %0d is %0d cycles after its claim, longest claim %0d",
                           pc, timing_row_label(kind, bank), now, length, claim_len_bound));
          end
          claim_len_flagged[pc][unit] = 1'b1;
        end
      end

      // scheduler ACTs inside a claim and closer together than tRRD_S
      if (row_on && kind == PHC_ROW_ACT) begin
        if ((claim[pc] & ~claim_len_mask(bank)) != '0) claim_len_acts_inside[pc]++;
        if (now - claim_len_last_act[pc] < claim_len_rrd_s) claim_len_acts_close[pc]++;
        claim_len_last_act[pc] = now;
      end
      claim_len_q[pc] = claim[pc];
    end
  endtask

  // row commands of the log from a cycle on, to show a claim that overran
  function automatic void claim_len_dump(int pc, int from);
    string text = "";
    for (int i = 0; i < timing_size(pc); i++) begin
      phc_dev_pkg::dev_command_t e = timing_entry(pc, i);
      if (e.row && e.cycle >= from) text = {text, $sformatf(" %s at %0d,", timing_name(e), e.cycle)};
    end
    $display("pc%0d row commands from cycle %0d:%s", pc, from, text);
  endfunction

  function automatic string timing_row_label(logic [3:0] kind, int bank);
    phc_dev_pkg::dev_command_t e;
    e.row = 1'b1;
    e.kind = int'(kind);
    e.bank = bank;
    return timing_name(e);
  endfunction

  function automatic void claim_len_report(string label, int pc);
    $display(
        "%s: pc%0d %0d claims ended by their REF, longest %0d cycles against %0d, %0d held too long, %0d ACTs inside a claim of another bank, %0d ACTs within tRRD_S %0d of the ACT before",
        label, pc, claim_len_ref[pc].size(), claim_len_longest[pc], claim_len_bound,
        claim_len_late[pc], claim_len_acts_inside[pc], claim_len_acts_close[pc], claim_len_rrd_s);
  endfunction

  // Per-bank mode, fixed order, P 2 and no pull-in, so every REFpb is claimed, at point 2 with
  // tFAW 1. Single reads to random rows of banks 4 to 11 of PC0, or to one bank, keep ACTs coming
  // closer together than tRRD_S. Each claimed REFpb must come within the longest claim, and DEBT
  // must stay within P.
  // tREFIpb is 40, a little above the 37 cycles that the per-bank debt bound needs with tRRD_S 7,
  // because the device needs a REFpb every 243.75 ns and a point 2 cycle is 10 ns. tXS is
  // shortened to keep the refresh start constraint at that interval.
  task automatic claim_act_stream(string label, int rrd_s, int rrd_l, bit one_bank);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(2);
    int mode = int'(PHC_REF_PER_BANK);
    int low_bank = 4;
    int high_bank = 11;
    int cycles;
    t.rrd_s = rrd_s;
    t.rrd_l = rrd_l;
    t.faw = 1;
    t.refi_pb = CLAIM_STREAM_REFI;
    if (one_bank) begin
      t.ras = 3;
      t.rp = 3;
      t.rc = 1;
      t.refwait = 1;
      low_bank = $urandom_range(11, 4);
      high_bank = low_bank;
    end
    backpressure(0, 100);
    program_table(2, t);
    fit_table_srx(2, mode, 2, 0);
    set_refresh(mode, 0, 2, 0, 0, 1, 0);
    dev_refresh_cfg(mode, 2);
    switch_point(2);
    check_rules(label, mode, 2, 0, 1'b0);
    t = sched_table();
    cycles = CLAIM_STREAM_TICKS * (t.refi_pb - 1);
    $display("%s: table %p, reads to banks %0d to %0d of pc0 for %0d cycles", label, t, low_bank,
             high_bank, cycles);

    claim_len_begin(claim_longest(t, 1'b0, 1'b0), t.rrd_s);
    timing_log_start();
    u_dev0.ref_count_on = 1'b1;
    u_dev1.ref_count_on = 1'b1;
    sched_poll_start(2);
    repeat (cycles) begin
      while (master.pending() < CLAIM_STREAM_PENDING) begin
        int bank = $urandom_range(high_bank, low_bank);
        master.queue_read(unit_burst(1'b0, 8'($urandom_range(63)), mode0_addr(
                                     0, bank / 4, bank % 4, $urandom_range(32767), $urandom_range(15))));
      end
      @(posedge clk);
    end
    sched_poll_end();
    wait_idle();
    repeat (100) @(posedge clk);
    claim_len_on = 1'b0;
    timing_log_stop();
    u_dev0.ref_count_on = 1'b0;
    u_dev1.ref_count_on = 1'b0;

    claim_len_report(label, 0);
    claim_len_report(label, 1);
    sched_debt_bounds(label, 2, 0);
    check(claim_len_ref[0].size() >= 16, $sformatf(
          "%s: pc0 %0d claimed REFpb, fewer than one round", label, claim_len_ref[0].size()));
    check(claim_len_acts_close[0] >= CLAIM_STREAM_TICKS, $sformatf(
          "%s: pc0 %0d ACTs within tRRD_S of the ACT before, the stream is too sparse", label,
          claim_len_acts_close[0]));
    check(u_dev0.ref_count_checked != 0, $sformatf("%s: no REF count checked", label));
  endtask

  // The ACT after a claimed REF, where only tRFC holds it and the row bus is empty in the cycle
  // tRFC allows, must be on the bus exactly then. A refreshed bank with no unit queued in the REF's
  // cycle is left out, since its ACT waits for a unit.
  function automatic void claim_act_after_ref(string label, int pc, bit all_bank, int rfc,
                                              output int exact, output int held);
    int claimed = 0;
    int k = 0;
    exact = 0;
    held = 0;
    for (int i = 0; i < timing_size(pc); i++) begin
      phc_dev_pkg::dev_command_t e = timing_entry(pc, i);
      phc_dev_pkg::dev_command_t a;
      int act;
      bit taken = 1'b0;
      bit queued = 1'b0;
      bit found = 1'b0;
      if (!e.row || e.kind != (all_bank ? int'(PHC_ROW_REFAB) : int'(PHC_ROW_REFPB))) continue;
      while (k < claim_len_ref[pc].size() && claim_len_ref[pc][k].cycle < e.cycle) k++;
      if (k < claim_len_ref[pc].size() && claim_len_ref[pc][k].cycle == e.cycle) begin
        found = 1'b1;
        queued = claim_len_ref[pc][k].queued;
      end
      if (!found) continue;
      claimed++;
      act = timing_find(pc, 1'b1, timing_row(PHC_ROW_ACT), all_bank ? -1 : e.bank, i + 1);
      if (act < 0 || !queued) continue;
      a = timing_entry(pc, act);
      for (int j = i + 1; j < act; j++)
      if (timing_entry(pc, j).row && timing_entry(pc, j).cycle == e.cycle + rfc) taken = 1'b1;
      if (a.earliest != e.cycle + rfc || taken) begin
        held++;
        continue;
      end
      exact++;
      timing_pair(label, pc, i, act, rfc, 1'b1);
    end
    $display("%s: pc%0d %0d claimed REF, %0d ACTs after them held by tRFC alone, %0d held by another rule or row command",
             label, pc, claimed, exact, held);
  endfunction

  // All-bank or per-bank mode with P 2, pull-in 4 and continuous mode from a debt of 1, at point 0
  // with tRFCab and tRFCpb of 1, REFWAIT 4, tCCD 4, tREFIab 120 and tREFIpb 60. Read-hit streams
  // to every bank of PC0 keep a unit queued for every refreshed bank.
  task automatic claim_act_after_ref_case(string label, bit all_bank);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(0);
    int mode = all_bank ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK);
    int row = $urandom_range(32000);
    int exact;
    int held;
    t.rfc_ab = 1;
    t.rfc_pb = 1;
    t.refwait = 4;
    t.ccd_s = 4;
    t.ccd_l = 4;
    t.refi_ab = 120;
    t.refi_pb = 60;
    backpressure(0, 100);
    program_table(0, t);
    set_refresh(mode, 1, 2, 4, 1, 1, 0);
    dev_refresh_cfg(mode, 2);
    switch_point(0);
    check_rules(label, mode, 2, 4, 1'b0, 1, 1, 0);
    t = sched_table();
    $display("%s: table %p", label, t);

    claim_len_begin(claim_longest(t, all_bank, 1'b0), t.rrd_s);
    timing_log_start();
    for (int b = 0; b < 16; b++)
    sched_stream_start(1'b0, 8'(64 + b), 0, b / 4, b % 4, row + b, CLAIM_REF_STREAM_DEPTH, 0);
    repeat (CLAIM_REF_CYCLES) @(posedge clk);
    sched_stream_end();
    wait_idle();
    repeat (100) @(posedge clk);
    timing_log_stop();
    claim_len_on = 1'b0;

    claim_len_report(label, 0);
    claim_act_after_ref(label, 0, all_bank, all_bank ? t.rfc_ab : t.rfc_pb, exact, held);
    check(exact + held != 0, $sformatf("%s: no claimed REF followed by an ACT", label));
    check(exact >= (all_bank ? 10 : 20), $sformatf(
          "%s: only %0d ACTs after a claimed REF held by tRFC alone", label, exact));
  endtask

  // A wait past the age cap that reaches its bound is shown with the REFs during it, each with the
  // distance to the next REF and to the first ACT after it.
  bit claim_wait_on;
  bit claim_wait_shown[2];

  always @(negedge clk) claim_wait_sample();

  task automatic claim_wait_sample();
    int slack[2][2];
    int waited[2][2];
    if (!claim_wait_on || rst_n !== 1'b1) return;
    slack[0][0] = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_rd_slack;
    slack[0][1] = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_wr_slack;
    slack[1][0] = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rd_slack;
    slack[1][1] = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wr_slack;
    waited[0][0] = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_rd_over_cycles_q;
    waited[0][1] = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_wr_over_cycles_q;
    waited[1][0] = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rd_over_cycles_q;
    waited[1][1] = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wr_over_cycles_q;
    for (int pc = 0; pc < 2; pc++)
    for (int kind = 0; kind < 2; kind++)
    if (waited[pc][kind] > 0 && slack[pc][kind] <= 0 && !claim_wait_shown[pc]) begin
      int now = claim_dev_cycle(pc) + 1;
      string text = "";
      string queue = "read";
      if (kind == 1) queue = "write";
      claim_wait_shown[pc] = 1'b1;
      for (int i = 0; i < timing_size(pc); i++) begin
        phc_dev_pkg::dev_command_t e = timing_entry(pc, i);
        int next_ref;
        int act;
        if (!e.row || e.cycle < now - waited[pc][kind] ||
            (e.kind != int'(PHC_ROW_REFAB) && e.kind != int'(PHC_ROW_REFPB)))
          continue;
        next_ref = timing_find(pc, 1'b1, timing_row(PHC_ROW_REFAB) | timing_row(PHC_ROW_REFPB), -1,
                               i + 1);
        act = timing_find(pc, 1'b1, timing_row(PHC_ROW_ACT), -1, i + 1);
        text = {text, $sformatf(" %0d (next REF +%s, ACT +%s),", e.cycle, next_ref < 0 ? "-" :
                                $sformatf("%0d", timing_entry(pc, next_ref).cycle - e.cycle),
                                act < 0 ? "-" : $sformatf("%0d", timing_entry(pc, act).cycle - e.cycle))};
      end
      $display("pc%0d %s wait past the age cap at %0d cycles reaches its bound at cycle %0d, REFs since it began:%s",
               pc, queue, waited[pc][kind], now, text);
    end
  endtask

  // Frequent all-bank refresh in continuous mode from P 2 down to a pull-in of 3, with short
  // claims of tRFCab 1, under heavy single reads and writes, seven in ten of them writes, to random
  // rows of bank 0 of every group on both pseudo-channels. The scheduler checker holds every read
  // and write wait past the age cap to the wait bound.
  task automatic test_claim_wait_bound_continuous();
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(0);
    int mode = int'(PHC_REF_ALL_BANK);
    int refs[2];
    int longest_read;
    int longest_write;
    t.rl = 5;
    t.wl = 2;
    t.rcd_rd = 2;
    t.rcd_wr = 2;
    t.rp = 1;
    t.ras = 5;
    t.rc = 2;
    t.rtp = 1;
    t.wr = 1;
    t.rrd_s = 5;
    t.rrd_l = 8;
    t.faw = 2;
    t.ccd_s = 2;
    t.ccd_l = 2;
    t.wtr_s = 3;
    t.wtr_l = 2;
    t.rtw = 1;
    t.rfc_ab = 1;
    t.rfc_pb = 85;
    t.rrefd = 2;
    t.mrd = 1;
    t.xp = 1;
    t.xs = 27;
    t.ckesr = 4;
    t.pd = 7;
    t.refi_ab = 32;
    t.refi_pb = 35;
    t.refwait = 1;
    backpressure(0, 100);
    program_table(0, t);
    set_refresh(mode, 1, 2, 3, 1, 2, -3);
    dev_refresh_cfg(mode, 2);
    switch_point(0);
    check_rules("claim_wait_bound_continuous", mode, 2, 3, 1'b0, 1, 2, -3);
    t = sched_table();
    $display("claim_wait_bound_continuous: table %p", t);

    refs[0] = sched_dev_count(0, PHC_ROW_REFAB);
    refs[1] = sched_dev_count(1, PHC_ROW_REFAB);
    claim_wait_shown = '{1'b0, 1'b0};
    claim_wait_on = 1'b1;
    timing_log_start();
    repeat (CLAIM_WAIT_CYCLES) begin
      while (master.pending() < CLAIM_WAIT_PENDING)
      void'(timing_unit(percent(CLAIM_WAIT_WRITE_PCT), $urandom_range(1), $urandom_range(3), 0,
                        $urandom_range(32767), $urandom_range(15)));
      @(posedge clk);
    end
    wait_idle();
    claim_wait_on = 1'b0;
    timing_log_stop();
    longest_read = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_rd_longest;
    if (u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rd_longest > longest_read)
      longest_read = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rd_longest;
    longest_write = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_wr_longest;
    if (u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wr_longest > longest_write)
      longest_write = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wr_longest;
    refs[0] = sched_dev_count(0, PHC_ROW_REFAB) - refs[0];
    refs[1] = sched_dev_count(1, PHC_ROW_REFAB) - refs[1];
    $display("claim_wait_bound_continuous: REFab %0d and %0d, longest read wait past the age cap %0d, write %0d",
             refs[0], refs[1], longest_read, longest_write);
    check(refs[0] >= CLAIM_WAIT_CYCLES / 32 && refs[1] >= CLAIM_WAIT_CYCLES / 32, $sformatf(
          "claim_wait_bound_continuous: REFab %0d and %0d in %0d cycles, below one per interval",
          refs[0], refs[1], CLAIM_WAIT_CYCLES));
    check(longest_read > 0 && longest_write > 0, $sformatf(
          "claim_wait_bound_continuous: no read or no write waited past the age cap (%0d, %0d)",
          longest_read, longest_write));
  endtask

  task automatic claim_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "claim_refwait_hits": fork test_claim_refwait_hits(); join
      "claim_close_earliest": fork test_claim_close_earliest(); join
      "claim_refpb_rrd_s7_l2": fork claim_act_stream(name, 7, 2, 1'b0); join
      "claim_refpb_rrd_s4_l1": fork claim_act_stream(name, 4, 1, 1'b0); join
      "claim_refpb_rrd_s4_l2": fork claim_act_stream(name, 4, 2, 1'b0); join
      "claim_refpb_rrd_s5_l2": fork claim_act_stream(name, 5, 2, 1'b0); join
      "claim_refpb_rrd_s6_l3": fork claim_act_stream(name, 6, 3, 1'b0); join
      "claim_refpb_rrd_s7_l1": fork claim_act_stream(name, 7, 1, 1'b0); join
      "claim_refpb_one_bank_misses": fork claim_act_stream(name, 7, 8, 1'b1); join
      "claim_refab_act_trfc1": fork claim_act_after_ref_case(name, 1'b1); join
      "claim_refpb_act_trfc1": fork claim_act_after_ref_case(name, 1'b0); join
      "claim_wait_bound_continuous": fork test_claim_wait_bound_continuous(); join
      default: found = 1'b0;
    endcase
  endtask
