module phc_sch_chk #(
    parameter int PROMOTE_LIMIT = 1024
) (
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
    phc_sch_row_valid,
    phc_sch_row_type,
    phc_sch_row_bg,
    phc_sch_row_ba,
    phc_sch_col_valid,
    phc_sch_col_type,
    phc_sch_col_bg,
    phc_sch_col_ba,
    phc_sch_col_row,
    phc_sch_ref_grant,
    phc_ref_claim,
    phc_ref_force,
    phc_fpu_sch_hold,
    phc_fpu_row_valid,
    phc_sch_rq_col_valid,
    phc_sch_rq_col_slot,
    phc_sch_wq_col_valid,
    phc_sch_wq_col_slot,
    phc_sch_rq_count_q,
    phc_sch_wq_count_q,
    phc_sch_rq_over_q,
    phc_sch_batch_q,
    phc_chk_wq_valid_vec,
    phc_chk_wq_bank_vec,
    phc_chk_wq_row_vec,
    phc_chk_wq_col_vec,
    phc_chk_wq_slot_vec,
    phc_chk_rq_head_slot
);

  /* verilator lint_off UNUSEDPARAM */
  `include "phc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  input logic phc_sch_row_valid;
  input logic [PHC_ROW_TYPE_W-1:0] phc_sch_row_type;
  input logic [PHC_BG_W-1:0] phc_sch_row_bg;
  input logic [PHC_BA_W-1:0] phc_sch_row_ba;
  input logic phc_sch_col_valid;
  input logic [PHC_COL_TYPE_W-1:0] phc_sch_col_type;
  input logic [PHC_BG_W-1:0] phc_sch_col_bg;
  input logic [PHC_BA_W-1:0] phc_sch_col_ba;
  input logic [PHC_ROW_W-1:0] phc_sch_col_row;
  input logic phc_sch_ref_grant;
  input logic [PHC_NUM_BANK-1:0] phc_ref_claim;
  input logic [PHC_NUM_BANK-1:0] phc_ref_force;
  input logic phc_fpu_sch_hold;
  input logic phc_fpu_row_valid;
  input logic phc_sch_rq_col_valid;
  input logic [PHC_RSLOT_W-1:0] phc_sch_rq_col_slot;
  input logic phc_sch_wq_col_valid;
  input logic [PHC_WSLOT_W-1:0] phc_sch_wq_col_slot;
  input logic [PHC_RSLOT_W:0] phc_sch_rq_count_q;
  input logic [PHC_WSLOT_W:0] phc_sch_wq_count_q;
  input logic phc_sch_rq_over_q;
  input logic phc_sch_batch_q;
  input logic [PHC_WQ_DEPTH-1:0] phc_chk_wq_valid_vec;
  input logic [PHC_WQ_DEPTH*PHC_BANK_W-1:0] phc_chk_wq_bank_vec;
  input logic [PHC_WQ_DEPTH*PHC_ROW_W-1:0] phc_chk_wq_row_vec;
  input logic [PHC_WQ_DEPTH*PHC_COL_W-1:0] phc_chk_wq_col_vec;
  input logic [PHC_WQ_DEPTH*PHC_WSLOT_W-1:0] phc_chk_wq_slot_vec;
  input logic [PHC_RSLOT_W-1:0] phc_chk_rq_head_slot;

  wire [PHC_BANK_W-1:0] phc_chk_row_bank = {phc_sch_row_bg, phc_sch_row_ba};
  wire [PHC_BANK_W-1:0] phc_chk_col_bank = {phc_sch_col_bg, phc_sch_col_ba};
  wire phc_chk_col_is_rd = phc_sch_col_type == PHC_COL_RD || phc_sch_col_type == PHC_COL_RDA;
  wire phc_chk_sch_row = phc_sch_row_valid && !phc_fpu_row_valid;

  // column legality
  a_col_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_valid |-> phc_btt_bank_open[phc_chk_col_bank] &&
      phc_btt_bank_row[phc_chk_col_bank*PHC_ROW_W+:PHC_ROW_W] == phc_sch_col_row);
  a_rd_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_valid && phc_chk_col_is_rd |-> phc_btt_rd_ok[phc_chk_col_bank]);
  a_wr_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_valid && !phc_chk_col_is_rd |-> phc_btt_wr_ok[phc_chk_col_bank]);
  a_col_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_valid |-> !phc_ref_force[phc_chk_col_bank]);

  // row legality
  a_act_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_sch_row && phc_sch_row_type == PHC_ROW_ACT |-> phc_btt_act_ok[phc_chk_row_bank]);
  a_act_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_sch_row && phc_sch_row_type == PHC_ROW_ACT |-> !phc_ref_claim[phc_chk_row_bank]);
  a_pre_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_sch_row && phc_sch_row_type == PHC_ROW_PRE |-> phc_btt_pre_ok[phc_chk_row_bank]);
  a_prea_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_sch_row && phc_sch_row_type == PHC_ROW_PREA |-> phc_btt_prea_ok);
  a_refab_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_sch_row && phc_sch_row_type == PHC_ROW_REFAB |-> phc_btt_refab_ok);
  a_refpb_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_sch_row && phc_sch_row_type == PHC_ROW_REFPB |-> phc_btt_refpb_ok[phc_chk_row_bank]);

  // precharge never meets a column command to its bank
  a_pre_vs_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_row_valid && phc_sch_row_type == PHC_ROW_PRE && phc_sch_col_valid |->
      phc_chk_row_bank != phc_chk_col_bank);
  a_prea_vs_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_row_valid && phc_sch_row_type == PHC_ROW_PREA |-> !phc_sch_col_valid);

  // a row the scheduler opened is not closed by it in the next cycle, before its hits are flagged
  logic phc_chk_act_q;
  logic [PHC_BANK_W-1:0] phc_chk_act_bank_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_act_q <= 1'b0;
      phc_chk_act_bank_q <= '0;
    end else begin
      phc_chk_act_q <= phc_chk_sch_row && phc_sch_row_type == PHC_ROW_ACT;
      phc_chk_act_bank_q <= phc_chk_row_bank;
    end
  end

  a_pre_after_act :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_chk_sch_row && phc_sch_row_type == PHC_ROW_PRE && !phc_sch_ref_grant && phc_chk_act_q |->
      phc_chk_row_bank != phc_chk_act_bank_q);

  // hold gating
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_fpu_sch_hold |-> !phc_sch_col_valid && !phc_sch_ref_grant &&
      (!phc_sch_row_valid || phc_fpu_row_valid));

  // queue occupancy
  a_one_insert :
  assert property (@(posedge clk) disable iff (!rst_n) !(phc_fe_rq_valid && phc_fe_wq_valid));
  a_rq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_fe_rq_valid |-> phc_sch_rq_count_q < PHC_RQ_DEPTH || phc_sch_rq_col_valid);
  a_wq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_fe_wq_valid |-> phc_sch_wq_count_q < PHC_WQ_DEPTH || phc_sch_wq_col_valid);
  a_rq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_rq_col_valid |-> phc_sch_rq_count_q != '0);
  a_wq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_wq_col_valid |-> phc_sch_wq_count_q != '0);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_rq_count_q <= PHC_RQ_DEPTH && phc_sch_wq_count_q <= PHC_WQ_DEPTH);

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

  // a read past the age cap is served within a bounded number of cycles in which neither the
  // power unit holds the scheduler nor refresh claims a bank
  logic [15:0] phc_chk_over_cycles_q;
  logic [PHC_RSLOT_W-1:0] phc_chk_head_slot_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_over_cycles_q <= '0;
      phc_chk_head_slot_q   <= '0;
    end else begin
      phc_chk_head_slot_q <= phc_chk_rq_head_slot;
      if (!phc_sch_rq_over_q || phc_chk_rq_head_slot != phc_chk_head_slot_q ||
          phc_sch_rq_count_q == '0)
        phc_chk_over_cycles_q <= '0;
      else if (phc_fpu_sch_hold || phc_ref_claim != '0)
        phc_chk_over_cycles_q <= phc_chk_over_cycles_q;
      else if (phc_chk_over_cycles_q != '1) phc_chk_over_cycles_q <= phc_chk_over_cycles_q + 1'b1;
    end
  end

  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_over_cycles_q <= PROMOTE_LIMIT);

endmodule

bind phc_sch phc_sch_chk u_phc_sch_chk (
    .*,
    .phc_chk_wq_valid_vec(u_wq.phc_sch_q_valid_q),
    .phc_chk_wq_bank_vec (u_wq.phc_sch_q_bank_q),
    .phc_chk_wq_row_vec  (u_wq.phc_sch_q_row_q),
    .phc_chk_wq_col_vec  (u_wq.phc_sch_q_col_q),
    .phc_chk_wq_slot_vec (u_wq.phc_sch_q_slot_q),
    .phc_chk_rq_head_slot(u_rq.phc_sch_q_slot_q[PHC_RSLOT_W-1:0])
);
