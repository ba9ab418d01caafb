module phc_btt_group (
    clk,
    rst_n,
    phc_btt_group_act_here,
    phc_btt_group_act_other,
    phc_btt_group_act_ba,
    phc_btt_group_rd_here,
    phc_btt_group_rd_other,
    phc_btt_group_wr_here,
    phc_btt_group_wr_other,
    phc_btt_group_t_rrdl,
    phc_btt_group_t_rrds,
    phc_btt_group_t_ccdl,
    phc_btt_group_t_ccds,
    phc_btt_group_t_wtrl,
    phc_btt_group_t_wtrs,
    phc_btt_group_short_rrdl,
    phc_btt_group_short_rrds,
    phc_btt_group_short_ccdl,
    phc_btt_group_short_ccds,
    phc_btt_group_act_ready_d,
    phc_btt_group_rd_ready_d,
    phc_btt_group_wr_ready_d
);

  // shared constants, of which each unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = 1 << PHC_BA_W;

  input wire clk;
  input wire rst_n;
  input wire phc_btt_group_act_here;
  input wire phc_btt_group_act_other;
  input wire [PHC_BA_W-1:0] phc_btt_group_act_ba;
  input wire phc_btt_group_rd_here;
  input wire phc_btt_group_rd_other;
  input wire phc_btt_group_wr_here;
  input wire phc_btt_group_wr_other;
  input wire [PHC_T_RRDL_W-1:0] phc_btt_group_t_rrdl;
  input wire [PHC_T_RRDS_W-1:0] phc_btt_group_t_rrds;
  input wire [PHC_T_CCDL_W-1:0] phc_btt_group_t_ccdl;
  input wire [PHC_T_CCDS_W-1:0] phc_btt_group_t_ccds;
  input wire [PHC_T_SUM_W-1:0] phc_btt_group_t_wtrl;
  input wire [PHC_T_SUM_W-1:0] phc_btt_group_t_wtrs;
  input wire phc_btt_group_short_rrdl;
  input wire phc_btt_group_short_rrds;
  input wire phc_btt_group_short_ccdl;
  input wire phc_btt_group_short_ccds;
  output wire [BANKS-1:0] phc_btt_group_act_ready_d;
  output wire phc_btt_group_rd_ready_d;
  output wire phc_btt_group_wr_ready_d;

  wire phc_btt_group_rrdl_ready_d;
  wire phc_btt_group_rrds_ready_d;
  wire phc_btt_group_rd_ccdl_ready_d;
  wire phc_btt_group_rd_ccds_ready_d;
  wire phc_btt_group_wr_ccdl_ready_d;
  wire phc_btt_group_wr_ccds_ready_d;
  wire phc_btt_group_wtrl_ready_d;
  wire phc_btt_group_wtrs_ready_d;

  // last activated bank of this group
  reg [PHC_BA_W-1:0] phc_btt_group_last_ba_q;
  wire [PHC_BA_W-1:0] phc_btt_group_last_ba_d;

  assign phc_btt_group_last_ba_d = phc_btt_group_act_here ? phc_btt_group_act_ba :
      phc_btt_group_last_ba_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_btt_group_last_ba_q <= {PHC_BA_W{1'b0}};
    end else begin
      phc_btt_group_last_ba_q <= phc_btt_group_last_ba_d;
    end
  end

  // activate spacing
  phc_btt_timer #(
      .WIDTH(PHC_T_RRDL_W)
  ) u_rrdl (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_group_act_here),
      .phc_btt_timer_value(phc_btt_group_t_rrdl),
      .phc_btt_timer_value_short(phc_btt_group_short_rrdl),
      .phc_btt_timer_ready_d(phc_btt_group_rrdl_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_RRDS_W)
  ) u_rrds (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_group_act_other),
      .phc_btt_timer_value(phc_btt_group_t_rrds),
      .phc_btt_timer_value_short(phc_btt_group_short_rrds),
      .phc_btt_timer_ready_d(phc_btt_group_rrds_ready_d)
  );

  // the last activated bank is exempt from tRRD_L, because any older ACT to another bank of the
  // group already held it off by tRRD_L
  genvar ba;
  generate
    for (ba = 0; ba < BANKS; ba = ba + 1) begin : g_act
      assign phc_btt_group_act_ready_d[ba] = phc_btt_group_rrds_ready_d &
          (phc_btt_group_rrdl_ready_d | (phc_btt_group_last_ba_d == ba));
    end
  endgenerate

  // column spacing
  phc_btt_timer #(
      .WIDTH(PHC_T_CCDL_W)
  ) u_rd_ccdl (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_group_rd_here),
      .phc_btt_timer_value(phc_btt_group_t_ccdl),
      .phc_btt_timer_value_short(phc_btt_group_short_ccdl),
      .phc_btt_timer_ready_d(phc_btt_group_rd_ccdl_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_CCDS_W)
  ) u_rd_ccds (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_group_rd_other),
      .phc_btt_timer_value(phc_btt_group_t_ccds),
      .phc_btt_timer_value_short(phc_btt_group_short_ccds),
      .phc_btt_timer_ready_d(phc_btt_group_rd_ccds_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_CCDL_W)
  ) u_wr_ccdl (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_group_wr_here),
      .phc_btt_timer_value(phc_btt_group_t_ccdl),
      .phc_btt_timer_value_short(phc_btt_group_short_ccdl),
      .phc_btt_timer_ready_d(phc_btt_group_wr_ccdl_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_CCDS_W)
  ) u_wr_ccds (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_group_wr_other),
      .phc_btt_timer_value(phc_btt_group_t_ccds),
      .phc_btt_timer_value_short(phc_btt_group_short_ccds),
      .phc_btt_timer_ready_d(phc_btt_group_wr_ccds_ready_d)
  );

  // write to read turnaround, at least 5 cycles
  phc_btt_timer #(
      .WIDTH(PHC_T_SUM_W)
  ) u_wtrl (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_group_wr_here),
      .phc_btt_timer_value(phc_btt_group_t_wtrl),
      .phc_btt_timer_value_short(1'b0),
      .phc_btt_timer_ready_d(phc_btt_group_wtrl_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_SUM_W)
  ) u_wtrs (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_group_wr_other),
      .phc_btt_timer_value(phc_btt_group_t_wtrs),
      .phc_btt_timer_value_short(1'b0),
      .phc_btt_timer_ready_d(phc_btt_group_wtrs_ready_d)
  );

  assign phc_btt_group_rd_ready_d = phc_btt_group_rd_ccdl_ready_d &
      phc_btt_group_rd_ccds_ready_d & phc_btt_group_wtrl_ready_d & phc_btt_group_wtrs_ready_d;
  assign phc_btt_group_wr_ready_d = phc_btt_group_wr_ccdl_ready_d & phc_btt_group_wr_ccds_ready_d;

endmodule
