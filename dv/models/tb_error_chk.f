${BV_ROOT}/dv/models/bv_mem_pkg.sv
${BV_ROOT}/dv/models/bv_l2_model.sv
${BV_ROOT}/dv/models/bv_error_chk.sv
${BV_ROOT}/dv/models/tb_error_chk.sv
