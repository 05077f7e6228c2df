# Brugge-VPU build, lint and test targets.
include tools/tools.mk

export BV_ROOT := $(CURDIR)
TESTS ?=
export TESTS
UNITS ?=

.PHONY: all lint test test_seconds elab model synth synth_unit pnr pnr_units netlist_reset netlist_test mutants formal coverage clean

all: lint test elab

lint:
	bash syn/lint.sh

test:
	SIM="$(SIM)" bash dv/run_tests.sh

# The Verilator builds of the selected tests start beside the test programs,
# because they are the longest steps. A build that fails is built again and
# reported by its test.
VERILATOR_BUILDS = $(sort $(shell awk -v tests=" $(strip $(TESTS)) " \
	'!/^\#/ && / build=verilator/ && (tests == "  " || index(tests, " " $$1 " ")) { print $$2 ":" $$3 }' dv/*/tests.txt))

.PHONY: verilator_builds

verilator_builds:
	-@for build in $(VERILATOR_BUILDS); do \
	  bash dv/scripts/verilator_run.sh $(CURDIR)/$${build%%:*} $${build##*:} > /dev/null; \
	done

test: verilator_builds

# Seconds of every listed test in the last run, from which the runner starts the longest first.
test_seconds:
	awk '!/^#/ && NF { file = "build/test/" $$1 "/seconds"; if ((getline seconds < file) > 0) print $$1, seconds; close(file) }' \
		dv/*/tests.txt > dv/test_seconds.txt

elab:
	mkdir -p build/elab
	$(ELAB_CHECK) -f rtl/bv_vpu.f > build/elab/behavioural.log 2>&1 || (cat build/elab/behavioural.log; exit 1)
	$(ELAB_CHECK) $(ELAB_MACROS) -f rtl/bv_vpu_asap7.f > build/elab/macros.log 2>&1 || (cat build/elab/macros.log; exit 1)
	@echo "elab: both builds read with no latch, loop, undriven or multiply driven net"

synth:
	mkdir -p build/synth
	$(SYNTH_SCRIPT) build/synth syn/bv_vpu.sdc rtl/bv_vpu.f > build/synth/synth.log 2>&1 || (tail -40 build/synth/synth.log; exit 1)
	python3 syn/synth_summary.py build/synth

# One unit synthesized alone with the same constraints: make synth_unit UNIT=bv_store
synth_unit:
	@test -n "$(UNIT)" || (echo "synth_unit: set UNIT to a module name"; exit 1)
	mkdir -p build/synth_$(UNIT)
	$(SYNTH_SCRIPT) build/synth_$(UNIT) syn/bv_vpu.sdc rtl/bv_vpu.f $(UNIT) > build/synth_$(UNIT)/synth.log 2>&1 || (tail -40 build/synth_$(UNIT)/synth.log; exit 1)
	python3 syn/synth_summary.py build/synth_$(UNIT) $(UNIT)

# Layout of one unit, its sign-off figures and the equivalence of its routed
# netlist with the RTL: make pnr UNIT=bv_tlb. make pnr_units lays out PNR_UNITS.
PNR_UNITS ?= bv_lane bv_lane_seq bv_dispatch bv_sched bv_perm bv_load bv_store bv_tlb bv_axi
pnr:
	@test -n "$(UNIT)" || (echo "pnr: set UNIT to a module name, or run make pnr_units"; exit 1)
	rm -rf build/pnr/$(UNIT)
	mkdir -p build/pnr/$(UNIT)/synth
	$(SYNTH_SCRIPT) build/pnr/$(UNIT)/synth syn/pnr/bv_unit.sdc rtl/bv_vpu.f $(UNIT) > build/pnr/$(UNIT)/synth/synth.log 2>&1 || (tail -40 build/pnr/$(UNIT)/synth/synth.log; exit 1)
	@status=0; \
	(cd build/pnr/$(UNIT) && $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk UNIT=$(UNIT) > flow.log 2>&1) || \
	  { tail -20 build/pnr/$(UNIT)/flow.log; status=1; }; \
	python3 syn/pnr_summary.py build/pnr/$(UNIT) $(UNIT) || status=1; \
	test $$status = 0
	$(PNR_EQUIV) $(UNIT) build/pnr/$(UNIT)

# The synthesized netlist of the whole design (from make synth) started from
# unknown state and reset with idle inputs.
netlist_reset:
	@test -f build/synth/bv_vpu.v || (echo "netlist_reset: no netlist, run make synth first"; exit 1)
	mkdir -p build/netlist
	cd build/netlist && $(NETLIST_SIM) --top tb_netlist_reset $(NETLIST_CELLS) \
	  $(CURDIR)/dv/netlist/fakeregfile_64x64.v $(CURDIR)/dv/netlist/fakeregfile_128x64.v \
	  $(CURDIR)/build/synth/bv_vpu.v $(CURDIR)/dv/netlist/tb_netlist_reset.sv > reset.log 2>&1 || (tail -40 reset.log; exit 1)
	@grep '^PASS' build/netlist/reset.log || (tail -40 build/netlist/reset.log; exit 1)

# One top-level test on that netlist, checked at the ports and in the memory
# image, because the netlist keeps no register names for the probe. The
# netlist has no parameters, so its copy gets the testbench's two at the
# values it was synthesized with.
NETLIST_TEST ?= mem_unit_stride
netlist_test: build/programs/$(NETLIST_TEST).trace
	@test -f build/synth/bv_vpu.v || (echo "netlist_test: no netlist, run make synth first"; exit 1)
	mkdir -p build/netlist/$(NETLIST_TEST)
	sed 's/^module bv_vpu(/module bv_vpu #(parameter PA_W = 48, parameter TAG_W = 8) (/' build/synth/bv_vpu.v > build/netlist/bv_vpu.v
	cd build/netlist/$(NETLIST_TEST) && $(NETLIST_SIM) --top tb_top $(NETLIST_CELLS) \
	  -f $(CURDIR)/dv/netlist/tb_top_netlist.f +seed=10 +program=../../programs/$(NETLIST_TEST) \
	  +l2_stall=20 > sim.log 2>&1 || (tail -40 sim.log; exit 1)
	@grep '^PASS' build/netlist/$(NETLIST_TEST)/sim.log || (tail -40 build/netlist/$(NETLIST_TEST)/sim.log; exit 1)

pnr_units:
	@failed=""; for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr UNIT=$$unit || failed="$$failed $$unit"; done; \
	test -z "$$failed" || (echo "pnr failed:$$failed"; exit 1)

# Proofs of the free list and the memory-port ID accounting, one job per FILE-TASK. Each
# prints whether it is unbounded or bounded and at what depth, and fails unless decided.
FORMAL_JOBS = bv_axi-prove_tiny bv_axi-live_tiny bv_axi-cover_small \
	bv_rename-core_tiny bv_rename-bmc_full bv_rename-cover_small

.PHONY: $(FORMAL_JOBS:%=formal-%)

formal: $(FORMAL_JOBS:%=formal-%)

$(FORMAL_JOBS:%=formal-%): formal-%:
	@bash dv/formal/run.sh $*

mutants:
	SIM="$(SIM)" python3 dv/mutants/mutants.py run $(UNITS)

# Line, branch and cover point coverage from a Verilator build of the top-level testbench.
# COVERAGE_TESTS is the head of coverage_report.py's rank over a call with more tests, which
# hits every bin, the directed kill-transfer and corner-case tests, so that those bins do not
# rest on the random programs alone, and the short tests that reach lines and branches the
# others leave (doc/test_plan.rst). COVERAGE_TESTS= (empty) runs every gate test.
COVERAGE_TESTS ?= top_trap_causes top_cover_classes top_trap_access_s top_random_s4 \
	top_reset_mid_line_stores top_random_future_s3 top_priv_user top_trap_page_s \
	top_load_segment_kill top_vle32_fault_m8_kill top_reset_walk top_random_s1 top_reset_permute \
	top_random_all_s1 top_fp_cvt_e8 top_fp_e16 top_perm_slide top_trap_load_far top_random_all_s3 \
	top_load_segment_ff_straddle top_scatter_kill_quarter top_perm_gather top_fp_e32 \
	top_kill_transfer_lanes top_kill_transfer_perm top_kill_transfer_memory top_load_fault_first \
	top_load_segment_trap_field top_load_gather_remap top_scatter_kill_half top_vle32_fault_m8 \
	top_decode_convert_edges top_error_store_indexed top_random_all_s2 top_kill_retired_long \
	top_load_strided_slow top_div_length top_fp_reduction_none_active top_short_vl_after_reset \
	top_gather_page_store top_trap_store_far top_perf_perm_rate_mask

coverage:
	COVERAGE_TESTS="$(COVERAGE_TESTS)" bash dv/scripts/coverage.sh

clean:
	rm -rf build

# TEST PROGRAMS
RISCV_PREFIX  ?= riscv64-unknown-elf-
RISCV_CFLAGS  ?= -march=rv64gcv_zvfh -mabi=lp64d -mcmodel=medany -nostdlib -nostartfiles

# Spike is looked up once. Make expands a recipe's variables itself, one recipe
# at a time, so a lookup in every Spike recipe held back the parallel build.
ifndef SPIKE
SPIKE         := $(shell python3 -c 'import os, riscv; print(os.path.dirname(riscv.__file__))' 2>/dev/null)/data/bin/spike
endif
SPIKE_ISA     ?= rv64gcv_zvfh_zvl1024b
PROGRAM_DIR    = build/programs
PROGRAM_SRC    = dv/tests/fixtures/crt.S dv/tests/fixtures/bv_test.h dv/tests/fixtures/link.ld \
                 $(wildcard dv/tests/fixtures/*.inc dv/tests/cases/*.inc)
PROGRAM_NAMES  = $(basename $(notdir $(wildcard dv/tests/cases/*.S)))

# Random programs: randall_N draws from every class the unit implements except
# segment stores and slides, gathers, compress and iota above LMUL 1 (randlong_N
# with 500 steps), randx_N adds those two, randp_N draws mostly permutes, mask
# logic and reductions, and rand_N keeps the first, smaller mix of the older CI
# seeds. Each mix keeps its programs as they were when its
# tests were added. The tests name the CI seeds, and RANDOM_SEEDS picks further
# ones for make random.
RANDOM_DIR     = build/random
RANDOM_LENGTH ?= 300
RANDOM_SEEDS  ?= 101 102 103 104 105 106 107 108
RANDOM_ARGS   ?= +kill_permille=15 +wrong_path=4 +l2_lat_min=1 +l2_lat_max=60 +l2_stall=25
RANDOM_KIND   ?= randall
RANDOM_JOBS   ?= 1
RANDOM_TESTED  = $(sort $(filter rand_% randall_% randlong_% randx_% randp_%,$(notdir $(shell sed -n 's/.*+program=\([^ ]*\).*/\1/p' dv/*/tests.txt))))

.PHONY: programs random
.SECONDARY:

programs: $(PROGRAM_NAMES:%=$(PROGRAM_DIR)/%.trace) $(RANDOM_TESTED:%=$(PROGRAM_DIR)/%.trace)

$(PROGRAM_DIR)/%.elf: dv/tests/cases/%.S $(PROGRAM_SRC)
	@mkdir -p $(PROGRAM_DIR)
	$(RISCV_PREFIX)gcc $(RISCV_CFLAGS) -Idv/tests/fixtures -T dv/tests/fixtures/link.ld \
		dv/tests/fixtures/crt.S $< -o $@

$(PROGRAM_DIR)/%.elf: $(RANDOM_DIR)/%.S $(PROGRAM_SRC)
	@mkdir -p $(PROGRAM_DIR)
	$(RISCV_PREFIX)gcc $(RISCV_CFLAGS) -Idv/tests/fixtures -T dv/tests/fixtures/link.ld \
		dv/tests/fixtures/crt.S $< -o $@

$(RANDOM_DIR)/rand_%.S: dv/scripts/gen_random.py
	@mkdir -p $(RANDOM_DIR)
	python3 dv/scripts/gen_random.py --seed $* --length $(RANDOM_LENGTH) --mix basic -o $@

$(RANDOM_DIR)/randall_%.S: dv/scripts/gen_random.py
	@mkdir -p $(RANDOM_DIR)
	python3 dv/scripts/gen_random.py --seed $* --length $(RANDOM_LENGTH) -o $@

$(RANDOM_DIR)/randlong_%.S: dv/scripts/gen_random.py
	@mkdir -p $(RANDOM_DIR)
	python3 dv/scripts/gen_random.py --seed $* --length 500 -o $@

$(RANDOM_DIR)/randx_%.S: dv/scripts/gen_random.py
	@mkdir -p $(RANDOM_DIR)
	python3 dv/scripts/gen_random.py --seed $* --length $(RANDOM_LENGTH) --future -o $@

$(RANDOM_DIR)/randp_%.S: dv/scripts/gen_random.py
	@mkdir -p $(RANDOM_DIR)
	python3 dv/scripts/gen_random.py --seed $* --length $(RANDOM_LENGTH) --perm-heavy -o $@

random: $(RANDOM_SEEDS:%=$(PROGRAM_DIR)/$(RANDOM_KIND)_%.trace)
	SEEDS="$(RANDOM_SEEDS)" ARGS="$(RANDOM_ARGS)" KIND="$(RANDOM_KIND)" JOBS="$(RANDOM_JOBS)" bash dv/scripts/run_seeds.sh

$(PROGRAM_DIR)/%.init.hex: $(PROGRAM_DIR)/%.elf
	$(RISCV_PREFIX)objcopy -O verilog $< $@

# A program that needs memory outside Spike's default window names it here.
SPIKE_MEMORY_mmode_high_pa = -m0x80000000:0x80000000,0x4000000000:0x40000,0x800000000000:0x40000,0xfffffffc0000:0x40000

$(PROGRAM_DIR)/%.log: $(PROGRAM_DIR)/%.elf
	timeout 120 $(SPIKE) --isa=$(SPIKE_ISA) $(SPIKE_MEMORY_$*) -l --log-commits --log=$@ $<

$(PROGRAM_DIR)/%.trace: $(PROGRAM_DIR)/%.log $(PROGRAM_DIR)/%.init.hex dv/scripts/spike_trace.py
	python3 dv/scripts/spike_trace.py $< $(PROGRAM_DIR)/$*.init.hex $@ $(PROGRAM_DIR)/$*.final.hex

test mutants coverage: programs

# FPU VECTORS
# The vector files named by the FPU tests are generated at test time and never committed.
FPU_VECTOR_DIR = build/fpu
FPU_VECTORS    = $(addprefix $(FPU_VECTOR_DIR)/,$(shell sed -n 's/.*+vectors=[./]*fpu\/\([^ ]*\).*/\1/p' dv/fpu/tests.txt))

.PHONY: fpu_vectors fpu_spike_check

fpu_vectors: $(FPU_VECTORS)

$(FPU_VECTOR_DIR)/%.vec: dv/fpu/fpu_vectors.py
	python3 dv/fpu/fpu_vectors.py $@

test mutants: fpu_vectors

# PERMUTE FP REDUCTION CASES
# Written at test time by their generator from softfloat results and never committed.
PERM_VECTOR_DIR = build/perm

.PHONY: perm_vectors

perm_vectors: $(PERM_VECTOR_DIR)/fred_s1.vec $(PERM_VECTOR_DIR)/fred_s2.vec

$(PERM_VECTOR_DIR)/fred_s%.vec: dv/perm/fred_vectors.py dv/fpu/fpu_vectors.py
	@mkdir -p $(PERM_VECTOR_DIR)
	python3 dv/perm/fred_vectors.py $@ $* 400

test mutants: perm_vectors

# Runs every vector of seed 1 that Spike can express, and a random sample, in Spike (outside CI).
fpu_spike_check:
	python3 dv/fpu/spike_check.py $(SPIKE) $(FPU_VECTOR_DIR)/spike 3000

# Runs the multiply-divide testbench's operations in Spike, as a check of its reference model (outside CI).
# The unit's own verdict in that run does not matter here, only the operations it dumps.
MULDIV_SPIKE_DIR = build/muldiv_spike
MULDIV_SPIKE_SIM = $(subst @SEED@,1,$(subst @TOP@,tb_muldiv,$(subst @LIST@,$(CURDIR)/dv/muldiv/tb_muldiv.f,$(SIM_RUN))))

.PHONY: muldiv_spike_check

muldiv_spike_check:
	rm -rf $(MULDIV_SPIKE_DIR)
	mkdir -p $(MULDIV_SPIKE_DIR)
	-cd $(MULDIV_SPIKE_DIR) && $(MULDIV_SPIKE_SIM) +seed=1 +dump=ops.txt > sim.log 2>&1
	python3 dv/muldiv/spike_check.py $(SPIKE) $(MULDIV_SPIKE_DIR)

MODEL_DIR := build/model
MODELS := msg pipe

model:
	mkdir -p $(MODEL_DIR)
	set -e; for m in $(MODELS); do \
	  rumur --deadlock-detection stuck --threads 2 dv/model/$$m.m -o $(MODEL_DIR)/$$m.c; \
	  cc -O2 -mcx16 $(MODEL_DIR)/$$m.c -o $(MODEL_DIR)/$$m -lpthread; \
	  timeout 300 $(MODEL_DIR)/$$m >$(MODEL_DIR)/$$m.log 2>&1 || { tail -40 $(MODEL_DIR)/$$m.log; echo "model $$m failed"; exit 1; }; \
	  grep -E 'states,' $(MODEL_DIR)/$$m.log; \
	done
