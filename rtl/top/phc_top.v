module phc_top (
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
    phc_axi_rid,
    phc_axi_rdata,
    phc_axi_rresp,
    phc_axi_rlast,
    phc_axi_rvalid,
    phc_axi_rready,
    phc_apb_psel,
    phc_apb_penable,
    phc_apb_pwrite,
    phc_apb_paddr,
    phc_apb_pwdata,
    phc_apb_pstrb,
    phc_apb_pprot,
    phc_apb_prdata,
    phc_apb_pready,
    phc_apb_pslverr,
    phc_phy_row_valid,
    phc_phy_row_type,
    phc_phy_row_bg,
    phc_phy_row_ba,
    phc_phy_row_addr,
    phc_phy_col_valid,
    phc_phy_col_type,
    phc_phy_col_bg,
    phc_phy_col_ba,
    phc_phy_col_addr,
    phc_phy_wdata_valid,
    phc_phy_wdata,
    phc_phy_wstrb,
    phc_phy_rdata_valid,
    phc_phy_rdata,
    phc_dev_reset_n,
    phc_temp_hot,
    phc_clk_req,
    phc_clk_point,
    phc_clk_ack,
    phc_clk_ack_point
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // axi write address
  input wire [PHC_ID_W-1:0] phc_axi_awid;
  input wire [PHC_ADDR_W-1:0] phc_axi_awaddr;
  input wire [PHC_LEN_W-1:0] phc_axi_awlen;
  input wire [PHC_SIZE_W-1:0] phc_axi_awsize;
  input wire [PHC_BURST_W-1:0] phc_axi_awburst;
  input wire phc_axi_awvalid;
  output wire phc_axi_awready;

  // axi write data
  input wire [PHC_AXI_DATA_W-1:0] phc_axi_wdata;
  input wire [PHC_AXI_STRB_W-1:0] phc_axi_wstrb;
  input wire phc_axi_wlast;
  input wire phc_axi_wvalid;
  output wire phc_axi_wready;

  // axi write response
  output wire [PHC_ID_W-1:0] phc_axi_bid;
  output wire [PHC_RESP_W-1:0] phc_axi_bresp;
  output wire phc_axi_bvalid;
  input wire phc_axi_bready;

  // axi read address
  input wire [PHC_ID_W-1:0] phc_axi_arid;
  input wire [PHC_ADDR_W-1:0] phc_axi_araddr;
  input wire [PHC_LEN_W-1:0] phc_axi_arlen;
  input wire [PHC_SIZE_W-1:0] phc_axi_arsize;
  input wire [PHC_BURST_W-1:0] phc_axi_arburst;
  input wire phc_axi_arvalid;
  output wire phc_axi_arready;

  // axi read data
  output wire [PHC_ID_W-1:0] phc_axi_rid;
  output wire [PHC_AXI_DATA_W-1:0] phc_axi_rdata;
  output wire [PHC_RESP_W-1:0] phc_axi_rresp;
  output wire phc_axi_rlast;
  output wire phc_axi_rvalid;
  input wire phc_axi_rready;

  // apb
  input wire phc_apb_psel;
  input wire phc_apb_penable;
  input wire phc_apb_pwrite;
  input wire [PHC_APB_ADDR_W-1:0] phc_apb_paddr;
  input wire [PHC_APB_DATA_W-1:0] phc_apb_pwdata;
  input wire [PHC_APB_STRB_W-1:0] phc_apb_pstrb;
  input wire [PHC_APB_PROT_W-1:0] phc_apb_pprot;
  output wire [PHC_APB_DATA_W-1:0] phc_apb_prdata;
  output wire phc_apb_pready;
  output wire phc_apb_pslverr;

  // phy row commands
  output wire [PHC_NUM_PC-1:0] phc_phy_row_valid;
  output wire [PHC_NUM_PC*PHC_ROW_TYPE_W-1:0] phc_phy_row_type;
  output wire [PHC_NUM_PC*PHC_BG_W-1:0] phc_phy_row_bg;
  output wire [PHC_NUM_PC*PHC_BA_W-1:0] phc_phy_row_ba;
  output wire [PHC_NUM_PC*PHC_ROW_W-1:0] phc_phy_row_addr;

  // phy column commands
  output wire [PHC_NUM_PC-1:0] phc_phy_col_valid;
  output wire [PHC_NUM_PC*PHC_COL_TYPE_W-1:0] phc_phy_col_type;
  output wire [PHC_NUM_PC*PHC_BG_W-1:0] phc_phy_col_bg;
  output wire [PHC_NUM_PC*PHC_BA_W-1:0] phc_phy_col_ba;
  output wire [PHC_NUM_PC*PHC_COL_W-1:0] phc_phy_col_addr;

  // phy data
  output wire [PHC_NUM_PC-1:0] phc_phy_wdata_valid;
  output wire [PHC_NUM_PC*PHC_PHY_DATA_W-1:0] phc_phy_wdata;
  output wire [PHC_NUM_PC*PHC_PHY_STRB_W-1:0] phc_phy_wstrb;
  input wire [PHC_NUM_PC-1:0] phc_phy_rdata_valid;
  input wire [PHC_NUM_PC*PHC_PHY_DATA_W-1:0] phc_phy_rdata;

  // channel
  output wire phc_dev_reset_n;
  input wire phc_temp_hot;
  output wire phc_clk_req;
  output wire [PHC_POINT_W-1:0] phc_clk_point;
  input wire phc_clk_ack;
  input wire [PHC_POINT_W-1:0] phc_clk_ack_point;

  // reset and synchronizers
  wire phc_top_rst_n;
  wire phc_top_rst_live;
  wire phc_top_temp_hot;
  wire phc_top_clk_ack;

  phc_rst_sync u_rst_sync (
      .clk          (clk),
      .phc_rst_n_in (rst_n),
      .phc_rst_n_out(phc_top_rst_n),
      .phc_rst_live (phc_top_rst_live)
  );

  // the acknowledge resets high, so a request after reset waits until it is seen low
  phc_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b01)
  ) u_sync (
      .clk         (clk),
      .rst_n       (phc_top_rst_n),
      .phc_sync_in ({phc_temp_hot, phc_clk_ack}),
      .phc_sync_out({phc_top_temp_hot, phc_top_clk_ack})
  );

  // register file and active configuration
  wire [PHC_NUM_POINT*PHC_TBL_W-1:0] phc_regs_tbl;
  wire [PHC_CFG_W-1:0] phc_regs_cfg;
  wire phc_regs_switch_req;
  wire [PHC_POINT_W-1:0] phc_regs_switch_point;
  wire [PHC_TBL_W-1:0] phc_fpu_tbl;
  wire [PHC_CFG_W-1:0] phc_fpu_cfg;
  wire phc_fpu_switch_busy;
  wire phc_fpu_fe_enable;
  wire phc_fpu_sch_hold;
  wire phc_fpu_ref_run;
  wire phc_fpu_ref_freeze;
  wire phc_fpu_ref_restart;
  wire phc_fpu_ref_exit;
  wire phc_fpu_row_valid;
  wire [PHC_ROW_TYPE_W-1:0] phc_fpu_row_type;
  wire [PHC_ROW_W-1:0] phc_fpu_row_addr;
  wire [PHC_POINT_W-1:0] phc_fpu_point;
  wire [PHC_FPU_STATE_W-1:0] phc_fpu_state;
  wire phc_fpu_init_done;
  wire phc_fpu_pd;
  wire phc_fpu_sr;

  // front end
  wire phc_fe_quiet;
  wire phc_fe_busy;
  wire phc_fe_port_valid;
  wire [PHC_NUM_PC-1:0] phc_fe_rq_valid;
  wire [PHC_NUM_PC*PHC_BG_W-1:0] phc_fe_rq_bg;
  wire [PHC_NUM_PC*PHC_BA_W-1:0] phc_fe_rq_ba;
  wire [PHC_NUM_PC*PHC_ROW_W-1:0] phc_fe_rq_row;
  wire [PHC_NUM_PC*PHC_COL_W-1:0] phc_fe_rq_col;
  wire [PHC_NUM_PC*PHC_RSLOT_W-1:0] phc_fe_rq_slot;
  wire [PHC_NUM_PC-1:0] phc_fe_wq_valid;
  wire [PHC_NUM_PC*PHC_BG_W-1:0] phc_fe_wq_bg;
  wire [PHC_NUM_PC*PHC_BA_W-1:0] phc_fe_wq_ba;
  wire [PHC_NUM_PC*PHC_ROW_W-1:0] phc_fe_wq_row;
  wire [PHC_NUM_PC*PHC_COL_W-1:0] phc_fe_wq_col;
  wire [PHC_NUM_PC*PHC_WSLOT_W-1:0] phc_fe_wq_slot;
  wire [PHC_NUM_PC*PHC_AXI_DATA_W-1:0] phc_fe_wdb_rd_data;
  wire [PHC_NUM_PC*PHC_AXI_STRB_W-1:0] phc_fe_wdb_rd_strb;
  wire phc_fe_alloc_valid;
  wire phc_fe_alloc_pc;
  wire [PHC_RSLOT_W-1:0] phc_fe_alloc_slot;
  wire [PHC_ID_W-1:0] phc_fe_alloc_id;
  wire phc_fe_alloc_last;
  wire phc_fe_alloc_err;
  wire phc_fe_decerr_pulse;

  // read return path
  wire phc_rrp_free_valid;
  wire phc_rrp_free_pc;
  wire [PHC_RSLOT_W-1:0] phc_rrp_free_slot;
  wire [PHC_NUM_PC-1:0] phc_rrp_irf_ready;
  wire [PHC_NUM_PC-1:0] phc_rrp_irf_one_free;
  wire [PHC_NUM_PC-1:0] phc_rrp_irf_empty;
  wire [PHC_NUM_PC-1:0] phc_rrp_orphan_pulse;

  // per pseudo-channel
  wire [PHC_NUM_PC-1:0] phc_sch_wdb_rd_en;
  wire [PHC_NUM_PC*PHC_WSLOT_W-1:0] phc_sch_wdb_rd_slot;
  wire [PHC_NUM_PC-1:0] phc_sch_irf_push;
  wire [PHC_NUM_PC*PHC_RSLOT_W-1:0] phc_sch_irf_slot;
  wire [PHC_NUM_PC-1:0] phc_sch_empty;
  wire [PHC_NUM_PC-1:0] phc_sch_bus_active;
  wire [PHC_NUM_PC-1:0] phc_btt_pde_ok;
  wire [PHC_NUM_PC-1:0] phc_btt_sre_ok;
  wire [PHC_NUM_PC-1:0] phc_btt_srx_ok;
  wire [PHC_NUM_PC-1:0] phc_btt_prea_ok;
  wire [PHC_NUM_PC*PHC_DEBT_W-1:0] phc_ref_debt;
  wire [PHC_NUM_PC-1:0] phc_ref_claimed;
  wire [PHC_NUM_PC-1:0] phc_ref_cnt_refab;
  wire [PHC_NUM_PC-1:0] phc_ref_cnt_refpb;
  wire [PHC_NUM_PC-1:0] phc_ref_cnt_force;
  wire [PHC_NUM_PC-1:0] phc_ref_cnt_pullin;
  wire [PHC_NUM_PC-1:0] phc_ref_cnt_cont;

  phc_regs u_regs (
      .clk                  (clk),
      .rst_n                (phc_top_rst_n),
      .phc_rst_live         (phc_top_rst_live),
      .phc_apb_psel         (phc_apb_psel),
      .phc_apb_penable      (phc_apb_penable),
      .phc_apb_pwrite       (phc_apb_pwrite),
      .phc_apb_paddr        (phc_apb_paddr),
      .phc_apb_pwdata       (phc_apb_pwdata),
      .phc_apb_pstrb        (phc_apb_pstrb),
      .phc_apb_pprot        (phc_apb_pprot),
      .phc_apb_prdata       (phc_apb_prdata),
      .phc_apb_pready       (phc_apb_pready),
      .phc_apb_pslverr      (phc_apb_pslverr),
      .phc_regs_tbl         (phc_regs_tbl),
      .phc_regs_cfg         (phc_regs_cfg),
      .phc_regs_switch_req  (phc_regs_switch_req),
      .phc_regs_switch_point(phc_regs_switch_point),
      .phc_fpu_switch_busy  (phc_fpu_switch_busy),
      .phc_fpu_point        (phc_fpu_point),
      .phc_fpu_state        (phc_fpu_state),
      .phc_fpu_init_done    (phc_fpu_init_done),
      .phc_fpu_pd           (phc_fpu_pd),
      .phc_fpu_sr           (phc_fpu_sr),
      .phc_ref_debt         (phc_ref_debt),
      .phc_temp_hot         (phc_top_temp_hot),
      .phc_rrp_orphan_pulse (phc_rrp_orphan_pulse),
      .phc_fe_decerr_pulse  (phc_fe_decerr_pulse),
      .phc_ref_cnt_refab    (phc_ref_cnt_refab),
      .phc_ref_cnt_refpb    (phc_ref_cnt_refpb),
      .phc_ref_cnt_force    (phc_ref_cnt_force),
      .phc_ref_cnt_pullin   (phc_ref_cnt_pullin),
      .phc_ref_cnt_cont     (phc_ref_cnt_cont)
  );

  phc_fpu u_fpu (
      .clk                  (clk),
      .rst_n                (phc_top_rst_n),
      .phc_regs_tbl         (phc_regs_tbl),
      .phc_regs_cfg         (phc_regs_cfg),
      .phc_regs_switch_req  (phc_regs_switch_req),
      .phc_regs_switch_point(phc_regs_switch_point),
      .phc_fpu_switch_busy  (phc_fpu_switch_busy),
      .phc_fpu_tbl          (phc_fpu_tbl),
      .phc_fpu_cfg          (phc_fpu_cfg),
      .phc_fpu_fe_enable    (phc_fpu_fe_enable),
      .phc_fpu_sch_hold     (phc_fpu_sch_hold),
      .phc_fpu_ref_run      (phc_fpu_ref_run),
      .phc_fpu_ref_freeze   (phc_fpu_ref_freeze),
      .phc_fpu_ref_restart  (phc_fpu_ref_restart),
      .phc_fpu_ref_exit     (phc_fpu_ref_exit),
      .phc_fpu_row_valid    (phc_fpu_row_valid),
      .phc_fpu_row_type     (phc_fpu_row_type),
      .phc_fpu_row_addr     (phc_fpu_row_addr),
      .phc_btt_pde_ok       (phc_btt_pde_ok),
      .phc_btt_sre_ok       (phc_btt_sre_ok),
      .phc_btt_srx_ok       (phc_btt_srx_ok),
      .phc_btt_prea_ok      (phc_btt_prea_ok),
      .phc_fe_quiet         (phc_fe_quiet),
      .phc_fe_busy          (phc_fe_busy),
      .phc_fe_port_valid    (phc_fe_port_valid),
      .phc_sch_empty        (phc_sch_empty),
      .phc_sch_bus_active   (phc_sch_bus_active),
      .phc_rrp_irf_empty    (phc_rrp_irf_empty),
      .phc_ref_debt         (phc_ref_debt),
      .phc_ref_claimed      (phc_ref_claimed),
      .phc_clk_ack_sync     (phc_top_clk_ack),
      .phc_clk_ack_point    (phc_clk_ack_point),
      .phc_clk_req          (phc_clk_req),
      .phc_clk_point        (phc_clk_point),
      .phc_dev_reset_n      (phc_dev_reset_n),
      .phc_fpu_point        (phc_fpu_point),
      .phc_fpu_state        (phc_fpu_state),
      .phc_fpu_init_done    (phc_fpu_init_done),
      .phc_fpu_pd           (phc_fpu_pd),
      .phc_fpu_sr           (phc_fpu_sr)
  );

  phc_fe u_fe (
      .clk                (clk),
      .rst_n              (phc_top_rst_n),
      .phc_axi_awid       (phc_axi_awid),
      .phc_axi_awaddr     (phc_axi_awaddr),
      .phc_axi_awlen      (phc_axi_awlen),
      .phc_axi_awsize     (phc_axi_awsize),
      .phc_axi_awburst    (phc_axi_awburst),
      .phc_axi_awvalid    (phc_axi_awvalid),
      .phc_axi_awready    (phc_axi_awready),
      .phc_axi_wdata      (phc_axi_wdata),
      .phc_axi_wstrb      (phc_axi_wstrb),
      .phc_axi_wlast      (phc_axi_wlast),
      .phc_axi_wvalid     (phc_axi_wvalid),
      .phc_axi_wready     (phc_axi_wready),
      .phc_axi_bid        (phc_axi_bid),
      .phc_axi_bresp      (phc_axi_bresp),
      .phc_axi_bvalid     (phc_axi_bvalid),
      .phc_axi_bready     (phc_axi_bready),
      .phc_axi_arid       (phc_axi_arid),
      .phc_axi_araddr     (phc_axi_araddr),
      .phc_axi_arlen      (phc_axi_arlen),
      .phc_axi_arsize     (phc_axi_arsize),
      .phc_axi_arburst    (phc_axi_arburst),
      .phc_axi_arvalid    (phc_axi_arvalid),
      .phc_axi_arready    (phc_axi_arready),
      .phc_fpu_fe_enable  (phc_fpu_fe_enable),
      .phc_fpu_cfg        (phc_fpu_cfg),
      .phc_fe_quiet       (phc_fe_quiet),
      .phc_fe_busy        (phc_fe_busy),
      .phc_fe_port_valid  (phc_fe_port_valid),
      .phc_fe_rq_valid    (phc_fe_rq_valid),
      .phc_fe_rq_bg       (phc_fe_rq_bg),
      .phc_fe_rq_ba       (phc_fe_rq_ba),
      .phc_fe_rq_row      (phc_fe_rq_row),
      .phc_fe_rq_col      (phc_fe_rq_col),
      .phc_fe_rq_slot     (phc_fe_rq_slot),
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
      .phc_fe_alloc_valid (phc_fe_alloc_valid),
      .phc_fe_alloc_pc    (phc_fe_alloc_pc),
      .phc_fe_alloc_slot  (phc_fe_alloc_slot),
      .phc_fe_alloc_id    (phc_fe_alloc_id),
      .phc_fe_alloc_last  (phc_fe_alloc_last),
      .phc_fe_alloc_err   (phc_fe_alloc_err),
      .phc_rrp_free_valid (phc_rrp_free_valid),
      .phc_rrp_free_pc    (phc_rrp_free_pc),
      .phc_rrp_free_slot  (phc_rrp_free_slot),
      .phc_fe_decerr_pulse(phc_fe_decerr_pulse)
  );

  phc_rrp u_rrp (
      .clk                 (clk),
      .rst_n               (phc_top_rst_n),
      .phc_fe_alloc_valid  (phc_fe_alloc_valid),
      .phc_fe_alloc_pc     (phc_fe_alloc_pc),
      .phc_fe_alloc_slot   (phc_fe_alloc_slot),
      .phc_fe_alloc_id     (phc_fe_alloc_id),
      .phc_fe_alloc_last   (phc_fe_alloc_last),
      .phc_fe_alloc_err    (phc_fe_alloc_err),
      .phc_rrp_free_valid  (phc_rrp_free_valid),
      .phc_rrp_free_pc     (phc_rrp_free_pc),
      .phc_rrp_free_slot   (phc_rrp_free_slot),
      .phc_sch_irf_push    (phc_sch_irf_push),
      .phc_sch_irf_slot    (phc_sch_irf_slot),
      .phc_rrp_irf_ready   (phc_rrp_irf_ready),
      .phc_rrp_irf_one_free(phc_rrp_irf_one_free),
      .phc_rrp_irf_empty   (phc_rrp_irf_empty),
      .phc_phy_rdata_valid (phc_phy_rdata_valid),
      .phc_phy_rdata       (phc_phy_rdata),
      .phc_axi_rid         (phc_axi_rid),
      .phc_axi_rdata       (phc_axi_rdata),
      .phc_axi_rresp       (phc_axi_rresp),
      .phc_axi_rlast       (phc_axi_rlast),
      .phc_axi_rvalid      (phc_axi_rvalid),
      .phc_axi_rready      (phc_axi_rready),
      .phc_rrp_orphan_pulse(phc_rrp_orphan_pulse)
  );

  genvar pc;
  generate
    for (pc = 0; pc < PHC_NUM_PC; pc = pc + 1) begin : g_pc
      wire [PHC_NUM_BANK-1:0] phc_btt_act_ok;
      wire [PHC_NUM_BANK-1:0] phc_btt_pre_ok;
      wire [PHC_NUM_BANK-1:0] phc_btt_rd_ok;
      wire [PHC_NUM_BANK-1:0] phc_btt_wr_ok;
      wire [PHC_NUM_BANK-1:0] phc_btt_refpb_ok;
      wire phc_btt_refab_ok;
      wire [PHC_NUM_BANK-1:0] phc_btt_bank_open;
      wire [PHC_NUM_BANK*PHC_ROW_W-1:0] phc_btt_bank_row;
      wire [PHC_NUM_BANK-1:0] phc_btt_bank_refreshing;
      // MRS and PDX follow only the power unit's own commands, which it spaces itself
      /* verilator lint_off UNUSEDSIGNAL */
      wire phc_btt_mrs_ok;
      wire phc_btt_pdx_ok;
      /* verilator lint_on UNUSEDSIGNAL */
      wire phc_btt_faw_next;
      wire [PHC_NUM_BANK-1:0] phc_btt_act_after_pre_ok;
      wire phc_sch_ref_grant;
      wire [PHC_NUM_BANK-1:0] phc_sch_bank_busy;
      wire [PHC_NUM_BANK-1:0] phc_ref_claim;
      wire [PHC_NUM_BANK-1:0] phc_ref_force;
      wire phc_ref_req_valid;
      wire [PHC_ROW_TYPE_W-1:0] phc_ref_req_type;
      wire [PHC_BG_W-1:0] phc_ref_req_bg;
      wire [PHC_BA_W-1:0] phc_ref_req_ba;
      wire phc_ref_req_urgent;

      assign phc_ref_claimed[pc] = |phc_ref_claim;

      phc_sch u_sch (
          .clk                     (clk),
          .rst_n                   (phc_top_rst_n),
          .phc_fe_rq_valid         (phc_fe_rq_valid[pc]),
          .phc_fe_rq_bg            (phc_fe_rq_bg[pc*PHC_BG_W+:PHC_BG_W]),
          .phc_fe_rq_ba            (phc_fe_rq_ba[pc*PHC_BA_W+:PHC_BA_W]),
          .phc_fe_rq_row           (phc_fe_rq_row[pc*PHC_ROW_W+:PHC_ROW_W]),
          .phc_fe_rq_col           (phc_fe_rq_col[pc*PHC_COL_W+:PHC_COL_W]),
          .phc_fe_rq_slot          (phc_fe_rq_slot[pc*PHC_RSLOT_W+:PHC_RSLOT_W]),
          .phc_fe_wq_valid         (phc_fe_wq_valid[pc]),
          .phc_fe_wq_bg            (phc_fe_wq_bg[pc*PHC_BG_W+:PHC_BG_W]),
          .phc_fe_wq_ba            (phc_fe_wq_ba[pc*PHC_BA_W+:PHC_BA_W]),
          .phc_fe_wq_row           (phc_fe_wq_row[pc*PHC_ROW_W+:PHC_ROW_W]),
          .phc_fe_wq_col           (phc_fe_wq_col[pc*PHC_COL_W+:PHC_COL_W]),
          .phc_fe_wq_slot          (phc_fe_wq_slot[pc*PHC_WSLOT_W+:PHC_WSLOT_W]),
          .phc_fpu_tbl             (phc_fpu_tbl),
          .phc_fpu_cfg             (phc_fpu_cfg),
          .phc_btt_act_ok          (phc_btt_act_ok),
          .phc_btt_pre_ok          (phc_btt_pre_ok),
          .phc_btt_rd_ok           (phc_btt_rd_ok),
          .phc_btt_wr_ok           (phc_btt_wr_ok),
          .phc_btt_refpb_ok        (phc_btt_refpb_ok),
          .phc_btt_prea_ok         (phc_btt_prea_ok[pc]),
          .phc_btt_refab_ok        (phc_btt_refab_ok),
          .phc_btt_bank_open       (phc_btt_bank_open),
          .phc_btt_bank_row        (phc_btt_bank_row),
          .phc_btt_faw_next        (phc_btt_faw_next),
          .phc_btt_act_after_pre_ok(phc_btt_act_after_pre_ok),
          .phc_phy_row_valid       (phc_phy_row_valid[pc]),
          .phc_phy_row_type        (phc_phy_row_type[pc*PHC_ROW_TYPE_W+:PHC_ROW_TYPE_W]),
          .phc_phy_row_bg          (phc_phy_row_bg[pc*PHC_BG_W+:PHC_BG_W]),
          .phc_phy_row_ba          (phc_phy_row_ba[pc*PHC_BA_W+:PHC_BA_W]),
          .phc_phy_row_addr        (phc_phy_row_addr[pc*PHC_ROW_W+:PHC_ROW_W]),
          .phc_phy_col_valid       (phc_phy_col_valid[pc]),
          .phc_phy_col_type        (phc_phy_col_type[pc*PHC_COL_TYPE_W+:PHC_COL_TYPE_W]),
          .phc_phy_col_bg          (phc_phy_col_bg[pc*PHC_BG_W+:PHC_BG_W]),
          .phc_phy_col_ba          (phc_phy_col_ba[pc*PHC_BA_W+:PHC_BA_W]),
          .phc_phy_col_addr        (phc_phy_col_addr[pc*PHC_COL_W+:PHC_COL_W]),
          .phc_phy_wdata_valid     (phc_phy_wdata_valid[pc]),
          .phc_phy_wdata           (phc_phy_wdata[pc*PHC_PHY_DATA_W+:PHC_PHY_DATA_W]),
          .phc_phy_wstrb           (phc_phy_wstrb[pc*PHC_PHY_STRB_W+:PHC_PHY_STRB_W]),
          .phc_sch_wdb_rd_en       (phc_sch_wdb_rd_en[pc]),
          .phc_sch_wdb_rd_slot     (phc_sch_wdb_rd_slot[pc*PHC_WSLOT_W+:PHC_WSLOT_W]),
          .phc_fe_wdb_rd_data      (phc_fe_wdb_rd_data[pc*PHC_AXI_DATA_W+:PHC_AXI_DATA_W]),
          .phc_fe_wdb_rd_strb      (phc_fe_wdb_rd_strb[pc*PHC_AXI_STRB_W+:PHC_AXI_STRB_W]),
          .phc_sch_irf_push        (phc_sch_irf_push[pc]),
          .phc_sch_irf_slot        (phc_sch_irf_slot[pc*PHC_RSLOT_W+:PHC_RSLOT_W]),
          .phc_rrp_irf_ready       (phc_rrp_irf_ready[pc]),
          .phc_rrp_irf_one_free    (phc_rrp_irf_one_free[pc]),
          .phc_ref_claim           (phc_ref_claim),
          .phc_ref_force           (phc_ref_force),
          .phc_ref_req_valid       (phc_ref_req_valid),
          .phc_ref_req_type        (phc_ref_req_type),
          .phc_ref_req_bg          (phc_ref_req_bg),
          .phc_ref_req_ba          (phc_ref_req_ba),
          .phc_ref_req_urgent      (phc_ref_req_urgent),
          .phc_sch_ref_grant       (phc_sch_ref_grant),
          .phc_sch_bank_busy       (phc_sch_bank_busy),
          .phc_sch_empty           (phc_sch_empty[pc]),
          .phc_sch_bus_active      (phc_sch_bus_active[pc]),
          .phc_fpu_sch_hold        (phc_fpu_sch_hold),
          .phc_fpu_row_valid       (phc_fpu_row_valid),
          .phc_fpu_row_type        (phc_fpu_row_type),
          .phc_fpu_row_addr        (phc_fpu_row_addr)
      );

      phc_btt u_btt (
          .clk                     (clk),
          .rst_n                   (phc_top_rst_n),
          .phc_fpu_tbl             (phc_fpu_tbl),
          .phc_fpu_row_valid       (phc_fpu_row_valid),
          .phc_fpu_row_type        (phc_fpu_row_type),
          .phc_phy_row_valid       (phc_phy_row_valid[pc]),
          .phc_phy_row_type        (phc_phy_row_type[pc*PHC_ROW_TYPE_W+:PHC_ROW_TYPE_W]),
          .phc_phy_row_bg          (phc_phy_row_bg[pc*PHC_BG_W+:PHC_BG_W]),
          .phc_phy_row_ba          (phc_phy_row_ba[pc*PHC_BA_W+:PHC_BA_W]),
          .phc_phy_row_addr        (phc_phy_row_addr[pc*PHC_ROW_W+:PHC_ROW_W]),
          .phc_phy_col_valid       (phc_phy_col_valid[pc]),
          .phc_phy_col_type        (phc_phy_col_type[pc*PHC_COL_TYPE_W+:PHC_COL_TYPE_W]),
          .phc_phy_col_bg          (phc_phy_col_bg[pc*PHC_BG_W+:PHC_BG_W]),
          .phc_phy_col_ba          (phc_phy_col_ba[pc*PHC_BA_W+:PHC_BA_W]),
          .phc_btt_act_ok          (phc_btt_act_ok),
          .phc_btt_pre_ok          (phc_btt_pre_ok),
          .phc_btt_rd_ok           (phc_btt_rd_ok),
          .phc_btt_wr_ok           (phc_btt_wr_ok),
          .phc_btt_refpb_ok        (phc_btt_refpb_ok),
          .phc_btt_prea_ok         (phc_btt_prea_ok[pc]),
          .phc_btt_refab_ok        (phc_btt_refab_ok),
          .phc_btt_mrs_ok          (phc_btt_mrs_ok),
          .phc_btt_pde_ok          (phc_btt_pde_ok[pc]),
          .phc_btt_pdx_ok          (phc_btt_pdx_ok),
          .phc_btt_sre_ok          (phc_btt_sre_ok[pc]),
          .phc_btt_srx_ok          (phc_btt_srx_ok[pc]),
          .phc_btt_faw_next        (phc_btt_faw_next),
          .phc_btt_act_after_pre_ok(phc_btt_act_after_pre_ok),
          .phc_btt_bank_open       (phc_btt_bank_open),
          .phc_btt_bank_row        (phc_btt_bank_row),
          .phc_btt_bank_refreshing (phc_btt_bank_refreshing)
      );

      phc_ref u_ref (
          .clk                    (clk),
          .rst_n                  (phc_top_rst_n),
          .phc_fpu_tbl            (phc_fpu_tbl),
          .phc_fpu_cfg            (phc_fpu_cfg),
          .phc_fpu_ref_run        (phc_fpu_ref_run),
          .phc_fpu_ref_freeze     (phc_fpu_ref_freeze),
          .phc_fpu_ref_restart    (phc_fpu_ref_restart),
          .phc_fpu_ref_exit       (phc_fpu_ref_exit),
          .phc_temp_hot           (phc_top_temp_hot),
          .phc_btt_bank_open      (phc_btt_bank_open),
          .phc_btt_refpb_ok       (phc_btt_refpb_ok),
          .phc_btt_bank_refreshing(phc_btt_bank_refreshing),
          .phc_btt_refab_ok       (phc_btt_refab_ok),
          .phc_sch_bank_busy      (phc_sch_bank_busy),
          .phc_sch_ref_grant      (phc_sch_ref_grant),
          .phc_phy_col_valid      (phc_phy_col_valid[pc]),
          .phc_ref_claim          (phc_ref_claim),
          .phc_ref_force          (phc_ref_force),
          .phc_ref_req_valid      (phc_ref_req_valid),
          .phc_ref_req_type       (phc_ref_req_type),
          .phc_ref_req_bg         (phc_ref_req_bg),
          .phc_ref_req_ba         (phc_ref_req_ba),
          .phc_ref_req_urgent     (phc_ref_req_urgent),
          .phc_ref_debt           (phc_ref_debt[pc*PHC_DEBT_W+:PHC_DEBT_W]),
          .phc_ref_cnt_refab      (phc_ref_cnt_refab[pc]),
          .phc_ref_cnt_refpb      (phc_ref_cnt_refpb[pc]),
          .phc_ref_cnt_force      (phc_ref_cnt_force[pc]),
          .phc_ref_cnt_pullin     (phc_ref_cnt_pullin[pc]),
          .phc_ref_cnt_cont       (phc_ref_cnt_cont[pc])
      );
    end
  endgenerate

endmodule
