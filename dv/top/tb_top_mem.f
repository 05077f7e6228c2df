+define+BV_HAS_M_ERROR
-f ${BV_ROOT}/dv/top/tb_top_order.f
${BV_ROOT}/dv/models/bv_error_chk.sv
