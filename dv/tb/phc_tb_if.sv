// both bus interfaces live in one file, and the classes drive them through virtual interfaces
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNDRIVEN */
interface phc_axi_if (
    input logic clk
);
  logic [  7:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  7:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  7:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  7:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface

interface phc_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on DECLFILENAME */
