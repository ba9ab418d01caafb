  localparam int RT_WAIT_LIMIT = 20000;
  localparam int RT_PDE_SLACK = 8;
  localparam int RT_SPACING_SLACK = 4;

  // row commands since the last SRX or device reset release, per pseudo-channel
  longint rt_restart_at[2];
  int rt_restarts;
  int rt_mrs_count[2];
  longint rt_mr0_at[2];
  longint rt_mr_last_at[2];
  longint rt_first_ref_at[2];
  int rt_mrs_before_ref[2];
  bit rt_dev_up;

  // refresh and power-down commands while watched
  bit rt_watch;
  longint rt_ref_at[2][$];
  longint rt_pde_at[$];
  longint rt_pdx_at[$];

  function automatic void rt_restart(int pc);
    rt_restart_at[pc] = cycle_count;
    rt_mrs_count[pc] = 0;
    rt_mr0_at[pc] = -1;
    rt_mr_last_at[pc] = -1;
    rt_first_ref_at[pc] = -1;
    rt_mrs_before_ref[pc] = -1;
  endfunction

  task automatic rt_monitor();
    bit up = (dev_reset_n === 1'b1);
    if (up && !rt_dev_up) begin
      rt_restart(0);
      rt_restart(1);
      rt_restarts++;
    end
    rt_dev_up = up;
    for (int pc = 0; pc < 2; pc++) begin
      bit [3:0] kind = row_type[pc*4+:4];
      if (row_valid[pc] !== 1'b1) continue;
      if (kind == PHC_ROW_SRX) begin
        rt_restart(pc);
        if (pc == 0) rt_restarts++;
      end
      if (kind == PHC_ROW_MRS) begin
        if (rt_mrs_count[pc] == 0) rt_mr0_at[pc] = cycle_count;
        rt_mr_last_at[pc] = cycle_count;
        rt_mrs_count[pc]++;
      end
      if (kind == PHC_ROW_REFAB || kind == PHC_ROW_REFPB) begin
        if (rt_first_ref_at[pc] < 0) begin
          rt_first_ref_at[pc] = cycle_count;
          rt_mrs_before_ref[pc] = rt_mrs_count[pc];
        end
        if (rt_watch) rt_ref_at[pc].push_back(cycle_count);
      end
      if (pc == 0 && rt_watch && kind == PHC_ROW_PDE) rt_pde_at.push_back(cycle_count);
      if (pc == 0 && rt_watch && kind == PHC_ROW_PDX) rt_pdx_at.push_back(cycle_count);
    end
  endtask

  always @(posedge clk) rt_monitor();

  // debt of the ticks counted c cycles after a restart, with the tick that would reach P dropped
  function automatic int rt_ticks(longint c, int interval, int post);
    longint ticks = (c < 0) ? 0 : c / longint'(interval);
    return (ticks > longint'(post - 1)) ? post - 1 : int'(ticks);
  endfunction

  function automatic int rt_interval(int mode, bit hot, phc_dev_pkg::phc_timing_t t);
    int refi = (mode == int'(PHC_REF_PER_BANK)) ? t.refi_pb : t.refi_ab;
    return hot ? (refi - 1) >> 1 : refi - 1;
  endfunction

  task automatic rt_wait_restart(int count, int limit, string where);
    int waited = 0;
    while (rt_restarts == count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(rt_restarts != count, $sformatf("%s: no restart of the refresh interval seen", where));
  endtask

  // Until a pseudo-channel issues its first REF after the restart, its debt counts the ticks since
  // the restart up to P - 1. Each read is checked against the cycles before and after it, two cycles
  // wider on each side for the register stage and the monitor's sampling edge.
  task automatic rt_blackout_debts(int post, int interval, string where);
    int samples = 0;
    int waited = 0;
    while ((rt_first_ref_at[0] < 0 || rt_first_ref_at[1] < 0) && waited < RT_WAIT_LIMIT) begin
      longint read_start = cycle_count;
      bit [31:0] value;
      longint read_end;
      apb_read(PHC_R_DEBT, value);
      read_end = cycle_count;

      // a REF in the cycle the read samples may already count, so it is looked for two cycles on
      repeat (2) @(posedge clk);
      waited += int'(cycle_count - read_start);
      for (int pc = 0; pc < 2; pc++) begin
        int debt = int'($signed(value[pc*8+:5]));
        int low = rt_ticks(read_start - rt_restart_at[pc] - 2, interval, post);
        int high = rt_ticks(read_end - rt_restart_at[pc] + 2, interval, post);
        if (rt_first_ref_at[pc] >= 0) continue;
        samples++;
        check(debt >= low && debt <= high, $sformatf(
              "%s: PC%0d debt %0d, %0d to %0d cycles after the restart, expected %0d to %0d (interval %0d, P %0d)",
              where,
              pc,
              debt,
              read_start - rt_restart_at[pc],
              read_end - rt_restart_at[pc],
              low,
              high,
              interval,
              post
              ));
      end
    end
    check(samples >= 4, $sformatf("%s: only %0d debt reads before the first REF", where, samples));
    $display("[%0d] %s: %0d debt reads before the first REF at cycles %0d and %0d", cycle_count,
             where, samples, rt_first_ref_at[0], rt_first_ref_at[1]);
  endtask

  // every mode-register write comes before the first REF of the restart, MR0 tXS after SRX
  task automatic rt_check_start(int txs, string where);
    for (int pc = 0; pc < 2; pc++) begin
      check(rt_mrs_before_ref[pc] == PHC_MR_NUM, $sformatf(
            "%s: PC%0d issued its first REF after %0d of %0d MRS", where, pc, rt_mrs_before_ref[pc],
            PHC_MR_NUM));
      check(rt_mr0_at[pc] - rt_restart_at[pc] >= longint'(txs), $sformatf(
            "%s: PC%0d MR0 %0d cycles after the restart, tXS %0d", where, pc,
            rt_mr0_at[pc] - rt_restart_at[pc], txs));
    end
  endtask

  // Switches to every point with the longest tXS and tMRD that the refresh start constraint allows,
  // under traffic and with the temperature flag held. The device model checks every bank's refresh
  // requirement across each switch.
  task automatic rt_switch_restart(int mode, bit hot);
    int post = (mode == int'(PHC_REF_PER_BANK)) ? 8 : 2;
    int pull = (mode == int'(PHC_REF_PER_BANK)) ? 4 : 1;
    int targets[3] = '{2, 1, 0};
    temp_hot = hot;
    traffic.random_windows(4, 32'h1_0000);
    traffic.id_count = 16;
    backpressure(10, 90);
    set_refresh(mode, 1, post, pull, 1, post, 0);
    dev_refresh_cfg(mode, post);
    foreach (targets[i]) begin
      phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(targets[i]);
      int half = ((mode == int'(PHC_REF_PER_BANK) ? t.refi_pb : t.refi_ab) - 1) >> 1;
      int room = (post + pull) * half - 1;
      string where = $sformatf("switch to point %0d", targets[i]);
      string broken;
      int count;
      t.mrd = room / 16;
      t.xs = room - 8 * t.mrd;
      broken = rule_break(t, mode, post, pull, 1'b0);
      check(broken == "", $sformatf("%s: table breaks the %s constraint", where, broken));
      $display("[%0d] %s, mode %0d, hot %0d, tXS %0d, tMRD %0d, limit %0d", cycle_count, where, mode,
               hot, t.xs, t.mrd, room + 1);
      program_table(targets[i], t);

      start_generator(16, 0);
      repeat ($urandom_range(2500, 1500)) @(posedge clk);
      count = rt_restarts;
      apb_write(PHC_R_CTRL, 32'h100 | 32'(targets[i]));
      rt_wait_restart(count, RT_WAIT_LIMIT, where);
      rt_blackout_debts(post, rt_interval(mode, hot, t), where);
      pw_switch_wait(targets[i]);
      rt_check_start(t.xs, where);
      repeat (8000) @(posedge clk);
      stop_generator();
      wait_idle();
    end
  endtask

  // A reset under traffic with the temperature flag held. The interval restarts at the device reset
  // release, not at the release of the controller reset, which comes before the reset hold.
  task automatic rt_reset_restart(bit hot);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::RESET_TABLE_P0;
    int count;
    temp_hot = hot;
    traffic.random_windows(4, 32'h1_0000);
    traffic.id_count = 16;
    backpressure(10, 90);
    for (int round = 0; round < 2; round++) begin
      string where = $sformatf("reset %0d", round);
      start_generator(16, 0);
      repeat ($urandom_range(4000, 2000)) @(posedge clk);
      stop_generator();
      count = rt_restarts;
      reset_pulse();
      sb.mem.map_mode = 1'b0;
      foreach (sb.mem.hash_mask[i]) sb.mem.hash_mask[i] = '0;
      rt_wait_restart(count, INIT_TIMEOUT, where);
      rt_blackout_debts(int'(PHC_CFG_RST_REF_POST), rt_interval(int'(PHC_REF_PER_BANK), hot, t),
                        where);
      wait_init();
      rt_check_start(0, where);
      start_generator(16, 0);
      repeat (8000) @(posedge clk);
      stop_generator();
      wait_idle();
    end
  endtask

  // Continuous mode from ON 1 down to OFF in an idle block with power-down enabled. Each tick that
  // takes the debt to one ends power-down, and the claims run until the debt falls to OFF, which
  // takes 1 - OFF REFs. With OFF below zero the later claims are raised at a debt of zero or below,
  // while the block is otherwise idle, and must keep it out of power-down until the last REF. Then
  // power-down follows after PD.IDLE cycles, and the next episode one debt swing of ticks later.
  task automatic rt_pd_continuous(int mode, int off);
    int post = (mode == int'(PHC_REF_PER_BANK)) ? 4 : 2;
    int pull = -off;
    int idle = (mode == int'(PHC_REF_PER_BANK)) ? 1 : 4;
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::RESET_TABLE_P0;
    int period = (1 - off) * rt_interval(mode, 1'b0, t);
    int episodes = 0;
    string broken = rule_break(t, mode, post, pull, 1'b1);
    check(broken == "", $sformatf("reset table of point 0 breaks the %s constraint", broken));
    set_refresh(mode, 1, post, pull, 1, 1, off);
    apb_write(PHC_R_PD, 32'h1 | 32'(idle) << 16);
    dev_refresh_cfg(mode, post);
    switch_point(0);

    // settle past the pull-in and the first episode, then watch an idle block
    repeat (2 * period + 500) @(posedge clk);
    rt_watch = 1'b1;
    repeat (10 * period + 2000) @(posedge clk);
    rt_watch = 1'b0;

    for (int k = 0; k + 1 < rt_pde_at.size(); k++) begin
      longint pde_start = rt_pde_at[k];
      longint pde_end = rt_pde_at[k+1];
      int pdx = 0;
      foreach (rt_pdx_at[i]) if (rt_pdx_at[i] > pde_start && rt_pdx_at[i] < pde_end) pdx++;
      check(pdx == 1, $sformatf("%0d PDX between the PDEs at %0d and %0d, expected 1", pdx, pde_start, pde_end));
      for (int pc = 0; pc < 2; pc++) begin
        int refs = 0;
        longint first = -1;
        longint last = -1;
        foreach (rt_ref_at[pc][i]) begin
          if (rt_ref_at[pc][i] > pde_start && rt_ref_at[pc][i] < pde_end) begin
            refs++;
            if (first < 0) first = rt_ref_at[pc][i];
            last = rt_ref_at[pc][i];
          end
        end
        check(refs == 1 - off, $sformatf(
              "PC%0d: %0d REFs between the PDEs at %0d and %0d, expected %0d (OFF %0d)",
              pc,
              refs,
              pde_start,
              pde_end,
              1 - off,
              off
              ));
        if (refs == 0) continue;
        check(int'(pde_end - last) <= idle + RT_PDE_SLACK, $sformatf(
              "PC%0d: PDE %0d cycles after the last claimed REF, PD.IDLE %0d", pc, pde_end - last, idle));
        if (k > 0) begin
          longint previous = -1;
          foreach (rt_ref_at[pc][i])
            if (rt_ref_at[pc][i] > rt_pde_at[k-1] && rt_ref_at[pc][i] < pde_start && previous < 0)
              previous = rt_ref_at[pc][i];
          if (previous >= 0)
            check(int'(first - previous) >= period - RT_SPACING_SLACK &&
                  int'(first - previous) <= period + RT_SPACING_SLACK, $sformatf(
                  "PC%0d: episodes start %0d cycles apart, expected %0d", pc, first - previous,
                  period));
        end
      end
      episodes++;
    end
    check(episodes >= 5, $sformatf("only %0d power-down episodes seen", episodes));
    $display("[%0d] %0d episodes of %0d REFs, %0d PDE and %0d PDX watched", cycle_count, episodes,
             1 - off, rt_pde_at.size(), rt_pdx_at.size());
    rt_pde_at.delete();
    rt_pdx_at.delete();
    foreach (rt_ref_at[pc]) rt_ref_at[pc].delete();

    // traffic ends power-down and data is intact
    traffic.random_windows(3, 32'h1_0000);
    backpressure(10, 90);
    run_bursts(200, 8, 2);
    wait_idle();
  endtask

  // Switches to the same point with tXS stepped by one cycle over a whole interval, with the
  // temperature flag high so that P - 1 ticks fit into the exit phase. Refresh starts at a debt of
  // P - 1, and in some step the next tick lands between the start and the first REF, which takes
  // the debt to P. The refresh checker and the device models check the bound and the refreshes.
  task automatic rt_debt_at_bound(int mode, int target, int post, int pull,
                                  phc_dev_pkg::phc_timing_t t);
    int interval = rt_interval(mode, 1'b1, t);
    int first_xs = post * interval - interval / 2 - 8 * t.mrd;
    int landed = 0;
    string label = $sformatf("%s P %0d", (mode == int'(PHC_REF_PER_BANK)) ? "per-bank" : "all-bank",
                             post);
    temp_hot = 1'b1;
    set_refresh(mode, 1, post, pull, 0, 1, 0);
    dev_refresh_cfg(mode, post);
    t.xs = first_xs;
    program_table(target, t);

    for (int step = 0; step < interval; step++) begin
      string where = $sformatf("%s, tXS %0d", label, t.xs);
      string broken = rule_break(t, mode, post, pull, 1'b0);
      int count = rt_restarts;
      int waited = 0;
      check(broken == "", $sformatf("%s: table breaks the %s constraint", where, broken));
      table_write(target, PHC_TF_XS, t.xs);
      apb_write(PHC_R_CTRL, 32'h100 | 32'(target));
      rt_wait_restart(count, RT_WAIT_LIMIT, where);
      pw_switch_wait(target);
      check_rules(where, mode, post, pull, 1'b0);
      while ((rt_first_ref_at[0] < 0 || rt_first_ref_at[1] < 0) && waited < RT_WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
      end

      // refresh starts tMRD after MR7, and a tick due then or before the REF reaches P
      for (int pc = 0; pc < 2; pc++) begin
        longint start = rt_mr_last_at[pc] + longint'(t.mrd) - rt_restart_at[pc];
        longint first = rt_first_ref_at[pc] - rt_restart_at[pc];
        longint ticks = (start - 1) / longint'(interval);
        longint next = (ticks + 1) * longint'(interval);
        check(rt_first_ref_at[pc] >= 0, $sformatf("%s: PC%0d issued no REF", where, pc));
        check(ticks >= longint'(post - 1), $sformatf(
              "%s: PC%0d refresh starts %0d cycles after SRX, before tick %0d", where, pc, start,
              post - 1));
        if (next <= first) landed++;
        if (pc == 0)
          $display("[%0d] %s: refresh start %0d, first REF %0d, next tick %0d cycles after SRX",
                   cycle_count, where, start, first, next);
      end
      t.xs++;
    end
    check(landed > 0, $sformatf("%s: no tick fell between the start of refresh and the first REF",
                                label));
    $display("[%0d] %s: %0d of %0d starts had a tick from the start of refresh to the first REF",
             cycle_count, label, landed, 2 * interval);
  endtask

  // per-bank P 5 at point 1, then all-bank P 8 at point 2 with the shortest tREFIab that the
  // all-bank debt bound allows, so that seven ticks fit into an exit phase of legal tXS
  task automatic rt_cover_debt_at_bound();
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(1);
    int closing;
    rt_debt_at_bound(int'(PHC_REF_PER_BANK), 1, 5, 2, t);
    cv_unit_check(pw_random_unit());

    t = phc_dev_pkg::reset_table(2);
    closing = (t.ras > t.rtp) ? t.ras : t.rtp;
    if (t.wl + 2 + t.wr > closing) closing = t.wl + 2 + t.wr;
    t.refi_ab = 2 * (t.refwait + closing + ((t.rp > 2) ? t.rp : 2) + t.rfc_ab + 2) + 1;
    rt_debt_at_bound(int'(PHC_REF_ALL_BANK), 2, 8, 1, t);
    temp_hot = 1'b0;
    cv_unit_check(pw_random_unit());
  endtask

  task automatic retention_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "restart_srx_pb_cool": fork rt_switch_restart(int'(PHC_REF_PER_BANK), 1'b0); join
      "restart_srx_pb_hot": fork rt_switch_restart(int'(PHC_REF_PER_BANK), 1'b1); join
      "restart_srx_ab_cool": fork rt_switch_restart(int'(PHC_REF_ALL_BANK), 1'b0); join
      "restart_srx_ab_hot": fork rt_switch_restart(int'(PHC_REF_ALL_BANK), 1'b1); join
      "restart_reset_cool": fork rt_reset_restart(1'b0); join
      "restart_reset_hot": fork rt_reset_restart(1'b1); join
      "pd_cont_off_zero_ab": fork rt_pd_continuous(int'(PHC_REF_ALL_BANK), 0); join
      "pd_cont_off_neg_ab": fork rt_pd_continuous(int'(PHC_REF_ALL_BANK), -2); join
      "pd_cont_off_zero_pb": fork rt_pd_continuous(int'(PHC_REF_PER_BANK), 0); join
      "pd_cont_off_neg_pb": fork rt_pd_continuous(int'(PHC_REF_PER_BANK), -2); join
      "cover_debt_at_bound": fork rt_cover_debt_at_bound(); join
      default: found = 1'b0;
    endcase
  endtask
