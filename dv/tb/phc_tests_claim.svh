  // row-hit streams into refresh claims, judged by the claim checker

  localparam int CLAIM_STREAM_DEPTH = 6;

  // REFWAIT values of a phase
  localparam int CLAIM_REFWAIT_RESET = 0;
  localparam int CLAIM_REFWAIT_ONE = 1;
  localparam int CLAIM_REFWAIT_LARGEST = 2;

  // Streams to banks 0 and 1 of every group on both pseudo-channels, each to one row. With writes,
  // the streams to bank 1 write, so that a close can wait for write recovery.
  task automatic claim_streams_start(bit writes);
    for (int pc = 0; pc < 2; pc++)
    for (int bg = 0; bg < 4; bg++)
    for (int ba = 0; ba < 2; ba++)
    sched_stream_start(
        writes && ba == 1,
        8'(64 + pc * 8 + bg * 2 + ba),
        pc,
        bg,
        ba,
        $urandom_range(32767),
        CLAIM_STREAM_DEPTH,
        0
    );
  endtask

  // largest REFWAIT that keeps the debt bound of the mode, within the 8-bit field
  function automatic int claim_refwait_limit(phc_dev_pkg::phc_timing_t t, bit all_bank);
    int gap_pb = (t.rrd_s > t.rrefd) ? t.rrd_s : t.rrefd;
    int rp_seen = (t.rp > 2) ? t.rp : 2;
    int room;
    if (all_bank) room = ((t.refi_ab - 1) >> 1) - 2 - sched_closing(t) - rp_seen - t.rfc_ab;
    else room = ((t.refi_pb - 1) >> 1) - 2 - sched_closing(t) - rp_seen - gap_pb;
    return room < 255 ? room : 255;
  endfunction

  // One configuration at one point: P of 1, so that every tick raises a claim, pull-in 0 and fixed
  // or idle-first order. The table keeps its other fields, with tXS and tMRD shortened so that
  // refresh starts in time after SRX.
  task automatic claim_phase(string label, int target, bit all_bank, int order, int refwait_kind,
                             bit writes, int ticks, output int delta[6]);
    int mode = all_bank ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(target);
    int refwait = t.refwait;
    int first_counts[6];
    int last_counts[6];
    int cycles;
    if (refwait_kind == CLAIM_REFWAIT_ONE) refwait = 1;
    if (refwait_kind == CLAIM_REFWAIT_LARGEST) refwait = claim_refwait_limit(t, all_bank);
    table_write(target, PHC_TF_REFWAIT, refwait);
    fit_table_srx(target, mode, 1, 0);
    set_refresh(mode, order, 1, 0, 0, 1, 0);
    dev_refresh_cfg(mode, 1);
    switch_point(target);
    check_rules(label, mode, 1, 0, 1'b0);
    t = sched_table();
    cycles = ticks * ((all_bank ? t.refi_ab : t.refi_pb) - 1);

    claim_counts(first_counts);
    claim_streams_start(writes);
    repeat (cycles) @(posedge clk);
    sched_stream_end();
    wait_idle();
    repeat (200) @(posedge clk);
    claim_counts(last_counts);
    foreach (delta[i]) delta[i] = last_counts[i] - first_counts[i];
    $display("%s: REFWAIT %0d, %0d cycles: %s", label, refwait, cycles, claim_counts_text(first_counts));
  endtask

  // Row hits go on to the end of REFWAIT. Each point and mode runs the reset REFWAIT and, in turn,
  // a REFWAIT of one or the largest the debt bound allows.
  task automatic test_claim_refwait_hits();
    int order[3] = '{1, 2, 0};
    int delta[6];
    backpressure(0, 100);
    foreach (order[i]) begin
      for (int all_bank = 0; all_bank < 2; all_bank++) begin
        for (int kind = 0; kind < 2; kind++) begin
          string label;
          int refwait_kind = kind == 0 ? CLAIM_REFWAIT_RESET :
              ((i + all_bank) % 2 == 0 ? CLAIM_REFWAIT_ONE : CLAIM_REFWAIT_LARGEST);
          label = $sformatf("claim_refwait_hits point %0d %s REFWAIT kind %0d", order[i],
                            all_bank != 0 ? "all-bank" : "per-bank", refwait_kind);
          claim_phase(label, order[i], all_bank[0], all_bank != 0 ? 0 : kind, refwait_kind, kind == 1,
                      all_bank != 0 ? 6 : 48, delta);
          check(delta[1] > 0, $sformatf(
                "%s: no claim found row hits queued in its last REFWAIT cycle (%0d claims)",
                label,
                delta[0]
                ));
        end
      end
    end
  endtask

  // The forced close comes in its first legal cycle. Read streams leave the close's timing met at
  // the end of REFWAIT, and write streams leave it waiting for write recovery.
  task automatic test_claim_close_earliest();
    int order[3] = '{2, 0, 1};
    int delta[6];
    backpressure(0, 100);
    foreach (order[i]) begin
      for (int all_bank = 0; all_bank < 2; all_bank++) begin
        int met = 0;
        int unmet = 0;
        for (int writes = 0; writes < 2; writes++) begin
          string label = $sformatf("claim_close_earliest point %0d %s reads", order[i],
                                   all_bank != 0 ? "all-bank" : "per-bank");
          if (writes != 0) label = {label, " and writes"};
          claim_phase(label, order[i], all_bank[0], all_bank != 0 ? 0 : 1 - writes,
                      CLAIM_REFWAIT_RESET, writes[0], all_bank != 0 ? 6 : 48, delta);
          met += delta[2];
          unmet += delta[3];
        end
        check(met > 0 && unmet > 0, $sformatf(
              "claim_close_earliest point %0d %s: %0d closes with timing met at the end of REFWAIT, %0d not yet met, both needed",
              order[i],
              all_bank != 0 ? "all-bank" : "per-bank",
              met,
              unmet
              ));
      end
    end
  endtask

  task automatic claim_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "claim_refwait_hits": fork test_claim_refwait_hits(); join
      "claim_close_earliest": fork test_claim_close_earliest(); join
      default: found = 1'b0;
    endcase
  endtask
