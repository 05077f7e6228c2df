// Data path of the slide engine's combine stage: old and mask registers, shift and merge.
`include "bv_defs.vh"

module bv_perm_slide_merge #(
    parameter OLD_SLOTS  = 3,
    parameter MASK_SLOTS = 3
) (
    input  wire         clk,
    input  wire         s_old_valid,     // a response fills an old register
    input  wire         s_mask_valid,    // a response fills a mask register
    input  wire         s_whole,
    input  wire [  1:0] s_slot,
    input  wire [  1:0] s_group,
    input  wire [255:0] s_data,
    input  wire [767:0] s_upper,
    input  wire         s_load,          // the combine register takes this step
    input  wire [  1:0] s_old_slot,
    input  wire [  1:0] s_mask_slot,
    input  wire [255:0] s_first,         // head of the source queue
    input  wire [255:0] s_second,
    input  wire [  3:0] s_step_low,      // one copy per quarter of the result
    input  wire [  3:0] s_step_high,
    input  wire [ 19:0] s_step_shift,
    input  wire [  3:0] s_step_narrow,
    input  wire [  2:0] s_sew,
    input  wire [  4:0] s_dest_group,
    input  wire         s_body,
    input  wire         s_masked,
    input  wire         s_insert,
    input  wire [  9:0] s_low_bytes,
    input  wire [ 10:0] s_high_bytes,
    input  wire [  9:0] s_insert_byte,
    input  wire [ 63:0] s_insert_value,
    output reg  [255:0] m_merged
);

  integer b;

  // OLD AND MASK REGISTERS
  reg [1023:0] old_data[0:OLD_SLOTS-1];
  reg [1023:0] mask_data[0:MASK_SLOTS-1];
  always @(posedge clk) begin
    if (s_old_valid & s_whole) old_data[s_slot] <= {s_upper, s_data};
    if (s_old_valid & ~s_whole) old_data[s_slot][256*s_group+:256] <= s_data;
    if (s_mask_valid & s_whole) mask_data[s_slot] <= {s_upper, s_data};
    if (s_mask_valid & ~s_whole) mask_data[s_slot][256*s_group+:256] <= s_data;
  end

  // SHIFT
  wire [255:0] shifted;
  genvar quarter;
  generate
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_shift
      wire [255:0] low_group = s_step_low[quarter] ? s_first : 256'd0;
      wire [255:0] high_group = s_step_high[quarter] ?
                                (s_step_low[quarter] ? s_second : s_first) : 256'd0;
      wire [127:0] narrow_cut = s_step_narrow[quarter] ? 128'd0 : {128{1'b1}};
      wire [511:0] pair = {
        narrow_cut & high_group[255:128],
        high_group[127:0],
        narrow_cut & low_group[255:128],
        low_group[127:0]
      };
      /* verilator lint_off UNUSEDSIGNAL */
      wire [511:0] shifted_wide = pair >> {s_step_shift[5*quarter+:5], 3'b000};
      /* verilator lint_on UNUSEDSIGNAL */
      assign shifted[64*quarter+:64] = shifted_wide[64*quarter+:64];
    end
  endgenerate

  // BYTE ENABLES
  // body: at or past the low bound (vstart, or the offset of vslideup), below vl, and active
  reg [1023:0] mask_bits_all;
  reg [  31:0] mask_bits;
  always @(*) begin
    mask_bits_all = mask_data[s_mask_slot];
    case (s_sew)
      `BV_SEW_8: mask_bits = mask_bits_all[{s_dest_group, 5'd0}+:32];
      `BV_SEW_16: mask_bits = {16'd0, mask_bits_all[{1'b0, s_dest_group, 4'd0}+:16]};
      `BV_SEW_32: mask_bits = {24'd0, mask_bits_all[{2'b0, s_dest_group, 3'd0}+:8]};
      default: mask_bits = {28'd0, mask_bits_all[{3'b0, s_dest_group, 2'd0}+:4]};
    endcase
  end
  reg [31:0] body_bytes;
  reg [31:0] insert_bytes;
  reg [ 4:0] byte_element;
  reg [ 4:0] insert_element;
  always @(*) begin
    insert_element = s_insert_byte[4:0] >> s_sew;
    for (b = 0; b < 32; b = b + 1) begin
      byte_element = b[4:0] >> s_sew;
      body_bytes[b] = s_body &
                      ((s_dest_group > s_low_bytes[9:5]) |
                       ((s_dest_group == s_low_bytes[9:5]) & (b[4:0] >= s_low_bytes[4:0]))) &
                      (({1'b0, s_dest_group} < s_high_bytes[10:5]) |
                       (({1'b0, s_dest_group} == s_high_bytes[10:5]) &
                        (b[4:0] < s_high_bytes[4:0]))) &
                      (~s_masked | mask_bits[byte_element]);
      insert_bytes[b] = s_insert & (s_dest_group == s_insert_byte[9:5]) &
                        (byte_element == insert_element);
    end
  end

  // COMBINE REGISTER
  reg [  1:0] c_group;
  reg [  1:0] c_old_slot;
  reg [  2:0] c_sew;
  reg [255:0] c_shifted;
  reg [ 31:0] c_body;
  reg [ 31:0] c_insert;
  reg [ 63:0] c_insert_value;
  always @(posedge clk) begin
    if (s_load) begin
      c_group <= s_dest_group[1:0];
      c_old_slot <= s_old_slot;
      c_sew <= s_sew;
      c_shifted <= shifted;
      c_body <= body_bytes;
      c_insert <= insert_bytes;
      c_insert_value <= s_insert_value;
    end
  end

  // MERGE
  reg [255:0] insert_repeat;
  always @(*) begin
    case (c_sew)
      `BV_SEW_8: insert_repeat = {32{c_insert_value[7:0]}};
      `BV_SEW_16: insert_repeat = {16{c_insert_value[15:0]}};
      `BV_SEW_32: insert_repeat = {8{c_insert_value[31:0]}};
      default: insert_repeat = {4{c_insert_value}};
    endcase
  end
  wire [1023:0] old_register_data = old_data[c_old_slot];
  wire [ 255:0] old_group = old_register_data[256*c_group+:256];
  always @(*) begin
    for (b = 0; b < 32; b = b + 1) begin
      m_merged[8*b+:8] = ~c_body[b] ? old_group[8*b+:8] :
                         c_insert[b] ? insert_repeat[8*b+:8] : c_shifted[8*b+:8];
    end
  end

endmodule
