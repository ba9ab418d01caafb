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
     - measured
     - measured
     - measured
     - partitions of the scheduler, budgeted from the scheduler's own synthesis (below)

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
the paths through them from their timing models. Their port budgets are therefore a division of the
scheduler's own paths and not a split between two units. ``make synth-units`` synthesizes the scheduler with
its queues kept as modules and times it at both corners. For every queue pin it writes the latest arrival and
the earliest required time at the slow corner and the earliest arrival and the latest hold requirement at the
fast corner, each over every bit of the pin and every path through it, and the worst paths through the pin
with their arrival at each queue pin they cross (``queue_boundary.txt``). A pin is timed at the driver of its
net, because the fanout buffering after the driver is done by the queue's own run for an input and by the
scheduler for an output. ``scripts/queue_budgets.py`` derives one setup time and one hold time per pin in the
scheduler's frame from them and writes them to ``syn/asap7/queue_budgets.tcl``, which the constraint file
reads in the runs of the queues. That file is generated and committed with the constraints. The target
writes it again whenever it runs the scheduler, and queue runs of the same call wait for it.

Every path through a queue pin is cut at the queue pins that it crosses. Its setup slack is shared evenly
among the pieces, and the scheduler's logic between two queue pins is a piece of its own, even where it is
only a net. A queue given the whole slack of a path would spend it in its own layout, and the scheduler's
logic and the route between the macros, which grow in the scheduler's layout and which no earlier run
measures, would have nothing left. A connection between the two queues, or from a queue back into itself
through the scheduler, is thus shared by its sides rather than given whole to each. Hold slack is shared
evenly among the queues' pieces only, because layout slows the scheduler's logic down rather than making it
faster. Paths are taken in order of slack, so a pin takes its time from the tightest path through it, and a
later path shares only what the pins already placed leave it. A pin's time stays between the latest arrival
over its bits and their earliest required time, or for hold between their latest requirement and earliest
arrival. Where the times of two pins leave a later path less than the delay between them, the difference is
taken from both pins evenly. At a pin where the scheduler's netlist already misses hold the time is the
earliest arrival, so the queue that receives it repairs its own short paths. Times are rounded to 5 ps
against the queue.

A queue's flops are taken to be clocked at the virtual clock's latency, like the scheduler's flops around it,
and the queue's ideal clock is given that latency until clock tree synthesis. An input's maximum and minimum
delays are then its setup and hold times. An output's maximum delay is the period less the uncertainty and
its setup time, and its minimum delay is the uncertainty less its hold time. The minimum delay of an input is
a further 75 ps earlier. In the routed write queue the queue's own tree reaches its flops 96 to 108 ps after
its clock pin at the fast corner, 42 to 54 ps before the virtual clock, so the queue's run checks input hold
that much too late, and the remaining 21 to 33 ps cover the skew between the scheduler's leaves and the
queue's clock pin. At an output the same difference works against the queue, so outputs have no allowance.
At the slow corner the tree (174 to 193 ps) is later than the virtual clock, and after clock tree synthesis a
queue's paths from its inputs to its flops see up to 43 ps more than the scheduler gives them, and its paths
from its flops to its outputs as much less. A pin that the scheduler's run does not time keeps the default
unit budget. The column row, which feeds only the scheduler's bound checker, and the read queue's search
outputs, which nothing uses, are false paths. A path from a queue input straight to a queue output starts
and ends at the scheduler's flops, so its hold depends on the scheduler's tree alone. The queue runs do not
check its hold, which the scheduler's run times from the queue's fast-corner model, because the minimum
delays of both pins would count the skew allowance and the uncertainty twice on it.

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
     - 206,613
     - 11,060
   * - read return path
     - 29,336
     - 5,284
   * - tracker (both)
     - 22,358
     - 3,986
   * - register file
     - 8,565
     - 1,394
   * - front end
     - 8,305
     - 1,075
   * - frequency and power unit
     - 4,486
     - 556
   * - refresh engine (both)
     - 3,022
     - 270

The worst slack is +528.6 ps, from the row command type on a scheduler's bus register to the link of a
write queue entry. The ACT row-hit broadcast from the row bus registers into the queue flags has
+855.4 ps, and the bus registers into the tracker's readiness +2,193.6 ps. Every other unit keeps more than
1,060 ps. The whole design has 282,710 cells and 23,632 flops.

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
because its layout times the paths through the queues from their timing models. That run is also timed at
the fast corner and writes the times at every queue pin (``queue_boundary.txt``) and the queues' budgets
(Constraints).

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

