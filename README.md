# Prato-HBMC

Prato-HBMC is an HBM memory controller for the two pseudo-channels of one HBM channel. A 512-bit AXI4 slave
port feeds one scheduler per pseudo-channel, and each scheduler drives a decoded row and column command bus
to the PHY. An APB register file holds three timing tables, one per frequency point, and the configuration.
The design is hand-written Verilog-2005 with a class-based SystemVerilog testbench run in Verilator.

```
 AXI4 (512b) --> front end ------------> scheduler PC0 --> row/col cmd PC0 --> PHY
   AW W AR      split, map, hash  +----> scheduler PC1 --> row/col cmd PC1 --> PHY
                write data buffer |          ^  ^
   B <----------+                 |          |  +-- bank and timing tracker (per PC)
   R <---- read return path <--- read data --+      refresh engine (per PC)
          (reorder buffer, per-ID lists)
 APB ----> register file --> frequency and power unit --> active table to all units
```

## Features

| feature | state |
|---|---|
| AXI4 slave, INCR/WRAP/FIXED bursts of every size, lengths up to 256, DECERR at or above 1 GiB | built, tested at the top level |
| 64 reads and 32 writes in flight per pseudo-channel, per-ID read order, B in AW order | built, tested at the top level, proved in SymbiYosys at small sizes |
| Address mapping in two modes with a programmable XOR bank hash | built, tested at the top level |
| First-ready oldest-first scheduling, age cap with promotion, read/write batching with a minimum batch, bank-group interleave | built, tested at the top level, queue order proved at small sizes |
| Bank and timing tracker for every timing parameter of the active table | built, unit testbench, every spacing checked by the device model at the top level |
| All-bank and per-bank refresh, postpone and pull-in, idle-first or fixed order, forced close, continuous mode, temperature halving | built, tested at the top level, proved in SymbiYosys at small sizes |
| Three frequency points, frequency switch through self-refresh, idle power-down | built, tested at the top level |
| APB register file and register header (`sw/phc_regs.h`) | built, tested at the top level |

## Folders

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `.f` file lists, `rtl/phc_top.f` for the whole design |
| `dv/` | testbench (`dv/tb`), bound checkers and cover groups (`dv/checkers`), tracker unit testbench (`dv/unit/btt`), gate-level reset testbench (`dv/gate`), test lists, planted-fault table, cover-point exclusions |
| `formal/` | SymbiYosys proofs of the refresh engine, read return path, write side and scheduler queue, and the eqy configuration of a planted fault |
| `model/` | Murphi models of the ordering contract and of the scheduler and return pipeline |
| `syn/` | ASAP7 configuration and constraints for synthesis and layout, the RAM wrapper on `fakeregfile_64x64` and its simulation model |
| `doc/` | specification (`doc/interface.rst`), unit notes, verification plan, design review, model notes |
| `sw/` | register header |

## Build and test

The test command is `make ci`. It runs these stages in turn and prints the wall time of each:

| stage | what runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and the synthesis build |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | the tracker unit testbench and the device-model self-test, then every top-level test list on the coverage build of the testbench, with every bound checker; known issues (`dv/known_issues.list`) are reported and do not fail the stage |
| `make formal` | every SymbiYosys task under `formal/` |
| `make coverage` | line and branch coverage of `rtl/` and every cover-point bin, from the data of the `make test` runs |
| `make mutants` | the 30 planted faults of `dv/mutants.tsv`, each on a copy of the tree and run against its own test, which ends at its first counted failure (`+STOP_AT_FAIL`); the untouched tree is built first and every copy compiles through one ccache in `build/mutants/ccache` |

`.ci/run` installs the Debian packages of the tools it finds missing (make, g++, Python, Verilator, z3,
Yosys, coreutils), stops if slang is missing and calls `make ci`. SymbiYosys, eqy and the `read_slang` plugin of Yosys
are not installed by it. `make test-plain` runs the same lists on the faster build without coverage.
Outside CI, `make model` runs the Murphi models (Debian package rumur), `make synth`
synthesizes and times the whole block, `make pnr` lays out every unit, and two targets check the netlist that
`make synth` leaves in `build/synth`:

