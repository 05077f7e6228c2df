// Answer and tail checks of the store unit's data phase.
module bv_store_back_chk (
    input wire clk,
    input wire rst,
    input wire tail_beat,
    input wire data_resp,
    input wire tag_valid
);

  // Every answer to a data read finds its tag, and none arrives while a tail beat goes out.
  a_answer_tagged :
  assert property (@(posedge clk) disable iff (rst) data_resp |-> tag_valid);
  a_tail_alone :
  assert property (@(posedge clk) disable iff (rst) tail_beat |-> !data_resp);

endmodule

bind bv_store_back bv_store_back_chk u_bv_store_back_chk (.*);
