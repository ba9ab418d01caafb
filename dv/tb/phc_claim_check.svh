  // refresh claims against the REFWAIT window and the earliest forced close
  // Unit 0 to 15 is a bank claimed in per-bank mode and unit 16 the whole pseudo-channel claimed in
  // all-bank mode. Cycles are the device models' cycle stamps.

  localparam int CLAIM_UNITS = 17;
  localparam int CLAIM_ALL = 16;
  localparam int CLAIM_NONE = -1;

  typedef struct {
    bit valid;
    logic [15:0] claim;
    logic [15:0] forced;
    bit grant;
    logic [3:0] grant_type;
    int grant_bank;
    bit hold;
    bit fpu_row;
    logic [15:0] hits;
  } claim_pick_t;

  typedef struct {
    bit active;
    int start;
    int anchor;
    int refwait;
    bit met_at_anchor;
    int forced_at;
    int due;
    bit done;
    bit raced;
    int refs;
    int last_ref;
    bit excused_since_ref;
  } claim_episode_t;

  // Flags of the pick read at the falling edge belong to the commands of the cycle after the next
  // edge, so they wait one cycle in claim_pick. The grant comes with the command on the bus.
  claim_pick_t claim_pick[2];
  claim_pick_t claim_prior[2];
  claim_episode_t claim_ep[2][CLAIM_UNITS];

  // the last ACT on each bus, for a claim raised as it issues
  int claim_act_at[2] = '{CLAIM_NONE, CLAIM_NONE};
  int claim_act_bank[2];

  // samples reached, per pseudo-channel
  int claim_started[2];
  int claim_hits_at_end[2];
  int claim_closes_met[2];
  int claim_closes_unmet[2];
  int claim_held_off[2];
  int claim_errors[2];
  int claim_burst_refs[2];

  function automatic bit claim_dev_open(int pc, int b);
    return pc == 0 ? u_dev0.bank_open[b] : u_dev1.bank_open[b];
  endfunction

  function automatic int claim_dev_cycle(int pc);
    return pc == 0 ? u_dev0.cycle : u_dev1.cycle;
  endfunction

  function automatic int claim_dev_refwait(int pc);
    return pc == 0 ? u_dev0.tbl.refwait : u_dev1.tbl.refwait;
  endfunction

  function automatic int claim_dev_rfc_ab(int pc);
    return pc == 0 ? u_dev0.tbl.rfc_ab : u_dev1.tbl.rfc_ab;
  endfunction

  function automatic bit claim_dev_all_bank(int pc);
    return (pc == 0 ? u_dev0.refresh_mode : u_dev1.refresh_mode) == phc_dev_pkg::REF_ALL_BANK;
  endfunction

  // earliest cycle of the unit's close (PRE, or PREA over every bank) by the device timing state
  function automatic int claim_close_from(int pc, int unit);
    int from;
    int bank_from;
    from = pc == 0 ? u_dev0.command_from() : u_dev1.command_from();
    for (int b = 0; b < 16; b++) begin
      if (unit != CLAIM_ALL && unit != b) continue;
      bank_from = pc == 0 ? u_dev0.precharge_from(b) : u_dev1.precharge_from(b);
      if (bank_from > from) from = bank_from;
    end
    return from;
  endfunction

  function automatic bit claim_allowed(int pc);
    return pc == 0 ? u_dev0.commands_allowed() : u_dev1.commands_allowed();
  endfunction

  function automatic logic [15:0] claim_mask(int unit);
    return unit == CLAIM_ALL ? 16'hffff : 16'(1) << unit;
  endfunction

  function automatic bit claim_unit_open(int pc, int unit);
    logic [15:0] mask = claim_mask(unit);
    for (int b = 0; b < 16; b++) begin
      if (mask[b] && claim_dev_open(pc, b)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void claim_fail(int pc, string text);
    claim_errors[pc]++;
    phc_dev_pkg::report_error("refresh claim", $sformatf("pc%0d point %0d: %s", pc, point, text));
  endfunction

`ifndef PHC_GATE
  // the refresh and scheduler checkers' inputs of one pseudo-channel
  function automatic claim_pick_t claim_read(int pc);
    claim_pick_t p;
    logic [PHC_RQ_DEPTH-1:0] rq_valid;
    logic [PHC_RQ_DEPTH*PHC_BANK_W-1:0] rq_bank;
    logic [PHC_RQ_DEPTH-1:0] rq_flag;
    logic [PHC_WQ_DEPTH-1:0] wq_valid;
    logic [PHC_WQ_DEPTH*PHC_BANK_W-1:0] wq_bank;
    logic [PHC_WQ_DEPTH-1:0] wq_flag;
    p.valid = 1'b1;
    if (pc == 0) begin
      p.claim = u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_claim;
      p.forced = u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_force;
      p.grant = u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_sch_ref_grant;
      p.grant_type = u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_req_type;
      p.grant_bank = int'({u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_req_bg,
                           u_dut.g_pc[0].u_ref.u_phc_ref_chk.phc_ref_req_ba});
      p.hold = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_fpu_sch_hold;
      p.fpu_row = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_fpu_row_valid;
      rq_valid = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_rq_valid_vec;
      rq_bank = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_rq_bank_vec;
      rq_flag = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_rq_flag_vec;
      wq_valid = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_wq_valid_vec;
      wq_bank = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_wq_bank_vec;
      wq_flag = u_dut.g_pc[0].u_sch.u_phc_sch_chk.phc_chk_wq_flag_vec;
    end else begin
      p.claim = u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_claim;
      p.forced = u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_force;
      p.grant = u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_sch_ref_grant;
      p.grant_type = u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_req_type;
      p.grant_bank = int'({u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_req_bg,
                           u_dut.g_pc[1].u_ref.u_phc_ref_chk.phc_ref_req_ba});
      p.hold = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_fpu_sch_hold;
      p.fpu_row = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_fpu_row_valid;
      rq_valid = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rq_valid_vec;
      rq_bank = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rq_bank_vec;
      rq_flag = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_rq_flag_vec;
      wq_valid = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wq_valid_vec;
      wq_bank = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wq_bank_vec;
      wq_flag = u_dut.g_pc[1].u_sch.u_phc_sch_chk.phc_chk_wq_flag_vec;
    end

    // queued row hits per bank
    p.hits = '0;
    for (int i = 0; i < PHC_RQ_DEPTH; i++)
    if (rq_valid[i] && rq_flag[i]) p.hits[rq_bank[i*PHC_BANK_W+:PHC_BANK_W]] = 1'b1;
    for (int i = 0; i < PHC_WQ_DEPTH; i++)
    if (wq_valid[i] && wq_flag[i]) p.hits[wq_bank[i*PHC_BANK_W+:PHC_BANK_W]] = 1'b1;
    return p;
  endfunction

  always @(negedge clk) claim_sample();

  task automatic claim_sample();
    for (int pc = 0; pc < 2; pc++) begin
      if (rst_n !== 1'b1 || dev_reset_n !== 1'b1) begin
        claim_pick[pc].valid = 1'b0;
        claim_prior[pc].valid = 1'b0;
        for (int u = 0; u < CLAIM_UNITS; u++) claim_ep[pc][u].active = 1'b0;
        claim_act_at[pc] = CLAIM_NONE;
      end else begin
        claim_pick_t current = claim_read(pc);
        // the grant is registered with its command on the bus, so it is read in that cycle
        if (claim_pick[pc].valid) begin
          claim_pick[pc].grant = current.grant;
          claim_pick[pc].grant_type = current.grant_type;
          claim_pick[pc].grant_bank = current.grant_bank;
          claim_step(pc);
        end
        claim_prior[pc] = claim_pick[pc];
        claim_pick[pc] = current;
      end
    end
  endtask
`endif

  // The command on the bus now is stamped at the next rising edge, and the device state holds every
  // command before it.
  function automatic void claim_step(int pc);
    claim_pick_t p;
    int now;
    bit row_on;
    logic [3:0] row_kind;
    int row_bank;
    bit col_on;
    int col_bank;
    bit all_bank;
    logic [15:0] mask;
    bit claimed;
    bit was_claimed;
    bit closing;
    bit refresh_close;
    bit open;
    int from;
    bit legal;
    bit excused;
    string name;
    string timing;

    p = claim_pick[pc];
    now = claim_dev_cycle(pc) + 1;
    row_on = row_valid[pc] === 1'b1;
    row_kind = row_type[pc*4+:4];
    row_bank = int'({row_bg[pc*2+:2], row_ba[pc*2+:2]});
    col_on = col_valid[pc] === 1'b1;
    col_bank = int'({col_bg[pc*2+:2], col_ba[pc*2+:2]});
    all_bank = claim_dev_all_bank(pc);

    // the flags' pipeline meets the refresh command they granted
    if (p.grant && (!row_on || row_kind != p.grant_type ||
                    ((p.grant_type == PHC_ROW_PRE || p.grant_type == PHC_ROW_REFPB) &&
                     row_bank != p.grant_bank)))
      claim_fail(pc, $sformatf(
                 "cycle %0d: refresh grant of row type %0d bank %0d meets row type %0d bank %0d on the bus",
                 now,
                 p.grant_type,
                 p.grant_bank,
                 row_on ? int'(row_kind) : CLAIM_NONE,
                 row_bank
                 ));

    for (int u = 0; u < CLAIM_UNITS; u++) begin
      mask = claim_mask(u);
      name = u == CLAIM_ALL ? "all banks" : $sformatf("bank %0d", u);
      claimed = u == CLAIM_ALL ? all_bank && (p.claim != '0) : !all_bank && p.claim[u];
      was_claimed = claim_prior[pc].valid &&
          (u == CLAIM_ALL ? all_bank && (claim_prior[pc].claim != '0) :
           !all_bank && claim_prior[pc].claim[u]);
      closing = row_on && (row_kind == PHC_ROW_PREA ||
                           (u != CLAIM_ALL && row_kind == PHC_ROW_PRE && row_bank == u));
      refresh_close = p.grant && (p.grant_type == PHC_ROW_PREA ||
                                  (p.grant_type == PHC_ROW_PRE && mask[p.grant_bank]));
      open = claim_unit_open(pc, u);

      // claim start, with the mask its mode gives
      if (claimed && !was_claimed) begin
        claim_ep[pc][u] = '{
            active: 1'b1,
            start: now,
            anchor: now + claim_dev_refwait(pc),
            refwait: claim_dev_refwait(pc),
            met_at_anchor: 1'b0,
            forced_at: CLAIM_NONE,
            due: CLAIM_NONE,
            done: 1'b0,
            raced: claim_act_at[pc] == now - 1 && mask[claim_act_bank[pc]],
            refs: 0,
            last_ref: CLAIM_NONE,
            excused_since_ref: 1'b0
        };
        claim_started[pc]++;
        if (u == CLAIM_ALL && p.claim != 16'hffff)
          claim_fail(pc, $sformatf("cycle %0d: all-bank claim mask %h", now, p.claim));
        if (u != CLAIM_ALL && $countones(p.claim) != 1)
          claim_fail(pc, $sformatf("cycle %0d: per-bank claim mask %h", now, p.claim));
      end

      if (!claim_ep[pc][u].active) continue;

      // Further REFab of an all-bank burst follow each other by exactly tRFCab from two cycles up,
      // unless the frequency and power unit held the schedulers in between. They are taken before
      // the end of the claim, because the last one can meet the end of the mask.
      if (u == CLAIM_ALL && row_on && row_kind == PHC_ROW_REFAB) begin
        if (claim_ep[pc][u].refs > 0) begin
          claim_burst_refs[pc]++;
          if (claim_dev_rfc_ab(pc) >= 2 && !claim_ep[pc][u].excused_since_ref &&
              now != claim_ep[pc][u].last_ref + claim_dev_rfc_ab(pc))
            claim_fail(pc, $sformatf(
                       "REFab %0d of the claim from cycle %0d at %0d, %0d cycles after the one before, tRFCab %0d",
                       claim_ep[pc][u].refs + 1,
                       claim_ep[pc][u].start,
                       now,
                       now - claim_ep[pc][u].last_ref,
                       claim_dev_rfc_ab(
                           pc
                       )
                       ));
        end
        claim_ep[pc][u].refs++;
        claim_ep[pc][u].last_ref = now;
        claim_ep[pc][u].excused_since_ref = 1'b0;
      end else if (p.hold || p.fpu_row) claim_ep[pc][u].excused_since_ref = 1'b1;

      // claim over, by its REF or dropped by a switch drain
      if (!claimed) begin
        if (claim_ep[pc][u].due != CLAIM_NONE && !claim_ep[pc][u].done)
          claim_fail(pc, $sformatf(
                     "claim of %s from cycle %0d ended at %0d with no close, due at %0d",
                     name,
                     claim_ep[pc][u].start,
                     now,
                     claim_ep[pc][u].due
                     ));
        claim_ep[pc][u].active = 1'b0;
        continue;
      end

      if ((p.forced & mask) != '0 && claim_ep[pc][u].forced_at == CLAIM_NONE)
        claim_ep[pc][u].forced_at = now;

      // row hits to an open bank go on for REFWAIT cycles
      if (now < claim_ep[pc][u].anchor) begin
        if (open && (p.forced & mask) != '0)
          claim_fail(pc, $sformatf(
                     "%s claimed at cycle %0d and forced at %0d, %0d cycles into a REFWAIT of %0d",
                     name,
                     claim_ep[pc][u].start,
                     now,
                     now - claim_ep[pc][u].start,
                     claim_ep[pc][u].refwait
                     ));
        if (refresh_close)
          claim_fail(pc, $sformatf(
                     "%s claimed at cycle %0d and closed by refresh at %0d, %0d cycles into a REFWAIT of %0d",
                     name,
                     claim_ep[pc][u].start,
                     now,
                     now - claim_ep[pc][u].start,
                     claim_ep[pc][u].refwait
                     ));
        if (now == claim_ep[pc][u].anchor - 1 && open && (p.hits & mask) != '0)
          claim_hits_at_end[pc]++;
        continue;
      end

      // then column commands stop
      if (col_on && mask[col_bank])
        claim_fail(pc, $sformatf(
                   "column command to bank %0d at cycle %0d, claimed at %0d with REFWAIT %0d",
                   col_bank,
                   now,
                   claim_ep[pc][u].start,
                   claim_ep[pc][u].refwait
                   ));
      if (claim_ep[pc][u].done) continue;

      // and the close comes in the first cycle its timing allows
      from = claim_close_from(pc, u);
      legal = claim_allowed(pc) && now >= from;
      excused = p.hold || p.fpu_row;
      if (now == claim_ep[pc][u].anchor) claim_ep[pc][u].met_at_anchor = legal;
      if (!open) begin
        claim_ep[pc][u].done = 1'b1;
        if (claim_ep[pc][u].due != CLAIM_NONE)
          claim_fail(pc, $sformatf(
                     "%s closed before cycle %0d without a PRE or PREA, due at %0d",
                     name,
                     now,
                     claim_ep[pc][u].due
                     ));
        continue;
      end
      // An ACT issued in the cycle before the claim shows reaches the engine's bank state one cycle
      // into it, so a close of such a bank is due no earlier than S + 2 (Interface specification,
      // Opportunistic refresh and claims).
      if (legal && claim_ep[pc][u].due == CLAIM_NONE &&
          !(claim_ep[pc][u].raced && now < claim_ep[pc][u].start + 2)) begin
        if (excused) claim_held_off[pc]++;
        else claim_ep[pc][u].due = now;
      end
      if (closing) begin
        claim_ep[pc][u].done = 1'b1;
        if (claim_ep[pc][u].met_at_anchor) begin
          claim_closes_met[pc]++;
          timing = "met";
        end else begin
          claim_closes_unmet[pc]++;
          timing = "not met";
        end
        if (!legal || (claim_ep[pc][u].due != CLAIM_NONE && claim_ep[pc][u].due != now))
          claim_fail(pc, $sformatf(
                     "%s claimed at cycle %0d, REFWAIT %0d over at %0d, %s mode: close expected at %0d, seen at %0d (timing %s at %0d, force mask from %0d)",
                     name,
                     claim_ep[pc][u].start,
                     claim_ep[pc][u].refwait,
                     claim_ep[pc][u].anchor,
                     u == CLAIM_ALL ? "all-bank" : "per-bank",
                     claim_ep[pc][u].due == CLAIM_NONE ? from : claim_ep[pc][u].due,
                     now,
                     timing,
                     claim_ep[pc][u].anchor,
                     claim_ep[pc][u].forced_at
                     ));
      end
    end

    if (row_on && row_kind == PHC_ROW_ACT) begin
      claim_act_at[pc]   = now;
      claim_act_bank[pc] = row_bank;
    end
  endfunction

  // samples of both pseudo-channels since the counts were taken
  function automatic string claim_counts_text(int since[6]);
    int now[6];
    claim_counts(now);
    return $sformatf(
        "%0d claims, %0d with row hits queued in the last REFWAIT cycle, %0d closes with timing met at the end of REFWAIT, %0d not yet met, %0d held off by the power unit, %0d claim errors",
        now[0] - since[0],
        now[1] - since[1],
        now[2] - since[2],
        now[3] - since[3],
        now[4] - since[4],
        now[5] - since[5]
    );
  endfunction

  function automatic int claim_bursts();
    return claim_burst_refs[0] + claim_burst_refs[1];
  endfunction

  function automatic void claim_counts(output int counts[6]);
    counts[0] = claim_started[0] + claim_started[1];
    counts[1] = claim_hits_at_end[0] + claim_hits_at_end[1];
    counts[2] = claim_closes_met[0] + claim_closes_met[1];
    counts[3] = claim_closes_unmet[0] + claim_closes_unmet[1];
    counts[4] = claim_held_off[0] + claim_held_off[1];
    counts[5] = claim_errors[0] + claim_errors[1];
  endfunction
