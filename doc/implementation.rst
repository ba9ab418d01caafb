Synthesis and layout
====================

The block is synthesized whole and laid out unit by unit with the stock OpenROAD flow on ASAP7, at 3.0 ns.
Synthesis and layout share one flow configuration (``syn/asap7/config.mk``) and one constraint file
(``syn/asap7/constraints.sdc``). The variable ``PHC_UNIT`` names the top module of a run, ``phc_top`` for
synthesis of the whole block. Arrays over 4,096 bits are built from ``fakeregfile_64x64`` macros by the RAM
wrapper in ``syn/asap7``.

Constraints
-----------

The clock ``clk`` has a period of 3,000 ps with 50 ps of uncertainty for setup and hold. Port delays are
taken from a virtual clock ``vclk`` of the same period, with 150 ps of source latency and 50 ps of
uncertainty. The port delays stand for flops beyond the port, in a neighbouring unit or in the system around
the block. Those flops sit at the leaves of the same balanced clock tree as the unit's own flops, so their
clock is late by the tree's insertion delay and not at the ideal edge. The virtual clock models that with
150 ps of source latency, which is less than any leaf of the block sees: the front end's own tree reaches its
RAM macros 213 ps after the clock port at the fast corner. It favours input hold and output setup, and costs
input setup and output hold, by the same 150 ps.

A port of the block faces the system around it and keeps 900 ps maximum and 100 ps minimum delay on both
sides. A connection between two units that are laid out apart is budgeted in both runs, and the two budgets
must fit together with 150 ps to spare for the route between the units and the skew between their clock
trees. The receiver's maximum input delay is at least the period minus the driver's maximum output delay,
plus 150 ps, so every split adds up to 3,150 ps. The receiver's minimum input delay is at most minus the
driver's minimum output delay, less 150 ps, so the minimum delays of a split add up to −150 ps. The
constraint file tells the two kinds apart by port name. A unit's outputs are named after the unit
(``phc_fe_*``, ``phc_sch_*``, ``phc_btt_*``, ``phc_ref_*``, ``phc_fpu_*``, ``phc_rrp_*``, ``phc_regs_*``) and
keep that name as the inputs of the units they feed. Ports of the block are named after their interface
(``phc_axi_*``, ``phc_apb_*``, ``phc_phy_*``, ``phc_dev_reset_n``, ``phc_temp_hot``, ``phc_clk_*``), and every
other name is a unit port. In the synthesis of ``phc_top`` only block ports exist.

.. list-table::
   :header-rows: 1
   :widths: 26 9 9 9 9 38

   * - Ports
     - Input max (ps)
     - Input min (ps)
     - Output max (ps)
     - Output min (ps)
     - Reason
   * - ports of the block, and ``rst_n`` and ``phc_temp_hot`` in the synthesis of ``phc_top``
     - 900
     - 100
     - 900
     - 100
     - the system around the block
   * - unit ports, default
     - 900
     - −75
     - 2,250
     - −75
     - the driver's outputs leave flops, so it needs 750 ps and the receiver gets 2,100 ps
   * - ``phc_btt_*`` (tracker)
     - 400
     - −225
     - 2,750
     - 75
     - readiness and bank state leave flops at the tracker's edge and enter the scheduler's pick, the longest
       path of the block, which gets 2,550 ps
   * - ``phc_ref_*`` (refresh engine)
     - 500
     - −225
     - 2,650
     - 75
     - the request, claim and force leave flops and enter the pick, where the request decides the row-hit
       flag of an entry inserted in the same cycle
   * - ``phc_phy_row_*``, ``phc_phy_col_*`` in a unit run
     - 900
     - −75
     - 2,250
     - −75
     - the scheduler's bus registers also feed the tracker, and the unit split is the stricter at the
       scheduler
   * - ``phc_sch_q_*`` (queues)
     - measured
     - −75
     - measured
     - −75
     - partitions of the scheduler, budgeted from the scheduler's logic around them (below)

The default minimum delays split the 150 ps hold allowance evenly, 75 ps to each side, because both ends of a unit
connection are flops at the same depth of the clock tree. With its own 50 ps of hold uncertainty, each side
must then add about 125 ps of clock-to-output delay, logic or hold buffers. Putting the whole allowance on
one side would need about 200 ps of hold buffers on every path of that side, and the other side none.

