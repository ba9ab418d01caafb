module phc_fe_cov (
    input logic clk,
    input logic rst_n,
    input logic phc_fpu_fe_enable,
    input logic phc_fe_map_mode,
    input logic [74:0] phc_fe_hash,
    input logic [1:0] phc_fe_rq_valid,
    input logic [1:0] phc_fe_wq_valid,
    input logic rd_ar_full,
    input logic rd_unit_valid,
    input logic rd_unit_pc,
    input logic rd_unit_first,
    input logic [1:0] rd_slot_avail,
    input logic wr_aw_full,
    input logic [4:0] wr_outstanding,
    input logic wr_w_valid,
    input logic wr_beat_valid,
    input logic wr_beat_pc,
    input logic wr_beat_err,
    input logic wr_beat_first,
    input logic [1:0] wr_slot_avail
);

  localparam int B_LIMIT = 16;

  typedef enum int {
    LIMIT_ROB_PC0,
    LIMIT_ROB_PC1,
    LIMIT_WDB_PC0,
    LIMIT_WDB_PC1,
    LIMIT_AR_FIFO,
    LIMIT_AW_FIFO,
    LIMIT_B_OUTSTANDING,
    LIMIT_FREEZE_READ,
    LIMIT_FREEZE_WRITE
  } limit_t;

  // mapping of every unit sent to a queue
  covergroup cg_fe_map with function sample (bit mode, bit hash_on, bit write);
    cp_mode: coverpoint mode {bins mode0 = {0}; bins mode1 = {1};}
    cp_hash: coverpoint hash_on {bins hash_off = {0}; bins hash_on = {1};}
    cp_write: coverpoint write {bins read = {0}; bins write = {1};}
    x_mode_hash: cross cp_mode, cp_hash;
  endgroup

  // the front end at one of its limits, on the first cycle of each stall
  covergroup cg_fe_limit with function sample (limit_t limit);
    cp_limit: coverpoint limit {
      bins rob_full_pc0 = {LIMIT_ROB_PC0};
      bins rob_full_pc1 = {LIMIT_ROB_PC1};
      bins wdb_full_pc0 = {LIMIT_WDB_PC0};
      bins wdb_full_pc1 = {LIMIT_WDB_PC1};
      bins ar_fifo_full = {LIMIT_AR_FIFO};
      bins aw_fifo_full = {LIMIT_AW_FIFO};
      bins b_outstanding_full = {LIMIT_B_OUTSTANDING};
      bins freeze_mid_read_burst = {LIMIT_FREEZE_READ};
      bins freeze_mid_write_burst = {LIMIT_FREEZE_WRITE};
    }
  endgroup

  cg_fe_map cov_fe_map = new;
  cg_fe_limit cov_fe_limit = new;

  logic [8:0] limit_d;
  logic [8:0] limit_q;

  always_comb begin
    limit_d = '0;
    limit_d[LIMIT_ROB_PC0] = rd_unit_valid && !rd_unit_pc && !rd_slot_avail[0];
    limit_d[LIMIT_ROB_PC1] = rd_unit_valid && rd_unit_pc && !rd_slot_avail[1];
    limit_d[LIMIT_WDB_PC0] = wr_w_valid && wr_beat_valid && !wr_beat_err && !wr_beat_pc &&
        !wr_slot_avail[0];
    limit_d[LIMIT_WDB_PC1] = wr_w_valid && wr_beat_valid && !wr_beat_err && wr_beat_pc &&
        !wr_slot_avail[1];
    limit_d[LIMIT_AR_FIFO] = rd_ar_full;
    limit_d[LIMIT_AW_FIFO] = wr_aw_full;
    limit_d[LIMIT_B_OUTSTANDING] = (wr_outstanding == 5'(B_LIMIT));
    limit_d[LIMIT_FREEZE_READ] = !phc_fpu_fe_enable && rd_unit_valid && !rd_unit_first;
    limit_d[LIMIT_FREEZE_WRITE] = !phc_fpu_fe_enable && wr_beat_valid && !wr_beat_first;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else begin
      limit_q <= limit_d;
      for (int i = 0; i < 9; i++) if (limit_d[i] && !limit_q[i]) cov_fe_limit.sample(limit_t'(i));
      if (|phc_fe_rq_valid) cov_fe_map.sample(phc_fe_map_mode, |phc_fe_hash, 1'b0);
      if (|phc_fe_wq_valid) cov_fe_map.sample(phc_fe_map_mode, |phc_fe_hash, 1'b1);
    end
  end

endmodule

bind phc_fe phc_fe_cov u_phc_fe_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .phc_fpu_fe_enable(phc_fpu_fe_enable),
    .phc_fe_map_mode  (phc_fe_map_mode),
    .phc_fe_hash      (phc_fe_hash),
    .phc_fe_rq_valid  (phc_fe_rq_valid),
    .phc_fe_wq_valid  (phc_fe_wq_valid),
    .rd_ar_full       (u_rd.phc_fe_rd_ar_full),
    .rd_unit_valid    (u_rd.phc_fe_rd_unit_valid),
    .rd_unit_pc       (u_rd.phc_fe_rd_unit_pc),
    .rd_unit_first    (u_rd.phc_fe_rd_unit_first),
    .rd_slot_avail    (u_rd.phc_fe_rd_slot_avail),
    .wr_aw_full       (u_wr.phc_fe_wr_aw_full),
    .wr_outstanding   (u_wr.phc_fe_wr_outstanding_q),
    .wr_w_valid       (u_wr.phc_axi_wvalid),
    .wr_beat_valid    (u_wr.phc_fe_wr_beat_valid),
    .wr_beat_pc       (u_wr.phc_fe_wr_beat_pc),
    .wr_beat_err      (u_wr.phc_fe_wr_beat_err),
    .wr_beat_first    (u_wr.phc_fe_wr_beat_first),
    .wr_slot_avail    (u_wr.phc_fe_wr_slot_avail)
);
