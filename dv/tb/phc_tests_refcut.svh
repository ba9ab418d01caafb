  // single units to random rows while every refresh claim can close a row before its column command

  localparam int REFCUT_UNITS = 400;
  localparam int REFCUT_PENDING = 24;
  localparam int REFCUT_WRITE_PCT = 50;
  localparam int REFCUT_POST = 2;
  localparam int REFCUT_PULL = 8;

  // The specification times neither the front end nor the return path. One cycle for each unit
  // that can be outstanding, through each of them, covers both.
  localparam int REFCUT_PASSAGE = 2 * REFCUT_PENDING;

  typedef struct {
    phc_axi_burst burst;
    int pc;
    bit seen;
    int ahead;
    int refs_from;
  } refcut_read_t;

  refcut_read_t refcut_open[$];
  phc_axi_burst refcut_written[$];
  bit refcut_id_busy[256];
  int refcut_issued[2];
  int refcut_checked;
  int refcut_longest;
  int refcut_least_slack;
  string refcut_least_text;

  // terms of the wait past the age cap
  int refcut_cap;
  int refcut_wait_base;
  int refcut_per_ref;

  function automatic int refcut_max(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int refcut_refs(int pc);
    return sched_dev_count(pc, PHC_ROW_REFAB) + sched_dev_count(pc, PHC_ROW_REFPB);
  endfunction

  // The wait bound of the interface specification (Wait bound) for the oldest read, with its
  // claim term per REF. Each REF also pays for reopening a row that its forced close took before
  // the column command. Units of the write queue that a read waits on count only where the test
  // writes at all, each as a full row miss of both kinds with both turnarounds.
  function automatic void refcut_terms(phc_dev_pkg::phc_timing_t t, bit all_bank, bit writes,
                                       int min_batch, int cap);
    int close = refcut_max(refcut_max(t.ras, t.rtp), t.wl + 2 + t.wr);
    int open = refcut_max(t.rp, t.rc) + refcut_max(t.rrd_l, t.faw);
    int miss_rd = close + open + t.rcd_rd;
    int miss_wr = close + open + t.rcd_wr;
    int turns = t.rtw + t.wl + 2 + t.wtr_l;
    int claim = t.refwait + close + refcut_max(t.rp, 2) + refcut_max(t.rrefd, t.rrd_s) + 1 +
        (all_bank ? t.rfc_ab : t.rfc_pb);
    int reopen = open + refcut_max(t.rcd_rd, t.rcd_wr);
    int exit_wait = t.pd + t.xp + 5;
    int return_wait = 8 * refcut_max(t.rl - 59, 0);
    int others = writes ? PHC_WQ_DEPTH * (miss_rd + miss_wr + turns + t.ccd_l + t.ccd_s) :
        32 * (t.ccd_l + t.ccd_s);
    refcut_cap = cap;
    refcut_per_ref = claim + reopen;
    refcut_wait_base = (min_batch + 1) * (miss_rd + miss_wr) + turns + others + miss_rd +
        exit_wait + 5 + return_wait;
  endfunction

  // A read waits for its age to reach the cap, then for the oldest read of its queue in turn, at
  // most once for each read of its pseudo-channel ahead of it, then for itself. Each of these
  // waits adds two claims to the REFs issued during it.
  function automatic int refcut_limit(int ahead, int refs);
    return REFCUT_PASSAGE + refcut_cap + (ahead + 1) * (refcut_wait_base + 2 * refcut_per_ref) +
        refs * refcut_per_ref;
  endfunction

  function automatic void refcut_begin(phc_dev_pkg::phc_timing_t t, bit all_bank, bit writes);
    refcut_open.delete();
    refcut_written.delete();
    foreach (refcut_id_busy[i]) refcut_id_busy[i] = 1'b0;
    refcut_issued = '{0, 0};
    refcut_checked = 0;
    refcut_longest = 0;
    refcut_least_slack = 32'h7fff_ffff;
    refcut_least_text = "none";
    refcut_terms(t, all_bank, writes, int'(PHC_CFG_RST_MIN_BATCH), int'(PHC_CFG_RST_AGE_CAP));
  endfunction

  function automatic bit [7:0] refcut_free_id();
    bit [7:0] id = 8'($urandom_range(255));
    repeat (256) begin
      if (!refcut_id_busy[id]) break;
      id++;
    end
    refcut_id_busy[id] = 1'b1;
    return id;
  endfunction

  function automatic void refcut_read(int pc, bit [31:0] addr);
    phc_axi_burst burst = unit_burst(1'b0, refcut_free_id(), addr);
    master.queue_read(burst);
    refcut_open.push_back('{burst, pc, 1'b0, 0, 0});
    refcut_issued[pc]++;
  endfunction

  function automatic void refcut_write(int pc, bit [31:0] addr);
    phc_axi_burst burst = unit_burst(1'b1, 8'($urandom_range(255)), addr);
    master.queue_write(burst);
    refcut_written.push_back(burst);
    refcut_issued[pc]++;
  endfunction

  // accepted reads take their place, answered reads meet their limit
  function automatic void refcut_step(string label);
    for (int i = 0; i < refcut_open.size(); i++) begin
      if (refcut_open[i].seen || !refcut_open[i].burst.hs_done) continue;
      refcut_open[i].seen = 1'b1;
      refcut_open[i].refs_from = refcut_refs(refcut_open[i].pc);
      for (int j = 0; j < i; j++)
      if (refcut_open[j].seen && refcut_open[j].pc == refcut_open[i].pc) begin
        refcut_open[i].ahead++;
        if (refcut_open[j].refs_from < refcut_open[i].refs_from)
          refcut_open[i].refs_from = refcut_open[j].refs_from;
      end
    end
    for (int i = 0; i < refcut_open.size(); i++) begin
      refcut_read_t r = refcut_open[i];
      int refs;
      int latency;
      int limit;
      if (!r.burst.done) continue;
      refs = refcut_refs(r.pc) - r.refs_from;
      latency = int'(r.burst.first_r_time - r.burst.hs_time);
      limit = refcut_limit(r.ahead, refs);
      refcut_checked++;
      if (latency > refcut_longest) refcut_longest = latency;
      if (limit - latency < refcut_least_slack) begin
        refcut_least_slack = limit - latency;
        refcut_least_text = $sformatf("%0d cycles against %0d, %0d ahead, %0d REFs", latency, limit,
                                      r.ahead, refs);
      end
      check(latency <= limit, $sformatf(
            "%s: pc%0d read %s accepted at %0d answered after %0d cycles, limit %0d (%0d reads ahead, %0d REFs)",
            label, r.pc, r.burst.describe(), r.burst.hs_time, latency, limit, r.ahead, refs));
      refcut_id_busy[r.burst.id] = 1'b0;
      refcut_open.delete(i);
      i--;
    end
  endfunction

  function automatic int refcut_outstanding();
    int count = master.pending();
    foreach (refcut_open[i]) if (refcut_open[i].burst.hs_done) count++;
    foreach (refcut_written[i]) if (refcut_written[i].hs_done && !refcut_written[i].done) count++;
    return count;
  endfunction

  // Single units to random rows of random banks, a new one whenever fewer than REFCUT_PENDING are
  // outstanding, until every pseudo-channel has had REFCUT_UNITS. Every written unit is read back.
  task automatic refcut_traffic(string label, int write_pct);
    int readback;
    while (refcut_issued[0] < REFCUT_UNITS || refcut_issued[1] < REFCUT_UNITS) begin
      while (refcut_outstanding() < REFCUT_PENDING &&
             (refcut_issued[0] < REFCUT_UNITS || refcut_issued[1] < REFCUT_UNITS)) begin
        int pc = $urandom_range(1);
        bit [31:0] addr;
        if (refcut_issued[pc] == REFCUT_UNITS) pc = 1 - pc;
        addr = mode0_addr(pc, $urandom_range(3), $urandom_range(3), $urandom_range(32767),
                          $urandom_range(15));
        if (percent(write_pct)) refcut_write(pc, addr);
        else refcut_read(pc, addr);
      end
      @(posedge clk);
      refcut_step(label);
    end
    readback = 0;
    while (readback < refcut_written.size()) begin
      phc_axi_burst written = refcut_written[readback];
      if (written.done && refcut_outstanding() < REFCUT_PENDING) begin
        refcut_read(int'(written.addr[6]), written.addr);
        readback++;
      end else begin
        @(posedge clk);
        refcut_step(label);
      end
    end
    while (master.busy()) begin
      @(posedge clk);
      refcut_step(label);
    end
    refcut_step(label);
  endtask

  // One phase at point 0: the given table, with tXS and tMRD shortened where the refresh start
  // needs it, P 2 and power-down off. Continuous mode, where enabled, runs from a debt of 1 down to
  // the pull-in bound.
  task automatic refcut_phase(string label, phc_dev_pkg::phc_timing_t t, bit all_bank, int order,
                              int pull, bit continuous, bit hot, int write_pct);
    int mode = all_bank ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK);
    bit [31:0] first[2][5];
    bit [31:0] last[2][5];
    int col_first[2];
    int refs_first[2];
    int bursts;
    longint start;
    backpressure(0, 100);
    temp_hot = hot;
    program_table(0, t);
    fit_table_srx(0, mode, REFCUT_POST, pull);
    set_refresh(mode, order, REFCUT_POST, pull, int'(continuous), 1, -pull);
    dev_refresh_cfg(mode, REFCUT_POST);
    switch_point(0);
    check_rules(label, mode, REFCUT_POST, pull, 1'b0, int'(continuous), 1, -pull);
    t = sched_table();
    refcut_begin(t, all_bank, write_pct != 0);
    $display("%s: table %p, order %0d, continuous mode %0d, temperature flag %0d", label, t, order,
             continuous, hot);
    $display("%s: wait base %0d, %0d per REF, age cap %0d", label, refcut_wait_base, refcut_per_ref,
             refcut_cap);

    sched_counters(first);
    for (int pc = 0; pc < 2; pc++) begin
      col_first[pc]  = pc == 0 ? int'(u_dev0.col_count.sum()) : int'(u_dev1.col_count.sum());
      refs_first[pc] = refcut_refs(pc);
    end
    bursts = claim_bursts();
    start = cycle_count;
    u_dev0.ref_count_on = 1'b1;
    u_dev1.ref_count_on = 1'b1;
    sched_poll_start(40);
    refcut_traffic(label, write_pct);
    sched_poll_end();
    u_dev0.ref_count_on = 1'b0;
    u_dev1.ref_count_on = 1'b0;
    sched_counters(last);

    for (int pc = 0; pc < 2; pc++)
    $display(
        "%s: pc%0d %0d units, %0d column commands and %0d REFs in %0d cycles, counters REFAB %0d REFPB %0d FORCE %0d PULLIN %0d",
        label, pc, refcut_issued[pc],
        (pc == 0 ? int'(u_dev0.col_count.sum()) : int'(u_dev1.col_count.sum())) - col_first[pc],
        refcut_refs(pc) - refs_first[pc], cycle_count - start, last[pc][0] - first[pc][0],
        last[pc][1] - first[pc][1], last[pc][2] - first[pc][2], last[pc][3] - first[pc][3]);
    bursts = claim_bursts() - bursts;
    $display("%s: %0d reads answered, longest %0d cycles, least slack %0d (%s), %0d further REFab in bursts",
             label, refcut_checked, refcut_longest, refcut_least_slack, refcut_least_text, bursts);
    if (all_bank)
      check(bursts > 0, $sformatf("%s: no REFab burst, so no claim was starved", label));
    sched_debt_bounds(label, REFCUT_POST, pull);
    check(refcut_open.size() == 0, $sformatf("%s: %0d reads not answered", label,
                                             refcut_open.size()));
    check(u_dev0.ref_count_checked != 0 && u_dev1.ref_count_checked != 0, $sformatf(
          "%s: no REF count checked", label));
    temp_hot = 1'b0;
  endtask

  // Debt bound 17 > 1 + 7 + 3 + 4 + 1 = 16, start 90 + 8 x 5 < 10 x 17, and progress
  // 9 x 17 = 153 >= 16 + 8 x 4 + 4 + tRCD - 1, which holds up to tRCD 102.
  function automatic phc_dev_pkg::phc_timing_t refcut_all_bank_table(int rcd_rd, int rcd_wr);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(0);
    t.refi_ab = 36;
    t.refwait = 1;
    t.rfc_ab = 4;
    t.rcd_rd = rcd_rd;
    t.rcd_wr = rcd_wr;
    return t;
  endfunction

  task automatic test_refab_short_window_reads(bit hot);
    refcut_phase(hot ? "refab_short_window_reads_hot" : "refab_short_window_reads",
                 refcut_all_bank_table(40, 3), 1'b1, 0, REFCUT_PULL, 1'b0, hot, 0);
  endtask

  task automatic test_refab_progress_edge_reads();
    refcut_phase("refab_progress_edge_reads", refcut_all_bank_table(102, 3), 1'b1, 0, REFCUT_PULL,
                 1'b0, 1'b1, 0);
  endtask

  task automatic test_refab_short_window_writes();
    refcut_phase("refab_short_window_writes", refcut_all_bank_table(3, 40), 1'b1, 0, REFCUT_PULL,
                 1'b0, 1'b0, REFCUT_WRITE_PCT);
  endtask

  // Debt bound 16 > 8 + 3 + 3 + 1 = 15, recovery tRFCpb < 5 x 16, start 130 < 10 x 16, progress
  // 6 x 16 = 96 >= 15 + tRFCpb + tRCD - 1, met exactly by tRFCpb 54 with tRCDRD 28 and 1 with 81.
  task automatic test_refpb_short_window_reads(bit continuous);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(0);
    t.refi_pb = 33;
    t.refwait = 1;
    t.rfc_pb = continuous ? 1 : 54;
    t.rcd_rd = continuous ? 81 : 28;
    refcut_phase(continuous ? "refpb_short_window_reads_continuous" : "refpb_short_window_reads", t,
                 1'b0, int'(continuous), REFCUT_PULL, continuous, 1'b0, 0);
  endtask

  // With no pull-in every REFpb is claimed. Recovery 54 < 13 x 16, start tXS + 8 x tMRD < 2 x 16
  // once shortened, progress 14 x 16 = 224 >= 15 + 54 + 156 - 1, met exactly by tRCDRD 156.
  task automatic test_refpb_claimed_window_reads();
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(0);
    t.refi_pb = 33;
    t.refwait = 1;
    t.rcd_rd = 156;
    refcut_phase("refpb_claimed_window_reads", t, 1'b0, 0, 0, 1'b0, 1'b0, 0);
  endtask

  task automatic refcut_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "refab_short_window_reads": fork test_refab_short_window_reads(1'b0); join
      "refab_short_window_reads_hot": fork test_refab_short_window_reads(1'b1); join
      "refab_short_window_writes": fork test_refab_short_window_writes(); join
      "refab_progress_edge_reads": fork test_refab_progress_edge_reads(); join
      "refpb_claimed_window_reads": fork test_refpb_claimed_window_reads(); join
      "refpb_short_window_reads": fork test_refpb_short_window_reads(1'b0); join
      "refpb_short_window_reads_continuous": fork test_refpb_short_window_reads(1'b1); join
      default: found = 1'b0;
    endcase
  endtask