A flop at the tracker's or the refresh engine's edge has so short an output window that it cannot also hold
its output 275 ps past the edge at the fast corner, because a hold buffer takes about 2.3 times as long at
the slow corner. The minimum delays of those two splits therefore give the hold allowance to the
receivers, whose short paths from these inputs can be delayed apart from their long paths.

In a unit run ``rst_n`` and ``phc_temp_hot`` come from the flops of the reset and temperature synchronizers
and keep the default unit budget, so the release of reset is timed for recovery and removal at both
corners. Only the synthesis of ``phc_top`` treats them, and the clock-change acknowledge, as asynchronous.
Every input is driven by a ``BUFx2_ASAP7_75t_R``, and every output drives 10 fF, a buffer input and about
50 µm of route between units at the platform's 0.17 fF/µm.

The scheduler's bus registers drive the PHY ports ``phc_phy_row_*`` and ``phc_phy_col_*`` and are also the
tracker's command inputs. The block has these names only as outputs, so an input port of that name is always
the tracker's, and in every run other than ``phc_top`` both sides take the default unit split. The
scheduler's 2,250 ps output delay also meets the PHY's 900 ps.

The queues (``phc_sch_rq``, ``phc_sch_wq``) are laid out as blocks inside the scheduler, whose own run times
the paths through them from their timing models. Their port budgets are therefore not a split between two
units but the scheduler's logic around them. ``make synth-units`` synthesizes the scheduler with its queues
kept as modules and writes, for every queue pin, the latest arrival from the scheduler's logic and the
earliest time that the scheduler's flops require (``queue_boundary.txt``). An input's maximum delay is that
arrival less the virtual clock's latency, and an output's maximum delay is the period plus the latency, less
the uncertainty and the required time, each rounded up to 50 ps. The constraint file lists each pin's value,
taken from the scheduler whose pick goes only to its bus registers. The values range from 0 ps (inputs from
the scheduler's flops) to 2,550 ps (the link of an inserted entry, which follows the other queue's search in
the same cycle) at the inputs, and from 200 ps to 1,900 ps at the outputs. One value serves both queues,
the later arrival and the earlier required time of the two, except for the per-bank hits that each queue
gives the other's progress, which the batch turn follows in the same cycle. There the two directions differ
by a search of 32 against 64 entries, and each queue keeps its own pair. An output that reaches only the
scheduler's ports, or nothing, keeps the default unit budget.

Reset is asserted asynchronously and released through the reset synchronizer. The temperature flag and the
clock-change acknowledge enter through two-flop synchronizers. The granted point is stable while the
acknowledge is high and is sampled only after the acknowledge has been synchronized. These paths are false.

Synthesis
---------

``make synth`` synthesizes the whole block with the slang frontend, keeps the unit hierarchy for the per-unit
counts and times the netlist at the slow corner with zero wire load after fanout buffering
(``syn/asap7/timing.tcl``). The netlist it leaves in ``build/synth`` is the one the gate-level checks run.

The last run, on the current RTL, gave the cells and flops of each unit below. The two schedulers are three quarters of the cells.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Unit
     - Cells
     - Flops
   * - scheduler (both)
     - 205,429
     - 10,966
   * - read return path
     - 29,680
     - 5,284
   * - tracker (both)
     - 22,362
     - 3,986
   * - register file
     - 8,565
     - 1,394
   * - front end
     - 8,319
     - 1,075
   * - frequency and power unit
     - 4,486
     - 556
   * - refresh engine (both)
     - 2,795
     - 252

The worst slack is +186.2 ps, from the row bus bank register of a scheduler to the older-hit flags of its
read queue, where the update from the bus command meets the hit comparison of every entry. The worst path
of the scheduler alone, +249.0 ps, runs from a write queue entry's bank to the empty flag. The ACT row-hit
broadcast from the row bus registers into the queue flags has +525.2 ps, and the bus registers into the
tracker's readiness +2,215.8 ps. Every other unit keeps more than 1,000 ps. The whole design has 281,661
cells and 23,520 flops.

