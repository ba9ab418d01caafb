Interface specification
=======================

Prato-HBMC is a memory controller for the two pseudo-channels (PC0 and PC1) of one HBM channel. It
receives requests on a 512-bit AXI4 slave port, splits every burst into 64-byte units and maps each unit
to a pseudo-channel, bank group, bank, row and column. Each pseudo-channel has its own scheduler, bank and
timing tracker and refresh engine, and drives its own decoded row and column command buses toward the PHY.
Read data returns through a shared reorder buffer, which delivers it on the AXI R channel in per-ID order.
An APB register file holds three timing tables, one per frequency point, and the configuration. The
frequency and power unit owns the active timing table and runs initialization, frequency switches and
idle power-down.

Each pseudo-channel has 16 banks in 4 bank groups, 32,768 rows and a page of 16 units. Both
pseudo-channels together hold 1 GiB. The PHY, the pin encoding and the DRAM stack lie outside the block.

.. code-block:: text

                 +------------------------------------------------------------------+
   AW, W, AR --->| front end ---- units ----> scheduler PC0 ---- row, col, wdata    |---> PHY PC0
   B       <-----| burst split,              scheduler PC1 ---- row, col, wdata    |---> PHY PC1
                 | map, hash,                   |      ^      ^                     |
                 | write data buffer            |      |      |                     |
                 |                              | tracker  refresh engine           |
                 |                              | (one of each per PC)              |
                 |                              v                                   |
   R       <-----| read return path <------------------------------ rdata           |<--- PHY PC0, PC1
                 | (reorder buffer, per-ID lists)                                   |
                 |                                                                  |
   APB     <---->| register file ---> frequency and power unit ---> active table    |---> device reset
                 |                                                                  |<--> clock change
                 +------------------------------------------------------------------+


Clocking and reset
------------------

Clock
~~~~~

The block has one clock domain. Every port, including APB, is synchronous to ``clk``. The frequency points
change the frequency of ``clk`` itself, and each point has its own timing table. The clock generator
outside the block may change the frequency only inside a clock-change handshake that the block requests
(see `Clock-change handshake`_).

Three inputs are asynchronous. ``rst_n`` passes through a reset synchronizer, and ``phc_temp_hot`` and
``phc_clk_ack`` each pass through a two-flop synchronizer. ``phc_clk_ack_point`` is sampled only while the
synchronized acknowledge is high, and it must be stable for that time.

Reset
~~~~~

``rst_n`` is active low and asynchronous. Its assertion resets the block at once. Its release reaches the
logic through the synchronizer at the second rising edge of ``clk`` after ``rst_n`` rises, which is called
the release of the internal reset below. A reset clears all control state, so every transaction in flight
is dropped without a response and the AXI and APB masters must be reset with the block. The contents of the
reorder buffer and the write data buffer are not reset, and nothing reads them before they are written.

No port accepts a transfer while the logic behind it is in reset or before initialization completes:

* AWREADY, WREADY and ARREADY are low from the assertion of ``rst_n`` until STATUS.INIT_DONE is set.
* BVALID and RVALID are low during reset.
* PREADY is low while the internal reset is asserted. The APB port answers accesses from the first cycle
  after the internal reset is released.
* The PHY command valids and ``phc_phy_wdata_valid`` are low during reset, and read beats on
  ``phc_phy_rdata_valid`` are ignored.

A read beat that the PHY returns after the release of the internal reset for a read issued before the reset
is dropped as a beat with no read outstanding and sets ERR.ORPHAN_PC0 or ERR.ORPHAN_PC1. If a read issued
after the release is already outstanding, the beat is taken as that read's data instead. The PHY must
therefore be reset with the block.

A reset asserts the device reset ``phc_dev_reset_n``, so the DRAM contents are undefined after every reset,
including one that arrives during a frequency switch or during self-refresh exit.

Initialization
~~~~~~~~~~~~~~

A reset can arrive while ``clk`` runs at point 1 or 2, or in the middle of a clock-change handshake. Every
initialization therefore runs this sequence:

1. With the device reset held, the block requests point 0 through the clock-change handshake. The grant of
   this handshake is a configuration load (see `Register map`_), which loads the point 0 table and the
   configuration registers as they are at that moment.
2. The device reset stays asserted for at least INIT.RESET_HOLD cycles after the handshake completes, and
   is then released.
3. The refresh intervals restart with zero debt at the release. The block writes mode registers MR0 to MR7
   of the active table in index order, with MRS commands on both pseudo-channels.
4. tMRD after MR7, refresh starts, the AXI port opens and STATUS.INIT_DONE is set. AWREADY and ARREADY can
   be high from the first cycle in which STATUS.INIT_DONE reads 1.

From the first cycle after the internal reset is released, software can write INIT and the other
configuration registers over APB while the device reset is held. A write that completes before the grant of
step 1 is taken by this initialization (a shorter INIT.RESET_HOLD, for example), but the block does not wait
for it.

Clock-change handshake
~~~~~~~~~~~~~~~~~~~~~~

The handshake is four-phase. An acknowledge that the clock generator raises for a request cut off by a reset
can be taken as the answer to the next request. It is the grant only if ``phc_clk_ack_point`` equals the
requested point, at which ``clk`` then runs, and a mismatch otherwise.

1. The block drives the requested point on ``phc_clk_point`` and raises ``phc_clk_req``, but only while the
   synchronized ``phc_clk_ack`` is low. ``phc_clk_point`` is stable while ``phc_clk_req`` is high.
2. The clock generator brings ``clk`` to the requested frequency, or keeps it, and then raises
   ``phc_clk_ack`` with the point it now runs on ``phc_clk_ack_point``. The clock may change only between the
   rise of ``phc_clk_req`` and the rise of ``phc_clk_ack``, and must be free of glitches.
3. The block drops ``phc_clk_req`` when it sees the synchronized acknowledge high. If
   ``phc_clk_ack_point`` equals the requested point, this cycle is the grant.
4. The clock generator drops ``phc_clk_ack`` after the request falls. The block continues once it sees the
   synchronized acknowledge low. After a point mismatch it raises the request for the same point again.

The device is held in reset during the handshake of an initialization and is in self-refresh during the
handshake of a frequency switch.


Ports
-----

Per-pseudo-channel PHY ports are packed vectors with PC ``p`` at bits ``[p*W +: W]``, where ``W`` is the
width of one pseudo-channel's field. AXI4 signals not listed (lock, cache, prot, QoS, region, user) are not
present.

.. list-table:: System and channel ports
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Controller clock, at the frequency of the active point
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset
   * - ``phc_dev_reset_n``
     - out
     - 1
     - Device reset, active low
   * - ``phc_temp_hot``
     - in
     - 1
     - Device temperature flag, asynchronous. High halves the refresh intervals
   * - ``phc_clk_req``
     - out
     - 1
     - Clock-change request
   * - ``phc_clk_point``
     - out
     - 2
     - Requested frequency point
   * - ``phc_clk_ack``
     - in
     - 1
     - Clock-change acknowledge, asynchronous
   * - ``phc_clk_ack_point``
     - in
     - 2
     - Point granted by the clock generator, stable while ``phc_clk_ack`` is high

