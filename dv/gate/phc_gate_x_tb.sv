`timescale 1ps / 1ps

module phc_gate_x_tb;

  localparam int CLOCK_PS = 3000;
  localparam int RESET_CYCLES = 20;
  localparam int CHECK_CYCLES = 1000;
  localparam int OUTPUTS = 20;

  reg clk;
  reg rst_n;
  reg clk_ack;
  reg [1:0] clk_ack_point;

  wire awready;
  wire wready;
  wire [7:0] bid;
  wire [1:0] bresp;
  wire bvalid;
  wire arready;
  wire [7:0] rid;
  wire [511:0] rdata;
  wire [1:0] rresp;
  wire rlast;
  wire rvalid;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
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
  wire [511:0] phy_wdata;
  wire [63:0] phy_wstrb;
  wire dev_reset_n;
  wire clk_req;
  wire [1:0] clk_point;

  string name[OUTPUTS];
  int unknown_cycles[OUTPUTS];
  int first_unknown[OUTPUTS];
  int cycle;
  int failed;

  // Valids and selects are low as the AXI and APB masters hold them in reset, and every payload
  // input is X.
  phc_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .phc_axi_awid({8{1'bx}}),
      .phc_axi_awaddr({32{1'bx}}),
      .phc_axi_awlen({8{1'bx}}),
      .phc_axi_awsize({3{1'bx}}),
      .phc_axi_awburst({2{1'bx}}),
      .phc_axi_awvalid(1'b0),
      .phc_axi_awready(awready),
      .phc_axi_wdata({512{1'bx}}),
      .phc_axi_wstrb({64{1'bx}}),
      .phc_axi_wlast(1'bx),
      .phc_axi_wvalid(1'b0),
      .phc_axi_wready(wready),
      .phc_axi_bid(bid),
      .phc_axi_bresp(bresp),
      .phc_axi_bvalid(bvalid),
      .phc_axi_bready(1'b1),
      .phc_axi_arid({8{1'bx}}),
      .phc_axi_araddr({32{1'bx}}),
      .phc_axi_arlen({8{1'bx}}),
      .phc_axi_arsize({3{1'bx}}),
      .phc_axi_arburst({2{1'bx}}),
      .phc_axi_arvalid(1'b0),
      .phc_axi_arready(arready),
      .phc_axi_rid(rid),
      .phc_axi_rdata(rdata),
      .phc_axi_rresp(rresp),
      .phc_axi_rlast(rlast),
      .phc_axi_rvalid(rvalid),
      .phc_axi_rready(1'b1),
      .phc_apb_psel(1'b0),
      .phc_apb_penable(1'b0),
      .phc_apb_pwrite(1'bx),
      .phc_apb_paddr({12{1'bx}}),
      .phc_apb_pwdata({32{1'bx}}),
      .phc_apb_pstrb({4{1'bx}}),
      .phc_apb_pprot({3{1'bx}}),
      .phc_apb_prdata(prdata),
      .phc_apb_pready(pready),
      .phc_apb_pslverr(pslverr),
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
      .phc_phy_wdata(phy_wdata),
      .phc_phy_wstrb(phy_wstrb),
      .phc_phy_rdata_valid(2'b00),
      .phc_phy_rdata({512{1'bx}}),
      .phc_dev_reset_n(dev_reset_n),
      .phc_temp_hot(1'b0),
      .phc_clk_req(clk_req),
      .phc_clk_point(clk_point),
      .phc_clk_ack(clk_ack),
      .phc_clk_ack_point(clk_ack_point)
  );

  // clock generator side of the clock-change handshake, one cycle per phase
  always @(posedge clk) begin
    if (clk_req === 1'b1) begin
      clk_ack <= 1'b1;
      clk_ack_point <= clk_point;
    end else if (clk_req === 1'b0) begin
      clk_ack <= 1'b0;
    end else begin
      clk_ack <= 1'bx;
    end
  end

  task automatic check(input int index, input string label, input logic [3:0] value);
    name[index] = label;
    if (^value === 1'bx) begin
      if (unknown_cycles[index] == 0) first_unknown[index] = cycle;
      unknown_cycles[index]++;
    end
  endtask

  task automatic check_outputs();
    check(0, "phc_axi_awready", {3'b000, awready});
    check(1, "phc_axi_wready", {3'b000, wready});
    check(2, "phc_axi_arready", {3'b000, arready});
    check(3, "phc_axi_bvalid", {3'b000, bvalid});
    check(4, "phc_axi_rvalid", {3'b000, rvalid});
    check(5, "phc_apb_pready", {3'b000, pready});
    check(6, "phc_apb_pslverr", {3'b000, pslverr});
    check(7, "phc_phy_row_valid[0]", {3'b000, row_valid[0]});
    check(8, "phc_phy_row_valid[1]", {3'b000, row_valid[1]});
    check(9, "phc_phy_row_type[3:0]", row_type[3:0]);
    check(10, "phc_phy_row_type[7:4]", row_type[7:4]);
    check(11, "phc_phy_col_valid[0]", {3'b000, col_valid[0]});
    check(12, "phc_phy_col_valid[1]", {3'b000, col_valid[1]});
    check(13, "phc_phy_col_type[1:0]", {2'b00, col_type[1:0]});
    check(14, "phc_phy_col_type[3:2]", {2'b00, col_type[3:2]});
    check(15, "phc_phy_wdata_valid[0]", {3'b000, wdata_valid[0]});
    check(16, "phc_phy_wdata_valid[1]", {3'b000, wdata_valid[1]});
    check(17, "phc_dev_reset_n", {3'b000, dev_reset_n});
    check(18, "phc_clk_req", {3'b000, clk_req});
    check(19, "phc_clk_point", {2'b00, clk_point});
  endtask

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PS / 2) clk = ~clk;
  end

  // reset, released a quarter cycle after edge 0
  initial begin
    rst_n = 1'b0;
    clk_ack = 1'b0;
    clk_ack_point = 2'd0;
    cycle = -RESET_CYCLES;
    foreach (unknown_cycles[i]) unknown_cycles[i] = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(CLOCK_PS / 4) rst_n = 1'b1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Every flop and RAM word starts X. The outputs are sampled at each falling edge from the second
  // rising edge of reset on.
  always @(negedge clk) begin
    if (cycle >= 2 - RESET_CYCLES) check_outputs();
  end

  // handshake trace
  always @(clk_req or clk_ack) begin
    $display("cycle %0d: phc_clk_req %b, phc_clk_point %b, phc_clk_ack %b", cycle, clk_req, clk_point,
             clk_ack);
  end

  initial begin
    failed = 0;
    wait (cycle == CHECK_CYCLES);
    @(negedge clk);
    #1;
    for (int i = 0; i < OUTPUTS; i++) begin
      if (unknown_cycles[i] == 0) begin
        $display("known    %0s", name[i]);
      end else begin
        $display("UNKNOWN  %0s in %0d cycles, first at cycle %0d", name[i], unknown_cycles[i],
                 first_unknown[i]);
        failed = failed + 1;
      end
    end
    if (failed != 0) begin
      $display("gate-x FAIL: %0d of %0d outputs unknown", failed, OUTPUTS);
      $fatal(1);
    end
    $display("gate-x PASS: %0d outputs known from cycle %0d of reset to cycle %0d after its release",
             OUTPUTS, 2 - RESET_CYCLES, CHECK_CYCLES);
    $finish;
  end

endmodule
