module phc_ref_chk (
    clk,
    rst_n,
    phc_fpu_tbl,
    phc_fpu_cfg,
    phc_fpu_ref_run,
    phc_fpu_ref_freeze,
    phc_fpu_ref_restart,
    phc_fpu_ref_exit,
    phc_btt_bank_open,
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
    phc_ref_last_full_q,
    phc_ref_last_half_q,
    phc_ref_depth_q,
    phc_ref_tick
);

  // shared definitions, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  // only the refresh fields of the shared buses are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [PHC_TBL_W-1:0] phc_fpu_tbl;
  input logic [PHC_CFG_W-1:0] phc_fpu_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic phc_fpu_ref_run;
  input logic phc_fpu_ref_freeze;
  input logic phc_fpu_ref_restart;
  input logic phc_fpu_ref_exit;
  input logic [PHC_NUM_BANK-1:0] phc_btt_bank_open;
  input logic [PHC_NUM_BANK-1:0] phc_sch_bank_busy;
  input logic phc_sch_ref_grant;
  input logic phc_phy_col_valid;
  input logic [PHC_NUM_BANK-1:0] phc_ref_claim;
  input logic [PHC_NUM_BANK-1:0] phc_ref_force;
  input logic phc_ref_req_valid;
  input logic [PHC_ROW_TYPE_W-1:0] phc_ref_req_type;
  input logic [PHC_BG_W-1:0] phc_ref_req_bg;
  input logic [PHC_BA_W-1:0] phc_ref_req_ba;
  input logic phc_ref_req_urgent;
  input logic [PHC_DEBT_W-1:0] phc_ref_debt;
  input logic [PHC_T_REFIAB_W-1:0] phc_ref_last_full_q;
  input logic [PHC_T_REFIAB_W-1:0] phc_ref_last_half_q;
  input logic [3:0] phc_ref_depth_q;
  input logic phc_ref_tick;

  logic [11:0] phc_chk_claim_age_q;
  logic [11:0] phc_chk_phase_age_q;
  logic [4:0] phc_chk_refs_q;
  logic phc_chk_col_seen_q;
  logic phc_chk_exit_past_q;
  logic phc_chk_run_past_q;

  wire [1:0] phc_chk_mode = phc_fpu_cfg[PHC_C_REF_MODE_LSB+:PHC_C_REF_MODE_W];
  wire signed [5:0] phc_chk_post = {2'b00, phc_fpu_cfg[PHC_C_REF_POST_LSB+:PHC_C_REF_POST_W]};
  wire signed [5:0] phc_chk_pull = {2'b00, phc_fpu_cfg[PHC_C_REF_PULL_LSB+:PHC_C_REF_PULL_W]};
  wire signed [5:0] phc_chk_debt = {phc_ref_debt[4], phc_ref_debt};

  // longest claim
  wire [9:0] phc_chk_ras = {2'd0, phc_fpu_tbl[PHC_T_RAS_LSB+:PHC_T_RAS_W]};
  wire [9:0] phc_chk_rtp = {2'd0, phc_fpu_tbl[PHC_T_RTP_LSB+:PHC_T_RTP_W]};
  wire [9:0] phc_chk_write_close = {4'd0, phc_fpu_tbl[PHC_T_WL_LSB+:PHC_T_WL_W]} + 10'd2 +
      {2'd0, phc_fpu_tbl[PHC_T_WR_LSB+:PHC_T_WR_W]};
  wire [9:0] phc_chk_close_a = (phc_chk_ras >= phc_chk_rtp) ? phc_chk_ras : phc_chk_rtp;
  wire [9:0] phc_chk_close = (phc_chk_close_a >= phc_chk_write_close) ? phc_chk_close_a :
      phc_chk_write_close;
  // the scheduler holds its ACTs while the claimed bank is closed, so only the ACT on the bus in the
  // first closed cycle delays the REFpb, by up to tRRD_S
  wire [9:0] phc_chk_rrefd = {2'd0, phc_fpu_tbl[PHC_T_RREFD_LSB+:PHC_T_RREFD_W]};
  wire [9:0] phc_chk_rrds = {2'd0, phc_fpu_tbl[PHC_T_RRDS_LSB+:PHC_T_RRDS_W]};
  wire [9:0] phc_chk_gap_pb = (phc_chk_rrefd >= phc_chk_rrds) ? phc_chk_rrefd : phc_chk_rrds;
  wire [9:0] phc_chk_gap = (phc_chk_mode == PHC_REF_PER_BANK) ? phc_chk_gap_pb :
      phc_fpu_tbl[PHC_T_RFCAB_LSB+:PHC_T_RFCAB_W];
  // a claim raised in power-down waits for PDX and then tXP, while REFWAIT runs
  wire [9:0] phc_chk_exit = phc_fpu_cfg[PHC_C_PD_EN_LSB] ?
      {2'd0, phc_fpu_tbl[PHC_T_PD_LSB+:PHC_T_PD_W]} + {2'd0, phc_fpu_tbl[PHC_T_XP_LSB+:PHC_T_XP_W]} +
      10'd1 : 10'd0;
  wire [9:0] phc_chk_hits = {2'd0, phc_fpu_tbl[PHC_T_REFWAIT_LSB+:PHC_T_REFWAIT_W]} + phc_chk_close;
  wire [9:0] phc_chk_start = (phc_chk_hits >= phc_chk_exit) ? phc_chk_hits : phc_chk_exit;
  // the REF is requested only after the grant of the close, so tRP counts at least two cycles, and
  // the claim ends with the grant a cycle after the pick
  wire [9:0] phc_chk_rp = {2'd0, phc_fpu_tbl[PHC_T_RP_LSB+:PHC_T_RP_W]};
  wire [9:0] phc_chk_rp_seen = (phc_chk_rp >= 10'd2) ? phc_chk_rp : 10'd2;
  wire [11:0] phc_chk_bound = {2'd0, phc_chk_start} + {2'd0, phc_chk_rp_seen} + {2'd0, phc_chk_gap} +
      12'd1;

  // request that can no longer be granted
  wire [3:0] phc_chk_target = {phc_ref_req_bg, phc_ref_req_ba};
  wire phc_chk_is_ref = (phc_ref_req_type == PHC_ROW_REFPB) || (phc_ref_req_type == PHC_ROW_REFAB);
  wire phc_chk_all = (phc_ref_req_type == PHC_ROW_PREA) || (phc_ref_req_type == PHC_ROW_REFAB);
  wire phc_chk_target_open = phc_chk_all ? (|phc_btt_bank_open) : phc_btt_bank_open[phc_chk_target];
  // an opportunistic refresh is dropped once its target has a queued request
  wire phc_chk_target_busy = phc_chk_all ? (|phc_sch_bank_busy) : phc_sch_bank_busy[phc_chk_target];
  wire phc_chk_claimed = |phc_ref_claim;
  wire phc_chk_forced = |phc_ref_force;
  wire phc_chk_all_bank = (phc_chk_mode == PHC_REF_ALL_BANK);
  wire phc_chk_grant_ref = phc_sch_ref_grant && phc_ref_req_valid && phc_chk_is_ref;

  // burst: REFs granted so far in the claim, and whether the claim goes on after this grant
  wire phc_chk_in_burst = phc_chk_claimed && (phc_chk_refs_q != 5'd0);
  wire signed [5:0] phc_chk_debt_after = phc_chk_debt - 6'sd1 + {5'd0, phc_ref_tick};
  wire phc_chk_burst_go = phc_chk_grant_ref && phc_chk_claimed && phc_chk_all_bank &&
      phc_fpu_ref_run && !phc_fpu_ref_restart &&
      ({1'b0, phc_chk_refs_q} < {2'd0, phc_ref_depth_q}) &&
      (phc_chk_debt_after + phc_chk_pull > 0);
  // starved all-bank claim, seen a cycle later as the force rising
  wire phc_chk_starved_view = phc_chk_all_bank && (|phc_btt_bank_open) &&
      !(phc_chk_col_seen_q || phc_phy_col_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_claim_age_q <= '0;
      phc_chk_phase_age_q <= '0;
      phc_chk_refs_q <= '0;
      phc_chk_col_seen_q <= 1'b0;
      phc_chk_exit_past_q <= 1'b0;
      phc_chk_run_past_q <= 1'b0;
    end else begin
      phc_chk_exit_past_q <= phc_fpu_ref_exit;
      phc_chk_run_past_q <= phc_fpu_ref_run;
      phc_chk_claim_age_q <= !phc_chk_claimed ? '0 :
          (&phc_chk_claim_age_q) ? phc_chk_claim_age_q : phc_chk_claim_age_q + 12'd1;
      phc_chk_phase_age_q <= (!phc_chk_claimed || phc_chk_grant_ref) ? '0 :
          (&phc_chk_phase_age_q) ? phc_chk_phase_age_q : phc_chk_phase_age_q + 12'd1;
      phc_chk_refs_q <= (!phc_chk_claimed || (phc_chk_grant_ref && !phc_chk_burst_go)) ? '0 :
          phc_chk_grant_ref ? phc_chk_refs_q + 5'd1 : phc_chk_refs_q;
      phc_chk_col_seen_q <= !phc_fpu_ref_restart && !phc_chk_grant_ref &&
          (phc_chk_col_seen_q || phc_phy_col_valid);
    end
  end

  // debt bound, while refresh runs under one configuration
  a_debt_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_ref_run || phc_fpu_ref_exit) && !phc_fpu_ref_restart |->
      phc_chk_debt <= phc_chk_post && phc_chk_debt >= -phc_chk_pull);

  // power unit sequence that the proofs assume
  a_exit_not_run :
  assert property (@(posedge clk) disable iff (!rst_n) !(phc_fpu_ref_exit && phc_fpu_ref_run));
  a_restart_opens_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_ref_restart |-> phc_fpu_ref_exit && !phc_chk_run_past_q);
  a_exit_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_ref_exit && !phc_chk_exit_past_q |-> phc_fpu_ref_restart);
  a_exit_ends_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      !phc_fpu_ref_exit && phc_chk_exit_past_q |-> phc_fpu_ref_run);
  a_run_after_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_ref_run && !phc_chk_run_past_q |-> phc_chk_exit_past_q);

  // interval lengths loaded at the restart match the active table whenever the interval counts
  wire [PHC_T_REFIAB_W-1:0] phc_chk_refi = (phc_chk_mode == PHC_REF_PER_BANK) ?
      {{(PHC_T_REFIAB_W - PHC_T_REFIPB_W) {1'b0}}, phc_fpu_tbl[PHC_T_REFIPB_LSB+:PHC_T_REFIPB_W]} :
      phc_fpu_tbl[PHC_T_REFIAB_LSB+:PHC_T_REFIAB_W];
  a_interval_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_ref_run || phc_fpu_ref_exit) && !phc_fpu_ref_restart |->
      (phc_ref_last_full_q == phc_chk_refi - 16'd2) &&
      (phc_ref_last_half_q == ((phc_chk_refi - 16'd1) >> 1) - 16'd1));

  // no tick while stopped, and none counted in the stopped cycle of a switch drain
  a_stopped_debt :
  assert property (@(posedge clk) disable iff (!rst_n)
      !phc_fpu_ref_run && !phc_fpu_ref_exit && !phc_fpu_ref_restart |=> $stable(
      phc_ref_debt
  ));
  a_freeze_no_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_ref_freeze |=> phc_chk_debt <= $past(
      phc_chk_debt
  ));

  // interval without refresh after reset release or SRX
  a_exit_below_post :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_ref_exit && !phc_fpu_ref_restart && (phc_chk_mode != PHC_REF_OFF) |->
      phc_chk_debt < phc_chk_post);
  a_exit_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_ref_run && phc_chk_exit_past_q && (phc_chk_mode != PHC_REF_OFF) |->
      phc_chk_debt < phc_chk_post);
  a_exit_no_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_ref_exit |-> !phc_chk_claimed && !phc_ref_req_valid);

  // forced-close progress, for the first REF of a claim and for each REF of its burst
  a_claim_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_chk_claimed |-> phc_chk_phase_age_q <= phc_chk_bound);

  // burst: a further REFab only in all-bank mode, while permitted and within D, with the claim
  // mask held between the REFs and the force never dropped
  a_burst_permitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_chk_grant_ref && phc_chk_in_burst |-> phc_chk_debt + phc_chk_pull > 0);
  a_burst_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_chk_claimed |-> {1'b0, phc_chk_refs_q} <= {2'd0, phc_ref_depth_q});
  a_burst_all_bank :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_in_burst |-> phc_chk_all_bank);
  a_burst_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_chk_burst_go |=> (&phc_ref_claim) && phc_ref_req_valid &&
      (phc_ref_req_type == PHC_ROW_REFAB) && !$fell(
      phc_chk_forced
  ));
  a_burst_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_chk_grant_ref && !phc_chk_burst_go |=> !phc_chk_claimed);

  // burst depth D: cleared by the restart, raised by a starved claim and otherwise kept
  a_depth_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_ref_restart |=> phc_ref_depth_q == 4'd0);
  a_depth_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !phc_fpu_ref_restart |=> phc_ref_depth_q == (($rose(
      phc_chk_forced
  ) && $past(
      phc_chk_starved_view
  ) && ($past(
      phc_ref_depth_q
  ) != 4'hf)) ? $past(
      phc_ref_depth_q
  ) + 4'd1 : $past(
      phc_ref_depth_q
  )));

  // a claim always ends in a permitted refresh
  a_claim_permitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_chk_claimed |-> phc_chk_debt + phc_chk_pull > 0);

  // request held until granted, and a PREA held also once every bank is closed
  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_ref_req_valid && !phc_sch_ref_grant && phc_fpu_ref_run && !phc_fpu_ref_restart &&
      (phc_chk_is_ref ? !phc_chk_target_open :
      (phc_chk_target_open || phc_ref_req_type == PHC_ROW_PREA)) &&
      !(phc_chk_is_ref && !phc_ref_req_urgent && phc_chk_target_busy)
      |=> phc_ref_req_valid && $stable(
      phc_ref_req_type
  ) && $stable(
      phc_ref_req_bg
  ) && $stable(
      phc_ref_req_ba
  ) && !$fell(
      phc_ref_req_urgent
  ));


  // the grant arrives with the command on the bus, a cycle after the pick, and finds the request
  // that was picked. the scheduler ignores the request in that cycle, so no grant follows at once.
  a_grant_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_sch_ref_grant |-> $past(phc_ref_req_valid) && phc_ref_req_valid && $stable(
      phc_ref_req_type
  ) && $stable(
      phc_ref_req_bg
  ) && $stable(
      phc_ref_req_ba
  ));
  a_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n) phc_sch_ref_grant |=> !phc_sch_ref_grant);

  // a close is requested only for a force-closed bank
  a_close_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_ref_req_valid && !phc_chk_is_ref |->
      (phc_chk_all ? (&phc_ref_force) : phc_ref_force[phc_chk_target]));

  // a forced bank open since the cycle before has its close requested
  a_close_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_ref_force & phc_btt_bank_open & $past(phc_btt_bank_open)) != '0 |->
      phc_ref_req_valid && !phc_chk_is_ref);

