// Stub of bv_dispatch: final ports, placeholder body.
`include "bv_defs.vh"

module bv_dispatch #(
    parameter TAG_W = 8
) (
  input wire clk,
  input wire rst,
  input wire s_insn_valid,
  output wire s_insn_ready,
  input wire [31:0] s_insn_bits,
  input wire [TAG_W-1:0] s_insn_tag,
  input wire [63:0] s_insn_rs1,
  input wire [63:0] s_insn_rs2,
  input wire [63:0] s_insn_frs1,
  input wire [2:0] s_insn_frm,
  input wire [1:0] s_insn_vxrm,
  input wire [10:0] s_insn_vstart,
  input wire [1:0] s_insn_priv,
  input wire s_insn_sum,
  input wire s_insn_mxr,
  output wire m_status_valid,
  input wire m_status_ready,
  output wire [TAG_W-1:0] m_status_tag,
  output wire m_status_trap,
  output wire [4:0] m_status_cause,
  output wire [63:0] m_status_tval,
  output wire [10:0] m_status_vstart,
  output wire m_status_vl_valid,
  output wire [10:0] m_status_vl,
  output wire m_result_valid,
  output wire [TAG_W-1:0] m_result_tag,
  output wire m_result_fp,
  output wire [63:0] m_result_data,
  output wire m_result_vcfg,
  output wire [10:0] m_result_vl,
  output wire [63:0] m_result_vtype,
  input wire s_retire_valid,
  input wire s_kill,
  output wire m_done_valid,
  output wire [TAG_W-1:0] m_done_tag,
  output wire [4:0] m_done_fflags,
  output wire m_done_vxsat,
  output wire m_uop_valid,
  input wire m_uop_ready,
  output wire [`BV_UOP_W-1:0] m_uop,
  output wire m_sbclr_valid,
  output wire [5:0] m_sbclr_preg,
  output wire m_kill,
  output wire [31:0] m_kill_mask,
  output wire m_retire_valid,
  output wire [4:0] m_retire_rob,
  output wire [4:0] m_rob_head,
  input wire [`BV_LANE_CLASSES-1:0] s_seq_rdone_valid,
  input wire [`BV_LANE_CLASSES*5-1:0] s_seq_rdone_rob,
  input wire [`BV_LANE_CLASSES-1:0] s_seq_done_valid,
  input wire [`BV_LANE_CLASSES*5-1:0] s_seq_done_rob,
  input wire [`BV_LANE_CLASSES*5-1:0] s_seq_done_fflags,
  input wire [`BV_LANE_CLASSES-1:0] s_seq_done_vxsat,
  input wire s_ld_status_valid,
  input wire [4:0] s_ld_status_rob,
  input wire s_ld_status_trap,
  input wire [4:0] s_ld_status_cause,
  input wire [63:0] s_ld_status_tval,
  input wire [10:0] s_ld_status_vstart,
  input wire s_ld_status_vl_valid,
  input wire [10:0] s_ld_status_vl,
  input wire s_ld_rdone_valid,
  input wire [4:0] s_ld_rdone_rob,
  input wire s_ld_done_valid,
  input wire [4:0] s_ld_done_rob,
  input wire s_st_status_valid,
  input wire [4:0] s_st_status_rob,
  input wire s_st_status_trap,
  input wire [4:0] s_st_status_cause,
  input wire [63:0] s_st_status_tval,
  input wire [10:0] s_st_status_vstart,
  input wire s_st_rdone_valid,
  input wire [4:0] s_st_rdone_rob,
  input wire s_st_done_valid,
  input wire [4:0] s_st_done_rob,
  input wire s_pm_rdone_valid,
  input wire [4:0] s_pm_rdone_rob,
  input wire s_pm_done_valid,
  input wire [4:0] s_pm_done_rob,
  input wire [4:0] s_pm_done_fflags,
  input wire s_pm_done_vxsat,
  input wire s_pm_result_valid,
  output wire s_pm_result_ready,
  input wire [4:0] s_pm_result_rob,
  input wire s_pm_result_fp,
  input wire [63:0] s_pm_result_data,
  output wire m_idle
);

  assign s_insn_ready = 0;
  assign m_status_valid = 0;
  assign m_status_tag = 0;
  assign m_status_trap = 0;
  assign m_status_cause = 0;
  assign m_status_tval = 0;
  assign m_status_vstart = 0;
  assign m_status_vl_valid = 0;
  assign m_status_vl = 0;
  assign m_result_valid = 0;
  assign m_result_tag = 0;
  assign m_result_fp = 0;
  assign m_result_data = 0;
  assign m_result_vcfg = 0;
  assign m_result_vl = 0;
  assign m_result_vtype = 0;
  assign m_done_valid = 0;
  assign m_done_tag = 0;
  assign m_done_fflags = 0;
  assign m_done_vxsat = 0;
  assign m_uop_valid = 0;
  assign m_uop = 0;
  assign m_sbclr_valid = 0;
  assign m_sbclr_preg = 0;
  assign m_kill = 0;
  assign m_kill_mask = 0;
  assign m_retire_valid = 0;
  assign m_retire_rob = 0;
  assign m_rob_head = 0;
  assign s_pm_result_ready = 0;
  assign m_idle = 1'b1;

endmodule
