+define+BV_ASAP7
-f ${BV_ROOT}/rtl/bv_vpu.f
