// Iterative FP divide and square root; not built in this release.
`include "bv_defs.vh"

module bv_fpu_div (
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
    output wire [63:0] m_data,
    output wire [ 4:0] m_fflags
);

  assign m_data   = 64'd0;
  assign m_fflags = 5'd0;

endmodule
