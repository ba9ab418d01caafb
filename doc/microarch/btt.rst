Bank and timing tracker
=======================

Each pseudo-channel has one tracker (``phc_btt``). It keeps the state of every bank and a counter for every
timing rule, and gives the scheduler, the refresh engine and the frequency and power unit a registered
readiness bit for each command type and bank. Its inputs are the scheduler's PHY bus registers
(``phc_phy_row_*`` and ``phc_phy_col_*``), so it counts the commands that are on the bus, whichever unit
decided them. The frequency and power unit's registered go (``phc_fpu_row_valid`` and
``phc_fpu_row_type``) is an input as well, because it announces that unit's MRS, PDX and SRX a cycle before
they reach the bus.

Structure
---------

* ``phc_btt_bank``, 16 instances. Open or closed, the open row, a pending auto-precharge and counters for
  tRCDRD, tRCDWR, tRP, tRAS, tRC, tRTP, write recovery (WL + 2 + tWR) and tRFCpb.
* ``phc_btt_group``, 4 instances. tRRD_L and tRRD_S, tCCD_L and tCCD_S for reads and for writes, and the
  write-to-read turnarounds WL + 2 + tWTR_L and WL + 2 + tWTR_S.
* Channel counters. tRFCab, tRTW, tRREFD, read-to-PDE (RL + 2), write-to-PDE (WL + 2 + tWR), one counter
  shared by tMRD, tXP and tXS, and one shared by tPD and tCKESR.
* ``phc_btt_chain``, a chain of counters in which stage k takes over the running count of stage k − 1. A
  four-stage chain times tFAW from the last four ACTs. A two-stage chain times ACT to REFpb of another
  bank from the latest ACT and from the latest ACT to any other bank.
* The power state (normal, power-down, self-refresh), which gates every command except PDX and SRX.

Timing
------

Every output comes from a flop. In cycle T the readiness counts every command on the bus up to T − 1 and
tells whether a command may be on the bus in T + 1, assuming that the bus holds nothing in T. A scheduler
command on the bus in T is masked by the scheduler for T + 1 (Scheduler). For a rule "A to B, t" with A on
the bus in cycle S, B is therefore ready from cycle S + t − 1, and from S + 1 for t of 1 or 2.

An MRS, PDX or SRX on the bus in T is counted already by the readiness of T. The power unit's go of T − 1
puts it on both buses in T, because the schedulers load the go without masks and pick nothing in that
cycle, so the readiness registered in T − 1 takes the power state that the command leads to and the flag
of tMRD, tXP or tXS of 1. With a parameter of 1 every command that the other rules allow is then ready in
the cycle of the MRS, PDX or SRX and can be on the bus in the next one, and with a longer parameter none is.
The counter loads from the bus as for any other command.

Every counter is a ``phc_btt_timer``. The bus command of cycle S loads the value t, and the count falls by
one per cycle down to 1. The next readiness is computed from the count and registered. A count of 3 or less
allows the dependent command two cycles on, and in the cycle of the load a registered flag of the table
field (value of 2 or less) takes the place of the count. The value itself is loaded straight from the
table, so the tracker holds one flag per field and no second copy of the table. MRS, PDX and SRX share one
counter because each waits out the previous one, so the latest load always dominates.

The flags and the sums WL + 2 + tWR, WL + 2 + tWTR_L, WL + 2 + tWTR_S and RL + 2 are registered from the
table. They trail a table change by one cycle, which is safe because the table changes only at a
configuration load, inside self-refresh or while the device is held in reset, several cycles before the
next command.

An auto-precharge fires in the first cycle an explicit PRE would be legal, by tRAS, by tRTP of the last
read and by the write recovery of the last write, and then loads tRP. The decision is registered one
cycle ahead, so the readiness registered in that cycle already counts it. An ACT or REFpb may follow
the internal precharge in the next cycle when tRP is 1. A bank with a pending auto-precharge reports
itself not open, so no column command reaches a closing bank. PREA is ready only when every open bank
meets its PRE rules, and a pending auto-precharge may meet PREA only in the cycle it fires.

