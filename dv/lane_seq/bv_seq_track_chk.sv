// Bound checks on completion tracking: every placed group-op finds its entry.
module bv_seq_track_chk #(
    parameter OPEN    = 8,
    parameter ENTRIES = 8
) (
    input logic               clk,
    input logic               rst,
    input logic               open_take,
    input logic               open_merge,
    input logic [   OPEN-1:0] open_free,
    input logic [   OPEN-1:0] open_hit,
    input logic               push_valid,
    input logic [ENTRIES-1:0] free_first
);

  // A micro-op's first group-op needs a free open entry, and each later one finds exactly the
  // entry that its first group-op took.
  a_open_room :
  assert property (@(posedge clk) disable iff (rst) open_take |-> open_free != '0);
  a_open_found :
  assert property (@(posedge clk) disable iff (rst) open_merge |-> $onehot(open_hit));

  // The room output keeps a report entry free for every last group-op.
  a_report_room :
  assert property (@(posedge clk) disable iff (rst) push_valid |-> free_first != '0);

endmodule

bind bv_seq_track bv_seq_track_chk #(
    .OPEN   (OPEN),
    .ENTRIES(ENTRIES)
) u_bv_seq_track_chk (
    .*
);
