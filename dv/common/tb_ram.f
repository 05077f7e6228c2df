+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_ram_1r1w.v
${BV_ROOT}/dv/common/tb_ram.sv
