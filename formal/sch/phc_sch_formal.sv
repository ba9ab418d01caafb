module phc_sch_formal #(
    parameter integer DEPTH  = 4,
    parameter integer SLOT_W = 2
) (
    input logic        clk,
    input logic        phc_frm_ins_valid,
    input logic [ 3:0] phc_frm_ins_bank,
    input logic [14:0] phc_frm_ins_row,
    input logic [ 3:0] phc_frm_ins_col,
    input logic [SLOT_W-1:0] phc_frm_ins_slot,
    input logic        phc_frm_ins_flag,
    input logic        phc_frm_ins_link,
    input logic [ 4:0] phc_frm_ins_link_slot,
    input logic [12:0] phc_frm_now,
    input logic        phc_frm_col_enable,
    input logic [15:0] phc_frm_col_ok,
    input logic [ 1:0] phc_frm_last_bg,
    input logic        phc_frm_ccd_s_over,
    input logic        phc_frm_promo,
    input logic        phc_frm_promo_pre_ok,
    input logic [15:0] phc_frm_act_ok,
    input logic [15:0] phc_frm_pre_ok,
    input logic [15:0] phc_frm_other_hit,
    input logic        phc_frm_upd_act,
    input logic [ 3:0] phc_frm_upd_bank,
    input logic [14:0] phc_frm_upd_row,
    input logic [15:0] phc_frm_upd_close,
    input logic        phc_frm_wr_issue,
    input logic [ 4:0] phc_frm_wr_issue_slot,
    input logic [12:0] phc_frm_older_ts,
    input logic [12:0] phc_frm_second_ts,
    input logic [15:0] phc_frm_other_older_hit,
    input logic        phc_frm_other_second_old,
    input logic        phc_frm_other_head_issue,
    input logic [11:0] phc_frm_age_cap,
    input logic [15:0] phc_frm_claim,
    input logic [15:0] phc_frm_force
);

  localparam integer CNT_W = SLOT_W + 1;
  localparam integer TS_W = 13;

  // reset in the first cycle only
  logic phc_frm_init_q = 1'b1;
  always_ff @(posedge clk) phc_frm_init_q <= 1'b0;
  wire rst_n = !phc_frm_init_q;

  logic phc_frm_col_ready;
  logic phc_frm_col_valid;
  logic [3:0] phc_frm_col_bank;
  logic [3:0] phc_frm_col_col;
  logic [SLOT_W-1:0] phc_frm_col_slot;
  logic [CNT_W-1:0] phc_frm_count;

  phc_sch_queue #(
      .DEPTH (DEPTH),
      .SLOT_W(SLOT_W),
      .CNT_W (CNT_W),
      .TS_W  (TS_W)
  ) u_q (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .phc_sch_q_ins_valid      (phc_frm_ins_valid),
      .phc_sch_q_ins_bank       (phc_frm_ins_bank),
      .phc_sch_q_ins_row        (phc_frm_ins_row),
      .phc_sch_q_ins_col        (phc_frm_ins_col),
      .phc_sch_q_ins_slot       (phc_frm_ins_slot),
      .phc_sch_q_ins_flag       (phc_frm_ins_flag),
      .phc_sch_q_ins_link       (phc_frm_ins_link),
      .phc_sch_q_ins_link_slot  (phc_frm_ins_link_slot),
      .phc_sch_q_now            (phc_frm_now),
      .phc_sch_q_col_enable     (phc_frm_col_enable),
      .phc_sch_q_col_ok         (phc_frm_col_ok),
      .phc_sch_q_last_bg        (phc_frm_last_bg),
      .phc_sch_q_ccd_s_over     (phc_frm_ccd_s_over),
      .phc_sch_q_promo          (phc_frm_promo),
      .phc_sch_q_promo_pre_ok   (phc_frm_promo_pre_ok),
      .phc_sch_q_act_ok         (phc_frm_act_ok),
      .phc_sch_q_pre_ok         (phc_frm_pre_ok),
      .phc_sch_q_other_hit      (phc_frm_other_hit),
      .phc_sch_q_upd_act        (phc_frm_upd_act),
      .phc_sch_q_upd_bank       (phc_frm_upd_bank),
      .phc_sch_q_upd_row        (phc_frm_upd_row),
      .phc_sch_q_upd_close      (phc_frm_upd_close),
      .phc_sch_q_wr_issue       (phc_frm_wr_issue),
      .phc_sch_q_wr_issue_slot  (phc_frm_wr_issue_slot),
      .phc_sch_q_search_bank    (4'd0),
      .phc_sch_q_search_row     (15'd0),
      .phc_sch_q_search_col     (4'd0),
      .phc_sch_q_older_ts       (phc_frm_older_ts),
      .phc_sch_q_second_ts      (phc_frm_second_ts),
      .phc_sch_q_other_older_hit(phc_frm_other_older_hit),
      .phc_sch_q_other_second_old(phc_frm_other_second_old),
      .phc_sch_q_other_head_issue(phc_frm_other_head_issue),
      .phc_sch_q_age_cap        (phc_frm_age_cap),
      .phc_sch_q_claim          (phc_frm_claim),
      .phc_sch_q_force          (phc_frm_force),
      .phc_sch_q_col_ready      (phc_frm_col_ready),
      .phc_sch_q_col_bank       (phc_frm_col_bank),
      .phc_sch_q_col_col        (phc_frm_col_col),
      .phc_sch_q_col_slot       (phc_frm_col_slot),
      .phc_sch_q_col_ap         (),
      .phc_sch_q_row_valid      (),
      .phc_sch_q_row_act        (),
      .phc_sch_q_row_bank       (),
      .phc_sch_q_row_addr       (),
      .phc_sch_q_act_valid      (),
      .phc_sch_q_act_bank       (),
      .phc_sch_q_act_addr       (),
      .phc_sch_q_needs_row      (),
      .phc_sch_q_head_valid_q   (),
      .phc_sch_q_head_bank_q    (),
      .phc_sch_q_head_link      (),
      .phc_sch_q_head_ts_q      (),
      .phc_sch_q_second_ts_q    (),
      .phc_sch_q_second_old     (),
      .phc_sch_q_head_pick      (),
      .phc_sch_q_over_q         (),
      .phc_sch_q_older_hit_q    (),
      .phc_sch_q_search_hit     (),
      .phc_sch_q_search_slot    (),
      .phc_sch_q_hit_ge1        (),
      .phc_sch_q_hit_ge2        (),
      .phc_sch_q_queue_hit      (),
      .phc_sch_q_busy_d         (),
      .phc_sch_q_busy_issue_d   (),
      .phc_sch_q_progress_head  (),
      .phc_sch_q_progress_hit   (),
      .phc_sch_q_progress_miss  (),
      .phc_sch_q_count_q        (phc_frm_count)
  );

  // the column command, enabled as the scheduler does
  assign phc_frm_col_valid = phc_frm_col_enable && phc_frm_col_ready;

  // ghost record per slot: queued, the slots queued before it, its fields, and whether it still
  // waits for the write it was linked to
  logic [DEPTH-1:0] phc_frm_in_q;
  logic [DEPTH-1:0][DEPTH-1:0] phc_frm_older_q;
  logic [DEPTH-1:0][3:0] phc_frm_bank_q;
  logic [DEPTH-1:0][14:0] phc_frm_row_q;
  logic [DEPTH-1:0][3:0] phc_frm_col_q;
  logic [DEPTH-1:0][4:0] phc_frm_link_slot_q;
  logic [DEPTH-1:0] phc_frm_wait_q;
  logic [DEPTH-1:0] phc_frm_linked_q;

  wire [DEPTH-1:0] phc_frm_ins_vec = {{(DEPTH - 1) {1'b0}}, phc_frm_ins_valid} << phc_frm_ins_slot;
  wire [DEPTH-1:0] phc_frm_col_vec = {{(DEPTH - 1) {1'b0}}, phc_frm_col_valid} << phc_frm_col_slot;

  always_ff @(posedge clk) begin
    if (phc_frm_init_q) begin
      phc_frm_in_q <= '0;
    end else begin
      phc_frm_in_q <= (phc_frm_in_q & ~phc_frm_col_vec) | phc_frm_ins_vec;
      for (int t = 0; t < DEPTH; t++) begin
        phc_frm_older_q[t] <= phc_frm_older_q[t] & ~phc_frm_col_vec;
        if (phc_frm_wr_issue && (phc_frm_wr_issue_slot == phc_frm_link_slot_q[t])) begin
          phc_frm_wait_q[t] <= 1'b0;
        end
        if (phc_frm_ins_vec[t]) begin
          phc_frm_older_q[t] <= phc_frm_in_q & ~phc_frm_col_vec;
          phc_frm_bank_q[t] <= phc_frm_ins_bank;
          phc_frm_row_q[t] <= phc_frm_ins_row;
          phc_frm_col_q[t] <= phc_frm_ins_col;
          phc_frm_link_slot_q[t] <= phc_frm_ins_link_slot;
          phc_frm_wait_q[t] <= phc_frm_ins_link &&
              !(phc_frm_wr_issue && (phc_frm_wr_issue_slot == phc_frm_ins_link_slot));
          phc_frm_linked_q[t] <= phc_frm_ins_link;
        end
      end
    end
  end

  // environment: a slot is inserted only while free, as the slot allocators guarantee
  always_comb begin
    if (phc_frm_ins_valid) assume (rst_n && !phc_frm_in_q[phc_frm_ins_slot]);
  end

  // entries against the ghost record
  logic [DEPTH-1:0] phc_frm_valid;
  logic [DEPTH-1:0][SLOT_W-1:0] phc_frm_slot;
  logic [DEPTH-1:0] phc_frm_held;
  logic phc_frm_dup;
  logic phc_frm_prefix;
  logic phc_frm_age_ok;
  logic phc_frm_fields_ok;
  logic phc_frm_link_ok;
  logic [CNT_W-1:0] phc_frm_valid_count;
  always_comb begin
    phc_frm_held = '0;
    phc_frm_dup = 1'b0;
    phc_frm_prefix = 1'b1;
    phc_frm_age_ok = 1'b1;
    phc_frm_fields_ok = 1'b1;
    phc_frm_link_ok = 1'b1;
    phc_frm_valid_count = '0;
    for (int j = 0; j < DEPTH; j++) begin
      logic [SLOT_W-1:0] t;
      phc_frm_valid[j] = u_q.phc_sch_q_valid_q[j];
      phc_frm_slot[j] = u_q.phc_sch_q_slot_q[j*SLOT_W+:SLOT_W];
      t = phc_frm_slot[j];
      if (phc_frm_valid[j]) begin
        phc_frm_valid_count = phc_frm_valid_count + 1'b1;
        if (phc_frm_held[t]) phc_frm_dup = 1'b1;
        phc_frm_held[t] = 1'b1;
        if ((j > 0) && !phc_frm_valid[(j+DEPTH-1)%DEPTH]) phc_frm_prefix = 1'b0;
        if (!((u_q.phc_sch_q_bank_q[j*4+:4] == phc_frm_bank_q[t]) &&
              (u_q.phc_sch_q_row_q[j*15+:15] == phc_frm_row_q[t]) &&
              (u_q.phc_sch_q_col_q[j*4+:4] == phc_frm_col_q[t]) &&
              (u_q.phc_sch_q_link_slot_q[j*5+:5] == phc_frm_link_slot_q[t]))) begin
          phc_frm_fields_ok = 1'b0;
        end
        if (u_q.phc_sch_q_link[j] != phc_frm_wait_q[t]) phc_frm_link_ok = 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
          // an entry further from the head was queued later
          if ((k > j) && phc_frm_valid[k] && !phc_frm_older_q[phc_frm_slot[k]][t]) phc_frm_age_ok = 1'b0;
          if ((k < j) && phc_frm_valid[k] && phc_frm_older_q[phc_frm_slot[k]][t]) phc_frm_age_ok = 1'b0;
        end
      end
    end
  end

  wire phc_frm_issue_ok = !phc_frm_col_valid ||
      (phc_frm_in_q[phc_frm_col_slot] && !phc_frm_wait_q[phc_frm_col_slot] &&
       (phc_frm_col_bank == phc_frm_bank_q[phc_frm_col_slot]) &&
       (phc_frm_col_col == phc_frm_col_q[phc_frm_col_slot]));

  always_comb begin
    if (rst_n) begin
`ifdef PHC_FRM_ORDER
      a_age_order : assert (phc_frm_age_ok);
`endif
`ifdef PHC_FRM_ONCE
      a_kept : assert ((phc_frm_held == phc_frm_in_q) && !phc_frm_dup && phc_frm_prefix &&
          (phc_frm_valid_count == phc_frm_count));
      a_issue : assert (phc_frm_issue_ok);
`endif
`ifdef PHC_FRM_LINK
      a_link : assert (!phc_frm_col_valid || !phc_frm_wait_q[phc_frm_col_slot]);
`endif
    end
  end

  // helper invariants
  logic phc_frm_ghost_ok;
  always_comb begin
    phc_frm_ghost_ok = 1'b1;
    for (int a = 0; a < DEPTH; a++) begin
      if (phc_frm_in_q[a]) begin
        if ((phc_frm_older_q[a] & ~phc_frm_in_q) != '0) phc_frm_ghost_ok = 1'b0;
        if (phc_frm_older_q[a][a]) phc_frm_ghost_ok = 1'b0;
        for (int b = 0; b < DEPTH; b++) begin
          if (phc_frm_in_q[b] && (a != b) && (phc_frm_older_q[a][b] == phc_frm_older_q[b][a])) begin
            phc_frm_ghost_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      h_ghost : assert (phc_frm_ghost_ok);
      h_kept : assert ((phc_frm_held == phc_frm_in_q) && !phc_frm_dup && phc_frm_prefix &&
          (phc_frm_valid_count == phc_frm_count));
      h_age : assert (phc_frm_age_ok);
      h_fields : assert (phc_frm_fields_ok && phc_frm_link_ok);
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      c_full_issue : cover (phc_frm_count == DEPTH && phc_frm_col_valid);
      c_middle_issue : cover (phc_frm_col_valid && (phc_frm_col_slot == phc_frm_slot[2]) && phc_frm_valid[3]);
      c_linked_issue : cover (phc_frm_col_valid && phc_frm_linked_q[phc_frm_col_slot] && phc_frm_valid[1]);
    end
  end

endmodule
