// Lane SIMD multiplier: one radix-4 Booth array shared by every SEW, three pipeline stages.
`include "bv_defs.vh"

module bv_mul (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_valid,
    input  wire [ 1:0] s_sew,
    input  wire [ 1:0] s_vxrm,
    input  wire [ 1:0] s_kind,
    input  wire        s_x_signed,
    input  wire        s_y_signed,
    input  wire        s_negate,
    input  wire        s_addend_wide,
    input  wire [63:0] s_x,
    input  wire [63:0] s_y,
    input  wire [63:0] s_addend,
    input  wire [ 7:0] s_active,
    output wire        m_valid,
    output wire [63:0] m_data,
    output wire        m_vxsat
);

  // Result kinds, shared with bv_muldiv
  localparam [1:0] KIND_LOW = 2'd0;
  localparam [1:0] KIND_HIGH = 2'd1;
  localparam [1:0] KIND_WIDE = 2'd2;
  localparam [1:0] KIND_SMUL = 2'd3;

  localparam [1:0] VXRM_RNE = 2'd1;
  localparam [1:0] VXRM_ROD = 2'd3;

  // Element k of SEW w has its product in field [2kw, 2kw+2w) of a 128-bit row. Rows are the
  // 32 Booth rows, the negation bits, the unsigned correction, the addend and a constant.
  localparam WIDTH = 128;
  localparam ROWS = 36;
  localparam LEVELS_FIRST = 3;
  localparam ROWS_MID = 11;
  localparam LEVELS_SECOND = 5;

  // HELPERS

  // first bit of the element holding bit p of a word
  function integer element_low;
    input integer p;
    input integer sew;
    begin
      element_low = (p >> (3 + sew)) << (3 + sew);
    end
  endfunction

  function [65:0] bit_range;
    input integer low;
    input integer high;
    integer n;
    begin
      bit_range = 66'd0;
      for (n = 0; n < 66; n = n + 1) begin
        bit_range[n] = (n >= low) && (n < high);
      end
    end
  endfunction

  // Sum of the sign-extension constants of every Booth row, and the vsmul rounding increment.
  function [WIDTH-1:0] constant_row;
    input integer sew;
    input integer round;
    integer width;
    integer k;
    integer t;
    reg [WIDTH-1:0] field;
    reg [WIDTH-1:0] field_mask;
    begin
      width = 8 << sew;
      field_mask = ({{(WIDTH - 1) {1'b0}}, 1'b1} << (2 * width)) - 1'b1;
      if (sew == 3) field_mask = {WIDTH{1'b1}};
      constant_row = {WIDTH{1'b0}};
      for (k = 0; k < 64 / width; k = k + 1) begin
        field = {WIDTH{1'b0}};
        for (t = 0; t < width / 2; t = t + 1) begin
          field = field - ({{(WIDTH - 1) {1'b0}}, 1'b1} << (2 * t + width + 1));
        end
        if (round != 0) begin
          field = field + ({{(WIDTH - 1) {1'b0}}, 1'b1} << (width - 2));
        end
        constant_row = constant_row | ((field & field_mask) << (2 * width * k));
      end
    end
  endfunction

  localparam [WIDTH-1:0] CONSTANT_E8 = constant_row(0, 0);
  localparam [WIDTH-1:0] CONSTANT_E16 = constant_row(1, 0);
  localparam [WIDTH-1:0] CONSTANT_E32 = constant_row(2, 0);
  localparam [WIDTH-1:0] CONSTANT_E64 = constant_row(3, 0);
  localparam [WIDTH-1:0] ROUNDED_E8 = constant_row(0, 1);
  localparam [WIDTH-1:0] ROUNDED_E16 = constant_row(1, 1);
  localparam [WIDTH-1:0] ROUNDED_E32 = constant_row(2, 1);
  localparam [WIDTH-1:0] ROUNDED_E64 = constant_row(3, 1);

  // STAGE 1

  // BOOTH DIGITS
  // Digit i looks at y bits 2i+1, 2i and 2i-1. At an element start bit 2i-1 belongs to the
  // element below and reads as zero.
  reg [31:0] digit_one;
  reg [31:0] digit_two;
  reg [31:0] digit_neg;
  always @(*) begin : p_digits
    integer d;
    reg high;
    reg middle;
    reg low;
    for (d = 0; d < 32; d = d + 1) begin
      high = s_y[2*d+1];
      middle = s_y[2*d];
      low = 1'b0;
      if (d != 0) begin
        case (s_sew)
          2'd0: low = s_y[2*d-1] & ((d & 3) != 0);
          2'd1: low = s_y[2*d-1] & ((d & 7) != 0);
          2'd2: low = s_y[2*d-1] & ((d & 15) != 0);
          default: low = s_y[2*d-1];
        endcase
      end
      digit_one[d] = middle ^ low;
      digit_two[d] = (high & !middle & !low) | (!high & middle & low);
      digit_neg[d] = high ^ s_negate;
    end
  end

  // BOOTH ROWS
  // Row i covers bits 2i to 2i+65. At SEW w it holds the multiple of element k = 2i/w of x, which
  // starts at window bit kw, is w+2 bits wide and has its sign bit inverted.
  wire [ROWS*WIDTH-1:0] rows;
  wire [65:0] x_padded = {2'b00, s_x};

  genvar i;
  generate
    for (i = 0; i < 32; i = i + 1) begin : g_row
      localparam integer LOW_E8 = element_low(2 * i, 0);
      localparam integer LOW_E16 = element_low(2 * i, 1);
      localparam integer LOW_E32 = element_low(2 * i, 2);

      reg [65:0] take_x;
      reg [65:0] take_sign;
      reg [65:0] sign_bit;
      reg        x_sign;

      always @(*) begin
        case (s_sew)
          2'd0: begin
            take_x = bit_range(LOW_E8, LOW_E8 + 8);
            take_sign = bit_range(LOW_E8 + 8, LOW_E8 + 10);
            sign_bit = bit_range(LOW_E8 + 9, LOW_E8 + 10);
            x_sign = s_x[LOW_E8+7];
          end
          2'd1: begin
            take_x = bit_range(LOW_E16, LOW_E16 + 16);
            take_sign = bit_range(LOW_E16 + 16, LOW_E16 + 18);
            sign_bit = bit_range(LOW_E16 + 17, LOW_E16 + 18);
            x_sign = s_x[LOW_E16+15];
          end
          2'd2: begin
            take_x = bit_range(LOW_E32, LOW_E32 + 32);
            take_sign = bit_range(LOW_E32 + 32, LOW_E32 + 34);
            sign_bit = bit_range(LOW_E32 + 33, LOW_E32 + 34);
            x_sign = s_x[LOW_E32+31];
          end
          default: begin
            take_x = bit_range(0, 64);
            take_sign = bit_range(64, 66);
            sign_bit = bit_range(65, 66);
            x_sign = s_x[63];
          end
        endcase
      end

      wire [65:0] multiple = (x_padded & take_x) | (take_sign & {66{s_x_signed & x_sign}});
      wire [65:0] doubled = {multiple[64:0], 1'b0};
      wire [65:0] selected = (multiple & {66{digit_one[i]}}) | (doubled & {66{digit_two[i]}});
      wire [65:0] window = (take_x | take_sign) & (selected ^ {66{digit_neg[i]}} ^ sign_bit);

      assign rows[i*WIDTH+:WIDTH] = {62'd0, window} << (2 * i);
    end
  endgenerate

  // NEGATION, CORRECTION, ADDEND AND CONSTANT ROWS
  // A negative digit adds one at the first bit of its multiple. An unsigned y whose top bit is set
  // adds x * 2^w to its field. Each SEW has its own wiring of these rows.
  wire [4*WIDTH-1:0] negation_all;
  wire [4*WIDTH-1:0] correction_all;
  wire [4*WIDTH-1:0] addend_all;
  wire [4*WIDTH-1:0] keep_all;
  wire [    4*8-1:0] saturate_all;

  genvar s;
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_sew
      localparam integer W = 8 << s;
      localparam integer COUNT = 8 >> s;

      reg [WIDTH-1:0] negation;
      reg [WIDTH-1:0] correction;
      reg [WIDTH-1:0] addend;
      reg [WIDTH-1:0] keep;
      reg [      7:0] overflow;

      always @(*) begin : p_wiring
        integer n;
        integer k;
        negation   = {WIDTH{1'b0}};
        correction = {WIDTH{1'b0}};
        addend     = {WIDTH{1'b0}};
        overflow   = 8'd0;
        for (n = 0; n < 32; n = n + 1) begin
          negation[2*n+element_low(2*n, s)] = digit_neg[n];
        end
        for (n = 0; n < 64; n = n + 1) begin
          k = element_low(n, s);
          correction[n+k+W] = s_x[n] & !s_y_signed & s_y[k+W-1];
          addend[n+k] = s_addend[n];
        end
        for (n = 0; n < WIDTH; n = n + 1) begin
          keep[n] = (n & (2 * W - 1)) != 0;
        end
        // only (-2^(w-1)) * (-2^(w-1)) overflows in vsmul
        for (k = 0; k < COUNT; k = k + 1) begin
          overflow[k] = (s_x[k*W+:W] == ({{(W - 1) {1'b0}}, 1'b1} << (W - 1))) &
              (s_y[k*W+:W] == ({{(W - 1) {1'b0}}, 1'b1} << (W - 1)));
        end
      end

      assign negation_all[s*WIDTH+:WIDTH] = negation;
      assign correction_all[s*WIDTH+:WIDTH] = correction;
      assign addend_all[s*WIDTH+:WIDTH] = addend;
      assign keep_all[s*WIDTH+:WIDTH] = keep;
      assign saturate_all[s*8+:8] = overflow;
    end
  endgenerate

  wire round_up = (s_kind == KIND_SMUL) & !s_vxrm[1];
  reg [WIDTH-1:0] constant;
  always @(*) begin
    case (s_sew)
      2'd0: constant = round_up ? ROUNDED_E8 : CONSTANT_E8;
      2'd1: constant = round_up ? ROUNDED_E16 : CONSTANT_E16;
      2'd2: constant = round_up ? ROUNDED_E32 : CONSTANT_E32;
      default: constant = round_up ? ROUNDED_E64 : CONSTANT_E64;
    endcase
  end

  assign rows[32*WIDTH+:WIDTH] = negation_all[s_sew*WIDTH+:WIDTH];
  assign rows[33*WIDTH+:WIDTH] = correction_all[s_sew*WIDTH+:WIDTH];
  assign rows[34*WIDTH+:WIDTH] = s_addend_wide ? {64'd0, s_addend} : addend_all[s_sew*WIDTH+:WIDTH];
  assign rows[35*WIDTH+:WIDTH] = constant;

  wire [7:0] saturate = (s_kind == KIND_SMUL) ? saturate_all[s_sew*8+:8] : 8'd0;

  wire [WIDTH-1:0] keep_first = keep_all[s_sew*WIDTH+:WIDTH];
  wire [ROWS_MID*WIDTH-1:0] rows_mid;

  bv_mul_csa #(
      .WIDTH   (WIDTH),
      .ROWS_IN (ROWS),
      .LEVELS  (LEVELS_FIRST),
      .ROWS_OUT(ROWS_MID)
  ) u_first (
      .s_rows      (rows),
      .s_carry_keep(keep_first),
      .m_rows      (rows_mid)
  );

  // STAGE 1 REGISTERS
  reg                      valid1_reg;
  reg                      vxsat1_reg;
  reg [               1:0] sew1_reg;
  reg [               1:0] kind1_reg;
  reg [               1:0] vxrm1_reg;
  reg [               7:0] saturate1_reg;
  reg [ROWS_MID*WIDTH-1:0] rows1_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg <= 1'b0;
      vxsat1_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
      vxsat1_reg <= s_valid & |(saturate & s_active);
    end
  end

  always @(posedge clk) begin
    sew1_reg      <= s_sew;
    kind1_reg     <= s_kind;
    vxrm1_reg     <= s_vxrm;
    saturate1_reg <= saturate;
    rows1_reg     <= rows_mid;
  end

  // STAGE 2

  wire [  WIDTH-1:0] keep_second = keep_all[sew1_reg*WIDTH+:WIDTH];
  wire [2*WIDTH-1:0] rows_final;

  bv_mul_csa #(
      .WIDTH   (WIDTH),
      .ROWS_IN (ROWS_MID),
      .LEVELS  (LEVELS_SECOND),
      .ROWS_OUT(2)
  ) u_second (
      .s_rows      (rows1_reg),
      .s_carry_keep(keep_second),
      .m_rows      (rows_final)
  );

  // LOW HALF OF THE FINAL ADD
  // A spacer bit below each 16-bit chunk passes the carry inside a field and stops it at the
  // start of the next field. Only SEW 64 carries from the low half into the high half.
  wire [WIDTH-1:0] sum_rows = rows_final[WIDTH-1:0];
  wire [WIDTH-1:0] carry_rows = rows_final[2*WIDTH-1:WIDTH];
  reg  [     67:0] low_a;
  reg  [     67:0] low_b;
  always @(*) begin : p_low
    integer c;
    for (c = 0; c < 4; c = c + 1) begin
      low_a[c*17] = keep_second[c*16];
      low_b[c*17] = 1'b0;
      low_a[c*17+1+:16] = sum_rows[c*16+:16];
      low_b[c*17+1+:16] = carry_rows[c*16+:16];
    end
  end

  wire [68:0] low_sum;

  bv_muldiv_add #(
      .WIDTH(69)
  ) u_low_sum (
      .s_a  ({1'b0, low_a}),
      .s_b  ({1'b0, low_b}),
      .m_sum(low_sum)
  );


  reg [63:0] product_low;
  always @(*) begin : p_product_low
    integer c;
    for (c = 0; c < 4; c = c + 1) begin
      product_low[c*16+:16] = low_sum[c*17+1+:16];
    end
  end

  wire carry_middle = low_sum[68] & (sew1_reg == 2'd3);

  // LOW-BIT ZERO DETECT
  // The w-1 bits that vsmul shifts out are zero when sum + carry is zero there, which is found
  // from the two rows directly: each sum bit must equal the carry the lower bits produce.
  reg [WIDTH-1:0] differs;
  always @(*) begin : p_differs
    integer p;
    differs[0] = sum_rows[0] ^ carry_rows[0];
    for (p = 1; p < WIDTH; p = p + 1) begin
      differs[p] = sum_rows[p] ^ carry_rows[p] ^ ((sum_rows[p-1] | carry_rows[p-1]) & keep_second[p]);
    end
  end

  reg [7:0] low_zero;
  always @(*) begin : p_low_zero
    integer k;
    low_zero = 8'd0;
    case (sew1_reg)
      2'd0: begin
        for (k = 0; k < 8; k = k + 1) low_zero[k] = ~|differs[k*16+:7];
      end
      2'd1: begin
        for (k = 0; k < 4; k = k + 1) low_zero[k] = ~|differs[k*32+:15];
      end
      2'd2: begin
        for (k = 0; k < 2; k = k + 1) low_zero[k] = ~|differs[k*64+:31];
      end
      default: low_zero[0] = ~|differs[62:0];
    endcase
  end

  wire        smul1 = kind1_reg == KIND_SMUL;

  // STAGE 2 REGISTERS
  reg         valid2_reg;
  reg         vxsat2_reg;
  reg  [ 3:0] sew_hot2_reg;
  reg  [ 3:0] kind_hot2_reg;
  reg  [ 3:0] high_keep2_reg;
  reg  [ 7:0] saturate2_reg;
  reg  [ 7:0] lsb_clear2_reg;
  reg  [ 7:0] lsb_set2_reg;
  reg  [63:0] product_low2_reg;
  reg         carry_middle2_reg;
  reg  [63:0] sum_high2_reg;
  reg  [63:0] carry_high2_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid2_reg <= 1'b0;
      vxsat2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
      vxsat2_reg <= vxsat1_reg;
    end
  end

  always @(posedge clk) begin
    sew_hot2_reg      <= 4'd1 << sew1_reg;
    kind_hot2_reg     <= 4'd1 << kind1_reg;
    high_keep2_reg    <= {keep_second[112], keep_second[96], keep_second[80], 1'b0};
    saturate2_reg     <= saturate1_reg;
    lsb_clear2_reg    <= {8{smul1 & (vxrm1_reg == VXRM_RNE)}} & low_zero;
    lsb_set2_reg      <= {8{smul1 & (vxrm1_reg == VXRM_ROD)}} & ~low_zero;
    product_low2_reg  <= product_low;
    carry_middle2_reg <= carry_middle;
    sum_high2_reg     <= sum_rows[WIDTH-1:64];
    carry_high2_reg   <= carry_rows[WIDTH-1:64];
  end

  // STAGE 3

  // The carry from the low half enters through the first spacer.
  reg [67:0] high_a;
  reg [67:0] high_b;
  always @(*) begin : p_high
    integer c;
    for (c = 0; c < 4; c = c + 1) begin
      high_a[c*17] = (c == 0) ? carry_middle2_reg : high_keep2_reg[c];
      high_b[c*17] = (c == 0) & carry_middle2_reg;
      high_a[c*17+1+:16] = sum_high2_reg[c*16+:16];
      high_b[c*17+1+:16] = carry_high2_reg[c*16+:16];
    end
  end

  wire [67:0] high_sum;

  bv_muldiv_add #(
      .WIDTH(68)
  ) u_high_sum (
      .s_a  (high_a),
      .s_b  (high_b),
      .m_sum(high_sum)
  );


  reg [WIDTH-1:0] product;
  always @(*) begin : p_product
    integer c;
    product[63:0] = product_low2_reg;
    for (c = 0; c < 4; c = c + 1) begin
      product[64+c*16+:16] = high_sum[c*17+1+:16];
    end
  end

  // RESULT SELECTION
  // vsmul keeps product bits w-1 to 2w-2 of each field. Round-to-nearest-even clears the kept
  // LSB of a tie, which the added half LSB shows as all-zero shifted-out bits, and round-to-odd
  // sets it when any shifted-out bit is one.
  wire [4*64-1:0] result_all;

  generate
    for (s = 0; s < 4; s = s + 1) begin : g_result
      localparam integer W = 8 << s;
      localparam integer COUNT = 8 >> s;

      reg [63:0] selected;
      always @(*) begin : p_select
        integer n;
        integer k;
        for (n = 0; n < 64; n = n + 1) begin
          k = element_low(n, s);
          selected[n] = (kind_hot2_reg[KIND_LOW] & product[n+k]) |
              (kind_hot2_reg[KIND_HIGH] & product[n+k+W]) | (kind_hot2_reg[KIND_WIDE] & product[n]) |
              (kind_hot2_reg[KIND_SMUL] & product[n+k+W-1]);
        end
        for (k = 0; k < COUNT; k = k + 1) begin
          selected[k*W] = (selected[k*W] & !lsb_clear2_reg[k]) | lsb_set2_reg[k];
          if (saturate2_reg[k]) selected[k*W+:W] = {1'b0, {(W - 1) {1'b1}}};
        end
      end

      assign result_all[s*64+:64] = selected & {64{sew_hot2_reg[s]}};
    end
  endgenerate

  wire [63:0] result = result_all[63:0] | result_all[127:64] | result_all[191:128] |
      result_all[255:192];

  // OUTPUT REGISTERS
  reg valid3_reg;
  reg vxsat3_reg;
  reg [63:0] data3_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid3_reg <= 1'b0;
      vxsat3_reg <= 1'b0;
    end else begin
      valid3_reg <= valid2_reg;
      vxsat3_reg <= vxsat2_reg;
    end
  end

  always @(posedge clk) begin
    data3_reg <= result;
  end

  assign m_valid = valid3_reg;
  assign m_data  = data3_reg;
  assign m_vxsat = vxsat3_reg;

endmodule
