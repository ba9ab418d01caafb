Frequency and power unit
========================

The frequency and power unit (``phc_fpu``) owns the active timing table and configuration and runs every
sequence that involves the whole channel: initialization, frequency switch and idle power-down. It is one
state machine with a clock-change handshake beside it. Its state is visible in STATUS.STATE, whose encoding
the interface specification gives (Control and status).

Every output comes from a register. The decisions that combine other units' flags (the drain, the idle
condition, power-down entry and exit, and the issue of its own commands) are made from its inputs and
registered here, and no path runs from an input to an output.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Output
     - Register and meaning
   * - ``phc_fpu_sch_hold``
     - Hold flop. While high the schedulers pick nothing.
   * - ``phc_fpu_row_valid``
     - Go flop, a one-cycle pulse. Both schedulers load the command into their row bus registers at the
       end of that cycle, so it is on both buses in the next.
   * - ``phc_fpu_row_type``, ``phc_fpu_row_addr``
     - Loaded with the go. The address carries the MRS index and value and is zero otherwise.
   * - ``phc_fpu_ref_run``, ``phc_fpu_ref_exit``, ``phc_fpu_ref_restart``, ``phc_fpu_ref_freeze``
     - Refresh control flops. The restart pulse of a switch is in the cycle SRX is on the bus.
   * - ``phc_fpu_tbl``, ``phc_fpu_cfg``, ``phc_fpu_fe_enable``
     - Active table, active configuration and front-end enable.
   * - ``phc_fpu_pd``, ``phc_fpu_sr``
     - Power state for STATUS.PD and STATUS.SR, set in the cycle PDE or SRE is on the bus and cleared
       in the cycle after the PDX or SRX decision, when the state machine leaves PD or SRX. A status read
       therefore never shows a flag outside the states of its power mode.

Active table and configuration
------------------------------

The active table and configuration are registers loaded only at the grant of a clock-change handshake,
from the register file's table of the requested point and its configuration registers. Every other unit
reads them from here. They reset to zero and are first loaded by the handshake of initialization.

Sequences
---------

Initialization holds the device reset and runs the handshake to point 0. It then counts down the reset
hold, releases the device reset and issues MR0 to MR7. It ends tMRD after MR7 by starting the refresh
engines, releasing the schedulers and opening the front end.

A switch request is taken in normal operation. The unit freezes the front end and waits for the drain
condition in two consecutive cycles, the second with no refresh claim held and at least three cycles after
the freeze to let every producer's registered flag settle. In the next cycle the hold to the schedulers and
``phc_fpu_ref_freeze`` rise from registers. The drain is complete if the condition still holds in that
stopped cycle, and the refresh engines stop from the cycle after it. Otherwise the hold is released and the
unit waits for the condition again. After the drain the unit issues PREA and SRE, waits for tCKESR, runs
the handshake to the target, issues SRX and the mode-register writes, and reopens tMRD after MR7.

The stopped cycle is needed because the decision comes from registered flags and drives the schedulers
only a cycle later, so in the deciding cycle the schedulers and the refresh engines still run. No request
can issue in it. The front end reports quiet from a register and hands over no unit while quiet, and the
queues, write data sequencers and issued-read FIFOs were empty in both cycles of the condition, so no read,
write, ACT or PRE of a request is pending. A refresh engine holds no claim in the deciding cycle, so it can
issue only a pulled-in REF or REFpb there. The tracker counts that command before PREA and SRE are allowed,
so neither issues early. A tick of the deciding cycle shows in the registered debt of the stopped cycle, which
is why the condition is checked again there. It is the only flag that can fail in that cycle, and it fails
only when a tick took a debt from zero to one, which is then paid before the next attempt. A tick due in the
stopped cycle itself does not count, and the interval counts on, so a drain that resumes loses no cycle of
the interval. No tick can be due in the stopped cycle after a failed attempt, because both engines count in
step and tick together, and the period is longer than one cycle under the register constraints. Because the
decision waits for a cycle with no claim held, the stop can delay a claim only in its first cycle. When the
drain completes, a claim that is still held is dropped with the run, and the debt is already paid.

