# Installed tool commands; every other file reaches them through these names.
SIM   ?= poppy sim
SYNTH ?= gatesyn
PNR   ?= laypnr
EQUIV ?= eqcheck

# Simulation: one test run, a random start state for one module, the mark of a
# build error, and the threads that one run simulates and builds with.
SIM_RUN          = $(SIM) -f @LIST@ --top @TOP@ --timescale 1ns/1ps --seed @SEED@
SIM_RANDOM_START = --two-state=random:@SEED@ --two-state-module @MODULE@
SIM_BUILD_ERROR  = :[0-9]+: error:
SIM_THREADS      = --threads @THREADS@ --build-threads @THREADS@

# Structural check: no latch, combinational loop, undriven or multiply driven net.
ELAB_CHECK ?= $(SYNTH) lint --rules chip --no-latches --top bv_vpu
ELAB_MACROS = --ours syn/asap7_macros.v --empty-blackboxes

# Full-size synthesis at the slow corner.
SYNTH_SCRIPT = $(SYNTH) tools/synth.tcl

# Layout of one unit: the stock flow with laypnr in place of OpenROAD, on the
# netlist of the synthesis above, then the equivalence check of its result.
PNR_CORES ?= 4
PNR_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v $(PNR)) \
             NUM_CORES=$(PNR_CORES) POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align_clocks.tcl \
             POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_routed_hold.tcl \
             DETAILED_ROUTE_ARGS="$(PNR_ROUTE_ARGS)"
# The router may slide wires off the tracks and move tracks to the pins, which
# the register-file macros' one-edge pins need to route clean.
PNR_ROUTE_ARGS = -spread_off_track -droute_end_iter 64 -verbose 1 -drc_report_iter_step 5
PNR_EQUIV  = bash tools/equiv_unit.sh

# Gate-level run of a synthesized netlist: the kit's cell models, timing
# checks and paths off, every net unknown at the start.
NETLIST_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NETLIST_SIM   = $(SIM) -nospecify --timescale 1ns/1ps --seed 1 --threads $(NETLIST_THREADS)
NETLIST_THREADS ?= 4

export SIM_RUN SIM_RANDOM_START SIM_BUILD_ERROR SIM_THREADS ELAB_CHECK

# Verilator build and run of one test, kept beside the simulator so that
# coverage can be measured from the same testbench.
VERILATOR_RUN = bash $(CURDIR)/dv/scripts/verilator_run.sh @LIST@ @TOP@ @SEED@

export VERILATOR_RUN
