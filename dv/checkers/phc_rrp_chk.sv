module phc_rrp_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         phc_fe_alloc_valid,
    input logic         phc_fe_alloc_pc,
    input logic [  5:0] phc_fe_alloc_slot,
    input logic [  7:0] phc_fe_alloc_id,
    input logic         phc_fe_alloc_last,
    input logic         phc_rrp_free_valid,
    input logic         phc_rrp_free_pc,
    input logic [  5:0] phc_rrp_free_slot,
    input logic [  1:0] phc_sch_irf_push,
    input logic [  1:0] phc_rrp_irf_ready,
    input logic [  1:0] phc_rrp_irf_one_free,
    input logic [  7:0] phc_axi_rid,
    input logic [511:0] phc_axi_rdata,
    input logic [  1:0] phc_axi_rresp,
    input logic         phc_axi_rlast,
    input logic         phc_axi_rvalid,
    input logic         phc_axi_rready,
    input logic [  1:0] phc_rrp_irf_full,
    input logic [  1:0] phc_rrp_irf_empty_now,
    input logic [  1:0] phc_rrp_irf_pop,
    input logic         phc_rrp_queue_push,
    input logic         phc_rrp_queue_full
);

  logic [127:0] phc_chk_busy_q;
  logic [7:0] phc_chk_slot_id_q[128];
  logic phc_chk_slot_last_q[128];
  logic [7:0] phc_chk_slot_seq_q[128];
  logic [7:0] phc_chk_alloc_seq_q[256];
  logic [7:0] phc_chk_free_seq_q[256];
  logic phc_chk_beat_q;
  logic [7:0] phc_chk_beat_id_q;
  logic phc_chk_beat_last_q;

  wire [6:0] phc_chk_alloc_index = {phc_fe_alloc_pc, phc_fe_alloc_slot};
  wire [6:0] phc_chk_free_index = {phc_rrp_free_pc, phc_rrp_free_slot};
  wire [7:0] phc_chk_free_id = phc_chk_slot_id_q[phc_chk_free_index];
  wire phc_chk_same_slot = phc_rrp_free_valid && (phc_chk_free_index == phc_chk_alloc_index);
  wire phc_chk_alloc_ok = !phc_chk_busy_q[phc_chk_alloc_index] || phc_chk_same_slot;
  wire phc_chk_free_ok = phc_chk_busy_q[phc_chk_free_index];
  wire phc_chk_order_ok = phc_chk_slot_seq_q[phc_chk_free_index] == phc_chk_free_seq_q[phc_chk_free_id];
  wire phc_chk_beat_ok = (phc_chk_beat_id_q == phc_chk_free_id) &&
      (phc_chk_beat_last_q == phc_chk_slot_last_q[phc_chk_free_index]);

  // slot and per-id order model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_busy_q <= '0;
      phc_chk_beat_q <= 1'b0;
      for (int i = 0; i < 256; i++) begin
        phc_chk_alloc_seq_q[i] <= '0;
        phc_chk_free_seq_q[i]  <= '0;
      end
    end else begin
      phc_chk_beat_q <= phc_axi_rvalid && phc_axi_rready;
      if (phc_axi_rvalid && phc_axi_rready) begin
        phc_chk_beat_id_q   <= phc_axi_rid;
        phc_chk_beat_last_q <= phc_axi_rlast;
      end
      if (phc_rrp_free_valid) begin
        phc_chk_busy_q[phc_chk_free_index]  <= 1'b0;
        phc_chk_free_seq_q[phc_chk_free_id] <= phc_chk_free_seq_q[phc_chk_free_id] + 8'd1;
      end
      if (phc_fe_alloc_valid) begin
        phc_chk_busy_q[phc_chk_alloc_index] <= 1'b1;
        phc_chk_slot_id_q[phc_chk_alloc_index] <= phc_fe_alloc_id;
        phc_chk_slot_last_q[phc_chk_alloc_index] <= phc_fe_alloc_last;
        phc_chk_slot_seq_q[phc_chk_alloc_index] <= phc_chk_alloc_seq_q[phc_fe_alloc_id];
        phc_chk_alloc_seq_q[phc_fe_alloc_id] <= phc_chk_alloc_seq_q[phc_fe_alloc_id] + 8'd1;
      end
    end
  end

  // r channel stable under backpressure
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_axi_rvalid && !phc_axi_rready |=> phc_axi_rvalid &&
      $stable(
      {phc_axi_rid, phc_axi_rdata, phc_axi_rresp, phc_axi_rlast}
  ));

  // issued-read fifo
  a_irf_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(phc_sch_irf_push & phc_rrp_irf_full)));
  // a push comes from the bus, so the read was picked in the cycle before with room for it beside
  // the push then in flight
  for (genvar pc = 0; pc < 2; pc++) begin : g_irf
    a_irf_push_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        phc_sch_irf_push[pc] |-> $past(
        phc_rrp_irf_ready[pc] || (phc_rrp_irf_one_free[pc] && !phc_sch_irf_push[pc])
    ));
  end
  a_irf_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(phc_rrp_irf_pop & phc_rrp_irf_empty_now)));

  // beat queue
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(phc_rrp_queue_push && phc_rrp_queue_full));

  // ordering table
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) phc_fe_alloc_valid |-> phc_chk_alloc_ok);
  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) phc_rrp_free_valid |-> phc_chk_free_ok);
  a_free_order :
  assert property (@(posedge clk) disable iff (!rst_n) phc_rrp_free_valid |-> phc_chk_order_ok);
  a_free_follows_beat :
  assert property (@(posedge clk) disable iff (!rst_n) phc_rrp_free_valid == phc_chk_beat_q);
  a_beat_matches_slot :
  assert property (@(posedge clk) disable iff (!rst_n) phc_rrp_free_valid |-> phc_chk_beat_ok);

