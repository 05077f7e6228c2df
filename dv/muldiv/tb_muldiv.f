+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_muldiv.v
${BV_ROOT}/dv/muldiv/tb_muldiv.sv
