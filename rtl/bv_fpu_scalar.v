// FP scalar operand of the .vf forms, NaN-box checked and copied into every element.
`include "bv_defs.vh"

module bv_fpu_scalar (
    input  wire [ 2:0] s_sew,
    input  wire [63:0] s_scalar,
    output reg  [63:0] m_word
);

  localparam [15:0] CANONICAL_H = 16'h7e00;
  localparam [31:0] CANONICAL_S = 32'h7fc0_0000;

  wire boxed_h = &s_scalar[63:16];
  wire boxed_s = &s_scalar[63:32];

  always @(*) begin
    case (s_sew)
      `BV_SEW_16: m_word = {4{boxed_h ? s_scalar[15:0] : CANONICAL_H}};
      `BV_SEW_32: m_word = {2{boxed_s ? s_scalar[31:0] : CANONICAL_S}};
      default: m_word = s_scalar;
    endcase
  end

endmodule