endmodule

bind phc_ref phc_ref_chk u_phc_ref_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .phc_fpu_tbl        (phc_fpu_tbl),
    .phc_fpu_cfg        (phc_fpu_cfg),
    .phc_fpu_ref_run    (phc_fpu_ref_run),
    .phc_fpu_ref_freeze (phc_fpu_ref_freeze),
    .phc_fpu_ref_restart(phc_fpu_ref_restart),
    .phc_fpu_ref_exit   (phc_fpu_ref_exit),
    .phc_btt_bank_open  (phc_btt_bank_open),
    .phc_sch_bank_busy  (phc_sch_bank_busy),
    .phc_sch_ref_grant  (phc_sch_ref_grant),
    .phc_phy_col_valid  (phc_phy_col_valid),
    .phc_ref_claim      (phc_ref_claim),
    .phc_ref_force      (phc_ref_force),
    .phc_ref_req_valid  (phc_ref_req_valid),
    .phc_ref_req_type   (phc_ref_req_type),
    .phc_ref_req_bg     (phc_ref_req_bg),
    .phc_ref_req_ba     (phc_ref_req_ba),
    .phc_ref_req_urgent (phc_ref_req_urgent),
    .phc_ref_debt       (phc_ref_debt),
    .phc_ref_last_full_q(phc_ref_last_full_q),
    .phc_ref_last_half_q(phc_ref_last_half_q),
    .phc_ref_depth_q    (phc_ref_depth_q),
    .phc_ref_tick       (phc_ref_tick)
);
