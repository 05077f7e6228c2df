// Stub of bv_perm: final ports, placeholder body.
`include "bv_defs.vh"

module bv_perm (
  input wire clk,
  input wire rst,
  input wire s_uop_valid,
  output wire s_uop_ready,
  input wire [`BV_UOP_W-1:0] s_uop,
  input wire s_kill,
  input wire [31:0] s_kill_mask,
  output wire m_rd_valid,
  input wire m_rd_ready,
  output wire [5:0] m_rd_preg,
  output wire [1:0] m_rd_group,
  output wire m_rd_zero,
  input wire s_rd_valid,
  input wire [255:0] s_rd_data,
  output wire m_wr_valid,
  input wire m_wr_ready,
  output wire [5:0] m_wr_preg,
  output wire [1:0] m_wr_group,
  output wire [255:0] m_wr_data,
  output wire [31:0] m_wr_strb,
  output wire m_wr_final,
  output wire m_result_valid,
  input wire m_result_ready,
  output wire [4:0] m_result_rob,
  output wire m_result_fp,
  output wire [63:0] m_result_data,
  output wire m_rdone_valid,
  output wire [4:0] m_rdone_rob,
  output wire m_done_valid,
  output wire [4:0] m_done_rob,
  output wire [4:0] m_done_fflags,
  output wire m_done_vxsat,
  output wire m_idle
);

  assign s_uop_ready = 0;
  assign m_rd_valid = 0;
  assign m_rd_preg = 0;
  assign m_rd_group = 0;
  assign m_rd_zero = 0;
  assign m_wr_valid = 0;
  assign m_wr_preg = 0;
  assign m_wr_group = 0;
  assign m_wr_data = 0;
  assign m_wr_strb = 0;
  assign m_wr_final = 0;
  assign m_result_valid = 0;
  assign m_result_rob = 0;
  assign m_result_fp = 0;
  assign m_result_data = 0;
  assign m_rdone_valid = 0;
  assign m_rdone_rob = 0;
  assign m_done_valid = 0;
  assign m_done_rob = 0;
  assign m_done_fflags = 0;
  assign m_done_vxsat = 0;
  assign m_idle = 1'b1;

endmodule
