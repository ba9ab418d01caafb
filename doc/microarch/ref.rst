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

The engine reads the scheduler's registered busy flags and raises the request a cycle later, so a unit
that enters the queue in the deciding cycle, or while the request is pending, is missing from the flags
it read. The scheduler then withholds the grant in that cycle, and the engine withdraws the request as soon
as the busy flags show its bank (any bank for REFab) queued, then picks again from the idle candidates. A
request that became a claim is never withdrawn for a queued bank. A withheld or withdrawn request changes
neither the debt nor the round record, because both count only granted refreshes.

While claimed, the wait counter runs down. When it expires the force mask is set, which stops column
commands to the target in the same cycle it reaches the scheduler. A target that is open in the cycle the
force is decided gets an urgent PRE (PREA in all-bank mode) at the same edge as the force mask, so the
scheduler can grant it in the first cycle without column commands. The tracker's precharge readiness of that
cycle already counts a column command of the cycle before. With REFWAIT zero the claim and the force start
together, and an open target gets the close request with them. A closed target gets an urgent REF. A
request whose target changes state before the grant (a REF whose bank was opened, or a close whose bank the
scheduler closed) is withdrawn and reissued. A granted close is followed by the REF request in the next
cycle, and a granted REF ends the claim and updates the round record.

Counter pulses go to the register file for each REFab, REFpb, refresh PRE or PREA, pull-in (a REF that
leaves the debt below zero) and entry into continuous mode.

Meeting the debt bound
----------------------

A claim starts at max(P − 1, 1) and lasts at most REFWAIT plus the close, tRP and the refresh spacing.
Under the debt-bound constraints of the interface specification (Register constraints) this is shorter than half an interval, so
at most one tick arrives during a claim and the debt stays at or below P. The claim is raised only when a
REF is permitted, so it always ends in a REF.

After a restart the debt is at most P − 1 when ``phc_fpu_ref_run`` rises, because a tick that would reach P
is dropped while only ``phc_fpu_ref_exit`` is high. The first claim after the exit phase therefore starts
no higher than any other and meets the same debt bound.

The SymbiYosys harness of this unit states the debt bound and forced-close progress under the same
constraints, at small table values. The exit phase is a free input there, limited to the sequence of the
power unit: it rises only with a restart while refresh is stopped, never overlaps ``phc_fpu_ref_run`` and
ends in the cycle that input rises. Its length is left free. The refresh checker asserts the same sequence
in simulation.

Its claim task also states that a forced target already open in the cycle before has its close requested.
With the harness's scheduler contract, which grants every urgent request whose timing is met, the close is
therefore granted in the first forced cycle that its precharge timing allows. The refresh checker asserts
the same rule in simulation.

Known limits
------------

The tick is suppressed when the debt is at its largest representable value, which happens only when the
register constraints are broken. Mode value 3 behaves as off.

With REFWAIT zero, a claim whose target the scheduler activates in the deciding cycle sees the target
closed and requests a REF, which is withdrawn in the first forced cycle. The close then comes one cycle
after the column stop. Only a table with tRAS of one allows a PRE that early, because the ACT lies one
cycle before the stop. Reading the scheduler's row pick in the deciding cycle would avoid this, at the
cost of a combinational path from the scheduler into the engine.
