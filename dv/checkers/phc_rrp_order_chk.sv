module phc_rrp_order_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         phc_fe_alloc_valid,
    input logic         phc_fe_alloc_pc,
    input logic [  5:0] phc_fe_alloc_slot,
    input logic [  7:0] phc_fe_alloc_id,
    input logic         phc_fe_alloc_last,
    input logic         phc_fe_alloc_err,
    input logic [  1:0] phc_rrp_done_valid,
    input logic [ 11:0] phc_rrp_done_slot,
    input logic [  7:0] phc_axi_rid,
    input logic [  1:0] phc_axi_rresp,
    input logic         phc_axi_rlast,
    input logic         phc_axi_rvalid,
    input logic         phc_axi_rready,
    input logic         phc_rrp_free_valid,
    input logic         phc_rrp_free_pc,
    input logic [  5:0] phc_rrp_free_slot,
    input logic [127:0] phc_rrp_head_q,
    input logic [127:0] phc_rrp_complete_q,
    input logic         phc_rrp_room,
    input logic         phc_rrp_grant_any
);

  // a unit that is next in line for its id and has its data waits at most one round of the
  // arbiter over every entry, plus the pick register and the output queue, counted in RREADY cycles
  localparam integer WAIT_MAX = 2 * 128 + 8;

  logic [127:0] phc_chk_busy_q;
  logic [127:0] phc_chk_done_q;
  logic [127:0] phc_chk_err_q;
  logic [127:0] phc_chk_last_q;
  logic [7:0] phc_chk_id_q[128];
  logic [31:0] phc_chk_seq_q[128];
  logic [31:0] phc_chk_wait_q[128];
  logic [31:0] phc_chk_alloc_seq_q[256];
  logic [31:0] phc_chk_free_seq_q[256];
  logic phc_chk_beat_q;
  logic [7:0] phc_chk_beat_id_q;
  logic [1:0] phc_chk_beat_resp_q;
  logic phc_chk_beat_last_q;
  logic phc_chk_wait_ok;

  wire [6:0] phc_chk_alloc_index = {phc_fe_alloc_pc, phc_fe_alloc_slot};
  wire [6:0] phc_chk_free_index = {phc_rrp_free_pc, phc_rrp_free_slot};
  wire [7:0] phc_chk_free_id = phc_chk_id_q[phc_chk_free_index];
  wire phc_chk_beat = phc_axi_rvalid && phc_axi_rready;

  wire phc_chk_free_in_order =
      phc_chk_seq_q[phc_chk_free_index] == phc_chk_free_seq_q[phc_chk_free_id];
  wire phc_chk_free_beat = phc_chk_beat_q && (phc_chk_beat_id_q == phc_chk_free_id) &&
      (phc_chk_beat_last_q == phc_chk_last_q[phc_chk_free_index]) &&
      (phc_chk_beat_resp_q == (phc_chk_err_q[phc_chk_free_index] ? 2'd3 : 2'd0)) &&
      (phc_chk_done_q[phc_chk_free_index] || phc_chk_err_q[phc_chk_free_index]);

  // ghost record of every allocated unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_busy_q <= '0;
      phc_chk_done_q <= '0;
      phc_chk_beat_q <= 1'b0;
      for (int d = 0; d < 256; d++) begin
        phc_chk_alloc_seq_q[d] <= '0;
        phc_chk_free_seq_q[d]  <= '0;
      end
      for (int i = 0; i < 128; i++) phc_chk_wait_q[i] <= '0;
    end else begin
      phc_chk_beat_q <= phc_chk_beat;
      if (phc_chk_beat) begin
        phc_chk_beat_id_q   <= phc_axi_rid;
        phc_chk_beat_resp_q <= phc_axi_rresp;
        phc_chk_beat_last_q <= phc_axi_rlast;
      end
      for (int i = 0; i < 128; i++) begin
        if (phc_rrp_done_valid[i/64] && (phc_rrp_done_slot[(i/64)*6+:6] == i[5:0])) begin
          phc_chk_done_q[i] <= 1'b1;
        end
        if (phc_chk_busy_q[i] && (phc_chk_done_q[i] || phc_chk_err_q[i]) &&
            (phc_chk_seq_q[i] == phc_chk_free_seq_q[phc_chk_id_q[i]]) && phc_axi_rready) begin
          phc_chk_wait_q[i] <= phc_chk_wait_q[i] + 1;
        end
      end
      if (phc_rrp_free_valid) begin
        phc_chk_busy_q[phc_chk_free_index]  <= 1'b0;
        phc_chk_free_seq_q[phc_chk_free_id] <= phc_chk_free_seq_q[phc_chk_free_id] + 1;
      end
      if (phc_fe_alloc_valid) begin
        phc_chk_busy_q[phc_chk_alloc_index] <= 1'b1;
        phc_chk_done_q[phc_chk_alloc_index] <= 1'b0;
        phc_chk_err_q[phc_chk_alloc_index] <= phc_fe_alloc_err;
        phc_chk_last_q[phc_chk_alloc_index] <= phc_fe_alloc_last;
        phc_chk_id_q[phc_chk_alloc_index] <= phc_fe_alloc_id;
        phc_chk_seq_q[phc_chk_alloc_index] <= phc_chk_alloc_seq_q[phc_fe_alloc_id];
        phc_chk_wait_q[phc_chk_alloc_index] <= '0;
        phc_chk_alloc_seq_q[phc_fe_alloc_id] <= phc_chk_alloc_seq_q[phc_fe_alloc_id] + 1;
      end
    end
  end

  always_comb begin
    phc_chk_wait_ok = 1'b1;
    for (int i = 0; i < 128; i++) begin
      if (phc_chk_busy_q[i] && (phc_chk_wait_q[i] > WAIT_MAX)) phc_chk_wait_ok = 1'b0;
    end
  end

  // r data of one id in ar order
  a_rrp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_rrp_free_valid |-> phc_chk_busy_q[phc_chk_free_index] && phc_chk_free_in_order);
  a_rrp_beat :
  assert property (@(posedge clk) disable iff (!rst_n) phc_rrp_free_valid |-> phc_chk_free_beat);

  // every unit returned exactly once, no slot reused before its release
  a_rrp_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_rrp_free_valid |-> phc_chk_busy_q[phc_chk_free_index]);
  a_rrp_free_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_beat |=> phc_rrp_free_valid);
  a_rrp_beat_per_free :
  assert property (@(posedge clk) disable iff (!rst_n) phc_rrp_free_valid |-> phc_chk_beat_q);
  a_rrp_reuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fe_alloc_valid |-> !phc_chk_busy_q[phc_chk_alloc_index]);

  // nothing lost
  a_rrp_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(phc_rrp_head_q & phc_rrp_complete_q)) && phc_rrp_room |-> phc_rrp_grant_any);
  a_rrp_wait :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_wait_ok);

