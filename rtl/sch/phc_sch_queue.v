// collapsing shift queue, entry 0 is the oldest
module phc_sch_queue #(
    parameter integer DEPTH  = 64,
    parameter integer SLOT_W = 6,
    parameter integer CNT_W  = 7,
    parameter integer TS_W   = 13
) (
    input wire clk,
    input wire rst_n,

    input wire              phc_q_ins_valid,
    input wire [       3:0] phc_q_ins_bank,
    input wire [      14:0] phc_q_ins_row,
    input wire [       3:0] phc_q_ins_col,
    input wire [SLOT_W-1:0] phc_q_ins_slot,
    input wire              phc_q_ins_flag,
    input wire              phc_q_ins_link,
    input wire [       4:0] phc_q_ins_link_slot,
    input wire [  TS_W-1:0] phc_q_now,

    input wire        phc_q_col_enable,
    input wire [15:0] phc_q_col_ok,
    input wire [ 1:0] phc_q_last_bg,
    input wire        phc_q_promo,
    input wire        phc_q_promo_pre_ok,
    input wire [15:0] phc_q_act_ok,
    input wire [15:0] phc_q_pre_ok,
    input wire [15:0] phc_q_other_hit,

    input wire        phc_q_upd_act,
    input wire [ 3:0] phc_q_upd_bank,
    input wire [14:0] phc_q_upd_row,
    input wire [15:0] phc_q_upd_close,
    input wire        phc_q_wr_issue,
    input wire [ 4:0] phc_q_wr_issue_slot,

    input wire [3:0] phc_q_search_bank,
    input wire [14:0] phc_q_search_row,
    input wire [3:0] phc_q_search_col,
    input wire [TS_W-1:0] phc_q_older_ts,
    input wire [15:0] phc_q_other_older_hit,
    input wire [11:0] phc_q_age_cap,

    input wire [15:0] phc_q_claim,
    input wire [15:0] phc_q_force,
    input wire [15:0] phc_q_other_queue_hit,

    output wire              phc_q_col_valid,
    output wire [       3:0] phc_q_col_bank,
    output wire [      14:0] phc_q_col_row,
    output wire [       3:0] phc_q_col_col,
    output wire [SLOT_W-1:0] phc_q_col_slot,
    output wire              phc_q_col_ap,

    output wire        phc_q_row_valid,
    output wire        phc_q_row_act,
    output wire [ 3:0] phc_q_row_bank,
    output wire [14:0] phc_q_row_addr,
    output wire        phc_q_act_valid,
    output wire [ 3:0] phc_q_act_bank,
    output wire [14:0] phc_q_act_addr,
    output wire        phc_q_needs_row,

    output wire            phc_q_head_valid,
    output wire [     3:0] phc_q_head_bank,
    output wire            phc_q_head_link,
    output wire [TS_W-1:0] phc_q_head_ts,
    output reg             phc_q_over_q,
    output reg  [    15:0] phc_q_older_hit_q,

    output wire       phc_q_search_hit,
    output wire [4:0] phc_q_search_slot,

    output wire [     15:0] phc_q_hit_ge1,
    output wire [     15:0] phc_q_hit_ge2,
    output wire [     15:0] phc_q_queue_hit,
    output wire [     15:0] phc_q_busy_d,
    output wire             phc_q_progress,
    output reg  [CNT_W-1:0] phc_q_count_q,
    output wire [CNT_W-1:0] phc_q_count_d
);

  // entry storage
  reg  [       DEPTH-1:0] phc_q_valid_q;
  reg  [     DEPTH*4-1:0] phc_q_bank_q;
  reg  [    DEPTH*15-1:0] phc_q_row_q;
  reg  [     DEPTH*4-1:0] phc_q_col_q;
  reg  [DEPTH*SLOT_W-1:0] phc_q_slot_q;
  reg  [       DEPTH-1:0] phc_q_flag_q;
  reg  [       DEPTH-1:0] phc_q_link_q;
  reg  [     DEPTH*5-1:0] phc_q_link_slot_q;
  reg  [  DEPTH*TS_W-1:0] phc_q_ts_q;

  // per-entry terms
  wire [       DEPTH-1:0] phc_q_flag_upd;
  wire [       DEPTH-1:0] phc_q_link_upd;
  wire [       DEPTH-1:0] phc_q_col_ready;
  wire [       DEPTH-1:0] phc_q_col_pref;
  wire [       DEPTH-1:0] phc_q_act_cand;
  wire [       DEPTH-1:0] phc_q_pre_cand;
  wire [       DEPTH-1:0] phc_q_blocked;
  wire [       DEPTH-1:0] phc_q_match;
  wire [       DEPTH-1:0] phc_q_older;
  wire [       DEPTH-1:0] phc_q_ap;
  wire [    DEPTH*16-1:0] phc_q_bank_hot;

  wire [             3:0] phc_q_hb = phc_q_bank_q[3:0];

  genvar j;
  generate
    for (j = 0; j < DEPTH; j = j + 1) begin : g_entry
      wire [3:0] bank = phc_q_bank_q[j*4+:4];
      wire [14:0] row = phc_q_row_q[j*15+:15];
      wire [TS_W-1:0] age_diff = phc_q_ts_q[j*TS_W+:TS_W] - phc_q_older_ts;
      wire promo_block;

      assign phc_q_bank_hot[j*16+:16] = 16'd1 << bank;
      assign phc_q_flag_upd[j] = (phc_q_upd_act && phc_q_upd_bank == bank) ?
          (phc_q_upd_row == row) : (phc_q_flag_q[j] && !phc_q_upd_close[bank]);
      assign phc_q_link_upd[j] = phc_q_link_q[j] &&
          !(phc_q_wr_issue && phc_q_wr_issue_slot == phc_q_link_slot_q[j*5+:5]);

      if (j == 0) begin : g_head
        assign promo_block = 1'b0;
      end else begin : g_tail
        assign promo_block = phc_q_promo && bank == phc_q_hb;
      end

      // column readiness
      assign phc_q_col_ready[j] = phc_q_valid_q[j] && phc_q_flag_q[j] && !phc_q_link_q[j] &&
          phc_q_col_ok[bank] && !promo_block;
      assign phc_q_col_pref[j] = phc_q_col_ready[j] && bank[3:2] != phc_q_last_bg;
      assign phc_q_ap[j] = !phc_q_other_hit[bank];

      // row readiness
      assign phc_q_act_cand[j] = phc_q_valid_q[j] && !phc_q_link_q[j] && phc_q_act_ok[bank];
      if (j == 0) begin : g_head_pre
        assign phc_q_pre_cand[j] = phc_q_valid_q[j] && !phc_q_link_q[j] && !phc_q_flag_q[j] &&
            (phc_q_pre_ok[bank] || (phc_q_promo && phc_q_promo_pre_ok));
      end else begin : g_tail_pre
        assign phc_q_pre_cand[j] = phc_q_valid_q[j] && !phc_q_link_q[j] && !phc_q_flag_q[j] &&
            phc_q_pre_ok[bank];
      end

      // progress by time alone
      if (j == 0) begin : g_head_block
        // a promoted head waits only for older hits of the other queue
        assign phc_q_blocked[j] = phc_q_link_q[j] || phc_q_force[bank] ||
            (!phc_q_flag_q[j] && (phc_q_claim[bank] ||
            (phc_q_promo ? phc_q_other_older_hit[bank] : phc_q_other_queue_hit[bank])));
      end else begin : g_tail_block
        assign phc_q_blocked[j] = phc_q_link_q[j] || phc_q_force[bank] ||
            (!phc_q_flag_q[j] && (phc_q_claim[bank] || phc_q_other_queue_hit[bank])) ||
            (promo_block && phc_q_blocked[0]);
      end

      assign phc_q_match[j] = phc_q_valid_q[j] && bank == phc_q_search_bank &&
          row == phc_q_search_row && phc_q_col_q[j*4+:4] == phc_q_search_col;
      assign phc_q_older[j] = age_diff[TS_W-1];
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

  wire             phc_q_any_pref = |phc_q_col_pref;
  wire [DEPTH-1:0] phc_q_col_oh = first_one(phc_q_any_pref ? phc_q_col_pref : phc_q_col_ready);
  wire [DEPTH-1:0] phc_q_row_oh = first_one(phc_q_act_cand | phc_q_pre_cand);
  wire [DEPTH-1:0] phc_q_act_oh = first_one(phc_q_act_cand);
  wire [DEPTH-1:0] phc_q_match_oh;

  // youngest match: reverse, pick, reverse
  wire [DEPTH-1:0] phc_q_match_rev;
  wire [DEPTH-1:0] phc_q_match_rev_oh = first_one(phc_q_match_rev);
  generate
    for (j = 0; j < DEPTH; j = j + 1) begin : g_rev
      assign phc_q_match_rev[j] = phc_q_match[DEPTH-1-j];
      assign phc_q_match_oh[j]  = phc_q_match_rev_oh[DEPTH-1-j];
    end
  endgenerate

  // one-hot field muxes
  reg [3:0] col_bank, row_bank, act_bank;
  reg [14:0] col_row, row_addr, act_addr;
  reg [3:0] col_col;
  reg [SLOT_W-1:0] col_slot;
  reg col_ap, row_act;
  reg [4:0] search_slot;
  reg [15:0] older_hit_d, queue_hit, busy_d;
  integer i;
  always @(*) begin
    col_bank = 4'd0;
    col_row = 15'd0;
    col_col = 4'd0;
    col_slot = {SLOT_W{1'b0}};
    col_ap = 1'b0;
    row_bank = 4'd0;
    row_addr = 15'd0;
    row_act = 1'b0;
    act_bank = 4'd0;
    act_addr = 15'd0;
    search_slot = 5'd0;
    older_hit_d = 16'd0;
    queue_hit = 16'd0;
    busy_d = 16'd0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      col_bank = col_bank | ({4{phc_q_col_oh[i]}} & phc_q_bank_q[i*4+:4]);
      col_row = col_row | ({15{phc_q_col_oh[i]}} & phc_q_row_q[i*15+:15]);
      col_col = col_col | ({4{phc_q_col_oh[i]}} & phc_q_col_q[i*4+:4]);
      col_slot = col_slot | ({SLOT_W{phc_q_col_oh[i]}} & phc_q_slot_q[i*SLOT_W+:SLOT_W]);
      col_ap = col_ap | (phc_q_col_oh[i] & phc_q_ap[i]);
      row_bank = row_bank | ({4{phc_q_row_oh[i]}} & phc_q_bank_q[i*4+:4]);
      row_addr = row_addr | ({15{phc_q_row_oh[i]}} & phc_q_row_q[i*15+:15]);
      row_act = row_act | (phc_q_row_oh[i] & phc_q_act_cand[i]);
      act_bank = act_bank | ({4{phc_q_act_oh[i]}} & phc_q_bank_q[i*4+:4]);
      act_addr = act_addr | ({15{phc_q_act_oh[i]}} & phc_q_row_q[i*15+:15]);
      search_slot = search_slot | ({5{phc_q_match_oh[i]}} & phc_q_slot_q[i*SLOT_W+:5]);
      // from the updated flags, so a promoted entry sees a hit of last cycle's ACT in time
      older_hit_d = older_hit_d | ({16{phc_q_valid_q[i] & phc_q_flag_upd[i] & phc_q_older[i]}} &
                                   phc_q_bank_hot[i*16+:16]);
      queue_hit = queue_hit | ({16{phc_q_valid_q[i] & phc_q_flag_q[i]}} & phc_q_bank_hot[i*16+:16]);
      busy_d = busy_d | ({16{phc_q_valid_q[i] & !(phc_q_col_oh[i] & phc_q_col_valid)}} &
                         phc_q_bank_hot[i*16+:16]);
    end
    if (phc_q_ins_valid) busy_d = busy_d | (16'd1 << phc_q_ins_bank);
  end

  // per-bank hit count, saturating at two
  reg [15:0] ge1, ge2;
  reg [15:0] l1[0:DEPTH-1];
  reg [15:0] l2[0:DEPTH-1];
  integer s, k;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      l1[k] = {16{phc_q_valid_q[k] & phc_q_flag_upd[k]}} & phc_q_bank_hot[k*16+:16];
      l2[k] = 16'd0;
    end
    for (s = 1; s < DEPTH; s = s * 2) begin
      for (k = 0; k + s < DEPTH; k = k + 2 * s) begin
        l2[k] = l2[k] | l2[k+s] | (l1[k] & l1[k+s]);
        l1[k] = l1[k] | l1[k+s];
      end
    end
    ge1 = l1[0];
    ge2 = l2[0];
  end

  assign phc_q_col_valid = phc_q_col_enable && |phc_q_col_ready;
  assign phc_q_col_bank = col_bank;
  assign phc_q_col_row = col_row;
  assign phc_q_col_col = col_col;
  assign phc_q_col_slot = col_slot;
  assign phc_q_col_ap = col_ap;
  assign phc_q_row_valid = |(phc_q_act_cand | phc_q_pre_cand);
  assign phc_q_row_act = row_act;
  assign phc_q_row_bank = row_bank;
  assign phc_q_row_addr = row_addr;
  assign phc_q_act_valid = |phc_q_act_cand;
  assign phc_q_act_bank = act_bank;
  assign phc_q_act_addr = act_addr;
  assign phc_q_needs_row = |(phc_q_valid_q & ~phc_q_flag_q & ~phc_q_link_q);
  assign phc_q_head_valid = phc_q_valid_q[0];
  assign phc_q_head_bank = phc_q_hb;
  assign phc_q_head_link = phc_q_valid_q[0] && phc_q_link_q[0];
  assign phc_q_head_ts = phc_q_ts_q[TS_W-1:0];
  assign phc_q_search_hit = |phc_q_match;
  assign phc_q_search_slot = search_slot;
  assign phc_q_hit_ge1 = ge1;
  assign phc_q_hit_ge2 = ge2;
  assign phc_q_queue_hit = queue_hit;
  assign phc_q_busy_d = busy_d;
  assign phc_q_progress = |(phc_q_valid_q & ~phc_q_blocked);

  // removal shift and tail insert
  wire [DEPTH-1:0] phc_q_remove_oh = phc_q_col_valid ? phc_q_col_oh : {DEPTH{1'b0}};
  reg [DEPTH-1:0] phc_q_shift;
  integer t;
  always @(*) begin
    phc_q_shift = phc_q_remove_oh;
    for (t = 1; t < DEPTH; t = t * 2) phc_q_shift = phc_q_shift | (phc_q_shift << t);
  end

  wire [  DEPTH:0] phc_q_valid_ext = {1'b0, phc_q_valid_q};
  wire [  DEPTH:0] phc_q_tail_oh;
  wire [DEPTH-1:0] phc_q_ins_here;
  generate
    for (j = 0; j <= DEPTH; j = j + 1) begin : g_tail
      if (j == 0) begin : g_first
        assign phc_q_tail_oh[j] = !phc_q_valid_ext[0];
      end else begin : g_rest
        assign phc_q_tail_oh[j] = !phc_q_valid_ext[j] && phc_q_valid_ext[j-1];
      end
    end
    for (j = 0; j < DEPTH; j = j + 1) begin : g_ins
      assign phc_q_ins_here[j] = phc_q_ins_valid &&
          (phc_q_col_valid ? phc_q_tail_oh[j+1] : phc_q_tail_oh[j]);
    end
  endgenerate

  assign phc_q_count_d = phc_q_count_q + {{(CNT_W - 1) {1'b0}}, phc_q_ins_valid} -
      {{(CNT_W - 1) {1'b0}}, phc_q_col_valid};

  // head age against the cap, for the head of the next cycle
  wire [TS_W-1:0] phc_q_age0 = phc_q_now - phc_q_ts_q[0+:TS_W];
  wire [TS_W-1:0] phc_q_age1 = phc_q_now - phc_q_ts_q[TS_W+:TS_W];
  wire phc_q_over0 = phc_q_valid_q[0] && phc_q_age0 >= {{(TS_W - 12) {1'b0}}, phc_q_age_cap};
  wire phc_q_over1 = phc_q_valid_q[1] && phc_q_age1 >= {{(TS_W - 12) {1'b0}}, phc_q_age_cap};

  integer e, f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_q_valid_q <= {DEPTH{1'b0}};
      phc_q_flag_q <= {DEPTH{1'b0}};
      phc_q_link_q <= {DEPTH{1'b0}};
      phc_q_count_q <= {CNT_W{1'b0}};
      phc_q_over_q <= 1'b0;
      phc_q_older_hit_q <= 16'd0;
    end else begin
      phc_q_count_q <= phc_q_count_d;
      phc_q_over_q <= phc_q_remove_oh[0] ? phc_q_over1 : phc_q_over0;
      phc_q_older_hit_q <= older_hit_d;
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (phc_q_ins_here[e]) begin
          phc_q_valid_q[e] <= 1'b1;
          phc_q_flag_q[e]  <= phc_q_ins_flag;
          phc_q_link_q[e]  <= phc_q_ins_link;
        end else if (phc_q_shift[e]) begin
          phc_q_valid_q[e] <= (e + 1 < DEPTH) ? phc_q_valid_ext[e+1] : 1'b0;
          phc_q_flag_q[e]  <= (e + 1 < DEPTH) ? phc_q_flag_upd[(e+1)%DEPTH] : 1'b0;
          phc_q_link_q[e]  <= (e + 1 < DEPTH) ? phc_q_link_upd[(e+1)%DEPTH] : 1'b0;
        end else begin
          phc_q_flag_q[e] <= phc_q_flag_upd[e];
          phc_q_link_q[e] <= phc_q_link_upd[e];
        end
      end
    end
  end

  // entry datapath
  always @(posedge clk) begin
    for (f = 0; f < DEPTH; f = f + 1) begin
      if (phc_q_ins_here[f]) begin
        phc_q_bank_q[f*4+:4] <= phc_q_ins_bank;
        phc_q_row_q[f*15+:15] <= phc_q_ins_row;
        phc_q_col_q[f*4+:4] <= phc_q_ins_col;
        phc_q_slot_q[f*SLOT_W+:SLOT_W] <= phc_q_ins_slot;
        phc_q_link_slot_q[f*5+:5] <= phc_q_ins_link_slot;
        phc_q_ts_q[f*TS_W+:TS_W] <= phc_q_now;
      end else if (phc_q_shift[f] && f + 1 < DEPTH) begin
        phc_q_bank_q[f*4+:4] <= phc_q_bank_q[((f+1)%DEPTH)*4+:4];
        phc_q_row_q[f*15+:15] <= phc_q_row_q[((f+1)%DEPTH)*15+:15];
        phc_q_col_q[f*4+:4] <= phc_q_col_q[((f+1)%DEPTH)*4+:4];
        phc_q_slot_q[f*SLOT_W+:SLOT_W] <= phc_q_slot_q[((f+1)%DEPTH)*SLOT_W+:SLOT_W];
        phc_q_link_slot_q[f*5+:5] <= phc_q_link_slot_q[((f+1)%DEPTH)*5+:5];
        phc_q_ts_q[f*TS_W+:TS_W] <= phc_q_ts_q[((f+1)%DEPTH)*TS_W+:TS_W];
      end
    end
  end

endmodule
