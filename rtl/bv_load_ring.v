// Translation ring of the line engine: line windows, TLB lookups and the translated lines.
`include "bv_defs.vh"

module bv_load_ring #(
    parameter PA_W = 48
) (
    input  wire               clk,
    input  wire               s_clear,
    input  wire               s_quiet,
    input  wire               s_run,
    input  wire [       63:0] s_base,
    input  wire [       52:0] s_base_up,
    input  wire [       10:0] s_first_offset,
    input  wire [       10:0] s_last_offset,
    input  wire [       10:0] s_start,
    input  wire [       10:0] s_end,
    input  wire [     1023:0] s_mask,
    input  wire               s_misaligned,
    input  wire [        1:0] s_priv,
    output wire               m_tlb_valid,
    input  wire               m_tlb_ready,
    output wire [PA_W-12-1:0] m_tlb_vpn,
    input  wire               s_tlb_valid,
    input  wire [        1:0] s_tlb_result,
    input  wire               s_tlb_access,
    input  wire [PA_W-12-1:0] s_tlb_ppn,
    input  wire               s_tlb_walk_done,
    input  wire               s_issue,
    output wire               m_head_hit,
    output wire [        4:0] m_head_line,
    output wire               m_head_two,
    output wire               m_head_half,
    output wire [ PA_W-6-1:0] m_head_pa_line,
    output wire               m_translated,
    output wire               m_hit_any,
    output wire               m_issue_finished,
    output wire               m_fault,
    output wire [        1:0] m_fault_cause,
    output wire [       10:0] m_fault_byte,
    output wire [ PA_W-6-1:0] m_hull_low,
    output wire [ PA_W-6-1:0] m_hull_high,
    output wire               m_hull_valid
);

  localparam PPN_W = PA_W - 12;
  localparam LINE_W = PA_W - 6;
  localparam RING = 4;

  localparam ENT_PEND = 3'd0;  // lookup sent, answer next cycle
  localparam ENT_WAIT = 3'd1;  // missed, waiting for a walk to end
  localparam ENT_RETRY = 3'd2;
  localparam ENT_HIT = 3'd3;
  localparam ENT_FAULT = 3'd4;

  localparam CAUSE_PAGE = 2'd0;
  localparam CAUSE_ACCESS = 2'd1;
  localparam CAUSE_MISALIGN = 2'd2;

  integer i;

  // TRANSLATION STATE
  reg [4:0] line_ptr_reg;
  reg [57:0] line_number_reg;
  reg signed [13:0] window_low_reg;  // first active byte, counted from the current line
  reg signed [13:0] window_high_reg;
  reg line_done_reg;
  reg [4:0] last_line_reg;
  reg [1:0] ring_head_reg;
  reg [1:0] ring_tail_reg;
  reg [2:0] ring_count_reg;
  reg [2:0] ent_state_reg[0:RING-1];
  reg [4:0] ent_line_reg[0:RING-1];
  reg [PA_W-12-1:0] ent_vpn_reg[0:RING-1];
  reg [5:0] ent_first_reg[0:RING-1];
  reg [RING-1:0] ent_two_reg;
  reg [RING-1:0] ent_half_reg;
  reg [1:0] ent_cause_reg[0:RING-1];
  reg [PPN_W-1:0] ent_ppn_reg[0:RING-1];
  reg answer_due_reg;
  reg answer_done_seen_reg;  // a walk ended while the lookup was accepted
  reg [1:0] answer_index_reg;
  reg fault_reg;
  reg [1:0] fault_cause_reg;
  reg [10:0] fault_byte_reg;
  reg [LINE_W-1:0] hull_low_reg;
  reg [LINE_W-1:0] hull_high_reg;
  reg hull_valid_reg;

  // LINE WINDOW
  wire [5:0] base_line_offset = s_base[5:0];
  // The line number and the active byte window of the current line are kept in registers
  // and stepped with the line, to keep the base add off the lookup path.
  wire [57:0] line_number = line_number_reg;
  // The first line number is base line + first line, with the upper bits taken from the base
  // or from its increment, made when the load is taken.
  wire [5:0] first_line_low = {1'b0, s_base[10:6]} + {1'b0, s_first_offset[10:6]};
  wire first_carry = first_line_low[5];
  wire signed [13:0] first_line_byte = {3'b000, s_first_offset[10:6], 6'd0} - {8'd0, base_line_offset};
  wire [2175:0] mask_padded = {1088'd0, s_mask, 64'd0};
  wire [127:0] mask_pair = mask_padded[{1'b0, line_ptr_reg, 6'd0}+:128];
  wire [127:0] mask_shifted = mask_pair >> (7'd64 - {1'b0, base_line_offset});
  reg [63:0] line_active;
  reg [5:0] line_first;
  reg signed [13:0] byte_pos;

  always @* begin
    for (i = 0; i < 64; i = i + 1) begin
      byte_pos = {8'd0, i[5:0]};
      line_active[i] = mask_shifted[i] & (byte_pos >= window_low_reg) & (byte_pos < window_high_reg);
    end
    line_first = 6'd0;
    for (i = 63; i >= 0; i = i - 1) begin
      if (line_active[i]) begin
        line_first = i[5:0];
      end
    end
  end

  wire line_any = |line_active;
  wire line_low = |line_active[31:0];
  wire line_high = |line_active[63:32];
  // An M-mode address is physical and must lie below 2^PA_W, else it takes an access fault.
  wire machine = (s_priv == `BV_PRIV_M);
  wire line_canonical = machine ? (line_number[57:PA_W-6] == {(64 - PA_W) {1'b0}}) :
      (line_number[57:32] == {26{line_number[32]}});

  // LOOKUP CHOICE
  reg [RING-1:0] retry_vec;
  reg [RING-1:0] hit_vec;
  reg [RING-1:0] fault_vec;
  reg [RING-1:0] live_vec;
  reg retry_found;
  reg [1:0] retry_index;
  reg [1:0] position;
  reg [1:0] slot;

  always @* begin
    for (i = 0; i < RING; i = i + 1) begin
      position = i[1:0] - ring_head_reg;
      live_vec[i] = {1'b0, position} < ring_count_reg;
      retry_vec[i] = live_vec[i] & (ent_state_reg[i] == ENT_RETRY);
      hit_vec[i] = live_vec[i] & (ent_state_reg[i] == ENT_HIT);
      fault_vec[i] = live_vec[i] & (ent_state_reg[i] == ENT_FAULT);
    end
    retry_found = 1'b0;
    retry_index = ring_head_reg;
    for (i = RING - 1; i >= 0; i = i - 1) begin
      slot = ring_head_reg + i[1:0];
      if (retry_vec[slot]) begin
        retry_found = 1'b1;
        retry_index = slot;
      end
    end
  end

  wire running = s_run & ~fault_reg;
  wire new_lines = running & ~line_done_reg & ~(|fault_vec);
  wire ring_full = (ring_count_reg == RING);
  wire line_fault = line_any & (s_misaligned | ~line_canonical);
  wire new_lookup = new_lines & ~ring_full & line_any & ~line_fault & ~retry_found;
  wire new_fault = new_lines & ~ring_full & line_fault & ~retry_found;
  wire line_skip = new_lines & ~line_any;
  wire retry_lookup = running & retry_found;

  assign m_tlb_valid = (retry_lookup | new_lookup) & ~s_quiet;
  assign m_tlb_vpn   = retry_found ? ent_vpn_reg[retry_index] : line_number[PA_W-7:6];

  wire tlb_fire = m_tlb_valid & m_tlb_ready;
  wire line_step = (new_lookup & tlb_fire) | new_fault | line_skip;
  wire ring_push = (new_lookup & tlb_fire) | new_fault;

  // HEAD ENTRY
  wire [2:0] head_state = ent_state_reg[ring_head_reg];
  wire head_live = (ring_count_reg != 3'd0);
  wire head_hit = head_live & (head_state == ENT_HIT);
  wire head_fault = head_live & (head_state == ENT_FAULT);
  wire [4:0] head_line = ent_line_reg[ring_head_reg];
  wire [5:0] head_line_pa = s_base[11:6] + {1'b0, head_line};
  wire [LINE_W-1:0] head_pa_line = {ent_ppn_reg[ring_head_reg], head_line_pa};
  wire ring_pop = s_issue | (running & head_fault);
  wire lines_translated = line_done_reg & (hit_vec == live_vec);

  // RING AND TRANSLATION UPDATE
  wire answer_hit = s_run & answer_due_reg & s_tlb_valid & (s_tlb_result == `BV_TLB_HIT);
  wire [5:0] answer_line_pa = s_base[11:6] + {1'b0, ent_line_reg[answer_index_reg]};
  wire [LINE_W-1:0] answer_pa_line = {s_tlb_ppn, answer_line_pa};

  always @(posedge clk) begin
    if (s_clear) begin
      ring_head_reg <= 2'd0;
      ring_tail_reg <= 2'd0;
      ring_count_reg <= 3'd0;
      answer_due_reg <= 1'b0;
      fault_reg <= 1'b0;
      hull_valid_reg <= 1'b0;
      line_ptr_reg <= s_first_offset[10:6];
      line_number_reg <= {first_carry ? s_base_up : s_base[63:11], first_line_low[4:0]};
      window_low_reg <= $signed({3'd0, s_start}) - first_line_byte;
      window_high_reg <= $signed({3'd0, s_end}) - first_line_byte;
      line_done_reg <= (s_start == s_end);
      last_line_reg <= s_last_offset[10:6];
    end else if (s_run) begin
      answer_due_reg <= tlb_fire;
      answer_done_seen_reg <= s_tlb_walk_done;
      answer_index_reg <= retry_found ? retry_index : ring_tail_reg;

      if (line_step) begin
        line_ptr_reg <= line_ptr_reg + 5'd1;
        line_number_reg <= line_number_reg + 58'd1;
        window_low_reg <= window_low_reg - 14'sd64;
        window_high_reg <= window_high_reg - 14'sd64;
        line_done_reg <= (line_ptr_reg == last_line_reg);
      end

      for (i = 0; i < RING; i = i + 1) begin
        if (s_tlb_walk_done && ent_state_reg[i] == ENT_WAIT) begin
          ent_state_reg[i] <= ENT_RETRY;
        end
      end
      if (answer_due_reg & s_tlb_valid) begin
        case (s_tlb_result)
          `BV_TLB_HIT: ent_state_reg[answer_index_reg] <= ENT_HIT;
          `BV_TLB_MISS:
          ent_state_reg[answer_index_reg] <=
              (s_tlb_walk_done | answer_done_seen_reg) ? ENT_RETRY : ENT_WAIT;
          default: ent_state_reg[answer_index_reg] <= ENT_FAULT;
        endcase
        ent_ppn_reg[answer_index_reg]   <= s_tlb_ppn;
        ent_cause_reg[answer_index_reg] <= s_tlb_access ? CAUSE_ACCESS : CAUSE_PAGE;
      end
      if (retry_lookup & tlb_fire) begin
        ent_state_reg[retry_index] <= ENT_PEND;
      end

      if (ring_push) begin
        ent_state_reg[ring_tail_reg] <= new_fault ? ENT_FAULT : ENT_PEND;
        ent_cause_reg[ring_tail_reg] <= s_misaligned ? CAUSE_MISALIGN :
            machine ? CAUSE_ACCESS : CAUSE_PAGE;
        ent_line_reg[ring_tail_reg] <= line_ptr_reg;
        ent_vpn_reg[ring_tail_reg] <= line_number[PA_W-7:6];
        ent_first_reg[ring_tail_reg] <= line_first;
        ent_two_reg[ring_tail_reg] <= line_low & line_high;
        ent_half_reg[ring_tail_reg] <= ~line_low;
        ring_tail_reg <= ring_tail_reg + 2'd1;
      end
      if (ring_pop) begin
        ring_head_reg <= ring_head_reg + 2'd1;
      end
      ring_count_reg <= ring_count_reg + {2'd0, ring_push} - {2'd0, ring_pop};

      // The oldest entry holds the lowest unread element, so its fault is the precise one.
      if (running & head_fault) begin
        fault_reg <= 1'b1;
        fault_cause_reg <= ent_cause_reg[ring_head_reg];
        fault_byte_reg <= {head_line, ent_first_reg[ring_head_reg]} - {5'd0, base_line_offset};
        ring_count_reg <= 3'd0;
      end

      // The hull grows with every translated line, not with every read sent, because a
      // younger store must not write a line whose read is still held back.
      if (answer_hit) begin
        if (~hull_valid_reg || answer_pa_line < hull_low_reg) begin
          hull_low_reg <= answer_pa_line;
        end
        if (~hull_valid_reg || answer_pa_line > hull_high_reg) begin
          hull_high_reg <= answer_pa_line;
        end
        hull_valid_reg <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign m_head_hit = head_hit;
  assign m_head_line = head_line;
  assign m_head_two = ent_two_reg[ring_head_reg];
  assign m_head_half = ent_half_reg[ring_head_reg];
  assign m_head_pa_line = head_pa_line;
  assign m_translated = s_run & (fault_reg | lines_translated);
  assign m_hit_any = |hit_vec;
  assign m_issue_finished = fault_reg | (line_done_reg & (ring_count_reg == 3'd0));
  assign m_fault = fault_reg;
  assign m_fault_cause = fault_cause_reg;
  assign m_fault_byte = fault_byte_reg;
  assign m_hull_low = hull_low_reg;
  assign m_hull_high = hull_high_reg;
  assign m_hull_valid = hull_valid_reg;

  wire unused = &{s_first_offset[5:0], s_last_offset[5:0], line_number[5:0], 1'b0};

endmodule
