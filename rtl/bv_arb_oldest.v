// Picks the oldest requester, age being the distance from the reorder-buffer head.
`include "bv_defs.vh"

module bv_arb_oldest #(
    parameter N = 8,
    parameter IDX_W = 3
) (
    input  wire [            N-1:0] s_req,
    input  wire [N*`BV_ROB_W-1:0]   s_rob,
    input  wire [  `BV_ROB_W-1:0]   s_head,
    output wire                     m_valid,
    output wire [            N-1:0] m_grant,
    output wire [        IDX_W-1:0] m_index
);

  // AGES
  wire [`BV_ROB_W-1:0] age[0:N-1];
  genvar i;
  genvar j;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_age
      assign age[i] = s_rob[i*`BV_ROB_W+:`BV_ROB_W] - s_head;
    end
  endgenerate

  // PAIRWISE COMPARE
  // A requester wins when every other requester is younger, or equally old with a higher index.
  wire [N-1:0] win;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_win
      wire [N-1:0] beats;
      for (j = 0; j < N; j = j + 1) begin : g_beat
        if (i == j) begin : g_self
          assign beats[j] = 1'b1;
        end else if (j < i) begin : g_low
          assign beats[j] = ~s_req[j] | (age[i] < age[j]);
        end else begin : g_high
          assign beats[j] = ~s_req[j] | (age[i] <= age[j]);
        end
      end
      assign win[i] = s_req[i] & (&beats);
    end
  endgenerate

  // ENCODE
  reg [IDX_W-1:0] index;
  integer k;
  always @(*) begin
    index = {IDX_W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (win[k]) begin
        index = k[IDX_W-1:0];
      end
    end
  end

  assign m_valid = |s_req;
  assign m_grant = win;
  assign m_index = index;

endmodule
