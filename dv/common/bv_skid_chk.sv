// Handshake checks for the register slice.
module bv_skid_chk #(
    parameter WIDTH = 8
) (
    input wire             clk,
    input wire             rst,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data
);

  // A flush through rst empties the slice at the next edge, so its output need not be held.
  a_out_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_valid && !m_ready && !rst |=> m_valid && $stable(
      m_data
  ));
  a_ready_after_drain :
  assert property (@(posedge clk) disable iff (rst) !m_valid |-> s_ready);
  a_reset_empty :
  assert property (@(posedge clk) rst |=> !m_valid && s_ready);

endmodule

bind bv_skid bv_skid_chk #(.WIDTH(WIDTH)) u_bv_skid_chk (.*);
