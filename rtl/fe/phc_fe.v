module phc_fe (
    clk,
    rst_n,
    phc_axi_awid,
    phc_axi_awaddr,
    phc_axi_awlen,
    phc_axi_awsize,
    phc_axi_awburst,
    phc_axi_awvalid,
    phc_axi_awready,
    phc_axi_wdata,
    phc_axi_wstrb,
    phc_axi_wlast,
    phc_axi_wvalid,
    phc_axi_wready,
    phc_axi_bid,
    phc_axi_bresp,
    phc_axi_bvalid,
    phc_axi_bready,
    phc_axi_arid,
    phc_axi_araddr,
    phc_axi_arlen,
    phc_axi_arsize,
    phc_axi_arburst,
    phc_axi_arvalid,
    phc_axi_arready,
    phc_fpu_fe_enable,
    phc_fpu_cfg,
    phc_fe_quiet,
    phc_fe_busy,
    phc_fe_port_valid,
    phc_fe_rq_valid,
    phc_fe_rq_bg,
    phc_fe_rq_ba,
    phc_fe_rq_row,
    phc_fe_rq_col,
    phc_fe_rq_slot,
    phc_fe_wq_valid,
    phc_fe_wq_bg,
    phc_fe_wq_ba,
    phc_fe_wq_row,
    phc_fe_wq_col,
    phc_fe_wq_slot,
    phc_sch_wdb_rd_en,
    phc_sch_wdb_rd_slot,
    phc_fe_wdb_rd_data,
    phc_fe_wdb_rd_strb,
    phc_fe_alloc_valid,
    phc_fe_alloc_pc,
    phc_fe_alloc_slot,
    phc_fe_alloc_id,
    phc_fe_alloc_last,
    phc_fe_alloc_err,
    phc_rrp_free_valid,
    phc_rrp_free_pc,
    phc_rrp_free_slot,
    phc_fe_decerr_pulse
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire [PHC_ID_W-1:0] phc_axi_awid;
  input wire [PHC_ADDR_W-1:0] phc_axi_awaddr;
  input wire [PHC_LEN_W-1:0] phc_axi_awlen;
  input wire [PHC_SIZE_W-1:0] phc_axi_awsize;
  input wire [PHC_BURST_W-1:0] phc_axi_awburst;
  input wire phc_axi_awvalid;
  output wire phc_axi_awready;

  input wire [PHC_AXI_DATA_W-1:0] phc_axi_wdata;
  input wire [PHC_AXI_STRB_W-1:0] phc_axi_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // beats are counted from awlen, so wlast carries no information
  input wire phc_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire phc_axi_wvalid;
  output wire phc_axi_wready;

  output wire [PHC_ID_W-1:0] phc_axi_bid;
  output wire [PHC_RESP_W-1:0] phc_axi_bresp;
  output wire phc_axi_bvalid;
  input wire phc_axi_bready;

  input wire [PHC_ID_W-1:0] phc_axi_arid;
  input wire [PHC_ADDR_W-1:0] phc_axi_araddr;
  input wire [PHC_LEN_W-1:0] phc_axi_arlen;
  input wire [PHC_SIZE_W-1:0] phc_axi_arsize;
  input wire [PHC_BURST_W-1:0] phc_axi_arburst;
  input wire phc_axi_arvalid;
  output wire phc_axi_arready;

  input wire phc_fpu_fe_enable;
  input wire [PHC_CFG_W-1:0] phc_fpu_cfg;
  output wire phc_fe_quiet;
  output wire phc_fe_busy;
  output wire phc_fe_port_valid;

  output wire [PHC_NUM_PC-1:0] phc_fe_rq_valid;
  output wire [PHC_NUM_PC*PHC_BG_W-1:0] phc_fe_rq_bg;
  output wire [PHC_NUM_PC*PHC_BA_W-1:0] phc_fe_rq_ba;
  output wire [PHC_NUM_PC*PHC_ROW_W-1:0] phc_fe_rq_row;
  output wire [PHC_NUM_PC*PHC_COL_W-1:0] phc_fe_rq_col;
  output wire [PHC_NUM_PC*PHC_RSLOT_W-1:0] phc_fe_rq_slot;

  output wire [PHC_NUM_PC-1:0] phc_fe_wq_valid;
  output wire [PHC_NUM_PC*PHC_BG_W-1:0] phc_fe_wq_bg;
  output wire [PHC_NUM_PC*PHC_BA_W-1:0] phc_fe_wq_ba;
  output wire [PHC_NUM_PC*PHC_ROW_W-1:0] phc_fe_wq_row;
  output wire [PHC_NUM_PC*PHC_COL_W-1:0] phc_fe_wq_col;
  output wire [PHC_NUM_PC*PHC_WSLOT_W-1:0] phc_fe_wq_slot;

  input wire [PHC_NUM_PC-1:0] phc_sch_wdb_rd_en;
  input wire [PHC_NUM_PC*PHC_WSLOT_W-1:0] phc_sch_wdb_rd_slot;
  output wire [PHC_NUM_PC*PHC_AXI_DATA_W-1:0] phc_fe_wdb_rd_data;
  output wire [PHC_NUM_PC*PHC_AXI_STRB_W-1:0] phc_fe_wdb_rd_strb;

  output wire phc_fe_alloc_valid;
  output wire phc_fe_alloc_pc;
  output wire [PHC_RSLOT_W-1:0] phc_fe_alloc_slot;
  output wire [PHC_ID_W-1:0] phc_fe_alloc_id;
  output wire phc_fe_alloc_last;
  output wire phc_fe_alloc_err;

  input wire phc_rrp_free_valid;
  input wire phc_rrp_free_pc;
  input wire [PHC_RSLOT_W-1:0] phc_rrp_free_slot;

  output wire phc_fe_decerr_pulse;

  // configuration fields used here
  wire phc_fe_map_mode = phc_fpu_cfg[PHC_C_MAP_MODE_LSB];
  wire [PHC_C_HASH_W-1:0] phc_fe_hash = phc_fpu_cfg[PHC_C_HASH_LSB+:PHC_C_HASH_W];

  wire phc_fe_rd_want;
  wire phc_fe_wr_want;
  reg phc_fe_turn_rd_q;

  // one unit per cycle into the schedulers, alternating when both paths have one
  wire phc_fe_rd_hold = phc_fe_wr_want & ~phc_fe_turn_rd_q;
  wire phc_fe_wr_hold = phc_fe_rd_want & phc_fe_turn_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fe_turn_rd_q <= 1'b0;
    end else if (phc_fe_rd_want && phc_fe_wr_want) begin
      phc_fe_turn_rd_q <= ~phc_fe_turn_rd_q;
    end
  end

  wire phc_fe_wr_decerr;
  wire phc_fe_wr_busy;
  wire phc_fe_wr_pending;
  wire phc_fe_rd_decerr;
  wire phc_fe_rd_busy;
  wire phc_fe_rd_pending;

  phc_fe_wr u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .phc_fe_wr_enable   (phc_fpu_fe_enable),
      .phc_fe_wr_hold     (phc_fe_wr_hold),
      .phc_fe_wr_want     (phc_fe_wr_want),
      .phc_fe_wr_map_mode (phc_fe_map_mode),
      .phc_fe_wr_hash     (phc_fe_hash),
      .phc_axi_awid       (phc_axi_awid),
      .phc_axi_awaddr     (phc_axi_awaddr),
      .phc_axi_awlen      (phc_axi_awlen),
      .phc_axi_awsize     (phc_axi_awsize),
      .phc_axi_awburst    (phc_axi_awburst),
      .phc_axi_awvalid    (phc_axi_awvalid),
      .phc_axi_awready    (phc_axi_awready),
      .phc_axi_wdata      (phc_axi_wdata),
      .phc_axi_wstrb      (phc_axi_wstrb),
      .phc_axi_wvalid     (phc_axi_wvalid),
      .phc_axi_wready     (phc_axi_wready),
      .phc_axi_bid        (phc_axi_bid),
      .phc_axi_bresp      (phc_axi_bresp),
      .phc_axi_bvalid     (phc_axi_bvalid),
      .phc_axi_bready     (phc_axi_bready),
      .phc_fe_wq_valid    (phc_fe_wq_valid),
      .phc_fe_wq_bg       (phc_fe_wq_bg),
      .phc_fe_wq_ba       (phc_fe_wq_ba),
      .phc_fe_wq_row      (phc_fe_wq_row),
      .phc_fe_wq_col      (phc_fe_wq_col),
      .phc_fe_wq_slot     (phc_fe_wq_slot),
      .phc_sch_wdb_rd_en  (phc_sch_wdb_rd_en),
      .phc_sch_wdb_rd_slot(phc_sch_wdb_rd_slot),
      .phc_fe_wdb_rd_data (phc_fe_wdb_rd_data),
      .phc_fe_wdb_rd_strb (phc_fe_wdb_rd_strb),
      .phc_fe_wr_decerr   (phc_fe_wr_decerr),
      .phc_fe_wr_busy     (phc_fe_wr_busy),
      .phc_fe_wr_pending  (phc_fe_wr_pending)
  );

  phc_fe_rd u_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .phc_fe_rd_enable  (phc_fpu_fe_enable),
      .phc_fe_rd_hold    (phc_fe_rd_hold),
      .phc_fe_rd_want    (phc_fe_rd_want),
      .phc_fe_rd_map_mode(phc_fe_map_mode),
      .phc_fe_rd_hash    (phc_fe_hash),
      .phc_axi_arid      (phc_axi_arid),
      .phc_axi_araddr    (phc_axi_araddr),
      .phc_axi_arlen     (phc_axi_arlen),
      .phc_axi_arsize    (phc_axi_arsize),
      .phc_axi_arburst   (phc_axi_arburst),
      .phc_axi_arvalid   (phc_axi_arvalid),
      .phc_axi_arready   (phc_axi_arready),
      .phc_fe_rq_valid   (phc_fe_rq_valid),
      .phc_fe_rq_bg      (phc_fe_rq_bg),
      .phc_fe_rq_ba      (phc_fe_rq_ba),
      .phc_fe_rq_row     (phc_fe_rq_row),
      .phc_fe_rq_col     (phc_fe_rq_col),
      .phc_fe_rq_slot    (phc_fe_rq_slot),
      .phc_fe_alloc_valid(phc_fe_alloc_valid),
      .phc_fe_alloc_pc   (phc_fe_alloc_pc),
      .phc_fe_alloc_slot (phc_fe_alloc_slot),
      .phc_fe_alloc_id   (phc_fe_alloc_id),
      .phc_fe_alloc_last (phc_fe_alloc_last),
      .phc_fe_alloc_err  (phc_fe_alloc_err),
      .phc_rrp_free_valid(phc_rrp_free_valid),
      .phc_rrp_free_pc   (phc_rrp_free_pc),
      .phc_rrp_free_slot (phc_rrp_free_slot),
      .phc_fe_rd_decerr  (phc_fe_rd_decerr),
      .phc_fe_rd_busy    (phc_fe_rd_busy),
      .phc_fe_rd_pending (phc_fe_rd_pending)
  );

  // status flags
  reg phc_fe_quiet_q;
  reg phc_fe_busy_q;
  reg phc_fe_decerr_q;
  reg phc_fe_port_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fe_quiet_q <= 1'b0;
      phc_fe_busy_q <= 1'b0;
      phc_fe_decerr_q <= 1'b0;
      phc_fe_port_valid_q <= 1'b0;
    end else begin
      phc_fe_quiet_q <= ~phc_fpu_fe_enable & ~phc_fe_wr_pending & ~phc_fe_rd_pending;
      phc_fe_busy_q <= phc_fe_wr_busy | phc_fe_rd_busy;
      phc_fe_decerr_q <= phc_fe_wr_decerr | phc_fe_rd_decerr;
      phc_fe_port_valid_q <= phc_axi_awvalid | phc_axi_wvalid | phc_axi_arvalid;
    end
  end

  assign phc_fe_quiet = phc_fe_quiet_q;
  assign phc_fe_busy = phc_fe_busy_q;
  assign phc_fe_decerr_pulse = phc_fe_decerr_q;
  assign phc_fe_port_valid = phc_fe_port_valid_q;

endmodule
