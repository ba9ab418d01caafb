module phc_fpu (
    clk,
    rst_n,
    phc_regs_tbl,
    phc_regs_cfg,
    phc_regs_switch_req,
    phc_regs_switch_point,
    phc_fpu_switch_busy,
    phc_fpu_tbl,
    phc_fpu_cfg,
    phc_fpu_fe_enable,
    phc_fpu_sch_hold,
    phc_fpu_ref_run,
    phc_fpu_ref_freeze,
    phc_fpu_ref_restart,
    phc_fpu_ref_exit,
    phc_fpu_row_valid,
    phc_fpu_row_type,
    phc_fpu_row_addr,
    phc_btt_pde_ok,
    phc_btt_sre_ok,
    phc_btt_srx_ok,
    phc_btt_prea_ok,
    phc_fe_quiet,
    phc_fe_busy,
    phc_fe_port_valid,
    phc_sch_empty,
    phc_sch_bus_active,
    phc_rrp_irf_empty,
    phc_ref_debt,
    phc_ref_claimed,
    phc_clk_ack_sync,
    phc_clk_ack_point,
    phc_clk_req,
    phc_clk_point,
    phc_dev_reset_n,
    phc_fpu_point,
    phc_fpu_state,
    phc_fpu_init_done,
    phc_fpu_pd,
    phc_fpu_sr
);

  // shared constants, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [PHC_NUM_POINT*PHC_TBL_W-1:0] phc_regs_tbl;
  input wire [PHC_CFG_W-1:0] phc_regs_cfg;
  input wire phc_regs_switch_req;
  input wire [PHC_POINT_W-1:0] phc_regs_switch_point;
  output wire phc_fpu_switch_busy;
  output wire [PHC_TBL_W-1:0] phc_fpu_tbl;
  output wire [PHC_CFG_W-1:0] phc_fpu_cfg;
  output wire phc_fpu_fe_enable;
  output wire phc_fpu_sch_hold;
  output wire phc_fpu_ref_run;
  output wire phc_fpu_ref_freeze;
  output wire phc_fpu_ref_restart;
  output wire phc_fpu_ref_exit;
  output wire phc_fpu_row_valid;
  output wire [PHC_ROW_TYPE_W-1:0] phc_fpu_row_type;
  output wire [PHC_ROW_W-1:0] phc_fpu_row_addr;
  input wire [PHC_NUM_PC-1:0] phc_btt_pde_ok;
  input wire [PHC_NUM_PC-1:0] phc_btt_sre_ok;
  input wire [PHC_NUM_PC-1:0] phc_btt_srx_ok;
  input wire [PHC_NUM_PC-1:0] phc_btt_prea_ok;
  input wire phc_fe_quiet;
  input wire phc_fe_busy;
  input wire phc_fe_port_valid;
  input wire [PHC_NUM_PC-1:0] phc_sch_empty;
  input wire [PHC_NUM_PC-1:0] phc_sch_bus_active;
  input wire [PHC_NUM_PC-1:0] phc_rrp_irf_empty;
  input wire [PHC_NUM_PC*PHC_DEBT_W-1:0] phc_ref_debt;
  input wire [PHC_NUM_PC-1:0] phc_ref_claimed;
  input wire phc_clk_ack_sync;
  input wire [PHC_POINT_W-1:0] phc_clk_ack_point;
  output wire phc_clk_req;
  output wire [PHC_POINT_W-1:0] phc_clk_point;
  output wire phc_dev_reset_n;
  output wire [PHC_POINT_W-1:0] phc_fpu_point;
  output wire [PHC_FPU_STATE_W-1:0] phc_fpu_state;
  output wire phc_fpu_init_done;
  output wire phc_fpu_pd;
  output wire phc_fpu_sr;

  localparam [PHC_FPU_STATE_W-1:0] S_INIT_CLOCK = 4'd0;
  localparam [PHC_FPU_STATE_W-1:0] S_INIT_RESET = 4'd1;
  localparam [PHC_FPU_STATE_W-1:0] S_INIT_RELEASE = 4'd2;
  localparam [PHC_FPU_STATE_W-1:0] S_MRS = 4'd3;
  localparam [PHC_FPU_STATE_W-1:0] S_RUN = 4'd4;
  localparam [PHC_FPU_STATE_W-1:0] S_DRAIN = 4'd5;
  localparam [PHC_FPU_STATE_W-1:0] S_PREA = 4'd6;
  localparam [PHC_FPU_STATE_W-1:0] S_SRE = 4'd7;
  localparam [PHC_FPU_STATE_W-1:0] S_SR_CLOCK = 4'd8;
  localparam [PHC_FPU_STATE_W-1:0] S_SRX = 4'd9;
  localparam [PHC_FPU_STATE_W-1:0] S_PD_ENTER = 4'd10;
  localparam [PHC_FPU_STATE_W-1:0] S_PD = 4'd11;

  localparam integer HANDSHAKE_W = 2;
  localparam [HANDSHAKE_W-1:0] HANDSHAKE_IDLE = 2'd0;
  localparam [HANDSHAKE_W-1:0] HANDSHAKE_WAIT = 2'd1;
  localparam [HANDSHAKE_W-1:0] HANDSHAKE_DONE = 2'd2;

  localparam integer DRAIN_WAIT_W = 2;
  localparam [DRAIN_WAIT_W-1:0] DRAIN_SETTLE = 2'd3;
  localparam [PHC_MR_SEL_W-1:0] MR_LAST = 3'd7;

  reg [PHC_FPU_STATE_W-1:0] phc_fpu_state_q;
  reg [PHC_TBL_W-1:0] phc_fpu_tbl_q;
  reg [PHC_CFG_W-1:0] phc_fpu_cfg_q;
  reg [PHC_POINT_W-1:0] phc_fpu_point_q;
  reg phc_fpu_switch_pending_q;
  reg phc_fpu_switching_q;
  reg [PHC_POINT_W-1:0] phc_fpu_target_q;
  reg phc_fpu_fe_enable_q;
  reg phc_fpu_hold_q;
  reg phc_fpu_ref_run_q;
  reg phc_fpu_ref_restart_q;
  reg phc_fpu_ref_exit_q;
  reg phc_fpu_dev_reset_n_q;
  reg phc_fpu_init_done_q;
  reg phc_fpu_pd_q;
  reg phc_fpu_sr_q;
  reg phc_fpu_clk_req_q;
  reg [PHC_POINT_W-1:0] phc_fpu_clk_point_q;
  reg [HANDSHAKE_W-1:0] phc_fpu_handshake_q;
  reg [PHC_C_RESET_HOLD_W-1:0] phc_fpu_hold_cnt_q;
  reg [PHC_MR_SEL_W-1:0] phc_fpu_mr_idx_q;
  reg phc_fpu_mr_done_q;
  reg [DRAIN_WAIT_W-1:0] phc_fpu_drain_wait_q;
  reg phc_fpu_drain_q;
  reg phc_fpu_stop_q;
  reg phc_fpu_idle_q;
  reg [PHC_C_PD_IDLE_W-1:0] phc_fpu_idle_cnt_q;
  reg phc_fpu_go_q;
  reg [PHC_ROW_TYPE_W-1:0] phc_fpu_go_type_q;
  reg [PHC_ROW_W-1:0] phc_fpu_go_addr_q;
  reg [PHC_ROW_TYPE_W-1:0] phc_fpu_last_q;
  reg [PHC_T_XS_W-1:0] phc_fpu_since_q;

  // active configuration fields
  wire phc_fpu_pd_en = phc_fpu_cfg_q[PHC_C_PD_EN_LSB];
  wire [PHC_C_PD_IDLE_W-1:0] phc_fpu_pd_idle = phc_fpu_cfg_q[PHC_C_PD_IDLE_LSB+:PHC_C_PD_IDLE_W];
  wire [PHC_C_RESET_HOLD_W-1:0] phc_fpu_reset_hold =
      phc_fpu_cfg_q[PHC_C_RESET_HOLD_LSB+:PHC_C_RESET_HOLD_W];

  // drain and idle conditions
  wire phc_fpu_debt0_paid = phc_ref_debt[PHC_DEBT_W-1] ||
      (phc_ref_debt[0+:PHC_DEBT_W] == {PHC_DEBT_W{1'b0}});
  wire phc_fpu_debt1_paid = phc_ref_debt[2*PHC_DEBT_W-1] ||
      (phc_ref_debt[PHC_DEBT_W+:PHC_DEBT_W] == {PHC_DEBT_W{1'b0}});
  wire phc_fpu_empty = (&phc_sch_empty) && (&phc_rrp_irf_empty) && phc_fpu_debt0_paid &&
      phc_fpu_debt1_paid;
  wire phc_fpu_drain_now = phc_fe_quiet && phc_fpu_empty;
  wire phc_fpu_claim = |phc_ref_claimed;
  wire phc_fpu_idle_now = !phc_fe_port_valid && !phc_fe_busy && phc_fpu_empty && !phc_fpu_claim;

  // producers register their flags with different lags, so the drain must hold two cycles running
  // before the schedulers stop. a tick in that cycle still counts, so the drain is complete only if
  // the condition also holds in the first stopped cycle, and otherwise the schedulers resume.
  wire phc_fpu_drain_stop = (phc_fpu_state_q == S_DRAIN) && (phc_fpu_drain_wait_q == DRAIN_SETTLE) &&
      !phc_fpu_stop_q && phc_fpu_drain_q && phc_fpu_drain_now && !phc_fpu_claim;
  wire phc_fpu_drain_done = (phc_fpu_state_q == S_DRAIN) && phc_fpu_stop_q && phc_fpu_drain_now;

  wire [PHC_C_PD_IDLE_W:0] phc_fpu_idle_seen = {1'b0, phc_fpu_idle_cnt_q} + 1'b1;
  // the idle condition sees a claim a cycle late, so entry and exit also read the claim itself
  wire phc_fpu_pd_start = (phc_fpu_state_q == S_RUN) && !phc_fpu_switch_pending_q &&
      phc_fpu_pd_en && phc_fpu_idle_q && !phc_fpu_claim &&
      (phc_fpu_idle_seen >= {1'b0, phc_fpu_pd_idle});
  wire phc_fpu_pd_leave = !phc_fpu_idle_q || phc_fpu_switch_pending_q || phc_fpu_claim;

  // own command spacing
  // a go reaches the buses two cycles later and the trackers count it one cycle after that, so the
  // unit spaces its own commands from its last go. no command of the schedulers lies between two
  // gos, which makes this the only bound for MRS, PDX and the clock request after SRE.
  wire [PHC_T_MRD_W-1:0] phc_fpu_mrd = phc_fpu_tbl_q[PHC_T_MRD_LSB+:PHC_T_MRD_W];
  wire [PHC_T_XP_W-1:0] phc_fpu_xp = phc_fpu_tbl_q[PHC_T_XP_LSB+:PHC_T_XP_W];
  wire [PHC_T_XS_W-1:0] phc_fpu_xs = phc_fpu_tbl_q[PHC_T_XS_LSB+:PHC_T_XS_W];
  wire [PHC_T_CKESR_W-1:0] phc_fpu_ckesr = phc_fpu_tbl_q[PHC_T_CKESR_LSB+:PHC_T_CKESR_W];
  wire [PHC_T_PD_W-1:0] phc_fpu_tpd = phc_fpu_tbl_q[PHC_T_PD_LSB+:PHC_T_PD_W];
  wire [PHC_T_RP_W-1:0] phc_fpu_rp = phc_fpu_tbl_q[PHC_T_RP_LSB+:PHC_T_RP_W];

  // SRX is spaced from SRE by the handshake, which may load a table with another tCKESR
  reg [PHC_T_XS_W-1:0] phc_fpu_gap;
  always @(*) begin
    case (phc_fpu_last_q)
      PHC_ROW_MRS: phc_fpu_gap = {{(PHC_T_XS_W - PHC_T_MRD_W) {1'b0}}, phc_fpu_mrd};
      PHC_ROW_PDE: phc_fpu_gap = {{(PHC_T_XS_W - PHC_T_PD_W) {1'b0}}, phc_fpu_tpd};
      PHC_ROW_PDX: phc_fpu_gap = {{(PHC_T_XS_W - PHC_T_XP_W) {1'b0}}, phc_fpu_xp};
      PHC_ROW_SRX: phc_fpu_gap = phc_fpu_xs;
      PHC_ROW_PREA: phc_fpu_gap = {{(PHC_T_XS_W - PHC_T_RP_W) {1'b0}}, phc_fpu_rp};
      default: phc_fpu_gap = {{(PHC_T_XS_W - 1) {1'b0}}, 1'b1};
    endcase
  end

  wire phc_fpu_spaced = (phc_fpu_since_q >= phc_fpu_gap);
  // the release and the clock request take effect a cycle after the decision, one cycle ahead of
  // a command decided with them, so they wait one cycle more
  wire phc_fpu_mrs_settled = ({1'b0, phc_fpu_since_q} >
      {{(PHC_T_XS_W + 1 - PHC_T_MRD_W) {1'b0}}, phc_fpu_mrd});
  wire phc_fpu_sre_settled = ({1'b0, phc_fpu_since_q} >
      {{(PHC_T_XS_W + 1 - PHC_T_CKESR_W) {1'b0}}, phc_fpu_ckesr});

  // clock-change handshake
  // the acknowledge point skips the synchronizer because it is read only in the first cycle of a
  // request in which the synchronized acknowledge is high, a cycle or more after the point settled
  wire phc_fpu_in_handshake = (phc_fpu_state_q == S_INIT_CLOCK) || (phc_fpu_state_q == S_SR_CLOCK);
  wire phc_fpu_handshake_allowed = (phc_fpu_state_q == S_INIT_CLOCK) || phc_fpu_sre_settled;
  wire phc_fpu_handshake_grant = phc_fpu_in_handshake && (phc_fpu_handshake_q == HANDSHAKE_WAIT) &&
      phc_clk_ack_sync && (phc_clk_ack_point == phc_fpu_clk_point_q);
  wire phc_fpu_handshake_finish = phc_fpu_in_handshake && (phc_fpu_handshake_q == HANDSHAKE_DONE) &&
      !phc_clk_ack_sync;

  reg [PHC_TBL_W-1:0] phc_fpu_tbl_sel;
  always @(*) begin
    case (phc_fpu_clk_point_q)
      2'd1: phc_fpu_tbl_sel = phc_regs_tbl[PHC_TBL_W+:PHC_TBL_W];
      2'd2: phc_fpu_tbl_sel = phc_regs_tbl[2*PHC_TBL_W+:PHC_TBL_W];
      default: phc_fpu_tbl_sel = phc_regs_tbl[0+:PHC_TBL_W];
    endcase
  end

  // power and mode-register commands
  wire [PHC_MR_VAL_W-1:0] phc_fpu_mr_value = phc_fpu_tbl_q[PHC_T_MR_LSB+PHC_MR_VAL_W*phc_fpu_mr_idx_q+:
      PHC_MR_VAL_W];
  wire [PHC_ROW_W-1:0] phc_fpu_mr_addr = {
    {(PHC_ROW_W - PHC_MR_IDX_LSB - PHC_MR_IDX_W) {1'b0}}, 1'b0, phc_fpu_mr_idx_q, phc_fpu_mr_value
  };

  reg phc_fpu_want;
  reg [PHC_ROW_TYPE_W-1:0] phc_fpu_want_type;
  always @(*) begin
    phc_fpu_want = 1'b0;
    phc_fpu_want_type = PHC_ROW_MRS;
    case (phc_fpu_state_q)
      S_MRS: begin
        phc_fpu_want = !phc_fpu_mr_done_q;
        phc_fpu_want_type = PHC_ROW_MRS;
      end
      S_PREA: begin
        phc_fpu_want = &phc_btt_prea_ok;
        phc_fpu_want_type = PHC_ROW_PREA;
      end
      S_SRE: begin
        phc_fpu_want = &phc_btt_sre_ok;
        phc_fpu_want_type = PHC_ROW_SRE;
      end
      S_SRX: begin
        phc_fpu_want = &phc_btt_srx_ok;
        phc_fpu_want_type = PHC_ROW_SRX;
      end
      S_PD_ENTER: begin
        phc_fpu_want = !phc_fpu_pd_leave && (&phc_btt_pde_ok);
        phc_fpu_want_type = PHC_ROW_PDE;
      end
      S_PD: begin
        phc_fpu_want = phc_fpu_pd_leave;
        phc_fpu_want_type = PHC_ROW_PDX;
      end
      default: ;
    endcase
  end

  // go only once every scheduler command is counted by the trackers
  wire phc_fpu_go = phc_fpu_want && phc_fpu_spaced && phc_fpu_hold_q && !(|phc_sch_bus_active);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fpu_go_q <= 1'b0;
      phc_fpu_go_type_q <= PHC_ROW_MRS;
      phc_fpu_go_addr_q <= {PHC_ROW_W{1'b0}};
      phc_fpu_last_q <= PHC_ROW_MRS;
      phc_fpu_since_q <= {PHC_T_XS_W{1'b1}};
    end else begin
      phc_fpu_go_q <= phc_fpu_go;
      if (phc_fpu_go) begin
        phc_fpu_go_type_q <= phc_fpu_want_type;
        phc_fpu_go_addr_q <= (phc_fpu_want_type == PHC_ROW_MRS) ? phc_fpu_mr_addr :
            {PHC_ROW_W{1'b0}};
        phc_fpu_last_q <= phc_fpu_want_type;
        phc_fpu_since_q <= {{(PHC_T_XS_W - 1) {1'b0}}, 1'b1};
      end else if (phc_fpu_since_q != {PHC_T_XS_W{1'b1}}) begin
        phc_fpu_since_q <= phc_fpu_since_q + 1'b1;
      end
    end
  end

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fpu_state_q <= S_INIT_CLOCK;
      phc_fpu_tbl_q <= {PHC_TBL_W{1'b0}};
      phc_fpu_cfg_q <= {PHC_CFG_W{1'b0}};
      phc_fpu_point_q <= {PHC_POINT_W{1'b0}};
      phc_fpu_switch_pending_q <= 1'b0;
      phc_fpu_switching_q <= 1'b0;
      phc_fpu_target_q <= {PHC_POINT_W{1'b0}};
      phc_fpu_fe_enable_q <= 1'b0;
      phc_fpu_hold_q <= 1'b1;
      phc_fpu_ref_run_q <= 1'b0;
      phc_fpu_ref_restart_q <= 1'b0;
      phc_fpu_ref_exit_q <= 1'b0;
      phc_fpu_dev_reset_n_q <= 1'b0;
      phc_fpu_init_done_q <= 1'b0;
      phc_fpu_pd_q <= 1'b0;
      phc_fpu_sr_q <= 1'b0;
      phc_fpu_clk_req_q <= 1'b0;
      phc_fpu_clk_point_q <= {PHC_POINT_W{1'b0}};
      phc_fpu_handshake_q <= HANDSHAKE_IDLE;
      phc_fpu_hold_cnt_q <= {PHC_C_RESET_HOLD_W{1'b0}};
      phc_fpu_mr_idx_q <= 3'd0;
      phc_fpu_mr_done_q <= 1'b0;
      phc_fpu_drain_wait_q <= 2'd0;
      phc_fpu_stop_q <= 1'b0;
    end else begin
      phc_fpu_ref_restart_q <= 1'b0;

      // switch request
      if (phc_regs_switch_req && !phc_fpu_switching_q && phc_fpu_init_done_q) begin
        phc_fpu_switch_pending_q <= 1'b1;
        phc_fpu_target_q <= phc_regs_switch_point;
      end

      // request rises only after the acknowledge is seen low, so a stale one is never taken
      if (phc_fpu_in_handshake) begin
        case (phc_fpu_handshake_q)
          HANDSHAKE_IDLE: begin
            if (!phc_clk_ack_sync && phc_fpu_handshake_allowed) begin
              phc_fpu_clk_req_q   <= 1'b1;
              phc_fpu_handshake_q <= HANDSHAKE_WAIT;
            end
          end
          HANDSHAKE_WAIT: begin
            if (phc_clk_ack_sync) begin
              phc_fpu_clk_req_q   <= 1'b0;
              phc_fpu_handshake_q <= phc_fpu_handshake_grant ? HANDSHAKE_DONE : HANDSHAKE_IDLE;
            end
          end
          default: begin
            if (!phc_clk_ack_sync) begin
              phc_fpu_handshake_q <= HANDSHAKE_IDLE;
            end
          end
        endcase
      end

      // configuration load
      if (phc_fpu_handshake_grant) begin
        phc_fpu_tbl_q   <= phc_fpu_tbl_sel;
        phc_fpu_cfg_q   <= phc_regs_cfg;
        phc_fpu_point_q <= phc_fpu_clk_point_q;
      end

      // The power flags rise with the entry command on the bus and fall with the exit decision, so a
      // status read never shows a flag outside the states of its power mode.
      if (phc_fpu_go_q) begin
        case (phc_fpu_go_type_q)
          PHC_ROW_PDE: phc_fpu_pd_q <= 1'b1;
          PHC_ROW_SRE: phc_fpu_sr_q <= 1'b1;
          PHC_ROW_SRX: begin
            phc_fpu_ref_restart_q <= 1'b1;
            phc_fpu_ref_exit_q <= 1'b1;
          end
          default: ;
        endcase
      end

      case (phc_fpu_state_q)
        S_INIT_CLOCK: begin
          if (phc_fpu_handshake_finish) begin
            phc_fpu_hold_cnt_q <= phc_fpu_reset_hold;
            phc_fpu_state_q <= S_INIT_RESET;
          end
        end

        S_INIT_RESET: begin
          if (phc_fpu_hold_cnt_q == {PHC_C_RESET_HOLD_W{1'b0}}) begin
            phc_fpu_state_q <= S_INIT_RELEASE;
          end else begin
            phc_fpu_hold_cnt_q <= phc_fpu_hold_cnt_q - 1'b1;
          end
        end

        // the device counts its retention from reset release and from SRX, so the refresh intervals
        // restart there and run through the mode-register writes
        S_INIT_RELEASE: begin
          phc_fpu_dev_reset_n_q <= 1'b1;
          phc_fpu_ref_restart_q <= 1'b1;
          phc_fpu_ref_exit_q <= 1'b1;
          phc_fpu_mr_idx_q <= 3'd0;
          phc_fpu_state_q <= S_MRS;
        end

        // the schedulers stay held for tMRD after MR7, so a claim raised at the start of refresh
        // finds every command allowed
        S_MRS: begin
          if (phc_fpu_mr_done_q) begin
            if (phc_fpu_mrs_settled) begin
              phc_fpu_mr_done_q <= 1'b0;
              phc_fpu_ref_exit_q <= 1'b0;
              phc_fpu_ref_run_q <= 1'b1;
              phc_fpu_hold_q <= 1'b0;
              phc_fpu_fe_enable_q <= 1'b1;
              phc_fpu_init_done_q <= 1'b1;
              phc_fpu_switching_q <= 1'b0;
              phc_fpu_state_q <= S_RUN;
            end
          end else if (phc_fpu_go) begin
            phc_fpu_mr_idx_q <= phc_fpu_mr_idx_q + 3'd1;
            if (phc_fpu_mr_idx_q == MR_LAST) begin
              phc_fpu_mr_done_q <= 1'b1;
            end
          end
        end

        // the hold stays up for a cycle after PDX, while its go is loaded into the buses
        S_RUN: begin
          if (phc_fpu_switch_pending_q) begin
            phc_fpu_switch_pending_q <= 1'b0;
            phc_fpu_switching_q <= 1'b1;
            phc_fpu_fe_enable_q <= 1'b0;
            phc_fpu_drain_wait_q <= 2'd0;
            phc_fpu_hold_q <= 1'b0;
            phc_fpu_state_q <= S_DRAIN;
          end else begin
            phc_fpu_hold_q <= phc_fpu_pd_start;
            if (phc_fpu_pd_start) begin
              phc_fpu_state_q <= S_PD_ENTER;
            end
          end
        end

        S_DRAIN: begin
          if (phc_fpu_drain_wait_q != DRAIN_SETTLE) begin
            phc_fpu_drain_wait_q <= phc_fpu_drain_wait_q + 2'd1;
          end
          if (phc_fpu_drain_stop) begin
            phc_fpu_hold_q <= 1'b1;
            phc_fpu_stop_q <= 1'b1;
          end else if (phc_fpu_drain_done) begin
            phc_fpu_stop_q <= 1'b0;
            phc_fpu_ref_run_q <= 1'b0;
            phc_fpu_state_q <= S_PREA;
          end else if (phc_fpu_stop_q) begin
            phc_fpu_hold_q <= 1'b0;
            phc_fpu_stop_q <= 1'b0;
          end
        end

        S_PREA: begin
          if (phc_fpu_go) begin
            phc_fpu_state_q <= S_SRE;
          end
        end

        S_SRE: begin
          if (phc_fpu_go) begin
            phc_fpu_clk_point_q <= phc_fpu_target_q;
            phc_fpu_state_q <= S_SR_CLOCK;
          end
        end

        S_SR_CLOCK: begin
          if (phc_fpu_handshake_finish) begin
            phc_fpu_state_q <= S_SRX;
          end
        end

        S_SRX: begin
          if (phc_fpu_go) begin
            phc_fpu_sr_q <= 1'b0;
            phc_fpu_mr_idx_q <= 3'd0;
            phc_fpu_state_q <= S_MRS;
          end
        end

        S_PD_ENTER: begin
          if (phc_fpu_go) begin
            phc_fpu_state_q <= S_PD;
          end else if (phc_fpu_pd_leave) begin
            phc_fpu_hold_q  <= 1'b0;
            phc_fpu_state_q <= S_RUN;
          end
        end

        S_PD: begin
          if (phc_fpu_go) begin
            phc_fpu_pd_q <= 1'b0;
            phc_fpu_state_q <= S_RUN;
          end
        end

        default: phc_fpu_state_q <= S_INIT_CLOCK;
      endcase
    end
  end

  // drain and idle tracking
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fpu_drain_q <= 1'b0;
      phc_fpu_idle_q <= 1'b0;
      phc_fpu_idle_cnt_q <= {PHC_C_PD_IDLE_W{1'b0}};
    end else begin
      phc_fpu_drain_q <= phc_fpu_drain_now;
      phc_fpu_idle_q  <= phc_fpu_idle_now;
      if ((phc_fpu_state_q == S_RUN) && phc_fpu_idle_q) begin
        if (phc_fpu_idle_cnt_q != {PHC_C_PD_IDLE_W{1'b1}}) begin
          phc_fpu_idle_cnt_q <= phc_fpu_idle_cnt_q + 1'b1;
        end
      end else begin
        phc_fpu_idle_cnt_q <= {PHC_C_PD_IDLE_W{1'b0}};
      end
    end
  end

  // outputs
  assign phc_fpu_switch_busy = phc_fpu_switch_pending_q || phc_fpu_switching_q;
  assign phc_fpu_tbl = phc_fpu_tbl_q;
  assign phc_fpu_cfg = phc_fpu_cfg_q;
  assign phc_fpu_fe_enable = phc_fpu_fe_enable_q;
  assign phc_fpu_sch_hold = phc_fpu_hold_q;
  assign phc_fpu_ref_run = phc_fpu_ref_run_q;
  assign phc_fpu_ref_freeze = phc_fpu_stop_q;
  assign phc_fpu_ref_restart = phc_fpu_ref_restart_q;
  assign phc_fpu_ref_exit = phc_fpu_ref_exit_q;
  assign phc_fpu_row_valid = phc_fpu_go_q;
  assign phc_fpu_row_type = phc_fpu_go_type_q;
  assign phc_fpu_row_addr = phc_fpu_go_addr_q;
  assign phc_clk_req = phc_fpu_clk_req_q;
  assign phc_clk_point = phc_fpu_clk_point_q;
  assign phc_dev_reset_n = phc_fpu_dev_reset_n_q;
  assign phc_fpu_point = phc_fpu_point_q;
  assign phc_fpu_state = phc_fpu_state_q;
  assign phc_fpu_init_done = phc_fpu_init_done_q;
  assign phc_fpu_pd = phc_fpu_pd_q;
  assign phc_fpu_sr = phc_fpu_sr_q;

endmodule
