Scheduler
=========

Each pseudo-channel has one scheduler (``phc_sch``). It holds a 64-entry read queue and a 32-entry write
queue (``phc_sch_queue``), picks at most one column command and one row command per cycle, arbitrates the
row command with refresh and the frequency and power unit, registers both commands onto the PHY buses and
sequences the write data.

Both queues are instances of ``phc_sch_queue``, each inside a wrapper that fixes its size (``phc_sch_rq``
as ``u_rq``, ``phc_sch_wq`` as ``u_wq``, with the queue as ``u_queue``). The wrappers hold no logic. They
give each queue a module of its own, so that layout can place it as a hard macro.

Queues
------

Each queue is a collapsing shift queue with entry 0 the oldest. A column issue removes its entry and the
younger entries shift down, and an insert goes to the first free entry after the shift. An entry holds bank,
row, column, slot, a row-hit flag, a link with the write slot it waits for, and a 13-bit time stamp taken
from a free-running count.

Stamp differences are exact while entries are less than 4,096 cycles apart. Because the queue is in age
order, the entries that have waited 4,096 cycles or more are always the first ones, and each queue keeps
their number (``phc_sch_q_old_count_q``). Every cycle the stamp of the first younger entry is compared
with the free-running count, and the entry joins the old ones when its age reaches 4,096. An old head is always past the age cap, whose
largest value is 4,095. An entry counts as older than the other queue's head when it is old and that head
is not, or, when neither is old, by the sign of the 13-bit stamp difference. Between two old entries
neither counts as older, which only lets a promoted head precharge without waiting for the other one's
hit. The count costs 7 flops in the read queue and 6 in the write queue.

The per-bank summary of these older hits (``phc_sch_q_older_hit_q``) is registered for the head that the other
queue will have in the next cycle. Each queue compares its entries with both the first and the second entry of
the other queue, registers both results with the other queue's head issue (``phc_sch_q_other_head_issue``),
and takes the second when that head has issued, in the same way as the head's age flag. The choice follows the
flops, because the head issue comes late from the batch turn. Without that choice, a head promoted when the
one ahead of it issues would see for one cycle the summary of the old head, which misses the hits that entered
between the two, and its PRE could close a row that one of them still needs. The choice comes from the other
queue's column pick and ends at the summary register, so the pick reads only registered state. Each queue
gives the scheduler its pick of the head before the column enable (``phc_sch_q_head_pick``), and the scheduler
applies the enable (``phc_sch_rq_head_issue``, ``phc_sch_wq_head_issue``). The batch turn thus reaches the
other queue's summary register through one gate and not through the sending queue.

Queued flags and the tracker's bank state both describe the bank after the bus commands up to the cycle
before. Each flag is updated in the cycle its row command or auto-precharge is on the bus, from the bus
registers: an ACT sets the flags of its bank by row, and PRE, PREA, RDA, WRA, REFab, REFpb and SRE clear
them. An ACT is on the bus one cycle after its pick, and its flags are set at the end of that cycle, so a
column command can be picked in the next cycle, which tRCD of at least two allows.

The summaries that the row command and the batch turn read in the same cycle take each flag as the bus command
of that cycle updates it (``phc_sch_q_flag_upd``), as the hit counts do: whether the queue needs a row command
(``phc_sch_q_needs_row``), whether it can progress and its per-bank hits for the other queue's progress
(``phc_sch_q_queue_hit``). An entry whose ACT is on the bus needs no row command in that cycle, so the other
queue's ACT can follow it in the next cycle when tRRD allows, and a hit whose bank the bus closes needs one
again. The per-bank hit counts (``phc_sch_q_hit_ge1`` and ``phc_sch_q_hit_ge2``, the first of which is also
``phc_sch_q_queue_hit``) are counted over the registered flags and corrected per bank: the bank of an ACT
holds the entries of its row, counted apart, and a closed bank none. A correction per entry would lengthen the
other queue's progress and the turn behind it. The column and row picks read the registered flags, which the
masks for the bus command keep safe.

