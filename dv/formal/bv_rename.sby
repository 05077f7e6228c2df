[tasks]
bmc_full
prove_small: plain
prove_tiny: plain tiny
core_tiny: tiny
induct_tiny: plain
cover_small: plain

[options]
cover_small: mode cover
cover_small: depth 16
bmc_full: mode bmc
bmc_full: depth 7
prove_small: mode prove
prove_tiny: mode prove
core_tiny: mode prove
induct_tiny: mode prove
induct_tiny: depth 3

[engines]
cover_small: smtbmc yices
bmc_full: abc bmc3
prove_small: abc pdr
prove_tiny: abc pdr
core_tiny: abc pdr
induct_tiny: smtbmc yices

[script]
bmc_full: read_slang -D FORMAL -D BV_RENAME_NO_CHAIN --unroll-limit=20000 -I . bv_rename.v bv_rename_formal.sv bv_rename_formal_chk.sv --top bv_rename_formal
core_tiny: read_slang -D FORMAL -D BV_RENAME_CORE --unroll-limit=20000 -I . bv_rename.v bv_rename_formal.sv bv_rename_formal_chk.sv --top bv_rename_formal
plain: read_slang -D FORMAL --unroll-limit=20000 -I . bv_rename.v bv_rename_formal.sv bv_rename_formal_chk.sv --top bv_rename_formal
prep -top bv_rename_formal
memory_map
opt -fast
bmc_full: techmap
bmc_full: opt -fast
bmc_full: setundef -anyseq
tiny: techmap
tiny: opt -fast
tiny: setundef -anyseq

[files]
../../rtl/bv_rename.v
bv_rename_formal.sv
bv_rename_formal_chk.sv
bmc_full: ../../rtl/bv_defs.vh
prove_small: bv_defs.vh small/bv_defs.vh
cover_small: bv_defs.vh small/bv_defs.vh
prove_tiny: bv_defs.vh tiny/bv_defs.vh
core_tiny: bv_defs.vh tiny/bv_defs.vh
induct_tiny: bv_defs.vh tiny/bv_defs.vh
