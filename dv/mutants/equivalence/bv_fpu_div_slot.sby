[tasks]
carry_reset: carry
carry_start: carry
carry_run: carry
carry_end: carry
half_16
half_32
single_32
half_64
single_64
double_64

[options]
mode bmc
carry_reset: depth 1
carry: depth 2
half_16: depth 10
half_32: depth 10
half_64: depth 10
single_32: depth 17
single_64: depth 17
double_64: depth 31

[engines]
smtbmc bitwuzla

[script]
half_16: read_verilog -sv -formal -DWIDTH=16 -DFORMAT=1 -DITERATIONS=6 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
half_32: read_verilog -sv -formal -DWIDTH=32 -DFORMAT=1 -DITERATIONS=6 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
half_64: read_verilog -sv -formal -DWIDTH=64 -DFORMAT=1 -DITERATIONS=6 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
single_32: read_verilog -sv -formal -DWIDTH=32 -DFORMAT=2 -DITERATIONS=13 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
single_64: read_verilog -sv -formal -DWIDTH=64 -DFORMAT=2 -DITERATIONS=13 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
# The double-precision miter assumes the claim of the carry tasks. Their hierarchical
# references need the slang front end.
double_64: read_slang -DWIDTH=64 -DFORMAT=3 -DITERATIONS=27 -DCARRY_ASSUMED -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv --top bv_fpu_div_slot_miter
carry_reset: read_slang -DFROM_RESET -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
carry_start: read_slang -DFIRST_STEP=0 -DLAST_STEP=1 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
carry_run: read_slang -DFIRST_STEP=2 -DLAST_STEP=28 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
carry_end: read_slang -DFIRST_STEP=29 -DLAST_STEP=63 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
~carry: prep -top bv_fpu_div_slot_miter
carry: prep -top bv_fpu_div_slot_carry
# The overflow vector is indexed by the two top bits of the rounded significand. Index 3,
# past its end, reads as zero in both slots rather than undefined.
techmap t:$shiftx
setundef -zero

[files]
bv_fpu_div_slot.v
bv_fpu_div_slot_mutated.v
bv_fpu_increment.v
bv_defs.vh
bv_fpu_div_slot_miter.sv
bv_fpu_div_slot_carry.sv