Progress is formed per bank, because the other queue's hits arrive late. Each queue gives, per bank, whether
it holds an unlinked entry that is a row hit after the update (``phc_sch_q_progress_hit``) and whether it
holds one that is not (``phc_sch_q_progress_miss``). Banks that refresh forces closed are left out of both,
and claimed banks out of the second. A promoted head is counted apart (``phc_sch_q_progress_head``), and
while it is blocked its bank is left out of both vectors, because the younger entries of that bank wait for
it. The scheduler masks the miss banks with the other queue's hits and reduces the result
(``phc_sch_rq_progress``, ``phc_sch_wq_progress``), so the other queue's hits reach the batch turn through
two gates.

An inserted entry takes its flag from the same state: the tracker's bank state and open row, changed by
the bus commands of its own cycle (an ACT on the bus sets it by row, a closing command clears it). The pick
of the insert cycle reaches the new entry through the update of the next cycle, like every queued entry,
and the masks below keep the pick of that cycle off the bank.

On insert, the unit is compared with every write queue entry and linked to the youngest match
(``phc_sch_q_search_hit``, ``phc_sch_q_search_slot``). A link clears when its write issues. Each queue
registers the write issue and clears its links from the registered issue (``phc_sch_q_link``), which every
pick and summary of the queue reads in place of the link flops. A unit linked to a write that issues in its
insert cycle is therefore free from the next cycle on, as if it had not been linked, and neither the insert
nor the clear waits for the write queue's column pick.

Pick
----

In cycle T the pick uses registered state only: the queues, the tracker readiness, the refresh request and
claims, the per-bank hit summaries computed in the previous cycle, and the scheduler's own bus registers.
The winning commands are registered onto the PHY buses and are on the bus at T + 1. The bus registers are
the only issued command. The tracker, the refresh engine and the frequency and power unit take the command
from them, and nothing outside the scheduler sees the pick itself.

* Column. Within the current batch, the oldest entry that is a row hit, has no open link, is not on a
  force-closed or refresh-precharged bank and whose bank, bank group and channel timing allow it. Entries in
  a bank group other than that of the last column command are preferred. Reads also need room in the
  issued-read FIFO. The command auto-precharges when no other queued entry hits the bank.
* Row. ACT for the oldest entry whose bank is closed, ready and not claimed by refresh, or PRE for the
  oldest entry whose bank is open to another row with no queued hit. Entries of the other queue may be
  activated when no entry of the batch needs a row command. No ACT is picked while a claimed bank is
  closed (see below).
* Row arbitration, highest first. The frequency and power unit, urgent refresh, the scheduler, then
  opportunistic refresh. A refresh request is granted only when the tracker and the masks allow it in that
  cycle. An opportunistic request is also withheld while its bank, or any bank for REFab, holds a queued
  unit in the registered busy flags of that cycle (``phc_sch_bank_busy_q``). The refresh engine decides
  from the flags of the cycle before the request, and does not check a pending request again, so a unit
  queued after the decision is seen only here.

Once the head of the current queue has waited at least the age cap, younger entries may not take a column
command to its bank, and its PRE waits only for older hits in the other queue. With tRRD_S above tRRD_L, the
ACTs of one bank group can follow each other at tRRD_L, and each restarts the tRRD_S that an ACT to another
group needs. So while the promoted head of the batch's queue finds its bank closed in the tracker's state,
only the banks of its bank group take an ACT, from either queue (``phc_sch_act_bar``). The scheduler registers
the comparison of the two values from the active table. Only the head of the current batch's queue is
protected, so two promoted heads in different groups cannot bar each other.

The scheduler takes the bank of a REFpb on its bus, or every bank for a REFab, out of the refresh engine's
claim mask (``phc_ref_claim``), because the engine ends the claim only at the end of that cycle. The result
(``phc_sch_claim``) masks the ACTs, so an ACT to the refreshed bank can be picked in the cycle its REF is on
the bus and follow it by exactly tRFCab or tRFCpb. The queues take the same mask for their progress flags.

