Read return path
================

The read return path (``phc_rrp``) collects read beats from both pseudo-channels into the reorder buffer and
sends them on the AXI R channel in per-ID order. It has one capture block per pseudo-channel
(``phc_rrp_capture``), one reorder buffer RAM per pseudo-channel, a shared ordering table with the R
arbiter (``phc_rrp_order``, ``phc_rrp_arb``) and the output queue (``phc_rrp_out``).

Capture
-------

The scheduler pushes the slot of every RD or RDA into the pseudo-channel's issued-read FIFO (32 entries) in
the pick cycle, and may pick a read only while ``phc_rrp_irf_ready`` shows room. Each returned beat is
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

The reorder buffer is 64 × 512 bits per pseudo-channel in ``phc_ram_1r1w`` with two write-mask groups, one
per beat. The ordering table, the issued-read FIFOs and the output queue are flops.

Single-cycle loops
------------------

The grant, the successor's head flag and the next grant form one loop. Allocation against a tail that is
being granted in the same cycle forms the other.

Known limits
------------

The arbiter is fair over table entries, not over IDs or age. The return path does not check RL. It pairs
beats with reads in command order and relies on the PHY to return them in that order.
