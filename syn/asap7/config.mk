# the top module of the run, phc_top for synthesis of the whole block
PHC_UNIT ?= phc_top

export DESIGN_NAME = $(PHC_UNIT)
export DESIGN_NICKNAME = $(PHC_UNIT)
export PLATFORM = asap7

export VERILOG_FILES = $(PHC_FILES)
export VERILOG_INCLUDE_DIRS = $(PHC_ROOT)/rtl/include
export SDC_FILE = $(PHC_ROOT)/syn/asap7/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
# slang's parser would otherwise start a thread for every core of the machine
export SYNTH_SLANG_ARGS = --threads $(NUM_CORES)
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# the units have wide buses on a small die, so pins go on every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# hold is repaired with margin because routed parasitics at the fast corner eat a few picoseconds
export HOLD_SLACK_MARGIN = 10
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PHC_ROOT)/syn/asap7/cts_repair.tcl
export PHC_HOLD_BUFFER_PERCENT = 60
# the repair after global routing sees the same extra hold margin at the outputs as the one above
export PRE_GLOBAL_ROUTE_TCL = $(PHC_ROOT)/syn/asap7/output_hold_raise.tcl
export POST_GLOBAL_ROUTE_TCL = $(PHC_ROOT)/syn/asap7/output_hold_restore.tcl

ifeq ($(PHC_UNIT),phc_top)
export SYNTH_HIERARCHICAL = 1
else
# per-corner slack, read by scripts/pnr_report.py
export POST_FINAL_REPORT_TCL = $(PHC_ROOT)/syn/asap7/corners.tcl
endif

# the write-data and reorder buffers are fakeregfile_64x64 macros, at the end of a long clock tree
ifneq ($(filter phc_fe phc_rrp,$(PHC_UNIT)),)
export CORE_UTILIZATION = 30
export PHC_HOLD_BUFFER_PERCENT = 100
# one leaf buffer per macro, because a shared leaf wire detours around macros and routes far slower than estimated
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 4 \
  -macro_clustering_max_diameter 2
endif

# The macro placer faced pin edges of the write data buffer to the backs of other macros 4 um away, and
# global routing overflowed there at 30% and at 25% utilization. The macros are placed by hand in facing
# pairs, with room for cells and ports between the array and the side edges.
ifeq ($(PHC_UNIT),phc_fe)
export MACRO_PLACEMENT_TCL = $(PHC_ROOT)/syn/asap7/fe_macros.tcl
export CORE_UTILIZATION :=
export DIE_AREA = 0 0 190 146
export CORE_AREA = 1.08 1.08 188.92 144.92
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# the macro placer left pin edges 4 um from the next macro, so the macros are placed by hand, ports off their edges
ifeq ($(PHC_UNIT),phc_rrp)
export MACRO_PLACEMENT_TCL = $(PHC_ROOT)/syn/asap7/rrp_macros.tcl
# The 1,100 ports go on the top and bottom edges only, four tracks apart, which fills 62% of their slots.
# Detailed routing keeps the routing grid of every worker of a batch until the batch ends, so its memory
# grows with the die area, and a 210 um by 152 um die ran out of the machine's memory a quarter into the
# first pass. The die is only as large as the macro columns, their channels and the ports need.
export CORE_UTILIZATION :=
export DIE_AREA = 0 0 170 124
export CORE_AREA = 1.08 1.08 168.92 122.92
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks -exclude left:* -exclude right:*
endif

# Every table and configuration bit of the register file and the power unit leaves through an output flop
# that must hold it 275 ps past the edge at the fast corner, so hold repair adds about three delay cells per
# bit. The buffer limit and the die make room for them.
ifneq ($(filter phc_regs phc_fpu,$(PHC_UNIT)),)
export CORE_UTILIZATION = 30
export PHC_HOLD_BUFFER_PERCENT = 100
endif

# two router spacing violations in the tracker's runs sat between the clock pin and pins on the next track,
# and its ports fill a small part of its edges
ifeq ($(PHC_UNIT),phc_btt)
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
# The tracker's outputs have 350 ps at the slow corner, which the clock tree (172 ps), the flop with
# asynchronous reset and its output inverter (143 ps) and a port buffer (41 ps) exceeded, so the outputs
# drive their ports from the inverter, sized for the port load.
export BUFFER_PORTS_ARGS = -inputs
endif

