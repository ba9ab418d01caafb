module phc_fpu_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       phc_fpu_fe_enable,
    input logic       phc_fpu_sch_hold,
    input logic       phc_fpu_ref_run,
    input logic       phc_fpu_ref_freeze,
    input logic       phc_fpu_row_valid,
    input logic [3:0] phc_fpu_row_type,
    input logic [14:0] phc_fpu_row_addr,
    input logic [1:0] phc_btt_pde_ok,
    input logic [1:0] phc_btt_sre_ok,
    input logic [1:0] phc_btt_srx_ok,
    input logic [1:0] phc_btt_prea_ok,
    input logic [1:0] phc_sch_bus_active,
    input logic [1:0] phc_phy_row_valid,
    input logic [7:0] phc_phy_row_type,
    input logic [29:0] phc_phy_row_addr,
    input logic [1:0] phc_phy_col_valid,
    input logic       phc_clk_ack_sync,
    input logic       phc_clk_req,
    input logic [1:0] phc_clk_point,
    input logic       phc_dev_reset_n,
    input logic [3:0] phc_fpu_state,
    input logic       phc_fpu_init_done,
    input logic       phc_fpu_pd,
    input logic       phc_fpu_sr
);

  // row types and sequencer states as reported in the status register
  localparam logic [3:0] ROW_PREA = 4'd2;
  localparam logic [3:0] ROW_MRS = 4'd5;
  localparam logic [3:0] ROW_PDE = 4'd6;
  localparam logic [3:0] ROW_PDX = 4'd7;
  localparam logic [3:0] ROW_SRE = 4'd8;
  localparam logic [3:0] ROW_SRX = 4'd9;
  localparam logic [3:0] STATE_RUN = 4'd4;
  localparam logic [3:0] STATE_DRAIN = 4'd5;
  localparam logic [3:0] STATE_SRX = 4'd9;
  localparam logic [3:0] STATE_PD_ENTER = 4'd10;

  function automatic logic channel_wide(logic [3:0] row_type);
    return row_type == ROW_MRS || row_type == ROW_PDE || row_type == ROW_PDX ||
        row_type == ROW_SRE || row_type == ROW_SRX;
  endfunction

  wire phc_chk_wide0 = phc_phy_row_valid[0] && channel_wide(phc_phy_row_type[3:0]);
  wire phc_chk_wide1 = phc_phy_row_valid[1] && channel_wide(phc_phy_row_type[7:4]);

  wire phc_chk_switching = (phc_fpu_state >= STATE_DRAIN) && (phc_fpu_state <= STATE_SRX);

  // four-phase clock-change handshake
  a_req_rise_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      phc_clk_req
  ) |-> !$past(
      phc_clk_ack_sync
  ));
  a_req_fall_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      phc_clk_req
  ) |-> $past(
      phc_clk_ack_sync
  ));
  a_point_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (phc_clk_req && $past(
      phc_clk_req
  )) |-> $stable(
      phc_clk_point
  ));
  a_req_device_idle :
  assert property (@(posedge clk) disable iff (!rst_n) phc_clk_req |-> (!phc_dev_reset_n || phc_fpu_sr));

  // power and mode-register commands
  // a go is decided in the cycle before it is visible, from a held scheduler with an empty bus
  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n) phc_fpu_row_valid |-> phc_fpu_sch_hold);
  a_row_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_row_valid |-> $past(phc_fpu_sch_hold && phc_sch_bus_active == 2'b00));
  // MRS and PDX follow only commands of the unit itself and are spaced by it alone
  a_prea_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_row_valid && phc_fpu_row_type == ROW_PREA) |-> $past(&phc_btt_prea_ok));
  a_pde_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_row_valid && phc_fpu_row_type == ROW_PDE) |-> $past(&phc_btt_pde_ok));
  a_sre_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_row_valid && phc_fpu_row_type == ROW_SRE) |-> $past(&phc_btt_sre_ok));
  a_srx_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_row_valid && phc_fpu_row_type == ROW_SRX) |-> $past(&phc_btt_srx_ok));
  a_row_on_both_buses :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_row_valid |=> phc_phy_row_valid == 2'b11 &&
      phc_phy_row_type[3:0] == $past(phc_fpu_row_type) &&
      phc_phy_row_type[7:4] == $past(phc_fpu_row_type) &&
      phc_phy_row_addr[14:0] == $past(phc_fpu_row_addr) &&
      phc_phy_row_addr[29:15] == $past(phc_fpu_row_addr) && phc_phy_col_valid == 2'b00);
  // MRS, PDE, PDX, SRE and SRX reach the buses only from a go, and on both in the same cycle
  a_wide_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_chk_wide0 || phc_chk_wide1) |-> phc_chk_wide0 && phc_chk_wide1 &&
      phc_phy_row_type[3:0] == phc_phy_row_type[7:4] &&
      phc_phy_row_addr[14:0] == phc_phy_row_addr[29:15]);
  a_wide_from_go :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_chk_wide0 || phc_chk_wide1) |-> $past(phc_fpu_row_valid));
  // the hold rises from a registered decision, so the sequencer has left normal operation by then
  a_hold_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(phc_fpu_sch_hold) |-> phc_fpu_state == STATE_PD_ENTER ||
      (phc_fpu_state == STATE_DRAIN && phc_fpu_ref_freeze));
  a_hold_not_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_state == STATE_RUN && phc_fpu_sch_hold) |->
      (phc_fpu_row_valid && phc_fpu_row_type == ROW_PDX));
  a_row_device_up :
  assert property (@(posedge clk) disable iff (!rst_n) phc_fpu_row_valid |-> phc_dev_reset_n);
  a_pd_only_pdx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_pd && phc_fpu_row_valid) |-> (phc_fpu_row_type == ROW_PDX));
  a_sr_only_srx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_sr && phc_fpu_row_valid) |-> (phc_fpu_row_type == ROW_SRX));

  // front end stays frozen from the drain until the switch completes
  a_fe_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_switching |-> !phc_fpu_fe_enable);
  a_fe_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) phc_fpu_fe_enable |-> phc_fpu_init_done);
  // stopped cycle of a switch drain
  a_freeze_held :
  assert property (@(posedge clk) disable iff (!rst_n) phc_fpu_ref_freeze |-> phc_fpu_sch_hold);
  a_freeze_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) phc_fpu_ref_freeze |=> !phc_fpu_ref_freeze);
  a_hold_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_state > STATE_DRAIN) && (phc_fpu_state <= STATE_SRX) |-> phc_fpu_sch_hold);
  a_freeze_running :
  assert property (@(posedge clk) disable iff (!rst_n) phc_fpu_ref_freeze |-> phc_fpu_ref_run);

  // drains resumed after the stopped cycle, reported at the end of a run
  logic phc_chk_freeze_q;
  int phc_chk_resumed;
  initial phc_chk_resumed = 0;
  always @(posedge clk) begin
    phc_chk_freeze_q <= rst_n && phc_fpu_ref_freeze;
    if (rst_n && phc_chk_freeze_q && !phc_fpu_sch_hold) phc_chk_resumed <= phc_chk_resumed + 1;
  end
  final if (phc_chk_resumed != 0) $display("fpu checker: %0d switch drains resumed", phc_chk_resumed);

  a_hold_in_sr :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_fpu_sr || phc_fpu_pd || !phc_fpu_init_done) |-> phc_fpu_sch_hold);

