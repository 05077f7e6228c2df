+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_decode.v
${BV_ROOT}/rtl/bv_decode_class.v
${BV_ROOT}/rtl/bv_vcfg.v
${BV_ROOT}/rtl/bv_rename.v
${BV_ROOT}/rtl/bv_rob.v
${BV_ROOT}/rtl/bv_dispatch_decode.v
${BV_ROOT}/rtl/bv_dispatch.v
${BV_ROOT}/rtl/bv_dispatch_out.v
${BV_ROOT}/rtl/bv_dispatch_result.v
${BV_ROOT}/rtl/bv_dispatch_uop.v
${BV_ROOT}/dv/dispatch/bv_preg_chk.sv
${BV_ROOT}/dv/dispatch/bv_dispatch_chk.sv
${BV_ROOT}/dv/dispatch/tb_dispatch.sv
${BV_ROOT}/dv/formal/bv_rename_formal_chk.sv
