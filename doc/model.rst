Protocol models
===============

Two Murphi models check the ordering contract of the block and the scheduler and read return pipeline
that carries it out. The ordering model (``model/ordering.m``) treats every unit as a process that
exchanges messages. The pipeline model (``model/pipeline.m``) steps one pseudo-channel's scheduler and
return path one clock per rule, with their tables. Both run at the smallest sizes at which requests meet on
one unit, one bank, one slot and one ID list.

``make model`` builds each model with Rumur, compiles the generated C with ``cc -O2 -mcx16`` and runs it.
The target fails if a model reports an error or runs for more than five minutes. It is not part of CI.

Ordering model
--------------

A master issues AR and AW bursts on two IDs. A burst covers unit 0, unit 1 or both, and unit *u* lives on
pseudo-channel *u*, so a two-unit burst is split across both schedulers. Every W beat is taken with its
unit. The front end runs an AR FIFO and splitter and an AW FIFO and burst generator, one unit per step.
A read unit takes a reorder-buffer slot, is appended to its ID's list and enters its read queue linked to
the youngest queued write to the unit. A write unit takes a write data buffer slot and enters its write
queue linked to the youngest queued write to the unit. The B response is queued in AW order once the last
unit of the burst is in its queue.

Each scheduler may issue any unlinked entry, which covers every order the pick rules can choose. The
device performs a command as it issues, so memory changes in command order. An issued read pushes its slot
into the issued-read FIFO and its data onto the PHY data FIFO. The capture step pairs the two heads and
completes the slot. The R arbiter sends the complete head of any ID's list, and the slot is freed when the
master takes the beat. A write clears the links that name its slot as it issues.

.. list-table:: Ordering model checks
   :header-rows: 1
   :widths: 35 65

   * - Property
     - How it is checked
   * - Read data
     - Each R beat carries a value allowed for it: the value of the last write to the unit whose B preceded
       the AR, or of any write to the unit that was outstanding at the same time as the read.
   * - Per-ID R order and RLAST
     - Each R beat belongs to the oldest open AR of its ID and is the next beat of that burst. A beat with no
       open read of its ID is an error.
   * - B order
     - Each B response belongs to the oldest open AW.
   * - Write order
     - When nothing is outstanding and every queue is empty, each unit holds the value of the last
       acknowledged write.
   * - Unexpected messages
     - A PHY beat with no issued read, or data for a slot that does not wait for it, is an error.
   * - Nothing lost or left behind
     - A state in which no rule is enabled has every FIFO, queue, slot and list empty.
   * - No deadlock
     - While any request is outstanding, some rule other than the master's is enabled.

Every rule moves a request forward, so the state graph has no cycle. The last two invariants together
therefore show that every request completes, and no separate liveness search is run.

.. list-table:: Ordering model sizes
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Size
   * - IDs (symmetric)
     - 2
   * - Units, one per pseudo-channel
     - 2
   * - Reorder-buffer slots per pseudo-channel
     - 2
   * - Write data buffer slots per pseudo-channel
     - 2
   * - AR bursts, AW bursts
     - 2 each, any mix of IDs and burst kinds

The model leaves out DECERR bursts, byte strobes (a write covers its whole unit), W beats separate from
their AW, the scheduler's pick rules and row state, refresh, frequency switches, reset, and backpressure on
B and on the issued-read FIFO. A unit is appended to its ID's list in the step that allocates its slot.
In the design the append follows the allocation by one cycle, and the unit cannot complete that early.

Two points were settled while writing the model. A write unit counts as posted when it is in its write
queue, where a later read insert compares against it, and its B follows that insert. The design pushes the
B as the last unit leaves the front end and inserts the unit one cycle later, and the path from an AR
handshake to a read-queue insert is longer than that, so a read whose AR follows the B still finds the
write. A write issued to the device before a read is inserted needs no link, and the model confirms that
rule 5 of the contract then holds without one.

