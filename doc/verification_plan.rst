Verification plan
=================

The block is tested at the top level in a class-based SystemVerilog testbench run in Verilator. An AXI
master and an APB driver apply directed and constrained-random traffic. The scoreboard compares every R beat
and B response with a transaction-level reference memory written from the interface specification. Two
device models, one per pseudo-channel, check every PHY command against the bank state and the active timing
table, store the write data, return read data at RL and check that each bank is refreshed often enough from
the nanosecond figures. Bound checkers in ``dv/checkers`` carry the concurrent assertions of each unit. The
tracker has a unit testbench of its own, and the refresh engine's debt bound and forced-close progress are
proved in SymbiYosys.

A test is one task of the testbench, selected by name, and runs once for each of its lines in a test list
(``dv/tests.list`` and ``dv/tests_*.list``), with that line's seed. The directed tests of the cover points below that no other test
reached are in ``dv/tests_cover.list``.

Random traffic
--------------

Random AXI traffic comes from ``phc_random_burst``, a burst class with ``rand`` fields and constraint blocks,
drawn through a ``phc_traffic`` mix (``dv/tb/phc_tb_pkg.sv``). The constraints keep every burst legal: the ID in
the test's range, sizes of 1 to 64 bytes, FIXED bursts of 1 to 16 beats, WRAP bursts of 2, 4, 8 or 16 beats
from an aligned start, and INCR bursts of up to 256 beats that never cross a 4 KB boundary. Each test sets
``dist`` weights for the direction, burst type, full or narrow size, length class (1 to 4, 5 to 16 or 17 to 256
beats), unaligned start, INCR bursts that end on the last beat of a page, and the address region (the test's
windows, four hot rows, the whole 1 GiB, or above it for DECERR). Data and strobes are filled in
``post_randomize``.

Each call of Verilator's solver costs about 30 ms, so the start address and the length are assembled after
the solver from narrow fields, and the limits on the length fields apply only to the length class drawn. A mix
solves a pool of bursts, 64 unless the test sets another size, and every later burst of the mix replays one
of them, picked at random, with new data and strobes. A replay draws its upper address bits and its hot row
afresh, because no constraint names them, so ``randomize()`` draws them outside the solver in the same way. A
test that changes its weights, windows or IDs starts a new pool. The performance tests keep their own direct
generators.

Verilator fixes every ``dist`` value before it solves, so the values it fixes can leave no legal burst, for
example a full-size INCR of 17 beats or more in a mix whose windows all lie in the last 1 KB of their pages.
Such a draw is solved again, the closing line of the test counts it as redrawn, and the test stops after 32
failed attempts at one burst. Verilator prints an UNSATCONSTR warning for every failed attempt.
``soak_tight_units`` seed 30041 in ``dv/tests_sweep.list`` draws such windows.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Test
     - Bursts solved
     - Bursts drawn
   * - ``rand_mixed``
     - 500
     - 3,000
   * - ``rand_wrap_narrow``
     - 300
     - 1,500
   * - ``rand_long_incr``
     - 300
     - 600
   * - ``rand_hot_raw``
     - 300
     - about 840, and the other reads of its 1,200 bursts repeat recent writes
   * - ``decerr_mixed``
     - 128, 64 for each ID range
     - 800
   * - ``write_b_readback``
     - 64
     - 300
   * - ``soak_*``
     - up to 64 for each of the four mixes, and 64 more for the bursts of ``soak_pd_hysteresis`` before the soak
     - from about 500 to about 3,800, by run length
   * - every other test
     - up to 64 for each mix
     - from 40 to about 8,200

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Traffic
   * - ``rand_mixed``
     - 3,000 bursts of every type over four 64 KB windows and one 4 KB page, 32 IDs, backpressure, temperature toggles, and the hashed mapping on odd seeds
   * - ``rand_wrap_narrow``
     - 1,500 bursts, 80% WRAP or FIXED and 80% narrow, over three 4 KB pages, half the starts unaligned and half the write beats with partial strobes
   * - ``rand_long_incr``
     - 600 INCR bursts over all 256 IDs in 64 KB windows and the whole memory, half of them 17 to 256 beats long and half ending on a page boundary
   * - ``rand_hot_raw``
     - 1,200 bursts, 70% in four hot rows and 10% DECERR, reads that repeat recent writes under another ID, and RREADY or BREADY held low for 100 to 800 cycles at a time


Cover points
------------

Cover points are SystemVerilog covergroups with plain coverpoints and plain crosses, so every bin is a
coverage point of Verilator's user coverage. Port and device events are sampled in the testbench
(``phc_tb_cov`` and the device model), and internal events in covergroups bound into the units
(``phc_<unit>_cov``). A bin is named covergroup, coverpoint and bin, for example
``cg_fpu_reset.cp_state.pd``. Covergroups merge over instances, so points that differ per pseudo-channel
carry the pseudo-channel as a coverpoint of their own.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Covergroup
     - Bins
   * - ``cg_phy_row``, ``cg_phy_col``
     - Every row and column command type, crossed with the pseudo-channel
   * - ``cg_spacing_exact``
     - Every spacing of the timing rules met at exactly its minimum, from the device model's checks
   * - ``cg_axi_burst``
     - FIXED, INCR and WRAP against every size and against the length classes 1, 2 to 16, 17 to 255 and
       256 beats, for reads and writes
   * - ``cg_axi_resp``
     - OKAY and DECERR on R and on B
   * - ``cg_axi_stall``
     - AR, AW and W held off by the port, R and B held off by the master, each for 1 to 15 cycles and for
       16 or more
   * - ``cg_fe_map``
     - Both mapping modes with the hash off and on, at every unit sent to a queue
   * - ``cg_fe_limit``
     - Reorder buffer full and write data buffer full per pseudo-channel, AR and AW FIFOs full, 16 write
       bursts awaiting B, and a switch freezing the port inside a read or a write burst
   * - ``cg_rrp_event``
     - Issued-read FIFO full per pseudo-channel, orphan beats per pseudo-channel, output queue full with
       RREADY low
   * - ``cg_ref_command``
     - REFab and REFpb by mode and order (all-bank, per-bank fixed, per-bank idle-first), claimed or
       opportunistic, and pulled in
   * - ``cg_ref_force``
     - A force-closing PRE or PREA in each mode and order
   * - ``cg_ref_debt``, ``cg_ref_cont``
     - Debt reaching the claim level max(P − 1, 1), reaching P and reaching minus the pull-in bound, for
       bounds of 1, 2 to 7 and 8; continuous mode turning on and off
   * - ``cg_ref_temp``
     - The synchronized temperature flag rising in the first and in the second half of the interval, in
       each refresh mode
   * - ``cg_ref_burst``
     - A starved all-bank claim raising the burst depth, and a further REFab of a burst
   * - ``cg_fpu_switch``
     - Every ordered pair of points, the same point included, with the debt paid and with debt outstanding
       at the start of the switch
   * - ``cg_fpu_power``
     - PDE issued, entry abandoned before PDE, and power-down ended by a valid at the port, by work in the
       front end or queues alone, by the debt and by a switch request
   * - ``cg_fpu_reset``
     - Reset asserted in every state of the frequency and power unit
   * - ``cg_drain_tick``
     - A refresh tick due in the first or second cycle of the held drain condition or in the stopped cycle
       of a switch drain, crossed with the drain completing or resuming, per pseudo-channel
   * - ``cg_sch_batch``, ``cg_sch_issue``
     - Read and write queues full, each reason a batch switches to writes or to reads, RAW and WAW links,
       a promoted head taking its column command or its PRE

