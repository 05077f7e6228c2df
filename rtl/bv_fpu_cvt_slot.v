// One element of the FP conversion pipeline: unpack, normalize, align and round, then pack.
`include "bv_defs.vh"

module bv_fpu_cvt_slot #(
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] s_source,
    input  wire [     13:0] s_ctrl_unpack,  // control of the unpack cycle
    input  wire [     13:0] s_ctrl_align,   // control of the align cycle
    input  wire [     13:0] s_ctrl_pack,    // control of the pack cycle
    output reg  [WIDTH-1:0] m_result,
    output reg  [      4:0] m_fflags
);

  localparam EXP_W = 13;
  localparam SHIFT_W = 7;
  localparam [SHIFT_W-1:0] WIDTH_PLUS_ONE = WIDTH + 1;
  localparam [SHIFT_W-1:0] WIDTH_FULL = WIDTH;
  localparam [SHIFT_W-1:0] WIDTH_TOP = WIDTH - 1;
  localparam [EXP_W-1:0] TOP_EXP = WIDTH - 1;

  localparam [1:0] EST_REC = 2'd1;
  localparam [1:0] EST_RSQRT = 2'd2;

  localparam [2:0] RM_RNE = 3'd0;
  localparam [2:0] RM_RTZ = 3'd1;
  localparam [2:0] RM_RDN = 3'd2;
  localparam [2:0] RM_RUP = 3'd3;

  // CONTROL FIELDS
  // {estimate, odd, rm, dst_signed, dst_width, dst_fp, src_signed, src_width, src_fp}
  wire src_fp = s_ctrl_unpack[0];
  wire [1:0] src_width = s_ctrl_unpack[2:1];
  wire src_signed = s_ctrl_unpack[3];
  wire align_dst_fp = s_ctrl_align[4];
  wire [1:0] align_dst_width = s_ctrl_align[6:5];
  wire pack_dst_fp = s_ctrl_pack[4];
  wire [1:0] pack_dst_width = s_ctrl_pack[6:5];
  wire pack_dst_signed = s_ctrl_pack[7];
  wire [2:0] pack_rm = s_ctrl_pack[10:8];
  wire pack_odd = s_ctrl_pack[11];
  wire [1:0] pack_estimate = s_ctrl_pack[13:12];
  wire unused_ctrl = ^{s_ctrl_unpack[13:4], s_ctrl_align[11:7], s_ctrl_align[3:0], s_ctrl_pack[3:0]};

  function [EXP_W-1:0] format_bias;
    input [1:0] width;
    begin
      case (width)
        2'd1: format_bias = 13'd15;
        2'd2: format_bias = 13'd127;
        default: format_bias = 13'd1023;
      endcase
    end
  endfunction

  // Bits at and above the lowest kept significand bit of each destination format, the
  // significand being left-aligned in the slot.
  localparam LOW_H = WIDTH - 11;
  localparam LOW_S = (WIDTH > 24) ? WIDTH - 24 : 1;
  localparam LOW_D = (WIDTH > 53) ? WIDTH - 53 : 1;

  function [WIDTH-1:0] kept_mask;
    input [1:0] width;
    begin
      case (width)
        2'd1: kept_mask = {WIDTH{1'b1}} << LOW_H;
        2'd2: kept_mask = {WIDTH{1'b1}} << LOW_S;
        default: kept_mask = {WIDTH{1'b1}} << LOW_D;
      endcase
    end
  endfunction

  function round_up;
    input [2:0] rm;
    input negative;
    input lsb;
    input round;
    input rest;
    begin
      case (rm)
        RM_RNE:  round_up = round & (rest | lsb);
        RM_RTZ:  round_up = 1'b0;
        RM_RDN:  round_up = negative & (round | rest);
        RM_RUP:  round_up = ~negative & (round | rest);
        default: round_up = round;
      endcase
    end
  endfunction

  // UNPACK
  // Both kinds of source become a sign, an exponent and a left-aligned magnitude.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] wide;
  reg [63:0] mantissa_left;
  /* verilator lint_on UNUSEDSIGNAL */
  reg fp_sign;
  reg [10:0] exponent;
  reg exp_ones;
  reg [WIDTH-1:0] int_mask;
  reg int_top;
  reg [SHIFT_W-1:0] int_align;
  reg [EXP_W-1:0] int_exp;

  always @(*) begin
    wide = 64'd0;
    wide[WIDTH-1:0] = s_source;
    case (src_width)
      2'd1: begin
        fp_sign = wide[15];
        exponent = {6'd0, wide[14:10]};
        exp_ones = &wide[14:10];
        mantissa_left = {wide[9:0], 54'd0};
      end
      2'd2: begin
        fp_sign = wide[31];
        exponent = {3'd0, wide[30:23]};
        exp_ones = &wide[30:23];
        mantissa_left = {wide[22:0], 41'd0};
      end
      default: begin
        fp_sign = wide[63];
        exponent = wide[62:52];
        exp_ones = &wide[62:52];
        mantissa_left = {wide[51:0], 12'd0};
      end
    endcase
    case (src_width)
      2'd0: begin
        int_mask  = {WIDTH{1'b1}} >> (WIDTH - 8);
        int_top   = wide[7];
        int_align = WIDTH - 8;
        int_exp   = 13'd7;
      end
      2'd1: begin
        int_mask  = {WIDTH{1'b1}} >> (WIDTH - 16);
        int_top   = wide[15];
        int_align = WIDTH - 16;
        int_exp   = 13'd15;
      end
      2'd2: begin
        int_mask  = (WIDTH > 32) ? {WIDTH{1'b1}} >> (WIDTH - 32) : {WIDTH{1'b1}};
        int_top   = wide[31];
        int_align = (WIDTH > 32) ? WIDTH - 32 : 0;
        int_exp   = 13'd31;
      end
      default: begin
        int_mask  = {WIDTH{1'b1}};
        int_top   = wide[63];
        int_align = 0;
        int_exp   = 13'd63;
      end
    endcase
  end

  wire [EXP_W-1:0] source_bias = format_bias(src_width);
  wire exp_zero = (exponent == 11'd0);
  wire mantissa_nonzero = |mantissa_left;
  wire [WIDTH-1:0] fp_magnitude = {~exp_zero, mantissa_left[63-:WIDTH-1]};
  wire [EXP_W-1:0] fp_exp = (exp_zero ? 13'd1 : {2'd0, exponent}) - source_bias;
  wire int_negative = src_signed & int_top;

  // The negation keeps every bit up to the lowest one and inverts the bits above it, which
  // needs the data alone, so the sign only picks between the two afterwards.
  reg [WIDTH-1:0] ones_below;
  integer span;
  always @(*) begin
    ones_below = {s_source[WIDTH-2:0], 1'b0};
    for (span = 1; span < WIDTH; span = span * 2) begin
      ones_below = ones_below | (ones_below << span);
    end
  end

  wire [WIDTH-1:0] negated = s_source ^ ones_below;
  wire [WIDTH-1:0] int_magnitude = (int_negative ? negated : s_source) & int_mask;

  reg sign_reg;
  reg [WIDTH-1:0] magnitude_reg;
  reg [EXP_W-1:0] base_exp_reg;
  reg nan_reg;
  reg quiet_reg;
  reg inf_reg;

  always @(posedge clk) begin
    sign_reg <= src_fp ? fp_sign : int_negative;
    magnitude_reg <= src_fp ? fp_magnitude : int_magnitude << int_align;
    base_exp_reg <= src_fp ? fp_exp : int_exp;
    nan_reg <= src_fp & exp_ones & mantissa_nonzero;
    quiet_reg <= mantissa_left[63];
    inf_reg <= src_fp & exp_ones & ~mantissa_nonzero;
  end

  // NORMALIZE
  reg [SHIFT_W-1:0] zeros;
  integer k;
  always @(*) begin
    zeros = WIDTH_FULL;
    for (k = 0; k < WIDTH; k = k + 1) begin
      if (magnitude_reg[k]) zeros = WIDTH_TOP - k[SHIFT_W-1:0];
    end
  end

  reg norm_sign_reg;
  reg [WIDTH-1:0] sig_reg;
  reg [EXP_W-1:0] exp_reg;
  reg zero_reg;
  reg norm_nan_reg;
  reg norm_snan_reg;
  reg norm_inf_reg;

  always @(posedge clk) begin
    norm_sign_reg <= sign_reg;
    sig_reg <= magnitude_reg << zeros;
    exp_reg <= base_exp_reg - {{(EXP_W - SHIFT_W) {1'b0}}, zeros};
    zero_reg <= ~|magnitude_reg;
    norm_nan_reg <= nan_reg;
    norm_snan_reg <= nan_reg & ~quiet_reg;
    norm_inf_reg <= inf_reg;
  end

  // ALIGN
  // FP results shift right only when tiny; integer results shift to the binary point.
  wire [EXP_W-1:0] dst_bias = format_bias(align_dst_width);
  wire [EXP_W-1:0] dst_emin = 13'd1 - dst_bias;
  wire [WIDTH-1:0] align_kept = kept_mask(align_dst_width);
  wire [WIDTH-1:0] align_round = ~align_kept & (align_kept >> 1);
  wire [WIDTH-1:0] align_low = ~align_kept >> 1;

  wire tiny = $signed(exp_reg) < $signed(dst_emin);
  wire [EXP_W-1:0] below_min = dst_emin - exp_reg;
  wire [SHIFT_W-1:0] fp_shift = !tiny ? {SHIFT_W{1'b0}} :
      (below_min > 13'd127) ? {SHIFT_W{1'b1}} : below_min[SHIFT_W-1:0];

  wire huge = $signed(exp_reg) > $signed(TOP_EXP);
  wire [EXP_W-1:0] point_shift = TOP_EXP - exp_reg;
  wire [SHIFT_W-1:0] int_shift = huge ? {SHIFT_W{1'b0}} : ($signed(
      exp_reg
  ) < -13'sd1) ? WIDTH_PLUS_ONE : point_shift[SHIFT_W-1:0];
  wire unused_shift = ^point_shift[EXP_W-1:SHIFT_W];

  wire [SHIFT_W-1:0] shift = align_dst_fp ? fp_shift : int_shift;
  wire [WIDTH:0] spread = {sig_reg, 1'b0};
  wire [WIDTH:0] shifted = spread >> shift;
  wire lost = |(spread & ~({(WIDTH + 1) {1'b1}} << shift));

  wire full_ones = &(sig_reg | ~align_kept);
  wire full_round = |(sig_reg & align_round);
  wire full_low = |(sig_reg & align_low);

  // estimate table index and exponent
  wire [6:0] table_index = (s_ctrl_align[13:12] == EST_RSQRT) ? {~exp_reg[0], sig_reg[WIDTH-2-:6]} :
      sig_reg[WIDTH-2-:7];
  wire [6:0] table_value;

  bv_fpu_est_table u_table (
      .s_sqrt (s_ctrl_align[13:12] == EST_RSQRT),
      .s_index(table_index),
      .m_value(table_value)
  );

  wire [EXP_W-1:0] rec_exp = dst_bias - 13'd1 - exp_reg;
  wire [EXP_W-1:0] rsqrt_numerator = {dst_bias[EXP_W-2:0], 1'b1} - 13'd2 - exp_reg;
  wire [EXP_W-1:0] rsqrt_exp = {1'b0, rsqrt_numerator[EXP_W-1:1]};
  wire unused_numerator = rsqrt_numerator[0];
  wire [EXP_W-1:0] biased_in = exp_reg + dst_bias;

  reg align_sign_reg;
  reg [WIDTH:0] aligned_reg;
  reg lost_reg;
  reg [EXP_W-1:0] exp_base_reg;
  reg tiny_reg;
  reg edge_reg;
  reg ones_reg;
  reg round_full_reg;
  reg low_full_reg;
  reg huge_reg;
  reg align_zero_reg;
  reg align_nan_reg;
  reg align_snan_reg;
  reg align_inf_reg;
  reg [6:0] table_reg;
  reg [EXP_W-1:0] est_exp_reg;
  reg est_overflow_reg;

  always @(posedge clk) begin
    align_sign_reg <= norm_sign_reg;
    aligned_reg <= shifted;
    lost_reg <= lost;
    exp_base_reg <= (tiny ? dst_emin : exp_reg) + dst_bias - 13'd1;
    tiny_reg <= tiny;
    edge_reg <= exp_reg == dst_emin - 13'd1;
    ones_reg <= full_ones;
    round_full_reg <= full_round;
    low_full_reg <= full_low;
    huge_reg <= huge;
    align_zero_reg <= zero_reg;
    align_nan_reg <= norm_nan_reg;
    align_snan_reg <= norm_snan_reg;
    align_inf_reg <= norm_inf_reg;
    table_reg <= table_value;
    est_exp_reg <= (s_ctrl_align[13:12] == EST_RSQRT) ? rsqrt_exp : rec_exp;
    est_overflow_reg <= (s_ctrl_align[13:12] == EST_REC) & ($signed(biased_in) < -13'sd1);
  end

  // PACK
  wire [WIDTH-1:0] frac = aligned_reg[WIDTH:1];
  wire [WIDTH-1:0] pack_kept = kept_mask(pack_dst_width);
  wire [WIDTH-1:0] unit = pack_kept & ~(pack_kept << 1);
  wire [WIDTH-1:0] round_position = ~pack_kept & (pack_kept >> 1);
  wire [WIDTH-1:0] sticky_positions = ~pack_kept >> 1;
  wire round_bit = |(frac & round_position);
  wire sticky = lost_reg | aligned_reg[0] | |(frac & sticky_positions);
  wire sign = align_sign_reg;
  wire fp_inexact = round_bit | sticky;
  wire fp_increment = ~pack_odd & round_up(pack_rm, sign, |(frac & unit), round_bit, sticky);

  // Both roundings are formed from the data alone and picked by the late increment. Ones below
  // the kept bits carry the added unit up to the lowest kept bit.
  wire [WIDTH-1:0] plus_low;
  wire plus_carry;

  bv_fpu_increment #(
      .WIDTH(WIDTH)
  ) u_round (
      .s_value    (frac | ~pack_kept),
      .s_carry_in (1'b1),
      .m_sum      (plus_low),
      .m_carry_out(plus_carry)
  );

  wire [WIDTH:0] rounded = fp_increment ? {plus_carry, plus_low & pack_kept} :
      {1'b0, (frac & pack_kept) | ((pack_odd & fp_inexact) ? unit : {WIDTH{1'b0}})};
  wire [EXP_W-1:0] exp_field = exp_base_reg + {{(EXP_W - 2) {1'b0}}, rounded[WIDTH:WIDTH-1]};
  wire [EXP_W-1:0] pack_bias = format_bias(pack_dst_width);
  wire [EXP_W-1:0] dst_ones = {pack_bias[EXP_W-2:0], 1'b1};
  wire unused_bias = pack_bias[EXP_W-1];
  wire overflow = exp_field >= dst_ones;
  wire carry_full = ones_reg & ~pack_odd & round_up(
      pack_rm, sign, 1'b1, round_full_reg, low_full_reg | lost_reg
  );
  wire underflow = tiny_reg & fp_inexact & ~(edge_reg & carry_full);
  wire to_infinity = ~pack_odd & ((pack_rm == RM_RNE) | (pack_rm == 3'd4) |
      ((pack_rm == RM_RUP) & ~sign) | ((pack_rm == RM_RDN) & sign));

  // integer result: one adder forms the magnitude or its negation
  wire [WIDTH-1:0] whole = aligned_reg[WIDTH:1];
  wire int_increment = round_up(pack_rm, sign, whole[0], aligned_reg[0], lost_reg);

  wire int_inexact = aligned_reg[0] | lost_reg;
  // whole + 1 and -whole from the data alone; -(whole + 1) is the complement of whole
  wire [WIDTH-1:0] whole_plus;
  wire unused_value_carry;

  bv_fpu_increment #(
      .WIDTH(WIDTH)
  ) u_value (
      .s_value    (whole),
      .s_carry_in (1'b1),
      .m_sum      (whole_plus),
      .m_carry_out(unused_value_carry)
  );

  reg [WIDTH-1:0] whole_below;
  always @(*) begin
    whole_below = {whole[WIDTH-2:0], 1'b0};
    for (span = 1; span < WIDTH; span = span * 2) begin
      whole_below = whole_below | (whole_below << span);
    end
  end

  wire [WIDTH-1:0] whole_negated = whole ^ whole_below;
  wire [WIDTH-1:0] int_value = sign ? (int_increment ? ~whole : whole_negated) :
      (int_increment ? whole_plus : whole);

  reg [6:0] int_bits;
  always @(*) begin
    case (pack_dst_width)
      2'd0: int_bits = 7'd8;
      2'd1: int_bits = 7'd16;
      2'd2: int_bits = 7'd32;
      default: int_bits = 7'd64;
    endcase
  end

  // LIMITS
  // The magnitude whole + increment is checked against 2^limit, where the limit is the width,
  // or the width less one when signed, without waiting for the adder.
  wire [6:0] limit = int_bits - {6'd0, pack_dst_signed};
  wire [WIDTH-1:0] at_and_above = {WIDTH{1'b1}} << limit;
  wire [WIDTH-1:0] above = {WIDTH{1'b1}} << (limit + 7'd1);
  wire high = |(whole & at_and_above);
  wire higher = |(whole & above);
  wire limit_bit = |(whole & at_and_above & ~above);
  wire low_ones = &(whole | at_and_above);
  wire low_zero = ~|(whole & ~at_and_above);
  wire int_zero = ~|whole;

  reg int_invalid;
  always @(*) begin
    if (align_nan_reg | align_inf_reg | huge_reg) begin
      int_invalid = 1'b1;
    end else if (!sign) begin
      int_invalid = high | (low_ones & int_increment);
    end else if (pack_dst_signed) begin
      int_invalid = higher | (limit_bit & (~low_zero | int_increment));
    end else begin
      int_invalid = ~int_zero | int_increment;
    end
  end

  // NaN and positive overflow give the largest value, negative overflow the smallest
  wire saturate_low = sign & ~align_nan_reg;
  wire [63:0] signed_max = ~(~64'd0 << (int_bits - 7'd1));
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] saturated = pack_dst_signed ? (saturate_low ? ~signed_max : signed_max) :
      (saturate_low ? 64'd0 : ~64'd0);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [63:0] int_result;
  always @(*) begin
    int_result = 64'd0;
    int_result[WIDTH-1:0] = int_invalid ? saturated[WIDTH-1:0] : int_value;
    int_result = int_result & ~(~64'd0 << int_bits);
  end

  // FP result, packed as double and moved down for the narrower formats
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] mantissa64;
  reg [63:0] fp_word;
  reg [63:0] fp_result;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ 4:0] fp_flags;

  always @(*) begin
    mantissa64 = 64'd0;
    mantissa64[63-:WIDTH-1] = rounded[WIDTH-2:0];
    fp_flags = 5'd0;
    fp_word = {sign, 63'd0};
    if (align_nan_reg | ((pack_estimate == EST_RSQRT) & sign & ~align_zero_reg)) begin
      // canonical NaN
      fp_word  = {1'b0, 11'h7ff, 1'b1, 51'd0};
      fp_flags = {align_snan_reg | ((pack_estimate == EST_RSQRT) & ~align_nan_reg), 4'd0};
    end else if (pack_estimate != 2'd0) begin
      if (align_inf_reg) begin
        fp_word = {sign, 63'd0};
      end else if (align_zero_reg) begin
        fp_word  = {sign, 11'h7ff, 52'd0};
        fp_flags = 5'b01000;
      end else if (est_overflow_reg) begin
        fp_flags = 5'b00101;
        if (to_infinity) fp_word = {sign, 11'h7ff, 52'd0};
        else fp_word = {sign, 11'h7fe, {52{1'b1}}};
      end else begin
        if ($signed(est_exp_reg) >= 1) begin
          fp_word = {sign, est_exp_reg[10:0], table_reg, 45'd0};
        end else if (est_exp_reg == 13'd0) begin
          fp_word = {sign, 11'd0, 1'b1, table_reg, 44'd0};
        end else begin
          fp_word = {sign, 11'd0, 2'b01, table_reg, 43'd0};
        end
      end
    end else if (align_inf_reg) begin
      fp_word = {sign, 11'h7ff, 52'd0};
    end else if (align_zero_reg) begin
      fp_word = {sign, 63'd0};
    end else if (overflow) begin
      fp_flags = 5'b00101;
      if (to_infinity) fp_word = {sign, 11'h7ff, 52'd0};
      else fp_word = {sign, 11'h7fe, {52{1'b1}}};
    end else begin
      fp_word  = {sign, exp_field[10:0], mantissa64[63:12]};
      fp_flags = {3'd0, underflow, fp_inexact};
    end
    case (pack_dst_width)
      2'd1: fp_result = {48'd0, fp_word[63], fp_word[56:52], fp_word[51:42]};
      2'd2: fp_result = {32'd0, fp_word[63], fp_word[59:52], fp_word[51:29]};
      default: fp_result = fp_word;
    endcase
  end

  always @(*) begin
    if (pack_dst_fp) begin
      m_result = fp_result[WIDTH-1:0];
      m_fflags = fp_flags;
    end else begin
      m_result = int_result[WIDTH-1:0];
      m_fflags = int_invalid ? 5'b10000 : {4'd0, int_inexact};
    end
  end

endmodule
