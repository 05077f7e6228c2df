// Translation pass of a strided, indexed or segment load, four segments a cycle against a page table.
`include "bv_defs.vh"

module bv_load_pass #(
    parameter PA_W = 48
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_clear,
    input  wire                   s_start,
    input  wire                   s_indexed,
    input  wire [           63:0] s_base,
    input  wire [           63:0] s_acc,
    input  wire [           63:0] s_stride,
    input  wire [           63:0] s_stride3,
    input  wire [            1:0] s_eew_log,
    input  wire [            1:0] s_idx_eew_log,
    input  wire [            5:0] s_span,
    input  wire [           10:0] s_vstart,
    input  wire [           10:0] s_vl,
    input  wire [         1023:0] s_mask,
    input  wire [            1:0] s_priv,
    input  wire                   s_sum,
    input  wire                   s_mxr,
    input  wire                   s_idx_valid,
    input  wire [          255:0] s_idx_data,
    output wire [            2:0] m_idx_count,
    output wire                   m_tlb_valid,
    input  wire                   m_tlb_ready,
    output wire [    PA_W-12-1:0] m_tlb_vpn,
    output wire [            1:0] m_tlb_priv,
    output wire                   m_tlb_sum,
    output wire                   m_tlb_mxr,
    input  wire                   s_tlb_valid,
    input  wire [            1:0] s_tlb_result,
    input  wire                   s_tlb_access,
    input  wire [    PA_W-12-1:0] s_tlb_ppn,
    input  wire                   s_tlb_mega,
    input  wire                   s_tlb_walk_done,
    input  wire [           10:0] s_r_front,
    output wire [            3:0] m_tab_valid,
    output wire [4*(PA_W-12)-1:0] m_tab_vpn,
    output wire [4*(PA_W-12)-1:0] m_tab_ppn,
    output wire [            3:0] m_tab_mega,
    output wire [           10:0] m_front,
    output wire                   m_done,
    output wire                   m_fault,
    output wire [           10:0] m_fault_unit,
    output wire [            1:0] m_fault_cause,
    output wire [           63:0] m_fault_tval,
    output wire [     PA_W-6-1:0] m_hull_low,
    output wire [     PA_W-6-1:0] m_hull_high,
    output wire                   m_hull_valid
);

  localparam PPN_W = PA_W - 12;
  localparam LINE_W = PA_W - 6;
  localparam ENTRIES = 4;

  localparam CAUSE_PAGE = 2'd0;
  localparam CAUSE_ACCESS = 2'd1;
  localparam CAUSE_MISALIGN = 2'd2;

  localparam LK_IDLE = 3'd0;
  localparam LK_PREP = 3'd1;  // the missing unit is known, its page is picked next
  localparam LK_SEND = 3'd2;
  localparam LK_PEND = 3'd3;
  localparam LK_WAIT = 3'd4;

  integer j;
  integer e;

  // CONFIGURATION
  reg indexed_reg;
  reg [63:0] base_reg;
  reg [63:0] stride_reg;
  reg [63:0] stride3_reg;
  reg [1:0] eew_log_reg;
  reg [1:0] idx_eew_log_reg;
  reg [5:0] span_reg;
  reg [10:0] vstart_reg;
  reg [10:0] vl_reg;
  reg [1:0] priv_reg;
  reg sum_reg;
  reg mxr_reg;
  reg running_reg;

  // PAGE TABLE
  reg [ENTRIES-1:0] tab_valid_reg;
  reg [PPN_W-1:0] tab_vpn_reg[0:ENTRIES-1];  // bits PA_W-1 to 12 of the address
  reg [PPN_W-1:0] tab_ppn_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] tab_mega_reg;
  reg [10:0] tab_last_reg[0:ENTRIES-1];

  // INDEX GROUPS
  reg [255:0] idx_data_reg[0:3];
  reg [1:0] idx_head_reg;
  reg [1:0] idx_tail_reg;
  reg [2:0] idx_count_reg;

  // QUAD STAGES
  reg [10:0] q1_unit_reg;  // first unit of the next quad to address
  // The strided address of the next quad is {acc_high + acc_carry, acc_low}, so that each
  // step is two 32-bit adds. Quad addresses are likewise added in two stages.
  reg [31:0] acc_low_reg;
  reg [31:0] acc_high_reg;
  reg acc_carry_reg;
  reg a_valid_reg;
  reg [10:0] a_unit_reg;
  reg [3:0] a_active_reg;
  reg [63:0] a_first_reg;  // base, or the strided address of the quad
  reg [63:0] a_offset_reg[0:3];  // index, or a multiple of the stride
  reg b_valid_reg;
  reg [10:0] b_unit_reg;
  reg [3:0] b_active_reg;
  reg [31:0] b_first_reg;
  reg [31:0] b_offset_reg[0:3];
  reg [31:0] b_low_reg[0:3];
  reg [3:0] b_carry_reg;
  reg [19:0] b_page_low_reg[0:3];  // bits 31:12 of the address one page up
  reg [3:0] b_page_carry_reg;
  reg [51:0] q2_page_reg[0:3];  // the next page of each unit
  reg q2_valid_reg;
  reg [10:0] q2_unit_reg;
  reg [63:0] q2_va_reg[0:3];
  reg [3:0] q2_left_reg;  // active units still to check
  reg [10:0] front_reg;
  reg done_reg;
  reg fault_reg;
  reg [10:0] fault_unit_reg;
  reg [1:0] fault_cause_reg;
  reg [63:0] fault_tval_reg;

  // LOOKUP
  reg [2:0] lk_state_reg;
  reg [1:0] lk_bad_reg;
  reg lk_lo_miss_reg;
  reg fault_prep_reg;
  reg [1:0] fault_bad_reg;
  reg fault_mis_reg;
  reg fault_lo_reg;
  reg [PPN_W-1:0] lk_vpn_reg;
  reg [1:0] lk_slot_reg;
  reg [10:0] lk_unit_reg;
  reg [63:0] lk_tval_reg;
  reg lk_done_seen_reg;

  reg [LINE_W-1:0] hull_low_reg;
  reg [LINE_W-1:0] hull_high_reg;
  reg hull_valid_reg;
  reg [3:0] line_valid_reg;  // units checked last cycle, for the hull
  reg [LINE_W-1:0] line_low_reg[0:3];
  reg [LINE_W-1:0] line_high_reg[0:3];
  reg line_wide_reg;
  reg pair_valid_reg;  // pairs of units merged, for the hull
  reg pair_wide_reg;
  reg [LINE_W-1:0] pair_low_reg[0:1];
  reg [LINE_W-1:0] pair_high_reg[0:1];

  // QUAD ADDRESSES
  wire [10:0] quad_last = (vl_reg == 11'd0) ? 11'd0 : ((vl_reg - 11'd1) & ~11'd3);
  wire quads_left = running_reg & ~done_reg & ~fault_reg & (q1_unit_reg <= quad_last) &
      (vl_reg > vstart_reg);
  wire [4:0] quad_byte = q1_unit_reg[4:0] << idx_eew_log_reg;
  wire [319:0] idx_group = {64'd0, idx_data_reg[idx_head_reg]};
  wire idx_ready = ~indexed_reg | (idx_count_reg != 3'd0);
  wire q2_free;
  wire b_free = ~b_valid_reg | q2_free;
  wire a_free = ~a_valid_reg | b_free;
  wire q1_take = quads_left & idx_ready & a_free;
  wire [5:0] quad_end = {1'b0, quad_byte} + (6'd4 << idx_eew_log_reg);
  wire idx_pop = q1_take & indexed_reg & quad_end[5];
  reg [63:0] quad_offset[0:3];
  reg [3:0] quad_active;
  reg [63:0] index_value;
  reg [4:0] index_byte;
  reg [10:0] unit;

  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      index_byte  = quad_byte + (j[4:0] << idx_eew_log_reg);
      index_value = idx_group[{1'b0, index_byte, 3'd0}+:64];
      case (idx_eew_log_reg)
        2'd0: index_value = {56'd0, index_value[7:0]};
        2'd1: index_value = {48'd0, index_value[15:0]};
        2'd2: index_value = {32'd0, index_value[31:0]};
        default: index_value = index_value;
      endcase
      case (j)
        0: quad_offset[j] = indexed_reg ? index_value : 64'd0;
        1: quad_offset[j] = indexed_reg ? index_value : stride_reg;
        2: quad_offset[j] = indexed_reg ? index_value : {stride_reg[62:0], 1'b0};
        default: quad_offset[j] = indexed_reg ? index_value : stride3_reg;
      endcase
      unit = q1_unit_reg + j[10:0];
      quad_active[j] = (unit >= vstart_reg) & (unit < vl_reg) & s_mask[unit[9:0]];
    end
  end

  // QUAD ADD
  wire a_move = a_valid_reg & b_free;
  wire b_move = b_valid_reg & q2_free;
  wire [63:0] stride4 = {stride_reg[61:0], 2'd0};
  wire [32:0] acc_low_next = {1'b0, acc_low_reg} + {1'b0, stride4[31:0]};
  reg [32:0] quad_low[0:3];
  reg [32:0] quad_page_low[0:3];
  reg [63:0] quad_va[0:3];
  reg [51:0] quad_page[0:3];

  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      quad_low[j] = {1'b0, a_first_reg[31:0]} + {1'b0, a_offset_reg[j][31:0]};
      quad_page_low[j] = {1'b0, a_first_reg[31:0]} + {1'b0, a_offset_reg[j][31:0]} + 33'h1000;
      quad_va[j] = {b_first_reg + b_offset_reg[j] + {31'd0, b_carry_reg[j]}, b_low_reg[j]};
      quad_page[j] = {
        b_first_reg + b_offset_reg[j] + {31'd0, b_page_carry_reg[j]}, b_page_low_reg[j]
      };
    end
  end

  // CHECK AGAINST THE TABLE
  // In M mode the address is physical and must lie below 2^PA_W, else the unit takes an
  // access fault. In S and U mode it must be a canonical Sv39 address.
  wire machine = (priv_reg == `BV_PRIV_M);
  reg [3:0] misaligned;
  reg [3:0] canon_lo;
  reg [3:0] canon_hi;
  reg [3:0] crosses;
  reg [3:0] ok;
  reg [ENTRIES-1:0] hit_lo[0:3];
  reg [ENTRIES-1:0] hit_hi[0:3];
  reg [51:0] hi_page[0:3];
  reg [12:0] page_end;
  reg [2:0] align_mask;

  always @* begin
    align_mask = ~(3'b111 << eew_log_reg);
    for (j = 0; j < 4; j = j + 1) begin
      misaligned[j] = |(q2_va_reg[j][2:0] & align_mask);
      canon_lo[j] = machine ? (q2_va_reg[j][63:PA_W] == {(64 - PA_W) {1'b0}}) :
          (q2_va_reg[j][63:38] == {26{q2_va_reg[j][38]}});
      page_end = {1'b0, q2_va_reg[j][11:0]} + {7'd0, span_reg};
      crosses[j] = page_end[12];
      hi_page[j] = q2_page_reg[j];
      canon_hi[j] = machine ? (hi_page[j][51:PPN_W] == {(52 - PPN_W) {1'b0}}) :
          (hi_page[j][51:26] == {26{hi_page[j][26]}});
      for (e = 0; e < ENTRIES; e = e + 1) begin
        hit_lo[j][e] = tab_valid_reg[e] & (tab_vpn_reg[e][PPN_W-1:9] == q2_va_reg[j][PA_W-1:21]) &
            (tab_mega_reg[e] | (tab_vpn_reg[e][8:0] == q2_va_reg[j][20:12]));
        hit_hi[j][e] = tab_valid_reg[e] & (tab_vpn_reg[e][PPN_W-1:9] == hi_page[j][PPN_W-1:9]) &
            (tab_mega_reg[e] | (tab_vpn_reg[e][8:0] == hi_page[j][8:0]));
      end
      ok[j] = ~q2_left_reg[j] | (~misaligned[j] & canon_lo[j] & (|hit_lo[j]) &
                                 (~crosses[j] | (canon_hi[j] & (|hit_hi[j]))));
    end
  end

  reg [3:0] passed;  // units below the first one that fails
  reg bad_found;
  reg [1:0] bad;

  always @* begin
    bad_found = 1'b0;
    bad = 2'd0;
    for (j = 3; j >= 0; j = j - 1) begin
      if (~ok[j]) begin
        bad_found = 1'b1;
        bad = j[1:0];
      end
    end
    for (j = 0; j < 4; j = j + 1) begin
      passed[j] = ~bad_found | (j[1:0] < bad);
    end
  end

  wire checking = q2_valid_reg & ~fault_reg & ~fault_prep_reg & (lk_state_reg == LK_IDLE);
  wire bad_mis = misaligned[bad];
  wire bad_canon_lo = canon_lo[bad];
  wire bad_lo_miss = ~(|hit_lo[bad]);
  wire bad_hi_fault = ~canon_hi[bad];
  wire [10:0] bad_unit = q2_unit_reg + {9'd0, bad};
  wire found_fault = checking & bad_found & (bad_mis | ~bad_canon_lo | (~bad_lo_miss & bad_hi_fault));
  wire found_miss = checking & bad_found & ~found_fault;
  wire quad_through = checking & ~bad_found;
  assign q2_free = ~q2_valid_reg | quad_through;

  // FREE ENTRIES
  // An entry is free once the request stage has passed every unit that uses it. Entries
  // hit in this cycle are kept, because their use is recorded only at the clock edge.
  reg [ENTRIES-1:0] used_now;
  reg [ENTRIES-1:0] free_vec;
  reg free_found;
  reg [1:0] free_slot;
  reg [1:0] last_hit[0:ENTRIES-1];
  reg [ENTRIES-1:0] hit_any;

  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      used_now[e] = 1'b0;
      last_hit[e] = 2'd0;
      for (j = 0; j < 4; j = j + 1) begin
        if (checking & passed[j] & q2_left_reg[j] &
            (hit_lo[j][e] | (crosses[j] & hit_hi[j][e]))) begin
          used_now[e] = 1'b1;
          last_hit[e] = j[1:0];
        end
      end
      hit_any[e]  = used_now[e];
      free_vec[e] = ~tab_valid_reg[e] | ((tab_last_reg[e] < s_r_front) & ~used_now[e]);
    end
    free_found = 1'b0;
    free_slot  = 2'd0;
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (free_vec[e]) begin
        free_found = 1'b1;
        free_slot  = e[1:0];
      end
    end
  end

  // UNIT LINES
  // The physical lines of every unit that passes the check go into the hull a cycle later.
  // A unit that crosses a page widens the hull to every line, because its two pages need
  // not be adjacent; only segment accesses can cross.
  reg [PPN_W-1:0] unit_ppn;
  reg unit_mega;
  reg [11:0] unit_end;
  reg [LINE_W-1:0] unit_low[0:3];
  reg [LINE_W-1:0] unit_high[0:3];
  reg [3:0] unit_in_hull;

  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      unit_ppn  = {PPN_W{1'b0}};
      unit_mega = 1'b0;
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (hit_lo[j][e]) begin
          unit_ppn  = unit_ppn | tab_ppn_reg[e];
          unit_mega = unit_mega | tab_mega_reg[e];
        end
      end
      unit_end = q2_va_reg[j][11:0] + {6'd0, span_reg};
      if (unit_mega) begin
        unit_low[j]  = {unit_ppn[PPN_W-1:9], q2_va_reg[j][20:6]};
        unit_high[j] = {unit_ppn[PPN_W-1:9], q2_va_reg[j][20:12], unit_end[11:6]};
      end else begin
        unit_low[j]  = {unit_ppn, q2_va_reg[j][11:6]};
        unit_high[j] = {unit_ppn, unit_end[11:6]};
      end
      unit_in_hull[j] = checking & passed[j] & q2_left_reg[j];
    end
  end

  // HULL MERGE
  // Units are merged in pairs, and the two pairs with the hull a cycle later. The last step
  // compares all three values at once instead of in a chain.
  reg [LINE_W-1:0] unit_low_or_top[0:3];
  reg [LINE_W-1:0] unit_high_or_zero[0:3];
  reg [LINE_W-1:0] pair_low[0:1];
  reg [LINE_W-1:0] pair_high[0:1];

  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      unit_low_or_top[j]   = line_valid_reg[j] ? line_low_reg[j] : {LINE_W{1'b1}};
      unit_high_or_zero[j] = line_valid_reg[j] ? line_high_reg[j] : {LINE_W{1'b0}};
    end
    for (j = 0; j < 2; j = j + 1) begin
      pair_low[j] = (unit_low_or_top[2*j+1] < unit_low_or_top[2*j]) ?
          unit_low_or_top[2*j+1] : unit_low_or_top[2*j];
      pair_high[j] = (unit_high_or_zero[2*j+1] > unit_high_or_zero[2*j]) ?
          unit_high_or_zero[2*j+1] : unit_high_or_zero[2*j];
    end
  end

  wire [LINE_W-1:0] hull_low_or_top = hull_valid_reg ? hull_low_reg : {LINE_W{1'b1}};
  wire [LINE_W-1:0] hull_high_or_zero = hull_valid_reg ? hull_high_reg : {LINE_W{1'b0}};
  wire low_pairs = pair_low_reg[0] < pair_low_reg[1];
  wire low_first = pair_low_reg[0] < hull_low_or_top;
  wire low_second = pair_low_reg[1] < hull_low_or_top;
  wire high_pairs = pair_high_reg[0] > pair_high_reg[1];
  wire high_first = pair_high_reg[0] > hull_high_or_zero;
  wire high_second = pair_high_reg[1] > hull_high_or_zero;
  wire [LINE_W-1:0] merged_low = (low_pairs & low_first) ? pair_low_reg[0] :
      (~low_pairs & low_second) ? pair_low_reg[1] : hull_low_or_top;
  wire [LINE_W-1:0] merged_high = (high_pairs & high_first) ? pair_high_reg[0] :
      (~high_pairs & high_second) ? pair_high_reg[1] : hull_high_or_zero;

  // The missing or faulting unit is picked in the check and its address a cycle later.
  wire [63:0] prep_va = q2_va_reg[lk_bad_reg];
  wire prep_lo_miss = lk_lo_miss_reg;
  wire [51:0] prep_hi_page = hi_page[lk_bad_reg];
  wire [63:0] fault_va = q2_va_reg[fault_bad_reg];
  wire [51:0] fault_hi_page = hi_page[fault_bad_reg];
  wire tlb_fire = m_tlb_valid & m_tlb_ready;
  wire answer = (lk_state_reg == LK_PEND) & s_tlb_valid;
  wire answer_hit = answer & (s_tlb_result == `BV_TLB_HIT);
  wire answer_miss = answer & (s_tlb_result == `BV_TLB_MISS);
  wire answer_fault = answer & ~answer_hit & ~answer_miss;

  assign m_tlb_valid = (lk_state_reg == LK_SEND);
  assign m_tlb_vpn   = lk_vpn_reg;
  assign m_tlb_priv  = priv_reg;
  assign m_tlb_sum   = sum_reg;
  assign m_tlb_mxr   = mxr_reg;

  // INSTALLED PAGE
  // M mode does not translate, so an answer there is kept as a 2 MiB page. A random gather then
  // needs one lookup per 2 MiB instead of one per 4 KiB page.
  wire install_mega = s_tlb_mega | (priv_reg == `BV_PRIV_M);

  // STATE
  always @(posedge clk) begin
    if (rst | s_clear) begin
      running_reg <= 1'b0;
      tab_valid_reg <= {ENTRIES{1'b0}};
      idx_head_reg <= 2'd0;
      idx_tail_reg <= 2'd0;
      idx_count_reg <= 3'd0;
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      q2_valid_reg <= 1'b0;
      done_reg <= 1'b0;
      fault_reg <= 1'b0;
      fault_prep_reg <= 1'b0;
      lk_state_reg <= LK_IDLE;
      hull_valid_reg <= 1'b0;
      line_valid_reg <= 4'd0;
      pair_valid_reg <= 1'b0;
    end else if (s_start) begin
      running_reg <= 1'b1;
      done_reg <= (s_vl <= s_vstart);
      front_reg <= s_vstart;
      q1_unit_reg <= s_vstart & ~11'd3;
      acc_low_reg <= s_acc[31:0];
      acc_high_reg <= s_acc[63:32];
      acc_carry_reg <= 1'b0;
    end else begin
      // index groups arrive in order; a quad never spans two of them
      if (s_idx_valid) begin
        idx_data_reg[idx_tail_reg] <= s_idx_data;
        idx_tail_reg <= idx_tail_reg + 2'd1;
      end
      if (idx_pop) begin
        idx_head_reg <= idx_head_reg + 2'd1;
      end
      idx_count_reg <= idx_count_reg + {2'd0, s_idx_valid} - {2'd0, idx_pop};

      if (q1_take) begin
        q1_unit_reg <= q1_unit_reg + 11'd4;
        acc_low_reg <= acc_low_next[31:0];
        acc_high_reg <= acc_high_reg + stride4[63:32] + {31'd0, acc_carry_reg};
        acc_carry_reg <= acc_low_next[32];
        a_valid_reg <= 1'b1;
        a_unit_reg <= q1_unit_reg;
        a_active_reg <= quad_active;
        a_first_reg <= indexed_reg ? base_reg :
            {acc_high_reg + {31'd0, acc_carry_reg}, acc_low_reg};
        for (j = 0; j < 4; j = j + 1) begin
          a_offset_reg[j] <= quad_offset[j];
        end
      end else if (a_move) begin
        a_valid_reg <= 1'b0;
      end
      if (a_move) begin
        b_valid_reg  <= 1'b1;
        b_unit_reg   <= a_unit_reg;
        b_active_reg <= a_active_reg;
        b_first_reg  <= a_first_reg[63:32];
        for (j = 0; j < 4; j = j + 1) begin
          b_offset_reg[j] <= a_offset_reg[j][63:32];
          b_low_reg[j] <= quad_low[j][31:0];
          b_carry_reg[j] <= quad_low[j][32];
          b_page_low_reg[j] <= quad_page_low[j][31:12];
          b_page_carry_reg[j] <= quad_page_low[j][32];
        end
      end else if (b_move) begin
        b_valid_reg <= 1'b0;
      end
      if (b_move) begin
        q2_valid_reg <= 1'b1;
        q2_unit_reg  <= b_unit_reg;
        q2_left_reg  <= b_active_reg;
        for (j = 0; j < 4; j = j + 1) begin
          q2_va_reg[j]   <= quad_va[j];
          q2_page_reg[j] <= quad_page[j];
        end
      end else if (quad_through) begin
        q2_valid_reg <= 1'b0;
      end

      if (checking & bad_found) begin
        q2_left_reg <= q2_left_reg & ~passed;
      end
      if (checking) begin
        front_reg <= bad_found ? bad_unit : q2_unit_reg + 11'd4;
        if (~bad_found && (q2_unit_reg == quad_last)) begin
          done_reg <= 1'b1;
        end
      end
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (hit_any[e]) begin
          tab_last_reg[e] <= q2_unit_reg + {9'd0, last_hit[e]};
        end
      end

      // hull
      line_valid_reg <= unit_in_hull;
      line_wide_reg  <= |(unit_in_hull & crosses);
      for (j = 0; j < 4; j = j + 1) begin
        line_low_reg[j]  <= unit_low[j];
        line_high_reg[j] <= unit_high[j];
      end
      pair_valid_reg <= |line_valid_reg;
      pair_wide_reg  <= line_wide_reg;
      for (j = 0; j < 2; j = j + 1) begin
        pair_low_reg[j]  <= pair_low[j];
        pair_high_reg[j] <= pair_high[j];
      end
      if (pair_valid_reg) begin
        if (pair_wide_reg) begin
          hull_low_reg  <= {LINE_W{1'b0}};
          hull_high_reg <= {LINE_W{1'b1}};
        end else begin
          hull_low_reg  <= merged_low;
          hull_high_reg <= merged_high;
        end
        hull_valid_reg <= 1'b1;
      end

      if (found_fault) begin
        fault_prep_reg <= 1'b1;
        fault_bad_reg  <= bad;
        fault_mis_reg  <= bad_mis;
        fault_lo_reg   <= bad_mis | ~bad_canon_lo;
      end
      if (fault_prep_reg) begin
        fault_prep_reg <= 1'b0;
        fault_reg <= 1'b1;
        fault_unit_reg <= q2_unit_reg + {9'd0, fault_bad_reg};
        fault_cause_reg <= fault_mis_reg ? CAUSE_MISALIGN : machine ? CAUSE_ACCESS : CAUSE_PAGE;
        fault_tval_reg <= fault_lo_reg ? fault_va : {fault_hi_page, 12'd0};
      end

      // LOOKUP
      lk_done_seen_reg <= s_tlb_walk_done;
      case (lk_state_reg)
        LK_IDLE: begin
          if (found_miss) begin
            lk_state_reg <= LK_PREP;
            lk_bad_reg <= bad;
            lk_lo_miss_reg <= bad_lo_miss;
          end
        end
        LK_PREP: begin
          if (free_found) begin
            lk_state_reg <= LK_SEND;
            lk_vpn_reg   <= prep_lo_miss ? prep_va[PA_W-1:12] : prep_hi_page[PPN_W-1:0];
            lk_slot_reg  <= free_slot;
            lk_unit_reg  <= q2_unit_reg + {9'd0, lk_bad_reg};
            lk_tval_reg  <= prep_lo_miss ? prep_va : {prep_hi_page, 12'd0};
          end
        end
        LK_SEND: begin
          if (tlb_fire) begin
            lk_state_reg <= LK_PEND;
          end
        end
        LK_PEND: begin
          if (answer_hit) begin
            lk_state_reg <= LK_IDLE;
            tab_valid_reg[lk_slot_reg] <= 1'b1;
            tab_vpn_reg[lk_slot_reg] <= lk_vpn_reg;
            tab_ppn_reg[lk_slot_reg] <= s_tlb_ppn;
            tab_mega_reg[lk_slot_reg] <= install_mega;
            tab_last_reg[lk_slot_reg] <= lk_unit_reg;
          end else if (answer_miss) begin
            lk_state_reg <= (s_tlb_walk_done | lk_done_seen_reg) ? LK_SEND : LK_WAIT;
          end else if (answer_fault) begin
            lk_state_reg <= LK_IDLE;
            fault_reg <= 1'b1;
            fault_unit_reg <= lk_unit_reg;
            fault_cause_reg <= s_tlb_access ? CAUSE_ACCESS : CAUSE_PAGE;
            fault_tval_reg <= lk_tval_reg;
          end
        end
        default: begin
          if (s_tlb_walk_done) begin
            lk_state_reg <= LK_SEND;
          end
        end
      endcase
    end
  end

  // The configuration is taken on every start, killed or not.
  always @(posedge clk) begin
    if (s_start) begin
      indexed_reg <= s_indexed;
      base_reg <= s_base;
      stride_reg <= s_stride;
      stride3_reg <= s_stride3;
      eew_log_reg <= s_eew_log;
      idx_eew_log_reg <= s_idx_eew_log;
      span_reg <= s_span;
      vstart_reg <= s_vstart;
      vl_reg <= s_vl;
      priv_reg <= s_priv;
      sum_reg <= s_sum;
      mxr_reg <= s_mxr;
    end
  end

  wire unused = &{quad_end[4:0], page_end[11:0], unit_end[5:0], 1'b0};

  // OUTPUTS
  genvar t;
  generate
    for (t = 0; t < ENTRIES; t = t + 1) begin : g_tab
      assign m_tab_vpn[t*PPN_W+:PPN_W] = tab_vpn_reg[t];
      assign m_tab_ppn[t*PPN_W+:PPN_W] = tab_ppn_reg[t];
    end
  endgenerate

  assign m_idx_count = idx_count_reg;
  assign m_tab_valid = tab_valid_reg;
  assign m_tab_mega = tab_mega_reg;
  assign m_front = front_reg;
  // The pass ends once the last checked units are in the hull.
  assign m_done = running_reg & (done_reg | fault_reg) & ~(|line_valid_reg) & ~pair_valid_reg;
  assign m_fault = fault_reg;
  assign m_fault_unit = fault_unit_reg;
  assign m_fault_cause = fault_cause_reg;
  assign m_fault_tval = fault_tval_reg;
  assign m_hull_low = hull_low_reg;
  assign m_hull_high = hull_high_reg;
  assign m_hull_valid = hull_valid_reg;

endmodule
