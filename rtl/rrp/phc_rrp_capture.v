module phc_rrp_capture (
    clk,
    rst_n,
    phc_sch_irf_push,
    phc_sch_irf_slot,
    phc_phy_rdata_valid,
    phc_phy_rdata,
    phc_rrp_irf_ready,
    phc_rrp_irf_one_free,
    phc_rrp_irf_empty,
    phc_rrp_orphan_pulse,
    phc_rrp_wr_en,
    phc_rrp_wr_slot,
    phc_rrp_wr_data,
    phc_rrp_wr_mask,
    phc_rrp_done_valid,
    phc_rrp_done_slot
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // write mask lanes of the reorder buffer, a multiple of the beats of a unit
  parameter integer MASK_W = PHC_UNIT_BEATS;

  input wire clk;
  input wire rst_n;
  input wire phc_sch_irf_push;
  input wire [PHC_RSLOT_W-1:0] phc_sch_irf_slot;
  input wire phc_phy_rdata_valid;
  input wire [PHC_PHY_DATA_W-1:0] phc_phy_rdata;
  output wire phc_rrp_irf_ready;
  output wire phc_rrp_irf_one_free;
  output wire phc_rrp_irf_empty;
  output wire phc_rrp_orphan_pulse;
  output wire phc_rrp_wr_en;
  output wire [PHC_RSLOT_W-1:0] phc_rrp_wr_slot;
  output wire [PHC_AXI_DATA_W-1:0] phc_rrp_wr_data;
  output wire [MASK_W-1:0] phc_rrp_wr_mask;
  output wire phc_rrp_done_valid;
  output wire [PHC_RSLOT_W-1:0] phc_rrp_done_slot;

  localparam integer IRF_PTR_W = $clog2(PHC_IRF_DEPTH);
  // a read is pushed from the bus, a cycle after the pick that saw ready, so ready leaves room for
  // one more push in flight, and one_free lets the scheduler take the last entry when none is
  localparam [IRF_PTR_W:0] IRF_LAST = PHC_IRF_DEPTH[IRF_PTR_W:0] - 1'b1;
  localparam integer BEAT_LANES = MASK_W / PHC_UNIT_BEATS;

  reg phc_rrp_beat_valid_s0_q;
  reg [PHC_PHY_DATA_W-1:0] phc_rrp_beat_data_s0_q;
  reg phc_rrp_beat_odd_q;
  reg phc_rrp_irf_ready_q;
  reg phc_rrp_irf_one_free_q;
  reg phc_rrp_irf_empty_q;
  reg phc_rrp_orphan_q;
  reg [MASK_W-1:0] phc_rrp_wr_mask_q;

  wire [PHC_RSLOT_W-1:0] phc_rrp_irf_head;
  wire phc_rrp_irf_fifo_empty;
  wire phc_rrp_irf_fifo_full;
  wire [IRF_PTR_W:0] phc_rrp_irf_count;

  wire phc_rrp_beat_take = phc_rrp_beat_valid_s0_q && !phc_rrp_irf_fifo_empty;
  wire phc_rrp_irf_pop = phc_rrp_beat_take && phc_rrp_beat_odd_q;
  wire phc_rrp_irf_push_ok = phc_sch_irf_push && !phc_rrp_irf_fifo_full;
  wire [IRF_PTR_W:0] phc_rrp_irf_count_d = phc_rrp_irf_count +
      {{IRF_PTR_W{1'b0}}, phc_rrp_irf_push_ok} - {{IRF_PTR_W{1'b0}}, phc_rrp_irf_pop};

  // issued-read fifo
  phc_fifo #(
      .WIDTH(PHC_RSLOT_W),
      .DEPTH(PHC_IRF_DEPTH),
      .PTR_W(IRF_PTR_W)
  ) u_irf (
      .clk               (clk),
      .rst_n             (rst_n),
      .phc_fifo_push     (phc_sch_irf_push),
      .phc_fifo_push_data(phc_sch_irf_slot),
      .phc_fifo_pop      (phc_rrp_irf_pop),
      .phc_fifo_head     (phc_rrp_irf_head),
      .phc_fifo_empty    (phc_rrp_irf_fifo_empty),
      .phc_fifo_full     (phc_rrp_irf_fifo_full),
      .phc_fifo_count    (phc_rrp_irf_count)
  );

  // beat capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_rrp_beat_valid_s0_q <= 1'b0;
    end else begin
      phc_rrp_beat_valid_s0_q <= phc_phy_rdata_valid;
    end
  end

  always @(posedge clk) begin
    if (phc_phy_rdata_valid) begin
      phc_rrp_beat_data_s0_q <= phc_phy_rdata;
    end
  end

  // beat parity, status flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_rrp_beat_odd_q  <= 1'b0;
      phc_rrp_irf_ready_q <= 1'b0;
      phc_rrp_irf_one_free_q <= 1'b0;
      phc_rrp_irf_empty_q <= 1'b1;
      phc_rrp_orphan_q    <= 1'b0;
    end else begin
      if (phc_rrp_beat_take) begin
        phc_rrp_beat_odd_q <= !phc_rrp_beat_odd_q;
      end
      phc_rrp_irf_ready_q <= phc_rrp_irf_count_d < IRF_LAST;
      phc_rrp_irf_one_free_q <= phc_rrp_irf_count_d == IRF_LAST;
      phc_rrp_irf_empty_q <= (phc_rrp_irf_count_d == {(IRF_PTR_W + 1) {1'b0}});
      phc_rrp_orphan_q    <= phc_rrp_beat_valid_s0_q && phc_rrp_irf_fifo_empty;
    end
  end

  // Each mask lane has its own copy of the beat parity, so that no flop drives the mask pins of the whole
  // reorder buffer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_rrp_wr_mask_q <= {{(MASK_W - BEAT_LANES) {1'b0}}, {BEAT_LANES{1'b1}}};
    end else if (phc_rrp_beat_take) begin
      phc_rrp_wr_mask_q <= ~phc_rrp_wr_mask_q;
    end
  end

  assign phc_rrp_irf_ready = phc_rrp_irf_ready_q;
  assign phc_rrp_irf_one_free = phc_rrp_irf_one_free_q;
  assign phc_rrp_irf_empty = phc_rrp_irf_empty_q;
  assign phc_rrp_orphan_pulse = phc_rrp_orphan_q;

  // reorder buffer write, beat 0 low half
  assign phc_rrp_wr_en = phc_rrp_beat_take;
  assign phc_rrp_wr_slot = phc_rrp_irf_head;
  assign phc_rrp_wr_data = {phc_rrp_beat_data_s0_q, phc_rrp_beat_data_s0_q};
  assign phc_rrp_wr_mask = phc_rrp_wr_mask_q;

  assign phc_rrp_done_valid = phc_rrp_irf_pop;
  assign phc_rrp_done_slot = phc_rrp_irf_head;

endmodule
