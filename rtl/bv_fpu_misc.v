// FP compares, min and max, sign injection, classify and moves; not built in this release.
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

  reg [`BV_LAT_FMA-1:0] valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 0;
    end else begin
      valid_reg <= {valid_reg[`BV_LAT_FMA-2:0], 1'b0};
    end
  end

  assign m_valid  = valid_reg[`BV_LAT_FMA-1];
  assign m_data   = 64'd0;
  assign m_bits   = 8'd0;
  assign m_fflags = 5'd0;

endmodule
