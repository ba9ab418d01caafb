module phc_btt_tb;

  `include "phc_defs.vh"
  `include "phc_table.vh"
  `include "phc_regmap.vh"

  localparam longint NEVER = -1000000;
  localparam int NUM_FIELDS = 28;

  // command kinds used by the checks and the stimulus
  typedef enum int {
    K_ACT,
    K_PRE,
    K_RD,
    K_WR,
    K_REFPB,
    K_PREA,
    K_REFAB,
    K_MRS,
    K_PDE,
    K_PDX,
    K_SRE,
    K_SRX
  } kind_e;

  // reference model written from the timing rules, in absolute bus cycles
  class btt_model;
    longint t[NUM_FIELDS];
    bit open[16];
    bit pend[16];
    int row[16];
    longint tp[16];
    longint t_act[16];
    longint t_pre[16];
    longint t_rd[16];
    longint t_wr[16];
    longint t_refpb[16];
    longint act_hist[4];
    longint t_refab, t_mrs, t_pdx, t_srx, t_pde, t_sre;
    int power;

    function void clear();
      for (int b = 0; b < 16; b++) begin
        open[b] = 0;
        pend[b] = 0;
        row[b] = 0;
        tp[b] = NEVER;
        t_act[b] = NEVER;
        t_pre[b] = NEVER;
        t_rd[b] = NEVER;
        t_wr[b] = NEVER;
        t_refpb[b] = NEVER;
      end
      for (int i = 0; i < 4; i++) act_hist[i] = NEVER;
      t_refab = NEVER;
      t_mrs   = NEVER;
      t_pdx   = NEVER;
      t_srx   = NEVER;
      t_pde   = NEVER;
      t_sre   = NEVER;
      power   = 0;
    endfunction

    function void set_table(int f[NUM_FIELDS]);
      foreach (f[i]) t[i] = longint'(f[i]);
    endfunction

    function longint wrrec();
      return t[PHC_TF_WL] + 2 + t[PHC_TF_WR];
    endfunction

    static function bit same_bg(int a, int b);
      return (a / 4) == (b / 4);
    endfunction

    // auto-precharge takes effect at its own cycle
    function void advance(longint c);
      for (int b = 0; b < 16; b++) begin
        if (pend[b] && tp[b] <= c) begin
          pend[b]  = 0;
          open[b]  = 0;
          t_pre[b] = tp[b];
        end
      end
    endfunction

    function bit gate(longint c);
      return power == 0 && c >= t_mrs + t[PHC_TF_MRD] && c >= t_pdx + t[PHC_TF_XP] &&
          c >= t_srx + t[PHC_TF_XS];
    endfunction

    function bit closed_idle(int b, longint c);
      return !open[b] && c >= t_pre[b] + t[PHC_TF_RP] && c >= t_refpb[b] + t[PHC_TF_RFCPB];
    endfunction

    function bit pre_timing(int b, longint c);
      return c >= t_act[b] + t[PHC_TF_RAS] && c >= t_rd[b] + t[PHC_TF_RTP] &&
          c >= t_wr[b] + wrrec();
    endfunction

    function bit data_done(longint c);
      for (int b = 0; b < 16; b++) begin
        if (c < t_rd[b] + t[PHC_TF_RL] + 2) return 0;
        if (c < t_wr[b] + wrrec()) return 0;
      end
      return 1;
    endfunction

    // every ACT rule except the bank's own state and tRP
    function bit act_rules(int b, longint c);
      if (!gate(c) || c < t_refpb[b] + t[PHC_TF_RFCPB]) return 0;
      if (c < t_act[b] + t[PHC_TF_RC] || c < t_refab + t[PHC_TF_RFCAB]) return 0;
      if (c < act_hist[3] + t[PHC_TF_FAW]) return 0;
      for (int o = 0; o < 16; o++) begin
        if (o == b) continue;
        if (c < t_refpb[o] + t[PHC_TF_RREFD]) return 0;
        if (c < t_act[o] + (same_bg(o, b) ? t[PHC_TF_RRDL] : t[PHC_TF_RRDS])) return 0;
      end
      return 1;
    endfunction

    // an ACT in cycle c would be the fifth of five inside tFAW if another ACT came just before it
    function bit faw_next(longint c);
      return c < act_hist[2] + t[PHC_TF_FAW];
    endfunction

    function bit legal(kind_e k, int b, longint c);
      case (k)
        K_ACT:   return closed_idle(b, c) && act_rules(b, c);
        K_PRE:   return gate(c) && open[b] && !pend[b] && pre_timing(b, c);
        K_RD: begin
          if (!gate(c) || !open[b] || pend[b] || c < t_act[b] + t[PHC_TF_RCDRD]) return 0;
          for (int o = 0; o < 16; o++) begin
            if (c < t_rd[o] + (same_bg(o, b) ? t[PHC_TF_CCDL] : t[PHC_TF_CCDS])) return 0;
            if (c < t_wr[o] + t[PHC_TF_WL] + 2 + (same_bg(o, b) ? t[PHC_TF_WTRL] : t[PHC_TF_WTRS]))
              return 0;
          end
          return 1;
        end
        K_WR: begin
          if (!gate(c) || !open[b] || pend[b] || c < t_act[b] + t[PHC_TF_RCDWR]) return 0;
          for (int o = 0; o < 16; o++) begin
            if (c < t_wr[o] + (same_bg(o, b) ? t[PHC_TF_CCDL] : t[PHC_TF_CCDS])) return 0;
            if (c < t_rd[o] + t[PHC_TF_RTW]) return 0;
          end
          return 1;
        end
        K_REFPB: begin
          if (!gate(c) || !closed_idle(b, c) || c < t_refab + t[PHC_TF_RFCAB]) return 0;
          for (int o = 0; o < 16; o++) begin
            if (o == b) continue;
            if (c < t_refpb[o] + t[PHC_TF_RREFD]) return 0;
            if (c < t_act[o] + t[PHC_TF_RRDS]) return 0;
          end
          return 1;
        end
        K_PREA: begin
          if (!gate(c)) return 0;
          for (int o = 0; o < 16; o++) begin
            if (open[o] && (pend[o] || !pre_timing(o, c))) return 0;
          end
          return 1;
        end
        K_REFAB, K_MRS: begin
          if (!gate(c) || c < t_refab + t[PHC_TF_RFCAB]) return 0;
          for (int o = 0; o < 16; o++) if (!closed_idle(o, c)) return 0;
          return 1;
        end
        K_SRE:   return legal(K_REFAB, 0, c) && data_done(c);
        K_PDE:   return gate(c) && data_done(c);
        K_PDX:   return power == 1 && c >= t_pde + t[PHC_TF_PD];
        K_SRX:   return power == 2 && c >= t_sre + t[PHC_TF_CKESR];
        default: return 0;
      endcase
    endfunction

    function bit refreshing(int b, longint c);
      return c < t_refpb[b] + t[PHC_TF_RFCPB] || c < t_refab + t[PHC_TF_RFCAB];
    endfunction

    function void apply_row(kind_e k, int b, int r, longint c);
      case (k)
        K_ACT: begin
          open[b]  = 1;
          row[b]   = r;
          t_act[b] = c;
          for (int i = 3; i > 0; i--) act_hist[i] = act_hist[i-1];
          act_hist[0] = c;
        end
        K_PRE: begin
          open[b]  = 0;
          t_pre[b] = c;
        end
        K_PREA: begin
          for (int o = 0; o < 16; o++) begin
            open[o]  = 0;
            t_pre[o] = c;
          end
        end
        K_REFPB: t_refpb[b] = c;
        K_REFAB: t_refab = c;
        K_MRS:   t_mrs = c;
        K_PDE: begin
          power = 1;
          t_pde = c;
        end
        K_PDX: begin
          power = 0;
          t_pdx = c;
        end
        K_SRE: begin
          power = 2;
          t_sre = c;
        end
        K_SRX: begin
          power = 0;
          t_srx = c;
        end
        default: ;
      endcase
    endfunction

    function void apply_col(bit write, bit auto_pre, int b, longint c);
      if (write) t_wr[b] = c;
      else t_rd[b] = c;
      if (auto_pre) begin
        pend[b] = 1;
        // the internal precharge waits for every precharge rule of the bank
        tp[b]   = t_act[b] + t[PHC_TF_RAS];
        if (t_rd[b] + t[PHC_TF_RTP] > tp[b]) tp[b] = t_rd[b] + t[PHC_TF_RTP];
        if (t_wr[b] + wrrec() > tp[b]) tp[b] = t_wr[b] + wrrec();
      end
    endfunction
  endclass

  // dut
  logic clk;
  logic rst_n;
  logic [PHC_TBL_W-1:0] phc_fpu_tbl;
  logic phc_fpu_row_valid;
  logic [3:0] phc_fpu_row_type;
  logic phc_phy_row_valid;
  logic [3:0] phc_phy_row_type;
  logic [1:0] phc_phy_row_bg;
  logic [1:0] phc_phy_row_ba;
  logic [14:0] phc_phy_row_addr;
  logic phc_phy_col_valid;
  logic [1:0] phc_phy_col_type;
  logic [1:0] phc_phy_col_bg;
  logic [1:0] phc_phy_col_ba;
  logic [15:0] phc_btt_act_ok;
  logic [15:0] phc_btt_pre_ok;
  logic [15:0] phc_btt_rd_ok;
  logic [15:0] phc_btt_wr_ok;
  logic [15:0] phc_btt_refpb_ok;
  logic phc_btt_prea_ok;
  logic phc_btt_refab_ok;
  logic phc_btt_mrs_ok;
  logic phc_btt_pde_ok;
  logic phc_btt_pdx_ok;
  logic phc_btt_sre_ok;
  logic phc_btt_srx_ok;
  logic phc_btt_faw_next;
  logic [15:0] phc_btt_act_after_pre_ok;
  logic [15:0] phc_btt_bank_open;
  logic [239:0] phc_btt_bank_row;
  logic [15:0] phc_btt_bank_refreshing;

  phc_btt u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .phc_fpu_tbl(phc_fpu_tbl),
      .phc_fpu_row_valid(phc_fpu_row_valid),
      .phc_fpu_row_type(phc_fpu_row_type),
      .phc_phy_row_valid(phc_phy_row_valid),
      .phc_phy_row_type(phc_phy_row_type),
      .phc_phy_row_bg(phc_phy_row_bg),
      .phc_phy_row_ba(phc_phy_row_ba),
      .phc_phy_row_addr(phc_phy_row_addr),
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
      .phc_btt_srx_ok(phc_btt_srx_ok),
      .phc_btt_faw_next(phc_btt_faw_next),
      .phc_btt_act_after_pre_ok(phc_btt_act_after_pre_ok),
      .phc_btt_bank_open(phc_btt_bank_open),
      .phc_btt_bank_row(phc_btt_bank_row),
      .phc_btt_bank_refreshing(phc_btt_bank_refreshing)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  btt_model model;
  btt_model bus_empty;
  int closed_now;
  bit power_now;
  // MRS, PDX or SRX announced by the go of the cycle before, which is on the bus in this cycle
  bit go_now;
  kind_e go_kind;
  longint cyc;
  int passed;
  int failed;
  int errors;
  int printed;
  int table_now[NUM_FIELDS];

  // table packing
  function automatic int field_lsb(int i);
    case (i)
      PHC_TF_RL: return PHC_T_RL_LSB;
      PHC_TF_WL: return PHC_T_WL_LSB;
      PHC_TF_RCDRD: return PHC_T_RCDRD_LSB;
      PHC_TF_RCDWR: return PHC_T_RCDWR_LSB;
      PHC_TF_RP: return PHC_T_RP_LSB;
      PHC_TF_RAS: return PHC_T_RAS_LSB;
      PHC_TF_RC: return PHC_T_RC_LSB;
      PHC_TF_RTP: return PHC_T_RTP_LSB;
      PHC_TF_WR: return PHC_T_WR_LSB;
      PHC_TF_RRDS: return PHC_T_RRDS_LSB;
      PHC_TF_RRDL: return PHC_T_RRDL_LSB;
      PHC_TF_FAW: return PHC_T_FAW_LSB;
      PHC_TF_CCDS: return PHC_T_CCDS_LSB;
      PHC_TF_CCDL: return PHC_T_CCDL_LSB;
      PHC_TF_WTRS: return PHC_T_WTRS_LSB;
      PHC_TF_WTRL: return PHC_T_WTRL_LSB;
      PHC_TF_RTW: return PHC_T_RTW_LSB;
      PHC_TF_RFCAB: return PHC_T_RFCAB_LSB;
      PHC_TF_RFCPB: return PHC_T_RFCPB_LSB;
      PHC_TF_RREFD: return PHC_T_RREFD_LSB;
      PHC_TF_MRD: return PHC_T_MRD_LSB;
      PHC_TF_XP: return PHC_T_XP_LSB;
      PHC_TF_XS: return PHC_T_XS_LSB;
      PHC_TF_CKESR: return PHC_T_CKESR_LSB;
      PHC_TF_PD: return PHC_T_PD_LSB;
      PHC_TF_REFIAB: return PHC_T_REFIAB_LSB;
      PHC_TF_REFIPB: return PHC_T_REFIPB_LSB;
      default: return PHC_T_REFWAIT_LSB;
    endcase
  endfunction

  function automatic int field_width(int i);
    case (i)
      PHC_TF_RL: return PHC_T_RL_W;
      PHC_TF_WL: return PHC_T_WL_W;
      PHC_TF_RFCAB: return PHC_T_RFCAB_W;
      PHC_TF_RFCPB: return PHC_T_RFCPB_W;
      PHC_TF_XS: return PHC_T_XS_W;
      PHC_TF_REFIAB: return PHC_T_REFIAB_W;
      PHC_TF_REFIPB: return PHC_T_REFIPB_W;
      default: return 8;
    endcase
  endfunction

  function automatic logic [PHC_TBL_W-1:0] pack_table(int f[NUM_FIELDS]);
    logic [PHC_TBL_W-1:0] v = '0;
    for (int i = 0; i < NUM_FIELDS; i++) begin
      for (int k = 0; k < field_width(i); k++) v[field_lsb(i)+k] = f[i][k];
    end
    return v;
  endfunction

  task automatic use_reset_table(int point);
    logic [28*16-1:0] raw;
    raw = (point == 0) ? PHC_TBL_RST_P0 : (point == 1) ? PHC_TBL_RST_P1 : PHC_TBL_RST_P2;
    for (int i = 0; i < NUM_FIELDS; i++) table_now[i] = int'(raw[i*16+:16]);
  endtask

  function automatic int pick_value(int lo, int hi, int wmax);
    int r = $urandom_range(99);
    if (r < 20) return lo;
    if (r < 25) return wmax;
    return $urandom_range(hi, lo);
  endfunction

  task automatic use_random_table();
    int wm8 = 255;
    table_now[PHC_TF_RL] = pick_value(1, 20, 63);
    table_now[PHC_TF_WL] = pick_value(2, 20, 63);
    table_now[PHC_TF_RCDRD] = pick_value(1, 12, wm8);
    table_now[PHC_TF_RCDWR] = pick_value(1, 12, wm8);
    table_now[PHC_TF_RP] = pick_value(1, 12, 60);
    table_now[PHC_TF_RAS] = pick_value(1, 30, 80);
    table_now[PHC_TF_RC] = pick_value(1, 40, 100);
    table_now[PHC_TF_RTP] = pick_value(1, 10, 60);
    table_now[PHC_TF_WR] = pick_value(1, 15, wm8);
    table_now[PHC_TF_RRDS] = pick_value(1, 8, 40);
    table_now[PHC_TF_RRDL] = pick_value(1, 10, 40);
    table_now[PHC_TF_FAW] = pick_value(1, 30, 100);
    table_now[PHC_TF_CCDS] = pick_value(2, 6, 20);
    table_now[PHC_TF_CCDL] = pick_value(2, 8, 20);
    table_now[PHC_TF_WTRS] = pick_value(1, 8, 40);
    table_now[PHC_TF_WTRL] = pick_value(1, 10, 40);
    table_now[PHC_TF_RTW] = pick_value(1, 15, 60);
    table_now[PHC_TF_RFCAB] = pick_value(1, 100, 400);
    table_now[PHC_TF_RFCPB] = pick_value(1, 60, 200);
    table_now[PHC_TF_RREFD] = pick_value(1, 10, 40);
    table_now[PHC_TF_MRD] = pick_value(1, 10, 40);
    table_now[PHC_TF_XP] = pick_value(1, 10, 40);
    table_now[PHC_TF_XS] = pick_value(1, 100, 400);
    table_now[PHC_TF_CKESR] = pick_value(1, 10, 40);
    table_now[PHC_TF_PD] = pick_value(1, 10, 40);
    table_now[PHC_TF_REFIAB] = $urandom_range(5000, 100);
    table_now[PHC_TF_REFIPB] = $urandom_range(500, 20);
    table_now[PHC_TF_REFWAIT] = $urandom_range(30, 1);
  endtask

  task automatic use_quiet_table();
    for (int i = 0; i < NUM_FIELDS; i++) table_now[i] = 1;
    table_now[PHC_TF_WL]   = 2;
    table_now[PHC_TF_CCDS] = 2;
    table_now[PHC_TF_CCDL] = 2;
  endtask

  // comparison of every output with the model
  function automatic bit dut_ok(kind_e k, int b);
    case (k)
      K_ACT: return phc_btt_act_ok[b];
      K_PRE: return phc_btt_pre_ok[b];
      K_RD: return phc_btt_rd_ok[b];
      K_WR: return phc_btt_wr_ok[b];
      K_REFPB: return phc_btt_refpb_ok[b];
      K_PREA: return phc_btt_prea_ok;
      K_REFAB: return phc_btt_refab_ok;
      K_MRS: return phc_btt_mrs_ok;
      K_PDE: return phc_btt_pde_ok;
      K_PDX: return phc_btt_pdx_ok;
      K_SRE: return phc_btt_sre_ok;
      default: return phc_btt_srx_ok;
    endcase
  endfunction

  function automatic void mismatch(string what, int b, bit got, bit want);
    errors++;
    if (printed < 30) begin
      printed++;
      $display("cycle %0d: %s bank %0d is %0d, expected %0d", cyc, what, b, got, want);
    end
  endfunction

  // readiness in cycle cyc counts the bus up to cyc - 1 and speaks for cyc + 1, so it is compared
  // with a copy of the model moved on one cycle that holds only the announced MRS, PDX or SRX
  function automatic void check_all();
    btt_model ahead = new model;
    if (go_now) ahead.apply_row(go_kind, 0, 0, cyc);
    ahead.advance(cyc + 1);
    for (int k = K_ACT; k <= K_SRX; k++) begin
      int banks = (k <= K_REFPB) ? 16 : 1;
      for (int b = 0; b < banks; b++) begin
        bit want = ahead.legal(kind_e'(k), b, cyc + 1);
        bit got = dut_ok(kind_e'(k), b);
        if (got !== want) mismatch($sformatf("%s ok", kind_e'(k)), b, got, want);
      end
    end
    for (int b = 0; b < 16; b++) begin
      bit want_open = model.open[b] && !model.pend[b];
      bit want_after_pre = ahead.act_rules(b, cyc + 1);
      if (phc_btt_act_after_pre_ok[b] !== want_after_pre)
        mismatch("act_after_pre_ok", b, phc_btt_act_after_pre_ok[b], want_after_pre);
      if (phc_btt_bank_open[b] !== want_open)
        mismatch("bank_open", b, phc_btt_bank_open[b], want_open);
      if (want_open && phc_btt_bank_row[b*15+:15] !== 15'(model.row[b]))
        mismatch("bank_row", b, 0, 1);
      if (phc_btt_bank_refreshing[b] !== ahead.refreshing(b, cyc + 1))
        mismatch("bank_refreshing", b, phc_btt_bank_refreshing[b], ahead.refreshing(b, cyc + 1));
    end
    if (phc_btt_faw_next !== ahead.faw_next(cyc + 1))
      mismatch("faw_next", 0, phc_btt_faw_next, ahead.faw_next(cyc + 1));
  endfunction

  // one cycle: the commands on the inputs are on the bus in cycle cyc, and an announced command is
  // counted by the readiness of this cycle, so it is in the bus-empty copy as well
  task automatic tick();
    bit go_next = phc_fpu_row_valid;
    kind_e go_next_kind = kind_e'(row_kind(phc_fpu_row_type));
    bus_empty  = new model;
    closed_now = -1;
    if (go_now) bus_empty.apply_row(go_kind, 0, 0, cyc);
    if (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_PREA) closed_now = 16;
    if (phc_phy_row_valid && phc_phy_row_type == PHC_ROW_PRE)
      closed_now = int'({phc_phy_row_bg, phc_phy_row_ba});
    power_now = phc_phy_row_valid &&
        (phc_phy_row_type == PHC_ROW_PDE || phc_phy_row_type == PHC_ROW_SRE);
    if (phc_phy_row_valid) begin
      model.apply_row(kind_e'(row_kind(phc_phy_row_type)), int'({phc_phy_row_bg, phc_phy_row_ba}),
                      int'(phc_phy_row_addr), cyc);
    end
    if (phc_phy_col_valid) begin
      model.apply_col(phc_phy_col_type[1], phc_phy_col_type[0], int'({phc_phy_col_bg, phc_phy_col_ba
                      }), cyc);
    end
    @(posedge clk);
    #1;
    cyc++;
    phc_phy_row_valid = 0;
    phc_phy_col_valid = 0;
    phc_fpu_row_valid = 0;
    go_now = go_next;
    go_kind = go_next_kind;
    model.advance(cyc);
    bus_empty.advance(cyc);
    check_all();
  endtask

  function automatic int row_kind(logic [3:0] t);
    case (t)
      PHC_ROW_ACT: return K_ACT;
      PHC_ROW_PRE: return K_PRE;
      PHC_ROW_PREA: return K_PREA;
      PHC_ROW_REFAB: return K_REFAB;
      PHC_ROW_REFPB: return K_REFPB;
      PHC_ROW_MRS: return K_MRS;
      PHC_ROW_PDE: return K_PDE;
      PHC_ROW_PDX: return K_PDX;
      PHC_ROW_SRE: return K_SRE;
      default: return K_SRX;
    endcase
  endfunction

  function automatic logic [3:0] row_code(kind_e k);
    case (k)
      K_ACT:   return PHC_ROW_ACT;
      K_PRE:   return PHC_ROW_PRE;
      K_PREA:  return PHC_ROW_PREA;
      K_REFAB: return PHC_ROW_REFAB;
      K_REFPB: return PHC_ROW_REFPB;
      K_MRS:   return PHC_ROW_MRS;
      K_PDE:   return PHC_ROW_PDE;
      K_PDX:   return PHC_ROW_PDX;
      K_SRE:   return PHC_ROW_SRE;
      default: return PHC_ROW_SRX;
    endcase
  endfunction

  function automatic void drive_row(kind_e k, int b, int r);
    phc_phy_row_valid = 1;
    phc_phy_row_type = row_code(k);
    phc_phy_row_bg = 2'(b / 4);
    phc_phy_row_ba = 2'(b % 4);
    phc_phy_row_addr = 15'(r);
  endfunction

  // the frequency and power unit's MRS, PDX and SRX are announced by its registered go a cycle
  // before they reach the bus, in a cycle with no other command
  function automatic bit announced(kind_e k);
    return k == K_MRS || k == K_PDX || k == K_SRX;
  endfunction

  function automatic void announce(kind_e k);
    phc_fpu_row_valid = 1;
    phc_fpu_row_type  = row_code(k);
  endfunction

  function automatic void drive_col(bit write, bit auto_pre, int b);
    phc_phy_col_valid = 1;
    phc_phy_col_type = {write, auto_pre};
    phc_phy_col_bg = 2'(b / 4);
    phc_phy_col_ba = 2'(b % 4);
  endfunction

  // block reset with a new table, released before the next edge
  task automatic load_table();
    phc_fpu_tbl = pack_table(table_now);
    model.set_table(table_now);
    model.clear();
    go_now = 0;
    phc_fpu_row_valid = 0;
    rst_n = 0;
    #1;
    rst_n = 1;
    tick();
  endtask

  // a command goes out only where the readiness of the cycle before could allow it, as in the block,
  // except an ACT right after a precharge of its bank and PDX or SRX right after PDE or SRE, which
  // the frequency and power unit spaces itself
  function automatic bit legal_now(kind_e k, int b);
    if (!model.legal(k, b, cyc)) return 0;
    if (bus_empty.legal(k, b, cyc)) return 1;
    if (power_now && (k == K_PDX || k == K_SRX)) return 1;
    return k == K_ACT && (closed_now == b || closed_now == 16);
  endfunction

  // random stimulus over every command the rules allow in this cycle, a wider choice than the
  // scheduler's
  task automatic random_run(int seed, int cycles, bit table_swaps, bit resets);
    int sr_hold = 0;
    int drain = 0;
    void'($urandom(seed));
    for (int n = 0; n < cycles; n++) begin
      int cand_b[$];
      kind_e cand_k[$];
      bit row_blocks_col = 0;
      int row_bank = -1;
      int r;

      if (go_now) begin
        drive_row(go_kind, 0, $urandom_range(32767));
        tick();
        continue;
      end

      if (resets && $urandom_range(2999) == 0) begin
        if (table_swaps) use_random_table();
        load_table();
        continue;
      end

      if (model.power == 2 && table_swaps && sr_hold == 0 && $urandom_range(9) == 0) sr_hold = 1100;
      if (sr_hold > 0) begin
        sr_hold--;
        if (sr_hold == 0) begin
          use_random_table();
          phc_fpu_tbl = pack_table(table_now);
          model.set_table(table_now);
        end
        tick();
        continue;
      end

      // drain windows let all-bank and power commands become legal
      if (drain > 0) drain--;
      else if ($urandom_range(599) == 0) drain = $urandom_range(200, 40);

      // row command
      if ($urandom_range(99) < 70) begin
        for (int k = K_ACT; k <= K_SRX; k++) begin
          int banks = (k <= K_REFPB) ? 16 : 1;
          int weight;
          case (kind_e'(k))
            K_ACT: weight = drain > 0 ? 0 : 12;
            K_PRE: weight = 6;
            K_REFPB: weight = drain > 0 ? 0 : 2;
            K_REFAB, K_MRS, K_SRE: weight = drain > 0 ? 3 : 1;
            K_PDX, K_SRX: weight = 40;
            K_RD, K_WR: weight = 0;
            default: weight = 1;
          endcase
          for (int b = 0; b < banks; b++) begin
            if (legal_now(kind_e'(k), b)) begin
              for (int w = 0; w < weight; w++) begin
                cand_k.push_back(kind_e'(k));
                cand_b.push_back(b);
              end
            end
          end
        end
        if (cand_k.size() > 0) begin
          r = $urandom_range(cand_k.size() - 1);
          // rare channel commands are thinned further
          if (!(cand_k[r] inside {K_ACT, K_PRE, K_REFPB, K_PDX, K_SRX}) && drain == 0 &&
              $urandom_range(
                  7
              ) != 0) begin
            r = -1;
          end
          if (r >= 0 && announced(cand_k[r])) begin
            announce(cand_k[r]);
            row_blocks_col = 1;
          end else if (r >= 0) begin
            drive_row(cand_k[r], cand_b[r], $urandom_range(32767));
            row_bank = (cand_k[r] inside {K_ACT, K_PRE, K_REFPB}) ? cand_b[r] : -1;
            row_blocks_col = !(cand_k[r] inside {K_ACT, K_PRE, K_REFPB});
          end
        end
      end

      // column command
      if (!row_blocks_col && $urandom_range(99) < (drain > 0 ? 10 : 65)) begin
        int col_b[$];
        bit col_w[$];
        for (int b = 0; b < 16; b++) begin
          if (b == row_bank) continue;
          if (legal_now(K_RD, b)) begin
            col_b.push_back(b);
            col_w.push_back(0);
          end
          if (legal_now(K_WR, b)) begin
            col_b.push_back(b);
            col_w.push_back(1);
          end
        end
        if (col_b.size() > 0) begin
          r = $urandom_range(col_b.size() - 1);
          drive_col(col_w[r], $urandom_range(99) < 30, col_b[r]);
        end
      end
      tick();
    end
  endtask

  // directed helpers
  task automatic wait_legal(kind_e k, int b, output longint at);
    int guard = 0;
    while (!legal_now(
        k, b
    ) && guard < 2000) begin
      tick();
      guard++;
    end
    at = cyc;
  endtask

  task automatic wait_ok(kind_e k, int b, output longint at);
    int guard = 0;
    while (!dut_ok(
        k, b
    ) && guard < 2000) begin
      tick();
      guard++;
    end
    at = cyc;
  endtask

  // directed boundary tests on a table of ones, each with one parameter raised
  localparam int S_NONE = -1;
  localparam int S_RD = 100;
  localparam int S_RDA = 101;
  localparam int S_WR = 102;
  localparam int S_WRA = 103;

  typedef struct {
    string name;
    int field[2];
    int value[2];
    int step[4];
    int bank[4];
    int ref_step;
    kind_e target;
    int target_bank;
    int gap;
  } directed_t;

  directed_t directed[$];

  function automatic void add(string name, int f0, int v0, int f1, int v1, int s0, int b0, int s1,
                              int b1, int s2, int b2, int s3, int b3, int ref_step, kind_e target,
                              int target_bank, int gap);
    directed_t d;
    d.name = name;
    d.field = '{f0, f1};
    d.value = '{v0, v1};
    d.step = '{s0, s1, s2, s3};
    d.bank = '{b0, b1, b2, b3};
    d.ref_step = ref_step;
    d.target = target;
    d.target_bank = target_bank;
    d.gap = gap;
    directed.push_back(d);
  endfunction

  function automatic void build_directed(int v);
    int n = S_NONE;
    int rp = PHC_TF_RP;
    add("tRCDRD", PHC_TF_RCDRD, v, rp, 1, K_ACT, 0, n, 0, n, 0, n, 0, 0, K_RD, 0, v);
    add("tRCDWR", PHC_TF_RCDWR, v, rp, 1, K_ACT, 3, n, 0, n, 0, n, 0, 0, K_WR, 3, v);
    add("tRAS", PHC_TF_RAS, v, rp, 1, K_ACT, 5, n, 0, n, 0, n, 0, 0, K_PRE, 5, v);
    add("tRC", PHC_TF_RC, v + 2, rp, 1, K_ACT, 6, K_PRE, 6, n, 0, n, 0, 0, K_ACT, 6, v + 2);
    add("tRP to ACT", rp, v, rp, v, K_ACT, 7, K_PRE, 7, n, 0, n, 0, 1, K_ACT, 7, v);
    add("tRP to REFpb", rp, v, rp, v, K_ACT, 7, K_PRE, 7, n, 0, n, 0, 1, K_REFPB, 7, v);
    add("tRP after PREA", rp, v, rp, v, K_ACT, 7, K_PREA, 0, n, 0, n, 0, 1, K_REFAB, 0, v);
    add("tRTP", PHC_TF_RTP, v, rp, 1, K_ACT, 8, S_RD, 8, n, 0, n, 0, 1, K_PRE, 8, v);
    add("tWR", PHC_TF_WR, v, rp, 1, K_ACT, 9, S_WR, 9, n, 0, n, 0, 1, K_PRE, 9, 4 + v);
    add("tRRD_S", PHC_TF_RRDS, v, rp, 1, K_ACT, 0, n, 0, n, 0, n, 0, 0, K_ACT, 4, v);
    add("ACT to REFpb", PHC_TF_RRDS, v, rp, 1, K_ACT, 0, n, 0, n, 0, n, 0, 0, K_REFPB, 1, v);
    add("tRRD_L", PHC_TF_RRDL, v, rp, 1, K_ACT, 0, n, 0, n, 0, n, 0, 0, K_ACT, 1, v);
    add("tFAW", PHC_TF_FAW, v + 4, rp, 1, K_ACT, 0, K_ACT, 4, K_ACT, 8, K_ACT, 12, 0, K_ACT, 1,
        v + 4);
    add("tCCD_S read", PHC_TF_CCDS, v + 1, rp, 1, K_ACT, 0, K_ACT, 4, S_RD, 0, n, 0, 2, K_RD, 4,
        v + 1);
    add("tCCD_S write", PHC_TF_CCDS, v + 1, rp, 1, K_ACT, 0, K_ACT, 4, S_WR, 0, n, 0, 2, K_WR, 4,
        v + 1);
    add("tCCD_L read", PHC_TF_CCDL, v + 1, rp, 1, K_ACT, 0, K_ACT, 1, S_RD, 0, n, 0, 2, K_RD, 1,
        v + 1);
    add("tCCD_L write", PHC_TF_CCDL, v + 1, rp, 1, K_ACT, 0, K_ACT, 1, S_WR, 0, n, 0, 2, K_WR, 1,
        v + 1);
    add("tWTR_S", PHC_TF_WTRS, v, rp, 1, K_ACT, 0, K_ACT, 4, S_WR, 0, n, 0, 2, K_RD, 4, 4 + v);
    add("tWTR_L", PHC_TF_WTRL, v, rp, 1, K_ACT, 0, K_ACT, 1, S_WR, 0, n, 0, 2, K_RD, 1, 4 + v);
    add("tRTW", PHC_TF_RTW, v, rp, 1, K_ACT, 0, K_ACT, 1, S_RD, 0, n, 0, 2, K_WR, 1, v);
    add("tRFCab", PHC_TF_RFCAB, v, rp, 1, K_REFAB, 0, n, 0, n, 0, n, 0, 0, K_ACT, 2, v);
    add("tRFCpb", PHC_TF_RFCPB, v, rp, 1, K_REFPB, 2, n, 0, n, 0, n, 0, 0, K_ACT, 2, v);
    add("tRFCpb to REFab", PHC_TF_RFCPB, v, rp, 1, K_REFPB, 2, n, 0, n, 0, n, 0, 0, K_REFAB, 0, v);
    add("tRREFD", PHC_TF_RREFD, v, rp, 1, K_REFPB, 2, n, 0, n, 0, n, 0, 0, K_REFPB, 3, v);
    add("tRREFD to ACT", PHC_TF_RREFD, v, rp, 1, K_REFPB, 2, n, 0, n, 0, n, 0, 0, K_ACT, 13, v);
    add("tMRD", PHC_TF_MRD, v, rp, 1, K_MRS, 0, n, 0, n, 0, n, 0, 0, K_ACT, 0, v);
    add("tMRD to PDE", PHC_TF_MRD, v, rp, 1, K_MRS, 0, n, 0, n, 0, n, 0, 0, K_PDE, 0, v);
    add("tPD", PHC_TF_PD, v, rp, 1, K_PDE, 0, n, 0, n, 0, n, 0, 0, K_PDX, 0, v);
    add("tXP", PHC_TF_XP, v, rp, 1, K_PDE, 0, K_PDX, 0, n, 0, n, 0, 1, K_ACT, 0, v);
    add("tCKESR", PHC_TF_CKESR, v, rp, 1, K_SRE, 0, n, 0, n, 0, n, 0, 0, K_SRX, 0, v);
    add("tXS", PHC_TF_XS, v, rp, 1, K_SRE, 0, K_SRX, 0, n, 0, n, 0, 1, K_ACT, 0, v);
    // every command that can follow MRS, PDX and SRX
    add("tMRD to MRS", PHC_TF_MRD, v, rp, 1, K_MRS, 0, n, 0, n, 0, n, 0, 0, K_MRS, 0, v);
    add("tMRD to REFab", PHC_TF_MRD, v, rp, 1, K_MRS, 0, n, 0, n, 0, n, 0, 0, K_REFAB, 0, v);
    add("tMRD to REFpb", PHC_TF_MRD, v, rp, 1, K_MRS, 0, n, 0, n, 0, n, 0, 0, K_REFPB, 9, v);
    add("tMRD to SRE", PHC_TF_MRD, v, rp, 1, K_MRS, 0, n, 0, n, 0, n, 0, 0, K_SRE, 0, v);
    add("tMRD to PREA", PHC_TF_MRD, v, rp, 1, K_MRS, 0, n, 0, n, 0, n, 0, 0, K_PREA, 0, v);
    add("tXP to PRE", PHC_TF_XP, v, rp, 1, K_ACT, 4, K_PDE, 0, K_PDX, 0, n, 0, 2, K_PRE, 4, v);
    add("tXP to PREA", PHC_TF_XP, v, rp, 1, K_ACT, 4, K_PDE, 0, K_PDX, 0, n, 0, 2, K_PREA, 0, v);
    add("tXP to RD", PHC_TF_XP, v, rp, 1, K_ACT, 4, K_PDE, 0, K_PDX, 0, n, 0, 2, K_RD, 4, v);
    add("tXP to WR", PHC_TF_XP, v, rp, 1, K_ACT, 4, K_PDE, 0, K_PDX, 0, n, 0, 2, K_WR, 4, v);
    add("tXP to ACT of another bank", PHC_TF_XP, v, rp, 1, K_ACT, 4, K_PDE, 0, K_PDX, 0, n, 0, 2,
        K_ACT, 15, v);
    add("tXP to REFpb", PHC_TF_XP, v, rp, 1, K_PDE, 0, K_PDX, 0, n, 0, n, 0, 1, K_REFPB, 6, v);
    add("tXP to REFab", PHC_TF_XP, v, rp, 1, K_PDE, 0, K_PDX, 0, n, 0, n, 0, 1, K_REFAB, 0, v);
    add("tXP to PDE", PHC_TF_XP, v, rp, 1, K_PDE, 0, K_PDX, 0, n, 0, n, 0, 1, K_PDE, 0, v);
    add("tXS to MRS", PHC_TF_XS, v, rp, 1, K_SRE, 0, K_SRX, 0, n, 0, n, 0, 1, K_MRS, 0, v);
    add("tXS to REFpb", PHC_TF_XS, v, rp, 1, K_SRE, 0, K_SRX, 0, n, 0, n, 0, 1, K_REFPB, 3, v);
    add("tXS to PDE", PHC_TF_XS, v, rp, 1, K_SRE, 0, K_SRX, 0, n, 0, n, 0, 1, K_PDE, 0, v);
    add("read to PDE", PHC_TF_RL, v, rp, 1, K_ACT, 0, S_RD, 0, n, 0, n, 0, 1, K_PDE, 0, v + 2);
    add("write to PDE", PHC_TF_WL, v + 1, rp, 1, K_ACT, 0, S_WR, 0, n, 0, n, 0, 1, K_PDE, 0, v + 4);
    add("RDA by tRTP", PHC_TF_RTP, v + 3, rp, 2, K_ACT, 10, S_RDA, 10, n, 0, n, 0, 1, K_ACT, 10,
        v + 5);
    add("RDA by tRAS", PHC_TF_RAS, v + 6, rp, 3, K_ACT, 10, S_RDA, 10, n, 0, n, 0, 0, K_ACT, 10,
        v + 9);
    add("WRA by write recovery", PHC_TF_WR, v, rp, 2, K_ACT, 11, S_WRA, 11, n, 0, n, 0, 1, K_ACT,
        11, v + 6);
    add("WRA by tRAS", PHC_TF_RAS, v + 12, rp, 2, K_ACT, 11, S_WRA, 11, n, 0, n, 0, 0, K_ACT, 11,
        v + 14);
    add("PREA with RDA pending", PHC_TF_RAS, v + 6, rp, 1, K_ACT, 12, S_RDA, 12, n, 0, n, 0, 0,
        K_PREA, 0, v + 6);
    // an older write or read still recovering delays the auto-precharge and the PREA with it
    add("PREA at RDA precharge", PHC_TF_WR, v + 10, PHC_TF_RTP, v, K_ACT, 13, S_WR, 13, S_RDA, 13,
        n, 0, 1, K_PREA, 0, v + 14);
    add("PREA at WRA precharge", PHC_TF_RTP, v + 20, PHC_TF_WR, v, K_ACT, 14, S_RD, 14, S_WRA, 14,
        n, 0, 1, K_PREA, 0, v + 20);
  endfunction

  // each step goes on the bus in the first cycle the rules allow, or a cycle later for a step that
  // is announced, and a rule of t cycles from the reference step in cycle S makes the target ready in
  // S + t - 1, but not before the first cycle that counts the last step, which for an announced step
  // is its own cycle
  task automatic run_directed();
    longint at[4];
    longint ready_at;
    longint last;
    longint want;
    bit last_announced;
    bit ready_on_last;
    int errors_at_start;
    foreach (directed[i]) begin
      errors_at_start = errors;
      use_quiet_table();
      table_now[directed[i].field[0]] = directed[i].value[0];
      table_now[directed[i].field[1]] = directed[i].value[1];
      load_table();
      for (int s = 0; s < 4; s++) begin
        int code = directed[i].step[s];
        int b = directed[i].bank[s];
        if (code == S_NONE) break;
        last_announced = 0;
        if (code >= S_RD) begin
          wait_legal(code >= S_WR ? K_WR : K_RD, b, at[s]);
          drive_col(code >= S_WR, code[0], b);
        end else if (announced(kind_e'(code))) begin
          wait_legal(kind_e'(code), b, at[s]);
          announce(kind_e'(code));
          tick();
          at[s] = cyc;
          drive_row(kind_e'(code), b, 5);
          last_announced = 1;
        end else begin
          wait_legal(kind_e'(code), b, at[s]);
          drive_row(kind_e'(code), b, 5);
        end
        last = at[s];
        ready_on_last = dut_ok(directed[i].target, directed[i].target_bank);
        tick();
      end
      if (last_announced && ready_on_last) ready_at = last;
      else wait_ok(directed[i].target, directed[i].target_bank, ready_at);
      want = at[directed[i].ref_step] + longint'(directed[i].gap) - 1;
      if (want < last + (last_announced ? 0 : 1)) want = last + (last_announced ? 0 : 1);
      if (ready_at != want) begin
        errors++;
        $display("%s: %s bank %0d ready %0d cycles after its reference, expected %0d",
                 directed[i].name, directed[i].target, directed[i].target_bank,
                 ready_at - at[directed[i].ref_step], want - at[directed[i].ref_step]);
      end
      if (errors == errors_at_start) passed++;
      else begin
        failed++;
        $display("%s with value %0d failed", directed[i].name, directed[i].value[0]);
      end
    end
  endtask

  function automatic void expect_bit(string what, bit got, bit want);
    if (got !== want) begin
      errors++;
      $display("cycle %0d: %s is %0d, expected %0d", cyc, what, got, want);
    end
  endfunction

  function automatic void finish_case(string name, int errors_at_start);
    if (errors == errors_at_start) passed++;
    else begin
      failed++;
      $display("%s failed", name);
    end
  endfunction

  // four ACTs in four bank groups on consecutive cycles at tRRD_S of 1, then a fifth tFAW after the
  // first, where readiness in the cycle of the fourth counts only three ACTs and the look-ahead bit
  // must hold off a fifth right after it
  task automatic run_faw_window(int faw);
    int errors_at_start = errors;
    longint first;
    use_quiet_table();
    table_now[PHC_TF_FAW] = faw;
    load_table();
    first = cyc;
    for (int n = 0; n < 4; n++) begin
      expect_bit($sformatf("ACT %0d legal", n), legal_now(K_ACT, 4 * n), 1);
      expect_bit("faw_next before the fourth ACT", phc_btt_faw_next, (n == 3) && (faw > 4));
      drive_row(K_ACT, 4 * n, 9);
      if (n == 3) expect_bit("act_ok of bank 1 with three ACTs counted", phc_btt_act_ok[1], 1);
      tick();
    end
    for (int n = 4; n < faw + 2; n++) begin
      expect_bit($sformatf("fifth ACT legal %0d cycles after the first", n), legal_now(K_ACT, 1),
                 n >= faw);
      expect_bit($sformatf("act_ok of bank 1, %0d cycles after the first ACT", n),
                 phc_btt_act_ok[1], n + 1 >= faw);
      tick();
    end
    finish_case($sformatf("tFAW window of %0d", faw), errors_at_start);
  endtask

  // ACT to bank 5, maybe an ACT to bank 6 of the same group, then PRE or PREA with tRP of 1, where
  // the ACT right after the precharge is allowed when tRC and tRRD_L allow it
  task automatic run_act_after_pre(bit all, int ras, int rc, int rrdl, bit other);
    int errors_at_start = errors;
    longint act_at;
    longint other_at;
    longint pre_at;
    bit want;
    use_quiet_table();
    table_now[PHC_TF_RAS]  = ras;
    table_now[PHC_TF_RC]   = rc;
    table_now[PHC_TF_RRDL] = rrdl;
    load_table();
    act_at = cyc;
    drive_row(K_ACT, 5, 3);
    tick();
    other_at = -1000;
    if (other) begin
      wait_legal(K_ACT, 6, other_at);
      drive_row(K_ACT, 6, 4);
      tick();
    end
    wait_legal(all ? K_PREA : K_PRE, 5, pre_at);
    want = (pre_at + 1 >= act_at + rc) && (pre_at + 1 >= other_at + rrdl);
    expect_bit("act_ok of the bank being precharged", phc_btt_act_ok[5], 0);
    expect_bit("act_after_pre_ok", phc_btt_act_after_pre_ok[5], want);
    drive_row(all ? K_PREA : K_PRE, 5, 0);
    tick();
    expect_bit("ACT legal after the precharge", legal_now(K_ACT, 5), want);
    expect_bit("act_ok after the precharge", phc_btt_act_ok[5],
               pre_at + 2 >= act_at + rc && pre_at + 2 >= other_at + rrdl);
    finish_case($sformatf(
                "ACT after %s, tRAS %0d tRC %0d tRRD_L %0d%s",
                all ? "PREA" : "PRE",
                ras,
                rc,
                rrdl,
                other ? " with another ACT" : ""
                ), errors_at_start);
  endtask

  task automatic random_phase(string name, int seed, int cycles, bit random_tables);
    int errors_at_start = errors;
    void'($urandom(seed));
    if (random_tables) use_random_table();
    load_table();
    random_run(seed, cycles, random_tables, 1);
    if (errors == errors_at_start) passed++;
    else begin
      failed++;
      $display("%s seed %0d: %0d mismatches", name, seed, errors - errors_at_start);
    end
  endtask

  int directed_values[4] = '{1, 2, 3, 7};

  initial begin
    model = new();
    bus_empty = new();
    closed_now = -1;
    power_now = 0;
    go_now = 0;
    model.clear();
    cyc = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    printed = 0;
    phc_fpu_row_valid = 0;
    phc_fpu_row_type = 0;
    phc_phy_row_valid = 0;
    phc_phy_row_type = 0;
    phc_phy_row_bg = 0;
    phc_phy_row_ba = 0;
    phc_phy_row_addr = 0;
    phc_phy_col_valid = 0;
    phc_phy_col_type = 0;
    phc_phy_col_bg = 0;
    phc_phy_col_ba = 0;
    use_reset_table(0);
    phc_fpu_tbl = pack_table(table_now);
    model.set_table(table_now);
    rst_n = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    check_all();

    foreach (directed_values[n]) build_directed(directed_values[n]);
    run_directed();

    foreach (directed_values[n]) run_faw_window(directed_values[n]);
    run_faw_window(8);
    for (int all = 0; all < 2; all++) begin
      run_act_after_pre(all, 2, 3, 1, 0);
      run_act_after_pre(all, 2, 4, 1, 0);
      run_act_after_pre(all, 1, 1, 1, 0);
      run_act_after_pre(all, 1, 2, 2, 1);
      run_act_after_pre(all, 1, 2, 3, 1);
    end

    for (int p = 0; p < 3; p++) begin
      use_reset_table(p);
      random_phase($sformatf("reset table %0d", p), 100 + p, 20000, 0);
    end
    for (int s = 0; s < 24; s++) begin
      random_phase("random table", 1000 + s, 8000, 1);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "btt unit test failed");
    $finish;
  end

endmodule
