module phc_regs (
    clk,
    rst_n,
    phc_rst_live,
    phc_apb_psel,
    phc_apb_penable,
    phc_apb_pwrite,
    phc_apb_paddr,
    phc_apb_pwdata,
    phc_apb_pstrb,
    phc_apb_pprot,
    phc_apb_prdata,
    phc_apb_pready,
    phc_apb_pslverr,
    phc_regs_tbl,
    phc_regs_cfg,
    phc_regs_switch_req,
    phc_regs_switch_point,
    phc_fpu_switch_busy,
    phc_fpu_point,
    phc_fpu_state,
    phc_fpu_init_done,
    phc_fpu_pd,
    phc_fpu_sr,
    phc_ref_debt,
    phc_temp_hot,
    phc_rrp_orphan_pulse,
    phc_fe_decerr_pulse,
    phc_ref_cnt_refab,
    phc_ref_cnt_refpb,
    phc_ref_cnt_force,
    phc_ref_cnt_pullin,
    phc_ref_cnt_cont
);

  // shared constants, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "phc_defs.vh"
  `include "phc_table.vh"
  `include "phc_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire phc_rst_live;
  input wire phc_apb_psel;
  input wire phc_apb_penable;
  input wire phc_apb_pwrite;
  input wire [PHC_APB_ADDR_W-1:0] phc_apb_paddr;
  input wire [PHC_APB_DATA_W-1:0] phc_apb_pwdata;
  input wire [PHC_APB_STRB_W-1:0] phc_apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // protection attributes carry no meaning for this slave
  input wire [PHC_APB_PROT_W-1:0] phc_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [PHC_APB_DATA_W-1:0] phc_apb_prdata;
  output wire phc_apb_pready;
  output wire phc_apb_pslverr;
  output wire [PHC_NUM_POINT*PHC_TBL_W-1:0] phc_regs_tbl;
  output wire [PHC_CFG_W-1:0] phc_regs_cfg;
  output wire phc_regs_switch_req;
  output wire [PHC_POINT_W-1:0] phc_regs_switch_point;
  input wire phc_fpu_switch_busy;
  input wire [PHC_POINT_W-1:0] phc_fpu_point;
  input wire [PHC_FPU_STATE_W-1:0] phc_fpu_state;
  input wire phc_fpu_init_done;
  input wire phc_fpu_pd;
  input wire phc_fpu_sr;
  input wire [PHC_NUM_PC*PHC_DEBT_W-1:0] phc_ref_debt;
  input wire phc_temp_hot;
  input wire [PHC_NUM_PC-1:0] phc_rrp_orphan_pulse;
  input wire phc_fe_decerr_pulse;
  input wire [PHC_NUM_PC-1:0] phc_ref_cnt_refab;
  input wire [PHC_NUM_PC-1:0] phc_ref_cnt_refpb;
  input wire [PHC_NUM_PC-1:0] phc_ref_cnt_force;
  input wire [PHC_NUM_PC-1:0] phc_ref_cnt_pullin;
  input wire [PHC_NUM_PC-1:0] phc_ref_cnt_cont;

  localparam integer NUM_CNT = 5;
  localparam integer ERR_W = 4;
  localparam integer TBL_BLOCK_W = 2;
  localparam integer TBL_INDEX_W = 6;
  localparam integer RST_FIELD_W = 16;
  localparam integer TBL_FIELDS = PHC_TF_MR0;

  // table field layout by word index
  // these functions run only at elaboration, so simulation coverage cannot reach them
  /* verilator coverage_off */
  function integer phc_regs_field_lsb;
    input integer index;
    begin
      case (index)
        0: phc_regs_field_lsb = PHC_T_RL_LSB;
        1: phc_regs_field_lsb = PHC_T_WL_LSB;
        2: phc_regs_field_lsb = PHC_T_RCDRD_LSB;
        3: phc_regs_field_lsb = PHC_T_RCDWR_LSB;
        4: phc_regs_field_lsb = PHC_T_RP_LSB;
        5: phc_regs_field_lsb = PHC_T_RAS_LSB;
        6: phc_regs_field_lsb = PHC_T_RC_LSB;
        7: phc_regs_field_lsb = PHC_T_RTP_LSB;
        8: phc_regs_field_lsb = PHC_T_WR_LSB;
        9: phc_regs_field_lsb = PHC_T_RRDS_LSB;
        10: phc_regs_field_lsb = PHC_T_RRDL_LSB;
        11: phc_regs_field_lsb = PHC_T_FAW_LSB;
        12: phc_regs_field_lsb = PHC_T_CCDS_LSB;
        13: phc_regs_field_lsb = PHC_T_CCDL_LSB;
        14: phc_regs_field_lsb = PHC_T_WTRS_LSB;
        15: phc_regs_field_lsb = PHC_T_WTRL_LSB;
        16: phc_regs_field_lsb = PHC_T_RTW_LSB;
        17: phc_regs_field_lsb = PHC_T_RFCAB_LSB;
        18: phc_regs_field_lsb = PHC_T_RFCPB_LSB;
        19: phc_regs_field_lsb = PHC_T_RREFD_LSB;
        20: phc_regs_field_lsb = PHC_T_MRD_LSB;
        21: phc_regs_field_lsb = PHC_T_XP_LSB;
        22: phc_regs_field_lsb = PHC_T_XS_LSB;
        23: phc_regs_field_lsb = PHC_T_CKESR_LSB;
        24: phc_regs_field_lsb = PHC_T_PD_LSB;
        25: phc_regs_field_lsb = PHC_T_REFIAB_LSB;
        26: phc_regs_field_lsb = PHC_T_REFIPB_LSB;
        27: phc_regs_field_lsb = PHC_T_REFWAIT_LSB;
        default: phc_regs_field_lsb = PHC_T_MR_LSB + 8 * (index - PHC_TF_MR0);
      endcase
    end
  endfunction

  function integer phc_regs_field_w;
    input integer index;
    begin
      case (index)
        0: phc_regs_field_w = PHC_T_RL_W;
        1: phc_regs_field_w = PHC_T_WL_W;
        2: phc_regs_field_w = PHC_T_RCDRD_W;
        3: phc_regs_field_w = PHC_T_RCDWR_W;
        4: phc_regs_field_w = PHC_T_RP_W;
        5: phc_regs_field_w = PHC_T_RAS_W;
        6: phc_regs_field_w = PHC_T_RC_W;
        7: phc_regs_field_w = PHC_T_RTP_W;
        8: phc_regs_field_w = PHC_T_WR_W;
        9: phc_regs_field_w = PHC_T_RRDS_W;
        10: phc_regs_field_w = PHC_T_RRDL_W;
        11: phc_regs_field_w = PHC_T_FAW_W;
        12: phc_regs_field_w = PHC_T_CCDS_W;
        13: phc_regs_field_w = PHC_T_CCDL_W;
        14: phc_regs_field_w = PHC_T_WTRS_W;
        15: phc_regs_field_w = PHC_T_WTRL_W;
        16: phc_regs_field_w = PHC_T_RTW_W;
        17: phc_regs_field_w = PHC_T_RFCAB_W;
        18: phc_regs_field_w = PHC_T_RFCPB_W;
        19: phc_regs_field_w = PHC_T_RREFD_W;
        20: phc_regs_field_w = PHC_T_MRD_W;
        21: phc_regs_field_w = PHC_T_XP_W;
        22: phc_regs_field_w = PHC_T_XS_W;
        23: phc_regs_field_w = PHC_T_CKESR_W;
        24: phc_regs_field_w = PHC_T_PD_W;
        25: phc_regs_field_w = PHC_T_REFIAB_W;
        26: phc_regs_field_w = PHC_T_REFIPB_W;
        27: phc_regs_field_w = PHC_T_REFWAIT_W;
        default: phc_regs_field_w = 8;
      endcase
    end
  endfunction
  /* verilator coverage_on */

  // access decode, no transfer completes in reset
  wire phc_regs_access = phc_apb_psel && phc_apb_penable && phc_rst_live;
  wire phc_regs_write = phc_regs_access && phc_apb_pwrite;
  wire [PHC_APB_ADDR_W-1:0] phc_regs_addr = phc_apb_paddr;
  wire [PHC_APB_DATA_W-1:0] phc_regs_wdata = phc_apb_pwdata;
  wire [PHC_APB_STRB_W-1:0] phc_regs_strb = phc_apb_pstrb;

  // byte-lane write mask
  wire [PHC_APB_DATA_W-1:0] phc_regs_lanes = {
    {8{phc_regs_strb[3]}}, {8{phc_regs_strb[2]}}, {8{phc_regs_strb[1]}}, {8{phc_regs_strb[0]}}
  };
  /* verilator lint_off UNUSEDSIGNAL */
  // bits [31:26] belong to no writable field
  wire [PHC_APB_DATA_W-1:0] phc_regs_keep = ~phc_regs_lanes;
  wire [PHC_APB_DATA_W-1:0] phc_regs_set = phc_regs_lanes & phc_regs_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  wire phc_regs_aligned = (phc_regs_addr[1:0] == 2'b00);
  wire [TBL_BLOCK_W-1:0] phc_regs_tbl_block = phc_regs_addr[9:8];
  wire [TBL_INDEX_W-1:0] phc_regs_tbl_index = phc_regs_addr[7:2];
  wire phc_regs_tbl_hit = phc_regs_aligned && (phc_regs_addr[11:10] == 2'b00) &&
      (phc_regs_tbl_block != 2'd0) && (phc_regs_tbl_index < PHC_R_TBL_WORDS[TBL_INDEX_W-1:0]);
  wire [PHC_POINT_W-1:0] phc_regs_tbl_point = phc_regs_tbl_block - 2'd1;
  wire phc_regs_cnt_hit = phc_regs_aligned && (phc_regs_addr[11:8] == PHC_R_CNT_BASE[11:8]) &&
      (phc_regs_addr[7:5] < PHC_NUM_PC[2:0]) && (phc_regs_addr[4:2] < NUM_CNT[2:0]);

  reg phc_regs_fixed_hit;
  always @(*) begin
    case (phc_regs_addr)
      PHC_R_ID, PHC_R_CTRL, PHC_R_STATUS, PHC_R_ERR, PHC_R_DEBT, PHC_R_MAP, PHC_R_HASH_PC,
      PHC_R_HASH_BG0, PHC_R_HASH_BG1, PHC_R_HASH_BA0, PHC_R_HASH_BA1, PHC_R_REF_CTRL,
      PHC_R_REF_CONT, PHC_R_SCH_WM, PHC_R_SCH_AGE, PHC_R_PD, PHC_R_INIT, PHC_R_CNT_CTRL:
      phc_regs_fixed_hit = 1'b1;
      default: phc_regs_fixed_hit = 1'b0;
    endcase
  end

  wire phc_regs_mapped = phc_regs_fixed_hit || phc_regs_tbl_hit || phc_regs_cnt_hit;

  // switch start
  reg [PHC_POINT_W-1:0] phc_regs_target_q;
  reg phc_regs_switch_req_q;
  reg [PHC_POINT_W-1:0] phc_regs_switch_point_q;

  wire phc_regs_ctrl_write = phc_regs_write && (phc_regs_addr == PHC_R_CTRL);
  wire [PHC_POINT_W-1:0] phc_regs_ctrl_target = phc_regs_strb[0] ? phc_regs_wdata[1:0] :
      phc_regs_target_q;
  wire phc_regs_ctrl_start = phc_regs_ctrl_write && phc_regs_strb[1] && phc_regs_wdata[8];

  // the request register covers the cycle before the unit reports busy
  wire phc_regs_switch_blocked = phc_fpu_switch_busy || phc_regs_switch_req_q ||
      !phc_fpu_init_done || (phc_regs_ctrl_target == 2'd3);
  wire phc_regs_start_error = phc_regs_ctrl_start && phc_regs_switch_blocked;
  wire phc_regs_error = phc_regs_access && (!phc_regs_mapped || phc_regs_start_error);
  wire phc_regs_wr_ok = phc_regs_write && !phc_regs_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_regs_target_q <= {PHC_POINT_W{1'b0}};
      phc_regs_switch_req_q <= 1'b0;
      phc_regs_switch_point_q <= {PHC_POINT_W{1'b0}};
    end else begin
      phc_regs_switch_req_q <= 1'b0;
      if (phc_regs_ctrl_write && !phc_regs_start_error) begin
        phc_regs_target_q <= phc_regs_ctrl_target;
        if (phc_regs_ctrl_start) begin
          phc_regs_switch_req_q   <= 1'b1;
          phc_regs_switch_point_q <= phc_regs_ctrl_target;
        end
      end
    end
  end

  assign phc_regs_switch_req   = phc_regs_switch_req_q;
  assign phc_regs_switch_point = phc_regs_switch_point_q;

  // configuration registers
  reg phc_regs_map_mode_q;
  reg [PHC_ROW_W-1:0] phc_regs_hash_q[0:PHC_NUM_HASH-1];
  reg [PHC_C_REF_MODE_W-1:0] phc_regs_ref_mode_q;
  reg phc_regs_ref_order_q;
  reg [PHC_C_REF_POST_W-1:0] phc_regs_ref_post_q;
  reg [PHC_C_REF_PULL_W-1:0] phc_regs_ref_pull_q;
  reg phc_regs_cont_en_q;
  reg [PHC_C_CONT_ON_W-1:0] phc_regs_cont_on_q;
  reg [PHC_C_CONT_OFF_W-1:0] phc_regs_cont_off_q;
  reg [PHC_C_WM_HIGH_W-1:0] phc_regs_wm_high_q;
  reg [PHC_C_WM_LOW_W-1:0] phc_regs_wm_low_q;
  reg [PHC_C_MIN_BATCH_W-1:0] phc_regs_min_batch_q;
  reg [PHC_C_AGE_CAP_W-1:0] phc_regs_age_cap_q;
  reg phc_regs_pd_en_q;
  reg [PHC_C_PD_IDLE_W-1:0] phc_regs_pd_idle_q;
  reg [PHC_C_RESET_HOLD_W-1:0] phc_regs_reset_hold_q;

  wire [PHC_APB_DATA_W-1:0] phc_regs_map_word = {31'd0, phc_regs_map_mode_q};
  wire [PHC_APB_DATA_W-1:0] phc_regs_ref_ctrl_word = {
    15'd0,
    phc_regs_cont_en_q,
    phc_regs_ref_pull_q,
    phc_regs_ref_post_q,
    3'd0,
    phc_regs_ref_order_q,
    2'd0,
    phc_regs_ref_mode_q
  };
  wire [PHC_APB_DATA_W-1:0] phc_regs_ref_cont_word = {
    19'd0, phc_regs_cont_off_q, 3'd0, phc_regs_cont_on_q
  };
  wire [PHC_APB_DATA_W-1:0] phc_regs_sch_wm_word = {
    10'd0, phc_regs_min_batch_q, 2'd0, phc_regs_wm_low_q, 2'd0, phc_regs_wm_high_q
  };
  wire [PHC_APB_DATA_W-1:0] phc_regs_sch_age_word = {20'd0, phc_regs_age_cap_q};
  wire [PHC_APB_DATA_W-1:0] phc_regs_pd_word = {6'd0, phc_regs_pd_idle_q, 15'd0, phc_regs_pd_en_q};
  wire [PHC_APB_DATA_W-1:0] phc_regs_init_word = {12'd0, phc_regs_reset_hold_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_regs_map_mode_q <= PHC_CFG_RST_MAP_MODE;
      phc_regs_ref_mode_q <= PHC_CFG_RST_REF_MODE;
      phc_regs_ref_order_q <= PHC_CFG_RST_REF_ORDER;
      phc_regs_ref_post_q <= PHC_CFG_RST_REF_POST;
      phc_regs_ref_pull_q <= PHC_CFG_RST_REF_PULL;
      phc_regs_cont_en_q <= PHC_CFG_RST_CONT_EN;
      phc_regs_cont_on_q <= PHC_CFG_RST_CONT_ON;
      phc_regs_cont_off_q <= PHC_CFG_RST_CONT_OFF;
      phc_regs_wm_high_q <= PHC_CFG_RST_WM_HIGH;
      phc_regs_wm_low_q <= PHC_CFG_RST_WM_LOW;
      phc_regs_min_batch_q <= PHC_CFG_RST_MIN_BATCH;
      phc_regs_age_cap_q <= PHC_CFG_RST_AGE_CAP;
      phc_regs_pd_en_q <= PHC_CFG_RST_PD_EN;
      phc_regs_pd_idle_q <= PHC_CFG_RST_PD_IDLE;
      phc_regs_reset_hold_q <= PHC_CFG_RST_RESET_HOLD;
    end else if (phc_regs_wr_ok) begin
      case (phc_regs_addr)
        PHC_R_MAP:
        phc_regs_map_mode_q <= (phc_regs_map_mode_q & phc_regs_keep[0]) | phc_regs_set[0];
        PHC_R_REF_CTRL: begin
          phc_regs_ref_mode_q <= (phc_regs_ref_mode_q & phc_regs_keep[1:0]) | phc_regs_set[1:0];
          phc_regs_ref_order_q <= (phc_regs_ref_order_q & phc_regs_keep[4]) | phc_regs_set[4];
          phc_regs_ref_post_q <= (phc_regs_ref_post_q & phc_regs_keep[11:8]) | phc_regs_set[11:8];
          phc_regs_ref_pull_q <= (phc_regs_ref_pull_q & phc_regs_keep[15:12]) | phc_regs_set[15:12];
          phc_regs_cont_en_q <= (phc_regs_cont_en_q & phc_regs_keep[16]) | phc_regs_set[16];
        end
        PHC_R_REF_CONT: begin
          phc_regs_cont_on_q  <= (phc_regs_cont_on_q & phc_regs_keep[4:0]) | phc_regs_set[4:0];
          phc_regs_cont_off_q <= (phc_regs_cont_off_q & phc_regs_keep[12:8]) | phc_regs_set[12:8];
        end
        PHC_R_SCH_WM: begin
          phc_regs_wm_high_q <= (phc_regs_wm_high_q & phc_regs_keep[5:0]) | phc_regs_set[5:0];
          phc_regs_wm_low_q <= (phc_regs_wm_low_q & phc_regs_keep[13:8]) | phc_regs_set[13:8];
          phc_regs_min_batch_q <= (phc_regs_min_batch_q & phc_regs_keep[21:16]) | phc_regs_set[21:16];
        end
        PHC_R_SCH_AGE:
        phc_regs_age_cap_q <= (phc_regs_age_cap_q & phc_regs_keep[11:0]) | phc_regs_set[11:0];
        PHC_R_PD: begin
          phc_regs_pd_en_q   <= (phc_regs_pd_en_q & phc_regs_keep[0]) | phc_regs_set[0];
          phc_regs_pd_idle_q <= (phc_regs_pd_idle_q & phc_regs_keep[25:16]) | phc_regs_set[25:16];
        end
        PHC_R_INIT:
        phc_regs_reset_hold_q <= (phc_regs_reset_hold_q & phc_regs_keep[19:0]) | phc_regs_set[19:0];
        default: ;
      endcase
    end
  end

  // hash masks, reset to zero
  genvar h;
  generate
    for (h = 0; h < PHC_NUM_HASH; h = h + 1) begin : gen_hash
      wire [PHC_APB_ADDR_W-1:0] phc_regs_hash_addr =
          PHC_R_HASH_PC + PHC_R_HASH_STRIDE * h[PHC_APB_ADDR_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phc_regs_hash_q[h] <= {PHC_ROW_W{1'b0}};
        end else if (phc_regs_wr_ok && (phc_regs_addr == phc_regs_hash_addr)) begin
          phc_regs_hash_q[h] <= (phc_regs_hash_q[h] & phc_regs_keep[PHC_ROW_W-1:0]) |
              phc_regs_set[PHC_ROW_W-1:0];
        end
      end

      assign phc_regs_cfg[PHC_C_HASH_LSB+PHC_ROW_W*h+:PHC_ROW_W] = phc_regs_hash_q[h];
    end
  endgenerate

  // configuration bus
  assign phc_regs_cfg[PHC_C_MAP_MODE_LSB+:PHC_C_MAP_MODE_W] = phc_regs_map_mode_q;
  assign phc_regs_cfg[PHC_C_REF_MODE_LSB+:PHC_C_REF_MODE_W] = phc_regs_ref_mode_q;
  assign phc_regs_cfg[PHC_C_REF_ORDER_LSB+:PHC_C_REF_ORDER_W] = phc_regs_ref_order_q;
  assign phc_regs_cfg[PHC_C_REF_POST_LSB+:PHC_C_REF_POST_W] = phc_regs_ref_post_q;
  assign phc_regs_cfg[PHC_C_REF_PULL_LSB+:PHC_C_REF_PULL_W] = phc_regs_ref_pull_q;
  assign phc_regs_cfg[PHC_C_CONT_EN_LSB+:PHC_C_CONT_EN_W] = phc_regs_cont_en_q;
  assign phc_regs_cfg[PHC_C_CONT_ON_LSB+:PHC_C_CONT_ON_W] = phc_regs_cont_on_q;
  assign phc_regs_cfg[PHC_C_CONT_OFF_LSB+:PHC_C_CONT_OFF_W] = phc_regs_cont_off_q;
  assign phc_regs_cfg[PHC_C_WM_HIGH_LSB+:PHC_C_WM_HIGH_W] = phc_regs_wm_high_q;
  assign phc_regs_cfg[PHC_C_WM_LOW_LSB+:PHC_C_WM_LOW_W] = phc_regs_wm_low_q;
  assign phc_regs_cfg[PHC_C_MIN_BATCH_LSB+:PHC_C_MIN_BATCH_W] = phc_regs_min_batch_q;
  assign phc_regs_cfg[PHC_C_AGE_CAP_LSB+:PHC_C_AGE_CAP_W] = phc_regs_age_cap_q;
  assign phc_regs_cfg[PHC_C_PD_EN_LSB+:PHC_C_PD_EN_W] = phc_regs_pd_en_q;
  assign phc_regs_cfg[PHC_C_PD_IDLE_LSB+:PHC_C_PD_IDLE_W] = phc_regs_pd_idle_q;
  assign phc_regs_cfg[PHC_C_RESET_HOLD_LSB+:PHC_C_RESET_HOLD_W] = phc_regs_reset_hold_q;

  // timing tables, one register per field
  wire [PHC_APB_DATA_W-1:0] phc_regs_tbl_word[0:PHC_NUM_POINT*PHC_R_TBL_BLOCK_WORDS-1];

  genvar p;
  genvar f;
  generate
    for (p = 0; p < PHC_NUM_POINT; p = p + 1) begin : gen_point
      for (f = 0; f < PHC_R_TBL_BLOCK_WORDS; f = f + 1) begin : gen_field
        if (f < PHC_R_TBL_WORDS) begin : gen_used
          localparam integer FIELD_LSB = phc_regs_field_lsb(f);
          localparam integer FIELD_W = phc_regs_field_w(f);
          localparam [PHC_APB_ADDR_W-1:0] FIELD_ADDR =
              PHC_R_TBL_BASE + PHC_R_TBL_STRIDE * p + 4 * f;
          localparam [TBL_FIELDS*RST_FIELD_W-1:0] POINT_RST = (p == 0) ? PHC_TBL_RST_P0 :
              (p == 1) ? PHC_TBL_RST_P1 : PHC_TBL_RST_P2;

          // mode-register values have no reset table entry and start at zero
          localparam [PHC_R_TBL_WORDS*RST_FIELD_W-1:0] POINT_RST_ALL = {
            {(PHC_R_TBL_WORDS - TBL_FIELDS) * RST_FIELD_W{1'b0}}, POINT_RST
          };
          localparam [RST_FIELD_W-1:0] FIELD_RST = POINT_RST_ALL[RST_FIELD_W*f+:RST_FIELD_W];

          reg [FIELD_W-1:0] phc_regs_field_q;
          wire [PHC_APB_DATA_W-1:0] phc_regs_field_word = {
            {(PHC_APB_DATA_W - FIELD_W) {1'b0}}, phc_regs_field_q
          };

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              phc_regs_field_q <= FIELD_RST[FIELD_W-1:0];
            end else if (phc_regs_wr_ok && (phc_regs_addr == FIELD_ADDR)) begin
              phc_regs_field_q <= (phc_regs_field_q & phc_regs_keep[FIELD_W-1:0]) |
                  phc_regs_set[FIELD_W-1:0];
            end
          end

          assign phc_regs_tbl[p*PHC_TBL_W+FIELD_LSB+:FIELD_W] = phc_regs_field_q;
          assign phc_regs_tbl_word[PHC_R_TBL_BLOCK_WORDS*p+f] = phc_regs_field_word;
        end else begin : gen_unused
          assign phc_regs_tbl_word[PHC_R_TBL_BLOCK_WORDS*p+f] = 32'd0;
        end
      end
    end
  endgenerate

  // sticky errors, set wins over clear
  reg [ERR_W-1:0] phc_regs_err_q;
  wire [ERR_W-1:0] phc_regs_err_set = {
    phc_regs_error, phc_fe_decerr_pulse, phc_rrp_orphan_pulse[1], phc_rrp_orphan_pulse[0]
  };
  wire [ERR_W-1:0] phc_regs_err_clear = (phc_regs_wr_ok && (phc_regs_addr == PHC_R_ERR) &&
      phc_regs_strb[0]) ? phc_regs_wdata[ERR_W-1:0] : {ERR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_regs_err_q <= {ERR_W{1'b0}};
    end else begin
      phc_regs_err_q <= (phc_regs_err_q & ~phc_regs_err_clear) | phc_regs_err_set;
    end
  end

  // refresh counters
  wire phc_regs_cnt_clear = phc_regs_wr_ok && (phc_regs_addr == PHC_R_CNT_CTRL) &&
      phc_regs_strb[0] && phc_regs_wdata[0];
  wire [PHC_APB_DATA_W-1:0] phc_regs_cnt_word[0:PHC_NUM_PC*PHC_R_CNT_BLOCK_WORDS-1];

  genvar c;
  genvar k;
  generate
    for (c = 0; c < PHC_NUM_PC; c = c + 1) begin : gen_cnt_pc
      wire [NUM_CNT-1:0] phc_regs_cnt_event = {
        phc_ref_cnt_cont[c],
        phc_ref_cnt_pullin[c],
        phc_ref_cnt_force[c],
        phc_ref_cnt_refpb[c],
        phc_ref_cnt_refab[c]
      };

      for (k = 0; k < PHC_R_CNT_BLOCK_WORDS; k = k + 1) begin : gen_cnt
        if (k < NUM_CNT) begin : gen_used
          reg [PHC_APB_DATA_W-1:0] phc_regs_cnt_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              phc_regs_cnt_q <= 32'd0;
            end else if (phc_regs_cnt_clear) begin
              phc_regs_cnt_q <= 32'd0;
            end else if (phc_regs_cnt_event[k]) begin
              phc_regs_cnt_q <= phc_regs_cnt_q + 32'd1;
            end
          end

          assign phc_regs_cnt_word[PHC_R_CNT_BLOCK_WORDS*c+k] = phc_regs_cnt_q;
        end else begin : gen_unused
          assign phc_regs_cnt_word[PHC_R_CNT_BLOCK_WORDS*c+k] = 32'd0;
        end
      end
    end
  endgenerate

  // read data
  wire [PHC_APB_DATA_W-1:0] phc_regs_status_word = {
    20'd0,
    phc_fpu_state,
    1'b0,
    phc_temp_hot,
    phc_fpu_sr,
    phc_fpu_pd,
    phc_fpu_switch_busy,
    phc_fpu_init_done,
    phc_fpu_point
  };
  wire [PHC_APB_DATA_W-1:0] phc_regs_debt_word = {
    19'd0, phc_ref_debt[PHC_DEBT_W+:PHC_DEBT_W], 3'd0, phc_ref_debt[0+:PHC_DEBT_W]
  };

  reg [PHC_APB_DATA_W-1:0] phc_regs_rdata;
  always @(*) begin
    phc_regs_rdata = 32'd0;
    if (phc_regs_tbl_hit) begin
      phc_regs_rdata = phc_regs_tbl_word[{phc_regs_tbl_point, phc_regs_tbl_index}];
    end else if (phc_regs_cnt_hit) begin
      phc_regs_rdata = phc_regs_cnt_word[phc_regs_addr[5:2]];
    end else begin
      case (phc_regs_addr)
        PHC_R_ID: phc_regs_rdata = PHC_ID_VALUE;
        PHC_R_CTRL: phc_regs_rdata = {30'd0, phc_regs_target_q};
        PHC_R_STATUS: phc_regs_rdata = phc_regs_status_word;
        PHC_R_ERR: phc_regs_rdata = {28'd0, phc_regs_err_q};
        PHC_R_DEBT: phc_regs_rdata = phc_regs_debt_word;
        PHC_R_MAP: phc_regs_rdata = phc_regs_map_word;
        PHC_R_HASH_PC: phc_regs_rdata = {17'd0, phc_regs_hash_q[PHC_H_PC]};
        PHC_R_HASH_BG0: phc_regs_rdata = {17'd0, phc_regs_hash_q[PHC_H_BG0]};
        PHC_R_HASH_BG1: phc_regs_rdata = {17'd0, phc_regs_hash_q[PHC_H_BG1]};
        PHC_R_HASH_BA0: phc_regs_rdata = {17'd0, phc_regs_hash_q[PHC_H_BA0]};
        PHC_R_HASH_BA1: phc_regs_rdata = {17'd0, phc_regs_hash_q[PHC_H_BA1]};
        PHC_R_REF_CTRL: phc_regs_rdata = phc_regs_ref_ctrl_word;
        PHC_R_REF_CONT: phc_regs_rdata = phc_regs_ref_cont_word;
        PHC_R_SCH_WM: phc_regs_rdata = phc_regs_sch_wm_word;
        PHC_R_SCH_AGE: phc_regs_rdata = phc_regs_sch_age_word;
        PHC_R_PD: phc_regs_rdata = phc_regs_pd_word;
        PHC_R_INIT: phc_regs_rdata = phc_regs_init_word;
        default: phc_regs_rdata = 32'd0;
      endcase
    end
  end

  // zero-wait response
  assign phc_apb_pready = phc_regs_access;
  assign phc_apb_pslverr = phc_regs_error;
  assign phc_apb_prdata = (phc_regs_access && !phc_apb_pwrite && !phc_regs_error) ?
      phc_regs_rdata : 32'd0;

endmodule
