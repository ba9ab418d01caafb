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
| 64 reads and 32 writes in flight per pseudo-channel, per-ID read order, B in AW order | built, tested at the top level |
| Address mapping in two modes with a programmable XOR bank hash | built |
| First-ready oldest-first scheduling, age cap, read/write batching, bank-group interleave | built |
| Bank and timing tracker for every timing parameter of the active table | built, unit testbench |
| All-bank and per-bank refresh, postpone and pull-in, forced close, continuous mode, temperature halving | built, proved in SymbiYosys |
| Three frequency points, frequency switch through self-refresh, idle power-down | built |
| APB register file and register header (`sw/phc_regs.h`) | built |

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `.f` file lists, `rtl/phc_top.f` for the whole design |
| `dv/` | testbench (`dv/tb`), bound checkers (`dv/checkers`), tracker unit testbench (`dv/unit/btt`), test list |
| `formal/` | SymbiYosys proofs of the refresh engine |
| `model/` | Murphi models of the ordering contract and of the scheduler and return pipeline |
| `syn/` | ASAP7 synthesis configuration, constraints and the RAM wrapper on `fakeregfile_64x64` |
| `doc/` | specification (`doc/interface.rst`), unit notes, design review, model notes |
| `sw/` | register header |

## Build and test

The test command is `make ci`, which runs `make lint`, `make elab` and `make test`. Other targets are
`make formal`, `make model` (needs the Debian package rumur), `make mutants` and `make synth` (needs the
OpenROAD flow in `$FLOW_HOME`). Verilator 5.052, slang, Yosys with `read_slang` and SymbiYosys are used.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|

## Known issues

