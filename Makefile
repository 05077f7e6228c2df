# Brugge-VPU build, lint and test targets.
include tools/tools.mk

export BV_ROOT := $(CURDIR)
TESTS ?=
export TESTS

.PHONY: all lint test elab model synth pnr mutants clean

all: lint test elab

lint:
	bash syn/lint.sh

test:
	SIM="$(SIM)" bash dv/run_tests.sh

elab:
	mkdir -p build/elab
	$(ELAB_CHECK) -f rtl/bv_vpu.f > build/elab/behavioural.log 2>&1 || (cat build/elab/behavioural.log; exit 1)
	$(ELAB_CHECK) $(ELAB_MACROS) -f rtl/bv_vpu_asap7.f > build/elab/macros.log 2>&1 || (cat build/elab/macros.log; exit 1)
	@echo "elab: both builds read with no latch, loop, undriven or multiply driven net"

clean:
	rm -rf build
