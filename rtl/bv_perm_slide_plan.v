// Read plan of one slide: body bounds in bytes, source groups and old groups.
`include "bv_defs.vh"

module bv_perm_slide_plan (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BV_UOP_W-1:0] s_uop,  // only the vector and scalar fields
    /* verilator lint_on UNUSEDSIGNAL */
    output reg [4:0] m_last_group,
    output wire [5:0] m_base,  // signed source group of destination group 0
    output wire [4:0] m_shift,  // bytes
    output wire m_body,
    output wire [9:0] m_low_bytes,
    output wire [10:0] m_high_bytes,
    output wire [4:0] m_first_body,
    output wire [4:0] m_last_body,
    output wire m_source_none,
    output wire [4:0] m_source_first,
    output wire [4:0] m_source_last,
    output wire m_start_low,  // destination group 0 takes source group base
    output wire m_start_high,  // and source group base + 1
    output wire [31:0] m_need_old,
    output wire [7:0] m_old_registers,
    output wire m_has_mask,
    output wire m_mask_whole,
    output wire [1:0] m_mask_group,
    output wire [9:0] m_insert_byte,
    output reg [63:0] m_insert_value
);

  integer i;

  wire [2:0] sew = s_uop[`BV_UOP_SEW];
  wire [2:0] lmul = s_uop[`BV_UOP_LMUL];
  wire [10:0] vl = s_uop[`BV_UOP_VL];
  wire [10:0] vstart = s_uop[`BV_UOP_VSTART];
  wire masked = ~s_uop[`BV_VM];
  wire [2:0] funct3 = s_uop[`BV_FUNCT3];
  wire [63:0] scalar = s_uop[`BV_UOP_SCALAR];
  wire one = (funct3 == `BV_OPMVX) | (funct3 == `BV_OPFVF);
  wire up = ~s_uop[26];  // funct6 bit 0

  // group shape: register count, VLMAX in bytes, last source group below VLMAX
  reg [10:0] vlmax_bytes;
  reg [4:0] source_top;
  always @(*) begin
    case (lmul)
      `BV_LMUL_2: {m_last_group, vlmax_bytes, source_top} = {5'd7, 11'd256, 5'd7};
      `BV_LMUL_4: {m_last_group, vlmax_bytes, source_top} = {5'd15, 11'd512, 5'd15};
      `BV_LMUL_8: {m_last_group, vlmax_bytes, source_top} = {5'd31, 11'd1024, 5'd31};
      `BV_LMUL_F2: {m_last_group, vlmax_bytes, source_top} = {5'd3, 11'd64, 5'd1};
      `BV_LMUL_F4: {m_last_group, vlmax_bytes, source_top} = {5'd3, 11'd32, 5'd0};
      `BV_LMUL_F8: {m_last_group, vlmax_bytes, source_top} = {5'd3, 11'd16, 5'd0};
      default: {m_last_group, vlmax_bytes, source_top} = {5'd3, 11'd128, 5'd3};
    endcase
  end

  // OFFSET
  // An offset at or past VLMAX (far) slides nothing up and only zeros down.
  wire [10:0] offset = one ? 11'd1 : scalar[10:0];
  wire [13:0] offset_bytes = {3'd0, offset} << sew;
  wire far = ~one & ((|scalar[63:11]) | (offset_bytes >= {3'd0, vlmax_bytes}));
  wire [9:0] distance = far ? 10'd0 : offset_bytes[9:0];
  wire [10:0] slide = up ? (11'd0 - {1'b0, distance}) : {1'b0, distance};
  assign m_base = slide[10:5];
  assign m_shift = slide[4:0];

  // BODY
  wire [10:0] up_low = (vstart > offset) ? vstart : offset;
  wire [10:0] low = (up & ~one) ? up_low : vstart;
  assign m_body = (low < vl) & ~(far & up);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] low_wide = {3'd0, low} << sew;
  wire [13:0] high_wide = {3'd0, vl} << sew;
  wire [10:0] high_last = high_wide[10:0] - 11'd1;
  wire [10:0] low_round = {1'b0, low_wide[9:0]} + 11'd31;
  wire [13:0] insert_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  assign m_low_bytes = low_wide[9:0];  // below 1024 whenever there is a body
  assign m_high_bytes = high_wide[10:0];
  assign m_first_body = m_low_bytes[9:5];
  assign m_last_body = high_last[9:5];
  wire [5:0] low_ceil = low_round[10:5];
  wire [5:0] high_floor = m_high_bytes[10:5];

  // SOURCE GROUPS
  wire [6:0] base_wide = {m_base[5], m_base};
  wire [6:0] source_first_wide = {2'd0, m_first_body} + base_wide;
  wire [6:0] source_last_wide = {2'd0, m_last_body} + base_wide + {6'd0, |m_shift};
  assign m_source_none = ~m_body | (far & ~up) |
                         ($signed(source_first_wide) > $signed({2'd0, source_top})) |
                         source_last_wide[6];
  assign m_source_first = source_first_wide[6] ? 5'd0 : source_first_wide[4:0];
  assign m_source_last = ($signed(source_last_wide) > $signed({2'd0, source_top})) ?
                         source_top : source_last_wide[4:0];

  // Group 0 needs no index sum, because the first source group is base + first body group.
  // Both terms imply that the source range is not empty, so only the body and the far slide
  // down are checked.
  wire start_some = m_body & ~(far & ~up);
  assign m_start_low = start_some & (m_first_body == 5'd0) & ~m_base[5] &
                       (m_base[4:0] <= source_top);
  assign m_start_high = start_some & (|m_shift) & (m_first_body[4:1] == 4'd0) &
                        ((&m_base) | (~m_base[5] & (m_base[4:0] < source_top)));

  // OLD GROUPS
  // A group needs the old destination unless every byte of it is written from the body. A
  // micro-op that would read nothing reads old group 0, so that its reads-done has a response
  // to follow.
  reg [31:0] need_plain;
  always @(*) begin
    for (i = 0; i < 32; i = i + 1) begin
      need_plain[i] = (i[4:0] <= m_last_group) &
                      (masked | ~m_body | ({1'b0, i[4:0]} < low_ceil) |
                       ({1'b0, i[4:0]} >= high_floor));
    end
  end
  assign m_need_old = need_plain | {31'd0, m_source_none & ~|need_plain};
  genvar register;
  generate
    for (register = 0; register < 8; register = register + 1) begin : g_old
      assign m_old_registers[register] = |m_need_old[4*register+:4];
    end
  endgenerate

  // MASK AND INSERTED ELEMENT
  assign m_has_mask = masked & m_body;
  wire [10:0] vl_last = vl - 11'd1;
  assign m_mask_whole = (low[9:8] != vl_last[9:8]);
  assign m_mask_group = low[9:8];
  wire [10:0] insert_element = up ? 11'd0 : vl_last;
  assign insert_wide = {3'd0, insert_element} << sew;
  assign m_insert_byte = insert_wide[9:0];
  always @(*) begin
    m_insert_value = scalar;
    if ((funct3 == `BV_OPFVF) & (sew == `BV_SEW_32) & ~&scalar[63:32]) begin
      m_insert_value = 64'h7fc00000;
    end
    if ((funct3 == `BV_OPFVF) & (sew == `BV_SEW_16) & ~&scalar[63:16]) begin
      m_insert_value = 64'h7e00;
    end
  end

endmodule