``make test`` runs every test list on the testbench built with line, branch and user coverage and keeps a
data file per run. ``make coverage`` merges the data files of those runs with ``verilator_coverage`` and
reports every bin with its hit count in ``build/tests/cover_points.txt``. It fails when a passing test wrote
no coverage data, when line or branch coverage of ``rtl/`` is below 90%, or when a bin is neither hit nor
listed in ``dv/coverage_exclusions.list`` with a reason. An exclusion that names no bin fails as well, and so
does an excluded bin that a run hits, because the data then contradict its reason. A failing run ends in
``$fatal`` and writes no data, so the runs of a known issue add nothing to the figures.

Exclusions
~~~~~~~~~~

The excluded bins are those that the interface specification or AXI4 rules out:

* FIXED bursts longer than 16 beats and WRAP bursts of other lengths than 2, 4, 8 and 16 are outside AXI4,
  and the address sequence of an illegal WRAP is unspecified, so the reference memory cannot check one.
* Power-down never ends through work in the front end or queues alone, because that work arrives through a
  valid at the port, which ends power-down first.
* A read is never exactly RL + 2 before PDE or SRE, because both wait for the issued-read FIFOs to empty.
* A switch drain resumes only when a tick counted in the second cycle of the held condition takes the debt to
  one, because the frozen front end and the empty queues cannot change. Ticks are a period apart, so a
  resumed drain has no tick in its first held cycle or its stopped cycle.

The one exclusion from line and branch coverage is the register file's elaboration-time functions.

Planted faults
--------------

``make mutants`` applies each of the 30 one-line faults of ``dv/mutants.tsv`` to a copy of the tree and runs
the test named in its row, which ends at its first counted failure (``+STOP_AT_FAIL``). The untouched tree
is built first (``make mutant-base``). Every copy compiles through one ccache in ``build/mutants/ccache``
and is converted without Verilator's data-flow optimizer (``-fno-dfg``), so that a copy recompiles only the
files of its faulty module.

