Refresh engine
==============

Each pseudo-channel has one refresh engine (``phc_ref``). It ticks the refresh interval, keeps the debt,
chooses the target, claims and force-closes it and requests PRE, PREA, REFab or REFpb from the scheduler.
All its outputs are registered.

State
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Use
   * - Interval count
     - 16 bits, restarted at each tick and at each configuration load
   * - Interval lengths
     - Last count of the full and of the halved interval, loaded at each restart
   * - Debt
     - 5-bit two's complement
   * - Continuous mode
     - Hysteresis flag
   * - Round record
     - One bit per bank refreshed in the current per-bank round
   * - Request
     - Valid, type, target bank and urgent flag
   * - Claim
     - Claimed and forced flags, the claim and force bank masks and the wait counter
   * - Column seen
     - Set by a column command on the pseudo-channel's PHY bus, cleared by the engine's own REF and the
       restart
   * - Burst depth
     - D, 4 bits, saturating at 15, cleared by the restart
   * - Burst count
     - Further REFab issued in the current claim

Interval and debt
-----------------

The count runs while ``phc_fpu_ref_run`` or ``phc_fpu_ref_exit`` is high and ticks when it reaches the
period minus one. While only ``phc_fpu_ref_exit`` is high the engine raises no claim or request, and a tick
that would take the debt to P restarts the count without adding to the debt. The period
is N − 1, or (N − 1) >> 1 while the synchronized temperature flag is high. The last count of each is
registered at ``phc_fpu_ref_restart``, which follows every configuration load before the interval counts,
and the flag only selects between the two. Because the comparison is at or
past, a flag that rises late in an interval gives a tick at once. A tick that falls due while
``phc_fpu_ref_freeze`` is high, in the stopped cycle of a switch drain, is not counted and the count runs on.
Each tick adds one to the debt and each granted REF subtracts one. ``phc_fpu_ref_restart`` clears the count, the debt and continuous mode, and keeps
the round record. The continuous-mode flag is updated from the next debt rather than the registered one, so
it never lags the debt by a cycle and no claim is raised at a debt that has already reached REF_CONT.OFF.

Request flow
------------

With no request pending, the engine picks a target. In all-bank mode the target is the whole
pseudo-channel. In per-bank mode the candidates are banks not yet refreshed this round and not inside
tRFCpb, the pick is the lowest-numbered candidate, and in idle-first order the lowest-numbered candidate
that is closed and has no queued request comes first.

If a claim is due (continuous mode or debt at least max(P − 1, 1), and a REF permitted), the engine sets
the claim mask, loads the wait counter with REFWAIT and raises an urgent REF request if the target is
already idle. Otherwise it raises an opportunistic REF request only if the target is idle and a REF is
permitted. A pending opportunistic request becomes a claim when the debt calls for one.

The grant (``phc_sch_ref_grant``) comes from the scheduler's bus register. It is high in the cycle the
command is on the bus, one cycle after the pick, and refers to the request shown in the cycle before.
The request is still shown in the grant cycle, and the scheduler ignores it there. The engine updates its
debt, round record and claim at the end of the grant cycle and raises its next request at the same edge,
so a REF follows its PRE or PREA by at least two cycles and the same command is never requested twice.

Since the pick is invisible to the engine until the grant, a request may change only at the end of a
cycle in which the scheduler cannot have picked it. The engine reads the scheduler's registered busy flags
and raises the request a cycle later, so a unit that enters the queue in the deciding cycle, or while the
request is pending, is missing from the flags it read. The scheduler does not pick an opportunistic
request whose bank the same busy flags show queued (any bank for REFab), and the engine withdraws it at
the end of that cycle, then picks again from the idle candidates. A request that became a claim is never
withdrawn for a queued bank. A withdrawn request changes neither the debt nor the round record, because
both count only granted refreshes.

While claimed, the wait counter runs down. When it expires the force mask is set, which stops column
commands to the target in the same cycle it reaches the scheduler. A target that is open in the cycle the
force is decided gets an urgent PRE (PREA in all-bank mode) at the same edge as the force mask, so the
scheduler can grant it in the first cycle without column commands. The tracker's precharge readiness of that
cycle already counts a column command of the cycle before. With REFWAIT zero the claim and the force start
together, and an open target gets the close request with them. A closed target gets an urgent REF. A
request whose target changes state before the pick (a REF whose bank was opened, or a PRE whose bank the
scheduler closed) is withdrawn and reissued. This relies on the tracker, whose REF readiness needs the
target closed and whose PRE readiness needs the bank open, in the same cycle as the engine's bank state. A
PREA is ready with every bank closed, so it is never withdrawn and is issued even when the scheduler has
closed every bank first. A granted close is followed by the REF request in the next cycle, and a granted
REF ends the claim and updates the round record.

