`timescale 1ps / 1ps

package phc_dev_pkg;

  // timing table of one point, every value in controller cycles
  typedef struct {
    int rl;
    int wl;
    int rcd_rd;
    int rcd_wr;
    int rp;
    int ras;
    int rc;
    int rtp;
    int wr;
    int rrd_s;
    int rrd_l;
    int faw;
    int ccd_s;
    int ccd_l;
    int wtr_s;
    int wtr_l;
    int rtw;
    int rfc_ab;
    int rfc_pb;
    int rrefd;
    int mrd;
    int xp;
    int xs;
    int ckesr;
    int pd;
    int refi_ab;
    int refi_pb;
    int refwait;
  } phc_timing_t;

  localparam int NUM_FIELDS = 28;
  localparam int FIRST_MODE_FIELD = 28;
  localparam int NUM_MODE_REGS = 8;
  localparam int NUM_POINTS = 3;
  localparam int NUM_BANKS = 16;

  // reset tables of the reference device (333, 200 and 100 MHz)
  localparam phc_timing_t RESET_TABLE_P0 = '{
      rl: 7,
      wl: 2,
      rcd_rd: 3,
      rcd_wr: 3,
      rp: 3,
      ras: 6,
      rc: 7,
      rtp: 1,
      wr: 3,
      rrd_s: 1,
      rrd_l: 1,
      faw: 5,
      ccd_s: 2,
      ccd_l: 2,
      wtr_s: 1,
      wtr_l: 2,
      rtw: 8,
      rfc_ab: 87,
      rfc_pb: 54,
      rrefd: 3,
      mrd: 5,
      xp: 4,
      xs: 90,
      ckesr: 4,
      pd: 4,
      refi_ab: 1300,
      refi_pb: 82,
      refwait: 16
  };

  localparam phc_timing_t RESET_TABLE_P1 = '{
      rl: 6,
      wl: 2,
      rcd_rd: 2,
      rcd_wr: 2,
      rp: 2,
      ras: 4,
      rc: 4,
      rtp: 1,
      wr: 2,
      rrd_s: 1,
      rrd_l: 1,
      faw: 3,
      ccd_s: 2,
      ccd_l: 2,
      wtr_s: 1,
      wtr_l: 1,
      rtw: 7,
      rfc_ab: 52,
      rfc_pb: 32,
      rrefd: 2,
      mrd: 3,
      xp: 2,
      xs: 54,
      ckesr: 2,
      pd: 2,
      refi_ab: 780,
      refi_pb: 49,
      refwait: 8
  };

  localparam phc_timing_t RESET_TABLE_P2 = '{
      rl: 5,
      wl: 2,
      rcd_rd: 2,
      rcd_wr: 2,
      rp: 1,
      ras: 2,
      rc: 2,
      rtp: 1,
      wr: 1,
      rrd_s: 1,
      rrd_l: 1,
      faw: 2,
      ccd_s: 2,
      ccd_l: 2,
      wtr_s: 1,
      wtr_l: 1,
      rtw: 6,
      rfc_ab: 26,
      rfc_pb: 16,
      rrefd: 1,
      mrd: 2,
      xp: 1,
      xs: 27,
      ckesr: 1,
      pd: 1,
      refi_ab: 390,
      refi_pb: 25,
      refwait: 2
  };

  // clock period of each point
  localparam longint PERIOD_PS[NUM_POINTS] = '{3000, 5000, 10000};

  // refresh requirement of the device, independent of the tables
  localparam longint REFI_PS = 3_900_000;
  localparam longint REFI_PB_PS = REFI_PS / 16;

  function automatic longint refresh_interval_ps(bit per_bank, bit hot);
    longint interval;
    interval = per_bank ? REFI_PB_PS : REFI_PS;
    return hot ? interval / 2 : interval;
  endfunction

  // refresh configuration values
  localparam int REF_OFF = 0;
  localparam int REF_ALL_BANK = 1;
  localparam int REF_PER_BANK = 2;

  function automatic phc_timing_t reset_table(int point);
    case (point)
      1: return RESET_TABLE_P1;
      2: return RESET_TABLE_P2;
      default: return RESET_TABLE_P0;
    endcase
  endfunction

  // field access in register order (field i at table base + 4*i)
  function automatic int table_field(phc_timing_t t, int index);
    case (index)
      0: return t.rl;
      1: return t.wl;
      2: return t.rcd_rd;
      3: return t.rcd_wr;
      4: return t.rp;
      5: return t.ras;
      6: return t.rc;
      7: return t.rtp;
      8: return t.wr;
      9: return t.rrd_s;
      10: return t.rrd_l;
      11: return t.faw;
      12: return t.ccd_s;
      13: return t.ccd_l;
      14: return t.wtr_s;
      15: return t.wtr_l;
      16: return t.rtw;
      17: return t.rfc_ab;
      18: return t.rfc_pb;
      19: return t.rrefd;
      20: return t.mrd;
      21: return t.xp;
      22: return t.xs;
      23: return t.ckesr;
      24: return t.pd;
      25: return t.refi_ab;
      26: return t.refi_pb;
      27: return t.refwait;
      default: return 0;
    endcase
  endfunction

  function automatic void set_table_field(ref phc_timing_t t, input int index, input int value);
    case (index)
      0: t.rl = value;
      1: t.wl = value;
      2: t.rcd_rd = value;
      3: t.rcd_wr = value;
      4: t.rp = value;
      5: t.ras = value;
      6: t.rc = value;
      7: t.rtp = value;
      8: t.wr = value;
      9: t.rrd_s = value;
      10: t.rrd_l = value;
      11: t.faw = value;
      12: t.ccd_s = value;
      13: t.ccd_l = value;
      14: t.wtr_s = value;
      15: t.wtr_l = value;
      16: t.rtw = value;
      17: t.rfc_ab = value;
      18: t.rfc_pb = value;
      19: t.rrefd = value;
      20: t.mrd = value;
      21: t.xp = value;
      22: t.xs = value;
      23: t.ckesr = value;
      24: t.pd = value;
      25: t.refi_ab = value;
      26: t.refi_pb = value;
      27: t.refwait = value;
      default: ;
    endcase
  endfunction

  // register image of the three tables
  // Tests write this store whenever they write a table register. A device model takes the
  // entry of its point at every configuration load (device reset release and SRX), as the
  // design does, so a table written ahead of a switch is checked only from that switch on.
  // A device reset returns the store to the reset tables, as the controller reset does.
  // The MR0 to MR7 fields (8 bits, reset 0) are kept beside the timing fields.
  phc_timing_t table_store[NUM_POINTS] = '{RESET_TABLE_P0, RESET_TABLE_P1, RESET_TABLE_P2};
  logic [7:0] mode_store[NUM_POINTS][NUM_MODE_REGS] = '{default: '0};

  function automatic void table_store_reset();
    for (int p = 0; p < NUM_POINTS; p++) begin
      table_store[p] = reset_table(p);
      for (int i = 0; i < NUM_MODE_REGS; i++) mode_store[p][i] = '0;
    end
  endfunction

  function automatic void table_store_write(int point, int index, int value);
    if (point < 0 || point >= NUM_POINTS) return;
    if (index >= FIRST_MODE_FIELD && index < FIRST_MODE_FIELD + NUM_MODE_REGS)
      mode_store[point][index-FIRST_MODE_FIELD] = value[7:0];
    else set_table_field(table_store[point], index, value);
  endfunction

  function automatic void table_store_set(int point, phc_timing_t t);
    if (point >= 0 && point < NUM_POINTS) table_store[point] = t;
  endfunction

  // one command as a device model saw it, with the earliest cycle its timing rules allow and the
  // rule that binds it (NEVER_CYCLE and an empty name where no rule binds)
  localparam int NEVER_CYCLE = -(1 << 28);

  typedef struct {
    int cycle;
    bit row;
    int kind;
    int bank;
    int earliest;
    string binding;
  } dev_command_t;

  // error log shared by every checker
  int unsigned error_count = 0;
  int unsigned error_print_limit = 50;
  string error_rules[$];

  function automatic void report_error(string rule, string text);
    error_count++;
    error_rules.push_back(rule);
    if (error_count <= error_print_limit) $display("ERROR %0t ps [%s] %s", $time, rule, text);
    else if (error_count == error_print_limit + 1)
      $display("ERROR %0t ps: further errors are counted but not printed", $time);
  endfunction

  function automatic void error_log_clear();
    error_count = 0;
    error_rules.delete();
  endfunction

  // contents of an unwritten location
  // Word i (bits 32*i+31:32*i) of a beat that was never written holds
  // fmix32({4'hA, pc[0], bank[3:0], row[14:0], col[3:0], beat, i[2:0]}). A device reset returns
  // every location to this pattern.
  function automatic logic [31:0] fmix32(logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h85EB_CA6B;
    x = x ^ (x >> 13);
    x = x * 32'hC2B2_AE35;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [255:0] unwritten_beat(int pc, logic [3:0] bank, logic [14:0] row,
                                                  logic [3:0] col, logic beat);
    logic [255:0] data;
    for (int i = 0; i < 8; i++)
    data[32*i+:32] = fmix32({4'hA, pc[0], bank, row, col, beat, i[2:0]});
    return data;
  endfunction

endpackage