.. list-table:: AXI4 slave ports
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``phc_axi_awid``
     - in
     - 8
     - Write ID
   * - ``phc_axi_awaddr``
     - in
     - 32
     - Write start address
   * - ``phc_axi_awlen``
     - in
     - 8
     - Beats minus one
   * - ``phc_axi_awsize``
     - in
     - 3
     - Bytes per beat, as a power of two
   * - ``phc_axi_awburst``
     - in
     - 2
     - FIXED (0), INCR (1) or WRAP (2)
   * - ``phc_axi_awvalid``, ``phc_axi_awready``
     - in, out
     - 1
     - Write address handshake
   * - ``phc_axi_wdata``
     - in
     - 512
     - Write data
   * - ``phc_axi_wstrb``
     - in
     - 64
     - Byte strobes, 1 means the byte is written
   * - ``phc_axi_wlast``
     - in
     - 1
     - Last beat. Not used, the beat count comes from AWLEN
   * - ``phc_axi_wvalid``, ``phc_axi_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``phc_axi_bid``
     - out
     - 8
     - Response ID
   * - ``phc_axi_bresp``
     - out
     - 2
     - OKAY (0) or DECERR (3)
   * - ``phc_axi_bvalid``, ``phc_axi_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``phc_axi_arid``
     - in
     - 8
     - Read ID
   * - ``phc_axi_araddr``
     - in
     - 32
     - Read start address
   * - ``phc_axi_arlen``
     - in
     - 8
     - Beats minus one
   * - ``phc_axi_arsize``
     - in
     - 3
     - Bytes per beat, as a power of two
   * - ``phc_axi_arburst``
     - in
     - 2
     - FIXED (0), INCR (1) or WRAP (2)
   * - ``phc_axi_arvalid``, ``phc_axi_arready``
     - in, out
     - 1
     - Read address handshake
   * - ``phc_axi_rid``
     - out
     - 8
     - Read data ID
   * - ``phc_axi_rdata``
     - out
     - 512
     - Read data, the whole 64-byte unit of the beat
   * - ``phc_axi_rresp``
     - out
     - 2
     - OKAY (0) or DECERR (3)
   * - ``phc_axi_rlast``
     - out
     - 1
     - Last beat of the burst
   * - ``phc_axi_rvalid``, ``phc_axi_rready``
     - out, in
     - 1
     - Read data handshake

.. list-table:: APB4 ports
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``phc_apb_psel``
     - in
     - 1
     - Select
   * - ``phc_apb_penable``
     - in
     - 1
     - Access phase
   * - ``phc_apb_pwrite``
     - in
     - 1
     - Write when high
   * - ``phc_apb_paddr``
     - in
     - 12
     - Byte offset
   * - ``phc_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``phc_apb_pstrb``
     - in
     - 4
     - Write byte lanes. A lane whose strobe is low keeps its value
   * - ``phc_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``phc_apb_prdata``
     - out
     - 32
     - Read data, zero for writes and for accesses answered with PSLVERR
   * - ``phc_apb_pready``
     - out
     - 1
     - High in the access phase, so every access takes two cycles
   * - ``phc_apb_pslverr``
     - out
     - 1
     - Error response (see `Errors`_)

.. list-table:: PHY ports (two pseudo-channels packed)
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``phc_phy_row_valid``
     - out
     - 2
     - Row command valid
   * - ``phc_phy_row_type``
     - out
     - 8
     - Row command type, 4 bits per PC
   * - ``phc_phy_row_bg``
     - out
     - 4
     - Bank group, 2 bits per PC
   * - ``phc_phy_row_ba``
     - out
     - 4
     - Bank, 2 bits per PC
   * - ``phc_phy_row_addr``
     - out
     - 30
     - Row, or the MRS index and value, 15 bits per PC
   * - ``phc_phy_col_valid``
     - out
     - 2
     - Column command valid
   * - ``phc_phy_col_type``
     - out
     - 4
     - Column command type, 2 bits per PC
   * - ``phc_phy_col_bg``
     - out
     - 4
     - Bank group, 2 bits per PC
   * - ``phc_phy_col_ba``
     - out
     - 4
     - Bank, 2 bits per PC
   * - ``phc_phy_col_addr``
     - out
     - 8
     - Column (unit within the page), 4 bits per PC
   * - ``phc_phy_wdata_valid``
     - out
     - 2
     - Write beat valid
   * - ``phc_phy_wdata``
     - out
     - 512
     - Write beat, 256 bits per PC
   * - ``phc_phy_wstrb``
     - out
     - 64
     - Write byte mask, 32 bits per PC, 1 means the byte is written
   * - ``phc_phy_rdata_valid``
     - in
     - 2
     - Read beat valid
   * - ``phc_phy_rdata``
     - in
     - 512
     - Read beat, 256 bits per PC


AXI4 behaviour
--------------

Bursts
~~~~~~

The port accepts FIXED, INCR and WRAP bursts of every size from 1 to 64 bytes (AxSIZE 0 to 6) and every
length the AXI4 protocol allows for the type, up to 256 beats for INCR. The address of each beat follows the
AXI4 rules. Every beat is one 64-byte unit, the unit that holds the beat's address, so a narrow beat costs a
full unit access. Write beats need no lane shift because the 512-bit data lanes map one to one onto the
bytes of a unit, and a read beat carries the whole unit on RDATA. A burst that breaks an AXI4 address rule
(a 4 KB crossing or an illegal WRAP length) has an unspecified address sequence but still completes with
AxLEN + 1 beats and its response.

Write channel
~~~~~~~~~~~~~

AWREADY is high while the port is open, the write address FIFO has room and fewer than 16 write bursts lie
between their AW handshake and their B handshake. W beats are accepted in AW order and only for a burst
whose AW handshake has already happened, never in the cycle of that handshake. A beat is also held while the
write data buffer of its pseudo-channel is full. The beat's data and strobes go to that buffer and the unit
enters the pseudo-channel's write queue. A write burst is posted once all its units are in write queues, and
B responses are returned after posting, in AW order across all IDs. WLAST is not checked.

Read channel
~~~~~~~~~~~~

ARREADY is high while the port is open and the read address FIFO has room. The front end emits one unit per
cycle, and each unit takes a reorder-buffer slot in its pseudo-channel. Each pseudo-channel has 64 slots for
reads and 32 write data buffer entries for writes in flight. The front end stalls while the pseudo-channel
of the next unit has no free slot, and a slot is freed when its R beat is accepted, so an RREADY held low
eventually stops further reads from reaching the DRAM. The reads already queued still issue, and writes are
scheduled as usual. R beats of one ID leave in AR order, and beats of different IDs may interleave beat by
beat. RLAST marks the last beat of every burst.

Decode errors
~~~~~~~~~~~~~

A burst whose start address has bit 30 or 31 set lies above the memory and is answered with DECERR. No beat
of it reaches the DRAM. A DECERR read returns AxLEN + 1 beats with zero data and RRESP DECERR, in its place
among the reads of its ID. A DECERR write takes its W beats, stores nothing and returns BRESP DECERR in its
place in AW order. ERR.DECERR is set for each such burst.


Address mapping
---------------

Bits [5:0] of the address select the byte within a unit and bits [31:30] must be zero. MAP.MODE orders the
remaining bits as follows.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 12 12 12 26

   * - MAP.MODE
     - PC
     - Bank group
     - Column
     - Bank
     - Row
     - Use
   * - 0
     - [6]
     - [8:7]
     - [12:9]
     - [14:13]
     - [29:15]
     - Streaming, page hits
   * - 1
     - [6]
     - [8:7]
     - [14:11]
     - [10:9]
     - [29:15]
     - Many streams, random access

The XOR bank hash then changes the five selector bits. Each of PC, BG[0], BG[1], BA[0] and BA[1] is XORed
with the parity of the row bits selected by its own mask register (HASH_PC, HASH_BG0, HASH_BG1, HASH_BA0,
HASH_BA1). For example, PC = addr[6] XOR parity(row AND HASH_PC). The row is not changed, so the mapping
stays one to one. Masks of zero leave the mapping as in the table.

Mapping registers take effect at a configuration load. A new mapping places every address elsewhere, so
data written before the load is not found afterwards. Software changes the mapping only when the memory
contents can be discarded.

A switch can load a new mapping while bursts cut by its freeze are still in the front end. Software must
therefore change the mapping only with no AXI traffic outstanding.


Ordering
--------