| target | what runs |
|---|---|
| `make gate-sim` | Yosys reads the cell functions from the ASAP7 liberty files that synthesis used, flattens them into the netlist and writes a simulation netlist to `build/gate_sim`. Verilator runs one top-level test on it (`GATE_TEST`, `smoke` by default, seed `GATE_SEED`) with the RAM macro's model and without the bound checkers, which name RTL modules. |
| `make gate-x` | Icarus runs the netlist with the PDK's own Verilog cell models and `dv/gate/phc_gate_x_tb.sv`. Every flop and RAM word starts X, and every payload input is X. Reset is held for 20 cycles and released, and the clock-change handshake is answered. The check fails if any of 20 control outputs (AWREADY, WREADY, ARREADY, BVALID, RVALID, PREADY, PSLVERR, both pseudo-channels' row and column command valids and types, both write-data valids, the device reset, the clock-change request and point) is X or Z at a falling edge from the second clock edge of reset to 1,000 cycles after its release. |

Verilator 5.052 with z3 for `randomize()`, ccache, slang, Yosys with `read_slang`, SymbiYosys, eqy, Icarus 13 and the
OpenROAD flow in `$FLOW_HOME` are used. `NUM_CORES` limits the flow's threads.

## Random traffic

Random AXI traffic comes from `phc_random_burst`, a burst class with `rand` fields and constraint blocks,
drawn through a `phc_traffic` mix (`dv/tb/phc_tb_pkg.sv`). The constraints keep every burst legal: the ID in
the test's range, sizes of 1 to 64 bytes, FIXED bursts of 1 to 16 beats, WRAP bursts of 2, 4, 8 or 16 beats
from an aligned start, and INCR bursts of up to 256 beats that never cross a 4 KB boundary. Each test sets
`dist` weights for the direction, burst type, full or narrow size, length class (1 to 4, 5 to 16 or 17 to 256
beats), unaligned start, INCR bursts that end on the last beat of a page, and the address region (the test's
windows, four hot rows, the whole 1 GiB, or above it for DECERR). Data and strobes are filled in
`post_randomize`.

One solved burst costs about 35 ms of CPU in Verilator's solver, so the start address and the length are
assembled after the solver from narrow fields. A test solves at most 500 bursts by default, and later bursts
of the same mix replay one of the last 512 solved bursts with new data and strobes. The `rand_*` tests solve
every burst. The performance tests keep their own direct generators.

| test | traffic |
|---|---|
| `rand_mixed` | 3,000 bursts of every type over four 64 KB windows and one 4 KB page, 32 IDs, backpressure, temperature toggles, and the hashed mapping on odd seeds |
| `rand_wrap_narrow` | 1,500 bursts, 80% WRAP or FIXED and 80% narrow, over three 4 KB pages, half the starts unaligned and half the write beats with partial strobes |
| `rand_long_incr` | 600 INCR bursts over all 256 IDs in 64 KB windows and the whole memory, half of them 17 to 256 beats long and half ending on a page boundary |
| `rand_hot_raw` | 1,200 bursts, 70% in four hot rows and 10% DECERR, reads that repeat recent writes under another ID, and RREADY or BREADY held low for 100 to 800 cycles at a time |

## Measured results

Figures are from the reference device at point 0 (333 MHz) with the reset configuration unless stated.
Peak is one 512-bit R beat per cycle.

