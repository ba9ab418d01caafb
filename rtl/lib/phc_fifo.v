module phc_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer PTR_W = 2
) (
    clk,
    rst_n,
    phc_fifo_push,
    phc_fifo_push_data,
    phc_fifo_pop,
    phc_fifo_head,
    phc_fifo_empty,
    phc_fifo_full,
    phc_fifo_count
);

  input wire clk;
  input wire rst_n;
  input wire phc_fifo_push;
  input wire [WIDTH-1:0] phc_fifo_push_data;
  input wire phc_fifo_pop;
  output wire [WIDTH-1:0] phc_fifo_head;
  output wire phc_fifo_empty;
  output wire phc_fifo_full;
  output wire [PTR_W:0] phc_fifo_count;

  reg [WIDTH-1:0] phc_fifo_mem_q[0:DEPTH-1];
  reg [PTR_W-1:0] phc_fifo_rd_ptr_q;
  reg [PTR_W-1:0] phc_fifo_wr_ptr_q;
  reg [PTR_W:0] phc_fifo_count_q;

  wire phc_fifo_do_push = phc_fifo_push && !phc_fifo_full;
  wire phc_fifo_do_pop = phc_fifo_pop && !phc_fifo_empty;

  assign phc_fifo_head  = phc_fifo_mem_q[phc_fifo_rd_ptr_q];
  assign phc_fifo_empty = (phc_fifo_count_q == {(PTR_W + 1) {1'b0}});
  assign phc_fifo_full  = (phc_fifo_count_q == DEPTH[PTR_W:0]);
  assign phc_fifo_count = phc_fifo_count_q;

  // storage
  always @(posedge clk) begin
    if (phc_fifo_do_push) begin
      phc_fifo_mem_q[phc_fifo_wr_ptr_q] <= phc_fifo_push_data;
    end
  end

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fifo_rd_ptr_q <= {PTR_W{1'b0}};
      phc_fifo_wr_ptr_q <= {PTR_W{1'b0}};
      phc_fifo_count_q  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (phc_fifo_do_push) begin
        phc_fifo_wr_ptr_q <= (phc_fifo_wr_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} :
            phc_fifo_wr_ptr_q + 1'b1;
      end
      if (phc_fifo_do_pop) begin
        phc_fifo_rd_ptr_q <= (phc_fifo_rd_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} :
            phc_fifo_rd_ptr_q + 1'b1;
      end
      case ({
        phc_fifo_do_push, phc_fifo_do_pop
      })
        2'b10:   phc_fifo_count_q <= phc_fifo_count_q + 1'b1;
        2'b01:   phc_fifo_count_q <= phc_fifo_count_q - 1'b1;
        default: phc_fifo_count_q <= phc_fifo_count_q;
      endcase
    end
  end

endmodule
