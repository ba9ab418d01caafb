module phc_ref (
    clk,
    rst_n,
    phc_fpu_tbl,
    phc_fpu_cfg,
    phc_fpu_ref_run,
    phc_fpu_ref_freeze,
    phc_fpu_ref_restart,
    phc_fpu_ref_exit,
    phc_temp_hot,
    phc_btt_bank_open,
    phc_btt_refpb_ok,
    phc_btt_bank_refreshing,
    phc_btt_refab_ok,
    phc_sch_bank_busy,
    phc_sch_ref_grant,
    phc_phy_col_valid,
    phc_ref_claim,
    phc_ref_force,
    phc_ref_req_valid,
    phc_ref_req_type,
    phc_ref_req_bg,
    phc_ref_req_ba,
    phc_ref_req_urgent,
    phc_ref_debt,
    phc_ref_cnt_refab,
    phc_ref_cnt_refpb,
    phc_ref_cnt_force,
    phc_ref_cnt_pullin,
    phc_ref_cnt_cont
);

  // shared definitions, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  // only the refresh fields of the shared buses are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PHC_TBL_W-1:0] phc_fpu_tbl;
  input wire [PHC_CFG_W-1:0] phc_fpu_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire phc_fpu_ref_run;
  input wire phc_fpu_ref_freeze;
  input wire phc_fpu_ref_restart;
  input wire phc_fpu_ref_exit;
  input wire phc_temp_hot;
  input wire [PHC_NUM_BANK-1:0] phc_btt_bank_open;
  input wire [PHC_NUM_BANK-1:0] phc_btt_refpb_ok;
  input wire [PHC_NUM_BANK-1:0] phc_btt_bank_refreshing;
  input wire phc_btt_refab_ok;
  input wire [PHC_NUM_BANK-1:0] phc_sch_bank_busy;
  input wire phc_sch_ref_grant;
  input wire phc_phy_col_valid;
  output wire [PHC_NUM_BANK-1:0] phc_ref_claim;
  output wire [PHC_NUM_BANK-1:0] phc_ref_force;
  output wire phc_ref_req_valid;
  output wire [PHC_ROW_TYPE_W-1:0] phc_ref_req_type;
  output wire [PHC_BG_W-1:0] phc_ref_req_bg;
  output wire [PHC_BA_W-1:0] phc_ref_req_ba;
  output wire phc_ref_req_urgent;
  output wire [PHC_DEBT_W-1:0] phc_ref_debt;
  output wire phc_ref_cnt_refab;
  output wire phc_ref_cnt_refpb;
  output wire phc_ref_cnt_force;
  output wire phc_ref_cnt_pullin;
  output wire phc_ref_cnt_cont;

  localparam integer INTERVAL_W = PHC_T_REFIAB_W;
  localparam [PHC_DEBT_W-1:0] DEBT_TOP = {1'b0, {(PHC_DEBT_W - 1) {1'b1}}};
  localparam signed [PHC_DEBT_W:0] DEBT_ONE = 1;
  localparam [PHC_NUM_BANK-1:0] ALL_BANKS = {PHC_NUM_BANK{1'b1}};
  localparam integer BURST_W = 4;
  localparam [BURST_W-1:0] BURST_TOP = {BURST_W{1'b1}};

  // configuration fields
  wire [PHC_C_REF_MODE_W-1:0] phc_ref_mode = phc_fpu_cfg[PHC_C_REF_MODE_LSB+:PHC_C_REF_MODE_W];
  wire phc_ref_order_idle = phc_fpu_cfg[PHC_C_REF_ORDER_LSB];
  wire [PHC_C_REF_POST_W-1:0] phc_ref_post = phc_fpu_cfg[PHC_C_REF_POST_LSB+:PHC_C_REF_POST_W];
  wire [PHC_C_REF_PULL_W-1:0] phc_ref_pull = phc_fpu_cfg[PHC_C_REF_PULL_LSB+:PHC_C_REF_PULL_W];
  wire phc_ref_cont_en = phc_fpu_cfg[PHC_C_CONT_EN_LSB];
  wire signed [PHC_DEBT_W-1:0] phc_ref_cont_on = phc_fpu_cfg[PHC_C_CONT_ON_LSB+:PHC_C_CONT_ON_W];
  wire signed [PHC_DEBT_W-1:0] phc_ref_cont_off = phc_fpu_cfg[PHC_C_CONT_OFF_LSB+:PHC_C_CONT_OFF_W];
  wire [PHC_T_REFIAB_W-1:0] phc_ref_refiab = phc_fpu_tbl[PHC_T_REFIAB_LSB+:PHC_T_REFIAB_W];
  wire [PHC_T_REFIPB_W-1:0] phc_ref_refipb = phc_fpu_tbl[PHC_T_REFIPB_LSB+:PHC_T_REFIPB_W];
  wire [PHC_T_REFWAIT_W-1:0] phc_ref_wait = phc_fpu_tbl[PHC_T_REFWAIT_LSB+:PHC_T_REFWAIT_W];

  wire phc_ref_per_bank = (phc_ref_mode == PHC_REF_PER_BANK);
  wire phc_ref_all_bank = (phc_ref_mode == PHC_REF_ALL_BANK);
  wire phc_ref_enabled = phc_ref_per_bank || phc_ref_all_bank;
  wire phc_ref_active = phc_fpu_ref_run && !phc_fpu_ref_restart && phc_ref_enabled;
  wire phc_ref_counting = (phc_fpu_ref_run || phc_fpu_ref_exit) && !phc_fpu_ref_restart &&
      phc_ref_enabled;

  reg [INTERVAL_W-1:0] phc_ref_interval_q;
  reg signed [PHC_DEBT_W-1:0] phc_ref_debt_q;
  reg phc_ref_cont_q;
  reg [PHC_NUM_BANK-1:0] phc_ref_done_q;
  reg phc_ref_claimed_q;
  reg phc_ref_forced_q;
  reg [PHC_T_REFWAIT_W-1:0] phc_ref_wait_q;
  reg [PHC_BANK_W-1:0] phc_ref_target_q;
  reg [PHC_NUM_BANK-1:0] phc_ref_claim_q;
  reg [PHC_NUM_BANK-1:0] phc_ref_force_q;
  reg phc_ref_req_valid_q;
  reg [PHC_ROW_TYPE_W-1:0] phc_ref_req_type_q;
  reg phc_ref_req_urgent_q;
  reg phc_ref_cnt_refab_q;
  reg phc_ref_cnt_refpb_q;
  reg phc_ref_cnt_force_q;
  reg phc_ref_cnt_pullin_q;
  reg phc_ref_cnt_cont_q;
  reg phc_ref_col_seen_q;
  reg [BURST_W-1:0] phc_ref_depth_q;
  reg [BURST_W-1:0] phc_ref_extra_q;

  // interval length
  // both last counts are loaded at the restart that follows every configuration load, before the
  // interval counts, and the temperature flag only selects between them
  wire [INTERVAL_W-1:0] phc_ref_refi = phc_ref_per_bank ?
      {{(INTERVAL_W - PHC_T_REFIPB_W) {1'b0}}, phc_ref_refipb} : phc_ref_refiab;
  wire [INTERVAL_W-1:0] phc_ref_period_full = phc_ref_refi - 1'b1;
  wire [INTERVAL_W-1:0] phc_ref_period_half = phc_ref_period_full >> 1;
  reg [INTERVAL_W-1:0] phc_ref_last_full_q;
  reg [INTERVAL_W-1:0] phc_ref_last_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_ref_last_full_q <= {INTERVAL_W{1'b0}};
      phc_ref_last_half_q <= {INTERVAL_W{1'b0}};
    end else if (phc_fpu_ref_restart) begin
      phc_ref_last_full_q <= phc_ref_period_full - 1'b1;
      phc_ref_last_half_q <= phc_ref_period_half - 1'b1;
    end
  end

  wire [INTERVAL_W-1:0] phc_ref_period_last = phc_temp_hot ? phc_ref_last_half_q :
      phc_ref_last_full_q;

  // the count is compared with at-or-past, so a flag rising late in an interval clamps it to the
  // half interval and ticks at once
  wire phc_ref_due = phc_ref_counting && (phc_ref_interval_q >= phc_ref_period_last);

  // debt bounds
  wire signed [PHC_DEBT_W:0] phc_ref_debt_wide = {phc_ref_debt_q[PHC_DEBT_W-1], phc_ref_debt_q};
  wire signed [PHC_DEBT_W:0] phc_ref_pull_wide = {2'b00, phc_ref_pull};
  wire signed [PHC_DEBT_W:0] phc_ref_post_wide = {2'b00, phc_ref_post};

  // no refresh can issue before the mode-register writes end, so a tick there that would take the
  // debt to P is dropped and the first claim still meets the debt bound
  wire phc_ref_drop = phc_ref_due && phc_fpu_ref_exit &&
      (phc_ref_debt_wide + DEBT_ONE >= phc_ref_post_wide);
  // a tick in the first stopped cycle of a switch drain is not counted, and the count runs on past
  // the period, because the drain completes in that cycle unless an earlier tick raised the debt
  wire phc_ref_tick = phc_ref_due && !phc_ref_drop && !phc_fpu_ref_freeze &&
      (phc_ref_debt_q != DEBT_TOP);

  wire phc_ref_permitted = (phc_ref_debt_wide + phc_ref_pull_wide) > 0;
  wire [PHC_C_REF_POST_W-1:0] phc_ref_claim_level = (phc_ref_post > 4'd2) ?
      phc_ref_post - 1'b1 : 4'd1;
  wire phc_ref_debt_high = !phc_ref_debt_q[PHC_DEBT_W-1] &&
      (phc_ref_debt_q[PHC_DEBT_W-2:0] >= phc_ref_claim_level);
  wire phc_ref_claim_due = (phc_ref_cont_q || phc_ref_debt_high) && phc_ref_permitted;

  // bank choice
  wire [PHC_NUM_BANK-1:0] phc_ref_candidates = ~phc_ref_done_q & ~phc_btt_bank_refreshing;
  wire [PHC_NUM_BANK-1:0] phc_ref_idle_candidates = phc_ref_candidates & ~phc_btt_bank_open &
      ~phc_sch_bank_busy;
  wire phc_ref_prefer_idle = phc_ref_order_idle && (|phc_ref_idle_candidates);
  wire [PHC_NUM_BANK-1:0] phc_ref_pool = phc_ref_prefer_idle ? phc_ref_idle_candidates :
      phc_ref_candidates;

  reg [PHC_BANK_W-1:0] phc_ref_pick;
  integer b;
  always @(*) begin
    phc_ref_pick = {PHC_BANK_W{1'b0}};
    for (b = PHC_NUM_BANK - 1; b >= 0; b = b - 1) begin
      if (phc_ref_pool[b]) begin
        phc_ref_pick = b[PHC_BANK_W-1:0];
      end
    end
  end

  wire phc_ref_pick_valid = phc_ref_all_bank || (|phc_ref_candidates);
  wire phc_ref_pick_idle = phc_ref_all_bank ?
      (!(|phc_btt_bank_open) && !(|phc_sch_bank_busy) && phc_btt_refab_ok) :
      (!phc_btt_bank_open[phc_ref_pick] && !phc_sch_bank_busy[phc_ref_pick] &&
       phc_btt_refpb_ok[phc_ref_pick]);
  wire [PHC_NUM_BANK-1:0] phc_ref_pick_mask = phc_ref_all_bank ? ALL_BANKS :
      ({{(PHC_NUM_BANK - 1) {1'b0}}, 1'b1} << phc_ref_pick);

  // target state
  wire phc_ref_target_open = phc_ref_all_bank ? (|phc_btt_bank_open) :
      phc_btt_bank_open[phc_ref_target_q];
  wire phc_ref_req_is_ref = (phc_ref_req_type_q == PHC_ROW_REFAB) ||
      (phc_ref_req_type_q == PHC_ROW_REFPB);
  wire phc_ref_grant = phc_sch_ref_grant && phc_ref_req_valid_q;
  wire phc_ref_grant_ref = phc_ref_grant && phc_ref_req_is_ref;
  wire phc_ref_grant_close = phc_ref_grant && !phc_ref_req_is_ref;

  // a refresh whose bank was opened or a PRE whose bank was closed is dropped, and so is an
  // opportunistic refresh whose bank is queued, so that the pick moves on to an idle bank. the
  // grant arrives a cycle after the pick, so a request is dropped only where the scheduler cannot
  // have picked it. PREA is ready with every bank closed, so it is kept until granted.
  wire phc_ref_target_busy = phc_ref_all_bank ? (|phc_sch_bank_busy) :
      phc_sch_bank_busy[phc_ref_target_q];
  wire phc_ref_withdraw = phc_ref_req_valid_q && !phc_ref_grant &&
      ((phc_ref_req_is_ref && phc_ref_target_open) ||
       (!phc_ref_req_is_ref && !phc_ref_target_open && !phc_ref_all_bank) ||
       (phc_ref_req_is_ref && !phc_ref_req_urgent_q && phc_ref_target_busy));
  wire phc_ref_req_live = phc_ref_req_valid_q && !phc_ref_grant && !phc_ref_withdraw;

  wire [PHC_ROW_TYPE_W-1:0] phc_ref_type_ref = phc_ref_all_bank ? PHC_ROW_REFAB : PHC_ROW_REFPB;
  wire [PHC_ROW_TYPE_W-1:0] phc_ref_type_close = phc_ref_all_bank ? PHC_ROW_PREA : PHC_ROW_PRE;

  // the close is requested at the same edge as the force, so it can go in the first cycle without
  // column commands, whose last one the tracker's readiness already counts
  wire phc_ref_force_next = phc_ref_forced_q || (phc_ref_wait_q <= 1);
  wire phc_ref_wait_none = (phc_ref_wait == {PHC_T_REFWAIT_W{1'b0}});
  wire phc_ref_pick_open = phc_ref_all_bank ? (|phc_btt_bank_open) : phc_btt_bank_open[phc_ref_pick];

  // debt and round
  wire signed [PHC_DEBT_W-1:0] phc_ref_debt_step = phc_ref_debt_q +
      {{(PHC_DEBT_W - 1) {1'b0}}, phc_ref_tick} - {{(PHC_DEBT_W - 1) {1'b0}}, phc_ref_grant_ref};
  wire [PHC_NUM_BANK-1:0] phc_ref_done_next = phc_ref_done_q |
      ({{(PHC_NUM_BANK - 1) {1'b0}}, 1'b1} << phc_ref_target_q);

  // burst of further REFab in the same claim, while D allows and a REF stays permitted
  wire signed [PHC_DEBT_W:0] phc_ref_step_wide = {
    phc_ref_debt_step[PHC_DEBT_W-1], phc_ref_debt_step
  };
  wire phc_ref_burst_go = phc_ref_grant_ref && phc_ref_claimed_q && phc_ref_all_bank &&
      (phc_ref_extra_q < phc_ref_depth_q) && ((phc_ref_step_wide + phc_ref_pull_wide) > 0);

  // starved claims
  // a claim is starved when its forced close finds a row opened since the previous REF that no
  // column command has used yet. only all-bank claims are counted, because a per-bank claim cuts
  // the rows of its own bank alone.
  wire phc_ref_force_now = phc_ref_active && (phc_ref_claimed_q ?
      (!phc_ref_forced_q && (phc_ref_wait_q <= 1) && (!phc_ref_grant_ref || phc_ref_burst_go)) :
      (!phc_ref_grant_ref && phc_ref_claim_due && phc_ref_wait_none &&
       (phc_ref_req_valid_q || phc_ref_pick_valid)));
  wire phc_ref_col_seen = phc_ref_col_seen_q || phc_phy_col_valid;
  wire phc_ref_starved = phc_ref_all_bank && phc_ref_force_now && (|phc_btt_bank_open) &&
      !phc_ref_col_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_ref_interval_q <= {INTERVAL_W{1'b0}};
      phc_ref_debt_q <= {PHC_DEBT_W{1'b0}};
      phc_ref_cont_q <= 1'b0;
      phc_ref_done_q <= {PHC_NUM_BANK{1'b0}};
      phc_ref_cnt_refab_q <= 1'b0;
      phc_ref_cnt_refpb_q <= 1'b0;
      phc_ref_cnt_pullin_q <= 1'b0;
      phc_ref_cnt_cont_q <= 1'b0;
      phc_ref_col_seen_q <= 1'b0;
      phc_ref_depth_q <= {BURST_W{1'b0}};
    end else begin
      // interval
      if (phc_fpu_ref_restart || phc_ref_tick || phc_ref_drop) begin
        phc_ref_interval_q <= {INTERVAL_W{1'b0}};
      end else if (phc_ref_counting) begin
        phc_ref_interval_q <= phc_ref_interval_q + 1'b1;
      end

      // debt
      if (phc_fpu_ref_restart) begin
        phc_ref_debt_q <= {PHC_DEBT_W{1'b0}};
      end else begin
        phc_ref_debt_q <= phc_ref_debt_step;
      end

      // continuous mode hysteresis
      // the mode follows the next debt, so it is already off in the first cycle at OFF and no claim
      // is raised there
      phc_ref_cnt_cont_q <= 1'b0;
      if (phc_fpu_ref_restart || !phc_ref_cont_en) begin
        phc_ref_cont_q <= 1'b0;
      end else if (!phc_ref_cont_q && (phc_ref_debt_step >= phc_ref_cont_on)) begin
        phc_ref_cont_q <= 1'b1;
        phc_ref_cnt_cont_q <= 1'b1;
      end else if (phc_ref_cont_q && (phc_ref_debt_step <= phc_ref_cont_off)) begin
        phc_ref_cont_q <= 1'b0;
      end

      // column use since the previous REF, and burst depth D
      if (phc_fpu_ref_restart || phc_ref_grant_ref) begin
        phc_ref_col_seen_q <= 1'b0;
      end else if (phc_phy_col_valid) begin
        phc_ref_col_seen_q <= 1'b1;
      end
      if (phc_fpu_ref_restart) begin
        phc_ref_depth_q <= {BURST_W{1'b0}};
      end else if (phc_ref_starved && (phc_ref_depth_q != BURST_TOP)) begin
        phc_ref_depth_q <= phc_ref_depth_q + 1'b1;
      end

      // round record
      if (phc_ref_grant_ref && (phc_ref_req_type_q == PHC_ROW_REFPB)) begin
        phc_ref_done_q <= (phc_ref_done_next == ALL_BANKS) ? {PHC_NUM_BANK{1'b0}} :
            phc_ref_done_next;
      end

      // counter pulses
      phc_ref_cnt_refab_q  <= phc_ref_grant_ref && (phc_ref_req_type_q == PHC_ROW_REFAB);
      phc_ref_cnt_refpb_q  <= phc_ref_grant_ref && (phc_ref_req_type_q == PHC_ROW_REFPB);
      phc_ref_cnt_pullin_q <= phc_ref_grant_ref && phc_ref_debt_step[PHC_DEBT_W-1];
    end
  end

  // claim, force and request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_ref_claimed_q <= 1'b0;
      phc_ref_forced_q <= 1'b0;
      phc_ref_wait_q <= {PHC_T_REFWAIT_W{1'b0}};
      phc_ref_target_q <= {PHC_BANK_W{1'b0}};
      phc_ref_claim_q <= {PHC_NUM_BANK{1'b0}};
      phc_ref_force_q <= {PHC_NUM_BANK{1'b0}};
      phc_ref_req_valid_q <= 1'b0;
      phc_ref_req_type_q <= PHC_ROW_REFPB;
      phc_ref_req_urgent_q <= 1'b0;
      phc_ref_extra_q <= {BURST_W{1'b0}};
      phc_ref_cnt_force_q <= 1'b0;
    end else begin
      phc_ref_cnt_force_q <= phc_ref_grant_close;

      if (!phc_ref_active || (phc_ref_grant_ref && !phc_ref_burst_go)) begin
        phc_ref_claimed_q <= 1'b0;
        phc_ref_forced_q <= 1'b0;
        phc_ref_claim_q <= {PHC_NUM_BANK{1'b0}};
        phc_ref_force_q <= {PHC_NUM_BANK{1'b0}};
        phc_ref_req_valid_q <= 1'b0;
        phc_ref_req_urgent_q <= 1'b0;
        phc_ref_extra_q <= {BURST_W{1'b0}};
      end else if (phc_ref_claimed_q) begin

        // bounded wait
        if (!phc_ref_forced_q) begin
          phc_ref_wait_q <= phc_ref_wait_q - 1'b1;
          if (phc_ref_wait_q <= 1) begin
            phc_ref_forced_q <= 1'b1;
            phc_ref_force_q  <= phc_ref_claim_q;
          end
        end

        // next REFab of a burst, with the claim mask kept, else close first and refresh once closed
        if (phc_ref_burst_go) begin
          phc_ref_extra_q <= phc_ref_extra_q + 1'b1;
          phc_ref_req_valid_q <= 1'b1;
          phc_ref_req_type_q <= phc_ref_type_ref;
        end else if (phc_ref_grant_close) begin
          phc_ref_req_type_q <= phc_ref_type_ref;
        end else if (!phc_ref_req_live) begin
          if (!phc_ref_target_open) begin
            phc_ref_req_valid_q <= 1'b1;
            phc_ref_req_type_q  <= phc_ref_type_ref;
          end else begin
            phc_ref_req_valid_q <= phc_ref_force_next;
            phc_ref_req_type_q  <= phc_ref_type_close;
          end
        end
      end else if (phc_ref_req_valid_q) begin

        // pending refresh becomes a claim when the debt calls for one
        if (phc_ref_claim_due) begin
          phc_ref_claimed_q <= 1'b1;
          phc_ref_claim_q <= phc_ref_all_bank ? ALL_BANKS :
              ({{(PHC_NUM_BANK - 1) {1'b0}}, 1'b1} << phc_ref_target_q);
          phc_ref_wait_q <= phc_ref_wait;
          if (phc_ref_wait_none) begin
            phc_ref_forced_q <= 1'b1;
            phc_ref_force_q  <= phc_ref_all_bank ? ALL_BANKS :
                ({{(PHC_NUM_BANK - 1) {1'b0}}, 1'b1} << phc_ref_target_q);
          end
          phc_ref_req_urgent_q <= 1'b1;
        end
        if (phc_ref_claim_due && phc_ref_wait_none && !phc_ref_req_live && phc_ref_target_open) begin
          phc_ref_req_valid_q <= 1'b1;
          phc_ref_req_type_q  <= phc_ref_type_close;
        end else if (!phc_ref_req_live) begin
          phc_ref_req_valid_q <= 1'b0;
        end
      end else if (phc_ref_pick_valid) begin

        // new claim or opportunistic refresh
        phc_ref_target_q   <= phc_ref_all_bank ? {PHC_BANK_W{1'b0}} : phc_ref_pick;
        phc_ref_req_type_q <= phc_ref_type_ref;
        if (phc_ref_claim_due) begin
          phc_ref_claimed_q <= 1'b1;
          phc_ref_claim_q <= phc_ref_pick_mask;
          phc_ref_wait_q <= phc_ref_wait;
          if (phc_ref_wait_none) begin
            phc_ref_forced_q <= 1'b1;
            phc_ref_force_q  <= phc_ref_pick_mask;
          end
          if (phc_ref_wait_none && phc_ref_pick_open) begin
            phc_ref_req_valid_q <= 1'b1;
            phc_ref_req_type_q  <= phc_ref_type_close;
          end else begin
            phc_ref_req_valid_q <= phc_ref_pick_idle;
          end
          phc_ref_req_urgent_q <= 1'b1;
        end else begin
          phc_ref_req_valid_q  <= phc_ref_pick_idle && phc_ref_permitted;
          phc_ref_req_urgent_q <= 1'b0;
        end
      end
    end
  end

  assign phc_ref_claim = phc_ref_claim_q;
  assign phc_ref_force = phc_ref_force_q;
  assign phc_ref_req_valid = phc_ref_req_valid_q;
  assign phc_ref_req_type = phc_ref_req_type_q;
  assign phc_ref_req_bg = phc_ref_target_q[PHC_BANK_W-1:PHC_BA_W];
  assign phc_ref_req_ba = phc_ref_target_q[PHC_BA_W-1:0];
  assign phc_ref_req_urgent = phc_ref_req_urgent_q;
  assign phc_ref_debt = phc_ref_debt_q;
  assign phc_ref_cnt_refab = phc_ref_cnt_refab_q;
  assign phc_ref_cnt_refpb = phc_ref_cnt_refpb_q;
  assign phc_ref_cnt_force = phc_ref_cnt_force_q;
  assign phc_ref_cnt_pullin = phc_ref_cnt_pullin_q;
  assign phc_ref_cnt_cont = phc_ref_cnt_cont_q;

endmodule
