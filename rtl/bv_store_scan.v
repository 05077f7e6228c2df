// Fault scan of the store front: the first active element at or above a start element.
`include "bv_defs.vh"

module bv_store_scan (
    input wire clk,
    input wire rst,
    input wire s_clear,
    input wire s_start_skip,  // misaligned base or empty body, no line to match
    input wire s_start_fault,
    input wire s_body_empty,
    input wire [11:0] s_start_el,
    input wire [4:0] s_fault_req,
    input wire [4:0] s_fault_cause,
    input wire s_run,
    input wire [1023:0] s_mask,
    input wire s_masked,
    input wire [11:0] s_end,
    input wire [5:0] s_base_low,
    input wire [1:0] s_eew_log,
    output wire m_done,
    output wire m_hit,
    output wire m_in_line,
    output wire [10:0] m_element,
    output wire [4:0] m_cause,
    output wire [4:0] m_req,
    output wire [11:0] m_from,
    output wire m_skip
);

  integer i;

  // SCAN STATE
  // A fault counts only at an active element of the faulting line, so the
  // mask is scanned 64 elements a cycle from the first element of that line.
  reg [11:0] from_reg;
  reg [4:0] chunk_reg;
  reg [4:0] req_reg;
  reg [4:0] cause_reg;
  reg skip_reg;

  wire [63:0] bits = s_mask[{chunk_reg[3:0], 6'd0}+:64];
  reg [63:0] live;
  reg found;
  reg [5:0] index;

  always @(*) begin
    for (i = 0; i < 64; i = i + 1) begin
      live[i] = ({2'b0, chunk_reg[3:0], i[5:0]} >= from_reg) &
          ({2'b0, chunk_reg[3:0], i[5:0]} < s_end) & (bits[i] | ~s_masked) & ~chunk_reg[4];
    end
    found = 1'b0;
    index = 6'd0;
    for (i = 63; i >= 0; i = i - 1) begin
      if (live[i]) begin
        found = 1'b1;
        index = i[5:0];
      end
    end
  end

  // first element of the faulting line
  wire [11:0] fault_line_pos = {1'b0, s_fault_req, 6'd0} - {6'd0, s_base_low};
  wire [11:0] fault_line_el = (s_fault_req == 5'd0) ? 12'd0 : (fault_line_pos >> s_eew_log);
  wire [11:0] fault_from = (fault_line_el > s_start_el) ? fault_line_el : s_start_el;

  // RESULT
  // The result is registered and acted on in the next cycle.
  reg done_reg;
  reg hit_reg;
  reg [11:0] hit_element_reg;
  wire [11:0] hit_pos = {6'd0, s_base_low} + (hit_element_reg << s_eew_log);
  wire scan_end = found | chunk_reg[4] | ({1'b0, chunk_reg[3:0], 6'd63} >= s_end[10:0] - 11'd1);

  always @(posedge clk) begin
    if (rst) begin
      done_reg <= 1'b0;
    end else if (s_clear) begin
      done_reg <= 1'b0;
    end else if (s_run) begin
      done_reg <= ~done_reg & scan_end;
    end
  end

  always @(posedge clk) begin
    if (s_start_skip) begin
      skip_reg  <= 1'b1;
      from_reg  <= s_start_el;
      chunk_reg <= {1'b0, s_start_el[9:6]} | {s_body_empty, 4'd0};
      cause_reg <= `BV_CAUSE_ST_MISALIGN;
    end
    if (s_start_fault) begin
      skip_reg  <= 1'b0;
      from_reg  <= fault_from;
      // The faulting line lies in the body, so the scan always has a chunk to read.
      chunk_reg <= {1'b0, fault_from[9:6]};
      req_reg   <= s_fault_req;
      cause_reg <= s_fault_cause;
    end
    if (s_run && !done_reg) begin
      if (scan_end) begin
        hit_reg <= found;
        hit_element_reg <= {2'd0, chunk_reg[3:0], index};
      end else begin
        chunk_reg <= chunk_reg + 5'd1;
      end
    end
  end

  assign m_done = done_reg;
  assign m_hit = hit_reg;
  assign m_in_line = skip_reg | (hit_pos[10:6] == req_reg);
  assign m_element = hit_element_reg[10:0];
  assign m_cause = cause_reg;
  assign m_req = req_reg;
  assign m_from = from_reg;
  assign m_skip = skip_reg;

  wire unused = ^{hit_pos[11], hit_pos[5:0], hit_element_reg[11]};

endmodule
