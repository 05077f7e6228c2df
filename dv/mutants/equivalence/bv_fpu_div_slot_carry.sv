`include "bv_defs.vh"

module bv_fpu_div_slot_carry (
    input wire              clk,
    input wire              s_unpack,
    input wire              s_init,
    input wire              s_iterate,
    input wire              s_finish,
    input wire              s_sqrt_in,
    input wire [       2:0] s_rm,
    input wire [`WIDTH-1:0] s_a,
    input wire [`WIDTH-1:0] s_b
);

  // A single- or double-precision quotient never rounds up to 2.0. The divider run is
  // driven as in the miter. A reset task checks the invariant in the first cycle after reset,
  // and each other task starts from any state that meets it within its range of steps and
  // checks it one cycle later, so together they prove it in every cycle of every run.
  localparam [1:0] FORMAT = `FORMAT;
  localparam [5:0] ITERATIONS = `ITERATIONS;
  localparam P = (`WIDTH == 64) ? 53 : (`WIDTH == 32) ? 24 : 11;
  localparam F = (`WIDTH == 64) ? 55 : (`WIDTH == 32) ? 27 : 13;
  localparam R = F + 4;
  localparam KEPT = (FORMAT == 2'd1) ? 11 : (FORMAT == 2'd2) ? 24 : 53;
  localparam [5:0] FINISH = ITERATIONS + 6'd2;

  // RUN CONTROL
`ifdef FROM_RESET
  reg [5:0] step = 6'd0;
  reg       finished = 1'b0;
`else
  reg [5:0] step;
  reg       finished;
`endif
  reg  sqrt_reg;
  reg  first = 1'b1;
  wire s_sqrt = sqrt_reg;

  always @(posedge clk) begin
    if (step != 6'd63) step <= step + 6'd1;
    if (s_unpack) sqrt_reg <= s_sqrt_in;
    if (s_finish) finished <= 1'b1;
    first <= 1'b0;
  end

  always @(*) begin
    assume (s_unpack == (step == 6'd0));
    assume (s_init == (step == 6'd1));
    assume (s_iterate == (step >= 6'd2 && step <= FINISH - 6'd1));
    assume (s_finish == (step == FINISH));
  end

  wire [`WIDTH-1:0] result;
  wire [       4:0] fflags;

  bv_fpu_div_slot #(
      .WIDTH(`WIDTH)
  ) u_slot (
      .clk      (clk),
      .s_unpack (s_unpack),
      .s_init   (s_init),
      .s_iterate(s_iterate),
      .s_finish (s_finish),
      .s_format (FORMAT),
      .s_sqrt   (s_sqrt),
      .s_rm     (s_rm),
      .s_a      (s_a),
      .s_b      (s_b),
      .m_result (result),
      .m_fflags (fflags)
  );

  // RESIDUAL AND QUOTIENT
  // After n iterations the quotient Q has 2n digits and the residual W is 2^2n (X - Q D) in
  // the divider's fixed point. K is the quotient whose kept bits are all ones, and its digits
  // below them are zero. G is the residual that K would leave, written out so that no product
  // of two variables appears. W - G = T D, where K - Q is T times the weight of the last
  // digit. T stays 0 or 1 over the kept bits, and each zero digit after them can lower it.
  wire regular = !(u_slot.a_nan_reg | u_slot.b_nan_reg | u_slot.a_inf_reg |
      u_slot.b_inf_reg | u_slot.a_zero_reg | u_slot.b_zero_reg) && !sqrt_reg;
  wire [5:0] n = step - 6'd2;
  wire running = step >= 6'd2 && step <= FINISH;
  wire [F:0] position = {2'b01, {(F - 1) {1'b0}}} >> {n, 1'b0};
  wire [R-1:0] residual = u_slot.sum_reg + u_slot.carry_reg;

  wire signed [127:0] w = {{(128 - R) {residual[R-1]}}, residual};
  wire signed [127:0] x = {{(128 - R) {1'b0}}, u_slot.dividend};
  wire signed [127:0] d = {{(128 - R) {1'b0}}, u_slot.divisor_reg};
  wire signed [127:0] p = {{(127 - F) {1'b0}}, u_slot.position_reg};
  wire signed [127:0] q = {{(127 - F) {1'b0}}, u_slot.root_reg};
  wire signed [127:0] q_minus = {{(127 - F) {1'b0}}, u_slot.root_minus_reg};
  wire [6:0] digits = {n, 1'b0};
  wire [6:0] ones = digits < KEPT ? digits : KEPT;
  wire signed [127:0] k = (128'sd1 <<< F) - (128'sd1 <<< (F - ones));
  wire signed [127:0] g = ((x - d) <<< digits) + (d <<< (digits - ones));

  // INVARIANT
  // A format narrower than the slot leaves the low significand bits zero, and the end of the
  // run relies on it.
  wire [P-1:0] unused_bits = ~({P{1'b1}} << (P - KEPT));
  reg holds;

  always @(*) begin
    holds = finished == (step > FINISH);
    if (step >= 6'd1) begin
      holds = holds && u_slot.kept_mask == {F{1'b1}} << (F - KEPT);
      holds = holds && (!regular || (u_slot.a_sig_reg[P-1] && u_slot.b_sig_reg[P-1]));
      holds = holds && (u_slot.a_sig_reg & unused_bits) == 0;
      holds = holds && (u_slot.b_sig_reg & unused_bits) == 0;
    end
    if (step >= 6'd2) begin
      holds = holds && u_slot.divisor_reg == u_slot.divisor;
      holds = holds && (sqrt_reg || u_slot.special_reg == !regular);
    end
    if (running && regular) begin
      holds = holds && u_slot.position_reg == position;
      holds = holds && w >= -d && w <= d;
      if (n == 6'd0) holds = holds && q == 0 && q_minus == 0;
      else holds = holds && q_minus + 2 * p == q && (q & (2 * p - 1)) == 0;
      holds = holds && ((q == k && w == g) || (q + 2 * p == k && w == g + d) ||
          (digits > KEPT && q == k + 2 * p && w == g - d) ||
          (digits > KEPT + 1 && q == k + 4 * p && w == g - 2 * d) ||
          (digits > KEPT + 1 && q == k + 6 * p && w == g - 3 * d) || q + 4 * p <= k);
    end
    if (finished && regular) begin
      holds = holds && (!(&(u_slot.frac_reg | ~u_slot.kept_mask)) ||
          !(u_slot.round_reg | u_slot.low_reg | u_slot.remainder_nonzero_reg));
    end
  end

  // The claim that the miter assumes
  wire no_carry = !finished || sqrt_reg || u_slot.special_reg || !u_slot.rounded[F];

`ifdef FROM_RESET
  always @(*) if (first) assert (holds);
`else
  always @(*) begin
    if (first) begin
      assume (holds && step >= `FIRST_STEP && step <= `LAST_STEP);
    end else begin
      assert (holds && no_carry);
    end
  end
`endif

endmodule
