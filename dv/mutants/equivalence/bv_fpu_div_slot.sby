[tasks]
half_16
half_32
single_32
half_64
single_64
double_64

[options]
mode bmc
half_16: depth 10
half_32: depth 10
half_64: depth 10
single_32: depth 17
single_64: depth 17
double_64: depth 31
timeout 3600

[engines]
smtbmc bitwuzla

[script]
half_16: read_verilog -sv -formal -DWIDTH=16 -DFORMAT=1 -DITERATIONS=6 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
half_32: read_verilog -sv -formal -DWIDTH=32 -DFORMAT=1 -DITERATIONS=6 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
half_64: read_verilog -sv -formal -DWIDTH=64 -DFORMAT=1 -DITERATIONS=6 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
single_32: read_verilog -sv -formal -DWIDTH=32 -DFORMAT=2 -DITERATIONS=13 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
single_64: read_verilog -sv -formal -DWIDTH=64 -DFORMAT=2 -DITERATIONS=13 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
double_64: read_verilog -sv -formal -DWIDTH=64 -DFORMAT=3 -DITERATIONS=27 -I . bv_fpu_div_slot.v bv_fpu_div_slot_mutated.v bv_fpu_increment.v bv_fpu_div_slot_miter.sv
prep -top bv_fpu_div_slot_miter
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
