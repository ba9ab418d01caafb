module phc_rrp_arb #(
    parameter integer N = 128
) (
    clk,
    rst_n,
    phc_rrp_arb_req,
    phc_rrp_arb_enable,
    phc_rrp_arb_grant,
    phc_rrp_arb_any
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] phc_rrp_arb_req;
  input wire phc_rrp_arb_enable;
  output wire [N-1:0] phc_rrp_arb_grant;
  output wire phc_rrp_arb_any;

  // inclusive prefix or, log depth
  function [2*N-1:0] prefix_or;
    input [2*N-1:0] value;
    integer shift;
    begin
      prefix_or = value;
      for (shift = 1; shift < 2 * N; shift = shift * 2) begin
        prefix_or = prefix_or | (prefix_or << shift);
      end
    end
  endfunction

  reg [N-1:0] phc_rrp_arb_mask_q;

  // the masked requests sit below the full set in one double-width vector, so a single first-one
  // search gives round-robin order without a wide select on the masked result.
  wire [2*N-1:0] phc_rrp_arb_prefix = prefix_or(
      {phc_rrp_arb_req, phc_rrp_arb_req & phc_rrp_arb_mask_q}
  );
  wire [2*N-1:0] phc_rrp_arb_first = phc_rrp_arb_prefix & ~(phc_rrp_arb_prefix << 1);
  wire [  N-1:0] phc_rrp_arb_winner_prefix = phc_rrp_arb_prefix[N-1] ? phc_rrp_arb_prefix[N-1:0] :
      phc_rrp_arb_prefix[2*N-1:N];

  assign phc_rrp_arb_any = phc_rrp_arb_enable && phc_rrp_arb_prefix[2*N-1];
  assign phc_rrp_arb_grant = (phc_rrp_arb_first[2*N-1:N] | phc_rrp_arb_first[N-1:0]) &
      {N{phc_rrp_arb_enable}};

  // round-robin mask: entries above the last winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_rrp_arb_mask_q <= {N{1'b0}};
    end else if (phc_rrp_arb_any) begin
      phc_rrp_arb_mask_q <= phc_rrp_arb_winner_prefix << 1;
    end
  end

endmodule
