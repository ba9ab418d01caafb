module phc_btt_chain #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 2
) (
    clk,
    rst_n,
    phc_btt_chain_load,
    phc_btt_chain_shift,
    phc_btt_chain_value,
    phc_btt_chain_value_short,
    phc_btt_chain_ready_d
);

  input wire clk;
  input wire rst_n;
  input wire phc_btt_chain_load;
  input wire [DEPTH-1:1] phc_btt_chain_shift;
  input wire [WIDTH-1:0] phc_btt_chain_value;
  input wire phc_btt_chain_value_short;
  output wire [DEPTH-1:0] phc_btt_chain_ready_d;

  // stage 0 times the latest event, and each stage k takes over the running
  // count of stage k-1 when shifted
  reg  [WIDTH-1:0] phc_btt_chain_count_q    [0:DEPTH-1];
  wire [WIDTH-1:0] phc_btt_chain_count_next [0:DEPTH-1];
  wire [DEPTH-1:0] phc_btt_chain_ready_next;
  wire [DEPTH-1:0] phc_btt_chain_take;

  genvar k;
  generate
    for (k = 0; k < DEPTH; k = k + 1) begin : g_stage
      wire [WIDTH-1:0] phc_btt_chain_in_value;
      wire             phc_btt_chain_in_short;

      assign phc_btt_chain_count_next[k] = (|phc_btt_chain_count_q[k][WIDTH-1:1]) ?
          phc_btt_chain_count_q[k] - {{(WIDTH - 1) {1'b0}}, 1'b1} : phc_btt_chain_count_q[k];
      assign phc_btt_chain_ready_next[k] = ~|phc_btt_chain_count_q[k][WIDTH-1:2];

      if (k == 0) begin : g_head
        assign phc_btt_chain_take[k]  = phc_btt_chain_load;
        assign phc_btt_chain_in_value = phc_btt_chain_value;
        assign phc_btt_chain_in_short = phc_btt_chain_value_short;
      end else begin : g_tail
        assign phc_btt_chain_take[k]  = phc_btt_chain_shift[k];
        assign phc_btt_chain_in_value = phc_btt_chain_count_next[k-1];
        assign phc_btt_chain_in_short = phc_btt_chain_ready_next[k-1];
      end

      assign phc_btt_chain_ready_d[k] = phc_btt_chain_take[k] ? phc_btt_chain_in_short :
          phc_btt_chain_ready_next[k];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phc_btt_chain_count_q[k] <= {WIDTH{1'b0}};
        end else if (phc_btt_chain_take[k]) begin
          phc_btt_chain_count_q[k] <= phc_btt_chain_in_value;
        end else begin
          phc_btt_chain_count_q[k] <= phc_btt_chain_count_next[k];
        end
      end
    end
  endgenerate

endmodule