The table gives the outcome wherever requests can meet on one address or one resource. A unit is the
64-byte block an address falls in.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Reads with the same ARID
     - Data returns in AR order, and the beats of each burst in address order.
   * - Reads with different ARIDs
     - The order is free. Beats of different IDs may interleave beat by beat.
   * - Write responses
     - B responses return in AW order, whatever their IDs.
   * - Writes to the same unit, any IDs
     - Performed in the order of their AW handshakes, and beats of one burst in beat order. Where strobes
       overlap, the byte of the later write remains.
   * - A read and a write to the same unit, both outstanding
     - The order is free, whatever the IDs. Each byte read returns either its value before the write or the
       written value.
   * - A read whose AR handshake follows the B handshake of a write to the same unit
     - The read returns the data of that write, or of a later one.
   * - A DECERR burst among bursts of the same ID
     - It keeps its place. DECERR read beats return in AR order of their ID, and the DECERR B response in AW
       order.
   * - Refresh and traffic on one bank
     - Refresh never reorders requests or changes data. A bank claimed by refresh takes no new ACT until its
       REF is done, and requests to it wait (see `Refresh`_).
   * - A frequency switch and outstanding traffic
     - The port freezes between units. Units already past the front end complete at the old point, R and B
       keep flowing, and bursts cut by the freeze continue at the new point. Data and order are as without
       a switch.
   * - Idle power-down and new requests
     - Handshakes are accepted during power-down. A request that reaches a queue ends power-down and waits
       for the exit, and nothing is lost or reordered (Idle power-down).


PHY command interface
---------------------

Commands
~~~~~~~~

Per pseudo-channel and per cycle, the block drives at most one row command and one column command. A row
command and a column command in the same cycle never target the same bank. MRS, PDE, PDX, SRE and SRX apply
to the whole channel and are always issued on both pseudo-channels in the same cycle. Bank group, bank and
address fields are zero where the table does not use them.

.. list-table:: Row commands (``phc_phy_row_type``)
   :header-rows: 1
   :widths: 12 12 76

   * - Code
     - Command
     - Fields
   * - 0
     - ACT
     - Bank group, bank, row
   * - 1
     - PRE
     - Bank group, bank
   * - 2
     - PREA
     - None
   * - 3
     - REFab
     - None
   * - 4
     - REFpb
     - Bank group, bank
   * - 5
     - MRS
     - Mode-register index in row address [11:8], value in [7:0]
   * - 6
     - PDE
     - None
   * - 7
     - PDX
     - None
   * - 8
     - SRE
     - None
   * - 9
     - SRX
     - None

.. list-table:: Column commands (``phc_phy_col_type``)
   :header-rows: 1
   :widths: 12 12 76

   * - Code
     - Command
     - Fields
   * - 0
     - RD
     - Bank group, bank, column
   * - 1
     - RDA
     - Bank group, bank, column, with auto-precharge
   * - 2
     - WR
     - Bank group, bank, column
   * - 3
     - WRA
     - Bank group, bank, column, with auto-precharge

Data
~~~~

A unit moves as two 256-bit beats on consecutive cycles. Beat 0 carries bytes 0 to 31 of the unit and beat 1
bytes 32 to 63. For a WR or WRA on the bus in cycle T, the block drives beat 0 with its byte mask at T + WL
and beat 1 at T + WL + 1, with ``phc_phy_wdata_valid`` high in exactly those cycles. For an RD or RDA on the
bus in cycle T, the PHY returns beat 0 at T + RL and beat 1 at T + RL + 1 with ``phc_phy_rdata_valid`` high.
RL and WL include the PHY latency. The block pairs returned beats with its reads in command order per
pseudo-channel.

Timing rules
~~~~~~~~~~~~

Every parameter comes from the active table and counts controller cycles. A rule "A to B, t" means that
B appears on the PHY bus of the same pseudo-channel at least t cycles after A. No command is issued a cycle
early. A scheduler command is issued from exactly the first cycle the rules allow when nothing else holds
it, and the refresh engine and the frequency and power unit add the request latencies stated with them.
The legal minimum of tRAS is two cycles, because a PRE is never issued in the cycle after the ACT of its
bank.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Spacing
     - From, to
   * - tRCDRD
     - ACT to RD or RDA of the same bank
   * - tRCDWR
     - ACT to WR or WRA of the same bank
   * - tRAS
     - ACT to PRE, to PREA and to the internal precharge of RDA or WRA, same bank
   * - tRC
     - ACT to ACT of the same bank
   * - tRP
     - PRE, PREA or internal precharge to ACT or REFpb of that bank, and to REFab, MRS and SRE, also when
       the bank was already closed
   * - tRTP
     - RD or RDA to PRE, PREA and internal precharge of the same bank
   * - WL + 2 + tWR
     - WR or WRA to PRE, PREA and internal precharge of the same bank, and to PDE and SRE
   * - tRRD_L
     - ACT to ACT of another bank in the same bank group
   * - tRRD_S
     - ACT to ACT in another bank group, and ACT to REFpb of another bank
   * - tFAW
     - First to fifth of any five consecutive ACTs
   * - tCCD_L
     - RD or RDA to RD or RDA, and WR or WRA to WR or WRA, same bank group
   * - tCCD_S
     - The same pairs in different bank groups
   * - tRTW
     - RD or RDA to WR or WRA, any bank
   * - WL + 2 + tWTR_L
     - WR or WRA to RD or RDA, same bank group
   * - WL + 2 + tWTR_S
     - WR or WRA to RD or RDA, different bank groups
   * - tRFCab
     - REFab to ACT, REFab, REFpb, MRS and SRE
   * - tRFCpb
     - REFpb to ACT and REFpb of the same bank, and REFpb to REFab, MRS and SRE
   * - tRREFD
     - REFpb to REFpb or ACT of another bank
   * - tMRD
     - MRS to any command
   * - RL + 2
     - RD or RDA to PDE and SRE
   * - 1
     - Any command to PDE
   * - tPD
     - PDE to PDX
   * - tXP
     - PDX to any command
   * - tCKESR
     - SRE to SRX
   * - tXS
     - SRX to any command

The internal precharge of an RDA or WRA takes place in the first cycle in which an explicit PRE to the bank
would be legal: at max(T\ :sub:`ACT` + tRAS, T\ :sub:`RD` + tRTP, T\ :sub:`WR` + WL + 2 + tWR), where
T\ :sub:`ACT` is the cycle of the bank's ACT and T\ :sub:`RD` and T\ :sub:`WR` are the cycles of the last read
and the last write to the bank, the RDA or WRA itself included.
Bank state rules apply as well. ACT and REFpb need the bank closed, RD, RDA, WR and WRA need it open to the
unit's row with no precharge pending, and PRE needs it open. REFab, MRS and SRE need every bank closed.
Between PDE and PDX the only command is PDX, and between SRE and SRX the only command is SRX. Commands after SRX are not spaced against commands before SRE, because self-refresh and the
clock-change handshake separate them. After SRX only tXS binds, counted in
cycles of the table loaded during self-refresh.


Scheduling
----------

Each pseudo-channel keeps its units in a read queue of 64 and a write queue of 32 and serves them in
batches, either reads or writes. In a batch, the column command goes to the oldest unit of the batch
whose row is open and whose timing allows it, and units in a bank group other than that of the last column
command go first. A promoted unit bars younger units of its queue (see `Age cap`_). The row command goes to the oldest unit of the batch, among those that do not wait for a
queued write, whose ACT or PRE the bank state and timing allow. A PRE is issued only to a bank to which no
row hit of either queue is queued, apart from the PRE of a promoted unit (see `Age cap`_). A unit of the
other queue can take an ACT when no unit of the batch needs a row command. The batch turns to writes at the
high watermark (SCH_WM.HIGH) and back to reads at the low watermark (SCH_WM.LOW), in both cases after at
least MIN_BATCH column commands. It turns at once when its queue is empty, when none of its units can
progress by time alone, or when the oldest read waits for a queued write to the same unit. A promoted unit
can hold back the watermark turns (see `Age cap`_).
A turn costs no cycle. It is decided with every column command up to the one on the bus counted, so the
first column command of the new batch can follow the last one of the old batch in the next cycle, and it
comes at the first cycle the timing rules allow (tRTW after a read, WL + 2 + tWTR_S or tWTR_L after a
write) when nothing else holds it. When the oldest read
waits for a write that is a row miss while read row hits to the write's bank are queued, no unit is
promoted and no write can progress by time alone, the batches therefore alternate every cycle. The hits
issue in the read cycles, each at most one cycle later than in a read batch, until none is left and the
write can take its row command.

