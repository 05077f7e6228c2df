// FP fused multiply-add pipeline: adds, multiplies and multiply-adds, plain and widening.
`include "bv_defs.vh"

module bv_fpu_fma (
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

  localparam integer STAGES = `BV_LAT_FMA - 1;  // registers inside the element paths

  // DECODE
  wire [5:0] funct6 = s_insn[`BV_FUNCT6];
  wire [2:0] funct3 = s_insn[`BV_FUNCT3];
  wire opf = (s_insn[`BV_OPCODE] == `BV_OP_V) & ((funct3 == `BV_OPFVV) | (funct3 == `BV_OPFVF));
  wire vf = funct3 == `BV_OPFVF;

  wire op_add = (funct6 == 6'b000000) | (funct6 == 6'b000010);  // vfadd, vfsub
  wire op_rsub = vf & (funct6 == 6'b100111);
  wire op_mul = funct6 == 6'b100100;
  wire op_madd = funct6[5:2] == 4'b1010;  // vfmadd to vfnmsub
  wire op_macc = funct6[5:2] == 4'b1011;  // vfmacc to vfnmsac
  wire op_wadd = (funct6 == 6'b110000) | (funct6 == 6'b110010);
  wire op_wadd_w = (funct6 == 6'b110100) | (funct6 == 6'b110110);
  wire op_wmul = funct6 == 6'b111000;
  wire op_wmacc = funct6[5:2] == 4'b1111;
  wire widen = op_wadd | op_wadd_w | op_wmul | op_wmacc;
  wire fused = op_madd | op_macc | op_wmacc;

  wire sew16 = s_sew == `BV_SEW_16;
  wire sew32 = s_sew == `BV_SEW_32;
  wire sew64 = s_sew == `BV_SEW_64;
  wire fp64 = widen ? sew32 : sew64;
  wire fp32 = widen ? sew16 : sew32;
  wire fp16 = !widen & sew16;

  // Register fields, the mask and the active bits past four elements are not needed.
  wire unused_inputs = ^{
    s_insn[`BV_VM], s_insn[`BV_VS2], s_insn[`BV_VS1], s_insn[`BV_VD], s_mask, s_active[7:4]
  };

  wire claim = s_valid & opf & (fp64 | fp32 | fp16) &
      (op_add | op_rsub | op_mul | op_madd | op_macc | widen);

  // OPERAND ROLES
  // The element computes a * b + c; add forms take b = 1 and multiplies have no addend.
  // X is vs2, Y is vs1 or the scalar, D is the old destination.
  wire a_from_y = fused | op_wadd_w;
  wire b_one = op_add | op_rsub | op_wadd | op_wadd_w;
  wire b_from_y = op_mul | op_wmul;
  wire b_from_d = op_madd;
  wire c_none = op_mul | op_wmul;
  wire c_from_y = op_add | op_rsub | op_wadd;
  wire c_from_x = op_madd | op_wadd_w;
  wire negate_product = (fused & funct6[0]) | op_rsub | (op_wadd_w & funct6[1]);
  wire negate_addend = (fused & (funct6[0] ^ funct6[1])) | ((op_add | op_wadd) & funct6[1]);

  wire x_narrow = widen & !op_wadd_w;
  wire y_narrow = widen;
  wire a_narrow = a_from_y ? y_narrow : x_narrow;
  wire b_narrow = !b_one & !b_from_d & (b_from_y ? y_narrow : x_narrow);
  // A narrow addend is always Y.
  wire c_narrow = c_from_y & y_narrow;

  // A narrower value that is not NaN-boxed reads as the canonical NaN.
  function [63:0] scalar_word;
    input [63:0] value;
    input [2:0] sew;
    begin
      case (sew)
        `BV_SEW_16: scalar_word = {4{(&value[63:16]) ? value[15:0] : 16'h7e00}};
        `BV_SEW_32: scalar_word = {2{(&value[63:32]) ? value[31:0] : 32'h7fc0_0000}};
        default: scalar_word = value;
      endcase
    end
  endfunction

  wire [ 63:0] word_y = vf ? scalar_word(s_scalar, s_sew) : s_vs1;
  wire [ 63:0] word_a = a_from_y ? word_y : s_vs2;
  wire [ 63:0] word_b = b_from_y ? word_y : b_from_d ? s_vd : s_vs2;
  wire [ 63:0] word_c = c_from_y ? word_y : c_from_x ? s_vs2 : s_vd;

  // ELEMENT PATHS
  // Narrow sources sit in the low half of the word, one per wide element.
  wire [105:0] product;
  wire [ 52:0] mul_a64;
  wire [ 52:0] mul_b64;
  wire [ 47:0] mul_a32;
  wire [ 47:0] mul_b32;
  wire [ 43:0] mul_a16;
  wire [ 43:0] mul_b16;
  wire [ 63:0] result64;
  wire [ 63:0] result32;
  wire [ 63:0] result16;
  wire [  4:0] flags64;
  wire [  9:0] flags32;
  wire [ 19:0] flags16;

  bv_fpu_fma_path #(
      .EXP_W       (11),
      .SIG_W       (53),
      .NARROW_EXP_W(8),
      .NARROW_SIG_W(24)
  ) u_path64 (
      .clk             (clk),
      .s_frm           (s_frm),
      .s_a             (a_narrow ? {32'd0, word_a[31:0]} : word_a),
      .s_b             (b_narrow ? {32'd0, word_b[31:0]} : word_b),
      .s_c             (word_c),
      .s_c_narrow_value(word_y[31:0]),
      .s_a_narrow      (a_narrow),
      .s_b_narrow      (b_narrow),
      .s_c_narrow      (c_narrow),
      .s_b_one         (b_one),
      .s_c_none        (c_none),
      .s_negate_product(negate_product),
      .s_negate_addend (negate_addend),
      .m_mul_a         (mul_a64),
      .m_mul_b         (mul_b64),
      .s_product       (product),
      .m_result        (result64),
      .m_fflags        (flags64)
  );

  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_path32
      bv_fpu_fma_path #(
          .EXP_W       (8),
          .SIG_W       (24),
          .NARROW_EXP_W(5),
          .NARROW_SIG_W(11)
      ) u_path (
          .clk             (clk),
          .s_frm           (s_frm),
          .s_a             (a_narrow ? {16'd0, word_a[k*16+:16]} : word_a[k*32+:32]),
          .s_b             (b_narrow ? {16'd0, word_b[k*16+:16]} : word_b[k*32+:32]),
          .s_c             (word_c[k*32+:32]),
          .s_c_narrow_value(word_y[k*16+:16]),
          .s_a_narrow      (a_narrow),
          .s_b_narrow      (b_narrow),
          .s_c_narrow      (c_narrow),
          .s_b_one         (b_one),
          .s_c_none        (c_none),
          .s_negate_product(negate_product),
          .s_negate_addend (negate_addend),
          .m_mul_a         (mul_a32[k*24+:24]),
          .m_mul_b         (mul_b32[k*24+:24]),
          .s_product       (product[k*48+:48]),
          .m_result        (result32[k*32+:32]),
          .m_fflags        (flags32[k*5+:5])
      );
    end

    // The FP16 paths have no narrower source, so their narrow format is their own.
    for (k = 0; k < 4; k = k + 1) begin : g_path16
      bv_fpu_fma_path #(
          .EXP_W       (5),
          .SIG_W       (11),
          .NARROW_EXP_W(5),
          .NARROW_SIG_W(11)
      ) u_path (
          .clk             (clk),
          .s_frm           (s_frm),
          .s_a             (word_a[k*16+:16]),
          .s_b             (word_b[k*16+:16]),
          .s_c             (word_c[k*16+:16]),
          .s_c_narrow_value(word_c[k*16+:16]),
          .s_a_narrow      (1'b0),
          .s_b_narrow      (1'b0),
          .s_c_narrow      (1'b0),
          .s_b_one         (b_one),
          .s_c_none        (c_none),
          .s_negate_product(negate_product),
          .s_negate_addend (negate_addend),
          .m_mul_a         (mul_a16[k*11+:11]),
          .m_mul_b         (mul_b16[k*11+:11]),
          .s_product       (product[k*22+:22]),
          .m_result        (result16[k*16+:16]),
          .m_fflags        (flags16[k*5+:5])
      );
    end
  endgenerate

  // SHARED MULTIPLIER
  bv_fpu_fma_mul u_mul (
      .clk      (clk),
      .s_a      (fp64 ? mul_a64 : fp32 ? {5'd0, mul_a32} : {9'd0, mul_a16}),
      .s_b      (fp64 ? mul_b64 : fp32 ? {5'd0, mul_b32} : {9'd0, mul_b16}),
      .s_fp32   (fp32),
      .s_fp16   (fp16),
      .m_product(product)
  );

  // CONTROL PIPELINE
  reg [  STAGES-1:0] claim_reg;
  reg [STAGES*2-1:0] format_reg;  // 2'b11 FP64, 2'b10 FP32, 2'b01 FP16
  reg [STAGES*4-1:0] active_reg;

  always @(posedge clk) begin
    if (rst) begin
      claim_reg <= {STAGES{1'b0}};
    end else begin
      claim_reg <= {claim_reg[STAGES-2:0], claim};
    end
  end

  always @(posedge clk) begin
    format_reg <= {format_reg[STAGES*2-3:0], fp64 | fp32, fp64 | fp16};
    active_reg <= {active_reg[STAGES*4-5:0], s_active[3:0]};
  end

  wire last_claim = claim_reg[STAGES-1];
  wire [1:0] last_format = format_reg[STAGES*2-1-:2];
  wire [3:0] last_active = active_reg[STAGES*4-1-:4];

  // RESULT
  reg [63:0] result;
  reg [4:0] flags;
  always @(*) begin
    case (last_format)
      2'b11: begin
        result = result64;
        flags  = flags64 & {5{last_active[0]}};
      end
      2'b10: begin
        result = result32;
        flags  = (flags32[4:0] & {5{last_active[0]}}) | (flags32[9:5] & {5{last_active[1]}});
      end
      default: begin
        result = result16;
        flags = (flags16[4:0] & {5{last_active[0]}}) | (flags16[9:5] & {5{last_active[1]}}) |
            (flags16[14:10] & {5{last_active[2]}}) | (flags16[19:15] & {5{last_active[3]}});
      end
    endcase
  end

  // Another pipeline's results are ORed with these, so they are zero unless this one claimed.
  reg        valid_reg;
  reg [63:0] data_reg;
  reg [ 4:0] fflags_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg  <= 1'b0;
      data_reg   <= 64'd0;
      fflags_reg <= 5'd0;
    end else begin
      valid_reg  <= last_claim;
      data_reg   <= last_claim ? result : 64'd0;
      fflags_reg <= last_claim ? flags : 5'd0;
    end
  end

  assign m_valid  = valid_reg;
  assign m_data   = data_reg;
  assign m_bits   = 8'd0;
  assign m_fflags = fflags_reg;

endmodule
