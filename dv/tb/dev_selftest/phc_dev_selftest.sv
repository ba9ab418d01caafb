`timescale 1ps / 1ps

module phc_dev_selftest;
  import phc_dev_pkg::*;

  `include "phc_defs.vh"
  `include "phc_regmap.vh"

  logic clk;
  logic clk_req = 1'b0;
  logic [1:0] clk_point = 2'd0;
  logic clk_ack;
  logic [1:0] clk_ack_point;
  logic [1:0] point;
  logic dev_reset_n = 1'b0;
  logic row_valid = 1'b0;
  logic [3:0] row_type = '0;
  logic [1:0] row_bg = '0;
  logic [1:0] row_ba = '0;
  logic [14:0] row_addr = '0;
  logic col_valid = 1'b0;
  logic [1:0] col_type = '0;
  logic [1:0] col_bg = '0;
  logic [1:0] col_ba = '0;
  logic [3:0] col_addr = '0;
  logic wdata_valid = 1'b0;
  logic [255:0] wdata = '0;
  logic [31:0] wstrb = '0;
  logic rdata_valid;
  logic [255:0] rdata;
  logic temp_hot = 1'b0;

  // the other pseudo-channel repeats every channel-wide command unless a case drives it
  logic peer_manual = 1'b0;
  logic manual_valid = 1'b0;
  logic [3:0] manual_type = '0;
  logic [14:0] manual_addr = '0;
  logic peer_valid;
  logic [3:0] peer_type;
  logic [14:0] peer_addr;

  assign peer_valid = peer_manual ? manual_valid : (row_valid === 1'b1 && row_type inside {
      PHC_ROW_MRS, PHC_ROW_PDE, PHC_ROW_PDX, PHC_ROW_SRE, PHC_ROW_SRX});
  assign peer_type = peer_manual ? manual_type : row_type;
  assign peer_addr = peer_manual ? manual_addr : row_addr;

  phc_clkgen u_clkgen (
      .clk(clk),
      .clk_req(clk_req),
      .clk_point(clk_point),
      .clk_ack(clk_ack),
      .clk_ack_point(clk_ack_point),
      .point(point)
  );

  phc_dev_model #(
      .PC(1)
  ) u_dev (
      .clk(clk),
      .dev_reset_n(dev_reset_n),
      .clk_req(clk_req),
      .clk_point(clk_point),
      .clk_ack(clk_ack),
      .clk_ack_point(clk_ack_point),
      .row_valid(row_valid),
      .row_type(row_type),
      .row_bg(row_bg),
      .row_ba(row_ba),
      .row_addr(row_addr),
      .col_valid(col_valid),
      .col_type(col_type),
      .col_bg(col_bg),
      .col_ba(col_ba),
      .col_addr(col_addr),
      .wdata_valid(wdata_valid),
      .wdata(wdata),
      .wstrb(wstrb),
      .rdata_valid(rdata_valid),
      .rdata(rdata),
      .temp_hot(temp_hot),
      .point(point)
  );

  phc_dev_pair_check u_pair (
      .clk(clk),
      .dev_reset_n(dev_reset_n),
      .row_valid({row_valid, peer_valid}),
      .row_type({row_type, peer_type}),
      .row_addr({row_addr, peer_addr})
  );

  // table with distinct values, so a check reading the wrong field shows
  localparam phc_timing_t TEST_TABLE = '{
      rl: 12,
      wl: 4,
      rcd_rd: 7,
      rcd_wr: 6,
      rp: 5,
      ras: 17,
      rc: 24,
      rtp: 3,
      wr: 8,
      rrd_s: 2,
      rrd_l: 9,
      faw: 31,
      ccd_s: 2,
      ccd_l: 4,
      wtr_s: 3,
      wtr_l: 6,
      rtw: 13,
      rfc_ab: 40,
      rfc_pb: 27,
      rrefd: 10,
      mrd: 11,
      xp: 7,
      xs: 45,
      ckesr: 8,
      pd: 9,
      refi_ab: 1300,
      refi_pb: 82,
      refwait: 16
  };

  localparam phc_timing_t LONG_WR_TABLE = '{
      rl: 12, wl: 4, rcd_rd: 7, rcd_wr: 6, rp: 5, ras: 17, rc: 24, rtp: 3, wr: 30, rrd_s: 2, rrd_l: 9,
      faw: 31, ccd_s: 2, ccd_l: 4, wtr_s: 3, wtr_l: 6, rtw: 13, rfc_ab: 40, rfc_pb: 27, rrefd: 10,
      mrd: 11, xp: 7, xs: 45, ckesr: 8, pd: 9, refi_ab: 1300, refi_pb: 82, refwait: 16
  };
  localparam phc_timing_t LONG_RTP_TABLE = '{
      rl: 12, wl: 4, rcd_rd: 7, rcd_wr: 6, rp: 5, ras: 17, rc: 24, rtp: 40, wr: 8, rrd_s: 2, rrd_l: 9,
      faw: 31, ccd_s: 2, ccd_l: 4, wtr_s: 3, wtr_l: 6, rtw: 13, rfc_ab: 40, rfc_pb: 27, rrefd: 10,
      mrd: 11, xp: 7, xs: 45, ckesr: 8, pd: 9, refi_ab: 1300, refi_pb: 82, refwait: 16
  };

  // reset table of point 1, loaded at SRX after the switch
  localparam int POINT1_TXS = int'(PHC_TBL_RST_P1[16*PHC_TF_XS+:16]);
  localparam int POINT1_TRCDRD = int'(PHC_TBL_RST_P1[16*PHC_TF_RCDRD+:16]);
  localparam int POINT1_TMRD = int'(PHC_TBL_RST_P1[16*PHC_TF_MRD+:16]);

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strobe;
  } beat_t;

  // mode-register fields of the test table, distinct and nonzero
  localparam logic [7:0] TEST_MODES[8] = '{8'h3c, 8'h65, 8'h8e, 8'hb7, 8'he0, 8'h09, 8'h32, 8'h5b};

  int test_postpone = 8;
  int test_pull_in = int'(PHC_CFG_RST_REF_PULL);
  int test_mode = REF_OFF;
  int test_reset_hold = 4;
  int edge_count = 0;
  int release_edge = 0;
  int base = 0;
  int write_shift = 0;
  int unsigned mark = 0;
  int failures = 0;
  int checks = 0;
  beat_t write_plan[int];
  logic [255:0] read_seen[int];

  always @(posedge clk) begin
    edge_count++;
    if (rdata_valid === 1'b1) read_seen[edge_count] = rdata;
  end

  // buses change after the falling edge, data follows its plan
  always @(negedge clk) begin
    row_valid <= 1'b0;
    col_valid <= 1'b0;
    manual_valid <= 1'b0;
    if (write_plan.exists(edge_count + 1)) begin
      wdata_valid <= 1'b1;
      wdata <= write_plan[edge_count+1].data;
      wstrb <= write_plan[edge_count+1].strobe;
    end else begin
      wdata_valid <= 1'b0;
    end
  end

  // drive the next commands so the model samples them at edge base + offset
  task automatic at(int offset);
    if (edge_count > base + offset - 1) begin
      failures++;
      $display("SELFTEST FAIL offset %0d already passed", offset);
    end
    while (edge_count < base + offset - 1) @(negedge clk);
    #1;
  endtask

  task automatic row(logic [3:0] t, int b = 0, int addr = 0);
    row_valid = 1'b1;
    row_type = t;
    {row_bg, row_ba} = 4'(b);
    row_addr = 15'(addr);
  endtask

  task automatic peer_row(logic [3:0] t, int addr = 0);
    manual_valid = 1'b1;
    manual_type  = t;
    manual_addr  = 15'(addr);
  endtask

  task automatic col(logic [1:0] t, int b, int c = 0, logic [255:0] data = '0,
                     logic [31:0] strobe = '1);
    col_valid = 1'b1;
    col_type = t;
    {col_bg, col_ba} = 4'(b);
    col_addr = 4'(c);
    if (t == PHC_COL_WR || t == PHC_COL_WRA) begin
      if (data == '0) data = {8{$urandom}};
      write_plan[edge_count+1+TEST_TABLE.wl+write_shift] = '{data: data, strobe: strobe};
      write_plan[edge_count+2+TEST_TABLE.wl+write_shift] = '{data: ~data, strobe: strobe};
    end
  endtask

  // Device reset with the handshake to point 0, released after held cycles. A negative written
  // leaves the hold the model expects at its reset value, and late writes it after the grant.
  // The acknowledge falls just after an edge, and the first edge after that fall samples it low,
  // so the hold starts two edges later.
  task automatic reset_release(int written, int held, int late = -1);
    @(negedge clk);
    dev_reset_n = 1'b0;
    repeat (3) @(negedge clk);
    if (written >= 0) u_dev.set_reset_hold(written);
    clk_point = 2'd0;
    clk_req   = 1'b1;
    wait (clk_ack === 1'b1);
    @(negedge clk);
    clk_req = 1'b0;
    if (late >= 0) begin
      repeat (3) @(negedge clk);
      u_dev.set_reset_hold(late);
    end
    wait (clk_ack === 1'b0);
    repeat (held + 3) @(negedge clk);
    dev_reset_n = 1'b1;
  endtask

  // MRS row address of MRi with the test table's value
  function automatic int mrs_addr(int i);
    return (i << PHC_MR_IDX_LSB) | int'(TEST_MODES[i]);
  endfunction

  // MR0 to MR7 from offset start, spacing apart, with the values of the point's table image
  task automatic mode_registers(int start, int spacing, int table_point = 0);
    for (int i = 0; i < PHC_MR_NUM; i++) begin
      at(start + i * spacing);
      row(PHC_ROW_MRS, 0, (i << PHC_MR_IDX_LSB) | int'(mode_store[table_point][i]));
    end
  endtask

  // clock-change handshake of a switch, ending when the acknowledge has fallen
  task automatic clock_handshake(logic [1:0] target);
    clk_point = target;
    clk_req   = 1'b1;
    wait (clk_ack === 1'b1);
    @(negedge clk);
    clk_req = 1'b0;
    wait (clk_ack === 1'b0);
  endtask

  // SRE at offset 0 and the handshake from tCKESR, then offsets count from the SRX slot
  task automatic self_refresh(logic [1:0] target = 2'd0);
    at(0);
    row(PHC_ROW_SRE);
    at(TEST_TABLE.ckesr);
    clock_handshake(target);
    repeat (2) @(negedge clk);
    base = edge_count + 2;
  endtask

  // The model returns the register image to reset values, so program it again. Offsets count
  // from tMRD after MR7 unless the mode-register writes are left to the case.
  task automatic device_reset(phc_timing_t timing = TEST_TABLE, bit write_modes = 1'b1);
    @(negedge clk);
    peer_manual = 1'b0;
    dev_reset_n = 1'b0;
    repeat (3) @(negedge clk);
    table_store_set(0, timing);
    for (int i = 0; i < PHC_MR_NUM; i++) table_store_write(0, FIRST_MODE_FIELD + i, int'(TEST_MODES[i]));
    u_dev.set_refresh_cfg(test_postpone, test_mode, test_pull_in);
    write_plan.delete();
    read_seen.delete();
    write_shift = 0;
    reset_release(test_reset_hold, test_reset_hold);
    release_edge = edge_count + 1;
    repeat (2) @(negedge clk);
    base = edge_count + 2;
    if (write_modes) begin
      mode_registers(0, timing.mrd);
      base += PHC_MR_NUM * timing.mrd;
    end
    mark = error_count;
  endtask

  // offset of the edge that ends the given number of periods after the device reset release
  function automatic int after_release(int periods);
    return release_edge + periods - 1 - base;
  endfunction

  // every new error must carry the expected rule or the allowed companion
  task automatic expect_rule(string name, string rule, string companion = "");
    int found;
    int stray;
    repeat (40) @(negedge clk);
    found = 0;
    stray = 0;
    for (int i = int'(mark); i < int'(error_count); i++) begin
      if (error_rules[i] == rule) found++;
      else if (companion == "" || error_rules[i] != companion) stray++;
    end
    checks++;
    if (rule == "" ? (error_count != mark) : (found == 0 || stray != 0)) begin
      failures++;
      $display("SELFTEST FAIL %s: expected %s, model reported %0d errors", name,
               rule == "" ? "no error" : rule, error_count - mark);
    end
    mark = error_count;
    base = edge_count + 2;
  endtask

  // boundary cases: the second command at its exact spacing, then one cycle early
  task automatic spacing_case(int index, int d);
    string name;
    string rule;
    string companion;
    companion = "";
    device_reset();
    case (index)
      0: begin
        name = "ACT-RD";
        rule = "tRCDRD";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(7 + d);
        col(PHC_COL_RD, 0);
      end
      1: begin
        name = "ACT-WR";
        rule = "tRCDWR";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(6 + d);
        col(PHC_COL_WR, 0);
      end
      2: begin
        name = "ACT-PRE";
        rule = "tRAS";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(17 + d);
        row(PHC_ROW_PRE, 0);
      end
      3: begin
        name = "PRE-ACT";
        rule = "tRP";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(20);
        row(PHC_ROW_PRE, 0);
        at(25 + d);
        row(PHC_ROW_ACT, 0);
      end
      4: begin
        name = "ACT-ACT same bank";
        rule = "tRC";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(17);
        row(PHC_ROW_PRE, 0);
        at(24 + d);
        row(PHC_ROW_ACT, 0);
      end
      5: begin
        name = "RD-PRE";
        rule = "tRTP";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(20);
        col(PHC_COL_RD, 0);
        at(23 + d);
        row(PHC_ROW_PRE, 0);
      end
      6: begin
        name = "WR-PRE";
        rule = "WL+2+tWR";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(10);
        col(PHC_COL_WR, 0);
        at(24 + d);
        row(PHC_ROW_PRE, 0);
      end
      7: begin
        name = "ACT-ACT same group";
        rule = "tRRD_L";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(9 + d);
        row(PHC_ROW_ACT, 1);
      end
      8: begin
        name = "ACT-ACT other group";
        rule = "tRRD_S";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(2 + d);
        row(PHC_ROW_ACT, 4);
      end
      9: begin
        name = "five ACTs";
        rule = "tFAW";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(2);
        row(PHC_ROW_ACT, 4);
        at(4);
        row(PHC_ROW_ACT, 8);
        at(6);
        row(PHC_ROW_ACT, 12);
        at(31 + d);
        row(PHC_ROW_ACT, 1);
      end
      10: begin
        name = "RD-RD same group";
        rule = "tCCD_L";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(9);
        row(PHC_ROW_ACT, 1);
        at(16);
        col(PHC_COL_RD, 0);
        at(20 + d);
        col(PHC_COL_RD, 1);
      end
      11: begin
        name = "RD-RD other group";
        rule = "tCCD_S";
        companion = "read data bus";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(2);
        row(PHC_ROW_ACT, 4);
        at(9);
        col(PHC_COL_RD, 0);
        at(11 + d);
        col(PHC_COL_RD, 4);
      end
      12: begin
        name = "WR-WR same group";
        rule = "tCCD_L";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(9);
        row(PHC_ROW_ACT, 1);
        at(16);
        col(PHC_COL_WR, 0);
        at(20 + d);
        col(PHC_COL_WR, 1);
      end
      13: begin
        name = "WR-WR other group";
        rule = "tCCD_S";
        companion = "write data bus";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(2);
        row(PHC_ROW_ACT, 4);
        at(9);
        col(PHC_COL_WR, 0);
        at(11 + d);
        col(PHC_COL_WR, 4);
      end
      14: begin
        name = "RD-WR";
        rule = "tRTW";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(2);
        row(PHC_ROW_ACT, 4);
        at(9);
        col(PHC_COL_RD, 0);
        at(22 + d);
        col(PHC_COL_WR, 4);
      end
      15: begin
        name = "WR-RD same group";
        rule = "WL+2+tWTR_L";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(9);
        row(PHC_ROW_ACT, 1);
        at(16);
        col(PHC_COL_WR, 0);
        at(28 + d);
        col(PHC_COL_RD, 1);
      end
      16: begin
        name = "WR-RD other group";
        rule = "WL+2+tWTR_S";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(2);
        row(PHC_ROW_ACT, 4);
        at(9);
        col(PHC_COL_WR, 0);
        at(18 + d);
        col(PHC_COL_RD, 4);
      end
      17: begin
        name = "RDA-ACT";
        rule = "tRP";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(20);
        col(PHC_COL_RDA, 0);
        at(28 + d);
        row(PHC_ROW_ACT, 0);
      end
      18: begin
        name = "REFab-SRE";
        rule = "tRFCab";
        at(0);
        row(PHC_ROW_REFAB);
        at(40 + d);
        row(PHC_ROW_SRE);
      end
      19: begin
        name = "WRA-ACT";
        rule = "tRP";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(6);
        col(PHC_COL_WRA, 0);
        at(25 + d);
        row(PHC_ROW_ACT, 0);
      end
      20: begin
        name = "PRE-REFpb";
        rule = "tRP";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(17);
        row(PHC_ROW_PRE, 0);
        at(22 + d);
        row(PHC_ROW_REFPB, 0);
      end
      21: begin
        name = "REFpb-ACT same bank";
        rule = "tRFCpb";
        at(0);
        row(PHC_ROW_REFPB, 0);
        at(27 + d);
        row(PHC_ROW_ACT, 0);
      end
      22: begin
        name = "REFpb-REFpb same bank";
        rule = "tRFCpb";
        at(0);
        row(PHC_ROW_REFPB, 3);
        at(27 + d);
        row(PHC_ROW_REFPB, 3);
      end
      23: begin
        name = "REFpb-REFpb other bank";
        rule = "tRREFD";
        at(0);
        row(PHC_ROW_REFPB, 0);
        at(10 + d);
        row(PHC_ROW_REFPB, 1);
      end
      24: begin
        name = "REFpb-ACT other bank";
        rule = "tRREFD";
        at(0);
        row(PHC_ROW_REFPB, 0);
        at(10 + d);
        row(PHC_ROW_ACT, 5);
      end
      25: begin
        name = "ACT-REFpb other bank";
        rule = "tRRD_S";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(2 + d);
        row(PHC_ROW_REFPB, 1);
      end
      26: begin
        name = "REFab-ACT";
        rule = "tRFCab";
        at(0);
        row(PHC_ROW_REFAB);
        at(40 + d);
        row(PHC_ROW_ACT, 9);
      end
      27: begin
        name = "PRE-REFab";
        rule = "tRP";
        at(0);
        row(PHC_ROW_ACT, 6);
        at(17);
        row(PHC_ROW_PRE, 6);
        at(22 + d);
        row(PHC_ROW_REFAB);
      end
      28: begin
        name = "REFpb-REFab";
        rule = "tRFCpb";
        at(0);
        row(PHC_ROW_REFPB, 2);
        at(27 + d);
        row(PHC_ROW_REFAB);
      end
      29: begin
        name = "REFab-REFpb";
        rule = "tRFCab";
        at(0);
        row(PHC_ROW_REFAB);
        at(40 + d);
        row(PHC_ROW_REFPB, 2);
      end
      30: begin
        name = "ACT-PREA";
        rule = "tRAS";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(2);
        row(PHC_ROW_ACT, 4);
        at(19 + d);
        row(PHC_ROW_PREA);
      end
      31: begin
        name = "MRS-ACT";
        rule = "tMRD";
        at(0);
        row(PHC_ROW_MRS, 0, mrs_addr(3));
        at(11 + d);
        row(PHC_ROW_ACT, 0);
      end
      32: begin
        name = "RD-PDE";
        rule = "RL+2";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(7);
        col(PHC_COL_RD, 0);
        at(21 + d);
        row(PHC_ROW_PDE);
      end
      33: begin
        name = "WR-PDE";
        rule = "WL+2+tWR";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(6);
        col(PHC_COL_WR, 0);
        at(20 + d);
        row(PHC_ROW_PDE);
      end
      34: begin
        name = "PDE-PDX";
        rule = "tPD";
        at(0);
        row(PHC_ROW_PDE);
        at(9 + d);
        row(PHC_ROW_PDX);
      end
      35: begin
        name = "PDX-ACT";
        rule = "tXP";
        at(0);
        row(PHC_ROW_PDE);
        at(9);
        row(PHC_ROW_PDX);
        at(16 + d);
        row(PHC_ROW_ACT, 0);
      end
      // A granted handshake cannot end within tCKESR of SRE, so the early SRX comes without one.
      36: begin
        name = "SRE-SRX";
        rule = "tCKESR";
        if (d == 0) begin
          self_refresh();
          at(0);
          row(PHC_ROW_SRX);
        end else begin
          companion = "clock change";
          at(0);
          row(PHC_ROW_SRE);
          at(7);
          row(PHC_ROW_SRX);
        end
      end
      37: begin
        name = "SRX-MRS";
        rule = "tXS";
        self_refresh();
        at(0);
        row(PHC_ROW_SRX);
        at(45 + d);
        row(PHC_ROW_MRS, 0, mrs_addr(0));
      end
      38: begin
        name = "RD-SRE";
        rule = "RL+2";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(20);
        col(PHC_COL_RDA, 0);
        at(34 + d);
        row(PHC_ROW_SRE);
      end
      39: begin
        name = "PREA-MRS";
        rule = "tRP";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(17);
        row(PHC_ROW_PREA);
        at(22 + d);
        row(PHC_ROW_MRS, 0, mrs_addr(1));
      end
      40: begin
        name = "MRS-PDE";
        rule = "tMRD";
        at(0);
        row(PHC_ROW_MRS, 0, mrs_addr(2));
        at(11 + d);
        row(PHC_ROW_PDE);
      end
      // the internal precharge waits for the write recovery or the read-to-precharge time of an
      // earlier column command when that is the latest term
      41: begin
        name = "WR-RDA-ACT";
        rule = "tRP";
        device_reset(LONG_WR_TABLE);
        at(0);
        row(PHC_ROW_ACT, 0);
        at(6);
        col(PHC_COL_WR, 0);
        at(18);
        col(PHC_COL_RDA, 0);
        at(47 + d);
        row(PHC_ROW_ACT, 0);
      end
      42: begin
        name = "RD-WRA-ACT";
        rule = "tRP";
        device_reset(LONG_RTP_TABLE);
        at(0);
        row(PHC_ROW_ACT, 0);
        at(7);
        col(PHC_COL_RD, 0);
        at(20);
        col(PHC_COL_WRA, 0);
        at(52 + d);
        row(PHC_ROW_ACT, 0);
      end
      // the handshake of a switch starts tCKESR after SRE
      44: begin
        name = "SRE-clock request";
        rule = "tCKESR";
        at(0);
        row(PHC_ROW_SRE);
        at(8 + d);
        clk_point = 2'd0;
        clk_req   = 1'b1;
        wait (clk_ack === 1'b1);
        @(negedge clk);
        clk_req = 1'b0;
        wait (clk_ack === 1'b0);
      end
      // a precharge of closed banks restarts tRP
      45: begin
        name = "PREA of closed banks-REFab";
        rule = "tRP";
        at(0);
        row(PHC_ROW_PREA);
        at(5 + d);
        row(PHC_ROW_REFAB);
      end
      46: begin
        name = "PREA of a closed bank-ACT";
        rule = "tRP";
        at(0);
        row(PHC_ROW_ACT, 0);
        at(17);
        row(PHC_ROW_PREA);
        at(22 + d);
        row(PHC_ROW_ACT, 3);
      end
      default: begin
        name = "write data at WL";
        rule = "write data";
        write_shift = -d;
        at(0);
        row(PHC_ROW_ACT, 0);
        at(6);
        col(PHC_COL_WR, 0);
        write_shift = 0;
      end
    endcase
    expect_rule($sformatf("%s %s", name, d == 0 ? "at spacing" : "one early"), d == 0 ? "" : rule,
                companion);
  endtask

  // cases that are illegal whatever the spacing
  task automatic state_cases();
    device_reset();
    at(0);
    col(PHC_COL_RD, 3);
    expect_rule("RD to closed bank", "bank state");

    device_reset();
    at(0);
    row(PHC_ROW_ACT, 2, 7);
    at(40);
    row(PHC_ROW_ACT, 2, 9);
    expect_rule("ACT to open bank", "bank state");

    device_reset();
    at(0);
    row(PHC_ROW_PRE, 2);
    expect_rule("PRE to closed bank", "bank state");

    device_reset();
    at(0);
    row(PHC_ROW_ACT, 2, 7);
    at(40);
    row(PHC_ROW_REFPB, 2);
    expect_rule("REFpb to open bank", "bank state");

    device_reset();
    at(0);
    row(PHC_ROW_ACT, 11, 7);
    at(40);
    row(PHC_ROW_REFAB);
    expect_rule("REFab with an open bank", "bank state");

    device_reset();
    at(0);
    row(PHC_ROW_ACT, 11, 7);
    at(40);
    row(PHC_ROW_SRE);
    expect_rule("SRE with an open bank", "bank state");

    device_reset();
    at(0);
    row(PHC_ROW_ACT, 0);
    at(20);
    row(PHC_ROW_PRE, 0);
    col(PHC_COL_RD, 0);
    expect_rule("PRE and RD to one bank in one cycle", "one bank per cycle");

    device_reset();
    at(0);
    row(PHC_ROW_ACT, 0);
    at(20);
    row(PHC_ROW_ACT, 5);
    col(PHC_COL_RD, 0);
    expect_rule("ACT and RD to two banks in one cycle", "");

    device_reset();
    at(0);
    row(PHC_ROW_ACT, 0);
    at(8);
    col(PHC_COL_RDA, 0);
    at(12);
    col(PHC_COL_RD, 0);
    expect_rule("RD after RDA", "bank state");

    device_reset();
    at(0);
    row(PHC_ROW_PDE);
    at(5);
    row(PHC_ROW_ACT, 0);
    expect_rule("ACT in power-down", "power state");

    device_reset();
    at(0);
    row(PHC_ROW_ACT, 0);
    at(7);
    row(PHC_ROW_PDE);
    at(8);
    col(PHC_COL_RD, 0);
    expect_rule("RD in power-down", "power state");

    device_reset();
    at(0);
    row(PHC_ROW_SRE);
    at(20);
    row(PHC_ROW_PDE);
    expect_rule("PDE in self-refresh", "power state");

    device_reset();
    at(0);
    row(PHC_ROW_PDX);
    expect_rule("PDX without PDE", "power state");

    device_reset();
    at(0);
    row(PHC_ROW_SRX);
    expect_rule("SRX without SRE", "power state");

    device_reset();
    at(0);
    row(PHC_ROW_MRS, 0, 'h900);
    expect_rule("MRS to mode register 9", "MRS");

    device_reset();
    at(0);
    row(4'd12);
    expect_rule("row type 12", "row type");

    // unused fields
    device_reset();
    at(0);
    row(PHC_ROW_ACT, 3, 7);
    at(20);
    row(PHC_ROW_PRE, 3, 7);
    expect_rule("PRE with a row address", "unused field");

    device_reset();
    at(0);
    row(PHC_ROW_PREA, 5);
    expect_rule("PREA with a bank", "unused field");

    device_reset();
    at(0);
    row(PHC_ROW_REFPB, 4, 'h10);
    expect_rule("REFpb with a row address", "unused field");

    device_reset();
    at(0);
    row(PHC_ROW_MRS, 1, mrs_addr(0));
    expect_rule("MRS with a bank", "unused field");

    device_reset();
    at(0);
    row(PHC_ROW_MRS, 0, mrs_addr(0) | 'h1000);
    expect_rule("MRS with a high address bit", "unused field");

    device_reset();
    at(0);
    row(PHC_ROW_PDE, 0, 'h4);
    expect_rule("PDE with an address", "unused field");

    device_reset();
    at(0);
    row(PHC_ROW_ACT, 0);
    at(20);
    write_plan[edge_count+2] = '{data: '1, strobe: '1};
    expect_rule("write beat with no WR", "write data");

    device_reset();
    @(negedge clk);
    dev_reset_n = 1'b0;
    #1 row(PHC_ROW_ACT, 0);
    repeat (3) @(negedge clk);
    dev_reset_n = 1'b1;
    expect_rule("ACT during device reset", "device reset", "reset hold");
  endtask

  // the hold programmed before the grant, counted from the completion of the handshake
  task automatic reset_hold_cases();
    device_reset();
    reset_release(37, 37);
    expect_rule("programmed hold of 37 cycles", "");

    reset_release(37, 36);
    expect_rule("programmed hold of 37 cycles one short", "reset hold");

    reset_release(37, 37, 500);
    expect_rule("INIT written after the grant", "");

    // the next reset returns the written 500 to the reset value
    reset_release(-1, 600);
    expect_rule("hold back at its reset value after a reset", "reset hold");

    reset_release(-1, int'(PHC_CFG_RST_RESET_HOLD));
    expect_rule("reset value of the hold", "");

    reset_release(-1, int'(PHC_CFG_RST_RESET_HOLD) - 1);
    expect_rule("reset value of the hold one short", "reset hold");

    @(negedge clk);
    dev_reset_n = 1'b0;
    repeat (80) @(negedge clk);
    dev_reset_n = 1'b1;
    expect_rule("release without a handshake", "reset hold");

    @(negedge clk);
    dev_reset_n = 1'b0;
    repeat (3) @(negedge clk);
    u_dev.set_reset_hold(2);
    clk_point = 2'd0;
    clk_req   = 1'b1;
    wait (clk_ack === 1'b1);
    repeat (8) @(negedge clk);
    dev_reset_n = 1'b1;
    @(negedge clk);
    clk_req = 1'b0;
    wait (clk_ack === 1'b0);
    expect_rule("release with the acknowledge high", "reset hold");
    device_reset();
  endtask

  // data returned at RL with the last write merged under its strobes
  task automatic data_case();
    logic [255:0] data;
    logic [255:0] old_beat;
    logic [255:0] expected;
    logic [31:0] strobe;
    int rd_edge;

    device_reset();
    data   = {8{32'h1234_5678}};
    strobe = 32'h0000_FF0F;
    at(0);
    row(PHC_ROW_ACT, 13, 'h4321);
    at(7);
    col(PHC_COL_RD, 13, 9);
    rd_edge = base + 7;
    at(22);
    col(PHC_COL_WR, 13, 9, data, strobe);
    at(40);
    col(PHC_COL_RD, 13, 9);
    repeat (40) @(negedge clk);

    checks++;
    old_beat = unwritten_beat(1, 4'd13, 15'h4321, 4'd9, 1'b0);
    if (!read_seen.exists(
            rd_edge + TEST_TABLE.rl
        ) || read_seen[rd_edge+TEST_TABLE.rl] !== old_beat || read_seen.exists(
            rd_edge + TEST_TABLE.rl - 1
        )) begin
      failures++;
      $display("SELFTEST FAIL unwritten beat 0 not returned exactly at RL");
    end

    checks++;
    expected = old_beat;
    for (int i = 0; i < 32; i++) if (strobe[i]) expected[8*i+:8] = data[8*i+:8];
    if (read_seen[base+40+TEST_TABLE.rl] !== expected) begin
      failures++;
      $display("SELFTEST FAIL merged beat 0 wrong");
    end

    checks++;
    expected = unwritten_beat(1, 4'd13, 15'h4321, 4'd9, 1'b1);
    for (int i = 0; i < 32; i++) if (strobe[i]) expected[8*i+:8] = ~data[8*i+:8];
    if (read_seen[base+40+TEST_TABLE.rl+1] !== expected || u_dev.peek_unit(
            13, 'h4321, 9
        ) !== {expected, read_seen[base+40+TEST_TABLE.rl]}) begin
      failures++;
      $display("SELFTEST FAIL merged beat 1 wrong");
    end
    expect_rule("write and read back", "");
  endtask

  // refresh requirement, P = 1 and pull-in 2
  // The debt runs from -2 to 1, so a bank waits at most 1 + 2 + 31 per-bank intervals (8,287.5 ns,
  // 2,762.5 periods), being first in one round of 16 and last in the next, or 1 + 2 + 1 all-bank
  // intervals (15,600 ns, 5,200 periods). Hot periods count twice, a rise adds two periods and a
  // fall up to (82 - 1) >> 1 = 40 periods of the hot time before it.
  // Every bank but the chosen one is refreshed in turn each spacing cycles from offset first, and
  // the chosen bank at the listed offsets, which sit at least tRREFD away from the others' slots.
  task automatic refresh_run(int length, int spacing, int chosen, int times[$], int first = 0);
    int next_bank;
    next_bank = 0;
    for (int t = 1; t <= length; t++) begin
      if (t % spacing == 0 && t >= first) begin
        if (next_bank == chosen) next_bank = (next_bank + 1) % 16;
        at(t);
        row(PHC_ROW_REFPB, next_bank);
        next_bank = (next_bank + 1) % 16;
      end else if (t inside {times}) begin
        at(t);
        row(PHC_ROW_REFPB, chosen);
      end
    end
  endtask

  task automatic refresh_cases();
    test_postpone = 1;
    test_pull_in = 2;
    test_mode = REF_PER_BANK;
    device_reset();
    refresh_run(5120, 80, -1, {-1});
    expect_rule("per-bank refresh every 3,840 ns", "");

    device_reset();
    refresh_run(5120, 80, 5, {-1});
    expect_rule("bank 5 never refreshed", "refresh requirement");

    device_reset();
    refresh_run(2800, 80, 5, {20, 2782});
    expect_rule("bank 5 refreshed after 8,286 ns", "");

    device_reset();
    refresh_run(2800, 80, 5, {20, 2783});
    expect_rule("bank 5 refreshed after 8,289 ns", "refresh requirement");

    device_reset();
    temp_hot = 1'b1;
    refresh_run(2560, 40, -1, {-1});
    expect_rule("hot, per-bank refresh every 1,920 ns", "");

    device_reset();
    refresh_run(1440, 80, 5, {20, 1401});
    expect_rule("hot, bank 5 refreshed after 4,143 ns", "");

    device_reset();
    refresh_run(1440, 80, 5, {20, 1402});
    expect_rule("hot, bank 5 refreshed after 4,146 ns", "refresh requirement");

    // A fall at 700 after 679 hot periods leaves 40 periods of allowance, so the limit is
    // 8,407.5 ns weighted, 4,074 ns of it hot.
    device_reset();
    fork
      refresh_run(2160, 80, 5, {20, 2143});
      begin
        at(700);
        temp_hot = 1'b0;
      end
    join
    expect_rule("fall mid-window, at the weighted limit", "");

    device_reset();
    temp_hot = 1'b1;
    fork
      refresh_run(2160, 80, 5, {20, 2144});
      begin
        at(700);
        temp_hot = 1'b0;
      end
    join
    expect_rule("fall mid-window, one period past the weighted limit", "refresh requirement");

    // a rise at 1500 after 1,469 cool periods leaves 8,293.5 ns weighted with the two
    // synchronizer periods
    device_reset();
    temp_hot = 1'b0;
    fork
      refresh_run(2160, 80, 5, {30, 2146});
      begin
        at(1500);
        temp_hot = 1'b1;
      end
    join
    expect_rule("rise mid-window, at the weighted limit", "");

    device_reset();
    temp_hot = 1'b0;
    fork
      refresh_run(2160, 80, 5, {30, 2147});
      begin
        at(1500);
        temp_hot = 1'b1;
      end
    join
    expect_rule("rise mid-window, one period past the weighted limit", "refresh requirement");
    temp_hot  = 1'b0;

    // all-bank
    test_mode = REF_ALL_BANK;
    device_reset();
    at(0);
    row(PHC_ROW_REFAB);
    at(5200);
    row(PHC_ROW_REFAB);
    expect_rule("REFab after 15,600 ns", "");

    device_reset();
    at(0);
    row(PHC_ROW_REFAB);
    at(5201);
    row(PHC_ROW_REFAB);
    expect_rule("REFab after 15,603 ns", "refresh requirement");

    // self-refresh stops the count and SRX restarts it
    device_reset();
    at(0);
    row(PHC_ROW_REFAB);
    at(2000);
    row(PHC_ROW_SRE);
    at(2000 + TEST_TABLE.ckesr);
    clock_handshake(2'd0);
    at(4000);
    row(PHC_ROW_SRX);
    mode_registers(4000 + TEST_TABLE.xs, TEST_TABLE.mrd);
    at(6000);
    row(PHC_ROW_REFAB);
    expect_rule("self-refresh inside the window", "");

    // The window restarts at SRX, so the time before SRE is not carried over. 4,000 cycles before
    // SRE and 5,200 after SRX would break the limit if the count only paused.
    device_reset();
    at(0);
    row(PHC_ROW_REFAB);
    at(4000);
    row(PHC_ROW_SRE);
    at(4000 + TEST_TABLE.ckesr);
    clock_handshake(2'd0);
    at(6000);
    row(PHC_ROW_SRX);
    mode_registers(6000 + TEST_TABLE.xs, TEST_TABLE.mrd);
    at(11200);
    row(PHC_ROW_REFAB);
    expect_rule("window restarted at SRX", "");

    device_reset();
    at(0);
    row(PHC_ROW_REFAB);
    at(4000);
    row(PHC_ROW_SRE);
    at(4000 + TEST_TABLE.ckesr);
    clock_handshake(2'd0);
    at(6000);
    row(PHC_ROW_SRX);
    mode_registers(6000 + TEST_TABLE.xs, TEST_TABLE.mrd);
    at(11201);
    row(PHC_ROW_REFAB);
    expect_rule("REFab 5,201 cycles after SRX", "refresh requirement");

    // the first window runs from the device reset release, whose own period counts
    device_reset();
    at(after_release(5200));
    row(PHC_ROW_REFAB);
    expect_rule("first REFab 5,200 periods after reset release", "");

    device_reset();
    at(after_release(5201));
    row(PHC_ROW_REFAB);
    expect_rule("first REFab 5,201 periods after reset release", "refresh requirement");

    // Per-bank, hot from before SRE, so no rise falls in the window that starts at SRX. The
    // weighted limit is 1,381.25 hot periods after SRX.
    test_mode = REF_PER_BANK;
    device_reset();
    temp_hot = 1'b1;
    at(0);
    row(PHC_ROW_SRE);
    at(TEST_TABLE.ckesr);
    clock_handshake(2'd0);
    at(200);
    row(PHC_ROW_SRX);
    base += 200;
    mode_registers(TEST_TABLE.xs, TEST_TABLE.mrd);
    refresh_run(1400, 80, 5, {1381}, 160);
    expect_rule("hot, bank 5 first refreshed 1,381 cycles after SRX", "");

    device_reset();
    at(0);
    row(PHC_ROW_SRE);
    at(TEST_TABLE.ckesr);
    clock_handshake(2'd0);
    at(200);
    row(PHC_ROW_SRX);
    base += 200;
    mode_registers(TEST_TABLE.xs, TEST_TABLE.mrd);
    refresh_run(1400, 80, 5, {1382}, 160);
    expect_rule("hot, bank 5 first refreshed 1,382 cycles after SRX", "refresh requirement");
    temp_hot = 1'b0;

    test_postpone = 8;
    test_pull_in = int'(PHC_CFG_RST_REF_PULL);
    test_mode = REF_OFF;
    device_reset();
  endtask

  // mode-register writes after the release and after SRX
  task automatic exit_cases();
    device_reset(TEST_TABLE, 1'b0);
    at(0);
    row(PHC_ROW_ACT, 0);
    expect_rule("ACT before MR0 after the release", "exit sequence");

    device_reset(TEST_TABLE, 1'b0);
    at(0);
    row(PHC_ROW_MRS, 0, mrs_addr(0));
    at(11);
    row(PHC_ROW_MRS, 0, mrs_addr(2));
    expect_rule("MR2 after MR0", "exit sequence");

    device_reset(TEST_TABLE, 1'b0);
    for (int i = 0; i < 7; i++) begin
      at(11 * i);
      row(PHC_ROW_MRS, 0, mrs_addr(i));
    end
    at(77);
    col(PHC_COL_RD, 0);
    expect_rule("RD before MR7", "exit sequence", "bank state");

    device_reset(TEST_TABLE, 1'b0);
    for (int i = 0; i < 4; i++) begin
      at(11 * i);
      row(PHC_ROW_MRS, 0, mrs_addr(i));
    end
    at(44);
    row(PHC_ROW_REFAB);
    expect_rule("REFab between MR3 and MR4", "exit sequence");

    device_reset(TEST_TABLE, 1'b0);
    mode_registers(0, 11);
    at(88);
    row(PHC_ROW_ACT, 0);
    expect_rule("ACT tMRD after MR7", "");

    device_reset();
    self_refresh();
    at(0);
    row(PHC_ROW_SRX);
    at(45);
    row(PHC_ROW_ACT, 0);
    expect_rule("ACT at tXS after SRX", "exit sequence");

    device_reset();
    self_refresh();
    at(0);
    row(PHC_ROW_SRX);
    mode_registers(45, 11);
    at(45 + 88);
    row(PHC_ROW_REFAB);
    expect_rule("REFab tMRD after MR7 after SRX", "");
  endtask

  // the request and SRX against the power state, and the table taken at the grant
  task automatic handshake_cases();
    device_reset();
    at(0);
    clk_point = 2'd0;
    clk_req   = 1'b1;
    wait (clk_ack === 1'b1);
    @(negedge clk);
    clk_req = 1'b0;
    wait (clk_ack === 1'b0);
    expect_rule("clock-change request with the device active", "clock change");

    device_reset();
    at(0);
    row(PHC_ROW_SRE);
    at(10);
    clk_req = 1'b1;
    wait (clk_ack === 1'b1);
    @(negedge clk);
    #1 row(PHC_ROW_SRX);
    @(negedge clk);
    clk_req = 1'b0;
    wait (clk_ack === 1'b0);
    expect_rule("SRX with the acknowledge high", "clock change");

    // a table written after the grant waits for the next load, one written before it is taken
    for (int pass = 0; pass < 2; pass++) begin
      bit late;
      late = (pass == 0);
      device_reset();
      at(0);
      row(PHC_ROW_SRE);
      at(10);
      if (!late) table_store_set(0, LONG_RTP_TABLE);
      clk_req = 1'b1;
      wait (clk_ack === 1'b1);
      repeat (3) @(negedge clk);
      if (late) table_store_set(0, LONG_RTP_TABLE);
      clk_req = 1'b0;
      wait (clk_ack === 1'b0);
      repeat (2) @(negedge clk);
      base = edge_count + 2;
      at(0);
      row(PHC_ROW_SRX);
      mode_registers(45, 11);
      at(133);
      row(PHC_ROW_ACT, 0);
      at(140);
      col(PHC_COL_RD, 0);
      at(150);
      row(PHC_ROW_PRE, 0);
      expect_rule(late ? "table written after the grant" : "table written before the grant",
                  late ? "" : "tRTP");
    end
  endtask

  // MRS, PDE, PDX, SRE and SRX on both pseudo-channels in one cycle
  task automatic pair_cases();
    device_reset();
    at(0);
    peer_manual = 1'b1;
    row(PHC_ROW_PDE);
    peer_row(PHC_ROW_PDE);
    at(9);
    row(PHC_ROW_PDX);
    peer_row(PHC_ROW_PDX);
    at(16);
    row(PHC_ROW_MRS, 0, mrs_addr(6));
    peer_row(PHC_ROW_MRS, mrs_addr(6));
    at(27);
    peer_row(PHC_ROW_ACT, 0);
    expect_rule("PDE, PDX and MRS aligned, ACT on one channel", "");

    device_reset();
    at(0);
    peer_manual = 1'b1;
    row(PHC_ROW_SRE);
    peer_row(PHC_ROW_SRE);
    at(TEST_TABLE.ckesr);
    clock_handshake(2'd0);
    repeat (2) @(negedge clk);
    base = edge_count + 2;
    at(0);
    row(PHC_ROW_SRX);
    peer_row(PHC_ROW_SRX);
    expect_rule("SRE and SRX aligned", "");

    device_reset();
    at(0);
    peer_manual = 1'b1;
    row(PHC_ROW_SRE);
    at(1);
    peer_row(PHC_ROW_SRE);
    expect_rule("SRE one cycle later on the other channel", "both pseudo-channels");

    device_reset();
    at(0);
    peer_manual = 1'b1;
    row(PHC_ROW_PDE);
    peer_row(PHC_ROW_PDE);
    at(9);
    peer_row(PHC_ROW_PDX);
    at(10);
    row(PHC_ROW_PDX);
    expect_rule("PDX one cycle earlier on the other channel", "both pseudo-channels");

    device_reset();
    at(0);
    peer_manual = 1'b1;
    row(PHC_ROW_MRS, 0, mrs_addr(2));
    expect_rule("MRS on one channel only", "both pseudo-channels");

    device_reset();
    at(0);
    peer_manual = 1'b1;
    peer_row(PHC_ROW_PDE);
    expect_rule("PDE on the other channel only", "both pseudo-channels");

    device_reset();
    at(0);
    peer_manual = 1'b1;
    row(PHC_ROW_SRE);
    peer_row(PHC_ROW_PDE);
    expect_rule("SRE beside PDE", "both pseudo-channels");

    device_reset();
    at(0);
    peer_manual = 1'b1;
    row(PHC_ROW_MRS, 0, mrs_addr(4));
    peer_row(PHC_ROW_MRS, mrs_addr(4) ^ 1);
    expect_rule("MRS with another value on the other channel", "both pseudo-channels");

    // commands during the device reset are the device model's to report
    @(negedge clk);
    dev_reset_n = 1'b0;
    #1 peer_row(PHC_ROW_PDE);
    @(negedge clk);
    dev_reset_n = 1'b1;
    expect_rule("PDE on one channel during device reset", "reset hold");
    device_reset();
  endtask

  // MRS values against MR0 to MR7 of the table taken at the grant
  task automatic mode_value_cases();
    logic [7:0] point1_modes[8];
    logic [7:0] old_value;

    device_reset();
    at(0);
    checks++;
    for (int i = 0; i < PHC_MR_NUM; i++) begin
      if (u_dev.mode_reg[i] !== TEST_MODES[i]) begin
        failures++;
        $display("SELFTEST FAIL MR%0d holds %h after the release, written %h", i, u_dev.mode_reg[i],
                 TEST_MODES[i]);
      end
    end

    device_reset(TEST_TABLE, 1'b0);
    for (int i = 0; i < PHC_MR_NUM; i++) begin
      at(11 * i);
      row(PHC_ROW_MRS, 0, i == 3 ? mrs_addr(i) ^ 'h40 : mrs_addr(i));
    end
    expect_rule("MR3 written with another value after the release", "MR value");

    device_reset();
    at(0);
    row(PHC_ROW_MRS, 0, (5 << PHC_MR_IDX_LSB) | int'(TEST_MODES[6]));
    expect_rule("MRS to MR5 with the value of MR6", "MR value");

    // MR0 to MR7 of point 1 after a switch there, not those of point 0
    for (int pass = 0; pass < 2; pass++) begin
      device_reset();
      for (int i = 0; i < PHC_MR_NUM; i++) begin
        point1_modes[i] = 8'(8'hc1 + 8'h1d * i);
        table_store_write(1, FIRST_MODE_FIELD + i, int'(point1_modes[i]));
      end
      self_refresh(2'd1);
      at(0);
      row(PHC_ROW_SRX);
      mode_registers(POINT1_TXS, POINT1_TMRD, pass == 0 ? 1 : 0);
      expect_rule(pass == 0 ? "point 1 values after a switch to point 1" :
                  "point 0 values after a switch to point 1", pass == 0 ? "" : "MR value");
    end
    checks++;
    for (int i = 0; i < PHC_MR_NUM; i++) begin
      if (u_dev.table_modes[i] !== point1_modes[i]) begin
        failures++;
        $display("SELFTEST FAIL active MR%0d %h after the switch to point 1, table %h", i,
                 u_dev.table_modes[i], point1_modes[i]);
      end
    end

    // a field written after the grant waits for the next load, one written before it is taken
    for (int pass = 0; pass < 2; pass++) begin
      bit late;
      late = (pass == 0);
      device_reset();
      old_value = mode_store[0][5];
      at(0);
      row(PHC_ROW_SRE);
      at(10);
      if (!late) table_store_write(0, FIRST_MODE_FIELD + 5, 'h77);
      clk_point = 2'd0;
      clk_req   = 1'b1;
      wait (clk_ack === 1'b1);
      repeat (3) @(negedge clk);
      if (late) table_store_write(0, FIRST_MODE_FIELD + 5, 'h77);
      clk_req = 1'b0;
      wait (clk_ack === 1'b0);
      repeat (2) @(negedge clk);
      base = edge_count + 2;
      at(0);
      row(PHC_ROW_SRX);
      for (int i = 0; i < PHC_MR_NUM; i++) begin
        at(45 + 11 * i);
        row(PHC_ROW_MRS, 0, i == 5 ? (5 << PHC_MR_IDX_LSB) | int'(old_value) : mrs_addr(i));
      end
      expect_rule(late ? "MR5 written after the grant" : "MR5 written before the grant",
                  late ? "" : "MR value");
    end
  endtask

  // SRX needs a granted handshake since SRE
  task automatic srx_grant_cases();
    device_reset();
    at(0);
    row(PHC_ROW_SRE);
    at(50);
    row(PHC_ROW_SRX);
    expect_rule("SRX with no handshake since SRE", "clock change");

    // the grant of one self-refresh does not carry to the next
    device_reset();
    self_refresh();
    at(0);
    row(PHC_ROW_SRX);
    mode_registers(45, 11);
    at(140);
    row(PHC_ROW_SRE);
    at(190);
    row(PHC_ROW_SRX);
    expect_rule("second SRX with no handshake of its own", "clock change");

    // A stale acknowledge carries point 2 to a request for point 1, which is no grant.
    device_reset();
    at(0);
    row(PHC_ROW_SRE);
    at(10);
    u_clkgen.stale_ack_mode(1'b1);
    clk_point = 2'd2;
    clk_req   = 1'b1;
    repeat (5) @(negedge clk);
    clk_req = 1'b0;
    repeat (3) @(negedge clk);
    clk_point = 2'd1;
    clk_req   = 1'b1;
    wait (clk_ack === 1'b1);
    checks++;
    if (clk_ack_point !== 2'd2) begin
      failures++;
      $display("SELFTEST FAIL stale acknowledge carried point %0d", clk_ack_point);
    end
    @(negedge clk);
    clk_req = 1'b0;
    wait (clk_ack === 1'b0);
    u_clkgen.stale_ack_mode(1'b0);
    repeat (2) @(negedge clk);
    base = edge_count + 2;
    at(0);
    row(PHC_ROW_SRX);
    expect_rule("SRX after an acknowledge for another point", "clock change");
  endtask

  // clock generator handshake and the table loaded at SRX
  task automatic clock_cases();
    realtime t0;
    realtime period;

    device_reset();
    @(posedge clk) t0 = $realtime;
    @(posedge clk) period = $realtime - t0;
    checks++;
    if (period != 3000) begin
      failures++;
      $display("SELFTEST FAIL point 0 period %0t", period);
    end
    repeat (TEST_TABLE.mrd) @(negedge clk);
    base = edge_count + 2;

    // switch to point 1 inside self-refresh
    at(0);
    row(PHC_ROW_SRE);
    at(10);
    clk_point = 2'd1;
    clk_req   = 1'b1;
    wait (clk_ack === 1'b1);
    checks++;
    if (clk_ack_point !== 2'd1 || point !== 2'd1) begin
      failures++;
      $display("SELFTEST FAIL ack point %0d, running point %0d", clk_ack_point, point);
    end
    @(posedge clk) t0 = $realtime;
    @(posedge clk) period = $realtime - t0;
    checks++;
    if (period != 5000) begin
      failures++;
      $display("SELFTEST FAIL point 1 period %0t", period);
    end
    clk_req = 1'b0;
    wait (clk_ack === 1'b0);
    base = edge_count + 2;
    at(0);
    row(PHC_ROW_SRX);
    mode_registers(POINT1_TXS, POINT1_TMRD, 1);
    at(POINT1_TXS + PHC_MR_NUM * POINT1_TMRD);
    row(PHC_ROW_ACT, 0);
    at(POINT1_TXS + PHC_MR_NUM * POINT1_TMRD + POINT1_TRCDRD);
    col(PHC_COL_RD, 0);
    expect_rule("point 1 table loaded at the grant", "");

    at(0);
    row(PHC_ROW_ACT, 4);
    at(POINT1_TRCDRD - 1);
    col(PHC_COL_RD, 4);
    expect_rule("point 1 tRCDRD one early", "tRCDRD");

    // a clock change with the device awake
    u_clkgen.force_point(2'd0);
    repeat (4) @(negedge clk);
    expect_rule("clock change outside self-refresh", "clock change");

    // a request dropped in mid-change is abandoned
    device_reset();
    at(0);
    row(PHC_ROW_SRE);
    at(10);
    u_clkgen.set_delay(30, 40);
    clk_point = 2'd2;
    clk_req   = 1'b1;
    repeat (5) @(negedge clk);
    clk_req = 1'b0;
    repeat (80) @(negedge clk);
    checks++;
    if (clk_ack !== 1'b0 || point !== 2'd0) begin
      failures++;
      $display("SELFTEST FAIL dropped request changed the clock");
    end

    // in stale mode the old request finishes and answers the new one with its own point
    u_clkgen.stale_ack_mode(1'b1);
    clk_point = 2'd2;
    clk_req   = 1'b1;
    repeat (5) @(negedge clk);
    clk_req = 1'b0;
    repeat (3) @(negedge clk);
    clk_point = 2'd1;
    clk_req   = 1'b1;
    wait (clk_ack === 1'b1);
    checks++;
    if (clk_ack_point !== 2'd2 || point !== 2'd2) begin
      failures++;
      $display("SELFTEST FAIL stale acknowledge carried point %0d", clk_ack_point);
    end
    clk_req = 1'b0;
    wait (clk_ack === 1'b0);
    u_clkgen.stale_ack_mode(1'b0);
    repeat (3) @(negedge clk);
    clk_req = 1'b1;
    wait (clk_ack === 1'b1);
    checks++;
    if (clk_ack_point !== 2'd1 || point !== 2'd1) begin
      failures++;
      $display("SELFTEST FAIL retried request got point %0d", clk_ack_point);
    end
    clk_req = 1'b0;
    wait (clk_ack === 1'b0);
    base = edge_count + 2;
    at(0);
    row(PHC_ROW_SRX);
    expect_rule("stale acknowledge handshake", "");

    // the requester may not raise its request while the acknowledge is high
    device_reset();
    at(0);
    row(PHC_ROW_SRE);
    at(10);
    u_clkgen.set_delay(10, 12);
    clk_point = 2'd0;
    clk_req   = 1'b1;
    wait (clk_ack === 1'b1);
    clk_req = 1'b0;
    #1 clk_req = 1'b1;
    #1 clk_req = 1'b0;
    wait (clk_ack === 1'b0);
    expect_rule("request raised over a high acknowledge", "clock request");
  endtask

  initial begin
    error_print_limit = 1000;

    for (int index = 0; index <= 46; index++) begin
      spacing_case(index, 0);
      spacing_case(index, -1);
    end
    state_cases();
    data_case();
    refresh_cases();
    exit_cases();
    handshake_cases();
    pair_cases();
    mode_value_cases();
    srx_grant_cases();
    clock_cases();
    reset_hold_cases();
    u_dev.check_final();

    $display("dev selftest: %0d checks, %0d failures, %0d model errors expected and seen", checks,
             failures, error_count);
    if (failures != 0) $fatal(1, "dev selftest failed");
    $finish;
  end

  initial begin
    #2_000_000_000;
    $fatal(1, "dev selftest timed out");
  end

endmodule
