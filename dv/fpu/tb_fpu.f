+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_fpu_fma.v
${BV_ROOT}/rtl/bv_fpu_misc.v
${BV_ROOT}/rtl/bv_fpu_cvt.v
${BV_ROOT}/rtl/bv_fpu_div.v
${BV_ROOT}/rtl/bv_fpu.v
${BV_ROOT}/dv/fpu/tb_fpu.sv
