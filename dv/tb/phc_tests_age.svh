  // entries queued for longer than the time stamps can count

  localparam int AGE_CHAIN = 13;
  localparam int AGE_WRAP = 8192;

  function automatic longint age_find(int pc, int kind, int bank, longint first, longint last);
    foreach (sched_log[i]) begin
      if (sched_log[i].cycle > first && sched_log[i].cycle < last && sched_log[i].pc == pc &&
          sched_log[i].kind == kind && sched_log[i].bank == bank)
        return sched_log[i].cycle;
    end
    return SCHED_NONE;
  endfunction

  function automatic bit age_is_read(int kind);
    return kind == SCHED_COL + int'(PHC_COL_RD) || kind == SCHED_COL + int'(PHC_COL_RDA);
  endfunction

  // A read to bank 1 waits behind a chain of row misses to bank 0 while a row-hit stream holds
  // bank 1 open. The chain is long enough that the read is still queued more than 8,192 cycles
  // after its AR. When the last read of the chain issues, the read is the oldest and past the age
  // cap, so no younger read may take bank 1 before it, and its PRE and ACT follow within tRTP and
  // tRP plus the cycles of the promotion.
  task automatic test_age_wrap();
    phc_dev_pkg::phc_timing_t t = sched_table();
    int pc = $urandom_range(1);
    int hit_row = $urandom_range(1000, 20000);
    int miss_col = $urandom_range(15);
    int cap = (1 << PHC_C_AGE_CAP_W) - 1;
    phc_axi_burst chain[AGE_CHAIN];
    phc_axi_burst miss;
    longint last_chain = SCHED_NONE;
    longint miss_act;
    longint miss_rd;
    longint miss_wait;
    int younger = 0;
    int slack = 4;

    // slow row cycle on every bank, column spacing slower than the stream's arrival
    t.rcd_rd = 255;
    t.rp = 255;
    t.ras = 255;
    t.rc = 255;
    t.rtp = 255;
    t.ccd_s = 8;
    t.ccd_l = 8;
    program_table(int'(point), t);
    apb_write(PHC_R_SCH_AGE, 32'(cap));
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    load_refresh(int'(PHC_REF_OFF), 8);
    t = sched_table();
    backpressure(0, 100);

    sched_log.delete();
    sched_log_on = 1'b1;
    sched_stream_start(1'b0, 8'd5, pc, 0, 1, hit_row, 40, 0);
    repeat (1000) @(posedge clk);

    // the stream pauses so that every hit issued after it resumes is younger than the read
    sched_stream_end();
    for (int i = 0; i < AGE_CHAIN; i++) begin
      chain[i] = unit_burst(1'b0, 8'd1, mode0_addr(pc, 0, 0, hit_row + 1 + i, i % 16));
      master.queue_read(chain[i]);
    end
    miss = unit_burst(1'b0, 8'd9, mode0_addr(pc, 0, 1, hit_row + 100, miss_col));
    master.queue_read(miss);
    while (!miss.hs_done) @(posedge clk);
    sched_stream_start(1'b0, 8'd5, pc, 0, 1, hit_row, 40, 0);
    await(miss);
    miss_wait = cycle_count - miss.hs_time;
    sched_stream_end();
    wait_idle();
    sched_log_on = 1'b0;

    // the stimulus held the read past the wrap of the stamps
    check(miss_wait > AGE_WRAP, $sformatf(
          "age_wrap: the read took %0d cycles from AR, not more than %0d", miss_wait, AGE_WRAP));
    foreach (chain[i]) check(chain[i].done && !chain[i].bad, $sformatf(
          "age_wrap: chain read %0d %s", i, chain[i].describe()));
    check(!miss.bad, $sformatf("age_wrap: bad data on %s", miss.describe()));

    // order at the PHY bus
    foreach (sched_log[i]) begin
      if (sched_log[i].pc == pc && sched_log[i].bank == 0 && age_is_read(sched_log[i].kind))
        last_chain = sched_log[i].cycle;
    end
    miss_act = age_find(pc, int'(PHC_ROW_ACT), 1, last_chain, cycle_count);
    miss_rd = SCHED_NONE;
    foreach (sched_log[i]) begin
      if (miss_rd == SCHED_NONE && sched_log[i].pc == pc && sched_log[i].bank == 1 &&
          age_is_read(sched_log[i].kind) && sched_log[i].cycle > miss_act)
        miss_rd = sched_log[i].cycle;
    end
    foreach (sched_log[i]) begin
      if (sched_log[i].pc == pc && sched_log[i].bank == 1 && age_is_read(sched_log[i].kind) &&
          sched_log[i].cycle > last_chain && sched_log[i].cycle < miss_rd) begin
        younger++;
        $display("age_wrap: read of bank 1 at %0d", sched_log[i].cycle);
      end
    end
    $display("age_wrap: last chain read at %0d, ACT of bank 1 at %0d, its read at %0d", last_chain,
             miss_act, miss_rd);
    check(last_chain != SCHED_NONE && miss_act != SCHED_NONE && miss_rd != SCHED_NONE,
          "age_wrap: chain read, ACT or read of bank 1 missing from the command log");
    check(younger == 0, $sformatf(
          "age_wrap: %0d younger reads took bank 1 after the read became the oldest", younger));
    check(miss_rd - miss_act <= longint'(t.rcd_rd + slack), $sformatf(
          "age_wrap: read of bank 1 %0d cycles after its ACT, bound %0d", miss_rd - miss_act,
          t.rcd_rd + slack));
    check(miss_act - last_chain <= longint'(t.rtp + t.rp + slack), $sformatf(
          "age_wrap: ACT of bank 1 %0d cycles after the last chain read, bound %0d",
          miss_act - last_chain,
          t.rtp + t.rp + slack
          ));
  endtask

  task automatic age_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "age_wrap": fork test_age_wrap(); join
      default: found = 1'b0;
    endcase
  endtask
