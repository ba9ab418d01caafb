  // The sequencer state of the frequency and power unit is read only to time the stimulus. Every
  // expected value comes from the scoreboard and the device models.
  localparam int CV_STATE_LIMIT = 200_000;
  localparam int CV_INIT_HOLD = 200;

  localparam int CV_INIT_CLOCK = 0;
  localparam int CV_INIT_RESET = 1;
  localparam int CV_INIT_RELEASE = 2;
  localparam int CV_MRS = 3;
  localparam int CV_RUN = 4;
  localparam int CV_DRAIN = 5;
  localparam int CV_PREA = 6;
  localparam int CV_SRE = 7;
  localparam int CV_SR_CLOCK = 8;
  localparam int CV_SRX = 9;
  localparam int CV_PD_ENTER = 10;
  localparam int CV_PD = 11;

  // the state in the current cycle, read just after the clock edge
  task automatic cv_wait_state(int state, int limit, output bit seen);
    int waited = 0;
`ifndef PHC_GATE
    do begin
      @(posedge clk);
      #1;
      waited++;
    end while (int'(u_dut.u_fpu.phc_fpu_state) != state && waited < limit);
    seen = (int'(u_dut.u_fpu.phc_fpu_state) == state);
`else
    // the gate-level netlist does not keep the sequencer state
    seen = 1'b0;
