+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_ram_1r1w.v
${BV_ROOT}/rtl/bv_fifo.v
${BV_ROOT}/rtl/bv_skid.v
${BV_ROOT}/rtl/bv_arb_oldest.v
${BV_ROOT}/rtl/bv_decode.v
${BV_ROOT}/rtl/bv_decode_class.v
${BV_ROOT}/rtl/bv_vcfg.v
${BV_ROOT}/rtl/bv_rename.v
${BV_ROOT}/rtl/bv_rob.v
${BV_ROOT}/rtl/bv_dispatch_decode.v
${BV_ROOT}/rtl/bv_dispatch.v
${BV_ROOT}/rtl/bv_dispatch_out.v
${BV_ROOT}/rtl/bv_dispatch_result.v
${BV_ROOT}/rtl/bv_dispatch_uop.v
${BV_ROOT}/rtl/bv_sched_queue.v
${BV_ROOT}/rtl/bv_sched.v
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
${BV_ROOT}/rtl/bv_perm_fold.v
${BV_ROOT}/rtl/bv_perm_reduce.v
${BV_ROOT}/rtl/bv_perm_route.v
${BV_ROOT}/rtl/bv_perm_shuffle_path.v
${BV_ROOT}/rtl/bv_perm_shuffle_decode.v
${BV_ROOT}/rtl/bv_perm_shuffle_read.v
${BV_ROOT}/rtl/bv_perm_shuffle.v
${BV_ROOT}/rtl/bv_perm_slide_plan.v
${BV_ROOT}/rtl/bv_perm_slide_merge.v
${BV_ROOT}/rtl/bv_perm_slide_read.v
${BV_ROOT}/rtl/bv_perm_slide.v
${BV_ROOT}/rtl/bv_perm_fred.v
${BV_ROOT}/rtl/bv_perm_mask.v
${BV_ROOT}/rtl/bv_perm_core_bits.v
${BV_ROOT}/rtl/bv_perm_core.v
${BV_ROOT}/rtl/bv_perm.v
${BV_ROOT}/rtl/bv_load_kill.v
${BV_ROOT}/rtl/bv_load_ring.v
${BV_ROOT}/rtl/bv_load_fill.v
${BV_ROOT}/rtl/bv_load_line.v
${BV_ROOT}/rtl/bv_load_pass.v
${BV_ROOT}/rtl/bv_load_steer.v
${BV_ROOT}/rtl/bv_load_request.v
${BV_ROOT}/rtl/bv_load_gather_reads.v
${BV_ROOT}/rtl/bv_load_records.v
${BV_ROOT}/rtl/bv_load_gather.v
${BV_ROOT}/rtl/bv_load.v
${BV_ROOT}/rtl/bv_store_scatter.v
${BV_ROOT}/rtl/bv_store_element.v
${BV_ROOT}/rtl/bv_store_drain.v
${BV_ROOT}/rtl/bv_store_data.v
${BV_ROOT}/rtl/bv_store_decode.v
${BV_ROOT}/rtl/bv_store_scan.v
${BV_ROOT}/rtl/bv_store_lines.v
${BV_ROOT}/rtl/bv_store_back.v
${BV_ROOT}/rtl/bv_store.v
${BV_ROOT}/rtl/bv_tlb.v
${BV_ROOT}/rtl/bv_axi.v
${BV_ROOT}/rtl/bv_mem.v
${BV_ROOT}/rtl/bv_vpu.v
