module phc_sch_queue_chk #(
    parameter integer DEPTH  = 64,
    parameter integer SLOT_W = 6,
    parameter integer CNT_W  = 7
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    phc_sch_q_ins_valid,
    input logic [             3:0] phc_sch_q_ins_bank,
    input logic [             3:0] phc_sch_q_ins_col,
    input logic [      SLOT_W-1:0] phc_sch_q_ins_slot,
    input logic                    phc_sch_q_ins_link,
    input logic [             4:0] phc_sch_q_ins_link_slot,
    input logic                    phc_sch_q_wr_issue,
    input logic [             4:0] phc_sch_q_wr_issue_slot,
    input logic                    phc_sch_q_col_valid,
    input logic [             3:0] phc_sch_q_col_bank,
    input logic [             3:0] phc_sch_q_col_col,
    input logic [      SLOT_W-1:0] phc_sch_q_col_slot,
    input logic [       CNT_W-1:0] phc_sch_q_count_q,
    input logic [       DEPTH-1:0] phc_sch_q_valid_q,
    input logic [DEPTH*SLOT_W-1:0] phc_sch_q_slot_q
);

  localparam integer SLOTS = 1 << SLOT_W;

  // ghost record per slot: queued, insertion number, fields, still waiting for its linked write
  logic [SLOTS-1:0] phc_chk_in_q;
  logic [31:0] phc_chk_seq_q[SLOTS];
  logic [3:0] phc_chk_bank_q[SLOTS];
  logic [3:0] phc_chk_col_q[SLOTS];
  logic [4:0] phc_chk_link_slot_q[SLOTS];
  logic [SLOTS-1:0] phc_chk_wait_q;
  logic [31:0] phc_chk_next_seq_q;

  logic [SLOTS-1:0] phc_chk_held;
  logic phc_chk_dup;
  logic phc_chk_prefix;
  logic phc_chk_age_ok;
  logic [CNT_W:0] phc_chk_valid_count;

  always_comb begin
    phc_chk_held = '0;
    phc_chk_dup = 1'b0;
    phc_chk_prefix = 1'b1;
    phc_chk_age_ok = 1'b1;
    phc_chk_valid_count = '0;
    for (int j = 0; j < DEPTH; j++) begin
      logic [SLOT_W-1:0] t;
      t = phc_sch_q_slot_q[j*SLOT_W+:SLOT_W];
      if (phc_sch_q_valid_q[j]) begin
        phc_chk_valid_count = phc_chk_valid_count + 1'b1;
        if (phc_chk_held[t]) phc_chk_dup = 1'b1;
        phc_chk_held[t] = 1'b1;
        if ((j > 0) && !phc_sch_q_valid_q[(j+DEPTH-1)%DEPTH]) phc_chk_prefix = 1'b0;
        if ((j + 1 < DEPTH) && phc_sch_q_valid_q[(j+1)%DEPTH] &&
            (phc_chk_seq_q[phc_sch_q_slot_q[((j+1)%DEPTH)*SLOT_W+:SLOT_W]] <= phc_chk_seq_q[t])) begin
          phc_chk_age_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_in_q <= '0;
      phc_chk_next_seq_q <= '0;
    end else begin
      for (int t = 0; t < SLOTS; t++) begin
        if (phc_sch_q_wr_issue && (phc_sch_q_wr_issue_slot == phc_chk_link_slot_q[t])) begin
          phc_chk_wait_q[t] <= 1'b0;
        end
      end
      if (phc_sch_q_col_valid) phc_chk_in_q[phc_sch_q_col_slot] <= 1'b0;
      if (phc_sch_q_ins_valid) begin
        phc_chk_in_q[phc_sch_q_ins_slot] <= 1'b1;
        phc_chk_seq_q[phc_sch_q_ins_slot] <= phc_chk_next_seq_q;
        phc_chk_bank_q[phc_sch_q_ins_slot] <= phc_sch_q_ins_bank;
        phc_chk_col_q[phc_sch_q_ins_slot] <= phc_sch_q_ins_col;
        phc_chk_link_slot_q[phc_sch_q_ins_slot] <= phc_sch_q_ins_link_slot;
        // a link to the write that issues in the insert cycle is cleared by that issue
        phc_chk_wait_q[phc_sch_q_ins_slot] <= phc_sch_q_ins_link &&
            !(phc_sch_q_wr_issue && (phc_sch_q_wr_issue_slot == phc_sch_q_ins_link_slot));
        phc_chk_next_seq_q <= phc_chk_next_seq_q + 1;
      end
    end
  end

  // entries keep their age order
  a_sch_q_age :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_age_ok);

  // nothing inserted is lost or duplicated, and an issue names a queued entry with its own fields
  a_sch_q_ins_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_sch_q_ins_valid |-> !phc_chk_in_q[phc_sch_q_ins_slot]);
  a_sch_q_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_chk_held == phc_chk_in_q) && !phc_chk_dup && phc_chk_prefix &&
      (phc_chk_valid_count == {1'b0, phc_sch_q_count_q}));
  a_sch_q_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_sch_q_col_valid |-> phc_chk_in_q[phc_sch_q_col_slot] &&
      (phc_sch_q_col_bank == phc_chk_bank_q[phc_sch_q_col_slot]) &&
      (phc_sch_q_col_col == phc_chk_col_q[phc_sch_q_col_slot]));

  // a linked entry issues only after its write has issued
  a_sch_q_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_sch_q_col_valid |-> !phc_chk_wait_q[phc_sch_q_col_slot]);

endmodule

bind phc_sch_queue phc_sch_queue_chk #(
    .DEPTH (DEPTH),
    .SLOT_W(SLOT_W),
    .CNT_W (CNT_W)
) u_phc_sch_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phc_sch_q_ins_valid(phc_sch_q_ins_valid),
    .phc_sch_q_ins_bank(phc_sch_q_ins_bank),
    .phc_sch_q_ins_col(phc_sch_q_ins_col),
    .phc_sch_q_ins_slot(phc_sch_q_ins_slot),
    .phc_sch_q_ins_link(phc_sch_q_ins_link),
    .phc_sch_q_ins_link_slot(phc_sch_q_ins_link_slot),
    .phc_sch_q_wr_issue(phc_sch_q_wr_issue),
    .phc_sch_q_wr_issue_slot(phc_sch_q_wr_issue_slot),
    .phc_sch_q_col_valid(phc_sch_q_col_valid),
    .phc_sch_q_col_bank(phc_sch_q_col_bank),
    .phc_sch_q_col_col(phc_sch_q_col_col),
    .phc_sch_q_col_slot(phc_sch_q_col_slot),
    .phc_sch_q_count_q(phc_sch_q_count_q),
    .phc_sch_q_valid_q(phc_sch_q_valid_q),
    .phc_sch_q_slot_q(phc_sch_q_slot_q)
);
