// Read-order and write-hold checks inside the memory port.
module bv_axi_order_chk #(
    parameter PA_W = 48
) (
    input wire         clk,
    input wire         rst,
    input wire         s_kill,
    input wire         s_rd_valid,
    input wire         s_rd_ready,
    input wire         m_rd_valid,
    input wire         m_rd_ready,
    input wire [255:0] m_rd_data,
    input wire         s_wr_valid,
    input wire         s_wr_ready,
    input wire         m_wr_done_valid,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire         m_idle,
    input wire [ 63:0] rd_busy_reg,
    input wire [ 15:0] wr_busy_reg,
    input wire [  5:0] rd_free_id,
    input wire         rd_accept,
    input wire         wr_accept,
    input wire         wr_hold
);

  // RESET
  a_no_accept_in_reset :
  assert property (@(posedge clk) rst |-> !s_rd_ready && !s_wr_ready);

  // OWNERSHIP
  a_read_id_free :
  assert property (@(posedge clk) disable iff (rst) rd_accept |-> !rd_busy_reg[rd_free_id]);
  a_write_not_held :
  assert property (@(posedge clk) disable iff (rst) wr_accept |-> !wr_hold);

  // DELIVERY
  // A beat offered in a kill cycle or the cycle after it can be taken back when the kill is
  // applied.
  reg kill_last_reg;
  always @(posedge clk) kill_last_reg <= ~rst & s_kill;

  a_beat_stable :
  assert property (@(posedge clk) disable iff (rst)
                   m_rd_valid && !m_rd_ready && !s_kill && !kill_last_reg |=> m_rd_valid && $stable(
      m_rd_data
  ));

  // B ACCOUNTING
  a_done_after_b :
  assert property (@(posedge clk) disable iff (rst) m_wr_done_valid |-> $past(
      m_axi_bvalid && m_axi_bready
  ));

  // IDLE
  a_idle_empty :
  assert property (@(posedge clk) disable iff (rst) m_idle |-> rd_busy_reg == 0 && wr_busy_reg == 0);

endmodule

bind bv_axi bv_axi_order_chk #(.PA_W(PA_W)) u_bv_axi_order_chk (.*);
