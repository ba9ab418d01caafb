module phc_sch_cov (
    input logic clk,
    input logic rst_n,
    input logic batch_write,
    input logic batch_switch,
    input logic batch_done,
    input logic [5:0] wm_high,
    input logic [5:0] wm_low,
    input logic [6:0] read_count,
    input logic [5:0] write_count,
    input logic read_head_valid,
    input logic read_head_link,
    input logic read_progress,
    input logic read_over,
    input logic write_head_valid,
    input logic write_progress,
    input logic write_over,
    input logic read_insert,
    input logic write_insert,
    input logic insert_link,
    input logic read_promoted,
    input logic write_promoted,
    input logic read_column,
    input logic write_column,
    input logic read_column_head,
    input logic write_column_head,
    input logic [3:0] read_head_bank,
    input logic [3:0] write_head_bank,
    input logic row_from_queue,
    input logic row_is_act,
    input logic [3:0] row_bank,
    input logic [15:0] any_hit,
    input logic act_after_pre,
    input logic read_last_entry,
    input logic request_in_grant
);

  typedef enum int {
    TO_WRITE_EMPTY,
    TO_WRITE_NO_PROGRESS,
    TO_WRITE_LINK,
    TO_WRITE_HIGH,
    TO_WRITE_AGE,
    TO_READ_EMPTY,
    TO_READ_NO_PROGRESS,
    TO_READ_LOW,
    TO_READ_AGE
  } reason_t;

  typedef enum int {
    RAW_LINK,
    WAW_LINK,
    PROMOTED_READ_COLUMN,
    PROMOTED_WRITE_COLUMN,
    PROMOTED_READ_PRE,
    PROMOTED_WRITE_PRE,
    READ_QUEUE_FULL,
    WRITE_QUEUE_FULL,
    ACT_AFTER_PRE,
    READ_LAST_ENTRY,
    REQUEST_IN_GRANT
  } event_t;

  // every condition that holds when the batch switches
  covergroup cg_sch_batch with function sample (reason_t reason);
    cp_reason: coverpoint reason {
      bins to_write_read_empty = {TO_WRITE_EMPTY};
      bins to_write_no_progress = {TO_WRITE_NO_PROGRESS};
      bins to_write_linked_read = {TO_WRITE_LINK};
      bins to_write_high_watermark = {TO_WRITE_HIGH};
      bins to_write_write_age = {TO_WRITE_AGE};
      bins to_read_write_empty = {TO_READ_EMPTY};
      bins to_read_no_progress = {TO_READ_NO_PROGRESS};
      bins to_read_low_watermark = {TO_READ_LOW};
      bins to_read_read_age = {TO_READ_AGE};
    }
  endgroup

  // links, promoted heads and full queues
  covergroup cg_sch_issue with function sample (event_t kind);
    cp_event: coverpoint kind {
      bins raw_link = {RAW_LINK};
      bins waw_link = {WAW_LINK};
      bins promoted_read_column = {PROMOTED_READ_COLUMN};
      bins promoted_write_column = {PROMOTED_WRITE_COLUMN};
      bins promoted_read_pre = {PROMOTED_READ_PRE};
      bins promoted_write_pre = {PROMOTED_WRITE_PRE};
      bins read_queue_full = {READ_QUEUE_FULL};
      bins write_queue_full = {WRITE_QUEUE_FULL};
      bins act_after_pre = {ACT_AFTER_PRE};
      bins read_last_entry = {READ_LAST_ENTRY};
      bins request_in_grant = {REQUEST_IN_GRANT};
    }
  endgroup

  cg_sch_batch cov_sch_batch = new;
  cg_sch_issue cov_sch_issue = new;

  logic read_full_q;
  logic write_full_q;

  wire read_full = (read_count == 7'd64);
  wire write_full = (write_count == 6'd32);

  // a PRE that younger hits would hold back, taken for a promoted head
  wire promoted_pre = row_from_queue && !row_is_act && any_hit[row_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_full_q  <= 1'b0;
      write_full_q <= 1'b0;
    end else begin
      read_full_q  <= read_full;
      write_full_q <= write_full;

      if (batch_switch && !batch_write) begin
        if (!read_head_valid) cov_sch_batch.sample(TO_WRITE_EMPTY);
        if (!read_progress) cov_sch_batch.sample(TO_WRITE_NO_PROGRESS);
        if (read_head_link) cov_sch_batch.sample(TO_WRITE_LINK);
        if (batch_done && write_count >= wm_high) cov_sch_batch.sample(TO_WRITE_HIGH);
        if (batch_done && write_over) cov_sch_batch.sample(TO_WRITE_AGE);
      end
      if (batch_switch && batch_write) begin
        if (!write_head_valid) cov_sch_batch.sample(TO_READ_EMPTY);
        if (!write_progress) cov_sch_batch.sample(TO_READ_NO_PROGRESS);
        if (batch_done && write_count <= wm_low) cov_sch_batch.sample(TO_READ_LOW);
        if (batch_done && read_over) cov_sch_batch.sample(TO_READ_AGE);
      end

      if (read_insert && insert_link) cov_sch_issue.sample(RAW_LINK);
      if (write_insert && insert_link) cov_sch_issue.sample(WAW_LINK);
      if (read_promoted && read_column && read_column_head) cov_sch_issue.sample(PROMOTED_READ_COLUMN);
      if (write_promoted && write_column && write_column_head)
        cov_sch_issue.sample(PROMOTED_WRITE_COLUMN);
      if (read_promoted && promoted_pre && row_bank == read_head_bank)
        cov_sch_issue.sample(PROMOTED_READ_PRE);
      if (write_promoted && promoted_pre && row_bank == write_head_bank)
        cov_sch_issue.sample(PROMOTED_WRITE_PRE);
      if (read_full && !read_full_q) cov_sch_issue.sample(READ_QUEUE_FULL);
      if (write_full && !write_full_q) cov_sch_issue.sample(WRITE_QUEUE_FULL);
      if (act_after_pre) cov_sch_issue.sample(ACT_AFTER_PRE);
      if (read_last_entry) cov_sch_issue.sample(READ_LAST_ENTRY);
      if (request_in_grant) cov_sch_issue.sample(REQUEST_IN_GRANT);
    end
  end

endmodule

bind phc_sch phc_sch_cov u_phc_sch_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .batch_write      (phc_sch_batch_q),
    .batch_switch     (phc_sch_switch),
    .batch_done       (phc_sch_batch_done),
    .wm_high          (phc_sch_wm_high),
    .wm_low           (phc_sch_wm_low),
    .read_count       (phc_sch_rq_count_q),
    .write_count      (phc_sch_wq_count_q),
    .read_head_valid  (phc_sch_rq_head_valid_q),
    .read_head_link   (phc_sch_rq_head_link),
    .read_progress    (phc_sch_rq_progress),
    .read_over        (phc_sch_rq_over_q),
    .write_head_valid (phc_sch_wq_head_valid_q),
    .write_progress   (phc_sch_wq_progress),
    .write_over       (phc_sch_wq_over_q),
    .read_insert      (phc_fe_rq_valid),
    .write_insert     (phc_fe_wq_valid),
    .insert_link      (phc_sch_ins_link),
    .read_promoted    (phc_sch_promo_rd),
    .write_promoted   (phc_sch_promo_wr),
    .read_column      (phc_sch_rq_col_valid),
    .write_column     (phc_sch_wq_col_valid),
    .read_column_head (u_rq.u_queue.phc_sch_q_col_oh[0]),
    .write_column_head(u_wq.u_queue.phc_sch_q_col_oh[0]),
    .read_head_bank   (phc_sch_rq_head_bank_q),
    .write_head_bank  (phc_sch_wq_head_bank_q),
    .row_from_queue   (phc_sch_sel_sched && phc_sch_cur_row_valid),
    .row_is_act       (phc_sch_sched_act),
    .row_bank         (phc_sch_sched_bank),
    .any_hit          (phc_sch_any_hit_q),
    .act_after_pre    (phc_sch_sel_sched && phc_sch_sched_act &&
                       phc_sch_act_after_pre[phc_sch_sched_bank] &&
                       !phc_btt_act_ok[phc_sch_sched_bank]),
    .read_last_entry  (phc_sch_rq_col_valid && !phc_rrp_irf_ready),
    .request_in_grant (phc_ref_req_valid && phc_sch_ref_grant_q)
);
