// Stub of bv_alu: final ports, placeholder body.
`include "bv_defs.vh"

module bv_alu (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_valid,
    input  wire [31:0] s_insn,
    input  wire [ 2:0] s_sew,
    input  wire [ 1:0] s_vxrm,
    input  wire [63:0] s_scalar,
    input  wire [63:0] s_vs1,
    input  wire [63:0] s_vs2,
    input  wire [ 7:0] s_mask,
    input  wire [ 7:0] s_active,
    input  wire [10:0] s_elem_base,
    output wire        m_valid,
    output wire [63:0] m_data,
    output wire [ 7:0] m_bits,
    output wire        m_vxsat
);

  assign m_valid = 0;
  assign m_data  = 0;
  assign m_bits  = 0;
  assign m_vxsat = 0;

endmodule
