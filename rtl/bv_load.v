// Stub of bv_load: final ports, placeholder body.
`include "bv_defs.vh"

module bv_load #(
    parameter PA_W = 48
) (
  input wire clk,
  input wire rst,
  input wire s_uop_valid,
  output wire s_uop_ready,
  input wire [`BV_UOP_W-1:0] s_uop,
  input wire s_kill,
  input wire [31:0] s_kill_mask,
  input wire [4:0] s_rob_head,
  output wire m_tlb_valid,
  input wire m_tlb_ready,
  output wire [26:0] m_tlb_vpn,
  output wire [1:0] m_tlb_priv,
  output wire m_tlb_sum,
  output wire m_tlb_mxr,
  input wire s_tlb_valid,
  input wire [1:0] s_tlb_result,
  input wire s_tlb_access,
  input wire [PA_W-12-1:0] s_tlb_ppn,
  input wire s_tlb_mega,
  input wire s_tlb_walk_done,
  output wire m_rd_valid,
  input wire m_rd_ready,
  output wire [PA_W-1:0] m_rd_addr,
  output wire m_rd_two,
  output wire [4:0] m_rd_rob,
  input wire s_rd_valid,
  output wire s_rd_ready,
  input wire [255:0] s_rd_data,
  output wire m_rf_rd_valid,
  input wire m_rf_rd_ready,
  output wire [5:0] m_rf_rd_preg,
  output wire [1:0] m_rf_rd_group,
  output wire m_rf_rd_zero,
  input wire s_rf_rd_valid,
  input wire [255:0] s_rf_rd_data,
  output wire m_rf_wr_valid,
  input wire m_rf_wr_ready,
  output wire [5:0] m_rf_wr_preg,
  output wire [1:0] m_rf_wr_group,
  output wire [255:0] m_rf_wr_data,
  output wire [31:0] m_rf_wr_strb,
  output wire m_rf_wr_final,
  output wire m_status_valid,
  output wire [4:0] m_status_rob,
  output wire m_status_trap,
  output wire [4:0] m_status_cause,
  output wire [63:0] m_status_tval,
  output wire [10:0] m_status_vstart,
  output wire m_status_vl_valid,
  output wire [10:0] m_status_vl,
  output wire m_rdone_valid,
  output wire [4:0] m_rdone_rob,
  output wire m_done_valid,
  output wire [4:0] m_done_rob,
  input wire s_stq_valid,
  input wire [4:0] s_stq_rob,
  output wire [PA_W-6-1:0] m_ldchk_line,
  output wire [4:0] m_ldchk_rob,
  input wire s_ldchk_block,
  input wire [PA_W-6-1:0] s_stchk_line,
  input wire [4:0] s_stchk_rob,
  output wire m_stchk_block,
  output wire m_idle
);

  assign s_uop_ready = 0;
  assign m_tlb_valid = 0;
  assign m_tlb_vpn = 0;
  assign m_tlb_priv = 0;
  assign m_tlb_sum = 0;
  assign m_tlb_mxr = 0;
  assign m_rd_valid = 0;
  assign m_rd_addr = 0;
  assign m_rd_two = 0;
  assign m_rd_rob = 0;
  assign s_rd_ready = 0;
  assign m_rf_rd_valid = 0;
  assign m_rf_rd_preg = 0;
  assign m_rf_rd_group = 0;
  assign m_rf_rd_zero = 0;
  assign m_rf_wr_valid = 0;
  assign m_rf_wr_preg = 0;
  assign m_rf_wr_group = 0;
  assign m_rf_wr_data = 0;
  assign m_rf_wr_strb = 0;
  assign m_rf_wr_final = 0;
  assign m_status_valid = 0;
  assign m_status_rob = 0;
  assign m_status_trap = 0;
  assign m_status_cause = 0;
  assign m_status_tval = 0;
  assign m_status_vstart = 0;
  assign m_status_vl_valid = 0;
  assign m_status_vl = 0;
  assign m_rdone_valid = 0;
  assign m_rdone_rob = 0;
  assign m_done_valid = 0;
  assign m_done_rob = 0;
  assign m_ldchk_line = 0;
  assign m_ldchk_rob = 0;
  assign m_stchk_block = 0;
  assign m_idle = 1'b1;

endmodule
