module phc_fe_burst #(
    parameter integer ID_W = 8
) (
    clk,
    rst_n,
    phc_fe_burst_mask_pc,
    phc_fe_burst_push,
    phc_fe_burst_push_id,
    phc_fe_burst_push_addr,
    phc_fe_burst_push_len,
    phc_fe_burst_push_size,
    phc_fe_burst_push_type,
    phc_fe_burst_full,
    phc_fe_burst_step,
    phc_fe_burst_valid,
    phc_fe_burst_id,
    phc_fe_burst_unit,
    phc_fe_burst_pc,
    phc_fe_burst_err,
    phc_fe_burst_first,
    phc_fe_burst_last
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam integer OFS_W = PHC_MEM_TOP_BIT;
  localparam integer WRAP_LEN_W = 4;
  localparam integer ENTRY_W = ID_W + OFS_W + PHC_LEN_W + PHC_SIZE_W + PHC_BURST_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [PHC_ROW_W-1:0] phc_fe_burst_mask_pc;
  input wire phc_fe_burst_push;
  input wire [ID_W-1:0] phc_fe_burst_push_id;
  input wire [PHC_ADDR_W-1:0] phc_fe_burst_push_addr;
  input wire [PHC_LEN_W-1:0] phc_fe_burst_push_len;
  input wire [PHC_SIZE_W-1:0] phc_fe_burst_push_size;
  input wire [PHC_BURST_W-1:0] phc_fe_burst_push_type;
  output wire phc_fe_burst_full;
  input wire phc_fe_burst_step;
  output wire phc_fe_burst_valid;
  output wire [ID_W-1:0] phc_fe_burst_id;
  output wire [PHC_UNIT_ADDR_W-1:0] phc_fe_burst_unit;
  output wire phc_fe_burst_pc;
  output wire phc_fe_burst_err;
  output wire phc_fe_burst_first;
  output wire phc_fe_burst_last;

  // request fifo
  wire [ENTRY_W-1:0] phc_fe_burst_push_data;
  wire [ENTRY_W-1:0] phc_fe_burst_head;
  wire phc_fe_burst_empty;
  wire phc_fe_burst_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy not needed, full and empty suffice
  wire [PTR_W:0] phc_fe_burst_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign phc_fe_burst_push_data = {
    phc_fe_burst_push_id,
    phc_fe_burst_push_addr[OFS_W-1:0],
    phc_fe_burst_push_len,
    phc_fe_burst_push_size,
    phc_fe_burst_push_type,
    |phc_fe_burst_push_addr[PHC_ADDR_W-1:OFS_W]
  };

  phc_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_fifo (
      .clk               (clk),
      .rst_n             (rst_n),
      .phc_fifo_push     (phc_fe_burst_push),
      .phc_fifo_push_data(phc_fe_burst_push_data),
      .phc_fifo_pop      (phc_fe_burst_pop),
      .phc_fifo_head     (phc_fe_burst_head),
      .phc_fifo_empty    (phc_fe_burst_empty),
      .phc_fifo_full     (phc_fe_burst_full),
      .phc_fifo_count    (phc_fe_burst_count)
  );

  wire [ID_W-1:0] phc_fe_burst_head_id;
  wire [OFS_W-1:0] phc_fe_burst_head_addr;
  wire [PHC_LEN_W-1:0] phc_fe_burst_head_len;
  wire [PHC_SIZE_W-1:0] phc_fe_burst_head_size;
  wire [PHC_BURST_W-1:0] phc_fe_burst_head_type;
  wire phc_fe_burst_head_err;

  assign {phc_fe_burst_head_id,
          phc_fe_burst_head_addr,
          phc_fe_burst_head_len,
          phc_fe_burst_head_size,
          phc_fe_burst_head_type,
          phc_fe_burst_head_err} = phc_fe_burst_head;

  // generator state
  reg phc_fe_burst_active_q;
  reg [ID_W-1:0] phc_fe_burst_id_q;
  reg [OFS_W-1:0] phc_fe_burst_addr_q;
  reg [PHC_LEN_W-1:0] phc_fe_burst_rem_q;
  reg [WRAP_LEN_W-1:0] phc_fe_burst_len_q;
  reg [PHC_SIZE_W-1:0] phc_fe_burst_size_q;
  reg [PHC_BURST_W-1:0] phc_fe_burst_type_q;
  reg phc_fe_burst_err_q;
  reg phc_fe_burst_pc_q;

  // current beat, from the generator or the fifo head
  wire [ID_W-1:0] phc_fe_burst_cur_id;
  wire [OFS_W-1:0] phc_fe_burst_cur_addr;
  wire [PHC_LEN_W-1:0] phc_fe_burst_cur_rem;
  wire [WRAP_LEN_W-1:0] phc_fe_burst_cur_len;
  wire [PHC_SIZE_W-1:0] phc_fe_burst_cur_size;
  wire [PHC_BURST_W-1:0] phc_fe_burst_cur_type;
  wire phc_fe_burst_cur_err;
  wire phc_fe_burst_head_pc;

  assign phc_fe_burst_head_pc = phc_fe_burst_head_addr[6] ^
      (^(phc_fe_burst_head_addr[OFS_W-1:OFS_W-PHC_ROW_W] & phc_fe_burst_mask_pc));

  assign phc_fe_burst_cur_id = phc_fe_burst_active_q ? phc_fe_burst_id_q : phc_fe_burst_head_id;
  assign phc_fe_burst_cur_addr =
      phc_fe_burst_active_q ? phc_fe_burst_addr_q : phc_fe_burst_head_addr;
  assign phc_fe_burst_cur_rem = phc_fe_burst_active_q ? phc_fe_burst_rem_q : phc_fe_burst_head_len;
  assign phc_fe_burst_cur_len =
      phc_fe_burst_active_q ? phc_fe_burst_len_q : phc_fe_burst_head_len[WRAP_LEN_W-1:0];
  assign phc_fe_burst_cur_size =
      phc_fe_burst_active_q ? phc_fe_burst_size_q : phc_fe_burst_head_size;
  assign phc_fe_burst_cur_type =
      phc_fe_burst_active_q ? phc_fe_burst_type_q : phc_fe_burst_head_type;
  assign phc_fe_burst_cur_err = phc_fe_burst_active_q ? phc_fe_burst_err_q : phc_fe_burst_head_err;

  assign phc_fe_burst_valid = phc_fe_burst_active_q | ~phc_fe_burst_empty;
  assign phc_fe_burst_id = phc_fe_burst_cur_id;
  assign phc_fe_burst_unit = phc_fe_burst_cur_addr[OFS_W-1:6];
  assign phc_fe_burst_pc = phc_fe_burst_active_q ? phc_fe_burst_pc_q : phc_fe_burst_head_pc;
  assign phc_fe_burst_err = phc_fe_burst_cur_err;
  assign phc_fe_burst_first = ~phc_fe_burst_active_q;
  assign phc_fe_burst_last = (phc_fe_burst_cur_rem == {PHC_LEN_W{1'b0}});
  assign phc_fe_burst_pop = phc_fe_burst_step & ~phc_fe_burst_active_q;

  // next beat address
  wire [OFS_W-1:0] phc_fe_burst_size_bytes = {{(OFS_W - 1) {1'b0}}, 1'b1} << phc_fe_burst_cur_size;
  wire [OFS_W-1:0] phc_fe_burst_size_mask = phc_fe_burst_size_bytes - 1'b1;
  wire [OFS_W-1:0] phc_fe_burst_incr =
      (phc_fe_burst_cur_addr & ~phc_fe_burst_size_mask) + phc_fe_burst_size_bytes;
  wire [OFS_W-1:0] phc_fe_burst_wrap_mask =
      ({{(OFS_W - WRAP_LEN_W) {1'b0}}, phc_fe_burst_cur_len} << phc_fe_burst_cur_size) |
      phc_fe_burst_size_mask;
  reg [OFS_W-1:0] phc_fe_burst_next_addr;

  always @(*) begin
    case (phc_fe_burst_cur_type)
      PHC_BURST_FIXED: phc_fe_burst_next_addr = phc_fe_burst_cur_addr;
      PHC_BURST_WRAP:
      phc_fe_burst_next_addr = (phc_fe_burst_cur_addr & ~phc_fe_burst_wrap_mask) |
          (phc_fe_burst_incr & phc_fe_burst_wrap_mask);
      default: phc_fe_burst_next_addr = phc_fe_burst_incr;
    endcase
  end

  // the pc of a held beat is rehashed every cycle so that a mask loaded during a freeze applies
  wire [PHC_ROW_W-1:0] phc_fe_burst_pc_row = phc_fe_burst_step ?
      phc_fe_burst_next_addr[OFS_W-1:OFS_W-PHC_ROW_W] : phc_fe_burst_addr_q[OFS_W-1:OFS_W-PHC_ROW_W];
  wire phc_fe_burst_pc_bit = phc_fe_burst_step ? phc_fe_burst_next_addr[6] : phc_fe_burst_addr_q[6];
  wire phc_fe_burst_pc_d = phc_fe_burst_pc_bit ^ (^(phc_fe_burst_pc_row & phc_fe_burst_mask_pc));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fe_burst_active_q <= 1'b0;
      phc_fe_burst_id_q <= {ID_W{1'b0}};
      phc_fe_burst_addr_q <= {OFS_W{1'b0}};
      phc_fe_burst_rem_q <= {PHC_LEN_W{1'b0}};
      phc_fe_burst_len_q <= {WRAP_LEN_W{1'b0}};
      phc_fe_burst_size_q <= 3'd0;
      phc_fe_burst_type_q <= PHC_BURST_FIXED;
      phc_fe_burst_err_q <= 1'b0;
      phc_fe_burst_pc_q <= 1'b0;
    end else begin
      phc_fe_burst_pc_q <= phc_fe_burst_pc_d;
      if (phc_fe_burst_step) begin
        phc_fe_burst_active_q <= ~phc_fe_burst_last;
        phc_fe_burst_id_q <= phc_fe_burst_cur_id;
        phc_fe_burst_addr_q <= phc_fe_burst_next_addr;
        phc_fe_burst_rem_q <= phc_fe_burst_cur_rem - 1'b1;
        phc_fe_burst_len_q <= phc_fe_burst_cur_len;
        phc_fe_burst_size_q <= phc_fe_burst_cur_size;
        phc_fe_burst_type_q <= phc_fe_burst_cur_type;
        phc_fe_burst_err_q <= phc_fe_burst_cur_err;
      end
    end
  end

endmodule
