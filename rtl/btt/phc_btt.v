module phc_btt (
    clk,
    rst_n,
    phc_fpu_tbl,
    phc_fpu_row_valid,
    phc_fpu_row_type,
    phc_phy_row_valid,
    phc_phy_row_type,
    phc_phy_row_bg,
    phc_phy_row_ba,
    phc_phy_row_addr,
    phc_phy_col_valid,
    phc_phy_col_type,
    phc_phy_col_bg,
    phc_phy_col_ba,
    phc_btt_act_ok,
    phc_btt_pre_ok,
    phc_btt_rd_ok,
    phc_btt_wr_ok,
    phc_btt_refpb_ok,
    phc_btt_prea_ok,
    phc_btt_refab_ok,
    phc_btt_mrs_ok,
    phc_btt_pde_ok,
    phc_btt_pdx_ok,
    phc_btt_sre_ok,
    phc_btt_srx_ok,
    phc_btt_faw_next,
    phc_btt_act_after_pre_ok,
    phc_btt_bank_open,
    phc_btt_bank_row,
    phc_btt_bank_refreshing
);

  // shared constants, of which each unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  // refresh intervals, refresh wait and mode-register values serve other units
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PHC_TBL_W-1:0] phc_fpu_tbl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire phc_fpu_row_valid;
  input wire [PHC_ROW_TYPE_W-1:0] phc_fpu_row_type;
  input wire phc_phy_row_valid;
  input wire [PHC_ROW_TYPE_W-1:0] phc_phy_row_type;
  input wire [PHC_BG_W-1:0] phc_phy_row_bg;
  input wire [PHC_BA_W-1:0] phc_phy_row_ba;
  input wire [PHC_ROW_W-1:0] phc_phy_row_addr;
  input wire phc_phy_col_valid;
  input wire [PHC_COL_TYPE_W-1:0] phc_phy_col_type;
  input wire [PHC_BG_W-1:0] phc_phy_col_bg;
  input wire [PHC_BA_W-1:0] phc_phy_col_ba;
  output wire [PHC_NUM_BANK-1:0] phc_btt_act_ok;
  output wire [PHC_NUM_BANK-1:0] phc_btt_pre_ok;
  output wire [PHC_NUM_BANK-1:0] phc_btt_rd_ok;
  output wire [PHC_NUM_BANK-1:0] phc_btt_wr_ok;
  output wire [PHC_NUM_BANK-1:0] phc_btt_refpb_ok;
  output wire phc_btt_prea_ok;
  output wire phc_btt_refab_ok;
  output wire phc_btt_mrs_ok;
  output wire phc_btt_pde_ok;
  output wire phc_btt_pdx_ok;
  output wire phc_btt_sre_ok;
  output wire phc_btt_srx_ok;
  output wire phc_btt_faw_next;
  output wire [PHC_NUM_BANK-1:0] phc_btt_act_after_pre_ok;
  output wire [PHC_NUM_BANK-1:0] phc_btt_bank_open;
  output wire [PHC_NUM_BANK*PHC_ROW_W-1:0] phc_btt_bank_row;
  output wire [PHC_NUM_BANK-1:0] phc_btt_bank_refreshing;

  localparam integer GROUPS = 1 << PHC_BG_W;
  localparam integer BANKS_PER_GROUP = 1 << PHC_BA_W;
  localparam integer ACT_DEPTH = 2;
  localparam integer FAW_DEPTH = 4;
  localparam integer PWR_W = 2;
  localparam [PWR_W-1:0] PWR_NORMAL = 2'd0;
  localparam [PWR_W-1:0] PWR_DOWN = 2'd1;
  localparam [PWR_W-1:0] PWR_SELF = 2'd2;

  // table fields
  wire [PHC_T_RL_W-1:0] phc_btt_t_rl = phc_fpu_tbl[PHC_T_RL_LSB+:PHC_T_RL_W];
  wire [PHC_T_WL_W-1:0] phc_btt_t_wl = phc_fpu_tbl[PHC_T_WL_LSB+:PHC_T_WL_W];
  wire [PHC_T_RCDRD_W-1:0] phc_btt_t_rcdrd = phc_fpu_tbl[PHC_T_RCDRD_LSB+:PHC_T_RCDRD_W];
  wire [PHC_T_RCDWR_W-1:0] phc_btt_t_rcdwr = phc_fpu_tbl[PHC_T_RCDWR_LSB+:PHC_T_RCDWR_W];
  wire [PHC_T_RP_W-1:0] phc_btt_t_rp = phc_fpu_tbl[PHC_T_RP_LSB+:PHC_T_RP_W];
  wire [PHC_T_RAS_W-1:0] phc_btt_t_ras = phc_fpu_tbl[PHC_T_RAS_LSB+:PHC_T_RAS_W];
  wire [PHC_T_RC_W-1:0] phc_btt_t_rc = phc_fpu_tbl[PHC_T_RC_LSB+:PHC_T_RC_W];
  wire [PHC_T_RTP_W-1:0] phc_btt_t_rtp = phc_fpu_tbl[PHC_T_RTP_LSB+:PHC_T_RTP_W];
  wire [PHC_T_WR_W-1:0] phc_btt_t_wr = phc_fpu_tbl[PHC_T_WR_LSB+:PHC_T_WR_W];
  wire [PHC_T_RRDS_W-1:0] phc_btt_t_rrds = phc_fpu_tbl[PHC_T_RRDS_LSB+:PHC_T_RRDS_W];
  wire [PHC_T_RRDL_W-1:0] phc_btt_t_rrdl = phc_fpu_tbl[PHC_T_RRDL_LSB+:PHC_T_RRDL_W];
  wire [PHC_T_FAW_W-1:0] phc_btt_t_faw = phc_fpu_tbl[PHC_T_FAW_LSB+:PHC_T_FAW_W];
  wire [PHC_T_CCDS_W-1:0] phc_btt_t_ccds = phc_fpu_tbl[PHC_T_CCDS_LSB+:PHC_T_CCDS_W];
  wire [PHC_T_CCDL_W-1:0] phc_btt_t_ccdl = phc_fpu_tbl[PHC_T_CCDL_LSB+:PHC_T_CCDL_W];
  wire [PHC_T_WTRS_W-1:0] phc_btt_t_wtrs = phc_fpu_tbl[PHC_T_WTRS_LSB+:PHC_T_WTRS_W];
  wire [PHC_T_WTRL_W-1:0] phc_btt_t_wtrl = phc_fpu_tbl[PHC_T_WTRL_LSB+:PHC_T_WTRL_W];
  wire [PHC_T_RTW_W-1:0] phc_btt_t_rtw = phc_fpu_tbl[PHC_T_RTW_LSB+:PHC_T_RTW_W];
  wire [PHC_T_RFCAB_W-1:0] phc_btt_t_rfcab = phc_fpu_tbl[PHC_T_RFCAB_LSB+:PHC_T_RFCAB_W];
  wire [PHC_T_RFCPB_W-1:0] phc_btt_t_rfcpb = phc_fpu_tbl[PHC_T_RFCPB_LSB+:PHC_T_RFCPB_W];
  wire [PHC_T_RREFD_W-1:0] phc_btt_t_rrefd = phc_fpu_tbl[PHC_T_RREFD_LSB+:PHC_T_RREFD_W];
  wire [PHC_T_MRD_W-1:0] phc_btt_t_mrd = phc_fpu_tbl[PHC_T_MRD_LSB+:PHC_T_MRD_W];
  wire [PHC_T_XP_W-1:0] phc_btt_t_xp = phc_fpu_tbl[PHC_T_XP_LSB+:PHC_T_XP_W];
  wire [PHC_T_XS_W-1:0] phc_btt_t_xs = phc_fpu_tbl[PHC_T_XS_LSB+:PHC_T_XS_W];
  wire [PHC_T_CKESR_W-1:0] phc_btt_t_ckesr = phc_fpu_tbl[PHC_T_CKESR_LSB+:PHC_T_CKESR_W];
  wire [PHC_T_PD_W-1:0] phc_btt_t_pd = phc_fpu_tbl[PHC_T_PD_LSB+:PHC_T_PD_W];

  // derived sums
  // the table changes only at a configuration load with nothing issued, so the sums may trail it
  // by one cycle
  reg [PHC_T_SUM_W-1:0] phc_btt_rdpd_q;
  reg [PHC_T_SUM_W-1:0] phc_btt_wrrec_q;
  reg [PHC_T_SUM_W-1:0] phc_btt_wtrl_q;
  reg [PHC_T_SUM_W-1:0] phc_btt_wtrs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_btt_rdpd_q  <= {PHC_T_SUM_W{1'b0}};
      phc_btt_wrrec_q <= {PHC_T_SUM_W{1'b0}};
      phc_btt_wtrl_q  <= {PHC_T_SUM_W{1'b0}};
      phc_btt_wtrs_q  <= {PHC_T_SUM_W{1'b0}};
    end else begin
      phc_btt_rdpd_q <= {{(PHC_T_SUM_W - PHC_T_RL_W) {1'b0}}, phc_btt_t_rl} + 9'd2;
      phc_btt_wrrec_q <= {{(PHC_T_SUM_W - PHC_T_WL_W) {1'b0}}, phc_btt_t_wl} +
          {{(PHC_T_SUM_W - PHC_T_WR_W) {1'b0}}, phc_btt_t_wr} + 9'd2;
      phc_btt_wtrl_q <= {{(PHC_T_SUM_W - PHC_T_WL_W) {1'b0}}, phc_btt_t_wl} +
          {{(PHC_T_SUM_W - PHC_T_WTRL_W) {1'b0}}, phc_btt_t_wtrl} + 9'd2;
      phc_btt_wtrs_q <= {{(PHC_T_SUM_W - PHC_T_WL_W) {1'b0}}, phc_btt_t_wl} +
          {{(PHC_T_SUM_W - PHC_T_WTRS_W) {1'b0}}, phc_btt_t_wtrs} + 9'd2;
    end
  end

  // bus decode
  wire phc_btt_row_act = phc_phy_row_valid & (phc_phy_row_type == PHC_ROW_ACT);
  wire phc_btt_row_pre = phc_phy_row_valid & (phc_phy_row_type == PHC_ROW_PRE);
  wire phc_btt_row_prea = phc_phy_row_valid & (phc_phy_row_type == PHC_ROW_PREA);
  wire phc_btt_row_refab = phc_phy_row_valid & (phc_phy_row_type == PHC_ROW_REFAB);
  wire phc_btt_row_refpb = phc_phy_row_valid & (phc_phy_row_type == PHC_ROW_REFPB);
  wire phc_btt_row_mrs = phc_phy_row_valid & (phc_phy_row_type == PHC_ROW_MRS);
  wire phc_btt_row_pde = phc_phy_row_valid & (phc_phy_row_type == PHC_ROW_PDE);
  wire phc_btt_row_pdx = phc_phy_row_valid & (phc_phy_row_type == PHC_ROW_PDX);
  wire phc_btt_row_sre = phc_phy_row_valid & (phc_phy_row_type == PHC_ROW_SRE);
  wire phc_btt_row_srx = phc_phy_row_valid & (phc_phy_row_type == PHC_ROW_SRX);
  wire phc_btt_col_rd = phc_phy_col_valid &
      ((phc_phy_col_type == PHC_COL_RD) | (phc_phy_col_type == PHC_COL_RDA));
  wire phc_btt_col_wr = phc_phy_col_valid &
      ((phc_phy_col_type == PHC_COL_WR) | (phc_phy_col_type == PHC_COL_WRA));
  wire phc_btt_col_auto = (phc_phy_col_type == PHC_COL_RDA) | (phc_phy_col_type == PHC_COL_WRA);
  wire [PHC_BANK_W-1:0] phc_btt_row_bank = {phc_phy_row_bg, phc_phy_row_ba};
  wire [PHC_BANK_W-1:0] phc_btt_col_bank = {phc_phy_col_bg, phc_phy_col_ba};

  // power state
  reg [PWR_W-1:0] phc_btt_power_q;
  reg [PWR_W-1:0] phc_btt_power_d;

  always @(*) begin
    phc_btt_power_d = phc_btt_power_q;
    if (phc_btt_row_pde) begin
      phc_btt_power_d = PWR_DOWN;
    end else if (phc_btt_row_sre) begin
      phc_btt_power_d = PWR_SELF;
    end else if (phc_btt_row_pdx | phc_btt_row_srx) begin
      phc_btt_power_d = PWR_NORMAL;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_btt_power_q <= PWR_NORMAL;
    end else begin
      phc_btt_power_q <= phc_btt_power_d;
    end
  end

  // short-value flags of the table fields
  // a value of 2 or less is ready in the cycle after its load, and tRP and tRTP of 1 also time the
  // auto-precharge decided a cycle ahead
  reg phc_btt_short_rcdrd_q;
  reg phc_btt_short_rcdwr_q;
  reg phc_btt_short_rp_q;
  reg phc_btt_short_ras_q;
  reg phc_btt_short_rc_q;
  reg phc_btt_short_rtp_q;
  reg phc_btt_short_rfcpb_q;
  reg phc_btt_short_rfcab_q;
  reg phc_btt_short_rrds_q;
  reg phc_btt_short_rrdl_q;
  reg phc_btt_short_faw_q;
  reg phc_btt_short_ccds_q;
  reg phc_btt_short_ccdl_q;
  reg phc_btt_short_rtw_q;
  reg phc_btt_short_rrefd_q;
  reg phc_btt_short_mrd_q;
  reg phc_btt_short_xp_q;
  reg phc_btt_short_xs_q;
  reg phc_btt_short_ckesr_q;
  reg phc_btt_short_pd_q;
  reg phc_btt_one_rp_q;
  reg phc_btt_one_rtp_q;
  reg phc_btt_one_mrd_q;
  reg phc_btt_one_xp_q;
  reg phc_btt_one_xs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_btt_short_rcdrd_q <= 1'b0;
      phc_btt_short_rcdwr_q <= 1'b0;
      phc_btt_short_rp_q <= 1'b0;
      phc_btt_short_ras_q <= 1'b0;
      phc_btt_short_rc_q <= 1'b0;
      phc_btt_short_rtp_q <= 1'b0;
      phc_btt_short_rfcpb_q <= 1'b0;
      phc_btt_short_rfcab_q <= 1'b0;
      phc_btt_short_rrds_q <= 1'b0;
      phc_btt_short_rrdl_q <= 1'b0;
      phc_btt_short_faw_q <= 1'b0;
      phc_btt_short_ccds_q <= 1'b0;
      phc_btt_short_ccdl_q <= 1'b0;
      phc_btt_short_rtw_q <= 1'b0;
      phc_btt_short_rrefd_q <= 1'b0;
      phc_btt_short_mrd_q <= 1'b0;
      phc_btt_short_xp_q <= 1'b0;
      phc_btt_short_xs_q <= 1'b0;
      phc_btt_short_ckesr_q <= 1'b0;
      phc_btt_short_pd_q <= 1'b0;
      phc_btt_one_rp_q <= 1'b0;
      phc_btt_one_rtp_q <= 1'b0;
      phc_btt_one_mrd_q <= 1'b0;
      phc_btt_one_xp_q <= 1'b0;
      phc_btt_one_xs_q <= 1'b0;
    end else begin
      phc_btt_short_rcdrd_q <= ~|phc_btt_t_rcdrd[PHC_T_RCDRD_W-1:2] & ~&phc_btt_t_rcdrd[1:0];
      phc_btt_short_rcdwr_q <= ~|phc_btt_t_rcdwr[PHC_T_RCDWR_W-1:2] & ~&phc_btt_t_rcdwr[1:0];
      phc_btt_short_rp_q <= ~|phc_btt_t_rp[PHC_T_RP_W-1:2] & ~&phc_btt_t_rp[1:0];
      phc_btt_short_ras_q <= ~|phc_btt_t_ras[PHC_T_RAS_W-1:2] & ~&phc_btt_t_ras[1:0];
      phc_btt_short_rc_q <= ~|phc_btt_t_rc[PHC_T_RC_W-1:2] & ~&phc_btt_t_rc[1:0];
      phc_btt_short_rtp_q <= ~|phc_btt_t_rtp[PHC_T_RTP_W-1:2] & ~&phc_btt_t_rtp[1:0];
      phc_btt_short_rfcpb_q <= ~|phc_btt_t_rfcpb[PHC_T_RFCPB_W-1:2] & ~&phc_btt_t_rfcpb[1:0];
      phc_btt_short_rfcab_q <= ~|phc_btt_t_rfcab[PHC_T_RFCAB_W-1:2] & ~&phc_btt_t_rfcab[1:0];
      phc_btt_short_rrds_q <= ~|phc_btt_t_rrds[PHC_T_RRDS_W-1:2] & ~&phc_btt_t_rrds[1:0];
      phc_btt_short_rrdl_q <= ~|phc_btt_t_rrdl[PHC_T_RRDL_W-1:2] & ~&phc_btt_t_rrdl[1:0];
      phc_btt_short_faw_q <= ~|phc_btt_t_faw[PHC_T_FAW_W-1:2] & ~&phc_btt_t_faw[1:0];
      phc_btt_short_ccds_q <= ~|phc_btt_t_ccds[PHC_T_CCDS_W-1:2] & ~&phc_btt_t_ccds[1:0];
      phc_btt_short_ccdl_q <= ~|phc_btt_t_ccdl[PHC_T_CCDL_W-1:2] & ~&phc_btt_t_ccdl[1:0];
      phc_btt_short_rtw_q <= ~|phc_btt_t_rtw[PHC_T_RTW_W-1:2] & ~&phc_btt_t_rtw[1:0];
      phc_btt_short_rrefd_q <= ~|phc_btt_t_rrefd[PHC_T_RREFD_W-1:2] & ~&phc_btt_t_rrefd[1:0];
      phc_btt_short_mrd_q <= ~|phc_btt_t_mrd[PHC_T_MRD_W-1:2] & ~&phc_btt_t_mrd[1:0];
      phc_btt_short_xp_q <= ~|phc_btt_t_xp[PHC_T_XP_W-1:2] & ~&phc_btt_t_xp[1:0];
      phc_btt_short_xs_q <= ~|phc_btt_t_xs[PHC_T_XS_W-1:2] & ~&phc_btt_t_xs[1:0];
      phc_btt_short_ckesr_q <= ~|phc_btt_t_ckesr[PHC_T_CKESR_W-1:2] & ~&phc_btt_t_ckesr[1:0];
      phc_btt_short_pd_q <= ~|phc_btt_t_pd[PHC_T_PD_W-1:2] & ~&phc_btt_t_pd[1:0];
      phc_btt_one_rp_q <= ~|phc_btt_t_rp[PHC_T_RP_W-1:1];
      phc_btt_one_rtp_q <= ~|phc_btt_t_rtp[PHC_T_RTP_W-1:1];
      phc_btt_one_mrd_q <= ~|phc_btt_t_mrd[PHC_T_MRD_W-1:1];
      phc_btt_one_xp_q <= ~|phc_btt_t_xp[PHC_T_XP_W-1:1];
      phc_btt_one_xs_q <= ~|phc_btt_t_xs[PHC_T_XS_W-1:1];
    end
  end

  // banks
  wire [PHC_NUM_BANK-1:0] phc_btt_bank_act_ready_d;
  wire [PHC_NUM_BANK-1:0] phc_btt_bank_act_timing_d;
  wire [PHC_NUM_BANK-1:0] phc_btt_bank_pre_ready_d;
  wire [PHC_NUM_BANK-1:0] phc_btt_bank_rd_ready_d;
  wire [PHC_NUM_BANK-1:0] phc_btt_bank_wr_ready_d;
  wire [PHC_NUM_BANK-1:0] phc_btt_bank_idle_ready_d;
  wire [PHC_NUM_BANK-1:0] phc_btt_bank_prea_ready_d;
  wire [PHC_NUM_BANK-1:0] phc_btt_bank_rfcpb_busy_d;
  wire [PHC_NUM_BANK-1:0] phc_btt_bank_open_d;

  genvar b;
  generate
    for (b = 0; b < PHC_NUM_BANK; b = b + 1) begin : g_bank
      phc_btt_bank u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .phc_btt_bank_act(phc_btt_row_act & (phc_btt_row_bank == b)),
          .phc_btt_bank_pre(phc_btt_row_pre & (phc_btt_row_bank == b)),
          .phc_btt_bank_prea(phc_btt_row_prea),
          .phc_btt_bank_refpb(phc_btt_row_refpb & (phc_btt_row_bank == b)),
          .phc_btt_bank_rd(phc_btt_col_rd & (phc_btt_col_bank == b)),
          .phc_btt_bank_wr(phc_btt_col_wr & (phc_btt_col_bank == b)),
          .phc_btt_bank_auto(phc_btt_col_auto),
          .phc_btt_bank_row_in(phc_phy_row_addr),
          .phc_btt_bank_t_rcdrd(phc_btt_t_rcdrd),
          .phc_btt_bank_t_rcdwr(phc_btt_t_rcdwr),
          .phc_btt_bank_t_rp(phc_btt_t_rp),
          .phc_btt_bank_t_ras(phc_btt_t_ras),
          .phc_btt_bank_t_rc(phc_btt_t_rc),
          .phc_btt_bank_t_rtp(phc_btt_t_rtp),
          .phc_btt_bank_t_wrrec(phc_btt_wrrec_q),
          .phc_btt_bank_t_rfcpb(phc_btt_t_rfcpb),
          .phc_btt_bank_short_rcdrd(phc_btt_short_rcdrd_q),
          .phc_btt_bank_short_rcdwr(phc_btt_short_rcdwr_q),
          .phc_btt_bank_short_rp(phc_btt_short_rp_q),
          .phc_btt_bank_short_ras(phc_btt_short_ras_q),
          .phc_btt_bank_short_rc(phc_btt_short_rc_q),
          .phc_btt_bank_short_rtp(phc_btt_short_rtp_q),
          .phc_btt_bank_short_rfcpb(phc_btt_short_rfcpb_q),
          .phc_btt_bank_one_rp(phc_btt_one_rp_q),
          .phc_btt_bank_one_rtp(phc_btt_one_rtp_q),
          .phc_btt_bank_act_ready_d(phc_btt_bank_act_ready_d[b]),
          .phc_btt_bank_act_timing_d(phc_btt_bank_act_timing_d[b]),
          .phc_btt_bank_pre_ready_d(phc_btt_bank_pre_ready_d[b]),
          .phc_btt_bank_rd_ready_d(phc_btt_bank_rd_ready_d[b]),
          .phc_btt_bank_wr_ready_d(phc_btt_bank_wr_ready_d[b]),
          .phc_btt_bank_idle_ready_d(phc_btt_bank_idle_ready_d[b]),
          .phc_btt_bank_prea_ready_d(phc_btt_bank_prea_ready_d[b]),
          .phc_btt_bank_rfcpb_busy_d(phc_btt_bank_rfcpb_busy_d[b]),
          .phc_btt_bank_open_d(phc_btt_bank_open_d[b]),
          .phc_btt_bank_row_q(phc_btt_bank_row[b*PHC_ROW_W+:PHC_ROW_W])
      );
    end
  endgenerate

  // bank groups
  wire [PHC_NUM_BANK-1:0] phc_btt_group_act_ready_d;
  wire [GROUPS-1:0] phc_btt_group_rd_ready_d;
  wire [GROUPS-1:0] phc_btt_group_wr_ready_d;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      phc_btt_group u_group (
          .clk(clk),
          .rst_n(rst_n),
          .phc_btt_group_act_here(phc_btt_row_act & (phc_phy_row_bg == g)),
          .phc_btt_group_act_other(phc_btt_row_act & (phc_phy_row_bg != g)),
          .phc_btt_group_act_ba(phc_phy_row_ba),
          .phc_btt_group_rd_here(phc_btt_col_rd & (phc_phy_col_bg == g)),
          .phc_btt_group_rd_other(phc_btt_col_rd & (phc_phy_col_bg != g)),
          .phc_btt_group_wr_here(phc_btt_col_wr & (phc_phy_col_bg == g)),
          .phc_btt_group_wr_other(phc_btt_col_wr & (phc_phy_col_bg != g)),
          .phc_btt_group_t_rrdl(phc_btt_t_rrdl),
          .phc_btt_group_t_rrds(phc_btt_t_rrds),
          .phc_btt_group_t_ccdl(phc_btt_t_ccdl),
          .phc_btt_group_t_ccds(phc_btt_t_ccds),
          .phc_btt_group_t_wtrl(phc_btt_wtrl_q),
          .phc_btt_group_t_wtrs(phc_btt_wtrs_q),
          .phc_btt_group_short_rrdl(phc_btt_short_rrdl_q),
          .phc_btt_group_short_rrds(phc_btt_short_rrds_q),
          .phc_btt_group_short_ccdl(phc_btt_short_ccdl_q),
          .phc_btt_group_short_ccds(phc_btt_short_ccds_q),
          .phc_btt_group_act_ready_d(phc_btt_group_act_ready_d[g*BANKS_PER_GROUP+:BANKS_PER_GROUP]),
          .phc_btt_group_rd_ready_d(phc_btt_group_rd_ready_d[g]),
          .phc_btt_group_wr_ready_d(phc_btt_group_wr_ready_d[g])
      );
    end
  endgenerate

  // channel timers
  wire phc_btt_any_ready_d;
  wire phc_btt_exit_ready_d;
  wire phc_btt_rdpd_ready_d;
  wire phc_btt_wrpd_ready_d;
  wire phc_btt_rfcab_ready_d;
  wire phc_btt_rrefd_ready_d;
  wire phc_btt_rtw_ready_d;
  wire phc_btt_act_last_ready_d;
  wire phc_btt_act_other_ready_d;

  // MRS, PDX and SRX each hold off every later command, and each of them waits
  // out the previous one, so the latest load always dominates
  wire [PHC_T_XS_W-1:0] phc_btt_any_value = phc_btt_row_mrs ?
      {{(PHC_T_XS_W - PHC_T_MRD_W) {1'b0}}, phc_btt_t_mrd} : phc_btt_row_pdx ?
      {{(PHC_T_XS_W - PHC_T_XP_W) {1'b0}}, phc_btt_t_xp} : phc_btt_t_xs;
  wire phc_btt_any_short = phc_btt_row_mrs ? phc_btt_short_mrd_q : phc_btt_row_pdx ?
      phc_btt_short_xp_q : phc_btt_short_xs_q;

  phc_btt_timer #(
      .WIDTH(PHC_T_XS_W)
  ) u_any (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_row_mrs | phc_btt_row_pdx | phc_btt_row_srx),
      .phc_btt_timer_value(phc_btt_any_value),
      .phc_btt_timer_value_short(phc_btt_any_short),
      .phc_btt_timer_ready_d(phc_btt_any_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_PD_W)
  ) u_exit (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_row_pde | phc_btt_row_sre),
      .phc_btt_timer_value(phc_btt_row_pde ? phc_btt_t_pd : phc_btt_t_ckesr),
      .phc_btt_timer_value_short(phc_btt_row_pde ? phc_btt_short_pd_q : phc_btt_short_ckesr_q),
      .phc_btt_timer_ready_d(phc_btt_exit_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_SUM_W)
  ) u_rdpd (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_col_rd),
      .phc_btt_timer_value(phc_btt_rdpd_q),
      .phc_btt_timer_value_short(1'b0),
      .phc_btt_timer_ready_d(phc_btt_rdpd_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_SUM_W)
  ) u_wrpd (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_col_wr),
      .phc_btt_timer_value(phc_btt_wrrec_q),
      .phc_btt_timer_value_short(1'b0),
      .phc_btt_timer_ready_d(phc_btt_wrpd_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_RFCAB_W)
  ) u_rfcab (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_row_refab),
      .phc_btt_timer_value(phc_btt_t_rfcab),
      .phc_btt_timer_value_short(phc_btt_short_rfcab_q),
      .phc_btt_timer_ready_d(phc_btt_rfcab_ready_d)
  );

  phc_btt_timer #(
      .WIDTH(PHC_T_RTW_W)
  ) u_rtw (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_col_rd),
      .phc_btt_timer_value(phc_btt_t_rtw),
      .phc_btt_timer_value_short(phc_btt_short_rtw_q),
      .phc_btt_timer_ready_d(phc_btt_rtw_ready_d)
  );

  // refresh to refresh and refresh to activate of other banks
  reg [PHC_BANK_W-1:0] phc_btt_last_refpb_q;
  wire [PHC_BANK_W-1:0] phc_btt_last_refpb_d = phc_btt_row_refpb ? phc_btt_row_bank :
      phc_btt_last_refpb_q;

  phc_btt_timer #(
      .WIDTH(PHC_T_RREFD_W)
  ) u_rrefd (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_timer_load(phc_btt_row_refpb),
      .phc_btt_timer_value(phc_btt_t_rrefd),
      .phc_btt_timer_value_short(phc_btt_short_rrefd_q),
      .phc_btt_timer_ready_d(phc_btt_rrefd_ready_d)
  );

  // activate to refresh of another bank
  // one timer follows the latest ACT and a second the latest ACT to any other bank, because tRRD_S
  // here need not cover the spacing of those two ACTs
  reg [PHC_BANK_W-1:0] phc_btt_last_act_q;
  wire [PHC_BANK_W-1:0] phc_btt_last_act_d = phc_btt_row_act ? phc_btt_row_bank :
      phc_btt_last_act_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_btt_last_refpb_q <= {PHC_BANK_W{1'b0}};
      phc_btt_last_act_q   <= {PHC_BANK_W{1'b0}};
    end else begin
      phc_btt_last_refpb_q <= phc_btt_last_refpb_d;
      phc_btt_last_act_q   <= phc_btt_last_act_d;
    end
  end

  wire [ACT_DEPTH-1:0] phc_btt_act_chain_ready_d;

  phc_btt_chain #(
      .WIDTH(PHC_T_RRDS_W),
      .DEPTH(ACT_DEPTH)
  ) u_act_pair (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_chain_load(phc_btt_row_act),
      .phc_btt_chain_shift(phc_btt_row_act & (phc_btt_row_bank != phc_btt_last_act_q)),
      .phc_btt_chain_value(phc_btt_t_rrds),
      .phc_btt_chain_value_short(phc_btt_short_rrds_q),
      .phc_btt_chain_ready_d(phc_btt_act_chain_ready_d)
  );

  assign phc_btt_act_last_ready_d  = phc_btt_act_chain_ready_d[0];
  assign phc_btt_act_other_ready_d = phc_btt_act_chain_ready_d[1];

  // the oldest of the last four ACTs gates the next ACT, and the third most recent gates an ACT that
  // follows one on the bus, which only the scheduler can mask
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FAW_DEPTH-1:0] phc_btt_faw_ready_d;
  /* verilator lint_on UNUSEDSIGNAL */

  phc_btt_chain #(
      .WIDTH(PHC_T_FAW_W),
      .DEPTH(FAW_DEPTH)
  ) u_faw (
      .clk(clk),
      .rst_n(rst_n),
      .phc_btt_chain_load(phc_btt_row_act),
      .phc_btt_chain_shift({(FAW_DEPTH - 1) {phc_btt_row_act}}),
      .phc_btt_chain_value(phc_btt_t_faw),
      .phc_btt_chain_value_short(phc_btt_short_faw_q),
      .phc_btt_chain_ready_d(phc_btt_faw_ready_d)
  );

  // power unit command of the next cycle
  // both schedulers put the power unit's registered go on the bus in the next cycle, so the
  // readiness registered now counts its MRS, PDX or SRX, and a command may follow one whose
  // parameter is 1 directly
  wire phc_btt_go_mrs = phc_fpu_row_valid & (phc_fpu_row_type == PHC_ROW_MRS);
  wire phc_btt_go_pdx = phc_fpu_row_valid & (phc_fpu_row_type == PHC_ROW_PDX);
  wire phc_btt_go_srx = phc_fpu_row_valid & (phc_fpu_row_type == PHC_ROW_SRX);
  wire phc_btt_go_exit = phc_btt_go_pdx | phc_btt_go_srx;
  wire phc_btt_go_wait = (phc_btt_go_mrs & ~phc_btt_one_mrd_q) |
      (phc_btt_go_pdx & ~phc_btt_one_xp_q) | (phc_btt_go_srx & ~phc_btt_one_xs_q);

  // readiness for the cycle after next
  wire phc_btt_normal_d = (phc_btt_power_d == PWR_NORMAL) | phc_btt_go_exit;
  wire phc_btt_gate_d = phc_btt_normal_d & phc_btt_any_ready_d & ~phc_btt_go_wait;
  wire phc_btt_refab_ready_d = phc_btt_gate_d & (&phc_btt_bank_idle_ready_d) &
      phc_btt_rfcab_ready_d;
  wire phc_btt_data_ready_d = phc_btt_rdpd_ready_d & phc_btt_wrpd_ready_d;

  reg [PHC_NUM_BANK-1:0] phc_btt_act_ok_d;
  reg [PHC_NUM_BANK-1:0] phc_btt_act_after_pre_ok_d;
  reg [PHC_NUM_BANK-1:0] phc_btt_pre_ok_d;
  reg [PHC_NUM_BANK-1:0] phc_btt_rd_ok_d;
  reg [PHC_NUM_BANK-1:0] phc_btt_wr_ok_d;
  reg [PHC_NUM_BANK-1:0] phc_btt_refpb_ok_d;
  reg [PHC_NUM_BANK-1:0] phc_btt_refreshing_d;
  reg phc_btt_other_ready;
  reg phc_btt_rrefd_ok;
  integer i;

  always @(*) begin
    for (i = 0; i < PHC_NUM_BANK; i = i + 1) begin
      phc_btt_rrefd_ok = phc_btt_rrefd_ready_d | (phc_btt_last_refpb_d == i[PHC_BANK_W-1:0]);
      phc_btt_other_ready = (phc_btt_last_act_d == i[PHC_BANK_W-1:0]) ? phc_btt_act_other_ready_d :
          phc_btt_act_last_ready_d;
      phc_btt_act_after_pre_ok_d[i] = phc_btt_gate_d & phc_btt_bank_act_timing_d[i] &
          phc_btt_group_act_ready_d[i] & phc_btt_faw_ready_d[3] & phc_btt_rfcab_ready_d &
          phc_btt_rrefd_ok;
      phc_btt_act_ok_d[i] = phc_btt_act_after_pre_ok_d[i] & phc_btt_bank_act_ready_d[i];
      phc_btt_pre_ok_d[i] = phc_btt_gate_d & phc_btt_bank_pre_ready_d[i];
      phc_btt_rd_ok_d[i] = phc_btt_gate_d & phc_btt_bank_rd_ready_d[i] &
          phc_btt_group_rd_ready_d[i/BANKS_PER_GROUP];
      phc_btt_wr_ok_d[i] = phc_btt_gate_d & phc_btt_bank_wr_ready_d[i] &
          phc_btt_group_wr_ready_d[i/BANKS_PER_GROUP] & phc_btt_rtw_ready_d;
      phc_btt_refpb_ok_d[i] = phc_btt_gate_d & phc_btt_bank_idle_ready_d[i] &
          phc_btt_rfcab_ready_d & phc_btt_rrefd_ok & phc_btt_other_ready;
      phc_btt_refreshing_d[i] = phc_btt_bank_rfcpb_busy_d[i] | ~phc_btt_rfcab_ready_d;
    end
  end

  // ready registers
  reg [PHC_NUM_BANK-1:0] phc_btt_act_ok_q;
  reg [PHC_NUM_BANK-1:0] phc_btt_act_after_pre_ok_q;
  reg [PHC_NUM_BANK-1:0] phc_btt_pre_ok_q;
  reg [PHC_NUM_BANK-1:0] phc_btt_rd_ok_q;
  reg [PHC_NUM_BANK-1:0] phc_btt_wr_ok_q;
  reg [PHC_NUM_BANK-1:0] phc_btt_refpb_ok_q;
  reg [PHC_NUM_BANK-1:0] phc_btt_bank_open_q;
  reg [PHC_NUM_BANK-1:0] phc_btt_refreshing_q;
  reg phc_btt_prea_ok_q;
  reg phc_btt_refab_ok_q;
  reg phc_btt_sre_ok_q;
  reg phc_btt_pde_ok_q;
  reg phc_btt_pdx_ok_q;
  reg phc_btt_srx_ok_q;
  reg phc_btt_faw_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_btt_act_ok_q <= {PHC_NUM_BANK{1'b1}};
      phc_btt_act_after_pre_ok_q <= {PHC_NUM_BANK{1'b1}};
      phc_btt_pre_ok_q <= {PHC_NUM_BANK{1'b0}};
      phc_btt_rd_ok_q <= {PHC_NUM_BANK{1'b0}};
      phc_btt_wr_ok_q <= {PHC_NUM_BANK{1'b0}};
      phc_btt_refpb_ok_q <= {PHC_NUM_BANK{1'b1}};
      phc_btt_bank_open_q <= {PHC_NUM_BANK{1'b0}};
      phc_btt_refreshing_q <= {PHC_NUM_BANK{1'b0}};
      phc_btt_prea_ok_q <= 1'b1;
      phc_btt_refab_ok_q <= 1'b1;
      phc_btt_sre_ok_q <= 1'b1;
      phc_btt_pde_ok_q <= 1'b1;
      phc_btt_pdx_ok_q <= 1'b0;
      phc_btt_srx_ok_q <= 1'b0;
      phc_btt_faw_next_q <= 1'b0;
    end else begin
      phc_btt_act_ok_q <= phc_btt_act_ok_d;
      phc_btt_act_after_pre_ok_q <= phc_btt_act_after_pre_ok_d;
      phc_btt_pre_ok_q <= phc_btt_pre_ok_d;
      phc_btt_rd_ok_q <= phc_btt_rd_ok_d;
      phc_btt_wr_ok_q <= phc_btt_wr_ok_d;
      phc_btt_refpb_ok_q <= phc_btt_refpb_ok_d;
      phc_btt_bank_open_q <= phc_btt_bank_open_d;
      phc_btt_refreshing_q <= phc_btt_refreshing_d;
      phc_btt_prea_ok_q <= phc_btt_gate_d & (&phc_btt_bank_prea_ready_d);
      phc_btt_refab_ok_q <= phc_btt_refab_ready_d;
      phc_btt_sre_ok_q <= phc_btt_refab_ready_d & phc_btt_data_ready_d;
      phc_btt_pde_ok_q <= phc_btt_gate_d & phc_btt_data_ready_d;
      phc_btt_pdx_ok_q <= (phc_btt_power_d == PWR_DOWN) & ~phc_btt_go_exit & phc_btt_exit_ready_d;
      phc_btt_srx_ok_q <= (phc_btt_power_d == PWR_SELF) & ~phc_btt_go_exit & phc_btt_exit_ready_d;
      phc_btt_faw_next_q <= ~phc_btt_faw_ready_d[2];
    end
  end

  assign phc_btt_act_ok = phc_btt_act_ok_q;
  assign phc_btt_pre_ok = phc_btt_pre_ok_q;
  assign phc_btt_rd_ok = phc_btt_rd_ok_q;
  assign phc_btt_wr_ok = phc_btt_wr_ok_q;
  assign phc_btt_refpb_ok = phc_btt_refpb_ok_q;
  assign phc_btt_prea_ok = phc_btt_prea_ok_q;
  assign phc_btt_refab_ok = phc_btt_refab_ok_q;
  assign phc_btt_mrs_ok = phc_btt_refab_ok_q;
  assign phc_btt_pde_ok = phc_btt_pde_ok_q;
  assign phc_btt_pdx_ok = phc_btt_pdx_ok_q;
  assign phc_btt_sre_ok = phc_btt_sre_ok_q;
  assign phc_btt_srx_ok = phc_btt_srx_ok_q;
  assign phc_btt_faw_next = phc_btt_faw_next_q;
  assign phc_btt_act_after_pre_ok = phc_btt_act_after_pre_ok_q;
  assign phc_btt_bank_open = phc_btt_bank_open_q;
  assign phc_btt_bank_refreshing = phc_btt_refreshing_q;

endmodule
