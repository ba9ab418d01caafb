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

  // promoted unit behind older row misses of the other queue to its bank

  localparam int BEHIND_BANK_GROUP = 0;
  localparam int BEHIND_BANK = 3;
  localparam int BEHIND_ROW = 3;
  localparam int BEHIND_MISS_ROW = 100;
  localparam int BEHIND_STREAM_ROW = 1000;
  localparam int BEHIND_STREAM_DEPTH = 8;
  localparam int BEHIND_FRONT = 16;
  localparam int BEHIND_LIMIT = 20000;

  bit behind_stop;
  int behind_streams;

  // Wait bound of the interface specification from the active table, for a unit with the given
  // count of older units of the other queue (k) and claims (n)
  function automatic int wait_bound(phc_dev_pkg::phc_timing_t t, bit write, int min_batch,
                                    int older, int claims, bit all_bank);
    int close = sched_closing(t);
    int act_gap = (t.rrd_l > t.rrd_s) ? t.rrd_l : t.rrd_s;
    int open = ((t.rp > t.rc) ? t.rp : t.rc) + ((act_gap > t.faw) ? act_gap : t.faw);
    int col = (t.ccd_l > t.ccd_s) ? t.ccd_l : t.ccd_s;
    int turn = t.rtw + t.wl + 2 + ((t.wtr_l > t.wtr_s) ? t.wtr_l : t.wtr_s);
    int miss_rd = close + open + t.rcd_rd;
    int miss_wr = close + open + t.rcd_wr;
    int room = (t.rl > 59) ? t.rl - 59 : 0;
    int older_cost = miss_rd + miss_wr + turn + 3 * col + 2 * room;
    int claim = t.refwait + close + ((t.rp > 2) ? t.rp : 2) + ((t.rrefd > t.rrd_s) ? t.rrefd : t.rrd_s)
        + 1 + (all_bank ? t.rfc_ab : t.rfc_pb);
    int reopen = open + ((t.rcd_rd > t.rcd_wr) ? t.rcd_rd : t.rcd_wr) + 2 * col;
    int exit = t.pd + t.xp + 5;
    return (min_batch + 1) * (miss_rd + miss_wr + 2 * col) + turn + older * older_cost +
        (write ? miss_wr : miss_rd) + 2 * col + exit + 5 + 8 * room + claims * (claim + reopen);
  endfunction

  // single units to one bank, each to a row of its own
  task automatic behind_stream(bit write, bit [7:0] id, int pc, int row, int depth);
    phc_axi_burst live[$];
    int sent = 0;
    behind_streams++;
    while (!behind_stop) begin
      while (live.size() != 0 && live[0].done) void'(live.pop_front());
      if (live.size() < depth) begin
        phc_axi_burst burst = unit_burst(write, id, mode0_addr(pc, BEHIND_BANK_GROUP, BEHIND_BANK,
                                                               row + sent, sent % 16));
        queue_burst(burst);
        live.push_back(burst);
        sent++;
      end else begin
        @(posedge clk);
      end
    end
    behind_streams--;
  endtask

  function automatic int behind_cols(int pc, bit write, int bank, longint from, longint to);
    int count = 0;
    foreach (sched_log[i]) begin
      int kind = sched_log[i].kind - SCHED_COL;
      bit is_write = kind == int'(PHC_COL_WR) || kind == int'(PHC_COL_WRA);
      if (sched_log[i].cycle > from && sched_log[i].cycle < to && sched_log[i].pc == pc &&
          sched_log[i].kind >= SCHED_COL && sched_log[i].bank == bank && is_write == write)
        count++;
    end
    return count;
  endfunction

  // The units of the other direction go to bank 3, one to each of the given number of rows and
  // then one to row 3. The head, of its own direction, follows to row 3 and is promoted at once (SCH_AGE.CAP
  // 1). It waits on the older unit of row 3, which cannot take its column command while an older
  // unit of its queue to bank 3 is queued, and each of those is a row miss whose precharge closes
  // row 3 again. Younger units of the other direction keep coming to other rows of bank 3.
  task automatic behind_older(string label, bit write, int high, int low, int older);
    phc_dev_pkg::phc_timing_t t = sched_table();
    int pc = 0;
    int bank = sched_bank(BEHIND_BANK_GROUP, BEHIND_BANK);
    int cap = 1;
    int min_batch = 0;
    phc_axi_burst units[$];
    phc_axi_burst head;
    longint entered;
    longint head_col;
    longint wait_cycles;
    int issued_before;
    int queued;
    int passed;
    int bound;

    t.ras = 60;
    t.rc = 90;
    t.rcd_rd = 20;
    t.rcd_wr = 20;
    program_table(int'(point), t);
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_OFF), 8);
    sched_batching(high, low, min_batch, cap);
    backpressure(0, 100);
    t = sched_table();
    wait_idle();
    repeat (50) @(posedge clk);

    sched_log.delete();
    sched_log_on = 1'b1;
    for (int i = 0; i <= older; i++) begin
      int row = (i == older) ? BEHIND_ROW : BEHIND_MISS_ROW + i;
      phc_axi_burst unit = unit_burst(!write, 8'd1, mode0_addr(pc, BEHIND_BANK_GROUP, BEHIND_BANK,
                                                                row, 0));
      queue_burst(unit);
      units.push_back(unit);
    end
    foreach (units[i])
    while (!units[i].hs_done || (units[i].write && units[i].w_sent < units[i].beats))
      @(posedge clk);
    repeat (8) @(posedge clk);

    head = unit_burst(write, 8'd9, mode0_addr(pc, BEHIND_BANK_GROUP, BEHIND_BANK, BEHIND_ROW, 1));
    queue_burst(head);
    while (!head.hs_done || (head.write && head.w_sent < head.beats)) @(posedge clk);
    entered = cycle_count;
    behind_stop = 1'b0;
    fork
      behind_stream(!write, 8'd2, pc, BEHIND_STREAM_ROW, BEHIND_STREAM_DEPTH);
    join_none
    @(posedge clk);
    head_col = SCHED_NONE;
    while (head_col == SCHED_NONE && cycle_count < entered + 64'(BEHIND_LIMIT)) begin
      @(posedge clk);
      if (sched_log.size() != 0 && sched_log[$].kind >= SCHED_COL)
        head_col = sched_find_col(pc, write, bank, entered);
    end
    behind_stop = 1'b1;
    while (behind_streams != 0) @(posedge clk);
    wait_idle();
    sched_log_on = 1'b0;

    issued_before = behind_cols(pc, !write, bank, 0, entered + 1);
    queued = older + 1 - issued_before;
    passed = behind_cols(pc, !write, bank, entered, head_col);
    bound = wait_bound(t, write, min_batch, queued, 2, 1'b0);
    wait_cycles = (head_col == SCHED_NONE ? cycle_count : head_col) - entered - longint'(cap);
    $display("%s: %s column command %0d cycles past the cap, %0d older units queued to bank %0d, %0d columns of the other direction before it, bound %0d",
             label, write ? string'("write") : string'("read"), wait_cycles, queued, bank, passed, bound);

    // the head waited on the older units of its bank, and within the bound
    check(head_col != SCHED_NONE, $sformatf("%s: %s did not issue within %0d cycles", label,
                                            head.describe(), BEHIND_LIMIT));
    check(queued >= older - 2 && passed >= queued - 1, $sformatf(
          "%s: %0d older units queued to bank %0d at entry and %0d columns of them before the head, the head did not wait behind them",
          label, queued, bank, passed));
    check(wait_cycles <= longint'(bound) + longint'(BEHIND_FRONT), $sformatf(
          "%s: %s issued %0d cycles past the age cap, bound %0d", label, head.describe(),
          wait_cycles, bound + BEHIND_FRONT));
    foreach (units[i])
    check(units[i].done && !units[i].bad, $sformatf("%s: %s did not complete cleanly", label,
                                                    units[i].describe()));
    check(head.done && !head.bad, $sformatf("%s: %s did not complete cleanly", label,
                                            head.describe()));
  endtask

  // 24 reads to rows of bank 3, a read of row 3, then the write to row 3
  task automatic test_promoted_write_behind_read_misses();
    behind_older("promoted_write_behind_read_misses", 1'b1, 32, 0, 24);
  endtask

  // 12 writes to rows of bank 3, a write to row 3, then the read of row 3, with the batch turning
  // to writes at one queued write
  task automatic test_promoted_read_behind_write_misses();
    behind_older("promoted_read_behind_write_misses", 1'b0, 1, 0, 12);
  endtask

  // promoted units against column spacing

  localparam int GROUP_STREAM_CYCLES = 6000;
  localparam int GROUP_STREAM_DEPTH = 32;
  localparam int ONE_GROUP_CYCLES = 70000;
  localparam int SPACING_LONG = 255;

  // With tCCD_S above tCCD_L, younger row hits of bank group 1 can follow each other at tCCD_L, and
  // each would restart the tCCD_S that the promoted read of bank group 0 needs. Once the read's row is
  // open they wait for it, so it issues within the bound while the stream goes on.
  task automatic test_promoted_read_ccd_s_group_stream();
    phc_dev_pkg::phc_timing_t t = sched_table();
    string label = "promoted_read_ccd_s_group_stream";
    int pc = $urandom_range(1);
    int row = $urandom_range(1000, 30000);
    int cap = int'(PHC_CFG_RST_AGE_CAP);
    int min_batch = int'(PHC_CFG_RST_MIN_BATCH);
    int bank = sched_bank(0, 0);
    int stream_banks[$] = '{4, 5, 6, 7};
    phc_axi_burst head;
    longint entered;
    longint head_col;
    longint wait_cycles;
    longint stopped;
    int bound;

    t.ccd_s = SPACING_LONG;
    t.ccd_l = 2;
    program_table(int'(point), t);
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_OFF), 8);
    sched_batching(24, 8, min_batch, cap);
    backpressure(0, 100);
    t = sched_table();
    wait_idle();
    repeat (50) @(posedge clk);

    // the stream runs at tCCD_L before the read arrives
    sched_log.delete();
    sched_log_on = 1'b1;
    starve_stream_start(1'b0, 8'd2, pc, stream_banks, row + 100, 1, GROUP_STREAM_DEPTH);
    repeat (500) @(posedge clk);
    head = unit_burst(1'b0, 8'd9, mode0_addr(pc, 0, 0, row, 0));
    queue_burst(head);
    while (!head.hs_done) @(posedge clk);
    entered = cycle_count;
    repeat (GROUP_STREAM_CYCLES) @(posedge clk);
    starve_stream_end();
    stopped = cycle_count;
    wait_idle();
    sched_log_on = 1'b0;

    head_col = sched_find_col(pc, 1'b0, bank, entered);
    wait_cycles = (head_col == SCHED_NONE ? cycle_count : head_col) - entered - longint'(cap);
    bound = wait_bound(t, 1'b0, min_batch, 0, 2, 1'b0);
    $display("%s: read column command %0d cycles past the cap, stream stopped at %0d, bound %0d",
             label, wait_cycles, stopped, bound);
    check(head_col != SCHED_NONE && head.done && !head.bad, $sformatf(
          "%s: %s did not complete cleanly", label, head.describe()));
    check(head_col != SCHED_NONE && head_col < stopped, $sformatf(
          "%s: the read issued %0d cycles past the cap, after the stream stopped", label,
          wait_cycles));
    check(wait_cycles <= longint'(bound + BEHIND_FRONT), $sformatf(
          "%s: the read issued %0d cycles past the age cap, bound %0d", label, wait_cycles,
          bound + BEHIND_FRONT));
  endtask

  // promoted unit behind a row-hit stream of another bank group

  localparam int OTHER_GROUP_READ_LEAD = 300;
  localparam int OTHER_GROUP_WRITE_LEAD = 328;
  localparam int OTHER_GROUP_AFTER = 20000;
  localparam int OTHER_GROUP_READ_DEPTH = 48;
  localparam int OTHER_GROUP_WRITE_DEPTH = 24;
  localparam int OTHER_GROUP_DRAIN = 5000;

  typedef struct {
    longint cycle;
    bit write;
    int bank;
    int col;
  } other_group_col_t;

  bit other_group_log_on;
  int other_group_pc;
  other_group_col_t other_group_cols[$];
  bit other_group_stop;
  bit other_group_running;
  phc_axi_burst other_group_sent[$];

  // column commands with their columns, which the WR of each write is matched by
  always @(posedge clk) begin
    if (other_group_log_on && dev_reset_n === 1'b1 && col_valid[other_group_pc] === 1'b1)
      other_group_cols.push_back('{cycle_count, col_type[other_group_pc*2+1],
                                  int'({col_bg[other_group_pc*2+:2], col_ba[other_group_pc*2+:2]}),
                                  int'(col_addr[other_group_pc*4+:4])});
  end

  // single units to one row in the four banks of bank group 1, at random banks, columns and IDs 1 to
  // 15, a new one whenever fewer than depth are outstanding
  task automatic other_group_stream(bit write, int pc, int row, int depth);
    phc_axi_burst live[$];
    phc_axi_burst open[$];
    other_group_running = 1'b1;
    while (!other_group_stop) begin
      open.delete();
      foreach (live[i]) if (!live[i].done) open.push_back(live[i]);
      live = open;
      if (live.size() < depth) begin
        phc_axi_burst burst = unit_burst(write, 8'($urandom_range(15, 1)),
                                         mode0_addr(pc, 1, $urandom_range(3), row, $urandom_range(15)));
        queue_burst(burst);
        live.push_back(burst);
        other_group_sent.push_back(burst);
      end else begin
        @(posedge clk);
      end
    end
    other_group_running = 1'b0;
  endtask

  // Last cycle by which every stream unit that came before the odd unit has taken its column
  // command. A read has taken it by its R beat. Writes to one unit are performed in AW order, so the
  // n-th write to a unit has the n-th WR to it.
  function automatic longint other_group_older_done(bit write, longint odd_hs, output int missing);
    longint last = 0;
    int seen[int];
    int taken[int];
    missing = 0;
    foreach (other_group_sent[i]) begin
      phc_axi_burst burst = other_group_sent[i];
      int key;
      int rank;
      longint found = SCHED_NONE;
      if (burst.hs_time < 0 || burst.hs_time >= odd_hs) continue;
      if (!write) begin
        if (burst.first_r_time > last) last = burst.first_r_time;
        if (burst.first_r_time < 0) missing++;
        continue;
      end
      key = int'(burst.addr[14:13]) * 16 + int'(burst.addr[12:9]);
      rank = seen.exists(key) ? seen[key] : 0;
      seen[key] = rank + 1;
      taken[key] = 0;
      foreach (other_group_cols[j]) begin
        if (other_group_cols[j].write && other_group_cols[j].bank == 4 + int'(burst.addr[14:13]) &&
            other_group_cols[j].col == int'(burst.addr[12:9])) begin
          if (taken[key] == rank) begin
            found = other_group_cols[j].cycle;
            break;
          end
          taken[key]++;
        end
      end
      if (found == SCHED_NONE) missing++;
      else if (found > last) last = found;
    end
    return last;
  endfunction

  // Point 0 runs its reset table apart from tCCD_L 2 and the given tCCD_S, loaded through a switch,
  // with refresh off, SCH_AGE.CAP 1, MIN_BATCH 0 and watermarks of 32 and 0. The stream runs alone,
  // then one unit of the same direction goes to a closed bank of bank group 0 and is promoted, and
  // the stream goes on. The unit must take its column command within the wait bound and before the
  // stream stops. Its wait is taken to start once it has reached the age cap and every stream unit
  // ahead of it has issued.
  task automatic other_group_run(string label, bit write, int pc, int ccd_s);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(0);
    int row = $urandom_range(1000, 30000);
    int bank = sched_bank(0, $urandom_range(3));
    int cap = 1;
    int min_batch = 0;
    string kind = write ? "write" : "read";
    phc_axi_burst odd;
    longint entered;
    longint older_done;
    longint start;
    longint odd_act;
    longint odd_col;
    longint stopped;
    longint wait_cycles;
    int missing;
    int passed = 0;
    int bound;

    wait_idle();
    t.ccd_l = 2;
    t.ccd_s = ccd_s;
    program_table(0, t);
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_OFF), 8);
    apb_write(PHC_R_SCH_WM, 32'd32 | 32'(min_batch) << 16);
    apb_write(PHC_R_SCH_AGE, 32'(cap));
    apb_write(PHC_R_PD, 32'(PHC_CFG_RST_PD_IDLE) << 16);
    switch_point(0);
    check_rules(label, int'(PHC_REF_OFF), 8, 4, 1'b0);
    backpressure(0, 100);
    t = sched_table();

    // stream, odd unit, stream
    other_group_cols.delete();
    other_group_sent.delete();
    other_group_pc = pc;
    other_group_log_on = 1'b1;
    sched_log.delete();
    sched_log_on = 1'b1;
    other_group_stop = 1'b0;
    fork
      other_group_stream(write, pc, row, write ? OTHER_GROUP_WRITE_DEPTH : OTHER_GROUP_READ_DEPTH);
    join_none
    repeat (write ? OTHER_GROUP_WRITE_LEAD : OTHER_GROUP_READ_LEAD) @(posedge clk);
    odd = unit_burst(write, 8'd0, mode0_addr(pc, 0, bank % 4, row, $urandom_range(15)));
    queue_burst(odd);
    while (!odd.hs_done || (write && odd.w_sent < odd.beats)) @(posedge clk);
    entered = cycle_count;
    repeat (OTHER_GROUP_AFTER) @(posedge clk);
    other_group_stop = 1'b1;
    while (other_group_running) @(posedge clk);
    stopped = cycle_count;
    wait_idle();

    // a write has its B before its WR
    odd_col = sched_find_col(pc, write, bank, odd.hs_time);
    while (odd_col == SCHED_NONE && cycle_count < stopped + OTHER_GROUP_DRAIN) begin
      repeat (16) @(posedge clk);
      odd_col = sched_find_col(pc, write, bank, odd.hs_time);
    end
    sched_log_on = 1'b0;
    other_group_log_on = 1'b0;

    // wait against the bound, k 0 and n 2 with refresh off
    older_done = other_group_older_done(write, odd.hs_time, missing);
    start = (older_done + 1 > entered + longint'(cap)) ? older_done + 1 : entered + longint'(cap);
    odd_act = sched_find(pc, int'(PHC_ROW_ACT), bank, odd.hs_time);
    wait_cycles = (odd_col == SCHED_NONE ? cycle_count : odd_col) - start;
    if (wait_cycles < 0) wait_cycles = 0;
    bound = wait_bound(t, write, min_batch, 0, 2, 1'b0);
    foreach (other_group_cols[i])
    if (other_group_cols[i].cycle > odd_act && other_group_cols[i].cycle < odd_col &&
        other_group_cols[i].bank / 4 == 1)
      passed++;
    $display("%s: tCCD_S %0d, PC%0d, %s to bank %0d entered at %0d, units ahead of it issued by %0d, ACT at %0d, column command at %0d with %0d stream columns between, stream stopped at %0d, wait %0d, bound %0d",
             label, ccd_s, pc, kind, bank, entered, older_done, odd_act, odd_col, passed, stopped,
             wait_cycles, bound);

    check(missing == 0, $sformatf("%s: %0d stream units ahead of the %s have no column command",
                                  label, missing, kind));
    check(odd.done && !odd.bad, $sformatf("%s: %s did not complete cleanly", label,
                                          odd.describe()));
    check(odd_col != SCHED_NONE, $sformatf(
          "%s: tCCD_S %0d, PC%0d, the %s of bank group 0 took no column command within %0d cycles of the stream stopping at %0d",
          label, ccd_s, pc, kind, OTHER_GROUP_DRAIN, stopped));
    check(odd_col == SCHED_NONE || odd_col < stopped, $sformatf(
          "%s: tCCD_S %0d, PC%0d, the %s of bank group 0 took its column command at %0d, after the stream stopped at %0d",
          label, ccd_s, pc, kind, odd_col, stopped));
    check(wait_cycles <= longint'(bound + BEHIND_FRONT), $sformatf(
          "%s: tCCD_S %0d, PC%0d, the %s of bank group 0 waited %0d cycles past the age cap, bound %0d",
          label, ccd_s, pc, kind, wait_cycles, bound + BEHIND_FRONT));
    foreach (other_group_sent[i])
    check(other_group_sent[i].done && !other_group_sent[i].bad, $sformatf(
          "%s: %s did not complete cleanly", label, other_group_sent[i].describe()));
  endtask

  task automatic test_promoted_read_behind_other_group_stream();
    other_group_run("promoted_read_behind_other_group_stream", 1'b0, 1, 13);
  endtask

  task automatic test_promoted_write_behind_other_group_stream();
    other_group_run("promoted_write_behind_other_group_stream", 1'b1, 1, 8);
  endtask

  // further tCCD_S values on both pseudo-channels
  task automatic other_group_sweep(string label, bit write);
    int spacings[3] = '{20, 22, 35};
    for (int pc = 0; pc < 2; pc++)
      foreach (spacings[i]) other_group_run(label, write, pc, spacings[i]);
  endtask

  task automatic test_promoted_read_behind_other_group_stream_ccd_s_sweep();
    other_group_sweep("promoted_read_behind_other_group_stream_ccd_s_sweep", 1'b0);
  endtask

  task automatic test_promoted_write_behind_other_group_stream_ccd_s_sweep();
    other_group_sweep("promoted_write_behind_other_group_stream_ccd_s_sweep", 1'b1);
  endtask

  // promoted unit to a closed bank behind row misses of another bank group

  localparam int RRD_GROUP_SEEN_RRD_L = 4;
  localparam int RRD_GROUP_SEEN_READ_RRD_S = 23;
  localparam int RRD_GROUP_SEEN_WRITE_RRD_S = 26;
  localparam int RRD_GROUP_ROW_FIRST = 1000;
  localparam int RRD_GROUP_ROW_LAST = 30000;

  typedef struct {
    longint cycle;
    bit write;
    int bank;
    int row;
    int col;
  } rrd_group_col_t;

  bit rrd_group_log_on;
  int rrd_group_open_row[16];
  rrd_group_col_t rrd_group_cols[$];

  // column commands with the row open in their bank, which tells apart units of one column
  always @(posedge clk) begin
    if (rrd_group_log_on && dev_reset_n === 1'b1) begin
      if (col_valid[other_group_pc] === 1'b1)
        rrd_group_cols.push_back('{cycle_count, col_type[other_group_pc*2+1],
                                   int'({col_bg[other_group_pc*2+:2], col_ba[other_group_pc*2+:2]}),
                                   rrd_group_open_row[{col_bg[other_group_pc*2+:2],
                                                       col_ba[other_group_pc*2+:2]}],
                                   int'(col_addr[other_group_pc*4+:4])});
      if (row_valid[other_group_pc] === 1'b1 && row_type[other_group_pc*4+:4] == PHC_ROW_ACT)
        rrd_group_open_row[{row_bg[other_group_pc*2+:2], row_ba[other_group_pc*2+:2]}] =
            int'(row_addr[other_group_pc*15+:15]);
    end
  end

  // single units to random rows and columns of the four banks of bank group 1, IDs 1 to 15, a new
  // one whenever fewer than depth are outstanding
  task automatic rrd_group_stream(bit write, int pc, int depth);
    phc_axi_burst live[$];
    phc_axi_burst open[$];
    other_group_running = 1'b1;
    while (!other_group_stop) begin
      open.delete();
      foreach (live[i]) if (!live[i].done) open.push_back(live[i]);
      live = open;
      if (live.size() < depth) begin
        int row = $urandom_range(RRD_GROUP_ROW_LAST, RRD_GROUP_ROW_FIRST);
        phc_axi_burst burst = unit_burst(write, 8'($urandom_range(15, 1)),
                                         mode0_addr(pc, 1, $urandom_range(3), row, $urandom_range(15)));
        queue_burst(burst);
        live.push_back(burst);
        other_group_sent.push_back(burst);
      end else begin
        @(posedge clk);
      end
    end
    other_group_running = 1'b0;
  endtask

  // Last cycle by which every stream unit that came before the odd unit has taken its column
  // command. A read has taken it by its R beat. Writes to one unit are performed in AW order, so the
  // n-th write to a bank, row and column has the n-th WR to them.
  function automatic longint rrd_group_older_done(bit write, longint odd_hs, output int missing);
    longint last = 0;
    int seen[longint];
    if (!write) return other_group_older_done(write, odd_hs, missing);
    missing = 0;
    foreach (other_group_sent[i]) begin
      phc_axi_burst burst = other_group_sent[i];
      int bank = 4 + int'(burst.addr[14:13]);
      int row = int'(burst.addr[29:15]);
      int col = int'(burst.addr[12:9]);
      longint key = longint'(bank) << 24 | longint'(row) << 4 | longint'(col);
      int rank;
      int taken = 0;
      longint found = SCHED_NONE;
      if (burst.hs_time < 0 || burst.hs_time >= odd_hs) continue;
      rank = seen.exists(key) ? seen[key] : 0;
      seen[key] = rank + 1;
      foreach (rrd_group_cols[j]) begin
        if (rrd_group_cols[j].write && rrd_group_cols[j].bank == bank &&
            rrd_group_cols[j].row == row && rrd_group_cols[j].col == col) begin
          if (taken == rank) begin
            found = rrd_group_cols[j].cycle;
            break;
          end
          taken++;
        end
      end
      if (found == SCHED_NONE) missing++;
      else if (found > last) last = found;
    end
    return last;
  endfunction

  // least spacing of two ACTs of bank group 1 in the window
  function automatic longint rrd_group_act_gap(int pc, longint from, longint to);
    longint gap = SCHED_NONE;
    longint previous = SCHED_NONE;
    foreach (sched_log[i]) begin
      if (sched_log[i].cycle <= from || sched_log[i].cycle >= to || sched_log[i].pc != pc ||
          sched_log[i].kind != int'(PHC_ROW_ACT) || sched_log[i].bank / 4 != 1)
        continue;
      if (previous != SCHED_NONE && (gap == SCHED_NONE || sched_log[i].cycle - previous < gap))
        gap = sched_log[i].cycle - previous;
      previous = sched_log[i].cycle;
    end
    return gap;
  endfunction

  // Point 0 runs its reset table apart from the given tRRD_L and the longer tRRD_S, loaded through a
  // switch, with refresh off, SCH_AGE.CAP 1, MIN_BATCH 0 and watermarks of 32 and 0. Row misses of
  // bank group 1 can take their ACTs at tRRD_L, and each restarts the tRRD_S that an ACT of another
  // group needs. One unit of the same direction then goes to a closed bank of bank group 0 and is
  // promoted, and it must take its ACT and column command within the wait bound and before the
  // stream stops. Its wait is taken to start once it has reached the age cap and every stream unit
  // ahead of it has issued.
  task automatic rrd_group_run(string label, bit write, int pc, int bank, int rrd_l, int rrd_s);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(0);
    int row = $urandom_range(RRD_GROUP_ROW_LAST, RRD_GROUP_ROW_FIRST);
    int cap = 1;
    int min_batch = 0;
    string kind = write ? "write" : "read";
    phc_axi_burst odd;
    phc_axi_burst check_read;
    longint entered;
    longint older_done;
    longint start;
    longint odd_act;
    longint odd_col;
    longint stopped;
    longint wait_cycles;
    longint lead_gap;
    int missing;
    int passed = 0;
    int bound;

    wait_idle();
    t.rrd_l = rrd_l;
    t.rrd_s = rrd_s;
    program_table(0, t);
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_OFF), 8);
    apb_write(PHC_R_SCH_WM, 32'd32 | 32'(min_batch) << 16);
    apb_write(PHC_R_SCH_AGE, 32'(cap));
    apb_write(PHC_R_PD, 32'(PHC_CFG_RST_PD_IDLE) << 16);
    switch_point(0);
    check_rules(label, int'(PHC_REF_OFF), 8, 4, 1'b0);
    backpressure(0, 100);
    t = sched_table();

    // stream, odd unit, stream
    other_group_sent.delete();
    other_group_pc = pc;
    rrd_group_cols.delete();
    foreach (rrd_group_open_row[i]) rrd_group_open_row[i] = -1;
    rrd_group_log_on = 1'b1;
    sched_log.delete();
    sched_log_on = 1'b1;
    other_group_stop = 1'b0;
    fork
      rrd_group_stream(write, pc, write ? OTHER_GROUP_WRITE_DEPTH : OTHER_GROUP_READ_DEPTH);
    join_none
    repeat (write ? OTHER_GROUP_WRITE_LEAD : OTHER_GROUP_READ_LEAD) @(posedge clk);
    odd = unit_burst(write, 8'd0, mode0_addr(pc, 0, bank % 4, row, $urandom_range(15)));
    queue_burst(odd);
    while (!odd.hs_done || (write && odd.w_sent < odd.beats)) @(posedge clk);
    entered = cycle_count;
    repeat (OTHER_GROUP_AFTER) @(posedge clk);
    other_group_stop = 1'b1;
    while (other_group_running) @(posedge clk);
    stopped = cycle_count;
    wait_idle();

    // a write has its B before its WR
    odd_col = sched_find_col(pc, write, bank, odd.hs_time);
    while (odd_col == SCHED_NONE && cycle_count < stopped + OTHER_GROUP_DRAIN) begin
      repeat (16) @(posedge clk);
      odd_col = sched_find_col(pc, write, bank, odd.hs_time);
    end
    sched_log_on = 1'b0;
    rrd_group_log_on = 1'b0;

    // the written data reads back
    if (write) begin
      check_read = unit_burst(1'b0, 8'd0, odd.addr);
      queue_burst(check_read);
      await(check_read);
    end

    // wait against the bound, k 0 and n 2 with refresh off
    older_done = rrd_group_older_done(write, odd.hs_time, missing);
    start = (older_done + 1 > entered + longint'(cap)) ? older_done + 1 : entered + longint'(cap);
    odd_act = sched_find(pc, int'(PHC_ROW_ACT), bank, odd.hs_time);
    lead_gap = rrd_group_act_gap(pc, 0, odd.hs_time);
    wait_cycles = (odd_col == SCHED_NONE ? cycle_count : odd_col) - start;
    if (wait_cycles < 0) wait_cycles = 0;
    bound = wait_bound(t, write, min_batch, 0, 2, 1'b0);
    foreach (sched_log[i])
    if (sched_log[i].pc == pc && sched_log[i].kind == int'(PHC_ROW_ACT) &&
        sched_log[i].bank / 4 == 1 && sched_log[i].cycle > start &&
        (odd_act == SCHED_NONE || sched_log[i].cycle < odd_act))
      passed++;
    $display("%s: tRRD_L %0d, tRRD_S %0d, PC%0d, %s to bank %0d entered at %0d, units ahead of it issued by %0d, ACT at %0d, column command at %0d, %0d stream ACTs between its wait start and its ACT, least stream ACT spacing before it %0d, stream stopped at %0d, wait %0d, bound %0d",
             label, rrd_l, rrd_s, pc, kind, bank, entered, older_done, odd_act, odd_col, passed,
             lead_gap, stopped, wait_cycles, bound);

    check(lead_gap != SCHED_NONE && lead_gap < longint'(rrd_s), $sformatf(
          "%s: tRRD_L %0d, tRRD_S %0d, PC%0d, the stream alone spaced its ACTs by at least %0d cycles, not below tRRD_S",
          label, rrd_l, rrd_s, pc, lead_gap));
    check(missing == 0, $sformatf("%s: %0d stream units ahead of the %s have no column command",
                                  label, missing, kind));
    check(odd.done && !odd.bad, $sformatf("%s: %s did not complete cleanly", label,
                                          odd.describe()));
    check(odd_act != SCHED_NONE && odd_act < stopped, $sformatf(
          "%s: tRRD_L %0d, tRRD_S %0d, PC%0d, the %s of bank group 0 took no ACT before the stream stopped at %0d (ACT at %0d)",
          label, rrd_l, rrd_s, pc, kind, stopped, odd_act));
    check(odd_col != SCHED_NONE, $sformatf(
          "%s: tRRD_L %0d, tRRD_S %0d, PC%0d, the %s of bank group 0 took no column command within %0d cycles of the stream stopping at %0d",
          label, rrd_l, rrd_s, pc, kind, OTHER_GROUP_DRAIN, stopped));
    check(odd_col == SCHED_NONE || odd_col < stopped, $sformatf(
          "%s: tRRD_L %0d, tRRD_S %0d, PC%0d, the %s of bank group 0 took its column command at %0d, after the stream stopped at %0d",
          label, rrd_l, rrd_s, pc, kind, odd_col, stopped));
    check(wait_cycles <= longint'(bound + BEHIND_FRONT), $sformatf(
          "%s: tRRD_L %0d, tRRD_S %0d, PC%0d, the %s of bank group 0 waited %0d cycles past the age cap, bound %0d",
          label, rrd_l, rrd_s, pc, kind, wait_cycles, bound + BEHIND_FRONT));
    foreach (other_group_sent[i])
    check(other_group_sent[i].done && !other_group_sent[i].bad, $sformatf(
          "%s: %s did not complete cleanly", label, other_group_sent[i].describe()));
    if (write)
      check(check_read.done && !check_read.bad, $sformatf(
            "%s: read back of the write, %s, did not complete cleanly", label,
            check_read.describe()));
  endtask

  // The case seen on one pseudo-channel, then a random tRRD_L of 2 to 4 with tRRD_S at least four
  // above it on the other.
  task automatic rrd_group_pair(string label, bit write, int seen_bank, int seen_rrd_s);
    int pc = $urandom_range(1);
    int rrd_l = $urandom_range(4, 2);
    int rrd_s = $urandom_range(40, rrd_l + 4);
    rrd_group_run(label, write, pc, sched_bank(0, seen_bank), RRD_GROUP_SEEN_RRD_L, seen_rrd_s);
    rrd_group_run(label, write, 1 - pc, sched_bank(0, $urandom_range(3)), rrd_l, rrd_s);
  endtask

  task automatic test_promoted_read_rrd_s_group_stream();
    rrd_group_pair("promoted_read_rrd_s_group_stream", 1'b0, 3, RRD_GROUP_SEEN_READ_RRD_S);
  endtask

  task automatic test_promoted_write_rrd_s_group_stream();
    rrd_group_pair("promoted_write_rrd_s_group_stream", 1'b1, 2, RRD_GROUP_SEEN_WRITE_RRD_S);
  endtask

`ifndef PHC_GATE
  // longest wait past the age cap that the scheduler checkers saw, which the gate-level netlist
  // does not keep
  function automatic int wait_longest(bit write);
    int longest;
    if (write) begin
      longest = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_wr_longest;
      if (u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wr_longest > longest)
        longest = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wr_longest;
    end else begin
      longest = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_rd_longest;
      if (u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rd_longest > longest)
        longest = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rd_longest;
    end
    return longest;
  endfunction

  // longest run of column commands of one direction on one pseudo-channel
  function automatic int wait_longest_run(int pc, bit write);
    int longest = 0;
    int run = 0;
    foreach (sched_log[i]) begin
      if (sched_log[i].pc != pc || sched_log[i].kind < SCHED_COL) continue;
      if ((sched_log[i].kind - SCHED_COL >= int'(PHC_COL_WR)) == write) run++;
      else run = 0;
      if (run > longest) longest = run;
    end
    return longest;
  endfunction

  // Reads to banks 0 and 1 and writes to banks 2 and 3, all row hits in bank group 0, keep both
  // queues full. Every column command follows the one before it by tCCD_L (255), and every batch
  // takes at least MIN_BATCH (63) of them, so the oldest unit of a queue waits out a whole batch
  // of the other queue past its age cap.
  task automatic test_promoted_wait_one_group_ccd_l();
    phc_dev_pkg::phc_timing_t t = sched_table();
    string label = "promoted_wait_one_group_ccd_l";
    int pc = $urandom_range(1);
    int row = $urandom_range(1000, 30000);
    int min_batch = 63;
    int read_banks[$] = '{0, 1};
    int write_banks[$] = '{2, 3};
    int read_run;
    int write_run;
    int longest_read;
    int longest_write;

    t.ccd_l = SPACING_LONG;
    program_table(int'(point), t);
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(int'(PHC_REF_OFF), 8);
    sched_batching(24, 8, min_batch, int'(PHC_CFG_RST_AGE_CAP));
    backpressure(0, 100);
    t = sched_table();
    wait_idle();

    sched_log.delete();
    sched_log_on = 1'b1;
    starve_stream_start(1'b0, 8'd1, pc, read_banks, row, 1, 48);
    starve_stream_start(1'b1, 8'd2, pc, write_banks, row, 1, 40);
    repeat (ONE_GROUP_CYCLES) @(posedge clk);
    starve_stream_end();
    wait_idle();
    sched_log_on = 1'b0;

    read_run = wait_longest_run(pc, 1'b0);
    write_run = wait_longest_run(pc, 1'b1);
    longest_read = wait_longest(1'b0);
    longest_write = wait_longest(1'b1);
    $display("%s: longest read run %0d, write run %0d, longest wait past the age cap read %0d, write %0d",
             label, read_run, write_run, longest_read, longest_write);
    check(read_run >= min_batch && write_run >= min_batch, $sformatf(
          "%s: longest runs of %0d reads and %0d writes, below the minimum batch %0d", label,
          read_run, write_run, min_batch));
    check(longest_read >= (min_batch - 1) * t.ccd_l && longest_write >= (min_batch - 1) * t.ccd_l,
          $sformatf(
          "%s: longest waits past the age cap of %0d (read) and %0d (write), not a whole batch at tCCD_L",
          label, longest_read, longest_write));
  endtask

  // Random bursts on the point 1 table with one column spacing at 255, a long claim and idle
  // power-down after 29 cycles. The refresh intervals keep their reset values, because the device's
  // refresh requirement at 5 ns allows no longer ones. With them, REFWAIT 156 meets the all-bank
  // debt bound and 12 is the largest that meets the per-bank one.
  task automatic wait_random(string label, int mode, bit long_ccd_l, int refwait);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(1);
    int longest_read;
    int longest_write;
    if (long_ccd_l) t.ccd_l = SPACING_LONG;
    else t.ccd_s = SPACING_LONG;
    t.refwait = refwait;
    program_table(1, t);
    set_refresh(mode, 1, 8, 4, 1, 6, 1);
    dev_refresh_cfg(mode, 8);
    apb_write(PHC_R_PD, 32'h1 | 32'd29 << 16);
    switch_point(1);
    check_rules(label, mode, 8, 4, 1'b1, 1, 6, 1);
    $display("%s: table %p", label, sched_table());

    traffic.random_windows(4, 32'h1_0000);
    backpressure(10, 90);
    run_bursts(40, 8, 20);
    wait_idle();

    longest_read = wait_longest(1'b0);
    longest_write = wait_longest(1'b1);
    $display("%s: longest wait past the age cap read %0d, write %0d", label, longest_read,
             longest_write);
    check(longest_read > 2 * SPACING_LONG || longest_write > 2 * SPACING_LONG, $sformatf(
          "%s: longest waits past the age cap %0d (read) and %0d (write), none past two column spacings",
          label, longest_read, longest_write));
  endtask

  task automatic test_promoted_wait_random_ccd_l_per_bank();
    wait_random("promoted_wait_random_ccd_l_per_bank", int'(PHC_REF_PER_BANK), 1'b1, 12);
  endtask

  task automatic test_promoted_wait_random_ccd_s_all_bank();
    wait_random("promoted_wait_random_ccd_s_all_bank", int'(PHC_REF_ALL_BANK), 1'b0, 156);
  endtask
`endif

  task automatic age_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "age_wrap": fork test_age_wrap(); join
      "promoted_write_behind_read_misses": fork test_promoted_write_behind_read_misses(); join
      "promoted_read_behind_write_misses": fork test_promoted_read_behind_write_misses(); join
      "promoted_read_ccd_s_group_stream": fork test_promoted_read_ccd_s_group_stream(); join
      "promoted_read_behind_other_group_stream": fork test_promoted_read_behind_other_group_stream(); join
      "promoted_write_behind_other_group_stream": fork test_promoted_write_behind_other_group_stream(); join
      "promoted_read_behind_other_group_stream_ccd_s_sweep":
      fork test_promoted_read_behind_other_group_stream_ccd_s_sweep(); join
      "promoted_write_behind_other_group_stream_ccd_s_sweep":
      fork test_promoted_write_behind_other_group_stream_ccd_s_sweep(); join
      "promoted_read_rrd_s_group_stream": fork test_promoted_read_rrd_s_group_stream(); join
      "promoted_write_rrd_s_group_stream": fork test_promoted_write_rrd_s_group_stream(); join
`ifndef PHC_GATE
      "promoted_wait_one_group_ccd_l": fork test_promoted_wait_one_group_ccd_l(); join
      "promoted_wait_random_ccd_l_per_bank": fork test_promoted_wait_random_ccd_l_per_bank(); join
      "promoted_wait_random_ccd_s_all_bank": fork test_promoted_wait_random_ccd_s_all_bank(); join
`endif
      default: found = 1'b0;
    endcase
  endtask
