// Held pattern of a staged group-op, with its slot masks shifted by its reads ahead.
`include "bv_defs.vh"

module bv_seq_pattern_hold #(
    parameter H = `BV_SEQ_HORIZON
) (
    input wire clk,
    input wire s_load,
    input wire [1:0] s_age,
    input wire [4:0] s_last_start,
    input wire s_ahead_take,
    input wire [7:0] s_variant_pick,
    input wire [15:0] s_variant_shift,
    input wire [7:0] s_variant_use,
    input wire [5:0] s_next_ahead_early,
    input wire [2:0] s_next_ahead_en,
    input wire [15:0] s_next_ahead_mask,
    input wire [1:0] s_next_ahead_shift,
    input wire [1:0] s_next_ahead_spread,
    input wire s_next_ahead_use,
    input wire s_next_divide,
    input wire [8:0] s_next_forms_ok,
    input wire [`BV_LFU_MASKED:0] s_next_fu_field,
    input wire [H-1:0] s_next_fu_mask,
    input wire s_next_last,
    input wire [2:0] s_next_local_all,
    input wire [5:0] s_next_local_bank,
    input wire [9*15-1:0] s_next_operands,
    input wire s_next_post,
    input wire [23:0] s_next_post_info,
    input wire [8*6-1:0] s_next_rd_addr,
    input wire [8*2-1:0] s_next_rd_bank,
    input wire [7:0] s_next_rd_en,
    input wire [4:0] s_next_rd_last,
    input wire [7:0] s_next_rd_local,
    input wire [H*4-1:0] s_next_rd_local_mask,
    input wire [8*5-1:0] s_next_rd_off,
    input wire [H*4-1:0] s_next_rd_other_mask,
    input wire [3*2-1:0] s_next_route_bank,
    input wire [2:0] s_next_route_en,
    input wire [3*H-1:0] s_next_route_mask,
    input wire [3*5-1:0] s_next_route_off,
    input wire [14:0] s_next_route_param,
    input wire [4:0] s_next_start,
    input wire s_next_unit_write,
    input wire [4*2-1:0] s_next_wr_bank,
    input wire [3:0] s_next_wr_en,
    input wire [4:0] s_next_wr_last,
    input wire [4*5-1:0] s_next_wr_off,
    input wire [4*2-1:0] s_next_wr_old_bank,
    input wire [3:0] s_next_wr_old_en,
    input wire [H*4-1:0] s_next_wr_rest_mask,
    input wire [4*4-1:0] s_next_wr_src,
    input wire [H*4-1:0] s_next_wr_unit_mask,
    input wire [3:0] s_next_wr_wake,
    input wire [H-1:0] s_next_xw_mask,
    output reg [7:0] m_rd_en,
    output reg [8*5-1:0] m_rd_off,
    output wire [8*2-1:0] m_rd_bank,
    output wire [8*6-1:0] m_rd_addr,
    output reg [7:0] m_rd_local,
    output wire [2:0] m_route_en,
    output wire [3*5-1:0] m_route_off,
    output wire [3*2-1:0] m_route_bank,
    output wire [3:0] m_wr_en,
    output reg [4*5-1:0] m_wr_off,
    output wire [4*2-1:0] m_wr_bank,
    output wire [4*4-1:0] m_wr_src,
    output wire [3:0] m_wr_old_en,
    output wire [4*2-1:0] m_wr_old_bank,
    output wire [3:0] m_wr_wake,
    output wire m_unit_write,
    output wire m_divide,
    output wire [4:0] m_start,
    output wire [4:0] m_rd_last,
    output wire [4:0] m_wr_last,
    output wire m_last,
    output wire [`BV_LFU_MASKED:0] m_fu_field,
    output reg [9*15-1:0] m_operands,
    output reg [8:0] m_forms_ok,
    output wire [14:0] m_route_param,
    output wire [23:0] m_post_info,
    output wire [H*4-1:0] m_rd_local_mask,
    output wire [H*4-1:0] m_rd_other_mask,
    output wire [H*4-1:0] m_wr_unit_mask,
    output wire [H*4-1:0] m_wr_rest_mask,
    output wire [H-1:0] m_xw_mask,
    output wire [H-1:0] m_fu_mask,
    output wire [3*H-1:0] m_route_mask,
    output wire [H*4-1:0] m_full_local_mask,
    output wire [H*4-1:0] m_full_other_mask,
    output wire [H*4-1:0] m_full_unit_mask,
    output wire [H*4-1:0] m_full_rest_mask,
    output wire [H-1:0] m_full_xw_mask,
    output wire [H-1:0] m_full_fu_mask,
    output wire [15:0] m_ahead_mask,
    output wire m_ahead_use,
    output wire [2:0] m_ahead_shift,
    output wire [3:0] m_rd_next
);

  // Offsets are small sums that always stay inside the horizon.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  function [4:0] operand_field;
    input en;
    input routed;
    input [1:0] bank;
    input [2:0] early;
    begin
      if (!en) operand_field = {2'd0, `BV_OPD_NONE};
      else if (routed) operand_field = {2'd0, `BV_OPD_CROSS};
      else if (early == 3'd3) operand_field = {bank, `BV_OPD_HOLD3};
      else operand_field = {bank, `BV_OPD_DIRECT + early};
    end
  endfunction

  // PATTERN REGISTERS
  reg [7:0] rd_en_reg;
  reg [8*5-1:0] rd_off_reg;
  reg [8*2-1:0] rd_bank_reg;
  reg [8*6-1:0] rd_addr_reg;
  reg [7:0] rd_local_reg;
  reg [2:0] route_en_reg;
  reg [3*5-1:0] route_off_reg;
  reg [3*2-1:0] route_bank_reg;
  reg [3:0] wr_en_reg;
  reg [4*5-1:0] wr_off_reg;
  reg [4*2-1:0] wr_bank_reg;
  reg [4*4-1:0] wr_src_reg;
  reg [3:0] wr_old_en_reg;
  reg [4*2-1:0] wr_old_bank_reg;
  reg [3:0] wr_wake_reg;
  reg unit_write_reg;
  reg post_reg;
  reg divide_reg;
  reg [4:0] start_reg;
  reg [4:0] rd_last_reg;
  reg [4:0] wr_last_reg;
  reg last_reg;
  reg [`BV_LFU_MASKED:0] fu_field_reg;
  reg [9*15-1:0] operands_reg;
  reg [8:0] forms_ok_reg;
  reg [14:0] route_param_reg;
  reg [23:0] post_info_reg;
  reg [H*4-1:0] rd_local_mask_reg;
  reg [H*4-1:0] rd_other_mask_reg;
  reg [H*4-1:0] wr_unit_mask_reg;
  reg [H*4-1:0] wr_rest_mask_reg;
  reg [H-1:0] xw_mask_reg;
  reg [H-1:0] fu_mask_reg;
  reg [3*H-1:0] route_mask_reg;
  reg [2:0] local_all_reg;
  reg [5:0] local_bank_reg;
  reg [1:0] ahead_shift_reg;
  reg [1:0] ahead_spread_reg;
  reg [2:0] ahead_en_reg;
  reg [5:0] ahead_early_reg;
  reg [15:0] ahead_mask_reg;

  always @(posedge clk) begin
    if (s_load) begin
      rd_en_reg         <= s_next_rd_en;
      rd_off_reg        <= s_next_rd_off;
      rd_bank_reg       <= s_next_rd_bank;
      rd_addr_reg       <= s_next_rd_addr;
      rd_local_reg      <= s_next_rd_local;
      route_en_reg      <= s_next_route_en;
      route_off_reg     <= s_next_route_off;
      route_bank_reg    <= s_next_route_bank;
      wr_en_reg         <= s_next_wr_en;
      wr_off_reg        <= s_next_wr_off;
      wr_bank_reg       <= s_next_wr_bank;
      wr_src_reg        <= s_next_wr_src;
      wr_old_en_reg     <= s_next_wr_old_en;
      wr_old_bank_reg   <= s_next_wr_old_bank;
      wr_wake_reg       <= s_next_wr_wake;
      unit_write_reg    <= s_next_unit_write;
      post_reg          <= s_next_post;
      divide_reg        <= s_next_divide;
      start_reg         <= s_next_start;
      rd_last_reg       <= s_next_rd_last;
      wr_last_reg       <= s_next_wr_last;
      last_reg          <= s_next_last;
      fu_field_reg      <= s_next_fu_field;
      operands_reg      <= s_next_operands;
      forms_ok_reg      <= s_next_forms_ok;
      route_param_reg   <= s_next_route_param;
      post_info_reg     <= s_next_post_info;
      rd_local_mask_reg <= s_next_rd_local_mask;
      rd_other_mask_reg <= s_next_rd_other_mask;
      wr_unit_mask_reg  <= s_next_wr_unit_mask;
      wr_rest_mask_reg  <= s_next_wr_rest_mask;
      xw_mask_reg       <= s_next_xw_mask;
      fu_mask_reg       <= s_next_fu_mask;
      route_mask_reg    <= s_next_route_mask;
      local_all_reg     <= s_next_local_all;
      local_bank_reg    <= s_next_local_bank;
      ahead_shift_reg   <= s_next_ahead_shift;
      ahead_spread_reg  <= s_next_ahead_spread;
      ahead_en_reg      <= s_next_ahead_en;
      ahead_early_reg   <= s_next_ahead_early;
      ahead_mask_reg    <= s_next_ahead_mask;
    end
  end

  // STAGED PATTERN
  // The collector holds an operand read ahead for three cycles at most. Once a waiting group-op
  // can no longer start in time, it reads every operand after placement again. Whether the reads
  // ahead are still used is decided a cycle early, so placement sees it from a register.
  reg use_ahead;
  reg [2:0] shift_pick;
  // copies for the form tests and for the slot masks, each with a share of the loads
  reg use_test;
  reg [2:0] shift_test;
  wire [2:0] ahead_hold = {1'b0, ahead_spread_reg} + 3'd1 + {1'b0, s_age};
  wire use_next = s_load ? s_next_ahead_use :
                           use_ahead & ({1'b0, ahead_spread_reg} + {1'b0, s_age} + 3'd2 <= 3'd3);
  wire [1:0] shift_next = s_load ? s_next_ahead_shift : ahead_shift_reg;

  always @(posedge clk) begin
    use_ahead  <= use_next;
    shift_pick <= use_next ? (3'd1 << shift_next) : 3'b001;
    use_test   <= use_next;
    shift_test <= use_next ? (3'd1 << shift_next) : 3'b001;
  end

  wire [1:0] shift = {shift_pick[2], shift_pick[1]};
  wire [2:0] held = local_all_reg & ~ahead_en_reg;
  wire [4:0] staged_start = start_reg - {3'd0, shift};
  integer sr;

  always @(*) begin
    m_rd_en = rd_en_reg;
    m_rd_off = rd_off_reg;
    m_rd_local = rd_local_reg;
    for (sr = 0; sr < 8; sr = sr + 1) m_rd_off[sr*5+:5] = rd_off_reg[sr*5+:5] - {3'd0, shift};
    if (use_ahead) begin
      for (sr = 0; sr < 3; sr = sr + 1) begin
        m_rd_en[sr] = ahead_en_reg[sr];
        m_rd_local[sr] = ahead_en_reg[sr];
        m_rd_off[sr*5+:5] = {3'd0, ahead_spread_reg} + 5'd1 - {3'd0, ahead_early_reg[sr*2+:2]};
      end
    end
    for (sr = 0; sr < 4; sr = sr + 1) m_wr_off[sr*5+:5] = wr_off_reg[sr*5+:5] - {3'd0, shift};
  end

  assign m_rd_bank = rd_bank_reg;
  assign m_rd_addr = rd_addr_reg;
  assign m_route_en = route_en_reg;
  assign m_route_off = route_off_reg;
  assign m_route_bank = route_bank_reg;
  assign m_wr_en = wr_en_reg;
  assign m_wr_bank = wr_bank_reg;
  assign m_wr_src = wr_src_reg;
  assign m_wr_old_en = wr_old_en_reg;
  assign m_wr_old_bank = wr_old_bank_reg;
  assign m_wr_wake = wr_wake_reg;
  assign m_unit_write = unit_write_reg;
  assign m_divide = divide_reg;
  assign m_start = staged_start;
  assign m_rd_last = rd_last_reg - {3'd0, shift};
  assign m_wr_last = wr_last_reg - {3'd0, shift};
  assign m_last = last_reg;
  assign m_fu_field = fu_field_reg;
  assign m_route_param = route_param_reg;
  assign m_post_info = post_info_reg;

  assign m_full_local_mask = rd_local_mask_reg;
  assign m_full_other_mask = rd_other_mask_reg;
  assign m_full_unit_mask = wr_unit_mask_reg;
  assign m_full_rest_mask = wr_rest_mask_reg;
  assign m_full_xw_mask = xw_mask_reg;
  assign m_full_fu_mask = fu_mask_reg;
  assign m_ahead_mask = ahead_mask_reg;
  assign m_ahead_use = use_test;
  assign m_ahead_shift = shift_test;

  // SHIFTED MASKS
  // The masks that placement lays down are held already shifted by the reads ahead, so the
  // choice of the shift stays off the placement path. A loaded group-op takes its masks shifted
  // three ways, selected by the granted reads ahead; a waiting one shifts its own.
  reg [1:0] hold_shift;
  reg [3:0] load_pick;  // shift of the picked reads ahead, one-hot, before they are granted
  reg [H*4-1:0] local_view_reg;
  reg [H*4-1:0] other_view_reg;
  reg [H*4-1:0] unit_view_reg;
  reg [H*4-1:0] rest_view_reg;
  reg [H-1:0] xw_view_reg;
  reg [H-1:0] fu_view_reg;
  integer lv;

  always @(*) begin
    hold_shift = (use_ahead & ({1'b0, ahead_spread_reg} + {1'b0, s_age} + 3'd2 <= 3'd3)) ?
                 ahead_shift_reg : 2'd0;
    load_pick = 4'd0;
    for (lv = 0; lv < 8; lv = lv + 1) begin
      load_pick = load_pick | ({4{s_variant_pick[lv] & s_variant_use[lv]}} &
                               (4'd1 << s_variant_shift[lv*2+:2]));
    end
    if (load_pick == 4'd0) load_pick = 4'd1;
  end

  always @(posedge clk) begin
    if (s_load) begin
      local_view_reg <= s_next_ahead_use ? {{H * 4 - 16{1'b0}}, s_next_ahead_mask} : s_next_rd_local_mask;
      other_view_reg <= ~s_ahead_take ? s_next_rd_other_mask :
          ({H * 4{load_pick[0]}} & s_next_rd_other_mask) |
          ({H * 4{load_pick[1]}} & (s_next_rd_other_mask >> 4)) |
          ({H * 4{load_pick[2]}} & (s_next_rd_other_mask >> 8)) |
          ({H * 4{load_pick[3]}} & (s_next_rd_other_mask >> 12));
      unit_view_reg <= ~s_ahead_take ? s_next_wr_unit_mask :
          ({H * 4{load_pick[0]}} & s_next_wr_unit_mask) |
          ({H * 4{load_pick[1]}} & (s_next_wr_unit_mask >> 4)) |
          ({H * 4{load_pick[2]}} & (s_next_wr_unit_mask >> 8)) |
          ({H * 4{load_pick[3]}} & (s_next_wr_unit_mask >> 12));
      rest_view_reg <= ~s_ahead_take ? s_next_wr_rest_mask :
          ({H * 4{load_pick[0]}} & s_next_wr_rest_mask) |
          ({H * 4{load_pick[1]}} & (s_next_wr_rest_mask >> 4)) |
          ({H * 4{load_pick[2]}} & (s_next_wr_rest_mask >> 8)) |
          ({H * 4{load_pick[3]}} & (s_next_wr_rest_mask >> 12));
      xw_view_reg <= ~s_ahead_take ? s_next_xw_mask :
          ({H{load_pick[0]}} & s_next_xw_mask) |
          ({H{load_pick[1]}} & (s_next_xw_mask >> 1)) |
          ({H{load_pick[2]}} & (s_next_xw_mask >> 2)) |
          ({H{load_pick[3]}} & (s_next_xw_mask >> 3));
      fu_view_reg <= ~s_ahead_take ? s_next_fu_mask :
          ({H{load_pick[0]}} & s_next_fu_mask) |
          ({H{load_pick[1]}} & (s_next_fu_mask >> 1)) |
          ({H{load_pick[2]}} & (s_next_fu_mask >> 2)) |
          ({H{load_pick[3]}} & (s_next_fu_mask >> 3));
    end else begin
      local_view_reg <= use_next ? {{H * 4 - 16{1'b0}}, ahead_mask_reg} : rd_local_mask_reg;
      other_view_reg <= rd_other_mask_reg >> (hold_shift * 4);
      unit_view_reg  <= wr_unit_mask_reg >> (hold_shift * 4);
      rest_view_reg  <= wr_rest_mask_reg >> (hold_shift * 4);
      xw_view_reg    <= xw_mask_reg >> hold_shift;
      fu_view_reg    <= fu_mask_reg >> hold_shift;
    end
  end

  assign m_rd_local_mask = local_view_reg;
  assign m_rd_other_mask = other_view_reg;
  assign m_wr_unit_mask = unit_view_reg;
  assign m_wr_rest_mask = rest_view_reg;
  assign m_xw_mask = xw_view_reg;
  assign m_fu_mask = fu_view_reg;
  assign m_route_mask = route_mask_reg;

  // A local read at offset 3 or less can move to the next cycle in some form.
  assign m_rd_next = m_rd_local_mask[7:4] | m_rd_local_mask[11:8] | m_rd_local_mask[15:12] |
                     m_rd_other_mask[7:4];

  // Forms of a group-op with reads ahead: a held operand was read in the cycle after the
  // handshake, staged_start - 1 + age cycles ahead of its start. Results through the lane-cross
  // stage keep the order of their starts, so such a start must come after the latest start of
  // its class.
  wire [2:0] held_early = staged_start[2:0] - 3'd1 + {1'b0, s_age};

  // A start at start_reg + k for k = -2 to 2, against the latest start of the class. The sums
  // are held from the handshake, so placement only compares.
  reg [4:0] start_sum_reg[0:4];
  reg [4:0] start_early;
  integer sc;

  always @(posedge clk) begin
    for (sc = 0; sc < 5; sc = sc + 1) begin
      if (s_load) start_sum_reg[sc] <= s_next_start + sc[4:0] - 5'd2;
    end
  end

  always @(*) begin
    for (sc = 0; sc < 5; sc = sc + 1) start_early[sc] = start_sum_reg[sc] <= s_last_start;
  end
  reg [3*3-1:0] staged_early;
  reg [1:0] staged_d;
  reg [1:0] staged_r;
  reg staged_ok;
  integer sf;
  integer sk;

  always @(*) begin
    m_forms_ok = 9'd0;
    m_operands = operands_reg;
    staged_early = 9'd0;
    staged_d = 2'd0;
    staged_r = 2'd0;
    staged_ok = 1'b0;
    for (sf = 0; sf < 9; sf = sf + 1) begin
      staged_d = (sf >= 6) ? 2'd2 : (sf >= 3) ? 2'd1 : 2'd0;
      staged_r = (sf % 3 == 2) ? 2'd2 : (sf % 3 == 1) ? 2'd1 : 2'd0;
      for (sk = 0; sk < 3; sk = sk + 1) begin
        if (held[sk]) staged_early[sk*3+:3] = held_early + {1'b0, staged_d};
        else staged_early[sk*3+:3] = {1'b0, ahead_early_reg[sk*2+:2]} + {1'b0, staged_r};
      end
      if (use_ahead) begin
        staged_ok = (ahead_hold + {1'b0, staged_d} <= 3'd3) &
                    ~((|ahead_en_reg) & (staged_r != 2'd0) &
                      (({1'b0, ahead_spread_reg} + {1'b0, staged_r} > 3'd3) |
                       (staged_d < staged_r)));
        m_operands[sf*15+:15] = {
          operand_field(local_all_reg[2], 1'b0, local_bank_reg[5:4], staged_early[8:6]),
          operand_field(local_all_reg[1], 1'b0, local_bank_reg[3:2], staged_early[5:3]),
          operand_field(local_all_reg[0], 1'b0, local_bank_reg[1:0], staged_early[2:0])
        };
      end else begin
        staged_ok = forms_ok_reg[sf];
      end
      m_forms_ok[sf] = staged_ok & ~(post_reg & |(shift_pick & {start_early[staged_d],
                                                                start_early[staged_d+1],
                                                                start_early[staged_d+2]}));
    end
  end

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
