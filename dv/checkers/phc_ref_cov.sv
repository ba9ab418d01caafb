module phc_ref_cov (
    input logic clk,
    input logic rst_n,
    input logic [1:0] phc_ref_mode,
    input logic phc_ref_order_idle,
    input logic phc_ref_active,
    input logic phc_temp_hot,
    input logic [15:0] phc_ref_interval_q,
    input logic [15:0] phc_ref_period_full,
    input logic signed [4:0] phc_ref_debt_q,
    input logic [3:0] phc_ref_post,
    input logic [3:0] phc_ref_pull,
    input logic phc_ref_cont_q,
    input logic phc_ref_claimed_q,
    input logic phc_ref_grant_ref,
    input logic phc_ref_grant_close,
    input logic [4:0] phc_ref_debt_step,
    input logic phc_ref_starved,
    input logic [3:0] phc_ref_extra_q
);

  typedef enum int {
    SCHEME_ALL_BANK,
    SCHEME_FIXED,
    SCHEME_IDLE_FIRST
  } scheme_t;

  // refresh commands by mode and order, claimed or opportunistic
  covergroup cg_ref_command with function sample (scheme_t scheme, bit claimed, bit pull_in);
    cp_scheme: coverpoint scheme {
      bins all_bank = {SCHEME_ALL_BANK};
      bins per_bank_fixed = {SCHEME_FIXED};
      bins per_bank_idle_first = {SCHEME_IDLE_FIRST};
    }
    cp_claimed: coverpoint claimed {bins opportunistic = {0}; bins claimed = {1};}
    cp_pull_in: coverpoint pull_in {bins pull_in = {1};}
    x_scheme_claimed: cross cp_scheme, cp_claimed;
    x_scheme_pull_in: cross cp_scheme, cp_pull_in;
  endgroup

  // precharge of a force-closed bank
  covergroup cg_ref_force with function sample (scheme_t scheme);
    cp_scheme: coverpoint scheme {
      bins all_bank = {SCHEME_ALL_BANK};
      bins per_bank_fixed = {SCHEME_FIXED};
      bins per_bank_idle_first = {SCHEME_IDLE_FIRST};
    }
  endgroup

  // debt reaching the claim level max(P - 1, 1), the postpone bound P or minus the pull-in bound
  covergroup cg_ref_debt with function sample (int kind, int bound);
    cp_kind: coverpoint kind {
      bins claim_level = {0};
      bins postpone_at_bound = {1};
      bins pull_in_at_bound = {2};
    }
    cp_bound: coverpoint bound {bins one = {1}; bins middle = {[2 : 7]}; bins eight = {8};}
    x_kind_bound: cross cp_kind, cp_bound;
  endgroup

  // continuous mode turning on and off
  covergroup cg_ref_cont with function sample (bit on);
    cp_edge: coverpoint on {bins turned_off = {0}; bins turned_on = {1};}
  endgroup

  // synchronized temperature flag rising, by the half of the interval it lands in
  covergroup cg_ref_temp with function sample (bit all_bank, bit second_half);
    cp_mode: coverpoint all_bank {bins per_bank = {0}; bins all_bank = {1};}
    cp_half: coverpoint second_half {bins first_half = {0}; bins second_half = {1};}
    x_mode_half: cross cp_mode, cp_half;
  endgroup

  // starved all-bank claim raising the burst depth, and a REFab of a burst
  covergroup cg_ref_burst with function sample (bit burst_ref);
    cp_event: coverpoint burst_ref {bins starved_claim = {0}; bins burst_ref = {1};}
  endgroup

  cg_ref_command cov_ref_command = new;
  cg_ref_force cov_ref_force = new;
  cg_ref_debt cov_ref_debt = new;
  cg_ref_cont cov_ref_cont = new;
  cg_ref_temp cov_ref_temp = new;
  cg_ref_burst cov_ref_burst = new;

  logic hot_q;
  logic cont_q;
  logic signed [4:0] debt_q;

  scheme_t scheme;
  assign scheme = (phc_ref_mode == 2'd1) ? SCHEME_ALL_BANK :
      phc_ref_order_idle ? SCHEME_IDLE_FIRST : SCHEME_FIXED;
  wire signed [5:0] debt_wide = {phc_ref_debt_q[4], phc_ref_debt_q};
  wire signed [5:0] post_wide = {2'b00, phc_ref_post};
  wire signed [5:0] pull_wide = {2'b00, phc_ref_pull};
  wire signed [5:0] claim_wide = (phc_ref_post > 4'd2) ? post_wide - 6'sd1 : 6'sd1;
  wire signed [5:0] debt_before = {debt_q[4], debt_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_q  <= 1'b0;
      cont_q <= 1'b0;
      debt_q <= '0;
    end else begin
      hot_q  <= phc_temp_hot;
      cont_q <= phc_ref_cont_q;
      debt_q <= phc_ref_debt_q;

      if (phc_ref_grant_ref)
        cov_ref_command.sample(scheme, phc_ref_claimed_q, phc_ref_debt_step[4]);
      if (phc_ref_grant_close) cov_ref_force.sample(scheme);
      if (phc_ref_starved) cov_ref_burst.sample(1'b0);
      if (phc_ref_grant_ref && phc_ref_claimed_q && phc_ref_extra_q != 4'd0)
        cov_ref_burst.sample(1'b1);

      if (phc_ref_active && debt_wide == claim_wide && debt_before != claim_wide)
        cov_ref_debt.sample(0, int'(phc_ref_post));
      if (phc_ref_active && debt_wide == post_wide && debt_before != post_wide)
        cov_ref_debt.sample(1, int'(phc_ref_post));
      if (phc_ref_active && phc_ref_pull != 4'd0 && debt_wide == -pull_wide &&
          debt_before != -pull_wide)
        cov_ref_debt.sample(2, int'(phc_ref_pull));
      if (phc_ref_cont_q != cont_q) cov_ref_cont.sample(phc_ref_cont_q);

      if (phc_ref_active && phc_temp_hot && !hot_q)
        cov_ref_temp.sample(phc_ref_mode == 2'd1,
                            phc_ref_interval_q >= (phc_ref_period_full >> 1));
    end
  end

endmodule

bind phc_ref phc_ref_cov u_phc_ref_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .phc_ref_mode       (phc_ref_mode),
    .phc_ref_order_idle (phc_ref_order_idle),
    .phc_ref_active     (phc_ref_active),
    .phc_temp_hot       (phc_temp_hot),
    .phc_ref_interval_q (phc_ref_interval_q),
    .phc_ref_period_full(phc_ref_period_full),
    .phc_ref_debt_q     (phc_ref_debt_q),
    .phc_ref_post       (phc_ref_post),
    .phc_ref_pull       (phc_ref_pull),
    .phc_ref_cont_q     (phc_ref_cont_q),
    .phc_ref_claimed_q  (phc_ref_claimed_q),
    .phc_ref_grant_ref  (phc_ref_grant_ref),
    .phc_ref_grant_close(phc_ref_grant_close),
    .phc_ref_debt_step  (phc_ref_debt_step),
    .phc_ref_starved    (phc_ref_starved),
    .phc_ref_extra_q    (phc_ref_extra_q)
);
