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
    phc_sch_row_valid,
    phc_sch_row_type,
    phc_sch_row_bg,
    phc_sch_row_ba,
    phc_sch_row_addr,
    phc_sch_col_valid,
    phc_sch_col_type,
    phc_sch_col_bg,
    phc_sch_col_ba,
    phc_sch_col_addr,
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
  input wire [1:0] phc_fe_rq_bg;
  input wire [1:0] phc_fe_rq_ba;
  input wire [14:0] phc_fe_rq_row;
  input wire [3:0] phc_fe_rq_col;
  input wire [5:0] phc_fe_rq_slot;
  input wire phc_fe_wq_valid;
  input wire [1:0] phc_fe_wq_bg;
  input wire [1:0] phc_fe_wq_ba;
  input wire [14:0] phc_fe_wq_row;
  input wire [3:0] phc_fe_wq_col;
  input wire [4:0] phc_fe_wq_slot;
  // only WL, the watermarks, the minimum batch and the age cap are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PHC_TBL_W-1:0] phc_fpu_tbl;
  input wire [PHC_CFG_W-1:0] phc_fpu_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [15:0] phc_btt_act_ok;
  input wire [15:0] phc_btt_pre_ok;
  input wire [15:0] phc_btt_rd_ok;
  input wire [15:0] phc_btt_wr_ok;
  input wire [15:0] phc_btt_refpb_ok;
  input wire phc_btt_prea_ok;
  input wire phc_btt_refab_ok;
  input wire [15:0] phc_btt_bank_open;
  input wire [239:0] phc_btt_bank_row;
  output wire phc_sch_row_valid;
  output wire [3:0] phc_sch_row_type;
  output wire [1:0] phc_sch_row_bg;
  output wire [1:0] phc_sch_row_ba;
  output wire [14:0] phc_sch_row_addr;
  output wire phc_sch_col_valid;
  output wire [1:0] phc_sch_col_type;
  output wire [1:0] phc_sch_col_bg;
  output wire [1:0] phc_sch_col_ba;
  output wire [3:0] phc_sch_col_addr;
  output wire phc_phy_row_valid;
  output wire [3:0] phc_phy_row_type;
  output wire [1:0] phc_phy_row_bg;
  output wire [1:0] phc_phy_row_ba;
  output wire [14:0] phc_phy_row_addr;
  output wire phc_phy_col_valid;
  output wire [1:0] phc_phy_col_type;
  output wire [1:0] phc_phy_col_bg;
  output wire [1:0] phc_phy_col_ba;
  output wire [3:0] phc_phy_col_addr;
  output wire phc_phy_wdata_valid;
  output wire [255:0] phc_phy_wdata;
  output wire [31:0] phc_phy_wstrb;
  output wire phc_sch_wdb_rd_en;
  output wire [4:0] phc_sch_wdb_rd_slot;
  input wire [511:0] phc_fe_wdb_rd_data;
  input wire [63:0] phc_fe_wdb_rd_strb;
  output wire phc_sch_irf_push;
  output wire [5:0] phc_sch_irf_slot;
  input wire phc_rrp_irf_ready;
  input wire [15:0] phc_ref_claim;
  input wire [15:0] phc_ref_force;
  input wire phc_ref_req_valid;
  input wire [3:0] phc_ref_req_type;
  input wire [1:0] phc_ref_req_bg;
  input wire [1:0] phc_ref_req_ba;
  input wire phc_ref_req_urgent;
  output wire phc_sch_ref_grant;
  output wire [15:0] phc_sch_bank_busy;
  output wire phc_sch_empty;
  input wire phc_fpu_sch_hold;
  input wire phc_fpu_row_valid;
  input wire [3:0] phc_fpu_row_type;
  input wire [14:0] phc_fpu_row_addr;


  localparam integer TS_W = 13;

  // free-running time stamp
  reg [TS_W-1:0] phc_sch_now_q;

  // batch state, 1 = writes
  reg phc_sch_batch_q;
  reg [5:0] phc_sch_batch_cnt_q;
  reg [1:0] phc_sch_last_bg_q;
  reg [15:0] phc_sch_any_hit_q;
  reg [15:0] phc_sch_other_hit_q;

  // phy registers
  reg phc_sch_phy_row_valid_q;
  reg [3:0] phc_sch_phy_row_type_q;
  reg [3:0] phc_sch_phy_row_bank_q;
  reg [14:0] phc_sch_phy_row_addr_q;
  reg phc_sch_phy_col_valid_q;
  reg [1:0] phc_sch_phy_col_type_q;
  reg [3:0] phc_sch_phy_col_bank_q;
  reg [3:0] phc_sch_phy_col_addr_q;

  // write data sequencer
  reg [63:0] phc_sch_seq_valid_q;
  reg [64*5-1:0] phc_sch_seq_slot_q;
  reg phc_sch_seq_data_q;
  reg phc_sch_seq_beat1_q;
  reg phc_sch_wdata_valid_q;
  reg [255:0] phc_sch_wdata_q;
  reg [31:0] phc_sch_wstrb_q;
  reg [255:0] phc_sch_hold_data_q;
  reg [31:0] phc_sch_hold_strb_q;

  reg [15:0] phc_sch_bank_busy_q;
  reg phc_sch_empty_q;

  // configuration
  wire [5:0] phc_sch_wl = phc_fpu_tbl[PHC_T_WL_LSB+:6];
  wire [5:0] phc_sch_wm_high = phc_fpu_cfg[PHC_C_WM_HIGH_LSB+:6];
  wire [5:0] phc_sch_wm_low = phc_fpu_cfg[PHC_C_WM_LOW_LSB+:6];
  wire [5:0] phc_sch_min_batch = phc_fpu_cfg[PHC_C_MIN_BATCH_LSB+:6];
  wire [11:0] phc_sch_age_cap = phc_fpu_cfg[PHC_C_AGE_CAP_LSB+:12];

  // insert key
  wire phc_sch_ins_valid = phc_fe_rq_valid || phc_fe_wq_valid;
  wire [3:0] phc_sch_ins_bank = phc_fe_rq_valid ? {phc_fe_rq_bg, phc_fe_rq_ba} :
      {phc_fe_wq_bg, phc_fe_wq_ba};
  wire [14:0] phc_sch_ins_row = phc_fe_rq_valid ? phc_fe_rq_row : phc_fe_wq_row;
  wire [3:0] phc_sch_ins_col = phc_fe_rq_valid ? phc_fe_rq_col : phc_fe_wq_col;

  // queue interface
  wire rq_col_valid, wq_col_valid, rq_col_ap, wq_col_ap;
  wire [3:0] rq_col_bank, wq_col_bank, rq_col_col, wq_col_col;
  wire [14:0] rq_col_row, wq_col_row;
  wire [5:0] rq_col_slot;
  wire [4:0] wq_col_slot;
  wire rq_row_valid, wq_row_valid, rq_row_act, wq_row_act;
  wire [3:0] rq_row_bank, wq_row_bank;
  wire [14:0] rq_row_addr, wq_row_addr;
  wire rq_act_valid, wq_act_valid;
  wire [3:0] rq_act_bank, wq_act_bank;
  wire [14:0] rq_act_addr, wq_act_addr;
  wire rq_needs_row, wq_needs_row;
  wire rq_head_valid, wq_head_valid, rq_head_link;
  wire [3:0] rq_head_bank, wq_head_bank;
  wire [TS_W-1:0] rq_head_ts, wq_head_ts;
  wire rq_over, wq_over;
  wire [15:0] rq_older_hit, wq_older_hit;
  wire wq_search_hit;
  wire [4:0] wq_search_slot;
  // observed by the bound checker or unused in one queue instance
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] rq_count;
  wire wq_head_link;
  wire rq_search_hit;
  wire [4:0] rq_search_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] rq_ge1, rq_ge2, wq_ge1, wq_ge2, rq_queue_hit, wq_queue_hit;
  wire [15:0] rq_busy_d, wq_busy_d;
  wire rq_progress, wq_progress;
  wire [6:0] rq_count_d;
  wire [5:0] wq_count, wq_count_d;

  // command gating
  wire phc_sch_col_allowed = !phc_fpu_sch_hold && !phc_fpu_row_valid;
  wire phc_sch_ref_bank_pre = phc_ref_req_valid && phc_ref_req_type == PHC_ROW_PRE;
  wire [15:0] phc_sch_ref_mask = (phc_ref_req_valid && phc_ref_req_type == PHC_ROW_PREA) ?
      16'hffff : (phc_sch_ref_bank_pre ? (16'd1 << {phc_ref_req_bg, phc_ref_req_ba}) : 16'd0);
  wire [15:0] phc_sch_col_base = phc_btt_bank_open & ~phc_ref_force & ~phc_sch_ref_mask;
  wire [15:0] phc_sch_rd_col_ok = phc_btt_rd_ok & phc_sch_col_base & {16{phc_rrp_irf_ready}};
  wire [15:0] phc_sch_wr_col_ok = phc_btt_wr_ok & phc_sch_col_base;
  wire [15:0] phc_sch_act_ok = phc_btt_act_ok & ~phc_ref_claim;

  wire phc_sch_promo_rd = !phc_sch_batch_q && rq_over;
  wire phc_sch_promo_wr = phc_sch_batch_q && wq_over;

  // column winner
  wire phc_sch_col_win = rq_col_valid || wq_col_valid;
  wire phc_sch_col_is_wr = wq_col_valid;
  wire phc_sch_col_win_ap = phc_sch_col_is_wr ? wq_col_ap : rq_col_ap;
  wire [3:0] phc_sch_col_win_bank = phc_sch_col_is_wr ? wq_col_bank : rq_col_bank;
  // row of the winning entry, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] phc_sch_col_row = phc_sch_col_is_wr ? wq_col_row : rq_col_row;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] phc_sch_col_win_col = phc_sch_col_is_wr ? wq_col_col : rq_col_col;
  wire [1:0] phc_sch_col_win_type = phc_sch_col_is_wr ?
      (phc_sch_col_win_ap ? PHC_COL_WRA : PHC_COL_WR) :
      (phc_sch_col_win_ap ? PHC_COL_RDA : PHC_COL_RD);

  // scheduler row request
  wire phc_sch_cur_row_valid = phc_sch_batch_q ? wq_row_valid : rq_row_valid;
  wire phc_sch_cur_needs_row = phc_sch_batch_q ? wq_needs_row : rq_needs_row;
  wire phc_sch_oth_act_valid = !phc_sch_cur_needs_row &&
      (phc_sch_batch_q ? rq_act_valid : wq_act_valid);
  wire phc_sch_sched_valid = phc_sch_cur_row_valid || phc_sch_oth_act_valid;
  wire phc_sch_sched_act = phc_sch_cur_row_valid ?
      (phc_sch_batch_q ? wq_row_act : rq_row_act) : 1'b1;
  wire [3:0] phc_sch_sched_bank = phc_sch_cur_row_valid ?
      (phc_sch_batch_q ? wq_row_bank : rq_row_bank) :
      (phc_sch_batch_q ? rq_act_bank : wq_act_bank);
  wire [14:0] phc_sch_sched_addr = phc_sch_cur_row_valid ?
      (phc_sch_batch_q ? wq_row_addr : rq_row_addr) :
      (phc_sch_batch_q ? rq_act_addr : wq_act_addr);

  // refresh request legality
  wire [3:0] phc_sch_ref_bank = {phc_ref_req_bg, phc_ref_req_ba};
  reg phc_sch_ref_ok;
  always @(*) begin
    case (phc_ref_req_type)
      PHC_ROW_PRE: phc_sch_ref_ok = phc_btt_pre_ok[phc_sch_ref_bank];
      PHC_ROW_PREA: phc_sch_ref_ok = phc_btt_prea_ok;
      PHC_ROW_REFAB: phc_sch_ref_ok = phc_btt_refab_ok;
      PHC_ROW_REFPB: phc_sch_ref_ok = phc_btt_refpb_ok[phc_sch_ref_bank];
      default: phc_sch_ref_ok = 1'b0;
    endcase
  end

  // row arbitration
  wire phc_sch_row_open = !phc_fpu_row_valid && !phc_fpu_sch_hold;
  wire phc_sch_ref_ready = phc_ref_req_valid && phc_sch_ref_ok;
  wire phc_sch_sel_urgent = phc_sch_row_open && phc_sch_ref_ready && phc_ref_req_urgent;
  wire phc_sch_sel_sched = phc_sch_row_open && !phc_sch_sel_urgent && phc_sch_sched_valid;
  wire phc_sch_sel_ref = phc_sch_row_open && phc_sch_ref_ready && !phc_sch_sel_sched;

  reg phc_sch_row_win;
  reg [3:0] phc_sch_row_win_type;
  reg [3:0] phc_sch_row_win_bank;
  reg [14:0] phc_sch_row_win_addr;
  always @(*) begin
    phc_sch_row_win = 1'b1;
    phc_sch_row_win_type = phc_fpu_row_type;
    phc_sch_row_win_bank = 4'd0;
    phc_sch_row_win_addr = phc_fpu_row_addr;
    if (phc_fpu_row_valid) begin
      phc_sch_row_win = 1'b1;
    end else if (phc_sch_sel_sched) begin
      phc_sch_row_win_type = phc_sch_sched_act ? PHC_ROW_ACT : PHC_ROW_PRE;
      phc_sch_row_win_bank = phc_sch_sched_bank;
      phc_sch_row_win_addr = phc_sch_sched_act ? phc_sch_sched_addr : 15'd0;
    end else if (phc_sch_sel_ref) begin
      phc_sch_row_win_type = phc_ref_req_type;
      phc_sch_row_win_bank = phc_sch_ref_bank;
      phc_sch_row_win_addr = 15'd0;
    end else begin
      phc_sch_row_win = 1'b0;
      phc_sch_row_win_type = 4'd0;
      phc_sch_row_win_addr = 15'd0;
    end
  end

  // bank state after this cycle
  wire phc_sch_row_closes_all = phc_sch_row_win && (phc_sch_row_win_type == PHC_ROW_PREA ||
      phc_sch_row_win_type == PHC_ROW_REFAB || phc_sch_row_win_type == PHC_ROW_SRE);
  wire phc_sch_row_closes_bank = phc_sch_row_win && (phc_sch_row_win_type == PHC_ROW_PRE ||
      phc_sch_row_win_type == PHC_ROW_REFPB);
  wire [15:0] phc_sch_close_now = {16{phc_sch_row_closes_all}} |
      (phc_sch_row_closes_bank ? (16'd1 << phc_sch_row_win_bank) : 16'd0) |
      ((phc_sch_col_win && phc_sch_col_win_ap) ? (16'd1 << phc_sch_col_win_bank) : 16'd0);
  wire phc_sch_act_now = phc_sch_row_win && phc_sch_row_win_type == PHC_ROW_ACT &&
      phc_sch_row_win_bank == phc_sch_ins_bank;
  wire phc_sch_ins_flag = phc_sch_act_now ? (phc_sch_row_win_addr == phc_sch_ins_row) :
      (!phc_sch_close_now[phc_sch_ins_bank] && phc_btt_bank_open[phc_sch_ins_bank] &&
       phc_btt_bank_row[phc_sch_ins_bank*15+:15] == phc_sch_ins_row);

  // links to the youngest matching write
  wire phc_sch_wr_issue = wq_col_valid;
  wire phc_sch_ins_link = wq_search_hit && !(phc_sch_wr_issue && wq_col_slot == wq_search_slot);

  // flag updates from the registered commands
  wire phc_sch_upd_act = phc_sch_phy_row_valid_q && phc_sch_phy_row_type_q == PHC_ROW_ACT;
  // the bank activated last cycle has its hit flags updated only now, so it gets no pre yet
  wire [15:0] phc_sch_act_pending = phc_sch_upd_act ? (16'd1 << phc_sch_phy_row_bank_q) : 16'd0;
  wire [15:0] phc_sch_pre_ok = phc_btt_pre_ok & ~phc_sch_any_hit_q & ~phc_sch_act_pending;
  // a promoted entry skips only the younger hits, so with tRAS of one it must still not close a
  // row activated last cycle, whose hits (possibly its own) are not flagged yet
  wire [15:0] phc_sch_promo_pre_ok = phc_btt_pre_ok & ~phc_sch_act_pending;
  wire phc_sch_promo_rd_pre = phc_sch_promo_pre_ok[rq_head_bank] && !wq_older_hit[rq_head_bank];
  wire phc_sch_promo_wr_pre = phc_sch_promo_pre_ok[wq_head_bank] && !rq_older_hit[wq_head_bank];
  wire phc_sch_upd_all = phc_sch_phy_row_valid_q && (phc_sch_phy_row_type_q == PHC_ROW_PREA ||
      phc_sch_phy_row_type_q == PHC_ROW_REFAB || phc_sch_phy_row_type_q == PHC_ROW_SRE);
  wire phc_sch_upd_bank = phc_sch_phy_row_valid_q && (phc_sch_phy_row_type_q == PHC_ROW_PRE ||
      phc_sch_phy_row_type_q == PHC_ROW_REFPB);
  wire phc_sch_upd_ap = phc_sch_phy_col_valid_q && (phc_sch_phy_col_type_q == PHC_COL_RDA ||
      phc_sch_phy_col_type_q == PHC_COL_WRA);
  wire [15:0] phc_sch_upd_close = {16{phc_sch_upd_all}} |
      (phc_sch_upd_bank ? (16'd1 << phc_sch_phy_row_bank_q) : 16'd0) |
      (phc_sch_upd_ap ? (16'd1 << phc_sch_phy_col_bank_q) : 16'd0);

  phc_sch_queue #(
      .DEPTH (PHC_RQ_DEPTH),
      .SLOT_W(PHC_RSLOT_W),
      .CNT_W (7),
      .TS_W  (TS_W)
  ) u_rq (
      .clk(clk),
      .rst_n(rst_n),
      .phc_q_ins_valid(phc_fe_rq_valid),
      .phc_q_ins_bank(phc_sch_ins_bank),
      .phc_q_ins_row(phc_sch_ins_row),
      .phc_q_ins_col(phc_sch_ins_col),
      .phc_q_ins_slot(phc_fe_rq_slot),
      .phc_q_ins_flag(phc_sch_ins_flag),
      .phc_q_ins_link(phc_sch_ins_link),
      .phc_q_ins_link_slot(wq_search_slot),
      .phc_q_now(phc_sch_now_q),
      .phc_q_col_enable(phc_sch_col_allowed && !phc_sch_batch_q),
      .phc_q_col_ok(phc_sch_rd_col_ok),
      .phc_q_last_bg(phc_sch_last_bg_q),
      .phc_q_promo(phc_sch_promo_rd),
      .phc_q_promo_pre_ok(phc_sch_promo_rd_pre),
      .phc_q_act_ok(phc_sch_act_ok),
      .phc_q_pre_ok(phc_sch_pre_ok),
      .phc_q_other_hit(phc_sch_other_hit_q),
      .phc_q_upd_act(phc_sch_upd_act),
      .phc_q_upd_bank(phc_sch_phy_row_bank_q),
      .phc_q_upd_row(phc_sch_phy_row_addr_q),
      .phc_q_upd_close(phc_sch_upd_close),
      .phc_q_wr_issue(phc_sch_wr_issue),
      .phc_q_wr_issue_slot(wq_col_slot),
      .phc_q_search_bank(phc_sch_ins_bank),
      .phc_q_search_row(phc_sch_ins_row),
      .phc_q_search_col(phc_sch_ins_col),
      .phc_q_older_ts(wq_head_ts),
      .phc_q_other_older_hit(wq_older_hit),
      .phc_q_age_cap(phc_sch_age_cap),
      .phc_q_claim(phc_ref_claim),
      .phc_q_force(phc_ref_force),
      .phc_q_other_queue_hit(wq_queue_hit),
      .phc_q_col_valid(rq_col_valid),
      .phc_q_col_bank(rq_col_bank),
      .phc_q_col_row(rq_col_row),
      .phc_q_col_col(rq_col_col),
      .phc_q_col_slot(rq_col_slot),
      .phc_q_col_ap(rq_col_ap),
      .phc_q_row_valid(rq_row_valid),
      .phc_q_row_act(rq_row_act),
      .phc_q_row_bank(rq_row_bank),
      .phc_q_row_addr(rq_row_addr),
      .phc_q_act_valid(rq_act_valid),
      .phc_q_act_bank(rq_act_bank),
      .phc_q_act_addr(rq_act_addr),
      .phc_q_needs_row(rq_needs_row),
      .phc_q_head_valid(rq_head_valid),
      .phc_q_head_bank(rq_head_bank),
      .phc_q_head_link(rq_head_link),
      .phc_q_head_ts(rq_head_ts),
      .phc_q_over_q(rq_over),
      .phc_q_older_hit_q(rq_older_hit),
      .phc_q_search_hit(rq_search_hit),
      .phc_q_search_slot(rq_search_slot),
      .phc_q_hit_ge1(rq_ge1),
      .phc_q_hit_ge2(rq_ge2),
      .phc_q_queue_hit(rq_queue_hit),
      .phc_q_busy_d(rq_busy_d),
      .phc_q_progress(rq_progress),
      .phc_q_count_q(rq_count),
      .phc_q_count_d(rq_count_d)
  );

  phc_sch_queue #(
      .DEPTH (PHC_WQ_DEPTH),
      .SLOT_W(PHC_WSLOT_W),
      .CNT_W (6),
      .TS_W  (TS_W)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .phc_q_ins_valid(phc_fe_wq_valid),
      .phc_q_ins_bank(phc_sch_ins_bank),
      .phc_q_ins_row(phc_sch_ins_row),
      .phc_q_ins_col(phc_sch_ins_col),
      .phc_q_ins_slot(phc_fe_wq_slot),
      .phc_q_ins_flag(phc_sch_ins_flag),
      .phc_q_ins_link(phc_sch_ins_link),
      .phc_q_ins_link_slot(wq_search_slot),
      .phc_q_now(phc_sch_now_q),
      .phc_q_col_enable(phc_sch_col_allowed && phc_sch_batch_q),
      .phc_q_col_ok(phc_sch_wr_col_ok),
      .phc_q_last_bg(phc_sch_last_bg_q),
      .phc_q_promo(phc_sch_promo_wr),
      .phc_q_promo_pre_ok(phc_sch_promo_wr_pre),
      .phc_q_act_ok(phc_sch_act_ok),
      .phc_q_pre_ok(phc_sch_pre_ok),
      .phc_q_other_hit(phc_sch_other_hit_q),
      .phc_q_upd_act(phc_sch_upd_act),
      .phc_q_upd_bank(phc_sch_phy_row_bank_q),
      .phc_q_upd_row(phc_sch_phy_row_addr_q),
      .phc_q_upd_close(phc_sch_upd_close),
      .phc_q_wr_issue(phc_sch_wr_issue),
      .phc_q_wr_issue_slot(wq_col_slot),
      .phc_q_search_bank(phc_sch_ins_bank),
      .phc_q_search_row(phc_sch_ins_row),
      .phc_q_search_col(phc_sch_ins_col),
      .phc_q_older_ts(rq_head_ts),
      .phc_q_other_older_hit(rq_older_hit),
      .phc_q_age_cap(phc_sch_age_cap),
      .phc_q_claim(phc_ref_claim),
      .phc_q_force(phc_ref_force),
      .phc_q_other_queue_hit(rq_queue_hit),
      .phc_q_col_valid(wq_col_valid),
      .phc_q_col_bank(wq_col_bank),
      .phc_q_col_row(wq_col_row),
      .phc_q_col_col(wq_col_col),
      .phc_q_col_slot(wq_col_slot),
      .phc_q_col_ap(wq_col_ap),
      .phc_q_row_valid(wq_row_valid),
      .phc_q_row_act(wq_row_act),
      .phc_q_row_bank(wq_row_bank),
      .phc_q_row_addr(wq_row_addr),
      .phc_q_act_valid(wq_act_valid),
      .phc_q_act_bank(wq_act_bank),
      .phc_q_act_addr(wq_act_addr),
      .phc_q_needs_row(wq_needs_row),
      .phc_q_head_valid(wq_head_valid),
      .phc_q_head_bank(wq_head_bank),
      .phc_q_head_link(wq_head_link),
      .phc_q_head_ts(wq_head_ts),
      .phc_q_over_q(wq_over),
      .phc_q_older_hit_q(wq_older_hit),
      .phc_q_search_hit(wq_search_hit),
      .phc_q_search_slot(wq_search_slot),
      .phc_q_hit_ge1(wq_ge1),
      .phc_q_hit_ge2(wq_ge2),
      .phc_q_queue_hit(wq_queue_hit),
      .phc_q_busy_d(wq_busy_d),
      .phc_q_progress(wq_progress),
      .phc_q_count_q(wq_count),
      .phc_q_count_d(wq_count_d)
  );

  // per-bank hit summary for the next cycle
  wire [15:0] phc_sch_ins_hit = (phc_sch_ins_valid && phc_sch_ins_flag) ?
      (16'd1 << phc_sch_ins_bank) : 16'd0;
  wire [15:0] phc_sch_any_hit_d = rq_ge1 | wq_ge1 | phc_sch_ins_hit;
  wire [15:0] phc_sch_other_hit_d = rq_ge2 | wq_ge2 | (rq_ge1 & wq_ge1) |
      (phc_sch_ins_hit & (rq_ge1 | wq_ge1));

  // batch switching
  wire phc_sch_batch_done = phc_sch_batch_cnt_q >= phc_sch_min_batch;
  wire phc_sch_to_write = wq_head_valid && (!rq_head_valid || !rq_progress || rq_head_link ||
      (phc_sch_batch_done && (wq_count >= phc_sch_wm_high || wq_over)));
  wire phc_sch_to_read = rq_head_valid && (!wq_head_valid || !wq_progress ||
      (phc_sch_batch_done && (wq_count <= phc_sch_wm_low || rq_over)));
  wire phc_sch_switch = phc_sch_batch_q ? phc_sch_to_read : phc_sch_to_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_sch_now_q <= {TS_W{1'b0}};
      phc_sch_batch_q <= 1'b0;
      phc_sch_batch_cnt_q <= 6'd0;
      phc_sch_last_bg_q <= 2'd0;
      phc_sch_any_hit_q <= 16'd0;
      phc_sch_other_hit_q <= 16'd0;
      phc_sch_bank_busy_q <= 16'd0;
    end else begin
      phc_sch_now_q <= phc_sch_now_q + 1'b1;
      phc_sch_any_hit_q <= phc_sch_any_hit_d;
      phc_sch_other_hit_q <= phc_sch_other_hit_d;
      phc_sch_bank_busy_q <= rq_busy_d | wq_busy_d;
      if (phc_sch_col_win) phc_sch_last_bg_q <= phc_sch_col_win_bank[3:2];
      if (phc_sch_switch) begin
        phc_sch_batch_q <= !phc_sch_batch_q;
        phc_sch_batch_cnt_q <= 6'd0;
      end else if (phc_sch_col_win && phc_sch_batch_cnt_q != 6'h3f) begin
        phc_sch_batch_cnt_q <= phc_sch_batch_cnt_q + 1'b1;
      end
    end
  end

  // phy command registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_sch_phy_row_valid_q <= 1'b0;
      phc_sch_phy_row_type_q  <= 4'd0;
      phc_sch_phy_row_bank_q  <= 4'd0;
      phc_sch_phy_row_addr_q  <= 15'd0;
      phc_sch_phy_col_valid_q <= 1'b0;
      phc_sch_phy_col_type_q  <= 2'd0;
      phc_sch_phy_col_bank_q  <= 4'd0;
      phc_sch_phy_col_addr_q  <= 4'd0;
    end else begin
      phc_sch_phy_row_valid_q <= phc_sch_row_win;
      phc_sch_phy_row_type_q  <= phc_sch_row_win_type;
      phc_sch_phy_row_bank_q  <= phc_sch_row_win_bank;
      phc_sch_phy_row_addr_q  <= phc_sch_row_win_addr;
      phc_sch_phy_col_valid_q <= phc_sch_col_win;
      phc_sch_phy_col_type_q  <= phc_sch_col_win_type;
      phc_sch_phy_col_bank_q  <= phc_sch_col_win_bank;
      phc_sch_phy_col_addr_q  <= phc_sch_col_win_col;
    end
  end

  // write data delay line, entered at index WL-2 so the buffer read lands at T+WL-1
  wire [5:0] phc_sch_seq_index = phc_sch_wl - 6'd2;
  reg [63:0] phc_sch_seq_valid_d;
  reg [64*5-1:0] phc_sch_seq_slot_d;
  integer i;
  always @(*) begin
    phc_sch_seq_valid_d = {1'b0, phc_sch_seq_valid_q[63:1]};
    phc_sch_seq_slot_d  = {5'd0, phc_sch_seq_slot_q[64*5-1:5]};
    for (i = 0; i < 64; i = i + 1) begin
      if (phc_sch_wr_issue && phc_sch_seq_index == i[5:0]) begin
        phc_sch_seq_valid_d[i] = 1'b1;
        phc_sch_seq_slot_d[i*5+:5] = wq_col_slot;
      end
    end
  end

  wire phc_sch_seq_busy_d = |phc_sch_seq_valid_d || phc_sch_seq_valid_q[0] ||
      phc_sch_seq_data_q || phc_sch_seq_beat1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_sch_seq_valid_q <= 64'd0;
      phc_sch_seq_data_q <= 1'b0;
      phc_sch_seq_beat1_q <= 1'b0;
      phc_sch_wdata_valid_q <= 1'b0;
      phc_sch_empty_q <= 1'b1;
    end else begin
      phc_sch_seq_valid_q <= phc_sch_seq_valid_d;
      phc_sch_seq_data_q <= phc_sch_seq_valid_q[0];
      phc_sch_seq_beat1_q <= phc_sch_seq_data_q;
      phc_sch_wdata_valid_q <= phc_sch_seq_data_q || phc_sch_seq_beat1_q;
      phc_sch_empty_q <= rq_count_d == 7'd0 && wq_count_d == 6'd0 && !phc_sch_seq_busy_d;
    end
  end

  always @(posedge clk) begin
    phc_sch_seq_slot_q <= phc_sch_seq_slot_d;
    if (phc_sch_seq_data_q) begin
      phc_sch_wdata_q <= phc_fe_wdb_rd_data[255:0];
      phc_sch_wstrb_q <= phc_fe_wdb_rd_strb[31:0];
      phc_sch_hold_data_q <= phc_fe_wdb_rd_data[511:256];
      phc_sch_hold_strb_q <= phc_fe_wdb_rd_strb[63:32];
    end else if (phc_sch_seq_beat1_q) begin
      phc_sch_wdata_q <= phc_sch_hold_data_q;
      phc_sch_wstrb_q <= phc_sch_hold_strb_q;
    end
  end

  // outputs
  assign phc_sch_row_valid = phc_sch_row_win;
  assign phc_sch_row_type = phc_sch_row_win_type;
  assign phc_sch_row_bg = phc_sch_row_win_bank[3:2];
  assign phc_sch_row_ba = phc_sch_row_win_bank[1:0];
  assign phc_sch_row_addr = phc_sch_row_win_addr;
  assign phc_sch_col_valid = phc_sch_col_win;
  assign phc_sch_col_type = phc_sch_col_win_type;
  assign phc_sch_col_bg = phc_sch_col_win_bank[3:2];
  assign phc_sch_col_ba = phc_sch_col_win_bank[1:0];
  assign phc_sch_col_addr = phc_sch_col_win_col;
  assign phc_phy_row_valid = phc_sch_phy_row_valid_q;
  assign phc_phy_row_type = phc_sch_phy_row_type_q;
  assign phc_phy_row_bg = phc_sch_phy_row_bank_q[3:2];
  assign phc_phy_row_ba = phc_sch_phy_row_bank_q[1:0];
  assign phc_phy_row_addr = phc_sch_phy_row_addr_q;
  assign phc_phy_col_valid = phc_sch_phy_col_valid_q;
  assign phc_phy_col_type = phc_sch_phy_col_type_q;
  assign phc_phy_col_bg = phc_sch_phy_col_bank_q[3:2];
  assign phc_phy_col_ba = phc_sch_phy_col_bank_q[1:0];
  assign phc_phy_col_addr = phc_sch_phy_col_addr_q;
  assign phc_phy_wdata_valid = phc_sch_wdata_valid_q;
  assign phc_phy_wdata = phc_sch_wdata_q;
  assign phc_phy_wstrb = phc_sch_wstrb_q;
  assign phc_sch_wdb_rd_en = phc_sch_seq_valid_q[0];
  assign phc_sch_wdb_rd_slot = phc_sch_seq_slot_q[4:0];
  assign phc_sch_irf_push = rq_col_valid;
  assign phc_sch_irf_slot = rq_col_slot;
  assign phc_sch_ref_grant = phc_sch_sel_ref || phc_sch_sel_urgent;
  assign phc_sch_bank_busy = phc_sch_bank_busy_q;
  assign phc_sch_empty = phc_sch_empty_q;

endmodule
