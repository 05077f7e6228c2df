+incdir+${BV_ROOT}/rtl
-f ${BV_ROOT}/dv/models/bv_models.f
${BV_ROOT}/dv/models/bv_tlm.sv
${BV_ROOT}/dv/models/tb_l2_model.sv
${BV_ROOT}/dv/models/tb_walker_model.sv
${BV_ROOT}/dv/models/tb_tlm.sv
${BV_ROOT}/dv/models/tb_axi_chk.sv
${BV_ROOT}/dv/models/tb_l2_order.sv
