+define+BV_SAME_ID_WRITES
-f ${BV_ROOT}/dv/models/tb_models.f