endmodule

bind phc_rrp phc_rrp_chk u_phc_rrp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phc_fe_alloc_valid(phc_fe_alloc_valid),
    .phc_fe_alloc_pc(phc_fe_alloc_pc),
    .phc_fe_alloc_slot(phc_fe_alloc_slot),
    .phc_fe_alloc_id(phc_fe_alloc_id),
    .phc_fe_alloc_last(phc_fe_alloc_last),
    .phc_rrp_free_valid(phc_rrp_free_valid),
    .phc_rrp_free_pc(phc_rrp_free_pc),
    .phc_rrp_free_slot(phc_rrp_free_slot),
    .phc_sch_irf_push(phc_sch_irf_push),
    .phc_rrp_irf_ready(phc_rrp_irf_ready),
    .phc_rrp_irf_one_free(phc_rrp_irf_one_free),
    .phc_axi_rid(phc_axi_rid),
    .phc_axi_rdata(phc_axi_rdata),
    .phc_axi_rresp(phc_axi_rresp),
    .phc_axi_rlast(phc_axi_rlast),
    .phc_axi_rvalid(phc_axi_rvalid),
    .phc_axi_rready(phc_axi_rready),
    .phc_rrp_irf_full({
      g_pc[1].u_capture.phc_rrp_irf_fifo_full, g_pc[0].u_capture.phc_rrp_irf_fifo_full
    }),
    .phc_rrp_irf_empty_now({
      g_pc[1].u_capture.phc_rrp_irf_fifo_empty, g_pc[0].u_capture.phc_rrp_irf_fifo_empty
    }),
    .phc_rrp_irf_pop({g_pc[1].u_capture.phc_rrp_irf_pop, g_pc[0].u_capture.phc_rrp_irf_pop}),
    .phc_rrp_queue_push(phc_rrp_pick_valid_s1),
    .phc_rrp_queue_full(u_out.phc_rrp_queue_full)
);