`endif
  endtask

  task automatic cv_expect_state(int state, string text);
    bit seen;
    cv_wait_state(state, CV_STATE_LIMIT, seen);
    check(seen, $sformatf("%s: sequencer state %0d never reached", text, state));
  endtask

  // a reset with the short device reset hold, which reset_pulse writes before the grant
  task automatic cv_reset();
    reset_pulse();
    sb.mem.map_mode = 1'b0;
    foreach (sb.mem.hash_mask[i]) sb.mem.hash_mask[i] = '0;
  endtask

  task automatic cv_unit_check(bit [31:0] addr);
    phc_axi_burst write = unit_burst(1'b1, 8'd3, addr);
    phc_axi_burst read = unit_burst(1'b0, 8'd4, addr);
    master.queue_write(write);
    await(write);
    master.queue_read(read);
    await(read);
  endtask

  task automatic cv_debt(output int debt0, output int debt1);
    bit [31:0] value;
    apb_read(PHC_R_DEBT, value);
    debt0 = int'($signed(value[4:0]));
    debt1 = int'($signed(value[12:8]));
  endtask

  // reset in every state of the frequency and power unit
  task automatic cv_reset_in_state(int state);
    bit traffic_on = 1'b0;
    $display("[%0d] reset in sequencer state %0d", cycle_count, state);
    case (state)
      CV_INIT_CLOCK: reset_pulse();
      CV_INIT_RESET, CV_INIT_RELEASE, CV_MRS: cv_reset();
      CV_DRAIN, CV_PREA, CV_SRE, CV_SR_CLOCK, CV_SRX: begin
        start_generator(16, 0);
        traffic_on = 1'b1;
        repeat (500) @(posedge clk);
        apb_write(PHC_R_CTRL, 32'h100 | 32'((int'(point) + 1) % 3));
      end
      CV_PD_ENTER, CV_PD: begin
        pw_set_pd(1'b1, 4);
        switch_point(int'(point));
        cv_unit_check(pw_random_unit());
      end
      default: begin
        start_generator(16, 0);
        traffic_on = 1'b1;
        repeat (500) @(posedge clk);
      end
    endcase
    cv_expect_state(state, "reset_states");
    cv_reset();
    wait_init();
    if (traffic_on) begin
      repeat (1000) @(posedge clk);
      stop_generator();
    end
    wait_idle();
    cv_unit_check(pw_random_unit());
  endtask

  task automatic cv_reset_states();
    init_hold = CV_INIT_HOLD;
    traffic.random_windows(4, 32'h1_0000);
    traffic.id_count = 16;
    backpressure(0, 100);
    for (int state = CV_INIT_CLOCK; state <= CV_PD; state++) cv_reset_in_state(state);
  endtask

  // every ordered pair of points, once with refresh debt at the request and once without
  task automatic cv_switch_pairs();
    int order[9] = '{0, 1, 1, 2, 2, 0, 2, 1, 0};
    int debt0;
    int debt1;
    int waited;
    traffic.random_windows(4, 32'h1_0000);
    traffic.id_count = 16;
    traffic.short_weight = 80;
    traffic.long_weight = 20;
    backpressure(0, 100);

    // all-bank without pull-in or continuous mode, so a busy bank holds the debt up
    set_refresh(int'(PHC_REF_ALL_BANK), 0, 8, 0, 0, 6, 1);
    load_refresh(int'(PHC_REF_ALL_BANK), 8);
    start_generator(24, 0);
    foreach (order[i]) begin
      waited = 0;
      do begin
        repeat (16) @(posedge clk);
        waited += 16;
        cv_debt(debt0, debt1);
      end while (debt0 < 2 && debt1 < 2 && waited < 40000);
      check(debt0 >= 2 || debt1 >= 2, $sformatf(
            "switch_pairs: debt never reached 2 at point %0d (PC0 %0d, PC1 %0d)", point, debt0, debt1
            ));
      $display("[%0d] switch %0d -> %0d with debt PC0 %0d PC1 %0d", cycle_count, point, order[i],
               debt0, debt1);
      switch_point(order[i]);
    end
    stop_generator();
    wait_idle();

    // idle, so opportunistic REFab pays each tick at once
    foreach (order[i]) begin
      waited = 0;
      do begin
        repeat (40) @(posedge clk);
        waited += 40;
        cv_debt(debt0, debt1);
      end while ((debt0 > 0 || debt1 > 0) && waited < 40000);
      check(debt0 <= 0 && debt1 <= 0, $sformatf(
            "switch_pairs: debt not paid while idle (PC0 %0d, PC1 %0d)", debt0, debt1));
      switch_point(order[i]);
      cv_unit_check(pw_random_unit());
    end
  endtask

  // power-down ended by the debt, a request at the port and a switch, and an entry abandoned
  task automatic cv_pd_exits();
    phc_dev_pkg::phc_timing_t t;
    phc_axi_burst read;
    bit [31:0] addr = pw_random_unit();
    backpressure(0, 100);

    // per-bank without pull-in: the first tick after PDE raises the debt to one
    set_refresh(int'(PHC_REF_PER_BANK), 1, 8, 0, 1, 6, 1);
    pw_set_pd(1'b1, 8);
    load_refresh(int'(PHC_REF_PER_BANK), 8);
    cv_unit_check(addr);
    cv_expect_state(CV_PD, "pd_exits, debt");
    cv_expect_state(CV_RUN, "pd_exits, debt");

    // a read at the port
    cv_expect_state(CV_PD, "pd_exits, read");
    read = unit_burst(1'b0, 8'd5, addr);
    master.queue_read(read);
    await(read);

    // a switch request
    cv_expect_state(CV_PD, "pd_exits, switch");
    apb_write(PHC_R_CTRL, 32'h101);
    pw_switch_wait(1);
    cv_unit_check(addr);

    // A long write recovery holds PDE back after the write, and a read arrives meanwhile. Refresh
    // is off here because the debt-bound constraints do not hold with this tWR.
    t = phc_dev_pkg::reset_table(1);
    t.wr = 200;
    t.pd = 12;
    program_table(1, t);
    set_refresh(int'(PHC_REF_OFF), 1, 8, 0, 1, 6, 1);
    pw_set_pd(1'b1, 1);
    load_refresh(int'(PHC_REF_OFF), 8);
    cv_unit_check(addr);
    master.queue_write(unit_burst(1'b1, 8'd6, addr));
    cv_expect_state(CV_PD_ENTER, "pd_exits, abandoned entry");
    repeat (20) @(posedge clk);
    read = unit_burst(1'b0, 8'd7, addr);
    master.queue_read(read);
    await(read);
    wait_idle();

    // a read right after PDE waits for tPD
    cv_expect_state(CV_PD, "pd_exits, read after PDE");
    read = unit_burst(1'b0, 8'd8, addr);
    master.queue_read(read);
    await(read);
    wait_idle();
  endtask

  // RL at its largest keeps more reads in flight than the issued-read fifo holds
  task automatic cv_irf_full();
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(1);
    bit [31:0] next_addr = $urandom & 32'h3fff_0000;
    t.rl  = 63;
    t.rtw = t.rl + 3 - t.wl;
    program_table(1, t);
    switch_point(1);
    backpressure(0, 100);
    read_load(0, 100, 4000, next_addr);
    wait_idle();
  endtask

  // both mapping modes with the hash off and on
  task automatic cv_map_modes();
    bit [14:0] masks[5];
    traffic.random_windows(4, 32'h1_0000);
    traffic.id_count = 16;
    backpressure(10, 90);
    for (int mode = 0; mode < 2; mode++) begin
      for (int hash = 0; hash < 2; hash++) begin
        foreach (masks[i]) masks[i] = (hash != 0) ? 15'($urandom) | 15'd1 : 15'd0;
        program_map(mode[0], masks);
        sb.mem.clear();
        sb.mem.pattern_valid = 1'b0;
        run_bursts(300, 8, 1);
        wait_idle();
      end
    end
  endtask

  // pull-in bound of one, reached while idle
  task automatic cv_pullin_one();
    set_refresh(int'(PHC_REF_PER_BANK), 1, 8, 1, 1, 6, 1);
    dev_refresh_cfg(phc_dev_pkg::REF_PER_BANK, 8);
    switch_point(0);
    debt_watch(8, 1, 40);
    traffic.random_windows(2, 32'h1_0000);
    run_bursts(200, 8, 1);
    wait_idle();
  endtask

  // power-down holds refresh from the tick that ends it until PDX and tXP, so tPD sits at its limit
  task automatic cv_pd_hold_debt();
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(0);
    int close;
    // largest tPD that the per-bank debt bound allows with power-down on
    close = (t.ras > t.rtp) ? t.ras : t.rtp;
    if (t.wl + 2 + t.wr > close) close = t.wl + 2 + t.wr;
    t.pd = ((t.refi_pb - 1) >> 1) - 3 - ((t.rp > 2) ? t.rp : 2) -
        ((t.rrefd > t.rrd_s) ? t.rrefd : t.rrd_s) - t.xp;
    check(t.pd >= 1, $sformatf("no legal tPD in the reset table (%0d)", t.pd));
    fit_refresh_start(t, 2 * ((t.refi_pb - 1) >> 1) - 1);
    program_table(0, t);
    set_refresh(int'(PHC_REF_PER_BANK), 0, 2, 0, 0, 6, 1);
    pw_set_pd(1'b1, 1);
    dev_refresh_cfg(phc_dev_pkg::REF_PER_BANK, 2);
    switch_point(0);
    check_rules("pd_hold_debt_bound", int'(PHC_REF_PER_BANK), 2, 0, 1'b1);
    temp_hot = 1'b1;
    repeat (1000) @(posedge clk);
    debt_watch(2, 0, 100);
    temp_hot = 1'b0;
    cv_unit_check(pw_random_unit());
  endtask

  task automatic cover_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "cover_reset_states": fork cv_reset_states(); join
      "cover_switch_pairs": fork cv_switch_pairs(); join
      "cover_pd_exits": fork cv_pd_exits(); join
      "cover_irf_full": fork cv_irf_full(); join
      "cover_map_modes": fork cv_map_modes(); join
      "cover_pullin_one": fork cv_pullin_one(); join
      "pd_hold_debt_bound": fork cv_pd_hold_debt(); join
      default: found = 1'b0;
    endcase
  endtask
