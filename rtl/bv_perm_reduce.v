// Integer reduction of one vs2 group: element enables, inactive elements and the tree per SEW.
`include "bv_defs.vh"

module bv_perm_reduce (
    input  wire         clk,
    input  wire         s_prepare,      // load the enables of the next group
    input  wire [  4:0] s_next_index,
    input  wire [  2:0] s_next_sew,
    input  wire [ 10:0] s_next_vstart,
    input  wire [ 10:0] s_next_vl,
    input  wire [  2:0] s_function,
    input  wire         s_signed,
    input  wire [  2:0] s_sew,
    input  wire         s_masked,
    input  wire [255:0] s_mask,
    input  wire [255:0] s_group,
    output reg  [ 63:0] m_value
);

  // reduction functions
  localparam [2:0] RED_AND = 3'd1;
  localparam [2:0] RED_MINU = 3'd4;
  localparam [2:0] RED_MIN = 3'd5;
  localparam [2:0] RED_MAX = 3'd7;

  // Identity of the reduction function, sign-extended to 64 bits so narrower trees take its
  // top bit and the bits below their own top.
  reg [63:0] identity;
  always @(*) begin
    case (s_function)
      RED_AND, RED_MINU: identity = {64{1'b1}};
      RED_MIN: identity = {1'b0, {63{1'b1}}};
      RED_MAX: identity = {1'b1, 63'd0};
      default: identity = 64'd0;
    endcase
  end

  function [63:0] extend;
    input [63:0] value;
    input [2:0] width;
    input sign;
    begin
      case (width)
        3'd0: extend = {{56{sign & value[7]}}, value[7:0]};
        3'd1: extend = {{48{sign & value[15]}}, value[15:0]};
        3'd2: extend = {{32{sign & value[31]}}, value[31:0]};
        default: extend = value;
      endcase
    end
  endfunction

  // ELEMENT ENABLES OF THIS VS2 GROUP
  // The body enables and mask offset of the next vs2 group are prepared a cycle ahead, to keep
  // the vl and vstart compares off the tree path.
  wire [9:0] next_base = {s_next_index, 5'd0} >> s_next_sew;
  reg [31:0] next_body_on;
  reg [10:0] element_index;
  integer e;
  always @(*) begin
    for (e = 0; e < 32; e = e + 1) begin
      element_index   = {1'b0, next_base} + e[10:0];
      next_body_on[e] = (element_index >= s_next_vstart) & (element_index < s_next_vl);
    end
  end

  reg [ 7:0] mask_offset_reg;
  reg [31:0] body_on_reg;
  always @(posedge clk) begin
    if (s_prepare) begin
      mask_offset_reg <= next_base[7:0];
      body_on_reg <= next_body_on;
    end
  end

  reg [31:0] element_on;
  always @(*) begin
    for (e = 0; e < 32; e = e + 1) begin
      element_on[e] = body_on_reg[e] & (~s_masked | s_mask[mask_offset_reg+e[7:0]]);
    end
  end

  // ONE TREE PER SEW
  // Each tree is only as wide as its widest result, which keeps the SEW=8 and SEW=16 trees short.
  reg [511:0] leaves8;
  reg [511:0] leaves16;
  reg [511:0] leaves32;
  reg [255:0] leaves64;
  always @(*) begin
    for (e = 0; e < 32; e = e + 1) begin
      leaves8[16*e+:16] = element_on[e] ?
          {{8{s_signed & s_group[8*e+7]}}, s_group[8*e+:8]} : {identity[63], identity[14:0]};
    end
    for (e = 0; e < 16; e = e + 1) begin
      leaves16[32*e+:32] = element_on[e] ?
          {{16{s_signed & s_group[16*e+15]}}, s_group[16*e+:16]} : {identity[63], identity[30:0]};
    end
    for (e = 0; e < 8; e = e + 1) begin
      leaves32[64*e+:64] = element_on[e] ?
          {{32{s_signed & s_group[32*e+31]}}, s_group[32*e+:32]} : identity;
    end
    for (e = 0; e < 4; e = e + 1) begin
      leaves64[64*e+:64] = element_on[e] ? s_group[64*e+:64] : identity;
    end
  end

  wire [15:0] tree8;
  wire [31:0] tree16;
  wire [63:0] tree32;
  wire [63:0] tree64;
  bv_perm_fold #(
      .WIDTH (16),
      .LEAVES(32)
  ) u_fold8 (
      .s_function(s_function),
      .s_leaves  (leaves8),
      .m_value   (tree8)
  );
  bv_perm_fold #(
      .WIDTH (32),
      .LEAVES(16)
  ) u_fold16 (
      .s_function(s_function),
      .s_leaves  (leaves16),
      .m_value   (tree16)
  );
  bv_perm_fold #(
      .WIDTH (64),
      .LEAVES(8)
  ) u_fold32 (
      .s_function(s_function),
      .s_leaves  (leaves32),
      .m_value   (tree32)
  );
  bv_perm_fold #(
      .WIDTH (64),
      .LEAVES(4)
  ) u_fold64 (
      .s_function(s_function),
      .s_leaves  (leaves64),
      .m_value   (tree64)
  );

  always @(*) begin
    case (s_sew)
      `BV_SEW_8: m_value = extend({48'd0, tree8}, 3'd1, s_signed);
      `BV_SEW_16: m_value = extend({32'd0, tree16}, 3'd2, s_signed);
      `BV_SEW_32: m_value = tree32;
      default: m_value = tree64;
    endcase
  end

endmodule
