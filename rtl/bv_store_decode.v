// Store micro-op fields, registered as taken and decoded into the access shape and element range.
`include "bv_defs.vh"

module bv_store_decode (
    input wire clk,
    input wire s_take,
    input wire [`BV_UOP_W-1:0] s_uop,
    input wire [5:0] s_base_low,
    output wire m_ordered,
    output wire [2:0] m_seg_fields,  // fields per segment less one, zero unless a segment store
    output wire m_unit_seg,
    output wire m_elem,
    output wire m_indexed,
    output wire m_masked,
    output reg [1:0] m_eew_log,
    output reg [1:0] m_width_log,
    output reg [11:0] m_end,
    output reg [11:0] m_start,
    output reg m_misaligned,
    output wire [5:0] m_fields,
    output wire [1:0] m_field_log,
    output wire [13:0] m_first_pos
);

  // ENTRY FIELDS
  // The micro-op arrives late from the scheduler's select, so it is registered as it is
  // taken and decoded in the next cycle.
  reg [2:0] width_reg;
  reg [4:0] sumop_reg;
  reg [1:0] mop_reg;
  reg vm_reg;
  reg [2:0] sew_reg;
  reg [3:0] nreg_reg;
  reg [10:0] vl_reg;
  reg [10:0] vstart_reg;
  reg [2:0] nf_reg;

  always @(posedge clk) begin
    if (s_take) begin
      width_reg <= s_uop[`BV_UOP_INSN_LSB+12+:3];
      sumop_reg <= s_uop[`BV_UOP_INSN_LSB+20+:5];
      mop_reg <= s_uop[`BV_UOP_INSN_LSB+26+:2];
      vm_reg <= s_uop[`BV_UOP_INSN_LSB+`BV_VM];
      sew_reg <= s_uop[`BV_UOP_SEW];
      nreg_reg <= s_uop[`BV_UOP_NREG];
      vl_reg <= s_uop[`BV_UOP_VL];
      vstart_reg <= s_uop[`BV_UOP_VSTART];
      nf_reg <= s_uop[`BV_UOP_INSN_LSB+29+:3];
    end
  end

  // DECODE
  assign m_ordered = (mop_reg == `BV_MOP_IDX_ORD);

  wire unit = (mop_reg == `BV_MOP_UNIT);
  wire whole = unit & (sumop_reg == `BV_LUMOP_WHOLE);
  wire maskst = unit & (sumop_reg == `BV_LUMOP_MASK);
  // Unit-stride segments run as strided ones with a stride of one segment.
  assign m_unit_seg = unit & ~whole & ~maskst & (nf_reg != 3'd0);
  assign m_elem = ~unit | m_unit_seg;
  assign m_indexed = mop_reg[0];
  wire seg = m_elem & (nf_reg != 3'd0);
  assign m_seg_fields = seg ? nf_reg : 3'd0;
  assign m_masked = ~whole & ~maskst & ~vm_reg;
  wire [ 3:0] nreg = (nreg_reg == 4'd0) ? 4'd1 : nreg_reg;
  wire [11:0] total = {1'b0, nreg, 7'd0};
  assign m_fields = {3'd0, nf_reg} + 6'd1;
  // registers per field of a segment store, which holds nf + 1 fields of 1, 2 or 4 registers
  assign m_field_log = ({2'd0, nreg} >= (m_fields << 2)) ? 2'd2 :
      ({2'd0, nreg} >= (m_fields << 1)) ? 2'd1 : 2'd0;
  wire [11:0] field_total = seg ? (12'd128 << m_field_log) : total;
  // The first line is taken from vstart as it is, off the clamp to the body. A vstart past
  // the body leaves the body empty, and then no line is looked up.
  assign m_first_pos = {8'd0, s_base_low} + ({3'd0, vstart_reg} << m_eew_log);

  always @(*) begin
    case (width_reg)
      `BV_WIDTH_E16: m_width_log = 2'd1;
      `BV_WIDTH_E32: m_width_log = 2'd2;
      `BV_WIDTH_E64: m_width_log = 2'd3;
      default: m_width_log = 2'd0;
    endcase
    // indexed data elements are SEW wide, the width field sizes the indices
    m_eew_log = m_indexed ? sew_reg[1:0] : m_width_log;
    if (whole | maskst) begin
      m_eew_log = 2'd0;
    end
    if (whole) begin
      m_end = total;
    end else if (maskst) begin
      m_end = ({1'b0, vl_reg} + 12'd7) >> 3;
    end else begin
      m_end = {1'b0, vl_reg};
    end
    if (m_end > (field_total >> m_eew_log)) begin
      m_end = field_total >> m_eew_log;
    end
    m_start = {1'b0, vstart_reg};
    if (m_start > m_end) begin
      m_start = m_end;
    end
    case (m_eew_log)
      2'd1: m_misaligned = s_base_low[0];
      2'd2: m_misaligned = |s_base_low[1:0];
      2'd3: m_misaligned = |s_base_low[2:0];
      default: m_misaligned = 1'b0;
    endcase
    if (m_elem) begin
      m_misaligned = 1'b0;
    end
  end

  wire unused = ^{sew_reg[2], s_uop};

endmodule
