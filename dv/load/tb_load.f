+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_fifo.v
${BV_ROOT}/rtl/bv_skid.v
${BV_ROOT}/rtl/bv_ram_1r1w.v
${BV_ROOT}/rtl/bv_tlb.v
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
${BV_ROOT}/rtl/bv_axi.v
${BV_ROOT}/dv/models/bv_mem_pkg.sv
${BV_ROOT}/dv/models/bv_walker_model.sv
${BV_ROOT}/dv/models/bv_l2_model.sv
${BV_ROOT}/dv/tlb/bv_tlb_chk.sv
${BV_ROOT}/dv/load/bv_load_chk.sv
${BV_ROOT}/dv/load/bv_load_request_chk.sv
${BV_ROOT}/dv/load/bv_load_gather_chk.sv
${BV_ROOT}/dv/load/bv_load_records_chk.sv
${BV_ROOT}/dv/load/tb_load.sv
