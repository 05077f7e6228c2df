// Carry-save reduction of partial-product rows by levels of 3:2 counters.
module bv_mul_csa #(
    parameter WIDTH = 128,
    parameter ROWS_IN = 36,
    parameter LEVELS = 3,
    parameter ROWS_OUT = 11
) (
    input  wire [ ROWS_IN*WIDTH-1:0] s_rows,
    input  wire [         WIDTH-1:0] s_carry_keep,
    output wire [ROWS_OUT*WIDTH-1:0] m_rows
);

  // Each level turns every three rows into two and passes the rest through.
  function integer rows_after;
    input integer rows;
    input integer levels;
    integer level;
    begin
      rows_after = rows;
      for (level = 0; level < levels; level = level + 1) begin
        rows_after = rows_after - rows_after / 3;
      end
    end
  endfunction

  wire [ROWS_IN*WIDTH-1:0] level_rows[0:LEVELS];

  assign level_rows[0] = s_rows;

  genvar l;
  genvar g;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      localparam integer IN = rows_after(ROWS_IN, l);
      localparam integer GROUPS = IN / 3;
      localparam integer PASS = IN - 3 * GROUPS;
      localparam integer OUT = 2 * GROUPS + PASS;

      for (g = 0; g < GROUPS; g = g + 1) begin : g_counter
        wire [WIDTH-1:0] a = level_rows[l][(3*g)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] b = level_rows[l][(3*g+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] c = level_rows[l][(3*g+2)*WIDTH+:WIDTH];
        wire [WIDTH-2:0] carry = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
            (b[WIDTH-2:0] & c[WIDTH-2:0]);

        // A carry into the first bit of a field is dropped, so each field stays modulo its width.
        assign level_rows[l+1][(2*g)*WIDTH+:WIDTH]   = a ^ b ^ c;
        assign level_rows[l+1][(2*g+1)*WIDTH+:WIDTH] = {carry, 1'b0} & s_carry_keep;
      end

      if (PASS > 0) begin : g_pass
        wire [PASS*WIDTH-1:0] rest = level_rows[l][3*GROUPS*WIDTH+:PASS*WIDTH];
        assign level_rows[l+1][2*GROUPS*WIDTH+:PASS*WIDTH] = rest;
      end

      if (OUT < ROWS_IN) begin : g_unused
        assign level_rows[l+1][ROWS_IN*WIDTH-1:OUT*WIDTH] = {(ROWS_IN - OUT) * WIDTH{1'b0}};
      end
    end
  endgenerate

  assign m_rows = level_rows[LEVELS][ROWS_OUT*WIDTH-1:0];

  // Rows above the final count are constant zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rows = ^level_rows[LEVELS];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