While a bank of ``phc_sch_claim`` shows closed in the tracker's bank state, and no ACT to it is on the bus,
every ACT is masked (``phc_sch_ref_hold``). Every ACT to another bank would otherwise restart the tRRD_S
that the claimed REFpb needs, and a stream of ACTs spaced by tRRD_L or tRC below tRRD_S could keep the REFpb
from ever becoming legal. The tracker shows a bank closed from the cycle after its PRE, PREA, RDA or WRA is
on the bus, so only the ACT on the bus in that cycle can still delay the REFpb. In all-bank mode every bank
is claimed and the hold masks nothing more. The hold is a 16-bit reduction of registered inputs beside the
claim mask on ``phc_sch_q_act_ok``.

The column inputs of the queue (the bank readiness ``phc_sch_q_col_ok``, the last bank group, the promotion
flag, the column enable and the other queue's hits) come late in the cycle, so the search over the entries is
done ahead of them. From registered state, a tree over the entries gives every entry the banks that hold an
older row hit with no open link. A bank takes part in the pick when it holds such an entry and its timing
allows a column command, and when any bank outside the last bank group takes part, only those banks do. The
bank of a promoted head takes part only when the head itself is such an entry, and while it is one with
tCCD_S above tCCD_L (a flag that the scheduler registers from the active table), only the banks of the
head's bank group take part. The oldest such entry of each bank is found from registered state, with its
position in the queue, and a 16 by 16 order of the banks is formed from those positions. The pick is the bank
that takes part and that no other taking part is ahead of, and within it that bank's oldest entry. The late
inputs thus reach a choice among 16 banks and not among the entries. Four picks are formed, with and without
the bank group preference and the promotion, before the promotion flag and the presence of a preferred bank
choose between them. The result is exactly the entry that an oldest-first search over every entry finds.

The row pick takes its late inputs (``phc_sch_q_act_ok`` and ``phc_sch_q_pre_ok``) in the same way. Every
entry is given the banks that hold an older entry with no open link, for ACT, and the banks that hold an older
such entry that is not a row hit, for PRE. The bank, row, column and slot of each picked entry, and the slot of
the youngest search match, are gathered by balanced OR trees over the entries, because a chain over the
entries would follow the late inputs.

The batch switches to writes when the write queue reaches the high watermark or the oldest write passes the
age cap, and back to reads at the low watermark or when the oldest read passes the age cap. Either switch
waits for the minimum batch. The batch also switches at once when its queue is empty, when nothing in it can
progress by time alone (every entry waits on a link, a claim or a row command of the other queue), or when
the oldest read is linked to a queued write.

The switch (``phc_sch_switch``) is decided in cycle T from registered state, which already holds the column
command picked in T − 1, and it applies to the pick of T itself: the batch of the pick is
``phc_sch_batch_q`` inverted by the switch (``phc_sch_batch``), and ``phc_sch_batch_q`` takes it at the end
of T. Both queues search for their column and row commands in every cycle, and the batch only enables one
queue's column command and selects the row request, so the decision runs beside the searches and meets them
at the end of the pick. When the last read of a batch is picked in T − 1, the first write can therefore be
picked in T and follow the read on the bus by one cycle, which tRTW of one allows, and likewise for every
other reason of a turn. A column command picked in the cycle of a switch is the first of the new batch, for
the minimum batch count and for ``phc_sch_promo_done_q``. The queues' promotion inputs are their own age
flags, because the column enable already confines a promotion to the current batch, so the decision does
not pass through the promoted pick.

Two holds keep a promoted head from being passed over. A batch keeps its first promoted head until that
head issues, and ``phc_sch_promo_done_q`` records that it has, so the next promoted head of the same queue
does not hold the batch again. A batch of the other queue is kept while the promoted head waits on it
(``phc_sch_rd_needs_wr``, ``phc_sch_wr_needs_rd``), that is while the head is a linked read or while the
other queue holds row hits to its bank that entered before it. Such a head does not hold its own batch,
which instead turns after its minimum. The switch decision reads only registered state, and the flag is
set from the queue's own column pick. A column to the promoted head's bank is the head's, because younger
entries of that bank are masked.

Bus masks
~~~~~~~~~

The tracker's readiness in cycle T counts the bus commands up to T − 1 and says whether a command may be on
the bus at T + 1. The command on the bus in T is covered by masks formed from the bus registers and from
registered flags of the active table, one per parameter, set when the parameter exceeds one cycle
(``phc_sch_*_long_q``). A parameter of one allows the next command in the cycle after, so its mask is off,
and from T + 1 on the tracker counts the command, which keeps every spacing exact.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - On the bus in T
     - Masked in the pick of T
   * - ACT to bank b
     - ACT, PRE, REFpb and columns to b, and REFab. ACT in the same group when tRRD_L > 1 and in other
       groups when tRRD_S > 1. REFpb to other banks when tRRD_S > 1. PREA when tRAS > 1. Every ACT when
       ``phc_btt_faw_next`` is high.
   * - PRE to b, or PREA
     - PRE and columns to b (every bank for PREA), and PREA after PREA. ACT and REFpb to b, and REFab,
       when tRP > 1.
   * - RD or WR to b
     - RD in the same group when tCCD_L > 1, in other groups when tCCD_S > 1, and likewise WR after WR.
       WR after RD when tRTW > 1. RD after WR always, because WL + 2 + tWTR_S is at least 4. PRE to b and
       PREA after RD when tRTP > 1, and after WR always.
   * - RDA or WRA to b
     - As RD or WR, and PRE, ACT, REFpb and columns to b, and REFab.
   * - REFab
     - ACT, REFab and REFpb when tRFCab > 1.
   * - REFpb to b
     - ACT and REFpb to b, and REFab, when tRFCpb > 1. ACT and REFpb to other banks when tRREFD > 1.
   * - MRS, PDX, SRX
     - Every command when tMRD, tXP or tXS exceeds one.

The bank-state rows apply whatever the table, because the tracker still shows the bank as it was before
the bus command. PREA needs no open bank, so a PRE on the bus does not mask it, and after an RDA with tRTP
of one the tracker's tRAS readiness places the PREA in the cycle the auto-precharge fires. tRCD, tRAS to PRE and tRC need no mask of their own, because an ACT on the bus already
masks the column, the PRE and the ACT to its bank. tCKESR, tPD, RL + 2 and WL + 2 + tWR to PDE and SRE
separate commands of the frequency and power unit only, which spaces them itself, and the schedulers pick
nothing while it holds them.

With tRP of one, an ACT to a bank may follow the PRE or PREA on the bus in the next cycle, but the tracker
still shows the bank open. The tracker's ``phc_btt_act_after_pre_ok`` gives, per bank, every other ACT rule
for that cycle, and the scheduler takes it in place of ``phc_btt_act_ok`` for a bank that its bus is
precharging.

A refresh or power command cannot follow its predecessor in the next cycle when the predecessor's
parameter is one, because its unit learns of the predecessor only from the bus. That latency belongs to the
requesting unit.

Registered outputs
~~~~~~~~~~~~~~~~~~

Every output to another unit comes from a flop. ``phc_sch_ref_grant`` is high in the cycle the refresh
engine's command is on the bus, and a refresh request seen in that cycle is ignored, because the engine
updates only at the end of it. ``phc_sch_bus_active`` is high when the bus holds a row or column command
of this scheduler, refresh commands included, and low when it is empty or holds a command of the frequency
and power unit. ``phc_sch_irf_push`` and ``phc_sch_irf_slot`` are high with the RD or RDA on the bus.

The push reaches the issued-read FIFO a cycle after the pick, so a read picked in T is pushed in T + 1 and
the FIFO's registered room does not yet count the read on the bus in T. ``phc_rrp_irf_ready`` is therefore
high only while two entries are free, and ``phc_rrp_irf_one_free`` while exactly one is. A read is picked
when ``phc_rrp_irf_ready`` is high, or ``phc_rrp_irf_one_free`` is high and no read is on the bus, which
is exactly the room that the entries held and in flight leave.

While ``phc_fpu_sch_hold`` is high, nothing is picked. When ``phc_fpu_row_valid`` is high, both schedulers
load the frequency and power unit's command into the row bus registers with bank fields zero, and pick no
column in that cycle.

Write data
----------

A WR or WRA picked in cycle T sets stage WL − 2 of a 64-stage delay line of valid bits, and its slot
number is written to a 32-entry FIFO. When a valid bit reaches stage 0, at T + WL − 1, the slot at the head
of the FIFO reads the write data buffer and leaves the FIFO. The buffer read frees the slot. Every write in
the line holds a buffer slot, so no more than 32 are in flight, and WL changes only at a configuration
load, when the line is empty, so writes leave in the order they were picked.

The RAM returns the unit a cycle after the read. The low half is registered out as beat 0, and a cycle
later the high half as beat 1, taken from the RAM's read data, which holds until the next read. A read in
between would belong to the next write, whose beat 0 then takes that cycle.

Single-cycle loops
------------------

The critical paths run from the tracker's readiness registers and the bus registers through the masks and
the pick to the bus registers, and from the bus registers through the tracker's counters to its readiness
registers. The masks decode only the bus registers and the table flags, in parallel with the queues'
search. The per-bank "any hit" and "second hit" summaries and the promoted head's age flag are registered
a cycle ahead, and flag updates come from the bus registers. The batch switch is formed from the queues'
registered outputs and their per-bank progress in parallel with the search, and enters each queue as its
column enable. The enable reaches every entry through a wide buffer tree, so a queue takes it only for its
own state, the removal of the picked entry and its counts. The scheduler applies it to the queue's outputs
instead: the column pick (``phc_sch_q_col_ready``), the head pick and the busy flags with and without the
picked entry (``phc_sch_q_busy_issue_d``, ``phc_sch_q_busy_d``). The write issue reaches the links of both
queues through a register, as described under Queues. The empty flag (``phc_sch_empty``) is registered
from whether each queue holds no entry or one, the insert and the column pick, not from the next count, so
no adder follows the pick. An insert into an empty queue cannot meet a column pick from it.

The "second hit" summary that decides auto-precharge is registered at the end of the ACT's bus cycle from
the flags as that ACT updates them, so it counts every queued hit of the row at the first column command,
also with tRCD of two. An entry inserted in the ACT's bus cycle counts through its insert flag. Only an
entry inserted in the cycle of the column pick itself is missed, in which case the column auto-precharges
and the new entry waits for another ACT. The bound checker asserts that an RDA or WRA is picked only when
its entry is the bank's last queued hit.

Formal proof
------------

The SymbiYosys harness holds one ``phc_sch_queue`` at DEPTH 4 with 2-bit slots. Every scheduling input is
free, and a slot is inserted only while it is not queued, as the slot allocators guarantee. Ghost state
records each queued slot with its fields, the slots queued before it and whether it still waits for its
linked write. The properties below double as the helper invariants.

.. list-table::
   :header-rows: 1
   :widths: 12 68 20

   * - Task
     - Property
     - Method
   * - order
     - Entries from the head outward are in insertion order.
     - k-induction, depth 2
   * - once
     - The valid entries are contiguous from entry 0, hold each queued slot exactly once and match the
       count. A column pick names a queued slot with the bank, row and column it was inserted with.
     - k-induction, depth 2
   * - link
     - An entry inserted as linked issues no column until a write with its link slot issues, in the insert
       cycle or later.
     - k-induction, depth 2
   * - cover
     - A column pick from a full queue, from the middle of the queue, and of a linked entry.
     - cover, 12 cycles

The proof covers the queue alone. That the scheduler links a read to the youngest matching write is
checked only by the bound checker and the tests.
DEPTH 8 did not finish the induction within ten minutes and is not run. The bound checker
``phc_sch_queue_chk`` checks the same properties on both product queues in every test.

Known limits
------------

One insert per cycle is accepted, and the bound checker asserts that a read unit and a write unit never
arrive together. The front end alternates between its read and write paths to keep this.

A held AXI R channel does not stop queued reads, because each owns its reorder-buffer slot and leaves the
issued-read FIFO once its data is captured. Reads stop only at slot allocation in the front end, so writes
go on being scheduled. A read waits for room only with RL of 60 or more, for at most RL − 59 cycles, and
a read that waits for room counts as able to progress (Interface specification, Scheduling).