Unit timing before layout
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-units`` synthesizes each layout unit alone, as ``make pnr`` does up to synthesis, and times its
netlist at the slow corner with the unit's own port budgets, before placement, after fanout buffering and
with ideal clocks (``syn/asap7/unit_timing.tcl``). Only data paths are reported, because resets are
unbuffered before placement. ``make synth-units PHC_UNIT=phc_btt`` runs one unit, and ``PHC_RTL_ROOT`` names
another tree whose ``rtl/`` is then timed with this tree's constraints. Each unit has its own folder under
``build/synth-units``, and ``build/synth-units/summary.txt`` gives each unit's worst path, every path from an
input port to an output port without a flop with its delay inside the unit, and the failing endpoints
grouped by start and end. ``unit_ports.txt`` in each folder has the worst slack of every port, inputs into
flops only. The target fails on a unit without results, on negative slack, and on a path from port to port
in any unit other than the queues, whose pick is combinational by design.

The scheduler is synthesized with its queues, which are kept as modules (``syn/asap7/keep_queues.tcl``),
because its layout times the paths through the queues from their timing models. That run also writes the
arrival and required times at every queue pin (``queue_boundary.txt``), from which the queues' budgets are
taken.

The target was run on two versions of the RTL with the constraints above: the RTL before the registered
unit boundaries, and the RTL in which the scheduler takes every command from its bus registers, the tracker
looks ahead and the power unit registers its decisions.

.. list-table::
   :header-rows: 1
   :widths: 13 12 12 63

   * - Unit
     - Before (ps)
     - Registered (ps)
     - Worst path of the registered RTL
   * - ``phc_sch``
     - −1,450.5
     - +263.2
     - ``phc_fe_rq_valid`` to the link of a read queue entry
   * - ``phc_sch_rq``
     - −1,556.5
     - +107.4
     - ``phc_sch_q_col_ok`` to ``phc_sch_q_col_slot``. The column row, which only the bound checker reads,
       is a false path, and was −1,556.5 ps before it was declared one.
   * - ``phc_sch_wq``
     - −1,421.1
     - +228.9
     - ``phc_sch_q_col_ok`` to ``phc_sch_q_col_slot``, with the column row a false path as in the read
       queue (−1,421.1 ps before)
   * - ``phc_rrp``
     - +732.5
     - +732.5
     - ``phc_rrp_irf_empty`` register to its port
   * - ``phc_btt``
     - +232.5
     - +232.5
     - ``phc_btt_mrs_ok`` register to ``phc_btt_refab_ok``
   * - ``phc_fe``
     - −236.5
     - +632.0
     - write data buffer macro to ``phc_fe_wdb_rd_data``
   * - ``phc_regs``
     - +619.8
     - +619.8
     - ``phc_apb_paddr`` to ``phc_apb_prdata``
   * - ``phc_fpu``
     - −40.6
     - +660.6
     - ``phc_fpu_state`` register to its port
   * - ``phc_ref``
     - +247.7
     - +96.8
     - ``phc_ref_target_q`` to ``phc_ref_req_ba`` through ten fanout buffers

On the current RTL, with a driving cell and a load on every port, the target gives every unit positive
slack: the scheduler +135.9 ps, from ``phc_fe_rq_valid`` to the link of a write queue entry, the read queue
+48.7 ps, from ``phc_sch_q_ins_link`` to the link of an entry, the write queue +28.3 ps, from
``phc_sch_q_search_col`` to ``phc_sch_q_search_slot``, the read return path +714.9 ps, the tracker +171.4 ps,
from ``phc_btt_mrs_ok`` to ``phc_btt_refab_ok``, the front end +632.0 ps, the register file +585.8 ps, the
power unit +648.6 ps and the refresh engine +86.1 ps, from ``phc_ref_target_q`` to ``phc_ref_req_ba``. The
queues are timed with budgets measured on the current scheduler, whose hold of ACTs for claimed refresh
raises the arrival of ``phc_sch_q_act_ok`` by about 250 ps and of ``phc_sch_q_claim`` by about 100 ps. Through the batch turn,
from the queues' progress flags to the column enable and on into both queues, at least 280 ps remain in the
scheduler's run.

