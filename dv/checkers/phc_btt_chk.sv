module phc_btt_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        phc_phy_row_valid,
    input logic [ 3:0] phc_phy_row_type,
    input logic [ 1:0] phc_phy_row_bg,
    input logic [ 1:0] phc_phy_row_ba,
    input logic        phc_phy_col_valid,
    input logic [ 1:0] phc_phy_col_type,
    input logic [ 1:0] phc_phy_col_bg,
    input logic [ 1:0] phc_phy_col_ba,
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
    input logic        phc_btt_srx_ok
);

  `include "phc_defs.vh"

  logic [3:0] row_bank;
  logic [3:0] col_bank;
  logic       row_is_pre;
  logic       col_is_rd;
  logic       col_is_wr;

  assign row_bank   = {phc_phy_row_bg, phc_phy_row_ba};
  assign col_bank   = {phc_phy_col_bg, phc_phy_col_ba};
  assign col_is_rd  = (phc_phy_col_type == PHC_COL_RD) || (phc_phy_col_type == PHC_COL_RDA);
  assign col_is_wr  = (phc_phy_col_type == PHC_COL_WR) || (phc_phy_col_type == PHC_COL_WRA);
  assign row_is_pre = phc_phy_row_valid && (phc_phy_row_type == PHC_ROW_PRE);

  // row commands
  a_act :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_ACT) |-> phc_btt_act_ok[row_bank]);
  a_pre :
  assert property (@(posedge clk) disable iff (!rst_n) row_is_pre |-> phc_btt_pre_ok[row_bank]);
  a_refpb :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_REFPB) |-> phc_btt_refpb_ok[row_bank]);
  a_prea :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_PREA) |-> phc_btt_prea_ok);
  a_refab :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_REFAB) |-> phc_btt_refab_ok);
  a_mrs :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_MRS) |-> phc_btt_mrs_ok);
  a_pde :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_PDE) |-> phc_btt_pde_ok);
  a_pdx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_PDX) |-> phc_btt_pdx_ok);
  a_sre :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_SRE) |-> phc_btt_sre_ok);
  a_srx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_SRX) |-> phc_btt_srx_ok);
  a_row_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_phy_row_valid |-> (phc_phy_row_type <= PHC_ROW_SRX));

  // column commands
  a_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_col_valid && col_is_rd) |-> phc_btt_rd_ok[col_bank]);
  a_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_col_valid && col_is_wr) |-> phc_btt_wr_ok[col_bank]);

  // precharge never meets a column command to its bank
  a_pre_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      (row_is_pre && phc_phy_col_valid) |-> (row_bank != col_bank));
  a_prea_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_PREA) |-> !phc_phy_col_valid);

endmodule

bind phc_btt phc_btt_chk u_phc_btt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phc_phy_row_valid(phc_phy_row_valid),
    .phc_phy_row_type(phc_phy_row_type),
    .phc_phy_row_bg(phc_phy_row_bg),
    .phc_phy_row_ba(phc_phy_row_ba),
    .phc_phy_col_valid(phc_phy_col_valid),
    .phc_phy_col_type(phc_phy_col_type),
    .phc_phy_col_bg(phc_phy_col_bg),
    .phc_phy_col_ba(phc_phy_col_ba),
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
    .phc_btt_srx_ok(phc_btt_srx_ok)
);
