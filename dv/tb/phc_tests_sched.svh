  // phy command log
  typedef struct {
    longint cycle;
    int pc;
    int kind;
    int bank;
  } sched_event_t;

  typedef struct {
    longint cycle;
    int debt0;
    int debt1;
  } sched_debt_t;

  localparam int SCHED_COL = 16;
  localparam longint SCHED_NONE = -1;

  bit sched_log_on;
  sched_event_t sched_log[$];
  longint sched_last_refpb[2][16];
  longint sched_last_wr[2][16];
  int sched_wtr_cases;
  int sched_refpb_seen[2];

  bit sched_poll_stop;
  bit sched_polling;
  sched_debt_t sched_debts[$];

  bit sched_stream_stop;
  int sched_streams;

  initial begin
    foreach (sched_last_refpb[pc, b]) begin
      sched_last_refpb[pc][b] = SCHED_NONE;
      sched_last_wr[pc][b] = SCHED_NONE;
    end
  end

  always @(posedge clk) sched_watch();

  function automatic void sched_watch();
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::table_store[int'(point)];
    int turnaround_cycles = t.wl + 2 + t.wtr_l + 40;
    longint turnaround = 64'(turnaround_cycles);
    longint recovery = 64'(t.rfc_pb + 60);
    if (dev_reset_n !== 1'b1) return;
    for (int pc = 0; pc < 2; pc++) begin
      int row_bank = int'({row_bg[pc*2+:2], row_ba[pc*2+:2]});
      int col_bank = int'({col_bg[pc*2+:2], col_ba[pc*2+:2]});
      if (row_valid[pc] === 1'b1) begin
        if (row_type[pc*4+:4] == PHC_ROW_REFPB) begin
          sched_last_refpb[pc][row_bank] = cycle_count;
          sched_refpb_seen[pc]++;
        end
        if (sched_log_on)
          sched_log.push_back('{cycle_count, pc, int'(row_type[pc*4+:4]), row_bank});
      end
      if (col_valid[pc] === 1'b1) begin
        logic [1:0] kind = col_type[pc*2+:2];
        if (kind == PHC_COL_WR || kind == PHC_COL_WRA) sched_last_wr[pc][col_bank] = cycle_count;

        // write to read turnaround shortly after a REFpb of the same bank
        if ((kind == PHC_COL_RD || kind == PHC_COL_RDA) && sched_last_wr[pc][col_bank] != SCHED_NONE
            && sched_last_refpb[pc][col_bank] != SCHED_NONE
            && sched_last_wr[pc][col_bank] > sched_last_refpb[pc][col_bank]
            && cycle_count - sched_last_wr[pc][col_bank] <= turnaround
            && sched_last_wr[pc][col_bank] - sched_last_refpb[pc][col_bank] <= recovery) begin
          sched_wtr_cases++;
          sched_last_wr[pc][col_bank] = SCHED_NONE;
        end
        if (sched_log_on) sched_log.push_back('{cycle_count, pc, SCHED_COL + int'(kind), col_bank});
      end
    end
  endfunction

  function automatic phc_dev_pkg::phc_timing_t sched_table();
    return phc_dev_pkg::table_store[int'(point)];
  endfunction

  function automatic int sched_closing(phc_dev_pkg::phc_timing_t t);
    int longest = t.ras;
    if (t.rtp > longest) longest = t.rtp;
    if (t.wl + 2 + t.wr > longest) longest = t.wl + 2 + t.wr;
    return longest;
  endfunction

  // longest claim of one refresh, from the claim to the end of the REF
  function automatic int sched_claim_cycles(phc_dev_pkg::phc_timing_t t, bit all_bank);
    return t.refwait + sched_closing(t) + t.rp + (all_bank ? t.rfc_ab : t.rfc_pb);
  endfunction

  function automatic int sched_bank(int bg, int ba);
    return bg * 4 + ba;
  endfunction

  // configuration
  task automatic sched_load(int mode, int order, int postpone, int pull_in, int cont_enable,
                            int cont_on, int cont_off);
    set_refresh(mode, order, postpone, pull_in, cont_enable, cont_on, cont_off);
    load_refresh(mode, postpone);
  endtask

  task automatic sched_batching(int high, int low, int min_batch, int cap);
    apb_write(PHC_R_SCH_WM, 32'(high) | 32'(low) << 8 | 32'(min_batch) << 16);
    apb_write(PHC_R_SCH_AGE, 32'(cap));
    switch_point(int'(point));
  endtask

  task automatic sched_counters(output bit [31:0] count[2][5]);
    for (int pc = 0; pc < 2; pc++)
      for (int i = 0; i < 5; i++)
        apb_read(12'(32'(PHC_R_CNT_BASE) + 32'(PHC_R_CNT_STRIDE) * 32'(pc) + 32'(4 * i)),
                 count[pc][i]);
  endtask

  function automatic int sched_dev_count(int pc, logic [3:0] kind);
    return (pc == 0) ? int'(u_dev0.row_count[kind]) : int'(u_dev1.row_count[kind]);
  endfunction

  // debt polling
  task automatic sched_poll(int gap);
    bit [31:0] value;
    sched_polling = 1'b1;
    while (!sched_poll_stop) begin
      apb_read(PHC_R_DEBT, value);
      sched_debts.push_back('{cycle_count, int'($signed(value[4:0])), int'($signed(value[12:8]))});
      repeat (gap) @(posedge clk);
    end
    sched_polling = 1'b0;
  endtask

  task automatic sched_poll_start(int gap);
    sched_poll_stop = 1'b0;
    sched_debts.delete();
    fork
      sched_poll(gap);
    join_none
    @(posedge clk);
  endtask

  task automatic sched_poll_end();
    sched_poll_stop = 1'b1;
    while (sched_polling) @(posedge clk);
  endtask

  function automatic int sched_debt(sched_debt_t sample, int pc);
    return (pc == 0) ? sample.debt0 : sample.debt1;
  endfunction

  function automatic void sched_debt_bounds(string label, int postpone, int pull_in);
    int low [2] = '{99, 99};
    int high[2] = '{-99, -99};
    foreach (sched_debts[i]) begin
      for (int pc = 0; pc < 2; pc++) begin
        int debt = sched_debt(sched_debts[i], pc);
        if (debt < low[pc]) low[pc] = debt;
        if (debt > high[pc]) high[pc] = debt;
      end
    end
    $display("%s: %0d DEBT samples, PC0 %0d..%0d, PC1 %0d..%0d, bound %0d..%0d", label,
             sched_debts.size(), low[0], high[0], low[1], high[1], -pull_in, postpone);
    check(sched_debts.size() > 10, $sformatf("%s: only %0d DEBT samples", label, sched_debts.size()
          ));
    for (int pc = 0; pc < 2; pc++)
    check(low[pc] >= -pull_in && high[pc] <= postpone, $sformatf(
          "%s: PC%0d debt seen %0d..%0d, outside %0d..%0d",
          label,
          pc,
          low[pc],
          high[pc],
          -pull_in,
          postpone
          ));
  endfunction

  // the last sample before a cycle at which the debt of pc rose to level
  function automatic longint sched_debt_rise(int pc, int level, longint limit);
    longint found = SCHED_NONE;
    for (int i = 1; i < sched_debts.size(); i++) begin
      if (sched_debts[i].cycle >= limit) break;
      if (sched_debt(sched_debts[i], pc) >= level && sched_debt(sched_debts[i-1], pc) < level)
        found = sched_debts[i].cycle;
    end
    return found;
  endfunction

  // stream of single units to one row
  task automatic sched_stream(bit write, bit [7:0] id, int pc, int bg, int ba, int row, int depth,
                              int gap);
    phc_axi_burst live[$];
    int col = 0;
    sched_streams++;
    while (!sched_stream_stop) begin
      while (live.size() != 0 && live[0].done) void'(live.pop_front());
      if (live.size() < depth) begin
        phc_axi_burst burst = unit_burst(write, id, mode0_addr(pc, bg, ba, row, col));
        col = (col + 1) % 16;
        if (write) master.queue_write(burst);
        else master.queue_read(burst);
        live.push_back(burst);
      end
      repeat (gap + 1) @(posedge clk);
    end
    sched_streams--;
  endtask

  task automatic sched_stream_start(bit write, bit [7:0] id, int pc, int bg, int ba, int row,
                                    int depth, int gap);
    sched_stream_stop = 1'b0;
    fork
      sched_stream(write, id, pc, bg, ba, row, depth, gap);
    join_none
    @(posedge clk);
  endtask

  task automatic sched_stream_end();
    sched_stream_stop = 1'b1;
    while (sched_streams != 0) @(posedge clk);
  endtask

  task automatic sched_traffic(int cycles, int max_pending, int gap_max);
    start_generator(max_pending, gap_max);
    repeat (cycles) @(posedge clk);
    stop_generator();
    wait_idle();
  endtask

  // time from AR handshake to the last R beat
  task automatic sched_read_wait(phc_axi_burst burst, int bound, string label, ref int worst);
    int waited;
    await(burst);
    waited = int'(cycle_count - burst.hs_time);
    if (waited > worst) worst = waited;
    check(waited <= bound && !burst.bad, $sformatf(
          "%s: %s took %0d cycles from AR, bound %0d%s",
          label,
          burst.describe(),
          waited,
          bound,
          burst.bad ? ", bad data" : ""
          ));
  endtask

  // forced close of one bank held by a row-hit stream
  // A close (PRE of the bank, or PREA) must come no earlier than REFWAIT after the debt rose
  // to the claim level and within REFWAIT + close + tRP of it, then the REF after tRP, with no
  // ACT between, and the stream must reach the bank again after tRFC.
  function automatic void sched_hold_check(string label, int pc, int bank, bit all_bank,
                                           int claim_level, int poll_gap, int min_episodes,
                                           phc_dev_pkg::phc_timing_t t);
    int episodes = 0;
    int closes = 0;
    longint close_at = SCHED_NONE;
    longint ref_at = SCHED_NONE;
    longint rise_at = SCHED_NONE;
    int hits_in_claim = 0;
    longint rfc = 64'(all_bank ? t.rfc_ab : t.rfc_pb);
    longint reach = rfc + 64'(t.rcd_rd + 24);
    longint ref_min = 64'(t.rp);
    longint ref_max = 64'(t.rp + 4);
    int late_max_cycles = t.refwait + sched_closing(t) + t.rp + 8;
    int late_min_cycles = t.refwait - poll_gap - 6;
    longint late_max = 64'(late_max_cycles);
    longint late_min = 64'(late_min_cycles);
    foreach (sched_log[i]) begin
      sched_event_t e = sched_log[i];
      bit on_bank = (e.bank == bank);
      bit is_close = all_bank ? (e.kind == int'(PHC_ROW_PREA)) : (e.kind == int'(PHC_ROW_PRE) && on_bank);
      bit is_ref = all_bank ? (e.kind == int'(PHC_ROW_REFAB)) : (e.kind == int'(PHC_ROW_REFPB) && on_bank);
      if (e.pc != pc) continue;
      if (e.kind >= SCHED_COL && on_bank) begin
        check(close_at == SCHED_NONE, $sformatf(
              "%s: column command to bank %0d at %0d after the close at %0d",
              label,
              bank,
              e.cycle,
              close_at
              ));
        if (ref_at != SCHED_NONE) begin
          check(e.cycle - ref_at <= reach, $sformatf(
                "%s: stream reached bank %0d %0d cycles after the REF at %0d, tRFC %0d",
                label,
                bank,
                e.cycle - ref_at,
                ref_at,
                rfc
                ));
          ref_at = SCHED_NONE;
        end
      end
      if (is_close) begin
        closes++;
        check(close_at == SCHED_NONE, $sformatf(
              "%s: second close at %0d before a REF", label, e.cycle));
        close_at = e.cycle;
        rise_at = sched_debt_rise(pc, claim_level, e.cycle);
        hits_in_claim = 0;
        for (int j = i - 1; j >= 0 && sched_log[j].cycle > rise_at; j--)
        if (sched_log[j].pc == pc && sched_log[j].kind >= SCHED_COL && sched_log[j].bank == bank)
          hits_in_claim++;
        $display("%s: close at %0d, %0d cycles after the debt rise, %0d hits to the bank between",
                 label, e.cycle, e.cycle - rise_at, hits_in_claim);
        if (rise_at == SCHED_NONE)
          fail($sformatf("%s: close at %0d with no debt rise before it", label, e.cycle));
        else
          check(e.cycle - rise_at >= late_min && e.cycle - rise_at <= late_max && hits_in_claim > 0,
                $sformatf(
                "%s: close at %0d is %0d cycles after the debt rise at %0d (%0d hits between), expected %0d..%0d",
                label,
                e.cycle,
                e.cycle - rise_at,
                rise_at,
                hits_in_claim,
                late_min,
                late_max
                ));
      end
      if (e.kind == int'(PHC_ROW_ACT) && (all_bank || on_bank) && close_at != SCHED_NONE)
        fail($sformatf(
             "%s: ACT to bank %0d at %0d between the close at %0d and the REF",
             label,
             e.bank,
             e.cycle,
             close_at
             ));
      if (is_ref && close_at != SCHED_NONE) begin
        check(e.cycle - close_at >= ref_min && e.cycle - close_at <= ref_max, $sformatf(
              "%s: REF at %0d is %0d cycles after the close, tRP %0d",
              label,
              e.cycle,
              e.cycle - close_at,
              t.rp
              ));
        episodes++;
        close_at = SCHED_NONE;
        ref_at   = e.cycle;
      end
    end
    $display("%s: %0d forced closes of bank %0d, each followed by its REF", label, episodes, bank);
    check(episodes >= min_episodes, $sformatf(
          "%s: %0d forced closes followed by a REF, expected at least %0d",
          label,
          episodes,
          min_episodes
          ));
  endfunction

  task automatic sched_rowhit_phase(string label, bit all_bank, int postpone, int pull_in,
                                    int refwait, int cycles, bit timing);
    bit [31:0] first[2][5];
    bit [31:0] last[2][5];
    int closes[2] = '{0, 0};
    int bank = sched_bank(1, 1);
    int row = $urandom_range(32767);
    int mode = all_bank ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK);
    phc_dev_pkg::phc_timing_t t;

    table_write(int'(point), PHC_TF_REFWAIT, refwait);
    sched_load(mode, 0, postpone, pull_in, 0, 1, 0);
    check_rules(label, mode, postpone, pull_in, 1'b0);
    t = sched_table();

    sched_counters(first);
    sched_log.delete();
    sched_log_on = 1'b1;
    sched_poll_start(2);
    sched_stream_start(1'b0, 8'd3, 0, 1, 1, row, 24, 0);
    repeat (cycles) @(posedge clk);
    sched_stream_end();
    wait_idle();
    repeat (100) @(posedge clk);
    sched_poll_end();
    sched_log_on = 1'b0;
    sched_counters(last);

    sched_debt_bounds(label, postpone, pull_in);
    if (timing)
      sched_hold_check(label, 0, bank, all_bank, 1, 6,
                       cycles / (all_bank ? t.refi_ab : 16 * t.refi_pb) - 1, t);

    // every close in the log came from the refresh engine, the other banks being idle
    foreach (sched_log[i])
      if (sched_log[i].kind == int'(PHC_ROW_PRE) || sched_log[i].kind == int'(PHC_ROW_PREA))
        closes[sched_log[i].pc]++;
    for (int pc = 0; pc < 2; pc++)
      check(last[pc][2] - first[pc][2] == 32'(closes[pc]), $sformatf(
            "%s: PC%0d FORCE counter moved by %0d, %0d refresh closes on the bus",
            label,
            pc,
            last[pc][2] - first[pc][2],
            closes[pc]
            ));
  endtask

  // tests
  task automatic test_ref_rowhit_hold();
    backpressure(0, 100);
    fit_table_srx(int'(point), int'(PHC_REF_PER_BANK), 1, 0);
    sched_rowhit_phase("rowhit_hold per-bank", 1'b0, 1, 0, 24, 6000, 1'b1);
    sched_rowhit_phase("rowhit_hold all-bank", 1'b1, 1, 0, 120, 6500, 1'b1);
    sched_rowhit_phase("rowhit_hold per-bank P4", 1'b0, 4, 2, 16, 5000, 1'b0);
    sched_rowhit_phase("rowhit_hold all-bank P4", 1'b1, 4, 2, 16, 6500, 1'b0);
  endtask

  // REF count of a window against the interval in force, hot or cool
  function automatic void sched_rate_check(string label, int done, longint cycles, int period,
                                           int postpone, int pull_in);
    int ticks = int'(cycles / longint'(period));
    int slack = postpone + pull_in + 2;
    check(done >= ticks - slack && done <= ticks + slack, $sformatf(
          "%s: %0d REF in %0d cycles, period %0d, expected %0d +- %0d",
          label,
          done,
          cycles,
          period,
          ticks,
          slack
          ));
  endfunction

  task automatic sched_temp_phase(string label, bit all_bank, int windows);
    int mode = all_bank ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK);
    logic [3:0] kind = all_bank ? PHC_ROW_REFAB : PHC_ROW_REFPB;
    phc_dev_pkg::phc_timing_t t;
    int refi;
    bit [31:0] status;
    sched_load(mode, 1, 2, 2, 1, 2, 0);
    t = sched_table();
    refi = all_bank ? t.refi_ab : t.refi_pb;
    start_generator(8, 4);
    for (int w = 0; w < windows; w++) begin
      int base[2];
      longint start;
      int hot_cycles = $urandom_range(40, 24) * ((refi - 1) >> 1) + $urandom_range(refi);
      int cool_cycles = $urandom_range(24, 12) * (refi - 1) + $urandom_range(refi);

      // rise at a random point of the interval
      repeat ($urandom_range(refi, 1)) @(posedge clk);
      #($urandom_range(2500));
      temp_hot = 1'b1;
      repeat (4) @(posedge clk);
      for (int pc = 0; pc < 2; pc++) base[pc] = sched_dev_count(pc, kind);
      start = cycle_count;
      repeat (hot_cycles) @(posedge clk);
      for (int pc = 0; pc < 2; pc++)
      sched_rate_check($sformatf("%s hot window %0d PC%0d", label, w, pc), sched_dev_count(pc, kind
                       ) - base[pc], cycle_count - start, (refi - 1) >> 1, 2, 2);
      apb_read(PHC_R_STATUS, status);
      check(status[6], $sformatf("%s: STATUS %h with the flag high", label, status));

      #($urandom_range(2500));
      temp_hot = 1'b0;
      repeat (4) @(posedge clk);
      for (int pc = 0; pc < 2; pc++) base[pc] = sched_dev_count(pc, kind);
      start = cycle_count;
      repeat (cool_cycles) @(posedge clk);
      for (int pc = 0; pc < 2; pc++)
      sched_rate_check($sformatf("%s cool window %0d PC%0d", label, w, pc), sched_dev_count(pc, kind
                       ) - base[pc], cycle_count - start, refi - 1, 2, 2);
      apb_read(PHC_R_STATUS, status);
      check(!status[6], $sformatf("%s: STATUS %h with the flag low", label, status));
    end
    stop_generator();
    wait_idle();
  endtask

  task automatic test_ref_temp_mid_window();
    traffic.random_windows(4, 32'h1_0000);
    backpressure(10, 90);
    sched_temp_phase("temp_mid_window per-bank", 1'b0, 3);

    // all-bank at point 2, whose shorter interval gives more ticks per window
    switch_point(2);
    sched_temp_phase("temp_mid_window all-bank", 1'b1, 3);
  endtask

  task automatic test_wtr_after_refresh();
    int iterations = 0;
    backpressure(0, 100);
    while (iterations < 160) begin
      int seen[2] = sched_refpb_seen;
      int pc = $urandom_range(1);
      int bank;
      int row = $urandom_range(32767);
      int col = $urandom_range(15);
      phc_axi_burst write;
      phc_axi_burst neighbour;
      phc_axi_burst readback;
      int waited = 0;
      while (sched_refpb_seen[pc] == seen[pc] && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      check(waited < 2000, $sformatf("wtr_after_refresh: no REFpb on PC%0d for 2000 cycles", pc));

      // the bank of the newest REFpb
      bank = 0;
      for (int b = 1; b < 16; b++)
      if (sched_last_refpb[pc][b] > sched_last_refpb[pc][bank]) bank = b;
      write =
          unit_burst(1'b1, 8'($urandom_range(15)), mode0_addr(pc, bank / 4, bank % 4, row, col));
      neighbour = unit_burst(1'b0, 8'(16 + $urandom_range(15)),
                             mode0_addr(pc, bank / 4, bank % 4, row, (col + 1) % 16));
      master.queue_write(write);
      master.queue_read(neighbour);
      await(write);
      readback = unit_burst(1'b0, 8'(32 + $urandom_range(15)), write.addr);
      master.queue_read(readback);
      await(readback);
      await(neighbour);
      check(!readback.bad, "wtr_after_refresh: read-back after B returned other data");
      iterations++;
    end
    wait_idle();
    $display("wtr_after_refresh: %0d write-to-read turnarounds into a bank just refreshed",
             sched_wtr_cases);
    check(sched_wtr_cases >= 20, $sformatf(
          "wtr_after_refresh: only %0d write-to-read turnarounds after a REFpb", sched_wtr_cases));
  endtask

  // The read-back is linked to its write. The oldest read linked to a queued write ends the read
  // batch at once, whatever the minimum batch and watermarks, so the read waits only for that
  // write and its own access, plus one refresh claim. The age cap is set to its largest value
  // so that it cannot hide a stuck batch.
  task automatic test_write_b_readback_minbatch();
    int settings[3][3] = '{'{24, 4, 8}, '{8, 1, 1}, '{32, 31, 63}};
    backpressure(0, 100);
    foreach (settings[s]) begin
      phc_dev_pkg::phc_timing_t t;
      int bound;
      int worst = 0;
      string label = $sformatf(
          "write_b_readback_minbatch high %0d low %0d min %0d",
          settings[s][0],
          settings[s][1],
          settings[s][2]
      );
      sched_batching(settings[s][0], settings[s][1], settings[s][2], 4095);
      t = sched_table();
      bound = sched_claim_cycles(t, 1'b0) + 3 * (t.wl + 2 + t.wr + t.rp + t.rcd_wr) + t.wl + 2 +
          t.wtr_l + t.rp + t.rcd_rd + t.rl + 2 + 40;
      for (int i = 0; i < 40; i++) begin
        int pc = $urandom_range(1);
        int bg = $urandom_range(3);
        int ba = $urandom_range(3);
        int row = $urandom_range(32767);
        phc_axi_burst write = unit_burst(
            1'b1, 8'($urandom_range(7)), mode0_addr(pc, bg, ba, row, $urandom_range(15))
        );
        phc_axi_burst read;

        // a few writes below the low watermark elsewhere
        if (i % 4 == 1)
          for (int k = 0; k < 2; k++)
          master.queue_write(
              unit_burst(
              1'b1, 8'(8 + k), mode0_addr(pc, bg, ba ^ 1, $urandom_range(32767), $urandom_range(15))
              ));
        master.queue_write(write);
        await(write);
        read = unit_burst(1'b0, 8'(16 + $urandom_range(7)), write.addr);
        master.queue_read(read);
        sched_read_wait(read, bound, label, worst);
        repeat ($urandom_range(40)) @(posedge clk);
      end
      wait_idle();
      $display("%s: longest read-back %0d cycles, bound %0d", label, worst, bound);
    end
  endtask

  // Read bound under a write flood. The read passes the age cap CAP cycles after it is queued
  // and switches the batch back to reads once the write batch has made its minimum of MIN
  // column commands, each at most a row miss (WL + 2 + tWR + tRP + tRCDWR). Its own access then
  // waits for older hits to its bank (at most one write queue of 32 at tCCD_L), the write to
  // read turnaround, tRP, tRCDRD and RL, and at most one refresh claim. 40 cycles cover the
  // front end and the return path.
  function automatic int sched_flood_bound(phc_dev_pkg::phc_timing_t t, int cap, int min_batch);
    return cap + min_batch * (t.wl + 2 + t.wr + t.rp + t.rcd_wr) + 32 * t.ccd_l + t.wl + 2 +
        t.wtr_l + t.wl + 2 + t.wr + t.rp + t.rcd_rd + t.rl + 2 + sched_claim_cycles(t, 1'b0) + 40;
  endfunction

  task automatic sched_flood_writes(int depth);
    phc_axi_burst live[$];
    sched_streams++;
    while (!sched_stream_stop) begin
      while (live.size() != 0 && live[0].done) void'(live.pop_front());
      if (live.size() < depth) begin
        phc_axi_burst burst = new;
        burst.init(1'b1, 8'($urandom_range(7)), traffic.pick_address() & ~32'hff, 4, 3'd6,
                   BURST_INCR);
        master.queue_write(burst);
        live.push_back(burst);
      end else @(posedge clk);
    end
    sched_streams--;
  endtask

  task automatic test_write_flood_read();
    int settings[3][2] = '{'{96, 8}, '{32, 1}, '{300, 16}};
    traffic.random_windows(2, 32'h1_0000);
    backpressure(0, 100);
    foreach (settings[s]) begin
      int bound;
      int worst = 0;
      string label = $sformatf("write_flood_read cap %0d min %0d", settings[s][0], settings[s][1]);
      sched_batching(24, 8, settings[s][1], settings[s][0]);
      bound = sched_flood_bound(sched_table(), settings[s][0], settings[s][1]);
      sched_stream_stop = 1'b0;
      fork
        sched_flood_writes(12);
      join_none
      repeat (500) @(posedge clk);
      for (int i = 0; i < 30; i++) begin
        phc_axi_burst read = unit_burst(1'b0, 8'h80, traffic.pick_address());
        master.queue_read(read);
        sched_read_wait(read, bound, label, worst);
        repeat ($urandom_range(300, 50)) @(posedge clk);
      end
      sched_stream_end();
      wait_idle();
      $display("%s: longest read %0d cycles, bound %0d", label, worst, bound);
    end
  endtask

  // A promoted miss waits for the hits queued before it (the stream depth at tCCD_L), the close
  // after the last of them, tRP, tRCDRD and RL, plus one refresh claim and 40 cycles of front
  // end and return path.
  task automatic test_promoted_miss();
    int worst = 0;
    int depth = 16;
    phc_dev_pkg::phc_timing_t t = sched_table();
    int cap = int'(PHC_CFG_RST_AGE_CAP);
    int bound = cap + depth * t.ccd_l + sched_closing(
        t
    ) + t.rp + t.rcd_rd + t.rl + 2 + sched_claim_cycles(
        t, 1'b0
    ) + 40;
    backpressure(0, 100);
    for (int i = 0; i < 16; i++) begin
      int pc = $urandom_range(1);
      int bg = $urandom_range(3);
      int ba = $urandom_range(3);
      int hit_row = $urandom_range(32767);
      phc_axi_burst miss;
      sched_stream_start(1'b0, 8'd5, pc, bg, ba, hit_row, depth, 0);
      repeat ($urandom_range(300, 100)) @(posedge clk);
      miss = unit_burst(
          1'b0,
          8'd9,
          mode0_addr(
              pc, bg, ba, hit_row ^ (1 + $urandom_range(100)), $urandom_range(15))
      );
      master.queue_read(miss);
      sched_read_wait(miss, bound, "promoted_miss", worst);
      repeat ($urandom_range(200, 50)) @(posedge clk);
      sched_stream_end();
      wait_idle();
    end
    $display("promoted_miss: longest miss %0d cycles, bound %0d", worst, bound);
  endtask

  // The read passes the age cap, the write batch ends after one column command, and the read's
  // PRE waits only for writes queued before it (a write queue of 32 at tCCD_L) and their
  // recovery. Then tRP, tRCDRD, RL, one refresh claim and 40 cycles of front end and return path.
  task automatic test_promoted_read_write_stream();
    int worst = 0;
    int cap = int'(PHC_CFG_RST_AGE_CAP);
    phc_dev_pkg::phc_timing_t t;
    int bound;
    backpressure(0, 100);
    sched_batching(24, 1, 1, cap);
    t = sched_table();
    bound = cap + (t.wl + 2 + t.wr + t.rp + t.rcd_wr) + 32 * t.ccd_l + t.wl + 2 + t.wr + t.rp +
        t.rcd_rd + t.rl + 2 + sched_claim_cycles(t, 1'b0) + 40;
    for (int i = 0; i < 12; i++) begin
      int pc = $urandom_range(1);
      int bg = $urandom_range(3);
      int ba = $urandom_range(3);
      int row = $urandom_range(32766);
      phc_axi_burst read;
      phc_axi_burst check_reads[$];
      sched_stream_start(1'b1, 8'(i % 4), pc, bg, ba, row, 12, $urandom_range(3));
      repeat ($urandom_range(200, 50)) @(posedge clk);
      read = unit_burst(1'b0, 8'd20, mode0_addr(pc, bg, ba, row + 1, $urandom_range(15)));
      master.queue_read(read);
      sched_read_wait(read, bound, "promoted_read_write_stream", worst);
      repeat ($urandom_range(100, 20)) @(posedge clk);
      sched_stream_end();
      wait_idle();

      // the stream's data is in place
      for (int col = 0; col < 16; col++)
      master.queue_read(unit_burst(1'b0, 8'd21, mode0_addr(pc, bg, ba, row, col)));
      wait_idle();
    end
    $display("promoted_read_write_stream: longest read %0d cycles, bound %0d", worst, bound);
  endtask

  // The lone write passes the age cap, and the read batch then ends after its minimum of MIN
  // column commands, each at most a row miss (RL + 2 turnaround plus tRP and tRCDRD bounded by
  // the closing time). The linked read follows its write. One refresh claim and 40 cycles of
  // front end and return path are added.
  task automatic test_write_starve_turnaround();
    int worst = 0;
    phc_dev_pkg::phc_timing_t t = sched_table();
    int cap = int'(PHC_CFG_RST_AGE_CAP);
    int min_batch = int'(PHC_CFG_RST_MIN_BATCH);
    int bound = cap + min_batch * (sched_closing(
        t
    ) + t.rp + t.rcd_rd) + t.rtw + t.rp + t.rcd_wr + t.wl + 2 + t.wtr_l + t.rcd_rd + t.rl + 2 +
        32 * t.ccd_l + sched_claim_cycles(
        t, 1'b0
    ) + 40;
    int row = $urandom_range(32767);
    backpressure(0, 100);
    for (int pc = 0; pc < 2; pc++)
      for (int b = 1; b < 4; b++)
        sched_stream_start(1'b0, 8'(40 + 4 * pc + b), pc, b, 1, row, 8, 0);
    repeat (300) @(posedge clk);
    for (int i = 0; i < 16; i++) begin
      int pc = $urandom_range(1);
      phc_axi_burst write = unit_burst(
          1'b1,
          8'd1,
          mode0_addr(
              pc, 0, $urandom_range(3), $urandom_range(32767), $urandom_range(15))
      );
      phc_axi_burst read;
      master.queue_write(write);
      await(write);
      read = unit_burst(1'b0, 8'd2, write.addr);
      master.queue_read(read);
      sched_read_wait(read, bound, "write_starve_turnaround", worst);
      repeat ($urandom_range(200, 20)) @(posedge clk);
    end
    sched_stream_end();
    wait_idle();
    $display("write_starve_turnaround: longest linked read %0d cycles, bound %0d", worst, bound);
  endtask

  // write batches that begin on pc after from and before to
  function automatic int sched_write_batches(int pc, longint from, longint to);
    int count = 0;
    bit last_write = 1'b0;
    foreach (sched_log[i]) begin
      sched_event_t e = sched_log[i];
      bit write;
      if (e.pc != pc || e.kind < SCHED_COL) continue;
      write = e.kind >= SCHED_COL + int'(PHC_COL_WR);
      if (write && !last_write && e.cycle > from && e.cycle < to) count++;
      last_write = write;
    end
    return count;
  endfunction

  // The oldest read misses in bank group 0 while the write queue stays above the high watermark
  // with writes to that bank group, and younger reads stream to the other bank groups. With a
  // minimum batch of one or zero, a younger read in another bank group is preferred after each
  // write batch and could take every column command of a read batch. Past the age cap the read may
  // see the rest of the current batch and one write batch, so at most one write batch may begin
  // after the cap, taken from the AR handshake with 16 cycles of front end.
  task automatic test_promoted_read_bg_stream();
    int cap = int'(PHC_CFG_RST_AGE_CAP);
    int most = 0;
    backpressure(0, 100);
    for (int i = 0; i < 8; i++) begin
      int pc = $urandom_range(1);
      int ba = $urandom_range(3);
      int row = $urandom_range(32766);
      int bank = sched_bank(0, ba);
      longint from;
      longint issued = SCHED_NONE;
      int batches;
      phc_axi_burst read;

      if (i % 4 == 0) sched_batching(4, 0, (i < 4) ? 1 : 0, cap);
      sched_log.delete();
      sched_log_on = 1'b1;
      sched_stream_start(1'b1, 8'(i % 4), pc, 0, (ba + 1) % 4, row, 32, 0);
      repeat (300) @(posedge clk);
      read = unit_burst(1'b0, 8'd20, mode0_addr(pc, 0, ba, row + 1, $urandom_range(15)));
      master.queue_read(read);
      for (int bg = 1; bg < 4; bg++)
        sched_stream_start(1'b0, 8'(24 + bg), pc, bg, $urandom_range(3), row, 6, 0);
      repeat (3000) @(posedge clk);
      sched_stream_end();
      await(read);
      wait_idle();
      sched_log_on = 1'b0;

      foreach (sched_log[j]) begin
        sched_event_t e = sched_log[j];
        if (e.pc == pc && e.bank == bank && e.cycle > read.hs_time &&
            (e.kind == SCHED_COL + int'(PHC_COL_RD) || e.kind == SCHED_COL + int'(PHC_COL_RDA))) begin
          issued = e.cycle;
          break;
        end
      end
      from = read.hs_time + 64'(cap) + 16;
      batches = sched_write_batches(pc, from, issued);
      if (batches > most) most = batches;
      check(issued != SCHED_NONE && !read.bad, $sformatf(
            "promoted_read_bg_stream: %s not read back from bank %0d", read.describe(), bank));
      check(batches <= 1, $sformatf(
            "promoted_read_bg_stream: %0d write batches began between cycle %0d and the RD at %0d",
            batches, from, issued));
    end
    $display("promoted_read_bg_stream: at most %0d write batches past the age cap", most);
  endtask

  task automatic test_ref_hot_max_wait();
    int settings[4][2] = '{'{1, 0}, '{1, 1}, '{8, 0}, '{8, 1}};
    phc_dev_pkg::phc_timing_t t = sched_table();

    // largest REFWAIT the per-bank constraint allows
    int refwait = ((t.refi_pb - 1) >> 1) - 2 - sched_closing(t) - ((t.rp > 2) ? t.rp : 2) - t.rrefd;
    table_write(int'(point), PHC_TF_REFWAIT, refwait);
    fit_table_srx(int'(point), int'(PHC_REF_PER_BANK), 1, 0);
    traffic.random_windows(4, 32'h1_0000);
    traffic.add_window($urandom & 32'h3fff_f800, 32'h800);
    backpressure(0, 100);
    temp_hot = 1'b1;
    foreach (settings[s]) begin
      int postpone = settings[s][0];
      int pull_in = (postpone == 1) ? 0 : 4;
      string label = $sformatf(
          "ref_hot_max_wait REFWAIT %0d P %0d order %0d", refwait, postpone, settings[s][1]
      );
      if (postpone == 1) sched_load(int'(PHC_REF_PER_BANK), settings[s][1], 1, 0, 1, 1, 0);
      else sched_load(int'(PHC_REF_PER_BANK), settings[s][1], 8, 4, 1, 6, 1);
      if (postpone == 1) check_rules(label, int'(PHC_REF_PER_BANK), 1, 0, 1'b0);
      else check_rules(label, int'(PHC_REF_PER_BANK), 8, 4, 1'b0, 1, 6, 1);
      sched_poll_start(4);
      start_generator(16, 0);
      repeat (6000) @(posedge clk);
      stop_generator();
      wait_idle();
      sched_poll_end();
      sched_debt_bounds(label, postpone, pull_in);
    end
  endtask

  // counters of two loads in mode off bracket the window, so both counts are final
  task automatic sched_off_load();
    sched_load(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
  endtask

  task automatic test_ref_rounding();
    int settings[2][3] = '{'{1, 0, 1}, '{8, 4, 1}};
    traffic.random_windows(4, 32'h1_0000);
    backpressure(10, 90);
    fit_table_srx(2, int'(PHC_REF_PER_BANK), 1, 0);
    switch_point(2);
    foreach (settings[s]) begin
      bit [31:0] first[2][5];
      bit [31:0] last[2][5];
      int dev_first[2];
      int postpone = settings[s][0];
      int pull_in = settings[s][1];
      longint start_ps;
      longint end_ps;
      longint start_cycle;
      phc_dev_pkg::phc_timing_t t;
      string label = $sformatf("ref_rounding P %0d pull-in %0d", postpone, pull_in);

      sched_off_load();
      sched_counters(first);
      for (int pc = 0; pc < 2; pc++) dev_first[pc] = sched_dev_count(pc, PHC_ROW_REFPB);
      sched_load(int'(PHC_REF_PER_BANK), settings[s][2], postpone, pull_in, 1, 1, 0);
      check_rules(label, int'(PHC_REF_PER_BANK), postpone, pull_in, 1'b0, 1, 1, 0);
      t = sched_table();
      start_ps = $time;
      start_cycle = cycle_count;
      sched_traffic(30000, 8, 4);
      end_ps = $time;
      sched_off_load();
      sched_counters(last);
      for (int pc = 0; pc < 2; pc++) begin
        int done = int'(last[pc][1] - first[pc][1]);
        int dev_done = sched_dev_count(pc, PHC_ROW_REFPB) - dev_first[pc];
        int required = int'((end_ps - start_ps) / phc_dev_pkg::REFI_PB_PS) - postpone - 1;
        int most = int'((cycle_count - start_cycle) / 64'(t.refi_pb - 1)) + pull_in + 1;
        $display("%s PC%0d: REFPB counter %0d, device %0d, required by time %0d, at most %0d",
                 label, pc, done, dev_done, required, most);
        check(done == dev_done, $sformatf(
              "%s PC%0d: REFPB counter %0d, device model saw %0d", label, pc, done, dev_done));
        check(dev_done >= required && dev_done <= most, $sformatf(
              "%s PC%0d: %0d REFpb in %0d ns with tREFIpb %0d cycles, expected %0d..%0d",
              label,
              pc,
              dev_done,
              (end_ps - start_ps) / 1000,
              t.refi_pb,
              required,
              most
              ));
      end
    end
  endtask

  task automatic test_idle_first_trfcpb();
    traffic.random_windows(4, 32'h1_0000);
    backpressure(0, 100);
    table_write(1, PHC_TF_RFCPB, 67);
    fit_table_srx(1, int'(PHC_REF_PER_BANK), 1, 0);
    temp_hot = 1'b1;
    set_refresh(int'(PHC_REF_PER_BANK), 1, 1, 0, 1, 1, 0);
    dev_refresh_cfg(int'(PHC_REF_PER_BANK), 1);
    switch_point(1);
    check(sched_table().rfc_pb == 67, "idle_first_trfcpb: table of point 1 not in force");
    check_rules("idle_first_trfcpb", int'(PHC_REF_PER_BANK), 1, 0, 1'b0, 1, 1, 0);
    sched_poll_start(1);
    start_generator(16, 0);
    repeat (8000) @(posedge clk);
    stop_generator();
    wait_idle();
    sched_poll_end();
    sched_debt_bounds("idle_first_trfcpb", 1, 0);
  endtask

  // counts of one log: refresh closes followed by their REF
  function automatic int sched_closes_before_ref(int pc, bit all_bank);
    int found = 0;
    foreach (sched_log[i]) begin
      sched_event_t e = sched_log[i];
      if (e.pc != pc || e.kind >= SCHED_COL) continue;
      if (all_bank ? e.kind == int'(PHC_ROW_PREA) : e.kind == int'(PHC_ROW_PRE)) begin
        for (int j = i + 1; j < sched_log.size(); j++) begin
          sched_event_t n = sched_log[j];
          if (n.pc != pc || n.kind >= SCHED_COL) continue;
          if (!all_bank && n.kind != int'(PHC_ROW_PREA) && n.kind != int'(PHC_ROW_REFAB) &&
              n.bank != e.bank)
            continue;
          if (n.kind == (all_bank ? int'(PHC_ROW_REFAB) : int'(PHC_ROW_REFPB))) found++;
          break;
        end
      end
    end
    return found;
  endfunction

  // Checks per window, both pseudo-channels:
  //   REFAB and REFPB equal the device model's counts of those commands.
  //   FORCE equals the PREA commands followed by a REFab in all-bank mode, and is at most the PRE
  //   commands followed by a REFpb of their bank in per-bank mode.
  //   PULLIN is zero with a pull-in bound of zero, else at most the REF count, and above zero
  //   after an idle stretch.
  //   CONT is zero with continuous mode disabled, else at most the REF count plus one, and above
  //   zero in the window whose enable threshold is one.
  task automatic test_refresh_counters_match();
    // mode, order, P, pull-in, continuous enable, on, off, traffic (0 hits, 1 heavy, 2 light)
    int settings[6][8] = '{
        '{1, 0, 1, 0, 0, 1, 0, 0},
        '{1, 0, 4, 4, 1, 2, 0, 2},
        '{2, 0, 1, 0, 0, 1, 0, 0},
        '{2, 1, 2, 0, 1, 1, 0, 1},
        '{2, 1, 8, 4, 1, 6, 1, 2},
        '{0, 1, 8, 4, 1, 6, 1, 1}
    };
    backpressure(0, 100);
    fit_table_srx(int'(point), int'(PHC_REF_PER_BANK), 1, 0);
    foreach (settings[s]) begin
      bit [31:0] first[2][5];
      bit [31:0] last[2][5];
      int dev_first[2][2];
      int mode = settings[s][0];
      bit all_bank = (mode == int'(PHC_REF_ALL_BANK));
      string label = $sformatf(
          "refresh_counters_match mode %0d order %0d P %0d pull-in %0d cont %0d",
          mode,
          settings[s][1],
          settings[s][2],
          settings[s][3],
          settings[s][4]
      );
      sched_off_load();
      sched_counters(first);
      for (int pc = 0; pc < 2; pc++) begin
        dev_first[pc][0] = sched_dev_count(pc, PHC_ROW_REFAB);
        dev_first[pc][1] = sched_dev_count(pc, PHC_ROW_REFPB);
      end
      sched_log.delete();
      sched_log_on = 1'b1;
      sched_load(mode, settings[s][1], settings[s][2], settings[s][3], settings[s][4],
                 settings[s][5], settings[s][6]);
      check_rules(label, mode, settings[s][2], settings[s][3], 1'b0, settings[s][4],
                  settings[s][5], settings[s][6]);
      case (settings[s][7])
        0: begin
          traffic.clear_windows();
          traffic.add_window($urandom & 32'h3fff_f800, 32'h800);
          sched_traffic(7000, 16, 0);
        end
        1: begin
          traffic.random_windows(4, 32'h1_0000);
          sched_traffic(7000, 16, 0);
        end
        default: begin
          traffic.random_windows(4, 32'h1_0000);
          sched_traffic(5000, 2, 60);
          repeat (3000) @(posedge clk);
        end
      endcase
      sched_off_load();
      sched_log_on = 1'b0;
      sched_counters(last);
      for (int pc = 0; pc < 2; pc++) begin
        int refab = int'(last[pc][0] - first[pc][0]);
        int refpb = int'(last[pc][1] - first[pc][1]);
        int force_count = int'(last[pc][2] - first[pc][2]);
        int pullin = int'(last[pc][3] - first[pc][3]);
        int cont = int'(last[pc][4] - first[pc][4]);
        int dev_refab = sched_dev_count(pc, PHC_ROW_REFAB) - dev_first[pc][0];
        int dev_refpb = sched_dev_count(pc, PHC_ROW_REFPB) - dev_first[pc][1];
        int closes = sched_closes_before_ref(pc, all_bank);
        int refs = refab + refpb;
        $display(
            "%s PC%0d: REFAB %0d (device %0d) REFPB %0d (device %0d) FORCE %0d (closes before REF %0d) PULLIN %0d CONT %0d",
            label, pc, refab, dev_refab, refpb, dev_refpb, force_count, closes, pullin, cont);
        check(refab == dev_refab && refpb == dev_refpb, $sformatf(
              "%s PC%0d: REFAB %0d REFPB %0d, device model %0d and %0d",
              label,
              pc,
              refab,
              refpb,
              dev_refab,
              dev_refpb
              ));
        if (mode == int'(PHC_REF_OFF))
          check(refs == 0 && force_count == 0 && pullin == 0 && cont == 0, $sformatf(
                "%s PC%0d: counters moved with refresh off", label, pc));
        if (all_bank)
          check(force_count == closes, $sformatf(
                "%s PC%0d: FORCE %0d, PREA followed by REFab %0d", label, pc, force_count, closes));
        else
          check(force_count <= closes, $sformatf(
                "%s PC%0d: FORCE %0d, PRE followed by REFpb of the bank %0d",
                label,
                pc,
                force_count,
                closes
                ));
        if (all_bank && settings[s][7] == 0)
          check(force_count > 0, $sformatf("%s PC%0d: no forced close under row hits", label, pc));
        if (settings[s][3] == 0)
          check(pullin == 0, $sformatf(
                "%s PC%0d: PULLIN %0d with pull-in bound 0", label, pc, pullin));
        else
          check(pullin <= refs && (settings[s][7] != 2 || pullin > 0), $sformatf(
                "%s PC%0d: PULLIN %0d with %0d REF", label, pc, pullin, refs));
        if (settings[s][4] == 0)
          check(cont == 0, $sformatf("%s PC%0d: CONT %0d with continuous mode off", label, pc, cont
                ));
        else
          check(cont <= refs + 1 && (settings[s][5] != 1 || cont > 0), $sformatf(
                "%s PC%0d: CONT %0d with %0d REF", label, pc, cont, refs));
      end
    end
  endtask

  // units and commands seen at the ports
  typedef struct {
    int pc;
    int bank;
    int row;
    int col;
    bit write;
    longint accept;
    longint posted;
    longint insert_by;
    longint issue;
  } track_unit_t;

  typedef struct {
    longint cycle;
    int kind;
    int bank;
  } track_cmd_t;

  typedef struct {
    longint start;
    longint sure_end;
    longint maybe_end;
  } track_span_t;

  localparam longint TRACK_NEVER = 64'sh3fff_ffff_ffff_ffff;

  bit track_on;
  longint track_cycle;
  longint track_start;
  longint track_end;
  track_unit_t track_unit[$];
  int track_waiting[bit [24:0]][$];
  int track_bank_unit[2][16][$];
  track_cmd_t track_row[2][$];
  track_cmd_t track_col[2][$];
  track_cmd_t track_ref[2][$];
  track_span_t track_span[2][16][$];
  int track_open_row[2][16];
  longint track_open_at[2][16];
  longint track_open_seed[2][16];
  int track_unmatched;
  int track_ambiguous;

  // write bursts between AW and their last W beat, then until B
  phc_axi_burst track_aw[$];
  int track_aw_seq[$];
  int track_w_sent;
  int track_b_seq[$];
  int track_burst_units[int][$];
  int track_seq;

  initial begin
    foreach (track_open_at[pc, b]) track_open_at[pc][b] = TRACK_NEVER;
  end

  always @(posedge clk) track_step();

  function automatic void track_map(bit [23:0] unit, output int pc, output int bank, output int row,
                                    output int col);
    bit [14:0] unit_row = unit[23:9];
    bit unit_pc = unit[0];
    bit [1:0] bg = unit[2:1];
    bit [1:0] ba = sb.mem.map_mode ? unit[4:3] : unit[8:7];
    bit [3:0] unit_col = sb.mem.map_mode ? unit[8:5] : unit[6:3];
    unit_pc = unit_pc ^ (^(unit_row & sb.mem.hash_mask[0]));
    bg[0] = bg[0] ^ (^(unit_row & sb.mem.hash_mask[1]));
    bg[1] = bg[1] ^ (^(unit_row & sb.mem.hash_mask[2]));
    ba[0] = ba[0] ^ (^(unit_row & sb.mem.hash_mask[3]));
    ba[1] = ba[1] ^ (^(unit_row & sb.mem.hash_mask[4]));
    pc = int'(unit_pc);
    bank = int'({bg, ba});
    row = int'(unit_row);
    col = int'(unit_col);
  endfunction

  function automatic bit [24:0] track_key(bit write, int pc, int bank, int row, int col);
    return {write, 1'(pc), 4'(bank), 15'(row), 4'(col)};
  endfunction

  function automatic int track_add(bit [23:0] unit, bit write);
    track_unit_t u;
    int index = track_unit.size();
    track_map(unit, u.pc, u.bank, u.row, u.col);
    u.write = write;
    u.accept = track_cycle;
    u.posted = TRACK_NEVER;
    u.insert_by = TRACK_NEVER;
    u.issue = TRACK_NEVER;
    track_unit.push_back(u);
    track_waiting[track_key(write, u.pc, u.bank, u.row, u.col)].push_back(index);
    track_bank_unit[u.pc][u.bank].push_back(index);
    return index;
  endfunction

  function automatic void track_step();
    track_cycle++;
    if (rst_n !== 1'b1) begin
      for (int pc = 0; pc < 2; pc++) begin
        track_ref[pc].delete();
        for (int b = 0; b < 16; b++) track_open_at[pc][b] = TRACK_NEVER;
      end
      return;
    end

    // row commands, bank state and refresh record
    for (int pc = 0; pc < 2; pc++) begin
      int kind;
      int bank;
      if (row_valid[pc] !== 1'b1) continue;
      kind = int'(row_type[pc*4+:4]);
      bank = int'({row_bg[pc*2+:2], row_ba[pc*2+:2]});
      if (kind == int'(PHC_ROW_ACT)) begin
        track_open_row[pc][bank] = int'(row_addr[pc*15+:15]);
        track_open_at[pc][bank]  = track_cycle;
      end
      if (kind == int'(PHC_ROW_PRE)) track_open_at[pc][bank] = TRACK_NEVER;
      if (kind == int'(PHC_ROW_PREA))
        for (int b = 0; b < 16; b++) track_open_at[pc][b] = TRACK_NEVER;
      if (kind == int'(PHC_ROW_REFPB) || kind == int'(PHC_ROW_REFAB))
        track_ref[pc].push_back('{track_cycle, kind, bank});
      if (track_on) track_row[pc].push_back('{track_cycle, kind, bank});
    end

    // column commands close their unit
    for (int pc = 0; pc < 2; pc++) begin
      int kind;
      int bank;
      bit write;
      bit [24:0] key;
      if (col_valid[pc] !== 1'b1) continue;
      kind  = int'(col_type[pc*2+:2]);
      bank  = int'({col_bg[pc*2+:2], col_ba[pc*2+:2]});
      write = (kind == int'(PHC_COL_WR) || kind == int'(PHC_COL_WRA));
      if (kind == int'(PHC_COL_RDA) || kind == int'(PHC_COL_WRA)) track_open_at[pc][bank] = TRACK_NEVER;
      if (!track_on) continue;
      track_col[pc].push_back('{track_cycle, kind, bank});
      key = track_key(write, pc, bank, track_open_row[pc][bank], int'(col_addr[pc*4+:4]));
      if (!track_waiting.exists(key) || track_waiting[key].size() == 0) track_unmatched++;
      else begin
        if (track_waiting[key].size() > 1) track_ambiguous++;
        track_unit[track_waiting[key].pop_front()].issue = track_cycle;
      end
    end
    if (!track_on) return;

    // write address, data and response
    if (axi.awvalid && axi.awready) begin
      phc_axi_burst burst = new;
      burst.init(1'b0, axi.awid, axi.awaddr, int'(axi.awlen) + 1, axi.awsize, axi.awburst);
      track_aw.push_back(burst);
      track_aw_seq.push_back(track_seq);
      track_seq++;
    end
    if (axi.wvalid && axi.wready) begin
      if (track_aw.size() == 0) track_unmatched++;
      else begin
        phc_axi_burst burst = track_aw[0];
        int seq = track_aw_seq[0];
        if (!burst.decerr) track_burst_units[seq].push_back(track_add(burst.unit_of(track_w_sent), 1'b1));
        track_w_sent++;
        if (track_w_sent == burst.beats) begin
          void'(track_aw.pop_front());
          void'(track_aw_seq.pop_front());
          track_b_seq.push_back(seq);
          track_w_sent = 0;
        end
      end
    end
    if (axi.bvalid && axi.bready) begin
      if (track_b_seq.size() == 0) track_unmatched++;
      else begin
        int seq = track_b_seq.pop_front();
        if (track_burst_units.exists(seq)) begin
          int units[$] = track_burst_units[seq];
          foreach (units[i]) track_unit[units[i]].posted = track_cycle;
          track_burst_units.delete(seq);
        end
      end
    end

    // read address
    if (axi.arvalid && axi.arready) begin
      phc_axi_burst burst = new;
      burst.init(1'b0, axi.arid, axi.araddr, int'(axi.arlen) + 1, axi.arsize, axi.arburst);
      if (!burst.decerr) for (int i = 0; i < burst.beats; i++) void'(track_add(burst.unit_of(i), 1'b0));
    end
  endfunction

  // start from an idle port, so no unit is between handshake and column command
  task automatic track_begin();
    track_unit.delete();
    track_waiting.delete();
    for (int pc = 0; pc < 2; pc++) begin
      track_row[pc].delete();
      track_col[pc].delete();
      for (int b = 0; b < 16; b++) begin
        track_bank_unit[pc][b].delete();
        track_span[pc][b].delete();
      end
    end
    track_aw.delete();
    track_aw_seq.delete();
    track_b_seq.delete();
    track_burst_units.delete();
    track_w_sent = 0;
    track_unmatched = 0;
    track_ambiguous = 0;
    @(posedge clk);
    #1;
    track_open_seed = track_open_at;
    track_start = track_cycle;
    track_on = 1'b1;
  endtask

  // writes may wait in their queue after their B handshake
  task automatic track_drain(int limit);
    int open = 0;
    int waited = 0;
    while (waited < limit) begin
      while (open < track_unit.size() && track_unit[open].issue != TRACK_NEVER) open++;
      if (open == track_unit.size()) break;
      @(posedge clk);
      waited++;
    end
  endtask

  // A unit is in its queue at the latest from the B handshake of its burst (writes), and no later
  // than the pick of any unit of the same direction and channel accepted after it, because the
  // front end emits units in acceptance order. It leaves at the pick before its column command.
  task automatic track_finish(phc_dev_pkg::phc_timing_t t);
    longint latest[2][2] = '{'{TRACK_NEVER, TRACK_NEVER}, '{TRACK_NEVER, TRACK_NEVER}};
    longint closing = 64'(sched_closing(t));
    track_on  = 1'b0;
    track_end = track_cycle;
    for (int i = track_unit.size() - 1; i >= 0; i--) begin
      track_unit_t u = track_unit[i];
      int dir = int'(u.write);
      if (u.issue != TRACK_NEVER && u.issue - 1 < latest[u.pc][dir]) latest[u.pc][dir] = u.issue - 1;
      track_unit[i].insert_by = (u.posted < latest[u.pc][dir]) ? u.posted : latest[u.pc][dir];
    end

    // open spans per bank, surely open up to the closing command and possibly until its precharge
    for (int pc = 0; pc < 2; pc++) begin
      longint open_at[16] = track_open_seed[pc];
      int r = 0;
      int c = 0;
      while (r < track_row[pc].size() || c < track_col[pc].size()) begin
        bit take_row = (c == track_col[pc].size()) ||
            (r < track_row[pc].size() && track_row[pc][r].cycle <= track_col[pc][c].cycle);
        track_cmd_t e = take_row ? track_row[pc][r] : track_col[pc][c];
        if (take_row) begin
          r++;
          if (e.kind == int'(PHC_ROW_ACT)) open_at[e.bank] = e.cycle;
          for (int b = 0; b < 16; b++)
          if (open_at[b] != TRACK_NEVER && ((e.kind == int'(PHC_ROW_PRE) && b == e.bank) ||
                                            e.kind == int'(PHC_ROW_PREA))) begin
            track_span[pc][b].push_back('{open_at[b], e.cycle - 1, e.cycle});
            open_at[b] = TRACK_NEVER;
          end
        end else begin
          c++;
          if ((e.kind == int'(PHC_COL_RDA) || e.kind == int'(PHC_COL_WRA)) && open_at[e.bank] != TRACK_NEVER)
          begin
            track_span[pc][e.bank].push_back('{open_at[e.bank], e.cycle - 1, e.cycle + closing + 1});
            open_at[e.bank] = TRACK_NEVER;
          end
        end
      end
      for (int b = 0; b < 16; b++)
      if (open_at[b] != TRACK_NEVER) track_span[pc][b].push_back('{open_at[b], TRACK_NEVER, TRACK_NEVER});
    end
    check(track_unmatched == 0 && track_ambiguous == 0, $sformatf(
          "port tracking: %0d commands or handshakes without a unit, %0d ambiguous matches",
          track_unmatched,
          track_ambiguous
          ));
    foreach (track_unit[i])
    if (track_unit[i].issue == TRACK_NEVER) begin
      fail($sformatf("port tracking: unit %0d (PC%0d bank %0d) never took a column command", i,
                     track_unit[i].pc, track_unit[i].bank));
      break;
    end
  endtask

  // closed and without a unit that may be queued, over the whole window
  function automatic bit track_idle(int pc, int bank, longint from, longint to);
    foreach (track_span[pc][bank][i])
    if (track_span[pc][bank][i].start <= to && track_span[pc][bank][i].maybe_end >= from) return 1'b0;
    foreach (track_bank_unit[pc][bank][i]) begin
      track_unit_t u = track_unit[track_bank_unit[pc][bank][i]];
      if (u.accept <= to && u.issue >= from) return 1'b0;
    end
    return 1'b1;
  endfunction

  // surely open or surely holding a queued unit at every cycle of the window
  function automatic bit track_busy(int pc, int bank, longint from, longint to);
    longint first[$];
    longint last[$];
    longint reach = from - 1;
    bit moved = 1'b1;
    foreach (track_span[pc][bank][i]) begin
      track_span_t s = track_span[pc][bank][i];
      if (s.start <= to && s.sure_end >= from) begin
        first.push_back(s.start);
        last.push_back(s.sure_end);
      end
    end
    foreach (track_bank_unit[pc][bank][i]) begin
      track_unit_t u = track_unit[track_bank_unit[pc][bank][i]];
      if (u.insert_by <= u.issue - 1 && u.insert_by <= to && u.issue - 1 >= from) begin
        first.push_back(u.insert_by);
        last.push_back(u.issue - 1);
      end
    end
    while (moved && reach < to) begin
      moved = 1'b0;
      foreach (first[i])
      if (first[i] <= reach + 1 && last[i] > reach) begin
        reach = last[i];
        moved = 1'b1;
      end
    end
    return reach >= to;
  endfunction

  function automatic bit [31:0] mode1_addr(int pc, int bg, int ba, int row, int col);
    return 32'(row) << 15 | 32'(col) << 11 | 32'(ba) << 9 | 32'(bg) << 7 | 32'(pc) << 6;
  endfunction

  function automatic bit [31:0] bank_addr(bit mode, int pc, int bank, int row, int col);
    return mode ? mode1_addr(pc, bank / 4, bank % 4, row, col) : mode0_addr(pc, bank / 4, bank % 4, row, col);
  endfunction

  // idle-first order

  // Busy banks get reads to random rows, each bank kept at depth reads between handshake and last
  // beat, and a write every write_gap cycles in turn. With watermarks of 32 and 30 a write batch
  // takes only a few writes, so every busy bank keeps queued writes that the B handshakes show.
  task automatic idle_first_traffic(bit [15:0] busy[2], int depth, int write_gap, int cycles);
    phc_axi_burst live[2][16][$];
    int row = $urandom_range(32767);
    int pairs[$];
    int turn = 0;
    for (int pc = 0; pc < 2; pc++)
      for (int b = 0; b < 16; b++) if (busy[pc][b]) pairs.push_back(pc * 16 + b);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      for (int pc = 0; pc < 2; pc++)
      for (int b = 0; b < 16; b++) begin
        if (!busy[pc][b]) continue;
        while (live[pc][b].size() != 0 && live[pc][b][0].done) void'(live[pc][b].pop_front());
        if (live[pc][b].size() < depth) begin
          phc_axi_burst burst = unit_burst(1'b0, 8'(16 + b), bank_addr(1'b0, pc, b, row, $urandom_range(15)));
          row = (row + 1) % 32768;
          master.queue_read(burst);
          live[pc][b].push_back(burst);
        end
      end
      if (cycle % write_gap == 0) begin
        int pair = pairs[turn];
        turn = (turn + 1) % pairs.size();
        master.queue_write(unit_burst(1'b1, 8'(pair % 16), bank_addr(1'b0, pair / 16, pair % 16, row,
                                                                       $urandom_range(15))));
        row = (row + 1) % 32768;
      end
      @(posedge clk);
    end
  endtask

  // Every REFpb is checked against the per-bank order rule for any pick made between the previous
  // REFpb and this one, with a margin for registered state. Only banks that the ports show surely
  // idle or surely busy over that whole window count. Returns the REFpb checked on busy banks.
  function automatic void idle_first_verdict(bit apply, bit ok, string text, inout int wrong);
    if (!ok) wrong++;
    if (apply) check(ok, text);
  endfunction

  // With apply low the choices against the rule are only counted.
  function automatic int idle_first_check(string label, int order, bit apply, bit [15:0] busy[2],
                                          phc_dev_pkg::phc_timing_t t, output int refs, output int rounds,
                                          output int wrong);
    longint margin = 4;
    int busy_refs = 0;
    int busy_sure = 0;
    int decided = 0;
    refs   = 0;
    rounds = 0;
    wrong  = 0;
    for (int pc = 0; pc < 2; pc++) begin
      bit [15:0] done = '0;
      longint last_ref[16];
      foreach (last_ref[b]) last_ref[b] = -TRACK_NEVER;
      foreach (track_ref[pc][k]) begin
        track_cmd_t e = track_ref[pc][k];
        if (e.kind == int'(PHC_ROW_REFPB) && k > 0 && e.cycle <= track_end) begin
          longint from = track_ref[pc][k-1].cycle - 3 - margin;
          longint to = e.cycle - 1 + margin;
          bit sure_candidate[16];
          bit maybe_candidate[16];
          bit idle[16];
          bit any_idle = 1'b0;
          bit lower_idle = 1'b0;
          bit lower_candidate = 1'b0;
          bit lower_unsure = 1'b0;
          bit target_busy;
          int b = e.bank;
          for (int a = 0; a < 16; a++) begin
            sure_candidate[a] = !done[a] && last_ref[a] + 64'(t.rfc_pb) + margin <= from;
            maybe_candidate[a] = !done[a] && last_ref[a] + 64'(t.rfc_pb) - margin <= to;
          end
          if (from >= track_start) begin
            refs++;
            idle_first_verdict(apply, maybe_candidate[b], $sformatf(
                  "%s: PC%0d REFpb to bank %0d at %0d, which is refreshed this round (%h) or inside tRFCpb (last REFpb %0d)",
                  label, pc, b, e.cycle, done, last_ref[b]), wrong);
            for (int a = 0; a < 16; a++) begin
              idle[a] = (a != b) && sure_candidate[a] && track_idle(pc, a, from, to);
              if (idle[a]) any_idle = 1'b1;
              if (idle[a] && a < b) lower_idle = 1'b1;
              if (sure_candidate[a] && a < b) lower_candidate = 1'b1;
              if (!done[a] && !sure_candidate[a] && a < b) lower_unsure = 1'b1;
            end
            target_busy = track_busy(pc, b, from, to);
            if (busy[pc][b]) begin
              busy_refs++;
              if (target_busy) busy_sure++;
            end
            if (order == 0) begin
              if (!lower_unsure) decided++;
              idle_first_verdict(apply, !lower_candidate, $sformatf(
                    "%s: PC%0d REFpb to bank %0d at %0d while a lower-numbered bank was a candidate since %0d (round %h)",
                    label, pc, b, e.cycle, from, done), wrong);
            end else begin
              if (any_idle || target_busy) decided++;
              idle_first_verdict(apply, !lower_idle, $sformatf(
                    "%s: PC%0d REFpb to bank %0d at %0d while a lower-numbered candidate was idle over %0d..%0d (round %h)",
                    label, pc, b, e.cycle, from, to, done), wrong);
              idle_first_verdict(apply, !(target_busy && any_idle), $sformatf(
                    "%s: PC%0d REFpb to busy bank %0d at %0d while an idle candidate remained over %0d..%0d (round %h)",
                    label, pc, b, e.cycle, from, to, done), wrong);
              idle_first_verdict(apply, !(target_busy && lower_candidate), $sformatf(
                    "%s: PC%0d REFpb to busy bank %0d at %0d while a lower-numbered candidate remained (round %h)",
                    label, pc, b, e.cycle, done), wrong);
            end
          end
        end
        if (e.kind == int'(PHC_ROW_REFPB)) begin
          last_ref[e.bank] = e.cycle;
          done[e.bank] = 1'b1;
          if (done == 16'hffff) begin
            done = '0;
            if (e.cycle > track_start) rounds++;
          end
        end
      end
    end
    if (!apply) return busy_sure;
    $display("%s: %0d REFpb checked in %0d rounds, %0d with the choice decided at the ports, %0d of %0d to stimulus-busy banks surely busy",
             label, refs, rounds, decided, busy_sure, busy_refs);
    check(decided * 3 >= refs * 2, $sformatf(
          "%s: only %0d of %0d REFpb had a choice decided at the ports", label, decided, refs));
    return busy_sure;
  endfunction

  task automatic test_idle_first_order();
    bit [15:0] busy[2];
    backpressure(0, 100);
    busy[0] = 16'h000f;
    busy[1] = '0;
    while ($countones(busy[1]) < 4) busy[1][$urandom_range(15)] = 1'b1;
    for (int order = 1; order >= 0; order--) begin
      phc_dev_pkg::phc_timing_t t;
      int refs;
      int rounds;
      int wrong;
      int busy_sure;
      string label = $sformatf("idle_first_order ORDER %0d", order);
      apb_write(PHC_R_SCH_WM, 32'd32 | 32'd30 << 8 | 32'd2 << 16);
      apb_write(PHC_R_SCH_AGE, 32'd4095);
      sched_load(int'(PHC_REF_PER_BANK), order, 2, 4, 0, 1, 0);
      t = sched_table();
      $display("%s: busy banks PC0 %h PC1 %h", label, busy[0], busy[1]);
      track_begin();
      idle_first_traffic(busy, 8, 3, order == 1 ? 16000 : 6000);
      wait_idle();
      track_drain(6000);
      repeat (200) @(posedge clk);
      track_finish(t);
      busy_sure = idle_first_check(label, order, 1'b1, busy, t, refs, rounds, wrong);
      check(rounds >= (order == 1 ? 16 : 6), $sformatf("%s: only %0d rounds over both channels", label, rounds));
      if (order == 1)
        check(busy_sure >= 2 * rounds, $sformatf(
              "%s: only %0d REFpb to busy banks were surely busy in %0d rounds", label, busy_sure, rounds));

      // the fixed order is the choice of an idle-first engine that sees every bank busy
      if (order == 0) begin
        void'(idle_first_check(label, 1, 1'b0, busy, t, refs, rounds, wrong));
        $display("%s: the idle-first rule finds %0d wrong choices in the fixed order", label, wrong);
        check(wrong > 0, $sformatf("%s: the idle-first rule finds no wrong choice in the fixed order", label));
      end
    end
  endtask

  // claimed refresh on a saturated row bus

  // reads to one row, so the bank stays open and its only PRE is the refresh engine's forced close
  task automatic hold_stream(int pc, int bank, int row, int depth);
    phc_axi_burst live[$];
    int col = 0;
    sched_streams++;
    while (!sched_stream_stop) begin
      while (live.size() != 0 && live[0].done) void'(live.pop_front());
      if (live.size() < depth) begin
        phc_axi_burst burst = unit_burst(1'b0, 8'(32 + pc * 16 + bank), bank_addr(1'b1, pc, bank, row, col));
        col = (col + 1) % 16;
        master.queue_read(burst);
        live.push_back(burst);
      end
      @(posedge clk);
    end
    sched_streams--;
  endtask

  // single units without row locality on every bank but the held ones
  task automatic scatter_traffic(bit [15:0] held[2], int write_pct, int reads_ahead, int writes_ahead);
    bit [14:0] row = 15'($urandom);
    sched_streams++;
    while (!sched_stream_stop) begin
      while (master.ar_queue.size() < reads_ahead || master.aw_queue.size() < writes_ahead) begin
        bit write = master.aw_queue.size() < writes_ahead && (master.ar_queue.size() >= reads_ahead || percent(write_pct));
        bit [31:0] addr;
        do addr = $urandom & 32'h3fff_ffc0; while (held[addr[6]][{addr[8:7], addr[10:9]}]);
        addr[29:15] = row;
        row++;
        if (write) master.queue_write(unit_burst(1'b1, 8'($urandom_range(15)), addr));
        else master.queue_read(unit_burst(1'b0, 8'(64 + $urandom_range(15)), addr));
      end
      @(posedge clk);
    end
    sched_streams--;
  endtask

  // the first cycle from e0 at which the tracker permits a REFpb, given the ACTs before it
  function automatic longint refpb_first_legal(int pc, int bank, longint e0, phc_dev_pkg::phc_timing_t t);
    longint at = e0;
    bit moved = 1'b1;
    while (moved) begin
      moved = 1'b0;
      foreach (track_row[pc][i]) begin
        track_cmd_t e = track_row[pc][i];
        if (e.cycle >= at) break;
        if (e.kind == int'(PHC_ROW_ACT) && e.bank != bank && e.cycle + 64'(t.rrd_s) > at) begin
          at = e.cycle + 64'(t.rrd_s);
          moved = 1'b1;
        end
      end
    end
    return at;
  endfunction

  // Per held bank, a REFpb that follows its forced PRE is a claimed REF, so it must take the row bus
  // in the first cycle the rules allow, ahead of any scheduler row command. With P 1 and no pull-in
  // every REF is claimed, the REF k of a window falls between ticks k and k + 1, and so REF times
  // minus k interval lengths spread over at most one interval.
  function automatic void claim_check(string label, bit [15:0] held[2], int period,
                                      phc_dev_pkg::phc_timing_t t);
    int episodes = 0;
    int natural = 0;
    int late = 0;
    int beaten = 0;
    int row_cycles = 0;
    for (int pc = 0; pc < 2; pc++) begin
      longint low = TRACK_NEVER;
      longint high = -TRACK_NEVER;
      int k = 0;
      int last_pre[16];
      int last_ref = -1;
      foreach (last_pre[b]) last_pre[b] = -1;
      foreach (track_row[pc][i]) begin
        track_cmd_t e = track_row[pc][i];
        if (e.kind != int'(PHC_ROW_REFPB)) row_cycles++;
        if (e.kind == int'(PHC_ROW_PRE)) last_pre[e.bank] = i;
        if (e.kind == int'(PHC_ROW_ACT) || e.kind == int'(PHC_ROW_PREA)) begin
          last_pre[e.bank] = -1;
          if (e.kind == int'(PHC_ROW_PREA)) foreach (last_pre[b]) last_pre[b] = -1;
        end
        if (e.kind != int'(PHC_ROW_REFPB)) continue;

        // tick spread
        if (e.cycle - 64'(period * k) < low) low = e.cycle - 64'(period * k);
        if (e.cycle - 64'(period * k) > high) high = e.cycle - 64'(period * k);
        k++;

        if (held[pc][e.bank]) begin
          if (last_pre[e.bank] < 0) natural++;
          else begin
            longint close_at = track_row[pc][last_pre[e.bank]].cycle;
            longint e0 = close_at + 64'(t.rp);
            longint legal;
            if (last_ref >= 0) begin
              track_cmd_t p = track_row[pc][last_ref];
              longint gap = 64'((p.bank == e.bank) ? t.rfc_pb : t.rrefd);
              if (p.cycle + gap > e0) e0 = p.cycle + gap;
            end
            legal = refpb_first_legal(pc, e.bank, e0, t);
            episodes++;
            if (e.cycle != legal) begin
              bit taken = 1'b0;
              for (int j = last_pre[e.bank] + 1; j < i; j++)
              if (track_row[pc][j].cycle >= legal) taken = 1'b1;
              late++;
              if (taken) beaten++;
              check(1'b0, $sformatf(
                    "%s: PC%0d claimed REFpb to bank %0d at %0d, forced PRE at %0d, first permitted cycle %0d%s",
                    label, pc, e.bank, e.cycle, close_at, legal,
                    taken ? ", a scheduler row command took the bus in between" : ""));
            end
          end
          last_pre[e.bank] = -1;
        end
        last_ref = i;
      end
      $display("%s: PC%0d %0d REFpb, REF time minus k intervals spans %0d..%0d, interval %0d", label,
               pc, k, low, high, period);
      check(k > 20 && high - low <= 64'(period), $sformatf(
            "%s: PC%0d REF times minus k intervals spread over %0d cycles, interval %0d: the debt passed P",
            label, pc, high - low, period));
    end
    $display("%s: %0d forced closes followed by their REFpb, %0d held-bank REFpb after a natural close, %0d late (%0d behind a scheduler row command), other row commands on %0d of %0d channel cycles",
             label, episodes, natural, late, beaten, row_cycles, 2 * (track_end - track_start));
    check(episodes >= 40, $sformatf("%s: only %0d forced closes of held banks", label, episodes));
  endfunction

  // A DEBT sample at the claim level with no REFpb near it shows a claim that holds until the next
  // REFpb. When that REFpb goes to a bank that took no ACT in the window, it is permitted in every
  // cycle at least tRRD_S after the last ACT and tRREFD after the last REFpb, so a scheduler row
  // command in such a cycle before the REFpb took the bus from a claimed refresh.
  function automatic void claim_order_check(string label, int level, bit [15:0] quiet[2],
                                            phc_dev_pkg::phc_timing_t t);
    longint margin = 6;
    int claims = 0;
    int lost = 0;
    bit seen[int];
    foreach (sched_debts[i])
    for (int pc = 0; pc < 2; pc++) begin
      longint sample = sched_debts[i].cycle;
      int next = -1;
      if (sched_debt(sched_debts[i], pc) < level || sample < track_start + 100 || sample > track_end) continue;
      foreach (track_row[pc][j])
      if (track_row[pc][j].kind == int'(PHC_ROW_REFPB) && track_row[pc][j].cycle > sample - 8) begin
        next = j;
        break;
      end
      if (next < 0 || track_row[pc][next].cycle <= sample + margin || !quiet[pc][track_row[pc][next].bank] ||
          seen.exists(pc * 1000000 + next))
        continue;
      seen[pc * 1000000 + next] = 1'b1;
      claims++;
      for (int j = next - 1; j >= 0 && track_row[pc][j].cycle >= sample + margin; j--) begin
        longint at = track_row[pc][j].cycle;
        bit permitted = 1'b1;
        for (int k = j - 1; k >= 0 && track_row[pc][k].cycle > at - 64'(t.rrd_s > t.rrefd ? t.rrd_s : t.rrefd); k--) begin
          if (track_row[pc][k].kind == int'(PHC_ROW_ACT) && track_row[pc][k].cycle > at - 64'(t.rrd_s)) permitted = 1'b0;
          if (track_row[pc][k].kind == int'(PHC_ROW_REFPB) && track_row[pc][k].cycle > at - 64'(t.rrefd)) permitted = 1'b0;
        end
        if (permitted) begin
          lost++;
          check(1'b0, $sformatf(
                "%s: PC%0d row command %0d to bank %0d at %0d while the claimed REFpb to bank %0d (DEBT %0d at %0d) was permitted, REFpb at %0d",
                label, pc, track_row[pc][j].kind, track_row[pc][j].bank, at, track_row[pc][next].bank,
                sched_debt(sched_debts[i], pc), sample, track_row[pc][next].cycle));
        end
      end
    end
    $display("%s: %0d claims seen in DEBT samples ahead of a REFpb to a quiet bank, %0d row commands took a cycle the claimed REFpb was permitted",
             label, claims, lost);
  endfunction

  task automatic test_ref_claim_saturated();
    bit [15:0] held[2];
    bit [15:0] quiet[2];
    int at_claim = 0;
    bit [14:0] masks[5] = '{default: 15'd0};
    phc_dev_pkg::phc_timing_t t = sched_table();
    int gap = (t.rrefd > t.rrd_s) ? t.rrefd : t.rrd_s;
    int refwait = ((t.refi_pb - 1) >> 1) - 2 - sched_closing(t) - ((t.rp > 2) ? t.rp : 2) - gap;
    int period;
    string label;
    backpressure(0, 100);
    temp_hot = 1'b1;
    table_write(int'(point), PHC_TF_REFWAIT, refwait);
    fit_table_srx(int'(point), int'(PHC_REF_PER_BANK), 1, 0);
    program_map(1'b1, masks);
    sched_load(int'(PHC_REF_PER_BANK), 1, 1, 0, 0, 1, 0);
    check_rules("ref_claim_saturated P 1", int'(PHC_REF_PER_BANK), 1, 0, 1'b0);
    t = sched_table();
    period = (t.refi_pb - 1) >> 1;
    label = $sformatf("ref_claim_saturated REFWAIT %0d", t.refwait);
    for (int pc = 0; pc < 2; pc++) begin
      held[pc] = '0;
      while ($countones(held[pc]) < 4) held[pc][$urandom_range(15)] = 1'b1;
    end
    $display("%s: held banks PC0 %h PC1 %h", label, held[0], held[1]);

    track_begin();
    sched_stream_stop = 1'b0;
    for (int pc = 0; pc < 2; pc++)
    for (int b = 0; b < 16; b++)
    if (held[pc][b]) begin
      int row = $urandom_range(32767);
      int bank = b;
      int channel = pc;
      fork
        hold_stream(channel, bank, row, 6);
      join_none
    end
    fork
      scatter_traffic(held, 35, 10, 5);
    join_none
    sched_poll_start(2);
    repeat (16000) @(posedge clk);
    sched_poll_end();
    sched_stream_end();
    wait_idle();
    track_drain(2000);
    track_finish(t);
    claim_check(label, held, period, t);
    sched_debt_bounds(label, 1, 0);

    // With tRRD_S and tRRD_L of 8 the scheduler's ACTs take every cycle in which a REFpb becomes
    // permitted, so pull-ins to the quiet banks starve below the claim level and each REF waits
    // for its claim.
    table_write(int'(point), 9, 8);
    table_write(int'(point), 10, 8);
    t = sched_table();
    gap = (t.rrefd > t.rrd_s) ? t.rrefd : t.rrd_s;
    table_write(int'(point), PHC_TF_REFWAIT,
                ((t.refi_pb - 1) >> 1) - 2 - sched_closing(t) - ((t.rp > 2) ? t.rp : 2) - gap);
    sched_load(int'(PHC_REF_PER_BANK), 1, 3, 0, 0, 1, 0);
    check_rules("ref_claim_saturated P 3", int'(PHC_REF_PER_BANK), 3, 0, 1'b0);
    t = sched_table();
    label = $sformatf("ref_claim_saturated tRRD %0d REFWAIT %0d", t.rrd_s, t.refwait);
    quiet[0] = 16'h00ff;
    quiet[1] = 16'h00ff;
    track_begin();
    sched_stream_stop = 1'b0;
    fork
      scatter_traffic(quiet, 35, 10, 5);
    join_none
    sched_poll_start(2);
    repeat (12000) @(posedge clk);
    sched_poll_end();
    sched_stream_end();
    wait_idle();
    track_drain(2000);
    track_finish(t);
    temp_hot = 1'b0;
    claim_order_check(label, 2, quiet, t);
    sched_debt_bounds(label, 3, 0);
    foreach (sched_debts[i])
      for (int pc = 0; pc < 2; pc++)
        if (sched_debt(sched_debts[i], pc) >= 2) at_claim++;
    $display("%s: %0d DEBT samples at the claim level", label, at_claim);
    check(at_claim >= 40, $sformatf("%s: only %0d DEBT samples at the claim level", label, at_claim));
  endtask

  // minimum batch on the column bus

  // reads to banks 0 to 7 and writes to banks 8 to 15, so no entry waits on the other queue
  task automatic batch_traffic(int reads_ahead, int writes_ahead);
    int row = $urandom_range(32767);
    sched_streams++;
    while (!sched_stream_stop) begin
      while (master.ar_queue.size() < reads_ahead) begin
        master.queue_read(unit_burst(1'b0, 8'($urandom_range(15)), bank_addr(
            1'b0, $urandom_range(1), $urandom_range(7), row, $urandom_range(15))));
        row = (row + 1) % 32768;
      end
      while (master.aw_queue.size() < writes_ahead) begin
        master.queue_write(unit_burst(1'b1, 8'($urandom_range(15)), bank_addr(
            1'b0, $urandom_range(1), 8 + $urandom_range(7), row, $urandom_range(15))));
        row = (row + 1) % 32768;
      end
      @(posedge clk);
    end
    sched_streams--;
  endtask

  // A run of column commands of one direction is one batch or more. It may end short of the
  // minimum only when its queue could be empty at the switch, which the ports rule out when a
  // unit of that direction was surely queued from before the run's last command until after the
  // first command of the next run.
  function automatic void batch_check(string label, int min_batch);
    longint margin = 2;
    int checked = 0;
    int short_runs = 0;
    int histogram[8];
    foreach (histogram[i]) histogram[i] = 0;
    for (int pc = 0; pc < 2; pc++) begin
      int first = 0;
      int runs = 0;
      while (first < track_col[pc].size()) begin
        bit write = (track_col[pc][first].kind >= int'(PHC_COL_WR));
        int next = first;
        while (next < track_col[pc].size() && (track_col[pc][next].kind >= int'(PHC_COL_WR)) == write) next++;
        if (runs > 0 && next < track_col[pc].size()) begin
          int length = next - first;
          longint from = track_col[pc][next-1].cycle - 1 - margin;
          longint to = track_col[pc][next].cycle + margin;
          bit queued = 1'b0;
          foreach (track_unit[i]) begin
            track_unit_t u = track_unit[i];
            if (u.pc == pc && u.write == write && u.insert_by <= from && u.issue - 1 >= to) begin
              queued = 1'b1;
              break;
            end
          end
          histogram[(length >= 7 * min_batch / 4) ? 7 : (4 * length) / min_batch]++;
          if (queued) begin
            checked++;
            if (length < min_batch) begin
              short_runs++;
              check(1'b0, $sformatf(
                    "%s: PC%0d %s batch of %0d column commands from %0d to %0d, minimum %0d, with a %s surely queued",
                    label, pc, write ? "write" : "read", length, track_col[pc][first].cycle,
                    track_col[pc][next-1].cycle, min_batch, write ? "write" : "read"));
            end
          end
        end
        runs++;
        first = next;
      end
    end
    $display("%s: %0d batches ended with their queue surely holding a unit, %0d shorter than %0d; runs by quarter of the minimum %p",
             label, checked, short_runs, min_batch, histogram);
    check(checked >= 100, $sformatf("%s: only %0d batches decided at the ports", label, checked));
  endfunction

  task automatic test_min_batch_length();
    // high, low, minimum batch, age cap
    int settings[3][4] = '{'{1, 0, 8, 64}, '{4, 2, 16, 1}, '{24, 8, 40, 4}};
    backpressure(0, 100);
    foreach (settings[s]) begin
      phc_dev_pkg::phc_timing_t t;
      string label = $sformatf(
          "min_batch_length high %0d low %0d min %0d cap %0d",
          settings[s][0],
          settings[s][1],
          settings[s][2],
          settings[s][3]
      );
      set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 1, 6, 1);
      dev_refresh_cfg(int'(PHC_REF_OFF), 8);
      sched_batching(settings[s][0], settings[s][1], settings[s][2], settings[s][3]);
      t = sched_table();
      track_begin();
      sched_stream_stop = 1'b0;
      fork
        batch_traffic(4, 4);
      join_none
      repeat (8000) @(posedge clk);
      sched_stream_end();
      wait_idle();
      track_drain(2000);
      track_finish(t);
      batch_check(label, settings[s][2]);
    end
  endtask

  // forced close at the earliest cycle
  typedef struct {
    longint cycle;
    int pc;
    logic [15:0] banks;
  } sched_force_t;

  bit sched_close_log_on;
  longint sched_close_log_start;
  longint sched_close_log_end;
  sched_force_t sched_forces[$];
  sched_event_t sched_bus[$];
  logic [15:0] sched_force_past[2] = '{16'h0, 16'h0};

  always @(posedge clk) sched_close_watch();

  // The force is sampled with the bus, so a force first seen at cycle s stops the column commands
  // on the bus from s + 1, the scheduler's output register lying between.
  function automatic void sched_close_watch();
    logic [15:0] force_now[2];
`ifndef PHC_GATE
    force_now[0] = u_dut.g_pc[0].phc_ref_force;
    force_now[1] = u_dut.g_pc[1].phc_ref_force;
`else
    // the netlist keeps no force of the refresh engines, so the gate-level build logs none
    force_now = '{16'h0, 16'h0};
`endif
    for (int pc = 0; pc < 2; pc++) begin
      if (sched_close_log_on && dev_reset_n === 1'b1) begin
        if ((force_now[pc] & ~sched_force_past[pc]) != '0)
          sched_forces.push_back('{cycle_count, pc, force_now[pc] & ~sched_force_past[pc]});
        if (row_valid[pc] === 1'b1)
          sched_bus.push_back('{cycle_count, pc, int'(row_type[pc*4+:4]),
                                int'({row_bg[pc*2+:2], row_ba[pc*2+:2]})});
        if (col_valid[pc] === 1'b1)
          sched_bus.push_back('{cycle_count, pc, SCHED_COL + int'(col_type[pc*2+:2]),
                                int'({col_bg[pc*2+:2], col_ba[pc*2+:2]})});
      end
      sched_force_past[pc] = force_now[pc];
    end
  endfunction

  function automatic longint sched_later(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // first cycle from which the timing rules let bank b be precharged, from the bus before cycle
  function automatic longint sched_pre_ready(int pc, int b, longint cycle,
                                             phc_dev_pkg::phc_timing_t t);
    longint ready = 0;
    foreach (sched_bus[i]) begin
      sched_event_t e = sched_bus[i];
      if (e.cycle >= cycle) break;
      if (e.pc != pc || e.bank != b) continue;
      if (e.kind == int'(PHC_ROW_ACT)) ready = sched_later(ready, e.cycle + 64'(t.ras));
      if (e.kind == SCHED_COL + int'(PHC_COL_RD) || e.kind == SCHED_COL + int'(PHC_COL_RDA))
        ready = sched_later(ready, e.cycle + 64'(t.rtp));
      if (e.kind == SCHED_COL + int'(PHC_COL_WR) || e.kind == SCHED_COL + int'(PHC_COL_WRA))
        ready = sched_later(ready, e.cycle + 64'(t.wl + 2 + t.wr));
    end
    return ready;
  endfunction

  // first cycle after the close from which the timing rules allow the REFpb of bank b or the REFab
  function automatic longint sched_ref_ready(int pc, int b, bit all_bank, longint close,
                                             phc_dev_pkg::phc_timing_t t);
    longint ready = close + 64'(t.rp);
    longint reach = 64'(t.rfc_ab + t.rfc_pb + t.rrefd + t.rrd_s);
    sched_event_t rows[$];
    foreach (sched_bus[i])
    if (sched_bus[i].pc == pc && sched_bus[i].kind < SCHED_COL &&
        sched_bus[i].cycle + reach >= close && sched_bus[i].cycle < close + 1000)
      rows.push_back(sched_bus[i]);
    for (longint c = close + 1; c < close + 1000; c++) begin
      bit met = (c >= ready);
      foreach (rows[i]) begin
        if (rows[i].cycle >= c) break;
        if (rows[i].kind == int'(PHC_ROW_REFAB) && c - rows[i].cycle < 64'(t.rfc_ab)) met = 1'b0;
        if (!all_bank && rows[i].kind == int'(PHC_ROW_ACT) && rows[i].bank != b &&
            c - rows[i].cycle < 64'(t.rrd_s))
          met = 1'b0;
        if (!all_bank && rows[i].kind == int'(PHC_ROW_REFPB) &&
            c - rows[i].cycle < 64'((rows[i].bank == b) ? t.rfc_pb : t.rrefd))
          met = 1'b0;
      end
      if (met) return c;
    end
    return SCHED_NONE;
  endfunction

  // For every force, the bank's PRE (PREA in all-bank mode) must come exactly at the later of the
  // column stop and the precharge timing of the bus history, because no power unit command takes
  // the bus here (Interface specification, Opportunistic refresh and claims). The REF must then
  // come at the first cycle its own timing allows.
  function automatic void sched_close_check(string label, bit all_bank, int min_closes,
                                            phc_dev_pkg::phc_timing_t t);
    int closes = 0;
    int at_stop = 0;
    int closed_before = 0;
    int last_column = 0;
    int with_ref = 0;
    foreach (sched_forces[f]) begin
      sched_force_t force_event = sched_forces[f];
      int pc = force_event.pc;
      int b = 0;
      longint stop = force_event.cycle + 1;
      longint close = SCHED_NONE;
      longint refresh = SCHED_NONE;
      longint earliest = stop;
      if (force_event.cycle < sched_close_log_start + 200 ||
          force_event.cycle > sched_close_log_end - 400)
        continue;
      for (int k = 15; k >= 0; k--) if (force_event.banks[k]) b = k;
      check(all_bank ? (force_event.banks == 16'hffff) : ($countones(force_event.banks) == 1),
            $sformatf("%s: PC%0d force of banks %h at %0d", label, pc, force_event.banks,
                      force_event.cycle));

      // the close and the REF that follow the stop
      foreach (sched_bus[i]) begin
        sched_event_t e = sched_bus[i];
        bit on_bank = all_bank || (e.bank == b);
        if (e.pc != pc || e.cycle < stop - 1) continue;
        if (e.cycle == stop - 1) begin
          if (e.kind >= SCHED_COL && on_bank) last_column++;

          // a force that rises with the claimed REF on the bus ends with that REF
          if (all_bank ? (e.kind == int'(PHC_ROW_REFAB)) :
                         (e.kind == int'(PHC_ROW_REFPB) && on_bank)) begin
            refresh = e.cycle;
            with_ref++;
            break;
          end
          continue;
        end
        if (e.kind >= SCHED_COL && on_bank && refresh == SCHED_NONE)
          fail($sformatf("%s: PC%0d column command to bank %0d at %0d, columns stopped at %0d",
                         label, pc, e.bank, e.cycle, stop));
        if (close == SCHED_NONE && refresh == SCHED_NONE &&
            (all_bank ? (e.kind == int'(PHC_ROW_PREA)) :
                        (e.kind == int'(PHC_ROW_PRE) && on_bank)))
          close = e.cycle;
        if (refresh == SCHED_NONE &&
            (all_bank ? (e.kind == int'(PHC_ROW_REFAB)) :
                        (e.kind == int'(PHC_ROW_REFPB) && on_bank))) begin
          refresh = e.cycle;
          break;
        end
      end
      if (refresh == SCHED_NONE) begin
        fail($sformatf("%s: PC%0d no REF after the force at %0d", label, pc, force_event.cycle));
        continue;
      end
      if (close == SCHED_NONE) begin
        closed_before++;
        continue;
      end

      for (int k = 0; k < 16; k++)
      if (force_event.banks[k]) earliest = sched_later(earliest, sched_pre_ready(pc, k, stop, t));
      closes++;
      if (close == stop) at_stop++;
      check(close == earliest, $sformatf(
            "%s: PC%0d %s at %0d, columns stopped at %0d and timing allows it from %0d",
            label, pc, all_bank ? "PREA" : $sformatf("PRE of bank %0d", b), close, stop,
            earliest));
      begin
        longint ready = sched_ref_ready(pc, b, all_bank, close, t);
        check(refresh == ready, $sformatf(
              "%s: PC%0d REF at %0d after the close at %0d, timing allows it from %0d", label,
              pc, refresh, close, ready));
      end
    end
    $display("%s: %0d forces, %0d forced closes (%0d at the column stop), %0d targets closed before, %0d with a column in the last cycle, %0d ended by a REF in the cycle of the force",
             label, sched_forces.size(), closes, at_stop, closed_before, last_column, with_ref);
    check(closes >= min_closes && at_stop >= min_closes / 2, $sformatf(
          "%s: %0d forced closes, %0d of them at the column stop, expected at least %0d and %0d",
          label, closes, at_stop, min_closes, min_closes / 2));
  endfunction

  task automatic sched_close_phase(string label, bit all_bank, int refwait, int cycles,
                                   int min_closes);
    int mode = all_bank ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK);
    phc_dev_pkg::phc_timing_t t;
    table_write(int'(point), PHC_TF_REFWAIT, refwait);
    sched_load(mode, 0, 1, 0, 0, 1, 0);
    check_rules(label, mode, 1, 0, 1'b0);
    t = sched_table();

    sched_forces.delete();
    sched_bus.delete();
    sched_close_log_start = cycle_count;
    sched_close_log_on = 1'b1;
    for (int pc = 0; pc < 2; pc++)
    for (int b = 0; b < 16; b++)
    sched_stream_start(b % 5 == 4, 8'(pc * 16 + b), pc, b / 4, b % 4, $urandom_range(32767),
                       3, 0);
    repeat (cycles) @(posedge clk);
    sched_stream_end();
    wait_idle();
    repeat (200) @(posedge clk);
    sched_close_log_on = 1'b0;
    sched_close_log_end = cycle_count;
    sched_close_check(label, all_bank, min_closes, t);
  endtask

  task automatic test_ref_close_earliest();
    backpressure(0, 100);
    fit_table_srx(int'(point), int'(PHC_REF_PER_BANK), 1, 0);
    sched_close_phase("close_earliest per-bank", 1'b0, phc_dev_pkg::reset_table(int'(point)).refwait,
                      12000, 100);
    sched_close_phase("close_earliest per-bank REFWAIT 0", 1'b0, 0, 8000, 60);
    sched_close_phase("close_earliest per-bank REFWAIT 1", 1'b0, 1, 8000, 60);
    sched_close_phase("close_earliest all-bank", 1'b1, phc_dev_pkg::reset_table(int'(point)).refwait,
                      26000, 20);
  endtask

  // promoted head against the other queue's older hits

  localparam int PROMOTED_SLOW_RCD = 200;
  localparam int PROMOTED_CAP = 100;

  function automatic longint sched_find(int pc, int kind, int bank, longint from);
    foreach (sched_log[i]) begin
      if (sched_log[i].cycle > from && sched_log[i].pc == pc && sched_log[i].kind == kind &&
          sched_log[i].bank == bank)
        return sched_log[i].cycle;
    end
    return SCHED_NONE;
  endfunction

  function automatic longint sched_find_col(int pc, bit write, int bank, longint from);
    foreach (sched_log[i]) begin
      int kind = sched_log[i].kind - SCHED_COL;
      bit is_write = kind == int'(PHC_COL_WR) || kind == int'(PHC_COL_WRA);
      if (sched_log[i].cycle > from && sched_log[i].pc == pc && sched_log[i].kind >= SCHED_COL &&
          sched_log[i].bank == bank && is_write == write)
        return sched_log[i].cycle;
    end
    return SCHED_NONE;
  endfunction

  // Two units of the head queue and one of the other queue, all on one pseudo-channel. The first
  // head unit (bank 0) waits a long tRCD, so both head units pass the age cap behind it. The
  // other-queue unit, queued between them, is activated on bank 4 while the head batch has no row
  // command to make, and so holds a row hit there. The second head unit misses on bank 4. When
  // the first issues, the second becomes the promoted head, and its PRE must wait for the hit that
  // entered before it (Interface specification, Age cap), so bank 4 sees the other unit's column
  // command before any PRE.
  task automatic test_promoted_older_hit(bit write_head);
    phc_dev_pkg::phc_timing_t t = sched_table();
    string label = write_head ? "promoted_write_older_read_hit" : "promoted_read_older_write_hit";
    int pc = $urandom_range(1);
    int hit_bank = sched_bank(1, 0);
    int row = $urandom_range(1000, 20000);
    phc_axi_burst first;
    phc_axi_burst between;
    phc_axi_burst second;
    longint other_act;
    longint other_col;
    longint first_col;
    longint early_pre;

    // slow column after ACT for the head queue only, quick row cycle elsewhere
    if (write_head) t.rcd_wr = PROMOTED_SLOW_RCD;
    else t.rcd_rd = PROMOTED_SLOW_RCD;
    t.ras = 20;
    t.rc = 30;
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_OFF), 8);
    program_table(int'(point), t);
    apb_write(PHC_R_SCH_WM, 32'd32 | 32'd8 << 8 | 32'd63 << 16);
    apb_write(PHC_R_SCH_AGE, 32'(PROMOTED_CAP));
    switch_point(int'(point));
    backpressure(0, 100);
    wait_idle();
    repeat (50) @(posedge clk);

    sched_log.delete();
    sched_log_on = 1'b1;
    first = unit_burst(write_head, 8'd1, mode0_addr(pc, 0, 0, row, 0));
    between = unit_burst(!write_head, 8'd2, mode0_addr(pc, 1, 0, row + 1, 1));
    second = unit_burst(write_head, 8'd3, mode0_addr(pc, 1, 0, row + 2, 2));
    queue_burst(first);
    while (!first.hs_done) @(posedge clk);
    repeat (4) @(posedge clk);
    queue_burst(between);
    while (!between.hs_done) @(posedge clk);
    repeat (40) @(posedge clk);
    other_act = sched_find(pc, int'(PHC_ROW_ACT), hit_bank, 0);
    queue_burst(second);
    await(first);
    await(between);
    await(second);
    wait_idle();
    sched_log_on = 1'b0;

    other_col = sched_find_col(pc, !write_head, hit_bank, other_act);
    first_col = sched_find_col(pc, write_head, 0, 0);
    early_pre = sched_find(pc, int'(PHC_ROW_PRE), hit_bank, other_act);
    $display("%s: pc %0d, other ACT at %0d, first head column at %0d, other column at %0d, PRE at %0d",
             label, pc, other_act, first_col, other_col, early_pre);
    check(other_act != SCHED_NONE, $sformatf(
          "%s: the other-queue unit was not activated before the second head unit was sent", label));
    check(first_col != SCHED_NONE && other_col != SCHED_NONE, $sformatf(
          "%s: a column command is missing from the log", label));
    check(early_pre == SCHED_NONE || early_pre > other_col, $sformatf(
          "%s: PRE of bank %0d at %0d, one cycle after the first head column at %0d and before the older other-queue hit's column at %0d",
          label, hit_bank, early_pre, first_col, other_col));
    check(!first.bad && !between.bad && !second.bad, $sformatf("%s: bad data or response", label));
  endtask

`ifndef PHC_GATE
  // one unit written by a chain longer than the write queue, whose count the gate-level netlist
  // does not keep

  localparam int CHAIN_SLOW_RCD = 200;

  int chain_wq_peak[2];

  always @(posedge clk) begin
    if (int'(u_dut.g_pc[0].u_sch.phc_sch_wq_count_q) > chain_wq_peak[0])
      chain_wq_peak[0] = int'(u_dut.g_pc[0].u_sch.phc_sch_wq_count_q);
    if (int'(u_dut.g_pc[1].u_sch.phc_sch_wq_count_q) > chain_wq_peak[1])
      chain_wq_peak[1] = int'(u_dut.g_pc[1].u_sch.phc_sch_wq_count_q);
  end

  // Four FIXED bursts of 16 full-width beats with random strobes go to one unit, so 64 writes to
  // it are queued as one chain of links. A long tRCDWR holds the first write after its ACT, so the
  // write queue fills with that chain alone, and then every freed buffer slot is taken by a write
  // that links to a younger one. Reads of the unit are sent while the chain drains and after every
  // B. The scoreboard checks that the bytes of the later write remain (Interface specification,
  // Ordering).
  task automatic test_write_fixed_chain();
    int pc = $urandom_range(1);
    bit [31:0] unit = mode0_addr(pc, $urandom_range(3), $urandom_range(3), $urandom_range(32767),
                                 $urandom_range(15));
    phc_axi_burst writes[4];
    phc_axi_burst early;
    phc_axi_burst final_read;
    int wr_count = 0;
    phc_dev_pkg::phc_timing_t t = sched_table();

    t.rcd_wr = CHAIN_SLOW_RCD;
    program_table(int'(point), t);
    switch_point(int'(point));
    backpressure(0, 100);
    wait_idle();
    chain_wq_peak = '{0, 0};
    sched_log.delete();
    sched_log_on = 1'b1;
    foreach (writes[k]) begin
      writes[k] = new;
      writes[k].init(1'b1, 8'(k + 1), unit, 16, 3'd6, BURST_FIXED);
      foreach (writes[k].strb[i]) writes[k].strb[i] = {$urandom, $urandom};
      master.queue_write(writes[k]);
    end
    repeat (CHAIN_SLOW_RCD + 60) @(posedge clk);
    early = unit_burst(1'b0, 8'd9, unit);
    master.queue_read(early);
    wait_idle();
    final_read = unit_burst(1'b0, 8'd9, unit);
    master.queue_read(final_read);
    wait_idle();
    sched_log_on = 1'b0;

    foreach (sched_log[i]) begin
      int kind = sched_log[i].kind - SCHED_COL;
      if (sched_log[i].pc == pc && (kind == int'(PHC_COL_WR) || kind == int'(PHC_COL_WRA)))
        wr_count++;
    end
    foreach (writes[k]) check(writes[k].done && !writes[k].bad, $sformatf(
                              "write_fixed_chain: %s", writes[k].describe()));
    check(early.done && !early.bad && final_read.done && !final_read.bad,
          "write_fixed_chain: bad data on a read of the unit");
    $display("write_fixed_chain: pc %0d, %0d WR or WRA, write queue peak %0d, early read AR at %0d",
             pc, wr_count, chain_wq_peak[pc], early.hs_time);
    check(wr_count == 64, $sformatf("write_fixed_chain: %0d write commands for 64 writes", wr_count));
    check(chain_wq_peak[pc] == PHC_WQ_DEPTH, $sformatf(
          "write_fixed_chain: write queue peak %0d, the chain did not fill it", chain_wq_peak[pc]));
  endtask
`endif

  task automatic sched_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "ref_rowhit_hold": fork test_ref_rowhit_hold(); join
      "idle_first_order": fork test_idle_first_order(); join
      "ref_temp_mid_window": fork test_ref_temp_mid_window(); join
      "wtr_after_refresh": fork test_wtr_after_refresh(); join
      "write_b_readback_minbatch": fork test_write_b_readback_minbatch(); join
      "write_flood_read": fork test_write_flood_read(); join
      "promoted_miss": fork test_promoted_miss(); join
      "promoted_read_write_stream": fork test_promoted_read_write_stream(); join
      "write_starve_turnaround": fork test_write_starve_turnaround(); join
      "promoted_read_bg_stream": fork test_promoted_read_bg_stream(); join
      "ref_hot_max_wait": fork test_ref_hot_max_wait(); join
      "ref_rounding": fork test_ref_rounding(); join
      "idle_first_trfcpb": fork test_idle_first_trfcpb(); join
      "refresh_counters_match": fork test_refresh_counters_match(); join
      "ref_claim_saturated": fork test_ref_claim_saturated(); join
      "min_batch_length": fork test_min_batch_length(); join
      "ref_close_earliest": fork test_ref_close_earliest(); join
      "promoted_read_older_write_hit": fork test_promoted_older_hit(1'b0); join
      "promoted_write_older_read_hit": fork test_promoted_older_hit(1'b1); join
`ifndef PHC_GATE
      "write_fixed_chain": fork test_write_fixed_chain(); join
`endif
      default: found = 1'b0;
    endcase
  endtask
