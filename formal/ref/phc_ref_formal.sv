module phc_ref_formal (
    input logic        clk,
    input logic        phc_frm_run,
    input logic        phc_frm_restart,
    input logic        phc_frm_exit,
    input logic        phc_frm_hot,
    input logic [15:0] phc_frm_bank_open,
    input logic [15:0] phc_frm_pre_ok,
    input logic [15:0] phc_frm_refpb_ok,
    input logic        phc_frm_prea_ok,
    input logic        phc_frm_refab_ok,
    input logic [15:0] phc_frm_busy,
    input logic        phc_frm_pick,
    input logic        phc_frm_col_valid,
    input logic [ 1:0] phc_frm_mode,
    input logic        phc_frm_order,
    input logic [ 3:0] phc_frm_post,
    input logic [ 3:0] phc_frm_pull,
    input logic        phc_frm_cont_en,
    input logic [ 4:0] phc_frm_cont_on,
    input logic [ 4:0] phc_frm_cont_off,
    input logic [ 7:0] phc_frm_wait,
    input logic [ 7:0] phc_frm_ras,
    input logic [ 7:0] phc_frm_rtp,
    input logic [ 5:0] phc_frm_wl,
    input logic [ 7:0] phc_frm_wr,
    input logic [ 7:0] phc_frm_rp,
    input logic [ 7:0] phc_frm_rrds,
    input logic [ 7:0] phc_frm_rrefd,
    input logic [ 9:0] phc_frm_rfcab,
    input logic [ 9:0] phc_frm_rfcpb,
    input logic [15:0] phc_frm_refiab,
    input logic [11:0] phc_frm_refipb
);

  `include "phc_defs.vh"
  `include "phc_table.vh"

  localparam integer FIELDS_W = 2 + 1 + 4 + 4 + 1 + 5 + 5 + 8 + 8 + 8 + 6 + 8 + 8 + 8 + 8 + 10 + 10 + 16 + 12;

  // reset in the first cycle only
  logic phc_frm_init_q = 1'b1;
  always_ff @(posedge clk) phc_frm_init_q <= 1'b0;
  wire rst_n = !phc_frm_init_q;

  // table and configuration buses
  logic [PHC_TBL_W-1:0] phc_frm_tbl;
  logic [PHC_CFG_W-1:0] phc_frm_cfg;
  always_comb begin
    phc_frm_tbl = '0;
    phc_frm_tbl[PHC_T_WL_LSB+:PHC_T_WL_W] = phc_frm_wl;
    phc_frm_tbl[PHC_T_RP_LSB+:PHC_T_RP_W] = phc_frm_rp;
    phc_frm_tbl[PHC_T_RAS_LSB+:PHC_T_RAS_W] = phc_frm_ras;
    phc_frm_tbl[PHC_T_RTP_LSB+:PHC_T_RTP_W] = phc_frm_rtp;
    phc_frm_tbl[PHC_T_WR_LSB+:PHC_T_WR_W] = phc_frm_wr;
    phc_frm_tbl[PHC_T_RFCAB_LSB+:PHC_T_RFCAB_W] = phc_frm_rfcab;
    phc_frm_tbl[PHC_T_RFCPB_LSB+:PHC_T_RFCPB_W] = phc_frm_rfcpb;
    phc_frm_tbl[PHC_T_RRDS_LSB+:PHC_T_RRDS_W] = phc_frm_rrds;
    phc_frm_tbl[PHC_T_RREFD_LSB+:PHC_T_RREFD_W] = phc_frm_rrefd;
    phc_frm_tbl[PHC_T_REFIAB_LSB+:PHC_T_REFIAB_W] = phc_frm_refiab;
    phc_frm_tbl[PHC_T_REFIPB_LSB+:PHC_T_REFIPB_W] = phc_frm_refipb;
    phc_frm_tbl[PHC_T_REFWAIT_LSB+:PHC_T_REFWAIT_W] = phc_frm_wait;
    phc_frm_cfg = '0;
    phc_frm_cfg[PHC_C_REF_MODE_LSB+:PHC_C_REF_MODE_W] = phc_frm_mode;
    phc_frm_cfg[PHC_C_REF_ORDER_LSB] = phc_frm_order;
    phc_frm_cfg[PHC_C_REF_POST_LSB+:PHC_C_REF_POST_W] = phc_frm_post;
    phc_frm_cfg[PHC_C_REF_PULL_LSB+:PHC_C_REF_PULL_W] = phc_frm_pull;
    phc_frm_cfg[PHC_C_CONT_EN_LSB] = phc_frm_cont_en;
    phc_frm_cfg[PHC_C_CONT_ON_LSB+:PHC_C_CONT_ON_W] = phc_frm_cont_on;
    phc_frm_cfg[PHC_C_CONT_OFF_LSB+:PHC_C_CONT_OFF_W] = phc_frm_cont_off;
  end

  logic [15:0] phc_frm_refreshing;
  // the scheduler registers its pick onto the bus, and the grant is the bus command
  logic        phc_frm_grant_q;
  logic [15:0] phc_ref_claim;
  logic [15:0] phc_ref_force;
  logic        phc_ref_req_valid;
  logic [ 3:0] phc_ref_req_type;
  logic [ 1:0] phc_ref_req_bg;
  logic [ 1:0] phc_ref_req_ba;
  logic        phc_ref_req_urgent;
  logic [ 4:0] phc_ref_debt;

  phc_ref u_ref (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .phc_fpu_tbl            (phc_frm_tbl),
      .phc_fpu_cfg            (phc_frm_cfg),
      .phc_fpu_ref_run        (phc_frm_run),
      .phc_fpu_ref_freeze     (1'b0),
      .phc_fpu_ref_restart    (phc_frm_restart),
      .phc_fpu_ref_exit       (phc_frm_exit),
      .phc_temp_hot           (phc_frm_hot),
      .phc_btt_bank_open      (phc_frm_bank_open),
      .phc_btt_refpb_ok       (phc_frm_refpb_ok),
      .phc_btt_bank_refreshing(phc_frm_refreshing),
      .phc_btt_refab_ok       (phc_frm_refab_ok),
      .phc_sch_bank_busy      (phc_frm_busy),
      .phc_sch_ref_grant      (phc_frm_grant_q),
      .phc_phy_col_valid      (phc_frm_col_valid),
      .phc_ref_claim          (phc_ref_claim),
      .phc_ref_force          (phc_ref_force),
      .phc_ref_req_valid      (phc_ref_req_valid),
      .phc_ref_req_type       (phc_ref_req_type),
      .phc_ref_req_bg         (phc_ref_req_bg),
      .phc_ref_req_ba         (phc_ref_req_ba),
      .phc_ref_req_urgent     (phc_ref_req_urgent),
      .phc_ref_debt           (phc_ref_debt),
      .phc_ref_cnt_refab      (),
      .phc_ref_cnt_refpb      (),
      .phc_ref_cnt_force      (),
      .phc_ref_cnt_pullin     (),
      .phc_ref_cnt_cont       ()
  );

  // derived limits
  wire phc_frm_per_bank = (phc_frm_mode == PHC_REF_PER_BANK);
  wire phc_frm_all_bank = (phc_frm_mode == PHC_REF_ALL_BANK);
  wire [9:0] phc_frm_write_close = {4'd0, phc_frm_wl} + 10'd2 + {2'd0, phc_frm_wr};
  wire [ 9:0] phc_frm_close_max = (phc_frm_ras >= phc_frm_rtp) ?
      ((phc_frm_ras >= phc_frm_write_close) ? {2'd0, phc_frm_ras} : phc_frm_write_close) :
      ((phc_frm_rtp >= phc_frm_write_close) ? {2'd0, phc_frm_rtp} : phc_frm_write_close);
  wire [ 7:0] phc_frm_gap_pb = (phc_frm_rrefd >= phc_frm_rrds) ? phc_frm_rrefd : phc_frm_rrds;
  wire [9:0] phc_frm_ref_gap = phc_frm_per_bank ? {2'd0, phc_frm_gap_pb} : phc_frm_rfcab;
  // the request after a close waits for its grant on the bus, so tRP counts at least two cycles,
  // and the claim ends a cycle after the pick of its REF
  wire [ 7:0] phc_frm_rp_seen = (phc_frm_rp >= 8'd2) ? phc_frm_rp : 8'd2;
  wire [ 9:0] phc_frm_bound = {2'd0, phc_frm_wait} + phc_frm_close_max + {2'd0, phc_frm_rp_seen} +
      phc_frm_ref_gap + 10'd1;
  wire [15:0] phc_frm_refi = phc_frm_per_bank ? {4'd0, phc_frm_refipb} : phc_frm_refiab;
  wire [15:0] phc_frm_half = (phc_frm_refi - 16'd1) >> 1;
  wire signed [5:0] phc_frm_debt_wide = {phc_ref_debt[4], phc_ref_debt};
  wire signed [5:0] phc_frm_post_wide = {2'b00, phc_frm_post};
  wire signed [5:0] phc_frm_pull_wide = {2'b00, phc_frm_pull};
  wire signed [5:0] phc_frm_on_wide = {phc_frm_cont_on[4], phc_frm_cont_on};
  wire signed [5:0] phc_frm_off_wide = {phc_frm_cont_off[4], phc_frm_cont_off};

  // request decode
  wire [3:0] phc_frm_target = {phc_ref_req_bg, phc_ref_req_ba};
  wire phc_frm_is_pre = (phc_ref_req_type == PHC_ROW_PRE);
  wire phc_frm_is_prea = (phc_ref_req_type == PHC_ROW_PREA);
  wire phc_frm_is_refpb = (phc_ref_req_type == PHC_ROW_REFPB);
  wire phc_frm_is_refab = (phc_ref_req_type == PHC_ROW_REFAB);
  wire phc_frm_is_ref = phc_frm_is_refpb || phc_frm_is_refab;
  wire phc_frm_ok = (phc_frm_is_pre && phc_frm_pre_ok[phc_frm_target]) ||
      (phc_frm_is_prea && phc_frm_prea_ok) || (phc_frm_is_refpb && phc_frm_refpb_ok[phc_frm_target]) ||
      (phc_frm_is_refab && phc_frm_refab_ok);
  wire phc_frm_granted = phc_frm_grant_q && phc_ref_req_valid;
  // an opportunistic refresh is dropped once its target has a queued request
  wire phc_frm_target_busy = phc_frm_is_refab ? (|phc_frm_busy) : phc_frm_busy[phc_frm_target];
  wire phc_frm_target_open = (phc_frm_is_prea || phc_frm_is_refab) ? (|phc_frm_bank_open) :
      phc_frm_bank_open[phc_frm_target];
  wire phc_frm_claimed = |phc_ref_claim;
  wire [15:0] phc_frm_target_mask = phc_frm_all_bank ? 16'hffff : (16'd1 << phc_frm_target);
  wire phc_frm_forced = |phc_ref_force;
  wire phc_frm_closed_now = phc_frm_claimed && ((phc_ref_claim & phc_frm_bank_open) == 16'd0);
  // the scheduler releases the claim of a REF on the bus
  wire [15:0] phc_frm_claim_live = (phc_frm_granted && phc_frm_is_ref) ?
      (phc_ref_claim & ~phc_frm_target_mask) : phc_ref_claim;

  // environment state
  logic [5:0] phc_frm_claim_age_q;
  logic [5:0] phc_frm_force_age_q;
  logic [5:0] phc_frm_phase_age_q;
  logic [5:0] phc_frm_close_age_q;
  logic [4:0] phc_frm_refs_q;
  logic phc_frm_col_seen_q;
  logic phc_frm_forced_past_q;
  logic phc_frm_starved_past_q;
  logic phc_frm_burst_go_past_q;
  logic phc_frm_restart_past_q;
  logic [3:0] phc_frm_depth_past_q;
  logic [3:0] phc_frm_closed_q;
  logic [3:0] phc_frm_since_ref_q;
  logic [2:0] phc_frm_timer_q[16];
  logic [15:0] phc_frm_open_past_q;
  logic [15:0] phc_frm_claim_past_q;
  logic [15:0] phc_frm_claim_past2_q;
  logic phc_frm_valid_past_q;
  logic phc_frm_run_past_q;
  logic phc_frm_exit_past_q;
  logic phc_frm_first_q;
  logic phc_frm_granted_past_q;
  logic [3:0] phc_frm_type_past_q;
  logic [3:0] phc_frm_target_past_q;
  logic phc_frm_hold_past_q;
  logic phc_frm_urgent_past_q;
  logic [FIELDS_W-1:0] phc_frm_fields_q;
  logic phc_frm_steady_q;

  wire phc_frm_first = phc_frm_run && (phc_frm_first_q || phc_frm_exit_past_q);

  // burst depth D and the harness's own view of a starved all-bank claim: the force decided in this
  // cycle with a bank open and no column command since the previous REF
  wire [3:0] phc_frm_depth = u_ref.phc_ref_depth_q;
  wire phc_frm_is_ref_past = (phc_frm_type_past_q == PHC_ROW_REFPB) ||
      (phc_frm_type_past_q == PHC_ROW_REFAB);
  wire phc_frm_new_open = (phc_frm_bank_open & ~phc_frm_open_past_q) != 16'd0;
  wire phc_frm_col_seen = phc_frm_col_seen_q || phc_frm_col_valid;
  wire phc_frm_in_burst = phc_frm_claimed && (phc_frm_refs_q != 5'd0);
  wire signed [5:0] phc_frm_debt_after = phc_frm_debt_wide - 6'sd1 +
      {5'd0, u_ref.phc_ref_tick};
  wire phc_frm_burst_go = phc_frm_granted && phc_frm_is_ref && phc_frm_claimed &&
      phc_frm_all_bank && phc_frm_run && !phc_frm_restart &&
      ({1'b0, phc_frm_refs_q} < {2'd0, phc_frm_depth}) &&
      (phc_frm_debt_after + phc_frm_pull_wide > 0);
  wire [3:0] phc_frm_closed_run = phc_frm_closed_now ?
      ((phc_frm_closed_q == 4'hf) ? 4'hf : phc_frm_closed_q + 4'd1) : 4'd0;
  wire [FIELDS_W-1:0] phc_frm_fields = {
    phc_frm_mode,
    phc_frm_order,
    phc_frm_post,
    phc_frm_pull,
    phc_frm_cont_en,
    phc_frm_cont_on,
    phc_frm_cont_off,
    phc_frm_wait,
    phc_frm_ras,
    phc_frm_rtp,
    phc_frm_wl,
    phc_frm_wr,
    phc_frm_rp,
    phc_frm_rrds,
    phc_frm_rrefd,
    phc_frm_rfcab,
    phc_frm_rfcpb,
    phc_frm_refiab,
    phc_frm_refipb
  };

  always_comb begin
    for (int b = 0; b < 16; b++) phc_frm_refreshing[b] = (phc_frm_timer_q[b] != 3'd0);
  end

  always_ff @(posedge clk) begin
    if (phc_frm_init_q) begin
      phc_frm_claim_age_q <= 6'd0;
      phc_frm_force_age_q <= 6'd0;
      phc_frm_phase_age_q <= 6'd0;
      phc_frm_close_age_q <= 6'd0;
      phc_frm_refs_q <= 5'd0;
      phc_frm_col_seen_q <= 1'b0;
      phc_frm_closed_q <= 4'd0;
      phc_frm_since_ref_q <= 4'hf;
      for (int b = 0; b < 16; b++) phc_frm_timer_q[b] <= 3'd0;
      phc_frm_steady_q <= phc_frm_run || phc_frm_exit;
      phc_frm_first_q <= 1'b0;
      phc_frm_grant_q <= 1'b0;
    end else begin
      phc_frm_grant_q <= phc_frm_pick;
      phc_frm_steady_q <= (phc_frm_run || phc_frm_exit) && (phc_frm_steady_q || phc_frm_restart);
      phc_frm_first_q <= phc_frm_first && !(phc_frm_granted && phc_frm_is_ref);
      phc_frm_claim_age_q <= !phc_frm_claimed ? 6'd0 :
          (phc_frm_claim_age_q == 6'h3f) ? 6'h3f : phc_frm_claim_age_q + 6'd1;
      phc_frm_force_age_q <= !phc_frm_forced ? 6'd0 :
          (phc_frm_force_age_q == 6'h3f) ? 6'h3f : phc_frm_force_age_q + 6'd1;
      phc_frm_phase_age_q <= (!phc_frm_claimed || (phc_frm_granted && phc_frm_is_ref)) ? 6'd0 :
          (phc_frm_phase_age_q == 6'h3f) ? 6'h3f : phc_frm_phase_age_q + 6'd1;
      // the close of a forced target runs from the force, or from an ACT that opened a bank in the
      // grant cycle of a REF of its burst
      phc_frm_close_age_q <= (!phc_frm_forced || (phc_frm_in_burst && phc_frm_new_open)) ? 6'd0 :
          (phc_frm_close_age_q == 6'h3f) ? 6'h3f : phc_frm_close_age_q + 6'd1;
      phc_frm_refs_q <= (!phc_frm_claimed || (phc_frm_granted && phc_frm_is_ref && !phc_frm_burst_go)) ?
          5'd0 : (phc_frm_granted && phc_frm_is_ref) ? phc_frm_refs_q + 5'd1 : phc_frm_refs_q;
      phc_frm_col_seen_q <= !phc_frm_restart && !(phc_frm_granted && phc_frm_is_ref) &&
          phc_frm_col_seen;
      phc_frm_closed_q <= phc_frm_closed_run;
      phc_frm_since_ref_q <= (phc_frm_granted && phc_frm_is_ref) ? 4'd1 :
          (phc_frm_since_ref_q == 4'hf) ? 4'hf : phc_frm_since_ref_q + 4'd1;
      for (int b = 0; b < 16; b++) begin
        if (phc_frm_granted && phc_frm_is_refab) begin
          phc_frm_timer_q[b] <= phc_frm_rfcab[2:0] - 3'd1;
        end else if (phc_frm_granted && phc_frm_is_refpb && (phc_frm_target == b)) begin
          phc_frm_timer_q[b] <= phc_frm_rfcpb[2:0] - 3'd1;
        end else if (phc_frm_timer_q[b] != 3'd0) begin
          phc_frm_timer_q[b] <= phc_frm_timer_q[b] - 3'd1;
        end
      end
    end
    phc_frm_open_past_q <= phc_frm_bank_open;
    phc_frm_forced_past_q <= rst_n && phc_frm_forced;
    phc_frm_starved_past_q <= rst_n && phc_frm_all_bank && (|phc_frm_bank_open) && !phc_frm_col_seen;
    phc_frm_burst_go_past_q <= rst_n && phc_frm_burst_go;
    phc_frm_restart_past_q <= phc_frm_restart;
    phc_frm_depth_past_q <= phc_frm_depth;
    phc_frm_claim_past_q <= phc_frm_claim_live;
    phc_frm_claim_past2_q <= phc_frm_claim_past_q;
    phc_frm_valid_past_q <= rst_n && phc_ref_req_valid;
    phc_frm_run_past_q <= phc_frm_run;
    phc_frm_exit_past_q <= phc_frm_exit;
    phc_frm_granted_past_q <= phc_frm_granted;
    phc_frm_type_past_q <= phc_ref_req_type;
    phc_frm_target_past_q <= phc_frm_target;
    phc_frm_hold_past_q <= rst_n && phc_ref_req_valid && !phc_frm_grant_q && phc_frm_run &&
        !phc_frm_restart && (phc_frm_is_ref ? !phc_frm_target_open :
        (phc_frm_target_open || phc_frm_all_bank)) &&
        !(phc_frm_is_ref && !phc_ref_req_urgent && phc_frm_target_busy);
    phc_frm_urgent_past_q <= phc_ref_req_urgent;
    phc_frm_fields_q <= phc_frm_fields;
  end

  // register constraints at small sizes
  always_comb begin
`ifdef PHC_FRM_ALL_BANK
    assume (phc_frm_mode == PHC_REF_ALL_BANK);
`elsif PHC_FRM_PER_BANK
    assume (phc_frm_mode == PHC_REF_PER_BANK);
`else
    assume (phc_frm_mode != 2'd3);
`endif
    assume (phc_frm_post >= 4'd1 && phc_frm_post <= 4'd8);
    assume (phc_frm_pull <= 4'd8);
    assume (-phc_frm_pull_wide <= phc_frm_off_wide);
    assume (phc_frm_off_wide < phc_frm_on_wide);
    assume (phc_frm_on_wide <= phc_frm_post_wide);
    assume (phc_frm_wait <= 8'd3);
    assume (phc_frm_ras >= 8'd1 && phc_frm_ras <= 8'd6);
    assume (phc_frm_rtp >= 8'd1 && phc_frm_rtp <= 8'd3);
    assume (phc_frm_wl >= 6'd2 && phc_frm_wl <= 6'd3);
    assume (phc_frm_wr >= 8'd1 && phc_frm_wr <= 8'd2);
    assume (phc_frm_rp >= 8'd1 && phc_frm_rp <= 8'd3);
    assume (phc_frm_rrds >= 8'd1 && phc_frm_rrds <= 8'd3);
    assume (phc_frm_rrefd >= 8'd1 && phc_frm_rrefd <= 8'd3);
    assume (phc_frm_rfcab >= 10'd1 && phc_frm_rfcab <= 10'd7);
`ifdef PHC_FRM_DEBT
    assume (phc_frm_rfcpb >= 10'd1 && phc_frm_rfcpb <= 10'd3);
`else
    assume (phc_frm_rfcpb >= 10'd1 && phc_frm_rfcpb <= 10'd7);
`endif
    assume (phc_frm_refiab <= 16'd60);
    assume (phc_frm_refipb <= 12'd60);
    assume (phc_frm_refi >= 16'd3);
    if (phc_frm_per_bank || phc_frm_all_bank) assume (phc_frm_half > {6'd0, phc_frm_bound});
    if (!phc_frm_init_q) assume (phc_frm_fields == phc_frm_fields_q);
  end

  // scheduler and tracker contract, with the scheduler never held by the power unit. the pick
  // ignores the request in the grant cycle, and readiness and bank state count the bus up to the
  // cycle before.
  always_comb begin
    assume (!phc_frm_pick || (phc_ref_req_valid && phc_frm_ok && !phc_frm_grant_q));
    assume (!phc_frm_pick || phc_ref_req_urgent || !phc_frm_target_busy);
    // the power unit holds the schedulers whenever refresh does not run
    assume (!phc_frm_pick || phc_frm_run);
    assume (!(phc_ref_req_valid && phc_ref_req_urgent && phc_frm_ok && !phc_frm_grant_q) ||
        phc_frm_pick);
    assume ((phc_frm_pre_ok & ~phc_frm_bank_open) == 16'd0);
    assume ((phc_frm_refpb_ok & (phc_frm_bank_open | phc_frm_refreshing)) == 16'd0);
    assume (!phc_frm_refab_ok || ((phc_frm_bank_open | phc_frm_refreshing) == 16'd0));
    if (!phc_frm_init_q) begin
      // an ACT picked in the cycle before a claim shows, or in the grant cycle of its REF, reaches
      // the bank state a cycle later
      assume ((phc_frm_bank_open & ~phc_frm_open_past_q & phc_frm_claim_past2_q) == 16'd0);
      // an ACT on the bus masks a REF to its bank in the same cycle
      if (phc_frm_grant_q && phc_frm_is_ref) begin
        assume ((phc_frm_bank_open & ~phc_frm_open_past_q & phc_frm_target_mask) == 16'd0);
      end
      if (phc_frm_granted_past_q) begin
        if (phc_frm_type_past_q == PHC_ROW_PRE || phc_frm_type_past_q == PHC_ROW_REFPB) begin
          assume (!phc_frm_bank_open[phc_frm_target_past_q]);
        end else begin
          assume (phc_frm_bank_open == 16'd0);
        end
      end
    end

    // forced close completes within the close time, refresh within tRP and the refresh gap
    if (phc_frm_forced && ({4'd0, phc_frm_close_age_q} + 10'd1 >= phc_frm_close_max)) begin
      if (phc_frm_per_bank) begin
        assume ((phc_ref_force & phc_frm_bank_open & ~phc_frm_pre_ok) == 16'd0);
      end else begin
        assume (phc_frm_prea_ok);
      end
    end
    // the scheduler holds every ACT while a claimed bank shows closed, so only an ACT to another
    // bank picked in the cycle before adds tRRD_S - 1
    if (phc_frm_per_bank && phc_frm_closed_now &&
        ({5'd0, phc_frm_closed_run} + 9'd2 >= {1'b0, phc_frm_rp_seen} + {1'b0, phc_frm_rrds}) &&
        ({4'd0, phc_frm_since_ref_q} + 8'd1 >= phc_frm_rrefd)) begin
      assume ((phc_ref_claim & ~phc_frm_refpb_ok) == 16'd0);
    end
    if (phc_frm_all_bank && phc_frm_closed_now &&
        ({4'd0, phc_frm_closed_run} + 8'd1 >= phc_frm_rp_seen) &&
        ({6'd0, phc_frm_since_ref_q} + 10'd1 >= phc_frm_rfcab)) begin
      assume (phc_frm_refab_ok);
    end
  end

  // power unit contract: a restart opens the exit phase after refresh has stopped, and the exit
  // phase ends in the cycle refresh starts
  always_comb begin
    assume (!(phc_frm_exit && phc_frm_run));
    if (!phc_frm_init_q) begin
      if (phc_frm_restart) assume (phc_frm_exit && !phc_frm_run_past_q);
      if (phc_frm_exit && !phc_frm_exit_past_q) assume (phc_frm_restart);
      if (phc_frm_exit_past_q && !phc_frm_exit) assume (phc_frm_run);
      if (phc_frm_run && !phc_frm_run_past_q) assume (phc_frm_exit_past_q);
    end else begin
      // the power unit resets run and exit low, so the interval lengths load at a restart first
      assume (!phc_frm_run && !phc_frm_exit);
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
`ifdef PHC_FRM_DEBT
      a_debt_max : assert (phc_frm_debt_wide <= phc_frm_post_wide);
      a_debt_min : assert (phc_frm_debt_wide >= -phc_frm_pull_wide);
      a_exit_below_post :
      assert (!phc_frm_exit || phc_frm_restart || (phc_frm_debt_wide < phc_frm_post_wide));
      a_exit_start :
      assert (!phc_frm_run || !phc_frm_exit_past_q || (phc_frm_debt_wide < phc_frm_post_wide));
`endif
`ifdef PHC_FRM_PROGRESS
      // each REF of a claim, the first and every one of its burst
      a_progress : assert (!phc_frm_claimed || ({4'd0, phc_frm_phase_age_q} <= phc_frm_bound));
`endif
`ifdef PHC_FRM_CLAIM
      a_claim_permitted : assert (!phc_frm_claimed || (phc_frm_debt_wide + phc_frm_pull_wide > 0));
      // the request picked in the cycle before is still shown in its grant cycle
      a_grant_same :
      assert (!phc_frm_grant_q || (phc_frm_valid_past_q && phc_ref_req_valid &&
          (phc_ref_req_type == phc_frm_type_past_q) && (phc_frm_target == phc_frm_target_past_q)));
      a_request_hold :
      assert (!phc_frm_hold_past_q || (phc_ref_req_valid &&
          (phc_ref_req_type == phc_frm_type_past_q) && (phc_frm_target == phc_frm_target_past_q) &&
          (phc_ref_req_urgent || !phc_frm_urgent_past_q)));
      // a forced target open since the cycle before has its close requested, so the contract above
      // grants it in the first forced cycle with its precharge timing met
      a_close_at_once :
      assert (!phc_frm_forced ||
          ((phc_ref_claim & phc_frm_bank_open & phc_frm_open_past_q) == 16'd0) ||
          (phc_ref_req_valid && !phc_frm_is_ref));
`endif
      a_exit_no_claim : assert (!phc_frm_exit || (!phc_frm_claimed && !phc_ref_req_valid));
`ifdef PHC_FRM_CLAIM
      // burst: extra REFab only while permitted and within D, with the claim and force masks held
      // between them; D cleared by the restart and raised by a starved claim alone
      a_burst_permitted :
      assert (!(phc_frm_granted && phc_frm_is_ref && phc_frm_in_burst) ||
          (phc_frm_debt_wide + phc_frm_pull_wide > 0));
      a_burst_depth : assert (!phc_frm_claimed || ({1'b0, phc_frm_refs_q} <= {2'd0, phc_frm_depth}));
      a_burst_all_bank : assert (!phc_frm_in_burst || phc_frm_all_bank);
      a_burst_held :
      assert (!phc_frm_burst_go_past_q || ((phc_ref_claim == 16'hffff) &&
          (phc_frm_forced || !phc_frm_forced_past_q) && phc_ref_req_valid && phc_frm_is_refab));
      a_burst_end : assert (!phc_frm_granted_past_q || !phc_frm_is_ref_past ||
          phc_frm_burst_go_past_q || !phc_frm_claimed);
      a_depth_restart : assert (!phc_frm_restart_past_q || (phc_frm_depth == 4'd0));
      a_depth_step :
      assert (phc_frm_restart_past_q || (phc_frm_depth ==
          ((phc_frm_forced && !phc_frm_forced_past_q && phc_frm_starved_past_q &&
          (phc_frm_depth_past_q != 4'hf)) ? phc_frm_depth_past_q + 4'd1 : phc_frm_depth_past_q)));
`endif
    end
  end

  // helper invariants, proved with each property to keep the induction short
  wire [ 5:0] phc_frm_wait6 = phc_frm_wait[5:0];
  always_comb begin
    if (rst_n) begin
      h_claimed : assert (u_ref.phc_ref_claimed_q == phc_frm_claimed);
      h_forced : assert (u_ref.phc_ref_forced_q == phc_frm_forced);
      h_claim_target : assert (!phc_frm_claimed || (phc_ref_claim == phc_frm_target_mask));
      h_force_claim : assert (!phc_frm_forced || (phc_ref_force == phc_ref_claim));
      h_wait :
      assert (!phc_frm_claimed || phc_frm_forced ||
          ((u_ref.phc_ref_wait_q != 8'd0) &&
          ({4'd0, phc_frm_claim_age_q} + {2'd0, u_ref.phc_ref_wait_q} == {2'd0, phc_frm_wait})));
      h_force_age :
      assert (!phc_frm_forced || ((phc_frm_claim_age_q == 6'h3f) ?
          ({1'b0, phc_frm_force_age_q} + {1'b0, phc_frm_wait6} >= 7'h3f) :
          ({1'b0, phc_frm_claim_age_q} == {1'b0, phc_frm_force_age_q} + {1'b0, phc_frm_wait6})));
      h_plain_request :
      assert (!phc_ref_req_valid || phc_ref_req_urgent || (!phc_frm_claimed && phc_frm_is_ref));
      h_urgent : assert (!phc_frm_claimed || phc_ref_req_urgent);
      h_urgent_claimed : assert (!phc_ref_req_valid || !phc_ref_req_urgent || phc_frm_claimed);
      h_close : assert (!phc_ref_req_valid || phc_frm_is_ref || phc_frm_forced);
      h_type :
      assert (phc_frm_all_bank ? (phc_frm_is_refab || phc_frm_is_prea || !phc_ref_req_valid) :
          (phc_frm_is_refpb || phc_frm_is_pre || !phc_ref_req_valid));
      h_since_ref :
      assert (!phc_frm_claimed || (phc_frm_in_burst ?
          ((phc_frm_phase_age_q >= 6'd14) ? (phc_frm_since_ref_q == 4'hf) :
          ({3'd0, phc_frm_since_ref_q} == {1'b0, phc_frm_phase_age_q} + 7'd1)) :
          ((phc_frm_since_ref_q == 4'hf) ||
          ({3'd0, phc_frm_since_ref_q} >= {1'b0, phc_frm_claim_age_q} + 7'd2))));
      h_debt_min : assert (phc_frm_debt_wide >= -phc_frm_pull_wide);
      h_request_permitted :
      assert (!phc_ref_req_valid || !phc_frm_is_ref || (phc_frm_debt_wide + phc_frm_pull_wide > 0));
      h_claimed_permitted :
      assert (!phc_frm_claimed || (phc_frm_debt_wide + phc_frm_pull_wide > 0));
      h_phase_within :
      assert (!phc_frm_claimed || (phc_frm_claim_age_q == 6'h3f) ||
          (phc_frm_phase_age_q <= phc_frm_claim_age_q));
      // inside a burst a bank opens only through an ACT picked in the grant cycle of its last REF
      h_burst_history :
      assert (!phc_frm_in_burst || (phc_frm_phase_age_q == 6'd0) ||
          ((phc_frm_claim_past_q == 16'hffff) &&
          ((phc_frm_phase_age_q == 6'd1) || (phc_frm_claim_past2_q == 16'hffff))));
      h_burst_open :
      assert (!phc_frm_in_burst || (phc_frm_phase_age_q <= 6'd1) || !phc_frm_new_open);
      h_close_age :
      assert (!phc_frm_forced || (phc_frm_close_age_q == phc_frm_force_age_q) ||
          (phc_frm_in_burst && (({1'b0, phc_frm_close_age_q} + 7'd2 == {1'b0, phc_frm_phase_age_q}) ||
          (phc_frm_close_age_q >= phc_frm_phase_age_q))));
      h_col_seen : assert (phc_frm_col_seen_q == u_ref.phc_ref_col_seen_q);
      h_burst_forced :
      assert (!phc_frm_in_burst || (phc_frm_all_bank &&
          ({1'b0, phc_frm_refs_q} <= {2'd0, phc_frm_depth})));
      h_extra :
      assert (phc_frm_claimed ? (u_ref.phc_ref_extra_q == phc_frm_refs_q[3:0]) :
          (u_ref.phc_ref_extra_q == 4'd0));
      h_phase_first :
      assert (!phc_frm_claimed || phc_frm_in_burst || (phc_frm_phase_age_q == phc_frm_claim_age_q));
      h_interval_loaded :
      assert (!(phc_frm_run || phc_frm_exit) || phc_frm_restart ||
          ((u_ref.phc_ref_last_full_q == phc_frm_refi - 16'd2) &&
          (u_ref.phc_ref_last_half_q == phc_frm_half - 16'd1)));
      // an ACT picked in the cycle before the claim shows opens the bank two cycles into it
      h_ref_closed :
      assert (!phc_ref_req_valid || !phc_frm_is_ref || !phc_frm_claimed ||
          (phc_frm_phase_age_q <= 6'd1) || !phc_frm_target_open);
    end
  end

`ifdef PHC_FRM_DEBT
  // debt induction: a claim at the top of the debt range started no later than the tick that
  // raised the debt there, and ends well before the next tick
  wire  [15:0] phc_frm_done = u_ref.phc_ref_done_q;
  wire  [ 4:0] phc_frm_refreshing_count = $countones(phc_frm_refreshing);
  wire  [ 4:0] phc_frm_done_count = $countones(phc_frm_done);
  wire  [15:0] phc_frm_interval = u_ref.phc_ref_interval_q;
  logic [15:0] phc_frm_timer_ok;
  always_comb begin
    for (int b = 0; b < 16; b++) begin
      phc_frm_timer_ok[b] = !phc_frm_refreshing[b] ||
          ({7'd0, phc_frm_timer_q[b]} + {6'd0, phc_frm_since_ref_q} == phc_frm_rfcpb);
    end
  end
  always_comb begin
    if (rst_n) begin
      h_steady : assert (phc_frm_steady_q || !(phc_frm_run_past_q || phc_frm_exit_past_q));
      h_interval : assert (phc_frm_interval <= phc_frm_refi - 16'd2);
      h_tight_progress :
      assert (!phc_frm_claimed ||
          ({4'd0, phc_frm_phase_age_q} + (phc_frm_in_burst ? 10'd0 : 10'd2) <= phc_frm_bound));
      h_top_claimed :
      assert (!phc_frm_steady_q || (phc_frm_debt_wide != phc_frm_post_wide) ||
          (phc_frm_claimed ? (phc_frm_in_burst ?
          (phc_frm_interval + 16'd1 <= {10'd0, phc_frm_phase_age_q}) :
          (phc_frm_interval <= {10'd0, phc_frm_phase_age_q} + 16'd1)) :
          (phc_frm_interval == 16'd0)));
      h_ref_permitted :
      assert (!phc_ref_req_valid || !phc_frm_is_ref || (phc_frm_debt_wide + phc_frm_pull_wide > 0));
      h_claim_permitted : assert (!phc_frm_claimed || (phc_frm_debt_wide + phc_frm_pull_wide > 0));
      h_ref_spacing :
      assert (!phc_ref_req_valid || !phc_frm_is_ref || (phc_frm_since_ref_q >= 4'd2) ||
          (phc_frm_in_burst && (phc_frm_since_ref_q == 4'd1)));
      h_done : assert (phc_frm_done != 16'hffff);
      h_timer : assert (!phc_frm_per_bank || (&phc_frm_timer_ok));
      h_refreshing_one : assert (!phc_frm_per_bank || (phc_frm_refreshing_count <= 5'd1));
      h_refreshing_done :
      assert (!phc_frm_per_bank ||
          ((phc_frm_refreshing & ~phc_frm_done) == 16'd0) ||
          (phc_frm_done_count <= 5'd1));
    end
  end
`endif

  // reachability
  always_comb begin
    if (rst_n) begin
      c_forced_pre : cover (phc_frm_granted && phc_frm_is_pre);
      c_forced_prea : cover (phc_frm_granted && phc_frm_is_prea);
      c_debt_top : cover (phc_frm_debt_wide == phc_frm_post_wide && phc_frm_claimed);
      c_pullin : cover (phc_frm_debt_wide == -phc_frm_pull_wide && phc_frm_pull == 4'd2);
      c_late_claim :
      cover (phc_frm_claimed && {4'd0, phc_frm_claim_age_q} == phc_frm_bound - 10'd2);
      c_exit_drop : cover (u_ref.phc_ref_drop);
      c_starved : cover (phc_frm_forced && !phc_frm_forced_past_q && phc_frm_starved_past_q);
      c_burst_ref : cover (phc_frm_granted && phc_frm_is_ref && phc_frm_in_burst);
      c_exit_claim_top :
      cover (phc_frm_first && phc_frm_claimed && phc_frm_debt_wide == phc_frm_post_wide);
    end
  end

endmodule