A read column command also needs room in the issued-read FIFO of the pseudo-channel, which has 32 entries.
A read holds its entry from its column command at T until its second beat is captured, and another read
column command can take the entry from T + RL + 4.
RREADY has no effect on the FIFO, because every queued read already owns its reorder-buffer slot. Read
column commands are at least two cycles apart, the least that tCCD_S and tCCD_L allow, so the FIFO can be
full only when RL is 60 or more, and then for at most RL − 59 consecutive cycles. A read that waits for room
therefore waits on time, as it does on a timing counter, and counts as able to progress.

Age cap
~~~~~~~

The age of a queued unit counts the cycles since it entered its queue, at any length of wait. Once the
oldest unit of a queue has an age of at least SCH_AGE.CAP, it is promoted:

* no younger unit of that queue takes a column command to its bank,
* while its row is open, it is not linked to a queued write and tCCD_S is above tCCD_L, no younger unit
  of that queue takes a column command to another bank group,
* while its bank is closed, its queue is the current batch's and tRRD_S is above tRRD_L, no unit of either
  queue takes an ACT to another bank group,
* its precharge waits only for row hits of the other queue that entered before it,
* a batch of the other queue turns to its queue after at least MIN_BATCH column commands,
* a batch of its own queue in which no promoted unit has yet taken a column command turns for the other
  queue's watermark or age cap only after the column command of this unit.

A promoted unit waits on the other queue while it is a read linked to a queued write, or while row hits of
the other queue that entered before it are queued to its bank. While it does, a batch of the other queue
does not turn for a watermark or an age cap, and a batch of its own queue is not held for it and turns
after at least MIN_BATCH column commands. The turns at once for an empty queue, a queue that cannot
progress and a linked oldest read are kept in every case.

For the precharge rule and the wait on the other queue, of two units that have both waited 4,096 cycles or
more, neither counts as having entered first.

Wait bound
~~~~~~~~~~

The wait of a unit past the age cap starts in the first cycle in which it is the oldest of its queue and
its age is at least SCH_AGE.CAP, and ends in the cycle of its column command. Every cycle is counted.
With every value taken from the active table and configuration, the terms are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Term
     - Value
   * - close
     - max(tRAS, tRTP, WL + 2 + tWR)
   * - open
     - max(tRP, tRC) + max(tRRD_L, tRRD_S, tFAW)
   * - col
     - max(tCCD_L, tCCD_S)
   * - turn
     - tRTW + WL + 2 + max(tWTR_L, tWTR_S)
   * - miss_RD
     - close + open + tRCDRD
   * - miss_WR
     - close + open + tRCDWR
   * - older
     - miss_RD + miss_WR + turn + 3 × col + 2 × max(0, RL − 59)
   * - reopen
     - open + max(tRCDRD, tRCDWR) + 2 × col
   * - claim
     - REFWAIT + close + max(tRP, 2) + max(tRREFD, tRRD_S) + 1 + tRFCab in all-bank mode, tRFCpb
       otherwise
   * - exit
     - tPD + tXP + 5
   * - return
     - 8 × max(0, RL − 59)

The waits are at most

* read: (MIN_BATCH + 1) × (miss_RD + miss_WR + 2 × col) + turn + k × older + miss_RD + 2 × col + exit +
  5 + return + n × (claim + reopen),
* write: (MIN_BATCH + 1) × (miss_RD + miss_WR + 2 × col) + turn + k × older + miss_WR + 2 × col + exit +
  5 + return + n × (claim + reopen).

Two counts are taken from the wait itself:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Count
     - Value
   * - k
     - The units of the other queue that are queued to the unit's bank and entered before it, counted in
       the cycle before its wait starts. For a read that is linked to a queued write, every queued write
       that entered before it, in any bank. So k is at most 64 for a write and 32 for a read.
   * - n
     - The REFab and REFpb commands issued during the wait, plus two. One covers a refresh running at its
       start and one a claim still running at its end.

The bound holds for every MIN_BATCH from 0 to 63 and for all traffic. The derivation is given for a read
and holds for a write with the queues exchanged.

Each column command that the bound counts is allowed a row miss and a column spacing, measured from the
column command before it on the bus. Every command that can hold it back is on the bus by then, so its
row is ready within miss_RD or miss_WR, and tCCD_L after a column command of its own bank group or
tCCD_S after one of another group runs out within col. Where the direction changes, turn is added for
tRTW or WL + 2 + tWTR. The first column command after a turnaround is counted in the batch that it opens,
so it already has its spacing.

If a read batch is current when the wait starts, the read takes its column command in that batch, or the
batch turns after at most max(MIN_BATCH, 1) column commands. The batch turns before the read only if it
has already issued a promoted read, in which case the read, being promoted, issues after one row miss
unless the batch turns first, or if the read waits on writes, in which case nothing holds the batch past
MIN_BATCH. A write batch turns back once it has MIN_BATCH column commands, its own first promoted write
has issued and the read no longer waits on writes. Without writes in k that is one batch of at most
MIN_BATCH + 1 column commands, and the read batch after it holds the read until its column command. The
two batches give the first term and one turn in each direction.

Once the read's row is open and tRCDRD has passed, no younger read of its own bank group goes first,
because it waits for the same spacing and the read is older. When tCCD_S is at most tCCD_L, younger reads
of other bank groups can go while the read still waits for tCCD_L after the last read of its own group,
and the read follows the last of them after tCCD_S, as the oldest unit in a bank group other than that of
the last column command. When tCCD_S is above tCCD_L, no younger read of another bank group takes a column
command while the read's row is open. Either way its column command comes at most tCCD_L + tCCD_S after
its row is ready, and within miss_RD + 2 × col in all. The same holds for every promoted write that the
read waits on.

The read waits on writes only through the writes counted in k, and new writes enter after it and never join
them. Each write in k costs at most the term older. The oldest write entered before the read, which is the
oldest read, so that write is past the cap and its precharge waits for no read. Every write in k therefore
issues as the promoted head, or earlier as a row hit, after one row miss of its own and two column spacings,
as the read does. Such a write can also close the read's row after the read's own ACT. The read, promoted in
its batch, opens its row, and if a write in k hits that row the read waits on writes again. Its batch then
turns after MIN_BATCH column commands unless the read has issued first, and because the read takes the first
column command that its timing allows, these column commands come before its tRCDRD and one column spacing
have passed. The promoted write head then closes the row for its own row miss. Each write in k thus adds its
own row miss, the reopening of the read's row, both turnarounds and three column spacings. A write batch
stays current while the read waits on a write in k. Once a write in k has issued in it, its other column
commands go while the next write in k makes its row miss, and after the last write in k they are the batch
counted in the first term. For a read linked to a queued write, the read batch turns at once until the
linked write has issued, and every write queued ahead of it issues as the promoted head in turn, one row
miss each. The writes in k after the linked write follow as above.

A refresh claim and a hold of the power unit end without any column command of the batch, and the turns
at once remain, so a held batch never waits for the units that the promoted unit itself waits on. A forced
close can take a row opened for the read or for a write in k before its column command. That row is
opened again after the REF, and its column command waits for its spacing again behind the column commands
issued meanwhile, which adds at most reopen to the claim. In all-bank mode a claim can be followed by
further REFab pulled in after it. Each of them is counted in n, and each follows the REFab before it by at
most tRFCab + 2 cycles, which is less than claim, because claim is at least tRFCab + 6. In continuous mode
several claims can follow each other during one wait. The wait also holds one power-down exit (exit) and
five cycles of registered decisions. Two promoted units never wait on each other's queue, because each
waits only for units that entered before it.

The term return is zero for RL below 60. Any 32 read column commands span at least 62 cycles, so a full
issued-read FIFO delays a read by at most RL − 59 cycles and each further run of 32 reads by at most
RL − 60 more. A read in k can find the FIFO full twice, because one younger read in another bank group can
take the entry freed first, and the term older holds both waits. Apart from the reads in k, a wait depends
on at most 128 read column commands, MIN_BATCH + 1 in the read batch that a write sees with one younger
read in another bank group beside each, and on the promoted read itself, which can also find the FIFO full
twice. These delays add up to less than 8 × (RL − 59).