| figure | target | measured | make target |
|---|---|---|---|
| sequential 64-byte reads, per-bank refresh | at least 88% of peak | 100.0% | `make test` (perf_seq_read) |
| random 64-byte reads | at least 65% of peak | 98.9% | `make test` (perf_rand_read) |
| per-bank refresh cost on random reads, against refresh off | at most 3% | 0.6% | `make test` (perf_refresh_cost) |
| p99 latency, AR handshake to first R beat, 75% offered random reads, per-bank refresh | at most 120 cycles | 66 cycles | `make test` (perf_latency) |
| the same with all-bank refresh | reported only | 108 cycles | `make test` (perf_latency) |
| top-level test runs on fixed seeds, with the tracker unit testbench | all pass | 90 of 90 on the plain build (`make test-plain`); the coverage build was not rerun after the scheduler's batch holds | `make test` |
| refresh engine proofs: debt bound, forced-close progress, claim implies a permitted REF, per mode | proved | all pass, k-induction at depth 8 | `make formal` |
| read return path proofs at two slots per pseudo-channel and 1-bit IDs: per-ID R order, each unit returned once, no slot reused before release, no unit dropped from the table | proved | all pass, k-induction at depth 3 | `make formal` |
| write side proofs at 2-bit IDs, bursts of up to 4 beats and a B FIFO of 4: B in AW order, one B per AW | proved | all pass, k-induction at depth 3 | `make formal` |
| scheduler queue proofs at DEPTH 4: age order, nothing lost or duplicated, a linked entry after its write | proved | all pass, k-induction at depth 2 | `make formal` |
| line and branch coverage of `rtl/`, over Verilator's coverage points (1,064 line and 379 branch points) | 90% each | 99.4% line, 98.7% branch | `make coverage` |
| cover points of the verification plan (Cover points), as covergroup bins | every bin hit or excluded with a reason | 268 of 278 hit, 10 excluded (`dv/coverage_exclusions.list`), 0 unhit | `make coverage` |
| planted one-line RTL faults (`dv/mutants.tsv`, deliberate test bugs applied to copies) | 30 killed, at most 2 waived | 29 killed, 1 proved equivalent by eqy, 0 waived | `make mutants` |
| worst setup slack at 3.0 ns, ASAP7 slow corner, after synthesis and fanout buffering, before placement | not negative | +461.8 ps | `make synth` |
| cells and flops of the whole design | | 239,683 and 24,117 | `make synth` |
| synthesized netlist, one top-level test | passes | `smoke` seed 1 passes on the netlist of the current RTL (67,111 cycles, 10 checks, 18 minutes with six jobs). `rand_mixed` seed 11 passed, run by hand, on the netlist of the RTL before the scheduler rename and age count | `make gate-sim` |
| synthesized netlist from X through reset, 20 control outputs | all known | all known through 1,000 cycles after the release | `make gate-x` |

With the reference device's short tFAW and tRRD, random 64-byte reads are limited by the data bus and not
by activations, which is why the random figure is close to the sequential one.

Wall time of each `make ci` stage, from one run of `.ci/run` in a fresh clone on an 8-core machine that was
also running a layout:

| stage | lint | elab | test | formal | coverage | mutants | total |
|---|---|---|---|---|---|---|---|
| seconds | 18 | 10 | 693 | 123 | 4 | 2,803 | 3,651 (about 61 minutes) |

Cells and flops per unit from `make synth`:

| unit | cells | flops |
|---|---|---|
| scheduler (both) | 161,158 | 11,794 |
| read return path | 29,312 | 5,266 |
| tracker (both) | 25,576 | 3,872 |
| register file | 8,565 | 1,394 |
| front end | 8,334 | 1,074 |
| frequency and power unit | 4,281 | 523 |
| refresh engine (both) | 2,444 | 188 |

The worst path of the block (+461.8 ps) runs from a scheduler's registered row command into the tracker's
PREA readiness. Of the named paths, the refresh request through the row arbiter into the same readiness
has +481.7 ps and the ACT row-hit broadcast into the read queue +712.2 ps.

### Layout

Every unit is laid out on its own with the stock OpenROAD flow on ASAP7, at 3.0 ns with the block's
constraints and with the product parameters. `make pnr` runs all units in turn and `make pnr
PHC_UNIT=phc_ref` runs one. Each run has its own folder under `build/pnr`, and `build/pnr/runs.log` records
when each run started and ended. Layout is not part of `make ci`. A unit that the block has once per
pseudo-channel (scheduler, tracker, refresh engine) is laid out as one instance.

The scheduler is too large to route in one run on the build machine, so each of its two queues (`u_rq` with
64 entries, `u_wq` with 32) is laid out as a block of its own and placed as a hard macro, from its abstract,
in the scheduler's run. The queue instances are the wrappers `phc_sch_rq` and `phc_sch_wq` in
`rtl/sch`, which fix the sizes of `phc_sch_queue`, so a queue run takes the normal file list with its wrapper
as top module. The scheduler's run leaves the two wrappers and `phc_sch_queue.v` out of its file list, and
synthesis takes the queues as cells of the liberty files of their abstracts. The queue blocks route on M2 to
M5 only, because the scheduler's power grid and routing use M6 and up. The scheduler's run needs both queue
runs in the same folder, which `make pnr` runs first.

Setup slack is taken at the slow corner (WC) and hold slack at the fast corner (BC), after detailed routing
with extracted parasitics. Cells are the placed standard cells without fill (tap cells, buffers and hold
buffers included), area is that of the cells and macros, and utilization is that area over the core area.
`scripts/pnr_report.py` (or `make pnr-report`) prints the table from the flow's reports and fails on a
missing report, an unparsed line, an unrouted net, a routing violation or a negative slack.

