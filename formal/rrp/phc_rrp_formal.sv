module phc_rrp_formal #(
    parameter integer SLOTS  = 2,
    parameter integer SLOT_W = 1
) (
    input logic                clk,
    input logic       phc_frm_take,
    input logic       phc_frm_pc,
    input logic       phc_frm_id,
    input logic       phc_frm_last,
    input logic       phc_frm_err,
    input logic [1:0] phc_frm_done,
    input logic [2*SLOT_W-1:0] phc_frm_done_slot,
    input logic       phc_frm_rready
);

  localparam integer ID_W = 1;
  localparam integer IDS = 2;
  localparam integer ENTRIES = 2 * SLOTS;
  localparam integer INDEX_W = 1 + SLOT_W;

  // reset in the first cycle only
  logic phc_frm_init_q = 1'b1;
  always_ff @(posedge clk) phc_frm_init_q <= 1'b0;
  wire rst_n = !phc_frm_init_q;

  // read-side slot allocators and allocation register, as in the front end
  logic [1:0] phc_frm_avail;
  logic [2*SLOT_W-1:0] phc_frm_next;
  logic phc_frm_free_valid;
  logic phc_frm_free_pc;
  logic [SLOT_W-1:0] phc_frm_free_slot;
  wire phc_frm_take_ok = phc_frm_take && phc_frm_avail[phc_frm_pc];

  genvar p;
  for (p = 0; p < 2; p++) begin : g_pc
    phc_fe_slot_alloc #(
        .SLOTS (SLOTS),
        .SLOT_W(SLOT_W)
    ) u_slots (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .phc_fe_slot_take      (phc_frm_take_ok && (phc_frm_pc == p)),
        .phc_fe_slot_release   (phc_frm_free_valid && (phc_frm_free_pc == p)),
        .phc_fe_slot_release_id(phc_frm_free_slot),
        .phc_fe_slot_avail     (phc_frm_avail[p]),
        .phc_fe_slot_next      (phc_frm_next[p*SLOT_W+:SLOT_W])
    );
  end

  logic phc_frm_alloc_valid_q;
  logic phc_frm_alloc_pc_q;
  logic [SLOT_W-1:0] phc_frm_alloc_slot_q;
  logic [ID_W-1:0] phc_frm_alloc_id_q;
  logic phc_frm_alloc_last_q;
  logic phc_frm_alloc_err_q;

  always_ff @(posedge clk) begin
    phc_frm_alloc_valid_q <= rst_n && phc_frm_take_ok;
    phc_frm_alloc_pc_q <= phc_frm_pc;
    phc_frm_alloc_slot_q <= phc_frm_next[phc_frm_pc*SLOT_W+:SLOT_W];
    phc_frm_alloc_id_q <= phc_frm_id;
    phc_frm_alloc_last_q <= phc_frm_last;
    phc_frm_alloc_err_q <= phc_frm_err;
  end

  // ordering table and output queue
  logic [1:0] phc_frm_rd_en;
  logic [SLOT_W-1:0] phc_frm_rd_slot;
  logic phc_frm_room;
  logic phc_frm_pick_valid;
  logic phc_frm_pick_pc;
  logic [SLOT_W-1:0] phc_frm_pick_slot;
  logic [ID_W-1:0] phc_frm_pick_id;
  logic phc_frm_pick_last;
  logic phc_frm_pick_err;
  logic [1:0][INDEX_W-1:0] phc_frm_rob_q;
  logic [ID_W-1:0] phc_frm_rid;
  logic [INDEX_W-1:0] phc_frm_rdata;
  logic [1:0] phc_frm_rresp;
  logic phc_frm_rlast;
  logic phc_frm_rvalid;

  phc_rrp_order #(
      .RQ_DEPTH(SLOTS),
      .SLOT_W  (SLOT_W),
      .ID_W    (ID_W)
  ) u_order (
      .clk                  (clk),
      .rst_n                (rst_n),
      .phc_fe_alloc_valid   (phc_frm_alloc_valid_q),
      .phc_fe_alloc_pc      (phc_frm_alloc_pc_q),
      .phc_fe_alloc_slot    (phc_frm_alloc_slot_q),
      .phc_fe_alloc_id      (phc_frm_alloc_id_q),
      .phc_fe_alloc_last    (phc_frm_alloc_last_q),
      .phc_fe_alloc_err     (phc_frm_alloc_err_q),
      .phc_rrp_done_valid   (phc_frm_done),
      .phc_rrp_done_slot    (phc_frm_done_slot),
      .phc_rrp_room         (phc_frm_room),
      .phc_rrp_rd_en        (phc_frm_rd_en),
      .phc_rrp_rd_slot      (phc_frm_rd_slot),
      .phc_rrp_pick_valid_s1(phc_frm_pick_valid),
      .phc_rrp_pick_pc_s1   (phc_frm_pick_pc),
      .phc_rrp_pick_slot_s1 (phc_frm_pick_slot),
      .phc_rrp_pick_id_s1   (phc_frm_pick_id),
      .phc_rrp_pick_last_s1 (phc_frm_pick_last),
      .phc_rrp_pick_err_s1  (phc_frm_pick_err)
  );

  // reorder buffer stand-in: a read returns its own index
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (phc_frm_rd_en[b]) phc_frm_rob_q[b] <= {b[0], phc_frm_rd_slot};
    end
  end

  phc_rrp_out #(
      .SLOT_W(SLOT_W),
      .ID_W  (ID_W),
      .DATA_W(INDEX_W)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .phc_rrp_pick_valid_s1(phc_frm_pick_valid),
      .phc_rrp_pick_pc_s1   (phc_frm_pick_pc),
      .phc_rrp_pick_slot_s1 (phc_frm_pick_slot),
      .phc_rrp_pick_id_s1   (phc_frm_pick_id),
      .phc_rrp_pick_last_s1 (phc_frm_pick_last),
      .phc_rrp_pick_err_s1  (phc_frm_pick_err),
      .phc_rrp_rd_data      (phc_frm_rob_q),
      .phc_rrp_room         (phc_frm_room),
      .phc_axi_rid          (phc_frm_rid),
      .phc_axi_rdata        (phc_frm_rdata),
      .phc_axi_rresp        (phc_frm_rresp),
      .phc_axi_rlast        (phc_frm_rlast),
      .phc_axi_rvalid       (phc_frm_rvalid),
      .phc_axi_rready       (phc_frm_rready),
      .phc_rrp_free_valid   (phc_frm_free_valid),
      .phc_rrp_free_pc      (phc_frm_free_pc),
      .phc_rrp_free_slot    (phc_frm_free_slot)
  );

  // ghost record of every allocated unit, with the units of its id that were outstanding when it
  // was allocated
  logic [ENTRIES-1:0] phc_frm_busy_q;
  logic [ENTRIES-1:0] phc_frm_done_q;
  logic [ENTRIES-1:0] phc_frm_entered_q;
  logic [ENTRIES-1:0] phc_frm_err_q;
  logic [ENTRIES-1:0] phc_frm_last_q;
  logic [ENTRIES-1:0][ID_W-1:0] phc_frm_id_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] phc_frm_older_q;
  logic phc_frm_beat_q;
  logic [ID_W-1:0] phc_frm_beat_id_q;
  logic [INDEX_W-1:0] phc_frm_beat_data_q;
  logic [1:0] phc_frm_beat_resp_q;
  logic phc_frm_beat_last_q;

  wire [INDEX_W-1:0] phc_frm_alloc_index = {phc_frm_alloc_pc_q, phc_frm_alloc_slot_q};
  wire [INDEX_W-1:0] phc_frm_free_index = {phc_frm_free_pc, phc_frm_free_slot};
  wire phc_frm_beat = phc_frm_rvalid && phc_frm_rready;
  wire [ENTRIES-1:0] phc_frm_free_vec = {{(ENTRIES - 1) {1'b0}}, phc_frm_free_valid} << phc_frm_free_index;

  logic [ENTRIES-1:0] phc_frm_done_hit;
  logic [ENTRIES-1:0] phc_frm_same_id;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      phc_frm_done_hit[i] = phc_frm_done[i/SLOTS] &&
          (phc_frm_done_slot[(i/SLOTS)*SLOT_W+:SLOT_W] == i[SLOT_W-1:0]);
      phc_frm_same_id[i] = phc_frm_busy_q[i] && (phc_frm_id_q[i] == phc_frm_alloc_id_q);
    end
  end

  always_ff @(posedge clk) begin
    if (phc_frm_init_q) begin
      phc_frm_busy_q <= '0;
      phc_frm_beat_q <= 1'b0;
    end else begin
      phc_frm_beat_q <= phc_frm_beat;
      if (phc_frm_beat) begin
        phc_frm_beat_id_q <= phc_frm_rid;
        phc_frm_beat_data_q <= phc_frm_rdata;
        phc_frm_beat_resp_q <= phc_frm_rresp;
        phc_frm_beat_last_q <= phc_frm_rlast;
      end
      for (int i = 0; i < ENTRIES; i++) begin
        if (phc_frm_done_hit[i]) phc_frm_done_q[i] <= 1'b1;
        if (phc_frm_busy_q[i]) phc_frm_entered_q[i] <= 1'b1;
        if (phc_frm_free_valid && (phc_frm_free_index == i)) phc_frm_busy_q[i] <= 1'b0;
        phc_frm_older_q[i] <= phc_frm_older_q[i] & ~phc_frm_free_vec;
        if (phc_frm_alloc_valid_q && (phc_frm_alloc_index == i)) begin
          phc_frm_busy_q[i] <= 1'b1;
          phc_frm_done_q[i] <= 1'b0;
          phc_frm_entered_q[i] <= 1'b0;
          phc_frm_err_q[i] <= phc_frm_alloc_err_q;
          phc_frm_last_q[i] <= phc_frm_alloc_last_q;
          phc_frm_id_q[i] <= phc_frm_alloc_id_q;
          phc_frm_older_q[i] <= phc_frm_same_id & ~phc_frm_free_vec;
        end
      end
    end
  end

  // completion contract of the capture blocks
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (phc_frm_done_hit[i]) begin
        assume (rst_n && phc_frm_busy_q[i] && phc_frm_entered_q[i] && !phc_frm_done_q[i] &&
                !phc_frm_err_q[i]);
      end
    end
  end

  // properties
  wire phc_frm_free_busy = phc_frm_busy_q[phc_frm_free_index];
  wire phc_frm_free_in_order = phc_frm_older_q[phc_frm_free_index] == '0;
  wire phc_frm_free_complete = phc_frm_done_q[phc_frm_free_index] || phc_frm_err_q[phc_frm_free_index];
  wire phc_frm_free_beat = (phc_frm_beat_id_q == phc_frm_id_q[phc_frm_free_index]) &&
      (phc_frm_beat_last_q == phc_frm_last_q[phc_frm_free_index]) &&
      (phc_frm_beat_resp_q == (phc_frm_err_q[phc_frm_free_index] ? 2'd3 : 2'd0)) &&
      (phc_frm_err_q[phc_frm_free_index] ? (phc_frm_beat_data_q == '0) :
      (phc_frm_beat_data_q == phc_frm_free_index));

  always_comb begin
    if (rst_n) begin
`ifdef PHC_FRM_ORDER
      a_order : assert (!phc_frm_free_valid || (phc_frm_free_busy && phc_frm_free_in_order));
      a_beat : assert (!phc_frm_free_valid || (phc_frm_free_beat && phc_frm_free_complete));
`endif
`ifdef PHC_FRM_ONCE
      a_free_once : assert (!phc_frm_free_valid || phc_frm_free_busy);
      a_free_per_beat : assert (phc_frm_free_valid == phc_frm_beat_q);
      a_reuse : assert (!phc_frm_alloc_valid_q || !phc_frm_busy_q[phc_frm_alloc_index]);
`endif
    end
  end

  // helper invariants: where every outstanding unit sits (allocation register, table, pick register,
  // output queue, release register) and the table's lists against the ghost order
  localparam integer BEAT_W = 1 + SLOT_W + ID_W + 2 + 1 + INDEX_W;
  localparam integer POS_W = 3;
  wire phc_frm_s0_valid = u_order.phc_rrp_alloc_valid_s0_q;
  wire [INDEX_W-1:0] phc_frm_s0_index = u_order.phc_rrp_alloc_index_s0_q;
  wire [2:0] phc_frm_queue_count = u_out.u_queue.phc_fifo_count_q;
  wire [1:0] phc_frm_queue_rd = u_out.u_queue.phc_fifo_rd_ptr_q;
  wire [1:0] phc_frm_queue_wr = u_out.u_queue.phc_fifo_wr_ptr_q;
  wire [INDEX_W-1:0] phc_frm_pick_index = u_order.phc_rrp_pick_index_s1_q;
  logic [2:0][BEAT_W-1:0] phc_frm_qmem;
  logic [ENTRIES-1:0][ID_W-1:0] phc_frm_tid;
  logic [ENTRIES-1:0][INDEX_W-1:0] phc_frm_tnext;
  logic [1:0][SLOTS-1:0] phc_frm_slot_free;
  logic [1:0][SLOT_W-1:0] phc_frm_slot_next;
  logic [1:0] phc_frm_slot_avail;
  always_comb begin
    for (int k = 0; k < 3; k++) phc_frm_qmem[k] = u_out.u_queue.phc_fifo_mem_q[k];
    for (int i = 0; i < ENTRIES; i++) begin
      phc_frm_tid[i] = u_order.phc_rrp_id_q[i*ID_W+:ID_W];
      phc_frm_tnext[i] = u_order.phc_rrp_next_q[i*INDEX_W+:INDEX_W];
    end
    phc_frm_slot_free[0] = g_pc[0].u_slots.phc_fe_slot_free_q;
    phc_frm_slot_free[1] = g_pc[1].u_slots.phc_fe_slot_free_q;
    phc_frm_slot_next[0] = g_pc[0].u_slots.phc_fe_slot_next_q;
    phc_frm_slot_next[1] = g_pc[1].u_slots.phc_fe_slot_next_q;
    phc_frm_slot_avail[0] = g_pc[0].u_slots.phc_fe_slot_avail_q;
    phc_frm_slot_avail[1] = g_pc[1].u_slots.phc_fe_slot_avail_q;
  end

  // pipeline positions: 0 release register, 1 to 3 queue entries, 4 pick register
  logic [ENTRIES-1:0] phc_frm_in_pipe;
  logic [ENTRIES-1:0] phc_frm_twice;
  logic [ENTRIES-1:0][POS_W-1:0] phc_frm_pos;
  logic [ENTRIES-1:0] phc_frm_in_table;
  logic phc_frm_pipe_ok;
  always_comb begin
    phc_frm_in_pipe = '0;
    phc_frm_twice = '0;
    phc_frm_pos = '0;
    phc_frm_pipe_ok = 1'b1;
    for (int n = 0; n < 5; n++) begin
      logic v;
      logic [INDEX_W-1:0] x;
      logic [BEAT_W-1:0] b;
      logic [1:0] k;
      v = 1'b0;
      x = '0;
      b = '0;
      k = '0;
      if (n == 0) begin
        v = phc_frm_free_valid;
        x = phc_frm_free_index;
      end else if (n < 4) begin
        k = 2'((32'(phc_frm_queue_rd) + n - 1) % 3);
        v = (n - 1) < phc_frm_queue_count;
        b = phc_frm_qmem[k];
        x = b[BEAT_W-1-:INDEX_W];
      end else begin
        v = phc_frm_pick_valid;
        x = phc_frm_pick_index;
      end
      if (v) begin
        if (phc_frm_in_pipe[x]) phc_frm_twice[x] = 1'b1;
        phc_frm_in_pipe[x] = 1'b1;
        phc_frm_pos[x] = POS_W'(n);
        if (!(phc_frm_busy_q[x] && phc_frm_entered_q[x] && (phc_frm_done_q[x] || phc_frm_err_q[x]))) begin
          phc_frm_pipe_ok = 1'b0;
        end
        if ((n > 0) && (n < 4)) begin
          if (!((b[BEAT_W-1-INDEX_W-:ID_W] == phc_frm_id_q[x]) &&
                (b[INDEX_W+1+:2] == (phc_frm_err_q[x] ? 2'd3 : 2'd0)) &&
                (b[INDEX_W] == phc_frm_last_q[x]) &&
                (b[INDEX_W-1:0] == (phc_frm_err_q[x] ? INDEX_W'(0) : x)))) begin
            phc_frm_pipe_ok = 1'b0;
          end
        end
        if (n == 4) begin
          if (!((phc_frm_pick_id == phc_frm_id_q[x]) && (phc_frm_pick_last == phc_frm_last_q[x]) &&
                (phc_frm_pick_err == phc_frm_err_q[x]) &&
                (phc_frm_err_q[x] || (phc_frm_rob_q[x[INDEX_W-1]] == x)))) begin
            phc_frm_pipe_ok = 1'b0;
          end
        end
      end
    end
    phc_frm_in_table = phc_frm_busy_q & phc_frm_entered_q & ~phc_frm_in_pipe;
  end

  // ghost order: per id a strict total order over outstanding units
  logic phc_frm_older_ok;
  logic phc_frm_table_ok;
  always_comb begin
    phc_frm_older_ok = 1'b1;
    phc_frm_table_ok = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      if (phc_frm_busy_q[i]) begin
        if ((phc_frm_older_q[i] & ~phc_frm_busy_q) != '0) phc_frm_older_ok = 1'b0;
        if (phc_frm_older_q[i][i]) phc_frm_older_ok = 1'b0;
        if (phc_frm_done_q[i] && (!phc_frm_entered_q[i] || phc_frm_err_q[i])) phc_frm_older_ok = 1'b0;
        for (int j = 0; j < ENTRIES; j++) begin
          if (phc_frm_busy_q[j] && (i != j)) begin
            if (phc_frm_id_q[i] == phc_frm_id_q[j]) begin
              if (phc_frm_older_q[i][j] == phc_frm_older_q[j][i]) phc_frm_older_ok = 1'b0;
            end else begin
              if (phc_frm_older_q[i][j]) phc_frm_older_ok = 1'b0;
            end
            for (int k = 0; k < ENTRIES; k++) begin
              if (phc_frm_older_q[i][j] && phc_frm_older_q[j][k] && !phc_frm_older_q[i][k]) begin
                phc_frm_older_ok = 1'b0;
              end
            end
            // pipeline ahead of the table, and in order within itself
            if (phc_frm_older_q[i][j] && phc_frm_in_pipe[i] && !phc_frm_in_pipe[j]) phc_frm_older_ok = 1'b0;
            if (phc_frm_older_q[i][j] && phc_frm_in_pipe[i] && phc_frm_in_pipe[j] &&
                (phc_frm_pos[i] < phc_frm_pos[j])) begin
              phc_frm_older_ok = 1'b0;
            end
          end
        end
      end
      // table entries
      if (phc_frm_in_table[i]) begin
        logic found;
        if (!((phc_frm_tid[i] == phc_frm_id_q[i]) &&
              (u_order.phc_rrp_last_q[i] == phc_frm_last_q[i]) &&
              (u_order.phc_rrp_err_q[i] == phc_frm_err_q[i]) &&
              (u_order.phc_rrp_complete_q[i] == (phc_frm_done_q[i] || phc_frm_err_q[i])) &&
              (u_order.phc_rrp_head_q[i] == ((phc_frm_older_q[i] & phc_frm_in_table) == '0)))) begin
          phc_frm_table_ok = 1'b0;
        end
        found = 1'b0;
        for (int j = 0; j < ENTRIES; j++) begin
          if (phc_frm_in_table[j] && phc_frm_older_q[j][i]) begin
            found = 1'b1;
            // the successor is the oldest of the younger units
            if (((phc_frm_older_q[j] & phc_frm_in_table & ~phc_frm_older_q[i]) == (ENTRIES'(1) << i)) &&
                (phc_frm_tnext[i] != INDEX_W'(j))) begin
              phc_frm_table_ok = 1'b0;
            end
          end
        end
        if (u_order.phc_rrp_tail_q[i] == found) phc_frm_table_ok = 1'b0;
      end else begin
        if (u_order.phc_rrp_head_q[i] || u_order.phc_rrp_tail_q[i] || u_order.phc_rrp_complete_q[i]) begin
          phc_frm_table_ok = 1'b0;
        end
      end
    end
  end

  // allocation register, allocators and the table's allocation stage
  logic phc_frm_front_ok;
  always_comb begin
    phc_frm_front_ok = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      if ((phc_frm_busy_q[i] && !phc_frm_entered_q[i]) != (phc_frm_s0_valid && (phc_frm_s0_index == i))) begin
        phc_frm_front_ok = 1'b0;
      end
      if (phc_frm_slot_free[i/SLOTS][i%SLOTS] ==
          (phc_frm_busy_q[i] || (phc_frm_alloc_valid_q && (phc_frm_alloc_index == i)))) begin
        phc_frm_front_ok = 1'b0;
      end
      // the unit in the allocation stage is the youngest of its id
      if (phc_frm_s0_valid && phc_frm_busy_q[i] && (i != phc_frm_s0_index) &&
          (phc_frm_id_q[i] == phc_frm_id_q[phc_frm_s0_index]) && !phc_frm_older_q[phc_frm_s0_index][i]) begin
        phc_frm_front_ok = 1'b0;
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (phc_frm_slot_avail[b] != (|phc_frm_slot_free[b])) phc_frm_front_ok = 1'b0;
      if (phc_frm_slot_avail[b] && !phc_frm_slot_free[b][phc_frm_slot_next[b]]) phc_frm_front_ok = 1'b0;
    end
    if (phc_frm_s0_valid &&
        !((u_order.phc_rrp_alloc_id_s0_q == phc_frm_id_q[phc_frm_s0_index]) &&
          (u_order.phc_rrp_alloc_last_s0_q == phc_frm_last_q[phc_frm_s0_index]) &&
          (u_order.phc_rrp_alloc_err_s0_q == phc_frm_err_q[phc_frm_s0_index]))) begin
      phc_frm_front_ok = 1'b0;
    end
  end

  wire phc_frm_queue_ok = (phc_frm_queue_count <= 3'd3) && (phc_frm_queue_rd <= 2'd2) &&
      (phc_frm_queue_wr <= 2'd2) &&
      (phc_frm_queue_count + {2'd0, phc_frm_pick_valid} <= 3'd3) &&
      (phc_frm_queue_wr == 2'((32'(phc_frm_queue_rd) + 32'(phc_frm_queue_count)) % 3)) &&
      (phc_frm_free_valid == phc_frm_beat_q);

  always_comb begin
    if (rst_n) begin
      h_pipe : assert (phc_frm_pipe_ok && (phc_frm_twice == '0));
      h_older : assert (phc_frm_older_ok);
      h_table : assert (phc_frm_table_ok);
      h_front : assert (phc_frm_front_ok);
      h_queue : assert (phc_frm_queue_ok);
    end
  end

  // nothing lost: every outstanding unit sits in exactly one place, in the table as a head or behind
  // the next pointer of its predecessor, and a complete head is granted whenever there is room
  logic phc_frm_kept;
  always_comb begin
    phc_frm_kept = (phc_frm_twice == '0);
    for (int i = 0; i < ENTRIES; i++) begin
      logic linked;
      linked = u_order.phc_rrp_head_q[i];
      for (int j = 0; j < ENTRIES; j++) begin
        if (phc_frm_in_table[j] && !u_order.phc_rrp_tail_q[j] && (phc_frm_tnext[j] == INDEX_W'(i))) begin
          linked = 1'b1;
        end
      end
      if (phc_frm_busy_q[i] && !((phc_frm_s0_valid && (phc_frm_s0_index == i)) || phc_frm_in_pipe[i] ||
          (phc_frm_entered_q[i] && linked))) begin
        phc_frm_kept = 1'b0;
      end
      if (phc_frm_in_pipe[i] && !phc_frm_busy_q[i]) phc_frm_kept = 1'b0;
    end
  end
  wire phc_frm_progress = !((|(u_order.phc_rrp_head_q & u_order.phc_rrp_complete_q)) && phc_frm_room) ||
      u_order.phc_rrp_grant_any;

  always_comb begin
    if (rst_n) begin
`ifdef PHC_FRM_LOST
      a_kept : assert (phc_frm_kept);
      a_progress : assert (phc_frm_progress);
`endif
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      c_full : cover (&phc_frm_busy_q);
      c_same_id_cross : cover (phc_frm_free_valid && phc_frm_free_pc && phc_frm_older_q[0][phc_frm_free_index]);
      c_cross_order : cover (phc_frm_free_valid && (phc_frm_free_pc != phc_frm_pick_pc) && phc_frm_pick_valid &&
          (phc_frm_id_q[phc_frm_free_index] == phc_frm_pick_id));
    end
  end

endmodule
