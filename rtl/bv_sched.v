// Stub of bv_sched: final ports, placeholder body.
`include "bv_defs.vh"

module bv_sched (
  input wire clk,
  input wire rst,
  input wire s_uop_valid,
  output wire s_uop_ready,
  input wire [`BV_UOP_W-1:0] s_uop,
  input wire s_sbclr_valid,
  input wire [5:0] s_sbclr_preg,
  input wire [3:0] s_wake_valid,
  input wire [23:0] s_wake_preg,
  input wire [7:0] s_wake_group,
  input wire s_kill,
  input wire [31:0] s_kill_mask,
  input wire [4:0] s_rob_head,
  output wire [`BV_LANE_CLASSES-1:0] m_gop_valid,
  input wire [`BV_LANE_CLASSES-1:0] m_gop_ready,
  output wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] m_gop,
  output wire m_ld_valid,
  input wire m_ld_ready,
  output wire [`BV_UOP_W-1:0] m_ld_uop,
  output wire m_st_valid,
  input wire m_st_ready,
  output wire [`BV_UOP_W-1:0] m_st_uop,
  output wire m_pm_valid,
  input wire m_pm_ready,
  output wire [`BV_UOP_W-1:0] m_pm_uop,
  output wire m_stq_valid,
  output wire [4:0] m_stq_rob,
  output wire m_idle
);

  assign s_uop_ready = 0;
  assign m_gop_valid = 0;
  assign m_gop = 0;
  assign m_ld_valid = 0;
  assign m_ld_uop = 0;
  assign m_st_valid = 0;
  assign m_st_uop = 0;
  assign m_pm_valid = 0;
  assign m_pm_uop = 0;
  assign m_stq_valid = 0;
  assign m_stq_rob = 0;
  assign m_idle = 1'b1;

endmodule
