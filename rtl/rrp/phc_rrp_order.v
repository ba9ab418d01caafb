module phc_rrp_order (
    clk,
    rst_n,
    phc_fe_alloc_valid,
    phc_fe_alloc_pc,
    phc_fe_alloc_slot,
    phc_fe_alloc_id,
    phc_fe_alloc_last,
    phc_fe_alloc_err,
    phc_rrp_done_valid,
    phc_rrp_done_slot,
    phc_rrp_room,
    phc_rrp_rd_en,
    phc_rrp_rd_slot,
    phc_rrp_pick_valid_s1,
    phc_rrp_pick_pc_s1,
    phc_rrp_pick_slot_s1,
    phc_rrp_pick_id_s1,
    phc_rrp_pick_last_s1,
    phc_rrp_pick_err_s1
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer RQ_DEPTH = PHC_RQ_DEPTH;
  parameter integer SLOT_W = PHC_RSLOT_W;
  parameter integer ID_W = PHC_ID_W;

  input wire clk;
  input wire rst_n;
  input wire phc_fe_alloc_valid;
  input wire phc_fe_alloc_pc;
  input wire [SLOT_W-1:0] phc_fe_alloc_slot;
  input wire [ID_W-1:0] phc_fe_alloc_id;
  input wire phc_fe_alloc_last;
  input wire phc_fe_alloc_err;
  input wire [PHC_NUM_PC-1:0] phc_rrp_done_valid;
  input wire [PHC_NUM_PC*SLOT_W-1:0] phc_rrp_done_slot;
  input wire phc_rrp_room;
  output wire [PHC_NUM_PC-1:0] phc_rrp_rd_en;
  output wire [SLOT_W-1:0] phc_rrp_rd_slot;
  output wire phc_rrp_pick_valid_s1;
  output wire phc_rrp_pick_pc_s1;
  output wire [SLOT_W-1:0] phc_rrp_pick_slot_s1;
  output wire [ID_W-1:0] phc_rrp_pick_id_s1;
  output wire phc_rrp_pick_last_s1;
  output wire phc_rrp_pick_err_s1;

  localparam integer ENTRIES = PHC_NUM_PC * RQ_DEPTH;
  localparam integer INDEX_W = 1 + SLOT_W;

  // registered allocation
  reg                        phc_rrp_alloc_valid_s0_q;
  reg  [        INDEX_W-1:0] phc_rrp_alloc_index_s0_q;
  reg  [           ID_W-1:0] phc_rrp_alloc_id_s0_q;
  reg                        phc_rrp_alloc_last_s0_q;
  reg                        phc_rrp_alloc_err_s0_q;

  // ordering table
  reg  [        ENTRIES-1:0] phc_rrp_head_q;
  reg  [        ENTRIES-1:0] phc_rrp_tail_q;
  reg  [        ENTRIES-1:0] phc_rrp_complete_q;
  reg  [   ENTRIES*ID_W-1:0] phc_rrp_id_q;
  reg  [ENTRIES*INDEX_W-1:0] phc_rrp_next_q;
  reg  [        ENTRIES-1:0] phc_rrp_last_q;
  reg  [        ENTRIES-1:0] phc_rrp_err_q;

  // pick stage
  reg                        phc_rrp_pick_valid_s1_q;
  reg  [        INDEX_W-1:0] phc_rrp_pick_index_s1_q;
  reg  [           ID_W-1:0] phc_rrp_pick_id_s1_q;
  reg                        phc_rrp_pick_last_s1_q;
  reg                        phc_rrp_pick_err_s1_q;

  wire [        ENTRIES-1:0] phc_rrp_grant;
  wire                       phc_rrp_grant_any;
  wire [        ENTRIES-1:0] phc_rrp_match;
  wire [        ENTRIES-1:0] phc_rrp_alloc_hit;
  wire [        ENTRIES-1:0] phc_rrp_done_set;
  wire [        ENTRIES-1:0] phc_rrp_head_set;

  reg  [        INDEX_W-1:0] phc_rrp_pick_index;
  reg  [        INDEX_W-1:0] phc_rrp_pick_next;
  reg  [           ID_W-1:0] phc_rrp_pick_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_rrp_alloc_valid_s0_q <= 1'b0;
    end else begin
      phc_rrp_alloc_valid_s0_q <= phc_fe_alloc_valid;
    end
  end

  always @(posedge clk) begin
    if (phc_fe_alloc_valid) begin
      phc_rrp_alloc_index_s0_q <= {phc_fe_alloc_pc, phc_fe_alloc_slot};
      phc_rrp_alloc_id_s0_q    <= phc_fe_alloc_id;
      phc_rrp_alloc_last_s0_q  <= phc_fe_alloc_last;
      phc_rrp_alloc_err_s0_q   <= phc_fe_alloc_err;
    end
  end

  // arbiter over complete heads
  phc_rrp_arb #(
      .N(ENTRIES)
  ) u_arb (
      .clk               (clk),
      .rst_n             (rst_n),
      .phc_rrp_arb_req   (phc_rrp_head_q & phc_rrp_complete_q),
      .phc_rrp_arb_enable(phc_rrp_room),
      .phc_rrp_arb_grant (phc_rrp_grant),
      .phc_rrp_arb_any   (phc_rrp_grant_any)
  );

  // winner fields
  integer i;
  always @(*) begin
    phc_rrp_pick_index = {INDEX_W{1'b0}};
    phc_rrp_pick_next  = {INDEX_W{1'b0}};
    phc_rrp_pick_id    = {ID_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      phc_rrp_pick_index = phc_rrp_pick_index | (phc_rrp_grant[i] ? i[INDEX_W-1:0] : {INDEX_W{1'b0}});
      phc_rrp_pick_next = phc_rrp_pick_next | ({INDEX_W{phc_rrp_grant[i]}} & phc_rrp_next_q[i*INDEX_W+:INDEX_W]);
      phc_rrp_pick_id = phc_rrp_pick_id | ({ID_W{phc_rrp_grant[i]}} & phc_rrp_id_q[i*ID_W+:ID_W]);
    end
  end

  wire phc_rrp_pick_last = |(phc_rrp_grant & phc_rrp_last_q);
  wire phc_rrp_pick_err = |(phc_rrp_grant & phc_rrp_err_q);
  wire phc_rrp_pick_has_next = phc_rrp_grant_any && !(|(phc_rrp_grant & phc_rrp_tail_q));

  // an allocation whose tail is sent in the same cycle starts a new list, because the sent entry
  // leaves the table and its next pointer is never followed.
  wire phc_rrp_alloc_new_head = !(|(phc_rrp_match & ~phc_rrp_grant));

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign phc_rrp_match[e] = phc_rrp_alloc_valid_s0_q && phc_rrp_tail_q[e] &&
          (phc_rrp_id_q[e*ID_W+:ID_W] == phc_rrp_alloc_id_s0_q);
      assign phc_rrp_alloc_hit[e] = phc_rrp_alloc_valid_s0_q &&
          (phc_rrp_alloc_index_s0_q == e[INDEX_W-1:0]);
      assign phc_rrp_done_set[e] = phc_rrp_done_valid[e/RQ_DEPTH] &&
          (phc_rrp_done_slot[(e/RQ_DEPTH)*SLOT_W+:SLOT_W] ==
           e[SLOT_W-1:0]);
      assign phc_rrp_head_set[e] = phc_rrp_pick_has_next && (phc_rrp_pick_next == e[INDEX_W-1:0]);

      // entry flags
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phc_rrp_head_q[e]     <= 1'b0;
          phc_rrp_tail_q[e]     <= 1'b0;
          phc_rrp_complete_q[e] <= 1'b0;
        end else if (phc_rrp_alloc_hit[e]) begin
          phc_rrp_head_q[e]     <= phc_rrp_alloc_new_head;
          phc_rrp_tail_q[e]     <= 1'b1;
          phc_rrp_complete_q[e] <= phc_rrp_alloc_err_s0_q;
        end else begin
          phc_rrp_head_q[e] <= (phc_rrp_head_q[e] && !phc_rrp_grant[e]) || phc_rrp_head_set[e];
          phc_rrp_tail_q[e] <= phc_rrp_tail_q[e] && !phc_rrp_grant[e] && !phc_rrp_match[e];
          phc_rrp_complete_q[e] <= (phc_rrp_complete_q[e] && !phc_rrp_grant[e]) ||
              phc_rrp_done_set[e];
        end
      end

      // entry fields need no reset because each is written before a set flag lets it be read
      always @(posedge clk) begin
        if (phc_rrp_alloc_hit[e]) begin
          phc_rrp_id_q[e*ID_W+:ID_W] <= phc_rrp_alloc_id_s0_q;
          phc_rrp_last_q[e] <= phc_rrp_alloc_last_s0_q;
          phc_rrp_err_q[e] <= phc_rrp_alloc_err_s0_q;
        end
        if (phc_rrp_match[e]) begin
          phc_rrp_next_q[e*INDEX_W+:INDEX_W] <= phc_rrp_alloc_index_s0_q;
        end
      end
    end
  endgenerate

  // reorder buffer read, skipped for decerr
  assign phc_rrp_rd_en[0] = phc_rrp_grant_any && !phc_rrp_pick_index[SLOT_W] && !phc_rrp_pick_err;
  assign phc_rrp_rd_en[1] = phc_rrp_grant_any && phc_rrp_pick_index[SLOT_W] && !phc_rrp_pick_err;
  assign phc_rrp_rd_slot  = phc_rrp_pick_index[SLOT_W-1:0];

  // pick stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_rrp_pick_valid_s1_q <= 1'b0;
    end else begin
      phc_rrp_pick_valid_s1_q <= phc_rrp_grant_any;
    end
  end

  // the pick fields need no reset because they are read only while the valid register is set
  always @(posedge clk) begin
    if (phc_rrp_grant_any) begin
      phc_rrp_pick_index_s1_q <= phc_rrp_pick_index;
      phc_rrp_pick_id_s1_q    <= phc_rrp_pick_id;
      phc_rrp_pick_last_s1_q  <= phc_rrp_pick_last;
      phc_rrp_pick_err_s1_q   <= phc_rrp_pick_err;
    end
  end

  assign phc_rrp_pick_valid_s1 = phc_rrp_pick_valid_s1_q;
  assign phc_rrp_pick_pc_s1 = phc_rrp_pick_index_s1_q[SLOT_W];
  assign phc_rrp_pick_slot_s1 = phc_rrp_pick_index_s1_q[SLOT_W-1:0];
  assign phc_rrp_pick_id_s1 = phc_rrp_pick_id_s1_q;
  assign phc_rrp_pick_last_s1 = phc_rrp_pick_last_s1_q;
  assign phc_rrp_pick_err_s1 = phc_rrp_pick_err_s1_q;

endmodule
