+define+BV_SAME_ID_WRITES
-f ${BV_ROOT}/dv/top/tb_top.f
