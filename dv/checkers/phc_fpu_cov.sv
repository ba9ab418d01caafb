module phc_fpu_cov (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phc_fpu_state_q,
    input logic [1:0] phc_fpu_point_q,
    input logic [1:0] phc_fpu_target_q,
    input logic phc_fpu_switch_pending_q,
    input logic phc_fpu_debt0_paid,
    input logic phc_fpu_debt1_paid,
    input logic phc_fpu_pd_leave,
    input logic phc_fpu_go,
    input logic phc_fpu_want,
    input logic phc_fpu_spaced,
    input logic phc_fpu_hold_q,
    input logic [3:0] phc_fpu_want_type,
    input logic [9:0] phc_fpu_since_q,
    input logic [1:0] phc_sch_bus_active,
    input logic phc_fe_port_valid,
    input logic phc_fe_busy,
    input logic [1:0] phc_sch_empty,
    input logic [1:0] phc_rrp_irf_empty
);

  localparam logic [3:0] STATE_RUN = 4'd4;
  localparam logic [3:0] STATE_PD_ENTER = 4'd10;
  localparam logic [3:0] STATE_PD = 4'd11;

  // reset, by the state it cuts
  covergroup cg_fpu_reset with function sample (logic [3:0] state);
    cp_state: coverpoint state {
      bins init_clock = {0};
      bins init_reset = {1};
      bins init_release = {2};
      bins mrs = {3};
      bins run = {4};
      bins drain = {5};
      bins prea = {6};
      bins sre = {7};
      bins sr_clock = {8};
      bins srx = {9};
      bins pd_enter = {10};
      bins pd = {11};
    }
  endgroup

  // switch start, every point pair with and without refresh debt
  covergroup cg_fpu_switch with function sample (logic [1:0] from_point, logic [1:0] to_point,
                                                  bit debt);
    cp_from: coverpoint from_point {bins point[] = {[0 : 2]};}
    cp_to: coverpoint to_point {bins point[] = {[0 : 2]};}
    cp_debt: coverpoint debt {bins paid = {0}; bins owed = {1};}
    x_from_to_debt: cross cp_from, cp_to, cp_debt;
  endgroup

  // power-down entry, abandoned entry and exit causes
  covergroup cg_fpu_power with function sample (int kind);
    cp_kind: coverpoint kind {
      bins pde = {0};
      bins entry_abandoned = {1};
      bins exit_port_valid = {2};
      bins exit_front_end = {3};
      bins exit_debt = {4};
      bins exit_switch = {5};
    }
  endgroup

  // go one or two cycles after the last go, and a go held off by a scheduler command on a bus
  covergroup cg_fpu_go with function sample (int kind);
    cp_kind: coverpoint kind {
      bins mrs_next_cycle = {1};
      bins mrs_second_cycle = {2};
      bins pdx_next_cycle = {5};
      bins pde_second_cycle = {10};
      bins pde_bus_busy = {11};
      bins prea_bus_busy = {15};
    }
  endgroup

  function automatic int go_kind(logic [3:0] row_type);
    case (row_type)
      4'd5: return 0;
      4'd7: return 4;
      4'd6: return 8;
      4'd2: return 12;
      default: return 16;
    endcase
  endfunction

  cg_fpu_reset cov_fpu_reset = new;
  cg_fpu_go cov_fpu_go = new;
  cg_fpu_switch cov_fpu_switch = new;
  cg_fpu_power cov_fpu_power = new;

  logic [3:0] state_seen;
  bit running_seen;
  bit leave_seen;
  bit port_q;
  bit front_end_q;
  bit debt_q;

  // the state as it stands when the asynchronous reset arrives, ignoring the random start
  always @(phc_fpu_state_q or rst_n) if (rst_n) state_seen = phc_fpu_state_q;

  always @(negedge rst_n) if (running_seen) cov_fpu_reset.sample(state_seen);

  // idle components of the previous cycle, as the registered idle condition sees them
  always @(posedge clk) begin
    if (rst_n) begin
      running_seen = 1'b1;
      if (phc_fpu_state_q == STATE_RUN && phc_fpu_switch_pending_q)
        cov_fpu_switch.sample(phc_fpu_point_q, phc_fpu_target_q,
                              !(phc_fpu_debt0_paid && phc_fpu_debt1_paid));
      if (phc_fpu_state_q == STATE_PD_ENTER && phc_fpu_pd_leave) cov_fpu_power.sample(1);
      else if (phc_fpu_state_q == STATE_PD_ENTER && phc_fpu_go) cov_fpu_power.sample(0);
      if (phc_fpu_state_q == STATE_PD && phc_fpu_pd_leave && !leave_seen) begin
        if (phc_fpu_switch_pending_q) cov_fpu_power.sample(5);
        else if (port_q) cov_fpu_power.sample(2);
        else if (front_end_q) cov_fpu_power.sample(3);
        else if (debt_q) cov_fpu_power.sample(4);
      end
      leave_seen = (phc_fpu_state_q == STATE_PD) && phc_fpu_pd_leave;
      if (phc_fpu_go && phc_fpu_since_q <= 10'd2)
        cov_fpu_go.sample(go_kind(phc_fpu_want_type) + int'(phc_fpu_since_q));
      if (phc_fpu_want && phc_fpu_spaced && phc_fpu_hold_q && phc_sch_bus_active != 2'b00)
        cov_fpu_go.sample(go_kind(phc_fpu_want_type) + 3);
      port_q = phc_fe_port_valid;
      front_end_q = phc_fe_busy || !(&phc_sch_empty) || !(&phc_rrp_irf_empty);
      debt_q = !(phc_fpu_debt0_paid && phc_fpu_debt1_paid);
    end
  end

endmodule

bind phc_fpu phc_fpu_cov u_phc_fpu_cov (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .phc_fpu_state_q         (phc_fpu_state_q),
    .phc_fpu_point_q         (phc_fpu_point_q),
    .phc_fpu_target_q        (phc_fpu_target_q),
    .phc_fpu_switch_pending_q(phc_fpu_switch_pending_q),
    .phc_fpu_debt0_paid      (phc_fpu_debt0_paid),
    .phc_fpu_debt1_paid      (phc_fpu_debt1_paid),
    .phc_fpu_pd_leave        (phc_fpu_pd_leave),
    .phc_fpu_go              (phc_fpu_go),
    .phc_fpu_want            (phc_fpu_want),
    .phc_fpu_spaced          (phc_fpu_spaced),
    .phc_fpu_hold_q          (phc_fpu_hold_q),
    .phc_fpu_want_type       (phc_fpu_want_type),
    .phc_fpu_since_q         (phc_fpu_since_q),
    .phc_sch_bus_active      (phc_sch_bus_active),
    .phc_fe_port_valid       (phc_fe_port_valid),
    .phc_fe_busy             (phc_fe_busy),
    .phc_sch_empty           (phc_sch_empty),
    .phc_rrp_irf_empty       (phc_rrp_irf_empty)
);
