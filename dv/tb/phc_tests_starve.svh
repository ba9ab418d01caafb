  // promoted units against batch turns

  // Without a bound in the interface specification (Wait bound, MIN_BATCH below 2), a promoted
  // unit must still issue within this many cycles of reaching the age cap.
  localparam int STARVE_LIMIT = 20000;

  // The wait is measured from the handshake, a few cycles before the unit enters its queue.
  localparam int STARVE_FRONT = 16;

  bit starve_stop;
  int starve_streams;

  // watched unit on the PHY buses
  bit starve_armed;
  int starve_pc;
  int starve_bank;
  int starve_row;
  int starve_col;
  bit starve_write;
  int starve_open_row;
  longint starve_col_at;
  longint starve_refs[$];
  longint starve_turns[$];
  bit starve_last_write;
  int starve_bank_cols;
  phc_axi_burst starve_head;
  longint starve_done_at;

  always @(posedge clk) starve_watch();

  function automatic void starve_watch();
    int pc = starve_pc;
    if (!starve_armed || dev_reset_n !== 1'b1) return;
    if (starve_head != null && starve_head.done && starve_done_at == SCHED_NONE)
      starve_done_at = cycle_count;
    if (row_valid[pc] === 1'b1) begin
      logic [3:0] kind = row_type[pc*4+:4];
      int bank = int'({row_bg[pc*2+:2], row_ba[pc*2+:2]});
      if (kind == PHC_ROW_ACT && bank == starve_bank) starve_open_row = int'(row_addr[pc*15+:15]);
      if (kind == PHC_ROW_REFAB || kind == PHC_ROW_REFPB) starve_refs.push_back(cycle_count);
    end
    if (col_valid[pc] === 1'b1) begin
      logic [1:0] kind = col_type[pc*2+:2];
      bit write = kind == PHC_COL_WR || kind == PHC_COL_WRA;
      int bank = int'({col_bg[pc*2+:2], col_ba[pc*2+:2]});
      if (write != starve_last_write) starve_turns.push_back(cycle_count);
      starve_last_write = write;
      if (bank == starve_bank && write != starve_write) starve_bank_cols++;
      if (starve_col_at == SCHED_NONE && write == starve_write && bank == starve_bank &&
          starve_open_row == starve_row && int'(col_addr[pc*4+:4]) == starve_col)
        starve_col_at = cycle_count;
    end
  endfunction

  function automatic void starve_arm(bit write, int pc, int bank, int row, int col);
    starve_pc = pc;
    starve_bank = bank;
    starve_row = row;
    starve_col = col;
    starve_write = write;
    starve_open_row = -1;
    starve_col_at = SCHED_NONE;
    starve_refs.delete();
    starve_turns.delete();
    starve_bank_cols = 0;
    starve_head = null;
    starve_done_at = SCHED_NONE;
    starve_armed = 1'b1;
  endfunction

  function automatic int starve_count(ref longint cycles[$], longint from, longint to);
    int count = 0;
    foreach (cycles[i]) if (cycles[i] >= from && cycles[i] <= to) count++;
    return count;
  endfunction

  // configuration
  task automatic starve_setup(int high, int low, int min_batch, int cap, int refresh_mode);
    set_refresh(refresh_mode, 1, 8, 4, 0, 6, 1);
    dev_refresh_cfg(refresh_mode, 8);
    sched_batching(high, low, min_batch, cap);
    backpressure(0, 100);
  endtask

  // Wait bound of the interface specification with n claims. All values come from the active table
  // and configuration.
  function automatic int starve_bound(phc_dev_pkg::phc_timing_t t, bit write, int min_batch,
                                      bit all_bank, int claims);
    int close = sched_closing(t);
    int open = ((t.rp > t.rc) ? t.rp : t.rc) + ((t.rrd_l > t.faw) ? t.rrd_l : t.faw);
    int miss_rd = close + open + t.rcd_rd;
    int miss_wr = close + open + t.rcd_wr;
    int claim = t.refwait + close + t.rp + ((t.rrefd > t.rrd_s) ? t.rrefd : t.rrd_s) +
        (all_bank ? t.rfc_ab : t.rfc_pb);
    int exit = t.pd + t.xp + 4;
    int room = 8 * ((t.rl > 59) ? t.rl - 59 : 0);
    int bound = (min_batch + 1) * (miss_rd + miss_wr) + t.rtw + t.wl + 2 + t.wtr_l + exit + 5 +
        room + claims * claim;
    if (write) bound += 64 * (t.ccd_l + t.ccd_s) + miss_wr;
    else bound += 32 * (t.ccd_l + t.ccd_s) + miss_rd;
    return bound;
  endfunction

  // stream of single units over a set of banks of one pseudo-channel, rows rows per bank
  task automatic starve_stream(bit write, bit [7:0] id, int pc, int banks[$], int row, int rows,
                               int depth);
    phc_axi_burst live[$];
    int sent = 0;
    starve_streams++;
    while (!starve_stop) begin
      while (live.size() != 0 && live[0].done) void'(live.pop_front());
      if (live.size() < depth) begin
        int bank = banks[sent % banks.size()];
        int turn = sent / banks.size();
        phc_axi_burst burst = unit_burst(write, id, mode0_addr(pc, bank / 4, bank % 4,
                                                               row + turn % rows, turn % 16));
        if (write) master.queue_write(burst);
        else master.queue_read(burst);
        live.push_back(burst);
        sent++;
      end else begin
        @(posedge clk);
      end
    end
    starve_streams--;
  endtask

  task automatic starve_stream_start(bit write, bit [7:0] id, int pc, int banks[$], int row,
                                     int rows, int depth);
    starve_stop = 1'b0;
    fork
      starve_stream(write, id, pc, banks, row, rows, depth);
    join_none
    @(posedge clk);
  endtask

  task automatic starve_stream_end();
    starve_stop = 1'b1;
    while (starve_streams != 0) @(posedge clk);
  endtask

  // the cycle the unit's age reaches the cap, seen from the ports
  task automatic starve_entered(phc_axi_burst burst, output longint entered);
    starve_head = burst;
    while (!burst.hs_done || (burst.write && burst.w_sent < burst.beats)) @(posedge clk);
    entered = cycle_count;
  endtask

  // Watches the armed unit until its column command or until the fixed limit past the cap, then
  // lets the traffic drain. Below a MIN_BATCH of 2 the fixed limit is the criterion.
  task automatic starve_verdict(string label, phc_axi_burst burst, longint entered, int cap,
                                int min_batch, bit all_bank);
    phc_dev_pkg::phc_timing_t t = sched_table();
    longint capped = entered + longint'(cap);
    longint wait_cycles;
    longint end_cycle;
    int claims;
    int bound;
    int pairs;
    bit issued;
    string state;
    string direction = "read";
    string response = "last R beat";
    while (starve_col_at == SCHED_NONE && cycle_count < capped + longint'(STARVE_LIMIT))
      @(posedge clk);
    issued = starve_col_at != SCHED_NONE;
    state = "still waited after";
    if (issued) state = "issued";
    if (burst.write) begin
      direction = "write";
      response = "B";
    end
    end_cycle = issued ? starve_col_at : cycle_count;
    wait_cycles = end_cycle - capped;
    claims = starve_count(starve_refs, capped, end_cycle) + 2;
    pairs = starve_count(starve_turns, capped, end_cycle) / 2;
    starve_stream_end();
    wait_idle();
    starve_armed = 1'b0;

    if (min_batch >= 2) bound = starve_bound(t, burst.write, min_batch, all_bank, claims) +
        STARVE_FRONT;
    else bound = STARVE_LIMIT;
    $display("%s: %s %s %0d cycles past the cap, %0d batch pairs, %0d claims, limit %0d",
             label, direction, state, wait_cycles, pairs, claims, bound);
    $display("%s: handshake at %0d, column command at %0d, %s at %0d", label, burst.hs_time,
             starve_col_at, response, starve_done_at);
    check(issued && wait_cycles <= longint'(bound), $sformatf(
          "%s: %s %s %0d cycles past the age cap with %0d batch pairs, limit %0d",
          label,
          burst.describe(),
          state,
          wait_cycles,
          pairs,
          bound
          ));
    check(burst.done && !burst.bad, $sformatf("%s: %s did not complete cleanly", label,
                                              burst.describe()));
  endtask

  // Promoted read against the bank-group rule. Writes go to bank group 0 and younger reads to
  // the other groups, all row hits, so every read batch opens in another group than the head's.
  // The write queue stays above the high watermark, so each read batch turns after MIN_BATCH.
  task automatic starve_read_groups(string label, int min_batch, int refresh_mode);
    int pc = $urandom_range(1);
    int row = $urandom_range(1000, 30000);
    int col = $urandom_range(15);
    int cap = int'(PHC_CFG_RST_AGE_CAP);
    int write_banks[$] = '{1, 2, 3};
    int read_banks[$] = '{4, 8, 12, 5, 9, 13};
    phc_axi_burst head;
    longint entered;
    starve_setup(24, 8, min_batch, cap, refresh_mode);

    starve_stream_start(1'b1, 8'd1, pc, write_banks, row + 100, 1, 48);
    repeat (400) @(posedge clk);
    starve_arm(1'b0, pc, 0, row, col);
    head = unit_burst(1'b0, 8'd9, mode0_addr(pc, 0, 0, row, col));
    master.queue_read(head);
    starve_entered(head, entered);
    starve_stream_start(1'b0, 8'd2, pc, read_banks, row + 200, 1, 32);
    starve_verdict(label, head, entered, cap, min_batch, refresh_mode == int'(PHC_REF_ALL_BANK));
  endtask

  task automatic test_starve_read_min1();
    starve_read_groups("starve_read_min1", 1, int'(PHC_REF_OFF));
  endtask

  task automatic test_starve_read_min0();
    starve_read_groups("starve_read_min0", 0, int'(PHC_REF_PER_BANK));
  endtask

  // With tWTR_L longer than tWTR_S + tCCD_S, the head of bank group 0 is not ready when the
  // second read of the batch is chosen, so a batch of two can pass it each time.
  task automatic test_starve_read_wtr();
    phc_dev_pkg::phc_timing_t t = sched_table();
    t.wtr_s = 1;
    t.wtr_l = 4;
    program_table(int'(point), t);
    starve_read_groups("starve_read_wtr", 2, int'(PHC_REF_OFF));
  endtask

  // Promoted write against the bank-group rule. Reads go to bank group 0 and stay deep enough
  // that the oldest read is past the cap, younger writes go to the other groups. Every write
  // batch opens after a read of group 0, so a younger write of another group goes first.
  task automatic test_starve_write_min1();
    int pc = $urandom_range(1);
    int row = $urandom_range(1000, 30000);
    int col = $urandom_range(15);
    int cap = int'(PHC_CFG_RST_AGE_CAP);
    int read_banks[$] = '{1, 2, 3};
    int write_banks[$] = '{4, 8, 12, 5, 9, 13};
    phc_axi_burst head;
    longint entered;
    starve_setup(24, 8, 1, cap, int'(PHC_REF_OFF));

    starve_stream_start(1'b0, 8'd2, pc, read_banks, row + 100, 1, 60);
    repeat (400) @(posedge clk);
    starve_arm(1'b1, pc, 0, row, col);
    head = unit_burst(1'b1, 8'd9, mode0_addr(pc, 0, 0, row, col));
    master.queue_write(head);
    starve_entered(head, entered);
    starve_stream_start(1'b1, 8'd1, pc, write_banks, row + 200, 1, 48);
    starve_verdict("starve_write_min1", head, entered, cap, 1, 1'b0);
  endtask

  // Promoted unit behind a queue of older units of the other direction to its bank. The head
  // arrives once the first of them has issued, and only then do younger units of its own
  // direction follow. With older row hits, the younger units are row misses in one bank, so every
  // pair of batches takes both turnarounds and two misses while only MIN_BATCH of the hits leave.
  // With older row misses, each to a row of its own, the younger units are hits in the other
  // bank groups. They fill each batch of the head's direction before its own row can open, and
  // the next older unit, which entered first, may close that row again.
  task automatic starve_older(string label, bit write, int high, int low, int older, int cap,
                              bit misses, bit other_young = 1'b0);
    int pc = $urandom_range(1);
    int row = $urandom_range(1000, 30000);
    int col = $urandom_range(15);
    int min_batch = 2;
    int miss_banks[$] = '{4};
    int hit_banks[$] = '{4, 8, 12, 5, 9, 13};
    int other_banks[$] = '{1, 2, 3};
    int issued;
    phc_axi_burst head;
    longint entered;
    starve_setup(high, low, min_batch, cap, int'(PHC_REF_OFF));

    starve_arm(write, pc, 0, row, col);
    for (int i = 0; i < older; i++) begin
      phc_axi_burst unit = unit_burst(!write, 8'd1, mode0_addr(pc, 0, 0, misses ? row + 1 + i :
                                                               row + 1, i % 16));
      if (write) master.queue_read(unit);
      else master.queue_write(unit);
    end
    while (starve_bank_cols == 0) @(posedge clk);
    head = unit_burst(write, 8'd9, mode0_addr(pc, 0, 0, row, col));
    if (write) master.queue_write(head);
    else master.queue_read(head);
    starve_entered(head, entered);
    issued = starve_bank_cols;
    if (misses) starve_stream_start(write, 8'd2, pc, hit_banks, row - 1000, 1, 40);
    else starve_stream_start(write, 8'd2, pc, miss_banks, row - 1000, 1000, 40);
    if (other_young) starve_stream_start(!write, 8'd3, pc, other_banks, row + 2000, 1, 40);
    $display("%s: %0d of %0d older units issued when the head entered", label, issued, older);
    starve_verdict(label, head, entered, cap, min_batch, 1'b0);
  endtask

  // The write queue holds 32 older writes, and LOW 31 ends each write batch at MIN_BATCH.
  task automatic test_starve_read_older_writes();
    starve_older("starve_read_older_writes", 1'b0, 32, 31, 32, int'(PHC_CFG_RST_AGE_CAP), 1'b0);
  endtask

  // The read queue holds 60 older reads. Younger writes refill the write queue to HIGH 32, and
  // LOW 31 ends each write batch at MIN_BATCH.
  task automatic test_starve_write_older_reads();
    starve_older("starve_write_older_reads", 1'b1, 32, 31, 60, int'(PHC_CFG_RST_AGE_CAP), 1'b0);
  endtask

  // With LOW 0 the write batch holds until the read reaches a short cap, then each write batch
  // ends at MIN_BATCH, at least one of them a miss that closes the read's row.
  task automatic test_starve_read_older_misses();
    starve_older("starve_read_older_misses", 1'b0, 1, 0, 32, 20, 1'b1);
  endtask

  task automatic test_starve_write_older_misses();
    starve_older("starve_write_older_misses", 1'b1, 32, 31, 60, 20, 1'b1);
  endtask

  // Younger row hits of the other direction in the other banks of group 0 can go before the
  // older misses, which then hold the head's bank for a batch after their rows open.
  task automatic test_starve_read_older_misses_hits();
    starve_older("starve_read_older_misses_hits", 1'b0, 1, 0, 32, 20, 1'b1, 1'b1);
  endtask

  task automatic test_starve_write_older_misses_hits();
    starve_older("starve_write_older_misses_hits", 1'b1, 32, 31, 60, 20, 1'b1, 1'b1);
  endtask

  // A slower row cycle (tRP 12, tRCD 16) that keeps the debt-bound constraints, so that the head's
  // own row cannot open before the younger units have filled a batch of two.
  task automatic starve_slow_rows();
    phc_dev_pkg::phc_timing_t t = sched_table();
    t.rp = 12;
    t.rcd_rd = 16;
    t.rcd_wr = 16;
    if (t.rc < t.ras + t.rp) t.rc = t.ras + t.rp;
    program_table(int'(point), t);
  endtask

  task automatic test_starve_read_older_misses_slow();
    starve_slow_rows();
    starve_older("starve_read_older_misses_slow", 1'b0, 1, 0, 32, 20, 1'b1);
  endtask

  task automatic test_starve_write_older_misses_slow();
    starve_slow_rows();
    starve_older("starve_write_older_misses_slow", 1'b1, 32, 31, 60, 20, 1'b1);
  endtask

  task automatic starve_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "starve_read_min1": fork test_starve_read_min1(); join
      "starve_read_min0": fork test_starve_read_min0(); join
      "starve_read_wtr": fork test_starve_read_wtr(); join
      "starve_write_min1": fork test_starve_write_min1(); join
      "starve_read_older_writes": fork test_starve_read_older_writes(); join
      "starve_write_older_reads": fork test_starve_write_older_reads(); join
      "starve_read_older_misses": fork test_starve_read_older_misses(); join
      "starve_write_older_misses": fork test_starve_write_older_misses(); join
      "starve_read_older_misses_hits": fork test_starve_read_older_misses_hits(); join
      "starve_write_older_misses_hits": fork test_starve_write_older_misses_hits(); join
      "starve_read_older_misses_slow": fork test_starve_read_older_misses_slow(); join
      "starve_write_older_misses_slow": fork test_starve_write_older_misses_slow(); join
      default: found = 1'b0;
    endcase
  endtask
