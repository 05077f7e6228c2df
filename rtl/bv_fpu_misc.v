// FP compares, min and max, sign injection, classify, merge and move.
`include "bv_defs.vh"

module bv_fpu_misc (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_valid,
    input  wire [31:0] s_insn,
    input  wire [ 2:0] s_sew,
    input  wire [ 2:0] s_frm,
    input  wire [63:0] s_scalar,
    input  wire [63:0] s_vs1,
    input  wire [63:0] s_vs2,
    input  wire [63:0] s_vd,
    input  wire [ 7:0] s_mask,
    input  wire [ 7:0] s_active,
    output wire        m_valid,
    output wire [63:0] m_data,
    output wire [ 7:0] m_bits,
    output wire [ 4:0] m_fflags
);

  localparam [2:0] OP_COMPARE = 3'd0;
  localparam [2:0] OP_MIN = 3'd1;
  localparam [2:0] OP_MAX = 3'd2;
  localparam [2:0] OP_SIGN = 3'd3;
  localparam [2:0] OP_CLASS = 3'd4;
  localparam [2:0] OP_MERGE = 3'd5;

  // The result leaves after the FMA latency; one cycle computes, the rest only delay.
  localparam DELAY = `BV_LAT_FMA - 2;

  // DECODE
  wire [5:0] funct6 = s_insn[`BV_FUNCT6];
  wire [2:0] funct3 = s_insn[`BV_FUNCT3];
  wire [4:0] vs1_field = s_insn[`BV_VS1];
  wire opfvv = (funct3 == `BV_OPFVV);
  wire opfvf = (funct3 == `BV_OPFVF);
  wire fp_width = (s_sew == `BV_SEW_16) | (s_sew == `BV_SEW_32) | (s_sew == `BV_SEW_64);
  wire opf = (s_insn[`BV_OPCODE] == `BV_OP_V) & (opfvv | opfvf) & fp_width;
  wire unused_inputs = ^{s_insn[`BV_VS2], s_insn[`BV_VD], s_frm, s_vd, s_mask[7:4]};

  reg claim;
  reg [2:0] op;
  always @(*) begin
    claim = 1'b0;
    op = OP_COMPARE;
    case (funct6)
      6'b000100: begin
        claim = 1'b1;
        op = OP_MIN;
      end
      6'b000110: begin
        claim = 1'b1;
        op = OP_MAX;
      end
      6'b001000, 6'b001001, 6'b001010: begin
        claim = 1'b1;
        op = OP_SIGN;
      end
      6'b010011: begin
        claim = opfvv & (vs1_field == 5'b10000);
        op = OP_CLASS;
      end
      6'b010111: begin
        claim = opfvf;
        op = OP_MERGE;
      end
      6'b011000, 6'b011001, 6'b011011, 6'b011100: claim = 1'b1;
      6'b011101, 6'b011111: claim = opfvf;
      default: claim = 1'b0;
    endcase
  end

  wire [63:0] scalar_word;

  bv_fpu_scalar u_scalar (
      .s_sew   (s_sew),
      .s_scalar(s_scalar),
      .m_word  (scalar_word)
  );

  // INPUT STAGE
  reg        go_reg;
  reg [ 2:0] op_reg;
  reg [ 2:0] funct_reg;  // low funct6 bits: compare kind or sign-injection kind
  reg        vm_reg;
  reg [ 1:0] sew_reg;
  reg [63:0] a_reg;  // vs2
  reg [63:0] b_reg;  // vs1 or the scalar
  reg [ 3:0] mask_reg;
  reg [ 7:0] active_reg;

  always @(posedge clk) begin
    if (rst) begin
      go_reg <= 1'b0;
    end else begin
      go_reg <= s_valid & opf & claim;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      op_reg     <= op;
      funct_reg  <= funct6[2:0];
      vm_reg     <= s_insn[`BV_VM];
      sew_reg    <= s_sew[1:0];
      a_reg      <= s_vs2;
      b_reg      <= opfvf ? scalar_word : s_vs1;
      mask_reg   <= s_mask[3:0];
      active_reg <= s_active;
    end
  end

  // ELEMENTS
  // One copy of the element logic per width; the element width picks one afterwards.
  wire [191:0] result_flat;
  wire [ 23:0] bits_flat;
  wire [ 23:0] invalid_flat;

  genvar w;
  genvar j;
  generate
    for (w = 0; w < 3; w = w + 1) begin : g_width
      localparam integer BITS = 16 << w;
      localparam integer COUNT = 4 >> w;
      localparam integer EXP_W = (w == 0) ? 5 : (w == 1) ? 8 : 11;
      localparam integer MAN_W = BITS - 1 - EXP_W;

      for (j = 0; j < 8; j = j + 1) begin : g_element
        if (j < COUNT) begin : g_live
          wire mask_bit = mask_reg[j];
          wire [BITS-1:0] a = a_reg[j*BITS+:BITS];
          wire [BITS-1:0] b = b_reg[j*BITS+:BITS];
          wire a_sign = a[BITS-1];
          wire b_sign = b[BITS-1];
          wire [BITS-2:0] a_mag = a[BITS-2:0];
          wire [BITS-2:0] b_mag = b[BITS-2:0];
          wire a_exp_ones = &a[BITS-2-:EXP_W];
          wire b_exp_ones = &b[BITS-2-:EXP_W];
          wire a_exp_zero = ~|a[BITS-2-:EXP_W];
          wire a_man_zero = ~|a[MAN_W-1:0];
          wire a_nan = a_exp_ones & ~a_man_zero;
          wire b_nan = b_exp_ones & (|b[MAN_W-1:0]);
          wire a_snan = a_nan & ~a[MAN_W-1];
          wire b_snan = b_nan & ~b[MAN_W-1];
          wire any_nan = a_nan | b_nan;
          wire both_zero = ~|a_mag & ~|b_mag;

          // total order on numbers, -0 below +0
          wire mag_less = a_mag < b_mag;
          wire mag_equal = a_mag == b_mag;
          wire below = (a_sign != b_sign) ? a_sign : (a_sign ? ~mag_less & ~mag_equal : mag_less);
          wire less = below & ~both_zero & ~any_nan;
          wire equal = ((a_sign == b_sign) & mag_equal | both_zero) & ~any_nan;
          wire greater = ~below & ~equal & ~any_nan;

          reg compare;
          always @(*) begin
            case (funct_reg)
              3'b000:  compare = equal;  // vmfeq
              3'b001:  compare = less | equal;  // vmfle
              3'b011:  compare = less;  // vmflt
              3'b100:  compare = ~equal;  // vmfne
              3'b101:  compare = greater;  // vmfgt
              default: compare = greater | equal;  // vmfge
            endcase
          end

          wire quiet_compare = (funct_reg == 3'b000) | (funct_reg == 3'b100);
          wire compare_invalid = quiet_compare ? (a_snan | b_snan) : any_nan;

          // minimumNumber and maximumNumber
          wire [BITS-1:0] canonical = {1'b0, {EXP_W{1'b1}}, 1'b1, {(MAN_W - 1) {1'b0}}};
          wire take_a_min = b_nan | (~a_nan & below);
          wire take_a_max = b_nan | (~a_nan & ~below);
          wire [BITS-1:0] minimum = (a_nan & b_nan) ? canonical : take_a_min ? a : b;
          wire [BITS-1:0] maximum = (a_nan & b_nan) ? canonical : take_a_max ? a : b;

          reg sign_bit;
          always @(*) begin
            case (funct_reg[1:0])
              2'b00:   sign_bit = b_sign;
              2'b01:   sign_bit = ~b_sign;
              default: sign_bit = a_sign ^ b_sign;
            endcase
          end

          wire a_inf = a_exp_ones & a_man_zero;
          wire a_zero = a_exp_zero & a_man_zero;
          wire a_subnormal = a_exp_zero & ~a_man_zero;
          wire a_normal = ~a_exp_zero & ~a_exp_ones;
          wire [9:0] class_bits = {
            a_nan & a[MAN_W-1],
            a_snan,
            ~a_sign & a_inf,
            ~a_sign & a_normal,
            ~a_sign & a_subnormal,
            ~a_sign & a_zero,
            a_sign & a_zero,
            a_sign & a_subnormal,
            a_sign & a_normal,
            a_sign & a_inf
          };

          wire take_b = vm_reg | mask_bit;

          reg [BITS-1:0] result;
          always @(*) begin
            case (op_reg)
              OP_MIN:   result = minimum;
              OP_MAX:   result = maximum;
              OP_SIGN:  result = {sign_bit, a[BITS-2:0]};
              OP_CLASS: result = {{(BITS - 10) {1'b0}}, class_bits};
              OP_MERGE: result = take_b ? b : a;
              default:  result = {BITS{1'b0}};
            endcase
          end

          assign result_flat[w*64+j*BITS+:BITS] = result;
          assign bits_flat[w*8+j] = (op_reg == OP_COMPARE) & compare;
          assign invalid_flat[w*8+j] = (op_reg == OP_COMPARE) ? compare_invalid :
              ((op_reg == OP_MIN) | (op_reg == OP_MAX)) & (a_snan | b_snan);
        end else begin : g_none
          assign bits_flat[w*8+j] = 1'b0;
          assign invalid_flat[w*8+j] = 1'b0;
        end
      end
    end
  endgenerate

  wire    [    1:0] width = sew_reg - 2'd1;
  wire    [   63:0] result_word = result_flat[width*64+:64];
  wire    [    7:0] bits_word = bits_flat[width*8+:8];
  wire              invalid = |(invalid_flat[width*8+:8] & active_reg);

  // OUTPUT DELAY
  reg     [DELAY:0] go_pipe_reg;
  reg     [   63:0] data_pipe_reg                                      [0:DELAY];
  reg     [    7:0] bits_pipe_reg                                      [0:DELAY];
  reg     [DELAY:0] invalid_pipe_reg;
  integer           i;

  always @(posedge clk) begin
    if (rst) begin
      go_pipe_reg <= {(DELAY + 1) {1'b0}};
    end else begin
      go_pipe_reg <= {go_pipe_reg[DELAY-1:0], go_reg};
    end
  end

  always @(posedge clk) begin
    data_pipe_reg[0]    <= result_word;
    bits_pipe_reg[0]    <= bits_word;
    invalid_pipe_reg[0] <= invalid;
    for (i = 1; i <= DELAY; i = i + 1) begin
      data_pipe_reg[i]    <= data_pipe_reg[i-1];
      bits_pipe_reg[i]    <= bits_pipe_reg[i-1];
      invalid_pipe_reg[i] <= invalid_pipe_reg[i-1];
    end
  end

  wire done = go_pipe_reg[DELAY];

  assign m_valid  = done;
  assign m_data   = data_pipe_reg[DELAY] & {64{done}};
  assign m_bits   = bits_pipe_reg[DELAY] & {8{done}};
  assign m_fflags = {invalid_pipe_reg[DELAY] & done, 4'd0};

endmodule
