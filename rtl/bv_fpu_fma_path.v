// One element of the fused multiply-add pipeline, at a fixed result format.
`include "bv_defs.vh"

module bv_fpu_fma_path #(
    parameter EXP_W        = 11,
    parameter SIG_W        = 53,
    parameter WIDTH        = EXP_W + SIG_W,
    // source format of the widening forms
    parameter NARROW_EXP_W = 8,
    parameter NARROW_SIG_W = 24,
    parameter NARROW_W     = NARROW_EXP_W + NARROW_SIG_W,
    parameter PREFIX_ADD   = 0                               // 1: stage 3 sums in a prefix network
) (
    input  wire                clk,
    input  wire [         2:0] s_frm,
    input  wire [   WIDTH-1:0] s_a,
    input  wire [   WIDTH-1:0] s_b,
    input  wire [   WIDTH-1:0] s_c,
    input  wire [NARROW_W-1:0] s_c_narrow_value,  // kept off the role select
    input  wire                s_a_narrow,
    input  wire                s_b_narrow,
    input  wire                s_c_narrow,
    input  wire                s_b_one,
    input  wire                s_c_none,
    input  wire                s_negate_product,
    input  wire                s_negate_addend,
    output wire [   SIG_W-1:0] m_mul_a,
    output wire [   SIG_W-1:0] m_mul_b,
    input  wire [ 2*SIG_W-1:0] s_product,         // two cycles after the operands
    output reg  [   WIDTH-1:0] m_result,          // four cycles after the operands, unregistered
    output reg  [         4:0] m_fflags
);

  localparam integer BIAS = (1 << (EXP_W - 1)) - 1;
  localparam integer NARROW_BIAS = (1 << (NARROW_EXP_W - 1)) - 1;
  localparam integer NARROW_FRAC_W = NARROW_SIG_W - 1;
  localparam integer FRAC_W = SIG_W - 1;
  localparam integer XW = EXP_W + 2;  // signed exponents
  localparam integer EXTRA = 3;  // window bits below the product
  localparam integer WIN = 3 * SIG_W + 2 + EXTRA;
  localparam integer SH_W = clog2(WIN + 1);
  localparam integer REC_W = SIG_W + EXP_W + 5;

  localparam integer TOP_OFFSET_VALUE = SIG_W + 3 - BIAS;
  localparam integer WIDEN_OFFSET_VALUE = BIAS - NARROW_BIAS;
  localparam integer MAX_EXP_VALUE = (1 << EXP_W) - 1;
  localparam [XW-1:0] TOP_OFFSET = TOP_OFFSET_VALUE[XW-1:0];
  localparam [EXP_W-1:0] WIDEN_OFFSET_E = WIDEN_OFFSET_VALUE[EXP_W-1:0];
  localparam [EXP_W-1:0] ONE_E = {{(EXP_W - 1) {1'b0}}, 1'b1};
  localparam [XW-1:0] WIN_X = WIN[XW-1:0];
  localparam [XW-1:0] ONE_X = {{(XW - 1) {1'b0}}, 1'b1};
  localparam [SH_W-1:0] WIN_SH = WIN[SH_W-1:0];
  localparam [EXP_W-1:0] BIAS_FIELD = BIAS[EXP_W-1:0];
  localparam [XW-1:0] MAX_EXP_X = MAX_EXP_VALUE[XW-1:0];
  localparam [EXP_W-1:0] ONES_EXP = {EXP_W{1'b1}};

  localparam [2:0] RM_RNE = 3'd0;
  localparam [2:0] RM_RTZ = 3'd1;
  localparam [2:0] RM_RDN = 3'd2;
  localparam [2:0] RM_RUP = 3'd3;
  localparam [2:0] RM_RMM = 3'd4;

  // operand record fields
  localparam integer R_EXP = SIG_W;
  localparam integer R_SIGN = SIG_W + EXP_W;
  localparam integer R_ZERO = R_SIGN + 1;
  localparam integer R_INF = R_SIGN + 2;
  localparam integer R_NAN = R_SIGN + 3;
  localparam integer R_SNAN = R_SIGN + 4;

  function integer clog2;
    input integer value;
    integer v;
    begin
      clog2 = 0;
      v = value - 1;
      while (v > 0) begin
        clog2 = clog2 + 1;
        v = v >> 1;
      end
    end
  endfunction

  // UNPACK
  function [REC_W-1:0] unpack;
    input [WIDTH-1:0] raw;
    reg [EXP_W-1:0] exp_field;
    reg [FRAC_W-1:0] frac;
    reg exp_zero;
    reg exp_ones;
    reg frac_zero;
    begin
      exp_field = raw[WIDTH-2-:EXP_W];
      frac = raw[FRAC_W-1:0];
      exp_zero = ~|exp_field;
      exp_ones = &exp_field;
      frac_zero = ~|frac;
      unpack = {
        exp_ones & !frac_zero & !frac[FRAC_W-1],
        exp_ones & !frac_zero,
        exp_ones & frac_zero,
        exp_zero & frac_zero,
        raw[WIDTH-1],
        exp_zero ? {{(EXP_W - 1) {1'b0}}, 1'b1} : exp_field,
        !exp_zero,
        frac
      };
    end
  endfunction

  // A narrow multiplicand keeps its leading zeros; the product window has room for them.
  function [REC_W-1:0] unpack_narrow;
    input [NARROW_W-1:0] raw;
    reg [NARROW_EXP_W-1:0] exp_field;
    reg [NARROW_FRAC_W-1:0] frac;
    reg [SIG_W-1:0] sig;
    reg [EXP_W-1:0] exponent;
    reg exp_zero;
    reg exp_ones;
    reg frac_zero;
    begin
      exp_field = raw[NARROW_W-2-:NARROW_EXP_W];
      frac = raw[NARROW_FRAC_W-1:0];
      exp_zero = ~|exp_field;
      exp_ones = &exp_field;
      frac_zero = ~|frac;
      sig = {SIG_W{1'b0}};
      sig[SIG_W-1-:NARROW_SIG_W] = {!exp_zero, frac};
      exponent = (exp_zero ? ONE_E : {{(EXP_W - NARROW_EXP_W) {1'b0}}, exp_field}) + WIDEN_OFFSET_E;
      unpack_narrow = {
        exp_ones & !frac_zero & !frac[NARROW_FRAC_W-1],
        exp_ones & !frac_zero,
        exp_ones & frac_zero,
        exp_zero & frac_zero,
        raw[NARROW_W-1],
        exponent,
        sig
      };
    end
  endfunction

  // STAGE 1: OPERANDS, EXPONENTS AND SPECIAL CASES
  localparam [REC_W-1:0] REC_ONE = {5'b00000, BIAS_FIELD, 1'b1, {FRAC_W{1'b0}}};
  localparam [REC_W-1:0] REC_ZERO = {5'b00010, {(EXP_W - 1) {1'b0}}, 1'b1, {SIG_W{1'b0}}};

  wire [REC_W-1:0] rec_a = s_a_narrow ? unpack_narrow(s_a[NARROW_W-1:0]) : unpack(s_a);
  wire [REC_W-1:0] rec_b_value = s_b_narrow ? unpack_narrow(s_b[NARROW_W-1:0]) : unpack(s_b);
  wire [REC_W-1:0] rec_b = s_b_one ? REC_ONE : rec_b_value;
  // A narrow addend is normalized, because the alignment takes its exponent as that of its
  // leading one.
  localparam integer NARROW_LZ_W = clog2(NARROW_FRAC_W + 1);
  wire [REC_W-1:0] narrow_c = unpack_narrow(s_c_narrow_value);
  wire [NARROW_FRAC_W-1:0] narrow_c_frac = s_c_narrow_value[NARROW_FRAC_W-1:0];
  wire [NARROW_LZ_W-1:0] narrow_c_zeros;

  bv_fpu_fma_lzc #(
      .WIDTH  (NARROW_FRAC_W),
      .COUNT_W(NARROW_LZ_W)
  ) u_narrow_lzc (
      .s_value(narrow_c_frac),
      .m_count(narrow_c_zeros)
  );

  wire [NARROW_FRAC_W:0] narrow_c_shifted = {narrow_c_frac, 1'b0} << narrow_c_zeros;
  wire [EXP_W-1:0] narrow_c_exp = WIDEN_OFFSET_E - {{(EXP_W - NARROW_LZ_W) {1'b0}}, narrow_c_zeros};
  wire narrow_c_subnormal = ~|s_c_narrow_value[NARROW_W-2-:NARROW_EXP_W] & |narrow_c_frac;
  reg [REC_W-1:0] narrow_c_normal;

  always @(*) begin
    narrow_c_normal = narrow_c;
    if (narrow_c_subnormal) begin
      narrow_c_normal[R_EXP+:EXP_W] = narrow_c_exp;
      narrow_c_normal[SIG_W-1-:NARROW_SIG_W] = narrow_c_shifted;
    end
  end

  wire [REC_W-1:0] rec_c = s_c_none ? REC_ZERO : s_c_narrow ? narrow_c_normal : unpack(s_c);

  assign m_mul_a = rec_a[SIG_W-1:0];
  assign m_mul_b = rec_b[SIG_W-1:0];

  wire [XW-1:0] exp_a = {2'b00, rec_a[R_EXP+:EXP_W]};
  wire [XW-1:0] exp_b = {2'b00, rec_b[R_EXP+:EXP_W]};
  wire [XW-1:0] exp_c = {2'b00, rec_c[R_EXP+:EXP_W]};
  wire sign_product = rec_a[R_SIGN] ^ rec_b[R_SIGN] ^ s_negate_product;
  wire sign_addend = s_c_none ? sign_product : rec_c[R_SIGN] ^ s_negate_addend;

  // exponent of window bit WIN-1 when the product sets the window
  wire [XW-1:0] top_product = exp_a + exp_b + TOP_OFFSET;

  wire inf_times_zero = (rec_a[R_INF] & rec_b[R_ZERO]) | (rec_a[R_ZERO] & rec_b[R_INF]);
  wire product_inf = (rec_a[R_INF] | rec_b[R_INF]) & !rec_a[R_NAN] & !rec_b[R_NAN] & !inf_times_zero;
  wire inf_minus_inf = product_inf & rec_c[R_INF] & (sign_product ^ sign_addend);
  wire any_nan = rec_a[R_NAN] | rec_b[R_NAN] | rec_c[R_NAN];
  wire invalid = rec_a[R_SNAN] | rec_b[R_SNAN] | rec_c[R_SNAN] | inf_times_zero | inf_minus_inf;

  reg [2:0] frm1_reg;
  reg sign_product1_reg;
  reg sign_addend1_reg;
  reg addend_zero1_reg;
  reg product_zero1_reg;
  reg [XW-1:0] top_product1_reg;
  reg [XW-1:0] exp_addend1_reg;
  reg [SIG_W-1:0] sig_addend1_reg;
  reg [3:0] special1_reg;  // invalid, NaN, infinity, sign of infinity

  always @(posedge clk) begin
    frm1_reg <= s_frm;
    sign_product1_reg <= sign_product;
    sign_addend1_reg <= sign_addend;
    addend_zero1_reg <= rec_c[R_ZERO];
    product_zero1_reg <= rec_a[R_ZERO] | rec_b[R_ZERO];
    top_product1_reg <= top_product;
    exp_addend1_reg <= exp_c;
    sig_addend1_reg <= rec_c[SIG_W-1:0];
    special1_reg <= {
      invalid,
      any_nan | inf_times_zero | inf_minus_inf,
      !any_nan & !inf_times_zero & !inf_minus_inf & (product_inf | rec_c[R_INF]),
      product_inf ? sign_product : sign_addend
    };
  end

  // STAGE 2: ADDEND ALIGNMENT
  // The addend starts at the top of the window and moves right by the exponent difference.
  // It stays at the top when it dominates or the product is zero; the product is then
  // two bits or more below its last bit and only counts as sticky.
  wire [XW-1:0] shift_full = top_product1_reg - exp_addend1_reg;
  wire shift_past = $signed(shift_full) >= $signed(WIN_X);
  wire shift_none = shift_full[XW-1] | (shift_full == {XW{1'b0}});
  wire clamp = !addend_zero1_reg & (product_zero1_reg | shift_none);
  wire [SH_W-1:0] shift = clamp ? {SH_W{1'b0}} : shift_past ? WIN_SH : shift_full[SH_W-1:0];
  wire [XW-1:0] top = clamp ? exp_addend1_reg : top_product1_reg;

  wire [WIN+SIG_W-1:0] aligned = {sig_addend1_reg, {WIN{1'b0}}} >> shift;
  wire addend_sticky = |aligned[SIG_W-1:0];
  wire [WIN-1:0] addend = {aligned[WIN+SIG_W-1:SIG_W+1], aligned[SIG_W] | addend_sticky};

  wire subtract = sign_product1_reg ^ sign_addend1_reg;

  // A top exponent below the minimum needs a right shift instead of normalization.
  wire denormal = top[XW-1] | (top == {XW{1'b0}});
  wire [XW-1:0] right_full = ONE_X - top;
  wire right_past = $signed(right_full) >= $signed(WIN_X);
  wire [SH_W-1:0] right_shift = !denormal ? {SH_W{1'b0}} : right_past ? WIN_SH : right_full[SH_W-1:0];

  // A marker bit caps the normalization shift where the exponent reaches the minimum.
  wire [XW-1:0] left_limit = top - ONE_X;
  wire limit_in_window = !denormal & ($signed(left_limit) < $signed(WIN_X));
  wire [WIN-1:0] marker = limit_in_window ? ({1'b1, {(WIN - 1) {1'b0}}} >> left_limit[SH_W-1:0]) :
      {WIN{1'b0}};

  reg [2:0] frm2_reg;
  reg sign_product2_reg;
  reg sign_addend2_reg;
  reg subtract2_reg;
  reg [WIN-1:0] addend2_reg;
  reg [XW-1:0] top2_reg;
  reg denormal2_reg;
  reg [SH_W-1:0] right_shift2_reg;
  reg [WIN-1:0] marker2_reg;
  reg [3:0] special2_reg;

  always @(posedge clk) begin
    frm2_reg <= frm1_reg;
    sign_product2_reg <= sign_product1_reg;
    sign_addend2_reg <= sign_addend1_reg;
    subtract2_reg <= subtract;
    addend2_reg <= addend ^ {WIN{subtract}};
    top2_reg <= top;
    denormal2_reg <= denormal;
    right_shift2_reg <= right_shift;
    marker2_reg <= marker;
    special2_reg <= special1_reg;
  end

  // STAGE 3: ADD
  wire [WIN-1:0] product = {{(WIN - 2 * SIG_W - EXTRA) {1'b0}}, s_product, {EXTRA{1'b0}}};

  // The addend comes complemented for a subtraction. P + ~A carries out when P > A, and the
  // difference is then that sum plus one; otherwise A - P is the complement of the sum.
  wire [WIN:0] total;
  wire [WIN-1:0] total_plus;
  generate
    if (PREFIX_ADD != 0) begin : g_prefix
      // The FP reduction adder's product is a shifted significand, and synthesis built the plain
      // operators below as a ripple chain for it. Both sums share one Kogge-Stone carry network
      // written out in gates instead. The lanes keep the operators, because with the network the
      // synthesized lane had more failing paths.
      reg [WIN-1:0] generate_all;
      reg [WIN-1:0] propagate_all;
      reg [WIN-1:0] generate_next;
      reg [WIN-1:0] propagate_next;
      integer span;
      integer position;
      always @(*) begin
        generate_all  = product & addend2_reg;
        propagate_all = product ^ addend2_reg;
        for (span = 1; span < WIN; span = span * 2) begin
          generate_next  = generate_all;
          propagate_next = propagate_all;
          for (position = span; position < WIN; position = position + 1) begin
            generate_next[position] = generate_all[position] |
                                      (propagate_all[position] & generate_all[position-span]);
            propagate_next[position] = propagate_all[position] & propagate_all[position-span];
          end
          generate_all  = generate_next;
          propagate_all = propagate_next;
        end
      end
      wire [WIN-1:0] half_sum = product ^ addend2_reg;
      assign total = {generate_all[WIN-1], half_sum ^ {generate_all[WIN-2:0], 1'b0}};
      assign total_plus = half_sum ^ {generate_all[WIN-2:0] | propagate_all[WIN-2:0], 1'b1};
    end else begin : g_plain
      assign total = {1'b0, product} + {1'b0, addend2_reg};
      assign total_plus = product + addend2_reg + {{(WIN - 1) {1'b0}}, 1'b1};
    end
  endgenerate
  wire negative = subtract2_reg & !total[WIN];
  wire [WIN-1:0] magnitude = !subtract2_reg ? total[WIN-1:0] : negative ? ~total[WIN-1:0] : total_plus;
  wire sign_sum = negative ? sign_addend2_reg : sign_product2_reg;

  reg [2:0] frm3_reg;
  reg subtract3_reg;
  reg sign3_reg;
  reg [WIN-1:0] magnitude3_reg;
  reg [XW-1:0] top3_reg;
  reg denormal3_reg;
  reg [SH_W-1:0] right_shift3_reg;
  reg [WIN-1:0] marker3_reg;
  reg [3:0] special3_reg;

  always @(posedge clk) begin
    frm3_reg <= frm2_reg;
    subtract3_reg <= subtract2_reg;
    sign3_reg <= sign_sum;
    magnitude3_reg <= magnitude;
    top3_reg <= top2_reg;
    denormal3_reg <= denormal2_reg;
    right_shift3_reg <= right_shift2_reg;
    marker3_reg <= marker2_reg;
    special3_reg <= special2_reg;
  end

  // STAGE 4: NORMALIZE
  wire [SH_W-1:0] leading;

  bv_fpu_fma_lzc #(
      .WIDTH  (WIN),
      .COUNT_W(SH_W)
  ) u_lzc (
      .s_value(magnitude3_reg | marker3_reg),
      .m_count(leading)
  );

  wire [WIN-1:0] left = magnitude3_reg << leading;
  wire [WIN-1:0] right = magnitude3_reg >> right_shift3_reg;
  wire [WIN-1:0] right_lost = magnitude3_reg & ~({WIN{1'b1}} << right_shift3_reg);
  wire [WIN-1:0] normalized = denormal3_reg ? right : left;
  wire [XW-1:0] exp_normalized = denormal3_reg ? ONE_X : top3_reg - {{(XW - SH_W) {1'b0}}, leading};

  reg [2:0] frm4_reg;
  reg subtract4_reg;
  reg sign4_reg;
  reg zero4_reg;
  reg sticky4_reg;
  reg [WIN-1:0] normalized4_reg;
  reg [XW-1:0] exp4_reg;
  reg [3:0] special4_reg;

  always @(posedge clk) begin
    frm4_reg <= frm3_reg;
    subtract4_reg <= subtract3_reg;
    sign4_reg <= sign3_reg;
    zero4_reg <= ~|magnitude3_reg;
    sticky4_reg <= denormal3_reg & |right_lost;
    normalized4_reg <= normalized;
    exp4_reg <= exp_normalized;
    special4_reg <= special3_reg;
  end

  // STAGE 5: ROUND
  wire [SIG_W-1:0] kept = normalized4_reg[WIN-1-:SIG_W];
  wire guard = normalized4_reg[WIN-1-SIG_W];
  wire sticky = |normalized4_reg[WIN-2-SIG_W:0] | sticky4_reg;
  wire inexact = guard | sticky;
  wire is_normal = normalized4_reg[WIN-1];
  wire sign = sign4_reg;

  reg round_up;
  always @(*) begin
    case (frm4_reg)
      RM_RTZ:  round_up = 1'b0;
      RM_RDN:  round_up = sign & inexact;
      RM_RUP:  round_up = !sign & inexact;
      RM_RMM:  round_up = guard;
      default: round_up = guard & (sticky | kept[0]);
    endcase
  end

  // Both roundings are built in full, so the sticky OR only drives the last select.
  wire [SIG_W:0] incremented;
  generate
    if (PREFIX_ADD != 0) begin : g_prefix_round
      // The FP reduction engine's accumulator takes the rounded sum in the same cycle, and
      // synthesis built the plain increment as a ripple chain there.
      bv_fpu_increment #(
          .WIDTH(SIG_W)
      ) u_round (
          .s_value    (kept),
          .s_carry_in (1'b1),
          .m_sum      (incremented[SIG_W-1:0]),
          .m_carry_out(incremented[SIG_W])
      );
    end else begin : g_plain_round
      assign incremented = {1'b0, kept} + {{SIG_W{1'b0}}, 1'b1};
    end
  endgenerate
  wire carry = incremented[SIG_W];
  wire over_plain = $signed(exp4_reg) >= $signed(MAX_EXP_X);
  wire over_carry = $signed(exp4_reg) >= $signed(MAX_EXP_X - ONE_X);
  wire overflow_kept = is_normal & over_plain;
  wire overflow_up = is_normal & (carry ? over_carry : over_plain);
  wire [EXP_W-1:0] exp_kept = is_normal ? exp4_reg[EXP_W-1:0] : {EXP_W{1'b0}};
  wire [EXP_W-1:0] exp_up = is_normal ? exp4_reg[EXP_W-1:0] + {{(EXP_W - 1) {1'b0}}, carry} :
      {{(EXP_W - 1) {1'b0}}, incremented[SIG_W-1]};
  wire overflow_to_inf = (frm4_reg == RM_RNE) | (frm4_reg == RM_RMM) | ((frm4_reg == RM_RUP) & !sign) |
      ((frm4_reg == RM_RDN) & sign);
  wire [WIDTH-1:0] overflowed = overflow_to_inf ? {sign, ONES_EXP, {FRAC_W{1'b0}}} :
      {sign, ONES_EXP - {{(EXP_W - 1) {1'b0}}, 1'b1}, {FRAC_W{1'b1}}};
  wire [WIDTH-1:0] result_kept = overflow_kept ? overflowed : {sign, exp_kept, kept[FRAC_W-1:0]};
  wire [WIDTH-1:0] result_up = overflow_up ? overflowed : {sign, exp_up, incremented[FRAC_W-1:0]};
  wire overflow = round_up ? overflow_up : overflow_kept;

  // Tininess is judged after rounding: a value just under the minimum normal that would round
  // up to it with an unbounded exponent is not tiny.
  wire near_guard = normalized4_reg[WIN-2-SIG_W];
  wire near_sticky = |normalized4_reg[WIN-3-SIG_W:0] | sticky4_reg;
  wire near_ones = &normalized4_reg[WIN-2-:SIG_W];
  reg near_up;
  always @(*) begin
    case (frm4_reg)
      RM_RTZ:  near_up = 1'b0;
      RM_RDN:  near_up = sign & (near_guard | near_sticky);
      RM_RUP:  near_up = !sign & (near_guard | near_sticky);
      default: near_up = near_guard;
    endcase
  end
  wire tiny = !is_normal & !(near_ones & near_up);

  always @(*) begin
    if (special4_reg[2]) begin
      m_result = {1'b0, ONES_EXP, 1'b1, {(FRAC_W - 1) {1'b0}}};
      m_fflags = {special4_reg[3], 4'b0000};
    end else if (special4_reg[1]) begin
      m_result = {special4_reg[0], ONES_EXP, {FRAC_W{1'b0}}};
      m_fflags = 5'b00000;
    end else if (zero4_reg) begin
      m_result = {subtract4_reg ? (frm4_reg == RM_RDN) : sign, {(WIDTH - 1) {1'b0}}};
      m_fflags = 5'b00000;
    end else begin
      m_result = round_up ? result_up : result_kept;
      m_fflags = {2'b00, overflow, tiny & inexact, inexact | overflow};
    end
  end

endmodule
