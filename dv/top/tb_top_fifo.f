-f ${BV_ROOT}/dv/top/tb_top.f
${BV_ROOT}/dv/common/bv_fifo_chk.sv
${BV_ROOT}/dv/common/bv_skid_chk.sv
