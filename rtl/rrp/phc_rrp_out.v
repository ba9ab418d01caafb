module phc_rrp_out #(
    parameter integer SLOT_W = 6,
    parameter integer ID_W   = 8,
    parameter integer DATA_W = 512
) (
    clk,
    rst_n,
    phc_rrp_pick_valid_s1,
    phc_rrp_pick_pc_s1,
    phc_rrp_pick_slot_s1,
    phc_rrp_pick_id_s1,
    phc_rrp_pick_last_s1,
    phc_rrp_pick_err_s1,
    phc_rrp_rd_data,
    phc_rrp_room,
    phc_axi_rid,
    phc_axi_rdata,
    phc_axi_rresp,
    phc_axi_rlast,
    phc_axi_rvalid,
    phc_axi_rready,
    phc_rrp_free_valid,
    phc_rrp_free_pc,
    phc_rrp_free_slot
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire phc_rrp_pick_valid_s1;
  input wire phc_rrp_pick_pc_s1;
  input wire [SLOT_W-1:0] phc_rrp_pick_slot_s1;
  input wire [ID_W-1:0] phc_rrp_pick_id_s1;
  input wire phc_rrp_pick_last_s1;
  input wire phc_rrp_pick_err_s1;
  input wire [PHC_NUM_PC*DATA_W-1:0] phc_rrp_rd_data;
  output wire phc_rrp_room;
  output wire [ID_W-1:0] phc_axi_rid;
  output wire [DATA_W-1:0] phc_axi_rdata;
  output wire [PHC_RESP_W-1:0] phc_axi_rresp;
  output wire phc_axi_rlast;
  output wire phc_axi_rvalid;
  input wire phc_axi_rready;
  output wire phc_rrp_free_valid;
  output wire phc_rrp_free_pc;
  output wire [SLOT_W-1:0] phc_rrp_free_slot;

  // three entries cover the pick, the reorder buffer read and the beat on the bus, so the arbiter
  // can decide from registered occupancy alone and still send one beat per cycle
  localparam integer QUEUE_DEPTH = 3;
  localparam integer QUEUE_PTR_W = 2;
  localparam integer BEAT_W = 1 + SLOT_W + ID_W + PHC_RESP_W + 1 + DATA_W;

  reg phc_rrp_free_valid_q;
  reg phc_rrp_free_pc_q;
  reg [SLOT_W-1:0] phc_rrp_free_slot_q;

  wire [BEAT_W-1:0] phc_rrp_beat_s1;
  wire [BEAT_W-1:0] phc_rrp_beat_head;
  wire phc_rrp_queue_empty;
  // never set under the credit count, only the checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  wire phc_rrp_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUEUE_PTR_W:0] phc_rrp_queue_count;

  wire [DATA_W-1:0] phc_rrp_data_s1 = phc_rrp_pick_err_s1 ? {DATA_W{1'b0}} :
      phc_rrp_rd_data[phc_rrp_pick_pc_s1*DATA_W+:DATA_W];
  wire [PHC_RESP_W-1:0] phc_rrp_resp_s1 = phc_rrp_pick_err_s1 ? PHC_RESP_DECERR : PHC_RESP_OKAY;
  wire phc_rrp_beat_accept = !phc_rrp_queue_empty && phc_axi_rready;

  assign phc_rrp_beat_s1 = {
    phc_rrp_pick_pc_s1,
    phc_rrp_pick_slot_s1,
    phc_rrp_pick_id_s1,
    phc_rrp_resp_s1,
    phc_rrp_pick_last_s1,
    phc_rrp_data_s1
  };

  // credit for the arbiter
  assign phc_rrp_room = ({1'b0, phc_rrp_queue_count} + {{QUEUE_PTR_W{1'b0}}, phc_rrp_pick_valid_s1}) <
      QUEUE_DEPTH[QUEUE_PTR_W+1:0];

  // beat queue
  phc_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(QUEUE_DEPTH),
      .PTR_W(QUEUE_PTR_W)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .phc_fifo_push     (phc_rrp_pick_valid_s1),
      .phc_fifo_push_data(phc_rrp_beat_s1),
      .phc_fifo_pop      (phc_rrp_beat_accept),
      .phc_fifo_head     (phc_rrp_beat_head),
      .phc_fifo_empty    (phc_rrp_queue_empty),
      .phc_fifo_full     (phc_rrp_queue_full),
      .phc_fifo_count    (phc_rrp_queue_count)
  );

  assign phc_axi_rvalid = !phc_rrp_queue_empty;
  assign {phc_axi_rid, phc_axi_rresp, phc_axi_rlast, phc_axi_rdata} =
      phc_rrp_beat_head[BEAT_W-1-1-SLOT_W:0];

  // slot release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_rrp_free_valid_q <= 1'b0;
    end else begin
      phc_rrp_free_valid_q <= phc_rrp_beat_accept;
    end
  end

  always @(posedge clk) begin
    if (phc_rrp_beat_accept) begin
      {phc_rrp_free_pc_q, phc_rrp_free_slot_q} <= phc_rrp_beat_head[BEAT_W-1-:1+SLOT_W];
    end
  end

  assign phc_rrp_free_valid = phc_rrp_free_valid_q;
  assign phc_rrp_free_pc = phc_rrp_free_pc_q;
  assign phc_rrp_free_slot = phc_rrp_free_slot_q;

endmodule
