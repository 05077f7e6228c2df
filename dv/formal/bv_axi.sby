[tasks]
bmc_full
prove_small: prove
prove_tiny: prove
prove_mixed: prove
live_small: live
live_tiny: live
cover_small: cover
cover_tiny: cover

[options]
cover: mode cover
cover: depth 16
bmc_full: mode bmc
bmc_full: depth 16
prove: mode prove
live: mode prove

[engines]
cover: smtbmc yices
bmc_full: smtbmc yices
prove: abc pdr
live: abc pdr

[script]
live: read_slang -D FORMAL -D BV_AXI_FAIR -D BV_AXI_AGE_LIMIT=48 -I . bv_ram_1r1w.v bv_fifo.v bv_axi.v bv_axi_formal.sv bv_axi_formal_chk.sv --top bv_axi_formal
~live: read_slang -D FORMAL -I . bv_ram_1r1w.v bv_fifo.v bv_axi.v bv_axi_formal.sv bv_axi_formal_chk.sv --top bv_axi_formal
hierarchy -top bv_axi_formal
proc
cutpoint -noscopeinfo w:u_axi.u_buffer.rd_data_reg
opt_clean
prep -top bv_axi_formal
memory_map
opt -fast

[files]
../../rtl/bv_ram_1r1w.v
../../rtl/bv_fifo.v
../../rtl/bv_axi.v
bv_axi_formal.sv
bv_axi_formal_chk.sv
bmc_full: ../../rtl/bv_defs.vh
prove_small: bv_defs.vh small/bv_defs.vh
prove_tiny: bv_defs.vh tiny/bv_defs.vh
prove_mixed: bv_defs.vh mixed/bv_defs.vh
cover_small: bv_defs.vh small/bv_defs.vh
cover_tiny: bv_defs.vh tiny/bv_defs.vh
live_small: bv_defs.vh small/bv_defs.vh
live_tiny: bv_defs.vh tiny/bv_defs.vh
