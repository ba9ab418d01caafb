module phc_rrp (
    clk,
    rst_n,
    phc_fe_alloc_valid,
    phc_fe_alloc_pc,
    phc_fe_alloc_slot,
    phc_fe_alloc_id,
    phc_fe_alloc_last,
    phc_fe_alloc_err,
    phc_rrp_free_valid,
    phc_rrp_free_pc,
    phc_rrp_free_slot,
    phc_sch_irf_push,
    phc_sch_irf_slot,
    phc_rrp_irf_ready,
    phc_rrp_irf_one_free,
    phc_rrp_irf_empty,
    phc_phy_rdata_valid,
    phc_phy_rdata,
    phc_axi_rid,
    phc_axi_rdata,
    phc_axi_rresp,
    phc_axi_rlast,
    phc_axi_rvalid,
    phc_axi_rready,
    phc_rrp_orphan_pulse
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // one write mask bit per 64-bit lane of the reorder buffer
  localparam integer ROB_LANE_W = 64;
  localparam integer ROB_MASK_W = PHC_AXI_DATA_W / ROB_LANE_W;

  input wire clk;
  input wire rst_n;
  input wire phc_fe_alloc_valid;
  input wire phc_fe_alloc_pc;
  input wire [PHC_RSLOT_W-1:0] phc_fe_alloc_slot;
  input wire [PHC_ID_W-1:0] phc_fe_alloc_id;
  input wire phc_fe_alloc_last;
  input wire phc_fe_alloc_err;
  output wire phc_rrp_free_valid;
  output wire phc_rrp_free_pc;
  output wire [PHC_RSLOT_W-1:0] phc_rrp_free_slot;
  input wire [PHC_NUM_PC-1:0] phc_sch_irf_push;
  input wire [PHC_NUM_PC*PHC_RSLOT_W-1:0] phc_sch_irf_slot;
  output wire [PHC_NUM_PC-1:0] phc_rrp_irf_ready;
  output wire [PHC_NUM_PC-1:0] phc_rrp_irf_one_free;
  output wire [PHC_NUM_PC-1:0] phc_rrp_irf_empty;
  input wire [PHC_NUM_PC-1:0] phc_phy_rdata_valid;
  input wire [PHC_NUM_PC*PHC_PHY_DATA_W-1:0] phc_phy_rdata;
  output wire [PHC_ID_W-1:0] phc_axi_rid;
  output wire [PHC_AXI_DATA_W-1:0] phc_axi_rdata;
  output wire [PHC_RESP_W-1:0] phc_axi_rresp;
  output wire phc_axi_rlast;
  output wire phc_axi_rvalid;
  input wire phc_axi_rready;
  output wire [PHC_NUM_PC-1:0] phc_rrp_orphan_pulse;

  wire [PHC_NUM_PC-1:0] phc_rrp_wr_en;
  wire [PHC_NUM_PC*PHC_RSLOT_W-1:0] phc_rrp_wr_slot;
  wire [PHC_NUM_PC*PHC_AXI_DATA_W-1:0] phc_rrp_wr_data;
  wire [PHC_NUM_PC*ROB_MASK_W-1:0] phc_rrp_wr_mask;
  wire [PHC_NUM_PC-1:0] phc_rrp_done_valid;
  wire [PHC_NUM_PC*PHC_RSLOT_W-1:0] phc_rrp_done_slot;
  wire [PHC_NUM_PC-1:0] phc_rrp_rd_en;
  wire [PHC_RSLOT_W-1:0] phc_rrp_rd_slot;
  wire [PHC_NUM_PC*PHC_AXI_DATA_W-1:0] phc_rrp_rd_data;
  wire phc_rrp_room;
  wire phc_rrp_pick_valid_s1;
  wire phc_rrp_pick_pc_s1;
  wire [PHC_RSLOT_W-1:0] phc_rrp_pick_slot_s1;
  wire [PHC_ID_W-1:0] phc_rrp_pick_id_s1;
  wire phc_rrp_pick_last_s1;
  wire phc_rrp_pick_err_s1;

  genvar p;
  generate
    for (p = 0; p < PHC_NUM_PC; p = p + 1) begin : g_pc

      // issued reads and returned beats
      phc_rrp_capture #(
          .MASK_W(ROB_MASK_W)
      ) u_capture (
          .clk                 (clk),
          .rst_n               (rst_n),
          .phc_sch_irf_push    (phc_sch_irf_push[p]),
          .phc_sch_irf_slot    (phc_sch_irf_slot[p*PHC_RSLOT_W+:PHC_RSLOT_W]),
          .phc_phy_rdata_valid (phc_phy_rdata_valid[p]),
          .phc_phy_rdata       (phc_phy_rdata[p*PHC_PHY_DATA_W+:PHC_PHY_DATA_W]),
          .phc_rrp_irf_ready   (phc_rrp_irf_ready[p]),
          .phc_rrp_irf_one_free(phc_rrp_irf_one_free[p]),
          .phc_rrp_irf_empty   (phc_rrp_irf_empty[p]),
          .phc_rrp_orphan_pulse(phc_rrp_orphan_pulse[p]),
          .phc_rrp_wr_en       (phc_rrp_wr_en[p]),
          .phc_rrp_wr_slot     (phc_rrp_wr_slot[p*PHC_RSLOT_W+:PHC_RSLOT_W]),
          .phc_rrp_wr_data     (phc_rrp_wr_data[p*PHC_AXI_DATA_W+:PHC_AXI_DATA_W]),
          .phc_rrp_wr_mask     (phc_rrp_wr_mask[p*ROB_MASK_W+:ROB_MASK_W]),
          .phc_rrp_done_valid  (phc_rrp_done_valid[p]),
          .phc_rrp_done_slot   (phc_rrp_done_slot[p*PHC_RSLOT_W+:PHC_RSLOT_W])
      );

      // reorder buffer
      phc_ram_1r1w #(
          .DEPTH (PHC_RQ_DEPTH),
          .WIDTH (PHC_AXI_DATA_W),
          .MASK_W(ROB_MASK_W),
          .ADDR_W(PHC_RSLOT_W)
      ) u_rob (
          .clk          (clk),
          .phc_ram_we   (phc_rrp_wr_en[p]),
          .phc_ram_waddr(phc_rrp_wr_slot[p*PHC_RSLOT_W+:PHC_RSLOT_W]),
          .phc_ram_wdata(phc_rrp_wr_data[p*PHC_AXI_DATA_W+:PHC_AXI_DATA_W]),
          .phc_ram_wmask(phc_rrp_wr_mask[p*ROB_MASK_W+:ROB_MASK_W]),
          .phc_ram_re   (phc_rrp_rd_en[p]),
          .phc_ram_raddr(phc_rrp_rd_slot),
          .phc_ram_rdata(phc_rrp_rd_data[p*PHC_AXI_DATA_W+:PHC_AXI_DATA_W])
      );
    end
  endgenerate

  // per-id lists and r arbiter
  phc_rrp_order u_order (
      .clk                  (clk),
      .rst_n                (rst_n),
      .phc_fe_alloc_valid   (phc_fe_alloc_valid),
      .phc_fe_alloc_pc      (phc_fe_alloc_pc),
      .phc_fe_alloc_slot    (phc_fe_alloc_slot),
      .phc_fe_alloc_id      (phc_fe_alloc_id),
      .phc_fe_alloc_last    (phc_fe_alloc_last),
      .phc_fe_alloc_err     (phc_fe_alloc_err),
      .phc_rrp_done_valid   (phc_rrp_done_valid),
      .phc_rrp_done_slot    (phc_rrp_done_slot),
      .phc_rrp_room         (phc_rrp_room),
      .phc_rrp_rd_en        (phc_rrp_rd_en),
      .phc_rrp_rd_slot      (phc_rrp_rd_slot),
      .phc_rrp_pick_valid_s1(phc_rrp_pick_valid_s1),
      .phc_rrp_pick_pc_s1   (phc_rrp_pick_pc_s1),
      .phc_rrp_pick_slot_s1 (phc_rrp_pick_slot_s1),
      .phc_rrp_pick_id_s1   (phc_rrp_pick_id_s1),
      .phc_rrp_pick_last_s1 (phc_rrp_pick_last_s1),
      .phc_rrp_pick_err_s1  (phc_rrp_pick_err_s1)
  );

  // r channel
  phc_rrp_out u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .phc_rrp_pick_valid_s1(phc_rrp_pick_valid_s1),
      .phc_rrp_pick_pc_s1   (phc_rrp_pick_pc_s1),
      .phc_rrp_pick_slot_s1 (phc_rrp_pick_slot_s1),
      .phc_rrp_pick_id_s1   (phc_rrp_pick_id_s1),
      .phc_rrp_pick_last_s1 (phc_rrp_pick_last_s1),
      .phc_rrp_pick_err_s1  (phc_rrp_pick_err_s1),
      .phc_rrp_rd_data      (phc_rrp_rd_data),
      .phc_rrp_room         (phc_rrp_room),
      .phc_axi_rid          (phc_axi_rid),
      .phc_axi_rdata        (phc_axi_rdata),
      .phc_axi_rresp        (phc_axi_rresp),
      .phc_axi_rlast        (phc_axi_rlast),
      .phc_axi_rvalid       (phc_axi_rvalid),
      .phc_axi_rready       (phc_axi_rready),
      .phc_rrp_free_valid   (phc_rrp_free_valid),
      .phc_rrp_free_pc      (phc_rrp_free_pc),
      .phc_rrp_free_slot    (phc_rrp_free_slot)
  );

endmodule
