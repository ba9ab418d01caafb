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
| All-bank and per-bank refresh, postpone and pull-in, idle-first or fixed order, forced close, refresh bursts after starved claims, continuous mode, temperature halving | built, tested at the top level, proved in SymbiYosys at small sizes |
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

The test command is `make ci`. It runs the targets marked CI below, as the Verification plan (Regression
run) describes, and prints the wall time of each. `.ci/run` installs the Debian packages of the tools it
finds missing (make, g++, Python, Verilator, z3, Yosys, coreutils, ccache), stops if slang or Verible is
missing and calls `make ci`. SymbiYosys, eqy and the `read_slang` plugin of Yosys are not installed by it.

| target | CI | what runs |
|---|---|---|
| `make lint` | yes | `verible-verilog-format --verify` on every RTL, include and synthesis wrapper file, then Verilator `-Wall` and slang on the simulation and the synthesis build |
| `make elab` | yes | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | yes | the reset-value check, the tracker unit testbench and the device-model self-test, then every top-level test list on the coverage build, with every bound checker; a run listed in `dv/known_issues.list` with its test, seed and failure message is reported and does not fail the stage, and any other failure of that run does |
| `make formal` | yes | every SymbiYosys task under `formal/` |
| `make coverage` | yes | line and branch coverage of `rtl/` and every cover-point bin, from the data of the `make test` runs |
| `make mutants` | yes | the 30 planted faults of `dv/mutants.tsv`, each on a copy of the tree against its own test (Verification plan, Planted faults) |
| `make test-plain` | no | the lists of `make test` on the faster build without coverage |
| `make model` | no | the Murphi models (Debian package rumur) |
| `make synth` | no | synthesis and timing of the whole block, netlist in `build/synth` |
| `make synth-units` | no | every unit synthesized alone and timed at the slow corner before placement with the port budgets between units, one summary of each unit's worst path and of every path from an input port to an output port (`PHC_UNIT` for one unit). The scheduler's run also writes the queues' budgets (`syn/asap7/queue_budgets.tcl`), which queue runs of the same call wait for |
| `make flops` | no | flop bits per unit and register group before technology mapping |
| `make gate-sim` | no | one top-level test (`GATE_TEST`, `smoke` by default, seed `GATE_SEED`) in Verilator on the netlist of `make synth`, without the bound checkers |
| `make gate-x` | no | the netlist of `make synth` in Icarus with the PDK's cell models, from X through reset, checking that 20 control outputs are known |
| `make pnr` | no | layout of every unit in turn, or of one with `PHC_UNIT` |
| `make pnr-report` | no | the layout table below from the flow's reports |

Verilator 5.052 with z3 for `randomize()`, ccache, slang, Verible, Yosys with `read_slang`, SymbiYosys, eqy,
Icarus 13 and the OpenROAD flow in `$FLOW_HOME` are used. Every target takes its job count from `JOBS`, by
default the cores the process may use (`nproc` follows the CPU affinity), and `NUM_CORES`, by default `JOBS`,
limits the flow's threads.

## Measured results

Figures are from the reference device at point 0 (333 MHz) with the reset configuration unless stated.
Peak is one 512-bit R beat per cycle.

