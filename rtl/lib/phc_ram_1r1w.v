module phc_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer MASK_W = 1,
    parameter integer ADDR_W = 6
) (
    clk,
    phc_ram_we,
    phc_ram_waddr,
    phc_ram_wdata,
    phc_ram_wmask,
    phc_ram_re,
    phc_ram_raddr,
    phc_ram_rdata
);

  input wire clk;
  input wire phc_ram_we;
  input wire [ADDR_W-1:0] phc_ram_waddr;
  input wire [WIDTH-1:0] phc_ram_wdata;
  input wire [MASK_W-1:0] phc_ram_wmask;
  input wire phc_ram_re;
  input wire [ADDR_W-1:0] phc_ram_raddr;
  output wire [WIDTH-1:0] phc_ram_rdata;

  localparam integer GROUP_W = WIDTH / MASK_W;

  reg [WIDTH-1:0] phc_ram_mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] phc_ram_rdata_q;

  // masked write
  genvar g;
  generate
    for (g = 0; g < MASK_W; g = g + 1) begin : gen_group
      always @(posedge clk) begin
        if (phc_ram_we && phc_ram_wmask[g]) begin
          phc_ram_mem_q[phc_ram_waddr][g*GROUP_W+:GROUP_W] <= phc_ram_wdata[g*GROUP_W+:GROUP_W];
        end
      end
    end
  endgenerate

  // registered read, old data on a same-address write
  always @(posedge clk) begin
    if (phc_ram_re) begin
      phc_ram_rdata_q <= phc_ram_mem_q[phc_ram_raddr];
    end
  end

  assign phc_ram_rdata = phc_ram_rdata_q;

endmodule
