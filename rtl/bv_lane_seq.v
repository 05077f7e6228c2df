// Stub of bv_lane_seq: final ports, placeholder body.
`include "bv_defs.vh"

module bv_lane_seq (
  input wire clk,
  input wire rst,
  input wire [`BV_LANE_CLASSES-1:0] s_gop_valid,
  output wire [`BV_LANE_CLASSES-1:0] s_gop_ready,
  input wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] s_gop,
  input wire s_kill,
  input wire [31:0] s_kill_mask,
  output wire [3:0] m_wake_valid,
  output wire [23:0] m_wake_preg,
  output wire [7:0] m_wake_group,
  input wire s_ld_rd_valid,
  output wire s_ld_rd_ready,
  input wire [5:0] s_ld_rd_preg,
  input wire [1:0] s_ld_rd_group,
  input wire s_ld_rd_zero,
  output wire m_ld_rd_valid,
  output wire [255:0] m_ld_rd_data,
  input wire s_st_rd_valid,
  output wire s_st_rd_ready,
  input wire [5:0] s_st_rd_preg,
  input wire [1:0] s_st_rd_group,
  input wire s_st_rd_zero,
  output wire m_st_rd_valid,
  output wire [255:0] m_st_rd_data,
  input wire s_pm_rd_valid,
  output wire s_pm_rd_ready,
  input wire [5:0] s_pm_rd_preg,
  input wire [1:0] s_pm_rd_group,
  input wire s_pm_rd_zero,
  output wire m_pm_rd_valid,
  output wire [255:0] m_pm_rd_data,
  input wire s_ld_wr_valid,
  output wire s_ld_wr_ready,
  input wire [5:0] s_ld_wr_preg,
  input wire [1:0] s_ld_wr_group,
  input wire [255:0] s_ld_wr_data,
  input wire [31:0] s_ld_wr_strb,
  input wire s_ld_wr_final,
  input wire s_pm_wr_valid,
  output wire s_pm_wr_ready,
  input wire [5:0] s_pm_wr_preg,
  input wire [1:0] s_pm_wr_group,
  input wire [255:0] s_pm_wr_data,
  input wire [31:0] s_pm_wr_strb,
  input wire s_pm_wr_final,
  output wire [`BV_LANE_CLASSES-1:0] m_rdone_valid,
  output wire [`BV_LANE_CLASSES*5-1:0] m_rdone_rob,
  output wire [`BV_LANE_CLASSES-1:0] m_done_valid,
  output wire [`BV_LANE_CLASSES*5-1:0] m_done_rob,
  output wire [`BV_LANE_CLASSES*5-1:0] m_done_fflags,
  output wire [`BV_LANE_CLASSES-1:0] m_done_vxsat,
  output wire [`BV_LCMD_W*4-1:0] m_lane_cmd,
  input wire [`BV_LRET_W*4-1:0] s_lane_ret,
  output wire m_idle
);

  assign s_gop_ready = 0;
  assign m_wake_valid = 0;
  assign m_wake_preg = 0;
  assign m_wake_group = 0;
  assign s_ld_rd_ready = 0;
  assign m_ld_rd_valid = 0;
  assign m_ld_rd_data = 0;
  assign s_st_rd_ready = 0;
  assign m_st_rd_valid = 0;
  assign m_st_rd_data = 0;
  assign s_pm_rd_ready = 0;
  assign m_pm_rd_valid = 0;
  assign m_pm_rd_data = 0;
  assign s_ld_wr_ready = 0;
  assign s_pm_wr_ready = 0;
  assign m_rdone_valid = 0;
  assign m_rdone_rob = 0;
  assign m_done_valid = 0;
  assign m_done_rob = 0;
  assign m_done_fflags = 0;
  assign m_done_vxsat = 0;
  assign m_lane_cmd = 0;
  assign m_idle = 1'b1;

endmodule
