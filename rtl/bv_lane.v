// Stub of bv_lane: final ports, placeholder body.
`include "bv_defs.vh"

module bv_lane #(
    parameter LANE = 0
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [`BV_LCMD_W-1:0] s_cmd,
    output wire [`BV_LRET_W-1:0] m_ret
);

  assign m_ret = 0;

endmodule