| figure | target | measured | make target |
|---|---|---|---|
| sequential 64-byte reads, per-bank refresh | at least 88% of peak | 100.0% | `make test` (perf_seq_read) |
| random 64-byte reads | at least 65% of peak | 98.5% | `make test` (perf_rand_read) |
| per-bank refresh cost on random reads, against refresh off | at most 3% | -0.5%, within the run-to-run spread (99.2% of peak with per-bank refresh, 98.7% with refresh off) | `make test` (perf_refresh_cost) |
| p99 latency, AR handshake to first R beat, 75% offered random reads, per-bank refresh | at most 120 cycles | 65 cycles | `make test` (perf_latency) |
| the same with all-bank refresh | reported only | 106 cycles | `make test` (perf_latency) |
| top-level test runs on fixed seeds, the tracker unit testbench and the device-model self-test | all pass | 277 of 279 runs pass, and the two failures are listed known issues (`ref_close_earliest` seed 219 and `withheld_faw_reads_idle_first` seed 953, each failing only its own stimulus check with its listed message); 183 reset-value checks, 266 unit-testbench checks and 193 self-test checks pass | `make test` |
| refresh engine proofs with the grant taken from the bus a cycle after the pick and the tracker a cycle behind: debt bound, forced-close progress, claim implies a permitted REF, the request shown in a grant cycle is the one picked, close requested with the force for a bank open in the cycle before, no claim during the exit phase after reset release and SRX, per mode | proved | all pass, k-induction at depth 8; the request-hold property allows the withdrawal of an opportunistic request on a queued bank | `make formal` |
| read return path proofs at two slots per pseudo-channel and 1-bit IDs: per-ID R order, each unit returned once, no slot reused before release, no unit dropped from the table | proved | all pass, k-induction at depth 3 | `make formal` |
| write side proofs at 2-bit IDs, bursts of up to 4 beats and a B FIFO of 4: B in AW order, one B per AW | proved | all pass, k-induction at depth 3 | `make formal` |
| scheduler queue proofs at DEPTH 4: age order, nothing lost or duplicated, a linked entry after its write | proved | all pass, k-induction at depth 2 | `make formal` |
| line and branch coverage of `rtl/`, over Verilator's coverage points (1,308 line and 431 branch points) | 90% each | 99.2% line, 98.4% branch | `make coverage` |
| cover points of the verification plan (Cover points), as covergroup bins | every bin hit or excluded with a reason | 291 of 302 hit, 11 excluded (`dv/coverage_exclusions.list`), 0 unhit | `make coverage` |
| planted one-line RTL faults (`dv/mutants.tsv`, deliberate test bugs applied to copies) | 30 killed, at most 2 waived | 29 killed, 1 proved equivalent by eqy, 0 waived | `make mutants` |
| worst setup slack at 3.0 ns, ASAP7 slow corner, after synthesis and fanout buffering, before placement, paths in Synthesis and layout (Synthesis) | not negative | +485.5 ps, from the read queue's registered write issue slot to a read queue entry's link slot; the ACT row-hit broadcast +1,032.8 ps. Run on 6b4bdd5, before the balanced pick trees of the queues, and not run again on the current RTL | `make synth` |
| worst setup slack of each unit synthesized and timed alone with the port budgets between units, slow corner, before placement (Synthesis and layout, Unit timing before layout) | not negative for every unit | on the current RTL the scheduler has +85.7 ps and writes the queue budgets. In the same call the queues were timed with the budgets of the commit before, because the budget script stopped before writing the table: the read queue +16.5 ps and the write queue -31.8 ps (Known issues). They were not timed again with the current budgets. The other units, whose RTL is unchanged, were last timed on an earlier tree: read return path +714.9, tracker +171.4, front end +632.0, register file +585.8, power unit +648.6, refresh engine +154.2. The target also fails on every path from an input port to an output port without a flop, and 29 such paths remain at block ports, all passing (Known issues) | `make synth-units` |
| cells and flops of the whole design, per unit in the document Synthesis and layout (Synthesis), same run | | 275,738 and 23,634 | `make synth` |
| flop bits of the whole design before technology mapping, per unit and register group in the document Synthesis and layout (Flops) | | 23,572 on the current RTL, of which 11,033 in the two schedulers | `make flops` |
| synthesized netlist, one top-level test | passes | passes on the netlist of an earlier RTL, before the bank-level column pick, the ACT bar and the pick trees, and not run on the current netlist (`smoke` seed 1, 11 checks, 67,108 cycles; built in 923 s, run in 47 s) | `make gate-sim` |
| synthesized netlist from X through reset, 20 control outputs | all known | all known from the second clock edge of reset through 1,000 cycles after the release (96 s), on the netlist of the same earlier RTL, and not run on the current netlist | `make gate-x` |

Wall time in seconds of each `make ci` stage, from `.ci/run` in a fresh clone with an empty HOME (Verification
plan, Regression run). The first five stages run side by side, so the total is less than their sum. CI aims
at 30 minutes on eight cores and must stay within 80 on two.

| tree | cores | lint | elab | formal | mutant-base | test | coverage | mutants | total |
|---|---|---|---|---|---|---|---|---|---|
| current, 277 test runs | 8, beside two layouts of three threads each, a synthesis and a testbench build | 100 | 47 | 145 | 462 | 1,092 | 13 | 643 | 1,748 (29.1 minutes) |
| earlier, 218 test runs | 2, pinned with `taskset`, beside a synthesis and a layout on the other six | 117 | 86 | 552 | 1,112 | 2,395 | 12 | 1,236 | 3,643 (60.7 minutes) |

### Layout