Before the registered boundaries every negative slack is on a path from port to port. The scheduler has 153
such pairs of buses, from the tracker's readiness, the refresh engine's request, claim and force,
``phc_rrp_irf_ready`` and the power unit's hold and row command to the pick outputs ``phc_sch_row_*`` and
``phc_sch_col_*``, the refresh grant and the issued-read push, with up to 1,488 ps inside the scheduler. The
front end passes the AXI valids to ``phc_fe_port_valid`` (−236.5 ps), and the power unit passes
``phc_ref_claimed`` to ``phc_fpu_row_valid`` (−40.6 ps) and ``phc_fpu_sch_hold``, and the tracker's readiness
to ``phc_fpu_row_valid``. The registered RTL has none of these. The paths from port to port that remain in
both versions are below. They pass, and the figures are those of the registered RTL.

.. list-table::
   :header-rows: 1
   :widths: 12 26 26 12 12 12

   * - Unit
     - Input
     - Output
     - Delay (ps)
     - Slack (ps)
     - Bits
   * - ``phc_fe``
     - ``phc_fpu_cfg``
     - ``phc_axi_wready``
     - 455.6
     - +694.4
     - 1
   * - ``phc_fe``
     - ``phc_fpu_fe_enable``
     - ``phc_axi_wready``, ``awready``, ``arready``
     - 263.7
     - +886.3
     - 3
   * - ``phc_regs``
     - ``phc_apb_paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``
     - ``phc_apb_prdata``, ``pslverr``, ``pready``
     - 530.2
     - +619.8
     - 34
   * - ``phc_regs``
     - ``phc_fpu_state``, ``point``, ``switch_busy``, ``init_done``, ``pd``, ``sr``, ``phc_ref_debt``,
       ``phc_rst_live``
     - ``phc_apb_prdata``, ``pslverr``, ``pready``
     - 256.7
     - +893.3
     - 34

The queues failed only from the column readiness to ``phc_sch_q_col_row``, which only the scheduler's bound
checker reads, so the scheduler's synthesis removes the logic behind it. The constraints now declare that
output, and the read queue's unused search outputs, false paths, and the worst queue path is the read
queue's column readiness to ``phc_sch_q_col_slot`` at +107.4 ps. The paths from port to port inside the
queues are the pick. The refresh engine drove ``phc_ref_req_ba`` from the target register that its own
compares also load, so fanout buffering leaves the port at the end of the chain (+96.8 ps). A register of
its own for the request bank gained 5.2 ps, but the inductions of three refresh proofs no longer closed with
the second register, so it was not kept.

Flops
-----

The Prato-HBMC architecture (Budgets) allows about 17,000 flops, so that layout can run unit by unit.
``make flops`` counts them by unit and register group. Yosys reads the synthesis build
(``scripts/flops.ys``), with the RAM macros' simulation model, whose bits are left out, and stops before
technology mapping (``proc``, ``opt``, ``memory -nomap``). ``scripts/flop_groups.py`` then adds up the width
of every flop cell and the bits of every array that the ASAP7 build keeps in flops. The count agrees with
``make synth`` to within a few tens of flops per unit (24,112 against 24,120 in all, on the RTL before the
changes below). Every figure counts both pseudo-channels. The table is from the RTL before the registered
switch drain and the interval lengths of the refresh engine, and the current RTL has 23,316.

