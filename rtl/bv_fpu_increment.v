// Incrementer with a log-depth carry, for the rounding and negation steps of the FP units.
`include "bv_defs.vh"

module bv_fpu_increment #(
    parameter WIDTH = 64
) (
    input  wire [WIDTH-1:0] s_value,
    input  wire             s_carry_in,
    output wire [WIDTH-1:0] m_sum,
    output wire             m_carry_out
);

  localparam LEVELS = $clog2(WIDTH + 1);

  // Bit i of level n holds the AND of the carry-in and the value bits below i, up to 2^n of them.
  wire [WIDTH:0] ones[0:LEVELS];

  assign ones[0] = {s_value, s_carry_in};

  genvar n;
  genvar i;
  generate
    for (n = 0; n < LEVELS; n = n + 1) begin : g_level
      for (i = 0; i <= WIDTH; i = i + 1) begin : g_bit
        if (i >= (1 << n)) begin : g_join
          assign ones[n+1][i] = ones[n][i] & ones[n][i-(1<<n)];
        end else begin : g_pass
          assign ones[n+1][i] = ones[n][i];
        end
      end
    end
  endgenerate

  assign m_sum = s_value ^ ones[LEVELS][WIDTH-1:0];
  assign m_carry_out = ones[LEVELS][WIDTH];

endmodule