The model finds no error. Removing the link of a read insert gives a read after B that returns the old
value, and removing the link of a write insert leaves the older write in memory. Both are covered by
``write_b_readback``.

Pipeline model
--------------

One pseudo-channel is modelled with one bank, two rows and one column per row, so a unit is a row. The read
queue has two entries, one per reorder-buffer slot, and the write queue has two entries, one per write
data buffer slot. Each rule is one clock. Its parameters are the inputs of that cycle: at most one unit
inserted (a read with its row and ID, or a write with its row), whether the R channel takes a beat, and
which complete list head the arbiter grants.

.. list-table:: Pipeline model state
   :header-rows: 1
   :widths: 30 70

   * - Table
     - Fields
   * - Read and write queue entry
     - row, row-hit flag, link (write data buffer slot or none), slot and age, with entry 0 the oldest
   * - Cross-queue age
     - for each write and read entry pair, whether the write arrived first
   * - Tracker
     - open, open row, cycles since the last command to the bank
   * - Registered commands
     - ACT and its row, and whether a PRE, RDA or WRA closed the bank, applied to the flags one cycle later
   * - Hit summary
     - any hit queued, a second hit queued, registered for the next cycle's pick
   * - Batch
     - reads or writes, column commands in the batch
   * - Ordering table
     - allocated, ID, complete, head, tail, next slot, per reorder-buffer slot

Every cycle follows the plan. The column pick takes the oldest entry of the batch that has its hit flag,
no link and a bank the tracker holds open with tRCD met, and no younger entry may take a column while the
queue head is promoted. The command auto-precharges when no second hit was queued. The row pick takes the
oldest unlinked entry of the batch for an ACT to a closed bank, or for a PRE when no hit is queued, and
otherwise an ACT for the other queue when no entry of the batch needs a row command. A promoted head's PRE
waits only for older hits of the other queue. Flags are set and cleared one cycle after the command, from
the registered command. An inserted entry takes its flag from the bank state after that cycle's commands
and is linked to the youngest matching write still queued after that cycle's issue. The batch switches on
the watermarks, the age cap, a linked read at the head, and a queue that cannot progress by time alone. A
batch is held for its first promoted head until that head issues, and for a promoted head of the other
queue that is linked or waits for older hits of the batch's queue.

The timing values are tRCD 2, tRAS 2 and tRP 1. Back-to-back column commands are allowed, RDA and WRA close
the bank at once, and read data is complete in the cycle after the issue. The age cap is 2, the
watermarks are 2 and 1, and the minimum batch is 1. A write data buffer slot can be taken again in the cycle
after its write issues, and a reorder-buffer slot in the cycle after its beat is sent, the earliest reuse
in both cases.

.. list-table:: Pipeline model checks
   :header-rows: 1
   :widths: 35 65

   * - Property
     - How it is checked
   * - Column command
     - The bank is open to the entry's row with tRCD met, and no row command goes to the bank in the same
       cycle.
   * - Links
     - A read never issues while an older write to its unit is queued, and a write never issues while an
       older write to its unit is queued.
   * - Per-ID order
     - A granted beat has no older allocated slot of its ID.
   * - Per-ID lists
     - Every ID's allocated slots form one list with one head and one tail.
   * - Row-hit flags
     - A set flag names the open row unless a close is pending. A clear flag on the open row waits for its
       ACT update.
   * - Deadlock and livelock
     - The head of each queue waits fewer than 17 cycles. The longest wait reached is 16 cycles.

The required collisions are all reachable, as shown by an assertion placed in a copy of the model for
each: a link inserted in the cycle its write issues, an append in the cycle its ID's tail is sent, an
insert to the row of an ACT, PRE or RDA in the same cycle, and a promoted PRE with a younger hit queued.

