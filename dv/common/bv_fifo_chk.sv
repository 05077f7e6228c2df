// Handshake checks for the register FIFO.
module bv_fifo_chk #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter DEPTH_W = 2
) (
    input wire             clk,
    input wire             rst,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data,
    input wire [DEPTH_W:0] m_count
);

  // COUNT BOUNDS
  a_count_max :
  assert property (@(posedge clk) disable iff (rst) m_count <= DEPTH);
  a_valid_count :
  assert property (@(posedge clk) disable iff (rst) m_valid == (m_count != 0));

  // HANDSHAKE
  // Users also drive rst to flush the FIFO (the load unit on a kill), and a flush empties it at
  // the next edge, so an output offered in a flush cycle need not be held.
  a_out_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_valid && !m_ready && !rst |=> m_valid && $stable(
      m_data
  ));
  a_no_push_full :
  assert property (@(posedge clk) disable iff (rst) m_count == DEPTH |-> !s_ready);

  // RESET
  a_reset_empty :
  assert property (@(posedge clk) rst |=> !m_valid);

endmodule

bind bv_fifo bv_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .DEPTH_W(DEPTH_W)
) u_bv_fifo_chk (.*);