The bank state and readiness inputs count the bus up to the cycle before, so they show a command two
cycles after its pick. An ACT picked in the cycle the engine decides a claim on a closed bank shows in the
bank state only in the second cycle of the claim. The engine requests the REF first and replaces it with
the close at the end of that second cycle, so the close can come one cycle after the first cycle its
timing allows.

Bursts
------

The column input (``phc_phy_col_valid``) is the scheduler's registered column bus, the same flop the
tracker reads. In the cycle a force is decided (the wait counter at one, or a claim starting with REFWAIT
zero), an all-bank claim with any bank open and no column command seen since the last REF raises D by one.
At the grant of a REFab the claim goes on if the burst count is below D and the next debt, with this
cycle's tick and REF, stays above minus the pull-in bound. The claim and force masks and the urgent flag
are kept, the burst count rises, and a REFab request is raised at the same edge. Otherwise the claim ends
as before. The wait counter keeps running in a burst, so a claim whose first REF came before its force
is forced at the usual time, with no effect on closed banks.

An ACT picked in the grant cycle of a REFab, which the scheduler allows with tRFCab of one, opens a bank
during the burst. The pending REFab is then withdrawn like any REF whose bank was opened, and the close
logic of the claim requests PREA once the force is decided.

Counter pulses go to the register file for each REFab, REFpb, refresh PRE or PREA, pull-in (a REF that
leaves the debt below zero) and entry into continuous mode.

Meeting the debt bound
----------------------

A claim starts at max(P − 1, 1) and waits for its first REF at most REFWAIT plus the close, max(tRP, 2),
the refresh spacing and one cycle for the grant on the bus. Each further REFab of a burst follows within
the same time. tRP counts at least two cycles because the REF is requested only once its PRE is on the
bus. In per-bank mode the spacing is max(tRREFD, tRRD_S), because the scheduler picks no ACT while a
claimed bank shows closed, so only the ACT on the bus in the cycle after the close can delay the REFpb.
During power-down the claim waits for PDX and tXP while REFWAIT runs, and no column command reaches the
bank before PDX, so the longer of the two counts. Under the debt-bound constraints of the interface
specification (Register constraints) this is shorter than half an interval, so at most one tick arrives
before each REF of a claim and the debt stays at or below P. The claim is raised only when a REF is
permitted, so it always ends in a REF.

After a restart the debt is at most P − 1 when ``phc_fpu_ref_run`` rises, because a tick that would reach P
is dropped while only ``phc_fpu_ref_exit`` is high. The first claim after the exit phase therefore starts
no higher than any other and meets the same debt bound.

The SymbiYosys harness of this unit states the debt bound and forced-close progress under the same
constraints, at small table values. Its scheduler picks a request whose readiness is met, never an
opportunistic one with its bank queued and never in a grant cycle, and registers the pick into the grant
of the next cycle. Its bank state shows a granted command from the cycle after the grant and an ACT two
cycles after the pick. An ACT to a claimed bank is picked only before the claim shows or in the grant
cycle of its REF, and a claimed REFpb is legal at the latest max(tRP, 2) + tRRD_S − 1 cycles after the
close of its bank and tRREFD after the previous REFpb, as the scheduler's hold of ACTs allows. Its claim
task also states that the request of a grant cycle is the one picked in the cycle before. The exit
phase is a free input there, limited to the sequence of the power unit: it rises only with a restart
while refresh is stopped, never overlaps ``phc_fpu_ref_run`` and ends in the cycle that input rises. Its
length is left free. The refresh checker asserts the same sequence in simulation.

Its claim task also states that a forced target already open in the cycle before has its close requested.
With the harness's scheduler contract, which grants every urgent request whose timing is met, the close is
therefore granted in the first forced cycle that its precharge timing allows. The refresh checker asserts
the same rule in simulation.

The column input is free in the harness. Forced-close progress is stated for each REF of a claim, the first
and every one of its burst, measured from the start of the claim or from the previous REF. An ACT picked in
the grant cycle of a REFab may open a bank during a burst, and its close is then legal only the close time
after it. The claim task also states the burst rules: a further REFab only while a REF is permitted, in
all-bank mode and within D, the claim mask and REFab request held after the grant of a REFab that the
burst continues, the claim over after any other REF grant, D zero after a restart, and D raised by one by a
starved claim (below 15) and otherwise kept. The refresh checker asserts the same rules in simulation.

Known limits
------------

The tick is suppressed when the debt is at its largest representable value, which happens only when the
register constraints are broken. Mode value 3 behaves as off.

A claim whose target the scheduler activates in the deciding cycle requests a REF first, which is
withdrawn in the second cycle of the claim, and the close comes one cycle after the first cycle its timing
allows once REFWAIT has passed. Only idle-first order with every candidate queued, or fixed order, can
pick such a bank, and only a tRAS of two or less makes the close late. Reading the scheduler's row pick
would avoid this, at the cost of a combinational path from the scheduler into the engine.
