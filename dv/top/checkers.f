${BV_ROOT}/dv/alu/bv_alu_chk.sv
${BV_ROOT}/dv/axi/bv_axi_order_chk.sv
${BV_ROOT}/dv/common/bv_arb_oldest_chk.sv
${BV_ROOT}/dv/common/bv_fifo_chk.sv
${BV_ROOT}/dv/common/bv_skid_chk.sv
${BV_ROOT}/dv/dispatch/bv_dispatch_chk.sv
${BV_ROOT}/dv/dispatch/bv_preg_chk.sv
${BV_ROOT}/dv/lane_seq/bv_lane_seq_chk.sv
${BV_ROOT}/dv/lane_seq/bv_seq_track_chk.sv
${BV_ROOT}/dv/load/bv_load_chk.sv
${BV_ROOT}/dv/load/bv_load_request_chk.sv
${BV_ROOT}/dv/load/bv_load_gather_chk.sv
${BV_ROOT}/dv/load/bv_load_records_chk.sv
${BV_ROOT}/dv/perm/bv_perm_chk.sv
${BV_ROOT}/dv/sched/bv_sched_chk.sv
${BV_ROOT}/dv/sched/bv_sched_ready_chk.sv
${BV_ROOT}/dv/sched/bv_sched_ahead_chk.sv
${BV_ROOT}/dv/sched/bv_sched_ahead_write_chk.sv
${BV_ROOT}/dv/store/bv_store_chk.sv
${BV_ROOT}/dv/store/bv_store_back_chk.sv
${BV_ROOT}/dv/tlb/bv_tlb_chk.sv
${BV_ROOT}/dv/top/bv_write_count_chk.sv
${BV_ROOT}/dv/top/bv_cover.sv
${BV_ROOT}/dv/top/bv_done_chk.sv
