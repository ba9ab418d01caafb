  localparam longint PW_LATE_BOUND = 200;
  localparam int PW_WAIT_LIMIT = 20000;

  // command monitor
  bit pw_checks_on;
  longint pw_cycle;
  longint pw_last_rd[2];
  longint pw_last_wr[2];
  longint pw_pde_at;
  longint pw_sre_at;
  longint pw_srx_at;
  int pw_pde_count;
  int pw_pdx_count;
  int pw_sre_count;
  int pw_srx_count;
  int pw_rd_pde_min;
  int pw_wr_pde_min;
  bit pw_dev_out_of_reset;

  // first accepting cycle after a reset
  bit pw_accept_watch;
  bit pw_ar_first_seen;
  bit pw_aw_first_seen;

  task automatic pw_monitor();
    pw_cycle++;
    for (int pc = 0; pc < 2; pc++) begin
      if (col_valid[pc] && !col_type[pc*2+1]) pw_last_rd[pc] = pw_cycle;
      if (col_valid[pc] && col_type[pc*2+1]) pw_last_wr[pc] = pw_cycle;
    end
    if (row_valid[0] && row_type[3:0] == PHC_ROW_PDE) begin
      pw_pde_at = pw_cycle;
      pw_pde_count++;
      for (int pc = 0; pc < 2; pc++) begin
        if (pw_cycle - pw_last_rd[pc] < longint'(pw_rd_pde_min))
          pw_rd_pde_min = int'(pw_cycle - pw_last_rd[pc]);
        if (pw_cycle - pw_last_wr[pc] < longint'(pw_wr_pde_min))
          pw_wr_pde_min = int'(pw_cycle - pw_last_wr[pc]);
      end
    end
    if (row_valid[0] && row_type[3:0] == PHC_ROW_PDX) pw_pdx_count++;
    if (row_valid[0] && row_type[3:0] == PHC_ROW_SRE) begin
      pw_sre_at = pw_cycle;
      pw_sre_count++;
    end
    if (row_valid[0] && row_type[3:0] == PHC_ROW_SRX) begin
      pw_srx_at = pw_cycle;
      pw_srx_count++;
    end

    // the device leaves reset only once the clock runs at point 0
    if (pw_checks_on && dev_reset_n === 1'b1 && !pw_dev_out_of_reset)
      check(point == 2'd0, $sformatf("device reset released with the clock at point %0d", point));
    pw_dev_out_of_reset = (dev_reset_n === 1'b1);

    if (pw_accept_watch && rst_n) begin
      if (!pw_ar_first_seen && axi.arready) begin
        pw_ar_first_seen = 1'b1;
        check(axi.arvalid, "first ARREADY after reset found no waiting AR, test setup broken");
        $display("[%0d] first ARREADY after reset, ARVALID %0d", cycle_count, axi.arvalid);
      end
      if (!pw_aw_first_seen && axi.awready) begin
        pw_aw_first_seen = 1'b1;
        check(axi.awvalid, "first AWREADY after reset found no waiting AW, test setup broken");
        $display("[%0d] first AWREADY after reset, AWVALID %0d", cycle_count, axi.awvalid);
      end
    end
  endtask

  always @(posedge clk) pw_monitor();

  // claims raised in power-down
  bit pw_claim_on;
  longint pw_claim_cycle;
  phc_dev_pkg::phc_timing_t pw_claim_table;
  phc_dev_pkg::phc_timing_t pw_claim_next;
  int pw_claim_bound;
  int pw_claim_bound_next;
  bit pw_claim_pd;
  longint pw_claim_pde_at;
  longint pw_claim_pdx_at;
  longint pw_claim_first = -1;
  longint pw_claim_at[2];
  bit pw_claim_open[2];
  bit pw_claim_q[2];
  int pw_claim_raised[2];
  int pw_claim_early;
  localparam longint PW_PDX_LATENCY = 2;
  int pw_claim_pde_count;
  int pw_claim_wait_max;
  bit pw_claim_pulled;
  bit pw_claim_pulled_next;
  int pw_claim_pde_debt[2];
  int pw_claim_pulled_seen;
  longint pw_claim_pulled_nearest;

  task automatic pw_claim_monitor();
    bit claim[2];
    if (!pw_claim_on || !rst_n) return;
    pw_claim_cycle++;
`ifndef PHC_GATE
    claim[0] = |u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_claim;
    claim[1] = |u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_claim;
`else
    fail("the claim monitor reads the refresh checker, which the gate-level build leaves out");
    return;
`endif

    // the table of the load is in force from SRX
    if (row_valid[0] && row_type[3:0] == PHC_ROW_SRX) begin
      pw_claim_table = pw_claim_next;
      pw_claim_bound = pw_claim_bound_next;
      pw_claim_pulled = pw_claim_pulled_next;
    end

    if (row_valid[0] && row_type[3:0] == PHC_ROW_PDE) begin
      pw_claim_pd = 1'b1;
      pw_claim_pde_at = pw_claim_cycle;
      pw_claim_first = -1;
      pw_claim_pde_count++;
`ifndef PHC_GATE
      pw_claim_pde_debt[0] = int'($signed(u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_debt));
      pw_claim_pde_debt[1] = int'($signed(u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_debt));
`endif
    end

    for (int pc = 0; pc < 2; pc++) begin
      if (claim[pc] && !pw_claim_q[pc] && pw_claim_pd) begin
        pw_claim_raised[pc]++;
        pw_claim_open[pc] = 1'b1;
        pw_claim_at[pc] = pw_claim_cycle;
        if (pw_claim_first < 0) pw_claim_first = pw_claim_cycle;

        // entered at a debt of -1, the claim level of one is two ticks away
        if (pw_claim_pulled && pw_claim_pde_debt[pc] < 0) begin
          check(pw_claim_cycle - pw_claim_pde_at >= longint'((pw_claim_table.refi_ab - 1) >> 1),
                $sformatf("PC%0d claim %0d cycles after a PDE at debt %0d, two ticks take %0d", pc,
                          pw_claim_cycle - pw_claim_pde_at, pw_claim_pde_debt[pc],
                          (pw_claim_table.refi_ab - 1) >> 1));
          pw_claim_pulled_seen++;
          if (pw_claim_cycle - pw_claim_pde_at < pw_claim_pulled_nearest)
            pw_claim_pulled_nearest = pw_claim_cycle - pw_claim_pde_at;
        end
      end
      pw_claim_q[pc] = claim[pc];
    end

    // A claim ends power-down. PDX is decided in the first cycle of the claim, or once tPD from
    // PDE allows it, and is on the bus two cycles after the decision.
    if (row_valid[0] && row_type[3:0] == PHC_ROW_PDX && pw_claim_pd) begin
      pw_claim_pd = 1'b0;
      pw_claim_pdx_at = pw_claim_cycle;
      check(pw_claim_cycle - pw_claim_pde_at >= longint'(pw_claim_table.pd), $sformatf(
            "PDX %0d cycles after PDE, tPD %0d", pw_claim_cycle - pw_claim_pde_at, pw_claim_table.pd));
      if (pw_claim_first >= 0) begin
        longint latest = pw_claim_first + PW_PDX_LATENCY;
        if (pw_claim_pde_at + longint'(pw_claim_table.pd) > latest)
          latest = pw_claim_pde_at + longint'(pw_claim_table.pd);
        check(pw_claim_cycle <= latest, $sformatf(
              "PDX %0d cycles after a claim raised %0d cycles after PDE, tPD %0d, latest %0d after the claim",
              pw_claim_cycle - pw_claim_first,
              pw_claim_first - pw_claim_pde_at,
              pw_claim_table.pd,
              latest - pw_claim_first
              ));
        if (pw_claim_first + PW_PDX_LATENCY < pw_claim_pde_at + longint'(pw_claim_table.pd))
          pw_claim_early++;
      end
    end

    // the REF that ends the claim, tXP after PDX and within the longest claim of the debt bound
    for (int pc = 0; pc < 2; pc++) begin
      logic [3:0] kind = row_type[pc*4+:4];
      if (row_valid[pc] && pw_claim_open[pc] && (kind == PHC_ROW_REFPB || kind == PHC_ROW_REFAB)) begin
        longint waited = pw_claim_cycle - pw_claim_at[pc];
        check(waited <= longint'(pw_claim_bound) &&
                  pw_claim_cycle - pw_claim_pdx_at >= longint'(pw_claim_table.xp), $sformatf(
              "PC%0d REF %0d cycles after a claim raised in power-down (bound %0d), %0d after PDX (tXP %0d)",
              pc,
              waited,
              pw_claim_bound,
              pw_claim_cycle - pw_claim_pdx_at,
              pw_claim_table.xp
              ));
        if (waited > longint'(pw_claim_wait_max)) pw_claim_wait_max = int'(waited);
        pw_claim_open[pc] = 1'b0;
      end
    end
  endtask

  always @(posedge clk) pw_claim_monitor();

  // apb helpers
  task automatic pw_apb_write_strb(bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                   output bit error);
    bit [31:0] unused;
    bit timed_out;
    apb_driver.access(1'b1, addr, data, strb, unused, error, timed_out);
    if (timed_out) fail($sformatf("APB write %h timed out", addr));
  endtask

  task automatic pw_read_debt(output int debt0, output int debt1);
    bit [31:0] value;
    apb_read(PHC_R_DEBT, value);
    debt0 = int'($signed(value[4:0]));
    debt1 = int'($signed(value[12:8]));
  endtask

  task automatic pw_wait_change(ref int counter, input int start_value, input int limit,
                                output bit seen);
    int waited = 0;
    while (counter == start_value && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    seen = (counter != start_value);
  endtask

  // wait for a switch started elsewhere
  task automatic pw_switch_wait(int target);
    bit [31:0] status;
    int waited = 0;
    do begin
      repeat (16) @(posedge clk);
      waited += 16;
      apb_read(PHC_R_STATUS, status);
    end while (status[3] && waited < SWITCH_TIMEOUT);
    check(!status[3] && status[1:0] == 2'(target) && point == 2'(target), $sformatf(
          "switch to point %0d: STATUS %h, clock point %0d after %0d cycles",
          target,
          status,
          point,
          waited
          ));
  endtask

  task automatic pw_set_pd(bit enable, int idle);
    apb_write(PHC_R_PD, 32'(enable) | 32'(idle) << 16);
  endtask

  function automatic bit [31:0] pw_random_unit();
    return $urandom & 32'h3fff_ffc0;
  endfunction

  // switches

  task automatic pw_switch_all_pairs();
    int order[6] = '{1, 0, 2, 1, 2, 0};
    bit [14:0] masks[5];
    traffic.random_windows(4, 32'h1_0000);
    traffic.id_count = 16;
    backpressure(20, 80);
    start_generator(10, 2);
    repeat (2000) @(posedge clk);

    // every ordered pair of points
    foreach (order[i]) begin
      $display("[%0d] switch %0d -> %0d under traffic", cycle_count, point, order[i]);
      switch_point(order[i]);
      repeat ($urandom_range(3000, 1500)) @(posedge clk);
    end

    // same point, new refresh bounds and batching
    $display("[%0d] point 0 again with new refresh bounds and batching", cycle_count);
    set_refresh(int'(PHC_REF_PER_BANK), 0, 6, 2, 1, 4, -2);
    apb_write(PHC_R_SCH_WM, 32'd16 | 32'd4 << 8 | 32'd4 << 16);
    dev_refresh_cfg(phc_dev_pkg::REF_PER_BANK, 6);
    switch_point(0);
    repeat (3000) @(posedge clk);

    // all-bank refresh taken with a switch
    $display("[%0d] all-bank refresh from the switch to point 1", cycle_count);
    set_refresh(int'(PHC_REF_ALL_BANK), 0, 4, 0, 1, 3, 0);
    dev_refresh_cfg(phc_dev_pkg::REF_ALL_BANK, 4);
    switch_point(1);
    repeat (4000) @(posedge clk);
    switch_point(2);
    repeat (3000) @(posedge clk);
    stop_generator();
    wait_idle();

    // mapping changes only with nothing outstanding, and old contents are lost
    foreach (masks[i]) masks[i] = 15'($urandom);
    $display("[%0d] new mapping at point %0d", cycle_count, point);
    program_map(1'b1, masks);
    sb.mem.clear();
    sb.mem.pattern_valid = 1'b0;
    start_generator(10, 2);
    repeat (3000) @(posedge clk);
    switch_point(0);
    repeat (3000) @(posedge clk);
    stop_generator();
    wait_idle();
  endtask

  // all-bank refresh with pull-in, entered through switches under traffic
  task automatic pw_switch_allbank_pullin(bit new_table);
    traffic.random_windows(4, 32'h1_0000);
    traffic.id_count = 16;
    backpressure(20, 80);
    start_generator(10, 2);
    repeat (2000) @(posedge clk);
    apb_write(PHC_R_SCH_WM, 32'd16 | 32'd4 << 8 | 32'd4 << 16);
    set_refresh(int'(PHC_REF_ALL_BANK), 0, 4, new_table ? 0 : 4, 1, 3, 0);
    dev_refresh_cfg(phc_dev_pkg::REF_ALL_BANK, 4);
    switch_point(1);
    repeat (2000) @(posedge clk);
    if (new_table) begin
      phc_dev_pkg::phc_timing_t t = limit_table(2, int'(PHC_REF_ALL_BANK), 4, new_table ? 0 : 4, 1'b0);
      $display("[%0d] new table for point 2: %p", cycle_count, t);
      program_table(2, t);
    end
    switch_point(2);
    repeat (6000) @(posedge clk);
    stop_generator();
    wait_idle();
  endtask

  // request a switch once a debt of at least min_debt is seen, then watch the debt until the clock changes
  task automatic pw_switch_at_debt(int target, int min_debt);
    bit [31:0] status;
    int debt0;
    int debt1;
    int waited = 0;
    int sr_reads = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
      pw_read_debt(debt0, debt1);
    end while (debt0 < min_debt && debt1 < min_debt && waited < 40000);
    check(debt0 >= min_debt || debt1 >= min_debt, $sformatf(
          "switch_with_debt: debt never reached %0d (PC0 %0d, PC1 %0d)", min_debt, debt0, debt1));
    $display("[%0d] switch to %0d requested with debt PC0 %0d PC1 %0d", cycle_count, target, debt0,
             debt1);
    apb_write(PHC_R_CTRL, 32'h100 | 32'(target));

    // from PREA to the clock change the debt must have been paid
    waited = 0;
    do begin
      apb_read(PHC_R_STATUS, status);
      waited += 4;
      if (status[11:8] >= 4'd6 && status[11:8] <= 4'd8) begin
        pw_read_debt(debt0, debt1);
        sr_reads++;
        check(debt0 <= 0 && debt1 <= 0, $sformatf(
              "debt PC0 %0d PC1 %0d in switch state %0d, expected zero or below",
              debt0,
              debt1,
              status[11:8]
              ));
      end
    end while (status[3] && waited < SWITCH_TIMEOUT);
    check(sr_reads > 0, "switch_with_debt: no debt read between drain and clock change");
    check(!status[3] && status[1:0] == 2'(target) && point == 2'(target), $sformatf(
          "switch to point %0d: STATUS %h, clock point %0d", target, status, point));
    pw_read_debt(debt0, debt1);
    $display("[%0d] debt after the switch PC0 %0d PC1 %0d", cycle_count, debt0, debt1);
  endtask

  task automatic pw_switch_with_debt();
    traffic.random_windows(4, 32'h1_0000);
    traffic.short_weight = 80;
    traffic.long_weight = 20;
    backpressure(0, 100);
    u_clkgen.set_delay(150, 250);

    // all-bank, no continuous mode: random traffic keeps some bank busy, so REFab waits
    set_refresh(int'(PHC_REF_ALL_BANK), 0, 8, 2, 0, 6, 1);
    load_refresh(int'(PHC_REF_ALL_BANK), 8);
    start_generator(24, 0);
    pw_switch_at_debt(1, 3);
    repeat (3000) @(posedge clk);

    // per-bank: row-hit streams on every bank of one row
    set_refresh(int'(PHC_REF_PER_BANK), 0, 8, 2, 0, 6, 1);
    dev_refresh_cfg(phc_dev_pkg::REF_PER_BANK, 8);
    switch_point(1);
    stop_generator();
    traffic.clear_windows();
    traffic.add_window(mode0_addr(0, 0, 0, 77, 0), 32'h8000);
    traffic.short_weight = 60;
    traffic.long_weight = 40;
    start_generator(24, 0);
    pw_switch_at_debt(2, 2);
    repeat (3000) @(posedge clk);
    pw_switch_at_debt(0, 2);
    repeat (3000) @(posedge clk);
    stop_generator();
    wait_idle();
    u_clkgen.set_delay(10, 60);
  endtask

  task automatic pw_switch_long_burst();
    bit [31:0] read_base = $urandom & 32'h3fff_f000;
    bit [31:0] write_base = (read_base + 32'h0010_0000) & 32'h3fff_f000;
    phc_axi_burst fill = new;
    phc_axi_burst read = new;
    phc_axi_burst write = new;
    phc_axi_burst check_read = new;
    backpressure(0, 100);

    fill.init(1'b1, 8'd1, read_base, 64, 3'd6, BURST_INCR);
    master.queue_write(fill);
    await(fill);

    // 256 beats of 16 bytes over one 4 KB page, R held so the splitter stalls on full slots
    for (int round = 0; round < 3; round++) begin
      bit hold_read = (round != 1);
      bit pause_write = (round != 0);
      int target = (int'(point) + 1 + round % 2) % 3;
      read = new;
      write = new;
      if (hold_read) begin
        master.r_hold = 1'b1;
        read.init(1'b0, 8'd3, read_base, 256, 3'd4, BURST_INCR);
        master.queue_read(read);
        while (!read.hs_done) @(posedge clk);
      end
      if (pause_write) begin
        write.init(1'b1, 8'd5, write_base + 32'(round) * 32'h1000, 64, 3'd6, BURST_INCR);
        master.w_gap_pct = 0;
        master.queue_write(write);
        while (write.w_sent < 32) @(posedge clk);
        master.w_gap_pct = 100;
      end
      repeat (400) @(posedge clk);
      $display("[%0d] round %0d: switch to %0d, read %0d beats out, write %0d beats in", cycle_count,
               round, target, read.beats_done, write.w_sent);
      switch_point(target);
      if (hold_read)
        check(!read.done, "long read completed with RREADY held low");
      if (pause_write)
        check(!write.done, "paused write completed with W stopped");
      master.r_hold = 1'b0;
      master.w_gap_pct = 0;
      if (hold_read) await(read);
      if (pause_write) begin
        await(write);
        check_read = new;
        check_read.init(1'b0, 8'd6, write.addr, 64, 3'd6, BURST_INCR);
        master.queue_read(check_read);
        await(check_read);
      end
    end
    wait_idle();
  endtask

  // the master sends W only after the read data, as a copy engine does
  task automatic pw_switch_copy_engine();
    backpressure(0, 100);
    master.w_ahead = 1'b0;
    for (int delay = 0; delay < 12; delay++) begin
      phc_axi_burst read = new;
      phc_axi_burst write = new;
      int target = (int'(point) + 1 + delay % 2) % 3;
      longint switch_done;
      read.init(1'b0, 8'(16 + delay), pw_random_unit(), $urandom_range(4, 1), 3'd6, BURST_INCR);
      write.init(1'b1, 8'(32 + delay), pw_random_unit(), $urandom_range(4, 1), 3'd6, BURST_INCR);
      master.w_gap_pct = 100;
      master.queue_write(write);
      while (!write.hs_done) @(posedge clk);
      repeat (4) @(posedge clk);
      fork
        begin
          switch_point(target);
          switch_done = cycle_count;
        end
        begin
          repeat (delay) @(posedge clk);
          master.queue_read(read);
          while (!read.done) @(posedge clk);
          master.w_gap_pct = 0;
          while (!write.done) @(posedge clk);
        end
      join
      $display("copy_engine delay %0d: AR at %0d, switch done at %0d, B at %0d", delay,
               read.hs_time, switch_done, write.b_time);
      check(read.done && write.done, "copy engine pair did not complete");
    end
    master.w_ahead = 1'b1;
    master.w_gap_pct = 0;
    wait_idle();
  endtask

  // resets

  // Reset with a read and a write queued while the reset is held, so that they are the first requests
  // at the port. force_to moves the clock while in reset.
  task automatic pw_reset(int force_to);
    phc_axi_burst read;
    phc_axi_burst write;
    bit [31:0] status;
    backpressure(0, 100);
    pw_ar_first_seen = 1'b0;
    pw_aw_first_seen = 1'b0;
    pw_accept_watch  = 1'b0;
    fork
      reset_pulse();
      begin
        wait (!rst_n);
        @(posedge clk);
        @(posedge clk);
        if (force_to >= 0) u_clkgen.force_point(2'(force_to));
        read  = unit_burst(1'b0, 8'd200, pw_random_unit());
        write = unit_burst(1'b1, 8'd201, pw_random_unit());
        master.queue_read(read);
        master.queue_write(write);
        pw_accept_watch = 1'b1;
      end
    join
    sb.mem.map_mode = 1'b0;
    foreach (sb.mem.hash_mask[i]) sb.mem.hash_mask[i] = '0;

    // the port stays closed during initialization, and a switch is refused
    repeat (20) @(posedge clk);
    apb_read(PHC_R_STATUS, status);
    check(!status[2] && status[11:8] <= 4'd3, $sformatf(
          "STATUS %h during initialization, expected INIT_DONE 0 and an init state", status));
    apb_expect_error(1'b1, PHC_R_CTRL, 32'h101);
    wait_init();
    repeat (50) @(posedge clk);
    check(pw_ar_first_seen && pw_aw_first_seen, $sformatf(
          "port never accepted after reset (AR %0d AW %0d)", pw_ar_first_seen, pw_aw_first_seen));
    pw_accept_watch = 1'b0;
    check(read.hs_done && write.hs_done, $sformatf(
          "request waiting through reset not accepted (AR %0d AW %0d)", read.hs_done, write.hs_done));
  endtask

  task automatic pw_after_reset_traffic();
    start_generator(10, 1);
    repeat (3000) @(posedge clk);
    stop_generator();
    wait_idle();
  endtask

  task automatic pw_wait_srx(output bit seen);
    int start_value = pw_srx_count;
    pw_wait_change(pw_srx_count, start_value, PW_WAIT_LIMIT, seen);
  endtask

  // odd seeds reset at SRX, even seeds inside tXS or the MRS writes that follow
  task automatic pw_reset_in_srx();
    bit seen;
    traffic.random_windows(3, 32'h1_0000);
    backpressure(20, 80);
    for (int round = seed % 2; round < 2; round += 2) begin
      start_generator(10, 1);
      repeat (2000) @(posedge clk);
      apb_write(PHC_R_CTRL, 32'h102);
      pw_wait_srx(seen);
      check(seen, "no SRX seen during the switch to point 2");
      check(point == 2'd2, $sformatf("clock at point %0d at SRX, expected 2", point));
      repeat (round == 1 ? $urandom_range(2) : $urandom_range(30, 5)) @(posedge clk);
      $display("[%0d] reset %0d cycles after SRX", cycle_count, pw_cycle - pw_srx_at);
      stop_generator();
      pw_reset(-1);
      backpressure(20, 80);
      pw_after_reset_traffic();
    end
  endtask

  task automatic pw_reset_at_point(int target);
    traffic.random_windows(3, 32'h1_0000);
    traffic.id_count = 16;

    // reached through a switch, reset under traffic
    backpressure(20, 80);
    start_generator(10, 1);
    switch_point(target);
    repeat ($urandom_range(4000, 2000)) @(posedge clk);
    pw_reset(-1);
    backpressure(20, 80);
    repeat (3000) @(posedge clk);
    stop_generator();
    wait_idle();

    // clock left at the point while the block is held in reset
    backpressure(20, 80);
    start_generator(10, 1);
    repeat ($urandom_range(3000, 1000)) @(posedge clk);
    pw_reset(target);
    backpressure(20, 80);
    pw_after_reset_traffic();
    switch_point(target);
    pw_after_reset_traffic();
  endtask

  task automatic pw_reset_in_handshake();
    int waited;
    u_clkgen.stale_ack_mode(1'b1);
    u_clkgen.set_delay(150, 300);
    traffic.random_windows(3, 32'h1_0000);
    backpressure(20, 80);

    // cut the handshake of a switch to point 2
    start_generator(10, 1);
    repeat (2000) @(posedge clk);
    apb_write(PHC_R_CTRL, 32'h102);
    waited = 0;
    while (clk_req !== 1'b1 && waited < PW_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(clk_req === 1'b1, "no clock-change request during the switch");
    repeat ($urandom_range(100, 5)) @(posedge clk);
    check(clk_req === 1'b1 && clk_ack === 1'b0, $sformatf(
          "reset meant for an open request, req %0d ack %0d", clk_req, clk_ack));
    stop_generator();
    pw_reset(-1);
    $display("stale acknowledges so far %0d", u_clkgen.stale_acks);
    backpressure(20, 80);
    pw_after_reset_traffic();

    // cut the handshake of an initialization that started at point 1
    switch_point(1);
    start_generator(10, 1);
    repeat (1500) @(posedge clk);
    stop_generator();
    fork
      reset_pulse();
    join
    waited = 0;
    while (clk_req !== 1'b1 && waited < PW_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(clk_req === 1'b1, "no clock-change request during initialization");
    repeat ($urandom_range(100, 5)) @(posedge clk);
    check(clk_req === 1'b1 && clk_ack === 1'b0, $sformatf(
          "second reset meant for an open request, req %0d ack %0d", clk_req, clk_ack));
    pw_reset(-1);
    $display("stale acknowledges so far %0d", u_clkgen.stale_acks);
    check(u_clkgen.stale_acks >= 1, "the clock generator never sent a stale acknowledge");
    backpressure(20, 80);
    pw_after_reset_traffic();
    switch_point(2);
    pw_after_reset_traffic();
    u_clkgen.stale_ack_mode(1'b0);
    u_clkgen.set_delay(10, 60);
  endtask

  // power-down

  // wait until a PDE follows the current cycle, or give up
  task automatic pw_wait_pde(int limit, output bit seen);
    int start_value = pw_pde_count;
    pw_wait_change(pw_pde_count, start_value, limit, seen);
  endtask

  task automatic pw_late_read_sweep(string label);
    phc_axi_burst prime;
    phc_axi_burst late;
    bit seen;
    longint done_at;
    longint queued_at;
    int lead;
    int covered = 0;
    bit [31:0] base = pw_random_unit();

    // calibrate the PDE time after a completed read
    prime = unit_burst(1'b0, 8'd1, base);
    master.queue_read(prime);
    await(prime);
    done_at = pw_cycle;
    pw_wait_pde(PW_WAIT_LIMIT, seen);
    check(seen, $sformatf("%s: no PDE after an idle read", label));
    if (!seen) return;
    lead = int'(pw_pde_at - done_at);
    $display("%s: PDE %0d cycles after the R beat", label, lead);

    for (int offset = lead + 3; offset >= 0 && offset >= lead - 12; offset--) begin
      int pde_before;
      repeat (40) @(posedge clk);
      prime = unit_burst(1'b0, 8'd1, base + 32'h40 * 32'($urandom_range(63)));
      master.queue_read(prime);
      await(prime);
      repeat (offset) @(posedge clk);
      pde_before = pw_pde_count;
      late = unit_burst(1'b0, 8'd2, pw_random_unit());
      queued_at = pw_cycle;
      master.queue_read(late);
      while (!late.done && pw_cycle - queued_at < 4 * PW_LATE_BOUND) @(posedge clk);
      check(late.done && pw_cycle - queued_at <= PW_LATE_BOUND, $sformatf(
            "%s: AR queued %0d cycles after the last R beat took %0d cycles (done %0d, bound %0d)",
            label,
            offset,
            pw_cycle - queued_at,
            late.done,
            PW_LATE_BOUND
            ));
      if (pw_pde_count != pde_before && pw_pde_at - queued_at <= 3) covered++;
      await(late);
    end
    $display("%s: %0d late reads met a PDE within 3 cycles of their AR", label, covered);
  endtask

  task automatic pw_late_write_sweep(string label);
    phc_axi_burst write;
    phc_axi_burst read;
    bit seen;
    int lead = -1;
    int covered = 0;
    longint released;

    // does an accepted AW with its W still owed allow power-down
    master.w_ahead = 1'b0;
    master.w_gap_pct = 100;
    write = unit_burst(1'b1, 8'd3, pw_random_unit());
    master.queue_write(write);
    while (!write.hs_done) @(posedge clk);
    released = pw_cycle;
    pw_wait_pde(400, seen);
    if (seen) lead = int'(pw_pde_at - released);
    $display("%s: PDE %s with an AW owing its W (lead %0d)", label, seen ? "issued" : "not issued",
             lead);
    master.w_gap_pct = 0;
    await(write);

    for (int offset = 0; offset < 48; offset++) begin
      int pde_before;
      repeat (60) @(posedge clk);
      master.w_gap_pct = 100;
      write = unit_burst(1'b1, 8'd3, pw_random_unit());
      master.queue_write(write);
      while (!write.hs_done) @(posedge clk);
      repeat (seen ? (lead > 24 ? lead - 24 : 0) + offset : offset) @(posedge clk);
      pde_before = pw_pde_count;
      released = pw_cycle;
      master.w_gap_pct = 0;
      while (!write.done && pw_cycle - released < 4 * PW_LATE_BOUND) @(posedge clk);
      check(write.done && pw_cycle - released <= PW_LATE_BOUND, $sformatf(
            "%s: W released %0d cycles after AW: B after %0d cycles (done %0d, bound %0d)",
            label,
            offset,
            pw_cycle - released,
            write.done,
            PW_LATE_BOUND
            ));
      if (pw_pde_count != pde_before && pw_pde_at - released <= 3) covered++;
      await(write);

      // the write must also reach the DRAM
      read = unit_burst(1'b0, 8'd4, write.addr);
      released = pw_cycle;
      master.queue_read(read);
      while (!read.done && pw_cycle - released < 4 * PW_LATE_BOUND) @(posedge clk);
      check(read.done && pw_cycle - released <= PW_LATE_BOUND, $sformatf(
            "%s: read-back of a late write took %0d cycles", label, pw_cycle - released));
      await(read);
    end
    $display("%s: %0d late W beats met a PDE within 3 cycles", label, covered);
    master.w_ahead = 1'b1;
  endtask

  task automatic pw_pd_late(bit use_write);
    int debt0;
    int debt1;
    int waited;
    backpressure(0, 100);
    for (int variant = 0; variant < 2; variant++) begin
      string label = variant == 0 ? "refresh off" : "pull-in 8";
      pw_set_pd(1'b1, 24 + 16 * variant);
      if (variant == 0) begin
        set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 1, 6, 1);
        load_refresh(int'(PHC_REF_OFF), 8);
      end else begin
        set_refresh(int'(PHC_REF_PER_BANK), 1, 8, 8, 1, 6, 1);
        load_refresh(int'(PHC_REF_PER_BANK), 8);
        waited = 0;
        do begin
          repeat (8) @(posedge clk);
          waited += 8;
          pw_read_debt(debt0, debt1);
        end while ((debt0 != -8 || debt1 != -8) && waited < 4000);
        $display("pull-in: debt PC0 %0d PC1 %0d after %0d idle cycles", debt0, debt1, waited);
      end
      if (use_write) pw_late_write_sweep(label);
      else pw_late_read_sweep(label);
    end
    pw_set_pd(1'b0, 64);
    switch_point(int'(point));
  endtask

  task automatic pw_pd_after_access();
    bit seen;
    backpressure(0, 100);
    for (int target = 0; target < 3; target++) begin
      for (int idle = 1; idle <= 2; idle++) begin
        phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(target);
        int missed = 0;
        pw_set_pd(1'b1, idle);
        switch_point(target);
        pw_rd_pde_min = 1 << 30;
        pw_wr_pde_min = 1 << 30;
        for (int i = 0; i < 40; i++) begin
          bit write = (i % 2 == 1);
          phc_axi_burst access = unit_burst(write, 8'(i % 8), pw_random_unit());
          if (write) master.queue_write(access);
          else master.queue_read(access);
          await(access);
          pw_wait_pde(300, seen);
          if (!seen) missed++;
          repeat ($urandom_range(20)) @(posedge clk);
        end
        check(missed == 0, $sformatf(
              "point %0d idle %0d: %0d accesses not followed by PDE", target, idle, missed));
        $display("point %0d idle %0d: closest RD to PDE %0d (RL+2 = %0d), WR to PDE %0d (WL+2+tWR = %0d)",
                 target, idle, pw_rd_pde_min, t.rl + 2, pw_wr_pde_min, t.wl + 2 + t.wr);
      end
    end
    pw_set_pd(1'b0, 64);
    switch_point(0);
  endtask

  task automatic pw_toggle_temperature();
    #($urandom_range(2500));
    temp_hot = !temp_hot;
  endtask

  task automatic pw_check_temp_status(string where);
    bit [31:0] status;
    repeat (4) @(posedge clk);
    apb_read(PHC_R_STATUS, status);
    check(status[6] == temp_hot, $sformatf(
          "%s: STATUS.TEMP_HOT %0d with the flag at %0d", where, status[6], temp_hot));
  endtask

  task automatic pw_temp_in_sr_pd();
    bit [31:0] status;
    bit seen;
    int sre_before;
    traffic.random_windows(3, 32'h1_0000);
    backpressure(10, 90);
    u_clkgen.set_delay(200, 400);

    // flag changes inside the self-refresh of a switch
    for (int round = 0; round < 4; round++) begin
      int target = (int'(point) + 1) % 3;
      start_generator(10, 1);
      repeat (2000) @(posedge clk);
      sre_before = pw_sre_count;
      apb_write(PHC_R_CTRL, 32'h100 | 32'(target));
      pw_wait_change(pw_sre_count, sre_before, PW_WAIT_LIMIT, seen);
      check(seen, "no SRE during the switch");
      repeat ($urandom_range(8, 1)) @(posedge clk);
      pw_toggle_temperature();
      apb_read(PHC_R_STATUS, status);
      check(status[5] && status[3], $sformatf(
            "STATUS %h in the self-refresh of a switch, expected SR and SWITCH_BUSY", status));
      pw_check_temp_status("self-refresh");
      pw_switch_wait(target);
      check(pw_srx_at > pw_sre_at, "switch ended without SRX");
      repeat (3000) @(posedge clk);
      stop_generator();
    end
    wait_idle();

    // flag changes inside power-down
    pw_set_pd(1'b1, 16);
    switch_point(0);
    for (int round = 0; round < 8; round++) begin
      int pdx_before;
      pw_wait_pde(PW_WAIT_LIMIT, seen);
      check(seen, "no PDE while idle");
      pdx_before = pw_pdx_count;
      repeat ($urandom_range(3)) @(posedge clk);
      if (pw_pdx_count == pdx_before) begin
        pw_toggle_temperature();
        $display("[%0d] temperature %0d in power-down", cycle_count, temp_hot);
        pw_check_temp_status("power-down");
      end
      repeat ($urandom_range(2000, 500)) @(posedge clk);
      if (round % 3 == 2) begin
        run_bursts(40, 8, 2);
        wait_idle();
      end
    end
    pw_set_pd(1'b0, 64);
    switch_point(0);
    u_clkgen.set_delay(10, 60);
    run_bursts(400, 10, 1);
    wait_idle();
  endtask

  task automatic pw_mode_change_pullin();
    int debt0;
    int debt1;
    int waited = 0;
    bit [31:0] first_count[2][2];
    bit [31:0] last_count[2][2];
    set_refresh(int'(PHC_REF_PER_BANK), 1, 8, 8, 1, 6, 1);
    load_refresh(int'(PHC_REF_PER_BANK), 8);

    // idle until pull-in reaches its bound
    do begin
      repeat (16) @(posedge clk);
      waited += 16;
      pw_read_debt(debt0, debt1);
    end while ((debt0 != -8 || debt1 != -8) && waited < 4000);
    check(debt0 == -8 && debt1 == -8, $sformatf(
          "idle per-bank debt PC0 %0d PC1 %0d after %0d cycles, expected -8", debt0, debt1, waited));

    // all-bank with no pull-in, so the debt stays where the load leaves it
    set_refresh(int'(PHC_REF_ALL_BANK), 0, 8, 0, 1, 6, 1);
    dev_refresh_cfg(phc_dev_pkg::REF_ALL_BANK, 8);
    switch_point(int'(point));
    pw_read_debt(debt0, debt1);
    check(debt0 == 0 && debt1 == 0, $sformatf(
          "debt PC0 %0d PC1 %0d right after the load to all-bank, expected 0", debt0, debt1));

    // steady traffic long enough for a carried debt to miss retention
    traffic.random_windows(4, 32'h1_0000);
    backpressure(0, 100);
    read_counters(first_count);
    start_generator(16, 0);
    repeat (26000) @(posedge clk);
    stop_generator();
    wait_idle();
    read_counters(last_count);
    for (int pc = 0; pc < 2; pc++)
      check(last_count[pc][0] != first_count[pc][0], $sformatf(
            "PC%0d issued no REFab after the mode change", pc));
  endtask

  task automatic pw_switch_busy_error();
    bit [31:0] value;
    bit error;
    traffic.random_windows(3, 32'h1_0000);
    backpressure(20, 80);
    u_clkgen.set_delay(200, 300);
    start_generator(10, 1);
    repeat (1000) @(posedge clk);

    // a second start while the first runs
    apb_write(PHC_R_CTRL, 32'h101);
    apb_expect_error(1'b1, PHC_R_CTRL, 32'h102);
    apb_read(PHC_R_STATUS, value);
    check(value[3], $sformatf("STATUS %h right after a start, expected SWITCH_BUSY", value));
    apb_expect_error(1'b1, PHC_R_CTRL, 32'h100);
    apb_read(PHC_R_CTRL, value);
    check(value == 32'h1, $sformatf("CTRL %h after refused starts, expected 0x1", value));

    // POINT alone may change during a switch, the running target stays
    pw_apb_write_strb(PHC_R_CTRL, 32'h2, 4'h1, error);
    check(!error, "CTRL POINT write without START answered with PSLVERR");
    pw_switch_wait(1);
    apb_read(PHC_R_CTRL, value);
    check(value == 32'h2, $sformatf("CTRL %h, expected stored POINT 2", value));
    apb_read(PHC_R_ERR, value);
    check(value[3], $sformatf("ERR %h: PSLVERR bit not set by refused starts", value));
    apb_write(PHC_R_ERR, 32'h8);

    // target 3, written and stored
    apb_expect_error(1'b1, PHC_R_CTRL, 32'h103);
    pw_apb_write_strb(PHC_R_CTRL, 32'h3, 4'h1, error);
    check(!error, "CTRL POINT 3 without START answered with PSLVERR");
    pw_apb_write_strb(PHC_R_CTRL, 32'h100, 4'h2, error);
    check(error, "START with stored POINT 3 not answered with PSLVERR");
    repeat (10) @(posedge clk);
    apb_read(PHC_R_STATUS, value);
    check(!value[3] && value[1:0] == 2'd1 && point == 2'd1, $sformatf(
          "STATUS %h, clock point %0d after refused starts to point 3", value, point));

    // START lane without the POINT lane uses the stored POINT
    pw_apb_write_strb(PHC_R_CTRL, 32'h102, 4'h1, error);
    check(!error, "CTRL write on lane 0 answered with PSLVERR");
    repeat (10) @(posedge clk);
    apb_read(PHC_R_STATUS, value);
    check(!value[3] && value[1:0] == 2'd1, $sformatf(
          "STATUS %h: START without PSTRB[1] started a switch", value));
    pw_apb_write_strb(PHC_R_CTRL, 32'h100, 4'h2, error);
    check(!error, "START on lane 1 with stored POINT 2 answered with PSLVERR");
    pw_switch_wait(2);

    repeat (2000) @(posedge clk);
    stop_generator();
    wait_idle();
    u_clkgen.set_delay(10, 60);
  endtask

  // mode-register values reach the device at a configuration load
  task automatic pw_mrs_values();
    bit [7:0] value[8];
    foreach (value[i]) begin
      value[i] = 8'($urandom_range(255, 1));
      apb_write(PHC_R_TBL_BASE + 12'(4 * (PHC_TF_MR0 + i)), 32'(value[i]));
    end
    switch_point(0);
    foreach (value[i]) begin
      check(u_dev0.mode_reg[i] == value[i], $sformatf(
            "pc0 MR%0d holds %h, expected %h", i, u_dev0.mode_reg[i], value[i]));
      check(u_dev1.mode_reg[i] == value[i], $sformatf(
            "pc1 MR%0d holds %h, expected %h", i, u_dev1.mode_reg[i], value[i]));
    end
    run_bursts(40, 8, 2);
  endtask

  // Power-down at point 2 with every other field at reset, under traffic that builds per-bank debt
  // while the temperature flag toggles. The refresh checker and the device models watch the debt
  // and every bank's refresh gap throughout.
  task automatic pw_pd_point2_reset();
    bit [31:0] forced[2];
    bit seen;
    int pde_before;
    traffic.random_windows(4, 32'h1_0000);
    traffic.id_count = 16;
    backpressure(10, 90);
    pw_set_pd(1'b1, int'(PHC_CFG_RST_PD_IDLE));
    switch_point(2);

    for (int round = 0; round < 12; round++) begin
      temp_hot = percent(60);
      start_generator(12, 1);
      fork
        temperature_toggles(4, 50, 150);
      join_none
      debt_watch(int'(PHC_CFG_RST_REF_POST), int'(PHC_CFG_RST_REF_PULL), $urandom_range(80, 30));
      stop_generator();
      wait_idle();

      // idle long enough for power-down and the ticks that end it
      pde_before = pw_pde_count;
      pw_wait_pde(PW_WAIT_LIMIT, seen);
      check(seen, $sformatf("round %0d: no PDE at point 2 while idle", round));
      debt_watch(int'(PHC_CFG_RST_REF_POST), int'(PHC_CFG_RST_REF_PULL), $urandom_range(60, 10));
      $display("[%0d] round %0d: %0d PDE while idle, temperature %0d", cycle_count, round,
               pw_pde_count - pde_before, temp_hot);
    end
    temp_hot = 1'b0;

    for (int pc = 0; pc < 2; pc++)
      apb_read(12'(32'(PHC_R_CNT_BASE) + 32'(PHC_R_CNT_STRIDE) * 32'(pc) + 32'(PHC_R_CNT_FORCE)),
               forced[pc]);
    $display("forced closes PC0 %0d PC1 %0d, PDE %0d", forced[0], forced[1], pw_pde_count);
    check(forced[0] + forced[1] > 0, "no forced close, so no claim waited out REFWAIT at point 2");
    check(point == 2'd2, $sformatf("clock at point %0d, expected 2", point));
  endtask

  // REFAB and REFPB of both pseudo-channels, with the device models' counts before and after each read
  task automatic pw_claim_counters(output bit [31:0] value[2][2], output int low[2][2],
                                   output int high[2][2]);
    for (int pc = 0; pc < 2; pc++) begin
      for (int kind = 0; kind < 2; kind++) begin
        logic [3:0] row = (kind == 0) ? PHC_ROW_REFAB : PHC_ROW_REFPB;
        low[pc][kind] = sched_dev_count(pc, row);
        apb_read(12'(32'(PHC_R_CNT_BASE) + 32'(PHC_R_CNT_STRIDE) * 32'(pc) +
                     32'(kind == 0 ? PHC_R_CNT_REFAB : PHC_R_CNT_REFPB)), value[pc][kind]);
        high[pc][kind] = sched_dev_count(pc, row);
      end
    end
  endtask

  // At P of two the claim level is one, so the tick that ends an idle power-down raises a claim.
  // PD.IDLE is drawn again at every load, so that claims land at varying distances from PDE.
  task automatic pw_pd_claim(int target, int all_bank_pull = 0);
    // mode, pull-in, continuous enable, on, off, tPD at the largest value that the debt bound and
    // the progress constraint allow
    int settings[3][6] = '{
        '{int'(PHC_REF_PER_BANK), 0, 0, 2, 1, 0},
        '{int'(PHC_REF_PER_BANK), 2, 1, 1, 0, 0},
        '{int'(PHC_REF_ALL_BANK), all_bank_pull, 0, 2, 1, 1}
    };
    traffic.random_windows(4, 32'h1_0000);
    traffic.id_count = 8;
    backpressure(10, 90);
    pw_claim_early = 0;
    pw_claim_wait_max = 0;

    foreach (settings[s]) begin
      phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(target);
      int mode = settings[s][0];
      int pull = settings[s][1];
      int closing;
      int period;
      int raised[2];
      int early_before_load;
      bit [31:0] first_count[2][2];
      bit [31:0] last_count[2][2];
      int first_low[2][2];
      int first_high[2][2];
      int last_low[2][2];
      int last_high[2][2];
      string label = $sformatf(
          "point %0d mode %0d pull-in %0d continuous %0d", target, mode, pull, settings[s][2]
      );

      // table and configuration
      closing = (t.ras > t.rtp) ? t.ras : t.rtp;
      if (t.wl + 2 + t.wr > closing) closing = t.wl + 2 + t.wr;
      // the longest claim both constraints allow, with E its longest term
      if (settings[s][5] != 0) begin
        int half = (t.refi_ab - 1) >> 1;
        int ticks = pull + 1;
        int longest = half - 1;
        int progress = ticks * half - (ticks - 1) * t.rfc_ab - t.rfc_ab -
            ((t.rcd_rd > t.rcd_wr) ? t.rcd_rd : t.rcd_wr) + t.refwait;
        if (progress < longest) longest = progress;
        t.pd = longest - 2 - ((t.rp > 2) ? t.rp : 2) - t.rfc_ab - t.xp;
        if (t.pd > 255) t.pd = 255;
      end
      if (mode == int'(PHC_REF_PER_BANK)) fit_refresh_start(t, (2 + pull) * ((t.refi_pb - 1) >> 1) - 1);
      program_table(target, t);
      set_refresh(mode, 1, 2, pull, settings[s][2], settings[s][3], settings[s][4]);
      dev_refresh_cfg(mode, 2);
      period = ((mode == int'(PHC_REF_ALL_BANK)) ? t.refi_ab : t.refi_pb) - 1;
      raised = pw_claim_raised;
      early_before_load = pw_claim_early;
      pw_claim_pulled_next = (mode == int'(PHC_REF_ALL_BANK)) && (pull > 0);
      pw_claim_pulled_seen = 0;
      pw_claim_pulled_nearest = 64'd1 << 40;
      pw_claim_counters(first_count, first_low, first_high);

      for (int round = 0; round < 8; round++) begin
        bit hot = (round % 2 == 1);
        int pde_before = pw_claim_pde_count;
        int raised_before = pw_claim_raised[0];
        int early_before = pw_claim_early;
        int reach = (pull + 1) * (hot ? period >> 1 : period) - 8;
        int low = 1;
        int idle;
        // the hot loads end PD.IDLE close to the claim, so the claim can come within tPD of PDE
        if (hot) low = reach - t.pd - 4;
        if (reach > 1023) reach = 1023;
        if (reach < 1) reach = 1;
        if (low < 1 || low > reach) low = 1;
        idle = $urandom_range(reach, low);
        pw_set_pd(1'b1, idle);
        temp_hot = 1'b0;
        pw_claim_next = t;
        pw_claim_bound_next = t.refwait + closing + t.rp +
            ((t.pd > int'(PW_PDX_LATENCY)) ? t.pd : int'(PW_PDX_LATENCY)) + t.xp +
            ((mode == int'(PHC_REF_ALL_BANK)) ? t.rfc_ab : ((t.rrefd > t.rrd_s) ? t.rrefd : t.rrd_s));
        if (!pw_claim_on) begin
          pw_claim_table = pw_claim_next;
          pw_claim_bound = pw_claim_bound_next;
        end
        switch_point(target);
        if (round == 0)
          check_rules(label, mode, 2, pull, 1'b1, settings[s][2], settings[s][3], settings[s][4]);
        pw_claim_on = 1'b1;
        run_bursts(16, 6, 2);
        wait_idle();
        temp_hot = hot;

        // idle for about four power-down residencies, and with DEBT read in the cool ones
        if (hot) repeat (4 * (pull + 2) * period) @(posedge clk);
        else debt_watch(2, pull, 4 * (pull + 2) * period / 40 + 2);
        $display("%s round %0d: PD.IDLE %0d, temperature %0d, %0d PDE, %0d claims on PC0 in power-down, %0d with PDX held by tPD",
                 label, round, idle, hot, pw_claim_pde_count - pde_before,
                 pw_claim_raised[0] - raised_before, pw_claim_early - early_before);
      end
      temp_hot = 1'b0;
      pw_claim_counters(last_count, last_low, last_high);

      for (int pc = 0; pc < 2; pc++) begin
        check(!pw_claim_open[pc] || pw_claim_cycle - pw_claim_at[pc] <= longint'(pw_claim_bound),
              $sformatf("%s: PC%0d claim raised in power-down still open after %0d cycles", label, pc,
                        pw_claim_cycle - pw_claim_at[pc]));
        raised[pc] = pw_claim_raised[pc] - raised[pc];
        check(raised[pc] > 0, $sformatf("%s: no claim raised in power-down on PC%0d", label, pc));
      end
      $display("%s: claims raised in power-down PC0 %0d PC1 %0d, %0d with PDX held by tPD, longest claim bound %0d",
               label, raised[0], raised[1], pw_claim_early - early_before_load, pw_claim_bound);
      if (pw_claim_pulled_next)
        $display("%s: %0d claims after a PDE at debt -1, the nearest %0d cycles after PDE, tPD %0d",
                 label, pw_claim_pulled_seen, pw_claim_pulled_nearest, t.pd);

      // refresh counters against the device models over the configuration
      for (int pc = 0; pc < 2; pc++)
        for (int kind = 0; kind < 2; kind++)
          check(int'(last_count[pc][kind] - first_count[pc][kind]) >=
                    last_low[pc][kind] - first_high[pc][kind] &&
                    int'(last_count[pc][kind] - first_count[pc][kind]) <=
                    last_high[pc][kind] - first_low[pc][kind], $sformatf(
                "%s: PC%0d %s counter rose by %0d, device model by %0d to %0d",
                label,
                pc,
                kind == 0 ? "REFAB" : "REFPB",
                last_count[pc][kind] - first_count[pc][kind],
                last_low[pc][kind] - first_high[pc][kind],
                last_high[pc][kind] - first_low[pc][kind]
                ));
    end
    pw_claim_pulled_next = 1'b0;

    $display("point %0d: claims raised in power-down PC0 %0d PC1 %0d, %0d of them with PDX held by tPD, longest wait for REF %0d cycles",
             target, pw_claim_raised[0], pw_claim_raised[1], pw_claim_early, pw_claim_wait_max);
    // With a pull-in bound the idle span pays each tick at once with a REFab, so PDE finds the debt at
    // -1 and the claim is two ticks away, which is longer than tPD.
    if (all_bank_pull == 0)
      check(pw_claim_early > 0, $sformatf("point %0d: no claim with PDX held by tPD", target));
    else
      check(pw_claim_pulled_seen > 0, $sformatf(
            "point %0d: no claim raised in a power-down entered at debt -1", target));
  endtask

  // reset cuts a switch while the clock generator still holds its acknowledge

  localparam int STALE_ACK_WAIT_LIMIT = 20000;

  // Each cycle from the release of the internal reset until the stale acknowledge falls, a high
  // request counts as a request raised against it.
  task automatic pw_watch_stale_ack(output int raised, output int changes_before);
    changes_before = int'(u_clkgen.changes);
    raised = 0;
    wait (!rst_n);
    wait (rst_n);
    repeat (2) @(posedge clk);
    while (clk_ack === 1'b1) begin
      @(posedge clk);
      if (clk_req === 1'b1) raised++;
    end
  endtask

  task automatic pw_reset_stale_ack(int target);
    int waited = 0;
    int raised;
    int changes_before;

    // the acknowledge stays high for 150 to 300 cycles after the request falls
    u_clkgen.set_delay(150, 300);
    traffic.random_windows(3, 32'h1_0000);
    backpressure(20, 80);
    start_generator(10, 1);
    repeat (1000) @(posedge clk);
    stop_generator();
    wait_idle();

    apb_write(PHC_R_CTRL, 32'h100 | 32'(target));
    while (clk_ack !== 1'b1 && waited < STALE_ACK_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(clk_ack === 1'b1 && clk_ack_point == 2'(target), $sformatf(
          "no acknowledge for point %0d during the switch", target));

    fork
      reset_pulse();
      pw_watch_stale_ack(raised, changes_before);
    join
    check(raised == 0, $sformatf(
          "clk_req high for %0d cycles after reset while the stale clk_ack of point %0d was high",
          raised, target));
    wait_init();
    check(int'(u_clkgen.changes) > changes_before, $sformatf(
          "initialization completed on the stale acknowledge of point %0d (no new clock change)",
          target));

    u_clkgen.set_delay(10, 60);
    backpressure(20, 80);
    run_bursts(200, 10, 1);
    wait_idle();
  endtask

  // power-state spacings of a switch, read off the bus

  localparam int SPACING_RP[3] = '{11, 7, 5};
  localparam int SPACING_MRD[3] = '{6, 4, 3};
  localparam int SPACING_CKESR[3] = '{9, 5, 3};

  function automatic longint sched_next(int pc, int kind, longint from);
    foreach (sched_log[i])
      if (sched_log[i].cycle > from && sched_log[i].pc == pc && sched_log[i].kind == kind)
        return sched_log[i].cycle;
    return SCHED_NONE;
  endfunction

  // The switch issues PREA with every bank already closed, so the device model, which times tRP
  // only from banks a PREA closes, does not see the PREA to SRE spacing. The bus log is checked
  // against the tables here instead: SRE tRP or one cycle more after PREA, and at least three
  // cycles after it, and SRX at least tCKESR after SRE, both of the old table, then MR0 exactly tXS
  // after SRX and each MRS exactly tMRD after the one before, of the new table (Interface
  // specification, Timing rules and Issue of power commands).
  task automatic pw_switch_command_spacing();
    phc_dev_pkg::phc_timing_t t[3];
    int order[4] = '{1, 2, 0, 0};

    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_OFF), 8);
    for (int p = 0; p < 3; p++) begin
      t[p] = phc_dev_pkg::reset_table(p);
      t[p].rp = SPACING_RP[p];
      t[p].mrd = SPACING_MRD[p];
      t[p].ckesr = SPACING_CKESR[p];
      program_table(p, t[p]);
    end
    switch_point(int'(point));
    repeat (50) @(posedge clk);

    foreach (order[i]) begin
      int from = int'(point);
      int to = order[i];
      longint first[2];
      sched_log.delete();
      sched_log_on = 1'b1;
      switch_point(to);
      repeat (20) @(posedge clk);
      sched_log_on = 1'b0;

      for (int pc = 0; pc < 2; pc++) begin
        longint prea = sched_next(pc, int'(PHC_ROW_PREA), 0);
        longint sre = sched_next(pc, int'(PHC_ROW_SRE), prea);
        longint srx = sched_next(pc, int'(PHC_ROW_SRX), sre);
        longint mrs = sched_next(pc, int'(PHC_ROW_MRS), srx);
        string label = $sformatf("switch_command_spacing %0d to %0d pc%0d", from, to, pc);
        int sre_earliest = (t[from].rp > 3) ? t[from].rp : 3;
        int sre_latest = (t[from].rp + 1 > 3) ? t[from].rp + 1 : 3;
        $display("%s: PREA %0d, SRE %0d, SRX %0d, MR0 %0d", label, prea, sre, srx, mrs);
        first[pc] = prea;
        if (prea == SCHED_NONE || sre == SCHED_NONE || srx == SCHED_NONE || mrs == SCHED_NONE) begin
          fail($sformatf("%s: PREA, SRE, SRX or MRS missing from the log", label));
          continue;
        end
        check(sre - prea >= longint'(sre_earliest) && sre - prea <= longint'(sre_latest),
              $sformatf("%s: SRE %0d cycles after PREA, tRP of point %0d is %0d, expected %0d to %0d",
                        label, sre - prea, from, t[from].rp, sre_earliest, sre_latest));
        check(srx - sre >= longint'(t[from].ckesr), $sformatf(
              "%s: SRX %0d cycles after SRE, tCKESR of point %0d is %0d", label, srx - sre, from,
              t[from].ckesr));
        check(mrs - srx == longint'(t[to].xs), $sformatf(
              "%s: MR0 %0d cycles after SRX, tXS of point %0d is %0d", label, mrs - srx, to,
              t[to].xs));
        for (int k = 1; k < PHC_MR_NUM; k++) begin
          longint next = sched_next(pc, int'(PHC_ROW_MRS), mrs);
          check(next != SCHED_NONE && next - mrs == longint'(t[to].mrd), $sformatf(
                "%s: MR%0d %0d cycles after MR%0d, tMRD of point %0d is %0d", label, k,
                next - mrs, k - 1, to, t[to].mrd));
          mrs = next;
        end
      end
      check(first[0] == first[1], $sformatf(
            "switch_command_spacing %0d to %0d: PREA at %0d on PC0 and %0d on PC1", from, to,
            first[0], first[1]));
    end
  endtask

`ifndef PHC_GATE
  // power-down exit on the bus, with the power unit's own state read before it, which the
  // gate-level netlist does not keep

  // A read arrives during power-down long after PDE. PDX follows, and the read's ACT must come
  // exactly tXP after PDX because nothing else holds it (Interface specification, Timing rules and
  // Idle power-down).
  task automatic pw_pd_exit_txp();
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(int'(point));
    int pc = $urandom_range(1);
    int row = $urandom_range(100, 30000);
    phc_axi_burst read;
    longint pde;
    longint pdx;
    longint act;
    string label = "pd_exit_txp";

    t.xp = 12;
    t.pd = 6;
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_OFF), 8);
    program_table(int'(point), t);
    apb_write(PHC_R_PD, 32'h1 | 32'd4 << 16);
    switch_point(int'(point));
    backpressure(0, 100);
    repeat (200) @(posedge clk);

    // the PDE lies before the log, so only its state is checked here
    check(u_dut.u_fpu.phc_fpu_pd, $sformatf("%s: not in power-down before the read", label));
    sched_log.delete();
    sched_log_on = 1'b1;
    read = unit_burst(1'b0, 8'd5, mode0_addr(pc, 2, 1, row, 3));
    queue_burst(read);
    await(read);
    wait_idle();
    repeat (20) @(posedge clk);
    sched_log_on = 1'b0;
    apb_write(PHC_R_PD, 32'h0);

    pdx = sched_next(pc, int'(PHC_ROW_PDX), 0);
    act = sched_next(pc, int'(PHC_ROW_ACT), pdx);
    pde = sched_next(pc, int'(PHC_ROW_PDE), act);
    $display("%s: pc %0d, PDX %0d, ACT %0d, next PDE %0d, AR at %0d", label, pc, pdx, act, pde,
             read.hs_time);
    check(pdx != SCHED_NONE && act != SCHED_NONE, $sformatf("%s: PDX or ACT missing from the log",
                                                             label));
    check(act - pdx == longint'(t.xp), $sformatf("%s: ACT %0d cycles after PDX, tXP is %0d", label,
                                                 act - pdx, t.xp));
    check(read.done && !read.bad, $sformatf("%s: %s", label, read.describe()));
  endtask
`endif

  task automatic power_tests(string name, output bit found);
    found = 1'b1;
    pw_checks_on = 1'b1;
    case (name)
      "switch_all_pairs": fork pw_switch_all_pairs(); join
      "mrs_values": fork pw_mrs_values(); join
      "switch_with_debt": fork pw_switch_with_debt(); join
      "switch_allbank_pullin": fork pw_switch_allbank_pullin(1'b0); join
      "switch_new_table": fork pw_switch_allbank_pullin(1'b1); join
      "switch_long_burst": fork pw_switch_long_burst(); join
      "switch_copy_engine": fork pw_switch_copy_engine(); join
      "reset_in_srx": fork pw_reset_in_srx(); join
      "reset_at_point1": fork pw_reset_at_point(1); join
      "reset_at_point2": fork pw_reset_at_point(2); join
      "reset_in_handshake": fork pw_reset_in_handshake(); join
      "pd_late_request": fork pw_pd_late(1'b0); join
      "pd_late_request_w": fork pw_pd_late(1'b1); join
      "pd_after_access": fork pw_pd_after_access(); join
      "temp_in_sr_pd": fork pw_temp_in_sr_pd(); join
      "mode_change_pullin": fork pw_mode_change_pullin(); join
      "switch_busy_error": fork pw_switch_busy_error(); join
      "pd_point2_reset": fork pw_pd_point2_reset(); join
      "pd_claim_point0": fork pw_pd_claim(0); join
      "pd_claim_point1": fork pw_pd_claim(1); join
      "pd_claim_point2": fork pw_pd_claim(2); join
      "pd_claim_point2_pullin1": fork pw_pd_claim(2, 1); join
      "reset_stale_ack_point0": fork pw_reset_stale_ack(0); join
      "reset_stale_ack_point2": fork pw_reset_stale_ack(2); join
      "switch_command_spacing": fork pw_switch_command_spacing(); join
`ifndef PHC_GATE
      "pd_exit_txp": fork pw_pd_exit_txp(); join
`endif
      default: begin
        found = 1'b0;
        pw_checks_on = 1'b0;
      end
    endcase
  endtask
