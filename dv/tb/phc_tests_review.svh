  // reset cuts a switch while the clock generator still holds its acknowledge

  localparam int RV_WAIT_LIMIT = 20000;

  // Each cycle from the release of the internal reset until the stale acknowledge falls, a high
  // request counts as a request raised against it.
  task automatic rv_watch_stale_ack(output int raised, output int changes_before);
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

  task automatic rv_reset_at_ack(int target);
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
    while (clk_ack !== 1'b1 && waited < RV_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(clk_ack === 1'b1 && clk_ack_point == 2'(target), $sformatf(
          "no acknowledge for point %0d during the switch", target));

    fork
      reset_pulse();
      rv_watch_stale_ack(raised, changes_before);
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

  // Config reloads at the active point with the halved interval, so that a refresh tick often
  // lands near the end of the drain. Without pull-in an idle block sits at debt zero. From the
  // completion of the drain until the end of the switch the interval is stopped and both debts
  // stay at zero or below, so DEBT must never read above zero while STATUS.SR is set.
  task automatic rv_switch_debt(int switches);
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
      end while (!status[5] && status[3] && waited < RV_WAIT_LIMIT);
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
      end while (status[3] && waited < RV_WAIT_LIMIT);
      check(!status[3], $sformatf("switch %0d did not finish", round));
      repeat ($urandom_range(80, 1)) @(posedge clk);
    end
    temp_hot = 1'b0;
    check(seen_sr > switches / 2, $sformatf("self-refresh seen in %0d of %0d switches", seen_sr,
                                             switches));
    check(positive == 0, $sformatf(
          "DEBT above zero in self-refresh after %0d of %0d switches", positive, seen_sr));
  endtask

  task automatic review_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "review_reset_at_ack0": fork rv_reset_at_ack(0); join
      "review_reset_at_ack2": fork rv_reset_at_ack(2); join
      "review_switch_debt": fork rv_switch_debt(150); join
      default: found = 1'b0;
    endcase
  endtask