Refresh
-------

Each pseudo-channel refreshes on its own. REF_CTRL.MODE selects off, all-bank (REFab) or per-bank (REFpb).
Mode off exists for bandwidth comparison and gives the device no refresh. In mode off the engine does not
tick, and from the restart that follows the configuration load the debt stays at zero. Continuous mode
still follows the debt, so it is on and counted when CONT_EN is set and ON is at or below zero, but it
claims nothing.

Interval
~~~~~~~~

The table fields tREFIab and tREFIpb hold the rounded-up cycle count N of the interval. The refresh engine
ticks every N − 1 cycles, which is shorter than the nanosecond interval because N is rounded up. While the
synchronized temperature flag is high it ticks every (N − 1) >> 1 cycles. If the flag rises when the
running count has already reached the half interval, the engine ticks in the first cycle the synchronized
flag is high and restarts the count.

The device counts its retention from the release of its reset and from SRX, so the interval restarts there.
It runs from then on, also during power-down, until the completion of the next frequency-switch drain, and
stops from that cycle until SRX. No refresh can issue between the restart and tMRD after MR7, because tXS
and the mode-register writes come first. In that time the engine raises no claim and no request, ticks add
to the debt as usual, and a tick that would take the debt to P is dropped, so that the claim raised when
refresh starts still meets the debt bound.

Debt
~~~~

Each tick adds one to the refresh debt and each REFab (all-bank mode) or REFpb (per-bank mode) subtracts
one. The debt ranges from minus the pull-in bound (REF_CTRL.PULL) to the postpone bound P (REF_CTRL.POST).
A REF is permitted while the debt is above minus the pull-in bound. Under the `Register constraints`_ the
debt never exceeds P. The restart of the interval at device reset release and at SRX, which follow every
configuration load, sets the debt to zero. DEBT shows both debts, and counts a REF from the cycle
after the REF is on the PHY bus.

Opportunistic refresh and claims
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Below the claim level, the engine refreshes only when its target is idle (closed, with no queued request
and with its timing met) and a REF is permitted. Such a REF is issued only in a cycle with no scheduler row
command. A REF that leaves the debt below zero is a pull-in.

The engine claims its target when continuous mode is on or the debt is at least max(P − 1, 1), and only
while a REF is permitted, so a claim always ends in a REF. A claimed bank takes no new ACT until the last
REF of the claim is on the PHY bus, so an ACT to it can follow that REF by exactly tRFCab or tRFCpb. A
claim ends with its first REF unless it continues as a burst (see `Refresh bursts`_). Row hits to it may
continue for REFWAIT cycles of the active table, after which the bank is force-closed. Its column commands
stop, the engine issues PRE (PREA in all-bank mode) as soon as timing allows, and then the REF. Claimed
refresh commands go before every scheduler row command, and only the frequency and power unit's commands
go before them. No refresh command is issued while that unit holds the schedulers.

While a claimed bank is closed and waits for its REF, the scheduler activates no bank at all, because
every ACT to another bank restarts the tRRD_S that a REFpb needs. A bank counts as closed from the cycle
after its PRE, PREA, RDA or WRA is on the PHY bus, or from the first cycle of a claim on a closed bank. No
scheduler ACT is therefore issued from the second cycle after that command, or from the second cycle of
such a claim, until the REF. In all-bank mode every bank is claimed, so this adds nothing there.

The engine learns that a command of its own was issued only from the PHY bus, in the cycle the command is
on it, and it raises its next request at the end of that cycle. A REF therefore follows its PRE or PREA by
at least two cycles, and two REFs of one engine are at least two cycles apart. A PREA, once requested, is
issued even if the scheduler has closed every bank in the meantime. An ACT issued in the cycle after the
engine picks a closed bank for a claim opens that bank before the claim can block it, and its forced close
then follows one cycle after the first cycle its timing allows.

Refresh bursts
~~~~~~~~~~~~~~

In all-bank mode a claim can continue after its first REFab with further REFab, so that the next claim
comes later and rows opened after the burst have time for their column commands. The number of further
REFab is limited by the burst depth D.

A claim is starved when, in the cycle its forced close is decided (REFWAIT cycles after it starts, or in
its first cycle with REFWAIT 0), a bank of the pseudo-channel is open and no column command has been on
the PHY bus of that pseudo-channel since the previous REFab. Each starved claim adds one to D, which
saturates at 15. D never decreases. The restart at device reset release and at SRX, which follows every
configuration load, sets it to zero. In per-bank mode no claim counts as starved and D stays zero.

After each REFab of a claim the engine requests a further REFab if fewer than D further REFab have been
issued in the claim and the debt after that REFab is above minus the pull-in bound. Otherwise the claim
ends. A further REFab is requested in the cycle after the previous one is on the PHY bus, so with tRFCab
of two or more it follows the previous one by exactly tRFCab when nothing of the frequency and power unit
holds it. The claim mask is held for the whole burst, so the scheduler issues no ACT between its REFs.
With tRFCab of one an ACT picked in the cycle of a REFab can still follow it. The engine then withdraws
its REFab request, closes the bank with PREA once the force has been decided and its timing allows, and
issues the REFab after it. Every REFab of a burst counts as a REFab, one that leaves the debt below zero
counts as a pull-in, and a PREA inside a burst counts as a forced close.

A burst that is not cut short by D ends with the debt at minus the pull-in bound. The next claim then
follows at the earliest after pull-in + max(P − 1, 1) ticks, or pull-in + min(max(P − 1, 1), REF_CONT.ON)
ticks with CONT_EN set, and the progress constraints of `Register constraints`_ make that time long enough
for a row opened after the burst to receive its column command.

Continuous mode
~~~~~~~~~~~~~~~

When REF_CTRL.CONT_EN is set, continuous mode is on from the first cycle in which the debt is at or above
REF_CONT.ON until the first cycle in which it is at or below REF_CONT.OFF, and both conditions are checked
in every cycle. Both changes take effect in the first cycle of the new debt, so the REF that brings the
debt to OFF is the last one claimed in continuous mode. While the mode is on, every refresh is claimed.

The restart at device reset release and at SRX turns the mode off. With ON at or below zero the mode is
therefore on again from the second cycle after the release or the SRX. A configuration load applies the
new thresholds from the cycle after the grant, so the mode can turn on or off in the second cycle after
the grant, also while the debt is frozen in self-refresh or before the device reset release. CNT.CONT
counts every entry into the mode, these included.

Per-bank order
~~~~~~~~~~~~~~

In per-bank mode every bank is refreshed once per round of 16 REFpb. A candidate is a bank not yet
refreshed in the current round and not inside its tRFCpb. With REF_CTRL.ORDER 0 the engine picks the
lowest-numbered candidate. With ORDER 1 it picks the lowest-numbered candidate that is closed and has no
queued request, and otherwise the lowest-numbered candidate. Bank number b is BG × 4 + BA. A configuration
load keeps the record of the current round.

Counters
~~~~~~~~

Each pseudo-channel counts REFab, REFpb, forced closes (each PRE or PREA issued by the refresh engine),
pull-ins and entries into continuous mode (see `Counter registers`_).


Frequency switch and power states
---------------------------------

Frequency switch
~~~~~~~~~~~~~~~~

A write of CTRL with START set starts a switch to CTRL.POINT. A switch to the active point loads a new
configuration without a clock change. The sequence is:

1. The front end freezes between units from the third cycle after the CTRL access, or later if power-down
   must end first. It accepts no AR, AW or W handshake and emits no unit. It keeps its FIFOs,
   partial bursts and owed W beats. B and R keep flowing, and the reorder buffer is not part of the drain.
