-f ${BV_ROOT}/rtl/bv_vpu.f
${BV_ROOT}/dv/fpu/tb_fpu.sv
