Design review
=============

The plan was reviewed before design work, independently of its writing and from the requirements and the
plan alone. Each finding below is a concrete failing case that was worked through the plan, followed by the
change made and the test or run that covers it. The "Status" column says whether that test or run exists
and passes in the current tree. The known issues of the README carry every row that is not yet covered.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20 9

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - 1
     - An AR accepted just before the idle count expires sits in the front end while PDE issues. No valid is
       left at the port, so nothing wakes the device, and the read waits for a refresh or forever. A late W
       beat of an accepted AW is stranded the same way.
     - high
     - Idle includes the front-end FIFOs and pipeline stages, both queues, the issued-read FIFOs and the write
       data sequencers. PDE is decided from registered state and holds the schedulers in the same cycle.
     - ``pd_late_request``, ``pd_late_request_w`` (AR or W beat in the last idle cycles, refresh off and pull-in at its bound)
     - passes
   * - 2
     - PDE is issued while read data is still returning or inside write recovery.
     - high
     - The tracker keeps read-to-PDE (RL+2) and write-to-PDE (WL+2+tWR) spacing.
     - ``pd_after_access`` (idle time 1 and 2 after a read and a write); the device model checks both spacings. The write spacing was hit exactly, the read spacing only with 4 cycles to spare.
     - passes
   * - 3
     - With a minimum batch, a read linked to a posted write is the only read, the scheduler has switched to
       reads and the batch can never issue.
     - high
     - The minimum batch holds only while the batch can make progress. A batch whose oldest read is linked
       to a queued write ends at once.
     - ``write_b_readback``, ``write_b_readback_minbatch``; read-wait assertion in the scheduler checker
     - passes
   * - 4
     - Reads starve behind a write stream that refills the write queue as fast as it drains.
     - high
     - The oldest read passing the age cap switches the batch back to reads.
     - ``write_flood_read`` (full-rate writes with one read of another ID); read-wait assertion
     - passes
   * - 5
     - A promoted row miss may not precharge while younger hits remain, and the younger hits may not take
       columns to its bank, so both wait forever.
     - high
     - A promoted entry's PRE waits only for hits older than itself, in either queue.
     - ``promoted_miss``, ``promoted_read_write_stream``; the pipeline model
     - passes
   * - 6
     - A read inserted in the cycle its bank's only hit issues as RDA, or the bank is precharged, keeps a
       stale row-hit flag and is sent to a closed or reopened bank.
     - high
     - An inserted entry takes its flag from the bank state after that cycle's row and column commands, RDA
       and WRA counting as closing. A column command also needs the tracker to hold the bank open to its row.
     - ``insert_race``; column-to-closed-bank assertion in the scheduler checker; the pipeline model
     - passes
   * - 7
     - The drain completes while units of a long burst still sit in the splitter or wait for W beats, and
       they reach the queues during self-refresh.
     - high
     - The front end freezes between units at a switch request and keeps its partial bursts. The drain
       waits only for units already in the schedulers (see case R2 below).
     - ``switch_long_burst`` (switch during a long read burst with RREADY low and during a paused write)
     - passes
   * - 8
     - With P = 1 and pull-in 0 a claim at debt 0 can never end in a REF, so no ACT ever issues. A disable
       threshold below minus the pull-in bound keeps continuous mode on forever.
     - high
     - Claim only at debt of at least max(P-1, 1) and only when a REF is permitted. P is 1 to 8. Thresholds
       are ordered: minus pull-in at most disable, below enable, at most P.
     - ``postpone_p1``; proof that a claim implies a permitted REF (``make formal``, task claim)
     - passes
   * - 9
     - A reset at point 1 or 2 leaves the clock slow while the table resets to point 0, and a stale
       acknowledge can answer a new clock-change request.
     - high
     - Every initialization runs a four-phase clock-change handshake to point 0 while device reset is held.
       The acknowledge synchronizer resets high, so the first request waits until the acknowledge has been
       seen low. It used to reset low, and a request rose two cycles after the release against the
       acknowledge of the switch that the reset cut, which was taken as the grant when its point was 0.
     - ``reset_at_point1``, ``reset_at_point2``, ``reset_in_srx``, ``reset_in_handshake``;
       ``reset_stale_ack_point0`` and ``reset_stale_ack_point2`` (reset while the acknowledge of a switch to
       point 0 or 2 is held for 150 to 300 cycles), which show no request while it is high and a new clock
       change before initialization completes
     - passes
   * - 10
     - The p99 latency target cannot pass with all-bank refresh, because every read arriving during tRP +
       tRFCab waits for it.
     - high
     - Per-bank refresh is the reset default and the target is measured in that mode. The all-bank figure is
       reported beside it.
     - ``perf_latency``, which measures both modes (figures in the README, Measured results)
     - passes
   * - 11
     - The debt-bound constraint with tRFCpb cannot hold in per-bank mode at high temperature.
     - high
     - tRFCpb blocks only its bank. The next REFpb follows after tRREFD and the bank choice skips banks inside
       tRFCpb. The per-bank constraint uses tRREFD, later corrected to the larger of tRREFD and tRRD_S
       (case D5).
     - debt-bound proofs (``make formal``, tasks debt_pb and debt_ab); ``ref_hot_max_wait``
     - passes
   * - 12
     - The pick-to-counter-load loop and the ACT row broadcast exceed 3.0 ns.
     - medium
     - The second-hit flag per bank and the counter load values are registered a cycle ahead. Row-hit flags
       update one cycle after ACT and an insert compares against the pending ACT.
     - ``make synth``, worst slack of the whole design and of the ACT row-hit broadcast before placement
       (figures in the README, Measured results)
     - passes