.. list-table::
   :header-rows: 1
   :widths: 16 40 9 9 9 9

   * - Unit
     - Register group
     - Bits each
     - Count
     - Before
     - After
   * - scheduler
     - queue row (read, write)
     - 15
     - 192
     - 2,880
     - 2,880
   * - scheduler
     - queue time stamp (read, write)
     - 13
     - 192
     - 2,496
     - 2,496
   * - scheduler
     - queue slot (read 6 bits, write 5 bits)
     - 6, 5
     - 128, 64
     - 1,088
     - 1,088
   * - scheduler
     - queue link slot
     - 5
     - 192
     - 960
     - 960
   * - scheduler
     - queue bank and column
     - 8
     - 192
     - 1,536
     - 1,536
   * - scheduler
     - queue valid, row-hit flag, link
     - 3
     - 192
     - 576
     - 576
   * - scheduler
     - write data slots, a delay line before and a FIFO with two pointers after
     - 5
     - 128, 64
     - 640
     - 340
   * - scheduler
     - write data delay line, valid
     - 1
     - 128
     - 128
     - 128
   * - scheduler
     - beat 1 hold register, data and mask
     - 288
     - 2
     - 576
     - 0
   * - scheduler
     - PHY write data register, data and mask
     - 288
     - 2
     - 576
     - 576
   * - scheduler
     - hit summaries, counts, PHY command registers, batch state
     -
     -
     - 340
     - 340
   * - read return path
     - R output queue (data 512, ID, response, last, slot, channel)
     - 530
     - 3
     - 1,590
     - 1,590
   * - read return path
     - per-ID lists (ID 8, next 7, head, tail, complete, last, error)
     - 20
     - 128
     - 2,560
     - 2,560
   * - read return path
     - PHY read data capture
     - 256
     - 2
     - 512
     - 512
   * - read return path
     - issued-read FIFO
     - 6
     - 64
     - 384
     - 384
   * - read return path
     - R arbiter mask, other
     -
     -
     - 223
     - 223
   * - tracker
     - per-bank timers from ACT (tRCD read and write, tRAS, tRC)
     - 8
     - 128
     - 1,024
     - 1,024
   * - tracker
     - per-bank tRP, tRTP, write recovery and tRFCpb timers
     - 8 to 10
     - 128
     - 1,120
     - 1,120
   * - tracker
     - open row, other
     -
     -
     - 1,696
     - 1,696
   * - register file
     - timing tables of three points, counters, mask, other
     -
     -
     - 1,394
     - 1,394
   * - front end
     - address and response FIFOs, slot maps, other
     -
     -
     - 1,092
     - 1,092
   * - frequency and power unit
     - active table and configuration, other
     -
     -
     - 524
     - 524
   * - refresh engine, synchronizers
     -
     -
     -
     - 197
     - 197
   * - total
     -
     -
     -
     - 24,112
     - 23,236

Two savings were made without changing any cycle at the ports. Beat 1 of a write is taken from the write
data buffer's read data, which the RAM wrapper holds until its next read, instead of from a copy. The
slots between a WR and its buffer read are kept in a FIFO of 32, one entry per buffer slot, beside the
64-stage valid line, instead of in a second 64-stage line. The bound scheduler checker compares every
buffer read with a 64-stage line of slots.

.. list-table::
   :header-rows: 1
   :widths: 34 9 40 17

   * - Change
     - Flops
     - Cost
     - State
   * - beat 1 from the buffer's held read data
     - −576
     - none, the RAM wrapper must hold read data until its next read
     - made
   * - write slots in a FIFO of 32
     - −300
     - a 32-way select before the buffer read address
     - made
   * - R data left in the reorder buffer, which is read for the head of the R queue every cycle
     - −1,536
     - RREADY reaches the reorder buffer's read address, and RDATA comes from the RAM without a register
     - not made, port timing changes
   * - one count since ACT per bank for tRCD, tRAS and tRC
     - −768
     - four compares against the table per bank in place of zero detects
     - not made, tracker not changed here
   * - PHY write data driven from the buffer's read data, the buffer read one cycle later
     - −576
     - the write data port is driven from a RAM without a register
     - not made, port timing changes
   * - PHY read data written to the reorder buffer from the port
     - −512
     - R data one cycle earlier
     - not made, changes cycles
   * - time stamps counted in units of 4 cycles
     - −384
     - the age cap is checked to within 4 cycles
     - not made, changes cycles
   * - R arbiter mask kept as an 8-bit pointer
     - −120
     - a decoder and an encoder in the R arbiter's single-cycle loop
     - not made, timing not measured
   * - queue counts taken from the valid bits
     - −26
     - an encoder before the watermark compares
     - not made
   * - one time count for both schedulers
     - −13
     - a new scheduler input
     - not made

The rest of the gap is storage that the in-flight counts need. Every queue entry compares its bank and row
each cycle, the stamp must measure ages up to the 12-bit age cap, and the slot and link slot name data and
writes held elsewhere. The two queues alone hold 9,536 flops and the per-ID lists 2,560. With the other
changes of the second table as well, the block would have about 19,300 flops, so the budget of about 17,000
is not met without smaller queues or smaller entries.

Gate-level checks
-----------------

