// Read sequence of the slide engine: v0, old registers and source groups of one context at a time.
`include "bv_defs.vh"

module bv_perm_slide_read (
    input wire clk,
    input wire rst,
    input wire s_load,  // a decoded micro-op takes its context
    input wire [1:0] s_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BV_UOP_W-1:0] s_uop,  // lists and tags only
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_has_mask,
    input wire s_mask_whole,
    input wire [1:0] s_mask_group,
    input wire [7:0] s_old_registers,
    input wire [31:0] s_need_old,
    input wire s_source_none,
    input wire [4:0] s_source_first,
    input wire [4:0] s_source_last,
    input wire [5:0] s_base,
    input wire s_shift_nonzero,
    input wire [4:0] s_first_body,
    input wire [3:0] s_killed,  // killed bit of each context
    input wire s_mask_room,  // credits of the three kinds
    input wire s_old_room,
    input wire s_source_room,
    input wire s_tag_ready,
    output wire m_rd_valid,
    input wire m_rd_ready,
    output reg [5:0] m_rd_preg,
    output reg [1:0] m_rd_group,
    output reg m_rd_zero,
    output reg m_rd_whole,
    output wire [1:0] m_kind,  // encoded as in bv_perm_slide
    output reg m_last,  // last read of the context
    output wire m_finish,
    output wire m_busy,
    output wire m_killed,  // the context being read is killed
    output wire [1:0] m_ctx
);

  localparam [1:0] KIND_SOURCE = 2'd0;
  localparam [1:0] KIND_OLD = 2'd1;
  localparam [1:0] KIND_MASK = 2'd2;

  function [5:0] list_entry;
    input [`BV_PLIST_W-1:0] list;
    input [2:0] index;
    begin
      list_entry = list[6*index+:6];
    end
  endfunction

  integer i;

  reg read_busy;
  reg [1:0] read_ctx;
  reg [`BV_PLIST_W-1:0] read_pold;
  reg [`BV_PLIST_W-1:0] read_p2;
  reg [7:0] read_zold;
  reg [7:0] read_z2;
  reg [5:0] read_pm;
  reg read_zm;
  reg read_mask_left;
  reg read_mask_whole;
  reg [1:0] read_mask_group;
  reg [31:0] read_need_old;
  reg [7:0] read_old_left;
  reg read_source_left;
  reg [4:0] read_source_next;
  reg [4:0] read_source_last;
  reg [5:0] read_base;
  reg read_shift_nonzero;
  reg [4:0] read_first_body;

  // next old register and the group it first serves
  reg [2:0] old_register;
  always @(*) begin
    old_register = 3'd0;
    for (i = 7; i >= 0; i = i - 1) if (read_old_left[i]) old_register = i[2:0];
  end
  wire [3:0] old_slice = read_need_old[4*old_register+:4];
  wire [1:0] old_first = old_slice[0] ? 2'd0 : old_slice[1] ? 2'd1 : old_slice[2] ? 2'd2 : 2'd3;
  wire old_whole = |(old_slice & (old_slice - 4'd1));
  wire [6:0] old_serve = {2'd0, old_register, old_first};

  // first destination group served by the next source group
  wire [6:0] source_serve_raw = {2'd0, read_source_next} - {read_base[5], read_base} -
                                {6'd0, read_shift_nonzero};
  wire [6:0] source_serve = ($signed(
      source_serve_raw
  ) < $signed(
      {2'd0, read_first_body}
  )) ? {2'd0, read_first_body} : source_serve_raw;
  wire old_left = |read_old_left;
  wire pick_old = old_left & (~read_source_left | ($signed(old_serve) <= $signed(source_serve)));
  assign m_kind = read_mask_left ? KIND_MASK : pick_old ? KIND_OLD : KIND_SOURCE;
  wire credit = (m_kind == KIND_MASK) ? s_mask_room :
                (m_kind == KIND_OLD) ? s_old_room : s_source_room;

  always @(*) begin
    case (m_kind)
      KIND_MASK: begin
        m_rd_preg  = read_pm;
        m_rd_group = read_mask_whole ? 2'd0 : read_mask_group;
        m_rd_zero  = read_zm;
        m_rd_whole = read_mask_whole;
      end
      KIND_OLD: begin
        m_rd_preg  = list_entry(read_pold, old_register);
        m_rd_group = old_whole ? 2'd0 : old_first;
        m_rd_zero  = read_zold[old_register];
        m_rd_whole = old_whole;
      end
      default: begin
        m_rd_preg  = list_entry(read_p2, read_source_next[4:2]);
        m_rd_group = read_source_next[1:0];
        m_rd_zero  = read_z2[read_source_next[4:2]];
        m_rd_whole = 1'b0;
      end
    endcase
  end

  wire [7:0] old_left_after = read_old_left & ~(8'd1 << old_register);
  always @(*) begin
    case (m_kind)
      KIND_MASK: m_last = ~old_left & ~read_source_left;
      KIND_OLD:  m_last = ~|old_left_after & ~read_source_left;
      default:   m_last = ~old_left & (read_source_next == read_source_last);
    endcase
  end

  assign m_killed   = s_killed[read_ctx];
  assign m_rd_valid = read_busy & ~m_killed & credit & s_tag_ready;
  wire rd_fire = m_rd_valid & m_rd_ready;
  assign m_finish = rd_fire & m_last;
  assign m_busy = read_busy;
  assign m_ctx = read_ctx;

  // PROGRESS
  always @(posedge clk) begin
    if (rst) begin
      read_busy <= 1'b0;
    end else if (s_load) begin
      read_busy <= 1'b1;
    end else if (m_finish | (read_busy & m_killed)) begin
      read_busy <= 1'b0;
    end
    if (s_load) begin
      read_mask_left <= s_has_mask;
      read_old_left <= s_old_registers;
      read_source_left <= ~s_source_none;
      read_source_next <= s_source_first;
    end else if (rd_fire) begin
      if (m_kind == KIND_MASK) read_mask_left <= 1'b0;
      if (m_kind == KIND_OLD) read_old_left <= old_left_after;
      if (m_kind == KIND_SOURCE) begin
        read_source_next <= read_source_next + 5'd1;
        read_source_left <= (read_source_next != read_source_last);
      end
    end
  end

  // FIELDS
  always @(posedge clk) begin
    if (s_load) begin
      read_ctx <= s_ctx;
      read_pold <= s_uop[`BV_UOP_POLD];
      read_p2 <= s_uop[`BV_UOP_P2];
      read_zold <= s_uop[`BV_UOP_ZOLD];
      read_z2 <= s_uop[`BV_UOP_Z2];
      read_pm <= s_uop[`BV_UOP_PM];
      read_zm <= s_uop[`BV_UOP_ZM];
      read_mask_whole <= s_mask_whole;
      read_mask_group <= s_mask_group;
      read_need_old <= s_need_old;
      read_source_last <= s_source_last;
      read_base <= s_base;
      read_shift_nonzero <= s_shift_nonzero;
      read_first_body <= s_first_body;
    end
  end

endmodule
