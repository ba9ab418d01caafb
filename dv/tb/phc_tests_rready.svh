  // rready held low under mixed traffic

  localparam int RREADY_HOLD = 20000;
  localparam int RREADY_IDS = 8;
  localparam int RREADY_DRAIN = 20000;
  localparam int RREADY_SLOTS = 64;
  localparam int RREADY_IRF_DEPTH = 32;

  // The front end has no latency in the specification. For the stimulus check only, a read is taken
  // to be queued this many cycles after its AR handshake at the latest.
  localparam int RREADY_FRONT = 16;

  typedef struct {
    int pc;
    int bank;
    int row;
    int col;
    bit write;
    bit slotted;
    bit [23:0] unit;
    longint ready_at;
    longint col_at;
    bit flagged;
  } rready_unit_t;

  bit rready_armed;
  bit rready_holding;
  int rready_cap;
  int rready_min_batch;
  bit rready_all_bank;
  rready_unit_t rready_units[$];
  int rready_pending[2][2][$];
  longint rready_head_since[2];
  int rready_open_row[2][16];
  longint rready_refs[2][$];
  longint rready_last_read_col[2];
  int rready_w_order[$];
  int rready_ar_first[$];
  int rready_ar_count[$];
  int rready_busy_write[bit [23:0]];
  int rready_busy_read[bit [23:0]];
  phc_axi_burst rready_writes[$];

  // reorder-buffer slots and issued-read fifo during the hold, from the port view
  int rready_slots[2];
  bit rready_front_full;
  longint rready_irf[2][$];
  int rready_fills[2];
  int rready_fills_promoted[2];

  // longest wait of an oldest write and least slack, with their bounds
  longint rready_worst_wait;
  int rready_worst_bound;
  longint rready_least_slack;
  int rready_heads;

  always @(posedge clk) rready_watch();

  // Wait bound of the interface specification for the oldest write with the given number of
  // claims, from the active table and configuration
  function automatic int rready_write_bound(int claims);
    phc_dev_pkg::phc_timing_t t = sched_table();
    int close = sched_closing(t);
    int open = ((t.rp > t.rc) ? t.rp : t.rc) + ((t.rrd_l > t.faw) ? t.rrd_l : t.faw);
    int miss_rd = close + open + t.rcd_rd;
    int miss_wr = close + open + t.rcd_wr;
    int claim = t.refwait + close + t.rp + ((t.rrefd > t.rrd_s) ? t.rrefd : t.rrd_s) +
        (rready_all_bank ? t.rfc_ab : t.rfc_pb);
    int exit = t.pd + t.xp + 4;
    int return_wait = 8 * ((t.rl > 59) ? t.rl - 59 : 0);
    return (rready_min_batch + 1) * (miss_rd + miss_wr) + t.rtw + t.wl + 2 + t.wtr_l +
        64 * (t.ccd_l + t.ccd_s) + miss_wr + exit + 5 + return_wait + claims * claim;
  endfunction

  function automatic int rready_claims(int pc, longint from);
    int count = 2;
    for (int i = rready_refs[pc].size() - 1; i >= 0 && rready_refs[pc][i] >= from; i--) count++;
    return count;
  endfunction

  // The wait of the oldest write starts once its age reaches the cap and it is the oldest. It
  // entered its queue after its W beat, so the W handshake plus the cap is taken as the start.
  function automatic longint rready_start(int pc, int index);
    longint start = rready_units[index].ready_at + longint'(rready_cap);
    if (rready_head_since[pc] > start) start = rready_head_since[pc];
    return start;
  endfunction

  function automatic void rready_head_check(int pc);
    int index;
    longint start;
    longint waited;
    int bound;
    if (rready_pending[pc][1].size() == 0) return;
    index = rready_pending[pc][1][0];
    if (rready_units[index].flagged) return;
    start = rready_start(pc, index);
    waited = cycle_count - start;
    if (waited <= longint'(rready_write_bound(2))) return;
    bound = rready_write_bound(rready_claims(pc, start));
    if (waited > longint'(bound)) begin
      rready_units[index].flagged = 1'b1;
      fail($sformatf(
           "PC%0d oldest write to bank %0d row %0d col %0d (W at %0d) waited %0d cycles from %0d, bound %0d",
           pc,
           rready_units[index].bank,
           rready_units[index].row,
           rready_units[index].col,
           rready_units[index].ready_at,
           waited,
           start,
           bound
           ));
    end
  endfunction

  // a column command takes the first pending unit of its pseudo-channel and direction that it fits
  function automatic void rready_column(int pc, bit write, int bank, int col);
    int row = rready_open_row[pc][bank];
    int found = -1;
    int index;
    for (int i = 0; i < rready_pending[pc][write].size(); i++) begin
      rready_unit_t u = rready_units[rready_pending[pc][write][i]];
      if (u.bank == bank && u.row == row && u.col == col) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("PC%0d %s to bank %0d row %0d col %0d matches no pending unit", pc,
                     write ? "write" : "read", bank, row, col));
      return;
    end

    index = rready_pending[pc][write][found];
    rready_units[index].col_at = cycle_count;
    rready_pending[pc][write].delete(found);
    if (!write) begin
      rready_last_read_col[pc] = cycle_count;
      rready_irf_trim(pc);
      rready_irf[pc].push_back(cycle_count);
      if (rready_irf[pc].size() > RREADY_IRF_DEPTH)
        fail($sformatf("PC%0d read column with %0d reads already holding the issued-read fifo", pc,
                       rready_irf[pc].size() - 1));
      rready_busy_read.delete(rready_units[index].unit);
      return;
    end
    rready_busy_write.delete(rready_units[index].unit);
    if (found == 0) begin
      longint start = rready_start(pc, index);
      longint waited = cycle_count - start;
      int bound = rready_write_bound(rready_claims(pc, start));
      rready_heads++;
      if (waited > rready_worst_wait) begin
        rready_worst_wait  = waited;
        rready_worst_bound = bound;
      end
      if (longint'(bound) - waited < rready_least_slack) rready_least_slack = longint'(bound) - waited;
      rready_head_since[pc] = cycle_count;
    end
  endfunction

  function automatic void rready_irf_trim(int pc);
    longint hold = longint'(sched_table().rl + 3);
    while (rready_irf[pc].size() != 0 && rready_irf[pc][0] <= cycle_count - hold)
      void'(rready_irf[pc].pop_front());
  endfunction

  // A read holds its issued-read fifo entry for RL + 3 cycles from its column command. At each
  // fill during the hold, a read that owns its slot and has waited past the cap is looked for.
  function automatic void rready_irf_check(int pc);
    bit promoted = 1'b0;
    rready_irf_trim(pc);
    if (!rready_holding || rready_irf[pc].size() < RREADY_IRF_DEPTH) return;
    rready_fills[pc]++;
    for (int i = 0; i < rready_pending[pc][0].size(); i++) begin
      rready_unit_t u = rready_units[rready_pending[pc][0][i]];
      if (u.slotted && u.ready_at + longint'(rready_cap) + longint'(RREADY_FRONT) <= cycle_count)
        promoted = 1'b1;
    end
    if (promoted) rready_fills_promoted[pc]++;
  endfunction

  function automatic void rready_watch();
    if (!rready_armed || dev_reset_n !== 1'b1) return;

    // handshakes
    if (axi.wvalid === 1'b1 && axi.wready === 1'b1 && rready_w_order.size() != 0) begin
      int index = rready_w_order.pop_front();
      int pc = rready_units[index].pc;
      rready_units[index].ready_at = cycle_count;
      if (rready_pending[pc][1].size() == 0) rready_head_since[pc] = cycle_count;
      rready_pending[pc][1].push_back(index);
    end
    if (axi.arvalid === 1'b1 && axi.arready === 1'b1 && rready_ar_first.size() != 0) begin
      int first = rready_ar_first.pop_front();
      int count = rready_ar_count.pop_front();
      for (int i = first; i < first + count; i++) begin
        int pc = rready_units[i].pc;
        rready_units[i].ready_at = cycle_count;
        if (rready_holding && !rready_front_full) begin
          if (rready_slots[pc] < RREADY_SLOTS) begin
            rready_slots[pc]++;
            rready_units[i].slotted = 1'b1;
          end else rready_front_full = 1'b1;
        end
        rready_pending[pc][0].push_back(i);
      end
    end

    // phy commands
    for (int pc = 0; pc < 2; pc++) begin
      if (row_valid[pc] === 1'b1) begin
        logic [3:0] kind = row_type[pc*4+:4];
        int bank = int'({row_bg[pc*2+:2], row_ba[pc*2+:2]});
        case (kind)
          PHC_ROW_ACT: rready_open_row[pc][bank] = int'(row_addr[pc*15+:15]);
          PHC_ROW_PRE: rready_open_row[pc][bank] = -1;
          PHC_ROW_PREA: for (int b = 0; b < 16; b++) rready_open_row[pc][b] = -1;
          PHC_ROW_REFAB, PHC_ROW_REFPB: rready_refs[pc].push_back(cycle_count);
          default: ;
        endcase
      end
      if (col_valid[pc] === 1'b1) begin
        logic [1:0] kind = col_type[pc*2+:2];
        int bank = int'({col_bg[pc*2+:2], col_ba[pc*2+:2]});
        rready_column(pc, kind == PHC_COL_WR || kind == PHC_COL_WRA, bank,
                      int'(col_addr[pc*4+:4]));
        if (kind == PHC_COL_RDA || kind == PHC_COL_WRA) rready_open_row[pc][bank] = -1;
      end
      rready_irf_check(pc);
      rready_head_check(pc);
    end
  endfunction

  function automatic void rready_arm();
    rready_units.delete();
    foreach (rready_pending[pc, w]) rready_pending[pc][w].delete();
    foreach (rready_open_row[pc, b]) rready_open_row[pc][b] = -1;
    foreach (rready_refs[pc]) rready_refs[pc].delete();
    foreach (rready_irf[pc]) rready_irf[pc].delete();
    rready_head_since = '{0, 0};
    rready_last_read_col = '{SCHED_NONE, SCHED_NONE};
    rready_slots = '{0, 0};
    rready_fills = '{0, 0};
    rready_fills_promoted = '{0, 0};
    rready_front_full = 1'b0;
    rready_w_order.delete();
    rready_ar_first.delete();
    rready_ar_count.delete();
    rready_busy_write.delete();
    rready_busy_read.delete();
    rready_writes.delete();
    rready_worst_wait = 0;
    rready_worst_bound = 0;
    rready_least_slack = NEVER;
    rready_heads = 0;
    rready_armed = 1'b1;
  endfunction

  // mapping mode 0 with the hash masks at zero
  function automatic rready_unit_t rready_place(bit write, bit [31:0] addr);
    rready_unit_t u;
    u.pc = int'(addr[6]);
    u.bank = int'({addr[8:7], addr[14:13]});
    u.row = int'(addr[29:15]);
    u.col = int'(addr[12:9]);
    u.write = write;
    u.slotted = 1'b0;
    u.unit = addr[29:6];
    u.ready_at = SCHED_NONE;
    u.col_at = SCHED_NONE;
    u.flagged = 1'b0;
    return u;
  endfunction

  // No two pending units of one direction share a unit, so that a column command names its own.
  function automatic bit rready_free(bit write, bit [31:0] addr, int beats);
    for (int i = 0; i < beats; i++) begin
      bit [23:0] unit = addr[29:6] + 24'(i);
      if (write && rready_busy_write.exists(unit)) return 1'b0;
      if (!write && rready_busy_read.exists(unit)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void rready_send(bit write, bit [7:0] id, bit [31:0] addr, int beats);
    phc_axi_burst burst = new;
    burst.init(write, id, addr & ~32'h3f, beats, 3'd6, BURST_INCR);
    if (!write) begin
      rready_ar_first.push_back(rready_units.size());
      rready_ar_count.push_back(beats);
    end
    for (int i = 0; i < beats; i++) begin
      rready_unit_t u = rready_place(write, burst.beat_addr(i));
      if (write) begin
        rready_w_order.push_back(rready_units.size());
        rready_busy_write[u.unit] = 1;
        if (percent(25)) burst.strb[i] &= {$urandom, $urandom};
      end else rready_busy_read[u.unit] = 1;
      rready_units.push_back(u);
    end
    if (write) begin
      rready_writes.push_back(burst);
      master.queue_write(burst);
    end else master.queue_read(burst);
  endfunction

  // bursts of one to four units inside a 4 KB page of the test's windows
  task automatic rready_traffic(bit write, longint stop_at);
    while (cycle_count < stop_at) begin
      int pending = write ? master.aw_queue.size() : master.ar_queue.size();
      if (pending < 2) begin
        bit [31:0] addr = traffic.pick_address() & ~32'h3f;
        int room = int'((32'h1000 - (addr & 32'hfff)) >> 6);
        int beats = $urandom_range(4, 1);
        if (beats > room) beats = room;
        if (rready_free(write, addr, beats))
          rready_send(write, 8'($urandom_range(RREADY_IDS - 1)), addr, beats);
      end
      repeat ($urandom_range(2) + 1) @(posedge clk);
    end
  endtask

  // A full slot's worth of row hits on PC0 and then on PC1, over the four bank groups. The units
  // arrive faster than their reads can issue, so the later ones wait in the queue while the fifo
  // fills.
  task automatic rready_read_burst();
    int row = $urandom_range(20000, 1000);
    int ba = $urandom_range(3);
    for (int pc = 0; pc < 2; pc++)
      for (int i = 0; i < RREADY_SLOTS; i++)
        rready_send(1'b0, 8'(i % RREADY_IDS), mode0_addr(pc, i % 4, ba, row, (i / 4) % 16), 1);
  endtask

  // An RL of 63 keeps more reads in flight than the fifo holds, and a MIN_BATCH of 63 keeps the
  // read batch going past the fill although the writes are promoted.
  task automatic rready_config(int refresh_mode, int cap, int min_batch, int read_latency);
    bit [31:0] value;
    if (refresh_mode >= 0) begin
      phc_dev_pkg::phc_timing_t t = sched_table();
      t.rl  = read_latency;
      t.rtw = t.rl + 3 - t.wl;
      program_table(int'(point), t);
      set_refresh(refresh_mode, 1, 8, 4, 1, 6, 1);
      dev_refresh_cfg(refresh_mode, 8);
      sched_batching(int'(PHC_CFG_RST_WM_HIGH), int'(PHC_CFG_RST_WM_LOW), min_batch, cap);
    end
    apb_read(PHC_R_SCH_WM, value);
    rready_min_batch = int'(value[21:16]);
    apb_read(PHC_R_SCH_AGE, value);
    rready_cap = int'(value[11:0]);
    apb_read(PHC_R_REF_CTRL, value);
    rready_all_bank = value[1:0] == PHC_REF_ALL_BANK;
  endtask

  task automatic rready_run(string label, bit promoted, int refresh_mode = -1, int cap = 0,
                            int min_batch = 0, int read_latency = 0);
    longint hold_start;
    longint rise;
    longint done_at;
    int write_stop;
    int late_b = 0;
    longint longest_b = 0;
    int read_units = 0;

    traffic.random_windows(4, 32'h1_0000);
    backpressure(0, 100);
    rready_config(refresh_mode, cap, min_batch, read_latency);

    // Writes stop twice the write wait bound before RREADY rises, so that each can have its B first.
    write_stop = 2 * rready_write_bound(4) + rready_cap;
    $display("%s: RL %0d, cap %0d, MIN_BATCH %0d, %s refresh, write bound %0d with two claims",
             label, sched_table().rl, rready_cap, rready_min_batch,
             rready_all_bank ? "all-bank" : "per-bank", rready_write_bound(2));

    // RREADY low, then traffic
    rready_arm();
    master.r_hold = 1'b1;
    @(posedge clk);
    hold_start = cycle_count;
    rready_holding = 1'b1;
    if (promoted) rready_read_burst();
    fork
      rready_traffic(1'b1, hold_start + longint'(RREADY_HOLD) - longint'(write_stop));
      rready_traffic(1'b0, hold_start + longint'(RREADY_HOLD));
    join
    while (cycle_count < hold_start + longint'(RREADY_HOLD)) @(posedge clk);
    rise = cycle_count;
    rready_holding = 1'b0;

    // B of every write, and every read that owns its slot issued
    foreach (rready_writes[i]) begin
      phc_axi_burst burst = rready_writes[i];
      if (burst.b_time >= rise) late_b++;
      else if (burst.b_time - burst.hs_time > longest_b) longest_b = burst.b_time - burst.hs_time;
    end
    $display("%s: %0d write bursts, longest AW to B %0d cycles", label, rready_writes.size(),
             longest_b);
    check(late_b == 0, $sformatf("%s: %0d of %0d writes without B when RREADY rose at %0d", label,
                                 late_b, rready_writes.size(), rise));
    for (int pc = 0; pc < 2; pc++) begin
      int unissued = 0;
      int waiting = 0;
      for (int i = 0; i < rready_pending[pc][0].size(); i++) begin
        if (rready_units[rready_pending[pc][0][i]].slotted) unissued++;
        else waiting++;
      end
      $display(
          "%s: PC%0d %0d slots taken, last read column at %0d, %0d reads waiting for a slot, fifo full in %0d cycles, %0d of them with a read past the cap queued",
          label, pc, rready_slots[pc], rready_last_read_col[pc], waiting, rready_fills[pc],
          rready_fills_promoted[pc]);
      check(unissued == 0, $sformatf(
            "%s: PC%0d %0d reads with a slot not issued when RREADY rose at %0d", label, pc,
            unissued, rise));
      if (promoted)
        check(rready_fills_promoted[pc] != 0, $sformatf(
              "%s: PC%0d the issued-read fifo never filled with a read past the cap queued (%0d full cycles)",
              label, pc, rready_fills[pc]));
    end

    check(rready_front_full, $sformatf(
          "%s: the slots never ran out with RREADY low (%0d and %0d taken)", label,
          rready_slots[0], rready_slots[1]));

    // RREADY high, every read returns
    master.r_hold = 1'b0;
    while ((master.busy() || rready_pending[0][0].size() + rready_pending[0][1].size() +
            rready_pending[1][0].size() + rready_pending[1][1].size() != 0) &&
           cycle_count < rise + longint'(RREADY_DRAIN))
      @(posedge clk);
    done_at = cycle_count;
    rready_armed = 1'b0;

    foreach (rready_units[i]) if (!rready_units[i].write) read_units++;
    check(!master.busy(), $sformatf("%s: %0d bursts still open %0d cycles after RREADY rose",
                                    label, sb.outstanding(), RREADY_DRAIN));
    check(rready_pending[0][0].size() + rready_pending[0][1].size() +
          rready_pending[1][0].size() + rready_pending[1][1].size() == 0, $sformatf(
          "%s: units without a column command at the end (PC0 %0d reads %0d writes, PC1 %0d reads %0d writes)",
          label,
          rready_pending[0][0].size(),
          rready_pending[0][1].size(),
          rready_pending[1][0].size(),
          rready_pending[1][1].size()
          ));
    $display("%s: RREADY low from %0d to %0d, %0d write units, %0d read units, all done at %0d",
             label, hold_start, rise, rready_units.size() - read_units, read_units, done_at);
    $display("%s: %0d oldest writes, longest wait %0d cycles against bound %0d, least slack %0d",
             label, rready_heads, rready_worst_wait, rready_worst_bound, rready_least_slack);
  endtask

  task automatic test_rready_low_writes();
    rready_run("rready_low_writes", 1'b0);
  endtask

  task automatic test_rready_low_promoted_allbank();
    rready_run("rready_low_promoted_allbank", 1'b1, int'(PHC_REF_ALL_BANK), 8, 63, 63);
  endtask

  task automatic test_rready_low_promoted_perbank();
    rready_run("rready_low_promoted_perbank", 1'b1, int'(PHC_REF_PER_BANK), 8, 63, 63);
  endtask

  task automatic rready_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "rready_low_writes": fork test_rready_low_writes(); join
      "rready_low_promoted_allbank": fork test_rready_low_promoted_allbank(); join
      "rready_low_promoted_perbank": fork test_rready_low_promoted_perbank(); join
      default: found = 1'b0;
    endcase
  endtask
