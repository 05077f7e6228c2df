-f ${BV_ROOT}/rtl/bv_vpu.f
${BV_ROOT}/dv/muldiv/tb_seq_div.sv
