+incdir+${BV_ROOT}/rtl
${BV_ROOT}/rtl/bv_ram_1r1w.v
${BV_ROOT}/rtl/bv_fifo.v
${BV_ROOT}/rtl/bv_axi.v
${BV_ROOT}/rtl/bv_store_scatter.v
${BV_ROOT}/rtl/bv_store_element.v
${BV_ROOT}/rtl/bv_store_drain.v
${BV_ROOT}/rtl/bv_store_data.v
${BV_ROOT}/rtl/bv_store_decode.v
${BV_ROOT}/rtl/bv_store_scan.v
${BV_ROOT}/rtl/bv_store_lines.v
${BV_ROOT}/rtl/bv_store_back.v
${BV_ROOT}/rtl/bv_store.v
-f ${BV_ROOT}/dv/models/bv_models.f
${BV_ROOT}/dv/common/bv_fifo_chk.sv
${BV_ROOT}/dv/axi/bv_axi_order_chk.sv
${BV_ROOT}/dv/store/bv_store_chk.sv
${BV_ROOT}/dv/store/bv_store_back_chk.sv
${BV_ROOT}/dv/store/tb_store.sv
