`timescale 1ps / 1ps

module phc_phy_trace (
    input logic clk,
    input logic [1:0] row_valid,
    input logic [7:0] row_type,
    input logic [3:0] row_bg,
    input logic [3:0] row_ba,
    input logic [29:0] row_addr,
    input logic [1:0] col_valid,
    input logic [3:0] col_type,
    input logic [3:0] col_bg,
    input logic [3:0] col_ba,
    input logic [7:0] col_addr,
    phc_axi_if axi
);
  `include "phc_defs.vh"
  `include "phc_dev_names.svh"

  int file;
  longint cycle;

  initial begin
    string path;
    cycle = 0;
    file = 0;
    if ($value$plusargs("PHY_TRACE=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "cannot open the PHY trace %s", path);
    end
  end

  function automatic logic [31:0] fold(logic [511:0] data);
    logic [31:0] folded = '0;
    for (int word = 0; word < 16; word++) folded ^= data[word*32+:32];
    return folded;
  endfunction

  // The cycle is counted as the testbench counts it, so the lines match the stamps of its messages.
  // The first edge is left out because the design flops take their reset only at that edge and
  // show their random start values there.
  always @(posedge clk) trace_step();

  task automatic trace_step();
    cycle++;
    if (file != 0 && cycle > 1) begin
      for (int pc = 0; pc < 2; pc++) begin
        if (row_valid[pc] === 1'b1)
          $fdisplay(
              file,
              "%0d pc%0d row %s bg %0d ba %0d addr %h",
              cycle,
              pc,
              row_name(
                  row_type[pc*4+:4]
              ),
              row_bg[pc*2+:2],
              row_ba[pc*2+:2],
              row_addr[pc*15+:15]
          );
        if (col_valid[pc] === 1'b1)
          $fdisplay(
              file,
              "%0d pc%0d col %s bg %0d ba %0d addr %h",
              cycle,
              pc,
              col_name(
                  col_type[pc*2+:2]
              ),
              col_bg[pc*2+:2],
              col_ba[pc*2+:2],
              col_addr[pc*4+:4]
          );
      end

      // axi handshakes
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1)
        $fdisplay(file, "%0d aw id %h addr %h len %0d", cycle, axi.awid, axi.awaddr, axi.awlen);
      if (axi.wvalid === 1'b1 && axi.wready === 1'b1)
        $fdisplay(file, "%0d w last %0d", cycle, axi.wlast);
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1)
        $fdisplay(file, "%0d ar id %h addr %h len %0d", cycle, axi.arid, axi.araddr, axi.arlen);
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1)
        $fdisplay(
            file,
            "%0d r id %h resp %0d last %0d data %h",
            cycle,
            axi.rid,
            axi.rresp,
            axi.rlast,
            fold(
                axi.rdata
            )
        );
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1)
        $fdisplay(file, "%0d b id %h resp %0d", cycle, axi.bid, axi.bresp);
    end
  endtask

  final if (file != 0) $fclose(file);

endmodule
