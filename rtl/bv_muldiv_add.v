// Two-operand adder of the multiply-divide datapaths.
module bv_muldiv_add #(
    parameter WIDTH = 89
) (
    input  wire [WIDTH-1:0] s_a,
    input  wire [WIDTH-1:0] s_b,
    output wire [WIDTH-1:0] m_sum
);

  // Each add is an instance of its own so that synthesis does not share one adder behind a
  // multiplexer, which puts the select fanout in front of the carry chain.
  assign m_sum = s_a + s_b;

endmodule
