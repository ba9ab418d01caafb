module phc_fe_formal (
    input logic       clk,
    input logic       phc_frm_enable,
    input logic       phc_frm_hold,
    input logic [1:0] phc_frm_awid,
    input logic [1:0] phc_frm_awtop,
    input logic [2:0] phc_frm_awlow,
    input logic [7:0] phc_frm_awlen,
    input logic [2:0] phc_frm_awsize,
    input logic [1:0] phc_frm_awburst,
    input logic       phc_frm_awvalid,
    input logic       phc_frm_wvalid,
    input logic       phc_frm_bready,
    input logic [1:0] phc_frm_release,
    input logic [1:0] phc_frm_release_slot
);

  `include "phc_defs.vh"
  `include "phc_table.vh"

  localparam integer ID_W = 2;
  localparam integer B_DEPTH = 4;
  localparam integer GQ = B_DEPTH + 1;
  localparam integer LEN_MAX = 3;

  // reset in the first cycle only
  logic phc_frm_init_q = 1'b1;
  always_ff @(posedge clk) phc_frm_init_q <= 1'b0;
  wire rst_n = !phc_frm_init_q;

  // addresses vary in the error bits and the unit bits that pick the pseudo-channel
  wire [PHC_ADDR_W-1:0] phc_frm_awaddr = {phc_frm_awtop, 21'd0, phc_frm_awlow, 6'd0};

  logic phc_frm_awready;
  logic phc_frm_wready;
  logic [ID_W-1:0] phc_frm_bid;
  logic [1:0] phc_frm_bresp;
  logic phc_frm_bvalid;

  phc_fe_wr #(
      .ID_W    (ID_W),
      .DATA_W  (1),
      .STRB_W  (1),
      .WQ_DEPTH(2),
      .WSLOT_W (1),
      .B_DEPTH (B_DEPTH),
      .B_PTR_W (2)
  ) u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .phc_fe_wr_enable   (phc_frm_enable),
      .phc_fe_wr_hold     (phc_frm_hold),
      .phc_fe_wr_want     (),
      .phc_fe_wr_map_mode (1'b0),
      .phc_fe_wr_hash     ({PHC_C_HASH_W{1'b0}}),
      .phc_axi_awid       (phc_frm_awid),
      .phc_axi_awaddr     (phc_frm_awaddr),
      .phc_axi_awlen      (phc_frm_awlen),
      .phc_axi_awsize     (phc_frm_awsize),
      .phc_axi_awburst    (phc_frm_awburst),
      .phc_axi_awvalid    (phc_frm_awvalid),
      .phc_axi_awready    (phc_frm_awready),
      .phc_axi_wdata      (1'b0),
      .phc_axi_wstrb      (1'b1),
      .phc_axi_wvalid     (phc_frm_wvalid),
      .phc_axi_wready     (phc_frm_wready),
      .phc_axi_bid        (phc_frm_bid),
      .phc_axi_bresp      (phc_frm_bresp),
      .phc_axi_bvalid     (phc_frm_bvalid),
      .phc_axi_bready     (phc_frm_bready),
      .phc_fe_wq_valid    (),
      .phc_fe_wq_bg       (),
      .phc_fe_wq_ba       (),
      .phc_fe_wq_row      (),
      .phc_fe_wq_col      (),
      .phc_fe_wq_slot     (),
      .phc_sch_wdb_rd_en  (phc_frm_release),
      .phc_sch_wdb_rd_slot(phc_frm_release_slot),
      .phc_fe_wdb_rd_data (),
      .phc_fe_wdb_rd_strb (),
      .phc_fe_wr_decerr   (),
      .phc_fe_wr_busy     (),
      .phc_fe_wr_pending  ()
  );

  wire phc_frm_aw = phc_frm_awvalid && phc_frm_awready;
  wire phc_frm_w = phc_frm_wvalid && phc_frm_wready;
  wire phc_frm_b = phc_frm_bvalid && phc_frm_bready;

  // ghost queue of accepted bursts in aw order: id, error, w beats still to come, cycles since the
  // last w beat (saturating at two)
  logic [GQ-1:0][ID_W-1:0] phc_frm_gid_q;
  logic [GQ-1:0] phc_frm_gerr_q;
  logic [GQ-1:0][2:0] phc_frm_gbeats_q;
  logic [GQ-1:0][1:0] phc_frm_gsince_q;
  logic [2:0] phc_frm_gcount_q;

  // the w beat goes to the oldest burst with beats to come
  logic [GQ-1:0] phc_frm_wtake;
  logic phc_frm_wfound;
  always_comb begin
    phc_frm_wfound = 1'b0;
    for (int g = 0; g < GQ; g++) begin
      phc_frm_wtake[g] = phc_frm_w && !phc_frm_wfound && (g < phc_frm_gcount_q) &&
          (phc_frm_gbeats_q[g] != 3'd0);
      if ((g < phc_frm_gcount_q) && (phc_frm_gbeats_q[g] != 3'd0)) phc_frm_wfound = 1'b1;
    end
  end

  wire [2:0] phc_frm_gcount_pop = phc_frm_gcount_q - {2'd0, phc_frm_b};
  always_ff @(posedge clk) begin
    if (phc_frm_init_q) begin
      phc_frm_gcount_q <= 3'd0;
    end else begin
      for (int g = 0; g < GQ; g++) begin
        logic [ID_W-1:0] id;
        logic err;
        logic [2:0] beats;
        logic [1:0] since;
        id = phc_frm_gid_q[g];
        err = phc_frm_gerr_q[g];
        beats = phc_frm_gbeats_q[g] - {2'd0, phc_frm_wtake[g]};
        since = (beats != 3'd0) ? 2'd0 : (phc_frm_gsince_q[g] == 2'd2) ? 2'd2 :
            phc_frm_gsince_q[g] + 2'd1;
        if (phc_frm_b) begin
          if (g + 1 < GQ) begin
            id = phc_frm_gid_q[(g+1)%GQ];
            err = phc_frm_gerr_q[(g+1)%GQ];
            beats = phc_frm_gbeats_q[(g+1)%GQ] - {2'd0, phc_frm_wtake[(g+1)%GQ]};
            since = (beats != 3'd0) ? 2'd0 : (phc_frm_gsince_q[(g+1)%GQ] == 2'd2) ? 2'd2 :
                phc_frm_gsince_q[(g+1)%GQ] + 2'd1;
          end
        end
        if (phc_frm_aw && (g == phc_frm_gcount_pop)) begin
          id = phc_frm_awid;
          err = |phc_frm_awtop;
          beats = phc_frm_awlen[2:0] + 3'd1;
          since = 2'd0;
        end
        phc_frm_gid_q[g] <= id;
        phc_frm_gerr_q[g] <= err;
        phc_frm_gbeats_q[g] <= beats;
        phc_frm_gsince_q[g] <= since;
      end
      phc_frm_gcount_q <= phc_frm_gcount_pop + {2'd0, phc_frm_aw};
    end
  end

  // environment: short bursts, write data slots released only while taken
  always_comb begin
    assume (phc_frm_awlen <= LEN_MAX);
    if (phc_frm_release[0]) begin
      assume (rst_n && !u_wr.gen_pc[0].u_slots.phc_fe_slot_free_q[phc_frm_release_slot[0]]);
    end
    if (phc_frm_release[1]) begin
      assume (rst_n && !u_wr.gen_pc[1].u_slots.phc_fe_slot_free_q[phc_frm_release_slot[1]]);
    end
  end

  // properties
  wire phc_frm_head_due = (phc_frm_gcount_q != 3'd0) && (phc_frm_gbeats_q[0] == 3'd0) &&
      (phc_frm_gsince_q[0] == 2'd2);
  wire phc_frm_head_match = (phc_frm_bid == phc_frm_gid_q[0]) &&
      (phc_frm_bresp == (phc_frm_gerr_q[0] ? PHC_RESP_DECERR : PHC_RESP_OKAY));

  always_comb begin
    if (rst_n) begin
`ifdef PHC_FRM_ORDER
      a_b_order : assert (!phc_frm_bvalid || ((phc_frm_gcount_q != 3'd0) && phc_frm_head_match));
      a_w_order : assert (!phc_frm_w || phc_frm_wfound);
`endif
`ifdef PHC_FRM_ONCE
      a_b_due : assert (phc_frm_bvalid == phc_frm_head_due);
      a_outstanding : assert (phc_frm_gcount_q <= B_DEPTH);
`endif
    end
  end

  // helper invariants: the ghost queue is the b fifo, the last beat in the accepted-beat stage, the
  // burst in the generator and the aw fifo, in that order
  localparam integer BURST_W = ID_W + PHC_MEM_TOP_BIT + PHC_LEN_W + 3 + 2 + 1;
  wire [2:0] phc_frm_nb = u_wr.u_b_fifo.phc_fifo_count_q;
  wire phc_frm_ns = u_wr.phc_fe_wr_s1_valid_q && u_wr.phc_fe_wr_s1_last_q;
  wire phc_frm_ng = u_wr.u_burst.phc_fe_burst_active_q;
  wire [2:0] phc_frm_nf = u_wr.u_burst.u_fifo.phc_fifo_count_q;
  logic [3:0][ID_W+1:0] phc_frm_bmem;
  logic [3:0][BURST_W-1:0] phc_frm_fmem;
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      phc_frm_bmem[k] = u_wr.u_b_fifo.phc_fifo_mem_q[k];
      phc_frm_fmem[k] = u_wr.u_burst.u_fifo.phc_fifo_mem_q[k];
    end
  end

  logic phc_frm_map_ok;
  always_comb begin
    phc_frm_map_ok = 1'b1;
    for (int g = 0; g < GQ; g++) begin
      logic [1:0] k;
      logic [ID_W+1:0] b;
      logic [BURST_W-1:0] f;
      if (g < phc_frm_nb) begin
        k = u_wr.u_b_fifo.phc_fifo_rd_ptr_q + g[1:0];
        b = phc_frm_bmem[k];
        if (!((b[ID_W+1:2] == phc_frm_gid_q[g]) &&
              (b[1:0] == (phc_frm_gerr_q[g] ? PHC_RESP_DECERR : PHC_RESP_OKAY)) &&
              (phc_frm_gbeats_q[g] == 3'd0) && (phc_frm_gsince_q[g] == 2'd2))) begin
          phc_frm_map_ok = 1'b0;
        end
      end else if (g < phc_frm_nb + phc_frm_ns) begin
        if (!((u_wr.phc_fe_wr_s1_id_q == phc_frm_gid_q[g]) &&
              (u_wr.phc_fe_wr_s1_err_q == phc_frm_gerr_q[g]) &&
              (phc_frm_gbeats_q[g] == 3'd0) && (phc_frm_gsince_q[g] == 2'd1))) begin
          phc_frm_map_ok = 1'b0;
        end
      end else if (g < phc_frm_nb + phc_frm_ns + phc_frm_ng) begin
        if (!((u_wr.u_burst.phc_fe_burst_id_q == phc_frm_gid_q[g]) &&
              (u_wr.u_burst.phc_fe_burst_err_q == phc_frm_gerr_q[g]) &&
              (u_wr.u_burst.phc_fe_burst_rem_q < LEN_MAX) &&
              ({1'b0, phc_frm_gbeats_q[g]} == u_wr.u_burst.phc_fe_burst_rem_q[3:0] + 4'd1))) begin
          phc_frm_map_ok = 1'b0;
        end
      end else if (g < phc_frm_nb + phc_frm_ns + phc_frm_ng + phc_frm_nf) begin
        k = u_wr.u_burst.u_fifo.phc_fifo_rd_ptr_q +
            2'(g - phc_frm_nb - phc_frm_ns - phc_frm_ng);
        f = phc_frm_fmem[k];
        // fields from the top: id, offset, len, size, type, error
        if (!((f[BURST_W-1-:ID_W] == phc_frm_gid_q[g]) && (f[0] == phc_frm_gerr_q[g]) &&
              (f[6+:PHC_LEN_W] <= LEN_MAX) &&
              ({1'b0, phc_frm_gbeats_q[g]} == f[6+:4] + 4'd1))) begin
          phc_frm_map_ok = 1'b0;
        end
      end
    end
  end

  wire phc_frm_ptr_ok =
      (u_wr.u_b_fifo.phc_fifo_wr_ptr_q == u_wr.u_b_fifo.phc_fifo_rd_ptr_q + phc_frm_nb[1:0]) &&
      (phc_frm_nb <= 3'd4) &&
      (u_wr.u_burst.u_fifo.phc_fifo_wr_ptr_q ==
       u_wr.u_burst.u_fifo.phc_fifo_rd_ptr_q + phc_frm_nf[1:0]) && (phc_frm_nf <= 3'd4);

  always_comb begin
    if (rst_n) begin
      h_count : assert (5'(phc_frm_gcount_q) == 5'(phc_frm_nb) + 5'(phc_frm_ns) + 5'(phc_frm_ng) + 5'(phc_frm_nf));
      h_outstanding : assert ((phc_frm_gcount_q == u_wr.phc_fe_wr_outstanding_q) && (phc_frm_gcount_q <= B_DEPTH));
      h_ptr : assert (phc_frm_ptr_ok);
      h_map : assert (phc_frm_map_ok);
      h_mid_burst : assert (!u_wr.phc_fe_wr_s1_valid_q || u_wr.phc_fe_wr_s1_last_q || phc_frm_ng);
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      c_full : cover (phc_frm_gcount_q == B_DEPTH && phc_frm_b);
      c_err_ok : cover (phc_frm_b && phc_frm_gerr_q[0] && !phc_frm_gerr_q[1] && (phc_frm_gcount_q >= 2));
      c_long : cover (phc_frm_b && (phc_frm_gcount_q == 3'd3));
    end
  end

endmodule