Second review
-------------

A second review of the plan worked six further cases by reading alone. Each was checked against the design.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20 9

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - R1
     - tREFIab and tREFIpb are maxima, so rounding them up to whole cycles refreshes too slowly (81.25 cycles
       becomes 82), and a device model that takes its count from the same table cannot see it.
     - high
     - The registers keep the rounded-up count N. The engine ticks every N-1 cycles, and every (N-1)/2
       rounded down when hot. The device model derives the required refreshes from nanoseconds.
     - ``ref_rounding``; the device model's retention check from nanoseconds in every top-level test
     - passes
   * - R2
     - A switch deadlocks when a master's W data depends on a read that the frozen port will not accept, or
       when RREADY waits for an AW.
     - high
     - The front end freezes between units and keeps its FIFOs and partial bursts through the switch. The
       drain waits only for the schedulers, the issued-read FIFOs and refresh debt, so it needs nothing from
       the master.
     - ``switch_copy_engine`` (W waits for R of a later AR)
     - passes
   * - R3
     - After a reset in mid-handshake the generator finishes the old change and its acknowledge answers the
       new request for point 0 at the wrong frequency.
     - high
     - The generator returns the granted point with the acknowledge. On a mismatch the unit drops the
       request, waits for the acknowledge to fall and requests again.
     - ``reset_in_handshake`` with the stale acknowledge mode of the clock generator
     - passes
   * - R4
     - A write batch ends during the turnaround wait because no write can issue yet, so a write below the
       low watermark starves behind a stream of reads.
     - high
     - Waits on timers count as progress, also for the minimum batch. A batch ends early only when every
       entry waits for a link, a refresh claim or the other queue.
     - ``write_starve_turnaround``
     - passes
   * - R5
     - Pull-in credit earned in per-bank mode counts as all-bank credit after a configuration load.
     - high
     - The debt is set to zero at every configuration load, after the drain has paid positive debt. The round
       record is kept.
     - ``mode_change_pullin``
     - passes
   * - R6
     - Idle-first order with no idle bank picks the bank just refreshed, which is inside tRFCpb, and the debt
       passes its bound.
     - high
     - The chosen bank is the lowest-numbered remaining bank that is not inside tRFCpb.
     - ``idle_first_trfcpb``; debt-bound proof with the bank choice at tRFCpb up to 3 cycles
     - passes

Findings of the design work
---------------------------

