+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_tlb.v
${BV_ROOT}/dv/models/bv_mem_pkg.sv
${BV_ROOT}/dv/models/bv_walker_model.sv
${BV_ROOT}/dv/tlb/bv_tlb_chk.sv
${BV_ROOT}/dv/tlb/tb_tlb.sv
