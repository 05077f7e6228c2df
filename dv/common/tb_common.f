+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_fifo.v
${BV_ROOT}/rtl/bv_skid.v
${BV_ROOT}/rtl/bv_arb_oldest.v
${BV_ROOT}/dv/common/bv_fifo_chk.sv
${BV_ROOT}/dv/common/bv_skid_chk.sv
${BV_ROOT}/dv/common/bv_arb_oldest_chk.sv
${BV_ROOT}/dv/common/tb_common.sv
