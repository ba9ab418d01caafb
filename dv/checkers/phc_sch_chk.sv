module phc_sch_chk (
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
    phc_sch_row_win,
    phc_sch_row_win_type,
    phc_sch_row_win_bank,
    phc_sch_col_win,
    phc_sch_col_win_type,
    phc_sch_col_win_bank,
    phc_sch_sel_ref,
    phc_sch_sel_urgent,
    phc_phy_row_valid,
    phc_phy_row_type,
    phc_phy_row_bg,
    phc_phy_row_ba,
    phc_phy_row_addr,
    phc_phy_col_valid,
    phc_phy_col_type,
    phc_phy_col_bg,
    phc_phy_col_ba,
    phc_sch_ref_grant,
    phc_sch_bus_active,
    phc_sch_irf_push,
    phc_sch_irf_slot,
    phc_rrp_irf_ready,
    phc_rrp_irf_one_free,
    phc_ref_req_valid,
    phc_ref_req_type,
    phc_ref_req_bg,
    phc_ref_req_ba,
    phc_ref_req_urgent,
    phc_ref_claim,
    phc_ref_force,
    phc_fpu_sch_hold,
    phc_fpu_row_valid,
    phc_fpu_row_type,
    phc_fpu_row_addr,
    phc_sch_rq_col_valid,
    phc_sch_rq_col_slot,
    phc_sch_wq_col_valid,
    phc_sch_wq_col_slot,
    phc_sch_rq_count_q,
    phc_sch_wq_count_q,
    phc_sch_rq_over_q,
    phc_sch_wq_over_q,
    phc_sch_rq_head_link,
    phc_sch_rq_older_hit_q,
    phc_sch_wq_older_hit_q,
    phc_sch_rq_needs_row,
    phc_sch_wq_needs_row,
    phc_sch_batch,
    phc_fpu_cfg,
    phc_fpu_tbl,
    phc_sch_wdb_rd_en,
    phc_sch_wdb_rd_slot,
    phc_chk_wq_valid_vec,
    phc_chk_wq_bank_vec,
    phc_chk_wq_row_vec,
    phc_chk_wq_col_vec,
    phc_chk_wq_slot_vec,
    phc_chk_rq_head_slot,
    phc_chk_wq_head_slot,
    phc_chk_rq_valid_vec,
    phc_chk_rq_bank_vec,
    phc_chk_rq_slot_vec,
    phc_chk_rq_flag_vec,
    phc_chk_rq_ts_vec,
    phc_chk_wq_flag_vec,
    phc_chk_wq_ts_vec,
    phc_chk_rq_old_count,
    phc_chk_wq_old_count,
    phc_chk_rq_row_vec,
    phc_chk_rq_link_vec,
    phc_chk_wq_link_vec
);

  /* verilator lint_off UNUSEDPARAM */
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CHK_TS_W = 13;

  input logic clk;
  input logic rst_n;
  input logic phc_fe_rq_valid;
  input logic [PHC_BG_W-1:0] phc_fe_rq_bg;
  input logic [PHC_BA_W-1:0] phc_fe_rq_ba;
  input logic [PHC_ROW_W-1:0] phc_fe_rq_row;
  input logic [PHC_COL_W-1:0] phc_fe_rq_col;
  input logic [PHC_RSLOT_W-1:0] phc_fe_rq_slot;
  input logic phc_fe_wq_valid;
  input logic [PHC_BG_W-1:0] phc_fe_wq_bg;
  input logic [PHC_BA_W-1:0] phc_fe_wq_ba;
  input logic [PHC_ROW_W-1:0] phc_fe_wq_row;
  input logic [PHC_COL_W-1:0] phc_fe_wq_col;
  input logic [PHC_WSLOT_W-1:0] phc_fe_wq_slot;
  input logic [PHC_NUM_BANK-1:0] phc_btt_act_ok;
  input logic [PHC_NUM_BANK-1:0] phc_btt_pre_ok;
  input logic [PHC_NUM_BANK-1:0] phc_btt_rd_ok;
  input logic [PHC_NUM_BANK-1:0] phc_btt_wr_ok;
  input logic [PHC_NUM_BANK-1:0] phc_btt_refpb_ok;
  input logic phc_btt_prea_ok;
  input logic phc_btt_refab_ok;
  input logic [PHC_NUM_BANK-1:0] phc_btt_bank_open;
  input logic [PHC_NUM_BANK*PHC_ROW_W-1:0] phc_btt_bank_row;
  input logic phc_btt_faw_next;
  input logic [PHC_NUM_BANK-1:0] phc_btt_act_after_pre_ok;
  input logic phc_sch_row_win;
  input logic [PHC_ROW_TYPE_W-1:0] phc_sch_row_win_type;
  input logic [PHC_BANK_W-1:0] phc_sch_row_win_bank;
  input logic phc_sch_col_win;
  input logic [PHC_COL_TYPE_W-1:0] phc_sch_col_win_type;
  input logic [PHC_BANK_W-1:0] phc_sch_col_win_bank;
  input logic phc_sch_sel_ref;
  input logic phc_sch_sel_urgent;
  input logic phc_phy_row_valid;
  input logic [PHC_ROW_TYPE_W-1:0] phc_phy_row_type;
  input logic [PHC_BG_W-1:0] phc_phy_row_bg;
  input logic [PHC_BA_W-1:0] phc_phy_row_ba;
  input logic [PHC_ROW_W-1:0] phc_phy_row_addr;
  input logic phc_phy_col_valid;
  input logic [PHC_COL_TYPE_W-1:0] phc_phy_col_type;
  input logic [PHC_BG_W-1:0] phc_phy_col_bg;
  input logic [PHC_BA_W-1:0] phc_phy_col_ba;
  input logic phc_sch_ref_grant;
  input logic phc_sch_bus_active;
  input logic phc_sch_irf_push;
  input logic [PHC_RSLOT_W-1:0] phc_sch_irf_slot;
  input logic phc_rrp_irf_ready;
  input logic phc_rrp_irf_one_free;
  input logic phc_ref_req_valid;
  input logic [PHC_ROW_TYPE_W-1:0] phc_ref_req_type;
  input logic [PHC_BG_W-1:0] phc_ref_req_bg;
  input logic [PHC_BA_W-1:0] phc_ref_req_ba;
  input logic phc_ref_req_urgent;
  input logic [PHC_NUM_BANK-1:0] phc_ref_claim;
  input logic [PHC_NUM_BANK-1:0] phc_ref_force;
  input logic phc_fpu_sch_hold;
  input logic phc_fpu_row_valid;
  input logic [PHC_ROW_TYPE_W-1:0] phc_fpu_row_type;
  input logic [PHC_ROW_W-1:0] phc_fpu_row_addr;
  input logic phc_sch_rq_col_valid;
  input logic [PHC_RSLOT_W-1:0] phc_sch_rq_col_slot;
  input logic phc_sch_wq_col_valid;
  input logic [PHC_WSLOT_W-1:0] phc_sch_wq_col_slot;
  input logic [PHC_RSLOT_W:0] phc_sch_rq_count_q;
  input logic [PHC_WSLOT_W:0] phc_sch_wq_count_q;
  input logic phc_sch_rq_over_q;
  input logic phc_sch_wq_over_q;
  input logic phc_sch_rq_head_link;
  input logic [PHC_NUM_BANK-1:0] phc_sch_rq_older_hit_q;
  input logic [PHC_NUM_BANK-1:0] phc_sch_wq_older_hit_q;
  input logic phc_sch_rq_needs_row;
  input logic phc_sch_wq_needs_row;
  input logic phc_sch_batch;
  // only the scheduler fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [PHC_CFG_W-1:0] phc_fpu_cfg;
  input logic [PHC_TBL_W-1:0] phc_fpu_tbl;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic phc_sch_wdb_rd_en;
  input logic [PHC_WSLOT_W-1:0] phc_sch_wdb_rd_slot;
  input logic [PHC_WQ_DEPTH-1:0] phc_chk_wq_valid_vec;
  input logic [PHC_WQ_DEPTH*PHC_BANK_W-1:0] phc_chk_wq_bank_vec;
  input logic [PHC_WQ_DEPTH*PHC_ROW_W-1:0] phc_chk_wq_row_vec;
  input logic [PHC_WQ_DEPTH*PHC_COL_W-1:0] phc_chk_wq_col_vec;
  input logic [PHC_WQ_DEPTH*PHC_WSLOT_W-1:0] phc_chk_wq_slot_vec;
  input logic [PHC_RSLOT_W-1:0] phc_chk_rq_head_slot;
  input logic [PHC_WSLOT_W-1:0] phc_chk_wq_head_slot;
  input logic [PHC_RQ_DEPTH-1:0] phc_chk_rq_valid_vec;
  input logic [PHC_RQ_DEPTH*PHC_BANK_W-1:0] phc_chk_rq_bank_vec;
  input logic [PHC_RQ_DEPTH*PHC_RSLOT_W-1:0] phc_chk_rq_slot_vec;
  input logic [PHC_RQ_DEPTH-1:0] phc_chk_rq_flag_vec;
  input logic [PHC_RQ_DEPTH*CHK_TS_W-1:0] phc_chk_rq_ts_vec;
  input logic [PHC_WQ_DEPTH-1:0] phc_chk_wq_flag_vec;
  input logic [PHC_WQ_DEPTH*CHK_TS_W-1:0] phc_chk_wq_ts_vec;
  input logic [PHC_RSLOT_W:0] phc_chk_rq_old_count;
  input logic [PHC_WSLOT_W:0] phc_chk_wq_old_count;
  input logic [PHC_RQ_DEPTH*PHC_ROW_W-1:0] phc_chk_rq_row_vec;
  input logic [PHC_RQ_DEPTH-1:0] phc_chk_rq_link_vec;
  input logic [PHC_WQ_DEPTH-1:0] phc_chk_wq_link_vec;

  // pick of this cycle, on the bus in the next
  wire [PHC_BANK_W-1:0] phc_chk_row_bank = phc_sch_row_win_bank;
  wire [PHC_BANK_W-1:0] phc_chk_col_bank = phc_sch_col_win_bank;
  wire phc_chk_col_is_rd = phc_sch_col_win_type == PHC_COL_RD || phc_sch_col_win_type == PHC_COL_RDA;
  wire phc_chk_col_is_ap = phc_sch_col_win_type == PHC_COL_RDA || phc_sch_col_win_type == PHC_COL_WRA;
  wire phc_chk_sch_row = phc_sch_row_win && !phc_fpu_row_valid;
  wire phc_chk_pick_act = phc_chk_sch_row && phc_sch_row_win_type == PHC_ROW_ACT;
  wire phc_chk_pick_pre = phc_chk_sch_row && phc_sch_row_win_type == PHC_ROW_PRE;
  wire phc_chk_pick_prea = phc_chk_sch_row && phc_sch_row_win_type == PHC_ROW_PREA;
  wire phc_chk_pick_refab = phc_chk_sch_row && phc_sch_row_win_type == PHC_ROW_REFAB;
  wire phc_chk_pick_refpb = phc_chk_sch_row && phc_sch_row_win_type == PHC_ROW_REFPB;
  wire phc_chk_pick_rd = phc_sch_col_win && phc_chk_col_is_rd;
  wire phc_chk_pick_wr = phc_sch_col_win && !phc_chk_col_is_rd;

  // command on the bus, which the tracker counts from the next cycle
  wire [PHC_BANK_W-1:0] phc_chk_bus_row_bank = {phc_phy_row_bg, phc_phy_row_ba};
  wire [PHC_BANK_W-1:0] phc_chk_bus_col_bank = {phc_phy_col_bg, phc_phy_col_ba};
  wire phc_chk_bus_act = phc_phy_row_valid && phc_phy_row_type == PHC_ROW_ACT;
  wire phc_chk_bus_pre = phc_phy_row_valid && phc_phy_row_type == PHC_ROW_PRE;
  wire phc_chk_bus_prea = phc_phy_row_valid && phc_phy_row_type == PHC_ROW_PREA;
  wire phc_chk_bus_refab = phc_phy_row_valid && phc_phy_row_type == PHC_ROW_REFAB;
  wire phc_chk_bus_refpb = phc_phy_row_valid && phc_phy_row_type == PHC_ROW_REFPB;
  wire phc_chk_bus_rd = phc_phy_col_valid &&
      (phc_phy_col_type == PHC_COL_RD || phc_phy_col_type == PHC_COL_RDA);
  wire phc_chk_bus_wr = phc_phy_col_valid &&
      (phc_phy_col_type == PHC_COL_WR || phc_phy_col_type == PHC_COL_WRA);
  wire phc_chk_bus_ap = phc_phy_col_valid &&
      (phc_phy_col_type == PHC_COL_RDA || phc_phy_col_type == PHC_COL_WRA);
  wire phc_chk_bus_sre = phc_phy_row_valid && phc_phy_row_type == PHC_ROW_SRE;

  // table values, each rule of the interface specification taken separately
  function automatic int phc_chk_field(int lsb, int width);
    return int'((phc_fpu_tbl >> lsb) & ((1 << width) - 1));
  endfunction

  wire phc_chk_same_col_group = phc_chk_col_bank[PHC_BANK_W-1-:PHC_BG_W] == phc_phy_col_bg;
  wire phc_chk_same_row_group = phc_chk_row_bank[PHC_BANK_W-1-:PHC_BG_W] == phc_phy_row_bg;

  // row of every queued unit by slot, from its insert
  logic [PHC_ROW_W-1:0] phc_chk_rd_row_q[PHC_RQ_DEPTH];
  logic [PHC_ROW_W-1:0] phc_chk_wr_row_q[PHC_WQ_DEPTH];
  always_ff @(posedge clk) begin
    if (phc_fe_rq_valid) phc_chk_rd_row_q[phc_fe_rq_slot] <= phc_fe_rq_row;
    if (phc_fe_wq_valid) phc_chk_wr_row_q[phc_fe_wq_slot] <= phc_fe_wq_row;
  end
  wire [PHC_ROW_W-1:0] phc_chk_col_row = phc_sch_wq_col_valid ?
      phc_chk_wr_row_q[phc_sch_wq_col_slot] : phc_chk_rd_row_q[phc_sch_rq_col_slot];

  // column legality, bank state after the bus command included
  a_col_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_win |-> phc_btt_bank_open[phc_chk_col_bank] &&
      phc_btt_bank_row[phc_chk_col_bank*PHC_ROW_W+:PHC_ROW_W] == phc_chk_col_row &&
      !((phc_chk_bus_act || phc_chk_bus_pre) && phc_chk_bus_row_bank == phc_chk_col_bank) &&
      !phc_chk_bus_prea && !(phc_chk_bus_ap && phc_chk_bus_col_bank == phc_chk_col_bank));
  a_rd_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_rd |-> phc_btt_rd_ok[phc_chk_col_bank]);
  a_wr_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_wr |-> phc_btt_wr_ok[phc_chk_col_bank]);
  a_col_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_win |-> !phc_ref_force[phc_chk_col_bank]);

  // column masks for the column command on the bus
  a_col_ccd :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_win && (phc_chk_pick_rd ? phc_chk_bus_rd : phc_chk_bus_wr) |->
      (phc_chk_same_col_group ? phc_chk_field(PHC_T_CCDL_LSB, PHC_T_CCDL_W) :
       phc_chk_field(PHC_T_CCDS_LSB, PHC_T_CCDS_W)) <= 1);
  a_rd_after_wr :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_pick_rd |-> !phc_chk_bus_wr);
  a_wr_after_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_wr && phc_chk_bus_rd |-> phc_chk_field(PHC_T_RTW_LSB, PHC_T_RTW_W) <= 1);

  // row legality, with the ACT that follows a PRE on the bus at tRP of one
  wire phc_chk_pre_on_bus = phc_chk_bus_prea ||
      (phc_chk_bus_pre && phc_chk_bus_row_bank == phc_chk_row_bank);
  a_act_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_act |-> phc_btt_act_ok[phc_chk_row_bank] ||
      (phc_chk_pre_on_bus && phc_chk_field(PHC_T_RP_LSB, PHC_T_RP_W) == 1 &&
       phc_btt_act_after_pre_ok[phc_chk_row_bank]));
  // a claim ends with its REF on the bus, and a claimed bank that is closed holds every ACT until then
  wire [PHC_NUM_BANK-1:0] phc_chk_ref_bus_bank = phc_chk_bus_refab ? '1 :
      (phc_chk_bus_refpb ? PHC_NUM_BANK'(1) << phc_chk_bus_row_bank : '0);
  wire [PHC_NUM_BANK-1:0] phc_chk_claim_live = phc_ref_claim & ~phc_chk_ref_bus_bank;
  wire [PHC_NUM_BANK-1:0] phc_chk_bus_act_bank = phc_chk_bus_act ?
      PHC_NUM_BANK'(1) << phc_chk_bus_row_bank : '0;
  a_act_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_act |-> !phc_chk_claim_live[phc_chk_row_bank]);
  a_act_refresh_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_act |-> (phc_chk_claim_live & ~phc_btt_bank_open & ~phc_chk_bus_act_bank) == '0);
  a_pre_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_pre |-> phc_btt_pre_ok[phc_chk_row_bank]);
  a_prea_ok :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_pick_prea |-> phc_btt_prea_ok);
  a_refab_ok :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_pick_refab |-> phc_btt_refab_ok);
  a_refpb_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_refpb |-> phc_btt_refpb_ok[phc_chk_row_bank]);

  // row masks for the row command on the bus
  a_act_after_act :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_act && phc_chk_bus_act |-> phc_chk_bus_row_bank != phc_chk_row_bank &&
      !phc_btt_faw_next && (phc_chk_same_row_group ? phc_chk_field(PHC_T_RRDL_LSB, PHC_T_RRDL_W) :
      phc_chk_field(PHC_T_RRDS_LSB, PHC_T_RRDS_W)) <= 1);
  a_act_after_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_act && phc_chk_pre_on_bus |-> phc_chk_field(PHC_T_RP_LSB, PHC_T_RP_W) <= 1);
  a_act_after_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_act |->
      !(phc_chk_bus_refab && phc_chk_field(PHC_T_RFCAB_LSB, PHC_T_RFCAB_W) > 1) &&
      !(phc_chk_bus_refpb && phc_chk_bus_row_bank == phc_chk_row_bank &&
        phc_chk_field(PHC_T_RFCPB_LSB, PHC_T_RFCPB_W) > 1) &&
      !(phc_chk_bus_refpb && phc_chk_bus_row_bank != phc_chk_row_bank &&
        phc_chk_field(PHC_T_RREFD_LSB, PHC_T_RREFD_W) > 1));
  a_refpb_after_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_refpb |->
      !(phc_chk_bus_act && (phc_chk_bus_row_bank == phc_chk_row_bank ||
                            phc_chk_field(PHC_T_RRDS_LSB, PHC_T_RRDS_W) > 1)) &&
      !(phc_chk_pre_on_bus && phc_chk_field(PHC_T_RP_LSB, PHC_T_RP_W) > 1) &&
      !(phc_chk_bus_refab && phc_chk_field(PHC_T_RFCAB_LSB, PHC_T_RFCAB_W) > 1) &&
      !(phc_chk_bus_refpb && (phc_chk_bus_row_bank == phc_chk_row_bank ?
        phc_chk_field(PHC_T_RFCPB_LSB, PHC_T_RFCPB_W) : phc_chk_field(PHC_T_RREFD_LSB, PHC_T_RREFD_W)) > 1));
  a_refab_after_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_refab |-> !phc_chk_bus_act && !phc_chk_bus_ap &&
      !((phc_chk_bus_pre || phc_chk_bus_prea) && phc_chk_field(PHC_T_RP_LSB, PHC_T_RP_W) > 1) &&
      !(phc_chk_bus_refab && phc_chk_field(PHC_T_RFCAB_LSB, PHC_T_RFCAB_W) > 1) &&
      !(phc_chk_bus_refpb && phc_chk_field(PHC_T_RFCPB_LSB, PHC_T_RFCPB_W) > 1));

  // bank state masks, whatever the table
  a_bank_after_act :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_bus_act |-> !phc_chk_pick_refab &&
      !((phc_chk_pick_act || phc_chk_pick_pre || phc_chk_pick_refpb) &&
        phc_chk_row_bank == phc_chk_bus_row_bank) &&
      !(phc_sch_col_win && phc_chk_col_bank == phc_chk_bus_row_bank));
  a_bank_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_bus_prea || phc_chk_bus_pre || phc_chk_bus_ap |->
      !(phc_chk_pick_prea && phc_chk_bus_prea) && !(phc_chk_pick_pre && (phc_chk_bus_prea ||
        (phc_chk_bus_pre && phc_chk_row_bank == phc_chk_bus_row_bank) ||
        (phc_chk_bus_ap && phc_chk_row_bank == phc_chk_bus_col_bank))));
  a_bank_after_ap :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_bus_ap |-> !phc_chk_pick_refab &&
      !((phc_chk_pick_act || phc_chk_pick_refpb) && phc_chk_row_bank == phc_chk_bus_col_bank));
  a_pre_after_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_pre && phc_phy_col_valid && phc_chk_bus_col_bank == phc_chk_row_bank |->
      phc_chk_bus_rd && !phc_chk_bus_ap && phc_chk_field(PHC_T_RTP_LSB, PHC_T_RTP_W) <= 1);
  a_prea_after_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_prea && phc_phy_col_valid |->
      phc_chk_bus_rd && phc_chk_field(PHC_T_RTP_LSB, PHC_T_RTP_W) <= 1);
  a_prea_after_act :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_prea && phc_chk_bus_act |-> phc_chk_field(PHC_T_RAS_LSB, PHC_T_RAS_W) <= 1);

  // MRS, PDX and SRX against every pick
  wire phc_chk_any_pick = phc_sch_col_win || phc_chk_sch_row;
  a_after_power :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_any_pick && phc_phy_row_valid |->
      !(phc_phy_row_type == PHC_ROW_MRS && phc_chk_field(PHC_T_MRD_LSB, PHC_T_MRD_W) > 1) &&
      !(phc_phy_row_type == PHC_ROW_PDX && phc_chk_field(PHC_T_XP_LSB, PHC_T_XP_W) > 1) &&
      !(phc_phy_row_type == PHC_ROW_SRX && phc_chk_field(PHC_T_XS_LSB, PHC_T_XS_W) > 1) &&
      phc_phy_row_type != PHC_ROW_PDE && phc_phy_row_type != PHC_ROW_SRE);

  // auto-precharge only for the last queued hit of its row, so the hit summary is never stale at
  // the first column command after an ACT
  logic phc_chk_hits_more;
  always_comb begin
    int count;
    count = 0;
    for (int i = 0; i < PHC_RQ_DEPTH; i++)
    if (phc_chk_rq_valid_vec[i] && phc_chk_rq_flag_vec[i] &&
        phc_chk_rq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W] == phc_chk_col_bank)
      count++;
    for (int i = 0; i < PHC_WQ_DEPTH; i++)
    if (phc_chk_wq_valid_vec[i] && phc_chk_wq_flag_vec[i] &&
        phc_chk_wq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W] == phc_chk_col_bank)
      count++;
    phc_chk_hits_more = count > 1;
  end
  a_ap_last_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_win && phc_chk_col_is_ap |-> !phc_chk_hits_more);

  // Whether a queue needs a row command counts the bank state that the bus command of this cycle
  // leaves, so the other queue's ACT can follow an ACT of the batch in the next cycle.
  logic [PHC_NUM_BANK-1:0] phc_chk_open_after;
  logic [PHC_ROW_W-1:0] phc_chk_row_after[PHC_NUM_BANK];
  logic phc_chk_rq_needs;
  logic phc_chk_wq_needs;
  always_comb begin
    for (int b = 0; b < PHC_NUM_BANK; b++) begin
      phc_chk_open_after[b] = phc_btt_bank_open[b];
      phc_chk_row_after[b]  = phc_btt_bank_row[b*PHC_ROW_W+:PHC_ROW_W];
      if (phc_chk_bus_prea || phc_chk_bus_refab || phc_chk_bus_sre ||
          ((phc_chk_bus_pre || phc_chk_bus_refpb) && int'(phc_chk_bus_row_bank) == b) ||
          (phc_chk_bus_ap && int'(phc_chk_bus_col_bank) == b))
        phc_chk_open_after[b] = 1'b0;
      if (phc_chk_bus_act && int'(phc_chk_bus_row_bank) == b) begin
        phc_chk_open_after[b] = 1'b1;
        phc_chk_row_after[b]  = phc_phy_row_addr;
      end
    end
    phc_chk_rq_needs = 1'b0;
    for (int i = 0; i < PHC_RQ_DEPTH; i++) begin
      logic [PHC_BANK_W-1:0] bank;
      bank = phc_chk_rq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W];
      if (phc_chk_rq_valid_vec[i] && !phc_chk_rq_link_vec[i] && !(phc_chk_open_after[bank] &&
          phc_chk_row_after[bank] == phc_chk_rq_row_vec[i*PHC_ROW_W+:PHC_ROW_W]))
        phc_chk_rq_needs = 1'b1;
    end
    phc_chk_wq_needs = 1'b0;
    for (int i = 0; i < PHC_WQ_DEPTH; i++) begin
      logic [PHC_BANK_W-1:0] bank;
      bank = phc_chk_wq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W];
      if (phc_chk_wq_valid_vec[i] && !phc_chk_wq_link_vec[i] && !(phc_chk_open_after[bank] &&
          phc_chk_row_after[bank] == phc_chk_wq_row_vec[i*PHC_ROW_W+:PHC_ROW_W]))
        phc_chk_wq_needs = 1'b1;
    end
  end
  a_needs_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_rq_needs_row == phc_chk_rq_needs && phc_sch_wq_needs_row == phc_chk_wq_needs);

  // A turn for an empty queue applies to the pick of the cycle that sees it empty, so the first
  // column command of the new batch can follow the last one of the old batch in the next cycle.
  a_turn_to_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_rq_count_q == '0 && phc_sch_wq_count_q != '0 |-> phc_sch_batch);
  a_turn_to_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_wq_count_q == '0 && phc_sch_rq_count_q != '0 |-> !phc_sch_batch);

  // registered outputs against the bus
  a_grant_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_ref_grant |-> phc_phy_row_valid && phc_ref_req_valid &&
      phc_phy_row_type == phc_ref_req_type && (phc_phy_row_type == PHC_ROW_PREA ||
      phc_phy_row_type == PHC_ROW_REFAB || phc_chk_bus_row_bank == {phc_ref_req_bg, phc_ref_req_ba}));
  a_grant_from_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_sel_ref || phc_sch_sel_urgent |=> phc_sch_ref_grant);
  a_no_grant_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_ref_grant |-> !phc_sch_sel_ref && !phc_sch_sel_urgent);
  logic phc_chk_fpu_go_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phc_chk_fpu_go_q <= 1'b0;
    else phc_chk_fpu_go_q <= phc_fpu_row_valid;
  end
  a_bus_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_bus_active == (phc_phy_col_valid || (phc_phy_row_valid && !phc_chk_fpu_go_q)));
  a_irf_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_irf_push == phc_chk_bus_rd);
  a_irf_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_rq_col_valid |=> phc_sch_irf_slot == $past(phc_sch_rq_col_slot));
  a_irf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_rd |-> phc_rrp_irf_ready || (phc_rrp_irf_one_free && !phc_sch_irf_push));
  a_fpu_go :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_fpu_row_valid |=> phc_phy_row_valid && phc_phy_row_type == $past(phc_fpu_row_type) &&
      phc_phy_row_addr == $past(phc_fpu_row_addr) && phc_chk_bus_row_bank == '0 && !phc_phy_col_valid);

  // opportunistic refresh only to a bank with no queued unit, any bank for REFab
  logic [PHC_NUM_BANK-1:0] phc_chk_queued;
  always_comb begin
    phc_chk_queued = '0;
    for (int i = 0; i < PHC_RQ_DEPTH; i++)
    if (phc_chk_rq_valid_vec[i])
      phc_chk_queued[phc_chk_rq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W]] = 1'b1;
    for (int i = 0; i < PHC_WQ_DEPTH; i++)
    if (phc_chk_wq_valid_vec[i])
      phc_chk_queued[phc_chk_wq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W]] = 1'b1;
  end
  a_ref_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (phc_sch_sel_ref || phc_sch_sel_urgent) && !phc_ref_req_urgent |->
      ((phc_ref_req_type == PHC_ROW_REFAB) ? (phc_chk_queued == '0) :
      !phc_chk_queued[{phc_ref_req_bg, phc_ref_req_ba}]));

  // A promoted head's summary of older hits of the other queue covers every row hit of that queue
  // that entered before it. Checked while no entry of either queue has waited 4,096 cycles, so that
  // the stamp difference alone orders them.
  logic [PHC_NUM_BANK-1:0] phc_chk_wq_older_than_rd;
  logic [PHC_NUM_BANK-1:0] phc_chk_rq_older_than_wr;
  logic [CHK_TS_W-1:0] phc_chk_diff;
  always_comb begin
    phc_chk_wq_older_than_rd = '0;
    phc_chk_rq_older_than_wr = '0;
    for (int i = 0; i < PHC_WQ_DEPTH; i++) begin
      phc_chk_diff = phc_chk_wq_ts_vec[i*CHK_TS_W+:CHK_TS_W] - phc_chk_rq_ts_vec[0+:CHK_TS_W];
      if (phc_chk_wq_valid_vec[i] && phc_chk_wq_flag_vec[i] && phc_chk_diff[CHK_TS_W-1])
        phc_chk_wq_older_than_rd[phc_chk_wq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W]] = 1'b1;
    end
    for (int i = 0; i < PHC_RQ_DEPTH; i++) begin
      phc_chk_diff = phc_chk_rq_ts_vec[i*CHK_TS_W+:CHK_TS_W] - phc_chk_wq_ts_vec[0+:CHK_TS_W];
      if (phc_chk_rq_valid_vec[i] && phc_chk_rq_flag_vec[i] && phc_chk_diff[CHK_TS_W-1])
        phc_chk_rq_older_than_wr[phc_chk_rq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W]] = 1'b1;
    end
  end
  wire phc_chk_none_old = phc_chk_rq_old_count == '0 && phc_chk_wq_old_count == '0;
  a_rd_older_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_rq_over_q && phc_chk_rq_valid_vec[0] && phc_chk_none_old |->
      (phc_chk_wq_older_than_rd & ~phc_sch_wq_older_hit_q) == '0);
  a_wr_older_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_wq_over_q && phc_chk_wq_valid_vec[0] && phc_chk_none_old |->
      (phc_chk_rq_older_than_wr & ~phc_sch_rq_older_hit_q) == '0);

  // write data buffer read against a delay line of slots, entered at stage WL - 2
  localparam integer CHK_SEQ_LEN = 1 << PHC_T_WL_W;
  wire [PHC_T_WL_W-1:0] phc_chk_seq_index = phc_fpu_tbl[PHC_T_WL_LSB+:PHC_T_WL_W] - 6'd2;
  logic [CHK_SEQ_LEN-1:0] phc_chk_seq_valid_q;
  logic [PHC_WSLOT_W-1:0] phc_chk_seq_slot_q[CHK_SEQ_LEN];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_seq_valid_q <= '0;
    end else begin
      phc_chk_seq_valid_q <= {1'b0, phc_chk_seq_valid_q[CHK_SEQ_LEN-1:1]};
      for (int i = 0; i + 1 < CHK_SEQ_LEN; i++) phc_chk_seq_slot_q[i] <= phc_chk_seq_slot_q[i+1];
      if (phc_sch_wq_col_valid) begin
        phc_chk_seq_valid_q[phc_chk_seq_index] <= 1'b1;
        phc_chk_seq_slot_q[phc_chk_seq_index]  <= phc_sch_wq_col_slot;
      end
    end
  end
  a_wdb_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_wdb_rd_en == phc_chk_seq_valid_q[0] &&
      (!phc_sch_wdb_rd_en || phc_sch_wdb_rd_slot == phc_chk_seq_slot_q[0]));
  a_seq_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_wq_col_valid |-> !phc_chk_seq_valid_q[phc_chk_seq_index+1'b1]);

  // precharge never meets a column command to its bank
  a_pre_vs_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_pick_pre && phc_sch_col_win |-> phc_chk_row_bank != phc_chk_col_bank);
  a_prea_vs_col :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_pick_prea |-> !phc_sch_col_win);

  // hold gating
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_fpu_sch_hold |-> !phc_sch_col_win && !phc_sch_sel_ref && !phc_sch_sel_urgent &&
      (!phc_sch_row_win || phc_fpu_row_valid));

  // queue occupancy
  a_one_insert :
  assert property (@(posedge clk) disable iff (!rst_n) !(phc_fe_rq_valid && phc_fe_wq_valid));
  a_rq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_fe_rq_valid |-> int'(phc_sch_rq_count_q) < PHC_RQ_DEPTH || phc_sch_rq_col_valid);
  a_wq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_fe_wq_valid |-> int'(phc_sch_wq_count_q) < PHC_WQ_DEPTH || phc_sch_wq_col_valid);
  a_rq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_rq_col_valid |-> phc_sch_rq_count_q != '0);
  a_wq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_wq_col_valid |-> phc_sch_wq_count_q != '0);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(phc_sch_rq_count_q) <= PHC_RQ_DEPTH && int'(phc_sch_wq_count_q) <= PHC_WQ_DEPTH);

  // reference links: youngest matching queued write that is not issuing now
  logic [PHC_RQ_DEPTH-1:0] phc_chk_rd_wait_q;
  logic [PHC_WSLOT_W-1:0] phc_chk_rd_wait_slot_q[PHC_RQ_DEPTH];
  logic [PHC_WQ_DEPTH-1:0] phc_chk_wr_wait_q;
  logic [PHC_WSLOT_W-1:0] phc_chk_wr_wait_slot_q[PHC_WQ_DEPTH];
  logic phc_chk_match_found;
  logic [PHC_WSLOT_W-1:0] phc_chk_match_slot;
  wire [PHC_BANK_W-1:0] phc_chk_ins_bank =
      phc_fe_rq_valid ? {phc_fe_rq_bg, phc_fe_rq_ba} : {phc_fe_wq_bg, phc_fe_wq_ba};
  wire [PHC_ROW_W-1:0] phc_chk_ins_row = phc_fe_rq_valid ? phc_fe_rq_row : phc_fe_wq_row;
  wire [PHC_COL_W-1:0] phc_chk_ins_col = phc_fe_rq_valid ? phc_fe_rq_col : phc_fe_wq_col;

  always_comb begin
    phc_chk_match_found = 1'b0;
    phc_chk_match_slot  = '0;
    for (int i = 0; i < PHC_WQ_DEPTH; i++) begin
      if (phc_chk_wq_valid_vec[i] &&
          phc_chk_wq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W] == phc_chk_ins_bank &&
          phc_chk_wq_row_vec[i*PHC_ROW_W+:PHC_ROW_W] == phc_chk_ins_row &&
          phc_chk_wq_col_vec[i*PHC_COL_W+:PHC_COL_W] == phc_chk_ins_col) begin
        phc_chk_match_found = 1'b1;
        phc_chk_match_slot  = phc_chk_wq_slot_vec[i*PHC_WSLOT_W+:PHC_WSLOT_W];
      end
    end
    if (phc_sch_wq_col_valid && phc_sch_wq_col_slot == phc_chk_match_slot)
      phc_chk_match_found = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_rd_wait_q <= '0;
      phc_chk_wr_wait_q <= '0;
    end else begin
      for (int r = 0; r < PHC_RQ_DEPTH; r++)
      if (phc_sch_wq_col_valid && phc_chk_rd_wait_q[r] &&
          phc_chk_rd_wait_slot_q[r] == phc_sch_wq_col_slot)
        phc_chk_rd_wait_q[r] <= 1'b0;
      for (int w = 0; w < PHC_WQ_DEPTH; w++)
      if (phc_sch_wq_col_valid && phc_chk_wr_wait_q[w] &&
          phc_chk_wr_wait_slot_q[w] == phc_sch_wq_col_slot)
        phc_chk_wr_wait_q[w] <= 1'b0;
      if (phc_fe_rq_valid) begin
        phc_chk_rd_wait_q[phc_fe_rq_slot] <= phc_chk_match_found;
        phc_chk_rd_wait_slot_q[phc_fe_rq_slot] <= phc_chk_match_slot;
      end
      if (phc_fe_wq_valid) begin
        phc_chk_wr_wait_q[phc_fe_wq_slot] <= phc_chk_match_found;
        phc_chk_wr_wait_slot_q[phc_fe_wq_slot] <= phc_chk_match_slot;
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_rq_col_valid |-> !phc_chk_rd_wait_q[phc_sch_rq_col_slot]);
  a_write_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_wq_col_valid |-> !phc_chk_wr_wait_q[phc_sch_wq_col_slot]);

  // the head's age flag against its true age, at any age
  // The flag of cycle T + 1 is the age of that cycle's head in cycle T against the cap of cycle T.
  longint phc_chk_cycle_q;
  longint phc_chk_rd_ins_q[PHC_RQ_DEPTH];
  longint phc_chk_wr_ins_q[PHC_WQ_DEPTH];
  logic [PHC_C_AGE_CAP_W-1:0] phc_chk_cap_q;
  logic phc_chk_age_armed_q;
  wire [PHC_C_AGE_CAP_W-1:0] phc_chk_cap = phc_fpu_cfg[PHC_C_AGE_CAP_LSB+:PHC_C_AGE_CAP_W];
  longint phc_chk_rd_age;
  longint phc_chk_wr_age;
  assign phc_chk_rd_age = phc_chk_cycle_q - 1 - phc_chk_rd_ins_q[phc_chk_rq_head_slot];
  assign phc_chk_wr_age = phc_chk_cycle_q - 1 - phc_chk_wr_ins_q[phc_chk_wq_head_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_cycle_q <= 0;
      phc_chk_age_armed_q <= 1'b0;
    end else begin
      phc_chk_cycle_q <= phc_chk_cycle_q + 1;
      phc_chk_cap_q <= phc_chk_cap;
      phc_chk_age_armed_q <= 1'b1;
      if (phc_fe_rq_valid) phc_chk_rd_ins_q[phc_fe_rq_slot] <= phc_chk_cycle_q;
      if (phc_fe_wq_valid) phc_chk_wr_ins_q[phc_fe_wq_slot] <= phc_chk_cycle_q;
    end
  end

  a_rd_over_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_age_armed_q && phc_sch_rq_count_q != '0 |->
      phc_sch_rq_over_q == (phc_chk_rd_age >= longint'(phc_chk_cap_q)));
  a_wr_over_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_age_armed_q && phc_sch_wq_count_q != '0 |->
      phc_sch_wq_over_q == (phc_chk_wr_age >= longint'(phc_chk_cap_q)));

  // queued units by slot, up to the column pick and up to the column command on the bus
  logic [PHC_RQ_DEPTH-1:0] phc_chk_rd_queued_q;
  logic [PHC_WQ_DEPTH-1:0] phc_chk_wr_queued_q;
  logic [PHC_RQ_DEPTH-1:0] phc_chk_rd_pending_q;
  logic [PHC_WQ_DEPTH-1:0] phc_chk_wr_pending_q;
  logic [PHC_BANK_W-1:0] phc_chk_rd_bank_q[PHC_RQ_DEPTH];
  logic [PHC_BANK_W-1:0] phc_chk_wr_bank_q[PHC_WQ_DEPTH];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_rd_queued_q  <= '0;
      phc_chk_wr_queued_q  <= '0;
      phc_chk_rd_pending_q <= '0;
      phc_chk_wr_pending_q <= '0;
    end else begin
      phc_chk_rd_pending_q <= phc_chk_rd_queued_q;
      phc_chk_wr_pending_q <= phc_chk_wr_queued_q;
      if (phc_sch_rq_col_valid) phc_chk_rd_queued_q[phc_sch_rq_col_slot] <= 1'b0;
      if (phc_sch_wq_col_valid) phc_chk_wr_queued_q[phc_sch_wq_col_slot] <= 1'b0;
      if (phc_fe_rq_valid) begin
        phc_chk_rd_queued_q[phc_fe_rq_slot] <= 1'b1;
        phc_chk_rd_bank_q[phc_fe_rq_slot] <= {phc_fe_rq_bg, phc_fe_rq_ba};
      end
      if (phc_fe_wq_valid) begin
        phc_chk_wr_queued_q[phc_fe_wq_slot] <= 1'b1;
        phc_chk_wr_bank_q[phc_fe_wq_slot] <= {phc_fe_wq_bg, phc_fe_wq_ba};
      end
    end
  end

  // Row hits of one queue that entered before the other queue's head, per bank. A unit counts until
  // its column command is on the bus, and its hit is taken from the tracker's bank state of this cycle.
  // Ages count from 0 in the first queued cycle, as for the age cap. A head that has waited 4,096
  // cycles has no older unit, because every unit that entered before it has waited as long.
  logic [PHC_NUM_BANK-1:0] phc_chk_rd_older_hits;
  logic [PHC_NUM_BANK-1:0] phc_chk_wr_older_hits;
  longint phc_chk_rd_first;
  longint phc_chk_wr_first;
  longint phc_chk_rd_first_age;
  longint phc_chk_wr_first_age;
  always_comb begin
    phc_chk_rd_first = longint'(1) << 62;
    phc_chk_wr_first = longint'(1) << 62;
    for (int s = 0; s < PHC_RQ_DEPTH; s++)
    if (phc_chk_rd_queued_q[s] && phc_chk_rd_ins_q[s] < phc_chk_rd_first)
      phc_chk_rd_first = phc_chk_rd_ins_q[s];
    for (int s = 0; s < PHC_WQ_DEPTH; s++)
    if (phc_chk_wr_queued_q[s] && phc_chk_wr_ins_q[s] < phc_chk_wr_first)
      phc_chk_wr_first = phc_chk_wr_ins_q[s];
    phc_chk_rd_first_age = phc_chk_cycle_q - 1 - phc_chk_rd_first;
    phc_chk_wr_first_age = phc_chk_cycle_q - 1 - phc_chk_wr_first;

    phc_chk_rd_older_hits = '0;
    phc_chk_wr_older_hits = '0;
    for (int s = 0; s < PHC_RQ_DEPTH; s++) begin
      logic [PHC_BANK_W-1:0] bank;
      bank = phc_chk_rd_bank_q[s];
      if (phc_chk_rd_pending_q[s] && phc_chk_rd_ins_q[s] < phc_chk_wr_first &&
          phc_btt_bank_open[bank] &&
          phc_btt_bank_row[bank*PHC_ROW_W+:PHC_ROW_W] == phc_chk_rd_row_q[s])
        phc_chk_rd_older_hits[bank] = 1'b1;
    end
    for (int s = 0; s < PHC_WQ_DEPTH; s++) begin
      logic [PHC_BANK_W-1:0] bank;
      bank = phc_chk_wr_bank_q[s];
      if (phc_chk_wr_pending_q[s] && phc_chk_wr_ins_q[s] < phc_chk_rd_first &&
          phc_btt_bank_open[bank] &&
          phc_btt_bank_row[bank*PHC_ROW_W+:PHC_ROW_W] == phc_chk_wr_row_q[s])
        phc_chk_wr_older_hits[bank] = 1'b1;
    end
    if (phc_chk_wr_first_age >= 4096) phc_chk_rd_older_hits = '0;
    if (phc_chk_rd_first_age >= 4096) phc_chk_wr_older_hits = '0;
  end

  // A head in its first cycle in the queue is younger than every legal age cap, so its summary is
  // never read and is left unchecked.
  a_rd_older_hit_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_wr_queued_q != '0 && phc_chk_wr_first_age > 0 |->
      phc_sch_rq_older_hit_q == phc_chk_rd_older_hits)
  else
    $error("read hits older than the write head by bank %h, expected %h",
           phc_sch_rq_older_hit_q, phc_chk_rd_older_hits);
  a_wr_older_hit_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_rd_queued_q != '0 && phc_chk_rd_first_age > 0 |->
      phc_sch_wq_older_hit_q == phc_chk_wr_older_hits)
  else
    $error("write hits older than the read head by bank %h, expected %h",
           phc_sch_wq_older_hit_q, phc_chk_wr_older_hits);

  // With tCCD_S above tCCD_L, once a promoted head that waits for no queued write has its row open, no
  // younger unit of its queue takes a column command to another bank group. The row counts as open while
  // the tracker shows it and the command on the bus does not close it.
  wire phc_chk_ccd_s_over =
      phc_chk_field(PHC_T_CCDS_LSB, PHC_T_CCDS_W) > phc_chk_field(PHC_T_CCDL_LSB, PHC_T_CCDL_W);
  wire [PHC_BG_W-1:0] phc_chk_col_group = phc_chk_col_bank[PHC_BANK_W-1-:PHC_BG_W];
  wire [PHC_BANK_W-1:0] phc_chk_rq_head_bank = phc_chk_rq_bank_vec[0+:PHC_BANK_W];
  wire [PHC_BANK_W-1:0] phc_chk_wq_head_bank = phc_chk_wq_bank_vec[0+:PHC_BANK_W];
  wire phc_chk_rq_head_open = phc_sch_rq_over_q && phc_chk_rq_valid_vec[0] &&
      !phc_chk_rd_wait_q[phc_chk_rq_head_slot] && phc_btt_bank_open[phc_chk_rq_head_bank] &&
      phc_chk_open_after[phc_chk_rq_head_bank] &&
      phc_btt_bank_row[phc_chk_rq_head_bank*PHC_ROW_W+:PHC_ROW_W] == phc_chk_rq_row_vec[0+:PHC_ROW_W];
  wire phc_chk_wq_head_open = phc_sch_wq_over_q && phc_chk_wq_valid_vec[0] &&
      !phc_chk_wr_wait_q[phc_chk_wq_head_slot] && phc_btt_bank_open[phc_chk_wq_head_bank] &&
      phc_chk_open_after[phc_chk_wq_head_bank] &&
      phc_btt_bank_row[phc_chk_wq_head_bank*PHC_ROW_W+:PHC_ROW_W] == phc_chk_wq_row_vec[0+:PHC_ROW_W];

  a_rd_promoted_group_bar :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_ccd_s_over && phc_chk_rq_head_open && phc_sch_rq_col_valid |->
      phc_sch_rq_col_slot == phc_chk_rq_head_slot ||
      phc_chk_col_group == phc_chk_rq_head_bank[PHC_BANK_W-1-:PHC_BG_W])
  else
    $error("read slot %0d took a column command to bank %0d while the promoted read of slot %0d had bank %0d open",
           phc_sch_rq_col_slot, phc_chk_col_bank, phc_chk_rq_head_slot, phc_chk_rq_head_bank);
  a_wr_promoted_group_bar :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_ccd_s_over && phc_chk_wq_head_open && phc_sch_wq_col_valid |->
      phc_sch_wq_col_slot == phc_chk_wq_head_slot ||
      phc_chk_col_group == phc_chk_wq_head_bank[PHC_BANK_W-1-:PHC_BG_W])
  else
    $error("write slot %0d took a column command to bank %0d while the promoted write of slot %0d had bank %0d open",
           phc_sch_wq_col_slot, phc_chk_col_bank, phc_chk_wq_head_slot, phc_chk_wq_head_bank);

  // wait of the oldest read and the oldest write past the age cap, against the bound of the
  // interface specification (Wait bound)
  function automatic int phc_chk_max(int a, int b);
    return (a > b) ? a : b;
  endfunction

  int phc_chk_wl;
  int phc_chk_close;
  int phc_chk_open;
  int phc_chk_col;
  int phc_chk_turn;
  int phc_chk_miss_rd;
  int phc_chk_miss_wr;
  int phc_chk_claim;
  int phc_chk_pd_exit;
  int phc_chk_min_batch;
  int phc_chk_batches;
  int phc_chk_return;
  int phc_chk_rd_base;
  int phc_chk_wr_base;
  int phc_chk_older;
  int phc_chk_reopen;
  always_comb begin
    phc_chk_wl = phc_chk_field(PHC_T_WL_LSB, PHC_T_WL_W);
    phc_chk_min_batch = int'(phc_fpu_cfg[PHC_C_MIN_BATCH_LSB+:PHC_C_MIN_BATCH_W]);
    phc_chk_close = phc_chk_max(
      phc_chk_max(
        phc_chk_field(PHC_T_RAS_LSB, PHC_T_RAS_W), phc_chk_field(PHC_T_RTP_LSB, PHC_T_RTP_W)
      ),
      phc_chk_wl + 2 + phc_chk_field(
        PHC_T_WR_LSB, PHC_T_WR_W)
    );
    phc_chk_open = phc_chk_max(phc_chk_field(PHC_T_RP_LSB, PHC_T_RP_W),
                               phc_chk_field(PHC_T_RC_LSB, PHC_T_RC_W)) +
        phc_chk_max(phc_chk_max(phc_chk_field(PHC_T_RRDL_LSB, PHC_T_RRDL_W),
                                phc_chk_field(PHC_T_RRDS_LSB, PHC_T_RRDS_W)),
                    phc_chk_field(PHC_T_FAW_LSB, PHC_T_FAW_W));
    phc_chk_col = phc_chk_max(phc_chk_field(PHC_T_CCDL_LSB, PHC_T_CCDL_W),
                              phc_chk_field(PHC_T_CCDS_LSB, PHC_T_CCDS_W));
    phc_chk_turn = phc_chk_field(PHC_T_RTW_LSB, PHC_T_RTW_W) + phc_chk_wl + 2 + phc_chk_max(
        phc_chk_field(PHC_T_WTRL_LSB, PHC_T_WTRL_W), phc_chk_field(PHC_T_WTRS_LSB, PHC_T_WTRS_W));
    phc_chk_miss_rd = phc_chk_close + phc_chk_open + phc_chk_field(PHC_T_RCDRD_LSB, PHC_T_RCDRD_W);
    phc_chk_miss_wr = phc_chk_close + phc_chk_open + phc_chk_field(PHC_T_RCDWR_LSB, PHC_T_RCDWR_W);
    phc_chk_claim = phc_chk_field(PHC_T_REFWAIT_LSB, PHC_T_REFWAIT_W) + phc_chk_close +
        phc_chk_max(phc_chk_field(PHC_T_RP_LSB, PHC_T_RP_W), 2) + 1 + phc_chk_max(
        phc_chk_field(PHC_T_RREFD_LSB, PHC_T_RREFD_W), phc_chk_field(PHC_T_RRDS_LSB, PHC_T_RRDS_W))
        + ((phc_fpu_cfg[PHC_C_REF_MODE_LSB+:PHC_C_REF_MODE_W] == PHC_REF_ALL_BANK) ? phc_chk_field(
           PHC_T_RFCAB_LSB, PHC_T_RFCAB_W) : phc_chk_field(PHC_T_RFCPB_LSB, PHC_T_RFCPB_W));
    phc_chk_pd_exit = phc_chk_field(PHC_T_PD_LSB, PHC_T_PD_W) +
        phc_chk_field(PHC_T_XP_LSB, PHC_T_XP_W) + 5;
    phc_chk_return = 8 * phc_chk_max(phc_chk_field(PHC_T_RL_LSB, PHC_T_RL_W) - 59, 0);

    // two batches of MIN_BATCH + 1 column commands, each a row miss with its spacing
    phc_chk_batches = (phc_chk_min_batch + 1) * (phc_chk_miss_rd + phc_chk_miss_wr +
        2 * phc_chk_col) + phc_chk_turn + phc_chk_pd_exit + 5 + phc_chk_return;

    // own row miss, then one younger column in another bank group
    phc_chk_rd_base = phc_chk_batches + phc_chk_miss_rd + 2 * phc_chk_col;
    phc_chk_wr_base = phc_chk_batches + phc_chk_miss_wr + 2 * phc_chk_col;

    // each older unit of the other queue: its own row miss and column, one younger column before
    // it, the reopening of the promoted unit's row, both turnarounds and two waits for room
    phc_chk_older = phc_chk_miss_rd + phc_chk_miss_wr + phc_chk_turn + 3 * phc_chk_col +
        phc_chk_return / 4;

    // a forced close can take a row opened for the chain before its column command
    phc_chk_reopen = phc_chk_open + phc_chk_max(
        phc_chk_field(PHC_T_RCDRD_LSB, PHC_T_RCDRD_W), phc_chk_field(PHC_T_RCDWR_LSB, PHC_T_RCDWR_W))
        + 2 * phc_chk_col;
  end

  // units of the other queue that entered before each head, to its bank, and for the read head
  // also in every bank
  int phc_chk_rd_older_bank;
  int phc_chk_rd_older_any;
  int phc_chk_wr_older_bank;
  always_comb begin
    longint rd_entry;
    longint wr_entry;
    logic [PHC_BANK_W-1:0] rd_bank;
    logic [PHC_BANK_W-1:0] wr_bank;
    rd_entry = phc_chk_rd_ins_q[phc_chk_rq_head_slot];
    wr_entry = phc_chk_wr_ins_q[phc_chk_wq_head_slot];
    rd_bank = phc_chk_rq_bank_vec[0+:PHC_BANK_W];
    wr_bank = phc_chk_wq_bank_vec[0+:PHC_BANK_W];
    phc_chk_rd_older_bank = 0;
    phc_chk_rd_older_any = 0;
    phc_chk_wr_older_bank = 0;
    for (int i = 0; i < PHC_WQ_DEPTH; i++) begin
      if (phc_chk_wq_valid_vec[i] &&
          phc_chk_wr_ins_q[phc_chk_wq_slot_vec[i*PHC_WSLOT_W+:PHC_WSLOT_W]] < rd_entry) begin
        phc_chk_rd_older_any++;
        if (phc_chk_wq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W] == rd_bank) phc_chk_rd_older_bank++;
      end
    end
    for (int i = 0; i < PHC_RQ_DEPTH; i++) begin
      if (phc_chk_rq_valid_vec[i] &&
          phc_chk_rd_ins_q[phc_chk_rq_slot_vec[i*PHC_RSLOT_W+:PHC_RSLOT_W]] < wr_entry &&
          phc_chk_rq_bank_vec[i*PHC_BANK_W+:PHC_BANK_W] == wr_bank)
        phc_chk_wr_older_bank++;
    end
  end

  // Every cycle counts, those with the issued-read FIFO full included. Each REF issued during the
  // wait adds one claim, and two more cover a refresh running at its start and a claim still
  // running at its end.
  wire phc_chk_ref_now = phc_sch_ref_grant && (phc_chk_bus_refab || phc_chk_bus_refpb);
  int phc_chk_rd_over_cycles_q;
  int phc_chk_rd_claims_q;
  logic phc_chk_rd_linked_q;
  int phc_chk_rd_older_bank_q;
  int phc_chk_rd_older_any_q;
  int phc_chk_wr_over_cycles_q;
  int phc_chk_wr_claims_q;
  int phc_chk_wr_older_q;
  logic [PHC_RSLOT_W-1:0] phc_chk_rd_slot_q;
  logic [PHC_WSLOT_W-1:0] phc_chk_wr_slot_q;
  wire phc_chk_rd_over = phc_sch_rq_over_q && phc_sch_rq_count_q != '0;
  wire phc_chk_wr_over = phc_sch_wq_over_q && phc_sch_wq_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_rd_over_cycles_q <= 0;
      phc_chk_rd_claims_q <= 0;
      phc_chk_rd_linked_q <= 1'b0;
      phc_chk_rd_older_bank_q <= 0;
      phc_chk_rd_older_any_q <= 0;
      phc_chk_wr_over_cycles_q <= 0;
      phc_chk_wr_claims_q <= 0;
      phc_chk_wr_older_q <= 0;
      phc_chk_rd_slot_q <= '0;
      phc_chk_wr_slot_q <= '0;
    end else begin
      phc_chk_rd_slot_q <= phc_chk_rq_head_slot;
      phc_chk_wr_slot_q <= phc_chk_wq_head_slot;
      if (!phc_chk_rd_over || phc_chk_rq_head_slot != phc_chk_rd_slot_q) begin
        phc_chk_rd_over_cycles_q <= 0;
        phc_chk_rd_claims_q <= 2;
        phc_chk_rd_linked_q <= phc_chk_rd_over && phc_sch_rq_head_link;
        phc_chk_rd_older_bank_q <= phc_chk_rd_older_bank;
        phc_chk_rd_older_any_q <= phc_chk_rd_older_any;
      end else begin
        phc_chk_rd_over_cycles_q <= phc_chk_rd_over_cycles_q + 1;
        if (phc_sch_rq_head_link) phc_chk_rd_linked_q <= 1'b1;
        if (phc_chk_ref_now) phc_chk_rd_claims_q <= phc_chk_rd_claims_q + 1;
      end
      if (!phc_chk_wr_over || phc_chk_wq_head_slot != phc_chk_wr_slot_q) begin
        phc_chk_wr_over_cycles_q <= 0;
        phc_chk_wr_claims_q <= 2;
        phc_chk_wr_older_q <= phc_chk_wr_older_bank;
      end else begin
        phc_chk_wr_over_cycles_q <= phc_chk_wr_over_cycles_q + 1;
        if (phc_chk_ref_now) phc_chk_wr_claims_q <= phc_chk_wr_claims_q + 1;
      end
    end
  end

  // Older units are counted in the cycle before the wait starts, and none can join them. A read
  // linked to a queued write also waits for every write queued ahead of that write.
  int phc_chk_rd_older;
  int phc_chk_rd_bound;
  int phc_chk_wr_bound;
  assign phc_chk_rd_older = phc_chk_rd_linked_q ? phc_chk_rd_older_any_q : phc_chk_rd_older_bank_q;
  assign phc_chk_rd_bound = phc_chk_rd_base + phc_chk_rd_older * phc_chk_older +
      phc_chk_rd_claims_q * (phc_chk_claim + phc_chk_reopen);
  assign phc_chk_wr_bound = phc_chk_wr_base + phc_chk_wr_older_q * phc_chk_older +
      phc_chk_wr_claims_q * (phc_chk_claim + phc_chk_reopen);

  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_rd_over_cycles_q <= phc_chk_rd_bound)
  else
    $error(
        "read slot %0d waited %0d cycles past the age cap, bound %0d: base %0d, %0d older writes %s at %0d cycles, %0d claims at %0d + %0d",
        phc_chk_rq_head_slot,
        phc_chk_rd_over_cycles_q,
        phc_chk_rd_bound,
        phc_chk_rd_base,
        phc_chk_rd_older,
        phc_chk_rd_linked_q ? string'("in any bank, linked read") : string'("to its bank"),
        phc_chk_older,
        phc_chk_rd_claims_q,
        phc_chk_claim,
        phc_chk_reopen
    );
  a_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_wr_over_cycles_q <= phc_chk_wr_bound)
  else
    $error(
        "write slot %0d waited %0d cycles past the age cap, bound %0d: base %0d, %0d older reads to its bank at %0d cycles, %0d claims at %0d + %0d",
        phc_chk_wq_head_slot,
        phc_chk_wr_over_cycles_q,
        phc_chk_wr_bound,
        phc_chk_wr_base,
        phc_chk_wr_older_q,
        phc_chk_older,
        phc_chk_wr_claims_q,
        phc_chk_claim,
        phc_chk_reopen
    );

  // longest waits and least slack, for the test logs
  int phc_chk_rd_slack;
  int phc_chk_wr_slack;
  assign phc_chk_rd_slack = phc_chk_rd_bound - phc_chk_rd_over_cycles_q;
  assign phc_chk_wr_slack = phc_chk_wr_bound - phc_chk_wr_over_cycles_q;
  int phc_chk_rd_longest;
  int phc_chk_wr_longest;
  int phc_chk_rd_least;
  int phc_chk_wr_least;
  initial begin
    phc_chk_rd_longest = 0;
    phc_chk_wr_longest = 0;
    phc_chk_rd_least   = 1 << 30;
    phc_chk_wr_least   = 1 << 30;
  end
  always @(posedge clk) begin
    if (rst_n && phc_chk_rd_over_cycles_q > 0) begin
      if (phc_chk_rd_over_cycles_q > phc_chk_rd_longest)
        phc_chk_rd_longest <= phc_chk_rd_over_cycles_q;
      if (phc_chk_rd_slack < phc_chk_rd_least) phc_chk_rd_least <= phc_chk_rd_slack;
    end
    if (rst_n && phc_chk_wr_over_cycles_q > 0) begin
      if (phc_chk_wr_over_cycles_q > phc_chk_wr_longest)
        phc_chk_wr_longest <= phc_chk_wr_over_cycles_q;
      if (phc_chk_wr_slack < phc_chk_wr_least) phc_chk_wr_least <= phc_chk_wr_slack;
    end
  end

  final
    $display(
        "%m: past the age cap, read wait up to %0d (least slack %0d), %s %0d (least slack %0d)",
        phc_chk_rd_longest,
        phc_chk_rd_least,
        "write up to",
        phc_chk_wr_longest,
        phc_chk_wr_least
    );

