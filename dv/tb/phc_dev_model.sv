`timescale 1ps / 1ps

module phc_dev_model #(
    parameter int PC = 0
) (
    input logic clk,
    input logic dev_reset_n,
    input logic clk_req,
    input logic [1:0] clk_point,
    input logic clk_ack,
    input logic [1:0] clk_ack_point,
    input logic row_valid,
    input logic [3:0] row_type,
    input logic [1:0] row_bg,
    input logic [1:0] row_ba,
    input logic [14:0] row_addr,
    input logic col_valid,
    input logic [1:0] col_type,
    input logic [1:0] col_bg,
    input logic [1:0] col_ba,
    input logic [3:0] col_addr,
    input logic wdata_valid,
    input logic [255:0] wdata,
    input logic [31:0] wstrb,
    output logic rdata_valid,
    output logic [255:0] rdata,
    input logic temp_hot,
    input logic [1:0] point
);
  import phc_dev_pkg::*;

  `include "phc_defs.vh"
  `include "phc_regmap.vh"

  // Cycles are counted in clock edges. A command is stamped with the edge that samples it,
  // so its write beat 0 is sampled WL edges later and its read beat 0 is driven RL-1 edges
  // later, which puts it on the bus exactly RL cycles after the command.

  localparam int NEVER = NEVER_CYCLE;

  typedef enum int {
    POWER_ACTIVE,
    POWER_DOWN,
    SELF_REFRESH
  } power_state_t;

  typedef struct {
    logic [23:0] key;
    int issued;
  } write_beat_t;

  // table and refresh configuration in force
  phc_timing_t tbl = RESET_TABLE_P0;
  phc_timing_t sre_tbl = RESET_TABLE_P0;
  int postpone = int'(PHC_CFG_RST_REF_POST);
  int refresh_mode = REF_PER_BANK;
  int postpone_next = int'(PHC_CFG_RST_REF_POST);
  int pull_in = int'(PHC_CFG_RST_REF_PULL);
  int pull_in_next = int'(PHC_CFG_RST_REF_PULL);
  int refresh_mode_next = REF_PER_BANK;

  // device reset hold: INIT.RESET_HOLD as last written, the value loaded at the grant, and the edge
  // from which the block sees the acknowledge low
  int reset_hold_next = int'(PHC_CFG_RST_RESET_HOLD);
  int reset_hold = int'(PHC_CFG_RST_RESET_HOLD);
  bit ack_q = 1'b0;
  int ack_rise = NEVER;
  int handshake_done = NEVER;
  int unsigned reset_holds_checked = 0;
  int last_reset_held = 0;

  // configuration taken at the grant of a handshake, applied at the release or at SRX
  bit grant_seen = 1'b0;
  phc_timing_t grant_tbl = RESET_TABLE_P0;
  int grant_postpone = int'(PHC_CFG_RST_REF_POST);
  int grant_pull_in = int'(PHC_CFG_RST_REF_PULL);
  int grant_mode = REF_PER_BANK;
  logic [7:0] grant_modes[NUM_MODE_REGS] = '{default: '0};
  bit req_q = 1'b0;

  // point of the request in flight, and a grant since the last SRE
  logic [1:0] requested_point = 2'd0;
  bit sr_granted = 1'b0;

  // mode registers still to be written after the release or SRX, MR0 first, and the values the
  // active table gives them
  int exit_mr_next = PHC_MR_NUM;
  logic [7:0] table_modes[NUM_MODE_REGS] = '{default: '0};

  // device state
  int cycle = 0;
  bit in_reset = 1'b1;
  power_state_t power = POWER_ACTIVE;
  logic [1:0] last_point = 2'd0;
  longint last_edge_ps = 0;
  longint last_dt = 0;
  bit hot_q = 1'b0;

  bit bank_open[NUM_BANKS];
  logic [14:0] bank_row[NUM_BANKS];
  int t_act[NUM_BANKS];
  int t_pre[NUM_BANKS];
  int t_rd[NUM_BANKS];
  int t_wr[NUM_BANKS];
  int t_refpb[NUM_BANKS];
  int t_act_bg[4];
  int t_rd_bg[4];
  int t_wr_bg[4];
  int act_history[4];
  int t_rd_any;
  int t_wr_any;
  int t_refab;
  int t_mrs;
  int t_pde;
  int t_pdx;
  int t_sre;
  int t_srx;

  logic [255:0] mem[bit [23:0]];
  logic [255:0] read_beats[int];
  write_beat_t write_beats[int];
  logic [7:0] mode_reg[8];

  // refresh requirement state, weighted picoseconds
  longint demand_ps[NUM_BANKS];
  longint temp_allowance_ps[NUM_BANKS];
  int hot_run[NUM_BANKS];
  int last_rise = NEVER;
  bit gap_flagged[NUM_BANKS];

  // command log for the spacing tests, each command stamped with the earliest cycle its rules allow
  bit command_log_on = 1'b0;
  dev_command_t command_log[$];
  int earliest;
  string earliest_rule;

  // REF count against the ticks since the last load, checked only when a test turns it on
  // A tick comes every N - 1 cycles from the load, (N - 1) >> 1 while hot, and each edge of the
  // flag is allowed one more. The count starts two cycles ahead to cover the phase of the first
  // tick, so a REF beyond ticks plus the pull-in bound is one that paid a debt twice.
  bit ref_count_on = 1'b0;
  real tick_credit = 0.0;
  int refs_since_load = 0;
  int unsigned ref_count_checked = 0;

  // counters for the tests
  int unsigned errors = 0;
  int unsigned row_count[16];
  int unsigned col_count[4];
  int unsigned refpb_count[NUM_BANKS];
  int unsigned refresh_count[NUM_BANKS];
  int unsigned write_beat_count = 0;
  int unsigned read_beat_count = 0;
  longint refresh_gap_max_ps[NUM_BANKS];

  initial begin
    rdata_valid = 1'b0;
    rdata = '0;
    clear_counters();
    clear_device();
  end

  // names for messages
  `include "phc_dev_names.svh"

  function automatic string bank_name(int b);
    if (b < 0) return "";
    return $sformatf(" bank %0d (bg %0d ba %0d)", b, b / 4, b % 4);
  endfunction

  function automatic void fail(string rule, string text);
    errors++;
    report_error(rule, $sformatf("pc%0d cycle %0d: %s", PC, cycle, text));
  endfunction

  // spacings met at exactly their minimum
  covergroup cg_spacing_exact with function sample (int rule);
    cp_rule: coverpoint rule {
      bins trcdrd = {0};
      bins trcdwr = {1};
      bins tras = {2};
      bins trc = {3};
      bins trp = {4};
      bins trtp = {5};
      bins twr = {6};
      bins trrd_l = {7};
      bins trrd_s = {8};
      bins tfaw = {9};
      bins tccd_l = {10};
      bins tccd_s = {11};
      bins trtw = {12};
      bins twtr_l = {13};
      bins twtr_s = {14};
      bins trfcab = {15};
      bins trfcpb = {16};
      bins trrefd = {17};
      bins tmrd = {18};
      bins rl2 = {19};
      bins tpd = {20};
      bins txp = {21};
      bins tckesr = {22};
      bins txs = {23};
    }
  endgroup

  cg_spacing_exact cov_spacing_exact = new;

  function automatic int spacing_index(string rule);
    case (rule)
      "tRCDRD": return 0;
      "tRCDWR": return 1;
      "tRAS": return 2;
      "tRC": return 3;
      "tRP": return 4;
      "tRTP": return 5;
      "WL+2+tWR": return 6;
      "tRRD_L": return 7;
      "tRRD_S": return 8;
      "tFAW": return 9;
      "tCCD_L": return 10;
      "tCCD_S": return 11;
      "tRTW": return 12;
      "WL+2+tWTR_L": return 13;
      "WL+2+tWTR_S": return 14;
      "tRFCab": return 15;
      "tRFCpb": return 16;
      "tRREFD": return 17;
      "tMRD": return 18;
      "RL+2": return 19;
      "tPD": return 20;
      "tXP": return 21;
      "tCKESR": return 22;
      "tXS": return 23;
      default: return -1;
    endcase
  endfunction

  // spacing check: the command at this cycle must come at least spacing after since
  function automatic void need(string rule, string command, int b, int since, int spacing,
                               string after, int other = -1);
    if (cycle - since == spacing) cov_spacing_exact.sample(spacing_index(rule));
    if (since != NEVER && since + spacing > earliest) begin
      earliest = since + spacing;
      earliest_rule = rule;
    end
    if (cycle - since < spacing)
      fail(rule, $sformatf(
           "%s%s is %0d cycles after %s%s, needs %0d",
           command,
           bank_name(
               b
           ),
           cycle - since,
           after,
           other < 0 ? "" : $sformatf(
               " %0d", other
           ),
           spacing
           ));
  endfunction

  function automatic logic [23:0] data_key(int b, logic [14:0] row, logic [3:0] col, bit beat);
    return {b[3:0], row, col, beat};
  endfunction

  function automatic logic [255:0] stored_beat(logic [23:0] key);
    if (mem.exists(key)) return mem[key];
    return unwritten_beat(PC, key[23:20], key[19:5], key[4:1], key[0]);
  endfunction

  function automatic logic [511:0] peek_unit(int b, int row, int col);
    return {
      stored_beat(data_key(b, 15'(row), 4'(col), 1'b1)),
      stored_beat(data_key(b, 15'(row), 4'(col), 1'b0))
    };
  endfunction

  function automatic void clear_counters();
    for (int i = 0; i < 16; i++) row_count[i] = 0;
    for (int i = 0; i < 4; i++) col_count[i] = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      refpb_count[b] = 0;
      refresh_count[b] = 0;
      refresh_gap_max_ps[b] = 0;
    end
    write_beat_count = 0;
    read_beat_count  = 0;
  endfunction

  // refresh configuration, taken at the next configuration load like the design's
  task automatic set_refresh_cfg(input int postpone_bound, input int mode,
                                 input int pull_in = int'(PHC_CFG_RST_REF_PULL));
    postpone_next = postpone_bound;
    refresh_mode_next = mode;
    pull_in_next = pull_in;
  endtask

  // INIT.RESET_HOLD as the testbench wrote it, loaded at the grant of the next initialization
  task automatic set_reset_hold(input int cycles);
    reset_hold_next = cycles;
  endtask

  // refresh requirement
  // demand is the time since the bank's last REFab or REFpb, or since device reset release or
  // SRX, each clock period counted twice while temp_hot is high. The debt runs from minus the
  // pull-in bound to P, so a refresh pulled in early can be followed by P postponed ones, and the
  // limit is (P + pull-in + 1) x 3,900 ns in all-bank mode. In per-bank mode a bank can be first
  // in one round of 16 and last in the next, 31 REFpb later, so the limit is
  // (P + pull-in + 31) x 3,900 / 16 ns. The forced close needs no room of its own, because the
  // debt bound already holds the claim inside the interval.
  // The tick rule adds temp_allowance. The flag passes a two-flop synchronizer, so the engine
  // counts the two periods after a rise at the cool rate, and a fall leaves the count running to
  // the full interval, so the hot cycles since the last tick (less than (N - 1) >> 1) count
  // double without a tick for them. Each rise adds two periods and each fall the hot periods
  // since the window start or the previous fall, at most (N - 1) >> 1.
  function automatic longint gap_limit_ps(int b);
    longint allowance_ps;
    if (refresh_mode == REF_PER_BANK)
      allowance_ps = (longint'(postpone) + longint'(pull_in) + 31) * REFI_PS / 16;
    else allowance_ps = (longint'(postpone) + longint'(pull_in) + 1) * REFI_PS;
    return allowance_ps + temp_allowance_ps[b];
  endfunction

  // A rise sampled at this edge or the one before still has synchronizer periods to come.
  function automatic void restart_window(int b);
    demand_ps[b] = 0;
    temp_allowance_ps[b] = (cycle - last_rise <= 1) ? 2 * last_dt : 0;
    hot_run[b] = 0;
    gap_flagged[b] = 1'b0;
  endfunction

  function automatic bit refresh_checked();
    return !in_reset && power != SELF_REFRESH && refresh_mode != REF_OFF;
  endfunction

  function automatic void check_gap(int b);
    if (refresh_checked() && !gap_flagged[b] && demand_ps[b] > gap_limit_ps(b)) begin
      gap_flagged[b] = 1'b1;
      fail("refresh requirement", $sformatf(
           "bank %0d not refreshed for %0d ps weighted (P %0d, pull-in %0d, %s mode), limit %0d ps",
           b,
           demand_ps[b],
           postpone,
           pull_in,
           refresh_mode == REF_PER_BANK ? "per-bank" : "all-bank",
           gap_limit_ps(
               b
           )
           ));
    end
  endfunction

  function automatic void refreshed(int b);
    check_gap(b);
    refresh_count[b]++;
    if (refresh_checked() && demand_ps[b] > refresh_gap_max_ps[b])
      refresh_gap_max_ps[b] = demand_ps[b];
    restart_window(b);
  endfunction

  function automatic void track_refresh(longint dt);
    longint weight;
    int half;
    int credit;
    bit rise;
    bit fall;

    if (!refresh_checked()) return;
    half = ((refresh_mode == REF_PER_BANK ? tbl.refi_pb : tbl.refi_ab) - 1) >> 1;
    weight = (temp_hot === 1'b1) ? 2 : 1;
    rise = (temp_hot === 1'b1) && !hot_q;
    fall = (temp_hot !== 1'b1) && hot_q;
    if (rise) last_rise = cycle;
    for (int b = 0; b < NUM_BANKS; b++) begin
      demand_ps[b] += dt * weight;
      if (rise) temp_allowance_ps[b] += 2 * dt;
      if (fall) begin
        credit = (hot_run[b] < half) ? hot_run[b] : half;
        temp_allowance_ps[b] += longint'(credit) * dt;
        hot_run[b] = 0;
      end
      if (weight == 2) hot_run[b]++;
      check_gap(b);
    end
  endfunction

  function automatic void count_ticks(bit rise, bit fall);
    int full;
    int half;
    if (!refresh_checked()) return;
    full = (refresh_mode == REF_PER_BANK ? tbl.refi_pb : tbl.refi_ab) - 1;
    half = full >> 1;
    if (full < 1) full = 1;
    if (half < 1) half = 1;
    tick_credit += (temp_hot === 1'b1) ? 1.0 / real'(half) : 1.0 / real'(full);
    if (rise || fall) tick_credit += 1.0;
  endfunction

  function automatic void count_ref(logic [3:0] t);
    int allowed;
    if (!refresh_checked()) return;
    if (!((t == PHC_ROW_REFPB && refresh_mode == REF_PER_BANK) ||
          (t == PHC_ROW_REFAB && refresh_mode == REF_ALL_BANK)))
      return;
    refs_since_load++;
    if (!ref_count_on) return;
    ref_count_checked++;
    allowed = int'($floor(tick_credit)) + pull_in;
    if (refs_since_load > allowed)
      fail("refresh count", $sformatf(
           "%s is REF %0d since the load, the ticks so far and pull-in bound %0d allow %0d",
           row_name(
               t
           ),
           refs_since_load,
           pull_in,
           allowed
           ));
  endfunction

  // The grant is the configuration load, so a table or REF_CTRL write after it waits for the
  // next handshake. An SRX with no grant since SRE is reported, and the model then goes on with
  // the register image at SRX.
  function automatic void take_grant();
    grant_seen = 1'b1;
    grant_tbl = table_store[point];
    for (int i = 0; i < NUM_MODE_REGS; i++) grant_modes[i] = mode_store[point][i];
    grant_postpone = postpone_next;
    grant_pull_in = pull_in_next;
    grant_mode = refresh_mode_next;
  endfunction

  // configuration in force from the release or SRX, which restarts the refresh windows and the
  // mode-register writes
  function automatic void load_configuration();
    if (!grant_seen) take_grant();
    tbl = grant_tbl;
    postpone = grant_postpone;
    pull_in = grant_pull_in;
    refresh_mode = grant_mode;
    for (int i = 0; i < NUM_MODE_REGS; i++) table_modes[i] = grant_modes[i];
    grant_seen = 1'b0;
    exit_mr_next = 0;
    for (int b = 0; b < NUM_BANKS; b++) restart_window(b);
    refs_since_load = 0;
    tick_credit = 2.0 / real'(((refresh_mode == REF_PER_BANK ? tbl.refi_pb : tbl.refi_ab) > 1) ?
                              (refresh_mode == REF_PER_BANK ? tbl.refi_pb : tbl.refi_ab) - 1 : 1);
  endfunction

  function automatic void clear_device();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = 1'b0;
      bank_row[b] = '0;
      t_act[b] = NEVER;
      t_pre[b] = NEVER;
      t_rd[b] = NEVER;
      t_wr[b] = NEVER;
      t_refpb[b] = NEVER;
      restart_window(b);
    end
    for (int g = 0; g < 4; g++) begin
      t_act_bg[g] = NEVER;
      t_rd_bg[g] = NEVER;
      t_wr_bg[g] = NEVER;
      act_history[g] = NEVER;
    end
    t_rd_any = NEVER;
    t_wr_any = NEVER;
    t_refab = NEVER;
    t_mrs = NEVER;
    t_pde = NEVER;
    t_pdx = NEVER;
    t_sre = NEVER;
    t_srx = NEVER;
    power = POWER_ACTIVE;
    mem.delete();
    read_beats.delete();
    write_beats.delete();
    for (int i = 0; i < 8; i++) mode_reg[i] = '0;
    exit_mr_next = PHC_MR_NUM;
    sr_granted = 1'b0;
  endfunction

  // rules every command obeys after MRS, PDX and SRX
  function automatic void check_exit_rules(string command, int b);
    need("tMRD", command, b, t_mrs, tbl.mrd, "MRS");
    need("tXP", command, b, t_pdx, tbl.xp, "PDX");
    need("tXS", command, b, t_srx, tbl.xs, "SRX");
  endfunction

  // bank b past every rule that lets it be precharged
  function automatic void check_precharge(string command, int b);
    need("tRAS", command, b, t_act[b], tbl.ras, "ACT");
    need("tRTP", command, b, t_rd[b], tbl.rtp, "RD");
    need("WL+2+tWR", command, b, t_wr[b], tbl.wl + 2 + tbl.wr, "WR");
  endfunction

  // earliest cycle of a precharge of bank b by tRAS, tRTP and write recovery
  function automatic int precharge_from(int b);
    int from;
    from = t_act[b] + tbl.ras;
    if (t_rd[b] + tbl.rtp > from) from = t_rd[b] + tbl.rtp;
    if (t_wr[b] + tbl.wl + 2 + tbl.wr > from) from = t_wr[b] + tbl.wl + 2 + tbl.wr;
    return from;
  endfunction

  // earliest cycle of any command by tMRD, tXP and tXS
  function automatic int command_from();
    int from;
    from = t_mrs + tbl.mrd;
    if (t_pdx + tbl.xp > from) from = t_pdx + tbl.xp;
    if (t_srx + tbl.xs > from) from = t_srx + tbl.xs;
    return from;
  endfunction

  // out of reset, power-down and self-refresh, with the mode-register writes done
  function automatic bit commands_allowed();
    return !in_reset && power == POWER_ACTIVE && exit_mr_next >= PHC_MR_NUM;
  endfunction

  // every bank closed and idle, as REFab needs
  function automatic void check_all_idle(string command);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_open[b])
        fail("bank state", $sformatf("%s with bank %0d open to row %0d", command, b, bank_row[b]));
      need("tRP", command, b, t_pre[b], tbl.rp, "precharge");
      need("tRFCpb", command, b, t_refpb[b], tbl.rfc_pb, "REFpb");
    end
    need("tRFCab", command, -1, t_refab, tbl.rfc_ab, "REFab");
  endfunction

  function automatic void check_data_quiet(string command);
    need("RL+2", command, -1, t_rd_any, tbl.rl + 2, "RD");
    need("WL+2+tWR", command, -1, t_wr_any, tbl.wl + 2 + tbl.wr, "WR");
  endfunction

  // column command
  function automatic void check_col(logic [1:0] t, int b);
    string command;
    int g;
    bit is_read;
    command = col_name(t);
    g = b / 4;
    is_read = (t == PHC_COL_RD || t == PHC_COL_RDA);

    if (power == POWER_DOWN)
      fail("power state", $sformatf("%s%s during power-down", command, bank_name(b)));
    if (power == SELF_REFRESH)
      fail("power state", $sformatf("%s%s during self-refresh", command, bank_name(b)));
    if (!bank_open[b]) fail("bank state", $sformatf("%s to closed%s", command, bank_name(b)));
    if (exit_mr_next < PHC_MR_NUM)
      fail("exit sequence", $sformatf(
           "%s%s before MR%0d of the mode-register writes", command, bank_name(b), exit_mr_next));
    check_exit_rules(command, b);

    if (is_read) begin
      need("tRCDRD", command, b, t_act[b], tbl.rcd_rd, "ACT");
      for (int h = 0; h < 4; h++) begin
        if (h == g) begin
          need("tCCD_L", command, b, t_rd_bg[h], tbl.ccd_l, "RD in the same bank group");
          need("WL+2+tWTR_L", command, b, t_wr_bg[h], tbl.wl + 2 + tbl.wtr_l,
               "WR in the same bank group");
        end else begin
          need("tCCD_S", command, b, t_rd_bg[h], tbl.ccd_s, "RD in bank group", h);
          need("WL+2+tWTR_S", command, b, t_wr_bg[h], tbl.wl + 2 + tbl.wtr_s, "WR in bank group",
               h);
        end
      end
    end else begin
      need("tRCDWR", command, b, t_act[b], tbl.rcd_wr, "ACT");
      need("tRTW", command, b, t_rd_any, tbl.rtw, "RD");
      for (int h = 0; h < 4; h++) begin
        if (h == g) need("tCCD_L", command, b, t_wr_bg[h], tbl.ccd_l, "WR in the same bank group");
        else need("tCCD_S", command, b, t_wr_bg[h], tbl.ccd_s, "WR in bank group", h);
      end
    end
  endfunction

  function automatic void apply_col(logic [1:0] t, int b, logic [3:0] col);
    int g;
    int auto_pre;
    logic [23:0] key;
    g = b / 4;
    col_count[t]++;

    if (t == PHC_COL_RD || t == PHC_COL_RDA) begin
      t_rd[b] = cycle;
      t_rd_bg[g] = cycle;
      t_rd_any = cycle;
      for (int beat = 0; beat < 2; beat++) begin
        int due;
        due = cycle + tbl.rl - 1 + beat;
        key = data_key(b, bank_row[b], col, beat[0]);
        if (read_beats.exists(due))
          fail("read data bus", $sformatf(
               "%s%s beat %0d collides with an earlier read's beat", col_name(t), bank_name(b), beat
               ));
        read_beats[due] = stored_beat(key);
      end
      if (t == PHC_COL_RDA && bank_open[b]) begin
        auto_pre = cycle + tbl.rtp;
        if (t_act[b] + tbl.ras > auto_pre) auto_pre = t_act[b] + tbl.ras;
        if (t_wr[b] + tbl.wl + 2 + tbl.wr > auto_pre) auto_pre = t_wr[b] + tbl.wl + 2 + tbl.wr;
        bank_open[b] = 1'b0;
        t_pre[b] = auto_pre;
      end
    end else begin
      t_wr[b] = cycle;
      t_wr_bg[g] = cycle;
      t_wr_any = cycle;
      for (int beat = 0; beat < 2; beat++) begin
        int due;
        due = cycle + tbl.wl + beat;
        if (write_beats.exists(due))
          fail("write data bus", $sformatf(
               "%s%s beat %0d is due with an earlier write's beat", col_name(t), bank_name(b), beat
               ));
        write_beats[due] = '{key: data_key(b, bank_row[b], col, beat[0]), issued: cycle};
      end
      if (t == PHC_COL_WRA && bank_open[b]) begin
        auto_pre = cycle + tbl.wl + 2 + tbl.wr;
        if (t_act[b] + tbl.ras > auto_pre) auto_pre = t_act[b] + tbl.ras;
        if (t_rd[b] + tbl.rtp > auto_pre) auto_pre = t_rd[b] + tbl.rtp;
        bank_open[b] = 1'b0;
        t_pre[b] = auto_pre;
      end
    end
  endfunction

  // row command
  function automatic void check_row(logic [3:0] t, int b, logic [14:0] addr);
    string command;
    int g;
    command = row_name(t);
    g = b / 4;

    if (t > PHC_ROW_SRX) begin
      fail("row type", $sformatf("unknown %s", command));
      return;
    end

    // fields a command does not use
    case (t)
      PHC_ROW_ACT: ;
      PHC_ROW_PRE, PHC_ROW_REFPB:
      if (addr != '0)
        fail("unused field", $sformatf("%s%s with row address %h", command, bank_name(b), addr));
      PHC_ROW_MRS:
      if (b != 0 || (addr >> (PHC_MR_IDX_LSB + PHC_MR_IDX_W)) != '0)
        fail("unused field", $sformatf("MRS with bank %0d and row address %h", b, addr));
      default:
      if (b != 0 || addr != '0)
        fail("unused field", $sformatf("%s with bank %0d and row address %h", command, b, addr));
    endcase

    if (power == POWER_DOWN && t != PHC_ROW_PDX)
      fail("power state", $sformatf("%s during power-down", command));
    if (power == SELF_REFRESH && t != PHC_ROW_SRX)
      fail("power state", $sformatf("%s during self-refresh", command));
    if (t == PHC_ROW_PDX && power != POWER_DOWN) fail("power state", "PDX outside power-down");
    if (t == PHC_ROW_SRX && power != SELF_REFRESH) fail("power state", "SRX outside self-refresh");
    if (t == PHC_ROW_SRX && (clk_req === 1'b1 || clk_ack === 1'b1))
      fail("clock change", "SRX during the clock-change handshake");

    // every self-refresh belongs to a switch, whose handshake is granted before SRX
    if (t == PHC_ROW_SRX && power == SELF_REFRESH && !sr_granted)
      fail("clock change", "SRX with no granted clock-change handshake since SRE");

    // after the release and after SRX the first commands are MR0 to MR7 in index order
    if (exit_mr_next < PHC_MR_NUM) begin
      if (t != PHC_ROW_MRS)
        fail("exit sequence", $sformatf(
             "%s before MR%0d of the mode-register writes", command, exit_mr_next));
      else if (int'(addr[PHC_MR_IDX_LSB+:PHC_MR_IDX_W]) != exit_mr_next)
        fail("exit sequence", $sformatf(
             "MRS to MR%0d where MR%0d is due", addr[PHC_MR_IDX_LSB+:PHC_MR_IDX_W], exit_mr_next));
    end

    case (t)
      PHC_ROW_PDX: need("tPD", command, -1, t_pde, tbl.pd, "PDE");
      PHC_ROW_SRX: need("tCKESR", command, -1, t_sre, sre_tbl.ckesr, "SRE");
      default:
      check_exit_rules(command,
                       (t == PHC_ROW_ACT || t == PHC_ROW_PRE || t == PHC_ROW_REFPB) ? b : -1);
    endcase

    case (t)
      PHC_ROW_ACT: begin
        if (bank_open[b])
          fail("bank state", $sformatf("ACT%s already open to row %0d", bank_name(b), bank_row[b]));
        need("tRP", command, b, t_pre[b], tbl.rp, "precharge");
        need("tRC", command, b, t_act[b], tbl.rc, "ACT");
        need("tRFCpb", command, b, t_refpb[b], tbl.rfc_pb, "REFpb");
        need("tRFCab", command, b, t_refab, tbl.rfc_ab, "REFab");
        // the activate spacing binds other banks only, the same bank is bound by tRC
        for (int c = 0; c < NUM_BANKS; c++) begin
          if (c != b && c / 4 == g)
            need("tRRD_L", command, b, t_act[c], tbl.rrd_l, "ACT of bank", c);
          else if (c != b) need("tRRD_S", command, b, t_act[c], tbl.rrd_s, "ACT of bank", c);
        end
        for (int c = 0; c < NUM_BANKS; c++)
        if (c != b) need("tRREFD", command, b, t_refpb[c], tbl.rrefd, "REFpb of bank", c);
        need("tFAW", command, b, act_history[0], tbl.faw, "the fourth ACT before it");
      end

      PHC_ROW_PRE: begin
        if (!bank_open[b]) fail("bank state", $sformatf("PRE to closed%s", bank_name(b)));
        else check_precharge(command, b);
      end

      PHC_ROW_PREA: begin
        for (int c = 0; c < NUM_BANKS; c++) if (bank_open[c]) check_precharge(command, c);
      end

      PHC_ROW_REFPB: begin
        if (bank_open[b])
          fail("bank state", $sformatf("REFpb%s open to row %0d", bank_name(b), bank_row[b]));
        need("tRP", command, b, t_pre[b], tbl.rp, "precharge");
        need("tRFCpb", command, b, t_refpb[b], tbl.rfc_pb, "REFpb of the same bank");
        need("tRFCab", command, b, t_refab, tbl.rfc_ab, "REFab");
        for (int c = 0; c < NUM_BANKS; c++) begin
          if (c != b) begin
            need("tRREFD", command, b, t_refpb[c], tbl.rrefd, "REFpb of bank", c);
            need("tRRD_S", command, b, t_act[c], tbl.rrd_s, "ACT of bank", c);
          end
        end
      end

      PHC_ROW_REFAB: check_all_idle(command);

      PHC_ROW_MRS: begin
        check_all_idle(command);
        if (int'(addr[PHC_MR_IDX_LSB+:PHC_MR_IDX_W]) >= PHC_MR_NUM)
          fail("MRS", $sformatf(
               "mode register %0d does not exist", addr[PHC_MR_IDX_LSB+:PHC_MR_IDX_W]));
        else if (addr[PHC_MR_VAL_LSB+:PHC_MR_VAL_W] !== table_modes[addr[PHC_MR_IDX_LSB+:3]])
          fail("MR value", $sformatf(
               "MRS writes %h to MR%0d, the active table holds %h",
               addr[PHC_MR_VAL_LSB+:PHC_MR_VAL_W],
               addr[PHC_MR_IDX_LSB+:PHC_MR_IDX_W],
               table_modes[addr[PHC_MR_IDX_LSB+:3]]
               ));
      end

      PHC_ROW_PDE: check_data_quiet(command);

      PHC_ROW_SRE: begin
        check_all_idle(command);
        check_data_quiet(command);
      end

      default: ;
    endcase
  endfunction

  function automatic void apply_row(logic [3:0] t, int b, logic [14:0] addr);
    int g;
    g = b / 4;
    if (t > PHC_ROW_SRX) return;
    row_count[t]++;

    case (t)
      PHC_ROW_ACT: begin
        bank_open[b] = 1'b1;
        bank_row[b] = addr;
        t_act[b] = cycle;
        t_act_bg[g] = cycle;
        for (int i = 0; i < 3; i++) act_history[i] = act_history[i+1];
        act_history[3] = cycle;
      end

      // a precharge of a closed bank restarts its tRP as well
      PHC_ROW_PRE: begin
        bank_open[b] = 1'b0;
        t_pre[b] = cycle;
      end

      PHC_ROW_PREA: begin
        for (int c = 0; c < NUM_BANKS; c++) begin
          bank_open[c] = 1'b0;
          t_pre[c] = cycle;
        end
      end

      PHC_ROW_REFPB: begin
        t_refpb[b] = cycle;
        refpb_count[b]++;
        refreshed(b);
        count_ref(t);
      end

      PHC_ROW_REFAB: begin
        t_refab = cycle;
        for (int c = 0; c < NUM_BANKS; c++) refreshed(c);
        count_ref(t);
      end

      PHC_ROW_MRS: begin
        t_mrs = cycle;
        if (exit_mr_next < PHC_MR_NUM)
          exit_mr_next = int'(addr[PHC_MR_IDX_LSB+:PHC_MR_IDX_W]) + 1;
        if (int'(addr[PHC_MR_IDX_LSB+:PHC_MR_IDX_W]) < PHC_MR_NUM)
          mode_reg[addr[PHC_MR_IDX_LSB+:3]] = addr[PHC_MR_VAL_LSB+:PHC_MR_VAL_W];
      end

      PHC_ROW_PDE: begin
        power = POWER_DOWN;
        t_pde = cycle;
      end

      PHC_ROW_PDX: begin
        power = POWER_ACTIVE;
        t_pdx = cycle;
      end

      PHC_ROW_SRE: begin
        for (int c = 0; c < NUM_BANKS; c++) check_gap(c);
        power = SELF_REFRESH;
        t_sre = cycle;
        sre_tbl = tbl;
        ack_rise = NEVER;
        grant_seen = 1'b0;
        sr_granted = 1'b0;
        // SRE needs every earlier spacing met, so after SRX only tXS binds, counted in the new
        // table's cycles
        for (int c = 0; c < NUM_BANKS; c++) begin
          t_act[c] = NEVER;
          t_pre[c] = NEVER;
          t_rd[c] = NEVER;
          t_wr[c] = NEVER;
          t_refpb[c] = NEVER;
        end
        for (int g = 0; g < 4; g++) begin
          t_act_bg[g] = NEVER;
          t_rd_bg[g] = NEVER;
          t_wr_bg[g] = NEVER;
          act_history[g] = NEVER;
        end
        t_rd_any = NEVER;
        t_wr_any = NEVER;
        t_refab = NEVER;
        t_mrs = NEVER;
        t_pde = NEVER;
        t_pdx = NEVER;
      end

      PHC_ROW_SRX: begin
        power = POWER_ACTIVE;
        t_srx = cycle;
        load_configuration();
      end

      default: ;
    endcase
  endfunction

  // write data of the WR commands due this cycle
  function automatic void take_write_data();
    write_beat_t due;
    logic [255:0] merged;
    if (write_beats.exists(cycle)) begin
      due = write_beats[cycle];
      write_beats.delete(cycle);
      if (wdata_valid !== 1'b1) begin
        fail("write data", $sformatf(
             "beat %0d of WR at cycle %0d%s missing at WL%s",
             due.key[0],
             due.issued,
             bank_name(
                 int'(due.key[23:20])
             ),
             due.key[0] ? "+1" : ""
             ));
        return;
      end
      merged = stored_beat(due.key);
      for (int i = 0; i < 32; i++) begin
        if (wstrb[i] === 1'b1) begin
          if ($isunknown(wdata[8*i+:8]))
            fail("write data", $sformatf(
                 "unknown value in written byte %0d of WR at cycle %0d", i, due.issued));
          merged[8*i+:8] = wdata[8*i+:8];
        end else if (wstrb[i] !== 1'b0) begin
          fail("write data", $sformatf("unknown strobe %0d of WR at cycle %0d", i, due.issued));
        end
      end
      mem[due.key] = merged;
      write_beat_count++;
    end else if (wdata_valid === 1'b1) begin
      fail("write data", "write beat with no WR due at this cycle");
    end else if (wdata_valid !== 1'b0) begin
      fail("write data", "unknown write data valid");
    end
  endfunction

  // The hold counts the edges at which the device reset is still sampled low after the edge at
  // which the handshake completes.
  function automatic void check_reset_hold();
    if (handshake_done == NEVER) begin
      fail("reset hold", "device reset released without a completed clock-change handshake");
      return;
    end
    last_reset_held = cycle - handshake_done - 1;
    reset_holds_checked++;
    if (last_reset_held < reset_hold)
      fail("reset hold", $sformatf(
           "device reset released %0d cycles after the clock-change handshake, INIT.RESET_HOLD %0d",
           last_reset_held,
           reset_hold
           ));
  endfunction

  // clock edge
  always @(posedge clk) begin
    longint now;
    longint dt;
    int row_bank;
    int col_bank;
    bit row_on;
    bit col_on;

    cycle++;
    now = $time;
    dt = now - last_edge_ps;
    last_edge_ps = now;
    last_dt = dt;

    if (dev_reset_n !== 1'b1) begin
      // a device reset comes only with a controller reset, which also resets the registers
      if (!in_reset) begin
        in_reset = 1'b1;
        clear_device();
        table_store_reset();
        postpone_next = int'(PHC_CFG_RST_REF_POST);
        pull_in_next = int'(PHC_CFG_RST_REF_PULL);
        refresh_mode_next = REF_PER_BANK;
        reset_hold_next = int'(PHC_CFG_RST_RESET_HOLD);
        reset_hold = int'(PHC_CFG_RST_RESET_HOLD);
        ack_q = (clk_ack === 1'b1);
        ack_rise = NEVER;
        handshake_done = NEVER;
        grant_seen = 1'b0;
      end

      // Only an acknowledge that rises in the reset counts, so a stale one from a cut switch does
      // not. The two synchronizer flops put the grant and the completion one edge after the
      // acknowledge is first sampled high or low.
      if (clk_ack === 1'b1) begin
        if (!ack_q) begin
          ack_rise = cycle;
          handshake_done = NEVER;
        end
        if (ack_rise != NEVER && cycle == ack_rise + 1) begin
          reset_hold = reset_hold_next;
          take_grant();
        end
      end else if (ack_q && ack_rise != NEVER) begin
        handshake_done = cycle + 1;
      end
      ack_q = (clk_ack === 1'b1);
      if (row_valid === 1'b1)
        fail("device reset", $sformatf("%s during device reset", row_name(row_type)));
      if (col_valid === 1'b1)
        fail("device reset", $sformatf("%s during device reset", col_name(col_type)));
      if (wdata_valid === 1'b1) fail("device reset", "write beat during device reset");
      last_point = point;
      hot_q = (temp_hot === 1'b1);
      req_q = (clk_req === 1'b1);
      rdata_valid <= 1'b0;
    end else begin
      if (in_reset) begin
        in_reset = 1'b0;
        check_reset_hold();
        clear_device();
        load_configuration();
        last_point = point;
      end

      // handshake of a frequency switch, requested tCKESR after SRE in cycles of the old table
      if (clk_req === 1'b1 && !req_q) begin
        requested_point = clk_point;
        if (power != SELF_REFRESH)
          fail("clock change", "clock-change request outside self-refresh and device reset");
        else need("tCKESR", "clock-change request", -1, t_sre, sre_tbl.ckesr, "SRE");
      end
      req_q = (clk_req === 1'b1);
      if (clk_ack === 1'b1 && !ack_q) ack_rise = cycle;

      // an acknowledge with another point than requested is no grant, the block asks again
      if (power == SELF_REFRESH && clk_ack === 1'b1 && ack_rise != NEVER && cycle == ack_rise + 1 &&
          clk_ack_point === requested_point) begin
        take_grant();
        sr_granted = 1'b1;
      end
      ack_q = (clk_ack === 1'b1);

      // clock changes only while the device cannot see them
      if (point !== last_point) begin
        if (power != SELF_REFRESH)
          fail("clock change", $sformatf(
               "point %0d to %0d outside self-refresh and device reset", last_point, point));
        last_point = point;
      end

      track_refresh(dt);
      count_ticks((temp_hot === 1'b1) && !hot_q, (temp_hot !== 1'b1) && hot_q);
      hot_q = (temp_hot === 1'b1);

      take_write_data();

      // sample the command buses
      row_on = 1'b0;
      col_on = 1'b0;
      if (row_valid === 1'b1) begin
        row_on = 1'b1;
        if ($isunknown({row_type, row_bg, row_ba, row_addr})) begin
          fail("unknown field", "row command with unknown type, bank or address");
          row_on = 1'b0;
        end
      end else if (row_valid !== 1'b0) begin
        fail("unknown field", "unknown row command valid");
      end
      if (col_valid === 1'b1) begin
        col_on = 1'b1;
        if ($isunknown({col_type, col_bg, col_ba, col_addr})) begin
          fail("unknown field", "column command with unknown type, bank or column");
          col_on = 1'b0;
        end
      end else if (col_valid !== 1'b0) begin
        fail("unknown field", "unknown column command valid");
      end
      row_bank = int'({row_bg, row_ba});
      col_bank = int'({col_bg, col_ba});

      // both checked against the state before this cycle
      if (row_on && col_on) begin
        if ((row_type == PHC_ROW_ACT || row_type == PHC_ROW_PRE || row_type == PHC_ROW_REFPB) &&
            row_bank == col_bank)
          fail("one bank per cycle", $sformatf(
               "%s and %s to%s in one cycle",
               row_name(
                   row_type
               ),
               col_name(
                   col_type
               ),
               bank_name(
                   row_bank
               )
               ));
        if (row_type == PHC_ROW_PREA || row_type == PHC_ROW_REFAB || row_type == PHC_ROW_MRS ||
            row_type == PHC_ROW_PDE || row_type == PHC_ROW_SRE)
          fail("one bank per cycle", $sformatf(
               "%s beside %s%s in one cycle",
               row_name(
                   row_type
               ),
               col_name(
                   col_type
               ),
               bank_name(
                   col_bank
               )
               ));
      end
      if (col_on) begin
        earliest = NEVER;
        earliest_rule = "";
        check_col(col_type, col_bank);
        if (command_log_on)
          command_log.push_back('{cycle, 1'b0, int'(col_type), col_bank, earliest, earliest_rule});
      end
      if (row_on) begin
        earliest = NEVER;
        earliest_rule = "";
        check_row(row_type, row_bank, row_addr);
        if (command_log_on)
          command_log.push_back('{cycle, 1'b1, int'(row_type), row_bank, earliest, earliest_rule});
      end
      if (col_on) apply_col(col_type, col_bank, col_addr);
      if (row_on) apply_row(row_type, row_bank, row_addr);

      // read data of earlier RD commands
      if (read_beats.exists(cycle)) begin
        rdata_valid <= 1'b1;
        rdata <= read_beats[cycle];
        read_beats.delete(cycle);
        read_beat_count++;
      end else begin
        rdata_valid <= 1'b0;
      end
    end
  end

  // end of test
  task automatic check_final();
    longint longest_gap;
    longest_gap = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      check_gap(b);
      if (refresh_gap_max_ps[b] > longest_gap) longest_gap = refresh_gap_max_ps[b];
    end
    if (write_beats.size() != 0)
      $display(
          "NOTE pc%0d: %0d write beats still due at the end of the test", PC, write_beats.size()
      );
    if (read_beats.size() != 0)
      $display(
          "NOTE pc%0d: %0d read beats still due at the end of the test", PC, read_beats.size()
      );
    $display(
        "pc%0d device: ACT %0d PRE %0d PREA %0d REFab %0d REFpb %0d MRS %0d PDE %0d SRE %0d RD %0d RDA %0d WR %0d WRA %0d errors %0d",
        PC, row_count[PHC_ROW_ACT], row_count[PHC_ROW_PRE], row_count[PHC_ROW_PREA],
        row_count[PHC_ROW_REFAB], row_count[PHC_ROW_REFPB], row_count[PHC_ROW_MRS],
        row_count[PHC_ROW_PDE], row_count[PHC_ROW_SRE], col_count[PHC_COL_RD],
        col_count[PHC_COL_RDA], col_count[PHC_COL_WR], col_count[PHC_COL_WRA], errors);
    $display("pc%0d device: longest weighted refresh gap %0d ns", PC, longest_gap / 1000);
    $display("pc%0d device: %0d reset holds checked, the last %0d cycles against %0d", PC,
             reset_holds_checked, last_reset_held, reset_hold);
  endtask

endmodule