Every unit is laid out on its own at 3.0 ns with the port budgets between units (Synthesis and layout,
Layout and Layout runs). The rows below are from one `make pnr` of a7f5856 from a clean checkout on eight
cores. The refresh engine, power unit, register file, front end, tracker and read return path have the
same RTL and flow configuration in the current tree, so their rows stand. Both queues and the scheduler
changed after that run (bank-level column pick, balanced pick trees, the ACT bar for a promoted head, new
queue budgets, a scheduler die computed from the queue abstracts) and were not laid out again.

| unit | top module | configuration | cells | flops | area (um^2) | utilization | setup WC (ps) | hold BC (ps) | routing DRC | make target |
|---|---|---|---|---|---|---|---|---|---|---|
| refresh engine (one) | `phc_ref` | a7f5856 | 2,309 | 135 | 240.0 | 52.6% | +38.9 | +6.9 | 0 | `make pnr PHC_UNIT=phc_ref` |
| frequency and power unit | `phc_fpu` | a7f5856 | 11,044 | 556 | 1,090.6 | 59.9% | +16.0 | +6.2 | 0 | `make pnr PHC_UNIT=phc_fpu` |
| register file | `phc_regs` | a7f5856 | 16,403 | 1,394 | 1,786.7 | 47.0% | +97.3 | +6.4 | 0 | `make pnr PHC_UNIT=phc_regs` |
| front end | `phc_fe` | a7f5856 | 18,705 | 1,057 | 5,873.8 | 21.8% | +55.4 | +3.1 | 0 | `make pnr PHC_UNIT=phc_fe` |
| bank and timing tracker (one) | `phc_btt` | a7f5856 | 14,974 | 1,993 | 1,903.2 | 47.1% | +8.6 | +4.9 | 0 | `make pnr PHC_UNIT=phc_btt` |
| read return path | `phc_rrp` | a7f5856 | 41,298 | 5,281 | 8,995.6 | 44.0% | +209.2 | +7.4 | 0 | `make pnr PHC_UNIT=phc_rrp` |
| scheduler write queue | `phc_sch_wq` | a7f5856 | 35,327 | 1,620 | 4,036.4 | 41.7% | -58.9 (miss) | +5.5 | 0 | `make pnr PHC_UNIT=phc_sch_wq` |
| scheduler read queue | `phc_sch_rq` | a7f5856 | stopped in global routing, no routed result | | | | | | | `make pnr PHC_UNIT=phc_sch_rq` |
| scheduler (one), queues as macros | `phc_sch` | a7f5856 | not started, because no read queue abstract exists | | | | | | | `make pnr PHC_UNIT=phc_sch` |

The write queue's miss on a7f5856 is on the column pick, from `phc_sch_q_col_ok[1]` to
`phc_sch_q_busy_issue_d[12]`. On the next RTL, with the bank-level column pick, a run of the write queue
reached global routing with -55.6 ps, on the ACT pick from `phc_sch_q_act_ok` to `phc_sch_q_row_addr`, on
the insert of `phc_sch_q_ins_link_slot` and on the search slot. Its report showed the picked row gathered
through a chain of AO221 cells over the 32 entries, so the picks now gather their fields through balanced
OR trees. That run and two read queue runs of the same RTL were stopped before detailed routing, and no
layout has been run on the current RTL of the queues or the scheduler.

## Known issues

Each line is a missed target, a weakness or an item not yet built, with its reason. No release is declared
while layout is incomplete.

