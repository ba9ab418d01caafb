  localparam int DR_LATE_SPAN = 40;
  localparam int DR_STREAM_BURSTS = 8;
  localparam int DR_SWITCH_LIMIT = 20000;

  // self-refresh and freeze monitor
  longint dr_srx_at;
  longint dr_sre_at;
  int dr_sre_count;
  int dr_srx_count;
  int dr_mrs_after_srx;
  bit dr_frozen;
  int dr_frozen_handshakes;

  task automatic dr_monitor();
    // A reset cuts any switch, and its initialization writes MR0 to MR7 again. The first edge shows
    // the design's random initial state, so it is not taken as a command either.
    if (!errors_counted || dev_reset_n !== 1'b1) begin
      dr_frozen = 1'b0;
      dr_mrs_after_srx = 0;
      return;
    end
    if (row_valid[0] && row_type[3:0] == PHC_ROW_SRE) begin
      dr_sre_at = cycle_count;
      dr_sre_count++;
      dr_frozen = 1'b1;
    end
    if (row_valid[0] && row_type[3:0] == PHC_ROW_SRX) begin
      dr_srx_at = cycle_count;
      dr_srx_count++;
      dr_mrs_after_srx = 0;
    end
    if (row_valid[0] && row_type[3:0] == PHC_ROW_MRS && dr_frozen) begin
      dr_mrs_after_srx++;
      if (dr_mrs_after_srx == PHC_MR_NUM) dr_frozen = 1'b0;
    end

    // from SRE to the last mode-register write the front end must be frozen
    if (dr_frozen && rst_n &&
        ((axi.awvalid && axi.awready) || (axi.wvalid && axi.wready) || (axi.arvalid && axi.arready))) begin
      dr_frozen_handshakes++;
      fail($sformatf("[%0d] AXI handshake %0d cycles after SRE, before MR7 of the switch", cycle_count,
                     cycle_count - dr_sre_at));
    end
  endtask

  always @(posedge clk) dr_monitor();

  function automatic bit [31:0] dr_unit_addr(int pc, bit [31:0] window);
    return (window + 32'($urandom_range(255)) * 32'h80) | 32'(pc) << 6;
  endfunction

  // bursts of one to four beats over both pseudo-channels, on four IDs so that AXI order is checked
  task automatic dr_stream(bit [31:0] window, output phc_axi_burst last);
    for (int i = 0; i < DR_STREAM_BURSTS; i++) begin
      phc_axi_burst burst = new;
      burst.init(percent(50), 8'($urandom_range(3)), window + 32'($urandom_range(127)) * 32'h100,
                 $urandom_range(4, 1), 3'd6, BURST_INCR);
      queue_burst(burst);
      last = burst;
    end
  endtask

  // single beats to one pseudo-channel, offset cycles after the request
  task automatic dr_late_units(int pc, int offset, bit [31:0] window);
    phc_axi_burst write;
    phc_axi_burst read;
    repeat (offset) @(posedge clk);
    write = unit_burst(1'b1, 8'($urandom_range(3)), dr_unit_addr(pc, window));
    read = unit_burst(1'b0, 8'($urandom_range(3)), dr_unit_addr(pc, window));
    master.queue_write(write);
    master.queue_read(read);
    if (percent(50)) begin
      repeat ($urandom_range(3)) @(posedge clk);
      master.queue_read(unit_burst(1'b0, 8'($urandom_range(3)), write.addr));
    end
  endtask

  // wait for the switch, reading DEBT while the block closes banks, enters self-refresh or changes clock
  task automatic dr_switch_wait(int target, string label);
    bit [31:0] status;
    int debt0;
    int debt1;
    int waited = 0;
    int sre_before = dr_sre_count;
    do begin
      apb_read(PHC_R_STATUS, status);
      waited += 4;
      if (status[11:8] >= 4'd6 && status[11:8] <= 4'd8) begin
        pw_read_debt(debt0, debt1);
        check(debt0 <= 0 && debt1 <= 0, $sformatf(
              "%s: debt PC0 %0d PC1 %0d in switch state %0d, expected zero or below",
              label,
              debt0,
              debt1,
              status[11:8]
              ));
      end
    end while (status[3] && waited < SWITCH_TIMEOUT);
    check(!status[3] && status[1:0] == 2'(target) && point == 2'(target) && dr_sre_count == sre_before + 1,
          $sformatf("%s: switch to point %0d: STATUS %h, clock point %0d, %0d SRE after %0d cycles",
                    label, target, status, point, dr_sre_count - sre_before, waited));
  endtask

  // stream, request while its tail is queued, late single beats at the given offset
  task automatic dr_drain_once(int target, int pc, int offset, bit [31:0] window, string label);
    phc_axi_burst last;
    dr_stream(window, last);
    while (!last.hs_done) @(posedge clk);
    fork
      dr_late_units(pc, offset, window);
    join_none
    apb_write(PHC_R_CTRL, 32'h100 | 32'(target));
    dr_switch_wait(target, label);
  endtask

  task automatic dr_late_traffic();
    bit [31:0] window = $urandom & 32'h3ff0_0000;
    backpressure(0, 100);
    for (int pc = 0; pc < 2; pc++) begin
      for (int offset = 0; offset <= DR_LATE_SPAN; offset++) begin
        int target = $urandom_range(2);
        dr_drain_once(target, pc, offset, window, $sformatf("late pc%0d offset %0d", pc, offset));
        wait_idle();
      end
    end
  endtask

  // requests swept over the tick grid, which restarts at SRX, so that a tick lands at the drain
  task automatic dr_tick_edge(int mode, bit hot, bit pull_in_debt);
    bit [31:0] window = $urandom & 32'h3ff0_0000;
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(2);
    int interval;
    int span;
    int step;
    temp_hot = hot;
    backpressure(0, 100);
    if (pull_in_debt) set_refresh(mode, 1, 4, 8, 0, 4, 0);
    else set_refresh(mode, 0, 8, 0, 0, 8, 0);
    dev_refresh_cfg(mode, pull_in_debt ? 4 : 8);
    switch_point(2);
    interval = (mode == int'(PHC_REF_PER_BANK) ? t.refi_pb : t.refi_ab) - 1;
    if (hot) interval = interval >> 1;
    span = interval < 120 ? interval : 120;
    step = span > 60 ? 3 : 1;
    $display("tick edge: mode %0d hot %0d pull-in %0d interval %0d", mode, hot, pull_in_debt, interval);
    for (int lead = 0; lead < span; lead += step) begin
      int offset = $urandom_range(DR_LATE_SPAN);
      int pc = $urandom_range(1);
      phc_axi_burst last;
      longint phase;
      if (pull_in_debt) repeat (interval * 6) @(posedge clk);
      else begin
        // row-hit stream on one bank postpones the debt
        for (int i = 0; i < 24; i++)
          master.queue_read(unit_burst(1'b0, 8'd5, mode0_addr(i % 2, 0, 0, 33, i % 16)));
      end
      phase = (cycle_count - dr_srx_at) % longint'(interval);
      repeat (int'((longint'(2 * interval) - phase - longint'(lead)) % longint'(interval))) @(posedge clk);
      dr_stream(window, last);
      while (!last.hs_done) @(posedge clk);
      fork
        dr_late_units(pc, offset, window);
      join_none
      apb_write(PHC_R_CTRL, 32'h102);
      dr_switch_wait(2, $sformatf("tick lead %0d offset %0d pc%0d", lead, offset, pc));
      wait_idle();
    end
    temp_hot = 1'b0;
  endtask

  // power-down with a short idle threshold against the request
  task automatic dr_pd_race();
    bit [31:0] window = $urandom & 32'h3ff0_0000;
    backpressure(0, 100);
    set_refresh(int'(PHC_REF_ALL_BANK), 0, 4, 4, 0, 4, 0);
    dev_refresh_cfg(int'(PHC_REF_ALL_BANK), 4);
    for (int idle = 1; idle <= 4; idle++) begin
      pw_set_pd(1'b1, idle);
      switch_point($urandom_range(2));
      for (int offset = 0; offset <= 12; offset++) begin
        phc_axi_burst access = unit_burst(percent(50), 8'($urandom_range(3)),
                                          dr_unit_addr($urandom_range(1), window));
        int target = $urandom_range(2);
        queue_burst(access);
        await(access);
        repeat (offset) @(posedge clk);
        fork
          dr_late_units($urandom_range(1), $urandom_range(DR_LATE_SPAN), window);
        join_none
        apb_write(PHC_R_CTRL, 32'h100 | 32'(target));
        dr_switch_wait(target, $sformatf("pd idle %0d offset %0d", idle, offset));
        wait_idle();
      end
    end
    pw_set_pd(1'b0, 64);
    switch_point(0);
  endtask

  // each switch requested as soon as the previous one clears SWITCH_BUSY
  task automatic dr_back_to_back();
    bit [31:0] window = $urandom & 32'h3ff0_0000;
    phc_axi_burst last;
    backpressure(0, 100);
    for (int round = 0; round < 40; round++) begin
      int target = $urandom_range(2);
      dr_stream(window, last);
      fork
        dr_late_units($urandom_range(1), $urandom_range(DR_LATE_SPAN), window);
      join_none
      apb_write(PHC_R_CTRL, 32'h100 | 32'(target));
      dr_switch_wait(target, $sformatf("back-to-back round %0d", round));
    end
    wait_idle();
  endtask

  // debt read in self-refresh across many switches

  // Config reloads at the active point with the halved interval, so that a refresh tick often
  // lands near the end of the drain. Without pull-in an idle block sits at debt zero. From the
  // completion of the drain until the end of the switch the interval is stopped and both debts
  // stay at zero or below, so DEBT must never read above zero while STATUS.SR is set.
  task automatic dr_debt_in_self_refresh(int switches);
    bit [31:0] status;
    bit [31:0] debt;
    int waited;
    int seen_sr = 0;
    int positive = 0;
    set_refresh(int'(PHC_REF_PER_BANK), 1, 8, 0, 1, 6, 1);
    load_refresh(int'(PHC_REF_PER_BANK), 8);
    temp_hot = 1'b1;
    repeat (200) @(posedge clk);
    for (int round = 0; round < switches; round++) begin
      apb_write(PHC_R_CTRL, 32'h100);
      waited = 0;
      do begin
        apb_read(PHC_R_STATUS, status);
        waited++;
      end while (!status[5] && status[3] && waited < DR_SWITCH_LIMIT);
      if (status[5]) begin
        seen_sr++;
        apb_read(PHC_R_DEBT, debt);
        if ((!debt[4] && debt[4:0] != 5'd0) || (!debt[12] && debt[12:8] != 5'd0)) begin
          positive++;
          $display("[%0d] switch %0d: DEBT %h in self-refresh", cycle_count, round, debt);
        end
      end
      waited = 0;
      do begin
        repeat (8) @(posedge clk);
        apb_read(PHC_R_STATUS, status);
        waited++;
      end while (status[3] && waited < DR_SWITCH_LIMIT);
      check(!status[3], $sformatf("switch %0d did not finish", round));
      repeat ($urandom_range(80, 1)) @(posedge clk);
    end
    temp_hot = 1'b0;
    check(seen_sr > switches / 2, $sformatf("self-refresh seen in %0d of %0d switches", seen_sr,
                                             switches));
    check(positive == 0, $sformatf(
          "DEBT above zero in self-refresh after %0d of %0d switches", positive, seen_sr));
  endtask


  task automatic drain_tests(string name, output bit found);
    found = 1'b1;
    pw_checks_on = 1'b1;
    case (name)
      "drain_late_traffic": fork dr_late_traffic(); join
      "drain_tick_pb_cool_pull": fork dr_tick_edge(int'(PHC_REF_PER_BANK), 1'b0, 1'b1); join
      "drain_tick_pb_cool_post": fork dr_tick_edge(int'(PHC_REF_PER_BANK), 1'b0, 1'b0); join
      "drain_tick_pb_hot_pull": fork dr_tick_edge(int'(PHC_REF_PER_BANK), 1'b1, 1'b1); join
      "drain_tick_pb_hot_post": fork dr_tick_edge(int'(PHC_REF_PER_BANK), 1'b1, 1'b0); join
      "drain_tick_ab_cool_pull": fork dr_tick_edge(int'(PHC_REF_ALL_BANK), 1'b0, 1'b1); join
      "drain_tick_ab_cool_post": fork dr_tick_edge(int'(PHC_REF_ALL_BANK), 1'b0, 1'b0); join
      "drain_tick_ab_hot_pull": fork dr_tick_edge(int'(PHC_REF_ALL_BANK), 1'b1, 1'b1); join
      "drain_tick_ab_hot_post": fork dr_tick_edge(int'(PHC_REF_ALL_BANK), 1'b1, 1'b0); join
      "drain_pd_race": fork dr_pd_race(); join
      "drain_back_to_back": fork dr_back_to_back(); join
      "drain_debt_in_self_refresh": fork dr_debt_in_self_refresh(150); join
      default: begin
        found = 1'b0;
        pw_checks_on = 1'b0;
      end
    endcase
  endtask
