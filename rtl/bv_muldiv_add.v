// Sklansky parallel-prefix adder for the multiply-divide datapaths.
module bv_muldiv_add #(
    parameter WIDTH = 89
) (
    input  wire [WIDTH-1:0] s_a,
    input  wire [WIDTH-1:0] s_b,
    output wire [WIDTH-1:0] m_sum
);

  // The prefix is written out as gates so that synthesis keeps its log depth. Given a plain add,
  // it builds ripple blocks sized to its own estimate, which the wire-aware timing then misses.
  localparam LEVELS = $clog2(WIDTH);

  wire [WIDTH-1:0] propagate = s_a ^ s_b;
  wire [WIDTH-1:0] generate_bits = s_a & s_b;

  wire [WIDTH-1:0] group_generate[0:LEVELS];
  wire [WIDTH-1:0] group_propagate[0:LEVELS];

  assign group_generate[0]  = generate_bits;
  assign group_propagate[0] = propagate;

  genvar l;
  genvar i;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      for (i = 0; i < WIDTH; i = i + 1) begin : g_bit
        if (((i >> l) & 1) == 1) begin : g_merge
          localparam integer FROM = ((i >> l) << l) - 1;
          assign group_generate[l+1][i] = group_generate[l][i] |
              (group_propagate[l][i] & group_generate[l][FROM]);
          assign group_propagate[l+1][i] = group_propagate[l][i] & group_propagate[l][FROM];
        end else begin : g_pass
          assign group_generate[l+1][i]  = group_generate[l][i];
          assign group_propagate[l+1][i] = group_propagate[l][i];
        end
      end
    end
  endgenerate

  assign m_sum = propagate ^ {group_generate[LEVELS][WIDTH-2:0], 1'b0};

  // The top carry out and the group propagates of the last level are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_prefix = group_generate[LEVELS][WIDTH-1] ^ (^group_propagate[LEVELS]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
