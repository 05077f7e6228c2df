// Two-operand adder of the multiply-divide datapaths, with parallel-prefix carries.
module bv_muldiv_add #(
    parameter WIDTH = 89
) (
    input  wire [WIDTH-1:0] s_a,
    input  wire [WIDTH-1:0] s_b,
    output wire [WIDTH-1:0] m_sum
);

  // Each add is an instance of its own so that synthesis does not share one adder behind a
  // multiplexer, which puts the select fanout in front of the carry chain. The carries are
  // written out as a Kogge-Stone tree because synthesis otherwise builds ripple chains here,
  // by an estimate that the sign-off timing does not confirm.
  function integer levels_for;
    input integer width;
    integer span;
    begin
      levels_for = 0;
      for (span = 1; span < width; span = span * 2) levels_for = levels_for + 1;
    end
  endfunction

  localparam LEVELS = levels_for(WIDTH);

  wire [WIDTH-1:0] generate_bits[0:LEVELS];
  wire [WIDTH-1:0] propagate_bits[0:LEVELS];

  assign generate_bits[0]  = s_a & s_b;
  assign propagate_bits[0] = s_a ^ s_b;

  genvar l;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      localparam integer SPAN = 1 << l;
      assign generate_bits[l+1] = generate_bits[l] |
          (propagate_bits[l] & {generate_bits[l][WIDTH-1-SPAN:0], {SPAN{1'b0}}});
      assign propagate_bits[l+1] = propagate_bits[l] &
          {propagate_bits[l][WIDTH-1-SPAN:0], {SPAN{1'b1}}};
    end
  endgenerate

  assign m_sum = propagate_bits[0] ^ {generate_bits[LEVELS][WIDTH-2:0], 1'b0};

  // The last group propagate is only needed for the lower bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_propagate = ^propagate_bits[LEVELS];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
