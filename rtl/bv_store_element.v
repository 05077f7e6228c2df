// Translation cursor of strided, indexed and segment stores.
`include "bv_defs.vh"

module bv_store_element #(
    parameter PA_W = 48
) (
    input wire clk,
    input wire rst,
    input wire s_take,
    input wire s_enter,
    input wire [11:0] s_enter_start,
    input wire [63:0] s_enter_stride,
    input wire [2:0] s_enter_fields,  // fields per segment, less one
    input wire [1:0] s_enter_eew_log,
    input wire [1:0] s_enter_idx_eew_log,
    input wire s_enter_indexed,
    input wire s_prep,
    input wire s_leave,
    input wire [10:0] s_pairs_left,  // entries an older store's writes still need
    output wire [9:0] m_ring_base,  // request RAM entry of pair 0
    output wire m_prep_last,
    input wire s_active,
    input wire [63:0] s_base,
    input wire s_machine,  // M mode, addresses are physical
    input wire [11:0] s_start,
    input wire [11:0] s_end,
    input wire [1023:0] s_mask,
    input wire s_walk_done,
    input wire s_walk_seen,  // a walk ended in this cycle or the one before
    input wire s_answer_pending,
    output wire m_lookup,
    output wire [PA_W-13:0] m_vpn,
    input wire s_lookup_fire,
    input wire s_answer_hit,
    input wire s_answer_miss,
    input wire s_answer_fault,
    input wire s_answer_access,
    input wire [PA_W-13:0] s_answer_ppn,
    output wire m_idx_want,
    output wire [2:0] m_idx_reg,
    output wire [1:0] m_idx_group,
    input wire s_idx_offer,
    input wire s_idx_fire,
    input wire s_idx_resp_valid,
    input wire [255:0] s_resp_data,
    output wire m_trap,
    output wire [4:0] m_trap_cause,
    output wire [10:0] m_trap_vstart,
    output wire [63:0] m_trap_tval,
    output wire [11:0] m_trap_end,
    output wire m_pass_end,
    output wire [10:0] m_pair_start,
    output wire [10:0] m_pair_end,
    output wire [PA_W-7:0] m_hull_low,
    output wire [PA_W-7:0] m_hull_high,
    output wire m_req_valid,
    output wire [9:0] m_req_el,
    output wire [PA_W-1:0] m_req_addr
);

  localparam LINE_W = PA_W - 6;
  localparam [2:0] PROBE_MISSES = 3'd4;
  localparam PROBE_W = (PROBE_MISSES > 3'd2) ? 2 : 1;  // index width of the probe's pages

  integer i;

  // CURSOR STATE
  // Every active element is looked up, one a cycle, in element order. The cursor always holds
  // the virtual address of its element in a register. Segments are walked field by field, and
  // a pair index (segment x fields + field) numbers the request RAM.
  reg [11:0] el_reg;
  reg [2:0] el_field_reg;
  reg [10:0] el_pair_reg;
  reg [63:0] el_va_reg;
  reg el_va_valid_reg;
  reg [1:0] eew_log_reg;
  reg [1:0] idx_eew_log_reg;
  reg indexed_reg;
  reg [63:0] stride_reg;
  reg [63:0] step_last_reg;  // from the last field to the next segment
  reg [5:0] field_span_reg;  // bytes from the first field to the last
  reg entered_reg;
  reg step_borrow_reg;  // the upper bits of the step still owe a borrow
  reg [2:0] fields_reg;
  reg [10:0] pair_start_reg;
  reg [10:0] pair_end_reg;
  reg [10:0] answer_el_reg;
  reg [2:0] answer_field_reg;
  reg [10:0] answer_pair_reg;
  reg [63:0] answer_va_reg;
  reg [3:0] prep_bit_reg;
  reg [63:0] prep_stride_reg;
  reg [4:0] el_next_pos_reg;  // next_idx_byte[4:0], kept in a register for timing
  reg [4:0] idx_group_reg;
  reg [4:0] idx_want_reg;
  reg idx_loaded_reg;
  reg idx_pending_reg;
  reg [255:0] idx_data_reg;
  reg [LINE_W-1:0] hull_low_reg;
  reg [LINE_W-1:0] hull_high_reg;
  reg hull_update_reg;  // the line of the last answer joins the hull a cycle later
  reg [LINE_W-1:0] hull_line_reg;
  reg probe_reg;
  reg idx_hold_reg;  // an index read was offered and not taken
  reg probe_walk_reg;  // a walk has ended since the probe began
  reg [2:0] probe_misses_reg;
  reg [26:0] probe_vpn_reg[0:PROBE_MISSES-1];  // pages that missed in this probe
  reg [10:0] rewind_el_reg;
  reg [2:0] rewind_field_reg;
  reg [10:0] rewind_pair_reg;
  reg [63:0] rewind_va_reg;

  function [63:0] index_at;
    input [255:0] data;
    input [4:0] byte_pos;
    input [1:0] width_log;
    reg [511:0] wide;
    reg [63:0] raw;
    begin
      wide = {256'd0, data};
      raw  = wide[{1'b0, byte_pos, 3'd0}+:64];
      case (width_log)
        2'd0: index_at = {56'd0, raw[7:0]};
        2'd1: index_at = {48'd0, raw[15:0]};
        2'd2: index_at = {32'd0, raw[31:0]};
        default: index_at = raw;
      endcase
    end
  endfunction

  // NEXT ELEMENT
  wire [11:0] el_next = el_reg + 12'd1;
  wire [13:0] el_idx_byte = {2'd0, el_reg} << idx_eew_log_reg;
  wire [13:0] next_idx_byte = {2'd0, el_next} << idx_eew_log_reg;
  wire el_group_loaded = idx_loaded_reg & (idx_group_reg == el_idx_byte[9:5]);
  wire next_group_loaded = idx_loaded_reg & (idx_group_reg == next_idx_byte[9:5]);
  wire [63:0] el_fill_va = s_base + index_at(idx_data_reg, el_idx_byte[4:0], idx_eew_log_reg);
  wire [15:0] prep_start = {4'd0, s_start};

  reg el_aligned;
  always @(*) begin
    case (eew_log_reg)
      2'd1: el_aligned = ~el_va_reg[0];
      2'd2: el_aligned = ~|el_va_reg[1:0];
      2'd3: el_aligned = ~|el_va_reg[2:0];
      default: el_aligned = 1'b1;
    endcase
  end

  wire el_canonical = s_machine ? (el_va_reg[63:PA_W] == {(64 - PA_W) {1'b0}}) :
      (el_va_reg[63:38] == {26{el_va_reg[38]}});
  // The mask bit of the cursor's element is kept in a register, loaded in the first
  // translation cycle and then a cycle ahead of each step.
  reg el_active_reg;
  reg el_active_valid_reg;

  // REQUEST RAM RING
  // A store's pairs follow the last pair of the element store before it, so the cursor may
  // translate while that store's write side still reads its entries. A lookup waits while its
  // entry could reach one of those. The test is registered, so it is made for a pair up to
  // eight above the cursor's, the most that one step advances, and the older store's count
  // only falls while this store is in the front.
  reg [9:0] ring_base_reg;
  reg [9:0] ring_next_reg;  // entry after the last element store to leave
  reg room_reg;

  always @(posedge clk) begin
    if (rst) begin
      ring_next_reg <= 10'd0;
      room_reg <= 1'b0;
    end else begin
      if (s_leave) begin
        ring_next_reg <= ring_base_reg + pair_end_reg[9:0];
      end
      // The pair is formed in the cycle after entry, so no lookup is let through before then.
      room_reg <= ~s_enter & ~entered_reg & ((s_pairs_left == 11'd0) |
          (({1'b0, el_pair_reg} + {1'b0, s_pairs_left} + 12'd8) < 12'd1024));
    end
    if (s_enter) begin
      ring_base_reg <= ring_next_reg;
    end
  end

  assign m_ring_base = ring_base_reg;
  // PROBE AHEAD
  // After a miss the cursor goes on looking up later elements, so that the TLB starts walks
  // for their pages, until PROBE_MISSES pages have missed. Answers in this probe are dropped.
  // Once a walk has ended, the cursor returns to the element that missed first.
  // An element on a page that already missed in this probe steps on without a lookup. The TLB
  // tells a walk's fault once to the port, so a dropped probe lookup after the walk had ended
  // would lose the fault and walk the page again, and with many elements a page that repeats
  // at every walk.
  wire probe_full = probe_reg & (probe_misses_reg == PROBE_MISSES);
  wire [26:0] answer_vpn = answer_va_reg[38:12];
  reg probe_known;
  reg el_page_missed;

  always @(*) begin
    probe_known = 1'b0;
    el_page_missed = 1'b0;
    for (i = 0; i < PROBE_MISSES; i = i + 1) begin
      if ((i[2:0] < probe_misses_reg) && (probe_vpn_reg[i] == answer_vpn)) begin
        probe_known = 1'b1;
      end
      if ((i[2:0] < probe_misses_reg) && (probe_vpn_reg[i] == el_va_reg[38:12])) begin
        el_page_missed = 1'b1;
      end
    end
  end
  wire rewind = probe_reg & probe_walk_reg & ~idx_hold_reg;
  wire answer_live = s_active & ~probe_reg;

  wire el_ready = s_active & (el_reg < s_end) & el_va_valid_reg & el_active_valid_reg & ~rewind;
  wire el_probe_step = el_ready & el_active_reg & el_aligned & el_canonical & probe_reg &
      el_page_missed;
  wire el_lookup = el_ready & el_active_reg & el_aligned & el_canonical & ~probe_full &
      ~el_probe_step & room_reg;
  wire el_fault = el_ready & el_active_reg & ~(el_aligned & el_canonical) & ~s_answer_pending &
      ~probe_reg;
  wire el_skip = el_ready & ~el_active_reg;
  wire el_pass_end = s_active & (el_reg >= s_end) & ~s_answer_pending & ~probe_reg;

  // A segment's fields are looked up in turn at consecutive addresses. A masked-off segment
  // is skipped whole from its first field.
  wire el_last_field = (el_field_reg == fields_reg);
  wire [63:0] el_field_size = 64'd1 << eew_log_reg;
  wire [63:0] el_next_va = (indexed_reg & (el_last_field | el_skip)) ?
      (s_base + index_at(idx_data_reg, el_next_pos_reg, idx_eew_log_reg)) :
      (el_va_reg + (el_skip ? stride_reg : el_last_field ? step_last_reg : el_field_size));
  wire el_next_valid = ~indexed_reg | next_group_loaded | ~(el_last_field | el_skip);
  wire [10:0] el_next_pair = el_pair_reg + (el_skip ? ({8'd0, fields_reg} + 11'd1) : 11'd1);

  // An index read is offered again unchanged until taken, so it waits for an answer that could
  // end the pass, and a return from a probe waits for it.
  wire idx_want = s_active & indexed_reg & ~el_va_valid_reg & ~idx_pending_reg &
      ~el_group_loaded & (el_reg < s_end) & (~s_answer_pending | probe_reg) & ~rewind;

  assign m_prep_last = (prep_bit_reg == 4'd10);
  assign m_lookup = el_lookup;
  assign m_vpn = el_va_reg[PA_W-1:12];
  assign m_idx_want = idx_want;
  assign m_idx_reg = el_idx_byte[9:7];
  assign m_idx_group = el_idx_byte[6:5];
  assign m_pass_end = el_pass_end;
  assign m_pair_start = pair_start_reg;
  assign m_pair_end = pair_end_reg;
  assign m_hull_low = hull_low_reg;
  assign m_hull_high = hull_high_reg;

  // TRAP
  // A fault in a segment keeps the fields below it, as Spike does, so the write pass ends at
  // the faulting field and the data groups of its segment are still read.
  wire answer_fault = answer_live & s_answer_fault;
  wire [10:0] trap_el = el_fault ? el_reg[10:0] : answer_el_reg;
  wire [2:0] trap_field = el_fault ? el_field_reg : answer_field_reg;

  assign m_trap = answer_fault | el_fault;
  assign m_trap_cause = el_fault ? (~el_aligned ? `BV_CAUSE_ST_MISALIGN :
      s_machine ? `BV_CAUSE_ST_ACCESS : `BV_CAUSE_ST_PAGE) :
      (s_answer_access ? `BV_CAUSE_ST_ACCESS : `BV_CAUSE_ST_PAGE);
  assign m_trap_vstart = trap_el;
  assign m_trap_tval = el_fault ? el_va_reg : answer_va_reg;
  assign m_trap_end = {1'b0, trap_el} + {11'd0, trap_field != 3'd0};

  // byte offset of the index after element e within its register group
  function [4:0] next_pos;
    input [4:0] element;
    input [1:0] width_log;
    reg [4:0] following;
    begin
      following = element + 5'd1;
      next_pos  = following << width_log;
    end
  endfunction

  // CURSOR CONTROL
  always @(posedge clk) begin
    if (rst) begin
      hull_update_reg <= 1'b0;
      idx_pending_reg <= 1'b0;
      entered_reg <= 1'b0;
      step_borrow_reg <= 1'b0;
      probe_reg <= 1'b0;
      idx_hold_reg <= 1'b0;
    end else begin
      entered_reg <= s_enter;
      idx_hold_reg <= s_idx_offer & ~s_idx_fire;
      hull_update_reg <= s_answer_hit & answer_live;
      hull_line_reg <= {s_answer_ppn, answer_va_reg[11:6]};

      if (s_take) begin
        probe_reg <= 1'b0;
        prep_bit_reg <= 4'd0;
        idx_loaded_reg <= 1'b0;
        idx_pending_reg <= 1'b0;
        hull_low_reg <= {LINE_W{1'b1}};
        hull_high_reg <= {LINE_W{1'b0}};
      end

      if (s_enter) begin
        el_reg <= s_enter_start;
        el_next_pos_reg <= next_pos(s_enter_start[4:0], s_enter_idx_eew_log);
        el_field_reg <= 3'd0;
        el_va_reg <= s_base;
        el_va_valid_reg <= ~s_enter_indexed;
        el_active_valid_reg <= 1'b0;
        eew_log_reg <= s_enter_eew_log;
        idx_eew_log_reg <= s_enter_idx_eew_log;
        indexed_reg <= s_enter_indexed;
        stride_reg <= s_enter_stride;
        prep_stride_reg <= s_enter_stride;
        fields_reg <= s_enter_fields;
        field_span_reg <= {3'd0, s_enter_fields} << s_enter_eew_log;
      end

      // The step from the last field and the first pair are formed a cycle after entry, off
      // the decode path. The first lookup comes no earlier than the second translation cycle.
      // The step's low bits are formed first and its upper bits take the borrow a cycle
      // later, which is in time because a segment's last field is looked up no earlier
      // than the third cycle, and a store of one field has a span of zero.
      step_borrow_reg <= 1'b0;
      if (step_borrow_reg) begin
        step_last_reg[63:6] <= step_last_reg[63:6] - 58'd1;
      end
      if (entered_reg) begin
        step_last_reg[63:6] <= stride_reg[63:6];
        {step_borrow_reg, step_last_reg[5:0]} <= {1'b0, stride_reg[5:0]} - {1'b0, field_span_reg};
        el_pair_reg <= el_reg[10:0] * ({8'd0, fields_reg} + 11'd1);
        pair_start_reg <= el_reg[10:0] * ({8'd0, fields_reg} + 11'd1);
      end

      // The first address of a strided store resumed at vstart is base + vstart * stride,
      // formed by shift and add over the eleven bits of vstart.
      if (s_prep) begin
        if (prep_start[prep_bit_reg]) begin
          el_va_reg <= el_va_reg + prep_stride_reg;
        end
        prep_stride_reg <= {prep_stride_reg[62:0], 1'b0};
        prep_bit_reg <= prep_bit_reg + 4'd1;
      end

      if (s_active) begin
        if (s_idx_resp_valid) begin
          idx_data_reg <= s_resp_data;
          idx_group_reg <= idx_want_reg;
          idx_loaded_reg <= 1'b1;
          idx_pending_reg <= 1'b0;
        end
        if (idx_want && s_idx_fire) begin
          idx_pending_reg <= 1'b1;
          idx_want_reg <= el_idx_byte[9:5];
        end
        if (s_lookup_fire) begin
          answer_el_reg <= el_reg[10:0];
          answer_field_reg <= el_field_reg;
          answer_pair_reg <= el_pair_reg;
          answer_va_reg <= el_va_reg;
        end
        if (!el_active_valid_reg) begin
          el_active_reg <= s_mask[el_reg[9:0]];
          el_active_valid_reg <= 1'b1;
        end
        if (s_lookup_fire || el_skip || el_probe_step) begin
          el_pair_reg <= el_next_pair;
          el_va_reg <= el_next_va;
          el_va_valid_reg <= el_next_valid;
          if (el_last_field || el_skip) begin
            el_reg <= el_next;
            el_next_pos_reg <= next_pos(el_next[4:0], idx_eew_log_reg);
            el_field_reg <= 3'd0;
            el_active_reg <= s_mask[el_next[9:0]];
          end else begin
            el_field_reg <= el_field_reg + 3'd1;
          end
        end else if (indexed_reg && !el_va_valid_reg && el_group_loaded) begin
          el_va_reg <= el_fill_va;
          el_va_valid_reg <= 1'b1;
        end
        if (s_answer_miss && !probe_reg) begin
          probe_reg <= 1'b1;
          probe_walk_reg <= s_walk_seen;
          probe_misses_reg <= 3'd1;
          probe_vpn_reg[0] <= answer_vpn;
          rewind_el_reg <= answer_el_reg;
          rewind_field_reg <= answer_field_reg;
          rewind_pair_reg <= answer_pair_reg;
          rewind_va_reg <= answer_va_reg;
        end
        if (probe_reg) begin
          if (s_walk_done) begin
            probe_walk_reg <= 1'b1;
          end
          if (s_answer_miss && !probe_full && !probe_known) begin
            probe_misses_reg <= probe_misses_reg + 3'd1;
            probe_vpn_reg[probe_misses_reg[PROBE_W-1:0]] <= answer_vpn;
          end
        end
        if (rewind) begin
          probe_reg <= 1'b0;
          el_reg <= {1'b0, rewind_el_reg};
          el_next_pos_reg <= next_pos(rewind_el_reg[4:0], idx_eew_log_reg);
          el_field_reg <= rewind_field_reg;
          el_pair_reg <= rewind_pair_reg;
          el_va_reg <= rewind_va_reg;
          el_va_valid_reg <= 1'b1;
          el_active_reg <= 1'b1;
        end
        if (hull_update_reg) begin
          if (hull_line_reg < hull_low_reg) begin
            hull_low_reg <= hull_line_reg;
          end
          if (hull_line_reg > hull_high_reg) begin
            hull_high_reg <= hull_line_reg;
          end
        end
        if (m_trap) begin
          pair_end_reg <= el_fault ? el_pair_reg : answer_pair_reg;
        end
        if (el_pass_end) begin
          pair_end_reg <= el_pair_reg;
        end
      end
    end
  end

  // TRANSLATED ELEMENTS
  assign m_req_valid = s_answer_hit & answer_live;
  assign m_req_el = ring_base_reg + answer_pair_reg[9:0];
  assign m_req_addr = {s_answer_ppn, answer_va_reg[11:0]};

  wire unused = ^{el_idx_byte[13:10], next_idx_byte[13:10], next_idx_byte[4:0]};

endmodule
