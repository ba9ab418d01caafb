module phc_fe_wr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] phc_axi_awid,
    input logic [31:0] phc_axi_awaddr,
    input logic [ 7:0] phc_axi_awlen,
    input logic        phc_axi_awvalid,
    input logic        phc_axi_awready,
    input logic        phc_axi_wvalid,
    input logic        phc_axi_wready,
    input logic [ 7:0] phc_axi_bid,
    input logic [ 1:0] phc_axi_bresp,
    input logic        phc_axi_bvalid,
    input logic        phc_axi_bready
);

  localparam integer B_DEPTH = 16;

  typedef struct packed {
    logic [7:0] id;
    logic err;
    logic [8:0] beats;
    logic [1:0] since;
  } burst_t;

  // accepted bursts in aw order, with the w beats still to come and the cycles since the last one
  burst_t phc_chk_burst_q[$];
  logic phc_chk_w_found;
  logic phc_chk_head_due;
  logic phc_chk_head_match;

  wire phc_chk_aw = phc_axi_awvalid && phc_axi_awready;
  wire phc_chk_w = phc_axi_wvalid && phc_axi_wready;
  wire phc_chk_b = phc_axi_bvalid && phc_axi_bready;

  always_comb begin
    phc_chk_w_found = 1'b0;
    foreach (phc_chk_burst_q[g]) begin
      if (phc_chk_burst_q[g].beats != '0) phc_chk_w_found = 1'b1;
    end
    phc_chk_head_due = (phc_chk_burst_q.size() != 0) && (phc_chk_burst_q[0].beats == '0) &&
        (phc_chk_burst_q[0].since == 2'd2);
    phc_chk_head_match = (phc_chk_burst_q.size() != 0) && (phc_axi_bid == phc_chk_burst_q[0].id) &&
        (phc_axi_bresp == (phc_chk_burst_q[0].err ? 2'd3 : 2'd0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_burst_q.delete();
    end else begin
      logic taken;
      taken = 1'b0;
      foreach (phc_chk_burst_q[g]) begin
        if (phc_chk_w && !taken && (phc_chk_burst_q[g].beats != '0)) begin
          phc_chk_burst_q[g].beats = phc_chk_burst_q[g].beats - 1'b1;
          taken = 1'b1;
          phc_chk_burst_q[g].since = 2'd0;
        end
        if (phc_chk_burst_q[g].beats == '0 && phc_chk_burst_q[g].since != 2'd2) begin
          phc_chk_burst_q[g].since = phc_chk_burst_q[g].since + 2'd1;
        end
      end
      if (phc_chk_b && (phc_chk_burst_q.size() != 0)) void'(phc_chk_burst_q.pop_front());
      if (phc_chk_aw) begin
        phc_chk_burst_q.push_back('{
            id: phc_axi_awid,
            err: |phc_axi_awaddr[31:30],
            beats: {1'b0, phc_axi_awlen} + 9'd1,
            since: 2'd0
        });
      end
    end
  end

  // b responses in aw order, one per aw, offered two cycles after the last w beat
  a_fe_b_order :
  assert property (@(posedge clk) disable iff (!rst_n) phc_axi_bvalid |-> phc_chk_head_match);
  a_fe_b_due :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_head_due |-> phc_axi_bvalid);
  a_fe_b_early :
  assert property (@(posedge clk) disable iff (!rst_n) phc_axi_bvalid |-> phc_chk_head_due);
  a_fe_w_order :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_w |-> phc_chk_w_found);
  a_fe_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_burst_q.size() <= B_DEPTH);

endmodule

bind phc_fe_wr phc_fe_wr_chk u_phc_fe_wr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phc_axi_awid(phc_axi_awid),
    .phc_axi_awaddr(phc_axi_awaddr),
    .phc_axi_awlen(phc_axi_awlen),
    .phc_axi_awvalid(phc_axi_awvalid),
    .phc_axi_awready(phc_axi_awready),
    .phc_axi_wvalid(phc_axi_wvalid),
    .phc_axi_wready(phc_axi_wready),
    .phc_axi_bid(phc_axi_bid),
    .phc_axi_bresp(phc_axi_bresp),
    .phc_axi_bvalid(phc_axi_bvalid),
    .phc_axi_bready(phc_axi_bready)
);