``make gate-sim`` reads the cell functions from the ASAP7 liberty files that synthesis used, flattens them
into the netlist and writes a simulation netlist to ``build/gate_sim``. Verilator runs one top-level test on
it (``GATE_TEST``, ``smoke`` by default, seed ``GATE_SEED``) with the RAM macro's model. The bound checkers
name RTL modules and are left out, and so are the claim checker, the cover points and the tests that read
unit internals, which the netlist does not keep. A test that needs one of them fails in that build. The run passes ``+FULL_RESET_HOLD``, so the test keeps INIT.RESET_HOLD at
its reset value of 66,667 cycles and the device model checks that hold on the netlist.

``make gate-x`` runs the netlist in Icarus with the PDK's own Verilog cell models and
``dv/gate/phc_gate_x_tb.sv``. Every flop and RAM word starts X, and every payload input is X. Reset is held
for 20 cycles and released, and the clock-change handshake is answered. The check fails if any of 20 control
outputs is X or Z at a falling edge from the second clock edge of reset to 1,000 cycles after its release.
The outputs are AWREADY, WREADY, ARREADY, BVALID, RVALID, PREADY, PSLVERR, both pseudo-channels' row and
column command valids and types, both write-data valids, the device reset, the clock-change request and the
point.

The scheduler registers the column type as zero in a cycle without a column command. Before that, the
column type of one pseudo-channel stayed X on the netlist with the queues' new pick, although the RTL gives
it a known value. The simulation's cell models are pessimistic about an X that the logic masks, and the
registered value then came from the fields of empty queue entries, which have no reset.

Layout
------

``make pnr`` lays out every unit in turn, and ``make pnr PHC_UNIT=phc_fe`` lays out one. A unit that the
block has once per pseudo-channel (scheduler, tracker, refresh engine) is laid out as one instance. Each run
has its own folder under ``build/pnr``, and ``build/pnr/runs.log`` records when each run started and ended.

The scheduler is too large to route in one run on a 24 GB machine. Each of its two queues is a wrapper
module of its own (``phc_sch_rq`` with 64 entries and ``phc_sch_wq`` with 32), laid out as a block that
routes on M2 to M5 and written out as an abstract. The scheduler's run takes the two queues as hard macros
from those abstracts, with its power grid and its own routing on M6 and up, so both queue runs come first.
The core rings of that power grid need a core margin of 2 µm.
Synthesis reads the queues from the abstracts' liberty files, and its slang frontend does not compare a
liberty pin's width with the RTL port. Before the scheduler's run, ``scripts/run_pnr.sh`` therefore
elaborates each queue with Yosys and compares every port's name, direction and width with the pins and buses
of both liberty files (``scripts/check_abstract.py``). The supply pins VDD and VSS, which the timing model
writes as plain input pins, are left out of the comparison. A difference or a missing file stops the scheduler's
run, which ``runs.log`` records, and makes ``make pnr`` fail.

Hold is repaired after clock tree synthesis by ``syn/asap7/cts_repair.tcl``, with a 10 ps margin because
routed parasitics at the fast corner take a few picoseconds. Because the 50 ps uncertainty applies to hold
as well, nearly every flop-to-flop path needs hold buffers at the fast corner. The repair may add 60% new
buffers, and 100% in the units with RAM macros, whose clock pins are reached late. The flow repairs hold
again after global routing.

Setup slack is taken at the slow corner (WC) and hold slack at the fast corner (BC), after detailed routing
with extracted parasitics (``syn/asap7/corners.tcl``). Cells are the placed standard cells without fill, tap
cells and repair buffers included. Area is that of the cells and macros, and utilization is that area over
the core area. ``make pnr-report`` prints the table of the README from the flow's reports and fails on a
missing report, a line it cannot parse, an unrouted net, a routing violation or a negative slack.

The power-down decision raises the schedulers' hold in its own cycle from the claim flags of both refresh
engines (Frequency and power unit, Known limits). Layout unit by unit budgets that path through three units
only as port delays. It meets timing in ``make synth``, which times the whole block. The switch drain
decision is registered.

Layout runs
~~~~~~~~~~~

