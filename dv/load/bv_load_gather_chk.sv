// Port invariant of the gather engine: reads wait for the load check.
module bv_load_gather_chk (
    input wire clk,
    input wire rst,
    input wire m_rd_valid,
    input wire s_ldchk_block
);

  // PORTS
  a_read_unblocked :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid |-> !s_ldchk_block);

endmodule

bind bv_load_gather bv_load_gather_chk u_bv_load_gather_chk (.*);
