`include "bv_defs.vh"

module bv_sched_chk (
    input wire                                  clk,
    input wire                                  rst,
    input wire                                  s_uop_valid,
    input wire                                  s_uop_ready,
    input wire                                  s_kill,
    input wire [                          31:0] s_kill_mask,
    input wire [          `BV_LANE_CLASSES-1:0] m_gop_valid,
    input wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] m_gop,
    input wire                                  m_ld_valid,
    input wire [                 `BV_UOP_W-1:0] m_ld_uop,
    input wire                                  m_st_valid,
    input wire [                 `BV_UOP_W-1:0] m_st_uop,
    input wire                                  m_pm_valid,
    input wire [                 `BV_UOP_W-1:0] m_pm_uop,
    input wire                                  m_stq_valid,
    input wire                                  m_idle
);

  // IDLE MEANS EMPTY
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst) m_idle |->
      !m_gop_valid && !m_ld_valid && !m_st_valid && !m_pm_valid && !m_stq_valid);
  a_reset_idle :
  assert property (@(posedge clk) rst |=> m_idle);
  a_store_head :
  assert property (@(posedge clk) disable iff (rst) m_st_valid |-> m_stq_valid);

  // GROUP-OP FIELDS
  genvar c;
  generate
    for (c = 0; c < `BV_LANE_CLASSES; c = c + 1) begin : g_class
      wire [`BV_GOP_W-1:0] gop = m_gop[c*`BV_GOP_W+:`BV_GOP_W];
      a_first_step :
      assert property (@(posedge clk) disable iff (rst) m_gop_valid[c] |->
          gop[`BV_GOP_FIRST] == (gop[`BV_GOP_STEP] == 0));
      a_not_killed :
      assert property (@(posedge clk) disable iff (rst) m_gop_valid[c] && s_kill |->
          !s_kill_mask[gop[`BV_GOP_ROB]]);
    end
  endgenerate

  // WHOLE ENTRIES ARE NOT OFFERED WHILE KILLED
  a_load_not_killed :
  assert property (@(posedge clk) disable iff (rst) m_ld_valid && s_kill |->
      !s_kill_mask[m_ld_uop[`BV_UOP_ROB]]);
  a_store_not_killed :
  assert property (@(posedge clk) disable iff (rst) m_st_valid && s_kill |->
      !s_kill_mask[m_st_uop[`BV_UOP_ROB]]);
  a_perm_not_killed :
  assert property (@(posedge clk) disable iff (rst) m_pm_valid && s_kill |->
      !s_kill_mask[m_pm_uop[`BV_UOP_ROB]]);
  a_ready_known :
  assert property (@(posedge clk) disable iff (rst) s_uop_valid |-> !$isunknown(s_uop_ready));

endmodule

bind bv_sched bv_sched_chk u_bv_sched_chk (.*);
