module phc_btt_timer #(
    parameter integer WIDTH = 8
) (
    clk,
    rst_n,
    phc_btt_timer_load,
    phc_btt_timer_value,
    phc_btt_timer_value_short,
    phc_btt_timer_ready_d
);

  input wire clk;
  input wire rst_n;
  input wire phc_btt_timer_load;
  input wire [WIDTH-1:0] phc_btt_timer_value;
  input wire phc_btt_timer_value_short;
  output wire phc_btt_timer_ready_d;

  // the count is t - k + 1 in the k-th cycle after the load and stops at 1, and a count of 3 or less
  // allows the dependent command on the bus in the cycle after next
  reg  [WIDTH-1:0] phc_btt_timer_count_q;
  wire [WIDTH-1:0] phc_btt_timer_count_d;
  wire [WIDTH-1:0] phc_btt_timer_count_next;
  wire             phc_btt_timer_ready_next;

  assign phc_btt_timer_count_next = (|phc_btt_timer_count_q[WIDTH-1:1]) ?
      phc_btt_timer_count_q - {{(WIDTH - 1) {1'b0}}, 1'b1} : phc_btt_timer_count_q;
  assign phc_btt_timer_ready_next = ~|phc_btt_timer_count_q[WIDTH-1:2];

  assign phc_btt_timer_count_d = phc_btt_timer_load ? phc_btt_timer_value :
      phc_btt_timer_count_next;
  assign phc_btt_timer_ready_d = phc_btt_timer_load ? phc_btt_timer_value_short :
      phc_btt_timer_ready_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_btt_timer_count_q <= {WIDTH{1'b0}};
    end else begin
      phc_btt_timer_count_q <= phc_btt_timer_count_d;
    end
  end

endmodule
