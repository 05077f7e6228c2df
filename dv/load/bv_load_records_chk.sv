// Invariant of the gather engine's records: a record goes once, applied or dropped.
module bv_load_records_chk (
    input wire clk,
    input wire rst,
    input wire s_elem_apply,
    input wire elem_dead
);

  a_record_once :
  assert property (@(posedge clk) disable iff (rst) !(s_elem_apply && elem_dead));

endmodule

bind bv_load_records bv_load_records_chk u_bv_load_records_chk (.*);
