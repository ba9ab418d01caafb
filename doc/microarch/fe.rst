Front end
=========

The front end (``phc_fe``) is the AXI4 slave. It holds a write side (``phc_fe_wr``) and a read side
(``phc_fe_rd``) that share no state. Each side has a burst generator (``phc_fe_burst``) with a four-entry
address FIFO, an address map (``phc_fe_map``) and one slot allocator per pseudo-channel
(``phc_fe_slot_alloc``). The write side also holds the write data buffer and the B response FIFO.

Pipeline
--------

The burst generator presents the current unit from its own registers, or from the FIFO head for the first
beat of a burst, and steps once per accepted unit. On the read side a step needs an open port and a free
reorder-buffer slot in the unit's pseudo-channel. The stepped unit is registered as the allocation that goes
to the read return path, then mapped and hashed, and registered again as the read-queue output. An AR
accepted in cycle t gives a read-queue entry in cycle t + 3 at the earliest.

On the write side a step is an accepted W beat. WREADY needs an open port, a pending burst and either a
DECERR burst or a free write data buffer slot in the beat's pseudo-channel. The beat is written to the
buffer in the acceptance cycle, registered, mapped and registered again as the write-queue output. The B
response is pushed when the last beat leaves the first register, in the same cycle as its unit is offered
to the write queue.

The pseudo-channel is needed before the map stage to choose the slot, so the burst generator computes it
from address bit 6 and the HASH_PC mask. The pseudo-channel of a held beat is recomputed every cycle, so a
mask loaded during a freeze applies to the beats that follow.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Size
   * - Write data buffer
     - 32 × 576 bits per pseudo-channel (data and strobes), ``phc_ram_1r1w``
   * - AW and AR FIFOs
     - 4 entries each
   * - B FIFO
     - 16 entries of ID and response
   * - Slot allocators
     - Free vectors of 64 (read) and 32 (write) slots per pseudo-channel

Each allocator keeps a registered candidate, the lowest free slot. A take removes it and the next candidate
is found in the same cycle from the free vector with the candidate masked. A slot released in a cycle joins
the vector in that cycle and can be the candidate of the next.

Single-cycle loops
------------------

The slot allocator (take, mask, next candidate) and the burst generator step (next address from the
current one) each close in one cycle. The AW acceptance limit counts bursts between AW and B handshakes, so
the B FIFO never overflows.

How the rules are met
---------------------

W beats follow AW order because the generator advances only on accepted beats. Per-ID read order holds
because allocations reach the read return path in allocation order. DECERR is decided per burst from
address bits [31:30]. A DECERR read unit takes a slot and is passed to the return path as complete, and
never enters a queue. A DECERR write beat is accepted and dropped. When ``phc_fpu_fe_enable`` is low, no
AR, AW or W handshake is accepted and the generators do not step, and ``phc_fe_quiet`` reports once no unit
remains between acceptance and emission.

The flags to the frequency and power unit (``phc_fe_quiet``, ``phc_fe_busy`` and ``phc_fe_port_valid``)
come from registers. ``phc_fe_port_valid`` is the OR of AWVALID, WVALID and ARVALID of the cycle before, so
a valid at the port reaches the power unit's idle condition one cycle later than the port.

Formal proof
------------

The SymbiYosys harness of the write side holds ``phc_fe_wr`` with 2-bit IDs, 1-bit data, two write data
buffer slots per pseudo-channel and a B FIFO of four entries. Bursts have up to four beats (AWLEN at most
3), addresses vary in bits [31:30] and [8:6], and the HASH_PC mask is zero. Slots are released only while
taken. A ghost queue holds every accepted AW with its ID, its DECERR decision and the W beats still to
come. Helper invariants map the ghost queue onto the B FIFO, the accepted-beat stage, the burst generator
and the AW FIFO, and equate its length with the outstanding count.

.. list-table::
   :header-rows: 1
   :widths: 12 68 20

   * - Task
     - Property
     - Method
   * - order
     - A valid B carries the ID of the oldest unanswered AW, with DECERR exactly when that AW's address is at
       or above 1 GiB. Every accepted W beat belongs to an AW that still has beats to come.
     - k-induction, depth 3
   * - once
     - BVALID is high exactly when the oldest unanswered AW had its last W beat accepted at least two cycles
       earlier, so each AW gets one B. At most four AWs are unanswered.
     - k-induction, depth 3
   * - cover
     - Four unanswered AWs, and a DECERR B ahead of an OKAY B.
     - cover, 30 cycles

The bound checker ``phc_fe_wr_chk`` checks the same properties at full size in every test.

Known limits
------------

WLAST is not checked. A narrow beat costs a full unit. At most one unit leaves per cycle. When the read
splitter and the write path both have a unit, they take turns. A read DECERR and a write
DECERR in one cycle give a single error pulse.
