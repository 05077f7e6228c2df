// One element of the iterative FP divider: radix-2 SRT with a carry-save residual, two digits a cycle.
`include "bv_defs.vh"

module bv_fpu_div_slot #(
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire             s_unpack,
    input  wire             s_init,
    input  wire             s_iterate,
    input  wire             s_finish,
    input  wire [      1:0] s_format,   // 1 half, 2 single, 3 double
    input  wire             s_sqrt,
    input  wire [      2:0] s_rm,
    input  wire [WIDTH-1:0] s_a,        // dividend or radicand
    input  wire [WIDTH-1:0] s_b,        // divisor
    output reg  [WIDTH-1:0] m_result,
    output reg  [      4:0] m_fflags
);

  // Significand bits, quotient digits, residual fraction bits and residual width
  localparam P = (WIDTH == 64) ? 53 : (WIDTH == 32) ? 24 : 11;
  localparam DIGITS = (WIDTH == 64) ? 54 : (WIDTH == 32) ? 26 : 12;
  localparam F = DIGITS + 1;
  localparam R = F + 4;
  localparam EXP_W = 13;

  localparam [1:0] FMT_H = 2'd1;
  localparam [1:0] FMT_S = 2'd2;

  localparam [2:0] RM_RNE = 3'd0;
  localparam [2:0] RM_RTZ = 3'd1;
  localparam [2:0] RM_RDN = 3'd2;
  localparam [2:0] RM_RUP = 3'd3;

  // FORMAT CONSTANTS
  reg [EXP_W-1:0] bias;
  reg [EXP_W-1:0] exp_ones;
  reg [F-1:0] format_kept;  // significand bits of the format, below the binary point
  always @(*) begin
    case (s_format)
      FMT_H: begin
        bias = 13'd15;
        exp_ones = 13'd31;
        format_kept = {F{1'b1}} << (F - 11);
      end
      FMT_S: begin
        bias = 13'd127;
        exp_ones = 13'd255;
        format_kept = {F{1'b1}} << ((F > 24) ? F - 24 : 0);
      end
      default: begin
        bias = 13'd1023;
        exp_ones = 13'd2047;
        format_kept = {F{1'b1}} << ((F > 53) ? F - 53 : 0);
      end
    endcase
  end

  // The format holds for the whole run, so the rounding reads its masks from registers.
  reg [F-1:0] kept_mask;
  reg [EXP_W-1:0] exp_ones_reg;

  always @(posedge clk) begin
    if (s_unpack) begin
      kept_mask <= format_kept;
      exp_ones_reg <= exp_ones;
    end
  end

  wire [F-1:0] unit = kept_mask & ~(kept_mask << 1);
  wire [F-1:0] round_position = ~kept_mask & (kept_mask >> 1);
  wire [F-1:0] sticky_positions = ~kept_mask >> 1;

  wire [EXP_W-1:0] emin = 13'd1 - bias;

  // UNPACK
  // The significand is left-aligned in P bits with the leading one on top, whatever the format.
  // A slot narrower than double never sees the wider formats, so part of the word goes unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function [P+EXP_W+4:0] unpack;
    input [WIDTH-1:0] raw;
    input [1:0] format;
    reg [63:0] wide;
    reg [63:0] mantissa_left;
    reg sign;
    reg [10:0] exponent;
    reg [P-2:0] mantissa;
    reg exp_ones_f;
    reg exp_zero_f;
    reg [EXP_W-1:0] bias_f;
    reg [5:0] zeros;
    reg [P-1:0] significand;
    reg [EXP_W-1:0] unbiased;
    integer bit_index;
    begin
      wide = 64'd0;
      wide[WIDTH-1:0] = raw;
      case (format)
        FMT_H: begin
          sign = wide[15];
          exponent = {6'd0, wide[14:10]};
          mantissa_left = {wide[9:0], 54'd0};
          exp_ones_f = &wide[14:10];
          bias_f = 13'd15;
        end
        FMT_S: begin
          sign = wide[31];
          exponent = {3'd0, wide[30:23]};
          mantissa_left = {wide[22:0], 41'd0};
          exp_ones_f = &wide[30:23];
          bias_f = 13'd127;
        end
        default: begin
          sign = wide[63];
          exponent = wide[62:52];
          mantissa_left = {wide[51:0], 12'd0};
          exp_ones_f = &wide[62:52];
          bias_f = 13'd1023;
        end
      endcase
      mantissa = mantissa_left[63-:P-1];
      exp_zero_f = (exponent == 11'd0);
      zeros = 6'd0;
      for (bit_index = 0; bit_index < P - 1; bit_index = bit_index + 1) begin
        if (mantissa[bit_index]) zeros = P[5:0] - 6'd2 - bit_index[5:0];
      end
      if (exp_zero_f) begin
        significand = {mantissa, 1'b0} << zeros;
        unbiased = 13'd1 - bias_f - {7'd0, zeros} - 13'd1;
      end else begin
        significand = {1'b1, mantissa};
        unbiased = {2'd0, exponent} - bias_f;
      end
      // sign, NaN, quiet bit, infinity, zero, exponent, significand
      unpack = {
        sign,
        exp_ones_f & (|mantissa),
        mantissa[P-2],
        exp_ones_f & ~(|mantissa),
        exp_zero_f & ~(|mantissa),
        unbiased,
        significand
      };
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  wire [P+EXP_W+4:0] a_fields = unpack(s_a, s_format);
  wire [P+EXP_W+4:0] b_fields = unpack(s_b, s_format);

  reg a_sign_reg;
  reg a_nan_reg;
  reg a_quiet_reg;
  reg a_inf_reg;
  reg a_zero_reg;
  reg [EXP_W-1:0] a_exp_reg;
  reg [P-1:0] a_sig_reg;
  reg b_sign_reg;
  reg b_nan_reg;
  reg b_quiet_reg;
  reg b_inf_reg;
  reg b_zero_reg;
  reg [EXP_W-1:0] b_exp_reg;
  reg [P-1:0] b_sig_reg;

  always @(posedge clk) begin
    if (s_unpack) begin
      {a_sign_reg, a_nan_reg, a_quiet_reg, a_inf_reg, a_zero_reg, a_exp_reg, a_sig_reg} <= a_fields;
      {b_sign_reg, b_nan_reg, b_quiet_reg, b_inf_reg, b_zero_reg, b_exp_reg, b_sig_reg} <= b_fields;
    end
  end

  // SPECIAL CASES
  wire a_snan = a_nan_reg & ~a_quiet_reg;
  wire b_snan = b_nan_reg & ~b_quiet_reg;
  reg  special;
  reg  special_nan;
  reg  special_inf;
  reg  special_invalid;
  reg  special_divzero;
  reg  result_sign;

  always @(*) begin
    special_nan = 1'b0;
    special_inf = 1'b0;
    special_invalid = 1'b0;
    special_divzero = 1'b0;
    if (s_sqrt) begin
      result_sign = a_sign_reg;
      special = a_nan_reg | a_inf_reg | a_zero_reg | a_sign_reg;
      if (a_nan_reg) begin
        special_nan = 1'b1;
        special_invalid = a_snan;
      end else if (a_sign_reg & ~a_zero_reg) begin
        special_nan = 1'b1;
        special_invalid = 1'b1;
      end else if (a_inf_reg) begin
        special_inf = 1'b1;
      end
    end else begin
      result_sign = a_sign_reg ^ b_sign_reg;
      special = a_nan_reg | b_nan_reg | a_inf_reg | b_inf_reg | a_zero_reg | b_zero_reg;
      if (a_nan_reg | b_nan_reg) begin
        special_nan = 1'b1;
        special_invalid = a_snan | b_snan;
      end else if ((a_inf_reg & b_inf_reg) | (a_zero_reg & b_zero_reg)) begin
        special_nan = 1'b1;
        special_invalid = 1'b1;
      end else if (a_inf_reg) begin
        special_inf = 1'b1;
      end else if (b_zero_reg) begin
        special_inf = 1'b1;
        special_divzero = 1'b1;
      end
    end
  end

  // INITIAL RESIDUAL
  // Division keeps the quotient in [1/2, 1) by halving the dividend only when it is not below the
  // divisor. The square root runs on half the residual, which lets it share the division's digit
  // selection, and starts from the root 1.
  wire a_not_below = a_sig_reg >= b_sig_reg;
  wire [R-1:0] divisor = {{(R - P) {1'b0}}, b_sig_reg} << (F - P);
  wire [R-1:0] dividend = {{(R - P) {1'b0}}, a_sig_reg} << (F - P - {{(EXP_W - 1) {1'b0}}, a_not_below});
  wire a_exp_odd = a_exp_reg[0];
  wire [R-1:0] radicand_half = {{(R - P) {1'b0}}, a_sig_reg} << (F - P - 2 + {{(EXP_W - 1) {1'b0}}, a_exp_odd});
  wire [R-1:0] one_half = {{(R - 1) {1'b0}}, 1'b1} << (F - 1);
  wire [R-1:0] radicand_residual = radicand_half - one_half;

  wire [EXP_W-1:0] exp_difference = a_exp_reg - b_exp_reg;
  wire [EXP_W-1:0] quotient_exp = a_not_below ? exp_difference : exp_difference - 13'd1;
  wire [EXP_W-1:0] root_exp = {a_exp_reg[EXP_W-1], a_exp_reg[EXP_W-1:1]};

  // ITERATION
  reg [R-1:0] sum_reg;
  reg [R-1:0] carry_reg;
  reg [R-1:0] divisor_reg;
  reg [F:0] root_reg;  // Q and the on-the-fly Q minus one unit
  reg [F:0] root_minus_reg;
  reg [F:0] position_reg;
  reg special_reg;
  reg special_nan_reg;
  reg special_inf_reg;
  reg special_invalid_reg;
  reg special_divzero_reg;
  reg sign_reg;
  reg [EXP_W-1:0] exp_reg;

  // digit: 2'b01 plus one, 2'b00 zero, 2'b11 minus one
  function [1:0] select_digit;
    input [4:0] sum_top;
    input [4:0] carry_top;
    reg [4:0] estimate;
    begin
      estimate = sum_top + carry_top;
      if (!estimate[4]) select_digit = 2'b01;
      else if (estimate == 5'b11111) select_digit = 2'b00;
      else select_digit = 2'b11;
    end
  endfunction

  // one digit step: residual, root pair and position after it
  function [2*R+3*(F+1)-1:0] step;
    input [R-2:0] sum;
    input [R-2:0] carry;
    input [F:0] root;
    input [F:0] root_minus;
    input [F:0] position;
    input [R-1:0] divisor_value;
    input sqrt;
    reg [  1:0] digit;
    reg [R-1:0] term;
    reg [R-1:0] sum2;
    reg [R-1:0] carry2;
    reg [R-1:0] new_sum;
    reg [R-1:0] new_carry;
    reg [  F:0] new_root;
    reg [  F:0] new_root_minus;
    begin
      digit  = select_digit(sum[F+2:F-2], carry[F+2:F-2]);
      sum2   = {sum, 1'b0};
      carry2 = {carry, 1'b0};
      if (digit == 2'b01) begin
        term = sqrt ? ~({{(R - F - 1) {1'b0}}, root | (position >> 1)}) : ~divisor_value;
      end else if (digit == 2'b11) begin
        term = sqrt ? {{(R - F - 1) {1'b0}}, root_minus | position | (position >> 1)} : divisor_value;
      end else begin
        term = {R{1'b0}};
      end
      new_sum = sum2 ^ carry2 ^ term;
      new_carry = {
        ((sum2[R-2:0] & carry2[R-2:0]) | (sum2[R-2:0] & term[R-2:0]) |
                    (carry2[R-2:0] & term[R-2:0])),
        digit == 2'b01
      };
      case (digit)
        2'b01: begin
          new_root = root | position;
          new_root_minus = root;
        end
        2'b11: begin
          new_root = root_minus | position;
          new_root_minus = root_minus;
        end
        default: begin
          new_root = root;
          new_root_minus = root_minus | position;
        end
      endcase
      step = {new_sum, new_carry, new_root, new_root_minus, position >> 1};
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*R+3*(F+1)-1:0] first = step(
      sum_reg[R-2:0], carry_reg[R-2:0], root_reg, root_minus_reg, position_reg, divisor_reg, s_sqrt
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [R-2:0] first_sum = first[2*R+3*(F+1)-2-:R-1];  // the top bit is shifted out next
  wire [R-2:0] first_carry = first[R+3*(F+1)-2-:R-1];
  wire [F:0] first_root = first[3*(F+1)-1-:F+1];
  wire [F:0] first_root_minus = first[2*(F+1)-1-:F+1];
  wire [F:0] first_position = first[F:0];
  wire [2*R+3*(F+1)-1:0] second = step(
      first_sum, first_carry, first_root, first_root_minus, first_position, divisor_reg, s_sqrt
  );

  always @(posedge clk) begin
    if (s_init) begin
      sum_reg <= s_sqrt ? radicand_residual : dividend;
      carry_reg <= {R{1'b0}};
      divisor_reg <= divisor;
      root_reg <= s_sqrt ? {1'b1, {F{1'b0}}} : {(F + 1) {1'b0}};
      root_minus_reg <= {(F + 1) {1'b0}};
      position_reg <= {2'b01, {(F - 1) {1'b0}}};
      special_reg <= special;
      special_nan_reg <= special_nan;
      special_inf_reg <= special_inf;
      special_invalid_reg <= special_invalid;
      special_divzero_reg <= special_divzero;
      sign_reg <= result_sign;
      exp_reg <= s_sqrt ? root_exp : quotient_exp;
    end else if (s_iterate) begin
      {sum_reg, carry_reg, root_reg, root_minus_reg, position_reg} <= second;
    end
  end

  // FINISH
  // The final residual picks Q or Q minus one unit; a negative one is exact when adding back the
  // last divisor multiple gives zero. Tiny results are shifted right here, both candidates at once.
  function sum_negative;
    input [R-1:0] a;
    input [R-1:0] b;
    reg [R-2:0] carry_generate;
    reg [R-2:0] carry_propagate;
    integer span;
    integer i;
    begin
      carry_generate  = a[R-2:0] & b[R-2:0];
      carry_propagate = a[R-2:0] ^ b[R-2:0];
      for (span = 1; span < R - 1; span = span * 2) begin
        for (i = R - 2; i >= span; i = i - 1) begin
          carry_generate[i]  = carry_generate[i] | (carry_propagate[i] & carry_generate[i-span]);
          carry_propagate[i] = carry_propagate[i] & carry_propagate[i-span];
        end
      end
      sum_negative = a[R-1] ^ b[R-1] ^ carry_generate[R-2];
    end
  endfunction

  wire negative = sum_negative(sum_reg, carry_reg);
  wire [R-1:0] restore = s_sqrt ? {{(R - F - 1) {1'b0}}, root_minus_reg | position_reg} : divisor_reg;
  wire [R-1:0] restore_sum = sum_reg ^ carry_reg ^ restore;
  wire [R-1:0] restore_carry = {
    (sum_reg[R-2:0] & carry_reg[R-2:0]) | (sum_reg[R-2:0] & restore[R-2:0]) |
    (carry_reg[R-2:0] & restore[R-2:0]),
    1'b0
  };

  // A plus B is zero exactly when A xor B equals (A or B) shifted up, so no carry chain is needed.
  wire remainder_zero = (sum_reg ^ carry_reg) == {sum_reg[R-2:0] | carry_reg[R-2:0], 1'b0};
  wire restored_zero = (restore_sum ^ restore_carry) ==
      {restore_sum[R-2:0] | restore_carry[R-2:0], 1'b0};
  wire remainder_nonzero = negative ? ~restored_zero : ~remainder_zero;

  // The exponent is fixed from the setup on, so the tiny shift is ready before the last digit.
  wire [EXP_W-1:0] below_min = emin - exp_reg;
  wire tiny = $signed(exp_reg) < $signed(emin);
  wire [EXP_W-1:0] exp_base = (tiny ? emin : exp_reg) + bias - 13'd1;
  reg [5:0] shift_reg;
  reg [EXP_W-1:0] exp_base_reg;
  reg [2:0] exp_over_reg;  // exponent field with 0, 1 or 2 added reaches all ones
  reg tiny_reg;
  reg edge_reg;  // one below the normal range

  always @(posedge clk) begin
    if (s_iterate) begin
      shift_reg <= !tiny ? 6'd0 : (below_min > 13'd63) ? 6'd63 : below_min[5:0];
      exp_base_reg <= exp_base;
      exp_over_reg <= {
        exp_base + 13'd2 >= exp_ones_reg, exp_base + 13'd1 >= exp_ones_reg, exp_base >= exp_ones_reg
      };
      tiny_reg <= tiny;
      edge_reg <= exp_reg == emin - 13'd1;
    end
  end

  function [F:0] denormalize;
    input [F-1:0] value;
    input [5:0] amount;
    reg [F-1:0] remaining;
    reg [F-1:0] lost;
    begin
      remaining = value >> amount;
      lost = value & ~({F{1'b1}} << amount);
      denormalize = {remaining, |lost};
    end
  endfunction

  wire [F:0] shifted_root = denormalize(root_reg[F-1:0], shift_reg);
  wire [F:0] shifted_root_minus = denormalize(root_minus_reg[F-1:0], shift_reg);

  // full-precision rounding bits of both candidates, for the tininess test
  wire [2:0] root_full = {
    &(root_reg[F-1:0] | ~kept_mask),
    |(root_reg[F-1:0] & round_position),
    |(root_reg[F-1:0] & sticky_positions)
  };
  wire [2:0] root_minus_full = {
    &(root_minus_reg[F-1:0] | ~kept_mask),
    |(root_minus_reg[F-1:0] & round_position),
    |(root_minus_reg[F-1:0] & sticky_positions)
  };

  // rounding bits at the format's precision: lowest kept bit, round bit, bits below
  wire [2:0] root_bits = {
    |(shifted_root[F:1] & unit),
    |(shifted_root[F:1] & round_position),
    |(shifted_root[F:1] & sticky_positions) | shifted_root[0]
  };
  wire [2:0] root_minus_bits = {
    |(shifted_root_minus[F:1] & unit),
    |(shifted_root_minus[F:1] & round_position),
    |(shifted_root_minus[F:1] & sticky_positions) | shifted_root_minus[0]
  };

  reg [F-1:0] frac_reg;
  reg lsb_reg;
  reg round_reg;
  reg low_reg;
  reg remainder_nonzero_reg;
  reg ones_reg;
  reg round_full_reg;
  reg low_full_reg;

  always @(posedge clk) begin
    if (s_finish) begin
      frac_reg <= negative ? shifted_root_minus[F:1] : shifted_root[F:1];
      {lsb_reg, round_reg, low_reg} <= negative ? root_minus_bits : root_bits;
      {ones_reg, round_full_reg, low_full_reg} <= negative ? root_minus_full : root_full;
      remainder_nonzero_reg <= remainder_nonzero;
    end
  end

  // ROUND AND PACK
  function round_up;
    input [2:0] rm;
    input sign;
    input lsb;
    input round;
    input rest;
    begin
      case (rm)
        RM_RNE:  round_up = round & (rest | lsb);
        RM_RTZ:  round_up = 1'b0;
        RM_RDN:  round_up = sign & (round | rest);
        RM_RUP:  round_up = ~sign & (round | rest);
        default: round_up = round;
      endcase
    end
  endfunction

  wire sticky = low_reg | remainder_nonzero_reg;
  wire inexact = round_reg | sticky;
  wire increment = round_up(s_rm, sign_reg, lsb_reg, round_reg, sticky);

  // Both roundings are formed from the data alone and picked by the late increment. Ones below
  // the kept bits carry the added unit up to the lowest kept bit.
  wire [F-1:0] plus_low;
  wire plus_carry;

  bv_fpu_increment #(
      .WIDTH(F)
  ) u_round (
      .s_value    (frac_reg | ~kept_mask),
      .s_carry_in (1'b1),
      .m_sum      (plus_low),
      .m_carry_out(plus_carry)
  );

  wire [F:0] rounded = increment ? {plus_carry, plus_low & kept_mask} : {1'b0, frac_reg & kept_mask};
  wire [10:0] exp_field = exp_base_reg[10:0] + {9'd0, rounded[F:F-1]};
  wire unused_exp_top = ^exp_base_reg[EXP_W-1:11];
  wire overflow = exp_over_reg[rounded[F:F-1]];
  wire carry_full = ones_reg & round_up(
      s_rm, sign_reg, 1'b1, round_full_reg, low_full_reg | remainder_nonzero_reg
  );
  wire underflow = tiny_reg & inexact & ~(edge_reg & carry_full);
  wire to_infinity = (s_rm == RM_RNE) | (s_rm == 3'd4) | ((s_rm == RM_RUP) & ~sign_reg) |
      ((s_rm == RM_RDN) & sign_reg);

  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] mantissa64 = {rounded[F-2:0], {(65 - F) {1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */

  // assembled as double and moved down for the narrower formats
  reg [63:0] assembled;
  always @(*) begin
    assembled = 64'd0;
    if (special_reg) begin
      if (special_nan_reg) assembled[62:51] = 12'hfff;
      else if (special_inf_reg) assembled[62:52] = 11'h7ff;
      assembled[63] = sign_reg & ~special_nan_reg;
    end else if (overflow) begin
      assembled[63] = sign_reg;
      assembled[62:52] = to_infinity ? 11'h7ff : 11'h7fe;
      assembled[51:0] = to_infinity ? 52'd0 : {52{1'b1}};
    end else begin
      assembled[63] = sign_reg;
      assembled[62:52] = exp_field[10:0];
      assembled[51:0] = mantissa64[63:12];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] narrowed;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    case (s_format)
      FMT_H:   narrowed = {48'd0, assembled[63], assembled[56:52], assembled[51:42]};
      FMT_S:   narrowed = {32'd0, assembled[63], assembled[59:52], assembled[51:29]};
      default: narrowed = assembled;
    endcase
    m_result = narrowed[WIDTH-1:0];
    if (special_reg) begin
      m_fflags = {special_invalid_reg, special_divzero_reg, 3'd0};
    end else begin
      m_fflags = {2'b00, overflow, underflow & ~overflow, inexact | overflow};
    end
  end

endmodule
