module phc_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        phc_apb_psel,
    input logic        phc_apb_penable,
    input logic        phc_apb_pwrite,
    input logic [11:0] phc_apb_paddr,
    input logic [31:0] phc_apb_pwdata,
    input logic [ 3:0] phc_apb_pstrb,
    input logic [31:0] phc_apb_prdata,
    input logic        phc_apb_pready,
    input logic        phc_apb_pslverr,
    input logic        phc_regs_switch_req,
    input logic        phc_fpu_switch_busy,
    input logic        phc_fpu_init_done
);

  localparam logic [11:0] CTRL_ADDR = 12'h004;

  wire phc_chk_access = phc_apb_psel && phc_apb_penable;
  wire phc_chk_start = phc_chk_access && phc_apb_pwrite && (phc_apb_paddr == CTRL_ADDR) &&
      phc_apb_pstrb[1] && phc_apb_pwdata[8];

  // response only in the access phase, and with no wait state once the internal reset is released
  a_ready_access :
  assert property (@(posedge clk) disable iff (!rst_n) phc_apb_pready |-> phc_chk_access);
  a_error_access :
  assert property (@(posedge clk) disable iff (!rst_n) phc_apb_pslverr |-> phc_apb_pready);
  a_ready_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_access |-> phc_apb_pready);
  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(phc_chk_access && !phc_apb_pwrite && !phc_apb_pslverr) |-> (phc_apb_prdata == 32'd0));

  // master side of the transfer
  // an access phase that starts inside the internal reset waits with PREADY low for its release
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) phc_apb_penable |-> phc_apb_psel && $past(
      phc_apb_psel && (!phc_apb_penable || !phc_apb_pready)
  ));
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_chk_access && phc_apb_pready) |=> !phc_apb_penable);

  // The master holds an access phase unchanged until PREADY is high. These check the testbench's APB
  // driver, not the register file. A reset ends the access, so they are off while it is asserted.
  logic phc_chk_waited;
  always_ff @(posedge clk) phc_chk_waited <= phc_chk_access && !phc_apb_pready;

  a_master_hold_select :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_waited |-> phc_chk_access);
  a_master_hold_paddr :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_waited |-> $stable(phc_apb_paddr));
  a_master_hold_pwrite :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_waited |-> $stable(phc_apb_pwrite));
  a_master_hold_pwdata :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_waited |-> $stable(phc_apb_pwdata));
  a_master_hold_pstrb :
  assert property (@(posedge clk) disable iff (!rst_n) phc_chk_waited |-> $stable(phc_apb_pstrb));

  // one switch request per accepted start
  a_switch_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) phc_regs_switch_req |-> $past(
      phc_chk_start && !phc_apb_pslverr
  ));
  a_switch_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) phc_regs_switch_req |=> !phc_regs_switch_req);
  a_start_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_chk_start && !phc_apb_pslverr) |=> phc_regs_switch_req);
  a_start_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phc_chk_start && (phc_fpu_switch_busy || !phc_fpu_init_done)) |-> phc_apb_pslverr);

endmodule

bind phc_regs phc_regs_chk u_phc_regs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .phc_apb_psel       (phc_apb_psel),
    .phc_apb_penable    (phc_apb_penable),
    .phc_apb_pwrite     (phc_apb_pwrite),
    .phc_apb_paddr      (phc_apb_paddr),
    .phc_apb_pwdata     (phc_apb_pwdata),
    .phc_apb_pstrb      (phc_apb_pstrb),
    .phc_apb_prdata     (phc_apb_prdata),
    .phc_apb_pready     (phc_apb_pready),
    .phc_apb_pslverr    (phc_apb_pslverr),
    .phc_regs_switch_req(phc_regs_switch_req),
    .phc_fpu_switch_busy(phc_fpu_switch_busy),
    .phc_fpu_init_done  (phc_fpu_init_done)
);
