`timescale 1ps / 1ps

module phc_tb_top;
  import phc_tb_pkg::*;

  `include "phc_defs.vh"
  `include "phc_table.vh"
  `include "phc_regmap.vh"

  localparam int WATCHDOG_CYCLES = 20000;
  localparam longint TEST_CYCLE_LIMIT = 4_000_000;
  localparam int INIT_TIMEOUT = 400_000;
  localparam int SWITCH_TIMEOUT = 200_000;
  localparam int PERF_WARMUP = 3000;
  localparam int PERF_WINDOW = 24000;
  localparam int SHORT_RESET_HOLD = 100;
  localparam int RESET_HOLD_KEEP = -1;

  wire clk;
  logic rst_n;
  logic temp_hot;

  wire dev_reset_n;
  wire clk_req;
  wire [1:0] clk_point;
  wire clk_ack;
  wire [1:0] clk_ack_point;
  wire [1:0] point;

  wire [1:0] row_valid;
  wire [7:0] row_type;
  wire [3:0] row_bg;
  wire [3:0] row_ba;
  wire [29:0] row_addr;
  wire [1:0] col_valid;
  wire [3:0] col_type;
  wire [3:0] col_bg;
  wire [3:0] col_ba;
  wire [7:0] col_addr;
  wire [1:0] wdata_valid;
  wire [511:0] wdata;
  wire [63:0] wstrb;
  wire [1:0] rdata_valid;
  wire [511:0] rdata;

  phc_axi_if axi (.clk(clk));
  phc_apb_if apb (.clk(clk));

  // clock and device
  phc_clkgen u_clkgen (
      .clk(clk),
      .clk_req(clk_req),
      .clk_point(clk_point),
      .clk_ack(clk_ack),
      .clk_ack_point(clk_ack_point),
      .point(point)
  );

  phc_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .phc_axi_awid(axi.awid),
      .phc_axi_awaddr(axi.awaddr),
      .phc_axi_awlen(axi.awlen),
      .phc_axi_awsize(axi.awsize),
      .phc_axi_awburst(axi.awburst),
      .phc_axi_awvalid(axi.awvalid),
      .phc_axi_awready(axi.awready),
      .phc_axi_wdata(axi.wdata),
      .phc_axi_wstrb(axi.wstrb),
      .phc_axi_wlast(axi.wlast),
      .phc_axi_wvalid(axi.wvalid),
      .phc_axi_wready(axi.wready),
      .phc_axi_bid(axi.bid),
      .phc_axi_bresp(axi.bresp),
      .phc_axi_bvalid(axi.bvalid),
      .phc_axi_bready(axi.bready),
      .phc_axi_arid(axi.arid),
      .phc_axi_araddr(axi.araddr),
      .phc_axi_arlen(axi.arlen),
      .phc_axi_arsize(axi.arsize),
      .phc_axi_arburst(axi.arburst),
      .phc_axi_arvalid(axi.arvalid),
      .phc_axi_arready(axi.arready),
      .phc_axi_rid(axi.rid),
      .phc_axi_rdata(axi.rdata),
      .phc_axi_rresp(axi.rresp),
      .phc_axi_rlast(axi.rlast),
      .phc_axi_rvalid(axi.rvalid),
      .phc_axi_rready(axi.rready),
      .phc_apb_psel(apb.psel),
      .phc_apb_penable(apb.penable),
      .phc_apb_pwrite(apb.pwrite),
      .phc_apb_paddr(apb.paddr),
      .phc_apb_pwdata(apb.pwdata),
      .phc_apb_pstrb(apb.pstrb),
      .phc_apb_pprot(apb.pprot),
      .phc_apb_prdata(apb.prdata),
      .phc_apb_pready(apb.pready),
      .phc_apb_pslverr(apb.pslverr),
      .phc_phy_row_valid(row_valid),
      .phc_phy_row_type(row_type),
      .phc_phy_row_bg(row_bg),
      .phc_phy_row_ba(row_ba),
      .phc_phy_row_addr(row_addr),
      .phc_phy_col_valid(col_valid),
      .phc_phy_col_type(col_type),
      .phc_phy_col_bg(col_bg),
      .phc_phy_col_ba(col_ba),
      .phc_phy_col_addr(col_addr),
      .phc_phy_wdata_valid(wdata_valid),
      .phc_phy_wdata(wdata),
      .phc_phy_wstrb(wstrb),
      .phc_phy_rdata_valid(rdata_valid),
      .phc_phy_rdata(rdata),
      .phc_dev_reset_n(dev_reset_n),
      .phc_temp_hot(temp_hot),
      .phc_clk_req(clk_req),
      .phc_clk_point(clk_point),
      .phc_clk_ack(clk_ack),
      .phc_clk_ack_point(clk_ack_point)
  );

  phc_dev_model #(
      .PC(0)
  ) u_dev0 (
      .clk(clk),
      .dev_reset_n(dev_reset_n),
      .clk_req(clk_req),
      .clk_point(clk_point),
      .clk_ack(clk_ack),
      .clk_ack_point(clk_ack_point),
      .row_valid(row_valid[0]),
      .row_type(row_type[3:0]),
      .row_bg(row_bg[1:0]),
      .row_ba(row_ba[1:0]),
      .row_addr(row_addr[14:0]),
      .col_valid(col_valid[0]),
      .col_type(col_type[1:0]),
      .col_bg(col_bg[1:0]),
      .col_ba(col_ba[1:0]),
      .col_addr(col_addr[3:0]),
      .wdata_valid(wdata_valid[0]),
      .wdata(wdata[255:0]),
      .wstrb(wstrb[31:0]),
      .rdata_valid(rdata_valid[0]),
      .rdata(rdata[255:0]),
      .temp_hot(temp_hot),
      .point(point)
  );

  phc_dev_model #(
      .PC(1)
  ) u_dev1 (
      .clk(clk),
      .dev_reset_n(dev_reset_n),
      .clk_req(clk_req),
      .clk_point(clk_point),
      .clk_ack(clk_ack),
      .clk_ack_point(clk_ack_point),
      .row_valid(row_valid[1]),
      .row_type(row_type[7:4]),
      .row_bg(row_bg[3:2]),
      .row_ba(row_ba[3:2]),
      .row_addr(row_addr[29:15]),
      .col_valid(col_valid[1]),
      .col_type(col_type[3:2]),
      .col_bg(col_bg[3:2]),
      .col_ba(col_ba[3:2]),
      .col_addr(col_addr[7:4]),
      .wdata_valid(wdata_valid[1]),
      .wdata(wdata[511:256]),
      .wstrb(wstrb[63:32]),
      .rdata_valid(rdata_valid[1]),
      .rdata(rdata[511:256]),
      .temp_hot(temp_hot),
      .point(point)
  );

  phc_dev_pair_check u_pair (
      .clk(clk),
      .dev_reset_n(dev_reset_n),
      .row_valid(row_valid),
      .row_type(row_type),
      .row_addr(row_addr)
  );

  // command and response trace from +PHY_TRACE=<file>
  phc_phy_trace u_trace (
      .clk(clk),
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
      .axi(axi)
  );

  phc_scoreboard sb;
  phc_axi_master master;
  phc_apb_driver apb_driver;
  phc_traffic traffic;

  string test_name;
  int seed;
  int checks_passed;
  int checks_failed;
  int stall_cycles;
  bit finishing;
  bit stop_at_fail;
  bit errors_counted;
  bit generator_stop;
  bit generator_running;
  longint test_start;

  // reset guard
  bit reset_guard;
  bit reset_guard_seen;
  int mrs_seen[2];

  // INIT.RESET_HOLD written in every initialization before the clock generator acknowledges
  int init_hold = RESET_HOLD_KEEP;
  bit [31:0] init_written = 32'(PHC_CFG_RST_RESET_HOLD);

  // insert race coverage
  int race_hits[4][8];
  longint last_request_cycle;

  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic void fail(string text);
    checks_failed++;
    report_error(text);
  endfunction

  function automatic void check(bit ok, string text);
    if (ok) pass();
    else fail(text);
  endfunction

  // cycle loop
  task automatic cycle_step();
    cycle_count++;
    if (master != null && !finishing) begin
      master.in_reset = !rst_n;
      master.tick();
      if (!rst_n || !dev_reset_n || !master.busy() || master.r_hold || master.b_hold || master.progress)
        stall_cycles = 0;
      else stall_cycles++;
      if (stall_cycles == WATCHDOG_CYCLES) begin
        fail($sformatf(
             "watchdog: no AXI progress for %0d cycles with %0d bursts outstanding",
             WATCHDOG_CYCLES,
             sb.outstanding()
             ));
        finish_test();
      end
      if (cycle_count - test_start == TEST_CYCLE_LIMIT) begin
        fail($sformatf("test exceeded %0d cycles", TEST_CYCLE_LIMIT));
        finish_test();
      end

      // Planted-fault runs end at the first counted failure. The counts never fall, so the verdict
      // is the one the whole run would give.
      if (stop_at_fail && errors_counted &&
          sb.failed + checks_failed + int'(phc_dev_pkg::error_count) != 0)
        finish_test();
    end
  endtask

  always @(posedge clk) cycle_step();

  // the last MRS may share its cycle with the first handshake
  function automatic int mrs_total(int pc);
    return mrs_seen[pc] + ((row_valid[pc] && row_type[pc*4+:4] == PHC_ROW_MRS) ? 1 : 0);
  endfunction

  // no port accepts while in reset or initialization
  always @(posedge clk) begin
    if (!dev_reset_n) begin
      mrs_seen[0] <= 0;
      mrs_seen[1] <= 0;
    end else begin
      if (row_valid[0] && row_type[3:0] == PHC_ROW_MRS) mrs_seen[0] <= mrs_seen[0] + 1;
      if (row_valid[1] && row_type[7:4] == PHC_ROW_MRS) mrs_seen[1] <= mrs_seen[1] + 1;
    end
    if (!rst_n && cycle_count > 1 && (axi.awready || axi.wready || axi.arready))
      fail($sformatf(
           "ready high in reset (aw %0d w %0d ar %0d)", axi.awready, axi.wready, axi.arready));
    if (reset_guard && rst_n &&
        ((axi.awvalid && axi.awready) || (axi.wvalid && axi.wready) || (axi.arvalid && axi.arready))) begin
      check(dev_reset_n && mrs_total(0) >= PHC_MR_NUM && mrs_total(1) >= PHC_MR_NUM, $sformatf(
            "handshake before initialization completed (device reset %0d, MRS seen %0d/%0d)",
            dev_reset_n,
            mrs_total(
                0
            ),
            mrs_total(
                1
            )
            ));
      reset_guard <= 1'b0;
      reset_guard_seen <= 1'b1;
    end
  end

  // INIT writes on the bus give the device models the hold to expect
  always @(posedge clk) begin
    if (!rst_n) begin
      init_written <= 32'(PHC_CFG_RST_RESET_HOLD);
    end else if (apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == PHC_R_INIT) begin
      bit [31:0] value;
      value = init_written;
      for (int lane = 0; lane < 4; lane++)
        if (apb.pstrb[lane]) value[lane*8+:8] = apb.pwdata[lane*8+:8];
      value &= 32'hf_ffff;
      init_written <= value;
      u_dev0.set_reset_hold(int'(value));
      u_dev1.set_reset_hold(int'(value));
    end
  end

  // The tests write the mode-register fields with plain APB accesses, so the table image takes
  // them from the bus.
  always @(posedge clk) begin
    int table_point;
    int offset;
    int index;
    if (rst_n && apb.psel && apb.penable && apb.pready && apb.pwrite && !apb.pslverr &&
        apb.pstrb[0] && apb.paddr >= PHC_R_TBL_BASE &&
        apb.paddr < PHC_R_TBL_BASE + 3 * PHC_R_TBL_STRIDE) begin
      table_point = (32'(apb.paddr) - 32'(PHC_R_TBL_BASE)) / 32'(PHC_R_TBL_STRIDE);
      offset = (32'(apb.paddr) - 32'(PHC_R_TBL_BASE)) % 32'(PHC_R_TBL_STRIDE);
      index = offset / 4;
      if (offset % 4 == 0 && index >= phc_dev_pkg::FIRST_MODE_FIELD &&
          index < phc_dev_pkg::FIRST_MODE_FIELD + phc_dev_pkg::NUM_MODE_REGS)
        phc_dev_pkg::table_store_write(table_point, index, int'(apb.pwdata[7:0]));
    end
  end

  // requests landing near row commands and auto-precharges to bank 0 of PC0
  task automatic race_sample();
    int delta = int'(cycle_count - last_request_cycle);
    if ((axi.arvalid && axi.arready) || (axi.awvalid && axi.awready))
      last_request_cycle = cycle_count;
    if (delta >= 0 && delta < 8) begin
      if (row_valid[0] && row_bg[1:0] == 2'd0 && row_ba[1:0] == 2'd0) begin
        if (row_type[3:0] == PHC_ROW_ACT) race_hits[0][delta]++;
        if (row_type[3:0] == PHC_ROW_PRE) race_hits[1][delta]++;
      end
      if (row_valid[0] && row_type[3:0] == PHC_ROW_PREA) race_hits[2][delta]++;
      if (col_valid[0] && col_type[1:0] == PHC_COL_RDA && col_bg[1:0] == 2'd0 && col_ba[1:0] == 2'd0)
        race_hits[3][delta]++;
    end
  endtask

  always @(posedge clk) race_sample();

  // apb access
  task automatic apb_write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    bit timed_out;
    apb_driver.access(1'b1, addr, data, 4'hf, unused, error, timed_out);
    if (error || timed_out)
      fail($sformatf("APB write %h: pslverr %0d timeout %0d", addr, error, timed_out));
  endtask

  task automatic apb_read(bit [11:0] addr, output bit [31:0] data);
    bit error;
    bit timed_out;
    apb_driver.access(1'b0, addr, 32'h0, 4'h0, data, error, timed_out);
    if (error || timed_out)
      fail($sformatf("APB read %h: pslverr %0d timeout %0d", addr, error, timed_out));
  endtask

  task automatic apb_expect_error(bit write, bit [11:0] addr, bit [31:0] data);
    bit [31:0] value;
    bit error;
    bit timed_out;
    apb_driver.access(write, addr, data, 4'hf, value, error, timed_out);
    check(error && !timed_out && (write || value == 32'h0), $sformatf(
          "APB %s %h: pslverr %0d timeout %0d read data %h, expected PSLVERR and zero",
          write ? "write" : "read",
          addr,
          error,
          timed_out,
          value
          ));
  endtask

  task automatic table_write(int table_point, int index, int value);
    apb_write(12'(32'(PHC_R_TBL_BASE) + 32'(PHC_R_TBL_STRIDE) * 32'(table_point) + 32'(4 * index)),
              32'(value));
    phc_dev_pkg::table_store_write(table_point, index, value);
  endtask

  // pull-in bound last written to REF_CTRL, back to its reset value with every reset
  int dev_pull_in = int'(PHC_CFG_RST_REF_PULL);

  // the device models take this at the next configuration load
  task automatic dev_refresh_cfg(int mode, int postpone);
    u_dev0.set_refresh_cfg(postpone, mode, dev_pull_in);
    u_dev1.set_refresh_cfg(postpone, mode, dev_pull_in);
  endtask

  // The tests of initialization, reset and register reset values keep the reset value of
  // INIT.RESET_HOLD, and +FULL_RESET_HOLD keeps it in every test.
  function automatic bit keeps_reset_hold(string name);
    if ($test$plusargs("FULL_RESET_HOLD")) return 1'b1;
    case (name)
      "reset_mid_traffic", "reset_in_srx", "reset_at_point1", "reset_at_point2", "reset_in_handshake",
          "reset_stale_ack_point0", "reset_stale_ack_point2", "restart_reset_cool", "restart_reset_hot",
          "cover_reset_states", "regs_reset_values", "regs_header", "regs_first_cycle":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // with rst_n low, so the clock generator holds the acknowledge of the next initialization
  task automatic init_hold_arm();
    if (init_hold != RESET_HOLD_KEEP) u_clkgen.hold_ack(1'b1);
  endtask

  // after the rst_n release, so that the grant loads the short hold
  task automatic init_hold_write();
    if (init_hold == RESET_HOLD_KEEP) return;
    apb_write(PHC_R_INIT, 32'(init_hold));
    u_clkgen.hold_ack(1'b0);
  endtask

  // configuration load
  task automatic wait_init();
    bit [31:0] status;
    int waited = 0;
    wait (rst_n);
    do begin
      repeat (256) @(posedge clk);
      waited += 256;
      apb_read(PHC_R_STATUS, status);
    end while (!status[2] && waited < INIT_TIMEOUT);
    check(status[2] && status[1:0] == 2'd0, $sformatf(
          "initialization: STATUS %h after %0d cycles", status, waited));
    check(point == 2'd0, $sformatf("initialization left the clock at point %0d", point));
  endtask

  task automatic switch_point(int target);
    bit [31:0] status;
    int waited = 0;
    apb_write(PHC_R_CTRL, 32'h100 | 32'(target));
    repeat (4) @(posedge clk);
    do begin
      repeat (32) @(posedge clk);
      waited += 32;
      apb_read(PHC_R_STATUS, status);
    end while (status[3] && waited < SWITCH_TIMEOUT);
    check(!status[3] && status[1:0] == 2'(target) && point == 2'(target), $sformatf(
          "switch to point %0d: STATUS %h, clock point %0d after %0d cycles",
          target,
          status,
          point,
          waited
          ));
  endtask

  // mapping changes only before any write, so the fill pattern still describes every unit
  task automatic program_map(bit mode, bit [14:0] masks[5]);
    apb_write(PHC_R_MAP, 32'(mode));
    foreach (masks[i]) apb_write(12'(PHC_R_HASH_PC + 4 * i), 32'(masks[i]));
    switch_point(int'(point));
    sb.mem.map_mode  = mode;
    sb.mem.hash_mask = masks;
    $display("mapping mode %0d, hash masks %p", mode, masks);
  endtask

  task automatic set_refresh(int mode, int order, int postpone, int pull_in, int cont_enable,
                             int cont_on, int cont_off);
    apb_write(PHC_R_REF_CTRL,
              32'(mode) | 32'(order) << 4 | 32'(postpone) << 8 | 32'(pull_in) << 12 |
              32'(cont_enable) << 16);
    dev_pull_in = pull_in;
    apb_write(PHC_R_REF_CONT, 32'(cont_on & 5'h1f) | 32'(cont_off & 5'h1f) << 8);
  endtask

  task automatic load_refresh(int mode, int postpone);
    dev_refresh_cfg(mode, postpone);
    switch_point(int'(point));
  endtask

  // traffic
  function automatic void queue_burst(phc_axi_burst burst);
    if (burst.write) master.queue_write(burst);
    else master.queue_read(burst);
  endfunction

  task automatic generator(int max_pending, int gap_max);
    generator_running = 1'b1;
    while (!generator_stop) begin
      if (master.pending() < max_pending && rst_n) queue_burst(traffic.draw());
      repeat ($urandom_range(gap_max) + 1) @(posedge clk);
    end
    generator_running = 1'b0;
  endtask

  task automatic run_bursts(int count, int max_pending, int gap_max);
    int issued = 0;
    while (issued < count) begin
      if (master.pending() < max_pending) begin
        queue_burst(traffic.draw());
        issued++;
      end
      repeat ($urandom_range(gap_max) + 1) @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    while (master.busy()) @(posedge clk);
  endtask

  task automatic start_generator(int max_pending, int gap_max);
    generator_stop = 1'b0;
    fork
      generator(max_pending, gap_max);
    join_none
    @(posedge clk);
  endtask

  task automatic stop_generator();
    generator_stop = 1'b1;
    while (generator_running) @(posedge clk);
  endtask

  task automatic temperature_toggles(int count, int min_gap, int max_gap);
    repeat (count) begin
      repeat ($urandom_range(max_gap, min_gap)) @(posedge clk);
      #($urandom_range(2500));
      temp_hot = !temp_hot;
    end
  endtask

  task automatic backpressure(int gap, int ready);
    master.aw_gap_pct = gap;
    master.w_gap_pct  = gap;
    master.ar_gap_pct = gap;
    master.rready_pct = ready;
    master.bready_pct = ready;
  endtask

  function automatic phc_axi_burst unit_burst(bit write, bit [7:0] id, bit [31:0] addr);
    phc_axi_burst burst = new;
    burst.init(write, id, addr & ~32'h3f, 1, 3'd6, BURST_INCR);
    return burst;
  endfunction

  function automatic bit [31:0] mode0_addr(int pc, int bg, int ba, int row, int col);
    return 32'(row) << 15 | 32'(ba) << 13 | 32'(col) << 9 | 32'(bg) << 7 | 32'(pc) << 6;
  endfunction

  task automatic await(phc_axi_burst burst);
    while (!burst.done) @(posedge clk);
  endtask

  // refresh counters against the interval
  task automatic read_counters(output bit [31:0] count[2][2]);
    for (int pc = 0; pc < 2; pc++) begin
      apb_read(12'(32'(PHC_R_CNT_BASE) + 32'(PHC_R_CNT_STRIDE) * 32'(pc) + 32'(PHC_R_CNT_REFAB)),
               count[pc][0]);
      apb_read(12'(32'(PHC_R_CNT_BASE) + 32'(PHC_R_CNT_STRIDE) * 32'(pc) + 32'(PHC_R_CNT_REFPB)),
               count[pc][1]);
    end
  endtask

  task automatic check_refresh_rate(int mode, int postpone, int pull_in, int refi,
                                    bit [31:0] first_count[2][2], bit [31:0] last_count[2][2],
                                    longint cycles);
    int ticks = int'(cycles / (longint'(refi) - 1));
    int slack = postpone + pull_in + 2;
    for (int pc = 0; pc < 2; pc++) begin
      int done = int'(last_count[pc][mode-1] - first_count[pc][mode-1]);
      int other = int'(last_count[pc][2-mode] - first_count[pc][2-mode]);
      check(done >= ticks - slack && done <= ticks + slack && other == 0, $sformatf(
            "PC%0d refresh count %0d (other mode %0d) over %0d cycles, interval %0d, expected %0d +- %0d",
            pc,
            done,
            other,
            cycles,
            refi,
            ticks,
            slack
            ));
    end
  endtask

  task automatic debt_watch(int postpone, int pull_in, int samples);
    bit [31:0] value;
    repeat (samples) begin
      repeat ($urandom_range(60, 20)) @(posedge clk);
      apb_read(PHC_R_DEBT, value);
      for (int pc = 0; pc < 2; pc++) begin
        int debt = int'($signed(value[pc*8+:5]));
        if (debt < -pull_in || debt > postpone)
          fail($sformatf("PC%0d debt %0d outside [-%0d, %0d]", pc, debt, pull_in, postpone));
      end
    end
    pass();
  endtask

  // tests
  task automatic test_smoke();
    phc_axi_burst write;
    phc_axi_burst read;
    bit [31:0] value;
    apb_read(PHC_R_ID, value);
    check(value == PHC_ID_VALUE, $sformatf("ID register %h", value));
    write = unit_burst(1'b1, 8'd1, 32'h0012_3440);
    master.queue_write(write);
    await(write);
    read = unit_burst(1'b0, 8'd2, 32'h0012_3440);
    master.queue_read(read);
    await(read);
    check(sb.passed == 2, "smoke write and read did not both pass");
    apb_expect_error(1'b0, 12'h500, 32'h0);
    apb_expect_error(1'b1, PHC_R_CTRL, 32'h103);
    apb_read(PHC_R_ERR, value);
    check(value[3], $sformatf("ERR %h: PSLVERR bit not set", value));
    apb_read(PHC_R_STATUS, value);
    check(value[1:0] == 2'd0 && value[2] && !value[3], $sformatf(
          "STATUS %h after a refused switch", value));
  endtask

  task automatic test_rand_mixed();
    traffic.pool_size = 500;
    if (seed % 2 == 1) begin
      bit [14:0] masks[5];
      foreach (masks[i]) masks[i] = 15'($urandom);
      program_map(1'b1, masks);
    end
    traffic.random_windows(4, 32'h1_0000);
    traffic.add_window($urandom & 32'h3fff_f000, 32'h1000);
    traffic.id_count = 32;
    backpressure(30, 70);
    master.w_ahead = percent(50);
    fork
      temperature_toggles(4, 3000, 12000);
    join_none
    run_bursts(3000, 12, 2);
    wait_idle();
  endtask

  // narrow WRAP and FIXED bursts over three pages, so partial writes meet in the same units
  task automatic test_rand_wrap_narrow();
    traffic.pool_size = 300;
    traffic.random_windows(3, 32'h1000);
    traffic.incr_weight = 20;
    traffic.wrap_weight = 45;
    traffic.fixed_weight = 35;
    traffic.full_weight = 20;
    traffic.narrow_weight = 80;
    traffic.aligned_weight = 50;
    traffic.unaligned_weight = 50;
    traffic.partial_pct = 50;
    traffic.id_count = 8;
    backpressure(20, 70);
    run_bursts(1500, 10, 2);
    wait_idle();
  endtask

  // every ID, long INCR bursts over both pseudo-channels, half of them ending on a page boundary
  task automatic test_rand_long_incr();
    traffic.pool_size = 300;
    traffic.random_windows(4, 32'h1_0000);
    traffic.window_weight = 60;
    traffic.whole_weight = 40;
    traffic.id_count = 256;
    traffic.incr_weight = 100;
    traffic.wrap_weight = 0;
    traffic.fixed_weight = 0;
    traffic.short_weight = 20;
    traffic.medium_weight = 30;
    traffic.long_weight = 50;
    traffic.full_weight = 60;
    traffic.narrow_weight = 40;
    traffic.page_end_weight = 50;
    backpressure(10, 80);
    master.w_ahead = percent(50);
    run_bursts(600, 16, 1);
    wait_idle();
  endtask

  task automatic ready_stalls(int count);
    repeat (count) begin
      repeat ($urandom_range(3000, 1000)) @(posedge clk);
      if (percent(50)) master.r_hold = 1'b1;
      else master.b_hold = 1'b1;
      repeat ($urandom_range(800, 100)) @(posedge clk);
      master.r_hold = 1'b0;
      master.b_hold = 1'b0;
    end
  endtask

  // Hot rows on bank 0 of every group, with DECERR bursts among them. A share of the reads repeats
  // a recent write with another ID, and RREADY or BREADY drops for stretches.
  task automatic test_rand_hot_raw();
    phc_axi_burst recent[$];
    traffic.pool_size = 300;
    traffic.random_windows(2, 32'h1_0000);
    traffic.hot_unit_mask = 9'h07f;
    traffic.hot_weight = 70;
    traffic.window_weight = 10;
    traffic.whole_weight = 10;
    traffic.decerr_weight = 10;
    traffic.short_weight = 80;
    traffic.medium_weight = 15;
    traffic.long_weight = 5;
    traffic.id_count = 32;
    backpressure(10, 60);
    fork
      ready_stalls(6);
    join_none
    for (int i = 0; i < 1200; i++) begin
      phc_axi_burst burst;
      while (master.pending() >= 12) @(posedge clk);
      if (recent.size() != 0 && percent(30)) begin
        phc_axi_burst write = recent[$urandom_range(recent.size() - 1)];
        burst = new;
        burst.init(1'b0, 8'($urandom_range(31)), write.addr, write.beats, write.size, write.kind);
      end else begin
        burst = traffic.draw();
        if (burst.write) recent.push_back(burst);
        if (recent.size() > 16) void'(recent.pop_front());
      end
      queue_burst(burst);
      repeat ($urandom_range(2) + 1) @(posedge clk);
    end
    wait_idle();
  endtask

  task automatic test_write_b_readback();
    traffic.random_windows(2, 32'h4_0000);
    traffic.partial_pct = 0;
    traffic.short_weight = 95;
    traffic.long_weight = 5;
    backpressure(20, 80);
    repeat (300) begin
      phc_axi_burst write = traffic.draw_direction(1'b1);
      phc_axi_burst read = new;
      master.queue_write(write);
      await(write);
      read.init(1'b0, 8'($urandom_range(255)), write.addr, write.beats, write.size, write.kind);
      master.queue_read(read);
      await(read);
    end
  endtask

  task automatic test_single_id_stream();
    bit [31:0] base = $urandom & 32'h3ffc_0000;
    longint start_beats;
    longint start_cycle;
    backpressure(0, 100);

    // fill a 64 KB region with long bursts of one id
    for (int i = 0; i < 16; i++) begin
      phc_axi_burst write = new;
      write.init(1'b1, 8'd7, base + 32'(i) * 32'h1000, 64, 3'd6, BURST_INCR);
      master.queue_write(write);
    end
    wait_idle();

    // stream of single units, one id
    start_beats = sb.stats.r_beats;
    start_cycle = cycle_count;
    for (int i = 0; i < 1024; i++) begin
      while (master.pending() >= 16) @(posedge clk);
      master.queue_read(unit_burst(1'b0, 8'd7, base + 32'(i) * 64));
      if (i % 4 == 3) @(posedge clk);
    end
    wait_idle();
    $display("PERF single_id_stream %0.1f %% target info -",
             100.0 * real'(sb.stats.r_beats - start_beats) / real'(cycle_count - start_cycle));

    // long bursts and interleaved writes on the same id
    backpressure(10, 85);
    for (int i = 0; i < 200; i++) begin
      phc_axi_burst burst = new;
      bit write = percent(30);
      burst.init(write, 8'd7, base + 32'($urandom_range(15)) * 32'h1000 + 32'($urandom_range(3
                 )) * 32'h400, $urandom_range(16, 1), 3'd6, BURST_INCR);
      if (write) master.queue_write(burst);
      else master.queue_read(burst);
      while (master.pending() >= 8) @(posedge clk);
    end
    wait_idle();
  endtask

  task automatic test_decerr_mixed();
    bit [31:0] value;
    traffic.random_windows(3, 32'h1_0000);
    traffic.window_weight = 70;
    traffic.decerr_weight = 30;
    traffic.id_first   = 4;
    traffic.id_count   = 1;
    backpressure(20, 80);
    run_bursts(400, 8, 2);
    traffic.id_count = 8;
    traffic.id_first = 0;
    run_bursts(400, 8, 2);
    wait_idle();
    apb_read(PHC_R_ERR, value);
    check(value[2], $sformatf("ERR %h: AXI DECERR bit not set", value));
    apb_write(PHC_R_ERR, 32'h4);
    apb_read(PHC_R_ERR, value);
    check(!value[2], $sformatf("ERR %h: AXI DECERR bit not cleared by write 1", value));
  endtask

  task automatic test_full_queues();
    bit [31:0] base = $urandom & 32'h3ff0_0000;
    longint accepted;
    longint last_accept;
    longint w_stalls;
    backpressure(0, 100);

    // reads with R held until the port stops accepting
    for (int i = 0; i < 64; i++) begin
      phc_axi_burst write = new;
      write.init(1'b1, 8'(i), base + 32'(i) * 32'h400, 16, 3'd6, BURST_INCR);
      master.queue_write(write);
    end
    wait_idle();
    master.r_hold = 1'b1;
    accepted = master.ar_handshakes;
    for (int i = 0; i < 400; i++)
      master.queue_read(unit_burst(1'b0, 8'(i % 64), base + 32'(i) * 64));
    last_accept = cycle_count;
    while (cycle_count - last_accept < 2000) begin
      longint count = master.ar_handshakes;
      @(posedge clk);
      if (master.ar_handshakes != count) last_accept = cycle_count;
    end
    accepted = master.ar_handshakes - accepted;
    check(accepted >= 128 && accepted < 400, $sformatf("%0d reads accepted with R held", accepted));
    $display("full_queues: %0d single-unit reads accepted with RREADY low", accepted);
    master.r_hold = 1'b0;
    wait_idle();

    // writes to one bank alternating rows fill the write buffer, B held low
    master.b_hold = 1'b1;
    w_stalls = master.w_stall_cycles;
    for (int i = 0; i < 160; i++) begin
      phc_axi_burst write = unit_burst(1'b1, 8'(i % 16), base + mode0_addr(0, 1, 2, i % 2, i % 16));
      master.queue_write(write);
    end
    repeat (1500) @(posedge clk);
    master.b_hold = 1'b0;
    wait_idle();
    w_stalls = master.w_stall_cycles - w_stalls;
    check(w_stalls > 100, $sformatf("write buffer never filled (%0d stalled W cycles)", w_stalls));
    for (int i = 0; i < 32; i++)
      master.queue_read(unit_burst(1'b0, 8'(i), base + mode0_addr(0, 1, 2, i % 2, i % 16)));

    // both at once, R held for a while
    traffic.random_windows(2, 32'h1_0000);
    backpressure(0, 100);
    master.r_hold = 1'b1;
    fork
      begin
        repeat (3000) @(posedge clk);
        master.r_hold = 1'b0;
      end
    join_none
    run_bursts(600, 24, 0);
    wait_idle();
  endtask

  task automatic reset_pulse();
    #($urandom_range(2900, 100));
    rst_n = 1'b0;
    master.reset_drop();
    sb.clear();
    sb.mem.pattern_valid = 1'b1;
    phc_dev_pkg::table_store_reset();
    reset_guard = 1'b1;
    dev_pull_in = int'(PHC_CFG_RST_REF_PULL);
    dev_refresh_cfg(phc_dev_pkg::REF_PER_BANK, int'(PHC_CFG_RST_REF_POST));
    init_hold_arm();
    repeat ($urandom_range(40, 3)) @(posedge clk);
    #($urandom_range(2900, 100));
    rst_n = 1'b1;
    init_hold_write();
  endtask

  task automatic test_reset_mid_traffic();
    traffic.random_windows(3, 32'h1_0000);
    traffic.id_count = 16;
    for (int round = 0; round < 2; round++) begin
      if (round == 1) switch_point(1);
      backpressure(20, 80);
      start_generator(10, 1);
      repeat ($urandom_range(6000, 2000)) @(posedge clk);

      // the generator's requests wait at the port from the reset release through initialization
      backpressure(0, 100);
      reset_guard_seen = 1'b0;
      reset_pulse();
      wait (reset_guard_seen);
      check(axi.awvalid || axi.arvalid, "no request was waiting at the first accepting cycle");
      wait_init();
      repeat (3000) @(posedge clk);
      stop_generator();
      wait_idle();
    end
  endtask

  task automatic refresh_window(int mode, int postpone, int pull_in, int refi);
    bit [31:0] first_count[2][2];
    bit [31:0] last_count[2][2];
    longint start;
    read_counters(first_count);
    start = cycle_count;
    start_generator(10, 3);
    debt_watch(postpone, pull_in, 200);
    stop_generator();
    wait_idle();
    read_counters(last_count);
    check_refresh_rate(mode, postpone, pull_in, refi, first_count, last_count, cycle_count - start);
  endtask

  task automatic test_postpone_p1();
    traffic.random_windows(4, 32'h1_0000);
    backpressure(20, 90);

    // tightest bounds
    fit_table_srx(0, int'(PHC_REF_PER_BANK), 1, 0);
    set_refresh(int'(PHC_REF_PER_BANK), 1, 1, 0, 1, 1, 0);
    load_refresh(int'(PHC_REF_PER_BANK), 1);
    check_rules("postpone_p1 per-bank P 1", int'(PHC_REF_PER_BANK), 1, 0, 1'b0, 1, 1, 0);
    refresh_window(int'(PHC_REF_PER_BANK), 1, 0, phc_dev_pkg::RESET_TABLE_P0.refi_pb);
    set_refresh(int'(PHC_REF_ALL_BANK), 0, 1, 0, 1, 1, 0);
    load_refresh(int'(PHC_REF_ALL_BANK), 1);
    check_rules("postpone_p1 all-bank P 1", int'(PHC_REF_ALL_BANK), 1, 0, 1'b0, 1, 1, 0);
    refresh_window(int'(PHC_REF_ALL_BANK), 1, 0, phc_dev_pkg::RESET_TABLE_P0.refi_ab);

    // widest bounds
    // Per-bank mode stops at a pull-in of 5 because the per-bank refresh recovery constraint
    // allows P + pull-in of at most 13 with the reset tRFCpb.
    set_refresh(int'(PHC_REF_PER_BANK), 0, 8, 5, 1, 8, -5);
    load_refresh(int'(PHC_REF_PER_BANK), 8);
    check_rules("postpone_p1 per-bank P 8", int'(PHC_REF_PER_BANK), 8, 5, 1'b0, 1, 8, -5);
    refresh_window(int'(PHC_REF_PER_BANK), 8, 5, phc_dev_pkg::RESET_TABLE_P0.refi_pb);
    set_refresh(int'(PHC_REF_ALL_BANK), 0, 8, 8, 1, 8, -8);
    load_refresh(int'(PHC_REF_ALL_BANK), 8);
    check_rules("postpone_p1 all-bank P 8", int'(PHC_REF_ALL_BANK), 8, 8, 1'b0, 1, 8, -8);
    refresh_window(int'(PHC_REF_ALL_BANK), 8, 8, phc_dev_pkg::RESET_TABLE_P0.refi_ab);
  endtask

  task automatic test_insert_race();
    bit [14:0] rows[3];
    int rounds;
    foreach (rows[i]) rows[i] = 15'($urandom);
    backpressure(0, 100);
    for (int phase = 0; phase < 2; phase++) begin
      // a row-hit stream with a low postpone bound makes all-bank refresh close the bank with PREA
      if (phase == 1) begin
        set_refresh(int'(PHC_REF_ALL_BANK), 1, 2, 0, 1, 2, 0);
        load_refresh(int'(PHC_REF_ALL_BANK), 2);
      end
      rounds = 0;

      // The hit stream is repeated, up to eight rounds, until a request lands just before a PREA,
      // because some seeds give a single forced close in one round.
      do begin
        rounds++;
        insert_race_round(phase, rows);
      end while (phase == 1 && race_hits[2].sum() == 0 && rounds < 8);
    end
    $display("insert_race: requests 0..7 cycles before ACT %p PRE %p PREA %p RDA %p", race_hits[0],
             race_hits[1], race_hits[2], race_hits[3]);
    check(
        race_hits[0].sum() > 0 && race_hits[1].sum() > 0 && race_hits[2].sum() > 0 && race_hits[3].sum() > 0,
        "insert_race: no request landed near a row command to the bank");
  endtask

  task automatic insert_race_round(int phase, bit [14:0] rows[3]);
    for (int i = 0; i < 3000; i++) begin
      bit write = percent(35);
      phc_axi_burst burst = unit_burst(
          write,
          8'($urandom_range(
              31
          )),
          mode0_addr(
              0,
              0,
              0,
              int'(rows[(phase==1&&percent(
                  90
              ))?0 : $urandom_range(
                  2
              )]),
              $urandom_range(
                  15))
      );
      if (write) master.queue_write(burst);
      else master.queue_read(burst);
      repeat ($urandom_range(3 - 2 * phase)) @(posedge clk);
      while (master.pending() >= 4 + 4 * phase) @(posedge clk);
    end
    wait_idle();
  endtask

  // The register constraints of the specification for one table in one refresh mode, P,
  // pull-in bound and continuous-mode setting. Returns the name of the first constraint broken, or
  // an empty string.
  function automatic string rule_break(phc_dev_pkg::phc_timing_t t, int mode, int post, int pull,
                                       bit pd_enable, int cont_enable = 0, int cont_on = 1);
    int half_ab = (t.refi_ab - 1) >> 1;
    int half_pb = (t.refi_pb - 1) >> 1;
    int closing = t.ras;
    int gap_pb = (t.rrd_s > t.rrefd) ? t.rrd_s : t.rrefd;
    int extra = pd_enable ? t.pd + t.xp + 1 : 0;
    int rp_seen = (t.rp > 2) ? t.rp : 2;
    int rcd = (t.rcd_rd > t.rcd_wr) ? t.rcd_rd : t.rcd_wr;
    int level = (post > 2) ? post - 1 : 1;
    int start;
    int claim_ab;
    int claim_pb;
    int ticks;
    int burst_gap;
    if (t.rtp > closing) closing = t.rtp;
    if (t.wl + 2 + t.wr > closing) closing = t.wl + 2 + t.wr;
    start = (t.refwait + closing > extra) ? t.refwait + closing : extra;
    claim_ab = start + rp_seen + t.rfc_ab + 1;
    claim_pb = start + rp_seen + gap_pb + 1;
    if (cont_enable != 0 && cont_on < level) level = cont_on;
    ticks = pull + level;
    burst_gap = (t.rfc_ab == 1) ? claim_ab : t.rfc_ab;
    if (mode == int'(PHC_REF_ALL_BANK)) begin
      if (half_ab <= claim_ab) return "debt bound, all-bank mode";
      if (t.xs + 8 * t.mrd >= (post + pull) * half_ab) return "refresh start after SRX, all-bank mode";
      if (ticks * half_ab < claim_ab + (ticks - 1) * burst_gap + t.rfc_ab + rcd - t.refwait)
        return "progress, all-bank mode";
    end
    if (mode == int'(PHC_REF_PER_BANK)) begin
      if (half_pb <= claim_pb) return "debt bound, per-bank mode";
      if (t.rfc_pb >= (16 - post - pull - 1) * half_pb) return "per-bank refresh recovery";
      if (t.xs + 8 * t.mrd >= (post + pull) * half_pb) return "refresh start after SRX, per-bank mode";
      if ((16 - post - pull) * half_pb < claim_pb + t.rfc_pb + rcd - t.refwait)
        return "progress, per-bank mode";
    end
    return "";
  endfunction

  // the longest tXS, and tMRD if need be, that keeps tXS + 8 x tMRD within room
  function automatic void fit_refresh_start(ref phc_dev_pkg::phc_timing_t t, input int room);
    if (t.xs + 8 * t.mrd <= room) return;
    if (8 * t.mrd > room - 1) t.mrd = (room - 1) / 8;
    t.xs = room - 8 * t.mrd;
    if (t.xs > 1023) t.xs = 1023;
  endfunction

  // lower tRCD, then tRFCpb and tRFCab, until the progress constraint of each mode whose other
  // constraints hold is met too
  function automatic void fit_progress(ref phc_dev_pkg::phc_timing_t t, input int post, int pull,
                                       bit pd_enable);
    repeat (1024) begin
      bit all_bank = rule_break(t, int'(PHC_REF_ALL_BANK), post, pull, pd_enable) ==
          "progress, all-bank mode";
      bit per_bank = rule_break(t, int'(PHC_REF_PER_BANK), post, pull, pd_enable) ==
          "progress, per-bank mode";
      if (!all_bank && !per_bank) return;
      if (t.rcd_rd > 2 && t.rcd_rd >= t.rcd_wr) t.rcd_rd--;
      else if (t.rcd_wr > 2) t.rcd_wr--;
      else if (per_bank && t.rfc_pb > 1) t.rfc_pb--;
      else if (all_bank && t.rfc_ab > 2) t.rfc_ab--;
      else return;
    end
  endfunction

  // shorter tXS and tMRD in one table, taken at its next load, so refresh starts in time after SRX
  task automatic fit_table_srx(int table_point, int mode, int post, int pull);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::table_store[table_point];
    int refi = (mode == int'(PHC_REF_ALL_BANK)) ? t.refi_ab : t.refi_pb;
    fit_refresh_start(t, (post + pull) * ((refi - 1) >> 1) - 1);
    table_write(table_point, PHC_TF_MRD, t.mrd);
    table_write(table_point, PHC_TF_XS, t.xs);
  endtask

  // the table in force and the refresh configuration just loaded against the register constraints
  function automatic void check_rules(string label, int mode, int post, int pull, bit pd_enable,
                                      int cont_enable = 0, int cont_on = 1, int cont_off = 0);
    string broken = rule_break(phc_dev_pkg::table_store[int'(point)], mode, post, pull, pd_enable,
                               cont_enable, cont_on);
    if (broken == "" && cont_enable != 0 && !(-pull <= cont_off && cont_off < cont_on &&
                                               cont_on <= post))
      broken = "continuous-mode thresholds";
    check(broken == "", $sformatf("%s: configuration at point %0d breaks the %s constraint",
                                  label, point, broken));
  endfunction

  // the least legal value, the one above it, or a long one
  function automatic int limit_value(int least, int long_value);
    case ($urandom_range(2))
      0: return least;
      1: return least + 1;
      default: return long_value;
    endcase
  endfunction

  // One table at its limits that keeps every register constraint in the given refresh mode, P,
  // pull-in bound and power-down enable. Both debt bounds are kept whatever the mode.
  function automatic phc_dev_pkg::phc_timing_t limit_table(int table_point, int mode, int post,
                                                           int pull, bit pd_enable);
    phc_dev_pkg::phc_timing_t t = phc_dev_pkg::reset_table(table_point);
    int half_pb;
    int half_ab;
    int closing;
    int gap_pb;
    int extra;
    int rp_seen;
    int room;
    bit rtw_long;
    string broken;
    t.rl = percent(50) ? limit_value(1, 3) : 24;
    t.wl = limit_value(2, 12);
    t.rcd_rd = limit_value(2, 16);
    t.rcd_wr = limit_value(2, 16);
    t.rp = limit_value(1, 12);
    t.ras = limit_value(2, 20);
    t.rc = percent(50) ? limit_value(1, 2) : t.ras + t.rp + limit_value(0, 12);
    t.rtp = limit_value(1, 10);
    t.wr = limit_value(1, 10);
    t.rrd_s = limit_value(1, 8);
    t.rrd_l = t.rrd_s + limit_value(0, 4);
    t.faw = percent(50) ? limit_value(1, t.rrd_s + 1) : 40;
    t.ccd_s = limit_value(2, 6);
    t.ccd_l = t.ccd_s + limit_value(0, 2);
    t.wtr_s = limit_value(1, 8);
    t.wtr_l = t.wtr_s + limit_value(0, 2);
    rtw_long = percent(50);
    t.rfc_pb = limit_value(1, 100);
    t.rrefd = limit_value(1, 8);
    t.mrd = limit_value(1, 10);
    t.xp = limit_value(1, 10);
    t.xs = limit_value(1, 150);
    t.ckesr = limit_value(1, 10);
    t.pd = limit_value(1, 10);
    half_pb = (t.refi_pb - 1) >> 1;
    half_ab = (t.refi_ab - 1) >> 1;
    closing = t.ras;
    if (t.rtp > closing) closing = t.rtp;
    if (t.wl + 2 + t.wr > closing) closing = t.wl + 2 + t.wr;
    gap_pb = (t.rrd_s > t.rrefd) ? t.rrd_s : t.rrefd;
    extra = pd_enable ? t.pd + t.xp + 1 : 0;
    rp_seen = (t.rp > 2) ? t.rp : 2;
    // shrink the longest contributor one cycle at a time until a REFWAIT of one fits the bound
    while (half_pb <= ((1 + closing > extra) ? 1 + closing : extra) + rp_seen + gap_pb + 1) begin
      if (t.ras == closing && t.ras > 2) t.ras--;
      else if (t.rtp == closing && t.rtp > 1) t.rtp--;
      else if (t.wl + 2 + t.wr == closing && t.wr > 1) t.wr--;
      else if (t.wl + 2 + t.wr == closing && t.wl > 2) t.wl--;
      else if (t.rp > 1) t.rp--;
      else if (t.rrd_s == gap_pb && t.rrd_s > 1) t.rrd_s--;
      else if (pd_enable && t.pd > 1) t.pd--;
      else if (pd_enable && t.xp > 1) t.xp--;
      else t.rrefd--;
      closing = t.ras;
      if (t.rtp > closing) closing = t.rtp;
      if (t.wl + 2 + t.wr > closing) closing = t.wl + 2 + t.wr;
      gap_pb = (t.rrd_s > t.rrefd) ? t.rrd_s : t.rrefd;
      extra = pd_enable ? t.pd + t.xp + 1 : 0;
      rp_seen = (t.rp > 2) ? t.rp : 2;
    end
    if (t.rc > 2 && t.rc < t.ras + t.rp) t.rc = t.ras + t.rp;
    t.rtw = ((t.rl - t.wl + 3 > 1) ? t.rl - t.wl + 3 : 1) + (rtw_long ? 8 : 0);
    if (t.wtr_l + t.rtp < t.wr) t.wtr_l = t.wr - t.rtp;
    if (mode == int'(PHC_REF_PER_BANK) && t.rfc_pb >= (16 - post - pull - 1) * half_pb)
      t.rfc_pb = (16 - post - pull - 1) * half_pb - 1;
    if (t.rtw + t.wl + 2 + t.wr < t.rtp) t.rtw = t.rtp - t.wl - 2 - t.wr;
    room = half_pb - 2 - closing - rp_seen - gap_pb;
    t.refwait = percent(50) ? 1 : room;
    room = half_ab - 2 - ((t.refwait + closing > extra) ? t.refwait + closing : extra) - rp_seen;
    t.rfc_ab = percent(50) ? 1 : ((room < 200) ? room : 200);
    if (t.rfc_ab < t.rfc_pb) t.rfc_ab = t.rfc_pb < room ? t.rfc_pb : room;
    if (mode == int'(PHC_REF_PER_BANK)) fit_refresh_start(t, (post + pull) * half_pb - 1);
    if (mode == int'(PHC_REF_ALL_BANK)) fit_refresh_start(t, (post + pull) * half_ab - 1);
    fit_progress(t, post, pull, pd_enable);
    broken = rule_break(t, mode, post, pull, pd_enable);
    check(broken == "", $sformatf("limit table of point %0d breaks the %s constraint", table_point,
                                  broken));
    return t;
  endfunction

  task automatic program_table(int table_point, phc_dev_pkg::phc_timing_t t);
    for (int i = 0; i < phc_dev_pkg::NUM_FIELDS; i++)
      table_write(table_point, i, phc_dev_pkg::table_field(t, i));
  endtask

  task automatic test_timing_boundary();
    int order[3] = '{1, 2, 0};
    traffic.clear_windows();
    traffic.add_window(32'h0, 32'h1_0000);
    traffic.add_window(mode0_addr(0, 0, 0, 5, 0), 32'h8000);
    traffic.short_weight = 97;
    traffic.long_weight = 3;
    backpressure(10, 90);
    foreach (order[i]) begin
      phc_dev_pkg::phc_timing_t t = limit_table(
          order[i],
          order[i] == 2 ? int'(PHC_REF_ALL_BANK) : int'(PHC_REF_PER_BANK),
          8,
          4,
          order[i] == 2
      );
      $display("timing_boundary: point %0d table %p", order[i], t);
      program_table(order[i], t);
      if (order[i] == 2) begin
        set_refresh(int'(PHC_REF_ALL_BANK), 0, 8, 4, 1, 6, 1);
        apb_write(PHC_R_PD, 32'h1 | 32'd6 << 16);
      end else begin
        set_refresh(int'(PHC_REF_PER_BANK), i % 2, 8, 4, 1, 6, 1);
        apb_write(PHC_R_PD, 32'h0);
      end
      dev_refresh_cfg(order[i] == 2 ? phc_dev_pkg::REF_ALL_BANK : phc_dev_pkg::REF_PER_BANK, 8);
      switch_point(order[i]);
      fork
        temperature_toggles(2, 2000, 6000);
      join_none
      for (int burst_set = 0; burst_set < 6; burst_set++) begin
        run_bursts(150, 8, 1);
        if (order[i] == 2) begin
          wait_idle();
          repeat ($urandom_range(200, 20)) @(posedge clk);
        end
      end
      wait_idle();
    end
  endtask

  // performance
  task automatic read_load(int mode, int load_pct, int cycles, ref bit [31:0] next_addr);
    repeat (cycles) begin
      if (load_pct >= 100) begin
        while (master.ar_queue.size() < 8) begin
          bit [31:0] addr = (mode == 0) ? next_addr : ($urandom & 32'h3fff_ffc0);
          next_addr = (next_addr + 64) & 32'h3fff_ffc0;
          master.queue_read(unit_burst(1'b0, 8'($urandom_range(63)), addr));
        end
      end else if (percent(load_pct)) begin
        master.queue_read(unit_burst(1'b0, 8'($urandom_range(63)), $urandom & 32'h3fff_ffc0));
      end
      @(posedge clk);
    end
  endtask

  task automatic measure_bandwidth(int mode, output real fraction);
    bit [31:0] next_addr = $urandom & 32'h3fff_0000;
    longint start_beats;
    backpressure(0, 100);
    read_load(mode, 100, PERF_WARMUP, next_addr);
    start_beats = sb.stats.r_beats;
    read_load(mode, 100, PERF_WINDOW, next_addr);
    fraction = real'(sb.stats.r_beats - start_beats) / real'(PERF_WINDOW);
    wait_idle();
  endtask

  task automatic perf_report(string name, real value, string unit, string op, real target, bit ok);
    $display("PERF %s %0.1f %s target %s %0.1f", name, value, unit, op, target);
    check(ok, $sformatf("%s %0.1f %s misses target %s %0.1f", name, value, unit, op, target));
  endtask

  task automatic test_perf_seq_read();
    real fraction;
    measure_bandwidth(0, fraction);
    perf_report("perf_seq_read", 100.0 * fraction, "%", ">=", 88.0, fraction >= 0.88);
  endtask

  task automatic test_perf_rand_read();
    real fraction;
    measure_bandwidth(1, fraction);
    perf_report("perf_rand_read", 100.0 * fraction, "%", ">=", 65.0, fraction >= 0.65);
  endtask

  task automatic test_perf_refresh_cost();
    real with_refresh;
    real without_refresh;
    real cost;
    measure_bandwidth(1, with_refresh);
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 1, 6, 1);
    load_refresh(int'(PHC_REF_OFF), 8);
    measure_bandwidth(1, without_refresh);
    cost = 100.0 * (without_refresh - with_refresh) / without_refresh;
    $display("perf_refresh_cost: per-bank %0.1f %%, refresh off %0.1f %% of peak",
             100.0 * with_refresh, 100.0 * without_refresh);
    perf_report("perf_refresh_cost", cost, "%", "<=", 3.0, cost <= 3.0);
  endtask

  task automatic latency_run(output int p99);
    bit [31:0] unused = 0;
    backpressure(0, 100);
    read_load(1, 75, PERF_WARMUP, unused);
    sb.stats.clear_latency();
    read_load(1, 75, PERF_WINDOW, unused);
    p99 = sb.stats.percentile(99);
    $display("latency: %0d reads, mean %0.1f, p50 %0d, p99 %0d cycles", sb.stats.latency.size(),
             sb.stats.mean(), sb.stats.percentile(50), p99);
    wait_idle();
  endtask

  task automatic test_perf_latency();
    int p99;
    int p99_all_bank;
    latency_run(p99);
    perf_report("perf_latency", real'(p99), "cycles", "<=", 120.0, p99 <= 120);
    set_refresh(int'(PHC_REF_ALL_BANK), 1, 8, 4, 1, 6, 1);
    load_refresh(int'(PHC_REF_ALL_BANK), 8);
    latency_run(p99_all_bank);
    $display("PERF perf_latency_all_bank %0d cycles target none -", p99_all_bank);
  endtask

  // closing
  task automatic finish_test();
    int passed;
    int failed;
    finishing = 1'b1;
    u_dev0.check_final();
    u_dev1.check_final();
    $display("channel-wide commands checked on both pseudo-channels: %0d", u_pair.commands_checked);
`ifndef PHC_GATE
    $display("claim checker: %s, %0d further REFab in bursts", claim_counts_text('{default: 0}),
             claim_bursts());
`endif
    check(u_dev0.reset_holds_checked != 0 && u_dev1.reset_holds_checked != 0,
          "the device models checked no device reset hold");
    passed = sb.passed + checks_passed;
    failed = sb.failed + checks_failed + int'(phc_dev_pkg::error_count);
    $display(
        "test %s seed %0d: %0d cycles, %0d R beats, %0d B, %0d random bursts (%0d solved, %0d redrawn), dev errors %0d",
        test_name, seed, cycle_count, sb.stats.r_beats, sb.stats.b_count, bursts_made, bursts_solved,
        bursts_redrawn, phc_dev_pkg::error_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  // tests of the scheduler and refresh, of power and frequency, and of the registers
  `include "phc_tests_sched.svh"
  `include "phc_tests_power.svh"
  `include "phc_tests_regs.svh"
  `include "phc_tests_age.svh"
  `include "phc_tests_cover.svh"
  `include "phc_tests_starve.svh"
  `include "phc_tests_soak.svh"
  `include "phc_tests_retention.svh"
  `include "phc_tests_drain.svh"
  `include "phc_tests_rready.svh"
  `include "phc_tests_withheld.svh"

  // these read unit internals, which the gate-level netlist does not keep
`ifndef PHC_GATE
  `include "phc_tests_read_order.svh"
  `include "phc_tests_timing.svh"
  `include "phc_tests_claim.svh"
  `include "phc_claim_check.svh"
  `include "phc_tests_refcut.svh"
`endif

  // a falling edge before the first clock edge, since the flops start from random values
  initial begin
    rst_n = 1'b1;
    temp_hot = 1'b0;
    stop_at_fail = $test$plusargs("STOP_AT_FAIL");
    errors_counted = 1'b0;
    #1;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    sb = new;
    master = new(axi, sb);
    apb_driver = new(apb);
    traffic = new;
    master.drive_idle();
    apb_driver.drive_idle();
    sb.mem.pattern_valid = 1'b1;
    $display("test %s seed %0d", test_name, seed);
    if (!keeps_reset_hold(test_name)) init_hold = SHORT_RESET_HOLD;
    $display("INIT.RESET_HOLD %0d", init_hold == RESET_HOLD_KEEP ? int'(PHC_CFG_RST_RESET_HOLD) :
                                                                     init_hold);
    init_hold_arm();

    // The reset synchronizer output can start low from random initialization, so the design flops
    // take their reset only at the first clock edge and show random values at that edge.
    @(posedge clk);
    #1;
    phc_dev_pkg::error_log_clear();
    message_count = 0;
    errors_counted = 1'b1;

    #($urandom_range(40_000, 20_000));
    rst_n = 1'b1;
    init_hold_write();
    wait_init();
    test_start = cycle_count;

    // Every test, here and in the test files, runs in a fork of its own, which Verilator writes as a
    // C++ function of its own. Called directly, the tests are inlined into this process, one
    // function too large to compile in parallel.
    case (test_name)
      "smoke": fork test_smoke(); join
      "rand_mixed": fork test_rand_mixed(); join
      "rand_wrap_narrow": fork test_rand_wrap_narrow(); join
      "rand_long_incr": fork test_rand_long_incr(); join
      "rand_hot_raw": fork test_rand_hot_raw(); join
      "write_b_readback": fork test_write_b_readback(); join
      "single_id_stream": fork test_single_id_stream(); join
      "decerr_mixed": fork test_decerr_mixed(); join
      "full_queues": fork test_full_queues(); join
      "reset_mid_traffic": fork test_reset_mid_traffic(); join
      "postpone_p1": fork test_postpone_p1(); join
      "insert_race": fork test_insert_race(); join
      "timing_boundary": fork test_timing_boundary(); join
      "perf_seq_read": fork test_perf_seq_read(); join
      "perf_rand_read": fork test_perf_rand_read(); join
      "perf_refresh_cost": fork test_perf_refresh_cost(); join
      "perf_latency": fork test_perf_latency(); join
      default: begin
        bit found = 1'b0;
        sched_tests(test_name, found);
        if (!found) power_tests(test_name, found);
        if (!found) regs_tests(test_name, found);
        if (!found) age_tests(test_name, found);
        if (!found) cover_tests(test_name, found);
        if (!found) starve_tests(test_name, found);
        if (!found) soak_tests(test_name, found);
        if (!found) retention_tests(test_name, found);
        if (!found) drain_tests(test_name, found);
        if (!found) rready_tests(test_name, found);
        if (!found) withheld_tests(test_name, found);
`ifndef PHC_GATE
        if (!found) read_order_tests(test_name, found);
        if (!found) timing_tests(test_name, found);
        if (!found) claim_tests(test_name, found);
        if (!found) refcut_tests(test_name, found);
`endif
        if (!found) fail($sformatf("unknown test %s", test_name));
      end
    endcase

    wait_idle();
    repeat (200) @(posedge clk);
    finish_test();
  end

endmodule
