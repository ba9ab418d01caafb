module phc_sync #(
    parameter integer WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    clk,
    rst_n,
    phc_sync_in,
    phc_sync_out
);

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] phc_sync_in;
  output wire [WIDTH-1:0] phc_sync_out;

  reg [WIDTH-1:0] phc_sync_meta_q;
  reg [WIDTH-1:0] phc_sync_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_sync_meta_q <= RESET_VALUE;
      phc_sync_out_q  <= RESET_VALUE;
    end else begin
      phc_sync_meta_q <= phc_sync_in;
      phc_sync_out_q  <= phc_sync_meta_q;
    end
  end

  assign phc_sync_out = phc_sync_out_q;

endmodule