- Layout (`make pnr`) is incomplete and `make pnr` fails (Synthesis and layout, Layout runs). In `make pnr` of a7f5856 the refresh engine, power unit, register file, front end, tracker and read return path pass every criterion, and their RTL and configuration are unchanged. The write queue missed setup by 58.9 ps there (at 35% on earlier RTL it missed by 34.7 ps, its best figure). The read queue has never been routed: at 35% on earlier RTL its detailed routing outgrew the machine's memory, and at 45% and at 40% its global routing did not converge (1,363 overflows after 30 extra iterations at 40%, with -61.4 ps after clock tree synthesis, its best figure). Without a read queue abstract the scheduler has never been laid out. The queues and the scheduler changed after that run (bank-level column pick, balanced pick trees, the ACT bar) and have no layout on the current RTL, so whether they close at 3.0 ns is not known. The scheduler's clock tree is balanced to the insertion delay inside the queue macros (255 ps at the slow corner in an abstract written after clock tree synthesis from a stopped write queue run of the RTL before the pick trees), so its flops sit later than the 150 ps that the unit budgets assume for its outputs; a floorplan trial on earlier abstracts put them at 510 ps.
- On the current RTL the write queue misses its budget before placement by 31.8 ps (`make synth-units`), from `phc_sch_q_search_row` to `phc_sch_q_search_slot`, and by 30.8 ps on its ACT pick, timed with the budgets of the commit before the current ones. The budgets are measured on the scheduler's own copy of the queue, which is faster than the queue synthesized alone, and they move by up to 200 ps from one RTL change to the next, because every path's slack is shared evenly among its pieces.
- `.ci/run` on the current tree was measured on eight cores beside two layouts, a synthesis and a testbench build (29.1 minutes), not on an idle machine, and not pinned to two cores. The two-core figure (60.7 minutes) is of an earlier tree with 218 test runs, and the current tree adds 59 runs.
- Hold repair adds many delay cells, because every output of a unit must hold its value 275 ps past the clock edge at the fast corner (150 ps of virtual clock latency, 50 ps of uncertainty and 75 ps of the split's allowance). The register file's second run took 3,322 delay cells after clock tree synthesis, a quarter of its area (Synthesis and layout, Layout runs).
- The design has 23,572 flops (`make flops`) against a budget of about 17,000, mainly in the 64-entry collapsing read queues (Synthesis and layout, Flops).
- The wait bound past the age cap (Interface specification, Wait bound) is asserted in every test but not proved (Verification plan, Known weaknesses).
- The device reset hold is checked only against its earliest release, because the interface specification gives no latest one. The design releases 3 cycles after the earliest, so a change that shortened its hold by up to 3 cycles would pass (Verification plan, Initialization hold).
- The device model checks a PREA against the banks that are open, not against a bank whose internal precharge after RDA or WRA is still pending. Only the claim checker applies tRAS, tRTP and write recovery to such a bank, and only for forced closes (Verification plan, Known weaknesses).
- The device model checks the refresh requirement in nanoseconds, with no allowance beyond the debt range and the tick rule's temperature lag, but not the debt in cycles, which only the refresh checker and the proofs check (Verification plan, Device model).
- The planted-fault table holds 14 faults in control logic and 16 in data logic against half in each, because rows leave it only when their line is gone (Verification plan, Planted faults).
- The uncounted tick of the stopped cycle of a switch drain is checked only by one assertion, and the count of ticks in the drain decision takes the tick from the refresh engine's interval count, because the ports do not show it (Verification plan, Known weaknesses).
- The refresh proofs hold at small sizes only, leave out the power unit's hold and the stopped cycle of a switch drain, and assume the exit-phase sequence (Verification plan, Known weaknesses).
- The read return path, write side and scheduler queue proofs hold at small sizes only, and the inductions at four slots per pseudo-channel and at DEPTH 8 did not finish within five and ten minutes (Front end, Read return path and Scheduler, Formal proof).
- The return latency of a read unit (264 RREADY cycles) is checked only in simulation, and the proofs do not bound the wait (Read return path, Formal proof).
- The scheduler queue proof takes the link bit as given, so the scheduler's choice of the linked write is checked in simulation only (Scheduler, Formal proof).
- A scheduler queue drops an insert into a full queue when no column is picked in the same cycle. This cannot happen while reorder-buffer and write-buffer slots equal the queue depths, and a bound assertion checks that none arrives.
- Planted fault 1 leaves the logic unchanged and is proved equivalent by eqy at DEPTH 4 only, because eqy needs over an hour at the product depths (Verification plan, Planted faults).
- Eleven cover-point bins and the register file's elaboration-time functions are excluded from coverage, each with its reason (Verification plan, Exclusions).
- `idle_first_order` decides queued requests from the ports and assumes that the front end emits units in acceptance order, which the front-end unit note states and the interface specification does not.
- Each traffic mix solves a pool of bursts (64 by default, 300 or 500 in the `rand_*` tests) and later bursts replay a pooled shape, so a shape the pool missed is not sent in that mix, and address windows must be powers of two aligned to their size (Verification plan, Random traffic).
- The Murphi models leave out DECERR, refresh claims, the power unit's hold, more than one bank and reset (Protocol models, Ordering model and Pipeline model). The pipeline model describes the scheduler before its unit boundaries were registered, without the tracker's one-cycle lag and the masks for the command on the bus, and was not run again.
- `pd_after_access` reaches the write-to-PDE spacing exactly but the read-to-PDE spacing only with cycles to spare, because the idle condition waits for the issued-read FIFOs to empty.
- A read DECERR and a write DECERR in the same cycle give one DECERR pulse, and the sticky ERR bit still shows it (Interface specification, Control and status).
- Software must change the address mapping only with no AXI traffic outstanding, because bursts cut by a switch can still be in the front end at the load (Interface specification, Address mapping).
- An ACT issued in the cycle after the refresh engine picks a closed bank for a claim opens that bank before the claim can block it, and its forced close then follows one cycle after the first cycle its timing allows (Interface specification, Opportunistic refresh and claims). Every other forced close comes at the earliest cycle, which `ref_close_earliest` and the claim checker check.
- A PHY read beat that arrives while reads are outstanding but was never requested is paired with the next issued read, so the data of later reads shifts and no error flag is set. The specification defines only a beat with no read outstanding (Errors).
- `withheld_faw_reads_idle_first` fails by its own stimulus check: it counts no sample in which a refresh is held back from a bank it can show queued, because its read streams cannot be shown queued from the ports. It stays in the list of known issues, and every other check of it passes.
- Claims do not reach the ports, so the claim checker takes the start of a claim from the refresh engine's claim mask, and a claim raised late is bounded only by the debt checks (Verification plan, Claim checker).
- `insert_race` reaches the cycles just before a forced-close PREA by chance and repeats its all-bank stream up to eight times until it does.
- The device model reports random PHY values in the first cycle of simulation, before the reset reaches the flops, and the testbench clears that log before the test starts.
- `ref_close_earliest` (seed 219) fails its own stimulus check in the all-bank phase: 9 of 40 forced closes have their PREA at the column stop, where at least 10 are expected. Every PREA and REF of the test came at the first cycle timing allows and the per-bank phases pass (listed).
- The refresh proofs take a claimed bank as closed once the tracker shows it closed. After an RDA or WRA the bank still has its internal precharge pending, so its REF comes later than the proof assumes, and the proofs do not cover a claim whose last hit auto-precharges (Verification plan, Known weaknesses).
- Under all-bank refresh in continuous mode with a short interval (tREFIab 32), the first ACT after a REFab can go to a read whose bank a promoted write then precharges, because during a claim the batch turns every cycle and the promoted head has no row priority. In one such run R beats fell by about a sixth. It is not a configuration of the targets.
- The wait bound past the age cap is loose: the longest wait seen in the age, starvation and scheduler lists is 0.42 of its bound, in `promoted_wait_one_group_ccd_l` (Verification plan, Known weaknesses).
- The specification requires the PHY to be reset with the block (Interface specification, Reset). A PHY that is not, with a very short INIT.RESET_HOLD written before the grant, could return a beat of a read issued before the reset while a new read is outstanding, and the beat would be taken as that read's data. The design does not detect it.
- The power unit decides PDE, SRE, SRX and the PREA of a switch from the trackers' readiness, which looks one cycle ahead, and its command reaches the buses two cycles after the decision, so each can follow its first legal cycle by one cycle (Interface specification, Issue of power commands). Its own command sequences (MRS after MRS, PDX after PDE, MR0 after SRX) are spaced exactly.
- The debt-bound constraints take the power-down exit term inside a maximum with the claim's close, on the argument that REFWAIT runs during the exit and no column reaches the bank before PDX. The refresh proofs have no power-down, so the argument is checked only by `pd_hold_debt_bound` and the refresh checker, not proved.
- A PREA of the refresh engine stays requested until granted, so it can go out after the scheduler has closed every bank, which costs a cycle and counts as a forced close. A PREA right after another PREA is masked, which no timing rule requires and neither requester can cause.
- The exact-spacing tests measure isolated pairs, each queued behind a power-down exit, not pairs under load. The column pairs run at tRCD 4, and the explicit PRE pairs need an age cap of 1 to promote the row miss (Verification plan, PHY commands and timing).
- `make synth-units` times the scheduler with its queue netlists inside, not the queue abstracts its layout reads, and reports no hold slack. The queues' budgets (`syn/asap7/queue_budgets.tcl`) are generated from that run and must be generated again when the scheduler or a queue changes. The tracker's readiness outputs keep +232.5 ps and the refresh engine's request bank +96.8 ps before placement, which clock tree synthesis will take into.
- The AXI ready outputs of the front end follow the power unit's enable and configuration, and the APB read data, PSLVERR and PREADY follow the APB inputs and the status inputs, without a flop in the front end or the register file. These 29 paths from an input port to a block port (4 in the front end, 25 in the register file) pass their budgets in `make synth-units` by 585.8 ps or more, but the architecture allows no path from port to port, so the target exits 1 on them. Registering them would move the freeze of the AXI port by a cycle and add an APB wait state, both visible in the interface specification, and was not done.
