# Installed tool commands; every other file reaches them through these names.
SIM   ?= poppy sim
SYNTH ?= gatesyn
PNR   ?= laypnr
EQUIV ?= eqcheck

# Structural check: no latch, combinational loop, undriven or multiply driven net.
ELAB_CHECK ?= $(SYNTH) lint --rules chip --no-latches --top bv_vpu
ELAB_MACROS = --ours syn/asap7_macros.v --empty-blackboxes
