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
    input wire                                  m_idle,
    input wire [          `BV_LANE_CLASSES-1:0] m_ahead_valid,
    input wire [`BV_LANE_CLASSES*`BV_AHD_W-1:0] m_ahead,
    input wire [                         255:0] board_reg
);

  // KILL APPLIED
  // Mask of the kill broadcast BV_KILL_APPLY_CYCLES cycles ago, from when the unit no longer
  // offers what it hit.
  logic [31:0] kill_seen[`BV_KILL_APPLY_CYCLES];
  always @(posedge clk) begin
    if (rst) begin
      foreach (kill_seen[i]) kill_seen[i] <= '0;
    end else begin
      kill_seen[0] <= s_kill ? s_kill_mask : '0;
      for (int i = 1; i < `BV_KILL_APPLY_CYCLES; i++) kill_seen[i] <= kill_seen[i-1];
    end
  end
  wire [31:0] applied = kill_seen[`BV_KILL_APPLY_CYCLES-1];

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
      assert property (@(posedge clk) disable iff (rst) m_gop_valid[c] |->
          !applied[gop[`BV_GOP_ROB]]);
    end
  endgenerate

  // READ-AHEAD DESCRIPTORS
  // An operand shown ready must have had its wake at least two cycles before, so that its
  // write has landed by the cycle it is shown in.
  logic [255:0] board_before;
  always @(posedge clk) board_before <= board_reg;

  generate
    for (c = 0; c < `BV_LANE_CLASSES; c = c + 1) begin : g_ahead
      wire [`BV_AHD_W-1:0] ahead = m_ahead[c*`BV_AHD_W+:`BV_AHD_W];
      a_ahead_not_killed :
      assert property (@(posedge clk) disable iff (rst) m_ahead_valid[c] |->
          !applied[ahead[`BV_AHD_ROB]]);
      a_ahead_vs1_written :
      assert property (@(posedge clk) disable iff (rst) m_ahead_valid[c] && ahead[`BV_AHD_R1] |->
          &board_before[{ahead[`BV_AHD_P1], 2'b00}+:4]);
      a_ahead_vs2_written :
      assert property (@(posedge clk) disable iff (rst) m_ahead_valid[c] && ahead[`BV_AHD_R2] |->
          &board_before[{ahead[`BV_AHD_P2], 2'b00}+:4]);
      a_ahead_old_written :
      assert property (@(posedge clk) disable iff (rst) m_ahead_valid[c] && ahead[`BV_AHD_ROLD] |->
          &board_before[{ahead[`BV_AHD_POLD], 2'b00}+:4]);
    end
  endgenerate

  // WHOLE ENTRIES ARE NOT OFFERED ONCE THE KILL IS APPLIED
  a_load_not_killed :
  assert property (@(posedge clk) disable iff (rst) m_ld_valid |-> !applied[m_ld_uop[`BV_UOP_ROB]]);
  a_store_not_killed :
  assert property (@(posedge clk) disable iff (rst) m_st_valid |-> !applied[m_st_uop[`BV_UOP_ROB]]);
  a_perm_not_killed :
  assert property (@(posedge clk) disable iff (rst) m_pm_valid |-> !applied[m_pm_uop[`BV_UOP_ROB]]);
  a_ready_known :
  assert property (@(posedge clk) disable iff (rst) s_uop_valid |-> !$isunknown(s_uop_ready));

endmodule

bind bv_sched bv_sched_chk u_bv_sched_chk (.*);
