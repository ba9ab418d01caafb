module phc_sch_rq (
    clk,
    rst_n,
    phc_sch_q_ins_valid,
    phc_sch_q_ins_bank,
    phc_sch_q_ins_row,
    phc_sch_q_ins_col,
    phc_sch_q_ins_slot,
    phc_sch_q_ins_flag,
    phc_sch_q_ins_link,
    phc_sch_q_ins_link_slot,
    phc_sch_q_now,
    phc_sch_q_col_enable,
    phc_sch_q_col_ok,
    phc_sch_q_last_bg,
    phc_sch_q_ccd_s_over,
    phc_sch_q_promo,
    phc_sch_q_promo_pre_ok,
    phc_sch_q_act_ok,
    phc_sch_q_pre_ok,
    phc_sch_q_other_hit,
    phc_sch_q_upd_act,
    phc_sch_q_upd_bank,
    phc_sch_q_upd_row,
    phc_sch_q_upd_close,
    phc_sch_q_wr_issue,
    phc_sch_q_wr_issue_slot,
    phc_sch_q_search_bank,
    phc_sch_q_search_row,
    phc_sch_q_search_col,
    phc_sch_q_older_ts,
    phc_sch_q_second_ts,
    phc_sch_q_other_older_hit,
    phc_sch_q_other_old,
    phc_sch_q_other_second_old,
    phc_sch_q_other_head_issue,
    phc_sch_q_age_cap,
    phc_sch_q_claim,
    phc_sch_q_force,
    phc_sch_q_col_ready,
    phc_sch_q_col_bank,
    phc_sch_q_col_col,
    phc_sch_q_col_slot,
    phc_sch_q_col_ap,
    phc_sch_q_row_valid,
    phc_sch_q_row_act,
    phc_sch_q_row_bank,
    phc_sch_q_row_addr,
    phc_sch_q_act_valid,
    phc_sch_q_act_bank,
    phc_sch_q_act_addr,
    phc_sch_q_needs_row,
    phc_sch_q_head_valid_q,
    phc_sch_q_head_bank_q,
    phc_sch_q_head_link,
    phc_sch_q_head_ts_q,
    phc_sch_q_head_old,
    phc_sch_q_second_ts_q,
    phc_sch_q_second_old,
    phc_sch_q_head_pick,
    phc_sch_q_over_q,
    phc_sch_q_older_hit_q,
    phc_sch_q_search_hit,
    phc_sch_q_search_slot,
    phc_sch_q_hit_ge1,
    phc_sch_q_hit_ge2,
    phc_sch_q_queue_hit,
    phc_sch_q_busy_d,
    phc_sch_q_busy_issue_d,
    phc_sch_q_progress_head,
    phc_sch_q_progress_hit,
    phc_sch_q_progress_miss,
    phc_sch_q_count_q
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  // must equal the stamp width in phc_sch
  localparam integer TS_W = 13;
  localparam integer CNT_W = PHC_RSLOT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire phc_sch_q_ins_valid;
  input wire [PHC_BANK_W-1:0] phc_sch_q_ins_bank;
  input wire [PHC_ROW_W-1:0] phc_sch_q_ins_row;
  input wire [PHC_COL_W-1:0] phc_sch_q_ins_col;
  input wire [PHC_RSLOT_W-1:0] phc_sch_q_ins_slot;
  input wire phc_sch_q_ins_flag;
  input wire phc_sch_q_ins_link;
  input wire [PHC_WSLOT_W-1:0] phc_sch_q_ins_link_slot;
  input wire [TS_W-1:0] phc_sch_q_now;
  input wire phc_sch_q_col_enable;
  input wire [PHC_NUM_BANK-1:0] phc_sch_q_col_ok;
  input wire [PHC_BG_W-1:0] phc_sch_q_last_bg;
  input wire phc_sch_q_ccd_s_over;
  input wire phc_sch_q_promo;
  input wire phc_sch_q_promo_pre_ok;
  input wire [PHC_NUM_BANK-1:0] phc_sch_q_act_ok;
  input wire [PHC_NUM_BANK-1:0] phc_sch_q_pre_ok;
  input wire [PHC_NUM_BANK-1:0] phc_sch_q_other_hit;
  input wire phc_sch_q_upd_act;
  input wire [PHC_BANK_W-1:0] phc_sch_q_upd_bank;
  input wire [PHC_ROW_W-1:0] phc_sch_q_upd_row;
  input wire [PHC_NUM_BANK-1:0] phc_sch_q_upd_close;
  input wire phc_sch_q_wr_issue;
  input wire [PHC_WSLOT_W-1:0] phc_sch_q_wr_issue_slot;
  input wire [PHC_BANK_W-1:0] phc_sch_q_search_bank;
  input wire [PHC_ROW_W-1:0] phc_sch_q_search_row;
  input wire [PHC_COL_W-1:0] phc_sch_q_search_col;
  input wire [TS_W-1:0] phc_sch_q_older_ts;
  input wire [TS_W-1:0] phc_sch_q_second_ts;
  input wire [PHC_NUM_BANK-1:0] phc_sch_q_other_older_hit;
  input wire phc_sch_q_other_old;
  input wire phc_sch_q_other_second_old;
  input wire phc_sch_q_other_head_issue;
  input wire [PHC_C_AGE_CAP_W-1:0] phc_sch_q_age_cap;
  input wire [PHC_NUM_BANK-1:0] phc_sch_q_claim;
  input wire [PHC_NUM_BANK-1:0] phc_sch_q_force;

  output wire phc_sch_q_col_ready;
  output wire [PHC_BANK_W-1:0] phc_sch_q_col_bank;
  output wire [PHC_COL_W-1:0] phc_sch_q_col_col;
  output wire [PHC_RSLOT_W-1:0] phc_sch_q_col_slot;
  output wire phc_sch_q_col_ap;
  output wire phc_sch_q_row_valid;
  output wire phc_sch_q_row_act;
  output wire [PHC_BANK_W-1:0] phc_sch_q_row_bank;
  output wire [PHC_ROW_W-1:0] phc_sch_q_row_addr;
  output wire phc_sch_q_act_valid;
  output wire [PHC_BANK_W-1:0] phc_sch_q_act_bank;
  output wire [PHC_ROW_W-1:0] phc_sch_q_act_addr;
  output wire phc_sch_q_needs_row;
  output wire phc_sch_q_head_valid_q;
  output wire [PHC_BANK_W-1:0] phc_sch_q_head_bank_q;
  output wire phc_sch_q_head_link;
  output wire [TS_W-1:0] phc_sch_q_head_ts_q;
  output wire phc_sch_q_head_old;
  output wire [TS_W-1:0] phc_sch_q_second_ts_q;
  output wire phc_sch_q_second_old;
  output wire phc_sch_q_head_pick;
  output wire phc_sch_q_over_q;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_older_hit_q;
  output wire phc_sch_q_search_hit;
  output wire [PHC_WSLOT_W-1:0] phc_sch_q_search_slot;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_hit_ge1;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_hit_ge2;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_queue_hit;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_busy_d;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_busy_issue_d;
  output wire phc_sch_q_progress_head;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_progress_hit;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_progress_miss;
  output wire [CNT_W-1:0] phc_sch_q_count_q;

  phc_sch_queue #(
      .DEPTH (PHC_RQ_DEPTH),
      .SLOT_W(PHC_RSLOT_W),
      .CNT_W (CNT_W),
      .TS_W  (TS_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .phc_sch_q_ins_valid(phc_sch_q_ins_valid),
      .phc_sch_q_ins_bank(phc_sch_q_ins_bank),
      .phc_sch_q_ins_row(phc_sch_q_ins_row),
      .phc_sch_q_ins_col(phc_sch_q_ins_col),
      .phc_sch_q_ins_slot(phc_sch_q_ins_slot),
      .phc_sch_q_ins_flag(phc_sch_q_ins_flag),
      .phc_sch_q_ins_link(phc_sch_q_ins_link),
      .phc_sch_q_ins_link_slot(phc_sch_q_ins_link_slot),
      .phc_sch_q_now(phc_sch_q_now),
      .phc_sch_q_col_enable(phc_sch_q_col_enable),
      .phc_sch_q_col_ok(phc_sch_q_col_ok),
      .phc_sch_q_last_bg(phc_sch_q_last_bg),
      .phc_sch_q_ccd_s_over(phc_sch_q_ccd_s_over),
      .phc_sch_q_promo(phc_sch_q_promo),
      .phc_sch_q_promo_pre_ok(phc_sch_q_promo_pre_ok),
      .phc_sch_q_act_ok(phc_sch_q_act_ok),
      .phc_sch_q_pre_ok(phc_sch_q_pre_ok),
      .phc_sch_q_other_hit(phc_sch_q_other_hit),
      .phc_sch_q_upd_act(phc_sch_q_upd_act),
      .phc_sch_q_upd_bank(phc_sch_q_upd_bank),
      .phc_sch_q_upd_row(phc_sch_q_upd_row),
      .phc_sch_q_upd_close(phc_sch_q_upd_close),
      .phc_sch_q_wr_issue(phc_sch_q_wr_issue),
      .phc_sch_q_wr_issue_slot(phc_sch_q_wr_issue_slot),
      .phc_sch_q_search_bank(phc_sch_q_search_bank),
      .phc_sch_q_search_row(phc_sch_q_search_row),
      .phc_sch_q_search_col(phc_sch_q_search_col),
      .phc_sch_q_older_ts(phc_sch_q_older_ts),
      .phc_sch_q_second_ts(phc_sch_q_second_ts),
      .phc_sch_q_other_older_hit(phc_sch_q_other_older_hit),
      .phc_sch_q_other_old(phc_sch_q_other_old),
      .phc_sch_q_other_second_old(phc_sch_q_other_second_old),
      .phc_sch_q_other_head_issue(phc_sch_q_other_head_issue),
      .phc_sch_q_age_cap(phc_sch_q_age_cap),
      .phc_sch_q_claim(phc_sch_q_claim),
      .phc_sch_q_force(phc_sch_q_force),
      .phc_sch_q_col_ready(phc_sch_q_col_ready),
      .phc_sch_q_col_bank(phc_sch_q_col_bank),
      .phc_sch_q_col_col(phc_sch_q_col_col),
      .phc_sch_q_col_slot(phc_sch_q_col_slot),
      .phc_sch_q_col_ap(phc_sch_q_col_ap),
      .phc_sch_q_row_valid(phc_sch_q_row_valid),
      .phc_sch_q_row_act(phc_sch_q_row_act),
      .phc_sch_q_row_bank(phc_sch_q_row_bank),
      .phc_sch_q_row_addr(phc_sch_q_row_addr),
      .phc_sch_q_act_valid(phc_sch_q_act_valid),
      .phc_sch_q_act_bank(phc_sch_q_act_bank),
      .phc_sch_q_act_addr(phc_sch_q_act_addr),
      .phc_sch_q_needs_row(phc_sch_q_needs_row),
      .phc_sch_q_head_valid_q(phc_sch_q_head_valid_q),
      .phc_sch_q_head_bank_q(phc_sch_q_head_bank_q),
      .phc_sch_q_head_link(phc_sch_q_head_link),
      .phc_sch_q_head_ts_q(phc_sch_q_head_ts_q),
      .phc_sch_q_head_old(phc_sch_q_head_old),
      .phc_sch_q_second_ts_q(phc_sch_q_second_ts_q),
      .phc_sch_q_second_old(phc_sch_q_second_old),
      .phc_sch_q_head_pick(phc_sch_q_head_pick),
      .phc_sch_q_over_q(phc_sch_q_over_q),
      .phc_sch_q_older_hit_q(phc_sch_q_older_hit_q),
      .phc_sch_q_search_hit(phc_sch_q_search_hit),
      .phc_sch_q_search_slot(phc_sch_q_search_slot),
      .phc_sch_q_hit_ge1(phc_sch_q_hit_ge1),
      .phc_sch_q_hit_ge2(phc_sch_q_hit_ge2),
      .phc_sch_q_queue_hit(phc_sch_q_queue_hit),
      .phc_sch_q_busy_d(phc_sch_q_busy_d),
      .phc_sch_q_busy_issue_d(phc_sch_q_busy_issue_d),
      .phc_sch_q_progress_head(phc_sch_q_progress_head),
      .phc_sch_q_progress_hit(phc_sch_q_progress_hit),
      .phc_sch_q_progress_miss(phc_sch_q_progress_miss),
      .phc_sch_q_count_q(phc_sch_q_count_q)
  );

endmodule
