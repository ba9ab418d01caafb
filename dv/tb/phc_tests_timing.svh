  // command spacing at the timing limits

  localparam int TIMING_GATE_XP = 32;
  localparam int TIMING_WAIT_LIMIT = 6000;
  localparam bit [15:0] TIMING_READS = 16'h0003;
  localparam bit [15:0] TIMING_WRITES = 16'h000c;

  // power state of the buses and the claim races seen
  bit timing_in_pd;
  int timing_ids;
  int timing_exact;
  int timing_floors;
  bit timing_race_on;
  bit timing_claim_q[2];
  longint timing_act_at[2] = '{-10, -10};
  longint timing_claim_at[2] = '{-10, -10};
  int timing_races[2];
  int timing_races_closed[2];
  int timing_races_bank[2];
  int timing_refpb_bank[2];
  int timing_debt_q[2];
  longint timing_tick_at[2] = '{-1, -1};
  int timing_act_bank[2];
  bit timing_closed_at_rise[2];
  int timing_claims[2];

  always @(posedge clk) timing_watch();

  task automatic timing_watch();
    bit claim[2];
    logic [15:0] claimed[2];
    int debt[2];
    if (dev_reset_n !== 1'b1) begin
      timing_in_pd = 1'b0;
      return;
    end
    if (row_valid[0] === 1'b1 && row_type[3:0] == PHC_ROW_PDE) timing_in_pd = 1'b1;
    if (row_valid[0] === 1'b1 && row_type[3:0] == PHC_ROW_PDX) timing_in_pd = 1'b0;
    if (!timing_race_on) return;

    // A claim raised in the cycle of an ACT pick sees that ACT on the bus in the cycle before or
    // after its rise.
`ifndef PHC_GATE
    claimed[0] = u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_claim;
    claimed[1] = u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_claim;
    debt[0] = int'($signed(u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_debt));
    debt[1] = int'($signed(u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_debt));
`else
    claimed = '{16'd0, 16'd0};
    debt = '{0, 0};
`endif
    claim[0] = |claimed[0];
    claim[1] = |claimed[1];
    for (int pc = 0; pc < 2; pc++) begin
      bit act = row_valid[pc] === 1'b1 && row_type[pc*4+:4] == PHC_ROW_ACT;
      int bank = int'({row_bg[pc*2+:2], row_ba[pc*2+:2]});
      bit rise = claim[pc] && !timing_claim_q[pc];
      if (rise) begin
        timing_claims[pc]++;
        timing_claim_at[pc] = cycle_count;
        timing_closed_at_rise[pc] = timing_all_closed(pc);
      end
      if ((rise && cycle_count - timing_act_at[pc] <= 1) ||
          (act && timing_claim_at[pc] == cycle_count - 1)) begin
        int racing = act ? bank : timing_act_bank[pc];
        timing_races[pc]++;
        if (timing_closed_at_rise[pc]) timing_races_closed[pc]++;
        if (claimed[pc][racing[3:0]]) timing_races_bank[pc]++;
      end
      if (act) begin
        timing_act_at[pc] = cycle_count;
        timing_act_bank[pc] = bank;
      end
      if (row_valid[pc] === 1'b1 && row_type[pc*4+:4] == PHC_ROW_REFPB) timing_refpb_bank[pc] = bank;
      if (debt[pc] > timing_debt_q[pc]) timing_tick_at[pc] = cycle_count;
      timing_debt_q[pc] = debt[pc];
      timing_claim_q[pc] = claim[pc];
    end
  endtask

  // every bank closed but the one the racing ACT may already have opened
  function automatic bit timing_all_closed(int pc);
    int open = 0;
    for (int b = 0; b < phc_dev_pkg::NUM_BANKS; b++)
      if (pc == 0 ? u_dev0.bank_open[b] : u_dev1.bank_open[b]) open++;
    return open <= 1;
  endfunction

  // command log of the device models
  function automatic void timing_log_start();
    u_dev0.command_log.delete();
    u_dev1.command_log.delete();
    u_dev0.command_log_on = 1'b1;
    u_dev1.command_log_on = 1'b1;
  endfunction

  function automatic void timing_log_stop();
    u_dev0.command_log_on = 1'b0;
    u_dev1.command_log_on = 1'b0;
  endfunction

  function automatic int timing_size(int pc);
    return (pc == 0) ? u_dev0.command_log.size() : u_dev1.command_log.size();
  endfunction

  function automatic phc_dev_pkg::dev_command_t timing_entry(int pc, int index);
    return (pc == 0) ? u_dev0.command_log[index] : u_dev1.command_log[index];
  endfunction

  function automatic bit [15:0] timing_row(logic [3:0] kind);
    return 16'(1) << kind;
  endfunction

  // first command at or after index from of one of the kinds, to bank (any bank if negative)
  function automatic int timing_find(int pc, bit row, bit [15:0] kinds, int bank, int from);
    for (int i = (from < 0) ? 0 : from; i < timing_size(pc); i++) begin
      phc_dev_pkg::dev_command_t e = timing_entry(pc, i);
      if (e.row == row && kinds[e.kind] && (bank < 0 || e.bank == bank)) return i;
    end
    return -1;
  endfunction

  function automatic string timing_name(phc_dev_pkg::dev_command_t e);
    string rows[10] = '{"ACT", "PRE", "PREA", "REFab", "REFpb", "MRS", "PDE", "PDX", "SRE", "SRX"};
    string cols[4] = '{"RD", "RDA", "WR", "WRA"};
    if (!e.row) return $sformatf("%s bank %0d", cols[e.kind%4], e.bank);
    if (e.kind >= 10) return $sformatf("row type %0d", e.kind);
    if (e.kind == int'(PHC_ROW_ACT) || e.kind == int'(PHC_ROW_PRE) || e.kind == int'(PHC_ROW_REFPB))
      return $sformatf("%s bank %0d", rows[e.kind], e.bank);
    return rows[e.kind];
  endfunction

  // The second command of a pair must come exactly spacing cycles after the first where the
  // stimulus makes it ready then. The earliest cycle the device model finds for it shows whether
  // the stimulus left any other rule binding, so a failure names the rule that allowed it.
  function automatic void timing_pair(string label, int pc, int first, int second, int spacing,
                                      bit exact);
    phc_dev_pkg::dev_command_t a;
    phc_dev_pkg::dev_command_t b;
    string text;
    if (first < 0 || second < 0) begin
      fail($sformatf("%s: pc%0d command pair missing from the log (%0d, %0d)", label, pc, first,
                     second));
      for (int i = 0; i < timing_size(pc); i++)
        $display("  pc%0d log %0d: %s at %0d", pc, i, timing_name(timing_entry(pc, i)),
                 timing_entry(pc, i).cycle);
      return;
    end
    a = timing_entry(pc, first);
    b = timing_entry(pc, second);
    text = $sformatf(
        "%s: pc%0d %s at %0d is %0d cycles after %s at %0d, %s %0d (rules allow %0d, %s)",
        label,
        pc,
        timing_name(
            b
        ),
        b.cycle,
        b.cycle - a.cycle,
        timing_name(
            a
        ),
        a.cycle,
        exact ? "expected exactly" : "needs at least",
        spacing,
        b.earliest - a.cycle,
        b.binding == "" ? "no rule" : b.binding
    );
    $display("%s", text);
    if (exact) begin
      timing_exact++;
      check(b.cycle - a.cycle == spacing && b.earliest == a.cycle + spacing, text);
    end else begin
      timing_floors++;
      check(b.cycle - a.cycle >= spacing, text);
    end
  endfunction

  // configuration
  function automatic phc_dev_pkg::phc_timing_t timing_table();
    return phc_dev_pkg::reset_table(int'(point));
  endfunction

  task automatic timing_load(phc_dev_pkg::phc_timing_t t, int mode = int'(PHC_REF_OFF),
                             int post = 8, int pull = 4, bit pd_enable = 1'b1, int pd_idle = 2,
                             int high = 24, int low = 8, int min_batch = 8, int cap = 96,
                             int order = 1);
    program_table(int'(point), t);
    set_refresh(mode, order, post, pull, 0, 1, 0);
    dev_refresh_cfg(mode, post);
    apb_write(PHC_R_PD, 32'(pd_enable) | 32'(pd_idle) << 16);
    apb_write(PHC_R_SCH_WM, 32'(high) | 32'(low) << 8 | 32'(min_batch) << 16);
    apb_write(PHC_R_SCH_AGE, 32'(cap));
    switch_point(int'(point));
    if (mode != int'(PHC_REF_OFF)) check_rules("timing table", mode, post, pull, pd_enable);
    $display("[%0d] timing table %p, refresh mode %0d P %0d pull-in %0d, PD %0d", cycle_count, t,
             mode, post, pull, pd_enable);
  endtask

  // stimulus
  function automatic phc_axi_burst timing_unit(bit write, int pc, int bg, int ba, int row,
                                               int col);
    phc_axi_burst burst = unit_burst(write, 8'(timing_ids % 64), mode0_addr(pc, bg, ba, row, col));
    timing_ids++;
    queue_burst(burst);
    return burst;
  endfunction

  task automatic timing_wait_pd();
    int waited = 0;
    while (!timing_in_pd && waited < TIMING_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(timing_in_pd, $sformatf("no power-down entry in %0d cycles", waited));
  endtask

  task automatic timing_wait_exit();
    int waited = 0;
    while (timing_in_pd && waited < TIMING_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(!timing_in_pd, $sformatf("no power-down exit in %0d cycles", waited));
  endtask

  // Power-down holds every command until tXP after PDX, so every unit of a case reaches its
  // queue before the first command of the case can issue.
  task automatic timing_gate();
    timing_wait_pd();
    repeat (2) @(posedge clk);
    timing_log_start();
  endtask

  // A write is done at its B response, before its command, so a case with power-down enabled
  // ends at the next entry.
  task automatic timing_case_end(bit until_pd = 1'b1);
    if (until_pd) timing_wait_exit();
    wait_idle();
    if (until_pd) timing_wait_pd();
    repeat (until_pd ? 10 : 200) @(posedge clk);
    timing_log_stop();
  endtask

  function automatic int timing_row_index(int pc, logic [3:0] kind, int from);
    return timing_find(pc, 1'b1, timing_row(kind), -1, from);
  endfunction

  // the first command after PDX, exactly tXP after it
  function automatic int timing_after_exit(string label, int pc, int xp);
    int pdx = timing_row_index(pc, PHC_ROW_PDX, 0);
    int next = (pdx < 0) ? -1 : pdx + 1;
    if (next >= timing_size(pc)) next = -1;
    timing_pair({label, " tXP"}, pc, pdx, next, xp, 1'b1);
    return pdx;
  endfunction

  // column pairs: three units to one row, then one unit to each of two banks
  task automatic timing_column_cases(string label, bit write, int pc, int row,
                                     phc_dev_pkg::phc_timing_t t);
    bit [15:0] kinds = write ? TIMING_WRITES : TIMING_READS;
    int rcd = write ? t.rcd_wr : t.rcd_rd;
    int pdx;
    int act;
    int first;
    int second;
    int third;

    // same bank
    timing_gate();
    for (int col = 0; col < 3; col++) void'(timing_unit(write, pc, 1, 2, row, col));
    timing_case_end();
    pdx = timing_after_exit(label, pc, t.xp);
    act = timing_find(pc, 1'b1, timing_row(PHC_ROW_ACT), 6, pdx);
    first = timing_find(pc, 1'b0, kinds, 6, act);
    second = timing_find(pc, 1'b0, kinds, 6, first + 1);
    third = timing_find(pc, 1'b0, kinds, 6, second + 1);
    timing_pair({label, write ? " tRCDWR" : " tRCDRD"}, pc, act, first, rcd, 1'b1);
    timing_pair({label, " tCCD_L one bank"}, pc, first, second, t.ccd_l, 1'b1);
    timing_pair({label, " tCCD_L one bank"}, pc, second, third, t.ccd_l, 1'b1);

    // two bank groups, then two banks of one group
    for (bit [1:0] group = 0; group < 2; group++) begin
      bit same_group = group[0];
      int bank_a = same_group ? 12 : 1;
      int bank_b = same_group ? 13 : 9;
      timing_gate();
      void'(timing_unit(write, pc, bank_a / 4, bank_a % 4, row + 1, 4));
      void'(timing_unit(write, pc, bank_b / 4, bank_b % 4, row + 2, 5));
      timing_case_end();
      pdx = timing_after_exit(label, pc, t.xp);
      first = timing_find(pc, 1'b0, kinds, -1, pdx);
      second = timing_find(pc, 1'b0, kinds, -1, first + 1);
      timing_pair({label, same_group ? " tCCD_L two banks" : " tCCD_S"}, pc, first, second,
                  same_group ? t.ccd_l : t.ccd_s, 1'b1);
    end
  endtask

  // RD after RD and WR after WR at tCCD_S 2 and tCCD_L 2 and 3
  task automatic test_timing_column_pairs(bit write);
    int row = $urandom_range(1000, 20000);
    for (int v = 0; v < 2; v++) begin
      phc_dev_pkg::phc_timing_t t = timing_table();
      int pc = (v + seed) % 2;
      t.rcd_rd = 4;
      t.rcd_wr = 4;
      t.ccd_s = 2;
      t.ccd_l = 2 + v;
      t.rrd_s = 1;
      t.rrd_l = 1;
      t.xp = TIMING_GATE_XP;
      t.pd = 1;
      timing_load(t);
      timing_column_cases($sformatf("%s tCCD_L %0d", write ? "write" : "read", t.ccd_l), write, pc,
                          row + 8 * v, t);
    end
  endtask

  // RD and WR after ACT at tRCDRD and tRCDWR 2 and 3, one unit each
  task automatic test_timing_activate_column();
    int row = $urandom_range(1000, 20000);
    for (int v = 0; v < 2; v++) begin
      phc_dev_pkg::phc_timing_t t = timing_table();
      int pc = (v + seed) % 2;
      t.rcd_rd = 2 + v;
      t.rcd_wr = 2 + v;
      t.xp = TIMING_GATE_XP;
      t.pd = 1;
      timing_load(t);
      for (bit [1:0] kind = 0; kind < 2; kind++) begin
        bit write = kind[0];
        string label = $sformatf("%s tRCD %0d", write ? "write" : "read", 2 + v);
        int pdx;
        int act;
        timing_gate();
        void'(timing_unit(write, pc, 2, 3, row + v, 7));
        timing_case_end();
        pdx = timing_after_exit(label, pc, t.xp);
        act = timing_row_index(pc, PHC_ROW_ACT, pdx);
        timing_pair(label, pc, act, timing_find(pc, 1'b0, write ? TIMING_WRITES : TIMING_READS, -1, act),
                    2 + v, 1'b1);
      end
    end
  endtask

  // ACT after ACT at tRRD_S and tRRD_L of 1 and 2
  task automatic test_timing_activate_pairs();
    int row = $urandom_range(1000, 20000);
    for (int v = 0; v < 2; v++) begin
      phc_dev_pkg::phc_timing_t t = timing_table();
      int pc = (v + seed) % 2;
      string label = $sformatf("tRRD_S %0d tRRD_L %0d", 1 + v, 2 - v);
      int pdx;
      int act[3];
      t.rrd_s = 1 + v;
      t.rrd_l = 2 - v;
      t.faw = 1;
      t.xp = TIMING_GATE_XP;
      t.pd = 1;
      timing_load(t);
      timing_gate();
      void'(timing_unit(1'b0, pc, 0, 0, row, 0));
      void'(timing_unit(1'b0, pc, 1, 0, row, 0));
      void'(timing_unit(1'b0, pc, 1, 1, row, 0));
      timing_case_end();
      pdx = timing_after_exit(label, pc, t.xp);
      act[0] = timing_row_index(pc, PHC_ROW_ACT, pdx);
      act[1] = timing_row_index(pc, PHC_ROW_ACT, act[0] + 1);
      act[2] = timing_row_index(pc, PHC_ROW_ACT, act[1] + 1);
      timing_pair({label, " tRRD_S"}, pc, act[0], act[1], t.rrd_s, 1'b1);
      timing_pair({label, " tRRD_L"}, pc, act[1], act[2], t.rrd_l, 1'b1);
    end
  endtask

  // With an age cap of one the oldest unit is promoted, so a row miss between two hits gets an
  // explicit PRE while the younger hit waits. The hit ahead of it is RD or WR because the younger
  // hit is queued.
  task automatic timing_miss_case(string label, bit write, int pc, int bank, int row,
                                  phc_dev_pkg::phc_timing_t t, bit check_close, bit check_rp);
    bit [15:0] kinds = write ? TIMING_WRITES : TIMING_READS;
    int pdx;
    int act;
    int column;
    int pre;
    int next;
    timing_gate();
    void'(timing_unit(write, pc, bank / 4, bank % 4, row, 0));
    void'(timing_unit(write, pc, bank / 4, bank % 4, row + 1, 1));
    void'(timing_unit(write, pc, bank / 4, bank % 4, row, 2));
    timing_case_end();
    pdx = timing_after_exit(label, pc, t.xp);
    act = timing_row_index(pc, PHC_ROW_ACT, pdx);
    column = timing_find(pc, 1'b0, kinds, bank, act);
    pre = timing_find(pc, 1'b1, timing_row(PHC_ROW_PRE), bank, column);
    next = timing_row_index(pc, PHC_ROW_ACT, pre);
    if (check_close)
      timing_pair({label, write ? " WL+2+tWR" : " tRTP"}, pc, column, pre,
                  write ? t.wl + 2 + t.wr : t.rtp, 1'b1);
    else timing_pair({label, " tRAS"}, pc, act, pre, t.ras, 1'b1);
    if (check_rp) timing_pair({label, " tRP"}, pc, pre, next, t.rp, 1'b1);

    // one PRE per closing
    check(timing_find(pc, 1'b1, timing_row(PHC_ROW_PRE), bank, pre + 1) < 0 ||
          timing_find(pc, 1'b1, timing_row(PHC_ROW_PRE), bank, pre + 1) > next, $sformatf(
          "%s: pc%0d second PRE to bank %0d before its ACT", label, pc, bank));
  endtask

  // PRE after RD at tRTP 1 and 2, after WR at tWR 1 and 2, ACT after PRE at tRP 1 and 2
  task automatic test_timing_precharge_pairs();
    int row = $urandom_range(1000, 20000);
    for (int v = 0; v < 2; v++) begin
      phc_dev_pkg::phc_timing_t t = timing_table();
      int pc = (v + seed) % 2;
      t.rcd_rd = 4;
      t.rcd_wr = 4;
      t.ras = 1;
      t.rc = 1;
      t.rp = 1 + v;
      t.rtp = 1 + v;
      t.wr = 1 + v;
      t.xp = TIMING_GATE_XP;
      t.pd = 1;
      timing_load(t, .cap(1));
      timing_miss_case($sformatf("read tRTP %0d tRP %0d", t.rtp, t.rp), 1'b0, pc, 5, row + 4 * v, t,
                       1'b1, 1'b1);
      timing_miss_case($sformatf("write tWR %0d tRP %0d", t.wr, t.rp), 1'b1, pc, 10, row + 4 * v, t,
                       1'b1, 1'b1);
    end
  endtask

  // PRE after ACT at tRAS and ACT after ACT of one bank at tRC
  task automatic test_timing_row_cycle();
    int row = $urandom_range(1000, 20000);
    phc_dev_pkg::phc_timing_t t = timing_table();
    int pc = seed % 2;
    int pdx;
    int first;
    t.rcd_rd = 4;
    t.rcd_wr = 4;
    t.ras = 12;
    t.rtp = 1;
    t.wr = 1;
    t.rp = 2;
    t.rc = 20;
    t.xp = TIMING_GATE_XP;
    t.pd = 1;
    timing_load(t, .cap(1));
    timing_miss_case("read tRAS 12", 1'b0, pc, 3, row, t, 1'b0, 1'b0);
    timing_miss_case("write tRAS 12", 1'b1, pc, 14, row, t, 1'b0, 1'b0);

    // a single hit closes with RDA, and the miss behind it waits for tRC
    timing_gate();
    void'(timing_unit(1'b0, pc, 1, 1, row + 2, 0));
    void'(timing_unit(1'b0, pc, 1, 1, row + 3, 0));
    timing_case_end();
    pdx = timing_after_exit("tRC 20", pc, t.xp);
    first = timing_row_index(pc, PHC_ROW_ACT, pdx);
    timing_pair("tRC 20", pc, first, timing_find(pc, 1'b1, timing_row(PHC_ROW_ACT), 5, first + 1),
                t.rc, 1'b1);
  endtask

  // RD after WR at tWTR_S and tWTR_L of 1 and 2, WR after RD at tRTW 1 and 2
  task automatic test_timing_turnaround_pairs();
    int row = $urandom_range(1000, 20000);
    for (int v = 0; v < 2; v++) begin
      phc_dev_pkg::phc_timing_t t = timing_table();
      int pc = (v + seed) % 2;
      int pdx;
      int first;
      int second;
      t.rcd_rd = 4;
      t.rcd_wr = 2;
      t.wtr_s = 1 + v;
      t.wtr_l = 2 - v;
      t.rtw = 1 + v;
      t.xp = TIMING_GATE_XP;
      t.pd = 1;

      // A high watermark of one and a low one of zero give the write its batch first.
      timing_load(t, .high(1), .low(0), .min_batch(0));
      for (bit [1:0] group = 0; group < 2; group++) begin
      bit same_group = group[0];
        string label = same_group ? $sformatf("WL+2+tWTR_L %0d", t.wtr_l) :
            $sformatf("WL+2+tWTR_S %0d", t.wtr_s);
        timing_gate();
        void'(timing_unit(1'b1, pc, 2, 0, row + v, 3));
        void'(timing_unit(1'b0, pc, same_group ? 2 : 3, 1, row + v, 4));
        timing_case_end();
        pdx = timing_after_exit(label, pc, t.xp);
        first = timing_find(pc, 1'b0, TIMING_WRITES, 8, pdx);
        second = timing_find(pc, 1'b0, TIMING_READS, same_group ? 9 : 13, first);
        timing_pair(label, pc, first, second, t.wl + 2 + (same_group ? t.wtr_l : t.wtr_s), 1'b1);
      end

      // the read batch ends when its queue empties
      timing_load(t);
      begin
        string label = $sformatf("tRTW %0d", t.rtw);
        timing_gate();
        void'(timing_unit(1'b0, pc, 0, 2, row + v, 5));

        // the read turns the batch before the write arrives
        repeat (8) @(posedge clk);
        void'(timing_unit(1'b1, pc, 1, 2, row + v, 6));
        timing_case_end();
        pdx = timing_after_exit(label, pc, t.xp);
        first = timing_find(pc, 1'b0, TIMING_READS, 2, pdx);
        second = timing_find(pc, 1'b0, TIMING_WRITES, 6, first);
        timing_pair(label, pc, first, second, t.rtw, 1'b1);
      end
    end
  endtask

  // four ACTs in four bank groups at tRRD_S 1, then a fifth and a sixth at tFAW 8
  task automatic test_timing_faw_fifth();
    int row = $urandom_range(1000, 20000);
    phc_dev_pkg::phc_timing_t t = timing_table();
    int pc = seed % 2;
    int pdx;
    int act[6];
    t.rrd_s = 1;
    t.rrd_l = 1;
    t.faw = 8;
    t.xp = TIMING_GATE_XP;
    t.pd = 1;
    timing_load(t);
    for (int round = 0; round < 2; round++) begin
      timing_gate();
      for (int i = 0; i < 6; i++) void'(timing_unit(1'b0, pc, i % 4, i / 4 + 2 * round, row, i));
      timing_case_end();
      pdx = timing_after_exit("tFAW 8", pc, t.xp);
      act[0] = timing_row_index(pc, PHC_ROW_ACT, pdx);
      for (int i = 1; i < 6; i++) act[i] = timing_row_index(pc, PHC_ROW_ACT, act[i-1] + 1);
      for (int i = 1; i < 4; i++) timing_pair("tRRD_S 1 under tFAW", pc, act[i-1], act[i], 1, 1'b1);
      timing_pair("tFAW 8 fifth ACT", pc, act[0], act[4], t.faw, 1'b1);
      timing_pair("tFAW 8 sixth ACT", pc, act[1], act[5], t.faw, 1'b1);
    end
  endtask

  // The refresh engine learns of its REF only from the bus, so a REF after a REF is checked for
  // never early only. An ACT after a REF comes from the scheduler, whose row-hit stream keeps a
  // unit queued for the refreshed bank, and must come exactly tRFC after it.
  task automatic test_timing_refresh_pairs();
    int row = $urandom_range(1000, 20000);
    for (int v = 0; v < 3; v++) begin
      phc_dev_pkg::phc_timing_t t = timing_table();
      bit all_bank = (v == 2);
      int mode = all_bank ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK);
      int pc = (v + seed) % 2;
      int bank = 6 + v;
      int refs = 0;
      int last = -1;
      int closest = 1 << 20;
      t.rrefd = 1 + v % 2;
      // the all-bank progress constraint at one tick per claim needs 119 >= 14 + 2 x tRFCab
      if (all_bank) begin
        t.refi_ab = 240;
        t.rfc_ab = 52;
      end

      // the pull-ins after SRX come close together
      timing_log_start();
      timing_load(t, mode, 2, all_bank ? 0 : 4, 1'b0);
      u_dev0.ref_count_on = 1'b1;
      u_dev1.ref_count_on = 1'b1;
      sched_stream_start(1'b0, 8'd70, pc, bank / 4, bank % 4, row + v, 4, 0);
      repeat (all_bank ? 1600 : 3000) @(posedge clk);
      sched_stream_end();
      timing_case_end(1'b0);
      u_dev0.ref_count_on = 1'b0;
      u_dev1.ref_count_on = 1'b0;

      for (int i = 0; i < timing_size(pc); i++) begin
        phc_dev_pkg::dev_command_t e = timing_entry(pc, i);
        if (!e.row) continue;
        if (!all_bank && e.kind == int'(PHC_ROW_REFPB)) begin
          if (last >= 0) begin
            if (e.cycle - timing_entry(pc, last).cycle < closest)
              closest = e.cycle - timing_entry(pc, last).cycle;
            timing_pair($sformatf("tRREFD %0d", t.rrefd), pc, last, i, t.rrefd, 1'b0);
          end
          last = i;
        end
        if ((all_bank && e.kind == int'(PHC_ROW_REFAB)) ||
            (!all_bank && e.kind == int'(PHC_ROW_REFPB) && e.bank == bank)) begin
          int act = timing_find(pc, 1'b1, timing_row(PHC_ROW_ACT), bank, i + 1);
          refs++;
          if (act >= 0)
            timing_pair(all_bank ? "ACT after REFab" : "ACT after REFpb", pc, i, act,
                        all_bank ? t.rfc_ab : t.rfc_pb, 1'b1);
        end
      end
      $display("refresh pairs %0d: %0d REF to the streamed bank, closest REFpb pair %0d cycles", v,
               refs, closest);
      check(refs > 0, $sformatf("refresh pairs %0d: no REF reached the streamed bank %0d of pc%0d",
                                v, bank, pc));
      check(all_bank || closest < (1 << 20), $sformatf(
            "refresh pairs %0d: no two REFpb on pc%0d", v, pc));
    end
  endtask

  // Power-state commands come from the power unit, which learns of its own command only from
  // the bus, so these are checked for never early only. The ACT after PDX comes from the
  // scheduler with its unit queued and must come exactly tXP after it.
  task automatic timing_exit_case(string label, int pc, int row, phc_dev_pkg::phc_timing_t t,
                                  bit write);
    int pde;
    int pdx;
    int last;
    timing_log_start();

    // a unit before the entry for the data spacing to PDE
    void'(timing_unit(write, pc, 3, 3, row, 1));
    if (timing_in_pd) timing_wait_exit();
    wait_idle();
    timing_wait_pd();
    void'(timing_unit(1'b0, pc, 0, 3, row, 2));
    timing_case_end();
    last = timing_find(pc, 1'b0, write ? TIMING_WRITES : TIMING_READS, 15, 0);
    pde = timing_row_index(pc, PHC_ROW_PDE, last);
    pdx = timing_row_index(pc, PHC_ROW_PDX, pde);
    timing_pair({label, write ? " WR to PDE" : " RD to PDE"}, pc, last, pde,
                write ? t.wl + 2 + t.wr : t.rl + 2, 1'b0);
    timing_pair({label, " tPD"}, pc, pde, pdx, t.pd, 1'b0);
    timing_pair({label, " tXP"}, pc, pdx, timing_row_index(pc, PHC_ROW_ACT, pdx), t.xp, 1'b1);
  endtask

  task automatic timing_switch_case(string label, phc_dev_pkg::phc_timing_t t);
    for (int pc = 0; pc < 2; pc++) begin
      int prea;
      int sre;
      int srx;
      int mrs;
      int count = 0;
      prea = timing_row_index(pc, PHC_ROW_PREA, 0);
      sre = timing_row_index(pc, PHC_ROW_SRE, prea);
      srx = timing_row_index(pc, PHC_ROW_SRX, sre);
      mrs = timing_row_index(pc, PHC_ROW_MRS, srx);
      timing_pair({label, " SRE after PREA tRP"}, pc, prea, sre, t.rp, 1'b0);
      timing_pair({label, " tCKESR"}, pc, sre, srx, t.ckesr, 1'b0);
      timing_pair({label, " tXS"}, pc, srx, mrs, t.xs, 1'b0);
      while (mrs >= 0) begin
        int next = timing_row_index(pc, PHC_ROW_MRS, mrs + 1);
        count++;
        if (next >= 0) timing_pair({label, " tMRD"}, pc, mrs, next, t.mrd, 1'b0);
        mrs = next;
      end
      check(count == PHC_MR_NUM, $sformatf("%s: pc%0d %0d MRS after SRX, expected %0d", label, pc,
                                           count, PHC_MR_NUM));
    end
  endtask

  // tPD, tXP, tMRD, tCKESR and tXS of 1 and 2, RD and WR to PDE
  task automatic test_timing_power_pairs();
    int row = $urandom_range(1000, 20000);
    for (int v = 0; v < 2; v++) begin
      phc_dev_pkg::phc_timing_t t = timing_table();
      int pc = (v + seed) % 2;
      t.rp = 1 + v;
      t.mrd = 1 + v;
      t.ckesr = 1 + v;
      t.xs = 1 + v;
      t.wr = 1 + v;

      // tPD holds the exit until the unit is queued
      t.xp = 1 + v;
      t.pd = 16;
      timing_load(t, .pd_idle(1));
      timing_log_start();
      switch_point(int'(point));
      timing_log_stop();
      timing_switch_case($sformatf("switch tMRD %0d", t.mrd), t);
      timing_exit_case($sformatf("tXP %0d", t.xp), pc, row + v, t, 1'b0);
      timing_exit_case($sformatf("tXP %0d", t.xp), pc, row + v + 2, t, 1'b1);

      t.xp = TIMING_GATE_XP;
      t.pd = 1 + v;
      timing_load(t, .pd_idle(1));
      timing_exit_case($sformatf("tPD %0d", t.pd), pc, row + v + 4, t, 1'b0);
    end
  endtask

  // Writes to one pseudo-channel only leave write recovery pending there, and the channel-wide
  // commands of a power-down entry and a switch must still meet on both buses (pair checker).
  task automatic test_timing_channel_wide_split();
    int row = $urandom_range(1000, 20000);
    phc_dev_pkg::phc_timing_t t = timing_table();
    int checked = u_pair.commands_checked;
    t.wr = 12;
    timing_load(t, .pd_idle(1));
    for (int round = 0; round < 4; round++) begin
      int pc = (round + seed) % 2;
      timing_log_start();
      for (int i = 0; i < 3; i++) void'(timing_unit(1'b1, pc, i, 1, row + round, i));
      if (round >= 2) begin
        repeat (round == 2 ? 4 : 12) @(posedge clk);
        switch_point(int'(point));
        wait_idle();
        timing_wait_pd();
        repeat (10) @(posedge clk);
        timing_log_stop();
      end else begin
        timing_case_end();
      end
      for (int kind = int'(PHC_ROW_MRS); kind <= int'(PHC_ROW_SRX); kind++) begin
        int a = timing_row_index(0, 4'(kind), 0);
        int b = timing_row_index(1, 4'(kind), 0);
        if (a >= 0 || b >= 0)
          check(a >= 0 && b >= 0 && timing_entry(0, a).cycle == timing_entry(1, b).cycle, $sformatf(
                "channel-wide split round %0d: first row type %0d at %0d on pc0 and %0d on pc1",
                round, kind, a < 0 ? -1 : timing_entry(0, a).cycle,
                b < 0 ? -1 : timing_entry(1, b).cycle));
      end
      begin
        int last = timing_find(pc, 1'b0, TIMING_WRITES, -1, 0);
        int entry = timing_row_index(pc, round >= 2 ? PHC_ROW_SRE : PHC_ROW_PDE, 0);
        while (timing_find(pc, 1'b0, TIMING_WRITES, -1, last + 1) >= 0 &&
               timing_find(pc, 1'b0, TIMING_WRITES, -1, last + 1) < entry)
          last = timing_find(pc, 1'b0, TIMING_WRITES, -1, last + 1);
        timing_pair($sformatf("channel-wide split round %0d", round), pc, last, entry,
                    t.wl + 2 + t.wr, 1'b0);
      end
    end
    check(u_pair.commands_checked > checked + 20, $sformatf(
          "channel-wide split: only %0d channel-wide commands checked", u_pair.commands_checked - checked));
  endtask

  // One read at a time, timed so that its ACT reaches the bus around a refresh tick, so that the
  // claim rises in the cycle the ACT is picked. In per-bank mode the read goes to the next bank of
  // the fixed order. The delay from queueing a read to its ACT is measured first.
  task automatic timing_claim_steer(int pc, bit all_bank, int period, int trials);
    int row = $urandom_range(1000, 20000);
    longint queued;
    longint delay;
    int waited = 0;
    queued = cycle_count;
    void'(timing_unit(1'b0, pc, 2, 2, row, 0));
    while (timing_act_at[pc] < queued && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    delay = timing_act_at[pc] - queued;
    wait_idle();
    waited = 0;
    while (timing_tick_at[pc] < queued && waited < 2 * period) begin
      @(posedge clk);
      waited++;
    end
    check(timing_tick_at[pc] >= queued && delay > 0 && delay < 100, $sformatf(
          "claim steer pc%0d: no tick seen or no ACT delay (%0d)", pc, delay));
    for (int j = 0; j < trials; j++) begin
      longint tick = timing_tick_at[pc];
      longint at;
      int bank = all_bank ? $urandom_range(15) : (timing_refpb_bank[pc] + 1) % 16;
      while (tick - delay + j % 8 - 4 <= cycle_count + 2) tick += period;
      at = tick - delay + j % 8 - 4;
      while (cycle_count < at) @(posedge clk);
      void'(timing_unit(1'b0, pc, bank / 4, bank % 4, row + j + 1, j % 16));
      wait_idle();
    end
  endtask

  // refresh claims meeting ACT picks under dense row misses and around the ticks, all-bank and
  // per-bank
  task automatic test_timing_claim_activate();
`ifdef PHC_GATE
    fail("the claim race count reads the refresh checker, which the gate-level build leaves out");
`else
    for (int v = 0; v < 2; v++) begin
      phc_dev_pkg::phc_timing_t t = timing_table();
      bit all_bank = (v == 0);
      int races[2];
      int closed[2];
      int same_bank[2];
      int claims[2];
      int pres = 0;
      t.xs = 30;
      // the all-bank progress constraint at one tick per claim needs 119 >= 14 + 2 x tRFCab
      if (all_bank) begin
        t.refi_ab = 240;
        t.rfc_ab = 52;
      end
      timing_load(t, all_bank ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK), 2, 0, 1'b0,
                  .order(0));
      races = timing_races;
      closed = timing_races_closed;
      same_bank = timing_races_bank;
      claims = timing_claims;
      u_dev0.ref_count_on = 1'b1;
      u_dev1.ref_count_on = 1'b1;
      timing_race_on = 1'b1;
      timing_log_start();
      backpressure(0, 100);
      for (int i = 0; i < 6000; i++) begin
        if (master.pending() < (all_bank ? 2 : 12))
          void'(timing_unit(percent(15), $urandom_range(1), $urandom_range(3), $urandom_range(3),
                            $urandom_range(32767), $urandom_range(15)));
        @(posedge clk);
      end
      wait_idle();
      timing_claim_steer(0, all_bank, all_bank ? t.refi_ab - 1 : t.refi_pb - 1, 24);
      timing_claim_steer(1, all_bank, all_bank ? t.refi_ab - 1 : t.refi_pb - 1, 24);
      timing_case_end(1'b0);
      timing_race_on = 1'b0;
      u_dev0.ref_count_on = 1'b0;
      u_dev1.ref_count_on = 1'b0;
      for (int pc = 0; pc < 2; pc++)
        for (int i = 0; i < timing_size(pc); i++)
          if (timing_entry(pc, i).row && timing_entry(pc, i).kind == int'(PHC_ROW_PRE)) pres++;
      for (int pc = 0; pc < 2; pc++) begin
        $display(
            "claim race %s pc%0d: %0d claims, %0d beside an ACT, %0d with every other bank closed, %0d ACT to a claimed bank",
            all_bank ? "all-bank" : "per-bank", pc, timing_claims[pc] - claims[pc],
            timing_races[pc] - races[pc], timing_races_closed[pc] - closed[pc],
            timing_races_bank[pc] - same_bank[pc]);
        check(timing_races[pc] > races[pc], $sformatf(
              "claim race %s pc%0d: no claim rose beside an ACT", all_bank ? "all-bank" : "per-bank", pc));
      end
      $display("claim race %s: %0d PRE", all_bank ? "all-bank" : "per-bank", pres);
      if (all_bank)
        check(timing_races_closed[0] + timing_races_closed[1] > closed[0] + closed[1],
              "claim race all-bank: no claim with every bank closed rose beside an ACT");
      else
        check(timing_races_bank[0] + timing_races_bank[1] > same_bank[0] + same_bank[1],
              "claim race per-bank: no ACT to a claimed bank beside its claim");
      check(u_dev0.ref_count_checked != 0 && u_dev1.ref_count_checked != 0,
            "claim race: no REF count checked");
    end
`endif
  endtask

  // Each unit's own command must not issue twice where a parameter of one lets no mask apply: PDX
  // at tXP 1, the MRS run at tMRD 1, and REFpb at tRREFD 1 with a debt of one and no pull-in
  // (the device model counts the REFs against the ticks).
  task automatic test_timing_single_issue();
    int row = $urandom_range(1000, 20000);
    phc_dev_pkg::phc_timing_t t = timing_table();
    bit [31:0] value;
    int samples = 0;
    int low = 0;
    int high = 0;
    t.xp = 1;
    t.mrd = 1;
    t.rrefd = 1;
    t.xs = 8;
    t.pd = 4;
    timing_load(t, int'(PHC_REF_PER_BANK), 1, 0, 1'b1, 4);
    for (int round = 0; round < 2; round++) begin
      timing_log_start();
      switch_point(int'(point));
      timing_log_stop();
      timing_switch_case("single issue tMRD 1", t);
    end
    u_dev0.ref_count_on = 1'b1;
    u_dev1.ref_count_on = 1'b1;
    timing_log_start();
    for (int i = 0; i < 400; i++) begin
      if (percent(30)) begin
        void'(timing_unit(percent(20), $urandom_range(1), $urandom_range(3), $urandom_range(3),
                          row + $urandom_range(3), $urandom_range(15)));
      end
      repeat ($urandom_range(12)) @(posedge clk);
      apb_read(PHC_R_DEBT, value);
      samples++;
      for (int pc = 0; pc < 2; pc++) begin
        int debt = int'($signed(value[pc*8+:5]));
        if (debt < low) low = debt;
        if (debt > high) high = debt;
      end
    end
    timing_case_end();
    u_dev0.ref_count_on = 1'b0;
    u_dev1.ref_count_on = 1'b0;
    $display("single issue: %0d DEBT samples from %0d to %0d, %0d and %0d REFs counted", samples,
             low, high, u_dev0.ref_count_checked, u_dev1.ref_count_checked);
    check(low >= 0 && high <= 1, $sformatf("single issue: debt seen from %0d to %0d, bound 0 to 1",
                                           low, high));
    check(u_dev0.ref_count_checked != 0 && u_dev1.ref_count_checked != 0,
          "single issue: no REF count checked");
    for (int pc = 0; pc < 2; pc++) begin
      int exits = 0;
      for (int i = 0; i < timing_size(pc); i++) begin
        phc_dev_pkg::dev_command_t e = timing_entry(pc, i);
        if (e.row && e.kind == int'(PHC_ROW_PDX)) begin
          exits++;
          if (i + 1 < timing_size(pc)) timing_pair("single issue tXP 1", pc, i, i + 1, 1, 1'b0);
        end
        if (e.row && e.kind == int'(PHC_ROW_REFPB)) begin
          int next = timing_row_index(pc, PHC_ROW_REFPB, i + 1);
          if (next >= 0) timing_pair("single issue tRREFD 1", pc, i, next, 1, 1'b0);
        end
      end
      check(exits > 0, $sformatf("single issue: no power-down exit on pc%0d", pc));
    end
  endtask

  // Two units to closed banks, the second queued a few cycles after the first, both while the
  // device is in power-down. Once PDX releases them, the second ACT must follow the first by
  // exactly tRRD, whichever queues the units are in.
  task automatic timing_two_act_case(string label, int pc, bit first_write, bit second_write,
                                     int bank_a, int bank_b, int row, phc_dev_pkg::phc_timing_t t);
    bit same_group = (bank_a / 4 == bank_b / 4);
    int pdx;
    int act[2];
    timing_gate();
    void'(timing_unit(first_write, pc, bank_a / 4, bank_a % 4, row, 1));
    repeat (4) @(posedge clk);
    void'(timing_unit(second_write, pc, bank_b / 4, bank_b % 4, row + 1, 2));
    timing_case_end();
    pdx = timing_after_exit(label, pc, t.xp);
    act[0] = timing_row_index(pc, PHC_ROW_ACT, pdx);
    act[1] = (act[0] < 0) ? -1 : timing_row_index(pc, PHC_ROW_ACT, act[0] + 1);
    timing_pair({label, same_group ? " tRRD_L" : " tRRD_S"}, pc, act[0], act[1],
                same_group ? t.rrd_l : t.rrd_s, 1'b1);
    if (act[0] >= 0 && act[1] >= 0)
      check(timing_entry(pc, act[0]).bank == bank_a && timing_entry(pc, act[1]).bank == bank_b,
            $sformatf("%s: pc%0d ACTs to banks %0d and %0d, expected %0d then %0d", label, pc,
                      timing_entry(pc, act[0]).bank, timing_entry(pc, act[1]).bank, bank_a,
                      bank_b));
  endtask

  // ACTs of a read and a write at tRRD_S and tRRD_L of 1 and 2, with the read batch and with the
  // write batch current
  task automatic test_timing_activate_read_write();
    int row = $urandom_range(1000, 20000);
    for (int v = 0; v < 2; v++) begin
      phc_dev_pkg::phc_timing_t t = timing_table();
      t.rrd_s = 1 + v;
      t.rrd_l = 1 + v;
      t.xp = TIMING_GATE_XP;
      t.pd = 1;
      for (int order = 0; order < 2; order++) begin
        bit write_first = order[0];
        for (int group = 0; group < 2; group++) begin
          int pc = (v + group + seed) % 2;
          int bank_a = (group == 1) ? 4 + 2 * order : 1 + order;
          int bank_b = (group == 1) ? bank_a + 1 : bank_a + 8;
          string label = write_first ? "write then read" : "read then write";
          label = $sformatf("%s tRRD %0d", label, t.rrd_s);

          // A high watermark of one and a low one of zero give the write its batch first.
          if (group == 0) begin
            if (write_first) timing_load(t, .high(1), .low(0), .min_batch(0));
            else timing_load(t);
          end
          timing_two_act_case(label, pc, write_first, !write_first, bank_a, bank_b,
                              row + 4 * v + 2 * order + group, t);
        end
      end
    end
  endtask

  // ACTs of two reads and of two writes at tRRD 1
  task automatic test_timing_activate_same_queue();
    int row = $urandom_range(1000, 20000);
    phc_dev_pkg::phc_timing_t t = timing_table();
    t.rrd_s = 1;
    t.rrd_l = 1;
    t.xp = TIMING_GATE_XP;
    t.pd = 1;
    for (int kind = 0; kind < 2; kind++) begin
      bit write = kind[0];
      if (write) timing_load(t, .high(1), .low(0), .min_batch(0));
      else timing_load(t);
      for (int group = 0; group < 2; group++) begin
        int pc = (kind + group + seed) % 2;
        int bank_a = 2 + 4 * group;
        int bank_b = group == 1 ? bank_a + 1 : bank_a + 8;
        string label = write ? "two writes tRRD 1" : "two reads tRRD 1";
        timing_two_act_case(label, pc, write, write, bank_a, bank_b, row + 2 * kind + group, t);
      end
    end
  endtask

  // cycles from the AR handshake of a single read to its ACT, with power-down off and every bank
  // closed
  task automatic timing_read_delay(int pc, int bank, int row, output int delay);
    phc_axi_burst read;
    int act;
    timing_log_start();
    read = timing_unit(1'b0, pc, bank / 4, bank % 4, row, 3);
    wait_idle();
    repeat (20) @(posedge clk);
    timing_log_stop();
    act = timing_row_index(pc, PHC_ROW_ACT, 0);
    delay = (act < 0) ? -1 : int'(longint'(timing_entry(pc, act).cycle) - read.hs_time);
    $display("pc%0d ACT %0d cycles after the AR handshake with power-down off", pc, delay);
    check(act >= 0, $sformatf("read delay: no ACT on pc%0d", pc));
  endtask

  // A single read arrives long after PDE, and its ACT must come exactly tXP after PDX. This holds
  // only if the read can be picked in the cycle of PDX, which the delay measured with power-down
  // off shows.
  task automatic timing_exit_late_read(string label, int pc, int bank, int row, int delay,
                                       phc_dev_pkg::phc_timing_t t);
    phc_axi_burst read;
    int pdx;
    int next;
    timing_wait_pd();
    repeat (40) @(posedge clk);
    timing_log_start();
    read = timing_unit(1'b0, pc, bank / 4, bank % 4, row, 3);
    timing_case_end();
    pdx = timing_after_exit(label, pc, t.xp);
    next = timing_row_index(pc, PHC_ROW_ACT, pdx);
    check(pdx >= 0 && next == pdx + 1 && timing_entry(pc, next).bank == bank, $sformatf(
          "%s: pc%0d the first command after PDX is not the ACT to bank %0d", label, pc, bank));
    if (pdx >= 0) begin
      $display("%s: pc%0d AR handshake at %0d, PDX at %0d", label, pc, read.hs_time,
               timing_entry(pc, pdx).cycle);
      check(read.hs_time + longint'(delay) <= longint'(timing_entry(pc, pdx).cycle) + 1, $sformatf(
            "%s: pc%0d PDX at %0d before the read can be picked (AR at %0d, ACT %0d later unloaded)",
            label, pc, timing_entry(pc, pdx).cycle, read.hs_time, delay));
    end
  endtask

  // tXP of 1: a read sent long after PDE with tPD at its reset value, then a read and a write sent
  // right after PDE with tPD 16, so that PDX waits for tPD with the unit queued
  task automatic test_timing_exit_txp_one();
    int row = $urandom_range(1000, 20000);
    phc_dev_pkg::phc_timing_t t = timing_table();
    int delay[2];
    t.xp = 1;
    timing_load(t, .pd_enable(1'b0));
    for (int pc = 0; pc < 2; pc++) begin
      repeat (20) @(posedge clk);
      timing_read_delay(pc, 5 + 6 * pc, row + 4 + pc, delay[pc]);
    end
    timing_load(t);
    for (int i = 0; i < 2; i++) begin
      int pc = (i + seed) % 2;
      timing_exit_late_read("late read tXP 1", pc, 5 + 6 * i, row + i, delay[pc], t);
    end
    t.pd = 16;
    timing_load(t, .pd_idle(1));
    timing_exit_case("read after PDE tXP 1", seed % 2, row + 2, t, 1'b0);
    timing_exit_case("write after PDE tXP 1", (seed + 1) % 2, row + 3, t, 1'b1);
  endtask

  // Eight units to bank 0 of every bank group start a batch, and one unit of the other kind is
  // sent once the first column command of the batch is out. The batch ends when its queue
  // empties, and the first column command of the other kind must follow its last one exactly by
  // tRTW (WR after RD) or WL + 2 + tWTR (RD after WR).
  task automatic timing_batch_end_case(string label, bit write_batch, int pc, int row,
                                       phc_dev_pkg::phc_timing_t t);
    bit [15:0] batch = write_batch ? TIMING_WRITES : TIMING_READS;
    bit [15:0] other = write_batch ? TIMING_READS : TIMING_WRITES;
    int waited = 0;
    int turn;
    int last = -1;
    int count = 0;
    int spacing;
    timing_gate();
    for (int i = 0; i < 8; i++) void'(timing_unit(write_batch, pc, i % 4, 0, row, i / 4));
    while (timing_find(pc, 1'b0, batch, -1, 0) < 0 && waited < TIMING_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    void'(timing_unit(!write_batch, pc, 1, 2, row + 1, 5));
    timing_case_end();
    turn = timing_find(pc, 1'b0, other, -1, 0);
    for (int i = 0; i < (turn < 0 ? timing_size(pc) : turn); i++)
      if (!timing_entry(pc, i).row && batch[timing_entry(pc, i).kind]) begin
        last = i;
        count++;
      end
    check(count == 8, $sformatf("%s: pc%0d %0d column commands of the batch before the turn, not 8",
                                label, pc, count));
    if (write_batch && last >= 0)
      spacing = t.wl + 2 + ((timing_entry(pc, last).bank / 4 == 1) ? t.wtr_l : t.wtr_s);
    else spacing = t.rtw;
    timing_pair(label, pc, last, turn, spacing, 1'b1);
  endtask

  // WR after the last RD of a read batch at tRTW 1, and RD after the last WR of a write batch at
  // its smallest legal spacing (WL 2, tWTR_S and tWTR_L 1), each at tCCD 2 and 4
  task automatic test_timing_batch_end_turn();
    int row = $urandom_range(1000, 20000);
    for (int v = 0; v < 2; v++) begin
      phc_dev_pkg::phc_timing_t t = timing_table();
      t.wl = 2;
      t.rtw = 1;
      t.wtr_s = 1;
      t.wtr_l = 1;
      t.ccd_s = 2 + 2 * v;
      t.ccd_l = 2 + 2 * v;
      t.xp = TIMING_GATE_XP;
      t.pd = 1;
      timing_load(t, .min_batch(0));
      timing_batch_end_case($sformatf("WR after the read batch tRTW 1 tCCD %0d", t.ccd_s), 1'b0,
                            (v + seed) % 2, row + 4 * v, t);
      timing_load(t, .high(1), .low(0), .min_batch(0));
      timing_batch_end_case($sformatf("RD after the write batch WL+2+tWTR 5 tCCD %0d", t.ccd_s),
                            1'b1, (v + seed + 1) % 2, row + 4 * v + 2, t);
    end
  endtask

  // The power unit spaces its own commands exactly: MR0 tXS after SRX and every MRS tMRD after the
  // one before, here at 1 and 2 in the tables of three points, each taken at its switch.
  task automatic test_timing_switch_exit_one();
    phc_dev_pkg::phc_timing_t t[3];
    int order[4] = '{0, 1, 2, 0};
    int xs[3] = '{1, 2, 1};
    int mrd[3] = '{1, 1, 2};
    for (int p = 0; p < 3; p++) begin
      t[p] = phc_dev_pkg::reset_table(p);
      t[p].xs = xs[p];
      t[p].mrd = mrd[p];
      if (p != int'(point)) program_table(p, t[p]);
    end
    timing_load(t[int'(point)], .pd_enable(1'b0));
    foreach (order[i]) begin
      int target = order[i];
      string label = $sformatf("switch to point %0d tXS %0d tMRD %0d", target, t[target].xs,
                               t[target].mrd);
      timing_log_start();
      switch_point(target);
      timing_log_stop();
      for (int pc = 0; pc < 2; pc++) begin
        int srx = timing_row_index(pc, PHC_ROW_SRX, 0);
        int mrs = (srx < 0) ? -1 : timing_row_index(pc, PHC_ROW_MRS, srx);
        int count = 0;
        timing_pair({label, " tXS"}, pc, srx, mrs, t[target].xs, 1'b1);
        while (mrs >= 0) begin
          int next = timing_row_index(pc, PHC_ROW_MRS, mrs + 1);
          count++;
          if (next >= 0) timing_pair({label, " tMRD"}, pc, mrs, next, t[target].mrd, 1'b1);
          else if (mrs + 1 < timing_size(pc))
            timing_pair({label, " MR7 to the next command"}, pc, mrs, mrs + 1, t[target].mrd, 1'b0);
          mrs = next;
        end
        check(count == PHC_MR_NUM, $sformatf("%s: pc%0d %0d MRS after SRX, expected %0d", label, pc,
                                             count, PHC_MR_NUM));
      end
    end
  endtask

  task automatic timing_tests(string name, output bit found);
    found = 1'b1;
    backpressure(0, 100);
    case (name)
      "timing_read_pairs": fork test_timing_column_pairs(1'b0); join
      "timing_write_pairs": fork test_timing_column_pairs(1'b1); join
      "timing_activate_column": fork test_timing_activate_column(); join
      "timing_activate_pairs": fork test_timing_activate_pairs(); join
      "timing_precharge_pairs": fork test_timing_precharge_pairs(); join
      "timing_row_cycle": fork test_timing_row_cycle(); join
      "timing_turnaround_pairs": fork test_timing_turnaround_pairs(); join
      "timing_faw_fifth": fork test_timing_faw_fifth(); join
      "timing_refresh_pairs": fork test_timing_refresh_pairs(); join
      "timing_power_pairs": fork test_timing_power_pairs(); join
      "timing_channel_wide_split": fork test_timing_channel_wide_split(); join
      "timing_claim_activate": fork test_timing_claim_activate(); join
      "timing_single_issue": fork test_timing_single_issue(); join
      "timing_activate_read_write": fork test_timing_activate_read_write(); join
      "timing_activate_same_queue": fork test_timing_activate_same_queue(); join
      "timing_exit_txp_one": fork test_timing_exit_txp_one(); join
      "timing_batch_end_turn": fork test_timing_batch_end_turn(); join
      "timing_switch_exit_one": fork test_timing_switch_exit_one(); join
      default: found = 1'b0;
    endcase
    if (found)
      $display("timing: %0d exact spacings and %0d lower bounds checked", timing_exact,
               timing_floors);
  endtask
