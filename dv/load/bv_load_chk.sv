// Port protocol and generation checks for the engines of the load unit.
module bv_load_chk (
    input wire         clk,
    input wire         rst,
    input wire         kill_back,
    input wire         s_uop_ready,
    input wire         m_tlb_valid,
    input wire         m_rd_valid,
    input wire         s_ldchk_block,
    input wire         m_rf_rd_valid,
    input wire         m_rf_wr_valid,
    input wire         m_rf_wr_ready,
    input wire [  5:0] m_rf_wr_preg,
    input wire [  1:0] m_rf_wr_group,
    input wire [255:0] m_rf_wr_data,
    input wire [ 31:0] m_rf_wr_strb,
    input wire         m_rf_wr_final,
    input wire         m_status_valid,
    input wire         m_rdone_valid,
    input wire         m_done_valid,
    input wire         active,
    input wire         front_in_back_reg,
    input wire         back_active_reg,
    input wire [  1:0] front_gen_reg,
    input wire [  1:0] back_gen_reg
);

  // ORDERING
  a_read_unblocked :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid |-> !s_ldchk_block);

  // GROUP WRITES
  a_write_whole :
  assert property (@(posedge clk) disable iff (rst)
      m_rf_wr_valid |-> m_rf_wr_final && (&m_rf_wr_strb));
  a_write_hold :
  assert property (@(posedge clk) disable iff (rst || kill_back)
      m_rf_wr_valid && !m_rf_wr_ready |=> m_rf_wr_valid && $stable(
      m_rf_wr_preg
  ) && $stable(
      m_rf_wr_group
  ) && $stable(
      m_rf_wr_data
  ));

  // GENERATIONS
  // Records and read tracks are matched to the write side by generation alone.
  a_front_gen_own :
  assert property (@(posedge clk) disable iff (rst)
      active && !front_in_back_reg && back_active_reg |-> front_gen_reg != back_gen_reg);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk)
      rst |-> !s_uop_ready && !m_tlb_valid && !m_rd_valid && !m_rf_rd_valid && !m_rf_wr_valid &&
      !m_status_valid && !m_rdone_valid && !m_done_valid);
  a_release_closed :
  assert property (@(posedge clk) !rst && $past(rst) |-> !s_uop_ready);

endmodule

bind bv_load_line bv_load_chk u_bv_load_chk (.*);
bind bv_load_gather bv_load_chk u_bv_load_chk (.*);

// Done of the line engine waits for nothing but its status once every group is written.
module bv_load_line_done_chk (
    input wire clk,
    input wire rst,
    input wire back_quiet,
    input wire written,
    input wire back_same_reg,
    input wire status_sent_reg,
    input wire status_now,
    input wire done_now
);

  a_done_at_last_write :
  assert property (@(posedge clk) disable iff (rst || back_quiet)
      written && (!back_same_reg || status_sent_reg || status_now) |-> done_now)
  else $error("line engine: every group written but no done");

endmodule

bind bv_load_line bv_load_line_done_chk u_bv_load_line_done_chk (.*);
