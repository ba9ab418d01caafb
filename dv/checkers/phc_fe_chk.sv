module phc_fe_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        phc_axi_awvalid,
    input logic        phc_axi_awready,
    input logic [ 7:0] phc_axi_awlen,
    input logic        phc_axi_wvalid,
    input logic        phc_axi_wready,
    input logic [ 7:0] phc_axi_bid,
    input logic [ 1:0] phc_axi_bresp,
    input logic        phc_axi_bvalid,
    input logic        phc_axi_bready,
    input logic        phc_axi_arready,
    input logic        phc_fpu_fe_enable,
    input logic        phc_fe_quiet,
    input logic [ 1:0] phc_fe_rq_valid,
    input logic [11:0] phc_fe_rq_slot,
    input logic [ 1:0] phc_fe_wq_valid,
    input logic [ 9:0] phc_fe_wq_slot,
    input logic [ 1:0] phc_sch_wdb_rd_en,
    input logic [ 9:0] phc_sch_wdb_rd_slot,
    input logic        phc_fe_alloc_valid,
    input logic        phc_fe_alloc_pc,
    input logic [ 5:0] phc_fe_alloc_slot,
    input logic        phc_fe_alloc_err,
    input logic        phc_rrp_free_valid,
    input logic        phc_rrp_free_pc,
    input logic [ 5:0] phc_rrp_free_slot,
    input logic [ 2:0] phc_fifo_push,
    input logic [ 2:0] phc_fifo_full,
    input logic [ 2:0] phc_fifo_pop,
    input logic [ 2:0] phc_fifo_empty,
    input logic [ 3:0] phc_slot_take,
    input logic [ 3:0] phc_slot_avail
);

  logic [31:0] phc_chk_owed_q;
  logic [127:0] phc_chk_rob_used_q;
  logic [63:0] phc_chk_wdb_used_q;
  logic [6:0] phc_chk_rq_index;
  logic [5:0] phc_chk_wq_index;

  wire phc_chk_aw_accept = phc_axi_awvalid && phc_axi_awready;
  wire phc_chk_w_accept = phc_axi_wvalid && phc_axi_wready;
  wire [6:0] phc_chk_alloc_index = {phc_fe_alloc_pc, phc_fe_alloc_slot};
  wire [6:0] phc_chk_free_index = {phc_rrp_free_pc, phc_rrp_free_slot};

  always_comb begin
    phc_chk_rq_index = phc_fe_rq_valid[1] ? {1'b1, phc_fe_rq_slot[11:6]} :
        {1'b0, phc_fe_rq_slot[5:0]};
    phc_chk_wq_index = phc_fe_wq_valid[1] ? {1'b1, phc_fe_wq_slot[9:5]} :
        {1'b0, phc_fe_wq_slot[4:0]};
  end

  // owed w beats and slot ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_chk_owed_q <= '0;
      phc_chk_rob_used_q <= '0;
      phc_chk_wdb_used_q <= '0;
    end else begin
      phc_chk_owed_q <= phc_chk_owed_q + (phc_chk_aw_accept ? 32'(phc_axi_awlen) + 32'd1 : 32'd0) -
          (phc_chk_w_accept ? 32'd1 : 32'd0);
      if (phc_rrp_free_valid) phc_chk_rob_used_q[phc_chk_free_index] <= 1'b0;
      if (phc_fe_alloc_valid) phc_chk_rob_used_q[phc_chk_alloc_index] <= 1'b1;
      for (int p = 0; p < 2; p++) begin
        if (phc_sch_wdb_rd_en[p]) phc_chk_wdb_used_q[{p[0], phc_sch_wdb_rd_slot[p*5+:5]}] <= 1'b0;
      end
      if (|phc_fe_wq_valid) phc_chk_wdb_used_q[phc_chk_wq_index] <= 1'b1;
    end
  end

  // b channel held until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_axi_bvalid && !phc_axi_bready |=> phc_axi_bvalid && $stable(
      phc_axi_bid
  ) && $stable(
      phc_axi_bresp
  ));

  // aw, ar and b fifos
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(phc_fifo_push & phc_fifo_full)));
  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(phc_fifo_pop & phc_fifo_empty)));

  // w only against an accepted aw
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_w_accept |-> phc_chk_owed_q != 0);

  // slot allocation
  a_take_avail :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(phc_slot_take & ~phc_slot_avail)));
  a_rob_slot_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fe_alloc_valid |-> !phc_chk_rob_used_q[phc_chk_alloc_index]);
  a_rq_slot_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      |phc_fe_rq_valid |-> phc_chk_rob_used_q[phc_chk_rq_index]);
  a_wdb_slot_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      |phc_fe_wq_valid |-> !phc_chk_wdb_used_q[phc_chk_wq_index]);

  // unit emission
  a_one_read_unit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(phc_fe_rq_valid));
  a_one_write_unit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(phc_fe_wq_valid));
  a_alloc_err_unqueued :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fe_alloc_valid && phc_fe_alloc_err |=> !(|phc_fe_rq_valid));

  // freeze
  a_frozen_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      !phc_fpu_fe_enable |-> !phc_axi_awready && !phc_axi_wready && !phc_axi_arready);
  a_quiet_no_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fe_quiet |-> !(|phc_fe_rq_valid) && !(|phc_fe_wq_valid) && !phc_fe_alloc_valid);
  a_quiet_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      phc_fe_quiet && !phc_fpu_fe_enable |=> phc_fe_quiet);