The table holds 14 faults in control logic and 16 in data logic. Rows leave the table only when their line
is gone, so the split stays as drawn. Row 30 was drawn again from the tracker when the line of the earlier
row 30, a data fault on the tracker's clear input, was removed. The new row is killed by the tracker unit
testbench in ``make mutants``. When the unit boundaries were registered, the lines of rows 21 and 23 (power
unit) and 27 and 29 (tracker) were removed, and rows 31 to 34 were drawn from the same units, one control and
one data fault each, so the split stays 14 to 16. When the queues lost the row output of their pick, the
line of row 6 (a data fault on that output's mux) was removed, and row 35 was drawn from the scheduler. Rows
whose line moved keep their text and take the new line number.

Row 5 stops the batch register, but a turn still selects the pick of its own cycle, so writes go on issuing
one per turn, and only the write wait bound in ``min_batch_length`` stops the run. Row 2 counts every queued
entry as a row hit, which holds back the precharges of row misses until they are promoted, and the
random-read throughput of ``perf_rand_read`` falls below its target.

Row 35 makes every row hit count as older than the other queue's new head in the cycle after that queue's
head issues, and so changes the older-hit summary of that one cycle. Only ``a_rd_older_hit_summary`` and
``a_wr_older_hit_summary``, which compare each summary with its definition, catch it.

Fault 1 reads the always-zero bit above the queue's valid vector, so it leaves the logic unchanged. Its row
is proved equivalent by eqy (``formal/eqy/mutant1.eqy``) at DEPTH 4, where the changed term is the same as
at every depth. At the product depths eqy splits the queue into about 12,800 partitions and needs over an
hour, so the table's proof does not run there.

Performance tests
-----------------

With the reference device's short tFAW and tRRD, random 64-byte reads are limited by the data bus and not
by activations, which is why the random-read figure is close to the sequential one.

Regression run
--------------

``make ci`` runs lint, elab, formal and ``make mutant-base``, the untouched tree's build for the planted
faults, beside the test stage, each into its own log in ``build/ci``, because the builds of the test stage
leave most cores idle. Coverage and the planted faults follow once all of these pass.

A test run that fails is a known issue only when ``dv/known_issues.list`` names its test and seed with the
failure message that it prints, the run reaches its closing line, and every failure it counts is an error
line carrying that message. Any other failure of the same run, a bound-checker assertion, a crash or a
time-out included, fails the test stage, so a listed test still catches a new fault.

The stage times of ``make ci`` in the README (Measured results) come from two runs of ``.ci/run``, each in a
fresh clone with an empty HOME on an 8-core machine. The first used all eight cores while a layout ran
on four threads beside it. The second was pinned to two cores with ``taskset -c 0,1``, so ``nproc`` and
every job count gave two, and every other process on the machine was kept off those two cores. The first
run was of the tree before the test ``cover_debt_at_bound`` and the exclusion check of ``make coverage``,
and the second of the tree before that test, so each had 161 test runs. The tree as it stands, with 163
test runs, passed ``.ci/run`` on six of the cores (``taskset -c 2-7``) beside a layout on four threads.

Two changes to the testbench brought the test stage down. Tests that are not about initialization program
a short device reset hold before the initial clock-change grant (Initialization hold), and each traffic
mix draws from a pool of solved bursts (Random traffic). The 158 runs of the lists before these changes
took 3,158 s of CPU, the solver included, on the plain build. In the two-core run the 161 runs' own wall
times, which include the solver, add up to 848 s. The constraint solver behind ``randomize()`` is still
most of a random test's time, 82% of ``rand_mixed`` seed 11 and 81% of ``decerr_mixed`` seed 41 after the
initialization hold, with about 11 satisfiability checks for each call.

Command trace
-------------

With ``+PHY_TRACE=<file>`` the testbench writes a line to the named file for every PHY command and every AXI
handshake, so that two builds can be compared cycle by cycle on one test and seed. Each line begins with the
cycle, counted from the first clock edge as in the testbench's error messages. The first edge is left out,
because the design flops show their random start values there. The lines of one cycle come in a fixed
order: the row and column commands of pseudo-channel 0, those of pseudo-channel 1, and then the AW, W, AR, R
and B handshakes. Without the plusarg no file is opened and no test changes.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Line
     - Fields after the cycle
   * - ``pc<n> row``
     - command, bank group, bank and row address
   * - ``pc<n> col``
     - command, bank group, bank and column
   * - ``aw``, ``ar``
     - ID, address and length
   * - ``w``
     - WLAST
   * - ``r``
     - ID, response, RLAST and the XOR of the beat's sixteen 32-bit words
   * - ``b``
     - ID and response

Features and rules
------------------

Clocking, reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Rule
     - Tests
     - Cover points
   * - Readies low in reset and until INIT_DONE, request waiting through reset accepted at the first
       accepting cycle
     - ``reset_mid_traffic``, ``reset_at_point1``, ``reset_at_point2`` (testbench reset guard)
     - ``cg_fpu_reset``
   * - Initialization handshake to point 0 from any point, device reset hold, MR0 to MR7
     - ``reset_at_point1``, ``reset_at_point2``, ``mrs_values``
     - ``cg_phy_row`` (MRS)
   * - Acknowledge of a cut handshake taken as the grant only at the requested point, and no request while
       it is high
     - ``reset_in_handshake``, ``reset_stale_ack_point0``, ``reset_stale_ack_point2``
     - ``cg_fpu_reset.cp_state.init_clock``, ``sr_clock``
   * - Reset in every sequencer state, then a write and a read checked
     - ``cover_reset_states``, ``reset_in_srx``
     - ``cg_fpu_reset``
   * - APB answers from the first cycle after the internal reset, PREADY low in reset
     - ``regs_first_cycle``
     -
   * - An APB access whose setup phase lies in the cycle in which ``rst_n`` rises waits with PREADY low
       and completes in the first cycle after the release
     - ``regs_access_across_release``
     -

Initialization hold
~~~~~~~~~~~~~~~~~~~

A test that is not about initialization writes INIT.RESET_HOLD = 100 cycles, inside the field's legal range
of any 20-bit value, right after the release of ``rst_n``. The clock generator holds back its acknowledge of
the initialization handshake until that write has completed, so the grant loads the short hold in place of
the 66,667 cycles of the reset value. These tests keep the reset value: ``reset_mid_traffic``,
``reset_in_srx``, ``reset_at_point1``, ``reset_at_point2``, ``reset_in_handshake``, ``reset_stale_ack_point0``,
``reset_stale_ack_point2``, ``restart_reset_cool``, ``restart_reset_hot``, ``cover_reset_states``,
``regs_reset_values``, ``regs_header`` and ``regs_first_cycle``. A reset returns INIT to its reset value, so
the testbench's reset task writes the short hold again before the acknowledge in a test that uses it.
``cover_reset_states`` writes 200 cycles in this way after each of its own resets, and the other tests above
keep the reset value through every reset. ``+FULL_RESET_HOLD`` keeps the reset value in every test, and the
gate-level run passes it.

The device models take every INIT write as the testbench drives it on APB, load the value at the grant of a
handshake whose acknowledge rose during the device reset, and fail a release that comes less than that many
cycles after the handshake completes. The hold is counted from the edge after the first edge that samples
``phc_clk_ack`` low, where the second synchronizer flop takes the low, which is the first edge at which the
block can see the completion. A release without a completed handshake fails as well. The device-model
self-test runs every reset through this handshake and checks a programmed hold and the reset value at their
length and one cycle short.

This lower limit is exact and cannot be raised, because the interface specification requires the device
reset to be held for at least INIT.RESET_HOLD cycles and gives no latest release. The design releases the
device reset 3 cycles after the earliest release. A change that took up to 3 cycles off the design's hold
would still meet the specification and pass, and so would a release later by any amount.

AXI port
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Rule
     - Tests
     - Cover points
   * - Every burst type, size and legal length, one unit per beat
     - ``rand_mixed``, ``decerr_mixed``, ``switch_long_burst``
     - ``cg_axi_burst``
   * - W accepted in AW order, not in the AW cycle, B in AW order across IDs
     - ``rand_mixed``, ``write_b_readback`` (scoreboard order)
     - ``cg_axi_resp``
   * - Per-ID read order, interleave across IDs, RLAST
     - ``rand_mixed``, ``single_id_stream``
     -
   * - DECERR at bit 30 or 31, no DRAM access, in place in its ID, ERR.DECERR
     - ``decerr_mixed``, ``regs_w1c``
     - ``cg_axi_resp`` (DECERR on R and B)
   * - Ordering table of the interface specification, Ordering (same unit, read after B, refresh, switch, power-down)
     - ``write_b_readback``, ``insert_race``, ``switch_all_pairs``, ``pd_late_request``
     - ``cg_fpu_switch``, ``cg_fpu_power``

Address mapping
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Rule
     - Tests
     - Cover points
   * - Mode 0 and mode 1, each selector bit XORed with the parity of its masked row bits
     - ``cover_map_modes``, ``rand_mixed`` (odd seeds)
     - ``cg_fe_map``
   * - New mapping only at a configuration load
     - ``switch_all_pairs``
     - ``cg_fe_map``

PHY commands and timing
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Rule
     - Tests
     - Cover points
   * - Every row and column command type on both pseudo-channels, at most one of each per cycle, never to
       one bank in one cycle
     - every test (device model)
     - ``cg_phy_row``, ``cg_phy_col``
   * - Write beats at WL and WL + 1, read beats at RL and RL + 1
     - every test (device model)
     -
   * - Every spacing of the timing rules, never a cycle early
     - every test (device model), ``timing_boundary`` (tables at their limits), tracker unit testbench
     - ``cg_spacing_exact``
   * - A scheduler command exactly tX after the command that loads tX when it is queued and nothing else
       holds it, with tX at its smallest legal value and at 2 (the second command picked in the cycle the
       first is on the bus); refresh and power commands never early and within their stated latencies
     - ``timing_read_pairs``, ``timing_write_pairs``, ``timing_activate_column``, ``timing_activate_pairs``,
       ``timing_precharge_pairs``, ``timing_row_cycle``, ``timing_turnaround_pairs``, ``timing_faw_fifth``,
       ``timing_refresh_pairs``, ``timing_power_pairs``, ``timing_activate_read_write`` and
       ``timing_activate_same_queue`` (ACTs of both queues after PDX), ``timing_exit_txp_one``,
       ``timing_batch_end_turn`` (the first column command after a batch ends),
       ``timing_switch_exit_one`` (MR0 after SRX and MRS after MRS at 1), each with a bus monitor against
       the device model's earliest legal cycle, and the tracker unit testbench
     - ``cg_spacing_exact``
   * - The ACT after a claimed REFab or REFpb exactly tRFCab or tRFCpb of 1 after it, with a unit of its
       bank queued and the row bus free in that cycle
     - ``claim_refab_act_trfc1``, ``claim_refpb_act_trfc1``
     - ``cg_spacing_exact`` (tRFCab, tRFCpb)
   * - Masks for the command on the bus: bank state whatever the table, tFAW after four ACTs at tRRD_S 1,
       one issue per request of the refresh engine and the power unit, channel-wide commands on both buses
       together with different write recovery on the two pseudo-channels
     - ``timing_claim_activate``, ``timing_faw_fifth``, ``timing_single_issue``,
       ``timing_channel_wide_split``; the scheduler, tracker and power unit checkers in every test
     - ``cg_sch_issue`` (act_after_pre, read_last_entry, request_in_grant)
   * - Internal precharge of RDA and WRA at the first legal cycle
     - tracker unit testbench, ``insert_race``
     - ``cg_phy_col`` (RDA, WRA)
   * - Bank state rules, only PDX in power-down, only SRX in self-refresh
     - every test (device model)
     - ``cg_phy_row`` (PDE, PDX, SRE, SRX)
   * - MRS, PDE, PDX, SRE and SRX on both pseudo-channels in the same cycle, MRS with one address on both
     - every test (pair checker)
     - ``cg_phy_row`` (MRS, PDE, PDX, SRE, SRX)
   * - MR0 to MR7 in index order as the first commands after the device reset release and after SRX, each
       MRS with the value of its field in the active table
     - every test (device model), ``mrs_values``
     - ``cg_phy_row`` (MRS)
   * - Clock-change request only in device reset or from tCKESR after SRE, SRX only after a granted
       handshake since SRE and never while the request or the acknowledge is high, clock change only in
       device reset or self-refresh
     - every test (device model), ``switch_all_pairs``
     - ``cg_spacing_exact`` (tCKESR)
   * - Fields a row command does not use are zero
     - every test (device model), device-model self-test
     -

Device model
~~~~~~~~~~~~

Each device model keeps the open row and the time of the last command of every kind per bank, bank group
and pseudo-channel, and checks each command against every spacing of the timing rules in the cycles of the
active table. Both commands of a cycle are checked against the state before that cycle. The internal
precharge of an RDA or WRA is placed at the cycle that the timing rules give, and tRP and the bank state of
later commands count from there. SRE clears the spacing history, so after SRX only tXS binds, and tCKESR is
taken from the table in force at SRE.

The table with its MR0 to MR7 fields and the refresh configuration are taken at the grant of the
clock-change handshake, the edge after the acknowledge is first sampled high, and come into force at the
device reset release or at SRX. A table write after the grant is therefore checked only from the next
handshake. Every MRS must carry the value of its field in the table in force and leave row address
bits [14:12] zero. The testbench copies each APB write of an MR field into the table image
that the device models load, because the tests write these fields with plain APB accesses.

Self-refresh is entered only for a frequency switch, whose handshake runs even when the point stays the
same, so SRX is an error unless a handshake has been granted since SRE. In self-refresh an acknowledge whose
point differs from the requested one is not a grant and loads nothing. An SRX without a grant is reported,
and the model then takes the register image at SRX.

MRS, PDE, PDX, SRE and SRX apply to the whole channel. A pair checker (``phc_dev_pair_check``) sees the row
buses of both pseudo-channels and reports a cycle in which one of these commands is on one bus only, beside
another command, or, for MRS, with another address. It is silent during the device reset, where the device
models report every command.

The refresh requirement is checked per bank against the device's own interval of 3,900 ns, not against the
programmed tREFI. The demand of a bank is the time since its last REFab or REFpb, or since the device reset
release or SRX, with every clock period counted twice while ``phc_temp_hot`` is high. Self-refresh stops it
and refresh mode off disables it. The limit follows from the debt range of minus the pull-in bound to P:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Limit
   * - All-bank mode
     - (P + pull-in + 1) × 3,900 ns
   * - Per-bank mode
     - (P + pull-in + 31) × 3,900 / 16 ns, because a bank can be first in one round of 16 REFpb and last
       in the next
   * - Each rise of the flag in the window
     - two clock periods, the synchronizer delay, during which the engine still counts the cool interval
   * - Each fall of the flag in the window
     - the hot periods since the window start or the previous fall, at most (N − 1) >> 1 of the active
       table, because the count then runs on to the full interval

The forced close needs no term of its own, because the debt bound already places the claim, its forced
close and its REF inside the interval. The check does not compute the debt in cycles, so it cannot tell a
REF that was due by the debt from one that was merely early. The refresh checker bound into the refresh
engine checks the debt itself.

Refresh
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Rule
     - Tests
     - Cover points
   * - Interval N − 1, halved while hot, retention from nanoseconds
     - ``ref_rounding``, ``ref_temp_mid_window``, every test (device model)
     - ``cg_ref_temp``
   * - Debt between minus the pull-in bound and P
     - ``postpone_p1``, ``regs_pullin_gap``, ``cover_debt_at_bound``, debt-bound proofs (``make formal``,
       tasks debt_pb and debt_ab)
     - ``cg_ref_debt``
   * - Interval from device reset release and SRX, no claim or request until refresh starts, a tick to P
       dropped, debt below P when refresh starts
     - every test (initialization), ``switch_all_pairs``, ``cover_switch_pairs``, ``cover_debt_at_bound``,
       the debt-bound proofs and every other refresh task with the exit phase as a free input
       (``make formal``)
     - ``cg_ref_debt`` (P reached with P above one)
   * - Opportunistic refresh only when the target is idle, pull-in counted
     - ``refresh_counters_match``, ``regs_counters``, ``withheld_read_at_refpb``
     - ``cg_ref_command``
   * - Claim at max(P − 1, 1) or in continuous mode, REFWAIT, forced close, PRE or PREA then REF
     - ``ref_rowhit_hold``, ``ref_hot_max_wait``, ``insert_race``, progress proofs (``make formal``, tasks
       progress_pb and progress_ab)
     - ``cg_ref_command``, ``cg_ref_force``
   * - Forced PRE or PREA in the first cycle from the column stop that timing allows, and the REF after it
       in its first allowed cycle, per-bank with REFWAIT at reset, 0 and 1, and all-bank
     - ``ref_close_earliest`` (the column stop read from the force mask)
     - ``cg_ref_force``
   * - Row hits to a claimed bank for the whole REFWAIT, no column command after it, the forced PRE or
       PREA in the first cycle its timing allows
     - every test (claim checker), ``claim_refwait_hits``, ``claim_close_earliest``
     - ``cg_ref_force``
   * - Claimed REFpb within the longest claim and the debt within P while scheduler ACTs to other banks
       come closer together than tRRD_S, with tRRD_S above tRRD_L and above max(tRC, tRAS + tRP)
     - ``claim_refpb_rrd_s7_l2``, ``claim_refpb_rrd_s4_l1``, ``claim_refpb_rrd_s4_l2``,
       ``claim_refpb_rrd_s5_l2``, ``claim_refpb_rrd_s6_l3``, ``claim_refpb_rrd_s7_l1``,
       ``claim_refpb_one_bank_misses``
     - ``cg_ref_command`` (claimed)
   * - Single units to random rows of random banks with 24 outstanding, where every claim can close a row
       before its column command: starved all-bank claims and REFab bursts, every read answered within
       its limit and every written unit read back, with the tables at the progress constraints
     - ``refab_short_window_reads``, ``refab_short_window_reads_hot``, ``refab_short_window_writes``,
       ``refab_progress_edge_reads``, ``refpb_short_window_reads``,
       ``refpb_short_window_reads_continuous``, ``refpb_claimed_window_reads``
     - ``cg_ref_burst``
   * - Continuous mode with hysteresis
     - ``refresh_counters_match``
     - ``cg_ref_cont``
   * - Per-bank round, fixed and idle-first order, banks inside tRFCpb skipped
     - ``idle_first_trfcpb``, ``idle_first_order``, ``refresh_counters_match``
     - ``cg_ref_command``
   * - Mode off
     - ``perf_refresh_cost``, ``cover_pd_exits``
     -
   * - Debt bound and forced-close bound across a power-down hold
     - ``pd_hold_debt_bound`` (tPD at the largest value the debt-bound constraint allows),
       ``pd_point2_reset`` (power-down at point 2 with every other field at reset), ``pd_claim_point0``,
       ``pd_claim_point1``, ``pd_claim_point2``, ``pd_claim_point2_pullin1`` (claims raised in power-down)
     - ``cg_fpu_power`` (exit by debt)
   * - Counters REFAB, REFPB, FORCE, PULLIN, CONT and their clear
     - ``regs_counters``, ``refresh_counters_match``
     -
   * - Opportunistic REF withheld while its target has a queued request whose ACT waits (tRC, tFAW, tRRD
       or the other batch), the claim then served within the debt bound, idle candidates still refreshed
       in idle-first order, power-down and a switch drain reached from a withheld REF, P, pull-in and
       continuous thresholds at their limits
     - ``withheld_rc_fixed``, ``withheld_rc_idle_first``, ``withheld_faw_idle_first``,
       ``withheld_faw_reads_idle_first``, ``withheld_rrd_fixed``, ``withheld_batch_idle_first``,
       ``withheld_all_bank``,
       ``withheld_power_down``, ``withheld_switch_drain``, ``withheld_limits``
     -

The withheld tests judge the refresh engine from the ports alone. A bank counts as queued over a span
only if the port tracking shows a unit surely in its queue throughout, and a REF to such a bank must come
with the polled DEBT, plus the ticks that can fall between the poll and the REF, at the claim level or with
continuous mode possibly on. Each test counts the DEBT samples in which a REF was permitted, the debt was
below the claim level and the target was queued and closed, and fails if there are none.

``withheld_switch_drain`` starts each trial only after every write of its busy bank has taken its column
command, because the B response comes at posting and an idle port can still leave units in the write
queue. With at most two units of that bank in the block at the CTRL write, each a row miss, SRE must
follow the CTRL write within 3 × tRC + (P + 2) × tRFCpb + 200 cycles.

With the reset configuration no claim is raised during power-down, because the debt reaches one, which ends
power-down, long before the claim level of 7. The tests ``pd_claim_point0``, ``pd_claim_point1`` and
``pd_claim_point2`` set P to 2, so the claim level is one and the tick that takes the debt to one during an
idle power-down raises a claim, which ends it. Each runs three configurations at its point: per-bank with a
pull-in bound of 0, per-bank with a pull-in bound of 2 and continuous mode at ON 1 and OFF 0, and all-bank
with a pull-in bound of 0 and tPD at the largest value that the all-bank debt bound and progress constraint
allow (the progress constraint binds at point 2 only, with tPD 137). Each configuration is
loaded eight times with a new PD.IDLE, and each load is followed by traffic and an idle span of about four
power-down residencies. The flag is high in every other idle span, and PD.IDLE is then drawn just below the
time the debt takes to reach one, so that claims arrive within tPD of PDE. The testbench takes the claims from
the refresh checker's inputs and checks that PDX follows PDE by at least tPD and a claim by at most tPD, that
the REF follows PDX by at least tXP and the claim by at most the longest claim of the debt bound, that DEBT,
read in the cool idle spans, stays within its bounds, and that REFAB and REFPB rise with the device models'
counts. A configuration that raises no claim during power-down on one of the pseudo-channels fails, and so
does a test in which no claim arrives within tPD of PDE.

``pd_claim_point2_pullin1`` is ``pd_claim_point2`` with a pull-in bound of 1 in its all-bank configuration,
where no claim is expected within tPD of PDE. While every bank is closed, a REF is permitted at a debt of
zero and the target is idle, so each tick during the idle span is followed within a few cycles by an
opportunistic REFab. The pull-in leaves the idle condition standing, so PDE finds the debt at −1 and the
claim level of one is two ticks away, at least (tREFIab − 1) >> 1 cycles, which the all-bank debt-bound
constraint keeps above tPD. In place of a claim within tPD of PDE, the test requires a claim raised in a
power-down entered at a debt of −1, and checks that every such claim comes at least (tREFIab − 1) >> 1
cycles after PDE.

Claim checker
~~~~~~~~~~~~~

The claim checker (``dv/tb/phc_claim_check.svh``, part of the testbench top) checks the REFWAIT window and
the forced close of every refresh claim in every test. A claim cannot be seen at the ports, so the checker
takes the claim and force masks, the refresh grant, the power unit's hold and row command, and the queued
row hits from the inputs of the refresh and scheduler checkers. Everything it expects comes from the
device model of the pseudo-channel: REFWAIT of the table in force, the bank state, and the earliest cycle
of the close, which is the latest of tRAS, tRTP and WL + 2 + tWR of the bank (of every bank for PREA) and
of tMRD, tXP and tXS, with the device out of power-down and self-refresh.

The flags are read at the falling edge and kept for one cycle, so that they meet on the bus the commands
picked with them. A refresh grant that does not meet its own command there fails, which keeps this
alignment checked. A claim starts in cycle S, the first in which the claim mask shows its bank (every bank
in all-bank mode), and its REFWAIT is over at S + REFWAIT.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Rule
     - Fails when
   * - Row hits for the whole REFWAIT
     - Before S + REFWAIT, with the bank open, the force mask shows the bank or a refresh PRE or PREA to it
       is granted.
   * - Column commands stop
     - A column command to the bank issues at or after S + REFWAIT while the claim is held.
   * - Earliest close
     - The bank is open at S + REFWAIT and a cycle from then on in which its PRE (PREA in all-bank mode)
       is legal passes without one, except a cycle in which the power unit holds the schedulers or issues
       a row command. A close before that cycle fails as well. After an ACT to the bank (any bank in
       all-bank mode) in S − 1, the engine can learn that the bank is open only with the flags of S + 1,
       so a legal cycle before S + 2 may pass without the close (Interface specification, Opportunistic
       refresh and claims).
   * - Claim mask
     - A per-bank claim shows more than one bank, or an all-bank claim not every bank.
   * - Burst spacing
     - A further REFab of an all-bank claim follows the REFab before it by other than tRFCab, with tRFCab
       of two or more and no hold or row command of the power unit in between.

Any PRE or PREA that closes the bank counts as its close. The checker counts, per pseudo-channel, the
claims, the claims with a row hit to an open claimed bank queued in the last REFWAIT cycle, the closes
whose timing was met at S + REFWAIT, those whose timing was not yet met, and the legal cycles lost to the
power unit. The directed tests take these counts as their stimulus checks:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus
   * - ``claim_refwait_hits``
     - Points 1, 2 and 0, each in per-bank and all-bank mode, P of 1 and a pull-in bound of 0, so that
       every tick raises a claim. Row-hit streams of six units run to one row of banks 0 and 1 of every
       group on both pseudo-channels, for 48 per-bank or 6 all-bank intervals. Each point and mode runs
       the reset REFWAIT with read streams (fixed order in per-bank mode), and REFWAIT of 1 or the
       largest the debt bound allows with bank 1 of every group written (idle-first order). A phase
       fails if no claim had row hits queued in its last REFWAIT cycle.
   * - ``claim_close_earliest``
     - Points 2, 0 and 1 in both modes with the reset REFWAIT, once with read streams (idle-first order
       in per-bank mode), which leave the close's timing met when REFWAIT is over, and once with bank 1
       of every group written (fixed order), which leaves it waiting for write recovery. In all-bank mode
       a claim can still end in a read batch with bank 1 written, so a third run writes every stream and
       keeps row-hit writes going to the end of REFWAIT. A point and mode fails if it reached no close of
       either kind.

The gate-level build leaves the checker out, as it does the bound checkers.

The refresh-cut tests (``refab_*`` and ``refpb_*`` above) run at point 0 with P of 2, so that every tick
raises a claim, and with a tRCDRD or tRCDWR that a claim can cut. Each table meets every register
constraint, the progress constraint of its mode at or near its edge. A read must be answered within

  48 + SCH_AGE.CAP + (a + 1) × (W + 2 × C) + n × C cycles,

where a is the number of reads of its pseudo-channel accepted before it and not yet answered, n the
number of REFs on that pseudo-channel from the acceptance of the oldest of them to the answer, W the read
bound past the age cap without its claims (Interface specification, Wait bound), and C the claim term plus
the reopening of a row, max(tRP, tRC) + max(tRRD_L, tFAW) + max(tRCDRD, tRCDWR). Where the test writes,
W counts each of 32 writes that the read can wait on as a row miss of each kind with both turnarounds and
both column spacings, which covers the specification's terms for them. The read waits for its
age to reach the cap, then at most once for each read ahead of it as the oldest of its queue, then for
itself. The 48 cycles cover the front end and the return path, which the specification does not time, at
one cycle per outstanding unit. Every all-bank test must see at least one further REFab of a burst. A hang
is caught by the testbench watchdog, which fails a test after 20,000 cycles without AXI progress.

The tests ``claim_refpb_rrd_*``, ``claim_refpb_one_bank_misses``, ``claim_refab_act_trfc1`` and
``claim_refpb_act_trfc1`` also measure every claim from its first cycle in the claim mask to the REF that
ends it, and fail a claim that runs longer than the longest claim of the debt-bound constraints,
max(REFWAIT + max(tRAS, tRTP, WL + 2 + tWR), E) + max(tRP, 2) + 1 plus tRFCab in all-bank mode or
max(tRREFD, tRRD_S) in per-bank mode. The first two groups run at point 2 with tREFIpb 40, which the
per-bank debt bound allows with tRRD_S 7 (37 or more) and which keeps a round of 16 REFpb within the
device's retention limit at 10 ns a cycle (Device model). tREFIpb 60 would not. Their tXS is shortened to
keep the refresh start constraint.

Frequency switch and power states
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Rule
     - Tests
     - Cover points
   * - Switch sequence, every pair of points, same-point reload
     - ``switch_all_pairs``, ``cover_switch_pairs``, ``switch_new_table``
     - ``cg_fpu_switch``
   * - Drain with refresh running, debt paid before PREA and SRE, no tick from the completing cycle
     - ``switch_with_debt``, ``cover_switch_pairs``, ``drain_debt_in_self_refresh``, ``drain_tick_*``
     - ``cg_fpu_switch`` (owed), ``cg_drain_tick``
   * - Port frozen between units, partial bursts kept, R and B flowing
     - ``switch_long_burst``, ``switch_copy_engine``
     - ``cg_fe_limit`` (freeze bins)
   * - START refused during initialization, during a switch, and with target 3
     - ``switch_busy_error``, ``regs_pslverr``, ``smoke``
     -
   * - Idle power-down entry, abandoned entry, exit causes, tPD and tXP
     - ``pd_late_request``, ``pd_late_request_w``, ``pd_after_access``, ``cover_pd_exits``
     - ``cg_fpu_power``, ``cg_spacing_exact`` (tPD, tXP)
   * - Temperature flag changes inside self-refresh and power-down
     - ``temp_in_sr_pd``
     - ``cg_ref_temp``

Scheduler and read return path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Rule
     - Tests
     - Cover points
   * - Batch switch at the watermarks, the age cap of either queue, no progress and a linked read
     - ``write_flood_read``, ``write_starve_turnaround``, ``write_b_readback_minbatch``, ``rand_mixed``
     - ``cg_sch_batch``
   * - RAW and WAW links, a linked entry waits for its write
     - ``write_b_readback``, ``insert_race``
     - ``cg_sch_issue``
   * - Promoted head takes its column or its PRE past younger hits
     - ``promoted_miss``, ``promoted_read_write_stream``
     - ``cg_sch_issue``
   * - Promoted PRE waits for the other queue's older hits, also in the cycle after the head ahead of it
       issues
     - ``promoted_read_older_write_hit``, ``promoted_write_older_read_hit``
     -
   * - Each queue's per-bank summary of row hits that entered before the other queue's head equals the
       one formed from the checker's own record of inserts, column commands, rows and bank state. It is
       checked in every cycle except the one after the head entered its queue. A unit counts until its
       column command is on the bus, and against a head that has waited 4,096 cycles no unit counts.
     - ``a_rd_older_hit_summary`` and ``a_wr_older_hit_summary`` of the scheduler checker in every test
     -
   * - Wait of a promoted unit behind older units of the other queue to its bank that are row misses
     - ``promoted_write_behind_read_misses``, ``promoted_read_behind_write_misses``
     -
   * - Wait of a promoted unit within the wait bound with every column command spaced by tCCD_L 255 in
       one bank group at MIN_BATCH 63, and in random traffic with tCCD_L or tCCD_S at 255, a long
       REFWAIT and idle power-down
     - ``promoted_wait_one_group_ccd_l``, ``promoted_wait_random_ccd_l_per_bank``,
       ``promoted_wait_random_ccd_s_all_bank``
     -
   * - With tCCD_S above tCCD_L, once a promoted unit's row is open no younger unit of its queue takes a
       column command to another bank group, so a promoted read or write behind a row-hit stream of another
       bank group issues within the wait bound while the stream goes on (tCCD_L 2, tCCD_S 8 to 35 and 255,
       both pseudo-channels)
     - ``promoted_read_behind_other_group_stream``, ``promoted_write_behind_other_group_stream``,
       ``promoted_read_behind_other_group_stream_ccd_s_sweep``,
       ``promoted_write_behind_other_group_stream_ccd_s_sweep``, ``promoted_read_ccd_s_group_stream``, and
       ``a_rd_promoted_group_bar`` and ``a_wr_promoted_group_bar`` of the scheduler checker in every test
     -
   * - With tRRD_S above tRRD_L, while a promoted unit of the current batch's queue finds its bank closed
       no ACT goes to another bank group, so a promoted read or write to a closed bank behind a stream of
       row misses of another bank group takes its ACT and column command within the wait bound while the
       stream goes on (tRRD_L 4 with tRRD_S 23 or 26, then tRRD_L 2 to 4 with tRRD_S from tRRD_L + 4 to 40,
       both pseudo-channels)
     - ``promoted_read_rrd_s_group_stream``, ``promoted_write_rrd_s_group_stream``, and ``a_read_wait`` and
       ``a_write_wait`` in every test
     -
   * - Read and write waits past the age cap within the wait bound under all-bank refresh in continuous
       mode at tREFIab 32 and tRFCab 1
     - ``claim_wait_bound_continuous``, the scheduler checker in every test
     -
   * - Insert in the cycle of an RDA, ACT or PRE to its bank
     - ``insert_race``
     -
   * - RREADY held low: queued reads still issue, the issued-read FIFO takes 32 reads for RL + 3 cycles
       each, and writes keep their wait bound and get B
     - ``rready_low_writes``, ``rready_low_promoted_allbank``, ``rready_low_promoted_perbank``
     - ``cg_rrp_event`` (issued-read FIFO full), ``cg_axi_stall`` (R long stall)
   * - Per-ID return order, one beat per cycle, orphan beats dropped
     - ``single_id_stream``, ``regs_w1c``
     - ``cg_rrp_event``
   * - Bandwidth and latency targets
     - ``perf_seq_read``, ``perf_rand_read``, ``perf_refresh_cost``, ``perf_latency``
     -

Register file
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Rule
     - Tests
     - Cover points
   * - Reset values, access types, byte strobes, unmapped offsets with PSLVERR
     - ``regs_reset_values``, ``regs_access``, ``regs_pslverr``
     -
   * - Reset values within their legal ranges and every register constraint, in every refresh mode with
       PD.EN and CONT_EN set or clear
     - ``scripts/check_reset_values.py`` (``make selftest``, part of ``make test``)
     -
   * - ERR set and W1C, an event in the clearing cycle kept
     - ``regs_w1c``
     - ``cg_rrp_event`` (orphan)
   * - START with and without the POINT lane, POINT written during a switch
     - ``switch_busy_error``
     - ``cg_fpu_switch``
   * - STATUS, DEBT and the refresh counters against the device models, counter clear
     - ``regs_counters``, ``refresh_counters_match``, ``switch_with_debt``
     - ``cg_ref_debt``
   * - Tables and configuration taken at a configuration load only, mode registers written after it
     - ``switch_new_table``, ``mrs_values``, ``mode_change_pullin``
     - ``cg_fpu_switch``
   * - Register header against the hardware
     - ``regs_header``
     -

Limits
------

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Limit
     - Tests
     - Cover points
   * - Read queue (64) and write queue (32) full
     - ``full_queues``, ``write_flood_read``
     - ``cg_sch_issue.cp_event.read_queue_full``, ``write_queue_full``
   * - Reorder buffer full, so the front end stalls
     - ``full_queues``, ``switch_long_burst``
     - ``cg_fe_limit.cp_limit.rob_full_pc0``, ``rob_full_pc1``
   * - Write data buffer full, so W is held
     - ``full_queues``
     - ``cg_fe_limit.cp_limit.wdb_full_pc0``, ``wdb_full_pc1``
   * - Issued-read FIFO full, so the scheduler holds reads
     - ``cover_irf_full`` (RL of 63)
     - ``cg_rrp_event.cp_kind.irf_full_pc0``, ``irf_full_pc1``
   * - RREADY held low, BREADY held low
     - ``full_queues``, ``switch_long_burst``
     - ``cg_axi_stall`` (R and B long stalls), ``cg_rrp_event.cp_kind.output_full_rready_low``
   * - 16 write bursts awaiting B, AR and AW FIFOs full
     - ``full_queues``
     - ``cg_fe_limit``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Case
     - Tests
     - Cover points
   * - A row-hit stream holding a bank that refresh needs
     - ``ref_rowhit_hold``, ``insert_race``, ``claim_refwait_hits``, ``claim_close_earliest``
     - ``cg_ref_force``, ``cg_ref_command`` (claimed)
   * - A frequency switch with refresh debt outstanding
     - ``switch_with_debt``, ``cover_switch_pairs``
     - ``cg_fpu_switch`` (owed, every pair)
   * - The temperature flag rising mid-window
     - ``ref_temp_mid_window``, ``rand_mixed``, ``timing_boundary``
     - ``cg_ref_temp``
   * - A write-to-read turnaround into a bank just refreshed
     - ``wtr_after_refresh``
     - ``cg_spacing_exact`` (tRFCpb, WL + 2 + tWTR)
   * - Reset during self-refresh exit
     - ``reset_in_srx``, ``cover_reset_states``
     - ``cg_fpu_reset.cp_state.srx``

Design review cases
-------------------

Each case of the design review is covered by the tests and runs named there. The cover points that show
the case happened are listed here.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Case
     - Tests
     - Cover points
   * - 1
     - ``pd_late_request``, ``pd_late_request_w``
     - ``cg_fpu_power`` (entry abandoned, exit by a valid)
   * - 2
     - ``pd_after_access``
     - ``cg_spacing_exact`` (WL + 2 + tWR). The RL + 2 bin is excluded.
   * - 3
     - ``write_b_readback``, ``write_b_readback_minbatch``
     - ``cg_sch_batch`` (linked read), ``cg_sch_issue`` (RAW link)
   * - 4
     - ``write_flood_read``
     - ``cg_sch_batch`` (read age cap)
   * - 5
     - ``promoted_miss``, ``promoted_read_write_stream``
     - ``cg_sch_issue`` (promoted PRE and column)
   * - 6
     - ``insert_race``
     - ``cg_phy_col`` (RDA)
   * - 7
     - ``switch_long_burst``
     - ``cg_fe_limit`` (freeze inside a burst)
   * - 8
     - ``postpone_p1``, ``make formal``
     - ``cg_ref_debt`` (P of one)
   * - 9
     - ``reset_at_point1``, ``reset_at_point2``, ``reset_in_srx``, ``reset_in_handshake``
     - ``cg_fpu_reset``
   * - 10
     - ``perf_latency``
     -
   * - 11
     - ``ref_hot_max_wait``, ``make formal``
     - ``cg_ref_temp``, ``cg_ref_force``
   * - 12
     - ``make synth``
     -
   * - R1
     - ``ref_rounding``
     -
   * - R2
     - ``switch_copy_engine``
     - ``cg_fpu_switch``
   * - R3
     - ``reset_in_handshake``
     - ``cg_fpu_reset.cp_state.sr_clock``
   * - R4
     - ``write_starve_turnaround``
     - ``cg_sch_batch``
   * - R5
     - ``mode_change_pullin``
     - ``cg_ref_debt`` (pull-in at its bound)
   * - R6
     - ``idle_first_trfcpb``
     - ``cg_ref_command`` (idle-first)
   * - D1
     - ``promoted_read_write_stream``
     - ``cg_sch_issue``
   * - D2
     - ``timing_boundary``
     - ``cg_spacing_exact`` (tRAS)
   * - D3
     - tracker unit testbench
     - ``cg_phy_col`` (RDA, WRA)
   * - D4
     - ``idle_first_trfcpb``, ``timing_boundary``
     - ``cg_spacing_exact`` (tRFCpb)
   * - D5
     - ``timing_boundary``, ``make formal``
     - ``cg_spacing_exact`` (tRRD_S, tRREFD)
   * - D6
     - ``age_wrap``
     - ``cg_sch_issue``
   * - D7
     - every top-level test, through the scheduler checker
     -
   * - D8
     - ``pd_hold_debt_bound``
     - ``cg_fpu_power`` (exit by debt)
   * - D15
     - ``rready_low_writes``, ``rready_low_promoted_allbank``, ``rready_low_promoted_perbank``,
       ``cover_irf_full``
     - ``cg_rrp_event.cp_kind.irf_full_pc0``, ``irf_full_pc1``
   * - D16
     - ``promoted_read_older_write_hit``, ``promoted_write_older_read_hit``
     -
   * - D17
     - ``withheld_read_at_refpb``
     -

Known weaknesses
----------------

The refresh proofs hold at small sizes only (REFWAIT up to 3, tRFCab up to 7, tREFI up to 60 cycles and tRRD_S
up to 3). They leave out the power unit's hold. The power-down term of the debt-bound constraints is checked
in simulation only, by ``pd_hold_debt_bound``, ``pd_claim_point0`` to ``pd_claim_point2`` and the refresh
checker. The debt bound, no claim or request during the exit phase after device reset release and SRX, and
forced-close progress are proved with that phase (``phc_fpu_ref_exit``) as a free input that follows the power
unit's sequence. The proofs assume that sequence, and only the refresh checker asserts it, in simulation
(Refresh engine, Meeting the debt bound). The length of the phase is left free, so the refresh start
constraint is not used and the first refresh gap after SRX is checked only by the device model. The proofs
hold ``phc_fpu_ref_freeze`` low, so the stopped cycle of a switch drain is checked in simulation only.

The switch drain tests (``dv/tests_drain.list``) sweep the switch request across the refresh tick grid. A tick
cannot be seen at the ports, so ``cg_drain_tick`` takes it from each refresh engine's interval count and
period as its checker and cover group see them. It counts the ticks due in the two cycles of the held drain
condition and in the stopped cycle, and the 21 runs of the list place 58 ticks in stopped cycles and 82 in
held cycles, counted per pseudo-channel. That a tick in the stopped cycle is not counted is still checked only
by the refresh checker's ``a_freeze_no_tick``.

The wait bound past the age cap (Interface specification, Wait bound) is derived by reasoning and asserted
by the scheduler checker in every test, but it is not proved. Every column command it counts is allowed a
row miss and the longer of tCCD_L and tCCD_S, and every older unit of the other queue to the unit's bank
counts as a row miss with both turnarounds. In the age, starvation and scheduler lists the longest wait is
15,823 cycles, 0.42 of its bound (``promoted_wait_one_group_ccd_l``), and the least slack is 291 cycles
(``promoted_read_bg_stream``). The starvation tests keep their own limit (``starve_bound``), an earlier
form of the bound without the column spacing of each counted column command and with the units of the other
queue at the column-command rate. They meet it, and the checker asserts the stated bound in the same runs.

The refresh proofs' harness takes a claimed bank as closed from the cycle the tracker shows it closed.
After an RDA or WRA the bank's internal precharge is still pending then, so its REF comes later than the
harness allows, and the proofs do not cover a claim whose last hit auto-precharges. Such claims are checked
only in simulation, by the claim checker and the debt checks.

The device reset hold has no upper limit in the specification, so the device model checks only the earliest
release (Initialization hold).

The device model checks the refresh requirement in nanoseconds and not the debt in cycles, so a REF issued
later than the debt requires but inside the device's interval passes it (Device model). Only the refresh
checker and the debt-bound proofs check the debt itself.

During the device reset the device model takes the table at every acknowledge, whatever its point, and
counts the hold from the last completed handshake. The initialization always requests point 0, so a release
after an acknowledge for another point is not reported by the model itself.

Claims do not reach the ports, so the claim checker takes the start of a claim from the refresh engine's
claim mask and the queued row hits from the scheduler's queues. A claim raised later than the debt calls
for is bounded only by the refresh checker and the debt-bound proofs. For PREA the checker's earliest cycle
also waits for a bank whose internal precharge is still pending, as the tRAS, tRTP and write recovery rules
of every bank require, while the device model checks PREA against the open banks only.

The device model does not report an MRS outside the mode-register writes after the release and SRX. The
device-model self-test drives one pseudo-channel
and a copy of its channel-wide commands on the other, so the pair checker sees no independent second bus
there.
