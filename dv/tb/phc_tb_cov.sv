`timescale 1ps / 1ps

// the cover points read the bound checkers, which the gate-level build leaves out
`ifndef PHC_GATE

module phc_tb_cov (
    input logic clk,
    input logic rst_n,
    input logic dev_reset_n,
    input logic [1:0] row_valid,
    input logic [7:0] row_type,
    input logic [1:0] col_valid,
    input logic [3:0] col_type,
    input logic ar_valid,
    input logic ar_ready,
    input logic [7:0] ar_len,
    input logic [2:0] ar_size,
    input logic [1:0] ar_burst,
    input logic aw_valid,
    input logic aw_ready,
    input logic [7:0] aw_len,
    input logic [2:0] aw_size,
    input logic [1:0] aw_burst,
    input logic w_valid,
    input logic w_ready,
    input logic r_valid,
    input logic r_ready,
    input logic [1:0] r_resp,
    input logic b_valid,
    input logic b_ready,
    input logic [1:0] b_resp,
    input logic drain_stop,
    input logic drain_hold,
    input logic [1:0] ref_run,
    input logic [1:0] ref_hot,
    input logic [1:0][15:0] ref_interval,
    input logic [1:0][15:0] ref_last_full,
    input logic [1:0][15:0] ref_last_half
);

  localparam int LONG_STALL = 16;

  typedef enum int {
    CHANNEL_AR,
    CHANNEL_AW,
    CHANNEL_W,
    CHANNEL_R,
    CHANNEL_B
  } channel_t;

  // phy commands per pseudo-channel
  covergroup cg_phy_row with function sample (bit pc, bit [3:0] kind);
    cp_pc: coverpoint pc {bins pc0 = {0}; bins pc1 = {1};}
    cp_kind: coverpoint kind {
      bins act = {0};
      bins pre = {1};
      bins prea = {2};
      bins refab = {3};
      bins refpb = {4};
      bins mrs = {5};
      bins pde = {6};
      bins pdx = {7};
      bins sre = {8};
      bins srx = {9};
    }
    x_pc_kind: cross cp_pc, cp_kind;
  endgroup

  covergroup cg_phy_col with function sample (bit pc, bit [1:0] kind);
    cp_pc: coverpoint pc {bins pc0 = {0}; bins pc1 = {1};}
    cp_kind: coverpoint kind {
      bins rd = {0};
      bins rda = {1};
      bins wr = {2};
      bins wra = {3};
    }
    x_pc_kind: cross cp_pc, cp_kind;
  endgroup

  // bursts at the address handshake
  covergroup cg_axi_burst with function sample (bit write, bit [1:0] kind, bit [2:0] size,
                                                 bit [7:0] len);
    cp_write: coverpoint write {bins read = {0}; bins write = {1};}
    cp_kind: coverpoint kind {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_size: coverpoint size {bins size[] = {[0 : 6]};}
    cp_len: coverpoint len {
      bins single = {0};
      bins short_burst = {[1 : 15]};
      bins long_burst = {[16 : 254]};
      bins longest = {255};
    }
    x_kind_size: cross cp_kind, cp_size;
    x_kind_len: cross cp_kind, cp_len;
    x_write_kind: cross cp_write, cp_kind;
  endgroup

  // responses
  covergroup cg_axi_resp with function sample (bit write, bit [1:0] resp);
    cp_write: coverpoint write {bins read = {0}; bins write = {1};}
    cp_resp: coverpoint resp {bins okay = {0}; bins decerr = {3};}
    x_write_resp: cross cp_write, cp_resp;
  endgroup

  // handshakes held off, by the port (AR, AW, W) or by the master (R, B)
  covergroup cg_axi_stall with function sample (channel_t channel, int cycles);
    cp_channel: coverpoint channel {
      bins ar = {CHANNEL_AR};
      bins aw = {CHANNEL_AW};
      bins w = {CHANNEL_W};
      bins r = {CHANNEL_R};
      bins b = {CHANNEL_B};
    }
    cp_cycles: coverpoint cycles {bins short_stall = {[1 : LONG_STALL - 1]}; bins long_stall = {[LONG_STALL : $]};}
    x_channel_cycles: cross cp_channel, cp_cycles;
  endgroup

  // refresh tick due in a switch drain decision, by its distance from the stopped cycle
  covergroup cg_drain_tick with function sample (bit pc, int lead, bit resumed);
    cp_pc: coverpoint pc {bins pc0 = {0}; bins pc1 = {1};}
    cp_lead: coverpoint lead {bins first_held = {2}; bins second_held = {1}; bins stopped = {0};}
    cp_outcome: coverpoint resumed {bins completed = {0}; bins resumed = {1};}
    x_lead_outcome: cross cp_lead, cp_outcome;
  endgroup

  cg_phy_row cov_phy_row = new;
  cg_phy_col cov_phy_col = new;
  cg_axi_burst cov_axi_burst = new;
  cg_axi_resp cov_axi_resp = new;
  cg_axi_stall cov_axi_stall = new;
  cg_drain_tick cov_drain_tick = new;

  int stall_run[5];

  function automatic void stall_step(channel_t channel, logic valid, logic ready);
    if (valid === 1'b1 && ready !== 1'b1) begin
      stall_run[channel]++;
    end else begin
      if (stall_run[channel] != 0) cov_axi_stall.sample(channel, stall_run[channel]);
      stall_run[channel] = 0;
    end
  endfunction

  // A tick cannot be seen at the ports, so it is taken from each refresh engine's interval count,
  // which ticks at the last value of its period, or of the half period while the flag is high.
  logic [1:0] tick_due;
  logic [1:0] tick_due_q[3];
  logic stop_q;
  int drain_ticks[3];
  always_comb
    for (int pc = 0; pc < 2; pc++)
      tick_due[pc] = ref_run[pc] && (ref_hot[pc] ? ref_interval[pc] >= ref_last_half[pc] :
          ref_interval[pc] == ref_last_full[pc]);

  // the stopped cycle is known only in the cycle after it, when the drain completes or resumes
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      stop_q <= 1'b0;
      foreach (tick_due_q[i]) tick_due_q[i] <= '0;
    end else begin
      if (stop_q)
        for (int pc = 0; pc < 2; pc++)
          for (int lead = 0; lead < 3; lead++)
            if (tick_due_q[lead][pc]) begin
              cov_drain_tick.sample(pc[0], lead, !drain_hold);
              drain_ticks[lead]++;
            end
      stop_q <= drain_stop;
      tick_due_q[0] <= tick_due;
      tick_due_q[1] <= tick_due_q[0];
      tick_due_q[2] <= tick_due_q[1];
    end
  end

  final
    if (drain_ticks[0] + drain_ticks[1] + drain_ticks[2] != 0)
      $display("refresh ticks due in switch drain decisions: %0d stopped cycle, %0d and %0d before it",
               drain_ticks[0], drain_ticks[1], drain_ticks[2]);

  always @(posedge clk) begin
    if (dev_reset_n === 1'b1) begin
      for (int pc = 0; pc < 2; pc++) begin
        if (row_valid[pc] === 1'b1) cov_phy_row.sample(pc[0], row_type[pc*4+:4]);
        if (col_valid[pc] === 1'b1) cov_phy_col.sample(pc[0], col_type[pc*2+:2]);
      end
    end

    if (rst_n === 1'b1) begin
      if (ar_valid && ar_ready) cov_axi_burst.sample(1'b0, ar_burst, ar_size, ar_len);
      if (aw_valid && aw_ready) cov_axi_burst.sample(1'b1, aw_burst, aw_size, aw_len);
      if (r_valid && r_ready) cov_axi_resp.sample(1'b0, r_resp);
      if (b_valid && b_ready) cov_axi_resp.sample(1'b1, b_resp);
      stall_step(CHANNEL_AR, ar_valid, ar_ready);
      stall_step(CHANNEL_AW, aw_valid, aw_ready);
      stall_step(CHANNEL_W, w_valid, w_ready);
      stall_step(CHANNEL_R, r_valid, r_ready);
      stall_step(CHANNEL_B, b_valid, b_ready);
    end else begin
      foreach (stall_run[i]) stall_run[i] = 0;
    end
  end

endmodule

bind phc_tb_top phc_tb_cov u_phc_tb_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .dev_reset_n(dev_reset_n),
    .row_valid  (row_valid),
    .row_type   (row_type),
    .col_valid  (col_valid),
    .col_type   (col_type),
    .ar_valid   (axi.arvalid),
    .ar_ready   (axi.arready),
    .ar_len     (axi.arlen),
    .ar_size    (axi.arsize),
    .ar_burst   (axi.arburst),
    .aw_valid   (axi.awvalid),
    .aw_ready   (axi.awready),
    .aw_len     (axi.awlen),
    .aw_size    (axi.awsize),
    .aw_burst   (axi.awburst),
    .w_valid    (axi.wvalid),
    .w_ready    (axi.wready),
    .r_valid    (axi.rvalid),
    .r_ready    (axi.rready),
    .r_resp     (axi.rresp),
    .b_valid    (axi.bvalid),
    .b_ready    (axi.bready),
    .b_resp     (axi.bresp),
    .drain_stop (u_dut.u_phc_fpu_chk.phc_fpu_ref_freeze),
    .drain_hold (u_dut.u_phc_fpu_chk.phc_fpu_sch_hold),
    .ref_run    ({u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_fpu_ref_run,
                  u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_fpu_ref_run}),
    .ref_hot    ({u_dut.g_pc[1].u_ref.u_phc_ref_cov.phc_temp_hot,
                  u_dut.g_pc[0].u_ref.u_phc_ref_cov.phc_temp_hot}),
    .ref_interval({u_dut.g_pc[1].u_ref.u_phc_ref_cov.phc_ref_interval_q,
                   u_dut.g_pc[0].u_ref.u_phc_ref_cov.phc_ref_interval_q}),
    .ref_last_full({u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_last_full_q,
                   u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_last_full_q}),
    .ref_last_half({u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_last_half_q,
                   u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_last_half_q})
);

`endif
