// Placement test of the staged group-ops of the three lane classes, and the slots of the taken forms.
`include "bv_defs.vh"

module bv_seq_place #(
    parameter H = `BV_SEQ_HORIZON
) (
    input wire clk,
    input wire [`BV_LANE_CLASSES-1:0] s_load,  // the stage takes the group-op below
    input wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] s_next_gop,
    input wire [`BV_LANE_CLASSES*8-1:0] s_next_ahead,
    input wire [`BV_LANE_CLASSES-1:0] s_ahead_chained,
    input wire [`BV_LANE_CLASSES-1:0] s_ahead_take,
    input wire [`BV_LANE_CLASSES*2-1:0] s_age,
    input wire [`BV_LANE_CLASSES*5-1:0] s_last_start,
    input wire [`BV_LANE_CLASSES-1:0] s_valid,
    input wire [`BV_LANE_CLASSES-1:0] s_killed,
    input wire [`BV_LANE_CLASSES*6-1:0] s_pd,
    input wire [`BV_LANE_CLASSES*5-1:0] s_rob,
    input wire [H*4-1:0] s_rd_blocked,
    input wire [H*4-1:0] s_wr_blocked,
    input wire [`BV_LANE_CLASSES*H-1:0] s_xw_busy,
    input wire [`BV_LANE_CLASSES*H-1:0] s_fu_busy,
    input wire [9*H-1:0] s_route_busy,
    input wire [1:0] s_divider_busy,
    input wire [`BV_LANE_CLASSES-1:0] s_track_room,
    output wire [`BV_LANE_CLASSES-1:0] m_accept,
    output reg [`BV_LANE_CLASSES*4-1:0] m_form,
    output wire [`BV_LANE_CLASSES*4-1:0] m_delay,
    output wire [`BV_LANE_CLASSES*3-1:0] m_delay_pick,  // the delay one-hot
    output wire [`BV_LANE_CLASSES*2-1:0] m_late,
    output wire [`BV_LANE_CLASSES*5-1:0] m_start,
    output wire [`BV_LANE_CLASSES*H*4-1:0] m_rd_en,
    output wire [`BV_LANE_CLASSES*H*24-1:0] m_rd_addr,
    output wire [`BV_LANE_CLASSES*H*4-1:0] m_wr_en,
    output wire [`BV_LANE_CLASSES*H*24-1:0] m_wr_addr,
    output wire [`BV_LANE_CLASSES*H*4-1:0] m_wr_wake,
    output wire [`BV_LANE_CLASSES*H*20-1:0] m_wr_rob,
    output wire [`BV_LANE_CLASSES*H-1:0] m_fu,
    output wire [`BV_LANE_CLASSES*H-1:0] m_xw,
    output wire [`BV_LANE_CLASSES*3*H-1:0] m_route_en,
    output wire [`BV_LANE_CLASSES*3*H*2-1:0] m_route_bank,
    output wire [`BV_LANE_CLASSES*4-1:0] m_pattern_wr_en,
    output wire [`BV_LANE_CLASSES*20-1:0] m_pattern_wr_off,
    output wire [`BV_LANE_CLASSES*8-1:0] m_pattern_wr_bank,
    output wire [`BV_LANE_CLASSES*16-1:0] m_pattern_wr_src,
    output wire [`BV_LANE_CLASSES*4-1:0] m_pattern_wr_old_en,
    output wire [`BV_LANE_CLASSES*8-1:0] m_pattern_wr_old_bank,
    output wire [`BV_LANE_CLASSES-1:0] m_pattern_unit_write,
    output wire [`BV_LANE_CLASSES-1:0] m_pattern_divide,
    output wire [`BV_LANE_CLASSES*5-1:0] m_pattern_start,
    output wire [`BV_LANE_CLASSES*5-1:0] m_pattern_rd_last,
    output wire [`BV_LANE_CLASSES*5-1:0] m_pattern_wr_last,
    output wire [`BV_LANE_CLASSES-1:0] m_pattern_last,
    output wire [`BV_LANE_CLASSES*(`BV_LFU_MASKED+1)-1:0] m_pattern_fu_field,
    output wire [`BV_LANE_CLASSES*9*15-1:0] m_pattern_operands,
    output wire [`BV_LANE_CLASSES*15-1:0] m_pattern_route_param,
    output wire [`BV_LANE_CLASSES*24-1:0] m_pattern_post_info,
    output wire [`BV_LANE_CLASSES*4-1:0] m_pattern_rd_next
);

  // Offsets and bank numbers are summed in integer width and cut to their fields.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam NCLS = `BV_LANE_CLASSES;
  genvar c;

  // PATTERNS
  // Each class works out the pattern of its next group-op at the handshake and holds it.
  wire [NCLS*8-1:0] pattern_rd_en;
  wire [NCLS*40-1:0] pattern_rd_off;
  wire [NCLS*16-1:0] pattern_rd_bank;
  wire [NCLS*48-1:0] pattern_rd_addr;
  wire [NCLS*8-1:0] pattern_rd_local;
  wire [NCLS*3-1:0] pattern_route_en;
  wire [NCLS*15-1:0] pattern_route_off;
  wire [NCLS*6-1:0] pattern_route_bank;
  wire [NCLS*H*4-1:0] pattern_rd_local_mask;
  wire [NCLS*H*4-1:0] pattern_rd_other_mask;
  wire [NCLS*H*4-1:0] pattern_wr_unit_mask;
  wire [NCLS*H*4-1:0] pattern_wr_rest_mask;
  wire [NCLS*H-1:0] pattern_xw_mask;
  wire [NCLS*H-1:0] pattern_fu_mask;
  wire [NCLS*3*H-1:0] pattern_route_mask;
  wire [NCLS*H*4-1:0] pattern_full_local_mask;
  wire [NCLS*H*4-1:0] pattern_full_other_mask;
  wire [NCLS*H*4-1:0] pattern_full_unit_mask;
  wire [NCLS*H*4-1:0] pattern_full_rest_mask;
  wire [NCLS*H-1:0] pattern_full_xw_mask;
  wire [NCLS*H-1:0] pattern_full_fu_mask;
  wire [NCLS*16-1:0] pattern_ahead_mask;
  wire [NCLS-1:0] pattern_ahead_use;
  wire [NCLS*3-1:0] pattern_ahead_shift;
  wire [NCLS*4-1:0] pattern_wr_en;
  wire [NCLS*20-1:0] pattern_wr_off;
  wire [NCLS*8-1:0] pattern_wr_bank;
  wire [NCLS*4-1:0] pattern_wr_wake;
  wire [NCLS-1:0] pattern_unit_write;
  wire [NCLS-1:0] pattern_divide;
  wire [NCLS*5-1:0] pattern_start;
  wire [NCLS-1:0] pattern_last;
  wire [NCLS*9-1:0] pattern_forms_ok;
  wire [NCLS*16-1:0] pattern_wr_src;
  wire [NCLS*4-1:0] pattern_wr_old_en;
  wire [NCLS*8-1:0] pattern_wr_old_bank;
  wire [NCLS*5-1:0] pattern_rd_last;
  wire [NCLS*5-1:0] pattern_wr_last;
  wire [NCLS*(`BV_LFU_MASKED+1)-1:0] pattern_fu_field;
  wire [NCLS*9*15-1:0] pattern_operands;
  wire [NCLS*15-1:0] pattern_route_param;
  wire [NCLS*24-1:0] pattern_post_info;
  wire [NCLS*4-1:0] pattern_rd_next;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_pattern
      bv_seq_pattern #(
          .CLS(c)
      ) u_pattern (
          .clk              (clk),
          .s_load           (s_load[c]),
          .s_gop            (s_next_gop[c*`BV_GOP_W+:`BV_GOP_W]),
          .s_ahead          (s_next_ahead[c*8+:8]),
          .s_ahead_chained  (s_ahead_chained[c]),
          .s_ahead_take     (s_ahead_take[c]),
          .s_age            (s_age[c*2+:2]),
          .s_last_start     (s_last_start[c*5+:5]),
          .m_rd_en          (pattern_rd_en[c*8+:8]),
          .m_rd_off         (pattern_rd_off[c*40+:40]),
          .m_rd_bank        (pattern_rd_bank[c*16+:16]),
          .m_rd_addr        (pattern_rd_addr[c*48+:48]),
          .m_route_en       (pattern_route_en[c*3+:3]),
          .m_route_off      (pattern_route_off[c*15+:15]),
          .m_route_bank     (pattern_route_bank[c*6+:6]),
          .m_wr_en          (pattern_wr_en[c*4+:4]),
          .m_wr_off         (pattern_wr_off[c*20+:20]),
          .m_wr_bank        (pattern_wr_bank[c*8+:8]),
          .m_wr_src         (pattern_wr_src[c*16+:16]),
          .m_wr_old_en      (pattern_wr_old_en[c*4+:4]),
          .m_wr_old_bank    (pattern_wr_old_bank[c*8+:8]),
          .m_wr_wake        (pattern_wr_wake[c*4+:4]),
          .m_unit_write     (pattern_unit_write[c]),
          .m_divide         (pattern_divide[c]),
          .m_start          (pattern_start[c*5+:5]),
          .m_rd_last        (pattern_rd_last[c*5+:5]),
          .m_wr_last        (pattern_wr_last[c*5+:5]),
          .m_last           (pattern_last[c]),
          .m_fu_field       (pattern_fu_field[c*(`BV_LFU_MASKED+1)+:(`BV_LFU_MASKED+1)]),
          .m_operands       (pattern_operands[c*135+:135]),
          .m_forms_ok       (pattern_forms_ok[c*9+:9]),
          .m_rd_local       (pattern_rd_local[c*8+:8]),
          .m_route_param    (pattern_route_param[c*15+:15]),
          .m_post_info      (pattern_post_info[c*24+:24]),
          .m_rd_local_mask  (pattern_rd_local_mask[c*H*4+:H*4]),
          .m_rd_other_mask  (pattern_rd_other_mask[c*H*4+:H*4]),
          .m_wr_unit_mask   (pattern_wr_unit_mask[c*H*4+:H*4]),
          .m_wr_rest_mask   (pattern_wr_rest_mask[c*H*4+:H*4]),
          .m_xw_mask        (pattern_xw_mask[c*H+:H]),
          .m_fu_mask        (pattern_fu_mask[c*H+:H]),
          .m_route_mask     (pattern_route_mask[c*3*H+:3*H]),
          .m_full_local_mask(pattern_full_local_mask[c*H*4+:H*4]),
          .m_full_other_mask(pattern_full_other_mask[c*H*4+:H*4]),
          .m_full_unit_mask (pattern_full_unit_mask[c*H*4+:H*4]),
          .m_full_rest_mask (pattern_full_rest_mask[c*H*4+:H*4]),
          .m_full_xw_mask   (pattern_full_xw_mask[c*H+:H]),
          .m_full_fu_mask   (pattern_full_fu_mask[c*H+:H]),
          .m_ahead_mask     (pattern_ahead_mask[c*16+:16]),
          .m_ahead_use      (pattern_ahead_use[c]),
          .m_ahead_shift    (pattern_ahead_shift[c*3+:3]),
          .m_rd_next        (pattern_rd_next[c*4+:4])
      );
    end
  endgenerate

  assign m_pattern_wr_en = pattern_wr_en;
  assign m_pattern_wr_off = pattern_wr_off;
  assign m_pattern_wr_bank = pattern_wr_bank;
  assign m_pattern_wr_src = pattern_wr_src;
  assign m_pattern_wr_old_en = pattern_wr_old_en;
  assign m_pattern_wr_old_bank = pattern_wr_old_bank;
  assign m_pattern_unit_write = pattern_unit_write;
  assign m_pattern_divide = pattern_divide;
  assign m_pattern_start = pattern_start;
  assign m_pattern_rd_last = pattern_rd_last;
  assign m_pattern_wr_last = pattern_wr_last;
  assign m_pattern_last = pattern_last;
  assign m_pattern_fu_field = pattern_fu_field;
  assign m_pattern_operands = pattern_operands;
  assign m_pattern_route_param = pattern_route_param;
  assign m_pattern_post_info = pattern_post_info;
  assign m_pattern_rd_next = pattern_rd_next;

  // FORM TESTS
  // Each class tests its staged pattern against the registered reservations and against the
  // patterns of the classes ahead of it, in 27 forms: started now or up to two cycles later, with
  // the lane-local reads as patterned or up to two cycles earlier, and the unit write at its
  // latency or one or two cycles late. Every form is a fixed shift of the staged slot masks.
  // Alternative a = form * 3 + late.
  localparam FORMS = 9;
  localparam ALTS = FORMS * 3;
  reg [NCLS*ALTS-1:0] fit;
  reg [NCLS*ALTS-1:0] clear;
  reg [NCLS*FORMS-1:0] own_fail;
  reg [ALTS-1:0] first_pick;
  reg class_free;
  integer pc;
  integer pa;
  integer pf;
  integer pch;
  integer form_delay;
  integer form_shift;

  // The multiply class starts the integer divider and the FP class the FP divider.
  function [1:0] divider_of_class;
    input integer cls;
    begin
      divider_of_class = (cls == 1) ? 2'b01 : (cls == 2) ? 2'b10 : 2'b00;
    end
  endfunction

  // Form of an alternative.
  function [3:0] form_of;
    input integer alt;
    begin
      case (alt / 3)
        0: form_of = 4'd0;
        1: form_of = 4'd1;
        2: form_of = 4'd2;
        3: form_of = 4'd3;
        4: form_of = 4'd4;
        5: form_of = 4'd5;
        6: form_of = 4'd6;
        7: form_of = 4'd7;
        default: form_of = 4'd8;
      endcase
    end
  endfunction

  // Lowest set bit of the alternatives, as a one-hot vector.
  function [ALTS-1:0] first_of;
    input [ALTS-1:0] bits;
    integer i;
    reg [ALTS-1:0] below;
    begin
      below = {bits[ALTS-2:0], 1'b0};
      for (i = 1; i < ALTS; i = i * 2) below = below | (below << i);
      first_of = bits & ~below;
    end
  endfunction

  // CLASHES BETWEEN CLASSES
  // Every form of a class is compared with every form of each class ahead of it from the staged
  // masks alone, so the earlier classes' fitting forms only select these bits late in the cycle.
  // A write form is the unit write shifted by its delay and lateness beside the rest shifted by
  // its delay, and each pair of parts is compared once. Pair 0 is integer and multiply, pair 1
  // integer and FP, pair 2 multiply and FP.
  localparam PAIRS = 3;
  localparam US = 5;  // unit write shifts, delay plus lateness
  localparam RS = 3;  // shifts of the other writes
  reg [PAIRS*FORMS*FORMS-1:0] rd_clash;
  reg [PAIRS*ALTS*ALTS-1:0] wr_clash;
  reg [H*4-1:0] ahead_rd;
  reg [H*4-1:0] behind_rd;
  reg [PAIRS*US*US-1:0] unit_unit;
  reg [PAIRS*US*RS-1:0] unit_rest;
  reg [PAIRS*RS*US-1:0] rest_unit;
  reg [PAIRS*RS*RS-1:0] rest_rest;
  integer xq;
  integer xa;
  integer xb;
  integer xf;
  integer xg;
  integer xs;
  integer xt;

  always @(*) begin
    ahead_rd  = {H * 4{1'b0}};
    behind_rd = {H * 4{1'b0}};
    for (xq = 0; xq < PAIRS; xq = xq + 1) begin
      xa = (xq == 2) ? 1 : 0;
      xb = (xq == 0) ? 1 : 2;
      for (xf = 0; xf < FORMS; xf = xf + 1) begin
        ahead_rd = ((pattern_rd_local_mask[xa*H*4+:H*4] << ((xf / 3) * 4)) >> ((xf % 3) * 4)) |
                   (pattern_rd_other_mask[xa*H*4+:H*4] << ((xf / 3) * 4));
        for (xg = 0; xg < FORMS; xg = xg + 1) begin
          behind_rd = ((pattern_rd_local_mask[xb*H*4+:H*4] << ((xg / 3) * 4)) >> ((xg % 3) * 4)) |
                      (pattern_rd_other_mask[xb*H*4+:H*4] << ((xg / 3) * 4));
          rd_clash[(xq*FORMS+xf)*FORMS+xg] = |(ahead_rd & behind_rd);
        end
      end
      for (xs = 0; xs < US; xs = xs + 1) begin
        for (xt = 0; xt < US; xt = xt + 1) begin
          unit_unit[(xq*US+xs)*US+xt] = |((pattern_wr_unit_mask[xa*H*4+:H*4] << (xs * 4)) &
                                          (pattern_wr_unit_mask[xb*H*4+:H*4] << (xt * 4)));
        end
        for (xt = 0; xt < RS; xt = xt + 1) begin
          unit_rest[(xq*US+xs)*RS+xt] = |((pattern_wr_unit_mask[xa*H*4+:H*4] << (xs * 4)) &
                                          (pattern_wr_rest_mask[xb*H*4+:H*4] << (xt * 4)));
          rest_unit[(xq*RS+xt)*US+xs] = |((pattern_wr_rest_mask[xa*H*4+:H*4] << (xt * 4)) &
                                          (pattern_wr_unit_mask[xb*H*4+:H*4] << (xs * 4)));
        end
      end
      for (xs = 0; xs < RS; xs = xs + 1) begin
        for (xt = 0; xt < RS; xt = xt + 1) begin
          rest_rest[(xq*RS+xs)*RS+xt] = |((pattern_wr_rest_mask[xa*H*4+:H*4] << (xs * 4)) &
                                          (pattern_wr_rest_mask[xb*H*4+:H*4] << (xt * 4)));
        end
      end
      // alternative a = form * 3 + late, with delay form / 3
      for (xf = 0; xf < ALTS; xf = xf + 1) begin
        for (xg = 0; xg < ALTS; xg = xg + 1) begin
          wr_clash[(xq*ALTS+xf)*ALTS+xg] =
              unit_unit[(xq*US+xf/9+xf%3)*US+xg/9+xg%3] |
              unit_rest[(xq*US+xf/9+xf%3)*RS+xg/9] |
              rest_unit[(xq*RS+xf/9)*US+xg/9+xg%3] |
              rest_rest[(xq*RS+xf/9)*RS+xg/9];
        end
      end
    end
  end

  // Each test of the registered masks against the reservations is made once for every shift
  // k = -2 to 4 of the reservations, from registers alone. A form then picks its tests by its
  // delay, its read shift and the shift of the reads ahead, so no mask is selected on this path.
  // The tests and the clear bits share one block, because a block is not woken by
  // an array that another block writes.
  reg [4:0] local_hit[0:NCLS-1];
  reg [4:0] ahead_hit[0:NCLS-1];
  reg [4:0] other_hit[0:NCLS-1];
  reg [4:0] rest_hit[0:NCLS-1];
  reg [4:0] xw_hit[0:NCLS-1];
  reg [4:0] fu_hit[0:NCLS-1];
  reg [6:0] unit_hit[0:NCLS-1];
  reg [2:0] route_hit[0:NCLS-1];
  reg [H*4-1:0] rd_view;
  reg [H*4-1:0] wr_view;
  reg [H-1:0] xw_view;
  reg [H-1:0] fu_view;
  reg local_fail;
  reg shifted_fail;
  reg write_fail;
  integer pk;
  integer ps;

  always @(*) begin
    rd_view = {H * 4{1'b0}};
    wr_view = {H * 4{1'b0}};
    xw_view = {H{1'b0}};
    fu_view = {H{1'b0}};
    for (pc = 0; pc < NCLS; pc = pc + 1) begin
      for (pk = -2; pk <= 4; pk = pk + 1) begin
        rd_view = (pk >= 0) ? (s_rd_blocked >> (pk * 4)) : (s_rd_blocked << (-pk * 4));
        wr_view = (pk >= 0) ? (s_wr_blocked >> (pk * 4)) : (s_wr_blocked << (-pk * 4));
        xw_view = (pk >= 0) ? (s_xw_busy[pc*H+:H] >> pk) : (s_xw_busy[pc*H+:H] << -pk);
        fu_view = (pk >= 0) ? (s_fu_busy[pc*H+:H] >> pk) : (s_fu_busy[pc*H+:H] << -pk);
        unit_hit[pc][pk+2] = |(pattern_full_unit_mask[pc*H*4+:H*4] & wr_view);
        if (pk <= 2) begin
          local_hit[pc][pk+2] = |(pattern_full_local_mask[pc*H*4+:H*4] & rd_view);
          ahead_hit[pc][pk+2] = |(pattern_ahead_mask[pc*16+:16] & rd_view[15:0]);
          other_hit[pc][pk+2] = |(pattern_full_other_mask[pc*H*4+:H*4] & rd_view);
          rest_hit[pc][pk+2] = |(pattern_full_rest_mask[pc*H*4+:H*4] & wr_view);
          xw_hit[pc][pk+2] = |(pattern_full_xw_mask[pc*H+:H] & xw_view);
          fu_hit[pc][pk+2] = |(pattern_full_fu_mask[pc*H+:H] & fu_view);
        end
        if (pk >= 0 && pk <= 2) begin
          route_hit[pc][pk] = 1'b0;
          for (pch = 0; pch < 3; pch = pch + 1) begin
            route_hit[pc][pk] = route_hit[pc][pk] |
                (|(pattern_route_mask[(pc*3+pch)*H+:H] & (s_route_busy[(pc*3+pch)*H+:H] >> pk)));
          end
        end
      end
    end

    local_fail   = 1'b0;
    shifted_fail = 1'b0;
    write_fail   = 1'b0;
    class_free   = 1'b0;
    for (pc = 0; pc < NCLS; pc = pc + 1) begin
      class_free = s_valid[pc] & ~(pattern_divide[pc] & |(s_divider_busy & divider_of_class(pc)))
          & ~(pattern_last[pc] & ~s_track_room[pc]);
      for (pf = 0; pf < FORMS; pf = pf + 1) begin
        form_delay = pf / 3;
        form_shift = pf % 3;
        local_fail = pattern_ahead_use[pc] ? ahead_hit[pc][form_delay-form_shift+2] :
                                       local_hit[pc][form_delay-form_shift+2];
        shifted_fail = 1'b0;
        for (ps = 0; ps < 3; ps = ps + 1) begin
          shifted_fail = shifted_fail | (pattern_ahead_shift[pc*3+ps] &
              (other_hit[pc][form_delay-ps+2] | xw_hit[pc][form_delay-ps+2] |
               fu_hit[pc][form_delay-ps+2]));
        end
        own_fail[pc*FORMS+pf] = local_fail | shifted_fail | route_hit[pc][form_delay] |
                                ~pattern_forms_ok[pc*FORMS+pf];
        for (pa = 0; pa < 3; pa = pa + 1) begin
          write_fail = 1'b0;
          for (ps = 0; ps < 3; ps = ps + 1) begin
            write_fail = write_fail | (pattern_ahead_shift[pc*3+ps] &
                (unit_hit[pc][form_delay-ps+pa+2] | rest_hit[pc][form_delay-ps+2]));
          end
          fit[pc*ALTS+pf*3+pa] = class_free & ~own_fail[pc*FORMS+pf] & ~write_fail &
                                 ((pa == 0) | pattern_unit_write[pc]);
        end
      end
    end

    // The first class takes its first fitting form, so the others test against that form alone.
    // The FP class is also tested against every form of the multiply class that fits.
    first_pick = first_of(fit[0+:ALTS]);
    for (pc = 1; pc < NCLS; pc = pc + 1) begin
      for (pf = 0; pf < FORMS; pf = pf + 1) begin
        for (pa = 0; pa < 3; pa = pa + 1) begin
          clear[pc*ALTS+pf*3+pa] = fit[pc*ALTS+pf*3+pa];
          for (pk = 0; pk < ALTS; pk = pk + 1) begin
            clear[pc*ALTS+pf*3+pa] = clear[pc*ALTS+pf*3+pa] & ~(first_pick[pk] &
                (rd_clash[((pc-1)*FORMS+pk/3)*FORMS+pf] |
                 wr_clash[((pc-1)*ALTS+pk)*ALTS+pf*3+pa]));
            if (pc == 2) begin
              clear[pc*ALTS+pf*3+pa] = clear[pc*ALTS+pf*3+pa] & ~(fit[ALTS+pk] &
                  (rd_clash[(2*FORMS+pk/3)*FORMS+pf] | wr_clash[(2*ALTS+pk)*ALTS+pf*3+pa]));
            end
          end
        end
      end
    end
    clear[0+:ALTS] = fit[0+:ALTS];
  end

  // TAKEN FORM
  // The first alternative that is clear is taken: the earliest start, then the latest reads,
  // then the earliest write. The choice is kept one-hot by delay, read shift and write lateness,
  // and a class without a choice lays down no slot. A group-op killed in the stage is dropped
  // here, after the tests, which may still have kept a later class off its slots for this cycle.
  // Its start is still reported, so the start slot is found before the kill is known.
  reg [NCLS*ALTS-1:0] taken;
  reg [NCLS*3-1:0] delay_pick;
  reg [NCLS*3-1:0] shift_pick;
  reg [NCLS*3-1:0] late_pick;
  reg [NCLS*3-1:0] live_pick;  // delay of a group-op that is not killed
  reg [3:0] form_code;
  integer kc;
  integer ka;

  always @(*) begin
    form_code = 4'd0;
    for (kc = 0; kc < NCLS; kc = kc + 1) begin
      taken[kc*ALTS+:ALTS] = first_of(clear[kc*ALTS+:ALTS]);
      delay_pick[kc*3+:3] = 3'd0;
      shift_pick[kc*3+:3] = 3'd0;
      late_pick[kc*3+:3] = 3'd0;
      form_code = 4'd0;
      for (ka = 0; ka < ALTS; ka = ka + 1) begin
        delay_pick[kc*3+ka/9] = delay_pick[kc*3+ka/9] | taken[kc*ALTS+ka];
        shift_pick[kc*3+(ka/3)%3] = shift_pick[kc*3+(ka/3)%3] | taken[kc*ALTS+ka];
        late_pick[kc*3+ka%3] = late_pick[kc*3+ka%3] | taken[kc*ALTS+ka];
        form_code = form_code | ({4{taken[kc*ALTS+ka]}} & form_of(ka));
      end
      m_form[kc*4+:4] = form_code;
      live_pick[kc*3+:3] = delay_pick[kc*3+:3] & {3{~s_killed[kc]}};
    end
  end

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_accept
      assign m_accept[c] = (|clear[c*ALTS+:ALTS]) & ~s_killed[c];
      assign m_delay[c*4+:4] = {3'd0, delay_pick[c*3+1]} | {2'd0, delay_pick[c*3+2], 1'b0};
      assign m_delay_pick[c*3+:3] = delay_pick[c*3+:3];
      assign m_late[c*2+:2] = {late_pick[c*3+2], late_pick[c*3+1]};
      assign m_start[c*5+:5] = ({5{delay_pick[c*3]}} & pattern_start[c*5+:5]) |
                               ({5{delay_pick[c*3+1]}} & (pattern_start[c*5+:5] + 5'd1)) |
                               ({5{delay_pick[c*3+2]}} & (pattern_start[c*5+:5] + 5'd2));
    end
  endgenerate

  // TAKEN SLOTS
  // The pattern of each class is laid out at its base offsets, and the taken form shifts it. The
  // sources of one entry never overlap, so every payload is an OR of its sources.
  reg [H*4*6-1:0] base_rd_local_addr[0:NCLS-1];
  reg [H*4*6-1:0] base_rd_other_addr[0:NCLS-1];
  reg [H*4-1:0] base_wr_wake[0:NCLS-1][0:2];
  reg [H*4-1:0] base_wr_en[0:NCLS-1][0:2];
  reg [3*H*2-1:0] base_route_bank[0:NCLS-1];
  reg [H*4-1:0] late_wr_en[0:NCLS-1];
  reg [H*4-1:0] late_wr_wake[0:NCLS-1];
  reg [H*4-1:0] delay_rd_en[0:NCLS-1];
  reg [H*4*6-1:0] delay_rd_addr[0:NCLS-1];
  reg [H*4-1:0] take_rd_en[0:NCLS-1];
  reg [H*4*6-1:0] take_rd_addr[0:NCLS-1];
  reg [H*4-1:0] take_wr_en[0:NCLS-1];
  reg [H*4*6-1:0] take_wr_addr[0:NCLS-1];
  reg [H*4-1:0] take_wr_wake[0:NCLS-1];
  reg [H*4*5-1:0] take_wr_rob[0:NCLS-1];
  reg [H-1:0] take_fu[0:NCLS-1];
  reg [H-1:0] take_xw[0:NCLS-1];
  reg [3*H-1:0] take_route_en[0:NCLS-1];
  reg [3*H*2-1:0] take_route_bank[0:NCLS-1];
  reg hit;
  integer tc;
  integer tr;
  integer tl;
  integer te;
  integer tk;
  integer write_offset;

  // Entries of each source are decoded in parallel from the staged lists. Arrays are written
  // and read in one block, so no block waits on another's array.
  always @(*) begin
    hit = 1'b0;
    write_offset = 0;
    for (tc = 0; tc < NCLS; tc = tc + 1) begin
      base_rd_local_addr[tc] = {H * 4 * 6{1'b0}};
      base_rd_other_addr[tc] = {H * 4 * 6{1'b0}};
      base_route_bank[tc] = {3 * H * 2{1'b0}};
      for (te = 0; te < H * 4; te = te + 1) begin
        for (tr = 0; tr < 8; tr = tr + 1) begin
          hit = pattern_rd_en[tc*8+tr] && pattern_rd_off[(tc*8+tr)*5+:5] == te / 4 &&
                pattern_rd_bank[(tc*8+tr)*2+:2] == te % 4;
          if (pattern_rd_local[tc*8+tr]) begin
            base_rd_local_addr[tc][te*6+:6] = base_rd_local_addr[tc][te*6+:6] |
                                               ({6{hit}} & pattern_rd_addr[(tc*8+tr)*6+:6]);
          end else begin
            base_rd_other_addr[tc][te*6+:6] = base_rd_other_addr[tc][te*6+:6] |
                                               ({6{hit}} & pattern_rd_addr[(tc*8+tr)*6+:6]);
          end
        end
      end
      for (tr = 0; tr < 3; tr = tr + 1) begin
        for (te = 0; te < H; te = te + 1) begin
          hit = pattern_route_en[tc*3+tr] && pattern_route_off[(tc*3+tr)*5+:5] == te;
          base_route_bank[tc][(tr*H+te)*2+:2] = {2{hit}} & pattern_route_bank[(tc*3+tr)*2+:2];
        end
      end
      for (tl = 0; tl < 3; tl = tl + 1) begin
        base_wr_en[tc][tl]   = {H * 4{1'b0}};
        base_wr_wake[tc][tl] = {H * 4{1'b0}};
        for (te = 0; te < H * 4; te = te + 1) begin
          for (tr = 0; tr < 4; tr = tr + 1) begin
            write_offset = pattern_wr_off[(tc*4+tr)*5+:5] + ((tr == 0 && pattern_unit_write[tc]) ? tl : 0);
            hit = pattern_wr_en[tc*4+tr] && write_offset == te / 4 && pattern_wr_bank[(tc*4+tr)*2+:2] == te % 4;
            base_wr_en[tc][tl][te] = base_wr_en[tc][tl][te] | hit;
            base_wr_wake[tc][tl][te] = base_wr_wake[tc][tl][te] | (hit & pattern_wr_wake[tc*4+tr]);
          end
        end
      end
    end

    // The late choice and the delay of the lane-local reads are applied first, then the delay of
    // the rest and the read shift, each as a one-hot selection of fixed shifts.
    for (tc = 0; tc < NCLS; tc = tc + 1) begin
      late_wr_en[tc] = {H * 4{1'b0}};
      late_wr_wake[tc] = {H * 4{1'b0}};
      delay_rd_en[tc] = {H * 4{1'b0}};
      delay_rd_addr[tc] = {H * 4 * 6{1'b0}};
      for (tk = 0; tk < 3; tk = tk + 1) begin
        late_wr_en[tc] = late_wr_en[tc] | ({H * 4{late_pick[tc*3+tk]}} & base_wr_en[tc][tk]);
        late_wr_wake[tc] = late_wr_wake[tc] | ({H * 4{late_pick[tc*3+tk]}} & base_wr_wake[tc][tk]);
        delay_rd_en[tc] = delay_rd_en[tc] |
                          ({H * 4{live_pick[tc*3+tk]}} &
                           (pattern_rd_local_mask[tc*H*4+:H*4] << (tk * 4)));
        delay_rd_addr[tc] = delay_rd_addr[tc] |
                            ({H * 4 * 6{live_pick[tc*3+tk]}} & (base_rd_local_addr[tc] << (tk * 24)));
      end

      take_rd_en[tc] = {H * 4{1'b0}};
      take_rd_addr[tc] = {H * 4 * 6{1'b0}};
      take_wr_en[tc] = {H * 4{1'b0}};
      take_wr_wake[tc] = {H * 4{1'b0}};
      take_xw[tc] = {H{1'b0}};
      take_fu[tc] = {H{1'b0}};
      take_route_en[tc] = {3 * H{1'b0}};
      take_route_bank[tc] = {3 * H * 2{1'b0}};
      for (tk = 0; tk < 3; tk = tk + 1) begin
        take_rd_en[tc] = take_rd_en[tc] |
                         ({H * 4{shift_pick[tc*3+tk]}} & (delay_rd_en[tc] >> (tk * 4))) |
                         ({H * 4{live_pick[tc*3+tk]}} &
                          (pattern_rd_other_mask[tc*H*4+:H*4] << (tk * 4)));
        take_rd_addr[tc] = take_rd_addr[tc] |
                           ({H * 4 * 6{shift_pick[tc*3+tk]}} & (delay_rd_addr[tc] >> (tk * 24))) |
                           ({H * 4 * 6{live_pick[tc*3+tk]}} & (base_rd_other_addr[tc] << (tk * 24)));
        take_wr_en[tc] = take_wr_en[tc] | ({H * 4{live_pick[tc*3+tk]}} & (late_wr_en[tc] << (tk * 4)));
        take_wr_wake[tc] = take_wr_wake[tc] |
                           ({H * 4{live_pick[tc*3+tk]}} & (late_wr_wake[tc] << (tk * 4)));
        take_xw[tc] = take_xw[tc] | ({H{live_pick[tc*3+tk]}} & (pattern_xw_mask[tc*H+:H] << tk));
        take_fu[tc] = take_fu[tc] | ({H{live_pick[tc*3+tk]}} & (pattern_fu_mask[tc*H+:H] << tk));
        for (tr = 0; tr < 3; tr = tr + 1) begin
          take_route_en[tc][tr*H+:H] = take_route_en[tc][tr*H+:H] |
              ({H{live_pick[tc*3+tk]}} & (pattern_route_mask[(tc*3+tr)*H+:H] << tk));
          take_route_bank[tc][tr*H*2+:H*2] = take_route_bank[tc][tr*H*2+:H*2] |
              ({H * 2{live_pick[tc*3+tk]}} & (base_route_bank[tc][tr*H*2+:H*2] << (tk * 2)));
        end
      end
      for (te = 0; te < H * 4; te = te + 1) begin
        take_wr_addr[tc][te*6+:6] = {6{take_wr_en[tc][te]}} & s_pd[tc*6+:6];
        take_wr_rob[tc][te*5+:5]  = {5{take_wr_en[tc][te]}} & s_rob[tc*5+:5];
      end
    end
  end

  // OUTPUTS
  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_out
      assign m_rd_en[c*H*4+:H*4] = take_rd_en[c];
      assign m_rd_addr[c*H*24+:H*24] = take_rd_addr[c];
      assign m_wr_en[c*H*4+:H*4] = take_wr_en[c];
      assign m_wr_addr[c*H*24+:H*24] = take_wr_addr[c];
      assign m_wr_wake[c*H*4+:H*4] = take_wr_wake[c];
      assign m_wr_rob[c*H*20+:H*20] = take_wr_rob[c];
      assign m_fu[c*H+:H] = take_fu[c];
      assign m_xw[c*H+:H] = take_xw[c];
      assign m_route_en[c*3*H+:3*H] = take_route_en[c];
      assign m_route_bank[c*3*H*2+:3*H*2] = take_route_bank[c];
    end
  endgenerate

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
