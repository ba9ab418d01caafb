module phc_rst_sync (
    clk,
    phc_rst_n_in,
    phc_rst_n_out,
    phc_rst_live
);

  input wire clk;
  input wire phc_rst_n_in;
  output wire phc_rst_n_out;
  output wire phc_rst_live;

  reg phc_rst_meta_q;
  reg phc_rst_out_q;
  reg phc_rst_live_q;

  // assert asynchronously, release on the second edge
  // live is a copy of the released reset for logic that needs it as data, so the reset tree stays
  // off data paths. keep stops synthesis merging it back into the flop that drives the tree.
  (* keep *)
  always @(posedge clk or negedge phc_rst_n_in) begin
    if (!phc_rst_n_in) begin
      phc_rst_meta_q <= 1'b0;
      phc_rst_out_q  <= 1'b0;
      phc_rst_live_q <= 1'b0;
    end else begin
      phc_rst_meta_q <= 1'b1;
      phc_rst_out_q  <= phc_rst_meta_q;
      phc_rst_live_q <= phc_rst_meta_q;
    end
  end

  assign phc_rst_n_out = phc_rst_out_q;
  assign phc_rst_live  = phc_rst_live_q;

endmodule
