module phc_sch_chk #(
    parameter int PROMOTE_LIMIT = 1024
) (
    input logic clk,
    input logic rst_n,

    input logic        phc_fe_rq_valid,
    input logic [ 1:0] phc_fe_rq_bg,
    input logic [ 1:0] phc_fe_rq_ba,
    input logic [14:0] phc_fe_rq_row,
    input logic [ 3:0] phc_fe_rq_col,
    input logic [ 5:0] phc_fe_rq_slot,
    input logic        phc_fe_wq_valid,
    input logic [ 1:0] phc_fe_wq_bg,
    input logic [ 1:0] phc_fe_wq_ba,
    input logic [14:0] phc_fe_wq_row,
    input logic [ 3:0] phc_fe_wq_col,
    input logic [ 4:0] phc_fe_wq_slot,

    input logic [ 15:0] phc_btt_act_ok,
    input logic [ 15:0] phc_btt_pre_ok,
    input logic [ 15:0] phc_btt_rd_ok,
    input logic [ 15:0] phc_btt_wr_ok,
    input logic [ 15:0] phc_btt_refpb_ok,
    input logic         phc_btt_prea_ok,
    input logic         phc_btt_refab_ok,
    input logic [ 15:0] phc_btt_bank_open,
    input logic [239:0] phc_btt_bank_row,

    input logic        phc_sch_row_valid,
    input logic [ 3:0] phc_sch_row_type,
    input logic [ 1:0] phc_sch_row_bg,
    input logic [ 1:0] phc_sch_row_ba,
    input logic        phc_sch_col_valid,
    input logic [ 1:0] phc_sch_col_type,
    input logic [ 1:0] phc_sch_col_bg,
    input logic [ 1:0] phc_sch_col_ba,
    input logic [14:0] phc_sch_col_row,
    input logic        phc_sch_ref_grant,

    input logic [15:0] phc_ref_claim,
    input logic [15:0] phc_ref_force,
    input logic        phc_fpu_sch_hold,
    input logic        phc_fpu_row_valid,

    input logic       rq_col_valid,
    input logic [5:0] rq_col_slot,
    input logic       wq_col_valid,
    input logic [4:0] wq_col_slot,
    input logic [6:0] rq_count,
    input logic [5:0] wq_count,
    input logic       rq_over,
    input logic       phc_sch_batch_q,

    input logic [ 31:0] wq_valid_vec,
    input logic [127:0] wq_bank_vec,
    input logic [479:0] wq_row_vec,
    input logic [127:0] wq_col_vec,
    input logic [159:0] wq_slot_vec,
    input logic [  5:0] rq_head_slot
);

  `include "phc_defs.vh"

  wire [3:0] row_bank = {phc_sch_row_bg, phc_sch_row_ba};
  wire [3:0] col_bank = {phc_sch_col_bg, phc_sch_col_ba};
  wire col_is_rd = phc_sch_col_type == PHC_COL_RD || phc_sch_col_type == PHC_COL_RDA;
  wire sch_row = phc_sch_row_valid && !phc_fpu_row_valid;

  // column legality
  a_col_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_valid |-> phc_btt_bank_open[col_bank] &&
      phc_btt_bank_row[col_bank*15+:15] == phc_sch_col_row);
  a_rd_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_valid && col_is_rd |-> phc_btt_rd_ok[col_bank]);
  a_wr_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_valid && !col_is_rd |-> phc_btt_wr_ok[col_bank]);
  a_col_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_col_valid |-> !phc_ref_force[col_bank]);

  // row legality
  a_act_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_row && phc_sch_row_type == PHC_ROW_ACT |-> phc_btt_act_ok[row_bank]);
  a_act_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_row && phc_sch_row_type == PHC_ROW_ACT |-> !phc_ref_claim[row_bank]);
  a_pre_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_row && phc_sch_row_type == PHC_ROW_PRE |-> phc_btt_pre_ok[row_bank]);
  a_prea_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_row && phc_sch_row_type == PHC_ROW_PREA |-> phc_btt_prea_ok);
  a_refab_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_row && phc_sch_row_type == PHC_ROW_REFAB |-> phc_btt_refab_ok);
  a_refpb_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_row && phc_sch_row_type == PHC_ROW_REFPB |-> phc_btt_refpb_ok[row_bank]);

  // precharge never meets a column command to its bank
  a_pre_vs_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_row_valid && phc_sch_row_type == PHC_ROW_PRE && phc_sch_col_valid |->
      row_bank != col_bank);
  a_prea_vs_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_sch_row_valid && phc_sch_row_type == PHC_ROW_PREA |-> !phc_sch_col_valid);

  // a row the scheduler opened is not closed by it in the next cycle, before its hits are flagged
  logic act_q;
  logic [3:0] act_bank_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q <= 1'b0;
      act_bank_q <= '0;
    end else begin
      act_q <= sch_row && phc_sch_row_type == PHC_ROW_ACT;
      act_bank_q <= row_bank;
    end
  end

  a_pre_after_act :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_row && phc_sch_row_type == PHC_ROW_PRE && !phc_sch_ref_grant && act_q |->
      row_bank != act_bank_q);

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
    phc_fe_rq_valid |-> rq_count < 7'd64 || rq_col_valid);
  a_wq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    phc_fe_wq_valid |-> wq_count < 6'd32 || wq_col_valid);
  a_rq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rq_col_valid |-> rq_count != 7'd0);
  a_wq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) wq_col_valid |-> wq_count != 6'd0);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count <= 7'd64 && wq_count <= 6'd32);

  // reference links: youngest matching queued write that is not issuing now
  logic [63:0] rd_wait_q;
  logic [4:0] rd_wait_slot_q[64];
  logic [31:0] wr_wait_q;
  logic [4:0] wr_wait_slot_q[32];
  logic match_found;
  logic [4:0] match_slot;
  wire  [ 3:0] ins_bank = phc_fe_rq_valid ? {phc_fe_rq_bg, phc_fe_rq_ba} : {phc_fe_wq_bg, phc_fe_wq_ba};
  wire [14:0] ins_row = phc_fe_rq_valid ? phc_fe_rq_row : phc_fe_wq_row;
  wire [3:0] ins_col = phc_fe_rq_valid ? phc_fe_rq_col : phc_fe_wq_col;

  always_comb begin
    match_found = 1'b0;
    match_slot  = 5'd0;
    for (int i = 0; i < 32; i++) begin
      if (wq_valid_vec[i] && wq_bank_vec[i*4+:4] == ins_bank && wq_row_vec[i*15+:15] == ins_row &&
          wq_col_vec[i*4+:4] == ins_col) begin
        match_found = 1'b1;
        match_slot  = wq_slot_vec[i*5+:5];
      end
    end
    if (wq_col_valid && wq_col_slot == match_slot) match_found = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q <= '0;
      wr_wait_q <= '0;
    end else begin
      for (int r = 0; r < 64; r++)
      if (wq_col_valid && rd_wait_q[r] && rd_wait_slot_q[r] == wq_col_slot) rd_wait_q[r] <= 1'b0;
      for (int w = 0; w < 32; w++)
      if (wq_col_valid && wr_wait_q[w] && wr_wait_slot_q[w] == wq_col_slot) wr_wait_q[w] <= 1'b0;
      if (phc_fe_rq_valid) begin
        rd_wait_q[phc_fe_rq_slot] <= match_found;
        rd_wait_slot_q[phc_fe_rq_slot] <= match_slot;
      end
      if (phc_fe_wq_valid) begin
        wr_wait_q[phc_fe_wq_slot] <= match_found;
        wr_wait_slot_q[phc_fe_wq_slot] <= match_slot;
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) rq_col_valid |-> !rd_wait_q[rq_col_slot]);
  a_write_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) wq_col_valid |-> !wr_wait_q[wq_col_slot]);

  // a read past the age cap is served within a bounded number of cycles in which neither the
  // power unit holds the scheduler nor refresh claims a bank
  logic [15:0] over_cycles_q;
  logic [ 5:0] head_slot_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_cycles_q <= '0;
      head_slot_q   <= '0;
    end else begin
      head_slot_q <= rq_head_slot;
      if (!rq_over || rq_head_slot != head_slot_q || rq_count == 7'd0) over_cycles_q <= '0;
      else if (phc_fpu_sch_hold || phc_ref_claim != 16'd0) over_cycles_q <= over_cycles_q;
      else if (over_cycles_q != 16'hffff) over_cycles_q <= over_cycles_q + 1'b1;
    end
  end

  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n) over_cycles_q <= PROMOTE_LIMIT);

endmodule

bind phc_sch phc_sch_chk u_phc_sch_chk (
    .*,
    .wq_valid_vec(u_wq.phc_q_valid_q),
    .wq_bank_vec (u_wq.phc_q_bank_q),
    .wq_row_vec  (u_wq.phc_q_row_q),
    .wq_col_vec  (u_wq.phc_q_col_q),
    .wq_slot_vec (u_wq.phc_q_slot_q),
    .rq_head_slot(u_rq.phc_q_slot_q[5:0])
);
