`timescale 1ps / 1ps

module phc_dev_pair_check (
    input logic clk,
    input logic dev_reset_n,
    input logic [1:0] row_valid,
    input logic [7:0] row_type,
    input logic [29:0] row_addr
);
  import phc_dev_pkg::*;

  `include "phc_defs.vh"
  `include "phc_dev_names.svh"

  int cycle = 0;
  int unsigned commands_checked = 0;

  function automatic bit channel_wide(logic valid, logic [3:0] t);
    return valid === 1'b1 && (t == PHC_ROW_MRS || t == PHC_ROW_PDE || t == PHC_ROW_PDX ||
                              t == PHC_ROW_SRE || t == PHC_ROW_SRX);
  endfunction

  function automatic string command_text(logic valid, logic [3:0] t, logic [14:0] addr);
    if (valid !== 1'b1) return "no row command";
    if (t == PHC_ROW_MRS) return $sformatf("MRS %h", addr);
    return row_name(t);
  endfunction

  // MRS, PDE, PDX, SRE and SRX on both pseudo-channels in one cycle, MRS with one address
  always @(posedge clk) begin
    bit wide0;
    bit wide1;
    bit same;
    cycle++;
    wide0 = channel_wide(row_valid[0], row_type[3:0]);
    wide1 = channel_wide(row_valid[1], row_type[7:4]);
    if (dev_reset_n === 1'b1 && (wide0 || wide1)) begin
      commands_checked++;
      same = wide0 && wide1 && row_type[3:0] == row_type[7:4] &&
          (row_type[3:0] != PHC_ROW_MRS || row_addr[14:0] == row_addr[29:15]);
      if (!same)
        report_error("both pseudo-channels", $sformatf(
                     "cycle %0d: pc0 %s, pc1 %s",
                     cycle,
                     command_text(
                         row_valid[0], row_type[3:0], row_addr[14:0]
                     ),
                     command_text(
                         row_valid[1], row_type[7:4], row_addr[29:15]
                     )
                     ));
    end
  end

endmodule
