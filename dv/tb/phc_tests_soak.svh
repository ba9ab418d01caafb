  localparam int SOAK_MIXES = 4;
  localparam int SOAK_RECENT = 24;
  localparam int SOAK_REGISTERS = 16;

  // soak state
  phc_traffic soak_mix[SOAK_MIXES];
  phc_axi_burst soak_recent[$];
  bit soak_stop;
  int soak_threads;
  bit soak_switching;
  bit soak_decerr_sent;
  bit soak_table_limits;
  int soak_off_min = -8;
  longint soak_temp_cycle;
  int soak_temp_toggles;
  int soak_holds;
  int soak_pairs[3][3];
  int soak_loads;
  int soak_reg_reads;
  int soak_mode = 2;
  int soak_post = 8;
  int soak_pull = 4;
  int soak_bound_post = 8;
  int soak_bound_pull = 4;
  bit soak_debt_checked = 1'b1;
  bit [31:0] soak_shadow[bit [11:0]];
  bit [31:0] soak_monotonic[2][5];

  // stimulus aims
  int soak_pde_first;
  int soak_sre_first;
  int soak_ref_first[2][2];

  // triage trace from +SOAK_TRACE=<ps>: power state, refresh claims and debts, row commands
  // (type times 100 plus bank)
  localparam int SOAK_TRACE_CYCLES = 6000;
  longint soak_trace_from;
  int soak_traced;

  initial if (!$value$plusargs("SOAK_TRACE=%d", soak_trace_from)) soak_trace_from = -1;

  // the trace reads the bound checkers, which the gate-level build leaves out
