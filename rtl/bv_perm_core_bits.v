// Active bits of one mask group in the core engine, with their count, first set bit and set mask.
`include "bv_defs.vh"

module bv_perm_core_bits (
    input wire clk,
    input wire s_mask_valid,  // v0 group arrives
    input wire s_start,  // a micro-op is taken, its group 0 is next
    input wire [10:0] s_start_vstart,
    input wire [10:0] s_start_vl,
    input wire s_step,  // a vs2 group arrives, the group after it is next
    input wire [1:0] s_group,  // body group of the next vs2 response
    input wire [10:0] s_vstart,
    input wire [10:0] s_vl,
    input wire s_masked,
    input wire [255:0] s_data,
    input wire s_found,  // an earlier group had a set bit
    input wire [1:0] s_set_kind,  // vs1 bits 1:0 of vmsbf, vmsof, vmsif
    output wire [255:0] m_active,
    output wire m_any,
    output reg [8:0] m_count,
    output reg [7:0] m_first,
    output reg [255:0] m_set
);

  // BODY BITS
  // The body bits of the next vs2 response are registered ahead of it, to keep the compares off
  // the count and search. The three candidates are compared in parallel, so the micro-op and
  // response valids only pick one at the end.
  wire [1:0] step_group = s_group + 2'd1;
  reg [255:0] mask_reg;
  reg [255:0] start_body;
  reg [255:0] hold_body;
  reg [255:0] step_body;
  reg [255:0] body_reg;
  integer b;
  always @(*) begin
    for (b = 0; b < 256; b = b + 1) begin
      start_body[b] = ({3'd0, b[7:0]} >= s_start_vstart) & ({3'd0, b[7:0]} < s_start_vl);
      hold_body[b] = ({1'b0, s_group, b[7:0]} >= s_vstart) & ({1'b0, s_group, b[7:0]} < s_vl);
      step_body[b] = ({1'b0, step_group, b[7:0]} >= s_vstart) & ({1'b0, step_group, b[7:0]} < s_vl);
    end
  end
  wire [255:0] body_next = s_start ? start_body : s_step ? step_body : hold_body;
  always @(posedge clk) begin
    body_reg <= body_next;
    if (s_mask_valid) mask_reg <= s_data;
  end
  assign m_active = body_reg & (s_masked ? mask_reg : {256{1'b1}});
  wire [255:0] set_bits = s_data & m_active;
  assign m_any = |set_bits;

  // COUNT AND FIRST
  always @(*) begin
    m_count = 9'd0;
    for (b = 0; b < 256; b = b + 1) begin
      m_count = m_count + {8'd0, set_bits[b]};
    end
  end
  // The first set bit comes from a prefix OR in eight levels, because synthesis built the
  // 256-bit increment and decrement of the plain form as ripple chains from the read port.
  reg [255:0] seen;  // a set bit at or below each position
  integer span;
  always @(*) begin
    seen = set_bits;
    for (span = 1; span < 256; span = span * 2) begin
      seen = seen | (seen << span);
    end
  end
  wire [255:0] below = ~seen;
  wire [255:0] lowest = set_bits & ~(seen << 1);
  always @(*) begin
    m_first = 8'd0;
    for (b = 0; b < 256; b = b + 1) begin
      m_first = m_first | ({8{lowest[b]}} & b[7:0]);
    end
  end

  // SET BEFORE, INCLUDING AND ONLY FIRST
  always @(*) begin
    if (s_found) begin
      m_set = 256'd0;
    end else if (s_set_kind == 2'b01) begin
      m_set = below;
    end else if (s_set_kind == 2'b11) begin
      m_set = below | lowest;
    end else begin
      m_set = lowest;
    end
  end

endmodule
