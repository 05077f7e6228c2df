+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_fifo.v
${BV_ROOT}/rtl/bv_perm_fold.v
${BV_ROOT}/rtl/bv_perm_reduce.v
${BV_ROOT}/rtl/bv_perm_route.v
${BV_ROOT}/rtl/bv_perm_shuffle_path.v
${BV_ROOT}/rtl/bv_perm_shuffle_decode.v
${BV_ROOT}/rtl/bv_perm_shuffle_read.v
${BV_ROOT}/rtl/bv_perm_shuffle.v
${BV_ROOT}/rtl/bv_perm_slide_plan.v
${BV_ROOT}/rtl/bv_perm_slide_merge.v
${BV_ROOT}/rtl/bv_perm_slide_read.v
${BV_ROOT}/rtl/bv_perm_slide.v
${BV_ROOT}/rtl/bv_fpu_fma_lzc.v
${BV_ROOT}/rtl/bv_fpu_fma_path.v
${BV_ROOT}/rtl/bv_fpu_increment.v
${BV_ROOT}/rtl/bv_perm_fred.v
${BV_ROOT}/rtl/bv_perm_mask.v
${BV_ROOT}/rtl/bv_perm_core_bits.v
${BV_ROOT}/rtl/bv_perm_core.v
${BV_ROOT}/rtl/bv_perm.v
${BV_ROOT}/dv/perm/bv_perm_chk.sv
${BV_ROOT}/dv/perm/tb_perm.sv