On the current RTL, with a driving cell and a load on every port, the target gives every unit but the read
queue positive slack: the scheduler +245.7 ps, from ``phc_fe_rq_valid`` through the write queue's search to
the link slot of a read queue entry, the write queue +65.5 ps, from ``phc_sch_q_ins_link`` to the link of an
entry, the read return path +714.9 ps, the tracker +171.4 ps, from ``phc_btt_mrs_ok`` to
``phc_btt_refab_ok``, the front end +632.0 ps, the register file +585.8 ps, the power unit +648.6 ps and the
refresh engine +154.2 ps, from ``phc_ref_target_q`` to ``phc_ref_req_ba``. The figures of the scheduler and
its queues are of the pick described in the document Scheduler (Single-cycle loops).

The queues are timed with their shares of the scheduler's slack (Constraints). The queues' own synthesis
maps their paths differently from the copies inside the scheduler's synthesis, from which the budgets are
measured, and the copies themselves vary from run to run, so a queue passes only where its share covers
the difference. The batch turn crosses a queue only from the bus command to its per-bank hits and progress,
and from the column enable to its own flops. No queue output depends on the column enable, because the
enable fans out to the removal of every entry, and in a queue's own netlist an output behind that buffer
tree takes over 400 ps. The read queue misses by 19.5 ps on its column pick, from ``phc_sch_q_col_ok`` to
``phc_sch_q_col_bank``, which takes 1,299.5 ps in its own netlist against a budget of 1,280 ps. A run in
which the scheduler took the promoted head's issue from the head pick in place of the column bank compare
moved its share of that path and left the read queue 1,200 ps there (−99.5 ps), so the compare stays.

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

The queues failed only from the column readiness to the row of the picked unit, an output that only the
scheduler's bound checker read, so the scheduler's synthesis removed the logic behind it. With that output
and the read queue's unused search outputs declared false paths, the worst queue path was the read queue's
column readiness to ``phc_sch_q_col_slot`` at +107.4 ps. The queues no longer have the row output, and the
checker keeps the row of every queued unit itself. The paths from port to port inside the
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
switch drain and the interval lengths of the refresh engine. The current RTL has 23,572: 11,033 in the two
schedulers, 5,287 in the read return path, 3,928 in the two trackers, 1,394 in the register file, 1,093 in
the front end, 558 in the power unit, 272 in the two refresh engines and 7 in the synchronizers.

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
routes on M2 to M7, because on M2 to M5 alone the read queue's global routing did not converge at 35%
utilization, and written out as an abstract. A queue's power grid (``syn/asap7/queue_pdn.tcl``) ends
in M7 stripes, which are its supply pins. The scheduler's run takes the two queues as hard macros from
those abstracts, so both queue runs come first. Each abstract blocks M1 to M7 over the whole queue, so the
scheduler's signals route on M2 to M7 beside the queues and never over them, and its supply reaches theirs
from M8.

Synthesis reads the queues from the abstracts' liberty files, and its slang frontend does not compare a
liberty pin's width with the RTL port. Before the scheduler's run, ``scripts/run_pnr.sh`` therefore
elaborates each queue with Yosys and compares every port's name, direction and width with the pins and buses
of both liberty files (``scripts/check_abstract.py``). The supply pins VDD and VSS, which the timing model
writes as plain input pins, are left out of the comparison. A difference or a missing file stops the scheduler's
run, which ``runs.log`` records, and makes ``make pnr`` fail.

The scheduler's die is computed in ``syn/asap7/config.mk`` from the sizes in the two queue abstracts, and
the run stops when an abstract is missing. The two queues are placed side by side
(``syn/asap7/sch_macros.tcl``), 6 µm from the outer edges of the core and 16 µm apart, with a 16 µm channel
for the scheduler's own cells above and below them. Most queue pins are on the top and bottom edges, which
face the channels. The insert and column slot pins are on a queue's left edge and the readiness pins on its
right edge, so the write queue is mirrored and the readiness pins of both queues face each other across the
gap. The scheduler's ports are at least two tracks apart. The
scheduler's power grid (``syn/asap7/sch_pdn.tcl``) has M1 and M2 rails and M5, M6 and M7 stripes in the
core, which end 2 µm from each queue, and M8 stripes over the whole die. The M8 stripes are the scheduler's
supply pins and are tied to every M7 supply stripe of both queues.

