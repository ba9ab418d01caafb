module phc_fe_slot_alloc #(
    parameter integer SLOTS  = 32,
    parameter integer SLOT_W = 5
) (
    clk,
    rst_n,
    phc_fe_slot_take,
    phc_fe_slot_release,
    phc_fe_slot_release_id,
    phc_fe_slot_avail,
    phc_fe_slot_next
);

  input wire clk;
  input wire rst_n;
  input wire phc_fe_slot_take;
  input wire phc_fe_slot_release;
  input wire [SLOT_W-1:0] phc_fe_slot_release_id;
  output wire phc_fe_slot_avail;
  output wire [SLOT_W-1:0] phc_fe_slot_next;

  reg [SLOTS-1:0] phc_fe_slot_free_q;
  reg [SLOT_W-1:0] phc_fe_slot_next_q;
  reg phc_fe_slot_avail_q;

  wire [SLOTS-1:0] phc_fe_slot_release_onehot =
      {{(SLOTS - 1) {1'b0}}, phc_fe_slot_release} << phc_fe_slot_release_id;
  wire [SLOTS-1:0] phc_fe_slot_next_onehot = {{(SLOTS - 1) {1'b0}}, 1'b1} << phc_fe_slot_next_q;
  wire [SLOTS-1:0] phc_fe_slot_pool = phc_fe_slot_free_q | phc_fe_slot_release_onehot;
  wire [SLOTS-1:0] phc_fe_slot_rest = phc_fe_slot_pool & ~phc_fe_slot_next_onehot;

  // lowest free slot, with and without the current candidate
  reg [SLOT_W-1:0] phc_fe_slot_pool_first;
  reg [SLOT_W-1:0] phc_fe_slot_rest_first;
  integer i;
  always @(*) begin
    phc_fe_slot_pool_first = {SLOT_W{1'b0}};
    phc_fe_slot_rest_first = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (phc_fe_slot_pool[i]) begin
        phc_fe_slot_pool_first = i[SLOT_W-1:0];
      end
      if (phc_fe_slot_rest[i]) begin
        phc_fe_slot_rest_first = i[SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phc_fe_slot_free_q  <= {SLOTS{1'b1}};
      phc_fe_slot_next_q  <= {SLOT_W{1'b0}};
      phc_fe_slot_avail_q <= 1'b1;
    end else if (phc_fe_slot_take) begin
      phc_fe_slot_free_q  <= phc_fe_slot_rest;
      phc_fe_slot_next_q  <= phc_fe_slot_rest_first;
      phc_fe_slot_avail_q <= |phc_fe_slot_rest;
    end else begin
      phc_fe_slot_free_q  <= phc_fe_slot_pool;
      phc_fe_slot_next_q  <= phc_fe_slot_pool_first;
      phc_fe_slot_avail_q <= |phc_fe_slot_pool;
    end
  end

  assign phc_fe_slot_avail = phc_fe_slot_avail_q;
  assign phc_fe_slot_next  = phc_fe_slot_next_q;

endmodule
