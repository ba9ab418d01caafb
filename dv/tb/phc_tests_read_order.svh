  // per-id appends against the tail sent

  int append_hits;
  bit append_watch;

  always @(posedge clk) begin
    if (append_watch && rst_n &&
        |(u_dut.u_rrp.u_order.phc_rrp_match & u_dut.u_rrp.u_order.phc_rrp_grant))
      append_hits++;
  end

  // Appends to the list of one id in the cycle that id's tail is sent. Back-to-back DECERR reads of one
  // id are complete at allocation, so each is sent in the cycle the next is appended. Single-unit reads
  // of one id on alternating pseudo-channels, spaced near the read latency, land their appends near
  // the send of the tail. Every beat must still return in AR order with its own data and response
  // (Interface specification, Ordering and Decode errors).
  task automatic test_read_order_append_tail();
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
    append_hits = 0;
    append_watch = 1'b1;
    for (int i = 0; i < 32; i++) begin
      phc_axi_burst burst = unit_burst(1'b0, 8'd9, 32'h4000_0000 | (32'(i) << 6));
      bursts.push_back(burst);
      master.queue_read(burst);
    end
    wait_idle();
    decerr_hits = append_hits;

    // data stream, gaps swept around the read latency, with and without r backpressure
    append_hits = 0;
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
    append_watch = 1'b0;
    $display("read_order_append_tail: %0d appends at a sent tail in the DECERR stream, %0d in the data stream",
             decerr_hits, append_hits);
    foreach (bursts[i]) check(bursts[i].done && !bursts[i].bad, $sformatf(
                              "read_order_append_tail: %s", bursts[i].describe()));
    check(decerr_hits > 0, "read_order_append_tail: the DECERR stream never appended at a sent tail");
    check(append_hits > 0,
          "read_order_append_tail: the data stream never appended at a sent tail");
  endtask


  task automatic read_order_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "read_order_append_tail": fork test_read_order_append_tail(); join
      default: found = 1'b0;
    endcase
  endtask
