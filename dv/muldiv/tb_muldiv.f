-f ${BV_ROOT}/rtl/bv_vpu.f
${BV_ROOT}/dv/muldiv/tb_muldiv.sv
