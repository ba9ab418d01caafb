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
| `doc/` | the interface specification, unit notes, synthesis and layout, verification plan, design review, model notes |
| `scripts/` | the scripts behind the make targets, which call the tools |
| `sw/` | register header |

## Build and test

The test command is `make ci`. It runs the stages below and prints the wall time of each. The builds of
the test stage leave most cores idle, so lint, elab, formal and the untouched tree's build for the planted
faults (`make mutant-base`) run beside it, each into its own log in `build/ci`. Coverage and the planted
faults follow once all of these pass.

| stage | what runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and the synthesis build |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | the reset-value check, the tracker unit testbench and the device-model self-test, then every top-level test list on the coverage build, with every bound checker; known issues (`dv/known_issues.list`) are reported and do not fail the stage |
| `make formal` | every SymbiYosys task under `formal/` |
| `make coverage` | line and branch coverage of `rtl/` and every cover-point bin, from the data of the `make test` runs |
| `make mutants` | the 30 planted faults of `dv/mutants.tsv`, each on a copy of the tree and run against its own test, which ends at its first counted failure (`+STOP_AT_FAIL`); the untouched tree is built first (`make mutant-base`) and every copy compiles through one ccache in `build/mutants/ccache`, converted without Verilator's data-flow optimizer (`-fno-dfg`) so that a copy recompiles only the files of its faulty module |

`.ci/run` installs the Debian packages of the tools it finds missing (make, g++, Python, Verilator, z3,
Yosys, coreutils), stops if slang is missing and calls `make ci`. SymbiYosys, eqy and the `read_slang` plugin
of Yosys are not installed by it. Outside CI these targets are used:

| target | what runs |
|---|---|
| `make test-plain` | the lists of `make test` on the faster build without coverage |
| `make model` | the Murphi models (Debian package rumur) |
| `make synth` | synthesis and timing of the whole block, netlist in `build/synth` |
| `make flops` | flop bits per unit and register group before technology mapping |
| `make gate-sim` | one top-level test (`GATE_TEST`, `smoke` by default, seed `GATE_SEED`) in Verilator on the netlist of `make synth`, without the bound checkers |
| `make gate-x` | the netlist of `make synth` in Icarus with the PDK's cell models, from X through reset, checking that 20 control outputs are known |
| `make pnr` | layout of every unit in turn, or of one with `PHC_UNIT` |
| `make pnr-report` | the layout table below from the flow's reports |

The document Synthesis and layout describes the synthesis, layout and gate-level runs. Verilator 5.052 with
z3 for `randomize()`, ccache, slang, Yosys with `read_slang`, SymbiYosys, eqy, Icarus 13 and the OpenROAD flow
in `$FLOW_HOME` are used. `NUM_CORES` limits the flow's threads.

## Measured results

Figures are from the reference device at point 0 (333 MHz) with the reset configuration unless stated.
Peak is one 512-bit R beat per cycle.

| figure | target | measured | make target |
|---|---|---|---|
| sequential 64-byte reads, per-bank refresh | at least 88% of peak | 100.0% | `make test` (perf_seq_read) |
| random 64-byte reads | at least 65% of peak | 99.0% | `make test` (perf_rand_read) |
| per-bank refresh cost on random reads, against refresh off | at most 3% | -0.4% (the run with refresh was the faster one) | `make test` (perf_refresh_cost) |
| p99 latency, AR handshake to first R beat, 75% offered random reads, per-bank refresh | at most 120 cycles | 67 cycles | `make test` (perf_latency) |
| the same with all-bank refresh | reported only | 108 cycles | `make test` (perf_latency) |
| top-level test runs on fixed seeds, the tracker unit testbench and the device-model self-test | all pass | 158 of 158 runs pass, none is a listed known issue; 183 reset-value checks, 187 unit-testbench checks and 139 self-test checks pass | `make test` |
| refresh engine proofs: debt bound, forced-close progress, claim implies a permitted REF, no claim during the exit phase after reset release and SRX, per mode | proved | all pass, k-induction at depth 8 | `make formal` |
| read return path proofs at two slots per pseudo-channel and 1-bit IDs: per-ID R order, each unit returned once, no slot reused before release, no unit dropped from the table | proved | all pass, k-induction at depth 3 | `make formal` |
| write side proofs at 2-bit IDs, bursts of up to 4 beats and a B FIFO of 4: B in AW order, one B per AW | proved | all pass, k-induction at depth 3 | `make formal` |
| scheduler queue proofs at DEPTH 4: age order, nothing lost or duplicated, a linked entry after its write | proved | all pass, k-induction at depth 2 | `make formal` |
| line and branch coverage of `rtl/`, over Verilator's coverage points (1,087 line and 393 branch points) | 90% each | 99.4% line, 98.5% branch | `make coverage` |
| cover points of the verification plan (Cover points), as covergroup bins | every bin hit or excluded with a reason | 268 of 278 hit, 10 excluded (`dv/coverage_exclusions.list`), 0 unhit | `make coverage` |
| planted one-line RTL faults (`dv/mutants.tsv`, deliberate test bugs applied to copies) | 30 killed, at most 2 waived | 29 killed, 1 proved equivalent by eqy, 0 waived | `make mutants` |
| worst setup slack at 3.0 ns, ASAP7 slow corner, after synthesis and fanout buffering, before placement | not negative | +557.7 ps | `make synth` |
| cells and flops of the whole design | | 233,671 and 23,310 | `make synth` |
| flop bits of the whole design before technology mapping, per unit and register group in the document Synthesis and layout (Flops) | | 23,236, on the RTL before the registered switch drain and the interval lengths of the refresh engine | `make flops` |
| synthesized netlist, one top-level test | passes | `smoke` seed 1 passes on the netlist of the current RTL (67,106 cycles, 10 checks, about 40 minutes with two jobs, build included); `rand_mixed` seed 11 passed, run by hand, on the netlist of an older RTL | `make gate-sim` |
| synthesized netlist from X through reset, 20 control outputs | all known | all known from the second clock edge of reset through 1,000 cycles after the release, on the netlist of the current RTL (471 s) | `make gate-x` |

