`timescale 1ps / 1ps

module phc_clkgen (
    output logic clk,
    input logic clk_req,
    input logic [1:0] clk_point,
    output logic clk_ack,
    output logic [1:0] clk_ack_point,
    output logic [1:0] point
);
  import phc_dev_pkg::*;

  longint half_ps = PERIOD_PS[0] / 2;
  bit stale_enable = 1'b0;
  bit ack_held = 1'b0;
  int delay_min = 10;
  int delay_max = 60;
  int unsigned changes = 0;
  int unsigned stale_acks = 0;

  initial begin
    clk = 1'b0;
    clk_ack = 1'b0;
    clk_ack_point = 2'd0;
    point = 2'd0;
  end

  // half_ps is never zero, it only takes values from PERIOD_PS
  /* verilator lint_off ZERODLY */
  always begin
    #(half_ps) clk = ~clk;
  end
  /* verilator lint_on ZERODLY */

  // the new period starts with the next low phase
  task automatic run_at(input logic [1:0] target);
    @(posedge clk);
    half_ps = PERIOD_PS[target] / 2;
    point   = target;
    changes++;
  endtask

  // jump to a point outside the handshake, as a reset while the clock runs slow
  task automatic force_point(input logic [1:0] target);
    if (target > 2'd2) begin
      report_error("clock point", $sformatf("point %0d does not exist", target));
      return;
    end
    half_ps = PERIOD_PS[target] / 2;
    point   = target;
  endtask

  // finish a request dropped in mid-change and acknowledge it with its own point
  task automatic stale_ack_mode(input bit enable);
    stale_enable = enable;
  endtask

  task automatic set_delay(input int min_cycles, input int max_cycles);
    delay_min = min_cycles;
    delay_max = max_cycles;
  endtask

  // keep the next acknowledge back, for example until an APB write has landed
  task automatic hold_ack(input bit enable);
    ack_held = enable;
  endtask

  // four-phase handshake
  initial begin
    logic [1:0] target;
    bit dropped;
    int wait_cycles;
    forever begin
      wait (clk_req === 1'b1);
      target = clk_point;
      if (target > 2'd2) begin
        report_error("clock point", $sformatf("request for point %0d", target));
        wait (clk_req !== 1'b1);
        continue;
      end

      dropped = 1'b0;
      wait_cycles = $urandom_range(delay_max, delay_min);
      while (wait_cycles > 0 || (ack_held && !dropped)) begin
        @(posedge clk);
        if (wait_cycles > 0) wait_cycles--;
        if (clk_req !== 1'b1) dropped = 1'b1;
        else if (!dropped && clk_point !== target)
          report_error("clock request", $sformatf(
                       "clk_point moved from %0d to %0d while clk_req was high", target, clk_point
                       ));
      end
      if (dropped && !stale_enable) continue;

      run_at(target);
      repeat (4) @(posedge clk);
      clk_ack_point = target;
      #100 clk_ack = 1'b1;
      if (dropped) stale_acks++;

      wait (clk_req !== 1'b1);
      wait_cycles = $urandom_range(delay_max, delay_min);
      repeat (wait_cycles) @(posedge clk);
      #100 clk_ack = 1'b0;
    end
  end

  // the requester must wait for the acknowledge to fall
  always @(posedge clk_req) begin
    if (clk_ack === 1'b1) report_error("clock request", "clk_req rose while clk_ack was high");
  end

endmodule
