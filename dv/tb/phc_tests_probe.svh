  // promoted head against the other queue's older hits

  localparam int PROBE_SLOW_RCD = 200;
  localparam int PROBE_CAP = 100;

  function automatic longint probe_find(int pc, int kind, int bank, longint from);
    foreach (sched_log[i]) begin
      if (sched_log[i].cycle > from && sched_log[i].pc == pc && sched_log[i].kind == kind &&
          sched_log[i].bank == bank)
        return sched_log[i].cycle;
    end
    return SCHED_NONE;
  endfunction

  function automatic longint probe_find_col(int pc, bit write, int bank, longint from);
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
  task automatic probe_promo_older_hit(bit write_head);
    phc_dev_pkg::phc_timing_t t = sched_table();
    string label = write_head ? "probe_promo_older_hit_wr" : "probe_promo_older_hit_rd";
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
    if (write_head) t.rcd_wr = PROBE_SLOW_RCD;
    else t.rcd_rd = PROBE_SLOW_RCD;
    t.ras = 20;
    t.rc = 30;
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_OFF), 8);
    program_table(int'(point), t);
    apb_write(PHC_R_SCH_WM, 32'd32 | 32'd8 << 8 | 32'd63 << 16);
    apb_write(PHC_R_SCH_AGE, 32'(PROBE_CAP));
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
    other_act = probe_find(pc, int'(PHC_ROW_ACT), hit_bank, 0);
    queue_burst(second);
    await(first);
    await(between);
    await(second);
    wait_idle();
    sched_log_on = 1'b0;

    other_col = probe_find_col(pc, !write_head, hit_bank, other_act);
    first_col = probe_find_col(pc, write_head, 0, 0);
    early_pre = probe_find(pc, int'(PHC_ROW_PRE), hit_bank, other_act);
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

  // opportunistic refresh against a queued request

  longint probe_refpb_cycle[$];
  int probe_refpb_bank[$];
  int probe_queued_refs;
  bit probe_ref_watch;

  // Opportunistic REFpb grants of PC0 are compared with the queue contents of that cycle, and the
  // REFpb commands on the PC0 bus are recorded.
  always @(posedge clk) begin
    if (probe_ref_watch && rst_n) begin
      if (u_dut.g_pc[0].u_sch.phc_sch_sel_ref && !u_dut.g_pc[0].u_sch.phc_ref_req_urgent &&
          u_dut.g_pc[0].u_sch.phc_ref_req_type == PHC_ROW_REFPB) begin
        int bank;
        int queued;
        bank = int'(u_dut.g_pc[0].u_sch.phc_sch_ref_bank);
        queued = 0;
        for (int i = 0; i < PHC_RQ_DEPTH; i++)
          if (u_dut.g_pc[0].u_sch.u_rq.u_queue.phc_sch_q_valid_q[i] &&
              int'(u_dut.g_pc[0].u_sch.u_rq.u_queue.phc_sch_q_bank_q[i*PHC_BANK_W+:PHC_BANK_W]) == bank)
            queued++;
        for (int i = 0; i < PHC_WQ_DEPTH; i++)
          if (u_dut.g_pc[0].u_sch.u_wq.u_queue.phc_sch_q_valid_q[i] &&
              int'(u_dut.g_pc[0].u_sch.u_wq.u_queue.phc_sch_q_bank_q[i*PHC_BANK_W+:PHC_BANK_W]) == bank)
            queued++;
        if (queued != 0) begin
          probe_queued_refs++;
          $display("[%0d] opportunistic REFpb of PC0 bank %0d granted with %0d queued units to it",
                   cycle_count, bank, queued);
        end
      end
      if (row_valid[0] === 1'b1 && row_type[3:0] == PHC_ROW_REFPB) begin
        probe_refpb_cycle.push_back(cycle_count);
        probe_refpb_bank.push_back(int'({row_bg[1:0], row_ba[1:0]}));
      end
    end
  end

  task automatic probe_wait_refpb(output longint at, output int bank);
    int seen = probe_refpb_cycle.size();
    while (probe_refpb_cycle.size() == seen) @(posedge clk);
    at = probe_refpb_cycle[seen];
    bank = probe_refpb_bank[seen];
  endtask

  // Per-bank refresh in fixed order with the pull-in bound at its largest, so an idle channel takes
  // one pulled-in REFpb per interval, each to the next bank. Before the predicted REFpb a read is
  // sent to another bank of the target's bank group and then a read to the target itself, at a
  // swept offset. The long tRRD_L keeps the target's ACT back, so the scheduler has no row command
  // in the cycles around the refresh. An opportunistic REFpb must find its bank with no queued
  // request (Interface specification, Opportunistic refresh and claims).
  task automatic probe_ref_idle_queued();
    phc_dev_pkg::phc_timing_t t = sched_table();
    int row = $urandom_range(1000, 20000);
    int trials = 0;
    int late = 0;

    t.rrd_l = 20;
    set_refresh(int'(PHC_REF_PER_BANK), 0, 8, 8, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_PER_BANK), 8);
    program_table(int'(point), t);
    switch_point(int'(point));
    backpressure(0, 100);
    wait_idle();
    repeat (3000) @(posedge clk);

    probe_queued_refs = 0;
    probe_ref_watch = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int offset = 1; offset <= 12; offset++) begin
        longint first_at;
        longint next_at;
        longint refresh_at;
        int first_bank;
        int next_bank;
        int refresh_bank;
        int target;
        phc_axi_burst near;
        phc_axi_burst hit;
        probe_wait_refpb(first_at, first_bank);
        probe_wait_refpb(next_at, next_bank);
        target = (next_bank + 1) % 16;
        while (cycle_count < next_at + (next_at - first_at) - longint'(offset) - 4) @(posedge clk);
        near = unit_burst(1'b0, 8'd1, mode0_addr(0, target / 4, (target % 4 + 1) % 4, row, 0));
        master.queue_read(near);
        repeat (3) @(posedge clk);
        hit = unit_burst(1'b0, 8'd2, mode0_addr(0, target / 4, target % 4, row, 1));
        master.queue_read(hit);
        probe_wait_refpb(refresh_at, refresh_bank);
        await(near);
        await(hit);
        trials++;
        if (refresh_bank == target && refresh_at > hit.hs_time && refresh_at < hit.first_r_time)
          late++;
        $display("probe_ref_idle_queued: offset %0d, REFpb of banks %0d and %0d at %0d and %0d, read AR at %0d, REFpb of bank %0d at %0d",
                 offset, first_bank, next_bank, first_at, next_at, hit.hs_time, refresh_bank,
                 refresh_at);
        check(!near.bad && !hit.bad, "probe_ref_idle_queued: bad data or response");
        wait_idle();
      end
    end
    probe_ref_watch = 1'b0;
    $display("probe_ref_idle_queued: %0d trials, %0d REFpb to the read's bank between its AR and R",
             trials, late);
    check(late != 0, "probe_ref_idle_queued: no REFpb met a read in flight, the stimulus missed");
    check(probe_queued_refs == 0, $sformatf(
          "probe_ref_idle_queued: %0d opportunistic REFpb granted to a bank with a queued request",
          probe_queued_refs));
  endtask

  // one unit written by a chain longer than the write queue

  int probe_wq_peak[2];

  always @(posedge clk) begin
    if (int'(u_dut.g_pc[0].u_sch.phc_sch_wq_count_q) > probe_wq_peak[0])
      probe_wq_peak[0] = int'(u_dut.g_pc[0].u_sch.phc_sch_wq_count_q);
    if (int'(u_dut.g_pc[1].u_sch.phc_sch_wq_count_q) > probe_wq_peak[1])
      probe_wq_peak[1] = int'(u_dut.g_pc[1].u_sch.phc_sch_wq_count_q);
  end

  // Four FIXED bursts of 16 full-width beats with random strobes go to one unit, so 64 writes to
  // it are queued as one chain of links. A long tRCDWR holds the first write after its ACT, so the
  // write queue fills with that chain alone, and then every freed buffer slot is taken by a write
  // that links to a younger one. Reads of the unit are sent while the chain drains and after every
  // B. The scoreboard checks that the bytes of the later write remain (Interface specification,
  // Ordering).
  task automatic probe_fixed_chain();
    int pc = $urandom_range(1);
    bit [31:0] unit = mode0_addr(pc, $urandom_range(3), $urandom_range(3), $urandom_range(32767),
                                 $urandom_range(15));
    phc_axi_burst writes[4];
    phc_axi_burst early;
    phc_axi_burst final_read;
    int wr_count = 0;
    phc_dev_pkg::phc_timing_t t = sched_table();

    t.rcd_wr = PROBE_SLOW_RCD;
    program_table(int'(point), t);
    switch_point(int'(point));
    backpressure(0, 100);
    wait_idle();
    probe_wq_peak = '{0, 0};
    sched_log.delete();
    sched_log_on = 1'b1;
    foreach (writes[k]) begin
      writes[k] = new;
      writes[k].init(1'b1, 8'(k + 1), unit, 16, 3'd6, BURST_FIXED);
      foreach (writes[k].strb[i]) writes[k].strb[i] = {$urandom, $urandom};
      master.queue_write(writes[k]);
    end
    repeat (PROBE_SLOW_RCD + 60) @(posedge clk);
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
                              "probe_fixed_chain: %s", writes[k].describe()));
    check(early.done && !early.bad && final_read.done && !final_read.bad,
          "probe_fixed_chain: bad data on a read of the unit");
    $display("probe_fixed_chain: pc %0d, %0d WR or WRA, write queue peak %0d, early read AR at %0d",
             pc, wr_count, probe_wq_peak[pc], early.hs_time);
    check(wr_count == 64, $sformatf("probe_fixed_chain: %0d write commands for 64 writes", wr_count));
    check(probe_wq_peak[pc] == PHC_WQ_DEPTH, $sformatf(
          "probe_fixed_chain: write queue peak %0d, the chain did not fill it", probe_wq_peak[pc]));
  endtask

  task automatic probe_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "probe_promo_older_hit_rd": fork probe_promo_older_hit(1'b0); join
      "probe_promo_older_hit_wr": fork probe_promo_older_hit(1'b1); join
      "probe_ref_idle_queued": fork probe_ref_idle_queued(); join
      "probe_fixed_chain": fork probe_fixed_chain(); join
      default: found = 1'b0;
    endcase
  endtask