Hold is repaired after clock tree synthesis by ``syn/asap7/cts_repair.tcl``, with a 10 ps margin because
routed parasitics at the fast corner take a few picoseconds. Because the 50 ps uncertainty applies to hold
as well, nearly every flop-to-flop path needs hold buffers at the fast corner, and every output must hold
its value 275 ps past the edge. The repair uses the platform's ``HB4xp67`` delay cell, which gives about
three times the delay of the smallest buffer for 1.4 times its area, and places one only where 80 ps of
setup slack remain, because the delay cells are slow at the slow corner. It may add 60% new cells, and
100% in the units with RAM macros, whose clock pins are reached late, and in the register file and the
power unit, whose every table and configuration bit leaves through an output flop. The unit's own clock
tree and cells come out 10 to 15% faster with routed parasitics than with the estimates before routing, so
an output repaired to the bare margin loses 30 to 45 ps by sign-off. The repair after clock tree synthesis
and the flow's own repair after global routing therefore see 50 ps more hold uncertainty on the virtual
clock (``syn/asap7/output_hold_raise.tcl``, put back by ``output_hold_restore.tcl``). The tracker's outputs
drive their ports without a port buffer, because their 350 ps at the slow corner leave no room for one.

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

One ``make pnr`` of a7f5856 from a clean checkout on eight cores passed the refresh engine, power unit,
register file, front end (+55.4 ps setup, +3.1 ps hold), tracker and read return path (+209.2 ps, +7.4 ps),
whose RTL and configuration the current tree holds. In the same run the write queue missed setup by 58.9 ps
on its column pick, the read queue stopped in global routing and the scheduler did not start. The queues
and the scheduler have changed since and were not laid out again. A write queue run of the bank-level column
pick reached global routing with -55.6 ps on the ACT pick, the link slot insert and the search slot, where
the picked fields were gathered through a chain over the entries. It was stopped there, as were two read
queue runs of that RTL after placement (-158.4 ps at 40% and -148.7 ps at 35%), and the picks now use
balanced OR trees. The paragraphs below are of earlier runs.

The refresh engine's first run,
under the earlier split in which its outputs held the hold allowance, missed hold by 152.2 ps at every one
of its 51 outputs. No delay fits an output window that must end 450 ps after the edge at the slow corner and
not before 275 ps at the fast corner, so the receivers now take that allowance. Its second run passes every
criterion, and so does its run on the RTL with refresh bursts, whose column-bus input it adds (+38.9 ps
setup, +6.9 ps hold, 2,309 cells). The tracker's first run missed setup by 6.3 ps at six outputs, whose path from flop to port had
the clock tree (172 ps), the flop and its output inverter (143 ps) and a port buffer (41 ps). Without the
port buffer its second run passes.

The register file's and the power unit's first runs stopped in clock tree synthesis when hold repair with
the smallest buffer reached its limit, after 6,890 and 4,059 buffers. Their second runs, with the delay cell
and room for it (30% utilization), routed with no violation and met setup (+114.9 and +122.4 ps), but 423
and 69 outputs missed hold after routing, by up to 18.0 and 10.1 ps. They had been repaired to the bare
margin at the estimates, which routing took 30 to 35 ps from. Their third runs, with the outputs repaired
with 50 ps to spare after clock tree synthesis and after global routing, pass: the register file with
+97.3 ps setup and +6.4 ps hold, the power unit with +16.0 and +6.2 ps.

The read return path's first run, on the 210 µm by 152 µm die, was stopped by the memory limit a quarter
into the first pass of detailed routing at 12.9 GB. The router keeps the routing grid of every worker of a
batch until the batch ends, so its memory follows the die area rather than the threads. Its second run, on
a 170 µm by 124 µm die, routed with no violation after seven passes at a peak of 14.5 GB, with +265.7 ps of
setup, but 7 outputs missed hold by up to 21.1 ps for the same reason as the register file's. Hold repair
added 6,618 delay cells, most of them on the reorder buffer's write data pins and on the inputs from the
front end.

The front end's first run met setup (+206.3 ps) and missed hold by 33.1 ps at 136 outputs. Its second run,
with the outputs repaired with 50 ps to spare, met hold (+3.1 ps) and missed setup by 29.0 ps on one input
path, from ``phc_fpu_cfg`` to the read burst generator, which hold repair had padded with 30 ps of setup to
spare at its estimates. The repair now keeps 80 ps of setup where it pads. The front end and the read
return path are listed as misses. Their detailed routing needs 10 and 15 GB, so neither could run a third
time beside the queues' runs.

