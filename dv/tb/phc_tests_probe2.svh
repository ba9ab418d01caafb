  // power-state spacings of a switch, read off the bus

  localparam int PROBE2_RP[3] = '{11, 7, 5};
  localparam int PROBE2_MRD[3] = '{6, 4, 3};
  localparam int PROBE2_CKESR[3] = '{9, 5, 3};

  function automatic longint probe2_next(int pc, int kind, longint from);
    foreach (sched_log[i])
      if (sched_log[i].cycle > from && sched_log[i].pc == pc && sched_log[i].kind == kind)
        return sched_log[i].cycle;
    return SCHED_NONE;
  endfunction

  // The switch issues PREA with every bank already closed, so the device model, which times tRP
  // only from banks a PREA closes, does not see the PREA to SRE spacing. The bus log is checked
  // against the tables here instead: SRE exactly tRP after PREA and SRX at least tCKESR after SRE,
  // both of the old table, then MR0 exactly tXS after SRX and each MRS exactly tMRD after the one
  // before, of the new table (Interface specification, Timing rules).
  task automatic probe2_switch_spacing();
    phc_dev_pkg::phc_timing_t t[3];
    int order[4] = '{1, 2, 0, 0};

    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_OFF), 8);
    for (int p = 0; p < 3; p++) begin
      t[p] = phc_dev_pkg::reset_table(p);
      t[p].rp = PROBE2_RP[p];
      t[p].mrd = PROBE2_MRD[p];
      t[p].ckesr = PROBE2_CKESR[p];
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
        longint prea = probe2_next(pc, int'(PHC_ROW_PREA), 0);
        longint sre = probe2_next(pc, int'(PHC_ROW_SRE), prea);
        longint srx = probe2_next(pc, int'(PHC_ROW_SRX), sre);
        longint mrs = probe2_next(pc, int'(PHC_ROW_MRS), srx);
        string label = $sformatf("probe2_switch_spacing %0d to %0d pc%0d", from, to, pc);
        $display("%s: PREA %0d, SRE %0d, SRX %0d, MR0 %0d", label, prea, sre, srx, mrs);
        first[pc] = prea;
        if (prea == SCHED_NONE || sre == SCHED_NONE || srx == SCHED_NONE || mrs == SCHED_NONE) begin
          fail($sformatf("%s: PREA, SRE, SRX or MRS missing from the log", label));
          continue;
        end
        check(sre - prea == longint'(t[from].rp), $sformatf(
              "%s: SRE %0d cycles after PREA, tRP of point %0d is %0d", label, sre - prea, from,
              t[from].rp));
        check(srx - sre >= longint'(t[from].ckesr), $sformatf(
              "%s: SRX %0d cycles after SRE, tCKESR of point %0d is %0d", label, srx - sre, from,
              t[from].ckesr));
        check(mrs - srx == longint'(t[to].xs), $sformatf(
              "%s: MR0 %0d cycles after SRX, tXS of point %0d is %0d", label, mrs - srx, to,
              t[to].xs));
        for (int k = 1; k < PHC_MR_NUM; k++) begin
          longint next = probe2_next(pc, int'(PHC_ROW_MRS), mrs);
          check(next != SCHED_NONE && next - mrs == longint'(t[to].mrd), $sformatf(
                "%s: MR%0d %0d cycles after MR%0d, tMRD of point %0d is %0d", label, k,
                next - mrs, k - 1, to, t[to].mrd));
          mrs = next;
        end
      end
      check(first[0] == first[1], $sformatf(
            "probe2_switch_spacing %0d to %0d: PREA at %0d on PC0 and %0d on PC1", from, to,
            first[0], first[1]));
    end
  endtask

  // power-down exit on the bus

  // A read arrives during power-down long after PDE. PDX follows, and the read's ACT must come
  // exactly tXP after PDX because nothing else holds it (Interface specification, Timing rules and
  // Idle power-down).
  task automatic probe2_pd_exit_txp();
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(int'(point));
    int pc = $urandom_range(1);
    int row = $urandom_range(100, 30000);
    phc_axi_burst read;
    longint pde;
    longint pdx;
    longint act;
    string label = "probe2_pd_exit_txp";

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

    pdx = probe2_next(pc, int'(PHC_ROW_PDX), 0);
    act = probe2_next(pc, int'(PHC_ROW_ACT), pdx);
    pde = probe2_next(pc, int'(PHC_ROW_PDE), act);
    $display("%s: pc %0d, PDX %0d, ACT %0d, next PDE %0d, AR at %0d", label, pc, pdx, act, pde,
             read.hs_time);
    check(pdx != SCHED_NONE && act != SCHED_NONE, $sformatf("%s: PDX or ACT missing from the log",
                                                             label));
    check(act - pdx == longint'(t.xp), $sformatf("%s: ACT %0d cycles after PDX, tXP is %0d", label,
                                                 act - pdx, t.xp));
    check(read.done && !read.bad, $sformatf("%s: %s", label, read.describe()));
  endtask

  task automatic probe2_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "probe2_switch_spacing": fork probe2_switch_spacing(); join
      "probe2_pd_exit_txp": fork probe2_pd_exit_txp(); join
      default: found = 1'b0;
    endcase
  endtask
