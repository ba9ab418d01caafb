module phc_btt_bank (
    clk,
    rst_n,
    phc_btt_bank_act,
    phc_btt_bank_pre,
    phc_btt_bank_prea,
    phc_btt_bank_refpb,
    phc_btt_bank_rd,
    phc_btt_bank_wr,
    phc_btt_bank_auto,
    phc_btt_bank_row_in,
    phc_btt_bank_t_rcdrd,
    phc_btt_bank_t_rcdwr,
    phc_btt_bank_t_rp,
    phc_btt_bank_t_ras,
    phc_btt_bank_t_rc,
    phc_btt_bank_t_rtp,
    phc_btt_bank_t_wrrec,
    phc_btt_bank_t_rfcpb,
    phc_btt_bank_short_rcdrd,
    phc_btt_bank_short_rcdwr,
    phc_btt_bank_short_rp,
    phc_btt_bank_short_ras,
    phc_btt_bank_short_rc,
    phc_btt_bank_short_rtp,
    phc_btt_bank_short_rfcpb,
    phc_btt_bank_one_rp,
    phc_btt_bank_one_rtp,
    phc_btt_bank_act_ready_d,
    phc_btt_bank_act_timing_d,
    phc_btt_bank_pre_ready_d,
    phc_btt_bank_rd_ready_d,
    phc_btt_bank_wr_ready_d,
    phc_btt_bank_idle_ready_d,
    phc_btt_bank_prea_ready_d,
    phc_btt_bank_rfcpb_busy_d,
    phc_btt_bank_open_d,
    phc_btt_bank_row_q
);

  // shared constants, of which each unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire phc_btt_bank_act;
  input wire phc_btt_bank_pre;
  input wire phc_btt_bank_prea;
  input wire phc_btt_bank_refpb;
  input wire phc_btt_bank_rd;
  input wire phc_btt_bank_wr;
  input wire phc_btt_bank_auto;
  input wire [PHC_ROW_W-1:0] phc_btt_bank_row_in;
  input wire [PHC_T_RCDRD_W-1:0] phc_btt_bank_t_rcdrd;
  input wire [PHC_T_RCDWR_W-1:0] phc_btt_bank_t_rcdwr;
  input wire [PHC_T_RP_W-1:0] phc_btt_bank_t_rp;
  input wire [PHC_T_RAS_W-1:0] phc_btt_bank_t_ras;
  input wire [PHC_T_RC_W-1:0] phc_btt_bank_t_rc;
  input wire [PHC_T_RTP_W-1:0] phc_btt_bank_t_rtp;
  input wire [PHC_T_SUM_W-1:0] phc_btt_bank_t_wrrec;
  input wire [PHC_T_RFCPB_W-1:0] phc_btt_bank_t_rfcpb;
  input wire phc_btt_bank_short_rcdrd;
  input wire phc_btt_bank_short_rcdwr;
  input wire phc_btt_bank_short_rp;
  input wire phc_btt_bank_short_ras;
  input wire phc_btt_bank_short_rc;
  input wire phc_btt_bank_short_rtp;
  input wire phc_btt_bank_short_rfcpb;
  input wire phc_btt_bank_one_rp;
  input wire phc_btt_bank_one_rtp;
  output wire phc_btt_bank_act_ready_d;
  output wire phc_btt_bank_act_timing_d;
  output wire phc_btt_bank_pre_ready_d;
  output wire phc_btt_bank_rd_ready_d;
  output wire phc_btt_bank_wr_ready_d;
  output wire phc_btt_bank_idle_ready_d;
  output wire phc_btt_bank_prea_ready_d;
  output wire phc_btt_bank_rfcpb_busy_d;
  output wire phc_btt_bank_open_d;
  output reg [PHC_ROW_W-1:0] phc_btt_bank_row_q;

  reg  phc_btt_bank_active_q;
  reg  phc_btt_bank_pending_q;
  reg  phc_btt_bank_fire_q;
  wire phc_btt_bank_active_d;
  wire phc_btt_bank_pending_d;
  wire phc_btt_bank_fire_d;
  wire phc_btt_bank_column;
  wire phc_btt_bank_close;

  wire phc_btt_bank_rcdrd_ready_d;
  wire phc_btt_bank_rcdwr_ready_d;
  wire phc_btt_bank_rp_ready_d;
  wire phc_btt_bank_ras_ready_d;
  wire phc_btt_bank_rc_ready_d;
  wire phc_btt_bank_rtp_ready_d;
  wire phc_btt_bank_wrrec_ready_d;
  wire phc_btt_bank_rfcpb_ready_d;
  reg  phc_btt_bank_ras_ready_q;
  reg  phc_btt_bank_rtp_ready_q;
  reg  phc_btt_bank_wrrec_ready_q;

  // bank state
  assign phc_btt_bank_column = phc_btt_bank_rd | phc_btt_bank_wr;
  assign phc_btt_bank_close = phc_btt_bank_pre | phc_btt_bank_prea | phc_btt_bank_fire_q;
  assign phc_btt_bank_active_d = phc_btt_bank_act | (phc_btt_bank_active_q & ~phc_btt_bank_close);
  assign phc_btt_bank_pending_d = (phc_btt_bank_column & phc_btt_bank_auto) |
      (phc_btt_bank_pending_q & ~phc_btt_bank_close);

  // the auto-precharge fires in the first cycle an explicit PRE would be legal, decided a cycle ahead
  // for the look-ahead readiness, when only the RDA itself can be on the bus for this bank (write
  // recovery is at least 5 cycles, so a WRA never fires in the next cycle)
  assign phc_btt_bank_fire_d = phc_btt_bank_ras_ready_q & phc_btt_bank_wrrec_ready_q &
      ((phc_btt_bank_pending_q & ~phc_btt_bank_fire_q & phc_btt_bank_rtp_ready_q) |
       (phc_btt_bank_rd & phc_btt_bank_auto & phc_btt_bank_one_rtp));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_btt_bank_active_q <= 1'b0;
      phc_btt_bank_pending_q <= 1'b0;
      phc_btt_bank_fire_q <= 1'b0;
      phc_btt_bank_ras_ready_q <= 1'b1;
      phc_btt_bank_rtp_ready_q <= 1'b1;
      phc_btt_bank_wrrec_ready_q <= 1'b1;
    end else begin
      phc_btt_bank_active_q <= phc_btt_bank_active_d;
      phc_btt_bank_pending_q <= phc_btt_bank_pending_d;
      phc_btt_bank_fire_q <= phc_btt_bank_fire_d;
      phc_btt_bank_ras_ready_q <= phc_btt_bank_ras_ready_d;
      phc_btt_bank_rtp_ready_q <= phc_btt_bank_rtp_ready_d;
      phc_btt_bank_wrrec_ready_q <= phc_btt_bank_wrrec_ready_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_btt_bank_row_q <= {PHC_ROW_W{1'b0}};
    end else if (phc_btt_bank_act) begin
      phc_btt_bank_row_q <= phc_btt_bank_row_in;
    end
  end

  // bank timers
  phc_btt_timer #(
      .WIDTH(PHC_T_RCDRD_W)
  ) u_rcdrd (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_bank_act),
      .phc_btt_timer_value(phc_btt_bank_t_rcdrd),
      .phc_btt_timer_value_short(phc_btt_bank_short_rcdrd),
      .phc_btt_timer_ready_d(phc_btt_bank_rcdrd_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_RCDWR_W)
  ) u_rcdwr (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_bank_act),
      .phc_btt_timer_value(phc_btt_bank_t_rcdwr),
      .phc_btt_timer_value_short(phc_btt_bank_short_rcdwr),
      .phc_btt_timer_ready_d(phc_btt_bank_rcdwr_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_RP_W)
  ) u_rp (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_bank_close),
      .phc_btt_timer_value(phc_btt_bank_t_rp),
      .phc_btt_timer_value_short(phc_btt_bank_short_rp),
      .phc_btt_timer_ready_d(phc_btt_bank_rp_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_RAS_W)
  ) u_ras (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_bank_act),
      .phc_btt_timer_value(phc_btt_bank_t_ras),
      .phc_btt_timer_value_short(phc_btt_bank_short_ras),
      .phc_btt_timer_ready_d(phc_btt_bank_ras_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_RC_W)
  ) u_rc (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_bank_act),
      .phc_btt_timer_value(phc_btt_bank_t_rc),
      .phc_btt_timer_value_short(phc_btt_bank_short_rc),
      .phc_btt_timer_ready_d(phc_btt_bank_rc_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_RTP_W)
  ) u_rtp (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_bank_rd),
      .phc_btt_timer_value(phc_btt_bank_t_rtp),
      .phc_btt_timer_value_short(phc_btt_bank_short_rtp),
      .phc_btt_timer_ready_d(phc_btt_bank_rtp_ready_d)
  );

  // write recovery is at least 5 cycles
  phc_btt_timer #(
      .WIDTH(PHC_T_SUM_W)
  ) u_wrrec (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_bank_wr),
      .phc_btt_timer_value(phc_btt_bank_t_wrrec),
      .phc_btt_timer_value_short(1'b0),
      .phc_btt_timer_ready_d(phc_btt_bank_wrrec_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_RFCPB_W)
  ) u_rfcpb (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_bank_refpb),
      .phc_btt_timer_value(phc_btt_bank_t_rfcpb),
      .phc_btt_timer_value_short(phc_btt_bank_short_rfcpb),
      .phc_btt_timer_ready_d(phc_btt_bank_rfcpb_ready_d)
  );

  // readiness for the cycle after next
  wire phc_btt_bank_closed_d;
  wire phc_btt_bank_usable_d;
  wire phc_btt_bank_pre_timing_d;

  assign phc_btt_bank_closed_d = ~phc_btt_bank_active_d;
  assign phc_btt_bank_usable_d = phc_btt_bank_active_d & ~phc_btt_bank_pending_d;
  assign phc_btt_bank_pre_timing_d = phc_btt_bank_ras_ready_d & phc_btt_bank_rtp_ready_d &
      phc_btt_bank_wrrec_ready_d;

  assign phc_btt_bank_idle_ready_d = ((phc_btt_bank_closed_d & phc_btt_bank_rp_ready_d) |
      (phc_btt_bank_fire_d & phc_btt_bank_one_rp)) & phc_btt_bank_rfcpb_ready_d;
  assign phc_btt_bank_act_timing_d = phc_btt_bank_rc_ready_d & phc_btt_bank_rfcpb_ready_d;
  assign phc_btt_bank_act_ready_d = phc_btt_bank_idle_ready_d & phc_btt_bank_rc_ready_d;
  assign phc_btt_bank_pre_ready_d = phc_btt_bank_usable_d & phc_btt_bank_pre_timing_d;
  assign phc_btt_bank_rd_ready_d = phc_btt_bank_usable_d & phc_btt_bank_rcdrd_ready_d;
  assign phc_btt_bank_wr_ready_d = phc_btt_bank_usable_d & phc_btt_bank_rcdwr_ready_d;

  // PREA may meet a pending auto-precharge only in the cycle it fires
  assign phc_btt_bank_prea_ready_d = phc_btt_bank_closed_d | phc_btt_bank_pre_timing_d;

  assign phc_btt_bank_rfcpb_busy_d = ~phc_btt_bank_rfcpb_ready_d;
  assign phc_btt_bank_open_d = phc_btt_bank_usable_d;

endmodule
