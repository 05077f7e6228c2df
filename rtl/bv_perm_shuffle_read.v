// Next read of the shuffle engine's front: register, target ring and ring slot.
`include "bv_defs.vh"

module bv_perm_shuffle_read (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BV_UOP_W-1:0] s_uop,  // the front's micro-op, lists and tags only
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_at_mask,  // read state of the front
    input wire s_at_aux,
    input wire s_at_source,
    input wire s_at_old,
    input wire s_at_index,
    input wire s_masked,
    input wire s_compress,
    input wire s_iota,
    input wire s_index_vector,
    input wire s_older_live,  // an older micro-op still holds the engine
    input wire [2:0] s_source_used,
    input wire [2:0] s_old_used,
    input wire [2:0] s_index_used,
    input wire [1:0] s_source_tail,
    input wire [1:0] s_old_tail,
    input wire [1:0] s_index_tail,
    input wire s_pack_sent,
    input wire [2:0] s_pack_source,
    input wire [2:0] s_pack_dest,
    input wire [2:0] s_source,  // vs2 register of this pass
    input wire s_first_pass,
    input wire [2:0] s_dest,
    input wire [2:0] s_index,
    input wire s_index_left,
    input wire [2:0] s_index_last,
    output reg m_want,
    output reg m_skip,  // the index state has nothing to read for this destination
    output reg [5:0] m_preg,
    output reg m_zero,
    output reg [1:0] m_target,  // encoded as in bv_perm_shuffle
    output reg [1:0] m_slot
);

  localparam [1:0] TO_MASK = 2'd0;
  localparam [1:0] TO_SOURCE = 2'd1;
  localparam [1:0] TO_OLD = 2'd2;
  localparam [1:0] TO_INDEX = 2'd3;

  function [5:0] list_entry;
    input [`BV_PLIST_W-1:0] list;
    input [2:0] index;
    begin
      list_entry = list[6*index+:6];
    end
  endfunction

  wire [`BV_PLIST_W-1:0] pold_list = s_uop[`BV_UOP_POLD];
  wire [`BV_PLIST_W-1:0] p1_list = s_uop[`BV_UOP_P1];
  wire [`BV_PLIST_W-1:0] p2_list = s_uop[`BV_UOP_P2];
  wire [7:0] zold_tags = s_uop[`BV_UOP_ZOLD];
  wire [7:0] z1_tags = s_uop[`BV_UOP_Z1];
  wire [7:0] z2_tags = s_uop[`BV_UOP_Z2];

  always @(*) begin
    m_want   = 1'b0;
    m_skip   = 1'b0;
    m_preg   = s_uop[`BV_UOP_PM];
    m_zero   = s_uop[`BV_UOP_ZM];
    m_target = TO_MASK;
    m_slot   = 2'd0;
    if (s_at_mask) begin
      m_want = s_masked | (s_compress & ~s_older_live);
      if (s_compress) begin
        m_preg = list_entry(p1_list, 3'd0);
        m_zero = z1_tags[0];
      end
    end
    if (s_at_aux) begin
      m_want   = s_iota & (s_source_used != 3'd4);
      m_preg   = list_entry(p2_list, 3'd0);
      m_zero   = z2_tags[0];
      m_target = TO_SOURCE;
      m_slot   = s_source_tail;
    end
    if (s_at_source) begin
      if (s_compress) begin
        m_want = ~s_pack_sent;
        m_preg = list_entry(p2_list, s_pack_source);
        m_zero = z2_tags[s_pack_source];
        m_slot = 2'd0;
      end else begin
        m_want = (s_source_used != 3'd4);
        m_preg = list_entry(p2_list, s_source);
        m_zero = z2_tags[s_source];
        m_slot = s_source_tail;
      end
      m_target = TO_SOURCE;
    end
    if (s_at_old) begin
      if (s_compress) begin
        m_want = 1'b1;
        m_preg = list_entry(pold_list, s_pack_dest);
        m_zero = zold_tags[s_pack_dest];
        m_slot = 2'd0;
      end else begin
        m_want = s_first_pass & (s_old_used != 3'd4);
        m_preg = list_entry(pold_list, s_dest);
        m_zero = zold_tags[s_dest];
        m_slot = s_old_tail;
      end
      m_target = TO_OLD;
    end
    if (s_at_index) begin
      m_want   = s_index_vector & s_index_left & (s_index <= s_index_last) & (s_index_used != 3'd4);
      m_skip   = ~s_index_vector | ~s_index_left | (s_index > s_index_last);
      m_preg   = list_entry(p1_list, s_index);
      m_zero   = z1_tags[s_index];
      m_target = TO_INDEX;
      m_slot   = s_index_tail;
    end
  end

endmodule
