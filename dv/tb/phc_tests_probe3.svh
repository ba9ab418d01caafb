  // register events against a clear in the same cycle, and per-id appends against the tail sent

  localparam longint PROBE3_LIMIT = 40_000;

  // event flags seen at each falling edge, so that a flag high at edge n acts at the next rising edge
  bit probe3_watch;
  longint probe3_edge;
  longint probe3_access_edge;
  bit [1:0] probe3_refpb[longint];
  bit [1:0] probe3_pullin[longint];

  always @(negedge clk) begin
    probe3_edge++;
    if (apb.psel && apb.penable) probe3_access_edge = probe3_edge;
    if (probe3_watch) begin
      probe3_refpb[probe3_edge] = u_dut.phc_ref_cnt_refpb;
      probe3_pullin[probe3_edge] = u_dut.phc_ref_cnt_pullin;
    end
  end

  function automatic int probe3_events(ref bit [1:0] flags[longint], input bit pc,
                                       longint from, longint to);
    int count = 0;
    for (longint n = from; n <= to; n++) if (flags.exists(n) && flags[n][pc]) count++;
    return count;
  endfunction

  // Counters are cleared by CNT_CTRL writes whose access phases follow each other every second cycle,
  // until a REFpb of PC0 lands in the cycle of a clear. That event must not be counted (Register map,
  // Counter registers). The REFPB and PULLIN counters of both pseudo-channels are then read at known
  // edges and compared with the events seen since the clear. The read data is taken before the rising
  // edge that ends the access, so it holds every event up to the falling edge before the access.
  task automatic probe3_cnt_clear_race();
    bit hit = 1'b0;
    longint clear_edge;
    longint waited = 0;
    bit [11:0] addr;
    bit [31:0] value;
    longint access_edge;
    int expected;

    backpressure(0, 100);
    wait_idle();
    probe3_refpb.delete();
    probe3_pullin.delete();
    probe3_watch = 1'b1;
    @(negedge clk);
    while (!hit && waited < PROBE3_LIMIT) begin
      regs_phase(1'b1, 1'b0, 1'b1, PHC_R_CNT_CTRL, 32'h1);
      @(negedge clk);
      regs_phase(1'b1, 1'b1, 1'b1, PHC_R_CNT_CTRL, 32'h1);
      #1;
      clear_edge = probe3_edge;
      hit = u_dut.phc_ref_cnt_refpb[0];
      @(negedge clk);
      waited += 2;
    end
    regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);
    check(hit, $sformatf("probe3_cnt_clear_race: no REFpb of PC0 met a clear in %0d cycles", waited));
    $display("probe3_cnt_clear_race: clear and REFpb of PC0 at edge %0d after %0d cycles", clear_edge,
             waited);

    for (int pc = 0; pc < 2; pc++) begin
      for (int k = 0; k < 2; k++) begin
        addr = 12'(32'(PHC_R_CNT_BASE) + 32'(PHC_R_CNT_STRIDE) * 32'(pc) +
                   (k == 0 ? 32'(PHC_R_CNT_REFPB) : 32'(PHC_R_CNT_PULLIN)));
        apb_read(addr, value);
        access_edge = probe3_access_edge;
        expected = k == 0 ? probe3_events(probe3_refpb, 1'(pc), clear_edge + 1, access_edge - 1) :
            probe3_events(probe3_pullin, 1'(pc), clear_edge + 1, access_edge - 1);
        check(value == 32'(expected), $sformatf(
              "probe3_cnt_clear_race: CNT%0d.%s reads %0d at edge %0d, %0d events after the clear at edge %0d",
              pc, k == 0 ? "REFPB" : "PULLIN", value, access_edge, expected, clear_edge));
      end
    end
    probe3_watch = 1'b0;
  endtask

  // An orphan beat on PC0 is placed at offsets around an ERR write of 1 to ORPHAN_PC0. A set in the
  // cycle of the clear, or later, leaves the bit set, and a set before it is cleared (Register map,
  // Control and status). The set cycle is taken from the register file's own set input, and the
  // offset that lands on the clear cycle must occur.
  task automatic probe3_err_clear_race();
    bit coincided = 1'b0;
    bit [31:0] value;
    bit ready;
    bit error;
    bit [31:0] unused;

    backpressure(0, 100);
    wait_idle();
    repeat (50) @(posedge clk);
    for (int offset = -3; offset <= 3; offset++) begin
      longint set_edge = -1;
      longint clear_edge = -1;
      bit expect_set;

      regs_put(PHC_R_ERR, 32'hf, 4'hf);
      regs_expect(PHC_R_ERR, 32'h0, $sformatf("probe3_err_clear_race offset %0d: ERR before", offset));
      @(negedge clk);

      // beat forced at edge 5, its set acts after edge 7, clear access phase at edge 7 + offset
      fork
        begin
          repeat (5) @(negedge clk);
          force rdata_valid = 2'b01;
          @(negedge clk);
          release rdata_valid;
        end
        begin
          repeat (6 + offset) @(negedge clk);
          regs_phase(1'b1, 1'b0, 1'b1, PHC_R_ERR, 32'h1);
          @(negedge clk);
          regs_phase(1'b1, 1'b1, 1'b1, PHC_R_ERR, 32'h1);
          regs_sample(ready, error, unused);
          check(ready && !error, $sformatf(
                "probe3_err_clear_race offset %0d: clear ready %0d pslverr %0d", offset, ready, error));
          @(negedge clk);
          regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);
        end
        begin
          repeat (16) begin
            #1;
            if (u_dut.u_regs.phc_regs_err_set[0] && set_edge < 0) set_edge = probe3_edge;
            if (u_dut.u_regs.phc_regs_err_clear[0] && clear_edge < 0) clear_edge = probe3_edge;
            @(negedge clk);
          end
        end
      join
      repeat (4) @(posedge clk);
      apb_read(PHC_R_ERR, value);
      expect_set = set_edge >= clear_edge;
      if (set_edge == clear_edge) coincided = 1'b1;
      $display("probe3_err_clear_race: offset %0d, set at edge %0d, clear at edge %0d, ERR %h",
               offset, set_edge, clear_edge, value);
      check(set_edge >= 0 && clear_edge >= 0, $sformatf(
            "probe3_err_clear_race offset %0d: set or clear not seen", offset));
      check(value[0] == expect_set, $sformatf(
            "probe3_err_clear_race offset %0d: ORPHAN_PC0 %0d with its set at edge %0d and the clear at edge %0d",
            offset, value[0], set_edge, clear_edge));
      check(value[3:1] == 3'b000, $sformatf(
            "probe3_err_clear_race offset %0d: ERR %h has other bits set", offset, value));
    end
    check(coincided, "probe3_err_clear_race: no offset put the set in the cycle of the clear");
    regs_put(PHC_R_ERR, 32'hf, 4'hf);
  endtask

  // Appends to the list of one id in the cycle that id's tail is sent. Back-to-back DECERR reads of one
  // id are complete at allocation, so each is sent in the cycle the next is appended. Single-unit reads
  // of one id on alternating pseudo-channels, spaced near the read latency, land their appends near
  // the send of the tail. Every beat must still return in AR order with its own data and response
  // (Interface specification, Ordering and Decode errors).
  int probe3_append_hits;
  bit probe3_append_watch;

  always @(posedge clk) begin
    if (probe3_append_watch && rst_n &&
        |(u_dut.u_rrp.u_order.phc_rrp_match & u_dut.u_rrp.u_order.phc_rrp_grant))
      probe3_append_hits++;
  end

  task automatic probe3_append_tail_sent();
    bit [31:0] base = $urandom & 32'h3ff0_0000;
    phc_axi_burst bursts[$];
    int decerr_hits;

    backpressure(0, 100);
    for (int i = 0; i < 4; i++) begin
      phc_axi_burst write = new;
      write.init(1'b1, 8'd5, base + 32'(i) * 32'h1000, 64, 3'd6, BURST_INCR);
      master.queue_write(write);
    end
    wait_idle();
    repeat (20) @(posedge clk);

    // decerr stream
    probe3_append_hits = 0;
    probe3_append_watch = 1'b1;
    for (int i = 0; i < 32; i++) begin
      phc_axi_burst burst = unit_burst(1'b0, 8'd9, 32'h4000_0000 | (32'(i) << 6));
      bursts.push_back(burst);
      master.queue_read(burst);
    end
    wait_idle();
    decerr_hits = probe3_append_hits;

    // data stream, gaps swept around the read latency, with and without r backpressure
    probe3_append_hits = 0;
    for (int round = 0; round < 2; round++) begin
      if (round == 1) backpressure(0, 70);
      for (int gap = 8; gap <= 48; gap++) begin
        for (int i = 0; i < 4; i++) begin
          phc_axi_burst burst = unit_burst(1'b0, 8'd5, base + 32'($urandom_range(255)) * 64);
          bursts.push_back(burst);
          master.queue_read(burst);
          repeat (gap) @(posedge clk);
        end
      end
      wait_idle();
    end
    probe3_append_watch = 1'b0;
    $display("probe3_append_tail_sent: %0d appends at a sent tail in the DECERR stream, %0d in the data stream",
             decerr_hits, probe3_append_hits);
    foreach (bursts[i]) check(bursts[i].done && !bursts[i].bad, $sformatf(
                              "probe3_append_tail_sent: %s", bursts[i].describe()));
    check(decerr_hits > 0, "probe3_append_tail_sent: the DECERR stream never appended at a sent tail");
    check(probe3_append_hits > 0,
          "probe3_append_tail_sent: the data stream never appended at a sent tail");
  endtask

  task automatic probe3_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "probe3_cnt_clear_race": fork probe3_cnt_clear_race(); join
      "probe3_err_clear_race": fork probe3_err_clear_race(); join
      "probe3_append_tail_sent": fork probe3_append_tail_sent(); join
      default: found = 1'b0;
    endcase
  endtask
