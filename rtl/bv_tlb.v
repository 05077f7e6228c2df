// Stub of bv_tlb: final ports, placeholder body.
`include "bv_defs.vh"

module bv_tlb #(
    parameter PA_W = 48
) (
  input wire clk,
  input wire rst,
  input wire s_kill,
  input wire s_ld_valid,
  output wire s_ld_ready,
  input wire [26:0] s_ld_vpn,
  input wire [1:0] s_ld_priv,
  input wire s_ld_sum,
  input wire s_ld_mxr,
  output wire m_ld_valid,
  output wire [1:0] m_ld_result,
  output wire m_ld_access,
  output wire [PA_W-12-1:0] m_ld_ppn,
  output wire m_ld_mega,
  input wire s_st_valid,
  output wire s_st_ready,
  input wire [26:0] s_st_vpn,
  input wire [1:0] s_st_priv,
  input wire s_st_sum,
  input wire s_st_mxr,
  output wire m_st_valid,
  output wire [1:0] m_st_result,
  output wire m_st_access,
  output wire [PA_W-12-1:0] m_st_ppn,
  output wire m_st_mega,
  output wire m_walk_done,
  output wire m_ptw_valid,
  input wire m_ptw_ready,
  output wire [1:0] m_ptw_id,
  output wire [26:0] m_ptw_vpn,
  output wire m_ptw_store,
  output wire [1:0] m_ptw_priv,
  output wire m_ptw_sum,
  output wire m_ptw_mxr,
  input wire s_ptw_valid,
  input wire [1:0] s_ptw_id,
  input wire [PA_W-13:0] s_ptw_ppn,
  input wire s_ptw_mega,
  input wire [5:0] s_ptw_perm,
  input wire [1:0] s_ptw_fault,
  input wire s_flush_valid,
  output wire s_flush_ready,
  output wire m_idle
);

  assign s_ld_ready = 0;
  assign m_ld_valid = 0;
  assign m_ld_result = 0;
  assign m_ld_access = 0;
  assign m_ld_ppn = 0;
  assign m_ld_mega = 0;
  assign s_st_ready = 0;
  assign m_st_valid = 0;
  assign m_st_result = 0;
  assign m_st_access = 0;
  assign m_st_ppn = 0;
  assign m_st_mega = 0;
  assign m_walk_done = 0;
  assign m_ptw_valid = 0;
  assign m_ptw_id = 0;
  assign m_ptw_vpn = 0;
  assign m_ptw_store = 0;
  assign m_ptw_priv = 0;
  assign m_ptw_sum = 0;
  assign m_ptw_mxr = 0;
  assign s_flush_ready = 0;
  assign m_idle = 1'b1;

endmodule