# A queue is laid out as a block for the scheduler. On M2 to M5 the read queue's global routing did not
# converge at 35% utilization, so the queues route on every signal layer and the scheduler reaches their
# supply from M8.
ifneq ($(filter phc_sch_rq phc_sch_wq,$(PHC_UNIT)),)
export PDN_TCL = $(PHC_ROOT)/syn/asap7/queue_pdn.tcl
export CORE_UTILIZATION = 35
endif

# At 35% the read queue's die (147.6 um) made detailed routing outgrow the machine's memory. At 45% the
# current pick's global routing kept about 5,000 overflows, where the pins were bunched on every track, so
# the read queue is laid out at 40% with its pins two tracks apart.
ifeq ($(PHC_UNIT),phc_sch_rq)
export CORE_UTILIZATION = 40
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# At 35% the write queue's ACT pick missed setup by 35 ps after routing, most of it in the route that
# gathers the row of the picked entry, so the die is made smaller.
ifeq ($(PHC_UNIT),phc_sch_wq)
export CORE_UTILIZATION = 40
endif

# The queues are hard macros from their own runs (PHC_QUEUE_DIR). Their abstracts block M1 to M7 over
# their whole area, so the scheduler's signals route beside them and its M8 stripes reach their M7 supply
# pins. The die holds both queues side by side with 6 um at the outer edges, 16 um between them and 16 um
# channels above and below for the scheduler's cells, so it is computed from the sizes in their abstracts.
# Global routing overflowed where the ports, the cells and the read queue's top pins meet beside the gap,
# with 10 um channels and also with 16 um channels while a port sat on every track. With 16 um channels
# and the ports two tracks apart it routed without overflow.
ifeq ($(PHC_UNIT),phc_sch)
export PDN_TCL = $(PHC_ROOT)/syn/asap7/sch_pdn.tcl
export MACRO_PLACEMENT_TCL = $(PHC_ROOT)/syn/asap7/sch_macros.tcl
export MAX_ROUTING_LAYER = M7
export CORE_UTILIZATION :=
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
PHC_QUEUES = $(foreach q,phc_sch_rq phc_sch_wq,$(PHC_QUEUE_DIR)/$(q)/results/asap7/$(q)/base/$(q))
# the layout runs name the queue runs' folder, and synthesis with the queues as modules needs no die
ifneq ($(PHC_QUEUE_DIR),)
PHC_SCH_DIE := $(shell awk 'FNR == 1 {files++} $$1 == "SIZE" && !(FILENAME in size) {size[FILENAME]; \
  width += $$2; if ($$4 > height) height = $$4} END {if (files == 2 && length(size) == 2) \
  printf "%.1f %.1f", width + 28 + 2.16 + 0.05, height + 32 + 2.16 + 0.05}' \
  $(addsuffix .lef,$(PHC_QUEUES)) 2>&1)
ifneq ($(words $(PHC_SCH_DIE)),2)
$(error the scheduler's die needs the abstracts of both queues in $(PHC_QUEUE_DIR))
endif
export DIE_AREA = 0 0 $(PHC_SCH_DIE)
export CORE_AREA = 1.08 1.08 $(shell awk -v x=$(word 1,$(PHC_SCH_DIE)) -v y=$(word 2,$(PHC_SCH_DIE)) \
  'BEGIN {printf "%.2f %.2f", x - 1.08, y - 1.08}')
endif
export ADDITIONAL_LEFS += $(addsuffix .lef,$(PHC_QUEUES))
export ADDITIONAL_LIBS += $(addsuffix _WC.lib,$(PHC_QUEUES))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib $(addsuffix _BC.lib,$(PHC_QUEUES))
export ADDITIONAL_GDS = $(foreach q,phc_sch_rq phc_sch_wq,$(PHC_QUEUE_DIR)/$(q)/results/asap7/$(q)/base/6_final.gds)
endif
