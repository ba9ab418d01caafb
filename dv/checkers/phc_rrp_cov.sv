module phc_rrp_cov (
    input logic clk,
    input logic rst_n,
    input logic [1:0] phc_rrp_irf_ready,
    input logic [1:0] phc_rrp_orphan_pulse,
    input logic phc_rrp_room,
    input logic phc_axi_rready
);

  // issued-read fifo full, orphan beats and the output queue held by RREADY
  covergroup cg_rrp_event with function sample (int kind);
    cp_kind: coverpoint kind {
      bins irf_full_pc0 = {0};
      bins irf_full_pc1 = {1};
      bins orphan_pc0 = {2};
      bins orphan_pc1 = {3};
      bins output_full_rready_low = {4};
    }
  endgroup

  cg_rrp_event cov_rrp_event = new;

  logic [1:0] irf_ready_q;
  logic room_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irf_ready_q <= 2'b00;
      room_q <= 1'b1;
    end else begin
      irf_ready_q <= phc_rrp_irf_ready;
      room_q <= phc_rrp_room;
      for (int pc = 0; pc < 2; pc++) begin
        if (!phc_rrp_irf_ready[pc] && irf_ready_q[pc]) cov_rrp_event.sample(pc);
        if (phc_rrp_orphan_pulse[pc]) cov_rrp_event.sample(2 + pc);
      end
      if (!phc_rrp_room && room_q && !phc_axi_rready) cov_rrp_event.sample(4);
    end
  end

endmodule

bind phc_rrp phc_rrp_cov u_phc_rrp_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .phc_rrp_irf_ready   (phc_rrp_irf_ready),
    .phc_rrp_orphan_pulse(phc_rrp_orphan_pulse),
    .phc_rrp_room        (phc_rrp_room),
    .phc_axi_rready      (phc_axi_rready)
);