tRRD_L binds the other banks of a group only. The bank activated last is exempt, because any earlier ACT
to another bank of the group already held it off by tRRD_L.

The inputs arrive late, because the bus registers sit in the scheduler. The longest path from them runs
from the row command type through the per-bank decode, the bank's next state and the AND of all 16 banks
to the REFab, MRS and SRE readiness flops. It is 16 levels deep in two-input gates and 7 cells deep in an
ASAP7 mapping. The power unit's go leaves a flop of that unit and enters only the power-state gate, a few
gates before the readiness flops.

Readiness outputs
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - High in cycle T when, counting the bus up to T − 1
   * - ``phc_btt_act_ok`` (per bank)
     - An ACT may be on the bus in T + 1: bank closed with tRP, tRC and tRFCpb met, plus tRRD_S, tRRD_L,
       tFAW, tRFCab and tRREFD
   * - ``phc_btt_act_after_pre_ok`` (per bank)
     - An ACT in T + 1 meets every ACT rule except the bank's own open state and tRP
   * - ``phc_btt_faw_next``
     - An ACT in T + 1 would be less than tFAW after the third most recent ACT
   * - ``phc_btt_pre_ok`` (per bank)
     - Bank open with no precharge pending, tRAS, tRTP and write recovery met
   * - ``phc_btt_rd_ok``, ``phc_btt_wr_ok`` (per bank)
     - Bank open with no precharge pending, tRCD, tCCD, the turnaround and (for WR) tRTW met
   * - ``phc_btt_refpb_ok`` (per bank)
     - Bank idle (closed, tRP and tRFCpb met), tRFCab, tRREFD and ACT to REFpb of another bank met
   * - ``phc_btt_prea_ok``
     - Every open bank meets its PRE rules
   * - ``phc_btt_refab_ok``, ``phc_btt_mrs_ok``
     - Every bank idle and tRFCab met
   * - ``phc_btt_sre_ok``
     - As REFab, with read-to-PDE and write-to-PDE met
   * - ``phc_btt_pde_ok``
     - Read-to-PDE and write-to-PDE met
   * - ``phc_btt_pdx_ok``, ``phc_btt_srx_ok``
     - In power-down with tPD met, or in self-refresh with tCKESR met, and no PDX or SRX announced
   * - ``phc_btt_bank_open``, ``phc_btt_bank_row``
     - Bank state after the bus commands up to T − 1 (a bank with a pending auto-precharge reads as closed)
   * - ``phc_btt_bank_refreshing`` (per bank)
     - An ACT in T + 1 would be inside the bank's tRFCpb or inside tRFCab

Every command except PDX and SRX also needs the normal power state with tMRD, tXP and tXS met, counting an
MRS, PDX or SRX announced for T.

Two outputs serve the scheduler's masks for the command on its bus in T, which the readiness cannot
count. The scheduler masks an ACT in T when its bus holds an ACT and ``phc_btt_faw_next`` is high, since the
two would then be the fourth and fifth of five ACTs inside tFAW. When its bus holds a PRE to bank b or a
PREA and tRP is 1, an ACT to b may follow in T + 1 on ``phc_btt_act_after_pre_ok``, which is otherwise
unused.

The refresh engine and the frequency and power unit learn of their own commands only from the bus, so a
REFpb or REFab after the engine's previous command, and a PDX or SRX after PDE or SRE, is requested one
cycle after its first legal cycle, also for a parameter of 1. That latency belongs to the requesting unit.

The tracker has no clear input. It shares the block reset with the power unit, and no command reaches it
before initialization releases the device reset, so every bank is closed and every counter is at zero
when the first MRS issues.

Known limits
------------

Counters that run across a configuration load keep the old table's values. A switch passes through
self-refresh, which the interface specification (Timing rules) relies on to separate commands before SRE
from commands after SRX.