The protocol models, the tests and reading the RTL found further faults after the units were written. They are
recorded here in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20 9

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - D1
     - A promoted read counted younger hits of the write queue as a reason to wait, so a stream of single
       writes to its bank kept switching the batch and starved it.
     - high
     - A promoted head waits only for older hits of the other queue.
     - ``promoted_read_write_stream``; the pipeline model (``make model``)
     - passes
   * - D2
     - With tRAS of one cycle the scheduler precharged a bank in the cycle after its ACT, before the row-hit
       flags were set, and repeated ACT and PRE forever.
     - high
     - No PRE is picked for the bank activated in the previous cycle.
     - ``timing_boundary`` tables with tRAS 1
     - passes
   * - D3
     - The internal precharge of an RDA ignored the write recovery of an earlier WR to the bank, and that
       of a WRA the tRTP of an earlier RD.
     - high
     - The internal precharge takes place in the first cycle in which an explicit PRE would be legal.
     - tracker unit testbench (``make unit``)
     - passes
   * - D4
     - With a tRFCpb longer than a few refresh intervals, a round of pulled-in and postponed REFpb could
       come back to a bank still inside tRFCpb, and its claim outlasted the forced-close bound.
     - medium
     - A register constraint on tRFCpb against P, the pull-in bound and tREFIpb.
     - ``idle_first_trfcpb``, ``timing_boundary``
     - passes
   * - D5
     - A per-bank claim's REFpb can wait tRRD_S after an ACT that the scheduler sends to another bank just
       before the forced PRE, so the forced-close bound with tRREFD alone is exceeded when tRRD_S is the
       larger of the two.
     - medium
     - The per-bank debt-bound constraint and the progress bound use max(tRREFD, tRRD_S), and the scheduler
       picks no ACT while a claimed bank is closed, so that only one ACT can come before the REFpb.
     - ``timing_boundary``, ``claim_refpb_rrd_*``, ``claim_refpb_one_bank_misses``; proofs progress_pb and
       debt_pb (``make formal``)
     - passes
   * - D6
     - The queues compared 13-bit time stamps, so an entry queued for 8,192 cycles or more looked young
       again and lost its promotion, and entries more than 4,096 cycles apart were ordered wrongly. A chain
       of row misses with the slowest legal row cycle keeps a read queued that long.
     - medium
     - Each queue counts its entries that have waited 4,096 cycles or more, which are always the first
       ones. Such an entry is past every age cap and older than any entry that is not.
     - ``age_wrap``; age-flag assertions against the true age in the scheduler checker
     - passes
   * - D7
     - The scheduler checker bounded the wait of a read past the age cap by a fixed 1,024 cycles that were
       not derived from anything, and it did not count cycles with a refresh claim or a hold.
     - low
     - The wait bound of the oldest read and of the oldest write is derived in the interface
       specification (Wait bound) from the active table and configuration, and the checker asserts it on
       every cycle. A first version
       counted refresh claims by their start and fired in ``switch_all_pairs`` (seed 202), where
       continuous all-bank claims follow each other without a gap. The bound now counts one claim per REF
       issued during the wait.
     - every top-level test, through the scheduler checker
     - passes
   * - D8
     - With power-down enabled, the tick that ends power-down raises a claim that waits for PDX, up to tPD
       after PDE, and for tXP after it. With tPD of 100 cycles, P of 2 and the halved interval at point 0,
       every listed register constraint held, yet the claim passed the forced-close bound and further
       ticks took the debt past P.
     - high
     - Both debt-bound register constraints add tPD + tXP when PD.EN is set, and the refresh checker's
       progress bound adds the same.
     - ``pd_hold_debt_bound`` at the largest tPD the constraint allows, with the temperature flag high
     - passes
   * - D9
     - The refresh interval ran until the cycle after a switch drain completed. A tick in the completing
       cycle left a debt of one through self-refresh, and that refresh was dropped at the configuration load.
     - high
     - The power unit drops the run of the refresh engines in the cycle that completes the drain.
     - ``drain_debt_in_self_refresh`` (150 switches at the active point with the halved interval, DEBT read in
       self-refresh)
     - passes
   * - D10
     - A batch turned for the other queue's watermark or age cap once it had MIN_BATCH column commands,
       whether or not its own promoted head had issued. With MIN_BATCH 1, a write queue held at its high
       watermark and younger reads streaming to other bank groups, a younger read took the only column
       command of every read batch, and the promoted read waited for 65 to 176 write batches.
     - high
     - A batch is held for its first promoted head until that head issues, and a batch is kept while the
       other queue's promoted head is a linked read or waits for older row hits of the batch's queue. The
       wait bound counts MIN_BATCH + 1 columns in each batch and holds for every MIN_BATCH.
     - ``promoted_read_bg_stream``; the wait-bound assertions of the scheduler checker
     - passes
   * - D11
     - With REF_CONT.ON 1 and OFF 0 in all-bank mode at P 3, continuous mode turned off a cycle after the
       claimed REFab that brought the debt to 0, because the hysteresis read the registered debt. A new claim
       was raised in that cycle at debt 0, the idle block entered power-down with it pending, and the claim
       waited through power-down past the forced-close bound.
     - high
     - The hysteresis reads the next debt, so continuous mode is off in the first cycle at OFF.
     - ``soak_pd_cont_off_zero`` (seed 441)
     - passes
   * - D12
     - With continuous mode on below zero (per-bank, P 4, pull-in 4, OFF −4), the REF that left the debt at
       −1 was followed by a new claim and power-down entry in the same cycle, and the claim waited through
       power-down past the forced-close bound. The register constraint that asked for ON of at least 1 with
       power-down did not prevent a claim at entry.
     - high
     - A held claim is part of the idle condition. Power-down entry, PDE and PDX also read the claim flags
       directly, so a claim raised in the cycle of the decision cancels the entry and one raised after PDE
       ends power-down once tPD allows. The register constraint is removed. The tPD + tXP term of D8 still
       covers a claim raised just after PDE.
     - ``soak_pd_hysteresis`` (seed 441), ``soak_power_states``
     - passes
   * - D13
     - After a switch to a table with tXS 102 and tMRD 7 (158 cycles from SRX to the end of the MRS writes),
       per-bank refresh at P 3 and pull-in 2 with the temperature flag high left a bank unrefreshed 5 ns past
       the device model's limit. The refresh interval stopped until the end of the switch, although the
       device leaves self-refresh at SRX and counts its retention from there.
     - high
     - The intervals restart with zero debt at SRX and at device reset release. Until tMRD after MR7 the
       engine raises no claim, ticks add to the debt up to P − 1 and a later tick is dropped, so the first
       claim meets the debt bound. The schedulers stay held for tMRD after MR7, so that claim finds every
       command allowed. A new register constraint keeps the dropped ticks within the pull-in bound.
     - ``soak_everything_off_nonneg`` (seed 4004) and ``soak_everything_off_pos`` (seed 9107), which failed
       on the earlier design, the exit-phase assertions of the refresh checker, and the refresh proofs with
       the exit phase as a free input (``make formal``)
     - passes
   * - D14
     - The switch drain decision was combinational from the registered flags of the front end, both
       schedulers, both issued-read FIFOs and both refresh engines, and it drove the schedulers' hold and
       the refresh run in the same cycle. Layout unit by unit budgets that path only as port delays.
       Registering the decision alone lets the schedulers and refresh run for one more cycle, and a tick
       in that cycle takes a debt of zero to one, which is carried through self-refresh and dropped (D9).
     - medium
     - The hold and ``phc_fpu_ref_freeze`` rise from registers in the cycle after the condition has held
       twice, the second time with no claim held. A tick due in that stopped cycle is not counted. The
       drain is complete if the condition still holds there, which a tick of the deciding cycle can
       prevent, and otherwise the hold is released. No request can issue in the deciding cycle, and the
       tracker counts a pulled-in REF issued there before PREA. The run stops from the cycle after
       completion.
     - ``drain_debt_in_self_refresh``, in which 4 (seed 403) and 9 (seed 404) drains resume after the stopped
       cycle; the switch, power-down, reset, refresh and soak tests; hold and freeze assertions of the power
       unit checker and the stopped-debt assertions of the refresh checker
     - passes
   * - D15
     - An AXI master holds RREADY low while it issues reads and writes on several IDs. The case was put as
       a deadlock, in which the issued-read FIFO fills, the batch stays held for a promoted read and no
       write issues. The FIFO cannot fill that way, because every queued read owns its reorder-buffer slot
       and leaves the FIFO RL + 3 cycles after its column command, so RREADY stops reads only at slot
       allocation in the front end. The specification did leave the cycles with a full FIFO out of the
       wait bound, as if they waited on the R channel.
     - low
     - No change to the RTL. The specification states the timing of the FIFO, counts a wait for room as
       progress and counts every cycle in the wait bound, with a term of 8 × max(0, RL − 59) for the waits
       for room. The scheduler checker asserts both bounds that way.
     - ``rready_low_writes``, ``rready_low_promoted_allbank``, ``rready_low_promoted_perbank``;
       ``cover_irf_full`` (RL of 63) with the wait-bound assertions of the scheduler checker
     - passes
   * - D16
     - A promoted read head issues and the read behind it, also past the age cap, becomes the head. A
       write hit to that read's bank entered between the two. In the next cycle the write queue's
       registered summary of older hits still belongs to the old head, so it misses that write, and the
       new head's PRE closes the row the write needs. The same holds with the queues exchanged.
     - medium
     - Each queue registers the summary against the other queue's first or second entry, the second
       when the other queue's head issues, as the head's age flag does. The choice ends at the summary
       register, so the pick still reads registered state only.
     - ``promoted_read_older_write_hit`` (seed 931) and ``promoted_write_older_read_hit`` (seed 932), which failed
       on the earlier design; the older-hit assertions of the scheduler checker in every test
     - passes
   * - D17
     - A read enters the queue for a closed bank while the refresh engine, reading busy flags of the
       cycle before, raises an opportunistic REFpb to that bank. The read's ACT is held by tRRD_L, so the
       scheduler has no row command, and the REFpb is granted to a bank with a queued request.
     - medium
     - The scheduler grants an opportunistic REF only while its bank, or any bank for REFab, has no queued
       unit in its registered busy flags of that cycle. A withheld request stays pending and counts
       neither as a REF nor as a pull-in. Urgent requests are granted as before, so the debt bound and
       the forced-close bound keep their proofs.
     - ``withheld_read_at_refpb`` (seed 933), which failed on the earlier design; the opportunistic-grant
       assertion of the scheduler checker in every test; the refresh proofs (``make formal``)
     - passes
   * - D18
     - With the grant of D17 withheld, an opportunistic REFpb stays pending on a bank whose queued read
       waits on tFAW, and the refresh engine withdraws a request only when its bank opens. No other bank
       is refreshed meanwhile, although an idle candidate is left in the round.
     - low
     - The engine withdraws an opportunistic request once its bank, or any bank for REFab, has a queued
       unit, and picks again from the idle candidates. The request-hold rule of the refresh checker and
       of the claim proof allows that withdrawal and no other.
     - ``withheld_faw_reads_idle_first`` (seed 953), whose idle-first check failed on the earlier
       design and passes; its withheld-sample count still fails (Known issues)
     - passes
   * - D19
     - The refresh engine set its close request from the registered force flag, one edge after the force
       mask stopped column commands. A forced PRE or PREA whose timing was already met went one cycle
       after the first cycle that "as soon as timing allows" names.
     - low
     - The engine sets the close request at the same edge as the force mask, from the wait counter, and
       with REFWAIT 0 a claim on an open target requests the close at once. The tracker's readiness
       already counts a column command of the cycle before, so no command can go early.
     - ``ref_close_earliest`` (seed 219) and ``claim_close_earliest`` (seed 1102), which failed on the
       earlier design; the claim checker in every test; the claim proof's close rule (``make formal``)
     - passes
   * - D20
     - In per-bank mode with tRRD_S above tRRD_L or above max(tRC, tRAS + tRP), a claimed REFpb waits for
       tRRD_S after the last ACT, and every scheduler ACT allowed by its own shorter spacing restarts that
       wait. The claim never ends, the debt passes P and banks go unrefreshed.
     - high
     - The scheduler picks no ACT while a claimed bank is closed, so at most one ACT delays the REFpb.
     - ``claim_refpb_rrd_s7_l2``, ``claim_refpb_rrd_s4_l1``, ``claim_refpb_rrd_s4_l2``,
       ``claim_refpb_rrd_s5_l2``, ``claim_refpb_rrd_s6_l3``, ``claim_refpb_rrd_s7_l1``,
       ``claim_refpb_one_bank_misses``, which failed on the earlier design
     - passes
   * - D21
     - The claim of a REF stayed set through the REF's own bus cycle and masked the ACT picked in that cycle,
       so with tRFCab or tRFCpb of 1 the next ACT came at REF + 2. Under frequent refresh the lost cycle per
       claim broke the wait bound.
     - medium
     - The scheduler and its checker release the banks of the REF on the bus in the cycle of that REF.
     - ``claim_refab_act_trfc1``, ``claim_refpb_act_trfc1``, ``claim_wait_bound_continuous``, which failed on
       the earlier design
     - passes
   * - D22
     - With tRRD of 1, an ACT for the other queue came two cycles after an ACT of the current batch, because
       the queue still counted the entry whose ACT was on the bus as needing a row command.
     - low
     - The queues form their row and progress summaries from the row-hit flags as the bus command updates
       them.
     - ``timing_activate_read_write``, which failed on the earlier design; ``timing_activate_same_queue``
     - passes
   * - D23
     - With tXP of 1 the first command after PDX came at PDX + 2, because the tracker counted PDX only from
       the cycle after its bus cycle. The same held for tMRD and tXS of 1.
     - low
     - The tracker counts MRS, PDX and SRX from the power unit's registered go, a cycle ahead of the bus.
     - ``timing_power_pairs``, ``timing_exit_txp_one``, which failed on the earlier design;
       ``timing_switch_exit_one``; tracker unit testbench (``make test``)
     - passes
   * - D24
     - With tRTW of 1 the WR after the last read of a batch came at RD + 2, because the batch turned from
       registered queue state a cycle after the last read was picked.
     - low
     - The turn is decided from registered state and applies to the pick of the same cycle. Both queues
       search in every cycle, and the batch only enables one queue's column command.
     - ``timing_turnaround_pairs``, ``timing_batch_end_turn``, which failed on the earlier design
     - passes
   * - D25
     - An APB access whose setup phase is in the cycle rst_n rises waits in its access phase until the
       internal reset is released, which APB allows, but the bound checker allowed no wait state.
     - low
     - The checker allows an access phase that continues while PREADY was low, and checks that the master
       holds it.
     - ``regs_access_across_release``, which failed on the earlier checker; ``regs_first_cycle``
     - passes
   * - D26
     - The wait bound past the age cap counted the units of the other queue that a promoted unit waits on
       at the column-command rate. A promoted unit's own ACT makes an older unit of its row a hit again, and
       that queue's promoted head then closes the row, so each such unit costs a row miss. A write waited
       4,149 cycles past the cap against a bound of 1,087.
     - medium
     - The bound counts each older unit of the other queue queued to the unit's bank as a row miss with a
       turnaround, and the reopening of the unit's own row per refresh (Interface specification, Wait
       bound). The scheduling is unchanged.
     - ``promoted_write_behind_read_misses``, ``promoted_read_behind_write_misses``, which failed against the
       earlier bound; ``a_read_wait`` and ``a_write_wait`` in every test
     - passes
   * - D27
     - A flop at the tracker's or refresh engine's edge, with 350 or 450 ps of output window, could not also
       hold its output 275 ps past the edge at the fast corner, because a hold buffer takes about 2.3 times
       as long at the slow corner. The refresh engine's layout missed hold by 152 ps at its outputs.
     - medium
     - The receivers of these two splits take their hold allowance (output minimum +75 ps, input minimum
       −225 ps), so the minimum delays still add up to −150 ps.
     - ``make pnr PHC_UNIT=phc_ref`` and ``PHC_UNIT=phc_btt`` (Synthesis and layout, Layout runs)
     - both pass; the scheduler, which receives these inputs, has not been laid out
   * - D28
     - The false paths from rst_n and the temperature flag applied to every unit run, where those inputs
       come from synchronizer flops, so no layout timed the release of reset.
     - medium
     - The false paths apply to the synthesis of ``phc_top`` only, and unit runs budget both inputs as unit
       connections, with recovery and removal timed at both corners.
     - ``make pnr`` (Synthesis and layout, Layout runs)
     - timed in every unit run; the refresh engine and the tracker pass, the other units are listed misses
   * - D29
     - The queue budgets gave each queue the whole slack of every connection between the two queues, or from
       a queue back into itself through the scheduler, so that slack was counted on both sides (up to
       500 ps at the write queue's column slot). One table served both queues, input budgets were taken
       150 ps early, and the default minimum delays made hold repair pad the pick's inputs.
     - medium
     - ``make synth-units`` times the scheduler at both corners and ``scripts/queue_budgets.py`` shares each
       path's slack among the queues and the scheduler's logic between them, per queue and with measured
       minimum delays (Synthesis and layout, Constraints).
     - ``make synth-units``
     - both queues miss their new budgets before placement (Known issues); not laid out with them
   * - D30
     - The read queue's global routing on M2 to M5 did not converge at 35% utilization.
     - medium
     - The queues route on M2 to M7 with their own power grid, whose M7 stripes are the supply pins that the
       scheduler reaches from M8.
     - ``make pnr PHC_UNIT=phc_sch_rq``
     - global routing converges with no overflow; detailed routing needs more memory than the machine has
   * - D31
     - A path from a queue input to a queue output had to take 200 ps at the fast corner for the two pins'
       minimum delays and fit the pick's budget at the slow corner, so hold repair could not pad it.
     - medium
     - Such a path starts and ends at the scheduler's flops, so the queue runs leave its hold to the
       scheduler's run, which times it from the queues' fast-corner models.
     - ``make pnr PHC_UNIT=phc_sch_wq``
     - the write queue meets hold after global routing; the scheduler has not been laid out, so these
       paths have not been timed for hold after layout
   * - D32
     - The batch turn and the insert link each cross the queue partitions three or four times in one cycle.
       With the write queue's routed model the scheduler misses setup by up to 489.3 ps before its own
       placement.
     - high
     - Each queue gives its progress per bank and the scheduler applies the other queue's hits at the last
       level. No queue output depends on the column enable, which the scheduler applies to the picks. The
       write queue links an insert to its youngest match, and both queues clear links from the registered
       write issue of the cycle before. No cycle changes (Scheduler, Single-cycle loops).
     - ``make synth-units`` (Synthesis and layout, Unit timing before layout); the old and new queue proved
       equivalent at DEPTH 4 and 8 and the old and new scheduler with both queues at DEPTH 4, with miters
       outside the tree; the PHY command and AXI traces (``+PHY_TRACE``) of the 273 runs of the test lists
       before the change, identical in every run
     - scheduler +245.7 ps and write queue +65.5 ps before layout, read queue −19.5 ps; laid out, the write
       queue misses setup by 34.7 ps, the read queue does not route and the scheduler has no run (Known
       issues)
   * - D33
     - Under a legal all-bank table with a short interval (tREFIab 36, REFWAIT 1, tRFCab 4, tRCDRD 40, P 2,
       pull-in 8) every tick started a claim that force-closed the rows activated since the previous REFab
       before tRCDRD let their column commands follow, so no read was ever answered. No register
       constraint related REFWAIT and the interval to tRCD.
     - high
     - An all-bank claim whose forced close finds a bank open with no column command since the previous REF
       is starved and raises the burst depth, and later claims continue with pulled-in REFab so that the
       next claim comes later. The progress constraints state the window the repaired design needs, and
       per-bank mode is argued in the interface specification (Refresh bursts, Register constraints).
     - ``refab_short_window_reads``, ``refab_short_window_reads_hot``, ``refab_short_window_writes``,
       ``refab_progress_edge_reads``, ``refpb_short_window_reads`` and
       ``refpb_short_window_reads_continuous``; the refresh proofs (``make formal``)
     - passes
   * - D34
     - The wait bound past the age cap allowed each counted column command a row miss but not its column
       spacing, so with tCCD_L or tCCD_S of 255 a promoted unit waited past the stated bound, and the
       specification had lost the re-derived terms that the bound checkers assert.
     - medium
     - The bound is derived again with a column spacing for every counted column command and the terms
       older, reopen and k, stated in the interface specification (Wait bound) and asserted by
       ``a_read_wait`` and ``a_write_wait``.
     - ``promoted_wait_one_group_ccd_l``, ``promoted_wait_random_ccd_l_per_bank``,
       ``promoted_wait_random_ccd_s_all_bank``, ``promoted_read_ccd_s_group_stream``,
       ``promoted_write_behind_read_misses``, ``promoted_read_behind_write_misses``
     - passes
   * - D35
     - With tCCD_S above tCCD_L (tCCD_L 2, tCCD_S 13, SCH_AGE.CAP 1), younger row hits of one bank group
       followed each other at tCCD_L and each restarted the tCCD_S that a promoted unit of another group
       needed, so the promoted read or write took its column command only after the stream stopped, and the
       wait bound covered this only with a count taken from the stream.
     - high
     - While a promoted unit's row is open and tCCD_S is above tCCD_L, no younger unit of its queue takes
       a column command to another bank group, so its column command follows within its own row and
       spacing times (Interface specification, Age cap). The count of same-group distances left the wait
       bound and its checkers.
     - ``promoted_read_behind_other_group_stream``, ``promoted_write_behind_other_group_stream``;
       ``a_read_wait`` and ``a_write_wait`` in every test
     - passes
   * - D36
     - With tRRD_S above tRRD_L (tRRD_L 4, tRRD_S 23, SCH_AGE.CAP 1), row misses of one bank group took
       their ACTs at tRRD_L and each restarted the tRRD_S that the ACT of a promoted unit to a closed bank
       of another group needed. The promotion barred younger units only from column commands, so the
       promoted read or write took its ACT only after the stream stopped.
     - high
     - While the promoted head of the current batch's queue finds its bank closed and tRRD_S is above
       tRRD_L, only the banks of its bank group take an ACT, from either queue (Interface specification,
       Age cap). One head at a time is protected, so two promoted heads cannot bar each other.
     - ``promoted_read_rrd_s_group_stream``, ``promoted_write_rrd_s_group_stream``; ``a_read_wait`` and
       ``a_write_wait`` in every test
     - passes

Registered unit boundaries
--------------------------

The change that registers every unit boundary (the issued command taken from the scheduler's bus registers,
look-ahead readiness in the tracker, masks for the command on the bus, registered decisions in the power
unit, port budgets that add up between units) was reviewed in the same way, from the requirements and the
plan alone.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20 9

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - 13
     - A refresh claim is decided while every bank is closed and an ACT is picked in the same cycle. The
       REFab request is seen in the next cycle with the ACT on the bus, the readiness does not count that ACT
       yet and no parameter forbids REF after ACT, so REFab follows the ACT by one cycle. A PRE is picked twice
       the same way, because its bank still shows open in the cycle the PRE is on the bus.
     - high
     - The scheduler masks by bank state whatever the table: an ACT on the bus masks ACT, PRE, REFpb and
       columns to its bank and REFab, and a PRE, RDA or WRA masks PRE and columns to its bank.
     - ``timing_claim_activate`` (claims raised beside ACT picks, all-bank and per-bank),
       ``timing_precharge_pairs`` (no repeated PRE); the device model rejects a REF with a bank open and a
       PRE to a closed or precharging bank
     - passes
   * - 14
     - On a switch drain the last WR of PC0 holds its PREA three cycles longer than that of PC1, so SRE
       issues at different cycles on the two buses, or inside tRP on one of them. PDE splits the same way.
     - high
     - The power unit registers a go only when both trackers allow the command, the schedulers are held and
       no scheduler command is on either bus, and both schedulers load the go in the next cycle without
       masks.
     - ``timing_channel_wide_split`` (writes to one pseudo-channel, then PDE and a switch); the pair checker
       and the power unit checker's same-cycle assertion in every test
     - passes
   * - 15
     - With tRRD_S of 1 the fifth ACT of a tFAW window issues early: ACTs on the bus in four consecutive
       cycles in four bank groups, the readiness counts three, and an ACT follows inside tFAW.
     - high
     - The tracker registers ``phc_btt_faw_next``, high when an ACT in the next cycle but one would fall
       inside the window of the third most recent ACT, and the scheduler masks an ACT when its bus holds an
       ACT and the bit is high.
     - ``timing_faw_fifth`` (tRRD_S 1, tFAW 8); the tracker unit testbench; random limit tables with
       values of 1 and 2
     - passes
   * - 16
     - A request of the refresh engine or the power unit is still up in the cycle its command is on the bus.
       With tXP, tMRD or tRREFD of 1 no mask applies, so PDX or MRS is issued twice, or a second REFpb pays a
       debt of one twice.
     - medium
     - The scheduler ignores a refresh request in the cycle its grant is on the bus. The power unit spaces its
       own commands in flight and advances its sequence on its go.
     - ``timing_single_issue`` (tXP 1, tMRD 1, REFpb at tRREFD 1 with P 1 and no pull-in, with the device
       model's REF count); the refresh proofs with the grant on the bus (``make formal``)
     - passes
   * - 17
     - The port budgets add up to the whole period, with nothing left for the route between units or the
       skew between their clock trees, and the default split leaves the pick 2,100 ps.
     - medium
     - Every split between units adds up to the period minus 150 ps, the minimum delays keep the same
       allowance, and the tracker's readiness has its own split that gives the pick its time.
     - ``make synth-units`` (every unit timed alone before layout, figures in Synthesis and layout); the
       constraint file states each split
     - laid out on a7f5856: six units pass, the write queue missed, the read queue did not route and the scheduler was not run; the queues and the scheduler have no layout on the current RTL
   * - 18
     - With tRCD of 2 the registered second-hit summary is stale at the first column after an ACT, so that
       column auto-precharges although more hits to the row are queued.
     - low
     - The ACT updates the summary in time. It is registered at the end of the ACT's bus cycle from the
       updated row-hit flags, so it is current at the first column command with tRCD 2. Only a unit
       inserted in the cycle of that column pick is missed, which costs a row cycle and never correctness.
       A scheduler checker assertion requires an RDA or WRA to be the last queued hit of its bank.
     - ``perf_seq_read``, ``perf_rand_read`` (figures in the README, Measured results)
     - passes