The refresh engine, the power unit, the register file and the tracker pass every criterion on the current
RTL and constraints. The tracker's two routing violations of its earlier runs, metal spacing on M5 between
the clock pin and table-input pins on the neighbouring tracks, are gone with its pins on every other track.

The front end passes every criterion in its fifth run. Its earlier runs missed hold at the address pins
of a write data buffer macro whose clock leaf wire was shared with a second macro, so after routing that
macro's clock arrived about 200 ps after the flops' instead of the estimated 78 ps (−50.8 ps at the fast
corner, the best of three runs). The clock tree now gives each macro a leaf buffer of its own where it can,
and 14 of the 18 macros have one. The other four (columns 3 and 5 of both pseudo-channels) are driven from
the two branch buffers of the macro tree. The worst hold slack is +4.2 ps, at the write address pins of a
macro with its own leaf buffer.

The macro placer had faced pin edges of the write data buffer to the backs of other macros 4 µm away, and
global routing overflowed there, on two edges in the third run at 30% utilization and on about 1,400 after
25 extra iterations of the fourth run at 25%. The macros are now placed by hand
(``syn/asap7/fe_macros.tcl``). Column c of both pseudo-channels takes the same write data bits, so the two
face each other across a 28 µm channel of standard cells. The nine pairs stand in three columns of three in
the middle of a 190 µm by 146 µm die, about 23 µm from each side edge, and ports may use every edge. Global
routing of that placement uses 7.1% of the routing resources with no overflow, and detailed routing left
2,528 violations after its first pass and none after its fifth. A lower routing layer adjustment for the
units with RAM macros was set in the configuration but never took effect, because the platform's global
routing script sets its own, so the setting was removed.

The read return path's first run stopped in detailed routing after more than four hours, with about 8,000
violations left after most of the first iteration. Global routing of the same configuration has no
overflow on any layer, because the fault is local pin access. Every pin of ``fakeregfile_64x64`` is on its
west edge on M4, and the macro placer had put 11 of the 16 macros with that edge 4 µm from the back of the
next macro, where the halos leave no room for cells. A further 260 ports sat on the die edge just behind
macros. Detailed routing of a window cut from that placement left 1,319 violations after the first pass and
14 after the fourth, against 657 and 2 for a hand placement. The macros are now placed by hand in four
columns of four (``syn/asap7/rrp_macros.tcl``), every pin edge facing a 24 µm channel, and no ports go on
the left and right edges. Global routing of that placement has no overflow and 4.4% less wire. The second
full run, with the hand placement, left 12,154 violations after the first pass of detailed routing, more
than the first run, and had not finished when these figures were taken. In that run the write mask of each
pseudo-channel, one flop driving 512 macro pins across 143 µm, had +9.7 ps of setup slack after global
routing. Each 64-bit lane of the reorder buffer now has a mask flop of its own, so a mask net drives the 64
pins of one macro.

The window probes left out the ports, which crowded the top and bottom edges. The third run therefore has
a 210 µm by 152 µm die (25.8% utilization) with its ports four tracks apart, which fills half of the 2,174
slots on those two edges. Global routing had no overflow, with 14.5% of the routing resources used, and
the worst slack after it was +857.5 ps for setup at the slow corner and +10.0 ps for hold at the fast
corner. Detailed routing was stopped by the kernel 30% into its first pass, with 2,613 violations, when the
machine ran out of memory with the run at 14 GB beside other jobs. It has been restarted from the global
routing result.

The read return path's third run registers the write mask per 64-bit lane, so no net drives the mask pins of
the whole reorder buffer, and widens the die so that its ports sit four tracks apart on the top and bottom
edges. It passed global routing in 28 minutes, the first of its runs to reach detailed routing with the
ports in place, but the machine's memory limit stopped detailed routing at 30% of the first pass (14 GB),
with 2,613 violations at that point. The front end's run with one clock leaf buffer per RAM macro at 30%
utilization was stopped by hand in global routing, whose overflow did not resolve. A run at 25% with the
write data buffer macros placed by hand in facing pairs (``syn/asap7/fe_macros.tcl``) passes every
criterion: 20,727 cells, 5,956.9 µm² at 22.1% utilization, +505.4 ps setup at the slow corner, +4.2 ps hold
at the fast corner and no routing violation, in 75 minutes. Both runs use the RTL and constraints from before the unit boundaries were registered.

