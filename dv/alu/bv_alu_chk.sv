module bv_alu_chk (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire m_valid,
    input wire m_vxsat
);

  // LATENCY
  a_one_cycle :
  assert property (@(posedge clk) !rst |=> m_valid == $past(s_valid));

  // RESET
  a_reset_idle :
  assert property (@(posedge clk) rst |=> !m_valid && !m_vxsat);

  // VXSAT QUALIFIED
  a_vxsat_valid :
  assert property (@(posedge clk) disable iff (rst) m_vxsat |-> m_valid);

endmodule

bind bv_alu bv_alu_chk u_bv_alu_chk (.*);
