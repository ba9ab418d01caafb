module phc_btt_timer #(
    parameter integer WIDTH = 8
) (
    clk,
    rst_n,
    phc_btt_timer_load,
    phc_btt_timer_value,
    phc_btt_timer_value_one,
    phc_btt_timer_ready_d
);

  input wire clk;
  input wire rst_n;
  input wire phc_btt_timer_load;
  input wire [WIDTH-1:0] phc_btt_timer_value;
  input wire phc_btt_timer_value_one;
  output wire phc_btt_timer_ready_d;

  // a count of 0 or 1 means the dependent command may issue in this cycle
  reg  [WIDTH-1:0] phc_btt_timer_count_q;
  wire [WIDTH-1:0] phc_btt_timer_count_d;
  wire [WIDTH-1:0] phc_btt_timer_count_next;
  wire             phc_btt_timer_ready_next;

  assign phc_btt_timer_count_next = (|phc_btt_timer_count_q[WIDTH-1:1]) ?
      phc_btt_timer_count_q - {{(WIDTH - 1) {1'b0}}, 1'b1} : phc_btt_timer_count_q;
  assign phc_btt_timer_ready_next = ~|phc_btt_timer_count_q[WIDTH-1:2] &
      ~(phc_btt_timer_count_q[1] & phc_btt_timer_count_q[0]);

  assign phc_btt_timer_count_d = phc_btt_timer_load ? phc_btt_timer_value :
      phc_btt_timer_count_next;
  assign phc_btt_timer_ready_d = phc_btt_timer_load ? phc_btt_timer_value_one :
      phc_btt_timer_ready_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_btt_timer_count_q <= {WIDTH{1'b0}};
    end else begin
      phc_btt_timer_count_q <= phc_btt_timer_count_d;
    end
  end

endmodule
