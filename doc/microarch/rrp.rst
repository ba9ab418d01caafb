Read return path
================

The read return path (``phc_rrp``) collects read beats from both pseudo-channels into the reorder buffer and
sends them on the AXI R channel in per-ID order. It has one capture block per pseudo-channel
(``phc_rrp_capture``), one reorder buffer RAM per pseudo-channel, a shared ordering table with the R
arbiter (``phc_rrp_order``, ``phc_rrp_arb``) and the output queue (``phc_rrp_out``).

Capture
-------

The scheduler pushes the slot of every RD or RDA into the pseudo-channel's issued-read FIFO (32 entries) in
the cycle the command is on the bus, one cycle after its pick. The room flags are registered from the count
after the cycle's push and pop, so the pick of cycle T sees neither the push of the read then on the bus
nor its own. ``phc_rrp_irf_ready`` is high while at least two entries are free and
``phc_rrp_irf_one_free`` while exactly one is free. The scheduler picks a read when the first is high, or
the second is high and no read is on its bus, so the FIFO never overflows and a read waits for room exactly
when the entries held and the one in flight fill it. Each returned beat is
registered once and written into its half of the slot at the FIFO head, beat 0 into the low half. The
second beat pops the FIFO and marks the slot complete. A beat that arrives with the FIFO empty is dropped
and raises the orphan pulse.

Ordering table
--------------

The table has one entry per slot of both pseudo-channels, 128 in all. An entry holds the ID, RLAST, the
DECERR flag, and head, tail, complete and next-pointer fields. Allocations from the front end are registered
once. An allocation compares its ID with every tail, links behind the matching tail and becomes the new
tail, or starts a new list as head when no tail matches. An allocation whose tail is sent in the same cycle
also starts a new list, because the sent entry leaves the table and its next pointer is never followed. A
DECERR allocation is complete at once.

R arbiter and output
--------------------

Each cycle the arbiter grants one complete head, round-robin over the 128 entries with a prefix-OR over a
rotating mask. The grant reads the reorder buffer (skipped for DECERR, which returns zero data), makes the
entry's successor the head for the next cycle and moves the beat to a pick register. The beat then enters a
three-entry output queue that drives the R channel. The arbiter runs only while the queue and the pick
register leave room, so it decides from registered occupancy and still sends one beat per cycle. The slot
goes back to the front end's allocator the cycle after its beat is accepted.

A complete head reaches RVALID two cycles after it is granted. A stream of one ID alternating between
pseudo-channels leaves at one beat per cycle because the successor becomes head in the cycle after the
grant.

Storage
-------

The reorder buffer is 64 × 512 bits per pseudo-channel in ``phc_ram_1r1w`` with eight write-mask groups of
64 bits, four per beat. Each group's mask bit comes from a flop of its own, a copy of the beat parity, so
that in layout no flop drives the mask pins of the whole buffer but only those of one RAM macro. The
ordering table, the issued-read FIFOs and the output queue are flops.

Single-cycle loops
------------------

The grant, the successor's head flag and the next grant form one loop. Allocation against a tail that is
being granted in the same cycle forms the other.

Formal proof
------------

The SymbiYosys harness of this unit holds the ordering table, the R arbiter and the output queue at two
slots per pseudo-channel (four table entries) with one-bit IDs. Two read-side slot allocators and the
front end's allocation register feed it, so slot reuse is part of the proof. A stand-in reorder buffer
returns the index of the slot it reads, which makes every beat name its own slot. Completions are free
inputs, limited to entered units that are neither complete nor DECERR. Ghost state follows each unit from
allocation to release, with the units of its ID that were outstanding when it was allocated. Helper
invariants place every outstanding unit (allocation stage, table list, pick register, output queue or
release register) and tie the head, tail, complete and next-pointer fields to that order. They are proved
with every task.

.. list-table::
   :header-rows: 1
   :widths: 12 68 20

   * - Task
     - Property
     - Method
   * - order
     - A released unit is outstanding and no older unit of its ID is outstanding. Its R beat carried its
       ID, RLAST, RRESP and data, and its data had arrived.
     - k-induction, depth 3
   * - once
     - Each release follows exactly one R handshake and names an outstanding unit. An allocation never names
       an outstanding slot.
     - k-induction, depth 3
   * - lost
     - Every outstanding unit is held in exactly one place, in the table as a head or behind its
       predecessor's next pointer. A complete head is granted in every cycle the output queue has room.
     - k-induction, depth 3
   * - cover
     - A full table, and a release on one pseudo-channel ahead of a younger unit of its ID on the other.
     - cover, 30 cycles

The return latency is not proved. The bound checker ``phc_rrp_order_chk`` checks in simulation that a unit
whose data is in and whose older units of its ID have left is returned within 264 RREADY cycles, one round
of the arbiter over 128 entries with a stall cycle for each grant, plus the pick register and the output
queue. The induction at four slots per pseudo-channel did not finish within five minutes and is not run.

Known limits
------------

The arbiter is fair over table entries, not over IDs or age. The return path does not check RL. It pairs
beats with reads in command order and relies on the PHY to return them in that order.