The read queue's first run had 67,874 cells on a 147.6 µm square die at 35% utilization. After clock tree
synthesis nine pick outputs (``phc_sch_q_busy_d``) missed setup by up to 85.8 ps, and global routing on M2
to M5 left about 15,000 congested routing cells after ten extra iterations. It was stopped there. The write
queue's first run, also on M2 to M5 and with the queue budgets measured before the ACT hold for claimed
refresh, had 35,382 cells and 1,597 flops in 4,007.9 µm² (37.4%) and routed with no violation, but missed
setup by 49.9 ps at 31 endpoints and hold by 41.2 ps at 13, nearly all on paths from an input through the
pick to an output. Such a path had to take 200 ps at the fast corner for hold and fit the pick's budget at
the slow corner, so hold repair could not pad it.

The second runs route on M2 to M7, leave the hold of a queue's input-to-output paths to the scheduler's run,
and use the hand-written queue budgets that the generated table has since replaced. The read queue's global
routing converged with no overflow at 48% of the routing resources (M2 and M3 61%, M7 27%), and after its
repair setup was met (+0.3 ps) and hold met the raised margin, with 65,745 cells. Its detailed routing grew
to 15.3 GB in the first fifth of its first pass and to 20.4 GB at 70% of it, with 28,836 violations, when
less than 1.5 GB of the machine's 23.5 GB remained, and it was stopped. The 64-entry queue cannot be routed
on this machine at this die size. The write queue, with 33,675 cells on a 105.6 µm square die, met setup
(+1.2 ps) and hold after global routing. Its detailed routing took 12.6 GB and was stopped by the memory
limit in a late pass, with 6 violations left, when the read queue's routing grew beside it. It was
started again from its global routing and had not finished when this was written. Without a routed read
queue there is no abstract for the scheduler's run.

On the current RTL, with the restructured pick and its generated budgets, the write queue's first run at
35% had 35,557 cells and 1,620 flops in 4,042.8 µm² (36.6%). It met setup (+0.3 ps) and hold after global
routing, routed with no violation after eight passes of detailed routing at a peak of 13.5 GB, and missed
setup by 34.7 ps on the ACT pick from ``phc_sch_q_act_ok`` to ``phc_sch_q_row_addr``, which takes 1,234.7 ps
inside the queue against its 1,200 ps and ends in the route that gathers the row of the picked entry from
all 32 entries. Hold met at +8.6 ps. Its second run, at 40%, met setup (+0.5 ps) and hold after global
routing and had 16 violations after nine passes of detailed routing, where it was still running when this
was written. The read queue's first run, at 45%, missed setup by 118.8 ps at 111 outputs after clock tree
synthesis and its unit repair, on the per-bank progress, the busy flags and the column pick, and global
routing kept 4,742 overflows after 60 extra iterations, so it was stopped. Its second run, at 40% with its
pins two tracks apart, missed setup by 61.4 ps after clock tree synthesis, and its global routing stopped
with 1,363 overflows after 30 extra iterations at 73.3% usage (M2 81.5%, M3 85.6%), in the half of the die
where the pins are. Without a routed read queue the scheduler's run does not start.

The scheduler's floorplan was tried through global routing on abstracts that were written from the queues'
second runs after clock tree synthesis, without their GDS, which only the final step reads. The power grid
tied both queues at every crossing of an M8 stripe with a queue's M7 supply stripe, and every supply shape
was connected. The 12,244 placed cells filled 5.7% of the free core area. With a port on every track, global
routing overflowed by 6,986 with 10 µm channels and by 3,003 with 16 µm channels, and with the ports two
tracks apart it routed without overflow. Setup missed by 1,346.5 ps at 364 endpoints and hold by 122.7 ps at
22 endpoints. The worst path is the batch turn, from the row bus register through the read queue's hits, the
write queue's progress and its column valid to the read queue's write issue, and the three queue arcs alone
took 2,721 ps on those abstracts. The hand-written queue budgets of those runs did not add up along such a path, because each pin's value
was taken from the scheduler's synthesis alone, so every queue on the path got the same slack. The read
queue could deliver its hits 250 ps after the write queue assumed them, and the write queue its column
valid 450 ps after the read queue assumed it at the write issue. The scheduler's clock tree reached
its flops 510 ps after the clock port, to match the trees inside the queues, so its outputs also missed the
150 ps of clock latency that the unit budgets assume (−289.9 ps at ``phc_sch_wdb_rd_slot``).
