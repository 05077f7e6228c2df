// Scalar result port: vsetvl results and permute-unit results onto m_result.
`include "bv_defs.vh"

module bv_dispatch_result #(
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst,
    input wire s_open,
    input wire s_kill,

    input wire             s_cfg_valid,
    input wire [TAG_W-1:0] s_cfg_tag,
    input wire [      8:0] s_cfg_vtype,
    input wire [     10:0] s_cfg_vl,

    input  wire             s_pm_valid,
    output wire             s_pm_ready,
    input  wire             s_pm_live,   // the tag lookup found a live ROB entry
    input  wire [TAG_W-1:0] s_pm_tag,
    input  wire             s_pm_fp,
    input  wire [     63:0] s_pm_data,
    output wire             m_pm_take,

    output wire             m_result_valid,
    output wire [TAG_W-1:0] m_result_tag,
    output wire             m_result_fp,
    output wire [     63:0] m_result_data,
    output wire             m_result_vcfg,
    output wire [     10:0] m_result_vl,
    output wire [     63:0] m_result_vtype,

    output wire m_busy
);

  // A vsetvl result waits one cycle in its own register and has priority over the permute unit.
  reg             cfg_valid_reg;
  reg [TAG_W-1:0] cfg_tag_reg;
  reg [      8:0] cfg_vtype_reg;
  reg [     10:0] cfg_vl_reg;
  reg             result_valid_reg;
  reg [TAG_W-1:0] result_tag_reg;
  reg             result_fp_reg;
  reg [     63:0] result_data_reg;
  reg             result_vcfg_reg;
  reg [     10:0] result_vl_reg;
  reg [      8:0] result_vtype_reg;

  assign s_pm_ready = s_open & ~cfg_valid_reg;
  assign m_pm_take  = s_pm_valid & s_pm_ready & s_pm_live;
  wire cfg_send = cfg_valid_reg & ~s_kill;

  always @(posedge clk) begin
    if (rst) begin
      cfg_valid_reg <= 1'b0;
      result_valid_reg <= 1'b0;
    end else begin
      cfg_valid_reg <= s_cfg_valid & ~s_kill;
      result_valid_reg <= cfg_send | m_pm_take;
    end
  end

  always @(posedge clk) begin
    if (s_cfg_valid) begin
      cfg_tag_reg <= s_cfg_tag;
      cfg_vtype_reg <= s_cfg_vtype;
      cfg_vl_reg <= s_cfg_vl;
    end
    if (cfg_send) begin
      result_tag_reg <= cfg_tag_reg;
      result_fp_reg <= 1'b0;
      result_data_reg <= {53'd0, cfg_vl_reg};
      result_vcfg_reg <= 1'b1;
      result_vl_reg <= cfg_vl_reg;
      result_vtype_reg <= cfg_vtype_reg;
    end else begin
      result_tag_reg <= s_pm_tag;
      result_fp_reg <= s_pm_fp;
      result_data_reg <= s_pm_data;
      result_vcfg_reg <= 1'b0;
      result_vl_reg <= 11'd0;
      result_vtype_reg <= 9'd0;
    end
  end

  assign m_result_valid = result_valid_reg;
  assign m_result_tag = result_tag_reg;
  assign m_result_fp = result_fp_reg;
  assign m_result_data = result_data_reg;
  assign m_result_vcfg = result_vcfg_reg;
  assign m_result_vl = result_vl_reg;
  assign m_result_vtype = {result_vtype_reg[8], 55'd0, result_vtype_reg[7:0]};
  assign m_busy = cfg_valid_reg | result_valid_reg;

endmodule
