module phc_fe_rd (
    clk,
    rst_n,
    phc_fe_rd_enable,
    phc_fe_rd_hold,
    phc_fe_rd_want,
    phc_fe_rd_map_mode,
    phc_fe_rd_hash,
    phc_axi_arid,
    phc_axi_araddr,
    phc_axi_arlen,
    phc_axi_arsize,
    phc_axi_arburst,
    phc_axi_arvalid,
    phc_axi_arready,
    phc_fe_rq_valid,
    phc_fe_rq_bg,
    phc_fe_rq_ba,
    phc_fe_rq_row,
    phc_fe_rq_col,
    phc_fe_rq_slot,
    phc_fe_alloc_valid,
    phc_fe_alloc_pc,
    phc_fe_alloc_slot,
    phc_fe_alloc_id,
    phc_fe_alloc_last,
    phc_fe_alloc_err,
    phc_rrp_free_valid,
    phc_rrp_free_pc,
    phc_rrp_free_slot,
    phc_fe_rd_decerr,
    phc_fe_rd_busy,
    phc_fe_rd_pending
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire phc_fe_rd_enable;
  input wire phc_fe_rd_hold;
  output wire phc_fe_rd_want;
  input wire phc_fe_rd_map_mode;
  input wire [PHC_C_HASH_W-1:0] phc_fe_rd_hash;

  input wire [PHC_ID_W-1:0] phc_axi_arid;
  input wire [PHC_ADDR_W-1:0] phc_axi_araddr;
  input wire [PHC_LEN_W-1:0] phc_axi_arlen;
  input wire [PHC_SIZE_W-1:0] phc_axi_arsize;
  input wire [PHC_BURST_W-1:0] phc_axi_arburst;
  input wire phc_axi_arvalid;
  output wire phc_axi_arready;

  output wire [PHC_NUM_PC-1:0] phc_fe_rq_valid;
  output wire [PHC_NUM_PC*PHC_BG_W-1:0] phc_fe_rq_bg;
  output wire [PHC_NUM_PC*PHC_BA_W-1:0] phc_fe_rq_ba;
  output wire [PHC_NUM_PC*PHC_ROW_W-1:0] phc_fe_rq_row;
  output wire [PHC_NUM_PC*PHC_COL_W-1:0] phc_fe_rq_col;
  output wire [PHC_NUM_PC*PHC_RSLOT_W-1:0] phc_fe_rq_slot;

  output wire phc_fe_alloc_valid;
  output wire phc_fe_alloc_pc;
  output wire [PHC_RSLOT_W-1:0] phc_fe_alloc_slot;
  output wire [PHC_ID_W-1:0] phc_fe_alloc_id;
  output wire phc_fe_alloc_last;
  output wire phc_fe_alloc_err;

  input wire phc_rrp_free_valid;
  input wire phc_rrp_free_pc;
  input wire [PHC_RSLOT_W-1:0] phc_rrp_free_slot;

  output wire phc_fe_rd_decerr;
  output wire phc_fe_rd_busy;
  output wire phc_fe_rd_pending;

  // ar fifo and splitter
  wire phc_fe_rd_ar_full;
  wire phc_fe_rd_ar_accept;
  wire phc_fe_rd_unit_valid;
  wire [PHC_ID_W-1:0] phc_fe_rd_unit_id;
  wire [PHC_UNIT_ADDR_W-1:0] phc_fe_rd_unit_addr;
  wire phc_fe_rd_unit_pc;
  wire phc_fe_rd_unit_err;
  wire phc_fe_rd_unit_first;
  wire phc_fe_rd_unit_last;
  wire phc_fe_rd_step;

  assign phc_axi_arready = phc_fe_rd_enable & ~phc_fe_rd_ar_full;
  assign phc_fe_rd_ar_accept = phc_axi_arvalid & phc_axi_arready;

  phc_fe_burst u_burst (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .phc_fe_burst_mask_pc  (phc_fe_rd_hash[PHC_H_PC*PHC_ROW_W+:PHC_ROW_W]),
      .phc_fe_burst_push     (phc_fe_rd_ar_accept),
      .phc_fe_burst_push_id  (phc_axi_arid),
      .phc_fe_burst_push_addr(phc_axi_araddr),
      .phc_fe_burst_push_len (phc_axi_arlen),
      .phc_fe_burst_push_size(phc_axi_arsize),
      .phc_fe_burst_push_type(phc_axi_arburst),
      .phc_fe_burst_full     (phc_fe_rd_ar_full),
      .phc_fe_burst_step     (phc_fe_rd_step),
      .phc_fe_burst_valid    (phc_fe_rd_unit_valid),
      .phc_fe_burst_id       (phc_fe_rd_unit_id),
      .phc_fe_burst_unit     (phc_fe_rd_unit_addr),
      .phc_fe_burst_pc       (phc_fe_rd_unit_pc),
      .phc_fe_burst_err      (phc_fe_rd_unit_err),
      .phc_fe_burst_first    (phc_fe_rd_unit_first),
      .phc_fe_burst_last     (phc_fe_rd_unit_last)
  );

  // reorder buffer slots, decerr units included
  wire [PHC_NUM_PC-1:0] phc_fe_rd_slot_avail;
  wire [PHC_NUM_PC*PHC_RSLOT_W-1:0] phc_fe_rd_slot_next;
  wire [PHC_NUM_PC-1:0] phc_fe_rd_slot_take;
  wire [PHC_RSLOT_W-1:0] phc_fe_rd_unit_slot =
      phc_fe_rd_slot_next[phc_fe_rd_unit_pc*PHC_RSLOT_W+:PHC_RSLOT_W];

  assign phc_fe_rd_want = phc_fe_rd_enable & phc_fe_rd_unit_valid &
      phc_fe_rd_slot_avail[phc_fe_rd_unit_pc];
  assign phc_fe_rd_step = phc_fe_rd_want & ~phc_fe_rd_hold;

  genvar p;
  generate
    for (p = 0; p < PHC_NUM_PC; p = p + 1) begin : gen_pc
      assign phc_fe_rd_slot_take[p] = phc_fe_rd_step & (phc_fe_rd_unit_pc == p[0]);

      phc_fe_slot_alloc #(
          .SLOTS (PHC_RQ_DEPTH),
          .SLOT_W(PHC_RSLOT_W)
      ) u_slots (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .phc_fe_slot_take      (phc_fe_rd_slot_take[p]),
          .phc_fe_slot_release   (phc_rrp_free_valid & (phc_rrp_free_pc == p[0])),
          .phc_fe_slot_release_id(phc_rrp_free_slot),
          .phc_fe_slot_avail     (phc_fe_rd_slot_avail[p]),
          .phc_fe_slot_next      (phc_fe_rd_slot_next[p*PHC_RSLOT_W+:PHC_RSLOT_W])
      );
    end
  endgenerate

  // allocation stage, also the allocation output
  reg phc_fe_rd_s1_valid_q;
  reg phc_fe_rd_s1_pc_q;
  reg [PHC_RSLOT_W-1:0] phc_fe_rd_s1_slot_q;
  reg [PHC_ID_W-1:0] phc_fe_rd_s1_id_q;
  reg phc_fe_rd_s1_last_q;
  reg phc_fe_rd_s1_err_q;
  reg phc_fe_rd_s1_first_q;
  reg [PHC_UNIT_ADDR_W-1:0] phc_fe_rd_s1_unit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fe_rd_s1_valid_q <= 1'b0;
      phc_fe_rd_s1_pc_q <= 1'b0;
      phc_fe_rd_s1_slot_q <= {PHC_RSLOT_W{1'b0}};
      phc_fe_rd_s1_id_q <= {PHC_ID_W{1'b0}};
      phc_fe_rd_s1_last_q <= 1'b0;
      phc_fe_rd_s1_err_q <= 1'b0;
      phc_fe_rd_s1_first_q <= 1'b0;
      phc_fe_rd_s1_unit_q <= {PHC_UNIT_ADDR_W{1'b0}};
    end else begin
      phc_fe_rd_s1_valid_q <= phc_fe_rd_step;
      if (phc_fe_rd_step) begin
        phc_fe_rd_s1_pc_q <= phc_fe_rd_unit_pc;
        phc_fe_rd_s1_slot_q <= phc_fe_rd_unit_slot;
        phc_fe_rd_s1_id_q <= phc_fe_rd_unit_id;
        phc_fe_rd_s1_last_q <= phc_fe_rd_unit_last;
        phc_fe_rd_s1_err_q <= phc_fe_rd_unit_err;
        phc_fe_rd_s1_first_q <= phc_fe_rd_unit_first;
        phc_fe_rd_s1_unit_q <= phc_fe_rd_unit_addr;
      end
    end
  end

  assign phc_fe_alloc_valid = phc_fe_rd_s1_valid_q;
  assign phc_fe_alloc_pc = phc_fe_rd_s1_pc_q;
  assign phc_fe_alloc_slot = phc_fe_rd_s1_slot_q;
  assign phc_fe_alloc_id = phc_fe_rd_s1_id_q;
  assign phc_fe_alloc_last = phc_fe_rd_s1_last_q;
  assign phc_fe_alloc_err = phc_fe_rd_s1_err_q;

  // map and read queue output
  wire phc_fe_rd_map_pc;
  wire [PHC_BG_W-1:0] phc_fe_rd_map_bg;
  wire [PHC_BA_W-1:0] phc_fe_rd_map_ba;
  wire [PHC_ROW_W-1:0] phc_fe_rd_map_row;
  wire [PHC_COL_W-1:0] phc_fe_rd_map_col;

  phc_fe_map u_map (
      .phc_fe_map_mode(phc_fe_rd_map_mode),
      .phc_fe_map_hash(phc_fe_rd_hash),
      .phc_fe_map_unit(phc_fe_rd_s1_unit_q),
      .phc_fe_map_pc  (phc_fe_rd_map_pc),
      .phc_fe_map_bg  (phc_fe_rd_map_bg),
      .phc_fe_map_ba  (phc_fe_rd_map_ba),
      .phc_fe_map_row (phc_fe_rd_map_row),
      .phc_fe_map_col (phc_fe_rd_map_col)
  );

  wire phc_fe_rd_emit = phc_fe_rd_s1_valid_q & ~phc_fe_rd_s1_err_q;
  wire [PHC_NUM_PC-1:0] phc_fe_rd_rq_valid_d = {
    phc_fe_rd_emit & phc_fe_rd_map_pc, phc_fe_rd_emit & ~phc_fe_rd_map_pc
  };

  reg [PHC_NUM_PC-1:0] phc_fe_rd_rq_valid_q;
  reg [PHC_BG_W-1:0] phc_fe_rd_rq_bg_q;
  reg [PHC_BA_W-1:0] phc_fe_rd_rq_ba_q;
  reg [PHC_ROW_W-1:0] phc_fe_rd_rq_row_q;
  reg [PHC_COL_W-1:0] phc_fe_rd_rq_col_q;
  reg [PHC_RSLOT_W-1:0] phc_fe_rd_rq_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fe_rd_rq_valid_q <= {PHC_NUM_PC{1'b0}};
      phc_fe_rd_rq_bg_q <= {PHC_BG_W{1'b0}};
      phc_fe_rd_rq_ba_q <= {PHC_BA_W{1'b0}};
      phc_fe_rd_rq_row_q <= {PHC_ROW_W{1'b0}};
      phc_fe_rd_rq_col_q <= {PHC_COL_W{1'b0}};
      phc_fe_rd_rq_slot_q <= {PHC_RSLOT_W{1'b0}};
    end else begin
      phc_fe_rd_rq_valid_q <= phc_fe_rd_rq_valid_d;
      if (phc_fe_rd_emit) begin
        phc_fe_rd_rq_bg_q   <= phc_fe_rd_map_bg;
        phc_fe_rd_rq_ba_q   <= phc_fe_rd_map_ba;
        phc_fe_rd_rq_row_q  <= phc_fe_rd_map_row;
        phc_fe_rd_rq_col_q  <= phc_fe_rd_map_col;
        phc_fe_rd_rq_slot_q <= phc_fe_rd_s1_slot_q;
      end
    end
  end

  assign phc_fe_rq_valid = phc_fe_rd_rq_valid_q;
  assign phc_fe_rq_bg = {PHC_NUM_PC{phc_fe_rd_rq_bg_q}};
  assign phc_fe_rq_ba = {PHC_NUM_PC{phc_fe_rd_rq_ba_q}};
  assign phc_fe_rq_row = {PHC_NUM_PC{phc_fe_rd_rq_row_q}};
  assign phc_fe_rq_col = {PHC_NUM_PC{phc_fe_rd_rq_col_q}};
  assign phc_fe_rq_slot = {PHC_NUM_PC{phc_fe_rd_rq_slot_q}};

  // status
  assign phc_fe_rd_decerr = phc_fe_rd_s1_valid_q & phc_fe_rd_s1_err_q & phc_fe_rd_s1_first_q;
  assign phc_fe_rd_busy = phc_fe_rd_unit_valid | phc_fe_rd_ar_accept | phc_fe_rd_s1_valid_q |
      (|phc_fe_rd_rq_valid_q);
  assign phc_fe_rd_pending = phc_fe_rd_step | phc_fe_rd_emit;

endmodule
