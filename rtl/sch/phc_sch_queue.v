module phc_sch_queue #(
    parameter integer DEPTH  = 64,
    parameter integer SLOT_W = 6,
    parameter integer CNT_W  = 7,
    parameter integer TS_W   = 13
) (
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

  localparam [PHC_NUM_BANK-1:0] BANK_ONE = {{(PHC_NUM_BANK - 1) {1'b0}}, 1'b1};
  // age from which stamp differences could alias, above every age cap
  localparam [TS_W-1:0] OLD_AGE = {1'b1, {(TS_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;

  input wire phc_sch_q_ins_valid;
  input wire [PHC_BANK_W-1:0] phc_sch_q_ins_bank;
  input wire [PHC_ROW_W-1:0] phc_sch_q_ins_row;
  input wire [PHC_COL_W-1:0] phc_sch_q_ins_col;
  input wire [SLOT_W-1:0] phc_sch_q_ins_slot;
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
  output reg [PHC_BANK_W-1:0] phc_sch_q_col_bank;
  output reg [PHC_COL_W-1:0] phc_sch_q_col_col;
  output reg [SLOT_W-1:0] phc_sch_q_col_slot;
  output reg phc_sch_q_col_ap;

  output wire phc_sch_q_row_valid;
  output reg phc_sch_q_row_act;
  output reg [PHC_BANK_W-1:0] phc_sch_q_row_bank;
  output reg [PHC_ROW_W-1:0] phc_sch_q_row_addr;
  output wire phc_sch_q_act_valid;
  output reg [PHC_BANK_W-1:0] phc_sch_q_act_bank;
  output reg [PHC_ROW_W-1:0] phc_sch_q_act_addr;
  output wire phc_sch_q_needs_row;

  output wire phc_sch_q_head_valid_q;
  output wire [PHC_BANK_W-1:0] phc_sch_q_head_bank_q;
  output wire phc_sch_q_head_link;
  output wire [TS_W-1:0] phc_sch_q_head_ts_q;
  output wire phc_sch_q_head_old;
  output wire [TS_W-1:0] phc_sch_q_second_ts_q;
  output wire phc_sch_q_second_old;
  output wire phc_sch_q_head_pick;
  output reg phc_sch_q_over_q;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_older_hit_q;

  output wire phc_sch_q_search_hit;
  output reg [PHC_WSLOT_W-1:0] phc_sch_q_search_slot;

  output reg [PHC_NUM_BANK-1:0] phc_sch_q_hit_ge1;
  output reg [PHC_NUM_BANK-1:0] phc_sch_q_hit_ge2;
  output reg [PHC_NUM_BANK-1:0] phc_sch_q_queue_hit;
  output reg [PHC_NUM_BANK-1:0] phc_sch_q_busy_d;
  output reg [PHC_NUM_BANK-1:0] phc_sch_q_busy_issue_d;
  output wire phc_sch_q_progress_head;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_progress_hit;
  output wire [PHC_NUM_BANK-1:0] phc_sch_q_progress_miss;
  output reg [CNT_W-1:0] phc_sch_q_count_q;

  // entry storage
  reg [DEPTH-1:0] phc_sch_q_valid_q;
  reg [DEPTH*PHC_BANK_W-1:0] phc_sch_q_bank_q;
  reg [DEPTH*PHC_ROW_W-1:0] phc_sch_q_row_q;
  reg [DEPTH*PHC_COL_W-1:0] phc_sch_q_col_q;
  reg [DEPTH*SLOT_W-1:0] phc_sch_q_slot_q;
  reg [DEPTH-1:0] phc_sch_q_flag_q;
  reg [DEPTH-1:0] phc_sch_q_link_q;
  reg phc_sch_q_wr_issue_q;
  reg [PHC_WSLOT_W-1:0] phc_sch_q_wr_slot_q;
  reg [DEPTH*PHC_WSLOT_W-1:0] phc_sch_q_link_slot_q;
  reg [DEPTH*TS_W-1:0] phc_sch_q_ts_q;

  // per-entry terms
  wire [DEPTH-1:0] phc_sch_q_flag_upd;
  wire [DEPTH-1:0] phc_sch_q_act_match;
  wire [DEPTH-1:0] phc_sch_q_act_other;
  wire [DEPTH-1:0] phc_sch_q_link;
  wire [DEPTH-1:0] phc_sch_q_col_base;
  wire [DEPTH-1:0] phc_sch_q_act_cand;
  wire [DEPTH-1:0] phc_sch_q_pre_cand;
  wire [DEPTH-1:0] phc_sch_q_free;
  wire [DEPTH-1:0] phc_sch_q_match;
  wire [DEPTH-1:0] phc_sch_q_older;
  wire [DEPTH-1:0] phc_sch_q_older_second;
  wire [DEPTH-1:0] phc_sch_q_old;
  wire [DEPTH-1:0] phc_sch_q_old_next;
  reg [CNT_W-1:0] phc_sch_q_old_count_q;
  wire [DEPTH*PHC_NUM_BANK-1:0] phc_sch_q_bank_hot;

  genvar j;
  generate
    for (j = 0; j < DEPTH; j = j + 1) begin : g_entry
      wire [PHC_BANK_W-1:0] phc_sch_q_ent_bank = phc_sch_q_bank_q[j*PHC_BANK_W+:PHC_BANK_W];
      wire [PHC_ROW_W-1:0] phc_sch_q_ent_row = phc_sch_q_row_q[j*PHC_ROW_W+:PHC_ROW_W];
      wire [TS_W-1:0] phc_sch_q_ent_age_diff = phc_sch_q_ts_q[j*TS_W+:TS_W] - phc_sch_q_older_ts;
      wire [TS_W-1:0] phc_sch_q_ent_second_diff = phc_sch_q_ts_q[j*TS_W+:TS_W] - phc_sch_q_second_ts;

      // entries are in age order, so the old ones are the first old_count_q
      assign phc_sch_q_old[j] = phc_sch_q_old_count_q > j;
      assign phc_sch_q_old_next[j] = phc_sch_q_old_count_q == j;

      assign phc_sch_q_bank_hot[j*PHC_NUM_BANK+:PHC_NUM_BANK] = BANK_ONE << phc_sch_q_ent_bank;
      wire phc_sch_q_ent_upd_bank = phc_sch_q_upd_bank == phc_sch_q_ent_bank;
      wire phc_sch_q_ent_upd_row = phc_sch_q_upd_row == phc_sch_q_ent_row;
      assign phc_sch_q_act_match[j] = phc_sch_q_ent_upd_bank && phc_sch_q_ent_upd_row;
      assign phc_sch_q_act_other[j] = phc_sch_q_ent_upd_bank && !phc_sch_q_ent_upd_row;
      assign phc_sch_q_flag_upd[j] = (phc_sch_q_upd_act && phc_sch_q_ent_upd_bank) ?
          phc_sch_q_ent_upd_row : (phc_sch_q_flag_q[j] && !phc_sch_q_upd_close[phc_sch_q_ent_bank]);
      // a link clears with the write issue of the cycle before, which the flop does not yet hold
      assign phc_sch_q_link[j] = phc_sch_q_link_q[j] &&
          !(phc_sch_q_wr_issue_q &&
            phc_sch_q_wr_slot_q == phc_sch_q_link_slot_q[j*PHC_WSLOT_W+:PHC_WSLOT_W]);

      // column candidate before the bank's timing
      assign phc_sch_q_col_base[j] = phc_sch_q_valid_q[j] && phc_sch_q_flag_q[j] &&
          !phc_sch_q_link[j];

      // row readiness
      assign phc_sch_q_act_cand[j] = phc_sch_q_valid_q[j] && !phc_sch_q_link[j] &&
          phc_sch_q_act_ok[phc_sch_q_ent_bank];
      if (j == 0) begin : g_head_pre
        assign phc_sch_q_pre_cand[j] = phc_sch_q_valid_q[j] && !phc_sch_q_link[j] &&
            !phc_sch_q_flag_q[j] &&
            (phc_sch_q_pre_ok[phc_sch_q_ent_bank] || (phc_sch_q_promo && phc_sch_q_promo_pre_ok));
      end else begin : g_tail_pre
        assign phc_sch_q_pre_cand[j] = phc_sch_q_valid_q[j] && !phc_sch_q_link[j] &&
            !phc_sch_q_flag_q[j] && phc_sch_q_pre_ok[phc_sch_q_ent_bank];
      end

      // entries that count per bank for progress, the promoted head apart
      if (j == 0) begin : g_head_free
        assign phc_sch_q_free[j] = phc_sch_q_valid_q[j] && !phc_sch_q_link[j] && !phc_sch_q_promo;
      end else begin : g_tail_free
        assign phc_sch_q_free[j] = phc_sch_q_valid_q[j] && !phc_sch_q_link[j];
      end

      assign phc_sch_q_match[j] = phc_sch_q_valid_q[j] &&
          phc_sch_q_ent_bank == phc_sch_q_search_bank &&
          phc_sch_q_ent_row == phc_sch_q_search_row &&
          phc_sch_q_col_q[j*PHC_COL_W+:PHC_COL_W] == phc_sch_q_search_col;
      // among entries that are both old, neither counts as older
      assign phc_sch_q_older[j] = !phc_sch_q_other_old &&
          (phc_sch_q_old[j] || phc_sch_q_ent_age_diff[TS_W-1]);
      assign phc_sch_q_older_second[j] = !phc_sch_q_other_second_old &&
          (phc_sch_q_old[j] || phc_sch_q_ent_second_diff[TS_W-1]);
    end
  endgenerate

  // oldest-first selection
  function automatic [DEPTH-1:0] first_one(input [DEPTH-1:0] x);
    reg [DEPTH-1:0] p;
    integer s;
    begin
      p = x;
      for (s = 1; s < DEPTH; s = s * 2) p = p | (p << s);
      first_one = x & ~(p << 1);
    end
  endfunction

  localparam integer LEAVES = 1 << $clog2(DEPTH);

  // banks with a set entry ahead of each entry, and above them the banks with any, up and down a tree
  function automatic [(DEPTH+1)*PHC_NUM_BANK-1:0] bank_seen(input [DEPTH*PHC_NUM_BANK-1:0] hot);
    reg [2*LEAVES*PHC_NUM_BANK-1:0] has;
    reg [2*LEAVES*PHC_NUM_BANK-1:0] seen;
    integer n;
    begin
      has = {(2 * LEAVES * PHC_NUM_BANK) {1'b0}};
      seen = {(2 * LEAVES * PHC_NUM_BANK) {1'b0}};
      has[LEAVES*PHC_NUM_BANK+:DEPTH*PHC_NUM_BANK] = hot;
      for (n = LEAVES - 1; n >= 1; n = n - 1) begin
        has[n*PHC_NUM_BANK+:PHC_NUM_BANK] = has[2*n*PHC_NUM_BANK+:PHC_NUM_BANK] |
            has[(2*n+1)*PHC_NUM_BANK+:PHC_NUM_BANK];
      end
      for (n = 1; n < LEAVES; n = n + 1) begin
        seen[2*n*PHC_NUM_BANK+:PHC_NUM_BANK] = seen[n*PHC_NUM_BANK+:PHC_NUM_BANK];
        seen[(2*n+1)*PHC_NUM_BANK+:PHC_NUM_BANK] = seen[n*PHC_NUM_BANK+:PHC_NUM_BANK] |
            has[2*n*PHC_NUM_BANK+:PHC_NUM_BANK];
      end
      bank_seen = {has[PHC_NUM_BANK+:PHC_NUM_BANK], seen[LEAVES*PHC_NUM_BANK+:DEPTH*PHC_NUM_BANK]};
    end
  endfunction

  // The column pick chooses among banks. The oldest candidate of each bank and its position are found
  // from the flops, ahead of the late timing inputs, the ready banks are ordered by those positions, and
  // each entry then looks up its own bank's result.
  localparam integer INDEX_W = $clog2(DEPTH);

  // banks whose entry is ready with no ready entry of another bank ahead of it
  function automatic [PHC_NUM_BANK-1:0] oldest_bank(input [PHC_NUM_BANK-1:0] ready,
                                                    input [PHC_NUM_BANK*PHC_NUM_BANK-1:0] ahead);
    integer bank;
    begin
      for (bank = 0; bank < PHC_NUM_BANK; bank = bank + 1) begin
        oldest_bank[bank] = ready[bank] && !(|(ready & ahead[bank*PHC_NUM_BANK+:PHC_NUM_BANK]));
      end
    end
  endfunction

  // Fields of the entry that a one-hot vector picks, ORed up a balanced tree. The late timing inputs
  // reach the one-hot vectors, and a chain over the entries would follow them.
  localparam integer REC_W = PHC_ROW_W + PHC_BANK_W + PHC_COL_W + SLOT_W + 1;

  function automatic [REC_W-1:0] select_entry(input [DEPTH-1:0] hot, input [DEPTH*REC_W-1:0] rec);
    reg [2*LEAVES*REC_W-1:0] node;
    integer n;
    begin
      node = {(2 * LEAVES * REC_W) {1'b0}};
      for (n = 0; n < DEPTH; n = n + 1) begin
        node[(LEAVES+n)*REC_W+:REC_W] = {REC_W{hot[n]}} & rec[n*REC_W+:REC_W];
      end
      for (n = LEAVES - 1; n >= 1; n = n - 1) begin
        node[n*REC_W+:REC_W] = node[2*n*REC_W+:REC_W] | node[(2*n+1)*REC_W+:REC_W];
      end
      select_entry = node[REC_W+:REC_W];
    end
  endfunction

  function automatic [PHC_BANK_W-1:0] bank_code(input [PHC_NUM_BANK-1:0] hot);
    integer bank;
    begin
      bank_code = {PHC_BANK_W{1'b0}};
      for (bank = 0; bank < PHC_NUM_BANK; bank = bank + 1) begin
        bank_code = bank_code | ({PHC_BANK_W{hot[bank]}} & bank[PHC_BANK_W-1:0]);
      end
    end
  endfunction

  wire [DEPTH*PHC_NUM_BANK-1:0] phc_sch_q_col_hot;
  generate
    for (j = 0; j < DEPTH; j = j + 1) begin : g_col_hot
      assign phc_sch_q_col_hot[j*PHC_NUM_BANK+:PHC_NUM_BANK] = {PHC_NUM_BANK{phc_sch_q_col_base[j]}} &
          phc_sch_q_bank_hot[j*PHC_NUM_BANK+:PHC_NUM_BANK];
    end
  endgenerate
  wire [DEPTH*PHC_NUM_BANK-1:0] phc_sch_q_col_seen;
  wire [PHC_NUM_BANK-1:0] phc_sch_q_bank_has;
  assign {phc_sch_q_bank_has, phc_sch_q_col_seen} = bank_seen(phc_sch_q_col_hot);

  // oldest candidate of its bank
  wire [DEPTH-1:0] phc_sch_q_col_first;
  generate
    for (j = 0; j < DEPTH; j = j + 1) begin : g_col_first
      assign phc_sch_q_col_first[j] = phc_sch_q_col_base[j] &&
          !(|(phc_sch_q_col_seen[j*PHC_NUM_BANK+:PHC_NUM_BANK] &
              phc_sch_q_bank_hot[j*PHC_NUM_BANK+:PHC_NUM_BANK]));
    end
  endgenerate

  // position of each bank's oldest candidate
  reg [PHC_NUM_BANK*INDEX_W-1:0] phc_sch_q_col_index;
  integer x, y;
  always @(*) begin
    phc_sch_q_col_index = {(PHC_NUM_BANK * INDEX_W) {1'b0}};
    for (x = 0; x < DEPTH; x = x + 1) begin
      for (y = 0; y < PHC_NUM_BANK; y = y + 1) begin
        phc_sch_q_col_index[y*INDEX_W+:INDEX_W] = phc_sch_q_col_index[y*INDEX_W+:INDEX_W] |
            ({INDEX_W{phc_sch_q_col_first[x] & phc_sch_q_bank_hot[x*PHC_NUM_BANK+y]}} & x[INDEX_W-1:0]);
      end
    end
  end

  // Order of the banks' candidates, bank c's ahead of bank b's at b*PHC_NUM_BANK+c. Candidates of two
  // banks are different entries, so one of each pair is compared and the other is its complement. A bank
  // without a candidate is never ready, so its terms need no care.
  wire [PHC_NUM_BANK*PHC_NUM_BANK-1:0] phc_sch_q_col_ahead;
  genvar b, c;
  generate
    for (b = 0; b < PHC_NUM_BANK; b = b + 1) begin : g_order
      for (c = 0; c < PHC_NUM_BANK; c = c + 1) begin : g_ahead
        if (c < b) begin : g_compare
          assign phc_sch_q_col_ahead[b*PHC_NUM_BANK+c] =
              phc_sch_q_col_index[c*INDEX_W+:INDEX_W] < phc_sch_q_col_index[b*INDEX_W+:INDEX_W];
        end else if (c > b) begin : g_complement
          assign phc_sch_q_col_ahead[b*PHC_NUM_BANK+c] = !phc_sch_q_col_ahead[c*PHC_NUM_BANK+b];
        end else begin : g_self
          assign phc_sch_q_col_ahead[b*PHC_NUM_BANK+c] = 1'b0;
        end
      end
    end
  endgenerate

  wire [PHC_NUM_BANK-1:0] phc_sch_q_bank_far;
  wire [PHC_NUM_BANK-1:0] phc_sch_q_head_group;
  genvar g;
  generate
    for (g = 0; g < PHC_NUM_BANK; g = g + 1) begin : g_bank
      localparam [PHC_BANK_W-1:0] BANK = g;
      assign phc_sch_q_bank_far[g] = BANK[PHC_BANK_W-1-:PHC_BG_W] != phc_sch_q_last_bg;
      assign phc_sch_q_head_group[g] = BANK[PHC_BANK_W-1-:PHC_BG_W] ==
          phc_sch_q_bank_q[PHC_BANK_W-1-:PHC_BG_W];
    end
  endgenerate

  // A promoted head bars the younger entries of its bank. With tCCD_S above tCCD_L, a head whose row is
  // open also bars the other bank groups, whose column commands at tCCD_L would each restart the tCCD_S
  // it waits for. Both cases are masked ahead of the promotion flag, which only chooses between them.
  wire [PHC_NUM_BANK-1:0] phc_sch_q_bank_promo = phc_sch_q_col_base[0] ?
      phc_sch_q_bank_has & (phc_sch_q_head_group | {PHC_NUM_BANK{!phc_sch_q_ccd_s_over}}) :
      phc_sch_q_bank_has & ~phc_sch_q_bank_hot[0+:PHC_NUM_BANK];
  wire [PHC_NUM_BANK-1:0] phc_sch_q_ready_base = phc_sch_q_bank_has & phc_sch_q_col_ok;
  wire [PHC_NUM_BANK-1:0] phc_sch_q_ready_promo = phc_sch_q_bank_promo & phc_sch_q_col_ok;
  wire [PHC_NUM_BANK-1:0] phc_sch_q_pref_base = phc_sch_q_ready_base & phc_sch_q_bank_far;
  wire [PHC_NUM_BANK-1:0] phc_sch_q_pref_promo = phc_sch_q_ready_promo & phc_sch_q_bank_far;
  wire phc_sch_q_any_base = |phc_sch_q_pref_base;
  wire phc_sch_q_any_promo = |phc_sch_q_pref_promo;
  wire [PHC_NUM_BANK-1:0] phc_sch_q_bank_ready = phc_sch_q_promo ? phc_sch_q_ready_promo :
      phc_sch_q_ready_base;

  // every order ahead of the choice between them, to keep the preference off the long path
  wire [PHC_NUM_BANK-1:0] phc_sch_q_oldest_base = oldest_bank(
      phc_sch_q_ready_base, phc_sch_q_col_ahead
  );
  wire [PHC_NUM_BANK-1:0] phc_sch_q_oldest_pref_base = oldest_bank(
      phc_sch_q_pref_base, phc_sch_q_col_ahead
  );
  wire [PHC_NUM_BANK-1:0] phc_sch_q_oldest_promo = oldest_bank(
      phc_sch_q_ready_promo, phc_sch_q_col_ahead
  );
  wire [PHC_NUM_BANK-1:0] phc_sch_q_oldest_pref_promo = oldest_bank(
      phc_sch_q_pref_promo, phc_sch_q_col_ahead
  );
  wire [PHC_NUM_BANK-1:0] phc_sch_q_pick_base = phc_sch_q_any_base ? phc_sch_q_oldest_pref_base :
      phc_sch_q_oldest_base;
  wire [PHC_NUM_BANK-1:0] phc_sch_q_pick_promo = phc_sch_q_any_promo ? phc_sch_q_oldest_pref_promo :
      phc_sch_q_oldest_promo;
  wire [PHC_NUM_BANK-1:0] phc_sch_q_col_pick = phc_sch_q_promo ? phc_sch_q_pick_promo :
      phc_sch_q_pick_base;

  // each entry looks up its own bank
  wire [DEPTH-1:0] phc_sch_q_col_oh;
  generate
    for (j = 0; j < DEPTH; j = j + 1) begin : g_col_oh
      assign phc_sch_q_col_oh[j] = phc_sch_q_col_first[j] &&
          |(phc_sch_q_col_pick & phc_sch_q_bank_hot[j*PHC_NUM_BANK+:PHC_NUM_BANK]);
    end
  endgenerate

  // row pick: each entry is masked by the readiness of the banks that hold an older candidate, so no
  // search over the entries follows the late timing inputs
  wire [DEPTH*PHC_NUM_BANK-1:0] phc_sch_q_act_hot;
  wire [DEPTH*PHC_NUM_BANK-1:0] phc_sch_q_pre_hot;
  wire [DEPTH-1:0] phc_sch_q_row_oh;
  wire [DEPTH-1:0] phc_sch_q_act_oh;
  generate
    for (j = 0; j < DEPTH; j = j + 1) begin : g_row_hot
      assign phc_sch_q_act_hot[j*PHC_NUM_BANK+:PHC_NUM_BANK] =
          {PHC_NUM_BANK{phc_sch_q_valid_q[j] & !phc_sch_q_link[j]}} &
          phc_sch_q_bank_hot[j*PHC_NUM_BANK+:PHC_NUM_BANK];
      assign phc_sch_q_pre_hot[j*PHC_NUM_BANK+:PHC_NUM_BANK] =
          {PHC_NUM_BANK{phc_sch_q_valid_q[j] & !phc_sch_q_link[j] & !phc_sch_q_flag_q[j]}} &
          phc_sch_q_bank_hot[j*PHC_NUM_BANK+:PHC_NUM_BANK];
    end
  endgenerate
  wire [DEPTH*PHC_NUM_BANK-1:0] phc_sch_q_act_seen;
  wire [DEPTH*PHC_NUM_BANK-1:0] phc_sch_q_pre_seen;
  wire [PHC_NUM_BANK-1:0] phc_sch_q_act_any;
  wire [PHC_NUM_BANK-1:0] phc_sch_q_pre_any;
  assign {phc_sch_q_act_any, phc_sch_q_act_seen} = bank_seen(phc_sch_q_act_hot);
  assign {phc_sch_q_pre_any, phc_sch_q_pre_seen} = bank_seen(phc_sch_q_pre_hot);
  // a promoted head may precharge whatever its bank's timing
  wire phc_sch_q_head_pre = phc_sch_q_valid_q[0] && !phc_sch_q_link[0] && !phc_sch_q_flag_q[0] &&
      phc_sch_q_promo && phc_sch_q_promo_pre_ok;
  generate
    for (j = 0; j < DEPTH; j = j + 1) begin : g_row_oh
      wire phc_sch_q_act_ahead = |(phc_sch_q_act_ok &
          phc_sch_q_act_seen[j*PHC_NUM_BANK+:PHC_NUM_BANK]);
      wire phc_sch_q_pre_ahead = |(phc_sch_q_pre_ok &
          phc_sch_q_pre_seen[j*PHC_NUM_BANK+:PHC_NUM_BANK]) || (j > 0 && phc_sch_q_head_pre);
      assign phc_sch_q_act_oh[j] = phc_sch_q_act_cand[j] && !phc_sch_q_act_ahead;
      assign phc_sch_q_row_oh[j] = (phc_sch_q_act_cand[j] || phc_sch_q_pre_cand[j]) &&
          !phc_sch_q_act_ahead && !phc_sch_q_pre_ahead;
    end
  endgenerate
  wire [DEPTH-1:0] phc_sch_q_match_oh;

  // youngest match: reverse, pick, reverse
  wire [DEPTH-1:0] phc_sch_q_match_rev;
  wire [DEPTH-1:0] phc_sch_q_match_rev_oh = first_one(phc_sch_q_match_rev);
  generate
    for (j = 0; j < DEPTH; j = j + 1) begin : g_rev
      assign phc_sch_q_match_rev[j] = phc_sch_q_match[DEPTH-1-j];
      assign phc_sch_q_match_oh[j]  = phc_sch_q_match_rev_oh[DEPTH-1-j];
    end
  endgenerate

  // one-hot field muxes
  wire [DEPTH*REC_W-1:0] phc_sch_q_rec;
  generate
    for (j = 0; j < DEPTH; j = j + 1) begin : g_rec
      assign phc_sch_q_rec[j*REC_W+:REC_W] = {
        phc_sch_q_row_q[j*PHC_ROW_W+:PHC_ROW_W],
        phc_sch_q_bank_q[j*PHC_BANK_W+:PHC_BANK_W],
        phc_sch_q_col_q[j*PHC_COL_W+:PHC_COL_W],
        phc_sch_q_slot_q[j*SLOT_W+:SLOT_W],
        phc_sch_q_act_cand[j]
      };
    end
  endgenerate
  // each pick takes only its own fields from the record
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_W-1:0] phc_sch_q_col_rec = select_entry(phc_sch_q_col_oh, phc_sch_q_rec);
  wire [REC_W-1:0] phc_sch_q_row_rec = select_entry(phc_sch_q_row_oh, phc_sch_q_rec);
  wire [REC_W-1:0] phc_sch_q_act_rec = select_entry(phc_sch_q_act_oh, phc_sch_q_rec);
  wire [REC_W-1:0] phc_sch_q_match_rec = select_entry(phc_sch_q_match_oh, phc_sch_q_rec);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PHC_NUM_BANK-1:0] phc_sch_q_older_hit_d;
  reg [PHC_NUM_BANK-1:0] phc_sch_q_older_second_hit_d;
  reg [PHC_NUM_BANK-1:0] phc_sch_q_busy_other;
  integer i;
  always @(*) begin
    {phc_sch_q_col_col, phc_sch_q_col_slot} = phc_sch_q_col_rec[1+:PHC_COL_W+SLOT_W];
    {phc_sch_q_row_addr, phc_sch_q_row_bank} = phc_sch_q_row_rec[PHC_COL_W+SLOT_W+1+:PHC_ROW_W+PHC_BANK_W];
    phc_sch_q_row_act = phc_sch_q_row_rec[0];
    {phc_sch_q_act_addr, phc_sch_q_act_bank} = phc_sch_q_act_rec[PHC_COL_W+SLOT_W+1+:PHC_ROW_W+PHC_BANK_W];
    phc_sch_q_search_slot = phc_sch_q_match_rec[1+:PHC_WSLOT_W];
    phc_sch_q_older_hit_d = {PHC_NUM_BANK{1'b0}};
    phc_sch_q_older_second_hit_d = {PHC_NUM_BANK{1'b0}};
    phc_sch_q_busy_d = {PHC_NUM_BANK{1'b0}};
    phc_sch_q_busy_other = {PHC_NUM_BANK{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      // from the updated flags, so a promoted entry sees a hit of last cycle's ACT in time
      phc_sch_q_older_hit_d = phc_sch_q_older_hit_d |
          ({PHC_NUM_BANK{phc_sch_q_valid_q[i] & phc_sch_q_flag_upd[i] & phc_sch_q_older[i]}} &
           phc_sch_q_bank_hot[i*PHC_NUM_BANK+:PHC_NUM_BANK]);
      phc_sch_q_older_second_hit_d = phc_sch_q_older_second_hit_d |
          ({PHC_NUM_BANK{phc_sch_q_valid_q[i] & phc_sch_q_flag_upd[i] & phc_sch_q_older_second[i]}} &
           phc_sch_q_bank_hot[i*PHC_NUM_BANK+:PHC_NUM_BANK]);
      phc_sch_q_busy_d = phc_sch_q_busy_d |
          ({PHC_NUM_BANK{phc_sch_q_valid_q[i]}} & phc_sch_q_bank_hot[i*PHC_NUM_BANK+:PHC_NUM_BANK]);
      phc_sch_q_busy_other = phc_sch_q_busy_other |
          ({PHC_NUM_BANK{phc_sch_q_valid_q[i] & !phc_sch_q_col_first[i]}} &
           phc_sch_q_bank_hot[i*PHC_NUM_BANK+:PHC_NUM_BANK]);
    end

    // the picked bank keeps its entries other than the picked one
    phc_sch_q_busy_issue_d = (phc_sch_q_busy_d & ~phc_sch_q_col_pick) |
        (phc_sch_q_busy_other & phc_sch_q_col_pick);
    if (phc_sch_q_ins_valid) begin
      phc_sch_q_busy_d = phc_sch_q_busy_d | (BANK_ONE << phc_sch_q_ins_bank);
      phc_sch_q_busy_issue_d = phc_sch_q_busy_issue_d | (BANK_ONE << phc_sch_q_ins_bank);
    end

    phc_sch_q_col_bank = bank_code(phc_sch_q_col_pick);
    phc_sch_q_col_ap   = |(phc_sch_q_col_pick & ~phc_sch_q_other_hit);
  end

  // per-bank hit count of the registered flags, saturating at two, and the count of the entries of
  // the row that the ACT on the bus opens
  reg [PHC_NUM_BANK-1:0] phc_sch_q_tree_ge1[0:DEPTH-1];
  reg [PHC_NUM_BANK-1:0] phc_sch_q_tree_ge2[0:DEPTH-1];
  reg [DEPTH-1:0] phc_sch_q_row_ge1;
  reg [DEPTH-1:0] phc_sch_q_row_ge2;
  integer s, k;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      phc_sch_q_tree_ge1[k] = {PHC_NUM_BANK{phc_sch_q_valid_q[k] & phc_sch_q_flag_q[k]}} &
          phc_sch_q_bank_hot[k*PHC_NUM_BANK+:PHC_NUM_BANK];
      phc_sch_q_tree_ge2[k] = {PHC_NUM_BANK{1'b0}};
      phc_sch_q_row_ge1[k] = phc_sch_q_valid_q[k] & phc_sch_q_act_match[k];
      phc_sch_q_row_ge2[k] = 1'b0;
    end
    for (s = 1; s < DEPTH; s = s * 2) begin
      for (k = 0; k + s < DEPTH; k = k + 2 * s) begin
        phc_sch_q_tree_ge2[k] = phc_sch_q_tree_ge2[k] | phc_sch_q_tree_ge2[k+s] |
            (phc_sch_q_tree_ge1[k] & phc_sch_q_tree_ge1[k+s]);
        phc_sch_q_tree_ge1[k] = phc_sch_q_tree_ge1[k] | phc_sch_q_tree_ge1[k+s];
        phc_sch_q_row_ge2[k] = phc_sch_q_row_ge2[k] | phc_sch_q_row_ge2[k+s] |
            (phc_sch_q_row_ge1[k] & phc_sch_q_row_ge1[k+s]);
        phc_sch_q_row_ge1[k] = phc_sch_q_row_ge1[k] | phc_sch_q_row_ge1[k+s];
      end
    end
  end

  // Hits as the bus command leaves them, corrected per bank rather than per entry, which keeps them
  // off the long path of the other queue's progress: the bank of an ACT holds the entries of its row,
  // and a closed bank none. The other queue's progress reads the first level.
  wire [PHC_NUM_BANK-1:0] phc_sch_q_upd_act_hot = phc_sch_q_upd_act ?
      (BANK_ONE << phc_sch_q_upd_bank) : {PHC_NUM_BANK{1'b0}};
  wire [PHC_NUM_BANK-1:0] phc_sch_q_upd_keep = ~phc_sch_q_upd_close & ~phc_sch_q_upd_act_hot;
  always @(*) begin
    phc_sch_q_hit_ge1 = (phc_sch_q_tree_ge1[0] & phc_sch_q_upd_keep) |
        (phc_sch_q_upd_act_hot & {PHC_NUM_BANK{phc_sch_q_row_ge1[0]}});
    phc_sch_q_hit_ge2 = (phc_sch_q_tree_ge2[0] & phc_sch_q_upd_keep) |
        (phc_sch_q_upd_act_hot & {PHC_NUM_BANK{phc_sch_q_row_ge2[0]}});
    phc_sch_q_queue_hit = phc_sch_q_hit_ge1;
  end

  // Progress by time alone, with the flags as the bus command leaves them. It is formed per bank from the
  // registered flags and corrected per bank like the hits, and the scheduler masks the miss banks with
  // the other queue's hits, which come late, at the last level.
  reg [PHC_NUM_BANK-1:0] phc_sch_q_free_hit_base;
  reg [PHC_NUM_BANK-1:0] phc_sch_q_free_miss_base;
  integer m;
  always @(*) begin
    phc_sch_q_free_hit_base  = {PHC_NUM_BANK{1'b0}};
    phc_sch_q_free_miss_base = {PHC_NUM_BANK{1'b0}};
    for (m = 0; m < DEPTH; m = m + 1) begin
      phc_sch_q_free_hit_base = phc_sch_q_free_hit_base |
          ({PHC_NUM_BANK{phc_sch_q_free[m] & phc_sch_q_flag_q[m]}} &
           phc_sch_q_bank_hot[m*PHC_NUM_BANK+:PHC_NUM_BANK]);
      phc_sch_q_free_miss_base = phc_sch_q_free_miss_base |
          ({PHC_NUM_BANK{phc_sch_q_free[m] & !phc_sch_q_flag_q[m]}} &
           phc_sch_q_bank_hot[m*PHC_NUM_BANK+:PHC_NUM_BANK]);
    end
  end
  wire phc_sch_q_act_free_hit = |(phc_sch_q_free & phc_sch_q_act_match);
  wire phc_sch_q_act_free_miss = |(phc_sch_q_free & phc_sch_q_act_other);
  wire [PHC_NUM_BANK-1:0] phc_sch_q_free_hit = (phc_sch_q_free_hit_base & phc_sch_q_upd_keep) |
      (phc_sch_q_upd_act_hot & {PHC_NUM_BANK{phc_sch_q_act_free_hit}});
  wire [PHC_NUM_BANK-1:0] phc_sch_q_free_closed = phc_sch_q_free_miss_base |
      (phc_sch_q_upd_close & phc_sch_q_free_hit_base);
  wire [PHC_NUM_BANK-1:0] phc_sch_q_free_miss = (phc_sch_q_free_closed & ~phc_sch_q_upd_act_hot) |
      (phc_sch_q_upd_act_hot & {PHC_NUM_BANK{phc_sch_q_act_free_miss}});

  // a promoted head waits only for older hits of the other queue, and while it waits it bars its bank
  wire phc_sch_q_head_blocked = phc_sch_q_link[0] || phc_sch_q_force[phc_sch_q_head_bank_q] ||
      (!phc_sch_q_flag_upd[0] && (phc_sch_q_claim[phc_sch_q_head_bank_q] ||
       phc_sch_q_other_older_hit[phc_sch_q_head_bank_q]));
  wire [PHC_NUM_BANK-1:0] phc_sch_q_head_bar = (phc_sch_q_promo && phc_sch_q_head_blocked) ?
      phc_sch_q_bank_hot[0+:PHC_NUM_BANK] : {PHC_NUM_BANK{1'b0}};
  wire [PHC_NUM_BANK-1:0] phc_sch_q_bank_go = ~phc_sch_q_force & ~phc_sch_q_head_bar;
  assign phc_sch_q_progress_head = phc_sch_q_promo && phc_sch_q_valid_q[0] && !phc_sch_q_head_blocked;
  assign phc_sch_q_progress_hit = phc_sch_q_bank_go & phc_sch_q_free_hit;
  assign phc_sch_q_progress_miss = phc_sch_q_bank_go & phc_sch_q_free_miss & ~phc_sch_q_claim;

  // The column enable comes from the batch turn and reaches every entry, so it is applied to the
  // outputs in the scheduler and here only to the queue's own state.
  assign phc_sch_q_col_ready = |phc_sch_q_bank_ready;
  wire phc_sch_q_col_valid = phc_sch_q_col_enable && phc_sch_q_col_ready;
  assign phc_sch_q_act_valid = |(phc_sch_q_act_ok & phc_sch_q_act_any);
  assign phc_sch_q_row_valid = phc_sch_q_act_valid || |(phc_sch_q_pre_ok & phc_sch_q_pre_any) ||
      phc_sch_q_head_pre;
  // an entry whose ACT is on the bus needs no more, and one whose bank the bus closes needs one
  assign phc_sch_q_needs_row = |(phc_sch_q_valid_q & ~phc_sch_q_flag_upd & ~phc_sch_q_link);
  assign phc_sch_q_head_valid_q = phc_sch_q_valid_q[0];
  assign phc_sch_q_head_bank_q = phc_sch_q_bank_q[0+:PHC_BANK_W];
  assign phc_sch_q_head_link = phc_sch_q_valid_q[0] && phc_sch_q_link[0];
  assign phc_sch_q_head_ts_q = phc_sch_q_ts_q[0+:TS_W];
  assign phc_sch_q_head_old = phc_sch_q_old[0];
  assign phc_sch_q_second_ts_q = phc_sch_q_ts_q[TS_W+:TS_W];
  assign phc_sch_q_second_old = phc_sch_q_old[1];
  assign phc_sch_q_head_pick = phc_sch_q_col_oh[0];

  assign phc_sch_q_search_hit = |phc_sch_q_match;

  // removal shift and tail insert, with the enable applied last
  // the pick is empty unless a bank is ready, so the enable alone qualifies it
  wire phc_sch_q_head_issue = phc_sch_q_col_enable && phc_sch_q_col_oh[0];
  reg [DEPTH-1:0] phc_sch_q_col_after;
  integer t;
  always @(*) begin
    phc_sch_q_col_after = phc_sch_q_col_oh;
    for (t = 1; t < DEPTH; t = t * 2) begin
      phc_sch_q_col_after = phc_sch_q_col_after | (phc_sch_q_col_after << t);
    end
  end
  wire [DEPTH-1:0] phc_sch_q_shift = phc_sch_q_col_enable ? phc_sch_q_col_after : {DEPTH{1'b0}};

  wire [  DEPTH:0] phc_sch_q_valid_ext = {1'b0, phc_sch_q_valid_q};
  wire [  DEPTH:0] phc_sch_q_tail_oh;
  wire [DEPTH-1:0] phc_sch_q_ins_here;
  generate
    for (j = 0; j <= DEPTH; j = j + 1) begin : g_tail
      if (j == 0) begin : g_first
        assign phc_sch_q_tail_oh[j] = !phc_sch_q_valid_ext[0];
      end else begin : g_rest
        assign phc_sch_q_tail_oh[j] = !phc_sch_q_valid_ext[j] && phc_sch_q_valid_ext[j-1];
      end
    end
    for (j = 0; j < DEPTH; j = j + 1) begin : g_ins
      assign phc_sch_q_ins_here[j] = phc_sch_q_ins_valid &&
          (phc_sch_q_col_valid ? phc_sch_q_tail_oh[j+1] : phc_sch_q_tail_oh[j]);
    end
  endgenerate

  wire [CNT_W-1:0] phc_sch_q_count_up = phc_sch_q_count_q + 1'b1;
  wire [CNT_W-1:0] phc_sch_q_count_down = phc_sch_q_count_q - 1'b1;
  wire [CNT_W-1:0] phc_sch_q_count_d = (phc_sch_q_ins_valid == phc_sch_q_col_valid) ?
      phc_sch_q_count_q : (phc_sch_q_ins_valid ? phc_sch_q_count_up : phc_sch_q_count_down);

  // head age against the cap, for the head of the next cycle
  wire [TS_W-1:0] phc_sch_q_age0 = phc_sch_q_now - phc_sch_q_ts_q[0+:TS_W];
  wire [TS_W-1:0] phc_sch_q_age1 = phc_sch_q_now - phc_sch_q_ts_q[TS_W+:TS_W];
  wire phc_sch_q_over0 = phc_sch_q_valid_q[0] && (phc_sch_q_old[0] ||
      phc_sch_q_age0 >= {{(TS_W - PHC_C_AGE_CAP_W) {1'b0}}, phc_sch_q_age_cap});
  wire phc_sch_q_over1 = phc_sch_q_valid_q[1] && (phc_sch_q_old[1] ||
      phc_sch_q_age1 >= {{(TS_W - PHC_C_AGE_CAP_W) {1'b0}}, phc_sch_q_age_cap});

  // old entries, counted from the head
  reg [TS_W-1:0] phc_sch_q_next_ts;
  reg phc_sch_q_next_valid;
  integer n;
  always @(*) begin
    phc_sch_q_next_ts = {TS_W{1'b0}};
    phc_sch_q_next_valid = 1'b0;
    for (n = 0; n < DEPTH; n = n + 1) begin
      phc_sch_q_next_ts = phc_sch_q_next_ts |
          ({TS_W{phc_sch_q_old_next[n]}} & phc_sch_q_ts_q[n*TS_W+:TS_W]);
      phc_sch_q_next_valid = phc_sch_q_next_valid | (phc_sch_q_old_next[n] & phc_sch_q_valid_q[n]);
    end
  end

  // the first young entry is old from the next cycle on
  wire phc_sch_q_turns_old = phc_sch_q_next_valid &&
      phc_sch_q_now - phc_sch_q_next_ts == OLD_AGE - 1'b1 &&
      !(phc_sch_q_col_enable && |(phc_sch_q_col_oh & phc_sch_q_old_next));
  wire phc_sch_q_old_removed = phc_sch_q_col_enable && |(phc_sch_q_col_oh & phc_sch_q_old);
  wire [CNT_W-1:0] phc_sch_q_old_up = phc_sch_q_old_count_q + 1'b1;
  wire [CNT_W-1:0] phc_sch_q_old_down = phc_sch_q_old_count_q - 1'b1;
  wire [CNT_W-1:0] phc_sch_q_old_count_d = (phc_sch_q_turns_old == phc_sch_q_old_removed) ?
      phc_sch_q_old_count_q : (phc_sch_q_turns_old ? phc_sch_q_old_up : phc_sch_q_old_down);

  // The older hits against the head that the other queue has in the next cycle. That queue's head
  // issue comes late from the batch turn, so it is registered beside both summaries and chooses
  // between them after the flops, where synthesis cannot fold it into the summary trees.
  reg [PHC_NUM_BANK-1:0] phc_sch_q_older_first_q;
  reg [PHC_NUM_BANK-1:0] phc_sch_q_older_second_q;
  reg phc_sch_q_other_issue_q;
  assign phc_sch_q_older_hit_q = phc_sch_q_other_issue_q ? phc_sch_q_older_second_q :
      phc_sch_q_older_first_q;

  always @(posedge clk) begin
    phc_sch_q_wr_slot_q <= phc_sch_q_wr_issue_slot;
  end

  integer e, f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_sch_q_valid_q <= {DEPTH{1'b0}};
      phc_sch_q_flag_q <= {DEPTH{1'b0}};
      phc_sch_q_link_q <= {DEPTH{1'b0}};
      phc_sch_q_count_q <= {CNT_W{1'b0}};
      phc_sch_q_old_count_q <= {CNT_W{1'b0}};
      phc_sch_q_over_q <= 1'b0;
      phc_sch_q_older_first_q <= {PHC_NUM_BANK{1'b0}};
      phc_sch_q_older_second_q <= {PHC_NUM_BANK{1'b0}};
      phc_sch_q_other_issue_q <= 1'b0;
      phc_sch_q_wr_issue_q <= 1'b0;
    end else begin
      phc_sch_q_count_q <= phc_sch_q_count_d;
      phc_sch_q_old_count_q <= phc_sch_q_old_count_d;
      phc_sch_q_over_q <= phc_sch_q_head_issue ? phc_sch_q_over1 : phc_sch_q_over0;
      phc_sch_q_older_first_q <= phc_sch_q_older_hit_d;
      phc_sch_q_older_second_q <= phc_sch_q_older_second_hit_d;
      phc_sch_q_other_issue_q <= phc_sch_q_other_head_issue;
      phc_sch_q_wr_issue_q <= phc_sch_q_wr_issue;
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (phc_sch_q_ins_here[e]) begin
          phc_sch_q_valid_q[e] <= 1'b1;
          phc_sch_q_flag_q[e]  <= phc_sch_q_ins_flag;
          phc_sch_q_link_q[e]  <= phc_sch_q_ins_link;
        end else if (phc_sch_q_shift[e]) begin
          phc_sch_q_valid_q[e] <= (e + 1 < DEPTH) ? phc_sch_q_valid_ext[e+1] : 1'b0;
          phc_sch_q_flag_q[e]  <= (e + 1 < DEPTH) ? phc_sch_q_flag_upd[(e+1)%DEPTH] : 1'b0;
          phc_sch_q_link_q[e]  <= (e + 1 < DEPTH) ? phc_sch_q_link[(e+1)%DEPTH] : 1'b0;
        end else begin
          phc_sch_q_flag_q[e] <= phc_sch_q_flag_upd[e];
          phc_sch_q_link_q[e] <= phc_sch_q_link[e];
        end
      end
    end
  end

  // entry datapath
  always @(posedge clk) begin
    for (f = 0; f < DEPTH; f = f + 1) begin
      if (phc_sch_q_ins_here[f]) begin
        phc_sch_q_bank_q[f*PHC_BANK_W+:PHC_BANK_W] <= phc_sch_q_ins_bank;
        phc_sch_q_row_q[f*PHC_ROW_W+:PHC_ROW_W] <= phc_sch_q_ins_row;
        phc_sch_q_col_q[f*PHC_COL_W+:PHC_COL_W] <= phc_sch_q_ins_col;
        phc_sch_q_slot_q[f*SLOT_W+:SLOT_W] <= phc_sch_q_ins_slot;
        phc_sch_q_link_slot_q[f*PHC_WSLOT_W+:PHC_WSLOT_W] <= phc_sch_q_ins_link_slot;
        phc_sch_q_ts_q[f*TS_W+:TS_W] <= phc_sch_q_now;
      end else if (phc_sch_q_shift[f] && f + 1 < DEPTH) begin
        phc_sch_q_bank_q[f*PHC_BANK_W+:PHC_BANK_W] <=
            phc_sch_q_bank_q[((f+1)%DEPTH)*PHC_BANK_W+:PHC_BANK_W];
        phc_sch_q_row_q[f*PHC_ROW_W+:PHC_ROW_W] <=
            phc_sch_q_row_q[((f+1)%DEPTH)*PHC_ROW_W+:PHC_ROW_W];
        phc_sch_q_col_q[f*PHC_COL_W+:PHC_COL_W] <=
            phc_sch_q_col_q[((f+1)%DEPTH)*PHC_COL_W+:PHC_COL_W];
        phc_sch_q_slot_q[f*SLOT_W+:SLOT_W] <= phc_sch_q_slot_q[((f+1)%DEPTH)*SLOT_W+:SLOT_W];
        phc_sch_q_link_slot_q[f*PHC_WSLOT_W+:PHC_WSLOT_W] <=
            phc_sch_q_link_slot_q[((f+1)%DEPTH)*PHC_WSLOT_W+:PHC_WSLOT_W];
        phc_sch_q_ts_q[f*TS_W+:TS_W] <= phc_sch_q_ts_q[((f+1)%DEPTH)*TS_W+:TS_W];
      end
    end
  end

endmodule
