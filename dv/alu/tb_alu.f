+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_alu.v
${BV_ROOT}/dv/alu/bv_alu_chk.sv
${BV_ROOT}/dv/alu/tb_alu.sv
