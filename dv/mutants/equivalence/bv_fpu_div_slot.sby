[tasks]
half_16
half_32
half_64
single_32
single_32_reset: carry
single_32_start: carry
single_32_run: carry
single_32_end: carry
single_64
single_64_reset: carry
single_64_start: carry
single_64_run: carry
single_64_end: carry
double_64
double_64_reset: carry
double_64_start: carry
double_64_run: carry
double_64_end: carry

[options]
mode bmc
half_16: depth 10
half_32: depth 10
half_64: depth 10
single_32: depth 17
single_64: depth 17
double_64: depth 31
carry: depth 2

[engines]
smtbmc bitwuzla

[script]
half_16: read_verilog -sv -formal -DWIDTH=16 -DFORMAT=1 -DITERATIONS=6 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
half_32: read_verilog -sv -formal -DWIDTH=32 -DFORMAT=1 -DITERATIONS=6 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
half_64: read_verilog -sv -formal -DWIDTH=64 -DFORMAT=1 -DITERATIONS=6 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
# The single- and double-precision miters assume the claim of the carry tasks. Their
# hierarchical references need the slang front end.
single_32: read_slang -DWIDTH=32 -DFORMAT=2 -DITERATIONS=13 -DCARRY_ASSUMED -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv --top bv_fpu_div_slot_miter
single_64: read_slang -DWIDTH=64 -DFORMAT=2 -DITERATIONS=13 -DCARRY_ASSUMED -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv --top bv_fpu_div_slot_miter
double_64: read_slang -DWIDTH=64 -DFORMAT=3 -DITERATIONS=27 -DCARRY_ASSUMED -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv --top bv_fpu_div_slot_miter
single_32_reset: read_slang -DWIDTH=32 -DFORMAT=2 -DITERATIONS=13 -DFROM_RESET -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
single_32_start: read_slang -DWIDTH=32 -DFORMAT=2 -DITERATIONS=13 -DFIRST_STEP=0 -DLAST_STEP=1 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
single_32_run: read_slang -DWIDTH=32 -DFORMAT=2 -DITERATIONS=13 -DFIRST_STEP=2 -DLAST_STEP=14 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
single_32_end: read_slang -DWIDTH=32 -DFORMAT=2 -DITERATIONS=13 -DFIRST_STEP=15 -DLAST_STEP=63 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
single_64_reset: read_slang -DWIDTH=64 -DFORMAT=2 -DITERATIONS=13 -DFROM_RESET -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
single_64_start: read_slang -DWIDTH=64 -DFORMAT=2 -DITERATIONS=13 -DFIRST_STEP=0 -DLAST_STEP=1 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
single_64_run: read_slang -DWIDTH=64 -DFORMAT=2 -DITERATIONS=13 -DFIRST_STEP=2 -DLAST_STEP=14 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
single_64_end: read_slang -DWIDTH=64 -DFORMAT=2 -DITERATIONS=13 -DFIRST_STEP=15 -DLAST_STEP=63 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
double_64_reset: read_slang -DWIDTH=64 -DFORMAT=3 -DITERATIONS=27 -DFROM_RESET -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
double_64_start: read_slang -DWIDTH=64 -DFORMAT=3 -DITERATIONS=27 -DFIRST_STEP=0 -DLAST_STEP=1 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
double_64_run: read_slang -DWIDTH=64 -DFORMAT=3 -DITERATIONS=27 -DFIRST_STEP=2 -DLAST_STEP=28 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
double_64_end: read_slang -DWIDTH=64 -DFORMAT=3 -DITERATIONS=27 -DFIRST_STEP=29 -DLAST_STEP=63 -I . bv_fpu_div_slot.v bv_fpu_increment.v bv_fpu_div_slot_carry.sv --top bv_fpu_div_slot_carry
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
