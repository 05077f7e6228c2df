+define+BV_SAME_ID_WRITES
+define+BV_HAS_M_ERROR
+incdir+${BV_ROOT}/rtl
-f ${BV_ROOT}/rtl/bv_vpu.f
-f ${BV_ROOT}/dv/models/bv_models.f
${BV_ROOT}/dv/models/bv_tlm.sv
${BV_ROOT}/dv/models/bv_error_chk.sv
${BV_ROOT}/dv/top/bv_probe.sv
${BV_ROOT}/dv/top/bv_measure.sv
${BV_ROOT}/dv/top/bv_timing.sv
${BV_ROOT}/dv/top/bv_perm_rate.sv
${BV_ROOT}/dv/top/bv_issue_latency.sv
${BV_ROOT}/dv/top/bv_slide_rate.sv
${BV_ROOT}/dv/top/bv_chain_banks.sv
${BV_ROOT}/dv/top/bv_store_rate.sv
${BV_ROOT}/dv/top/bv_scalar_traffic.sv
${BV_ROOT}/dv/top/bv_insn_rate.sv
${BV_ROOT}/dv/top/bv_kill_sweep.sv
${BV_ROOT}/dv/top/bv_mem_status.sv
${BV_ROOT}/dv/top/bv_ahead_chk.sv
${BV_ROOT}/dv/top/bv_core_model.sv
${BV_ROOT}/dv/top/tb_top.sv
-f ${BV_ROOT}/dv/top/checkers.f