With the reference device's short tFAW and tRRD, random 64-byte reads are limited by the data bus and not
by activations, which is why the random figure is close to the sequential one.

Wall time of each `make ci` stage, from `.ci/run` in a fresh clone with an empty HOME on an 8-core machine
that was also running a layout, a full-size synthesis and the gate-level X check. Lint, elab, formal and
`make mutant-base` ran beside the test stage. The run was cut off by an outside stop while the planted faults
ran, after every earlier stage had passed, and `make mutants` was then run again in the same clone with the
same base build, where it passed.

| stage | lint | elab | formal | mutant-base | test | coverage | mutants | total |
|---|---|---|---|---|---|---|---|---|
| seconds | 98 | 62 | 130 | 758 | 2,157 | 11 | 718 | 2,886 (about 48 minutes) |

Cells and flops per unit from `make synth`:

| unit | cells | flops |
|---|---|---|
| scheduler (both) | 158,899 | 10,920 |
| read return path | 29,181 | 5,266 |
| tracker (both) | 21,868 | 3,872 |
| register file | 8,565 | 1,394 |
| front end | 8,311 | 1,074 |
| frequency and power unit | 4,303 | 525 |
| refresh engine (both) | 2,519 | 252 |

The worst path of the block (+557.7 ps) runs from a refresh engine's registered request into the read
queue's row-hit flags. The path from a registered pick into the tracker's PREA readiness has +631.1 ps and
the ACT row-hit broadcast into the read queue +785.9 ps. The previous run, on the RTL before the registered switch
drain and the refresh engine's interval lengths, had +257.5 ps from a scheduler's registered row command
into the tracker's PREA readiness.

### Layout

Every unit is laid out on its own at 3.0 ns. Setup slack is taken at the slow corner (WC) and hold slack at
the fast corner (BC), after detailed routing with extracted parasitics.

| unit | top module | cells | flops | area (um^2) | utilization | setup WC (ps) | hold BC (ps) | routing DRC | make target |
|---|---|---|---|---|---|---|---|---|---|
| front end | `phc_fe` | 16,216 | 1,056 | 5,763.0 | 33.4% | +483.6 | -50.8 (miss) | 0 | `make pnr PHC_UNIT=phc_fe` |
| refresh engine (one) | `phc_ref` | 1,711 | 94 | 173.7 | 47.9% | +1110.8 | +6.2 | 0 | `make pnr PHC_UNIT=phc_ref` |
| frequency and power unit | `phc_fpu` | 8,837 | 523 | 833.1 | 64.5% | +746.8 | +6.7 | 0 | `make pnr PHC_UNIT=phc_fpu` |
| register file | `phc_regs` | 12,822 | 1,394 | 1425.5 | 50.1% | +337.2 | +6.7 | 0 | `make pnr PHC_UNIT=phc_regs` |
| bank and timing tracker (one) | `phc_btt` | 16,079 | 1,936 | 1950.9 | 45.2% | +991.3 | +6.3 | 2 (miss) | `make pnr PHC_UNIT=phc_btt` |
| read return path | `phc_rrp` | not run | | | | | | | `make pnr PHC_UNIT=phc_rrp` |
| scheduler write queue | `phc_sch_wq` | not run | | | | | | | `make pnr PHC_UNIT=phc_sch_wq` |
| scheduler read queue | `phc_sch_rq` | not run | | | | | | | `make pnr PHC_UNIT=phc_sch_rq` |
| scheduler (one), queues as macros | `phc_sch` | not run | | | | | | | `make pnr PHC_UNIT=phc_sch` |