endmodule

bind phc_rrp phc_rrp_order_chk u_phc_rrp_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phc_fe_alloc_valid(phc_fe_alloc_valid),
    .phc_fe_alloc_pc(phc_fe_alloc_pc),
    .phc_fe_alloc_slot(phc_fe_alloc_slot),
    .phc_fe_alloc_id(phc_fe_alloc_id),
    .phc_fe_alloc_last(phc_fe_alloc_last),
    .phc_fe_alloc_err(phc_fe_alloc_err),
    .phc_rrp_done_valid(phc_rrp_done_valid),
    .phc_rrp_done_slot(phc_rrp_done_slot),
    .phc_axi_rid(phc_axi_rid),
    .phc_axi_rresp(phc_axi_rresp),
    .phc_axi_rlast(phc_axi_rlast),
    .phc_axi_rvalid(phc_axi_rvalid),
    .phc_axi_rready(phc_axi_rready),
    .phc_rrp_free_valid(phc_rrp_free_valid),
    .phc_rrp_free_pc(phc_rrp_free_pc),
    .phc_rrp_free_slot(phc_rrp_free_slot),
    .phc_rrp_head_q(u_order.phc_rrp_head_q),
    .phc_rrp_complete_q(u_order.phc_rrp_complete_q),
    .phc_rrp_room(phc_rrp_room),
    .phc_rrp_grant_any(u_order.phc_rrp_grant_any)
);