| unit | top module | cells | flops | area (um^2) | utilization | setup WC (ps) | hold BC (ps) | routing DRC | make target |
|---|---|---|---|---|---|---|---|---|---|
| refresh engine (one) | `phc_ref` | 1,711 | 94 | 173.7 | 47.9% | +1110.8 | +6.2 | 0 | `make pnr PHC_UNIT=phc_ref` |
| frequency and power unit | `phc_fpu` | 8,837 | 523 | 833.1 | 64.5% | +746.8 | +6.7 | 0 | `make pnr PHC_UNIT=phc_fpu` |
| register file | `phc_regs` | 12,822 | 1,394 | 1425.5 | 50.1% | +337.2 | +6.7 | 0 | `make pnr PHC_UNIT=phc_regs` |
| front end | `phc_fe` | no result | | | | | | | `make pnr PHC_UNIT=phc_fe` |
| bank and timing tracker (one) | `phc_btt` | no result | | | | | | | `make pnr PHC_UNIT=phc_btt` |
| read return path | `phc_rrp` | not run | | | | | | | `make pnr PHC_UNIT=phc_rrp` |
| scheduler write queue | `phc_sch_wq` | not run | | | | | | | `make pnr PHC_UNIT=phc_sch_wq` |
| scheduler read queue | `phc_sch_rq` | not run | | | | | | | `make pnr PHC_UNIT=phc_sch_rq` |
| scheduler (one), queues as macros | `phc_sch` | not run | | | | | | | `make pnr PHC_UNIT=phc_sch` |

The 50 ps clock uncertainty applies to hold as well as setup, and the minimum input delay of 100 ps is
taken from the ideal clock edge while the capturing flops see the propagated clock. Nearly every flop
therefore needs hold buffers at the fast corner, and an input that goes straight into a flop needs several.
The hold repair after clock tree synthesis may add up to 60% new buffers (`syn/asap7/cts_repair.tcl`), 250%
in the units with RAM macros. In the power unit, 4,028 of the 8,837 cells are buffers inserted by timing
repair, and in the register file 2,793 of 12,822.

The three finished runs did not use exactly the configuration in the tree, which settled while they ran.
The refresh engine's run used the flow's own hold repair (115 buffers added), the power unit's run started
placement with a 30 ps hold margin before it became 10 ps, and the register file's run used the current
repair with its default share. They have not been rerun with the final configuration.

The front end's first run stopped in clock tree synthesis. The AXI write data goes from the input ports
straight into the write-data-buffer macros, whose clock arrives 213 ps after the ideal edge at the fast
corner (291 ps at the slow corner). With the 100 ps minimum input delay, the 50 ps uncertainty and the
macro's 50 ps hold time, each of the 1,152 data bits needs about 190 ps of added delay at the fast corner and
245 ps at the slow corner, and the repair reached its buffer limit at -90 ps after 7,735 buffers.

## Known issues

Each line is a missed target, a weakness or an item not yet built, with its reason. No release is declared
while layout is incomplete.

- Layout (`make pnr`) passes for the refresh engine, the power unit and the register file. The front end's
  first run stopped in the hold repair after clock tree synthesis (see Layout above), the tracker's run had
  not finished when these figures were taken, and the read return path and the scheduler (its two queues
  and the scheduler with the queues as macros) have not been run. Until every unit passes, timing of those
  units comes from `make synth` before placement, with zero wire load after fanout buffering.
- Inputs that go straight into a flop or a RAM macro need hold buffers equal to the clock insertion delay,
  because the 100 ps minimum input delay is taken from the ideal clock edge and the 50 ps uncertainty applies
  to hold as well. The front end's write data into the write-data-buffer macros needs about 190 ps per bit at
  the fast corner, which the hold repair did not reach, and in the power unit 4,028 of 8,837 cells are hold
  and timing repair buffers. How the launching side's clock latency enters the minimum input delay is still
  to be decided in the constraints.
- CI took about 61 minutes against its aim of thirty in the run above, on an 8-core machine that was also
  running a layout, and the 30 planted faults took 47 minutes of it. That run predates the shared compiler
  cache of the planted-fault copies, and no full run has been timed since. A copy now recompiles only the
  Verilator output that its fault changes, unless the fault changes the variables that Verilator makes for a
  module (planted fault 3 does), which changes the shared header and so every object. Verilator still
  converts the whole testbench for every copy, about 70 s of one core each.