2. Traffic drains while refresh keeps running. The drain condition is that the front end pipeline is quiet,
   both read and write queues and write data sequencers are empty, both issued-read FIFOs are empty and
   both refresh debts are zero or below. Once it has held for two consecutive cycles, the second with no
   refresh claim held, the schedulers stop in the next cycle and a refresh tick due in that cycle is not
   counted. The drain is complete if the condition still holds in that cycle. Otherwise the schedulers
   resume and the drain goes on.
3. PREA and then SRE are issued on both pseudo-channels.
4. After tCKESR the clock-change handshake runs with the target point. Its grant is a configuration load,
   and STATUS.POINT changes to the target.
5. SRX is issued and the refresh intervals restart with zero debt. After tXS of the new table the block
   writes MR0 to MR7 of the new table.
6. tMRD after MR7, refresh starts, the front end reopens and STATUS.SWITCH_BUSY clears.

Idle power-down
~~~~~~~~~~~~~~~

The block is idle in a cycle in which no AWVALID, WVALID or ARVALID is high at the port, the front end holds
no work in its FIFOs, burst generators or pipeline stages, both queues, write data sequencers and
issued-read FIFOs are empty, both refresh debts are zero or below and neither refresh engine holds a claim.
The idle condition is registered once before use, and the port valids are registered once more before
they enter it.

With PD.EN set, power-down is entered when the registered idle condition has held for PD.IDLE consecutive
cycles, no switch is pending and no claim is held in that cycle. The schedulers stop from the next cycle.
A command they picked in the cycle of the decision still reaches the bus, and PDE is decided only once
the trackers count it. If the block stops being idle or a claim is raised before PDE is decided, it
returns to normal operation without a PDE. Banks may remain open through power-down.

Power-down ends when a claim is held or the registered idle condition fails, for example through a valid
at the port, a unit in the front end or a queue, a refresh debt reaching one, or a switch request. The
power unit decides PDX in the first cycle, tPD or more cycles after its decision of PDE, in which one of
these holds, and PDX is on both pseudo-channels two cycles after the decision (`Issue of power
commands`_). If the condition has cleared by then, the device stays in power-down. Only a DECERR burst,
which needs no DRAM access, passes through the block that quickly. The next command follows tXP later.
The AXI port stays open during power-down.

Issue of power commands
~~~~~~~~~~~~~~~~~~~~~~~

The frequency and power unit decides PDE, PDX, SRE, SRX, MRS and the PREA of a switch itself, only in a
cycle in which it holds the schedulers and no scheduler command is on either bus. The command is on both
buses two cycles after the decision. The unit spaces its own commands exactly: MRS after MRS by tMRD, PDX
after PDE by tPD, MR0 after SRX by tXS, and the end of initialization or of a switch follows MR7 by tMRD.
PDE, SRE, SRX and PREA are decided on the trackers' readiness, which counts the bus up to the cycle
before and looks one cycle ahead, so each of them can follow the first cycle its timing rules allow by one
cycle, and SRE follows its PREA by at least three cycles when a bank was open. A command that follows its
predecessor by one or two cycles is decided before that predecessor is on the bus or in the same cycle, as
PDX is with tPD of 1 or 2.


Register map
------------

The registers are 32 bits wide at 4-byte aligned offsets. Bits not listed read as zero and ignore writes.
Writes to read-only registers are ignored without error. Tables and configuration registers take effect at
the next configuration load, which happens at the grant of every clock-change handshake (initialization and
frequency switch). It copies the target point's table into the active table and every configuration
register (MAP, HASH_*, REF_CTRL, REF_CONT, SCH_WM, SCH_AGE, PD, INIT) into the active configuration. The
register header gives software the same map.

.. list-table:: Register summary
   :header-rows: 1
   :widths: 16 18 10 56

   * - Offset
     - Name
     - Access
     - Function
   * - 0x000
     - ID
     - RO
     - Block identification, reads 0x5048_4301
   * - 0x004
     - CTRL
     - RW
     - Frequency switch target and start
   * - 0x008
     - STATUS
     - RO
     - Active point, initialization, switch and power state
   * - 0x00C
     - ERR
     - W1C
     - Sticky error flags
   * - 0x010
     - DEBT
     - RO
     - Refresh debt of both pseudo-channels
   * - 0x020
     - MAP
     - RW
     - Address mapping mode
   * - 0x024 to 0x034
     - HASH_PC, HASH_BG0, HASH_BG1, HASH_BA0, HASH_BA1
     - RW
     - Bank hash masks, in this order at 4-byte steps
   * - 0x040
     - REF_CTRL
     - RW
     - Refresh mode, order and bounds
   * - 0x048
     - REF_CONT
     - RW
     - Continuous-mode thresholds
   * - 0x050
     - SCH_WM
     - RW
     - Batching watermarks and minimum batch
   * - 0x054
     - SCH_AGE
     - RW
     - Age cap
   * - 0x060
     - PD
     - RW
     - Idle power-down
   * - 0x064
     - INIT
     - RW
     - Device reset hold
   * - 0x080
     - CNT_CTRL
     - W
     - Counter clear
   * - 0x100, 0x200, 0x300
     - TBL0, TBL1, TBL2
     - RW
     - Timing tables of points 0, 1 and 2
   * - 0x400, 0x420
     - CNT0, CNT1
     - RO
     - Refresh counters of PC0 and PC1

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 8 10 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - CTRL
     - POINT
     - [1:0]
     - RW
     - 0
     - Target point of the next switch
   * - CTRL
     - START
     - [8]
     - W
     - 0
     - Writing 1 starts a switch. Reads 0
   * - STATUS
     - POINT
     - [1:0]
     - RO
     - 0
     - Point of the active table
   * - STATUS
     - INIT_DONE
     - [2]
     - RO
     - 0
     - Initialization complete
   * - STATUS
     - SWITCH_BUSY
     - [3]
     - RO
     - 0
     - A switch is pending or running
   * - STATUS
     - PD
     - [4]
     - RO
     - 0
     - Device in power-down
   * - STATUS
     - SR
     - [5]
     - RO
     - 0
     - Device in self-refresh
   * - STATUS
     - TEMP_HOT
     - [6]
     - RO
     - 0
     - Synchronized temperature flag
   * - STATUS
     - STATE
     - [11:8]
     - RO
     - 0
     - State of the frequency and power unit (table below)
   * - ERR
     - ORPHAN_PC0
     - [0]
     - W1C
     - 0
     - PC0 returned a read beat with no read outstanding
   * - ERR
     - ORPHAN_PC1
     - [1]
     - W1C
     - 0
     - PC1 returned a read beat with no read outstanding
   * - ERR
     - DECERR
     - [2]
     - W1C
     - 0
     - An AXI burst was answered with DECERR
   * - ERR
     - PSLVERR
     - [3]
     - W1C
     - 0
     - An APB access was answered with PSLVERR
   * - DEBT
     - PC0
     - [4:0]
     - RO
     - 0
     - PC0 refresh debt, two's complement
   * - DEBT
     - PC1
     - [12:8]
     - RO
     - 0
     - PC1 refresh debt, two's complement

A write with START set takes effect at once. It is answered with PSLVERR and has no effect, POINT included,
when STATUS.INIT_DONE is 0, when a switch is pending or running (including a START accepted in the previous
cycle), or when the target is 3. The target is the written POINT if PSTRB[0] is set and the stored POINT
otherwise. START is seen only with PSTRB[1] set.

ERR bits are set by their events and cleared by writing 1 with PSTRB[0] set. An event in the cycle of the
clear leaves the bit set. The bits are sticky flags, not counts, so two events in one cycle (a read DECERR
and a write DECERR, for example) set the bit once.