The write queue's first run, on the RTL before the scheduler's older-hit fix, had 25,171 cells after global
routing in a 94 µm square die at 37% utilization (3,085 µm²). Its worst setup slack after global routing was
−20.6 ps at the slow corner, on 26 endpoints. Every failing path runs from the column readiness inputs
through the age-ordered pick to a pick output (``phc_sch_q_col_ap``, ``phc_sch_q_col_row`` and
``phc_sch_q_busy_d``). Each port takes 900 ps of the period, so a path from an input to an output has
1,150 ps inside the queue, and the pick takes about 1,225 ps. In the scheduler the readiness comes from
tracker registers through two gates, and the pick outputs reach the scheduler's registers through a short
mux, so ``make synth`` times the same logic with more than 500 ps of slack. The run was stopped in
its first detailed-routing iteration by the kernel, which ran out of memory with the run at 9 GB beside an
8.4 GB gate-level build, so it has no routed figures. The read queue's run was stopped by hand after
synthesis, and the scheduler has not been run, so their timing comes from ``make synth`` only.

The write queue's second run has the scheduler's older-hit fix, which adds the head-issue output, a
further path from the column readiness inputs through the pick to an output. It had −97.4 ps after clock tree
synthesis and −27.4 ps on 29 endpoints after global routing. It routed with no violation, and after routing
the worst setup slack at the slow corner is −39.7 ps, from ``phc_sch_q_col_ok`` to ``phc_sch_q_busy_d``, with
+8.6 ps of hold slack at the fast corner, 27,350 cells, 1,597 flops and 3,209 µm² at 36.5% utilization.
Both runs are on the RTL before the search over the entries was moved ahead of the column and row inputs
(Scheduler, Pick). The read queue's first full run, on that RTL as well, had 51,861 cells after synthesis,
−61.1 ps at the slow corner after floorplanning and −465.3 ps after clock tree synthesis, whose repair
made no progress on the same feedthroughs. It was stopped by hand in global routing when the new pick was
in, so it has no routed figures.

The new pick was timed by running the flow up to floorplanning for both queues on the old and the new RTL,
with ideal clocks and no wires. The write queue's old RTL lost 182 ps between that point and routing.

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 18 18 18

   * - Queue
     - RTL
     - Worst setup (ps)
     - Column input to output (ps)
     - Row input to output (ps)
     - Cells
   * - write
     - old
     - +142.1
     - +142.1
     - +223.9
     - 26,286
   * - write
     - new
     - +258.8
     - +258.8
     - +361.5
     - 32,572
   * - read
     - old
     - −61.1
     - −61.1
     - +40.7
     - 51,861
   * - read
     - new
     - +54.3
     - +120.7
     - +146.4
     - 63,628

The new pick costs about a fifth more area and no flop. With the same loss after routing the write queue
would pass and the read queue would not. Its worst path runs from the bank group of the last column
(``phc_sch_q_last_bg``) to the auto-precharge flag of the pick. Both queues and then the scheduler are
being laid out again on the new pick.

The scheduler itself was run up to floorplanning with the write queue's routed abstract and a read-queue
abstract taken from its floorplan, on the RTL before the new pick. Every path with less than 300 ps runs
from a scheduler input through a queue's pick to a scheduler output, for example from the refresh
request type through the column pick to the column command outputs at −392 ps. Such a path crosses
two port budgets of the scheduler and one pick, so the unit-by-unit constraints leave it about 1,150 ps for
logic that takes over 1,500 ps, while ``make synth`` times the whole loop with more than 350 ps of slack.
The insert row-hit flag now compares the column's auto-precharge against the insert bank in each queue,
which took 210 ps off the longest insert path. Closing the rest in the scheduler's own layout needs a
registered column and row decision, a cycle on every command that the tracker would have to count in
flight. That change has not been made.

The refresh engine was laid out again after the forced close moved to the edge of the force mask, and
still passes every criterion.

Hold repair added 4,927 hold buffers after clock tree synthesis in the front end's fifth run and 12,084 in
the read return path's third run. In the runs
on the current RTL it added 127 in the refresh engine (before its last change), 82 in the write queue, 923 in the power unit, 1,202 in the register file and
3 in the tracker.
