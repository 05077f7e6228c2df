`include "bv_defs.vh"

module bv_perm_chk (
    input wire        clk,
    input wire        rst,
    input wire        s_uop_valid,
    input wire        s_uop_ready,
    input wire        m_rd_valid,
    input wire        m_wr_valid,
    input wire [31:0] m_wr_strb,
    input wire        m_wr_final,
    input wire        m_wr_old,
    input wire        m_wr_late,
    input wire        m_result_valid,
    input wire        m_result_ready,
    input wire [63:0] m_result_data,
    input wire        m_rdone_valid,
    input wire        m_done_valid,
    input wire        m_idle
);

  // NO EMPTY WRITES
  // A write over the old register may copy the whole group, and a late write sends its strobes
  // with its data one cycle after the grant.
  a_some_bytes :
  assert property (@(posedge clk) disable iff (rst) m_wr_valid && !m_wr_old && !m_wr_late |->
      |m_wr_strb);

  // NOTHING MOVES WHILE IDLE
  // The first read of a micro-op leaves in the cycle it is accepted.
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst) m_idle |->
      !m_wr_valid && !m_result_valid && !m_done_valid && !m_rdone_valid);
  a_idle_read :
  assert property (@(posedge clk) disable iff (rst) m_idle && m_rd_valid |-> s_uop_valid);
  // A done report still on its way out keeps the unit busy, but not closed.
  a_idle_ready :
  assert property (@(posedge clk) disable iff (rst) m_idle |-> s_uop_ready);
  a_reset_idle :
  assert property (@(posedge clk) rst |=> m_idle);

  // SCALAR RESULT HELD UNTIL TAKEN
  a_result_stable :
  assert property (@(posedge clk) disable iff (rst) m_result_valid && !m_result_ready |=> $stable(
      m_result_data
  ));

endmodule

bind bv_perm bv_perm_chk u_bv_perm_chk (.*);