endmodule

bind phc_fe phc_fe_chk u_phc_fe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phc_axi_awvalid(phc_axi_awvalid),
    .phc_axi_awready(phc_axi_awready),
    .phc_axi_awlen(phc_axi_awlen),
    .phc_axi_wvalid(phc_axi_wvalid),
    .phc_axi_wready(phc_axi_wready),
    .phc_axi_bid(phc_axi_bid),
    .phc_axi_bresp(phc_axi_bresp),
    .phc_axi_bvalid(phc_axi_bvalid),
    .phc_axi_bready(phc_axi_bready),
    .phc_axi_arready(phc_axi_arready),
    .phc_fpu_fe_enable(phc_fpu_fe_enable),
    .phc_fe_quiet(phc_fe_quiet),
    .phc_fe_rq_valid(phc_fe_rq_valid),
    .phc_fe_rq_slot(phc_fe_rq_slot),
    .phc_fe_wq_valid(phc_fe_wq_valid),
    .phc_fe_wq_slot(phc_fe_wq_slot),
    .phc_sch_wdb_rd_en(phc_sch_wdb_rd_en),
    .phc_sch_wdb_rd_slot(phc_sch_wdb_rd_slot),
    .phc_fe_alloc_valid(phc_fe_alloc_valid),
    .phc_fe_alloc_pc(phc_fe_alloc_pc),
    .phc_fe_alloc_slot(phc_fe_alloc_slot),
    .phc_fe_alloc_err(phc_fe_alloc_err),
    .phc_rrp_free_valid(phc_rrp_free_valid),
    .phc_rrp_free_pc(phc_rrp_free_pc),
    .phc_rrp_free_slot(phc_rrp_free_slot),
    .phc_fifo_push({
      u_wr.u_b_fifo.phc_fifo_push,
      u_rd.u_burst.u_fifo.phc_fifo_push,
      u_wr.u_burst.u_fifo.phc_fifo_push
    }),
    .phc_fifo_full({
      u_wr.u_b_fifo.phc_fifo_full,
      u_rd.u_burst.u_fifo.phc_fifo_full,
      u_wr.u_burst.u_fifo.phc_fifo_full
    }),
    .phc_fifo_pop({
      u_wr.u_b_fifo.phc_fifo_pop, u_rd.u_burst.u_fifo.phc_fifo_pop, u_wr.u_burst.u_fifo.phc_fifo_pop
    }),
    .phc_fifo_empty({
      u_wr.u_b_fifo.phc_fifo_empty,
      u_rd.u_burst.u_fifo.phc_fifo_empty,
      u_wr.u_burst.u_fifo.phc_fifo_empty
    }),
    .phc_slot_take({
      u_rd.gen_pc[1].u_slots.phc_fe_slot_take,
      u_rd.gen_pc[0].u_slots.phc_fe_slot_take,
      u_wr.gen_pc[1].u_slots.phc_fe_slot_take,
      u_wr.gen_pc[0].u_slots.phc_fe_slot_take
    }),
    .phc_slot_avail({
      u_rd.gen_pc[1].u_slots.phc_fe_slot_avail,
      u_rd.gen_pc[0].u_slots.phc_fe_slot_avail,
      u_wr.gen_pc[1].u_slots.phc_fe_slot_avail,
      u_wr.gen_pc[0].u_slots.phc_fe_slot_avail
    })
);
