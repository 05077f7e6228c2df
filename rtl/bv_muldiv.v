// Lane multiply-divide unit: operand decode for the pipelined multiplier and the iterative divider.
`include "bv_defs.vh"

module bv_muldiv (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_valid,
    output wire        s_ready,
    input  wire [31:0] s_insn,
    input  wire [ 2:0] s_sew,
    input  wire [ 1:0] s_vxrm,
    input  wire [63:0] s_scalar,
    input  wire [63:0] s_vs1,
    input  wire [63:0] s_vs2,
    input  wire [63:0] s_vd,
    input  wire [ 7:0] s_mask,
    input  wire [ 7:0] s_active,
    output wire        m_valid,
    output wire [63:0] m_data,
    output wire        m_vxsat,
    output wire [63:0] m_div_data
);

  localparam [1:0] KIND_LOW = 2'd0;
  localparam [1:0] KIND_HIGH = 2'd1;
  localparam [1:0] KIND_WIDE = 2'd2;
  localparam [1:0] KIND_SMUL = 2'd3;

  // scalar in every element
  function [63:0] replicate;
    input [63:0] value;
    input [1:0] size;
    begin
      case (size)
        2'd0: replicate = {8{value[7:0]}};
        2'd1: replicate = {4{value[15:0]}};
        2'd2: replicate = {2{value[31:0]}};
        default: replicate = value;
      endcase
    end
  endfunction

  // DECODE
  wire [5:0] funct6 = s_insn[`BV_FUNCT6];
  wire [2:0] funct3 = s_insn[`BV_FUNCT3];
  wire [1:0] sew = s_sew[1:0];

  wire opm = (funct3 == `BV_OPMVV) | (funct3 == `BV_OPMVX);
  wire use_scalar = (funct3 == `BV_OPMVX) | (funct3 == `BV_OPIVX);
  wire op_divide = opm & (funct6[5:2] == 4'b1000);  // vdivu, vdiv, vremu, vrem
  wire op_smul = !opm & (funct6 == `BV_F6_VSMUL);
  wire op_high = opm & (funct6[5:2] == 4'b1001) & (funct6 != `BV_F6_VMUL);
  wire op_add = opm & (funct6[5:3] == 3'b101);  // vmadd, vnmsub, vmacc, vnmsac
  wire op_add_vd = op_add & !funct6[2];  // vmadd and vnmsub multiply vd
  wire op_widen = opm & (funct6[5:4] == 2'b11);
  wire op_widen_add = op_widen & funct6[2];  // vwmaccu, vwmacc, vwmaccus, vwmaccsu

  // Plain and negated low-half forms are decoded as signed, which needs no unsigned correction.
  reg [1:0] kind;
  reg x_signed;
  reg y_signed;
  always @(*) begin
    kind = KIND_LOW;
    x_signed = 1'b1;
    y_signed = 1'b1;
    if (op_smul) begin
      kind = KIND_SMUL;
    end else if (op_high) begin
      kind = KIND_HIGH;
      x_signed = funct6[1];
      y_signed = funct6[0];
    end else if (op_widen_add) begin
      kind = KIND_WIDE;
      x_signed = funct6[1] ^ funct6[0];
      y_signed = funct6[0];
    end else if (op_widen) begin
      kind = KIND_WIDE;
      x_signed = funct6[1];
      y_signed = funct6[0];
    end
  end

  // OPERANDS
  // x is the multiplicand, y the Booth-coded multiplier; the scalar is always y.
  wire [63:0] operand = use_scalar ? replicate(s_scalar, sew) : s_vs1;
  wire [63:0] multiplicand = op_add_vd ? s_vd : s_vs2;
  wire [63:0] addend = op_add_vd ? s_vs2 : (op_add | op_widen_add) ? s_vd : 64'd0;

  bv_mul u_mul (
      .clk          (clk),
      .rst          (rst),
      .s_valid      (s_valid & !op_divide),
      .s_sew        (sew),
      .s_vxrm       (s_vxrm),
      .s_kind       (kind),
      .s_x_signed   (x_signed),
      .s_y_signed   (y_signed),
      .s_negate     (op_add & funct6[1]),
      .s_addend_wide(op_widen_add),
      .s_x          (multiplicand),
      .s_y          (operand),
      .s_addend     (addend),
      .s_active     (s_active),
      .m_valid      (m_valid),
      .m_data       (m_data),
      .m_vxsat      (m_vxsat)
  );

  bv_div u_div (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_valid & op_divide),
      .s_sew      (sew),
      .s_signed   (funct6[0]),
      .s_remainder(funct6[1]),
      .s_dividend (s_vs2),
      .s_divisor  (operand),
      .s_vd       (s_vd),
      .s_active   (s_active),
      .m_data     (m_div_data)
  );

  assign s_ready = 1'b1;

  // The mask arrives already folded into s_active; SEW is at most 64.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{s_mask, s_sew[2], s_insn[`BV_VS1], s_insn[`BV_VS2], s_insn[`BV_VD],
                         s_insn[`BV_VM], s_insn[`BV_OPCODE]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