.. list-table:: STATUS.STATE
   :header-rows: 1
   :widths: 10 22 68

   * - Value
     - State
     - Meaning
   * - 0
     - INIT_CLOCK
     - Clock-change handshake to point 0 during initialization
   * - 1
     - INIT_RESET
     - Device reset held
   * - 2
     - INIT_RELEASE
     - Device reset released
   * - 3
     - MRS
     - Mode-register writes of initialization, or after SRX of a switch
   * - 4
     - RUN
     - Normal operation
   * - 5
     - DRAIN
     - Switch drain
   * - 6
     - PREA
     - Switch, closing all banks
   * - 7
     - SRE
     - Switch, entering self-refresh
   * - 8
     - SR_CLOCK
     - Switch, clock-change handshake
   * - 9
     - SRX
     - Switch, leaving self-refresh, until SRX is decided
   * - 10
     - PD_ENTER
     - Power-down decided, PDE pending
   * - 11
     - PD
     - Power-down

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 14 8 10 14 40

   * - Register
     - Field
     - Bits
     - Reset
     - Legal range
     - Description
   * - MAP
     - MODE
     - [0]
     - 0
     - 0, 1
     - Mapping mode (see `Address mapping`_)
   * - HASH_*
     - MASK
     - [14:0]
     - 0
     - Any
     - Row bits whose parity flips the selector bit
   * - REF_CTRL
     - MODE
     - [1:0]
     - 2
     - 0 to 2
     - 0 off, 1 all-bank, 2 per-bank. 3 is reserved
   * - REF_CTRL
     - ORDER
     - [4]
     - 1
     - 0, 1
     - Per-bank order, 0 fixed, 1 idle-first
   * - REF_CTRL
     - POST
     - [11:8]
     - 8
     - 1 to 8
     - Postpone bound P
   * - REF_CTRL
     - PULL
     - [15:12]
     - 4
     - 0 to 8
     - Pull-in bound
   * - REF_CTRL
     - CONT_EN
     - [16]
     - 1
     - 0, 1
     - Continuous mode enable
   * - REF_CONT
     - ON
     - [4:0]
     - 6
     - −16 to 15
     - Continuous-mode enable threshold, two's complement
   * - REF_CONT
     - OFF
     - [12:8]
     - 1
     - −16 to 15
     - Continuous-mode disable threshold, two's complement
   * - SCH_WM
     - HIGH
     - [5:0]
     - 24
     - 1 to 32
     - Write-queue level that switches the batch to writes
   * - SCH_WM
     - LOW
     - [13:8]
     - 8
     - 0 to 31
     - Write-queue level that switches the batch back to reads
   * - SCH_WM
     - MIN_BATCH
     - [21:16]
     - 8
     - 0 to 63
     - Minimum column commands per batch
   * - SCH_AGE
     - CAP
     - [11:0]
     - 96
     - 1 to 4095
     - Age cap in cycles
   * - PD
     - EN
     - [0]
     - 0
     - 0, 1
     - Idle power-down enable
   * - PD
     - IDLE
     - [25:16]
     - 64
     - 1 to 1023
     - Idle cycles before power-down
   * - INIT
     - RESET_HOLD
     - [19:0]
     - 66667
     - Any
     - Device reset hold in cycles of point 0

The scheduler behaviour these fields control is given in `Scheduling`_.

Timing tables
~~~~~~~~~~~~~

Each point has a table of 36 words at 0x100 × (point + 1). Field i is at offset 4 × i in its table, in the
low bits of its word. Every value is in controller cycles of that point.

.. list-table::
   :header-rows: 1
   :widths: 8 10 14 8 10 10 10 14

   * - Index
     - Offset
     - Field
     - Bits
     - Point 0
     - Point 1
     - Point 2
     - Legal range
   * - 0
     - 0x00
     - RL
     - 6
     - 7
     - 6
     - 5
     - 1 to 63
   * - 1
     - 0x04
     - WL
     - 6
     - 2
     - 2
     - 2
     - 2 to 63
   * - 2
     - 0x08
     - tRCDRD
     - 8
     - 3
     - 2
     - 2
     - 2 to 255
   * - 3
     - 0x0C
     - tRCDWR
     - 8
     - 3
     - 2
     - 2
     - 2 to 255
   * - 4
     - 0x10
     - tRP
     - 8
     - 3
     - 2
     - 1
     - 1 to 255
   * - 5
     - 0x14
     - tRAS
     - 8
     - 6
     - 4
     - 2
     - 2 to 255
   * - 6
     - 0x18
     - tRC
     - 8
     - 7
     - 4
     - 2
     - 1 to 255
   * - 7
     - 0x1C
     - tRTP
     - 8
     - 1
     - 1
     - 1
     - 1 to 255
   * - 8
     - 0x20
     - tWR
     - 8
     - 3
     - 2
     - 1
     - 1 to 255
   * - 9
     - 0x24
     - tRRD_S
     - 8
     - 1
     - 1
     - 1
     - 1 to 255
   * - 10
     - 0x28
     - tRRD_L
     - 8
     - 1
     - 1
     - 1
     - 1 to 255
   * - 11
     - 0x2C
     - tFAW
     - 8
     - 5
     - 3
     - 2
     - 1 to 255
   * - 12
     - 0x30
     - tCCD_S
     - 8
     - 2
     - 2
     - 2
     - 2 to 255
   * - 13
     - 0x34
     - tCCD_L
     - 8
     - 2
     - 2
     - 2
     - 2 to 255
   * - 14
     - 0x38
     - tWTR_S
     - 8
     - 1
     - 1
     - 1
     - 1 to 255
   * - 15
     - 0x3C
     - tWTR_L
     - 8
     - 2
     - 1
     - 1
     - 1 to 255
   * - 16
     - 0x40
     - tRTW
     - 8
     - 8
     - 7
     - 6
     - 1 to 255
   * - 17
     - 0x44
     - tRFCab
     - 10
     - 87
     - 52
     - 26
     - 1 to 1023
   * - 18
     - 0x48
     - tRFCpb
     - 10
     - 54
     - 32
     - 16
     - 1 to 1023
   * - 19
     - 0x4C
     - tRREFD
     - 8
     - 3
     - 2
     - 1
     - 1 to 255
   * - 20
     - 0x50
     - tMRD
     - 8
     - 5
     - 3
     - 2
     - 1 to 255
   * - 21
     - 0x54
     - tXP
     - 8
     - 4
     - 2
     - 1
     - 1 to 255
   * - 22
     - 0x58
     - tXS
     - 10
     - 90
     - 54
     - 27
     - 1 to 1023
   * - 23
     - 0x5C
     - tCKESR
     - 8
     - 4
     - 2
     - 1
     - 1 to 255
   * - 24
     - 0x60
     - tPD
     - 8
     - 4
     - 2
     - 1
     - 1 to 255
   * - 25
     - 0x64
     - tREFIab
     - 16
     - 1,300
     - 780
     - 390
     - Constraint
   * - 26
     - 0x68
     - tREFIpb
     - 12
     - 82
     - 49
     - 25
     - Constraint
   * - 27
     - 0x6C
     - REFWAIT
     - 8
     - 16
     - 8
     - 2
     - Constraint
   * - 28 to 35
     - 0x70 to 0x8C
     - MR0 to MR7
     - 8
     - 0
     - 0
     - 0
     - Any

REFWAIT is the maximum wait of a refresh claim before the forced close. It is a table field, not a
configuration field, so that every point meets its own debt-bound constraint. The mode-register values are
those the device needs at the point, and software sets them.

The reset values of points 0, 1 and 2 are a working configuration at 3.0, 5.0 and 10.0 ns (333, 200 and
100 MHz). They derive from
the HBM2 figures of the HBM2 device model of the Ramulator 2 DRAM simulator, timing preset HBM2_2Gbps
(1.0 ns clock): tCL 7 ns, tRCD 7 ns for reads and writes, tRP 7 ns, tRAS 17 ns, tRC 19 ns, the longer tRTP
of 3 ns, tWR 8 ns, tCWL 2 ns, tCCD_L 2 ns, tRRD_S 2 ns, tRRD_L 3 ns, tWTR_S 3 ns, tWTR_L 4 ns, tFAW 15 ns,
per-bank tRFC 160 ns, tREFI 3,900 ns, tRREFD 8 ns, and for 4 Gb density tRFC 260 ns. The same model family's
first-generation HBM entry (speed HBM_1Gbps) gives tXP 10 ns, tCKESR 10 ns, tPD 10 ns and, for 4 Gb, tXS
270 ns. tMRD (15 ns) and tREFIpb (tREFI/16) are typical figures that neither source gives. Each figure is
rounded up to whole cycles. RL is tCL plus a PHY latency of 4 cycles, and WL is tCWL plus 1 cycle. Values
below the legal minimum of a field (tRCD and tCCD of two cycles) are raised to it. tRTW is RL + 3 − WL, which
leaves one idle cycle between read and write data. REFWAIT is not a device figure. At point 2 it is 2, the
largest value that keeps the per-bank debt bound with PD.EN set.