`ifndef PHC_GATE
  always @(posedge clk) soak_trace();

  task automatic soak_trace();
    int row0 = row_valid[0] ? int'(row_type[3:0]) * 100 + int'({row_bg[1:0], row_ba[1:0]}) : -1;
    int row1 = row_valid[1] ? int'(row_type[7:4]) * 100 + int'({row_bg[3:2], row_ba[3:2]}) : -1;
    if (soak_trace_from < 0 || $time < soak_trace_from || soak_traced >= SOAK_TRACE_CYCLES) return;
    soak_traced++;
    $display(
        "[%0d] %0t point %0d hot %0d state %0d hold %0d | pc0 claim %h age %0d bound %0d debt %0d row %0d | pc1 claim %h age %0d bound %0d debt %0d row %0d",
        cycle_count, $time, point, temp_hot, u_dut.u_phc_fpu_chk.phc_fpu_state,
        u_dut.u_phc_fpu_chk.phc_fpu_sch_hold, u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_claim,
        u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_chk_claim_age_q,
        u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_chk_bound,
        u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_chk_debt, row0,
        u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_claim,
        u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_chk_claim_age_q,
        u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_chk_bound,
        u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_chk_debt, row1);
  endtask
`endif

  function automatic int soak_dev_count(int pc, bit [3:0] kind);
    return pc == 0 ? int'(u_dev0.row_count[kind]) : int'(u_dev1.row_count[kind]);
  endfunction

  task automatic soak_wait(int cycles);
    int waited = 0;
    while (waited < cycles && !soak_stop) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // traffic mixes over shared windows, so that every mix reads what the others wrote
  task automatic soak_setup_mixes(int id_count);
    bit [31:0] base[3];
    bit [31:0] page = $urandom & 32'h3fff_f000;
    bit [14:0] rows[HOT_ROWS];
    foreach (base[i]) base[i] = $urandom & 32'h3fff_0000;
    foreach (rows[i]) rows[i] = 15'($urandom);
    foreach (soak_mix[m]) begin
      soak_mix[m] = new;
      soak_mix[m].clear_windows();
      foreach (base[i]) soak_mix[m].add_window(base[i], 32'h1_0000);
      soak_mix[m].add_window(page, 32'h1000);
      soak_mix[m].hot_row = rows;
      soak_mix[m].id_count = id_count;
    end

    // narrow, WRAP and FIXED with partial strobes
    soak_mix[0].incr_weight = 30;
    soak_mix[0].wrap_weight = 40;
    soak_mix[0].fixed_weight = 30;
    soak_mix[0].full_weight = 30;
    soak_mix[0].narrow_weight = 70;
    soak_mix[0].aligned_weight = 50;
    soak_mix[0].unaligned_weight = 50;
    soak_mix[0].partial_pct = 50;

    // long INCR, some ending on a page boundary
    soak_mix[1].incr_weight = 100;
    soak_mix[1].wrap_weight = 0;
    soak_mix[1].fixed_weight = 0;
    soak_mix[1].short_weight = 20;
    soak_mix[1].medium_weight = 30;
    soak_mix[1].long_weight = 50;
    soak_mix[1].page_end_weight = 30;
    soak_mix[1].window_weight = 70;
    soak_mix[1].whole_weight = 30;

    // hot rows in every bank with DECERR bursts among them
    soak_mix[2].hot_weight = 70;
    soak_mix[2].window_weight = 20;
    soak_mix[2].decerr_weight = 10;
    soak_mix[2].short_weight = 85;
    soak_mix[2].medium_weight = 10;
    soak_mix[2].long_weight = 5;

    // default mix, read heavy
    soak_mix[3].read_weight = 70;
    soak_mix[3].write_weight = 30;
    soak_mix[3].hot_weight = 20;
    soak_mix[3].window_weight = 80;
  endtask

  // Bursts come in busy stretches of a random mix, with idle gaps long enough for power-down.
  // A share of the reads repeats a recent write under another ID.
  task automatic soak_traffic(int max_pending, int busy_max, int idle_pct, int idle_max);
    soak_threads++;
    while (!soak_stop) begin
      phc_traffic mix = soak_mix[$urandom_range(SOAK_MIXES - 1)];
      longint stop_cycle = cycle_count + longint'($urandom_range(busy_max, 200));
      int limit = $urandom_range(max_pending, 2);
      int gap_max = $urandom_range(3);
      while (!soak_stop && cycle_count < stop_cycle) begin
        if (master.pending() < limit) begin
          phc_axi_burst burst;
          if (soak_recent.size() != 0 && percent(15)) begin
            phc_axi_burst write = soak_recent[$urandom_range(soak_recent.size() - 1)];
            burst = new;
            burst.init(1'b0, 8'($urandom_range(255)), write.addr, write.beats, write.size,
                       write.kind);
          end else begin
            burst = mix.draw();
            if (burst.write) soak_recent.push_back(burst);
            if (soak_recent.size() > SOAK_RECENT) void'(soak_recent.pop_front());
          end
          if (burst.decerr) soak_decerr_sent = 1'b1;
          queue_burst(burst);
        end
        repeat ($urandom_range(gap_max) + 1) @(posedge clk);
      end
      // half of the gaps leave responses waiting on a held R or B channel
      if (!soak_stop && percent(idle_pct)) begin
        if (percent(50)) while (!soak_stop && master.busy()) @(posedge clk);
        soak_wait($urandom_range(idle_max, 1));
      end
    end
    soak_threads--;
  endtask

  // AXI gaps, RREADY and BREADY stalls, W held behind its AW
  task automatic soak_stalls(int hold_pct, int hold_max);
    soak_threads++;
    while (!soak_stop) begin
      backpressure($urandom_range(30), $urandom_range(100, 40));
      master.w_ahead = percent(70);
      soak_wait($urandom_range(3000, 300));
      if (!soak_stop && (soak_holds == 0 || percent(hold_pct))) begin
        int kind = $urandom_range(2);
        master.r_hold = (kind != 1);
        master.b_hold = (kind != 0);
        soak_holds++;
        soak_wait($urandom_range(hold_max, 50));
        master.r_hold = 1'b0;
        master.b_hold = 1'b0;
      end
    end
    master.r_hold = 1'b0;
    master.b_hold = 1'b0;
    backpressure(0, 100);
    master.w_ahead = 1'b1;
    soak_threads--;
  endtask

  task automatic soak_temperature(int min_gap, int max_gap);
    soak_threads++;
    while (!soak_stop) begin
      soak_wait($urandom_range(max_gap, min_gap));
      if (soak_stop) break;
      #($urandom_range(2500));
      temp_hot = !temp_hot;
      soak_temp_cycle = cycle_count;
      soak_temp_toggles++;
    end
    soak_threads--;
  endtask

  task automatic soak_start(int max_pending, int busy_max, int idle_pct, int idle_max, int hold_pct,
                            int hold_max, int temp_min, int temp_max);
    soak_stop = 1'b0;
    fork
      soak_traffic(max_pending, busy_max, idle_pct, idle_max);
      soak_stalls(hold_pct, hold_max);
      soak_temperature(temp_min, temp_max);
    join_none
    @(posedge clk);
  endtask

  task automatic soak_end();
    soak_stop = 1'b1;
    while (soak_threads != 0) @(posedge clk);
    wait_idle();
  endtask

  // register shadow and checks
  task automatic soak_shadow_init();
    bit [11:0] names[12] = '{PHC_R_MAP, PHC_R_HASH_PC, PHC_R_HASH_BG0, PHC_R_HASH_BG1,
                           PHC_R_HASH_BA0, PHC_R_HASH_BA1, PHC_R_REF_CTRL, PHC_R_REF_CONT,
                           PHC_R_SCH_WM, PHC_R_SCH_AGE, PHC_R_PD, PHC_R_INIT};
    foreach (names[i]) begin
      bit [31:0] value;
      apb_read(names[i], value);
      soak_shadow[names[i]] = value;
    end
    soak_pde_first = u_dev0.row_count[PHC_ROW_PDE];
    soak_sre_first = u_dev0.row_count[PHC_ROW_SRE];
    for (int pc = 0; pc < 2; pc++) begin
      soak_ref_first[pc][0] = soak_dev_count(pc, PHC_ROW_REFAB);
      soak_ref_first[pc][1] = soak_dev_count(pc, PHC_ROW_REFPB);
    end
  endtask

  task automatic soak_write(bit [11:0] addr, bit [31:0] value);
    apb_write(addr, value);
    soak_shadow[addr] = value;
  endtask

  function automatic bit [11:0] soak_counter_addr(int pc, int index);
    return 12'(32'(PHC_R_CNT_BASE) + 32'(PHC_R_CNT_STRIDE) * 32'(pc) + 32'(4 * index));
  endfunction

  function automatic bit [11:0] soak_random_register();
    int pick = $urandom_range(SOAK_REGISTERS - 1);
    case (pick)
      0: return PHC_R_ID;
      1, 2, 3: return PHC_R_STATUS;
      4, 5: return PHC_R_DEBT;
      6: return PHC_R_ERR;
      7, 8, 9: return soak_counter_addr($urandom_range(1), $urandom_range(4));
      10: return 12'(32'(PHC_R_TBL_BASE) + 32'(PHC_R_TBL_STRIDE) * 32'($urandom_range(2)) +
                     32'(4 * $urandom_range(phc_dev_pkg::NUM_FIELDS - 1)));
      11: return PHC_R_REF_CTRL;
      12: return PHC_R_REF_CONT;
      13: return PHC_R_SCH_WM;
      14: return PHC_R_SCH_AGE;
      default: return PHC_R_PD;
    endcase
  endfunction

  task automatic soak_check_register(bit [11:0] addr);
    bit [31:0] value;
    int seen_first[2][2];
    int seen_last[2][2];
    longint temp_at = soak_temp_cycle;
    bit temp_value = temp_hot;
    bit settled = (cycle_count - soak_temp_cycle > 8);
    bit switching = soak_switching;
    int old_point = int'(point);
    for (int pc = 0; pc < 2; pc++) begin
      seen_first[pc][0] = soak_dev_count(pc, PHC_ROW_REFAB);
      seen_first[pc][1] = soak_dev_count(pc, PHC_ROW_REFPB);
    end
    apb_read(addr, value);
    repeat (2) @(posedge clk);
    for (int pc = 0; pc < 2; pc++) begin
      seen_last[pc][0] = soak_dev_count(pc, PHC_ROW_REFAB);
      seen_last[pc][1] = soak_dev_count(pc, PHC_ROW_REFPB);
    end
    settled = settled && soak_temp_cycle == temp_at;
    soak_reg_reads++;

    if (addr == PHC_R_ID) begin
      check(value == PHC_ID_VALUE, $sformatf("ID %h under traffic", value));
    end else if (addr == PHC_R_STATUS) begin
      bit [3:0] state = value[11:8];
      check(value[2] && value[31:12] == '0 && value[7] == 1'b0 && state <= 4'd11 &&
            (state >= 4'd4 || (switching && state == 4'd3)), $sformatf(
            "STATUS %h under traffic", value));
      if (!switching)
        check(!value[3] && !value[5] && value[1:0] == 2'(old_point) &&
              (state == 4'd4 || state == 4'd10 || state == 4'd11), $sformatf(
              "STATUS %h with no switch running at point %0d", value, old_point));
      if (value[5]) check(state >= 4'd7 && state <= 4'd9, $sformatf("STATUS %h: SR outside SRE to SRX",
                                                                    value));
      if (value[4]) check(state == 4'd10 || state == 4'd11, $sformatf(
            "STATUS %h: PD outside the power-down states", value));
      if (settled) check(value[6] == temp_value, $sformatf(
            "STATUS %h: TEMP_HOT %0d with the flag at %0d since cycle %0d",
            value,
            value[6],
            temp_value,
            temp_at
            ));
    end else if (addr == PHC_R_ERR) begin
      check(value[1:0] == 2'b00 && value[3] == 1'b0 && value[31:4] == '0 &&
            (soak_decerr_sent || !value[2]), $sformatf(
            "ERR %h under traffic (DECERR bursts sent %0d)", value, soak_decerr_sent));
    end else if (addr == PHC_R_DEBT) begin
      check(value[7:5] == '0 && value[31:13] == '0, $sformatf("DEBT %h: reserved bits set", value));
      if (soak_debt_checked)
        for (int pc = 0; pc < 2; pc++) begin
          int debt = int'($signed(value[pc*8+:5]));
          check(debt >= -soak_bound_pull && debt <= soak_bound_post, $sformatf(
                "PC%0d debt %0d outside [-%0d, %0d]", pc, debt, soak_bound_pull, soak_bound_post));
        end
    end else if (addr >= PHC_R_CNT_BASE && addr < PHC_R_CNT_BASE + 2 * PHC_R_CNT_STRIDE) begin
      int pc = (32'(addr) - 32'(PHC_R_CNT_BASE)) / 32'(PHC_R_CNT_STRIDE);
      int index = ((32'(addr) - 32'(PHC_R_CNT_BASE)) % 32'(PHC_R_CNT_STRIDE)) / 4;
      if (index < 2)
        check(int'(value) >= seen_first[pc][index] - 1 && int'(value) <= seen_last[pc][index] + 1,
              $sformatf(
              "PC%0d counter %0d reads %0d, device saw %0d to %0d commands",
              pc,
              index,
              value,
              seen_first[pc][index],
              seen_last[pc][index]
              ));
      check(value >= soak_monotonic[pc][index], $sformatf(
            "PC%0d counter %0d went back from %0d to %0d", pc, index, soak_monotonic[pc][index], value
            ));
      soak_monotonic[pc][index] = value;
    end else if (addr >= PHC_R_TBL_BASE && addr < PHC_R_TBL_BASE + 3 * PHC_R_TBL_STRIDE) begin
      int table_point = (32'(addr) - 32'(PHC_R_TBL_BASE)) / 32'(PHC_R_TBL_STRIDE);
      int index = ((32'(addr) - 32'(PHC_R_TBL_BASE)) % 32'(PHC_R_TBL_STRIDE)) / 4;
      int expected = phc_dev_pkg::table_field(phc_dev_pkg::table_store[table_point], index);
      check(value == 32'(expected), $sformatf(
            "table %0d field %0d reads %0d, written %0d", table_point, index, value, expected));
    end else if (soak_shadow.exists(addr)) begin
      check(value == soak_shadow[addr], $sformatf(
            "register %h reads %h, written %h", addr, value, soak_shadow[addr]));
    end
  endtask

  // switch or configuration load, with register reads while it runs
  task automatic soak_switch(int target);
    bit [31:0] status;
    int waited = 0;
    int old_point = int'(point);
    soak_switching = 1'b1;
    apb_write(PHC_R_CTRL, 32'h100 | 32'(target));
    do begin
      repeat ($urandom_range(20, 2)) @(posedge clk);
      waited += 8;
      if (percent(40)) soak_check_register(soak_random_register());
      apb_read(PHC_R_STATUS, status);
      check(status[2] && (status[1:0] == 2'(old_point) || status[1:0] == 2'(target)), $sformatf(
            "STATUS %h in a switch from %0d to %0d", status, old_point, target));
    end while (status[3] && waited < SWITCH_TIMEOUT);
    check(!status[3] && status[1:0] == 2'(target) && point == 2'(target), $sformatf(
          "switch from %0d to %0d: STATUS %h, clock point %0d after %0d polls",
          old_point,
          target,
          status,
          point,
          waited / 8
          ));
    soak_pairs[old_point][target]++;
    soak_loads++;
    soak_switching = 1'b0;
    soak_debt_checked = (soak_mode != int'(PHC_REF_OFF));
    soak_bound_post = soak_post;
    soak_bound_pull = soak_pull;
  endtask

  // every table of the register image against a refresh configuration
  function automatic string soak_tables_break(int mode, int post, int pull, bit pd_enable);
    for (int p = 0; p < phc_dev_pkg::NUM_POINTS; p++) begin
      string broken = rule_break(phc_dev_pkg::table_store[p], mode, post, pull, pd_enable);
      if (broken != "") return $sformatf("table %0d: %s", p, broken);
    end
    return "";
  endfunction

  function automatic bit soak_pd_enabled();
    return soak_shadow.exists(PHC_R_PD) && soak_shadow[PHC_R_PD][0];
  endfunction

  // random refresh configuration that keeps every register constraint, taken at the next load
  task automatic soak_refresh_config(int mode);
    int post;
    int pull;
    int cont = int'(percent(60));
    int on;
    int off_min;
    int off;
    int order = $urandom_range(1);
    string broken;

    // bounds drawn again until every table fits them, the reset bounds last
    for (int attempt = 0; attempt < 100; attempt++) begin
      post = $urandom_range(8, 1);
      pull = $urandom_range((12 - post < 8) ? 12 - post : 8);
      if (attempt == 99) begin
        post = int'(PHC_CFG_RST_REF_POST);
        pull = int'(PHC_CFG_RST_REF_PULL);
      end
      broken = soak_tables_break(mode, post, pull, soak_pd_enabled());
      if (broken == "") break;
    end
    check(broken == "", $sformatf("no refresh bounds keep the register constraints (%s)", broken));
    on = $urandom_range(post, 1);
    off_min = (soak_off_min > -pull) ? soak_off_min : -pull;
    off = (off_min >= on) ? on - 1 : off_min + int'($urandom_range(on - 1 - off_min));

    // thresholds that cannot keep the minimum leave continuous mode off
    if (off_min >= on) cont = 0;
    set_refresh(mode, order, post, pull, cont, on, off);
    soak_shadow[PHC_R_REF_CTRL] = 32'(mode) | 32'(order) << 4 | 32'(post) << 8 | 32'(pull) << 12 |
        32'(cont) << 16;
    soak_shadow[PHC_R_REF_CONT] = 32'(on & 5'h1f) | 32'(off & 5'h1f) << 8;
    u_dev0.set_refresh_cfg(post, mode, pull);
    u_dev1.set_refresh_cfg(post, mode, pull);
    $display("[%0d] refresh mode %0d order %0d P %0d pull-in %0d continuous %0d on %0d off %0d",
             cycle_count, mode, order, post, pull, cont, on, off);

    // both bounds apply until the load has happened
    soak_debt_checked = soak_debt_checked && mode != int'(PHC_REF_OFF);
    soak_bound_post = (post > soak_post) ? post : soak_post;
    soak_bound_pull = (pull > soak_pull) ? pull : soak_pull;
    soak_mode = mode;
    soak_post = post;
    soak_pull = pull;
  endtask

  task automatic soak_sched_config();
    int high = $urandom_range(32, 1);
    int low = $urandom_range(high - 1);
    int batch = $urandom_range(16, 2);
    int caps[6] = '{1, 8, 32, 96, 500, 4095};
    int cap = caps[$urandom_range(5)];
    soak_write(PHC_R_SCH_WM, 32'(high) | 32'(low) << 8 | 32'(batch) << 16);
    soak_write(PHC_R_SCH_AGE, 32'(cap));
    $display("[%0d] watermarks %0d and %0d, minimum batch %0d, age cap %0d", cycle_count, high, low,
             batch, cap);
  endtask

  task automatic soak_pd_config();
    bit enable = percent(70);
    int idle = percent(50) ? $urandom_range(8, 1) : $urandom_range(200, 9);
    // power-down stays off where its term would break a debt bound
    if (enable && soak_tables_break(soak_mode, soak_post, soak_pull, 1'b1) != "") enable = 1'b0;
    soak_write(PHC_R_PD, 32'(enable) | 32'(idle) << 16);
    $display("[%0d] power-down enable %0d idle %0d", cycle_count, enable, idle);
  endtask

  // Fields outside the debt-bound constraints take new values, so the reset tables' bounds still
  // hold with power-down. tRTW keeps the idle cycle between read and write data.
  task automatic soak_table_change(int table_point);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(table_point);
    int half = (t.refi_pb < t.refi_ab) ? (t.refi_pb - 1) >> 1 : (t.refi_ab - 1) >> 1;
    if (soak_table_limits)
      t = limit_table(table_point, int'(PHC_REF_PER_BANK), soak_post, soak_pull, soak_pd_enabled());
    else begin
      t.rl = $urandom_range(24, 3);
      t.rcd_rd = $urandom_range(16, 2);
      t.rcd_wr = $urandom_range(16, 2);
      t.rc = t.ras + t.rp + $urandom_range(12);
      t.rrd_l = t.rrd_s + $urandom_range(4);
      t.faw = $urandom_range(40, t.rrd_s);
      t.ccd_s = $urandom_range(6, 2);
      t.ccd_l = t.ccd_s + $urandom_range(2);
      t.wtr_s = $urandom_range(8, 1);
      t.wtr_l = t.wtr_s + $urandom_range(2);
      if (t.wtr_l + t.rtp < t.wr) t.wtr_l = t.wr - t.rtp;
      t.rtw = ((t.rl - t.wl + 3 > 1) ? t.rl - t.wl + 3 : 1) + $urandom_range(4);
      t.mrd = $urandom_range(10, 1);
      t.xs = $urandom_range(150, 1);
      t.ckesr = $urandom_range(10, 1);
    end

    // the table may be loaded in either refresh mode under the bounds now written
    fit_refresh_start(t, (soak_post + soak_pull) * half - 1);
    fit_progress(t, soak_post, soak_pull, soak_pd_enabled());
    for (int mode = int'(PHC_REF_ALL_BANK); mode <= int'(PHC_REF_PER_BANK); mode++) begin
      string broken = rule_break(t, mode, soak_post, soak_pull, soak_pd_enabled());
      check(broken == "", $sformatf("soak table of point %0d breaks the %s constraint", table_point,
                                    broken));
    end
    $display("[%0d] table %0d: %p", cycle_count, table_point, t);
    program_table(table_point, t);
  endtask

  function automatic int soak_other_point();
    return (int'(point) + 1 + $urandom_range(1)) % 3;
  endfunction

  // every unit written is read back once the traffic has stopped
  task automatic soak_readback();
    int count = 0;
    backpressure(0, 100);
    master.w_ahead = 1'b1;
    foreach (sb.mem.history[unit]) begin
      while (master.pending() >= 32) @(posedge clk);
      master.queue_read(unit_burst(1'b0, 8'(count % 64), {2'b00, unit, 6'b0}));
      count++;
    end
    wait_idle();
    $display("[%0d] read back %0d written units", cycle_count, count);
  endtask

  task automatic soak_final(bit need_pairs, bit need_pd, bit need_both_modes);
    soak_end();
    soak_readback();
    repeat (100) @(posedge clk);
    for (int pc = 0; pc < 2; pc++)
      for (int index = 0; index < 5; index++) soak_check_register(soak_counter_addr(pc, index));
    soak_check_register(PHC_R_ERR);
    soak_check_register(PHC_R_STATUS);
    $display("soak: %0d loads, switch pairs %p, %0d register reads, %0d R/B holds, %0d temperature changes",
             soak_loads, soak_pairs, soak_reg_reads, soak_holds, soak_temp_toggles);
    $display("soak: PDE %0d SRE %0d, PC0 REFab %0d REFpb %0d, PC1 REFab %0d REFpb %0d",
             int'(u_dev0.row_count[PHC_ROW_PDE]) - soak_pde_first,
             int'(u_dev0.row_count[PHC_ROW_SRE]) - soak_sre_first,
             soak_dev_count(0, PHC_ROW_REFAB) - soak_ref_first[0][0],
             soak_dev_count(0, PHC_ROW_REFPB) - soak_ref_first[0][1],
             soak_dev_count(1, PHC_ROW_REFAB) - soak_ref_first[1][0],
             soak_dev_count(1, PHC_ROW_REFPB) - soak_ref_first[1][1]);

    // the stimulus reached what the test is for
    check(soak_temp_toggles >= 2 && soak_holds >= 1 && soak_reg_reads >= 50, $sformatf(
          "soak stimulus thin: %0d temperature changes, %0d holds, %0d register reads",
          soak_temp_toggles,
          soak_holds,
          soak_reg_reads
          ));
    if (need_pairs)
      foreach (soak_pairs[from, to])
        if (from != to) check(soak_pairs[from][to] != 0, $sformatf(
              "no switch from point %0d to %0d", from, to));
    if (need_pd)
      check(int'(u_dev0.row_count[PHC_ROW_PDE]) > soak_pde_first, "no power-down under the soak");
    if (need_both_modes)
      for (int pc = 0; pc < 2; pc++)
        check(soak_dev_count(pc, PHC_ROW_REFAB) > soak_ref_first[pc][0] &&
              soak_dev_count(pc, PHC_ROW_REFPB) > soak_ref_first[pc][1], $sformatf(
              "PC%0d did not refresh in both modes", pc));
    check(int'(u_dev0.row_count[PHC_ROW_SRE]) > soak_sre_first, "no self-refresh under the soak");
  endtask

  // tests

  // Switches between all three points under mixed traffic, some with R or B held or W owed,
  // with new tables for the points not running and new batching at the loads.
  task automatic test_soak_switch_traffic();
    int order[7] = '{1, 0, 2, 1, 2, 0, 0};
    soak_shadow_init();
    soak_setup_mixes(64);
    soak_table_limits = 1'b1;
    soak_start(14, 4000, 0, 1, 40, 1200, 1500, 9000);
    soak_wait(1500);
    for (int round = 0; round < 2; round++) begin
      foreach (order[i]) begin
        int target = (round == 0) ? order[i] : $urandom_range(2);
        repeat ($urandom_range(12, 4)) begin
          soak_check_register(soak_random_register());
          repeat ($urandom_range(150, 10)) @(posedge clk);
        end
        if (percent(25)) soak_sched_config();
        if (percent(20) && target != int'(point)) soak_table_change(target);

        // a switch while the master holds R, B or W
        case ($urandom_range(4))
          0: master.r_hold = 1'b1;
          1: master.b_hold = 1'b1;
          2: master.w_gap_pct = 100;
          default: ;
        endcase
        $display("[%0d] switch %0d -> %0d (R hold %0d, B hold %0d, W gap %0d)", cycle_count, point,
                 target, master.r_hold, master.b_hold, master.w_gap_pct);
        soak_switch(target);
        master.r_hold = 1'b0;
        master.b_hold = 1'b0;
        master.w_gap_pct = 0;
        soak_wait($urandom_range(2500, 600));
      end
    end
    soak_final(1'b1, 1'b0, 1'b0);
  endtask

  // Refresh mode, bounds and continuous mode change at loads under row-hit heavy traffic.
  task automatic test_soak_refresh_modes();
    int modes[8] = '{1, 2, 1, 0, 2, 2, 1, 2};
    soak_shadow_init();
    soak_setup_mixes(32);
    soak_mix[2].hot_weight = 90;
    soak_mix[2].window_weight = 5;
    soak_mix[2].decerr_weight = 5;
    soak_mix[3].hot_weight = 60;
    soak_mix[3].window_weight = 40;
    soak_start(16, 5000, 5, 400, 30, 800, 1000, 7000);
    soak_wait(1000);
    foreach (modes[i]) begin
      int target = percent(50) ? int'(point) : soak_other_point();
      soak_refresh_config(modes[i]);
      if (percent(30)) soak_sched_config();
      soak_switch(target);
      repeat ($urandom_range(40, 15)) begin
        soak_check_register(soak_random_register());
        repeat ($urandom_range(200, 20)) @(posedge clk);
      end
    end
    soak_final(1'b0, 1'b0, 1'b1);
  endtask

  // Idle power-down between bursts of traffic, with switches asked for while idle, in power-down
  // and under load, and refresh modes changing.
  task automatic test_soak_power_states();
    soak_shadow_init();
    soak_setup_mixes(16);
    soak_write(PHC_R_PD, 32'h1 | 32'd6 << 16);
    soak_switch(int'(point));
    soak_start(10, 1500, 60, 1500, 20, 600, 800, 5000);
    for (int round = 0; round < 14; round++) begin
      repeat ($urandom_range(20, 6)) begin
        soak_check_register(soak_random_register());
        repeat ($urandom_range(250, 10)) @(posedge clk);
      end
      if (percent(40)) soak_refresh_config(percent(50) ? int'(PHC_REF_ALL_BANK) :
                                           int'(PHC_REF_PER_BANK));
      if (percent(40)) soak_pd_config();
      soak_switch(percent(20) ? int'(point) : soak_other_point());
    end
    soak_final(1'b0, 1'b1, 1'b0);
  endtask

  // Everything at once: a random mapping, then switches, loads of refresh, batching, power-down
  // and table values, temperature changes, stalls and register reads, in random order.
  task automatic test_soak_everything();
    bit [14:0] masks[5];
    longint stop_cycle;
    foreach (masks[i]) masks[i] = percent(50) ? 15'($urandom) : 15'd0;
    program_map(percent(50), masks);
    soak_shadow_init();
    soak_setup_mixes(256);
    soak_start(16, 3000, 25, 1000, 30, 1000, 800, 8000);
    stop_cycle = cycle_count + 120_000;
    while (cycle_count < stop_cycle) begin
      int action = $urandom_range(99);
      if (action < 55) begin
        soak_check_register(soak_random_register());
        repeat ($urandom_range(120, 5)) @(posedge clk);
      end else if (action < 65) begin
        soak_switch(soak_other_point());
      end else if (action < 75) begin
        int pick = $urandom_range(9);
        soak_refresh_config(pick == 0 ? int'(PHC_REF_OFF) : pick < 5 ? int'(PHC_REF_ALL_BANK) :
                                int'(PHC_REF_PER_BANK));
        soak_switch(percent(50) ? int'(point) : soak_other_point());
      end else if (action < 82) begin
        soak_sched_config();
        soak_switch(int'(point));
      end else if (action < 90) begin
        soak_pd_config();
        soak_switch(percent(50) ? int'(point) : soak_other_point());
      end else if (action < 95) begin
        int target = soak_other_point();
        soak_table_change(target);
        soak_switch(target);
      end else begin
        soak_wait($urandom_range(1500, 200));
      end
    end
    soak_final(1'b0, 1'b0, 1'b0);
  endtask

  // Continuous mode turns on at a debt of one in an idle block with power-down enabled. Once the
  // REF has brought the debt to zero or below, no claim may wait through power-down beyond the
  // forced-close bound, as the debt-bound constraints of the interface specification (Register
  // constraints) intend. With OFF below zero continuous mode stays on after that REF, and with OFF
  // at zero it must turn off.
  task automatic test_soak_pd_hysteresis(int mode, int post, int pull, int off, int target);
    longint stop_cycle;
    soak_shadow_init();
    soak_setup_mixes(16);
    soak_write(PHC_R_PD, 32'h1 | 32'd4 << 16);
    set_refresh(mode, 1, post, pull, 1, 1, off);
    u_dev0.set_refresh_cfg(post, mode, pull);
    u_dev1.set_refresh_cfg(post, mode, pull);
    soak_shadow[PHC_R_REF_CTRL] = 32'(mode) | 32'h10 | 32'(post) << 8 | 32'(pull) << 12 | 32'h1_0000;
    soak_shadow[PHC_R_REF_CONT] = 32'h1 | 32'(off & 5'h1f) << 8;
    soak_mode = mode;
    soak_post = post;
    soak_pull = pull;
    soak_switch(target);
    for (int round = 0; round < 3; round++) begin
      run_bursts(60, 8, 2);
      wait_idle();
      repeat (3000) @(posedge clk);
      soak_check_register(PHC_R_DEBT);
      soak_switch(soak_other_point());
    end
    soak_start(8, 1500, 60, 1500, 20, 600, 800, 5000);
    stop_cycle = cycle_count + 20000;
    while (cycle_count < stop_cycle) begin
      soak_check_register(soak_random_register());
      repeat ($urandom_range(250, 10)) @(posedge clk);
    end
    soak_final(1'b0, 1'b1, 1'b0);
  endtask

  // Every mix confined to two 1 KB windows, so that narrow, WRAP, FIXED and INCR bursts of many
  // IDs meet on the same units across switches, refresh loads and stalls.
  task automatic test_soak_tight_units();
    bit [31:0] base[2];
    soak_shadow_init();
    soak_setup_mixes(256);
    foreach (base[i]) base[i] = $urandom & 32'h3fff_fc00;
    foreach (soak_mix[m]) begin
      soak_mix[m].clear_windows();
      foreach (base[i]) soak_mix[m].add_window(base[i], 32'h400);
      soak_mix[m].window_weight = 100;
      soak_mix[m].hot_weight = 0;
      soak_mix[m].whole_weight = 0;
      soak_mix[m].decerr_weight = 0;
      soak_mix[m].page_end_weight = 0;
    end
    soak_start(24, 4000, 5, 300, 40, 1500, 1000, 6000);
    for (int round = 0; round < 16; round++) begin
      repeat ($urandom_range(15, 5)) begin
        soak_check_register(soak_random_register());
        repeat ($urandom_range(150, 10)) @(posedge clk);
      end
      if (percent(30)) soak_sched_config();
      if (percent(30))
        soak_refresh_config(percent(50) ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK));
      soak_switch(percent(25) ? int'(point) : soak_other_point());
    end
    soak_final(1'b0, 1'b0, 1'b0);
  endtask

  task automatic soak_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "soak_switch_traffic": fork test_soak_switch_traffic(); join
      "soak_refresh_modes": fork test_soak_refresh_modes(); join
      "soak_power_states": fork test_soak_power_states(); join
      "soak_everything": fork test_soak_everything(); join
      "soak_pd_hysteresis": fork test_soak_pd_hysteresis(int'(PHC_REF_PER_BANK), 4, 4, -4, int'(point)); join
      "soak_pd_cont_off_zero": fork test_soak_pd_hysteresis(int'(PHC_REF_ALL_BANK), 3, 3, 0, 2); join
      "soak_tight_units": fork test_soak_tight_units(); join
      "soak_power_states_off_nonneg": begin
        soak_off_min = 0;
        fork test_soak_power_states(); join
      end
      "soak_everything_off_nonneg": begin
        soak_off_min = 0;
        fork test_soak_everything(); join
      end
      "soak_power_states_off_pos": begin
        soak_off_min = 1;
        fork test_soak_power_states(); join
      end
      "soak_everything_off_pos": begin
        soak_off_min = 1;
        fork test_soak_everything(); join
      end
      default: found = 1'b0;
    endcase
  endtask