endmodule

bind phc_sch phc_sch_chk u_phc_sch_chk (
    .*,
    .phc_chk_wq_valid_vec(u_wq.u_queue.phc_sch_q_valid_q),
    .phc_chk_wq_bank_vec(u_wq.u_queue.phc_sch_q_bank_q),
    .phc_chk_wq_row_vec(u_wq.u_queue.phc_sch_q_row_q),
    .phc_chk_wq_col_vec(u_wq.u_queue.phc_sch_q_col_q),
    .phc_chk_wq_slot_vec(u_wq.u_queue.phc_sch_q_slot_q),
    .phc_chk_rq_head_slot(u_rq.u_queue.phc_sch_q_slot_q[PHC_RSLOT_W-1:0]),
    .phc_chk_wq_head_slot(u_wq.u_queue.phc_sch_q_slot_q[PHC_WSLOT_W-1:0]),
    .phc_chk_rq_valid_vec(u_rq.u_queue.phc_sch_q_valid_q),
    .phc_chk_rq_bank_vec(u_rq.u_queue.phc_sch_q_bank_q),
    .phc_chk_rq_slot_vec(u_rq.u_queue.phc_sch_q_slot_q),
    .phc_chk_rq_flag_vec(u_rq.u_queue.phc_sch_q_flag_q),
    .phc_chk_rq_ts_vec(u_rq.u_queue.phc_sch_q_ts_q),
    .phc_chk_wq_flag_vec(u_wq.u_queue.phc_sch_q_flag_q),
    .phc_chk_wq_ts_vec(u_wq.u_queue.phc_sch_q_ts_q),
    .phc_chk_rq_old_count(u_rq.u_queue.phc_sch_q_old_count_q),
    .phc_chk_wq_old_count(u_wq.u_queue.phc_sch_q_old_count_q),
    .phc_chk_rq_row_vec(u_rq.u_queue.phc_sch_q_row_q),
    .phc_chk_rq_link_vec(u_rq.u_queue.phc_sch_q_link),
    .phc_chk_wq_link_vec(u_wq.u_queue.phc_sch_q_link)
);