The front end's row is from its second run, before the change to one clock leaf buffer per RAM macro. Its
hold miss is at the address pins of a write-data-buffer macro whose clock leaf wire was shared with a second
macro, so after routing the macro's clock arrived about 200 ps after the flops' instead of the estimated
78 ps. Its third run, with one leaf buffer per macro, stopped in global routing with two overflowing edges
(one on M4, one on M6), and the lower routing layer adjustment of the units with RAM macros (20%) has not
been run yet. The tracker's two routing violations are metal spacing on M5 at the bottom edge of the die,
between the clock pin and the table-input pins on the neighbouring tracks (`phc_fpu_tbl[247]` and `[248]`).
The tracker's pins now go on every other track, which has not been run. The refresh engine, the power
unit, the register file and the tracker have changed RTL since their runs, and the first three were laid out
with earlier constraints. The read return path's first run has been in detailed routing for more than two
hours, with about 8,000 violations left after most of the first iteration. Its RTL has not changed since the run
started.

## Known issues

Each line is a missed target, a weakness or an item not yet built, with its reason. No release is declared
while layout is incomplete.

- Layout (`make pnr`) is incomplete (see Layout). The read return path, the two scheduler queues and the
  scheduler have no result, and their timing comes from `make synth` only. The front end misses hold by 50.8
  ps (best of three runs), and its fix, one clock leaf buffer per macro, has been measured only up to global
  routing on a copy of a placement, where the worst hold at the macro pins went from -138.7 ps to -6.4 ps. The
  tracker has two routing violations next to its clock pin (best of two runs), and its pins on every other
  track have not been run. The refresh engine, the power unit, the register file and the tracker were laid out
  from an earlier RTL.
- Hold repair adds many buffers, because the 50 ps clock uncertainty applies to hold as well: 2,641 hold
  buffers after clock tree synthesis in the front end's third run, and 4,028 of the power unit's 8,837 cells
  in its run.
- CI took about 48 minutes against its aim of thirty, in the run above on a loaded machine (the test stage 36
  minutes with 158 runs, the planted faults 12). Most of the test stage's time goes to the constraint solver
  behind `randomize()`: 70% of the CPU time of `decerr_mixed` seed 41 and 89% of `rand_mixed` seed 11, with
  about 13 satisfiability checks for each call.
- The design has 23,236 flops (`make flops`) against the budget of about 17,000 in the Prato-HBMC
  architecture (Budgets), and the two schedulers are two thirds of the cells. The 64-entry collapsing read
  queues are the main cost. The document Synthesis and layout (Flops) gives the flops of each register
  group, the two savings made and the others with their costs. With all of them the design would still
  have about 19,300.
- The wait bound past the age cap (Interface specification, Wait bound) is derived by reasoning and asserted
  by the scheduler checker in every test, but it is not proved. For a read linked to a queued write it counts the
  whole write queue as row misses, which is far above any wait seen.
- The power-down decision raises the schedulers' hold in its own cycle from the claim flags of both refresh
  engines, a path through three units that the unit-by-unit layout budgets only as port delays. It meets
  timing in `make synth`, which times the whole block. The switch drain decision is registered.
- The device model's forced-close and temperature margins are its own allowances on top of the limit of the
  interface specification (Debt).
- The planted-fault table holds 14 faults in control logic and 16 in data logic against half in each. Rows
  leave the table only when their line is gone, so the split stays as drawn. Row 30 was drawn again from the
  tracker when the line of the earlier row 30, a data fault on the tracker's clear input, was removed. The
  new row is killed by the tracker unit testbench in `make mutants`.
- `soak_tight_units` at seed 20003, outside the lists, stops in the testbench when `randomize()` finds no
  burst for its address windows (a testbench fault, seen in a seed sweep and not fixed). No design check had
  failed.
- The starvation tests' own pass limit is tighter than the wait bound of the interface specification (Wait
  bound), by 29 cycles with the reset table of point 0 and MIN_BATCH 2. Every wait seen is far below both,
  and the scheduler checker asserts the specification's bound.
- The switch drain tests (`dv/tests_drain.list`) sweep the switch request across the refresh tick grid, but
  a tick cannot be seen at the ports, so how often one falls in the cycles of the drain decision is not
  counted. That a tick in the stopped cycle of a drain is not counted is checked only by the refresh
  checker's `a_freeze_no_tick`.
- `pd_point2_reset` keeps the reset configuration, in which no claim can be raised during power-down, so the
  power-down term of the debt bound never acts in it.
- The refresh proofs hold at small sizes only (REFWAIT up to 3, tRFCab up to 7, tREFI up to 60 cycles, tRRD_S
  up to 3) by k-induction at depth 8, and they leave out the power unit's hold. The power-down term of the
  debt-bound register constraints is checked in simulation only (`pd_hold_debt_bound` and the refresh
  checker). The debt bound, no claim or request during the exit phase after device reset release and SRX, and
  forced-close progress are proved with that phase (`phc_fpu_ref_exit`) as a free input that follows the power
  unit's sequence. The proofs assume the sequence, and only the refresh checker asserts it, in simulation. The
  length of the phase is left free, so the refresh start constraint is not used and the first refresh gap
  after SRX is checked only by the device model. The proofs hold `phc_fpu_ref_freeze` low, so the stopped
  cycle of a switch drain is checked in simulation only.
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
  acceptance order, which the front-end unit note states and the interface specification does not.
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
