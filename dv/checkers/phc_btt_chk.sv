module phc_btt_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        phc_fpu_row_valid,
    input logic [ 3:0] phc_fpu_row_type,
    input logic        phc_phy_row_valid,
    input logic [ 3:0] phc_phy_row_type,
    input logic [ 1:0] phc_phy_row_bg,
    input logic [ 1:0] phc_phy_row_ba,
    input logic        phc_phy_col_valid,
    input logic [ 1:0] phc_phy_col_type,
    input logic [ 1:0] phc_phy_col_bg,
    input logic [ 1:0] phc_phy_col_ba,
    input logic        phc_btt_one_rp_q,
    input logic [ 7:0] phc_btt_t_mrd,
    input logic [ 7:0] phc_btt_t_xp,
    input logic [ 9:0] phc_btt_t_xs,
    input logic [ 7:0] phc_btt_t_pd,
    input logic [ 7:0] phc_btt_t_ckesr,
    input logic [15:0] phc_btt_act_ok,
    input logic [15:0] phc_btt_pre_ok,
    input logic [15:0] phc_btt_rd_ok,
    input logic [15:0] phc_btt_wr_ok,
    input logic [15:0] phc_btt_refpb_ok,
    input logic        phc_btt_prea_ok,
    input logic        phc_btt_refab_ok,
    input logic        phc_btt_mrs_ok,
    input logic        phc_btt_pde_ok,
    input logic        phc_btt_pdx_ok,
    input logic        phc_btt_sre_ok,
    input logic        phc_btt_srx_ok,
    input logic        phc_btt_faw_next,
    input logic [15:0] phc_btt_act_after_pre_ok
);

  `include "phc_defs.vh"

  logic [ 3:0] row_bank;
  logic [ 3:0] col_bank;
  logic        row_is_act;
  logic        row_is_pre;
  logic        row_is_prea;
  logic        col_is_rd;
  logic        col_is_wr;
  logic        act_after_pre;
  logic        own_next;
  logic        prev_own_next;
  logic        channel_one;
  logic        channel_wait;
  logic        any_ready;

  logic        prev_act;
  logic        prev_pre;
  logic        prev_prea;
  logic [ 3:0] prev_bank;
  logic        prev_one_rp;
  logic [15:0] prev_act_ok;
  logic [15:0] prev_act_after_pre_ok;
  logic [15:0] prev_pre_ok;
  logic [15:0] prev_rd_ok;
  logic [15:0] prev_wr_ok;
  logic [15:0] prev_refpb_ok;
  logic        prev_prea_ok;
  logic        prev_refab_ok;
  logic        prev_mrs_ok;
  logic        prev_pde_ok;
  logic        prev_pdx_ok;
  logic        prev_sre_ok;
  logic        prev_srx_ok;
  logic        prev_faw_next;

  assign row_bank = {phc_phy_row_bg, phc_phy_row_ba};
  assign col_bank = {phc_phy_col_bg, phc_phy_col_ba};
  assign col_is_rd = (phc_phy_col_type == PHC_COL_RD) || (phc_phy_col_type == PHC_COL_RDA);
  assign col_is_wr = (phc_phy_col_type == PHC_COL_WR) || (phc_phy_col_type == PHC_COL_WRA);
  assign row_is_act = phc_phy_row_valid && (phc_phy_row_type == PHC_ROW_ACT);
  assign row_is_pre = phc_phy_row_valid && (phc_phy_row_type == PHC_ROW_PRE);
  assign row_is_prea = phc_phy_row_valid && (phc_phy_row_type == PHC_ROW_PREA);
  // a power-state entry whose exit the frequency and power unit may issue in the next cycle
  assign own_next = phc_phy_row_valid &&
      ((phc_phy_row_type == PHC_ROW_PDE && phc_btt_t_pd == 8'd1) ||
       (phc_phy_row_type == PHC_ROW_SRE && phc_btt_t_ckesr == 8'd1));

  // MRS, PDX or SRX on the bus, with a parameter of 1 and with a longer one
  assign channel_one = phc_phy_row_valid &&
      ((phc_phy_row_type == PHC_ROW_MRS && phc_btt_t_mrd == 8'd1) ||
       (phc_phy_row_type == PHC_ROW_PDX && phc_btt_t_xp == 8'd1) ||
       (phc_phy_row_type == PHC_ROW_SRX && phc_btt_t_xs == 10'd1));
  assign channel_wait = phc_phy_row_valid &&
      ((phc_phy_row_type == PHC_ROW_MRS && phc_btt_t_mrd != 8'd1) ||
       (phc_phy_row_type == PHC_ROW_PDX && phc_btt_t_xp != 8'd1) ||
       (phc_phy_row_type == PHC_ROW_SRX && phc_btt_t_xs != 10'd1));
  assign any_ready = (|phc_btt_act_ok) || (|phc_btt_act_after_pre_ok) || (|phc_btt_pre_ok) ||
      (|phc_btt_rd_ok) || (|phc_btt_wr_ok) || (|phc_btt_refpb_ok) || phc_btt_prea_ok ||
      phc_btt_refab_ok || phc_btt_mrs_ok || phc_btt_pde_ok || phc_btt_sre_ok;

  // bus and readiness of the cycle before
  always_ff @(posedge clk) begin
    prev_act <= row_is_act;
    prev_pre <= row_is_pre;
    prev_prea <= row_is_prea;
    prev_bank <= row_bank;
    prev_one_rp <= phc_btt_one_rp_q;
    prev_act_ok <= phc_btt_act_ok;
    prev_act_after_pre_ok <= phc_btt_act_after_pre_ok;
    prev_pre_ok <= phc_btt_pre_ok;
    prev_rd_ok <= phc_btt_rd_ok;
    prev_wr_ok <= phc_btt_wr_ok;
    prev_refpb_ok <= phc_btt_refpb_ok;
    prev_prea_ok <= phc_btt_prea_ok;
    prev_refab_ok <= phc_btt_refab_ok;
    prev_mrs_ok <= phc_btt_mrs_ok;
    prev_pde_ok <= phc_btt_pde_ok;
    prev_pdx_ok <= phc_btt_pdx_ok;
    prev_sre_ok <= phc_btt_sre_ok;
    prev_srx_ok <= phc_btt_srx_ok;
    prev_faw_next <= phc_btt_faw_next;
    prev_own_next <= own_next;
  end

  // The readiness of the cycle before allows every command on the bus, except where the command
  // before changed the state that readiness assumed: an ACT right after a PRE or PREA of its bank with
  // tRP of 1, and PDX or SRX right after PDE or SRE with tPD or tCKESR of 1, which the frequency and
  // power unit spaces itself. MRS, PDX and SRX are counted from the unit's go, a cycle ahead.
  assign act_after_pre = prev_one_rp && (prev_prea || (prev_pre && prev_bank == row_bank)) &&
      prev_act_after_pre_ok[row_bank];

  a_act :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_is_act |-> prev_act_ok[row_bank] || act_after_pre);
  a_pre :
  assert property (@(posedge clk) disable iff (!rst_n) row_is_pre |-> prev_pre_ok[row_bank]);
  a_refpb :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_REFPB) |-> prev_refpb_ok[row_bank]);
  a_prea :
  assert property (@(posedge clk) disable iff (!rst_n) row_is_prea |-> prev_prea_ok || prev_own_next);
  a_refab :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_REFAB) |-> prev_refab_ok);
  a_mrs :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_MRS) |-> prev_mrs_ok || prev_own_next);
  a_pde :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_PDE) |-> prev_pde_ok || prev_own_next);
  a_pdx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_PDX) |-> prev_pdx_ok || prev_own_next);
  a_sre :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_SRE) |-> prev_sre_ok || prev_own_next);
  a_srx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_SRX) |-> prev_srx_ok || prev_own_next);
  // the go of the cycle before is the row command on the bus, which the readiness already counts
  a_go_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fpu_row_valid |=> phc_phy_row_valid && phc_phy_row_type == $past(phc_fpu_row_type));

  // In the cycle of an MRS, PDX or SRX the readiness allows nothing for the next cycle when its
  // parameter exceeds 1. With a parameter of 1 it allows what the command before left ready: PDE after
  // PDX or SRX, whose PDE or SRE already waited for the data bursts, and MRS and REFab after MRS or
  // SRX, which follow a closed and idle device.
  a_channel_wait :
  assert property (@(posedge clk) disable iff (!rst_n) channel_wait |-> !any_ready);
  a_channel_one_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (channel_one && phc_phy_row_type != PHC_ROW_MRS) |-> phc_btt_pde_ok);
  a_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (channel_one && phc_phy_row_type != PHC_ROW_PDX) |-> phc_btt_mrs_ok && phc_btt_refab_ok);

  a_row_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_phy_row_valid |-> (phc_phy_row_type <= PHC_ROW_SRX));
  a_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_col_valid && col_is_rd) |-> prev_rd_ok[col_bank]);
  a_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_col_valid && col_is_wr) |-> prev_wr_ok[col_bank]);

  // two ACTs in a row only outside the tFAW window of the third ACT before them
  a_faw_next :
  assert property (@(posedge clk) disable iff (!rst_n) (row_is_act && prev_act) |-> !prev_faw_next);

  // the ACT after a precharge needs a subset of the ACT rules
  a_act_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_btt_act_ok & ~phc_btt_act_after_pre_ok) == 16'd0);

  // precharge never meets a column command to its bank
  a_pre_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      (row_is_pre && phc_phy_col_valid) |-> (row_bank != col_bank));
  a_prea_col :
  assert property (@(posedge clk) disable iff (!rst_n) row_is_prea |-> !phc_phy_col_valid);

endmodule

bind phc_btt phc_btt_chk u_phc_btt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phc_fpu_row_valid(phc_fpu_row_valid),
    .phc_fpu_row_type(phc_fpu_row_type),
    .phc_phy_row_valid(phc_phy_row_valid),
    .phc_phy_row_type(phc_phy_row_type),
    .phc_phy_row_bg(phc_phy_row_bg),
    .phc_phy_row_ba(phc_phy_row_ba),
    .phc_phy_col_valid(phc_phy_col_valid),
    .phc_phy_col_type(phc_phy_col_type),
    .phc_phy_col_bg(phc_phy_col_bg),
    .phc_phy_col_ba(phc_phy_col_ba),
    .phc_btt_one_rp_q(phc_btt_one_rp_q),
    .phc_btt_t_mrd(phc_btt_t_mrd),
    .phc_btt_t_xp(phc_btt_t_xp),
    .phc_btt_t_xs(phc_btt_t_xs),
    .phc_btt_t_pd(phc_btt_t_pd),
    .phc_btt_t_ckesr(phc_btt_t_ckesr),
    .phc_btt_act_ok(phc_btt_act_ok),
    .phc_btt_pre_ok(phc_btt_pre_ok),
    .phc_btt_rd_ok(phc_btt_rd_ok),
    .phc_btt_wr_ok(phc_btt_wr_ok),
    .phc_btt_refpb_ok(phc_btt_refpb_ok),
    .phc_btt_prea_ok(phc_btt_prea_ok),
    .phc_btt_refab_ok(phc_btt_refab_ok),
    .phc_btt_mrs_ok(phc_btt_mrs_ok),
    .phc_btt_pde_ok(phc_btt_pde_ok),
    .phc_btt_pdx_ok(phc_btt_pdx_ok),
    .phc_btt_sre_ok(phc_btt_sre_ok),
    .phc_btt_srx_ok(phc_btt_srx_ok),
    .phc_btt_faw_next(phc_btt_faw_next),
    .phc_btt_act_after_pre_ok(phc_btt_act_after_pre_ok)
);
