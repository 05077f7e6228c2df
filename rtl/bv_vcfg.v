// Speculative and committed vtype and vl, and the vsetvl family.
`include "bv_defs.vh"

module bv_vcfg (
    input  wire         clk,
    input  wire         rst,
    input  wire [31:15] s_cfg_bits,
    input  wire [  4:0] s_rd,
    input  wire [ 63:0] s_rs1,
    input  wire [ 63:0] s_rs2,
    input  wire         s_set_valid,
    input  wire         s_trim_valid,
    input  wire [ 10:0] s_trim_vl,
    input  wire         s_commit_valid,
    input  wire [  8:0] s_commit_vtype,
    input  wire [ 10:0] s_commit_vl,
    input  wire         s_recover,
    output wire [  8:0] m_vtype,
    output wire [ 10:0] m_vl,
    output wire [  8:0] m_new_vtype,
    output wire [ 10:0] m_new_vl
);

  // vtype is kept as {vill, vma, vta, vsew, vlmul}
  reg [8:0] spec_vtype_reg;
  reg [10:0] spec_vl_reg;
  reg [8:0] commit_vtype_reg;
  reg [10:0] commit_vl_reg;

  // REQUESTED VTYPE
  wire immediate_avl = (s_cfg_bits[31:30] == 2'b11);
  wire register_vtype = (s_cfg_bits[31:30] == 2'b10);
  wire [63:0] requested = register_vtype ? s_rs2 :
                          immediate_avl ? {54'd0, s_cfg_bits[`BV_ZIMM10]} : {53'd0, s_cfg_bits[`BV_ZIMM11]};
  wire [2:0] vsew = requested[`BV_VSEW];
  wire [2:0] vlmul = requested[`BV_VLMUL];
  wire signed [3:0] lmul_log = {vlmul[2], vlmul};

  // Fractional LMUL must still hold one element of SEW at ELEN 64.
  wire vill = (requested[63:8] != 56'd0) | (vlmul == 3'b100) | vsew[2] |
              ((lmul_log < 0) && ($signed(
      {1'b0, vsew}
  ) > 4'sd3 + lmul_log));

  // VLMAX
  wire signed [4:0] vlmax_log = 5'sd7 - $signed({2'b00, vsew}) + {lmul_log[3], lmul_log};
  wire [10:0] vlmax = 11'd1 << vlmax_log;

  // NEW VL
  wire [4:0] rd = s_rd;
  wire [4:0] rs1 = s_cfg_bits[`BV_RS1];
  reg [10:0] new_vl;
  always @(*) begin
    if (vill) begin
      new_vl = 11'd0;
    end else if (immediate_avl) begin
      new_vl = ({6'd0, rs1} > vlmax) ? vlmax : {6'd0, rs1};
    end else if (rs1 != 5'd0) begin
      new_vl = (s_rs1 > {53'd0, vlmax}) ? vlmax : s_rs1[10:0];
    end else if (rd != 5'd0) begin
      new_vl = vlmax;
    end else begin
      new_vl = (spec_vl_reg > vlmax) ? vlmax : spec_vl_reg;
    end
  end

  assign m_new_vtype = vill ? 9'h100 : {1'b0, requested[7:0]};
  assign m_new_vl = new_vl;

  // STATE
  always @(posedge clk) begin
    if (rst) begin
      spec_vtype_reg <= 9'h100;
      spec_vl_reg <= 11'd0;
      commit_vtype_reg <= 9'h100;
      commit_vl_reg <= 11'd0;
    end else begin
      if (s_commit_valid) begin
        commit_vtype_reg <= s_commit_vtype;
        commit_vl_reg <= s_commit_vl;
      end
      // Recovery takes the next-state committed values, as the rename table does.
      if (s_recover) begin
        spec_vtype_reg <= s_commit_valid ? s_commit_vtype : commit_vtype_reg;
        spec_vl_reg <= s_commit_valid ? s_commit_vl : commit_vl_reg;
      end else if (s_trim_valid) begin
        spec_vl_reg <= s_trim_vl;
      end else if (s_set_valid) begin
        spec_vtype_reg <= m_new_vtype;
        spec_vl_reg <= new_vl;
      end
    end
  end

  assign m_vtype = spec_vtype_reg;
  assign m_vl = spec_vl_reg;

endmodule
