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
  localparam integer FLOP_BITS = 4096;
  localparam integer MACRO_WORDS = 64;
  localparam integer MACRO_BITS = 64;
  localparam integer MACRO_ADDR_W = 6;
  localparam integer ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam integer COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam integer PAD_W = COLS * MACRO_BITS;
  localparam integer ADDR_PAD_W = ((ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W) + 1;
  localparam integer ROW_W = ADDR_PAD_W - MACRO_ADDR_W;

  genvar g;
  genvar r;
  genvar c;
  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : gen_flops
      reg [WIDTH-1:0] phc_ram_mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] phc_ram_rdata_q;

      for (g = 0; g < MASK_W; g = g + 1) begin : gen_group
        always @(posedge clk) begin
          if (phc_ram_we && phc_ram_wmask[g]) begin
            phc_ram_mem_q[phc_ram_waddr][g*GROUP_W+:GROUP_W] <= phc_ram_wdata[g*GROUP_W+:GROUP_W];
          end
        end
      end

      always @(posedge clk) begin
        if (phc_ram_re) begin
          phc_ram_rdata_q <= phc_ram_mem_q[phc_ram_raddr];
        end
      end

      assign phc_ram_rdata = phc_ram_rdata_q;
    end else begin : gen_macros
      wire [ADDR_PAD_W-1:0] phc_ram_waddr_pad = {{(ADDR_PAD_W - ADDR_W) {1'b0}}, phc_ram_waddr};
      wire [ADDR_PAD_W-1:0] phc_ram_raddr_pad = {{(ADDR_PAD_W - ADDR_W) {1'b0}}, phc_ram_raddr};
      wire [ROW_W-1:0] phc_ram_wrow = phc_ram_waddr_pad[ADDR_PAD_W-1:MACRO_ADDR_W];
      wire [ROW_W-1:0] phc_ram_rrow = phc_ram_raddr_pad[ADDR_PAD_W-1:MACRO_ADDR_W];
      wire [PAD_W-1:0] phc_ram_wdata_pad;
      wire [PAD_W-1:0] phc_ram_wbits;
      wire [PAD_W*ROWS-1:0] phc_ram_tile_rdata;
      reg [ROW_W-1:0] phc_ram_rrow_q;
      /* verilator lint_off UNUSEDSIGNAL */
      // pad bits of the last macro column are never returned
      reg [PAD_W-1:0] phc_ram_rdata_mux;
      /* verilator lint_on UNUSEDSIGNAL */

      // bit mask from the group mask
      for (g = 0; g < PAD_W; g = g + 1) begin : gen_bit
        if (g < WIDTH) begin : gen_used
          assign phc_ram_wdata_pad[g] = phc_ram_wdata[g];
          assign phc_ram_wbits[g] = phc_ram_wmask[g/GROUP_W];
        end else begin : gen_pad
          assign phc_ram_wdata_pad[g] = 1'b0;
          assign phc_ram_wbits[g] = 1'b0;
        end
      end

      for (r = 0; r < ROWS; r = r + 1) begin : gen_row
        wire phc_ram_row_we = phc_ram_we && (phc_ram_wrow == r[ROW_W-1:0]);
        wire phc_ram_row_re = phc_ram_re && (phc_ram_rrow == r[ROW_W-1:0]);

        for (c = 0; c < COLS; c = c + 1) begin : gen_col
          fakeregfile_64x64 u_macro (
              .wclk(clk),
              .wen_in(phc_ram_row_we),
              .waddr_in(phc_ram_waddr_pad[MACRO_ADDR_W-1:0]),
              .wdata_in(phc_ram_wdata_pad[c*MACRO_BITS+:MACRO_BITS]),
              .wmask_in(phc_ram_wbits[c*MACRO_BITS+:MACRO_BITS]),
              .rclk(clk),
              .ren_in(phc_ram_row_re),
              .raddr_in(phc_ram_raddr_pad[MACRO_ADDR_W-1:0]),
              .rdata_out(phc_ram_tile_rdata[r*PAD_W+c*MACRO_BITS+:MACRO_BITS])
          );
        end
      end

      // row select follows the read by one cycle
      always @(posedge clk) begin
        if (phc_ram_re) begin
          phc_ram_rrow_q <= phc_ram_rrow;
        end
      end

      integer row;
      always @(*) begin
        phc_ram_rdata_mux = {PAD_W{1'b0}};
        for (row = 0; row < ROWS; row = row + 1) begin
          if (phc_ram_rrow_q == row[ROW_W-1:0]) begin
            phc_ram_rdata_mux = phc_ram_tile_rdata[row*PAD_W+:PAD_W];
          end
        end
      end

      assign phc_ram_rdata = phc_ram_rdata_mux[WIDTH-1:0];
    end
  endgenerate

endmodule
