// Lane multiply-divide unit; not built in this release, results are zero.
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

  reg [`BV_LAT_MUL-1:0] valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 0;
    end else begin
      valid_reg <= {valid_reg[`BV_LAT_MUL-2:0], s_valid};
    end
  end

  assign s_ready = 1'b1;
  assign m_valid = valid_reg[`BV_LAT_MUL-1];
  assign m_data  = 64'd0;
  assign m_vxsat = 1'b0;
  assign m_div_data = 64'd0;

endmodule