The model leaves out further banks and bank groups (bank-group preference, tRRD, tFAW, tCCD), refresh
claims and forced closes, the hold of the frequency and power unit, backpressure from the issued-read FIFO,
read latency, DECERR slots and the R skid buffer. Ages saturate at the age cap except at the queue head, so
a new head starts from at most the cap. The older-hit test of a promoted head is exact in the model.

Three points were settled while writing the model. The column readiness uses the hit flag and the
tracker's open bit without a compare of the entry's row, and the device check shows the flag alone is
enough. Because the clears also come from the registered command, an entry inserted in the cycle of a PRE
or RDA is cleared with the others one cycle later, and the tracker's open bit has already dropped. The
model with the insert flag taken from the registered tracker alone finds no error, so the plan's insert
rule is a margin rather than a need. The progress test of a promoted head counts only older hits of the
other queue, as its PRE does (case 5 below).

Counterexamples
---------------

Each case below was reached by the pipeline model with the listed rule removed or changed. The test named
in the last column must reproduce it at the top level.

.. list-table::
   :header-rows: 1
   :widths: 5 30 30 35

   * - No.
     - Change
     - Failing sequence
     - Test
   * - 1
     - The link of an inserted read may name the write issued in the same cycle.
     - A read of a unit is inserted in the cycle the only queued write to that unit issues. Its link names
       the freed slot, no later write clears it, and the read waits forever.
     - ``insert_race``: read of a unit inserted in the cycle its write issues, with no later write
   * - 2
     - An allocation whose ID's tail is granted in the same cycle links behind that tail.
     - The only entry of an ID is sent while the next read of that ID is appended. The new entry never
       becomes head and the ID's reads stop.
     - ``single_id_stream`` with RREADY held high and one unit in flight, so each append meets the send of
       its tail
   * - 3
     - A promoted head's PRE waits for every queued hit.
     - A read miss is promoted while a younger write hits the open row. The read may not precharge, the batch
       stays on reads because the read can progress, and the write never issues.
     - ``promoted_miss``, with the hits in the other queue
   * - 4
     - tRAS of 1 cycle.
     - A lone read is activated, and in the next cycle its flag is still clear, so the row pick sends a PRE
       for it. The read is activated and precharged forever.
     - ``timing_boundary`` with tables at tRAS 1
   * - 5
     - The progress test of a promoted head counts younger hits of the other queue.
     - A read miss at the head is promoted and precharges the bank of a write hit. In the same cycle the
       batch switches to writes because the read still sees the hit, and the write batch activates the
       write's row again. A write arriving as each write issues starves the read for good.
     - ``promoted_read_write_stream``: one read behind single writes to another row of its bank, low
       watermark 1, minimum batch 1, read wait under the age cap plus one batch
   * - 6
     - A batch turns for the other queue's watermark or age cap once it has its minimum, without the holds
       for promoted heads, at a minimum batch of 0.
     - The read head passes the age cap and the batches turn before it issues, so it waits past the
       model's bound of 16 cycles.
     - ``promoted_read_bg_stream``: one read miss with younger reads in other bank groups and the write
       queue above its high watermark, minimum batch 1 and 0, at most one write batch past the age cap

Case 4 holds for the plan as written, because a hit flag is set one cycle after its ACT and the row pick
reads the flags. The design therefore picks no PRE for the bank activated in the previous cycle (design
review, case D2), so a tRAS of 1 is legal. The pipeline model keeps tRAS at 2 and does not model that rule.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Model
     - States
     - Run time
     - Result
   * - Ordering
     - 7,504,779
     - 71 s
     - no error
   * - Pipeline
     - 193,406
     - 16 s
     - no error

Run times include generating and compiling the verifier and were measured with ``make model`` on 8
threads of a 2.0 GHz Xeon, using Rumur v2025.02.02 and GCC 12.4. The table is for the model before the
batch holds. With the holds, ``make model`` passes with 190,097 pipeline states at a minimum batch of 1, and
a copy of the pipeline model at a minimum batch of 0, run by hand, passes with 185,536 states.
