${BV_ROOT}/dv/models/bv_mem_pkg.sv
${BV_ROOT}/dv/models/bv_l2_model.sv
${BV_ROOT}/dv/models/bv_walker_model.sv
${BV_ROOT}/dv/models/bv_axi_chk.sv