endmodule

bind phc_top phc_fpu_chk u_phc_fpu_chk (
    .clk               (clk),
    .rst_n             (phc_top_rst_n),
    .phc_fpu_fe_enable (phc_fpu_fe_enable),
    .phc_fpu_sch_hold  (phc_fpu_sch_hold),
    .phc_fpu_ref_run   (phc_fpu_ref_run),
    .phc_fpu_ref_freeze(phc_fpu_ref_freeze),
    .phc_fpu_row_valid (phc_fpu_row_valid),
    .phc_fpu_row_type  (phc_fpu_row_type),
    .phc_fpu_row_addr  (phc_fpu_row_addr),
    .phc_btt_pde_ok    (phc_btt_pde_ok),
    .phc_btt_sre_ok    (phc_btt_sre_ok),
    .phc_btt_srx_ok    (phc_btt_srx_ok),
    .phc_btt_prea_ok   (phc_btt_prea_ok),
    .phc_sch_bus_active(phc_sch_bus_active),
    .phc_phy_row_valid (phc_phy_row_valid),
    .phc_phy_row_type  (phc_phy_row_type),
    .phc_phy_row_addr  (phc_phy_row_addr),
    .phc_phy_col_valid (phc_phy_col_valid),
    .phc_clk_ack_sync  (phc_top_clk_ack),
    .phc_clk_req       (phc_clk_req),
    .phc_clk_point     (phc_clk_point),
    .phc_dev_reset_n   (phc_dev_reset_n),
    .phc_fpu_state     (phc_fpu_state),
    .phc_fpu_init_done (phc_fpu_init_done),
    .phc_fpu_pd        (phc_fpu_pd),
    .phc_fpu_sr        (phc_fpu_sr)
);
