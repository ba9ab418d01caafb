module phc_fe_wr (
    clk,
    rst_n,
    phc_fe_wr_enable,
    phc_fe_wr_hold,
    phc_fe_wr_want,
    phc_fe_wr_map_mode,
    phc_fe_wr_hash,
    phc_axi_awid,
    phc_axi_awaddr,
    phc_axi_awlen,
    phc_axi_awsize,
    phc_axi_awburst,
    phc_axi_awvalid,
    phc_axi_awready,
    phc_axi_wdata,
    phc_axi_wstrb,
    phc_axi_wvalid,
    phc_axi_wready,
    phc_axi_bid,
    phc_axi_bresp,
    phc_axi_bvalid,
    phc_axi_bready,
    phc_fe_wq_valid,
    phc_fe_wq_bg,
    phc_fe_wq_ba,
    phc_fe_wq_row,
    phc_fe_wq_col,
    phc_fe_wq_slot,
    phc_sch_wdb_rd_en,
    phc_sch_wdb_rd_slot,
    phc_fe_wdb_rd_data,
    phc_fe_wdb_rd_strb,
    phc_fe_wr_decerr,
    phc_fe_wr_busy,
    phc_fe_wr_pending
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer ID_W = PHC_ID_W;
  parameter integer DATA_W = PHC_AXI_DATA_W;
  parameter integer STRB_W = PHC_AXI_STRB_W;
  parameter integer WQ_DEPTH = PHC_WQ_DEPTH;
  parameter integer WSLOT_W = PHC_WSLOT_W;
  parameter integer B_DEPTH = 16;
  parameter integer B_PTR_W = 4;

  localparam integer WDB_W = DATA_W + STRB_W;

  input wire clk;
  input wire rst_n;
  input wire phc_fe_wr_enable;
  input wire phc_fe_wr_hold;
  output wire phc_fe_wr_want;
  input wire phc_fe_wr_map_mode;
  input wire [PHC_C_HASH_W-1:0] phc_fe_wr_hash;

  input wire [ID_W-1:0] phc_axi_awid;
  input wire [PHC_ADDR_W-1:0] phc_axi_awaddr;
  input wire [PHC_LEN_W-1:0] phc_axi_awlen;
  input wire [PHC_SIZE_W-1:0] phc_axi_awsize;
  input wire [PHC_BURST_W-1:0] phc_axi_awburst;
  input wire phc_axi_awvalid;
  output wire phc_axi_awready;

  input wire [DATA_W-1:0] phc_axi_wdata;
  input wire [STRB_W-1:0] phc_axi_wstrb;
  input wire phc_axi_wvalid;
  output wire phc_axi_wready;

  output wire [ID_W-1:0] phc_axi_bid;
  output wire [PHC_RESP_W-1:0] phc_axi_bresp;
  output wire phc_axi_bvalid;
  input wire phc_axi_bready;

  output wire [PHC_NUM_PC-1:0] phc_fe_wq_valid;
  output wire [PHC_NUM_PC*PHC_BG_W-1:0] phc_fe_wq_bg;
  output wire [PHC_NUM_PC*PHC_BA_W-1:0] phc_fe_wq_ba;
  output wire [PHC_NUM_PC*PHC_ROW_W-1:0] phc_fe_wq_row;
  output wire [PHC_NUM_PC*PHC_COL_W-1:0] phc_fe_wq_col;
  output wire [PHC_NUM_PC*WSLOT_W-1:0] phc_fe_wq_slot;

  input wire [PHC_NUM_PC-1:0] phc_sch_wdb_rd_en;
  input wire [PHC_NUM_PC*WSLOT_W-1:0] phc_sch_wdb_rd_slot;
  output wire [PHC_NUM_PC*DATA_W-1:0] phc_fe_wdb_rd_data;
  output wire [PHC_NUM_PC*STRB_W-1:0] phc_fe_wdb_rd_strb;

  output wire phc_fe_wr_decerr;
  output wire phc_fe_wr_busy;
  output wire phc_fe_wr_pending;

  // aw fifo and burst generator
  wire phc_fe_wr_aw_full;
  wire phc_fe_wr_aw_accept;
  wire phc_fe_wr_beat_valid;
  wire [ID_W-1:0] phc_fe_wr_beat_id;
  wire [PHC_UNIT_ADDR_W-1:0] phc_fe_wr_beat_unit;
  wire phc_fe_wr_beat_pc;
  wire phc_fe_wr_beat_err;
  /* verilator lint_off UNUSEDSIGNAL */
  // a write burst needs no first-beat marker
  wire phc_fe_wr_beat_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire phc_fe_wr_beat_last;
  wire phc_fe_wr_w_accept;

  reg [B_PTR_W:0] phc_fe_wr_outstanding_q;

  // an aw is taken only with room for its b response
  assign phc_axi_awready = phc_fe_wr_enable & ~phc_fe_wr_aw_full &
      (phc_fe_wr_outstanding_q != B_DEPTH[B_PTR_W:0]);
  assign phc_fe_wr_aw_accept = phc_axi_awvalid & phc_axi_awready;

  phc_fe_burst #(
      .ID_W(ID_W)
  ) u_burst (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .phc_fe_burst_mask_pc  (phc_fe_wr_hash[PHC_H_PC*PHC_ROW_W+:PHC_ROW_W]),
      .phc_fe_burst_push     (phc_fe_wr_aw_accept),
      .phc_fe_burst_push_id  (phc_axi_awid),
      .phc_fe_burst_push_addr(phc_axi_awaddr),
      .phc_fe_burst_push_len (phc_axi_awlen),
      .phc_fe_burst_push_size(phc_axi_awsize),
      .phc_fe_burst_push_type(phc_axi_awburst),
      .phc_fe_burst_full     (phc_fe_wr_aw_full),
      .phc_fe_burst_step     (phc_fe_wr_w_accept),
      .phc_fe_burst_valid    (phc_fe_wr_beat_valid),
      .phc_fe_burst_id       (phc_fe_wr_beat_id),
      .phc_fe_burst_unit     (phc_fe_wr_beat_unit),
      .phc_fe_burst_pc       (phc_fe_wr_beat_pc),
      .phc_fe_burst_err      (phc_fe_wr_beat_err),
      .phc_fe_burst_first    (phc_fe_wr_beat_first),
      .phc_fe_burst_last     (phc_fe_wr_beat_last)
  );

  // write data buffer slots and rams
  wire [PHC_NUM_PC-1:0] phc_fe_wr_slot_avail;
  wire [PHC_NUM_PC*WSLOT_W-1:0] phc_fe_wr_slot_next;
  wire [PHC_NUM_PC-1:0] phc_fe_wr_slot_take;
  wire [PHC_NUM_PC*WDB_W-1:0] phc_fe_wr_wdb_rdata;
  wire [WSLOT_W-1:0] phc_fe_wr_beat_slot = phc_fe_wr_slot_next[phc_fe_wr_beat_pc*WSLOT_W+:WSLOT_W];

  assign phc_fe_wr_want = phc_axi_wvalid & phc_fe_wr_enable & phc_fe_wr_beat_valid &
      (phc_fe_wr_beat_err | phc_fe_wr_slot_avail[phc_fe_wr_beat_pc]);
  assign phc_axi_wready = phc_fe_wr_enable & phc_fe_wr_beat_valid & ~phc_fe_wr_hold &
      (phc_fe_wr_beat_err | phc_fe_wr_slot_avail[phc_fe_wr_beat_pc]);
  assign phc_fe_wr_w_accept = phc_axi_wvalid & phc_axi_wready;

  genvar p;
  generate
    for (p = 0; p < PHC_NUM_PC; p = p + 1) begin : gen_pc
      assign phc_fe_wr_slot_take[p] = phc_fe_wr_w_accept & ~phc_fe_wr_beat_err &
          (phc_fe_wr_beat_pc == p[0]);

      phc_fe_slot_alloc #(
          .SLOTS (WQ_DEPTH),
          .SLOT_W(WSLOT_W)
      ) u_slots (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .phc_fe_slot_take      (phc_fe_wr_slot_take[p]),
          .phc_fe_slot_release   (phc_sch_wdb_rd_en[p]),
          .phc_fe_slot_release_id(phc_sch_wdb_rd_slot[p*WSLOT_W+:WSLOT_W]),
          .phc_fe_slot_avail     (phc_fe_wr_slot_avail[p]),
          .phc_fe_slot_next      (phc_fe_wr_slot_next[p*WSLOT_W+:WSLOT_W])
      );

      phc_ram_1r1w #(
          .DEPTH (WQ_DEPTH),
          .WIDTH (WDB_W),
          .MASK_W(1),
          .ADDR_W(WSLOT_W)
      ) u_wdb (
          .clk          (clk),
          .phc_ram_we   (phc_fe_wr_slot_take[p]),
          .phc_ram_waddr(phc_fe_wr_slot_next[p*WSLOT_W+:WSLOT_W]),
          .phc_ram_wdata({phc_axi_wstrb, phc_axi_wdata}),
          .phc_ram_wmask(1'b1),
          .phc_ram_re   (phc_sch_wdb_rd_en[p]),
          .phc_ram_raddr(phc_sch_wdb_rd_slot[p*WSLOT_W+:WSLOT_W]),
          .phc_ram_rdata(phc_fe_wr_wdb_rdata[p*WDB_W+:WDB_W])
      );

      assign phc_fe_wdb_rd_data[p*DATA_W+:DATA_W] = phc_fe_wr_wdb_rdata[p*WDB_W+:DATA_W];
      assign phc_fe_wdb_rd_strb[p*STRB_W+:STRB_W] = phc_fe_wr_wdb_rdata[p*WDB_W+DATA_W+:STRB_W];
    end
  endgenerate

  // accepted beat stage
  reg phc_fe_wr_s1_valid_q;
  reg phc_fe_wr_s1_err_q;
  reg phc_fe_wr_s1_last_q;
  reg [ID_W-1:0] phc_fe_wr_s1_id_q;
  reg [PHC_UNIT_ADDR_W-1:0] phc_fe_wr_s1_unit_q;
  reg [WSLOT_W-1:0] phc_fe_wr_s1_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fe_wr_s1_valid_q <= 1'b0;
      phc_fe_wr_s1_err_q <= 1'b0;
      phc_fe_wr_s1_last_q <= 1'b0;
      phc_fe_wr_s1_id_q <= {ID_W{1'b0}};
      phc_fe_wr_s1_unit_q <= {PHC_UNIT_ADDR_W{1'b0}};
      phc_fe_wr_s1_slot_q <= {WSLOT_W{1'b0}};
    end else begin
      phc_fe_wr_s1_valid_q <= phc_fe_wr_w_accept;
      if (phc_fe_wr_w_accept) begin
        phc_fe_wr_s1_err_q  <= phc_fe_wr_beat_err;
        phc_fe_wr_s1_last_q <= phc_fe_wr_beat_last;
        phc_fe_wr_s1_id_q   <= phc_fe_wr_beat_id;
        phc_fe_wr_s1_unit_q <= phc_fe_wr_beat_unit;
        phc_fe_wr_s1_slot_q <= phc_fe_wr_beat_slot;
      end
    end
  end

  // map and write queue output
  wire phc_fe_wr_map_pc;
  wire [PHC_BG_W-1:0] phc_fe_wr_map_bg;
  wire [PHC_BA_W-1:0] phc_fe_wr_map_ba;
  wire [PHC_ROW_W-1:0] phc_fe_wr_map_row;
  wire [PHC_COL_W-1:0] phc_fe_wr_map_col;

  phc_fe_map u_map (
      .phc_fe_map_mode(phc_fe_wr_map_mode),
      .phc_fe_map_hash(phc_fe_wr_hash),
      .phc_fe_map_unit(phc_fe_wr_s1_unit_q),
      .phc_fe_map_pc  (phc_fe_wr_map_pc),
      .phc_fe_map_bg  (phc_fe_wr_map_bg),
      .phc_fe_map_ba  (phc_fe_wr_map_ba),
      .phc_fe_map_row (phc_fe_wr_map_row),
      .phc_fe_map_col (phc_fe_wr_map_col)
  );

  wire phc_fe_wr_emit = phc_fe_wr_s1_valid_q & ~phc_fe_wr_s1_err_q;
  wire [PHC_NUM_PC-1:0] phc_fe_wr_wq_valid_d = {
    phc_fe_wr_emit & phc_fe_wr_map_pc, phc_fe_wr_emit & ~phc_fe_wr_map_pc
  };

  reg [PHC_NUM_PC-1:0] phc_fe_wr_wq_valid_q;
  reg [PHC_BG_W-1:0] phc_fe_wr_wq_bg_q;
  reg [PHC_BA_W-1:0] phc_fe_wr_wq_ba_q;
  reg [PHC_ROW_W-1:0] phc_fe_wr_wq_row_q;
  reg [PHC_COL_W-1:0] phc_fe_wr_wq_col_q;
  reg [WSLOT_W-1:0] phc_fe_wr_wq_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fe_wr_wq_valid_q <= {PHC_NUM_PC{1'b0}};
      phc_fe_wr_wq_bg_q <= {PHC_BG_W{1'b0}};
      phc_fe_wr_wq_ba_q <= {PHC_BA_W{1'b0}};
      phc_fe_wr_wq_row_q <= {PHC_ROW_W{1'b0}};
      phc_fe_wr_wq_col_q <= {PHC_COL_W{1'b0}};
      phc_fe_wr_wq_slot_q <= {WSLOT_W{1'b0}};
    end else begin
      phc_fe_wr_wq_valid_q <= phc_fe_wr_wq_valid_d;
      if (phc_fe_wr_emit) begin
        phc_fe_wr_wq_bg_q   <= phc_fe_wr_map_bg;
        phc_fe_wr_wq_ba_q   <= phc_fe_wr_map_ba;
        phc_fe_wr_wq_row_q  <= phc_fe_wr_map_row;
        phc_fe_wr_wq_col_q  <= phc_fe_wr_map_col;
        phc_fe_wr_wq_slot_q <= phc_fe_wr_s1_slot_q;
      end
    end
  end

  assign phc_fe_wq_valid = phc_fe_wr_wq_valid_q;
  assign phc_fe_wq_bg = {PHC_NUM_PC{phc_fe_wr_wq_bg_q}};
  assign phc_fe_wq_ba = {PHC_NUM_PC{phc_fe_wr_wq_ba_q}};
  assign phc_fe_wq_row = {PHC_NUM_PC{phc_fe_wr_wq_row_q}};
  assign phc_fe_wq_col = {PHC_NUM_PC{phc_fe_wr_wq_col_q}};
  assign phc_fe_wq_slot = {PHC_NUM_PC{phc_fe_wr_wq_slot_q}};

  // b responses in aw order, pushed as the last unit is emitted
  wire phc_fe_wr_b_push = phc_fe_wr_s1_valid_q & phc_fe_wr_s1_last_q;
  wire phc_fe_wr_b_empty;
  wire phc_fe_wr_b_pop = phc_axi_bvalid & phc_axi_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  // the outstanding count keeps the fifo from filling
  wire phc_fe_wr_b_full;
  wire [B_PTR_W:0] phc_fe_wr_b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  phc_fifo #(
      .WIDTH(ID_W + 2),
      .DEPTH(B_DEPTH),
      .PTR_W(B_PTR_W)
  ) u_b_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .phc_fifo_push(phc_fe_wr_b_push),
      .phc_fifo_push_data({
        phc_fe_wr_s1_id_q, phc_fe_wr_s1_err_q ? PHC_RESP_DECERR : PHC_RESP_OKAY
      }),
      .phc_fifo_pop(phc_fe_wr_b_pop),
      .phc_fifo_head({phc_axi_bid, phc_axi_bresp}),
      .phc_fifo_empty(phc_fe_wr_b_empty),
      .phc_fifo_full(phc_fe_wr_b_full),
      .phc_fifo_count(phc_fe_wr_b_count)
  );

  assign phc_axi_bvalid = ~phc_fe_wr_b_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fe_wr_outstanding_q <= {(B_PTR_W + 1) {1'b0}};
    end else if (phc_fe_wr_aw_accept & ~phc_fe_wr_b_pop) begin
      phc_fe_wr_outstanding_q <= phc_fe_wr_outstanding_q + 1'b1;
    end else if (~phc_fe_wr_aw_accept & phc_fe_wr_b_pop) begin
      phc_fe_wr_outstanding_q <= phc_fe_wr_outstanding_q - 1'b1;
    end
  end

  // status
  assign phc_fe_wr_decerr = phc_fe_wr_b_push & phc_fe_wr_s1_err_q;
  assign phc_fe_wr_busy = phc_fe_wr_beat_valid | phc_fe_wr_aw_accept | phc_fe_wr_s1_valid_q |
      (|phc_fe_wr_wq_valid_q);
  assign phc_fe_wr_pending = phc_fe_wr_w_accept | phc_fe_wr_emit;

endmodule
