// Decode of a store micro-op's fields into its access shape and element range.
`include "bv_defs.vh"

module bv_store_decode (
    input wire [2:0] s_width,
    input wire [4:0] s_sumop,
    input wire [1:0] s_mop,
    input wire s_vm,
    input wire [2:0] s_sew,
    input wire [3:0] s_nreg,
    input wire [10:0] s_vl,
    input wire [10:0] s_vstart,
    input wire [2:0] s_nf,
    input wire [5:0] s_base_low,
    output wire m_unit_seg,
    output wire m_elem,
    output wire m_indexed,
    output wire m_seg,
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

  wire unit = (s_mop == `BV_MOP_UNIT);
  wire whole = unit & (s_sumop == `BV_LUMOP_WHOLE);
  wire maskst = unit & (s_sumop == `BV_LUMOP_MASK);
  // Unit-stride segments run as strided ones with a stride of one segment.
  assign m_unit_seg = unit & ~whole & ~maskst & (s_nf != 3'd0);
  assign m_elem = ~unit | m_unit_seg;
  assign m_indexed = s_mop[0];
  assign m_seg = m_elem & (s_nf != 3'd0);
  assign m_masked = ~whole & ~maskst & ~s_vm;
  wire [ 3:0] nreg = (s_nreg == 4'd0) ? 4'd1 : s_nreg;
  wire [11:0] total = {1'b0, nreg, 7'd0};
  assign m_fields = {3'd0, s_nf} + 6'd1;
  // registers per field of a segment store, which holds nf + 1 fields of 1, 2 or 4 registers
  assign m_field_log = ({2'd0, nreg} >= (m_fields << 2)) ? 2'd2 :
      ({2'd0, nreg} >= (m_fields << 1)) ? 2'd1 : 2'd0;
  wire [11:0] field_total = m_seg ? (12'd128 << m_field_log) : total;
  // The first line is taken from vstart as it is, off the clamp to the body. A vstart past
  // the body leaves the body empty, and then no line is looked up.
  assign m_first_pos = {8'd0, s_base_low} + ({3'd0, s_vstart} << m_eew_log);

  always @(*) begin
    case (s_width)
      `BV_WIDTH_E16: m_width_log = 2'd1;
      `BV_WIDTH_E32: m_width_log = 2'd2;
      `BV_WIDTH_E64: m_width_log = 2'd3;
      default: m_width_log = 2'd0;
    endcase
    // indexed data elements are SEW wide, the width field sizes the indices
    m_eew_log = m_indexed ? s_sew[1:0] : m_width_log;
    if (whole | maskst) begin
      m_eew_log = 2'd0;
    end
    if (whole) begin
      m_end = total;
    end else if (maskst) begin
      m_end = ({1'b0, s_vl} + 12'd7) >> 3;
    end else begin
      m_end = {1'b0, s_vl};
    end
    if (m_end > (field_total >> m_eew_log)) begin
      m_end = field_total >> m_eew_log;
    end
    m_start = {1'b0, s_vstart};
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

  wire unused = s_sew[2];

endmodule