Counter registers
~~~~~~~~~~~~~~~~~

Each pseudo-channel has a block of five counters at 0x400 + 0x20 × PC. They are 32 bits wide, read-only,
reset to zero and wrap. Writing 1 to CNT_CTRL[0] with PSTRB[0] set clears all ten counters at once, and an
event in the cycle of the clear is not counted. CNT_CTRL reads 0.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Offset
     - Counter
     - Counts
   * - 0x00
     - REFAB
     - REFab commands
   * - 0x04
     - REFPB
     - REFpb commands
   * - 0x08
     - FORCE
     - PRE and PREA commands issued by the refresh engine
   * - 0x0C
     - PULLIN
     - REF commands that left the debt below zero
   * - 0x10
     - CONT
     - Entries into continuous mode

Unmapped offsets
~~~~~~~~~~~~~~~~

Offsets not listed above are unmapped. These include misaligned offsets, words 36 to 63 of each table block,
counter words 5 to 7 of each block, counter blocks above PC1 and everything from 0x500 upward.


Register constraints
--------------------

Hardware does not check these. A configuration that breaks one has undefined behaviour. Every constraint
holds for the reset values at all three points, in every refresh mode and with PD.EN and CONT_EN set or
clear, so software can choose these fields in any combination and leave the rest at reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Subject
     - Constraint
   * - Continuous-mode thresholds
     - −PULL ≤ REF_CONT.OFF < REF_CONT.ON ≤ POST, as signed values, when CONT_EN is set
   * - Debt bound, all-bank mode
     - (tREFIab − 1) >> 1 > max(REFWAIT + max(tRAS, tRTP, WL + 2 + tWR), E) + max(tRP, 2) + tRFCab + 1,
       for every table used in this mode
   * - Debt bound, per-bank mode
     - (tREFIpb − 1) >> 1 > max(REFWAIT + max(tRAS, tRTP, WL + 2 + tWR), E) + max(tRP, 2) +
       max(tRREFD, tRRD_S) + 1, for every table used in this mode
   * - Watermarks
     - SCH_WM.LOW < SCH_WM.HIGH
   * - Per-bank refresh recovery
     - tRFCpb < (16 − P − pull-in − 1) × ((tREFIpb − 1) >> 1), so that a round of 16 REFpb can never
       come back to a bank that is still inside tRFCpb
   * - Refresh start after SRX
     - tXS + 8 × tMRD < (P + pull-in) × ((tREFI − 1) >> 1), with tREFIab or tREFIpb of the mode in use,
       for every table used in that mode
   * - Progress, all-bank mode
     - K × ((tREFIab − 1) >> 1) ≥ B_ab + (K − 1) × G + tRFCab + max(tRCDRD, tRCDWR) − REFWAIT, for every
       table used in this mode, where B_ab is the right side of the all-bank debt bound,
       K = pull-in + max(P − 1, 1), or pull-in + min(max(P − 1, 1), REF_CONT.ON) when CONT_EN is set,
       and G is tRFCab, or B_ab when tRFCab is 1
   * - Progress, per-bank mode
     - (16 − P − pull-in) × ((tREFIpb − 1) >> 1) ≥ B_pb + tRFCpb + max(tRCDRD, tRCDWR) − REFWAIT, for
       every table used in this mode, where B_pb is the right side of the per-bank debt bound

The debt bound states that the halved interval exceeds the longest wait of a claim for its first REF. Each
further REFab of a burst follows the previous REFab within the same time, so at most one tick can arrive
before each REF of a claim. Further REFab only lower the debt, and the debt never passes P. The engine
sees its grant on the bus, a cycle after the pick, which adds one cycle, and it requests the REF only
after its PRE or PREA is on the bus, so tRP counts at least two. E is tPD + tXP + 1 when PD.EN is set and
zero otherwise, because a claim raised during power-down waits for PDX, which may come up to tPD after PDE
and two cycles after its decision, and then for tXP. REFWAIT runs during that wait and no column command
reaches the claimed bank before PDX, so the longer of the two counts. tRFCpb is absent from the per-bank
bound because a REFpb blocks only its own bank and the next REFpb goes to another bank. Other banks keep
taking ACTs during a per-bank claim until the claimed bank is closed (see `Opportunistic refresh and
claims`_). The last of them can be on the bus in the cycle after the forced PRE and delays the REFpb by up
to tRRD_S − 1 cycles beyond tRP, so the per-bank bound contains max(tRREFD, tRRD_S). A REFpb waits for
tRREFD only when the claim starts right after the previous REFpb, and then no ACT to another bank can
issue before that spacing has passed.

The refresh start constraint keeps the ticks dropped between SRX (or device reset release) and the start of
refresh within the pull-in bound, so every bank is refreshed no later, counted from SRX, than after a run of
REFs pulled in to that bound. It uses the halved interval because the temperature flag can be high.

The progress constraints keep refresh from closing every row before its column command. In all-bank mode a
claim starts two cycles after the tick that takes the debt to its claim level X, which is max(P − 1, 1),
or min(max(P − 1, 1), REF_CONT.ON) with CONT_EN set. With D at 15 it issues R REFab, and R is at least
K = pull-in + X, because the burst stops only at minus the pull-in bound or after 16 REFab. The next claim
starts two cycles after the tick that brings the debt back to X, so at least R halved intervals after the
first. The last REFab of the first claim is on the bus at most B_ab + (R − 1) × G cycles after that claim
starts. G is tRFCab, or B_ab with tRFCab of one, because an ACT can then follow a REFab of the burst and
must be closed again. An ACT can follow the last REFab after tRFCab and its column command after tRCD, and
the next claim stops column commands REFWAIT cycles after it starts. The halved interval exceeds G, so
R = K is the tightest case, which the constraint states. In continuous mode a burst cut short by D can be
followed at once by another claim, and the REFab of both then count together, which only lengthens the
time to the next claim. Every claim that is starved raises D, so after at most 15 starved claims every gap
between claims meets the constraint, and a row opened at the start of a gap receives its column command.

In per-bank mode a bank is claimed once per round of 16 REFpb, and no burst is needed. Between the REFpb
of a bank and its next claim at least 15 other REFpb are issued, except that with ORDER 1 a bank refreshed
last in one round can be claimed first in the next. That cannot happen twice in a row, because the bank is
then refreshed early in its round, so at least every other gap of a bank has 15 REFpb in it. The debt is
at most P − 1 after the REFpb of the bank and at least 1 − pull-in when the claim starts, so at least
17 − P − pull-in ticks fall between them and the claim starts at least (16 − P − pull-in) halved intervals
after the REFpb. An ACT to the bank can follow its REFpb after tRFCpb, or later by at most one claim of
another bank (B_pb), because the scheduler holds every ACT while a claimed bank waits closed for its
REFpb. Its column command follows after tRCD, before the claim stops column commands REFWAIT cycles after
it starts.


Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - AXI burst starting at or above the top of memory
     - DECERR on every read beat or on the write response, no DRAM access, ordering kept, ERR.DECERR set
   * - PHY read beat with no read outstanding
     - Beat dropped, ERR.ORPHAN_PC0 or ERR.ORPHAN_PC1 set
   * - APB access to an unmapped offset
     - PSLVERR, read data zero, write ignored, ERR.PSLVERR set
   * - CTRL write with START while initialization or a switch runs, or with target 3
     - PSLVERR, no effect, ERR.PSLVERR set
   * - Table or configuration value outside its legal range or constraints
     - Not checked by hardware
