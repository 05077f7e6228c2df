// Integer reduction of whole vs2 registers, one register a cycle in four stages.
`include "bv_defs.vh"

module bv_perm_reduce (
    input  wire          clk,
    input  wire          rst,
    input  wire          s_start,           // a micro-op is accepted
    input  wire          s_idle,            // no micro-op held, enables follow s_start_*
    input  wire [   2:0] s_start_sew,
    input  wire [  10:0] s_start_vstart,
    input  wire [  10:0] s_start_vl,
    input  wire [   2:0] s_function,
    input  wire          s_signed,
    input  wire [   2:0] s_sew,
    input  wire [  10:0] s_vstart,
    input  wire [  10:0] s_vl,
    input  wire          s_masked,
    input  wire          s_mask_valid,      // all of v0
    input  wire [1023:0] s_mask,
    input  wire          s_initial_valid,   // element 0 of vs1, extended
    input  wire [  63:0] s_initial,
    input  wire          s_register_valid,
    input  wire          s_register_last,
    input  wire [1023:0] s_register,
    output wire          m_done,
    output wire          m_done_next,
    output wire [  63:0] m_value
);

  // reduction functions
  localparam [2:0] RED_AND = 3'd1;
  localparam [2:0] RED_OR = 3'd2;
  localparam [2:0] RED_XOR = 3'd3;
  localparam [2:0] RED_MINU = 3'd4;
  localparam [2:0] RED_MIN = 3'd5;
  localparam [2:0] RED_MAXU = 3'd6;
  localparam [2:0] RED_MAX = 3'd7;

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

  // FUNCTION CONTROLS
  // The function is decoded into registers, one cycle behind the micro-op's own registers and
  // long before its first register arrives, so that no decode sits in front of the fan-out to
  // the trees. Inactive elements take the identity of the function, sign-extended to 64 bits so
  // narrower trees take its top bit and the bits below their own top.
  reg [4:0] select_reg;  // sum, and, or, xor, min or max
  reg compare_signed_reg;
  reg max_reg;
  reg extend_signed_reg;
  reg [63:0] identity_reg;
  always @(posedge clk) begin
    case (s_function)
      RED_AND: select_reg <= 5'b00010;
      RED_OR: select_reg <= 5'b00100;
      RED_XOR: select_reg <= 5'b01000;
      RED_MINU, RED_MIN, RED_MAXU, RED_MAX: select_reg <= 5'b10000;
      default: select_reg <= 5'b00001;
    endcase
    compare_signed_reg <= (s_function == RED_MIN) | (s_function == RED_MAX);
    max_reg <= (s_function == RED_MAXU) | (s_function == RED_MAX);
    extend_signed_reg <= s_signed;
    case (s_function)
      RED_AND, RED_MINU: identity_reg <= {64{1'b1}};
      RED_MIN: identity_reg <= {1'b0, {63{1'b1}}};
      RED_MAX: identity_reg <= {1'b1, 63'd0};
      default: identity_reg <= 64'd0;
    endcase
  end


  // ELEMENT ENABLES OF THE NEXT REGISTER
  // The enables of a register are prepared in the cycle before it arrives, from vl, vstart and
  // its slice of v0, to keep the compares and the mask shift off the tree path. The candidates
  // (register 0 of a micro-op being taken, this register again, or the next one after a
  // register arrives) and both mask sources are worked out in parallel, so the micro-op and
  // response valids only pick among them at the end. Register 0 of a new micro-op starts at
  // element 0 and is not masked yet, so its candidate needs no shift.
  reg  [   2:0] index_reg;  // register expected next
  reg  [1023:0] mask_reg;
  reg  [ 127:0] enable_reg;
  wire [   2:0] step_index = index_reg + 3'd1;
  wire [   7:0] start_elements = 8'd128 >> s_start_sew;
  wire [   7:0] elements = 8'd128 >> s_sew;
  wire [  10:0] hold_base = {1'b0, index_reg, 7'd0} >> s_sew;
  wire [  10:0] step_base = {1'b0, step_index, 7'd0} >> s_sew;
  wire [1023:0] hold_new_slice = s_mask >> hold_base;
  wire [1023:0] hold_old_slice = mask_reg >> hold_base;
  wire [1023:0] step_slice = mask_reg >> step_base;
  reg  [ 127:0] start_enable;
  reg  [ 127:0] hold_enable;
  reg  [ 127:0] step_enable;
  reg  [  10:0] hold_element;
  reg  [  10:0] step_element;
  integer e;
  always @(*) begin
    for (e = 0; e < 128; e = e + 1) begin
      hold_element = hold_base + e[10:0];
      step_element = step_base + e[10:0];
      start_enable[e] = (e[7:0] < start_elements) & (e[10:0] >= s_start_vstart) &
                        (e[10:0] < s_start_vl);
      hold_enable[e] = (e[7:0] < elements) & (hold_element >= s_vstart) & (hold_element < s_vl) &
                       (~s_masked | (s_mask_valid ? hold_new_slice[e] : hold_old_slice[e]));
      step_enable[e] = (e[7:0] < elements) & (step_element >= s_vstart) & (step_element < s_vl) &
                       (~s_masked | step_slice[e]);
    end
  end
  wire [127:0] enable_next = s_idle ? start_enable : s_register_valid ? step_enable : hold_enable;

  always @(posedge clk) begin
    if (s_mask_valid) mask_reg <= s_mask;
    if (s_idle | s_mask_valid | s_register_valid) enable_reg <= enable_next;
  end

  // KEYS
  // The trees and the accumulator hold keys, on which every min and max is an unsigned minimum:
  // the top bit is inverted for a signed compare and every bit for a maximum. This keeps the
  // function's selects off the compares of every node.
  wire [15:0] key16 = {16{max_reg}} ^ {compare_signed_reg, 15'd0};
  wire [31:0] key32 = {32{max_reg}} ^ {compare_signed_reg, 31'd0};
  wire [63:0] key64 = {64{max_reg}} ^ {compare_signed_reg, 63'd0};
  wire [39:0] key40 = {key64[63], key64[38:0]};

  // FIRST STAGE: LEAVES AND ONE LEVEL
  // The whole read arrives straight from the lanes, unregistered, so this stage is kept short.
  // The SEW 32 tree works on 40 bits. Its values are extended 32-bit elements or sums of at
  // most 32 of them, so bits 38 to 62 of the 64-bit value or key are all equal, and the third
  // stage widens back to 64 bits. The SEW 64 tree takes two-input nodes in the second and third
  // stages, so no 64-bit node has four inputs.
  reg [2047:0] leaves8;
  reg [2047:0] leaves16;
  reg [1279:0] leaves32;
  reg [1023:0] leaves64;
  always @(*) begin
    for (e = 0; e < 128; e = e + 1) begin
      leaves8[16*e+:16] = enable_reg[e] ?
          {{8{extend_signed_reg & s_register[8*e+7]}}, s_register[8*e+:8]} :
          {identity_reg[63], identity_reg[14:0]};
      leaves8[16*e+:16] = leaves8[16*e+:16] ^ key16;
    end
    for (e = 0; e < 64; e = e + 1) begin
      leaves16[32*e+:32] = enable_reg[e] ?
          {{16{extend_signed_reg & s_register[16*e+15]}}, s_register[16*e+:16]} :
          {identity_reg[63], identity_reg[30:0]};
      leaves16[32*e+:32] = leaves16[32*e+:32] ^ key32;
    end
    for (e = 0; e < 32; e = e + 1) begin
      leaves32[40*e+:40] = enable_reg[e] ?
          {{8{extend_signed_reg & s_register[32*e+31]}}, s_register[32*e+:32]} :
          {identity_reg[63], identity_reg[38:0]};
      leaves32[40*e+:40] = leaves32[40*e+:40] ^ key40;
    end
    for (e = 0; e < 16; e = e + 1) begin
      leaves64[64*e+:64] = enable_reg[e] ? s_register[64*e+:64] : identity_reg;
      leaves64[64*e+:64] = leaves64[64*e+:64] ^ key64;
    end
  end

  wire [1023:0] first8;
  wire [1023:0] first16;
  wire [ 639:0] first32;
  wire [ 511:0] first64;
  bv_perm_fold #(
      .WIDTH  (16),
      .LEAVES (128),
      .OUTPUTS(64)
  ) u_first8 (
      .s_select  (select_reg),
      .s_leaves  (leaves8),
      .m_values  (first8)
  );
  bv_perm_fold #(
      .WIDTH  (32),
      .LEAVES (64),
      .OUTPUTS(32)
  ) u_first16 (
      .s_select  (select_reg),
      .s_leaves  (leaves16),
      .m_values  (first16)
  );
  bv_perm_fold #(
      .WIDTH  (40),
      .LEAVES (32),
      .OUTPUTS(16)
  ) u_first32 (
      .s_select  (select_reg),
      .s_leaves  (leaves32),
      .m_values  (first32)
  );
  bv_perm_fold #(
      .WIDTH  (64),
      .LEAVES (16),
      .OUTPUTS(8)
  ) u_first64 (
      .s_select  (select_reg),
      .s_leaves  (leaves64),
      .m_values  (first64)
  );

  // The 16- and 32-bit trees and the 64-bit trees of the next stage read separate registers,
  // which halves the load on each register output and the select in front of it. The second
  // stage is split the same way.
  reg [1023:0] first_narrow_reg;  // SEW 8 and 16
  reg [ 639:0] first_wide_reg;  // SEW 32 and 64
  reg          first_valid_reg;
  reg          first_last_reg;
  always @(posedge clk) begin
    first_narrow_reg <= (s_sew == `BV_SEW_8) ? first8 : first16;
    first_wide_reg <= (s_sew == `BV_SEW_32) ? first32 : {128'd0, first64};
    first_last_reg <= s_register_last;
  end

  // SECOND STAGE: ONE LEVEL, FOUR-INPUT NODES BELOW SEW 64
  wire [255:0] second8;
  wire [255:0] second16;
  wire [159:0] second32;
  wire [255:0] second64;
  bv_perm_fold #(
      .WIDTH  (16),
      .LEAVES (64),
      .OUTPUTS(16),
      .RADIX  (4)
  ) u_second8 (
      .s_select  (select_reg),
      .s_leaves  (first_narrow_reg),
      .m_values  (second8)
  );
  bv_perm_fold #(
      .WIDTH  (32),
      .LEAVES (32),
      .OUTPUTS(8),
      .RADIX  (4)
  ) u_second16 (
      .s_select  (select_reg),
      .s_leaves  (first_narrow_reg),
      .m_values  (second16)
  );
  bv_perm_fold #(
      .WIDTH  (40),
      .LEAVES (16),
      .OUTPUTS(4),
      .RADIX  (4)
  ) u_second32 (
      .s_select  (select_reg),
      .s_leaves  (first_wide_reg),
      .m_values  (second32)
  );
  bv_perm_fold #(
      .WIDTH  (64),
      .LEAVES (8),
      .OUTPUTS(4)
  ) u_second64 (
      .s_select  (select_reg),
      .s_leaves  (first_wide_reg[511:0]),
      .m_values  (second64)
  );

  reg [255:0] second_narrow_reg;  // SEW 8 and 16
  reg [255:0] second_wide_reg;  // SEW 32 and 64
  reg         second_valid_reg;
  reg         second_last_reg;
  always @(posedge clk) begin
    second_narrow_reg <= (s_sew == `BV_SEW_8) ? second8 : second16;
    second_wide_reg <= (s_sew == `BV_SEW_32) ? {96'd0, second32} : second64;
    second_last_reg <= first_last_reg;
  end

  // THIRD STAGE: DOWN TO TWO VALUES
  // The narrow keys are turned back into values to be extended, and into 64-bit keys again.
  wire [ 63:0] quarter8;
  wire [ 31:0] third8;
  wire [ 63:0] third16;
  wire [ 79:0] third32;
  wire [127:0] third64;
  bv_perm_fold #(
      .WIDTH  (16),
      .LEAVES (16),
      .OUTPUTS(4),
      .RADIX  (4)
  ) u_quarter8 (
      .s_select  (select_reg),
      .s_leaves  (second_narrow_reg),
      .m_values  (quarter8)
  );
  bv_perm_fold #(
      .WIDTH  (16),
      .LEAVES (4),
      .OUTPUTS(2)
  ) u_third8 (
      .s_select  (select_reg),
      .s_leaves  (quarter8),
      .m_values  (third8)
  );
  bv_perm_fold #(
      .WIDTH  (32),
      .LEAVES (8),
      .OUTPUTS(2),
      .RADIX  (4)
  ) u_third16 (
      .s_select  (select_reg),
      .s_leaves  (second_narrow_reg),
      .m_values  (third16)
  );
  bv_perm_fold #(
      .WIDTH  (40),
      .LEAVES (4),
      .OUTPUTS(2)
  ) u_third32 (
      .s_select  (select_reg),
      .s_leaves  (second_wide_reg[159:0]),
      .m_values  (third32)
  );
  bv_perm_fold #(
      .WIDTH  (64),
      .LEAVES (4),
      .OUTPUTS(2)
  ) u_third64 (
      .s_select  (select_reg),
      .s_leaves  (second_wide_reg),
      .m_values  (third64)
  );

  reg [127:0] third_reg;
  reg         third_valid_reg;
  reg         third_last_reg;
  reg         initial_loaded_reg;
  wire        accumulate = third_valid_reg & initial_loaded_reg;
  always @(posedge clk) begin
    if (second_valid_reg) begin
      case (s_sew)
        `BV_SEW_8:
        third_reg <= {
          extend({48'd0, third8[31:16] ^ key16}, 3'd1, extend_signed_reg) ^ key64,
          extend({48'd0, third8[15:0] ^ key16}, 3'd1, extend_signed_reg) ^ key64
        };
        `BV_SEW_16:
        third_reg <= {
          extend({32'd0, third16[63:32] ^ key32}, 3'd2, extend_signed_reg) ^ key64,
          extend({32'd0, third16[31:0] ^ key32}, 3'd2, extend_signed_reg) ^ key64
        };
        `BV_SEW_32:
        third_reg <= {
          third32[79], {24{third32[78]}}, third32[78:40], third32[39], {24{third32[38]}}, third32[38:0]
        };
        default: third_reg <= third64;
      endcase
      third_last_reg <= second_last_reg;
    end
  end

  // FOURTH STAGE: ACCUMULATE
  // vs1 is read after the first register, so that register may wait here for it. Later
  // registers are read after vs1 and never find this stage still full.
  reg  [63:0] accumulator_reg;  // a key
  reg         done_reg;
  wire [63:0] accumulated;
  bv_perm_fold #(
      .WIDTH  (64),
      .LEAVES (3),
      .OUTPUTS(1),
      .RADIX  (3)
  ) u_accumulate (
      .s_select  (select_reg),
      .s_leaves  ({third_reg, accumulator_reg}),
      .m_values  (accumulated)
  );

  always @(posedge clk) begin
    if (s_initial_valid) begin
      accumulator_reg <= s_initial ^ key64;
    end else if (accumulate) begin
      accumulator_reg <= accumulated;
    end
  end

  always @(posedge clk) begin
    if (rst | s_start) begin
      index_reg <= 3'd0;
      first_valid_reg <= 1'b0;
      second_valid_reg <= 1'b0;
      third_valid_reg <= 1'b0;
      initial_loaded_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      if (s_register_valid) index_reg <= index_reg + 3'd1;
      first_valid_reg <= s_register_valid;
      second_valid_reg <= first_valid_reg;
      if (second_valid_reg) third_valid_reg <= 1'b1;
      else if (accumulate) third_valid_reg <= 1'b0;
      if (s_initial_valid) initial_loaded_reg <= 1'b1;
      if (accumulate & third_last_reg) done_reg <= 1'b1;
    end
  end

  assign m_done  = done_reg;
  assign m_done_next = accumulate & third_last_reg & ~done_reg;
  assign m_value = accumulator_reg ^ key64;

endmodule
