+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_ram_1r1w.v
${BV_ROOT}/rtl/bv_alu.v
${BV_ROOT}/rtl/bv_muldiv_add.v
${BV_ROOT}/rtl/bv_mul_csa.v
${BV_ROOT}/rtl/bv_mul.v
${BV_ROOT}/rtl/bv_div.v
${BV_ROOT}/rtl/bv_muldiv.v
${BV_ROOT}/rtl/bv_fpu_scalar.v
${BV_ROOT}/rtl/bv_fpu_increment.v
${BV_ROOT}/rtl/bv_fpu_fma_lzc.v
${BV_ROOT}/rtl/bv_fpu_fma_path.v
${BV_ROOT}/rtl/bv_fpu_fma_mul.v
${BV_ROOT}/rtl/bv_fpu_fma.v
${BV_ROOT}/rtl/bv_fpu_misc.v
${BV_ROOT}/rtl/bv_fpu_est_table.v
${BV_ROOT}/rtl/bv_fpu_cvt_slot.v
${BV_ROOT}/rtl/bv_fpu_cvt.v
${BV_ROOT}/rtl/bv_fpu_div_slot.v
${BV_ROOT}/rtl/bv_fpu_div.v
${BV_ROOT}/rtl/bv_fpu.v
${BV_ROOT}/rtl/bv_lane.v
${BV_ROOT}/rtl/bv_seq_pattern_hold.v
${BV_ROOT}/rtl/bv_seq_pattern.v
${BV_ROOT}/rtl/bv_seq_place.v
${BV_ROOT}/rtl/bv_seq_track.v
${BV_ROOT}/rtl/bv_seq_div.v
${BV_ROOT}/rtl/bv_seq_dividers.v
${BV_ROOT}/rtl/bv_seq_xlane.v
${BV_ROOT}/rtl/bv_seq_stage.v
${BV_ROOT}/rtl/bv_seq_central.v
${BV_ROOT}/rtl/bv_seq_resv.v
${BV_ROOT}/rtl/bv_seq_start.v
${BV_ROOT}/rtl/bv_seq_events.v
${BV_ROOT}/rtl/bv_seq_collect.v
${BV_ROOT}/rtl/bv_seq_chain.v
${BV_ROOT}/rtl/bv_lane_seq.v
${BV_ROOT}/dv/lane_seq/bv_lane_seq_chk.sv
${BV_ROOT}/dv/lane_seq/bv_seq_track_chk.sv
${BV_ROOT}/dv/lane_seq/tb_lane_seq.sv