- The design has about 24,100 flops against the budget of about 17,000 in the Prato-HBMC architecture
  (Budgets), and the two schedulers are two thirds of the cells. The 64-entry collapsing read queues are
  the main cost.
- The wait bound past the age cap (specification, Scheduling) is derived by reasoning and asserted by the
  scheduler checker in every test, but it is not proved. For a read linked to a queued write it counts the
  whole write queue as row misses, which is far above any wait seen.
- A batch held for a promoted read also waits while the issued-read FIFO is full, so an AXI master that
  stops taking R beats holds back writes too, as it already did before the minimum batch.
- The refresh proofs hold at small sizes only (REFWAIT up to 3, tRFCab up to 7, tREFI up to 60 cycles, tRRD_S
  up to 3) by k-induction at depth 8, and they leave out the power unit's hold. The power-down term of the
  debt-bound register constraints is checked in simulation only (`pd_hold_debt_bound` and the refresh
  checker). The proofs also hold `phc_fpu_ref_exit` low, so the interval that counts from device reset
  release and SRX before refresh starts, with its dropped ticks, is checked only by the refresh checker in
  simulation.
- The random tables of the soak tests (tXS up to 150 and tMRD up to 10 at every point) and the limit table
  of the switch tests (tXS 150, tMRD 10) do not keep the refresh start constraint of the specification in
  per-bank mode, at point 2 even with P 8 and pull-in 4. A soak seed can therefore still report a per-bank
  refresh gap after a switch. The test generators have not been changed to the constraint.
- The read return path proofs hold at two slots per pseudo-channel and 1-bit IDs, the write side proofs at
  2-bit IDs, bursts of up to four beats and a B FIFO of four, and the scheduler queue proofs at DEPTH 4. At
  four slots per pseudo-channel and at DEPTH 8 the inductions did not finish within five and ten minutes.
- The return latency of a read unit (264 RREADY cycles once its data is in and its ID's older units have
  left) is checked only in simulation by the bound checker. The proofs show that nothing is dropped from the
  ordering table and that a complete head is granted whenever there is room, not a bound on the wait.
- The scheduler queue proof takes the link bit as given. That the scheduler links a read to the right write
  is checked in simulation only.
- A scheduler queue drops an insert into a full queue when no column is picked in the same cycle. This cannot
  happen while reorder-buffer slots and write-buffer slots equal the queue depths, and a bound assertion
  checks that no insert arrives at a full queue.
- Planted fault 1 reads the always-zero bit above the queue's valid vector, so it leaves the logic unchanged.
  Its row is proved equivalent by eqy (`formal/eqy/mutant1.eqy`) at DEPTH 4, where the changed term is the
  same as at every depth. At the product depths eqy splits the queue into about 12,800 partitions and needs
  over an hour, so the table's proof does not run there.
- Ten cover-point bins are excluded with their reasons in `dv/coverage_exclusions.list`: AXI4 lengths that
  the protocol forbids, and events the design or the register constraints rule out (power-down ended by
  front-end work alone, SRX exactly tCKESR after SRE, a read exactly RL + 2 before PDE or SRE, the debt
  reaching P for P above one). The one exclusion from line and branch coverage is the register file's
  elaboration-time functions.
- `idle_first_order` decides queued requests from the ports and assumes that the front end emits units in
  acceptance order, which the front-end unit note states and the specification does not.
- Random tests solve at most 500 bursts each by default (the `rand_*` tests solve all). Later bursts replay
  the address, ID and length of a solved one with new data and strobes. Windows must be powers of two and
  aligned to their size.
- The Murphi models leave out DECERR, refresh claims, the power unit's hold, more than one bank and reset.
- `pd_after_access` reaches the write-to-PDE spacing exactly but the read-to-PDE spacing only with four
  cycles to spare, because the idle condition waits for the issued-read FIFOs to empty.
- A read DECERR and a write DECERR in the same cycle give one DECERR pulse. The ERR bit is sticky, so
  software still sees it.
- A change of the address mapping takes effect at a configuration load while frozen bursts may still be in
  the front end. Software must change the mapping only with no AXI traffic outstanding.
- The device model reports random PHY values in the first cycle of simulation, before the reset reaches the
  flops. The testbench clears that log before the test starts.
