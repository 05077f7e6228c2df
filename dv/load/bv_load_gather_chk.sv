// Invariants of the gather engine: reads wait for the load check, and records go once.
module bv_load_gather_chk (
    input wire clk,
    input wire rst,
    input wire m_rd_valid,
    input wire s_ldchk_block,
    input wire elem_apply,
    input wire elem_dead
);

  // PORTS
  a_read_unblocked :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid |-> !s_ldchk_block);
  a_record_once :
  assert property (@(posedge clk) disable iff (rst) !(elem_apply && elem_dead));

endmodule

bind bv_load_gather bv_load_gather_chk u_bv_load_gather_chk (.*);
