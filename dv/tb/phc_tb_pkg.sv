// classes share the package file
/* verilator lint_off DECLFILENAME */
package phc_tb_pkg;

  localparam longint NEVER = 64'sh7fff_ffff_ffff_ffff;
  localparam bit [1:0] BURST_FIXED = 2'd0;
  localparam bit [1:0] BURST_INCR = 2'd1;
  localparam bit [1:0] BURST_WRAP = 2'd2;
  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_DECERR = 2'd3;
  localparam int MESSAGE_LIMIT = 40;

  longint cycle_count;
  int message_count;

  function automatic void report_error(string text);
    if (message_count < MESSAGE_LIMIT) $display("[%0d] ERROR %s", cycle_count, text);
    else if (message_count == MESSAGE_LIMIT)
      $display("[%0d] ERROR further messages suppressed", cycle_count);
    message_count++;
  endfunction

  function automatic bit [511:0] random_data();
    bit [511:0] value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit percent(int chance);
    return $urandom_range(99) < chance;
  endfunction

  class phc_axi_burst;
    rand bit write;
    rand bit [7:0] id;
    bit [31:0] addr;
    int beats;
    rand bit [2:0] size;
    rand bit [1:0] kind;
    bit [511:0] data[];
    bit [63:0] strb[];
    bit decerr;
    longint hs_time = -1;
    longint b_time = NEVER;
    longint first_r_time = -1;
    int beats_done;
    int w_sent;
    bit hs_done;
    bit done;
    bit bad;

    function void init(bit is_write, bit [7:0] burst_id, bit [31:0] start, int length,
                       bit [2:0] beat_size, bit [1:0] burst_kind);
      write = is_write;
      id = burst_id;
      addr = start;
      beats = length;
      size = beat_size;
      kind = burst_kind;
      decerr = (start[31:30] != 2'b00);
      if (write) begin
        data = new[beats];
        strb = new[beats];
        for (int i = 0; i < beats; i++) begin
          data[i] = random_data();
          strb[i] = lane_mask(i);
        end
      end
    endfunction

    function bit [31:0] beat_addr(int beat);
      bit [31:0] bytes = 32'd1 << size;
      bit [31:0] aligned = addr & ~(bytes - 1);
      bit [31:0] span;
      bit [31:0] lower;
      case (kind)
        BURST_FIXED: return addr;
        BURST_WRAP: begin
          span  = bytes * beats;
          lower = addr & ~(span - 1);
          return lower + ((addr - lower + beat * bytes) & (span - 1));
        end
        default: return (beat == 0) ? addr : aligned + beat * bytes;
      endcase
    endfunction

    function bit [63:0] lane_mask(int beat);
      bit [31:0] a = beat_addr(beat);
      int bytes = 1 << size;
      int low = int'(a[5:0]);
      int high = (low & ~(bytes - 1)) + bytes - 1;
      bit [63:0] mask = '0;
      for (int j = low; j <= high; j++) mask[j] = 1'b1;
      return mask;
    endfunction

    function bit [23:0] unit_of(int beat);
      bit [31:0] a = beat_addr(beat);
      return a[29:6];
    endfunction

    function string describe();
      string name = "read";
      if (write) name = "write";
      return $sformatf(
          "%s id=%0d addr=%h len=%0d size=%0d burst=%0d", name, id, addr, beats, size, kind
      );
    endfunction
  endclass

  class phc_unit_history;
    bit [511:0] base_data;
    bit [63:0] base_known;
    phc_axi_burst record_burst[$];
    int record_beat[$];
  endclass

  // reference memory: writes are kept per unit in AW order, with their B time, until no open read can see them
  class phc_ref_mem;
    phc_unit_history history[bit [23:0]];
    phc_axi_burst open_reads[$];
    bit pattern_valid;
    bit map_mode;
    bit [14:0] hash_mask[5];

    function void clear();
      history.delete();
      open_reads.delete();
    endfunction

    // names the location whose fill pattern holds the word seen, within the same row
    function string locate_fill(bit [23:0] unit, int byte_index, bit [511:0] value);
      bit [14:0] row = unit[23:9];
      int word = byte_index / 4;
      bit [31:0] seen = value[word*32+:32];
      for (int pc = 0; pc < 2; pc++)
      for (int bank = 0; bank < 16; bank++)
      for (int col = 0; col < 16; col++)
      for (int beat = 0; beat < 2; beat++) begin
        bit [255:0] fill = phc_dev_pkg::unwritten_beat(pc, 4'(bank), row, 4'(col), beat[0]);
        for (int w = 0; w < 8; w++)
        if (fill[w*32+:32] == seen)
          return $sformatf(
              " (word is the fill of pc %0d bank %0d col %0d beat %0d word %0d)",
              pc,
              bank,
              col,
              beat,
              w
          );
      end
      return " (word matches no fill in this row)";
    endfunction

    // unwritten history hold the device model's fill pattern at the mapped location
    function bit [511:0] unwritten_unit(bit [23:0] unit);
      bit pc = unit[0];
      bit [1:0] bg = unit[2:1];
      bit [1:0] ba = map_mode ? unit[4:3] : unit[8:7];
      bit [3:0] col = map_mode ? unit[8:5] : unit[6:3];
      bit [14:0] row = unit[23:9];
      pc = pc ^ (^(row & hash_mask[0]));
      bg[0] = bg[0] ^ (^(row & hash_mask[1]));
      bg[1] = bg[1] ^ (^(row & hash_mask[2]));
      ba[0] = ba[0] ^ (^(row & hash_mask[3]));
      ba[1] = ba[1] ^ (^(row & hash_mask[4]));
      return {
        phc_dev_pkg::unwritten_beat(int'(pc), {bg, ba}, row, col, 1'b1),
        phc_dev_pkg::unwritten_beat(int'(pc), {bg, ba}, row, col, 1'b0)
      };
    endfunction

    function longint horizon();
      return (open_reads.size() != 0) ? open_reads[0].hs_time : cycle_count;
    endfunction

    function void compact(phc_unit_history entry);
      longint limit = horizon();
      while (entry.record_burst.size() != 0 && entry.record_burst[0].b_time < limit) begin
        phc_axi_burst burst = entry.record_burst.pop_front();
        int beat = entry.record_beat.pop_front();
        for (int j = 0; j < 64; j++) begin
          if (burst.strb[beat][j]) begin
            entry.base_data[j*8+:8] = burst.data[beat][j*8+:8];
            entry.base_known[j] = 1'b1;
          end
        end
      end
    endfunction

    function void add_write(phc_axi_burst burst);
      if (burst.decerr) return;
      for (int i = 0; i < burst.beats; i++) begin
        bit [23:0] unit = burst.unit_of(i);
        phc_unit_history entry;
        if (!history.exists(unit)) begin
          entry = new;
          if (pattern_valid) begin
            entry.base_data  = unwritten_unit(unit);
            entry.base_known = '1;
          end
          history[unit] = entry;
        end
        entry = history[unit];
        compact(entry);
        entry.record_burst.push_back(burst);
        entry.record_beat.push_back(i);
      end
    endfunction

    function void open_read(phc_axi_burst burst);
      open_reads.push_back(burst);
    endfunction

    function void close_read();
      while (open_reads.size() != 0 && open_reads[0].done) void'(open_reads.pop_front());
    endfunction

    // a byte may return the newest write completed before the AR handshake, or any write overlapping the read
    function bit check_beat(phc_axi_burst read, int beat, bit [511:0] value, output string text);
      bit [63:0] lanes = read.lane_mask(beat);
      bit [23:0] unit = read.unit_of(beat);
      phc_unit_history entry;
      text = "";
      if (!history.exists(unit)) begin
        bit [511:0] fill;
        if (!pattern_valid) return 1'b1;
        fill = unwritten_unit(unit);
        for (int j = 0; j < 64; j++) begin
          if (lanes[j] && fill[j*8+:8] != value[j*8+:8]) begin
            text = $sformatf(
                "unwritten unit %h byte %0d: seen %h, expected fill %h%s",
                unit,
                j,
                value[j*8+:8],
                fill[j*8+:8],
                locate_fill(
                    unit, j, value
                )
            );
            return 1'b0;
          end
        end
        return 1'b1;
      end
      entry = history[unit];
      for (int j = 0; j < 64; j++) begin
        bit match = 1'b0;
        bit committed = 1'b0;
        bit [7:0] seen = value[j*8+:8];
        bit [7:0] expected = 8'h00;
        if (!lanes[j]) continue;
        for (int k = entry.record_burst.size() - 1; k >= 0; k--) begin
          phc_axi_burst write = entry.record_burst[k];
          int wbeat = entry.record_beat[k];
          if (!write.strb[wbeat][j]) continue;
          if (write.data[wbeat][j*8+:8] == seen) match = 1'b1;
          if (write.b_time < read.hs_time) begin
            committed = 1'b1;
            expected  = write.data[wbeat][j*8+:8];
            break;
          end
        end
        if (!committed) begin
          if (!entry.base_known[j]) match = 1'b1;
          else if (entry.base_data[j*8+:8] == seen) match = 1'b1;
          expected = entry.base_data[j*8+:8];
        end
        if (!match) begin
          text = $sformatf(
              "unit %h byte %0d: seen %h, expected %h (%0d overlapping writes)",
              unit,
              j,
              seen,
              expected,
              entry.record_burst.size()
          );
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

  class phc_stats;
    int latency[$];
    longint r_beats;
    longint b_count;

    function void clear_latency();
      latency.delete();
    endfunction

    function int percentile(int pct);
      int sorted[$];
      int index;
      if (latency.size() == 0) return -1;
      sorted = latency;
      sorted.sort();
      index = (sorted.size() * pct + 99) / 100 - 1;
      if (index < 0) index = 0;
      return sorted[index];
    endfunction

    function real mean();
      longint total = 0;
      if (latency.size() == 0) return 0.0;
      foreach (latency[i]) total += longint'(latency[i]);
      return real'(total) / real'(latency.size());
    endfunction
  endclass

  class phc_scoreboard;
    phc_ref_mem mem;
    phc_stats stats;
    phc_axi_burst read_queue[256][$];
    phc_axi_burst write_queue[$];
    int reads_open;
    int passed;
    int failed;

    function new();
      mem   = new;
      stats = new;
    endfunction

    function void clear();
      foreach (read_queue[i]) read_queue[i].delete();
      write_queue.delete();
      reads_open = 0;
      mem.clear();
    endfunction

    function int outstanding();
      return reads_open + write_queue.size();
    endfunction

    function void check(bit ok, string text);
      if (ok) passed++;
      else begin
        failed++;
        report_error(text);
      end
    endfunction

    function void write_accepted(phc_axi_burst burst);
      burst.hs_time = cycle_count;
      burst.hs_done = 1'b1;
      write_queue.push_back(burst);
      mem.add_write(burst);
    endfunction

    function void read_accepted(phc_axi_burst burst);
      burst.hs_time = cycle_count;
      burst.hs_done = 1'b1;
      read_queue[burst.id].push_back(burst);
      mem.open_read(burst);
      reads_open++;
    endfunction

    function void read_beat(bit [7:0] id, bit [511:0] data, bit [1:0] resp, bit last);
      phc_axi_burst burst;
      int beat;
      string text;
      if (read_queue[id].size() == 0) begin
        failed++;
        report_error($sformatf("R beat with id %0d and no read outstanding", id));
        return;
      end
      burst = read_queue[id][0];
      beat  = burst.beats_done;
      stats.r_beats++;
      if (beat == 0) begin
        burst.first_r_time = cycle_count;
        stats.latency.push_back(int'(cycle_count - burst.hs_time));
      end
      if (!burst.bad) begin
        if (last != (beat == burst.beats - 1)) begin
          burst.bad = 1'b1;
          report_error($sformatf("RLAST %0d on beat %0d of %s", last, beat, burst.describe()));
        end else if (burst.decerr && (resp != RESP_DECERR || data != '0)) begin
          burst.bad = 1'b1;
          report_error($sformatf(
                       "beat %0d of %s: resp %0d data %s, expected DECERR and zero data",
                       beat,
                       burst.describe(),
                       resp,
                       (data == '0) ? "zero" : "nonzero"
                       ));
        end else if (!burst.decerr && resp != RESP_OKAY) begin
          burst.bad = 1'b1;
          report_error($sformatf(
                       "beat %0d of %s: resp %0d, expected OKAY", beat, burst.describe(), resp));
        end else if (!burst.decerr && !mem.check_beat(burst, beat, data, text)) begin
          burst.bad = 1'b1;
          report_error($sformatf(
                       "beat %0d of %s (AR at %0d): %s", beat, burst.describe(), burst.hs_time, text
                       ));
        end
      end
      burst.beats_done++;
      if (last && burst.beats_done != burst.beats) begin
        burst.bad = 1'b1;
        report_error($sformatf(
                     "early RLAST after %0d beats of %s", burst.beats_done, burst.describe()));
        burst.beats_done = burst.beats;
      end
      if (burst.beats_done == burst.beats) begin
        void'(read_queue[id].pop_front());
        burst.done = 1'b1;
        reads_open--;
        mem.close_read();
        if (burst.bad) failed++;
        else passed++;
      end
    endfunction

    function void write_response(bit [7:0] id, bit [1:0] resp);
      phc_axi_burst burst;
      bit [1:0] expected;
      if (write_queue.size() == 0) begin
        failed++;
        report_error($sformatf("B with id %0d and no write outstanding", id));
        return;
      end
      burst = write_queue.pop_front();
      expected = burst.decerr ? RESP_DECERR : RESP_OKAY;
      burst.b_time = cycle_count;
      burst.done = 1'b1;
      stats.b_count++;
      if (id != burst.id || resp != expected) begin
        failed++;
        report_error($sformatf(
                     "B id %0d resp %0d, expected id %0d resp %0d for %s",
                     id,
                     resp,
                     burst.id,
                     expected,
                     burst.describe()
                     ));
      end else if (burst.w_sent != burst.beats) begin
        failed++;
        report_error(
            $sformatf(
            "B after %0d of %0d W beats for %s", burst.w_sent, burst.beats, burst.describe()));
      end else passed++;
    endfunction
  endclass

  class phc_axi_master;
    virtual phc_axi_if vif;
    phc_scoreboard sb;
    phc_axi_burst aw_queue[$];
    phc_axi_burst w_queue[$];
    phc_axi_burst ar_queue[$];
    int aw_gap_pct;
    int w_gap_pct;
    int ar_gap_pct;
    int rready_pct = 100;
    int bready_pct = 100;
    bit r_hold;
    bit b_hold;
    bit w_ahead = 1'b1;
    bit redrive;
    bit in_reset;
    bit progress;
    longint ar_handshakes;
    longint aw_handshakes;
    longint w_handshakes;
    longint w_stall_cycles;
    bit r_stalled;
    bit [7:0] r_id_held;
    bit [511:0] r_data_held;
    bit [1:0] r_resp_held;
    bit r_last_held;
    bit b_stalled;
    bit [7:0] b_id_held;
    bit [1:0] b_resp_held;

    function new(virtual phc_axi_if axi, phc_scoreboard board);
      vif = axi;
      sb  = board;
    endfunction

    function void queue_write(phc_axi_burst burst);
      aw_queue.push_back(burst);
      w_queue.push_back(burst);
    endfunction

    function void queue_read(phc_axi_burst burst);
      ar_queue.push_back(burst);
    endfunction

    function bit busy();
      return aw_queue.size() != 0 || w_queue.size() != 0 || ar_queue.size() != 0 || sb.outstanding() != 0;
    endfunction

    function int pending();
      return aw_queue.size() + ar_queue.size();
    endfunction

    // The master is reset with the block, so it drops every burst it holds, accepted or not.
    // Bursts queued while the reset is held go out after its release.
    function void reset_drop();
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      r_stalled = 1'b0;
      b_stalled = 1'b0;
      redrive   = 1'b1;
    endfunction

    task drive_idle();
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b0;
      vif.bready  <= 1'b0;
      vif.awid    <= '0;
      vif.awaddr  <= '0;
      vif.awlen   <= '0;
      vif.awsize  <= '0;
      vif.awburst <= '0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.wlast   <= 1'b0;
      vif.arid    <= '0;
      vif.araddr  <= '0;
      vif.arlen   <= '0;
      vif.arsize  <= '0;
      vif.arburst <= '0;
    endtask

    task tick();
      phc_axi_burst burst;
      progress = 1'b0;

      // valids low while in reset
      if (in_reset) begin
        r_stalled   = 1'b0;
        b_stalled   = 1'b0;
        redrive     = 1'b1;
        vif.awvalid <= 1'b0;
        vif.wvalid  <= 1'b0;
        vif.arvalid <= 1'b0;
        vif.rready  <= 1'b0;
        vif.bready  <= 1'b0;
        return;
      end

      // slave channel stability
      if (r_stalled && (!vif.rvalid || vif.rid != r_id_held || vif.rdata != r_data_held || vif.rresp != r_resp_held ||
                        vif.rlast != r_last_held)) begin
        sb.failed++;
        report_error("R channel changed while RVALID was stalled");
      end
      if (b_stalled && (!vif.bvalid || vif.bid != b_id_held || vif.bresp != b_resp_held)) begin
        sb.failed++;
        report_error("B channel changed while BVALID was stalled");
      end
      r_stalled   = vif.rvalid && !vif.rready;
      r_id_held   = vif.rid;
      r_data_held = vif.rdata;
      r_resp_held = vif.rresp;
      r_last_held = vif.rlast;
      b_stalled   = vif.bvalid && !vif.bready;
      b_id_held   = vif.bid;
      b_resp_held = vif.bresp;

      // sample handshakes
      if (vif.awvalid && vif.awready) begin
        burst = aw_queue.pop_front();
        sb.write_accepted(burst);
        aw_handshakes++;
        progress = 1'b1;
      end
      if (vif.wvalid && vif.wready) begin
        burst = w_queue[0];
        if (!burst.hs_done) begin
          sb.failed++;
          report_error($sformatf("W beat accepted before its AW for %s", burst.describe()));
        end
        burst.w_sent++;
        if (burst.w_sent == burst.beats) void'(w_queue.pop_front());
        w_handshakes++;
        progress = 1'b1;
      end else if (vif.wvalid) w_stall_cycles++;
      if (vif.arvalid && vif.arready) begin
        burst = ar_queue.pop_front();
        sb.read_accepted(burst);
        ar_handshakes++;
        progress = 1'b1;
      end
      if (vif.rvalid && vif.rready) begin
        sb.read_beat(vif.rid, vif.rdata, vif.rresp, vif.rlast);
        progress = 1'b1;
      end
      if (vif.bvalid && vif.bready) begin
        sb.write_response(vif.bid, vif.bresp);
        progress = 1'b1;
      end

      // write address
      if (!vif.awvalid || vif.awready || redrive) begin
        if (aw_queue.size() != 0 && !percent(aw_gap_pct)) begin
          burst = aw_queue[0];
          vif.awvalid <= 1'b1;
          vif.awid <= burst.id;
          vif.awaddr <= burst.addr;
          vif.awlen <= 8'(burst.beats - 1);
          vif.awsize <= burst.size;
          vif.awburst <= burst.kind;
        end else vif.awvalid <= 1'b0;
      end

      // write data
      if (!vif.wvalid || vif.wready || redrive) begin
        if (w_queue.size() != 0 && (w_ahead || w_queue[0].hs_done) && !percent(w_gap_pct)) begin
          burst = w_queue[0];
          vif.wvalid <= 1'b1;
          vif.wdata  <= burst.data[burst.w_sent];
          vif.wstrb  <= burst.strb[burst.w_sent];
          vif.wlast  <= (burst.w_sent == burst.beats - 1);
        end else vif.wvalid <= 1'b0;
      end

      // read address
      if (!vif.arvalid || vif.arready || redrive) begin
        if (ar_queue.size() != 0 && !percent(ar_gap_pct)) begin
          burst = ar_queue[0];
          vif.arvalid <= 1'b1;
          vif.arid <= burst.id;
          vif.araddr <= burst.addr;
          vif.arlen <= 8'(burst.beats - 1);
          vif.arsize <= burst.size;
          vif.arburst <= burst.kind;
        end else vif.arvalid <= 1'b0;
      end

      redrive = 1'b0;

      // response backpressure
      vif.rready <= !r_hold && percent(rready_pct);
      vif.bready <= !b_hold && percent(bready_pct);
    endtask
  endclass

  typedef class phc_random_burst;

  localparam bit [1:0] REGION_WINDOW = 2'd0;
  localparam bit [1:0] REGION_HOT = 2'd1;
  localparam bit [1:0] REGION_WHOLE = 2'd2;
  localparam bit [1:0] REGION_ABOVE = 2'd3;
  localparam bit [1:0] LENGTH_SHORT = 2'd0;
  localparam bit [1:0] LENGTH_MEDIUM = 2'd1;
  localparam bit [1:0] LENGTH_LONG = 2'd2;
  localparam int WINDOW_LIMIT = 8;
  localparam int HOT_ROWS = 4;
  localparam int DRAW_ATTEMPTS = 32;

  // bursts drawn and solved by every mix of the test
  longint bursts_made;
  longint bursts_solved;
  longint bursts_redrawn;

  // traffic mix of a test: dist weights, address windows and hot rows
  class phc_traffic;
    int write_weight = 50;
    int read_weight = 50;
    int incr_weight = 75;
    int wrap_weight = 15;
    int fixed_weight = 10;
    int full_weight = 75;
    int narrow_weight = 25;
    int short_weight = 92;
    int medium_weight = 0;
    int long_weight = 8;
    int aligned_weight = 80;
    int unaligned_weight = 20;
    int window_weight = 100;
    int hot_weight = 0;
    int whole_weight = 0;
    int decerr_weight = 0;
    int page_end_weight = 0;
    int partial_pct = 25;
    int id_first;
    int id_count = 16;
    int window_count;
    bit [31:0] window_base[WINDOW_LIMIT];
    bit [31:0] window_size[WINDOW_LIMIT];
    bit [14:0] hot_row[HOT_ROWS];
    bit [8:0] hot_unit_mask = 9'h1ff;
    int pool_size = 64;
    int made;
    int solved;
    phc_random_burst pool[$];
    int pool_key;

    function new();
      random_hot_rows();
    endfunction

    function void clear_windows();
      window_count = 0;
    endfunction

    // a window past 64 KB is taken as adjacent 64 KB windows
    function void add_window(bit [31:0] base, bit [31:0] size);
      if ((size & (size - 1)) != 0 || (base & (size - 1)) != 0)
        $fatal(1, "traffic window %h of %h bytes is not aligned to its power-of-two size", base, size);
      for (bit [31:0] start = base; start - base < size; start += 32'h1_0000) begin
        if (window_count == WINDOW_LIMIT) $fatal(1, "more than %0d traffic windows", WINDOW_LIMIT);
        window_base[window_count] = start;
        window_size[window_count] = (size < 32'h1_0000) ? size : 32'h1_0000;
        window_count++;
      end
    endfunction

    function void random_windows(int count, bit [31:0] size);
      clear_windows();
      for (int i = 0; i < count; i++) add_window(($urandom & 32'h3fff_ffff) & ~(size - 1), size);
    endfunction

    function void random_hot_rows();
      foreach (hot_row[i]) hot_row[i] = 15'($urandom);
    endfunction

    function bit [31:0] pick_address();
      int w = $urandom_range(window_count - 1);
      return window_base[w] + ($urandom % window_size[w]);
    endfunction

    function int mix_key();
      int key = 0;
      int knobs[] = '{write_weight, read_weight, incr_weight, wrap_weight, fixed_weight, full_weight,
                      narrow_weight, short_weight, medium_weight, long_weight, aligned_weight,
                      unaligned_weight, window_weight, hot_weight, whole_weight, decerr_weight,
                      page_end_weight, id_first, id_count, window_count, int'(hot_unit_mask)};
      foreach (knobs[i]) key = key * 31 + knobs[i];
      for (int i = 0; i < window_count; i++) key = key * 31 + int'(window_base[i] ^ window_size[i]);
      foreach (hot_row[i]) key = key * 31 + int'(hot_row[i]);
      return key;
    endfunction

    // Once pool_size bursts of the current mix have been solved, a burst of the mix replays one of
    // them, picked at random, with new payload, because every randomize() call costs tens of
    // milliseconds. A pool_size of zero solves every burst.
    function phc_random_burst draw();
      phc_random_burst burst = new(this);
      int key = mix_key();
      int attempts = 0;
      if (key != pool_key) begin
        pool.delete();
        pool_key = key;
      end
      made++;
      bursts_made++;
      if (pool_size != 0 && pool.size() >= pool_size) begin
        burst.replay(pool[$urandom_range(pool.size() - 1)]);
        return burst;
      end

      // Every dist value is fixed before the solver runs, so a pick with no legal burst in any
      // window is drawn again. A full-size INCR of 17 beats or more fits no window in the last
      // 1 KB of its page, for example.
      while (burst.randomize() == 0) begin
        attempts++;
        if (attempts == DRAW_ATTEMPTS)
          $fatal(1, "traffic: randomize() found no burst in %0d attempts", DRAW_ATTEMPTS);
        bursts_redrawn++;
      end
      solved++;
      bursts_solved++;
      if (pool_size != 0) pool.push_back(burst);
      return burst;
    endfunction

    // The direction weights are overridden instead of adding an inline constraint, because Verilator
    // fixes a dist value before it solves, and the two would clash.
    function phc_random_burst draw_direction(bit is_write);
      int saved_write = write_weight;
      int saved_read = read_weight;
      phc_random_burst burst;
      write_weight = is_write ? 1 : 0;
      read_weight  = is_write ? 0 : 1;
      burst        = draw();
      write_weight = saved_write;
      read_weight  = saved_read;
      return burst;
    endfunction
  endclass

  // The start address and the length are put together after the solver from narrow fields, each
  // free over its own range, because Verilator's randomize() pays one solver round for every
  // random bit that a constraint overrules.
  class phc_random_burst extends phc_axi_burst;
    phc_traffic mix;
    rand bit [1:0] region;
    rand bit [2:0] window;
    rand bit [1:0] hot;
    rand bit [9:0] unit;
    rand bit [5:0] lane;
    rand bit [13:0] high;
    rand bit [1:0] top;
    rand bit [1:0] length_class;
    rand bit [1:0] short_length;
    rand bit [3:0] medium_length;
    rand bit [7:0] long_length;
    rand bit [3:0] fixed_length;
    rand bit [1:0] wrap_order;
    rand bit aligned;
    rand bit page_end;

    function new(phc_traffic traffic);
      mix = traffic;
    endfunction

    constraint direction {write dist {1'b1 := mix.write_weight, 1'b0 := mix.read_weight};}

    constraint id_range {
      32'(id) >= mix.id_first;
      32'(id) < mix.id_first + mix.id_count;
    }

    constraint burst_type {
      kind dist {BURST_INCR := mix.incr_weight, BURST_WRAP := mix.wrap_weight, BURST_FIXED := mix.fixed_weight};
    }

    constraint beat_size {size dist {3'd6 := mix.full_weight, [3'd0 : 3'd5] :/ mix.narrow_weight};}

    // Beats: 1 to 4, 5 to 16 or 17 to 256 for INCR, 1 to 16 for FIXED, 2, 4, 8 or 16 for WRAP. The
    // limits hold only for the length class drawn, because a limit on an unused field still costs
    // a solver round whenever its random bits break it.
    constraint length {
      length_class dist {
        LENGTH_SHORT := mix.short_weight,
        LENGTH_MEDIUM := mix.medium_weight,
        LENGTH_LONG := mix.long_weight
      };
      length_class == LENGTH_MEDIUM -> medium_length < 4'd12;
      length_class == LENGTH_LONG -> long_length < 8'd240;
    }

    // An INCR burst stays inside its 4 KB page, counted in beats from the aligned start. With
    // page_end it ends on the last beat of the page, which needs windows of at least 4 KB. The sums
    // stay below 8192, so they are 13 bits wide to keep the solver's shifters small.
    constraint page {
      page_end dist {1'b1 := mix.page_end_weight, 1'b0 := 100 - mix.page_end_weight};
      foreach (mix.window_base[i])
        (kind == BURST_INCR && region == REGION_WINDOW && 32'(window) == i && i < mix.window_count) ->
          ((length_class == LENGTH_SHORT) ? 13'(short_length) + 13'd1 :
           (length_class == LENGTH_MEDIUM) ? 13'(medium_length) + 13'd5 : 13'(long_length) + 13'd17) +
          ((13'(mix.window_base[i][11:0]) | 13'({unit[5:0], lane})) >> size) <= (13'd4096 >> size);
      (kind == BURST_INCR && (region != REGION_WINDOW || mix.window_count == 0)) ->
        ((length_class == LENGTH_SHORT) ? 13'(short_length) + 13'd1 :
         (length_class == LENGTH_MEDIUM) ? 13'(medium_length) + 13'd5 : 13'(long_length) + 13'd17) +
        (13'({unit[5:0], lane}) >> size) <= (13'd4096 >> size);
      (kind == BURST_INCR && page_end) ->
        ((length_class == LENGTH_SHORT) ? 13'(short_length) + 13'd1 :
         (length_class == LENGTH_MEDIUM) ? 13'(medium_length) + 13'd5 : 13'(long_length) + 13'd17) +
        (13'({unit[5:0], lane}) >> size) == (13'd4096 >> size);
    }

    constraint alignment {aligned dist {1'b1 := mix.aligned_weight, 1'b0 := mix.unaligned_weight};}

    constraint address_region {
      region dist {
        REGION_WINDOW := mix.window_weight,
        REGION_HOT := mix.hot_weight,
        REGION_WHOLE := mix.whole_weight,
        REGION_ABOVE := mix.decerr_weight
      };
      region == REGION_ABOVE -> top != 2'b00;
    }

    // Window bases are aligned to their size, so the offset in the page is the base's plus the
    // unit's. A mix without windows takes its window share from the whole memory.
    constraint address_window {
      region == REGION_WINDOW && mix.window_count != 0 -> 32'(window) < mix.window_count;
      foreach (mix.window_base[i])
        (region == REGION_WINDOW && 32'(window) == i && i < mix.window_count) ->
          {32'(unit) << 6 < mix.window_size[i];}
    }

    constraint hot_rows {region == REGION_HOT -> (unit[8:0] & ~mix.hot_unit_mask) == 9'd0;}

    // No constraint names high or hot, so randomize() draws them outside the solver, and a replay
    // draws them afresh in the same way.
    function void replay(phc_random_burst source);
      write = source.write;
      id = source.id;
      size = source.size;
      kind = source.kind;
      region = source.region;
      window = source.window;
      hot = 2'($urandom);
      unit = source.unit;
      lane = source.lane;
      high = 14'($urandom);
      top = source.top;
      length_class = source.length_class;
      short_length = source.short_length;
      medium_length = source.medium_length;
      long_length = source.long_length;
      fixed_length = source.fixed_length;
      wrap_order = source.wrap_order;
      aligned = source.aligned;
      page_end = source.page_end;
      post_randomize();
    endfunction

    // payload after the solver, since Verilator mishandles array size constraints
    function void post_randomize();
      bit [15:0] offset = {unit, lane};
      case (region)
        REGION_WINDOW:
        addr = (mix.window_count == 0) ? {2'b00, high, offset} : mix.window_base[window] + 32'(offset);
        REGION_HOT: addr = {2'b00, mix.hot_row[hot], offset[14:0]};
        REGION_WHOLE: addr = {2'b00, high, offset};
        default: addr = {top, high, offset};
      endcase

      // clearing the lane bits below the size leaves the page rule intact
      if (kind == BURST_WRAP || aligned) addr = addr & ~((32'd1 << size) - 32'd1);
      case (kind)
        BURST_FIXED: beats = int'(fixed_length) + 1;
        BURST_WRAP: beats = 2 << wrap_order;
        default:
        case (length_class)
          LENGTH_SHORT: beats = int'(short_length) + 1;
          LENGTH_MEDIUM: beats = int'(medium_length) + 5;
          default: beats = int'(long_length) + 17;
        endcase
      endcase
      decerr = (addr[31:30] != 2'b00);
      data   = new[beats];
      strb   = new[beats];
      for (int i = 0; i < beats; i++) begin
        data[i] = random_data();
        strb[i] = lane_mask(i);
        if (write && percent(mix.partial_pct)) strb[i] &= {$urandom, $urandom};
      end
    endfunction
  endclass

  class phc_apb_driver;
    virtual phc_apb_if vif;
    int timeout = 2000;

    function new(virtual phc_apb_if apb);
      vif = apb;
    endfunction

    task drive_idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endtask

    task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                 output bit [31:0] rdata, output bit error, output bit timed_out);
      int waited = 0;
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= 3'b000;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!vif.pready && waited < timeout);
      timed_out = !vif.pready;
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
