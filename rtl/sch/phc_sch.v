module phc_sch (
    clk,
    rst_n,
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
    phc_fpu_tbl,
    phc_fpu_cfg,
    phc_btt_act_ok,
    phc_btt_pre_ok,
    phc_btt_rd_ok,
    phc_btt_wr_ok,
    phc_btt_refpb_ok,
    phc_btt_prea_ok,
    phc_btt_refab_ok,
    phc_btt_bank_open,
    phc_btt_bank_row,
    phc_btt_faw_next,
    phc_btt_act_after_pre_ok,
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
    phc_sch_wdb_rd_en,
    phc_sch_wdb_rd_slot,
    phc_fe_wdb_rd_data,
    phc_fe_wdb_rd_strb,
    phc_sch_irf_push,
    phc_sch_irf_slot,
    phc_rrp_irf_ready,
    phc_rrp_irf_one_free,
    phc_ref_claim,
    phc_ref_force,
    phc_ref_req_valid,
    phc_ref_req_type,
    phc_ref_req_bg,
    phc_ref_req_ba,
    phc_ref_req_urgent,
    phc_sch_ref_grant,
    phc_sch_bank_busy,
    phc_sch_empty,
    phc_sch_bus_active,
    phc_fpu_sch_hold,
    phc_fpu_row_valid,
    phc_fpu_row_type,
    phc_fpu_row_addr
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire phc_fe_rq_valid;
  input wire [PHC_BG_W-1:0] phc_fe_rq_bg;
  input wire [PHC_BA_W-1:0] phc_fe_rq_ba;
  input wire [PHC_ROW_W-1:0] phc_fe_rq_row;
  input wire [PHC_COL_W-1:0] phc_fe_rq_col;
  input wire [PHC_RSLOT_W-1:0] phc_fe_rq_slot;
  input wire phc_fe_wq_valid;
  input wire [PHC_BG_W-1:0] phc_fe_wq_bg;
  input wire [PHC_BA_W-1:0] phc_fe_wq_ba;
  input wire [PHC_ROW_W-1:0] phc_fe_wq_row;
  input wire [PHC_COL_W-1:0] phc_fe_wq_col;
  input wire [PHC_WSLOT_W-1:0] phc_fe_wq_slot;
  // only WL, the watermarks, the minimum batch and the age cap are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PHC_TBL_W-1:0] phc_fpu_tbl;
  input wire [PHC_CFG_W-1:0] phc_fpu_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PHC_NUM_BANK-1:0] phc_btt_act_ok;
  input wire [PHC_NUM_BANK-1:0] phc_btt_pre_ok;
  input wire [PHC_NUM_BANK-1:0] phc_btt_rd_ok;
  input wire [PHC_NUM_BANK-1:0] phc_btt_wr_ok;
  input wire [PHC_NUM_BANK-1:0] phc_btt_refpb_ok;
  input wire phc_btt_prea_ok;
  input wire phc_btt_refab_ok;
  input wire [PHC_NUM_BANK-1:0] phc_btt_bank_open;
  input wire [PHC_NUM_BANK*PHC_ROW_W-1:0] phc_btt_bank_row;
  input wire phc_btt_faw_next;
  input wire [PHC_NUM_BANK-1:0] phc_btt_act_after_pre_ok;
  output wire phc_phy_row_valid;
  output wire [PHC_ROW_TYPE_W-1:0] phc_phy_row_type;
  output wire [PHC_BG_W-1:0] phc_phy_row_bg;
  output wire [PHC_BA_W-1:0] phc_phy_row_ba;
  output wire [PHC_ROW_W-1:0] phc_phy_row_addr;
  output wire phc_phy_col_valid;
  output wire [PHC_COL_TYPE_W-1:0] phc_phy_col_type;
  output wire [PHC_BG_W-1:0] phc_phy_col_bg;
  output wire [PHC_BA_W-1:0] phc_phy_col_ba;
  output wire [PHC_COL_W-1:0] phc_phy_col_addr;
  output wire phc_phy_wdata_valid;
  output wire [PHC_PHY_DATA_W-1:0] phc_phy_wdata;
  output wire [PHC_PHY_STRB_W-1:0] phc_phy_wstrb;
  output wire phc_sch_wdb_rd_en;
  output wire [PHC_WSLOT_W-1:0] phc_sch_wdb_rd_slot;
  input wire [PHC_AXI_DATA_W-1:0] phc_fe_wdb_rd_data;
  input wire [PHC_AXI_STRB_W-1:0] phc_fe_wdb_rd_strb;
  output wire phc_sch_irf_push;
  output wire [PHC_RSLOT_W-1:0] phc_sch_irf_slot;
  input wire phc_rrp_irf_ready;
  input wire phc_rrp_irf_one_free;
  input wire [PHC_NUM_BANK-1:0] phc_ref_claim;
  input wire [PHC_NUM_BANK-1:0] phc_ref_force;
  input wire phc_ref_req_valid;
  input wire [PHC_ROW_TYPE_W-1:0] phc_ref_req_type;
  input wire [PHC_BG_W-1:0] phc_ref_req_bg;
  input wire [PHC_BA_W-1:0] phc_ref_req_ba;
  input wire phc_ref_req_urgent;
  output wire phc_sch_ref_grant;
  output wire [PHC_NUM_BANK-1:0] phc_sch_bank_busy;
  output wire phc_sch_empty;
  output wire phc_sch_bus_active;
  input wire phc_fpu_sch_hold;
  input wire phc_fpu_row_valid;
  input wire [PHC_ROW_TYPE_W-1:0] phc_fpu_row_type;
  input wire [PHC_ROW_W-1:0] phc_fpu_row_addr;


  localparam integer TS_W = 13;
  localparam integer RQ_CNT_W = PHC_RSLOT_W + 1;
  localparam integer WQ_CNT_W = PHC_WSLOT_W + 1;
  localparam integer SEQ_LEN = 1 << PHC_T_WL_W;
  localparam integer SEQ_SLOTS = 1 << PHC_WSLOT_W;
  localparam [PHC_T_WL_W-1:0] SEQ_ENTRY = 2;
  localparam [PHC_NUM_BANK-1:0] BANK_ONE = {{(PHC_NUM_BANK - 1) {1'b0}}, 1'b1};

  // free-running time stamp
  reg [TS_W-1:0] phc_sch_now_q;

  // batch state, 1 = writes, and the batch of this cycle's pick
  reg phc_sch_batch_q;
  wire phc_sch_batch;
  wire phc_sch_rq_col_enable;
  wire phc_sch_wq_col_enable;
  wire phc_sch_rq_col_valid;
  wire phc_sch_wq_col_valid;
  reg [PHC_C_MIN_BATCH_W-1:0] phc_sch_batch_cnt_q;
  reg phc_sch_promo_done_q;
  reg [PHC_BG_W-1:0] phc_sch_last_bg_q;
  reg [PHC_NUM_BANK-1:0] phc_sch_any_hit_q;
  reg [PHC_NUM_BANK-1:0] phc_sch_other_hit_q;

  // phy registers
  reg phc_sch_phy_row_valid_q;
  reg [PHC_ROW_TYPE_W-1:0] phc_sch_phy_row_type_q;
  reg [PHC_BANK_W-1:0] phc_sch_phy_row_bank_q;
  reg [PHC_ROW_W-1:0] phc_sch_phy_row_addr_q;
  reg phc_sch_phy_col_valid_q;
  reg [PHC_COL_TYPE_W-1:0] phc_sch_phy_col_type_q;
  reg [PHC_BANK_W-1:0] phc_sch_phy_col_bank_q;
  reg [PHC_COL_W-1:0] phc_sch_phy_col_addr_q;

  // write data sequencer
  reg [SEQ_LEN-1:0] phc_sch_seq_valid_q;
  reg [SEQ_SLOTS*PHC_WSLOT_W-1:0] phc_sch_seq_slot_q;
  reg [PHC_WSLOT_W-1:0] phc_sch_seq_push_q;
  reg [PHC_WSLOT_W-1:0] phc_sch_seq_pop_q;
  reg phc_sch_seq_data_q;
  reg phc_sch_seq_beat1_q;
  reg phc_sch_wdata_valid_q;
  reg [PHC_PHY_DATA_W-1:0] phc_sch_wdata_q;
  reg [PHC_PHY_STRB_W-1:0] phc_sch_wstrb_q;

  reg [PHC_NUM_BANK-1:0] phc_sch_bank_busy_q;
  reg phc_sch_empty_q;
  reg phc_sch_bus_active_q;
  reg phc_sch_ref_grant_q;
  reg phc_sch_irf_push_q;
  reg [PHC_RSLOT_W-1:0] phc_sch_irf_slot_q;

  // configuration
  wire [PHC_T_WL_W-1:0] phc_sch_wl = phc_fpu_tbl[PHC_T_WL_LSB+:PHC_T_WL_W];
  wire [PHC_C_WM_HIGH_W-1:0] phc_sch_wm_high = phc_fpu_cfg[PHC_C_WM_HIGH_LSB+:PHC_C_WM_HIGH_W];
  wire [PHC_C_WM_LOW_W-1:0] phc_sch_wm_low = phc_fpu_cfg[PHC_C_WM_LOW_LSB+:PHC_C_WM_LOW_W];
  wire [PHC_C_MIN_BATCH_W-1:0] phc_sch_min_batch =
      phc_fpu_cfg[PHC_C_MIN_BATCH_LSB+:PHC_C_MIN_BATCH_W];
  wire [PHC_C_AGE_CAP_W-1:0] phc_sch_age_cap = phc_fpu_cfg[PHC_C_AGE_CAP_LSB+:PHC_C_AGE_CAP_W];

  // insert key
  wire phc_sch_ins_valid = phc_fe_rq_valid || phc_fe_wq_valid;
  wire [PHC_BANK_W-1:0] phc_sch_ins_bank = phc_fe_rq_valid ? {phc_fe_rq_bg, phc_fe_rq_ba} :
      {phc_fe_wq_bg, phc_fe_wq_ba};
  wire [PHC_ROW_W-1:0] phc_sch_ins_row = phc_fe_rq_valid ? phc_fe_rq_row : phc_fe_wq_row;
  wire [PHC_COL_W-1:0] phc_sch_ins_col = phc_fe_rq_valid ? phc_fe_rq_col : phc_fe_wq_col;

  // queue interface
  wire phc_sch_rq_col_ready;
  wire phc_sch_wq_col_ready;
  wire phc_sch_rq_col_ap;
  wire phc_sch_wq_col_ap;
  wire [PHC_BANK_W-1:0] phc_sch_rq_col_bank;
  wire [PHC_BANK_W-1:0] phc_sch_wq_col_bank;
  wire [PHC_COL_W-1:0] phc_sch_rq_col_col;
  wire [PHC_COL_W-1:0] phc_sch_wq_col_col;
  wire [PHC_RSLOT_W-1:0] phc_sch_rq_col_slot;
  wire [PHC_WSLOT_W-1:0] phc_sch_wq_col_slot;
  wire phc_sch_rq_row_valid;
  wire phc_sch_wq_row_valid;
  wire phc_sch_rq_row_act;
  wire phc_sch_wq_row_act;
  wire [PHC_BANK_W-1:0] phc_sch_rq_row_bank;
  wire [PHC_BANK_W-1:0] phc_sch_wq_row_bank;
  wire [PHC_ROW_W-1:0] phc_sch_rq_row_addr;
  wire [PHC_ROW_W-1:0] phc_sch_wq_row_addr;
  wire phc_sch_rq_act_valid;
  wire phc_sch_wq_act_valid;
  wire [PHC_BANK_W-1:0] phc_sch_rq_act_bank;
  wire [PHC_BANK_W-1:0] phc_sch_wq_act_bank;
  wire [PHC_ROW_W-1:0] phc_sch_rq_act_addr;
  wire [PHC_ROW_W-1:0] phc_sch_wq_act_addr;
  wire phc_sch_rq_needs_row;
  wire phc_sch_wq_needs_row;
  wire phc_sch_rq_head_valid_q;
  wire phc_sch_wq_head_valid_q;
  wire phc_sch_rq_head_link;
  wire [PHC_BANK_W-1:0] phc_sch_rq_head_bank_q;
  wire [PHC_BANK_W-1:0] phc_sch_wq_head_bank_q;
  wire [TS_W-1:0] phc_sch_rq_head_ts_q;
  wire [TS_W-1:0] phc_sch_wq_head_ts_q;
  wire phc_sch_rq_head_old;
  wire phc_sch_wq_head_old;
  wire [TS_W-1:0] phc_sch_rq_second_ts_q;
  wire [TS_W-1:0] phc_sch_wq_second_ts_q;
  wire phc_sch_rq_second_old;
  wire phc_sch_wq_second_old;
  wire phc_sch_rq_head_pick;
  wire phc_sch_wq_head_pick;
  wire phc_sch_rq_head_issue;
  wire phc_sch_wq_head_issue;
  wire phc_sch_rq_over_q;
  wire phc_sch_wq_over_q;
  wire [PHC_NUM_BANK-1:0] phc_sch_rq_older_hit_q;
  wire [PHC_NUM_BANK-1:0] phc_sch_wq_older_hit_q;
  wire phc_sch_wq_search_hit;
  wire [PHC_WSLOT_W-1:0] phc_sch_wq_search_slot;
  // unused in one queue instance
  /* verilator lint_off UNUSEDSIGNAL */
  wire phc_sch_wq_head_link;
  wire phc_sch_rq_search_hit;
  wire [PHC_WSLOT_W-1:0] phc_sch_rq_search_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PHC_NUM_BANK-1:0] phc_sch_rq_ge1;
  wire [PHC_NUM_BANK-1:0] phc_sch_rq_ge2;
  wire [PHC_NUM_BANK-1:0] phc_sch_wq_ge1;
  wire [PHC_NUM_BANK-1:0] phc_sch_wq_ge2;
  wire [PHC_NUM_BANK-1:0] phc_sch_rq_queue_hit;
  wire [PHC_NUM_BANK-1:0] phc_sch_wq_queue_hit;
  wire [PHC_NUM_BANK-1:0] phc_sch_rq_busy_d;
  wire [PHC_NUM_BANK-1:0] phc_sch_wq_busy_d;
  wire [PHC_NUM_BANK-1:0] phc_sch_rq_busy_issue_d;
  wire [PHC_NUM_BANK-1:0] phc_sch_wq_busy_issue_d;
  wire phc_sch_rq_progress_head;
  wire phc_sch_wq_progress_head;
  wire [PHC_NUM_BANK-1:0] phc_sch_rq_progress_hit;
  wire [PHC_NUM_BANK-1:0] phc_sch_wq_progress_hit;
  wire [PHC_NUM_BANK-1:0] phc_sch_rq_progress_miss;
  wire [PHC_NUM_BANK-1:0] phc_sch_wq_progress_miss;
  wire [RQ_CNT_W-1:0] phc_sch_rq_count_q;
  wire [WQ_CNT_W-1:0] phc_sch_wq_count_q;

  // registered flags of the active table: parameters above one cycle, and tCCD_S above tCCD_L
  reg phc_sch_ccds_long_q;
  reg phc_sch_ccdl_long_q;
  reg phc_sch_rrds_long_q;
  reg phc_sch_rrdl_long_q;
  reg phc_sch_rp_long_q;
  reg phc_sch_ras_long_q;
  reg phc_sch_rtp_long_q;
  reg phc_sch_rtw_long_q;
  reg phc_sch_rfcab_long_q;
  reg phc_sch_rfcpb_long_q;
  reg phc_sch_rrefd_long_q;
  reg phc_sch_mrd_long_q;
  reg phc_sch_xp_long_q;
  reg phc_sch_xs_long_q;
  reg phc_sch_ccds_over_q;
  reg phc_sch_rrds_over_q;

  wire [PHC_T_CCDS_W-1:0] phc_sch_ccds = phc_fpu_tbl[PHC_T_CCDS_LSB+:PHC_T_CCDS_W];
  wire [PHC_T_CCDL_W-1:0] phc_sch_ccdl = phc_fpu_tbl[PHC_T_CCDL_LSB+:PHC_T_CCDL_W];
  wire [PHC_T_RRDS_W-1:0] phc_sch_rrds = phc_fpu_tbl[PHC_T_RRDS_LSB+:PHC_T_RRDS_W];
  wire [PHC_T_RRDL_W-1:0] phc_sch_rrdl = phc_fpu_tbl[PHC_T_RRDL_LSB+:PHC_T_RRDL_W];

  // the table changes only at a configuration load with both buses idle, so the flags may trail it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_sch_ccds_long_q  <= 1'b1;
      phc_sch_ccdl_long_q  <= 1'b1;
      phc_sch_rrds_long_q  <= 1'b1;
      phc_sch_rrdl_long_q  <= 1'b1;
      phc_sch_rp_long_q    <= 1'b1;
      phc_sch_ras_long_q   <= 1'b1;
      phc_sch_rtp_long_q   <= 1'b1;
      phc_sch_rtw_long_q   <= 1'b1;
      phc_sch_rfcab_long_q <= 1'b1;
      phc_sch_rfcpb_long_q <= 1'b1;
      phc_sch_rrefd_long_q <= 1'b1;
      phc_sch_mrd_long_q   <= 1'b1;
      phc_sch_xp_long_q    <= 1'b1;
      phc_sch_xs_long_q    <= 1'b1;
      phc_sch_ccds_over_q  <= 1'b1;
      phc_sch_rrds_over_q  <= 1'b1;
    end else begin
      phc_sch_ccds_long_q  <= |phc_fpu_tbl[PHC_T_CCDS_LSB+1+:PHC_T_CCDS_W-1];
      phc_sch_ccdl_long_q  <= |phc_fpu_tbl[PHC_T_CCDL_LSB+1+:PHC_T_CCDL_W-1];
      phc_sch_rrds_long_q  <= |phc_fpu_tbl[PHC_T_RRDS_LSB+1+:PHC_T_RRDS_W-1];
      phc_sch_rrdl_long_q  <= |phc_fpu_tbl[PHC_T_RRDL_LSB+1+:PHC_T_RRDL_W-1];
      phc_sch_rp_long_q    <= |phc_fpu_tbl[PHC_T_RP_LSB+1+:PHC_T_RP_W-1];
      phc_sch_ras_long_q   <= |phc_fpu_tbl[PHC_T_RAS_LSB+1+:PHC_T_RAS_W-1];
      phc_sch_rtp_long_q   <= |phc_fpu_tbl[PHC_T_RTP_LSB+1+:PHC_T_RTP_W-1];
      phc_sch_rtw_long_q   <= |phc_fpu_tbl[PHC_T_RTW_LSB+1+:PHC_T_RTW_W-1];
      phc_sch_rfcab_long_q <= |phc_fpu_tbl[PHC_T_RFCAB_LSB+1+:PHC_T_RFCAB_W-1];
      phc_sch_rfcpb_long_q <= |phc_fpu_tbl[PHC_T_RFCPB_LSB+1+:PHC_T_RFCPB_W-1];
      phc_sch_rrefd_long_q <= |phc_fpu_tbl[PHC_T_RREFD_LSB+1+:PHC_T_RREFD_W-1];
      phc_sch_mrd_long_q   <= |phc_fpu_tbl[PHC_T_MRD_LSB+1+:PHC_T_MRD_W-1];
      phc_sch_xp_long_q    <= |phc_fpu_tbl[PHC_T_XP_LSB+1+:PHC_T_XP_W-1];
      phc_sch_xs_long_q    <= |phc_fpu_tbl[PHC_T_XS_LSB+1+:PHC_T_XS_W-1];
      phc_sch_ccds_over_q  <= phc_sch_ccds > phc_sch_ccdl;
      phc_sch_rrds_over_q  <= phc_sch_rrds > phc_sch_rrdl;
    end
  end

  // command on the bus, not yet counted by the tracker
  wire [PHC_BANK_W-1:0] phc_sch_bus_row_bank = phc_sch_phy_row_bank_q;
  wire [PHC_BANK_W-1:0] phc_sch_bus_col_bank = phc_sch_phy_col_bank_q;
  wire [PHC_BG_W-1:0] phc_sch_bus_row_bg = phc_sch_bus_row_bank[PHC_BANK_W-1-:PHC_BG_W];
  wire [PHC_BG_W-1:0] phc_sch_bus_col_bg = phc_sch_bus_col_bank[PHC_BANK_W-1-:PHC_BG_W];
  wire [PHC_NUM_BANK-1:0] phc_sch_bus_row_hot = BANK_ONE << phc_sch_bus_row_bank;
  wire [PHC_NUM_BANK-1:0] phc_sch_bus_col_hot = BANK_ONE << phc_sch_bus_col_bank;
  wire phc_sch_bus_act = phc_sch_phy_row_valid_q && phc_sch_phy_row_type_q == PHC_ROW_ACT;
  wire phc_sch_bus_pre = phc_sch_phy_row_valid_q && phc_sch_phy_row_type_q == PHC_ROW_PRE;
  wire phc_sch_bus_prea = phc_sch_phy_row_valid_q && phc_sch_phy_row_type_q == PHC_ROW_PREA;
  wire phc_sch_bus_refab = phc_sch_phy_row_valid_q && phc_sch_phy_row_type_q == PHC_ROW_REFAB;
  wire phc_sch_bus_refpb = phc_sch_phy_row_valid_q && phc_sch_phy_row_type_q == PHC_ROW_REFPB;
  wire phc_sch_bus_sre = phc_sch_phy_row_valid_q && phc_sch_phy_row_type_q == PHC_ROW_SRE;
  wire phc_sch_bus_rd = phc_sch_phy_col_valid_q &&
      (phc_sch_phy_col_type_q == PHC_COL_RD || phc_sch_phy_col_type_q == PHC_COL_RDA);
  wire phc_sch_bus_wr = phc_sch_phy_col_valid_q &&
      (phc_sch_phy_col_type_q == PHC_COL_WR || phc_sch_phy_col_type_q == PHC_COL_WRA);
  wire phc_sch_bus_ap = phc_sch_phy_col_valid_q &&
      (phc_sch_phy_col_type_q == PHC_COL_RDA || phc_sch_phy_col_type_q == PHC_COL_WRA);

  // MRS, PDX and SRX hold off every command
  wire phc_sch_bus_stop = phc_sch_phy_row_valid_q &&
      ((phc_sch_phy_row_type_q == PHC_ROW_MRS && phc_sch_mrd_long_q) ||
       (phc_sch_phy_row_type_q == PHC_ROW_PDX && phc_sch_xp_long_q) ||
       (phc_sch_phy_row_type_q == PHC_ROW_SRX && phc_sch_xs_long_q));

  // bank groups of the bus commands
  reg [PHC_NUM_BANK-1:0] phc_sch_bus_row_group;
  reg [PHC_NUM_BANK-1:0] phc_sch_bus_col_group;
  integer b;
  always @(*) begin
    for (b = 0; b < PHC_NUM_BANK; b = b + 1) begin
      phc_sch_bus_row_group[b] = b[PHC_BANK_W-1-:PHC_BG_W] == phc_sch_bus_row_bg;
      phc_sch_bus_col_group[b] = b[PHC_BANK_W-1-:PHC_BG_W] == phc_sch_bus_col_bg;
    end
  end

  // bank state that the bus command changes, whatever the table
  wire [PHC_NUM_BANK-1:0] phc_sch_bus_act_bank =
      {PHC_NUM_BANK{phc_sch_bus_act}} & phc_sch_bus_row_hot;
  wire [PHC_NUM_BANK-1:0] phc_sch_bus_ap_bank = {PHC_NUM_BANK{phc_sch_bus_ap}} & phc_sch_bus_col_hot;
  wire [PHC_NUM_BANK-1:0] phc_sch_bus_pre_bank = {PHC_NUM_BANK{phc_sch_bus_prea}} |
      ({PHC_NUM_BANK{phc_sch_bus_pre}} & phc_sch_bus_row_hot);
  wire [PHC_NUM_BANK-1:0] phc_sch_bus_refpb_bank =
      {PHC_NUM_BANK{phc_sch_bus_refpb}} & phc_sch_bus_row_hot;
  wire [PHC_NUM_BANK-1:0] phc_sch_bus_closing = phc_sch_bus_pre_bank | phc_sch_bus_ap_bank;

  // pick masks for the command on the bus
  wire [PHC_NUM_BANK-1:0] phc_sch_act_mask = {PHC_NUM_BANK{phc_sch_bus_stop}} |
      phc_sch_bus_act_bank | phc_sch_bus_ap_bank |
      ({PHC_NUM_BANK{phc_sch_bus_act}} & ((phc_sch_bus_row_group & {PHC_NUM_BANK{phc_sch_rrdl_long_q}}) |
       (~phc_sch_bus_row_group & {PHC_NUM_BANK{phc_sch_rrds_long_q}}))) |
      {PHC_NUM_BANK{phc_sch_bus_act && phc_btt_faw_next}} |
      (phc_sch_bus_pre_bank & {PHC_NUM_BANK{phc_sch_rp_long_q}}) |
      {PHC_NUM_BANK{phc_sch_bus_refab && phc_sch_rfcab_long_q}} |
      (phc_sch_bus_refpb_bank & {PHC_NUM_BANK{phc_sch_rfcpb_long_q}}) |
      ({PHC_NUM_BANK{phc_sch_bus_refpb && phc_sch_rrefd_long_q}} & ~phc_sch_bus_row_hot);
  wire [PHC_NUM_BANK-1:0] phc_sch_pre_mask = {PHC_NUM_BANK{phc_sch_bus_stop}} |
      phc_sch_bus_act_bank | phc_sch_bus_closing |
      ({PHC_NUM_BANK{phc_sch_bus_wr || (phc_sch_bus_rd && phc_sch_rtp_long_q)}} &
       phc_sch_bus_col_hot);
  // PREA needs no open bank, so a PRE on the bus does not mask it. After an RDA with tRTP of one,
  // the tracker's tRAS readiness places the PREA exactly in the cycle the auto-precharge fires.
  wire phc_sch_prea_mask = phc_sch_bus_stop || (phc_sch_bus_act && phc_sch_ras_long_q) ||
      phc_sch_bus_prea || phc_sch_bus_wr || (phc_sch_bus_rd && phc_sch_rtp_long_q);
  wire [PHC_NUM_BANK-1:0] phc_sch_col_mask = {PHC_NUM_BANK{phc_sch_bus_stop}} |
      phc_sch_bus_act_bank | phc_sch_bus_closing;
  wire [PHC_NUM_BANK-1:0] phc_sch_rd_mask = phc_sch_col_mask | {PHC_NUM_BANK{phc_sch_bus_wr}} |
      ({PHC_NUM_BANK{phc_sch_bus_rd}} & ((phc_sch_bus_col_group & {PHC_NUM_BANK{phc_sch_ccdl_long_q}}) |
       (~phc_sch_bus_col_group & {PHC_NUM_BANK{phc_sch_ccds_long_q}})));
  wire [PHC_NUM_BANK-1:0] phc_sch_wr_mask = phc_sch_col_mask |
      {PHC_NUM_BANK{phc_sch_bus_rd && phc_sch_rtw_long_q}} |
      ({PHC_NUM_BANK{phc_sch_bus_wr}} & ((phc_sch_bus_col_group & {PHC_NUM_BANK{phc_sch_ccdl_long_q}}) |
       (~phc_sch_bus_col_group & {PHC_NUM_BANK{phc_sch_ccds_long_q}})));
  wire [PHC_NUM_BANK-1:0] phc_sch_refpb_mask = {PHC_NUM_BANK{phc_sch_bus_stop}} |
      phc_sch_bus_act_bank | phc_sch_bus_ap_bank |
      ({PHC_NUM_BANK{phc_sch_bus_act && phc_sch_rrds_long_q}} & ~phc_sch_bus_row_hot) |
      (phc_sch_bus_pre_bank & {PHC_NUM_BANK{phc_sch_rp_long_q}}) |
      {PHC_NUM_BANK{phc_sch_bus_refab && phc_sch_rfcab_long_q}} |
      (phc_sch_bus_refpb_bank & {PHC_NUM_BANK{phc_sch_rfcpb_long_q}}) |
      ({PHC_NUM_BANK{phc_sch_bus_refpb && phc_sch_rrefd_long_q}} & ~phc_sch_bus_row_hot);
  wire phc_sch_refab_mask = phc_sch_bus_stop || phc_sch_bus_act || phc_sch_bus_ap ||
      ((phc_sch_bus_pre || phc_sch_bus_prea) && phc_sch_rp_long_q) ||
      (phc_sch_bus_refab && phc_sch_rfcab_long_q) || (phc_sch_bus_refpb && phc_sch_rfcpb_long_q);

  // with tRP of one, an ACT may follow the PRE on the bus in the next cycle
  wire [PHC_NUM_BANK-1:0] phc_sch_act_after_pre = phc_sch_bus_pre_bank &
      phc_btt_act_after_pre_ok & {PHC_NUM_BANK{!phc_sch_rp_long_q}};

  // command gating
  wire phc_sch_col_allowed = !phc_fpu_sch_hold && !phc_fpu_row_valid;
  wire phc_sch_ref_bank_pre = phc_ref_req_valid && phc_ref_req_type == PHC_ROW_PRE;
  wire [PHC_NUM_BANK-1:0] phc_sch_ref_mask =
      (phc_ref_req_valid && phc_ref_req_type == PHC_ROW_PREA) ? {PHC_NUM_BANK{1'b1}} :
      (phc_sch_ref_bank_pre ? (BANK_ONE << {phc_ref_req_bg, phc_ref_req_ba}) :
       {PHC_NUM_BANK{1'b0}});
  wire [PHC_NUM_BANK-1:0] phc_sch_col_base = phc_btt_bank_open & ~phc_ref_force & ~phc_sch_ref_mask;

  // the read on the bus is not yet in the issued-read fifo
  wire phc_sch_irf_room = phc_rrp_irf_ready || (phc_rrp_irf_one_free && !phc_sch_irf_push_q);
  wire [PHC_NUM_BANK-1:0] phc_sch_rd_col_ok =
      phc_btt_rd_ok & phc_sch_col_base & ~phc_sch_rd_mask & {PHC_NUM_BANK{phc_sch_irf_room}};
  wire [PHC_NUM_BANK-1:0] phc_sch_wr_col_ok = phc_btt_wr_ok & phc_sch_col_base & ~phc_sch_wr_mask;

  // the claim of a REF on the bus ends with this cycle, so its banks take an ACT from the next
  wire [PHC_NUM_BANK-1:0] phc_sch_bus_ref_bank = phc_sch_bus_refpb_bank |
      {PHC_NUM_BANK{phc_sch_bus_refab}};
  wire [PHC_NUM_BANK-1:0] phc_sch_claim = phc_ref_claim & ~phc_sch_bus_ref_bank;

  // Every ACT waits while a claimed bank is closed, because an ACT to another bank restarts the
  // tRRD_S that its REFpb needs. A claimed bank with its ACT on the bus is open.
  wire phc_sch_ref_hold = |(phc_sch_claim & ~phc_btt_bank_open & ~phc_sch_bus_act_bank);

  // With tRRD_S above tRRD_L, the ACTs of one bank group follow each other at tRRD_L and each restarts
  // the tRRD_S that an ACT to another group waits for. So while the promoted head of the batch's queue
  // has its bank closed, only its own bank group takes an ACT. One head at a time, so two promoted
  // heads in different groups cannot bar each other.
  wire phc_sch_bar_rd = !phc_sch_batch_q && phc_sch_rq_over_q &&
      !phc_btt_bank_open[phc_sch_rq_head_bank_q];
  wire phc_sch_bar_wr = phc_sch_batch_q && phc_sch_wq_over_q &&
      !phc_btt_bank_open[phc_sch_wq_head_bank_q];
  wire [PHC_BG_W-1:0] phc_sch_bar_bg = phc_sch_batch_q ?
      phc_sch_wq_head_bank_q[PHC_BANK_W-1-:PHC_BG_W] : phc_sch_rq_head_bank_q[PHC_BANK_W-1-:PHC_BG_W];
  reg [PHC_NUM_BANK-1:0] phc_sch_bar_group;
  always @(*) begin
    for (b = 0; b < PHC_NUM_BANK; b = b + 1) begin
      phc_sch_bar_group[b] = b[PHC_BANK_W-1-:PHC_BG_W] == phc_sch_bar_bg;
    end
  end
  wire [PHC_NUM_BANK-1:0] phc_sch_act_bar =
      {PHC_NUM_BANK{phc_sch_rrds_over_q && (phc_sch_bar_rd || phc_sch_bar_wr)}} & ~phc_sch_bar_group;

  wire [PHC_NUM_BANK-1:0] phc_sch_act_ok =
      (phc_btt_act_ok | phc_sch_act_after_pre) & ~phc_sch_act_mask & ~phc_sch_claim &
      ~phc_sch_act_bar & {PHC_NUM_BANK{!phc_sch_ref_hold}};

  wire phc_sch_promo_rd = !phc_sch_batch && phc_sch_rq_over_q;
  wire phc_sch_promo_wr = phc_sch_batch && phc_sch_wq_over_q;

  // column winner
  wire phc_sch_col_win = phc_sch_rq_col_valid || phc_sch_wq_col_valid;
  wire phc_sch_col_is_wr = phc_sch_wq_col_valid;
  wire phc_sch_col_win_ap = phc_sch_col_is_wr ? phc_sch_wq_col_ap : phc_sch_rq_col_ap;
  wire [PHC_BANK_W-1:0] phc_sch_col_win_bank =
      phc_sch_col_is_wr ? phc_sch_wq_col_bank : phc_sch_rq_col_bank;
  wire [PHC_COL_W-1:0] phc_sch_col_win_col =
      phc_sch_col_is_wr ? phc_sch_wq_col_col : phc_sch_rq_col_col;
  wire [PHC_COL_TYPE_W-1:0] phc_sch_col_win_type = phc_sch_col_is_wr ?
      (phc_sch_col_win_ap ? PHC_COL_WRA : PHC_COL_WR) :
      (phc_sch_col_win_ap ? PHC_COL_RDA : PHC_COL_RD);

  // scheduler row request
  wire phc_sch_cur_row_valid = phc_sch_batch ? phc_sch_wq_row_valid : phc_sch_rq_row_valid;
  wire phc_sch_cur_needs_row = phc_sch_batch ? phc_sch_wq_needs_row : phc_sch_rq_needs_row;
  wire phc_sch_other_act_valid = !phc_sch_cur_needs_row &&
      (phc_sch_batch ? phc_sch_rq_act_valid : phc_sch_wq_act_valid);
  wire phc_sch_sched_valid = phc_sch_cur_row_valid || phc_sch_other_act_valid;
  wire phc_sch_sched_act = phc_sch_cur_row_valid ?
      (phc_sch_batch ? phc_sch_wq_row_act : phc_sch_rq_row_act) : 1'b1;
  wire [PHC_BANK_W-1:0] phc_sch_sched_bank = phc_sch_cur_row_valid ?
      (phc_sch_batch ? phc_sch_wq_row_bank : phc_sch_rq_row_bank) :
      (phc_sch_batch ? phc_sch_rq_act_bank : phc_sch_wq_act_bank);
  wire [PHC_ROW_W-1:0] phc_sch_sched_addr = phc_sch_cur_row_valid ?
      (phc_sch_batch ? phc_sch_wq_row_addr : phc_sch_rq_row_addr) :
      (phc_sch_batch ? phc_sch_rq_act_addr : phc_sch_wq_act_addr);

  // refresh request legality
  wire [PHC_BANK_W-1:0] phc_sch_ref_bank = {phc_ref_req_bg, phc_ref_req_ba};
  reg phc_sch_ref_ok;
  always @(*) begin
    case (phc_ref_req_type)
      PHC_ROW_PRE:
      phc_sch_ref_ok = phc_btt_pre_ok[phc_sch_ref_bank] && !phc_sch_pre_mask[phc_sch_ref_bank];
      PHC_ROW_PREA: phc_sch_ref_ok = phc_btt_prea_ok && !phc_sch_prea_mask;
      PHC_ROW_REFAB: phc_sch_ref_ok = phc_btt_refab_ok && !phc_sch_refab_mask;
      PHC_ROW_REFPB:
      phc_sch_ref_ok = phc_btt_refpb_ok[phc_sch_ref_bank] && !phc_sch_refpb_mask[phc_sch_ref_bank];
      default: phc_sch_ref_ok = 1'b0;
    endcase
  end

  // the engine decides an opportunistic refresh from busy flags two cycles old, so the grant checks
  // this cycle's flags as well, and a refresh to a bank queued since then waits
  wire [PHC_NUM_BANK-1:0] phc_sch_ref_target = (phc_ref_req_type == PHC_ROW_REFAB) ?
      {PHC_NUM_BANK{1'b1}} : (BANK_ONE << phc_sch_ref_bank);
  wire phc_sch_ref_idle = phc_ref_req_urgent || !(|(phc_sch_bank_busy_q & phc_sch_ref_target));

  // row arbitration
  wire phc_sch_row_open = !phc_fpu_row_valid && !phc_fpu_sch_hold;
  // the engine learns of its grant from the bus, so its request of the grant cycle is stale
  wire phc_sch_ref_ready = phc_ref_req_valid && !phc_sch_ref_grant_q && phc_sch_ref_ok;
  wire phc_sch_sel_urgent = phc_sch_row_open && phc_sch_ref_ready && phc_ref_req_urgent;
  wire phc_sch_sel_sched = phc_sch_row_open && !phc_sch_sel_urgent && phc_sch_sched_valid;
  wire phc_sch_sel_ref = phc_sch_row_open && phc_sch_ref_ready && phc_sch_ref_idle &&
      !phc_sch_sel_sched;

  reg phc_sch_row_win;
  reg [PHC_ROW_TYPE_W-1:0] phc_sch_row_win_type;
  reg [PHC_BANK_W-1:0] phc_sch_row_win_bank;
  reg [PHC_ROW_W-1:0] phc_sch_row_win_addr;
  always @(*) begin
    phc_sch_row_win = 1'b1;
    phc_sch_row_win_type = phc_fpu_row_type;
    phc_sch_row_win_bank = {PHC_BANK_W{1'b0}};
    phc_sch_row_win_addr = phc_fpu_row_addr;
    if (phc_fpu_row_valid) begin
      phc_sch_row_win = 1'b1;
    end else if (phc_sch_sel_sched) begin
      phc_sch_row_win_type = phc_sch_sched_act ? PHC_ROW_ACT : PHC_ROW_PRE;
      phc_sch_row_win_bank = phc_sch_sched_bank;
      phc_sch_row_win_addr = phc_sch_sched_act ? phc_sch_sched_addr : {PHC_ROW_W{1'b0}};
    end else if (phc_sch_sel_ref) begin
      phc_sch_row_win_type = phc_ref_req_type;
      phc_sch_row_win_bank = phc_sch_ref_bank;
      phc_sch_row_win_addr = {PHC_ROW_W{1'b0}};
    end else begin
      phc_sch_row_win = 1'b0;
      phc_sch_row_win_type = {PHC_ROW_TYPE_W{1'b0}};
      phc_sch_row_win_addr = {PHC_ROW_W{1'b0}};
    end
  end

  // flag updates from the bus commands
  wire phc_sch_upd_act = phc_sch_bus_act;
  wire [PHC_NUM_BANK-1:0] phc_sch_upd_close = phc_sch_bus_closing | phc_sch_bus_refpb_bank |
      {PHC_NUM_BANK{phc_sch_bus_refab || phc_sch_bus_sre}};

  // an inserted entry takes the bank state after the bus command of this cycle, like the queued
  // entries, and this cycle's pick reaches its flag through the next cycle's update
  wire phc_sch_ins_open = phc_btt_bank_open[phc_sch_ins_bank] &&
      phc_btt_bank_row[phc_sch_ins_bank*PHC_ROW_W+:PHC_ROW_W] == phc_sch_ins_row;
  wire phc_sch_ins_flag = phc_sch_bus_act_bank[phc_sch_ins_bank] ?
      (phc_sch_phy_row_addr_q == phc_sch_ins_row) :
      (phc_sch_ins_open && !phc_sch_upd_close[phc_sch_ins_bank]);

  // Links to the youngest matching write. When that write issues in the same cycle, the queues clear
  // the link with the issue they register, so the link waits for no column pick.
  wire phc_sch_wr_issue = phc_sch_wq_col_valid;
  wire phc_sch_ins_link = phc_sch_wq_search_hit;

  // a bank is precharged only with no hit queued to it, and a promoted entry skips the younger hits
  wire [PHC_NUM_BANK-1:0] phc_sch_promo_pre_ok = phc_btt_pre_ok & ~phc_sch_pre_mask;
  wire [PHC_NUM_BANK-1:0] phc_sch_pre_ok = phc_sch_promo_pre_ok & ~phc_sch_any_hit_q;
  wire phc_sch_promo_rd_pre = phc_sch_promo_pre_ok[phc_sch_rq_head_bank_q] &&
      !phc_sch_wq_older_hit_q[phc_sch_rq_head_bank_q];
  wire phc_sch_promo_wr_pre = phc_sch_promo_pre_ok[phc_sch_wq_head_bank_q] &&
      !phc_sch_rq_older_hit_q[phc_sch_wq_head_bank_q];

  phc_sch_rq u_rq (
      .clk(clk),
      .rst_n(rst_n),
      .phc_sch_q_ins_valid(phc_fe_rq_valid),
      .phc_sch_q_ins_bank(phc_sch_ins_bank),
      .phc_sch_q_ins_row(phc_sch_ins_row),
      .phc_sch_q_ins_col(phc_sch_ins_col),
      .phc_sch_q_ins_slot(phc_fe_rq_slot),
      .phc_sch_q_ins_flag(phc_sch_ins_flag),
      .phc_sch_q_ins_link(phc_sch_ins_link),
      .phc_sch_q_ins_link_slot(phc_sch_wq_search_slot),
      .phc_sch_q_now(phc_sch_now_q),
      .phc_sch_q_col_enable(phc_sch_rq_col_enable),
      .phc_sch_q_col_ok(phc_sch_rd_col_ok),
      .phc_sch_q_last_bg(phc_sch_last_bg_q),
      .phc_sch_q_ccd_s_over(phc_sch_ccds_over_q),
      .phc_sch_q_promo(phc_sch_rq_over_q),
      .phc_sch_q_promo_pre_ok(phc_sch_promo_rd_pre),
      .phc_sch_q_act_ok(phc_sch_act_ok),
      .phc_sch_q_pre_ok(phc_sch_pre_ok),
      .phc_sch_q_other_hit(phc_sch_other_hit_q),
      .phc_sch_q_upd_act(phc_sch_upd_act),
      .phc_sch_q_upd_bank(phc_sch_phy_row_bank_q),
      .phc_sch_q_upd_row(phc_sch_phy_row_addr_q),
      .phc_sch_q_upd_close(phc_sch_upd_close),
      .phc_sch_q_wr_issue(phc_sch_wr_issue),
      .phc_sch_q_wr_issue_slot(phc_sch_wq_col_slot),
      .phc_sch_q_search_bank(phc_sch_ins_bank),
      .phc_sch_q_search_row(phc_sch_ins_row),
      .phc_sch_q_search_col(phc_sch_ins_col),
      .phc_sch_q_older_ts(phc_sch_wq_head_ts_q),
      .phc_sch_q_second_ts(phc_sch_wq_second_ts_q),
      .phc_sch_q_other_older_hit(phc_sch_wq_older_hit_q),
      .phc_sch_q_other_old(phc_sch_wq_head_old),
      .phc_sch_q_other_second_old(phc_sch_wq_second_old),
      .phc_sch_q_other_head_issue(phc_sch_wq_head_issue),
      .phc_sch_q_age_cap(phc_sch_age_cap),
      .phc_sch_q_claim(phc_sch_claim),
      .phc_sch_q_force(phc_ref_force),
      .phc_sch_q_col_ready(phc_sch_rq_col_ready),
      .phc_sch_q_col_bank(phc_sch_rq_col_bank),
      .phc_sch_q_col_col(phc_sch_rq_col_col),
      .phc_sch_q_col_slot(phc_sch_rq_col_slot),
      .phc_sch_q_col_ap(phc_sch_rq_col_ap),
      .phc_sch_q_row_valid(phc_sch_rq_row_valid),
      .phc_sch_q_row_act(phc_sch_rq_row_act),
      .phc_sch_q_row_bank(phc_sch_rq_row_bank),
      .phc_sch_q_row_addr(phc_sch_rq_row_addr),
      .phc_sch_q_act_valid(phc_sch_rq_act_valid),
      .phc_sch_q_act_bank(phc_sch_rq_act_bank),
      .phc_sch_q_act_addr(phc_sch_rq_act_addr),
      .phc_sch_q_needs_row(phc_sch_rq_needs_row),
      .phc_sch_q_head_valid_q(phc_sch_rq_head_valid_q),
      .phc_sch_q_head_bank_q(phc_sch_rq_head_bank_q),
      .phc_sch_q_head_link(phc_sch_rq_head_link),
      .phc_sch_q_head_ts_q(phc_sch_rq_head_ts_q),
      .phc_sch_q_head_old(phc_sch_rq_head_old),
      .phc_sch_q_second_ts_q(phc_sch_rq_second_ts_q),
      .phc_sch_q_second_old(phc_sch_rq_second_old),
      .phc_sch_q_head_pick(phc_sch_rq_head_pick),
      .phc_sch_q_over_q(phc_sch_rq_over_q),
      .phc_sch_q_older_hit_q(phc_sch_rq_older_hit_q),
      .phc_sch_q_search_hit(phc_sch_rq_search_hit),
      .phc_sch_q_search_slot(phc_sch_rq_search_slot),
      .phc_sch_q_hit_ge1(phc_sch_rq_ge1),
      .phc_sch_q_hit_ge2(phc_sch_rq_ge2),
      .phc_sch_q_queue_hit(phc_sch_rq_queue_hit),
      .phc_sch_q_busy_d(phc_sch_rq_busy_d),
      .phc_sch_q_busy_issue_d(phc_sch_rq_busy_issue_d),
      .phc_sch_q_progress_head(phc_sch_rq_progress_head),
      .phc_sch_q_progress_hit(phc_sch_rq_progress_hit),
      .phc_sch_q_progress_miss(phc_sch_rq_progress_miss),
      .phc_sch_q_count_q(phc_sch_rq_count_q)
  );

  phc_sch_wq u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .phc_sch_q_ins_valid(phc_fe_wq_valid),
      .phc_sch_q_ins_bank(phc_sch_ins_bank),
      .phc_sch_q_ins_row(phc_sch_ins_row),
      .phc_sch_q_ins_col(phc_sch_ins_col),
      .phc_sch_q_ins_slot(phc_fe_wq_slot),
      .phc_sch_q_ins_flag(phc_sch_ins_flag),
      .phc_sch_q_ins_link(phc_sch_ins_link),
      .phc_sch_q_ins_link_slot(phc_sch_wq_search_slot),
      .phc_sch_q_now(phc_sch_now_q),
      .phc_sch_q_col_enable(phc_sch_wq_col_enable),
      .phc_sch_q_col_ok(phc_sch_wr_col_ok),
      .phc_sch_q_last_bg(phc_sch_last_bg_q),
      .phc_sch_q_ccd_s_over(phc_sch_ccds_over_q),
      .phc_sch_q_promo(phc_sch_wq_over_q),
      .phc_sch_q_promo_pre_ok(phc_sch_promo_wr_pre),
      .phc_sch_q_act_ok(phc_sch_act_ok),
      .phc_sch_q_pre_ok(phc_sch_pre_ok),
      .phc_sch_q_other_hit(phc_sch_other_hit_q),
      .phc_sch_q_upd_act(phc_sch_upd_act),
      .phc_sch_q_upd_bank(phc_sch_phy_row_bank_q),
      .phc_sch_q_upd_row(phc_sch_phy_row_addr_q),
      .phc_sch_q_upd_close(phc_sch_upd_close),
      .phc_sch_q_wr_issue(phc_sch_wr_issue),
      .phc_sch_q_wr_issue_slot(phc_sch_wq_col_slot),
      .phc_sch_q_search_bank(phc_sch_ins_bank),
      .phc_sch_q_search_row(phc_sch_ins_row),
      .phc_sch_q_search_col(phc_sch_ins_col),
      .phc_sch_q_older_ts(phc_sch_rq_head_ts_q),
      .phc_sch_q_second_ts(phc_sch_rq_second_ts_q),
      .phc_sch_q_other_older_hit(phc_sch_rq_older_hit_q),
      .phc_sch_q_other_old(phc_sch_rq_head_old),
      .phc_sch_q_other_second_old(phc_sch_rq_second_old),
      .phc_sch_q_other_head_issue(phc_sch_rq_head_issue),
      .phc_sch_q_age_cap(phc_sch_age_cap),
      .phc_sch_q_claim(phc_sch_claim),
      .phc_sch_q_force(phc_ref_force),
      .phc_sch_q_col_ready(phc_sch_wq_col_ready),
      .phc_sch_q_col_bank(phc_sch_wq_col_bank),
      .phc_sch_q_col_col(phc_sch_wq_col_col),
      .phc_sch_q_col_slot(phc_sch_wq_col_slot),
      .phc_sch_q_col_ap(phc_sch_wq_col_ap),
      .phc_sch_q_row_valid(phc_sch_wq_row_valid),
      .phc_sch_q_row_act(phc_sch_wq_row_act),
      .phc_sch_q_row_bank(phc_sch_wq_row_bank),
      .phc_sch_q_row_addr(phc_sch_wq_row_addr),
      .phc_sch_q_act_valid(phc_sch_wq_act_valid),
      .phc_sch_q_act_bank(phc_sch_wq_act_bank),
      .phc_sch_q_act_addr(phc_sch_wq_act_addr),
      .phc_sch_q_needs_row(phc_sch_wq_needs_row),
      .phc_sch_q_head_valid_q(phc_sch_wq_head_valid_q),
      .phc_sch_q_head_bank_q(phc_sch_wq_head_bank_q),
      .phc_sch_q_head_link(phc_sch_wq_head_link),
      .phc_sch_q_head_ts_q(phc_sch_wq_head_ts_q),
      .phc_sch_q_head_old(phc_sch_wq_head_old),
      .phc_sch_q_second_ts_q(phc_sch_wq_second_ts_q),
      .phc_sch_q_second_old(phc_sch_wq_second_old),
      .phc_sch_q_head_pick(phc_sch_wq_head_pick),
      .phc_sch_q_over_q(phc_sch_wq_over_q),
      .phc_sch_q_older_hit_q(phc_sch_wq_older_hit_q),
      .phc_sch_q_search_hit(phc_sch_wq_search_hit),
      .phc_sch_q_search_slot(phc_sch_wq_search_slot),
      .phc_sch_q_hit_ge1(phc_sch_wq_ge1),
      .phc_sch_q_hit_ge2(phc_sch_wq_ge2),
      .phc_sch_q_queue_hit(phc_sch_wq_queue_hit),
      .phc_sch_q_busy_d(phc_sch_wq_busy_d),
      .phc_sch_q_busy_issue_d(phc_sch_wq_busy_issue_d),
      .phc_sch_q_progress_head(phc_sch_wq_progress_head),
      .phc_sch_q_progress_hit(phc_sch_wq_progress_hit),
      .phc_sch_q_progress_miss(phc_sch_wq_progress_miss),
      .phc_sch_q_count_q(phc_sch_wq_count_q)
  );

  // per-bank hit summary for the next cycle
  wire [PHC_NUM_BANK-1:0] phc_sch_ins_hit = (phc_sch_ins_valid && phc_sch_ins_flag) ?
      (BANK_ONE << phc_sch_ins_bank) : {PHC_NUM_BANK{1'b0}};
  wire [PHC_NUM_BANK-1:0] phc_sch_any_hit_d = phc_sch_rq_ge1 | phc_sch_wq_ge1 | phc_sch_ins_hit;
  wire [PHC_NUM_BANK-1:0] phc_sch_other_hit_d = phc_sch_rq_ge2 | phc_sch_wq_ge2 |
      (phc_sch_rq_ge1 & phc_sch_wq_ge1) | (phc_sch_ins_hit & (phc_sch_rq_ge1 | phc_sch_wq_ge1));

  // progress by time alone, with the other queue's hits applied per bank at the last level
  wire phc_sch_rq_progress = phc_sch_rq_progress_head ||
      |(phc_sch_rq_progress_hit | (phc_sch_rq_progress_miss & ~phc_sch_wq_queue_hit));
  wire phc_sch_wq_progress = phc_sch_wq_progress_head ||
      |(phc_sch_wq_progress_hit | (phc_sch_wq_progress_miss & ~phc_sch_rq_queue_hit));

  // batch switching
  wire phc_sch_batch_done = phc_sch_batch_cnt_q >= phc_sch_min_batch;

  // promoted heads that wait on the other queue
  wire phc_sch_rd_needs_wr = phc_sch_rq_over_q &&
      (phc_sch_rq_head_link || phc_sch_wq_older_hit_q[phc_sch_rq_head_bank_q]);
  wire phc_sch_wr_needs_rd = phc_sch_wq_over_q && phc_sch_rq_older_hit_q[phc_sch_wq_head_bank_q];

  // a batch is held for its first promoted head until it issues, and for a promoted head of the
  // other queue that waits on it, but for one head only, so a queue of capped heads cannot keep it
  wire phc_sch_rd_pending = phc_sch_rq_over_q && !phc_sch_promo_done_q && !phc_sch_rd_needs_wr;
  wire phc_sch_wr_pending = phc_sch_wq_over_q && !phc_sch_promo_done_q && !phc_sch_wr_needs_rd;
  wire phc_sch_rd_hold = phc_sch_rd_pending || phc_sch_wr_needs_rd;
  wire phc_sch_wr_hold = phc_sch_wr_pending || phc_sch_rd_needs_wr;

  wire phc_sch_to_write = phc_sch_wq_head_valid_q &&
      (!phc_sch_rq_head_valid_q || !phc_sch_rq_progress || phc_sch_rq_head_link ||
       (phc_sch_batch_done && !phc_sch_rd_hold &&
        (phc_sch_wq_count_q >= phc_sch_wm_high || phc_sch_wq_over_q || phc_sch_rd_needs_wr)));
  wire phc_sch_to_read = phc_sch_rq_head_valid_q &&
      (!phc_sch_wq_head_valid_q || !phc_sch_wq_progress ||
       (phc_sch_batch_done && !phc_sch_wr_hold &&
        (phc_sch_wq_count_q <= phc_sch_wm_low || phc_sch_rq_over_q || phc_sch_wr_needs_rd)));
  wire phc_sch_switch = phc_sch_batch_q ? phc_sch_to_read : phc_sch_to_write;

  // The turn applies to the pick of the cycle that decides it. Both queues pick in parallel and the
  // turn only selects between them, so it waits for no pick.
  assign phc_sch_batch = phc_sch_batch_q ^ phc_sch_switch;
  assign phc_sch_rq_col_enable = phc_sch_col_allowed && !phc_sch_batch;
  assign phc_sch_wq_col_enable = phc_sch_col_allowed && phc_sch_batch;

  // The enable reaches every entry of its queue through a wide buffer tree, so it is applied to the
  // queues' picks here and enters the queues only for their own state.
  assign phc_sch_rq_col_valid = phc_sch_rq_col_enable && phc_sch_rq_col_ready;
  assign phc_sch_wq_col_valid = phc_sch_wq_col_enable && phc_sch_wq_col_ready;
  assign phc_sch_rq_head_issue = phc_sch_rq_col_enable && phc_sch_rq_head_pick;
  assign phc_sch_wq_head_issue = phc_sch_wq_col_enable && phc_sch_wq_head_pick;

  // younger entries of a promoted head's bank take no column, so a column there is the head's
  wire phc_sch_promo_issue =
      (phc_sch_promo_rd && phc_sch_rq_col_valid && phc_sch_rq_col_bank == phc_sch_rq_head_bank_q) ||
      (phc_sch_promo_wr && phc_sch_wq_col_valid && phc_sch_wq_col_bank == phc_sch_wq_head_bank_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_sch_now_q <= {TS_W{1'b0}};
      phc_sch_batch_q <= 1'b0;
      phc_sch_batch_cnt_q <= {PHC_C_MIN_BATCH_W{1'b0}};
      phc_sch_promo_done_q <= 1'b0;
      phc_sch_last_bg_q <= {PHC_BG_W{1'b0}};
      phc_sch_any_hit_q <= {PHC_NUM_BANK{1'b0}};
      phc_sch_other_hit_q <= {PHC_NUM_BANK{1'b0}};
      phc_sch_bank_busy_q <= {PHC_NUM_BANK{1'b0}};
    end else begin
      phc_sch_now_q <= phc_sch_now_q + 1'b1;
      phc_sch_any_hit_q <= phc_sch_any_hit_d;
      phc_sch_other_hit_q <= phc_sch_other_hit_d;
      phc_sch_bank_busy_q <= (phc_sch_rq_col_enable ? phc_sch_rq_busy_issue_d : phc_sch_rq_busy_d) |
          (phc_sch_wq_col_enable ? phc_sch_wq_busy_issue_d : phc_sch_wq_busy_d);
      if (phc_sch_col_win) phc_sch_last_bg_q <= phc_sch_col_win_bank[PHC_BANK_W-1-:PHC_BG_W];
      // the column of a turn cycle is the first of the new batch
      if (phc_sch_switch) begin
        phc_sch_batch_q <= !phc_sch_batch_q;
        phc_sch_promo_done_q <= phc_sch_promo_issue;
        phc_sch_batch_cnt_q <= {{(PHC_C_MIN_BATCH_W - 1) {1'b0}}, phc_sch_col_win};
      end else begin
        if (phc_sch_promo_issue) phc_sch_promo_done_q <= 1'b1;
        if (phc_sch_col_win && phc_sch_batch_cnt_q != {PHC_C_MIN_BATCH_W{1'b1}}) begin
          phc_sch_batch_cnt_q <= phc_sch_batch_cnt_q + 1'b1;
        end
      end
    end
  end

  // phy command registers, the column type held at zero between commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_sch_phy_row_valid_q <= 1'b0;
      phc_sch_phy_row_type_q  <= {PHC_ROW_TYPE_W{1'b0}};
      phc_sch_phy_row_bank_q  <= {PHC_BANK_W{1'b0}};
      phc_sch_phy_row_addr_q  <= {PHC_ROW_W{1'b0}};
      phc_sch_phy_col_valid_q <= 1'b0;
      phc_sch_phy_col_type_q  <= {PHC_COL_TYPE_W{1'b0}};
      phc_sch_phy_col_bank_q  <= {PHC_BANK_W{1'b0}};
      phc_sch_phy_col_addr_q  <= {PHC_COL_W{1'b0}};
    end else begin
      phc_sch_phy_row_valid_q <= phc_sch_row_win;
      phc_sch_phy_row_type_q  <= phc_sch_row_win_type;
      phc_sch_phy_row_bank_q  <= phc_sch_row_win_bank;
      phc_sch_phy_row_addr_q  <= phc_sch_row_win_addr;
      phc_sch_phy_col_valid_q <= phc_sch_col_win;
      phc_sch_phy_col_type_q  <= phc_sch_col_win ? phc_sch_col_win_type : {PHC_COL_TYPE_W{1'b0}};
      phc_sch_phy_col_bank_q  <= phc_sch_col_win_bank;
      phc_sch_phy_col_addr_q  <= phc_sch_col_win_col;
    end
  end

  // write data delay line, entered at index WL-2 so the buffer read lands at T+WL-1
  wire [PHC_T_WL_W-1:0] phc_sch_seq_index = phc_sch_wl - SEQ_ENTRY;
  reg [SEQ_LEN-1:0] phc_sch_seq_valid_d;
  integer i;
  always @(*) begin
    phc_sch_seq_valid_d = {1'b0, phc_sch_seq_valid_q[SEQ_LEN-1:1]};
    for (i = 0; i < SEQ_LEN; i = i + 1) begin
      if (phc_sch_wr_issue && phc_sch_seq_index == i[PHC_T_WL_W-1:0]) begin
        phc_sch_seq_valid_d[i] = 1'b1;
      end
    end
  end

  // write slots in pick order, one entry per buffer slot; WL changes only at a configuration load
  // with the line empty, so writes leave the line in the order they entered it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_sch_seq_push_q <= {PHC_WSLOT_W{1'b0}};
      phc_sch_seq_pop_q  <= {PHC_WSLOT_W{1'b0}};
    end else begin
      if (phc_sch_wr_issue) begin
        phc_sch_seq_push_q <= phc_sch_seq_push_q + 1'b1;
      end
      if (phc_sch_seq_valid_q[0]) begin
        phc_sch_seq_pop_q <= phc_sch_seq_pop_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (phc_sch_wr_issue) begin
      phc_sch_seq_slot_q[phc_sch_seq_push_q*PHC_WSLOT_W+:PHC_WSLOT_W] <= phc_sch_wq_col_slot;
    end
  end

  // a write issue always sets a stage of the line, so it stands in for the line's next state and
  // keeps the column pick off the wide OR
  wire phc_sch_seq_busy_d = |phc_sch_seq_valid_q || phc_sch_wr_issue || phc_sch_seq_data_q ||
      phc_sch_seq_beat1_q;

  // A queue is empty next when it holds nothing and takes no insert, or holds one entry that issues. An
  // insert into an empty queue cannot meet a column pick of that queue, and the counts stay below their
  // wrap, so this is the next count's zero without the adder.
  wire phc_sch_rq_empty_d = !phc_fe_rq_valid && (phc_sch_rq_col_valid ?
      phc_sch_rq_count_q == {{(RQ_CNT_W - 1) {1'b0}}, 1'b1} : phc_sch_rq_count_q == {RQ_CNT_W{1'b0}});
  wire phc_sch_wq_empty_d = !phc_fe_wq_valid && (phc_sch_wq_col_valid ?
      phc_sch_wq_count_q == {{(WQ_CNT_W - 1) {1'b0}}, 1'b1} : phc_sch_wq_count_q == {WQ_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_sch_seq_valid_q <= {SEQ_LEN{1'b0}};
      phc_sch_seq_data_q <= 1'b0;
      phc_sch_seq_beat1_q <= 1'b0;
      phc_sch_wdata_valid_q <= 1'b0;
      phc_sch_empty_q <= 1'b1;
      phc_sch_bus_active_q <= 1'b0;
      phc_sch_ref_grant_q <= 1'b0;
      phc_sch_irf_push_q <= 1'b0;
    end else begin
      phc_sch_seq_valid_q <= phc_sch_seq_valid_d;
      phc_sch_seq_data_q <= phc_sch_seq_valid_q[0];
      phc_sch_seq_beat1_q <= phc_sch_seq_data_q;
      phc_sch_wdata_valid_q <= phc_sch_seq_data_q || phc_sch_seq_beat1_q;
      phc_sch_bus_active_q <= phc_sch_col_win || (phc_sch_row_win && !phc_fpu_row_valid);
      phc_sch_ref_grant_q <= phc_sch_sel_ref || phc_sch_sel_urgent;
      phc_sch_irf_push_q <= phc_sch_rq_col_valid;
      phc_sch_empty_q <= phc_sch_rq_empty_d && phc_sch_wq_empty_d && !phc_sch_seq_busy_d;
    end
  end

  always @(posedge clk) begin
    if (phc_sch_rq_col_valid) phc_sch_irf_slot_q <= phc_sch_rq_col_slot;
  end

  // beat 1 comes from the buffer's held read data, because a next read in the cycle before would
  // mean that beat 0 of the next write takes this cycle
  always @(posedge clk) begin
    if (phc_sch_seq_data_q) begin
      phc_sch_wdata_q <= phc_fe_wdb_rd_data[0+:PHC_PHY_DATA_W];
      phc_sch_wstrb_q <= phc_fe_wdb_rd_strb[0+:PHC_PHY_STRB_W];
    end else if (phc_sch_seq_beat1_q) begin
      phc_sch_wdata_q <= phc_fe_wdb_rd_data[PHC_PHY_DATA_W+:PHC_PHY_DATA_W];
      phc_sch_wstrb_q <= phc_fe_wdb_rd_strb[PHC_PHY_STRB_W+:PHC_PHY_STRB_W];
    end
  end

  // outputs
  assign phc_phy_row_valid = phc_sch_phy_row_valid_q;
  assign phc_phy_row_type = phc_sch_phy_row_type_q;
  assign phc_phy_row_bg = phc_sch_phy_row_bank_q[PHC_BANK_W-1-:PHC_BG_W];
  assign phc_phy_row_ba = phc_sch_phy_row_bank_q[0+:PHC_BA_W];
  assign phc_phy_row_addr = phc_sch_phy_row_addr_q;
  assign phc_phy_col_valid = phc_sch_phy_col_valid_q;
  assign phc_phy_col_type = phc_sch_phy_col_type_q;
  assign phc_phy_col_bg = phc_sch_phy_col_bank_q[PHC_BANK_W-1-:PHC_BG_W];
  assign phc_phy_col_ba = phc_sch_phy_col_bank_q[0+:PHC_BA_W];
  assign phc_phy_col_addr = phc_sch_phy_col_addr_q;
  assign phc_phy_wdata_valid = phc_sch_wdata_valid_q;
  assign phc_phy_wdata = phc_sch_wdata_q;
  assign phc_phy_wstrb = phc_sch_wstrb_q;
  assign phc_sch_wdb_rd_en = phc_sch_seq_valid_q[0];
  assign phc_sch_wdb_rd_slot = phc_sch_seq_slot_q[phc_sch_seq_pop_q*PHC_WSLOT_W+:PHC_WSLOT_W];
  assign phc_sch_irf_push = phc_sch_irf_push_q;
  assign phc_sch_irf_slot = phc_sch_irf_slot_q;
  assign phc_sch_ref_grant = phc_sch_ref_grant_q;
  assign phc_sch_bank_busy = phc_sch_bank_busy_q;
  assign phc_sch_empty = phc_sch_empty_q;
  assign phc_sch_bus_active = phc_sch_bus_active_q;

endmodule