The device counts its retention from reset release and from SRX. At both the unit pulses
``phc_fpu_ref_restart`` and raises ``phc_fpu_ref_exit``, which lets the refresh intervals count while no
refresh can issue. Exit ends, and ``phc_fpu_ref_run`` rises, tMRD after MR7 is on the bus. The schedulers
are held until then as well, since tMRD binds every command.

Power-down is decided from the registered idle condition and an idle counter. The decision raises the hold
and moves the state machine at the same edge, so the schedulers stop from the next cycle. A command they
picked in the deciding cycle is on the bus in the first held cycle, and the PDE go waits until the trackers
count it. If the idle condition fails before the PDE go, the unit returns to normal operation. The port
valids reach the idle condition through a register in the front end and the unit's own idle register, two
cycles after the port. PDX is decided as soon as the idle condition fails and tPD has passed since PDE.

A refresh claim is part of the idle condition, and because the registered condition sees it a cycle late,
the decision and both gos also read the claim flags of both engines directly. A claim raised in the cycle
of the decision therefore cancels the entry, and one raised after the PDE go ends power-down as soon as
tPD allows. A refresh command picked in the deciding cycle changes the debt and claim flags at the end of
its grant cycle, which is the first held cycle, so the PDE go already sees them.

Command issue
-------------

The unit decides every command it issues (MRS, PREA, PDE, PDX, SRE, SRX) and registers a go in a cycle in
which its state wants the command, the hold is already high, ``phc_sch_bus_active`` is low on both
pseudo-channels and its own spacing allows the command. PREA, PDE, SRE and SRX also need the readiness of
both trackers. The hold of that cycle means nothing is picked in it, and an empty bus means every
scheduler command is on the bus two cycles or more before, so the trackers' readiness counts all of them.
Both schedulers load the go in the next cycle, and the command is on both buses two cycles after the
decision. The hold after PDX falls one cycle after its go, so the first scheduler pick meets PDX on its
own bus and masks for tXP. The trackers count MRS, PDX and SRX from the go, so with tXP of 1 that pick is
ready and reaches the bus in the cycle after PDX.

The trackers count the unit's PREA, PDE and SRE from the cycle after they are on the bus, and its MRS, PDX
and SRX from the cycle they are on it. A go is decided two cycles before its command is on the bus, so the
unit spaces its own commands itself. A count of cycles since the last go is compared with the parameter that
the last command loads (tMRD after MRS, tPD after PDE, tXP after PDX, tXS after SRX, tRP after PREA). SRE
has no entry, because SRX follows it only after the clock-change handshake, whose request waits for tCKESR
by the same count. MRS and PDX follow only the unit's own commands, so this count alone decides them and
they are exact: MRS after MRS by tMRD, MR0 after SRX by tXS, PDX after PDE by tPD. The release after MR7 and
the clock-change request after SRE take effect a cycle after their decision, one cycle ahead of a command,
and so wait for one more count.

The request latency of the unit follows from this. A command spaced by one or two cycles from its
predecessor is decided before that predecessor is on the bus or in the same cycle (PDX after PDE with tPD of
1 or 2, MRS after MRS with tMRD of 1 or 2). PREA, PDE, SRE and SRX are decided on readiness for the next
cycle but reach the bus a cycle later, so each can issue one cycle after the first cycle its timing allows,
and SRE follows the drain's PREA by at least three cycles when a bank was open, because the tracker shows
every bank closed only once it counts the PREA.

Handshake
---------

The request rises only while the synchronized acknowledge is low. The unit drops it when the acknowledge is
seen high and compares ``phc_clk_ack_point`` with the request. A match loads the table. The unit then waits
for the acknowledge to fall, and after a mismatch it requests again.

The acknowledge synchronizer resets high. After a reset that cuts a handshake while the clock generator still
holds its acknowledge, the first request therefore waits until the acknowledge has been seen low, and the old
acknowledge is never taken as the grant. ``phc_clk_ack_point`` has no synchronizer. It is read only in the
first cycle of a request in which the synchronized acknowledge is high, when the raw acknowledge has been high
for at least a cycle and the generator holds the point stable.

Known limits
------------

The drain has no timeout, so a switch relies on the PHY returning every issued read. An idle time of 0
behaves as 1. Power-down entry takes at least four cycles from the decision to PDE on the bus, and exit
one cycle more than a scheduler command would, because every command of the unit is on the bus two
cycles after its decision.
