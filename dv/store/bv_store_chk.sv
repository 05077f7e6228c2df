// Release, status and request checks inside the store unit.
module bv_store_chk #(
    parameter PA_W = 48
) (
    input wire            clk,
    input wire            rst,
    input wire            s_uop_ready,
    input wire            kill_reg,
    input wire [    31:0] kill_mask_reg,
    input wire            killed_reg,
    input wire            m_tlb_valid,
    input wire            mask_read,
    input wire            idx_read,
    input wire            m_rf_rd_valid,
    input wire            m_rf_rd_ready,
    input wire [     5:0] m_rf_rd_preg,
    input wire [     1:0] m_rf_rd_group,
    input wire            m_wr_valid,
    input wire [PA_W-1:0] m_wr_addr,
    input wire [    31:0] m_wr_strb,
    input wire            m_status_valid,
    input wire            m_done_valid,
    input wire            m_rdone_valid,
    input wire [     4:0] m_rdone_rob,
    input wire [PA_W-7:0] m_stchk_line,
    input wire            s_stchk_block,
    input wire            m_idle,
    input wire            retired_reg,
    input wire [     4:0] rob_reg,
    input wire [     4:0] head_rob,
    input wire            hull_known_reg,
    input wire [     3:0] state_reg
);

  // RESET
  a_no_entry_in_reset :
  assert property (@(posedge clk) rst |-> !s_uop_ready);

  // RELEASE AFTER RETIREMENT
  a_write_retired :
  assert property (@(posedge clk) disable iff (rst) m_wr_valid |-> retired_reg || head_rob != rob_reg);
  a_write_checked :
  assert property (@(posedge clk) disable iff (rst) m_wr_valid |->
      !s_stchk_block && m_stchk_line == m_wr_addr[PA_W-1:6] && m_wr_strb != 0);

  // ONE REPORT EACH
  a_status_pulse :
  assert property (@(posedge clk) disable iff (rst) m_status_valid |=> !m_status_valid);
  // Stores in the data phase and the front can report in consecutive cycles.
  a_rdone_pulse :
  assert property (@(posedge clk) disable iff (rst) m_rdone_valid |=>
      !m_rdone_valid || m_rdone_rob != $past(m_rdone_rob));
  a_status_hull :
  assert property (@(posedge clk) disable iff (rst) m_status_valid |-> hull_known_reg);

  // REGISTER READS
  a_read_stable :
  assert property (@(posedge clk) disable iff (rst) m_rf_rd_valid && !m_rf_rd_ready && !kill_reg |=>
      m_rf_rd_valid && $stable(
      {m_rf_rd_preg, m_rf_rd_group}
  ));

  // KILL
  // The registered kill marks the front store, and from the next cycle it neither reports,
  // looks up nor reads.
  a_kill_marks :
  assert property (@(posedge clk) disable iff (rst)
      kill_reg && kill_mask_reg[rob_reg] && state_reg != 4'd0 && !retired_reg |=> killed_reg);
  a_killed_silent :
  assert property (@(posedge clk) disable iff (rst) killed_reg && state_reg != 4'd0 |->
      !m_status_valid && !m_tlb_valid && !mask_read && !idx_read);

  // IDLE
  a_idle_front :
  assert property (@(posedge clk) disable iff (rst) m_idle |-> state_reg == 4'd0);

endmodule

bind bv_store bv_store_chk #(.PA_W(PA_W)) u_bv_store_chk (.*);
