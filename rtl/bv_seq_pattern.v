// Fixed bank pattern of one group-op: read and write slots, start offset and start payload.
`include "bv_defs.vh"

module bv_seq_pattern #(
    parameter CLS = 0,
    parameter H   = `BV_SEQ_HORIZON
) (
    input wire clk,
    input wire s_load,  // the stage takes the group-op below
    input wire [`BV_GOP_W-1:0] s_gop,
    input wire [7:0] s_ahead,  // one-hot candidate set of reads ahead, in the order below
    input wire s_ahead_chained,  // the candidates are those of a group-op with a chained operand
    input wire s_ahead_take,  // the reads ahead are granted, late in the cycle
    input wire [1:0] s_age,  // cycles the staged group-op has waited
    input wire [4:0] s_last_start,  // latest start of the class, from now
    output wire [7:0] m_rd_en,
    output wire [8*5-1:0] m_rd_off,
    output wire [8*2-1:0] m_rd_bank,
    output wire [8*6-1:0] m_rd_addr,
    output wire [7:0] m_rd_local,  // reads that move with the read shift of a form
    output wire [2:0] m_route_en,
    output wire [3*5-1:0] m_route_off,
    output wire [3*2-1:0] m_route_bank,
    output wire [3:0] m_wr_en,
    output wire [4*5-1:0] m_wr_off,
    output wire [4*2-1:0] m_wr_bank,
    output wire [4*4-1:0] m_wr_src,
    output wire [3:0] m_wr_old_en,
    output wire [4*2-1:0] m_wr_old_bank,
    output wire [3:0] m_wr_wake,
    output wire m_unit_write,  // write 0 takes the result at the unit latency
    output wire m_divide,
    output wire [4:0] m_start,
    output wire [4:0] m_rd_last,
    output wire [4:0] m_wr_last,
    output wire m_last,
    output wire [`BV_LFU_MASKED:0] m_fu_field,  // start payload below the operand selects
    output wire [9*15-1:0] m_operands,  // operand selects of each start form
    output wire [8:0] m_forms_ok,
    output wire [14:0] m_route_param,
    output wire [23:0] m_post_info,
    output wire [H*4-1:0] m_rd_local_mask,
    output wire [H*4-1:0] m_rd_other_mask,
    output wire [H*4-1:0] m_wr_unit_mask,  // the write that may go one or two cycles late
    output wire [H*4-1:0] m_wr_rest_mask,
    output wire [H-1:0] m_xw_mask,
    output wire [H-1:0] m_fu_mask,
    output wire [3*H-1:0] m_route_mask,
    output wire [H*4-1:0] m_full_local_mask,  // lane-local reads with every operand read here
    output wire [H*4-1:0] m_full_other_mask,  // the masks below before the reads-ahead shift
    output wire [H*4-1:0] m_full_unit_mask,
    output wire [H*4-1:0] m_full_rest_mask,
    output wire [H-1:0] m_full_xw_mask,
    output wire [H-1:0] m_full_fu_mask,
    output wire [15:0] m_ahead_mask,  // lane-local reads beside reads ahead, offsets 0 to 3
    output wire m_ahead_use,
    output wire [2:0] m_ahead_shift,  // one-hot, 0 to 2 cycles earlier, 0 without reads ahead
    output wire [3:0] m_rd_next  // banks the group-op may read next cycle in any form
);

  // Offsets are small sums that always stay inside the horizon.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam XA = `BV_XLANE_AHEAD;
  localparam [4:0] ALIGN = 5'd4;  // bank read to all four lane words in hand
  localparam LAT = (CLS == `BV_LCLS_INT) ? `BV_LAT_ALU : (CLS == `BV_LCLS_MUL) ? `BV_LAT_MUL : `BV_LAT_FMA;
  localparam [3:0] SRC_FU = `BV_WSRC_FU + CLS;
  localparam [3:0] SRC_XWR = `BV_WSRC_XWR + CLS;

  // PATTERN OF THE NEXT GROUP-OP
  reg [7:0] next_rd_en;
  reg [8*5-1:0] next_rd_off;
  reg [8*2-1:0] next_rd_bank;
  reg [8*6-1:0] next_rd_addr;
  wire [7:0] next_rd_local;
  wire [2:0] next_route_en;
  wire [3*5-1:0] next_route_off;
  wire [3*2-1:0] next_route_bank;
  reg [3:0] next_wr_en;
  reg [4*5-1:0] next_wr_off;
  reg [4*2-1:0] next_wr_bank;
  reg [4*4-1:0] next_wr_src;
  reg [3:0] next_wr_old_en;
  reg [4*2-1:0] next_wr_old_bank;
  reg [3:0] next_wr_wake;
  wire next_unit_write;
  wire next_post;
  wire next_divide;
  wire [4:0] next_start;
  wire [4:0] next_rd_last;
  wire [4:0] next_wr_last;
  wire next_last;
  wire [`BV_LFU_MASKED:0] next_fu_field;
  reg [9*15-1:0] next_operands;
  reg [8:0] next_forms_ok;
  wire [14:0] next_route_param;
  wire [23:0] next_post_info;
  reg [H*4-1:0] next_rd_local_mask;
  reg [H*4-1:0] next_rd_other_mask;
  reg [H*4-1:0] next_wr_unit_mask;
  reg [H*4-1:0] next_wr_rest_mask;
  reg [H-1:0] next_xw_mask;
  reg [H-1:0] next_fu_mask;
  reg [3*H-1:0] next_route_mask;
  wire [2:0] next_local_all;
  wire [5:0] next_local_bank;
  reg next_ahead_use;
  reg [1:0] next_ahead_shift;
  reg [1:0] next_ahead_spread;
  reg [2:0] next_ahead_en;
  reg [5:0] next_ahead_early;
  reg [15:0] next_ahead_mask;

  // GROUP-OP FIELDS
  wire [31:0] insn = s_gop[`BV_GOP_INSN];
  wire [2:0] shape = s_gop[`BV_GOP_SHAPE];
  wire [2:0] sew = s_gop[`BV_GOP_SEW];
  wire [10:0] vl = s_gop[`BV_GOP_VL];
  wire [10:0] vstart = s_gop[`BV_GOP_VSTART];
  wire [2:0] idx = s_gop[`BV_GOP_IDX];
  wire [4:0] step = s_gop[`BV_GOP_STEP];
  wire first = s_gop[`BV_GOP_FIRST];
  wire last = s_gop[`BV_GOP_LAST];
  wire [5:0] pd_reg_field = s_gop[`BV_GOP_PD];
  wire [1:0] pd = pd_reg_field[1:0];
  wire [1:0] gd = s_gop[`BV_GOP_GD];
  wire [5:0] pold = s_gop[`BV_GOP_POLD];
  wire zold = s_gop[`BV_GOP_ZOLD];
  wire [5:0] p1 = s_gop[`BV_GOP_P1];
  wire [1:0] g1 = s_gop[`BV_GOP_G1];
  wire z1 = s_gop[`BV_GOP_Z1];
  wire [5:0] p2 = s_gop[`BV_GOP_P2];
  wire [1:0] g2 = s_gop[`BV_GOP_G2];
  wire z2 = s_gop[`BV_GOP_Z2];
  wire [5:0] pm = s_gop[`BV_GOP_PM];
  wire zm = s_gop[`BV_GOP_ZM];
  wire rd1 = s_gop[`BV_GOP_RD1];
  wire rd2 = s_gop[`BV_GOP_RD2];
  wire rdold = s_gop[`BV_GOP_RDOLD];
  wire rdm = s_gop[`BV_GOP_RDM];
  wire wr = s_gop[`BV_GOP_WR];

  wire is_widen = (shape == `BV_SHAPE_WIDEN) | (shape == `BV_SHAPE_WIDEN_W);
  wire is_narrow = (shape == `BV_SHAPE_NARROW);
  wire is_maskgen = (shape == `BV_SHAPE_MASKGEN);
  wire is_ext = (shape == `BV_SHAPE_EXT);
  wire is_post = is_narrow | is_maskgen;

  // Carry-in and merge operations take v0 as data, so no element is masked off.
  wire [2:0] funct3 = insn[`BV_FUNCT3];
  wire [5:0] funct6 = insn[`BV_FUNCT6];
  wire opi = (funct3 == `BV_OPIVV) | (funct3 == `BV_OPIVX) | (funct3 == `BV_OPIVI);
  wire mask_is_data = (opi & ((funct6 == `BV_F6_VADC) | (funct6 == `BV_F6_VMADC) |
                              (funct6 == `BV_F6_VSBC) | (funct6 == `BV_F6_VMSBC) |
                              (funct6 == `BV_F6_VMERGE))) |
                      ((funct3 == `BV_OPFVF) & (funct6 == `BV_F6_VMERGE));

  // ITERATIVE DIVIDES
  wire opm = (funct3 == `BV_OPMVV) | (funct3 == `BV_OPMVX);
  wire int_divide = opm & (funct6[5:2] == 4'b1000);
  wire fp_divide = ((funct3 == `BV_OPFVV) & (funct6 == 6'b100000)) |
                   ((funct3 == `BV_OPFVF) & ((funct6 == 6'b100000) | (funct6 == 6'b100001))) |
                   ((funct3 == `BV_OPFVV) & (funct6 == 6'b010011) & (insn[`BV_VS1] == 5'd0));
  wire divide = (CLS == `BV_LCLS_MUL) ? int_divide : (CLS == `BV_LCLS_FP) ? fp_divide : 1'b0;

  // ELEMENT GEOMETRY
  reg [1:0] ewl;
  reg [1:0] fl;
  reg [5:0] unit;

  always @(*) begin
    ewl  = sew[1:0];
    fl   = 2'd1;
    unit = {1'b0, idx, step[1:0]};
    case (shape)
      `BV_SHAPE_WIDEN, `BV_SHAPE_WIDEN_W: ewl = sew[1:0] + 2'd1;
      `BV_SHAPE_NARROW: begin
        ewl  = sew[1:0] + 2'd1;
        unit = {idx, step[2:0]};
      end
      `BV_SHAPE_MASKGEN: unit = {1'b0, step};
      `BV_SHAPE_EXT: begin
        case (insn[19:16])
          4'b0001: fl = 2'd3;
          4'b0010: fl = 2'd2;
          default: fl = 2'd1;
        endcase
      end
      default: ;
    endcase
  end

  wire [10:0] base = {5'd0, unit} << (3'd5 - {1'b0, ewl});
  wire [4:0] part = {idx, step[1:0]} & ((5'd1 << fl) - 5'd1);
  wire [2:0] q = is_ext ? part[2:0] : {2'd0, step[0]};

  reg [31:0] body;
  integer l;
  integer j;
  integer elem;

  always @(*) begin
    body = 32'd0;
    for (l = 0; l < 4; l = l + 1) begin
      for (j = 0; j < 8; j = j + 1) begin
        elem = base + (l << (3 - ewl)) + j;
        body[l*8+j] = (j < (8 >> ewl)) && (elem >= vstart) && (elem < vl);
      end
    end
  end

  // OPERANDS
  // Operand 0 is vs1, 1 is vs2, 2 the old destination and 3 the v0 word.
  wire cross1 = rd1 & (is_widen | is_narrow);
  wire cross2 = rd2 & (is_widen | is_ext) & (shape != `BV_SHAPE_WIDEN_W);
  wire [3:0] operand_en = {rdm & ~zm, rdold & ~zold & ~is_post, rd2 & ~z2, rd1 & ~z1};
  wire [3:0] operand_cross = {1'b1, 1'b0, cross2, cross1};
  wire [7:0] operand_bank = {pm[1:0] + base[9:8], pold[1:0] + gd, p2[1:0] + g2, p1[1:0] + g1};
  wire [23:0] operand_addr = {pm, pold, p2, p1};
  wire [3:0] cross_en = operand_en & operand_cross;
  wire any_cross = |cross_en;

  // Every operand of a group-op gets its own bank phase (bank minus read offset), so a stream of
  // group-ops one cycle apart never meets itself. An operand read e cycles early is held in the
  // collector. Lane-cross operands are ordered v0, vs1, vs2; lane-local ones vs1, vs2, old.
  function [1:0] free_early;
    input en_a;
    input [1:0] key_a;
    input en_b;
    input [1:0] key_b;
    input [1:0] bank;
    begin
      if (!(en_a && key_a == bank) && !(en_b && key_b == bank)) free_early = 2'd0;
      else if (!(en_a && key_a == bank + 2'd1) && !(en_b && key_b == bank + 2'd1))
        free_early = 2'd1;
      else free_early = 2'd2;
    end
  endfunction

  // largest early read of the enabled operands
  function [1:0] spread;
    input en_a;
    input [1:0] early_a;
    input en_b;
    input [1:0] early_b;
    reg [1:0] a;
    reg [1:0] b;
    begin
      a = en_a ? early_a : 2'd0;
      b = en_b ? early_b : 2'd0;
      spread = (a > b) ? a : b;
    end
  endfunction

  wire [1:0] cross_early_mask = 2'd0;
  wire [1:0] cross_early_v1 = free_early(
      cross_en[3], operand_bank[7:6], 1'b0, 2'd0, operand_bank[1:0]
  );
  wire [1:0] cross_key_v1 = operand_bank[1:0] + cross_early_v1;
  wire [1:0] cross_early_v2 = free_early(
      cross_en[3], operand_bank[7:6], cross_en[0], cross_key_v1, operand_bank[3:2]
  );
  wire [1:0] cross_spread = spread(cross_en[0], cross_early_v1, cross_en[1], cross_early_v2);

  // The pattern here reads every operand after placement. The variant for reads ahead is below.
  wire [2:0] local_en_all = operand_en[2:0] & ~operand_cross[2:0];

  wire [1:0] early_v1 = 2'd0;
  wire [1:0] early_v2 = free_early(
      local_en_all[0], operand_bank[1:0], 1'b0, 2'd0, operand_bank[3:2]
  );
  wire [1:0] key_v2 = operand_bank[3:2] + early_v2;
  wire [1:0] early_old = free_early(
      local_en_all[0], operand_bank[1:0], local_en_all[1], key_v2, operand_bank[5:4]
  );
  wire [1:0] local_spread = spread(local_en_all[1], early_v2, local_en_all[2], early_old);

  wire [4:0] start = any_cross ? (5'd2 + XA + cross_spread) : (5'd2 + local_spread);

  reg [1:0] operand_early[0:3];

  always @(*) begin
    operand_early[0] = cross1 ? cross_early_v1 : early_v1;
    operand_early[1] = cross2 ? cross_early_v2 : early_v2;
    operand_early[2] = early_old;
    operand_early[3] = cross_early_mask;
  end

  // WRITE LIST
  // Writes sit at consecutive cycles from the first; only mask results use more than one.
  wire [1:0] narrow_group = step[2:1];
  wire [1:0] mask_group = base[9:8];
  wire [8:0] mask_end = {1'b0, base[7:0]} + (9'd32 >> sew[1:0]);
  wire mask_emit = (mask_end == 9'h100) | last;
  reg [3:0] write_en;
  reg [3:0] write_wake;
  reg [7:0] write_group;
  reg [3:0] write_copy;
  reg [4:0] write_first;
  integer w;

  always @(*) begin
    write_en    = 4'd0;
    write_wake  = 4'd0;
    write_copy  = 4'd0;
    write_group = {2'd3, 2'd2, 2'd1, gd};
    write_first = start + LAT;
    if (is_narrow) begin
      write_en[0]      = 1'b1;
      write_wake[0]    = step[0];
      write_group[1:0] = narrow_group;
      write_first      = start + LAT + XA;
    end else if (is_maskgen) begin
      write_first = start + LAT + XA;
      write_group[1:0] = mask_group;
      write_en[0] = mask_emit;
      write_wake[0] = 1'b1;
      for (w = 1; w < 4; w = w + 1) begin
        write_group[w*2+:2] = mask_group + w[1:0];
        if (last && (mask_group + w) <= 3) begin
          write_en[w]   = 1'b1;
          write_wake[w] = 1'b1;
          write_copy[w] = 1'b1;
        end
      end
    end else begin
      write_en[0]   = wr & ~divide;
      write_wake[0] = 1'b1;
    end
  end

  // READ AND WRITE SLOTS
  // Reads 0 to 3 are the operands, reads 4 to 7 the old destination words of routed writes.
  integer r;
  reg [4:0] step_off;

  always @(*) begin
    step_off         = 5'd0;
    next_rd_en       = 8'd0;
    next_rd_off      = 40'd0;
    next_rd_bank     = 16'd0;
    next_rd_addr     = 48'd0;
    next_wr_en       = 4'd0;
    next_wr_off      = 20'd0;
    next_wr_bank     = 8'd0;
    next_wr_src      = 16'd0;
    next_wr_old_en   = 4'd0;
    next_wr_old_bank = 8'd0;
    next_wr_wake     = 4'd0;
    for (r = 0; r < 4; r = r + 1) begin
      next_rd_en[r] = operand_en[r];
      next_rd_off[r*5+:5] = start - 5'd1 - (operand_cross[r] ? XA : 0) - operand_early[r];
      next_rd_bank[r*2+:2] = operand_bank[r*2+:2];
      next_rd_addr[r*6+:6] = operand_addr[r*6+:6];
    end
    for (r = 0; r < 4; r = r + 1) begin
      step_off = r[4:0];
      next_wr_en[r] = write_en[r];
      next_wr_off[r*5+:5] = write_first + step_off;
      next_wr_bank[r*2+:2] = pd + write_group[r*2+:2];
      next_wr_src[r*4+:4] = write_copy[r] ? `BV_WSRC_COPY : is_post ? SRC_XWR : SRC_FU;
      next_wr_wake[r] = write_wake[r];
      if (is_post && !zold) begin
        next_wr_old_en[r] = write_en[r];
        next_wr_old_bank[r*2+:2] = pold[1:0] + write_group[r*2+:2];
        next_rd_en[4+r] = write_en[r];
        next_rd_off[(4+r)*5+:5] = write_first + step_off - 5'd1;
        next_rd_bank[(4+r)*2+:2] = pold[1:0] + write_group[r*2+:2];
        next_rd_addr[(4+r)*6+:6] = pold;
      end
    end
  end

  assign next_rd_local = {5'd0, local_en_all};

  // Routed operands reach the lanes ALIGN cycles after their bank read.
  assign next_route_en = {cross_en[1], cross_en[0], cross_en[3]};
  assign next_route_off = {
    next_rd_off[5+:5] + ALIGN, next_rd_off[0+:5] + ALIGN, next_rd_off[15+:5] + ALIGN
  };
  assign next_route_bank = {operand_bank[3:2], operand_bank[1:0], operand_bank[7:6]};

  // COMPLETION OFFSETS
  wire [2:0] write_count = write_en[0] + write_en[1] + write_en[2] + write_en[3];
  wire [4:0] post_last = write_first + {2'd0, write_count} - 5'd1;

  assign next_unit_write = write_en[0] & ~is_post;
  assign next_post = is_post;
  assign next_divide = divide;
  assign next_start = start;
  assign next_last = last;
  assign next_rd_last = (is_post && !zold && write_count != 3'd0) ? post_last - 5'd1 : start - 5'd1;
  assign next_wr_last = (write_count != 3'd0) ? post_last : start;

  // START PAYLOAD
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

  // FORMS
  // Form d*3+r starts d cycles after the pattern and reads the lane-local operands r cycles
  // earlier than the pattern, which moves their bank phases (d and r up to two).
  reg [3*3-1:0] form_early;
  reg [1:0] form_d;
  reg [1:0] form_r;
  integer form;
  integer k;

  always @(*) begin
    next_forms_ok = 9'd0;
    next_operands = 135'd0;
    form_early = 9'd0;
    form_d = 2'd0;
    form_r = 2'd0;
    for (form = 0; form < 9; form = form + 1) begin
      form_d = (form >= 6) ? 2'd2 : (form >= 3) ? 2'd1 : 2'd0;
      form_r = (form % 3 == 2) ? 2'd2 : (form % 3 == 1) ? 2'd1 : 2'd0;
      for (k = 0; k < 3; k = k + 1) form_early[k*3+:3] = {1'b0, operand_early[k]} + form_r;
      next_forms_ok[form] = ~((|local_en_all) & (form_r != 2'd0) &
                           (({1'b0, local_spread} + {1'b0, form_r} > 3'd3) |
                            ({1'b0, start} + {3'd0, form_d} <
                             6'd2 + {4'd0, local_spread} + {4'd0, form_r}))) &
                         ({1'b0, start} + {3'd0, form_d} <= 6'd9);
      next_operands[form*15+:15] = {
        operand_field(local_en_all[2], 1'b0, operand_bank[5:4], form_early[8:6]),
        operand_field(operand_en[1] | cross2, cross2, operand_bank[3:2], form_early[5:3]),
        operand_field(operand_en[0] | cross1, cross1, operand_bank[1:0], form_early[2:0])
      };
    end
  end

  // READ AHEAD VARIANT
  // Every set of reads ahead is worked out in parallel from the fields alone, so the set granted
  // late in the handshake cycle only selects one. Reads ahead leave the other operands, the
  // start, and every later slot earlier by the shift.
  reg [7:0] variant_use;
  reg [15:0] variant_shift;
  reg [15:0] variant_spread;
  reg [23:0] variant_en;
  reg [47:0] variant_early;
  reg [127:0] variant_mask;
  reg [2:0] variant_held;
  reg [2:0] rest;
  reg [1:0] rest_v2;
  reg [1:0] rest_old;
  reg [1:0] rest_spread;
  reg [1:0] rest_key;
  reg [4:0] rest_offset;
  integer v;
  integer mr;
  integer me;

  always @(*) begin
    variant_use = 8'd0;
    variant_shift = 16'd0;
    variant_spread = 16'd0;
    variant_en = 24'd0;
    variant_early = 48'd0;
    variant_mask = 128'd0;
    for (v = 0; v < 8; v = v + 1) begin
      variant_held = v[2:0] & local_en_all;
      rest = local_en_all & ~variant_held;
      rest_v2 = free_early(rest[0], operand_bank[1:0], 1'b0, 2'd0, operand_bank[3:2]);
      rest_key = operand_bank[3:2] + rest_v2;
      rest_old = free_early(rest[0], operand_bank[1:0], rest[1], rest_key, operand_bank[5:4]);
      rest_spread = spread(rest[1], rest_v2, rest[2], rest_old);
      variant_use[v] = ~any_cross & (|variant_held);
      variant_shift[v*2+:2] = local_spread - rest_spread;
      variant_spread[v*2+:2] = rest_spread;
      variant_en[v*3+:3] = rest;
      variant_early[v*6+:6] = {rest_old, rest_v2, 2'd0};
      for (k = 0; k < 3; k = k + 1) begin
        rest_offset = {3'd0, rest_spread} + 5'd1 - {3'd0, variant_early[v*6+k*2+:2]};
        for (me = 0; me < 16; me = me + 1) begin
          if (rest[k] && rest_offset == me / 4 && operand_bank[k*2+:2] == me % 4)
            variant_mask[v*16+me] = 1'b1;
        end
      end
    end
  end

  // The candidate sets are tried in this order, complemented for a group-op with no chained
  // operand.
  function [2:0] candidate;
    input integer place;
    begin
      case (place)
        0: candidate = 3'b111;
        1: candidate = 3'b011;
        2: candidate = 3'b101;
        3: candidate = 3'b110;
        4: candidate = 3'b001;
        5: candidate = 3'b010;
        6: candidate = 3'b100;
        default: candidate = 3'b000;
      endcase
    end
  endfunction

  reg [7:0] variant_pick;
  integer vp;

  always @(*) begin
    variant_pick = 8'd0;
    for (vp = 0; vp < 8; vp = vp + 1) begin
      variant_pick[candidate(vp)] = variant_pick[candidate(vp)] | (s_ahead[vp] & s_ahead_chained);
      variant_pick[~candidate(vp)] = variant_pick[~candidate(vp)] |
          (s_ahead[vp] & ~s_ahead_chained);
    end
  end

  always @(*) begin
    next_ahead_use = 1'b0;
    next_ahead_shift = 2'd0;
    next_ahead_spread = 2'd0;
    next_ahead_en = 3'd0;
    next_ahead_early = 6'd0;
    next_ahead_mask = 16'd0;
    for (v = 0; v < 8; v = v + 1) begin
      next_ahead_use = next_ahead_use | (variant_pick[v] & variant_use[v]);
      next_ahead_shift = next_ahead_shift | ({2{variant_pick[v]}} & variant_shift[v*2+:2]);
      next_ahead_spread = next_ahead_spread | ({2{variant_pick[v]}} & variant_spread[v*2+:2]);
      next_ahead_en = next_ahead_en | ({3{variant_pick[v]}} & variant_en[v*3+:3]);
      next_ahead_early = next_ahead_early | ({6{variant_pick[v]}} & variant_early[v*6+:6]);
      next_ahead_mask = next_ahead_mask | ({16{variant_pick[v]}} & variant_mask[v*16+:16]);
    end
    if (!s_ahead_take) begin
      next_ahead_use = 1'b0;
      next_ahead_shift = 2'd0;
      next_ahead_spread = variant_spread[1:0];
      next_ahead_en = variant_en[2:0];
      next_ahead_early = variant_early[5:0];
      next_ahead_mask = variant_mask[15:0];
    end
  end

  assign next_local_all  = local_en_all;
  assign next_local_bank = operand_bank[5:0];

  // SLOT MASKS
  // The pattern's slots one bit each, read and write entries as offset * 4 + bank.

  always @(*) begin
    next_rd_local_mask = {H * 4{1'b0}};
    next_rd_other_mask = {H * 4{1'b0}};
    next_wr_unit_mask = {H * 4{1'b0}};
    next_wr_rest_mask = {H * 4{1'b0}};
    next_xw_mask = {H{1'b0}};
    next_fu_mask = {H{1'b0}};
    next_route_mask = {3 * H{1'b0}};
    for (me = 0; me < H * 4; me = me + 1) begin
      for (mr = 0; mr < 8; mr = mr + 1) begin
        if (next_rd_en[mr] && next_rd_off[mr*5+:5] == me / 4 && next_rd_bank[mr*2+:2] == me % 4) begin
          if (next_rd_local[mr]) next_rd_local_mask[me] = 1'b1;
          else next_rd_other_mask[me] = 1'b1;
        end
      end
      for (mr = 0; mr < 4; mr = mr + 1) begin
        if (next_wr_en[mr] && next_wr_off[mr*5+:5] == me / 4 && next_wr_bank[mr*2+:2] == me % 4) begin
          if (mr == 0 && next_unit_write) next_wr_unit_mask[me] = 1'b1;
          else next_wr_rest_mask[me] = 1'b1;
        end
      end
    end
    for (me = 0; me < H; me = me + 1) begin
      for (mr = 0; mr < 4; mr = mr + 1) begin
        if (next_wr_en[mr] && is_post && next_wr_off[mr*5+:5] == me) next_xw_mask[me] = 1'b1;
      end
      if (start == me) next_fu_mask[me] = 1'b1;
      for (mr = 0; mr < 3; mr = mr + 1) begin
        if (next_route_en[mr] && next_route_off[mr*5+:5] == me) next_route_mask[mr*H+me] = 1'b1;
      end
    end
  end

  wire masked = rdm & ~mask_is_data;
  wire [2:0] rounding = (CLS == `BV_LCLS_FP) ? s_gop[`BV_GOP_FRM] : {1'b0, s_gop[`BV_GOP_VXRM]};

  assign next_fu_field = {
    masked, body, ewl, base, s_gop[`BV_GOP_SCALAR], rounding, sew, insn, 1'b1
  };

  assign next_route_param = {ewl, base[7:0], fl, q};
  assign next_post_info = {is_maskgen, is_narrow, sew, step, first, last, mask_emit, base};

  // HELD PATTERN
  bv_seq_pattern_hold #(
      .H(H)
  ) u_hold (
      .clk                 (clk),
      .s_load              (s_load),
      .s_age               (s_age),
      .s_last_start        (s_last_start),
      .s_ahead_take        (s_ahead_take),
      .s_variant_pick      (variant_pick),
      .s_variant_shift     (variant_shift),
      .s_variant_use       (variant_use),
      .s_next_ahead_early  (next_ahead_early),
      .s_next_ahead_en     (next_ahead_en),
      .s_next_ahead_mask   (next_ahead_mask),
      .s_next_ahead_shift  (next_ahead_shift),
      .s_next_ahead_spread (next_ahead_spread),
      .s_next_ahead_use    (next_ahead_use),
      .s_next_divide       (next_divide),
      .s_next_forms_ok     (next_forms_ok),
      .s_next_fu_field     (next_fu_field),
      .s_next_fu_mask      (next_fu_mask),
      .s_next_last         (next_last),
      .s_next_local_all    (next_local_all),
      .s_next_local_bank   (next_local_bank),
      .s_next_operands     (next_operands),
      .s_next_post         (next_post),
      .s_next_post_info    (next_post_info),
      .s_next_rd_addr      (next_rd_addr),
      .s_next_rd_bank      (next_rd_bank),
      .s_next_rd_en        (next_rd_en),
      .s_next_rd_last      (next_rd_last),
      .s_next_rd_local     (next_rd_local),
      .s_next_rd_local_mask(next_rd_local_mask),
      .s_next_rd_off       (next_rd_off),
      .s_next_rd_other_mask(next_rd_other_mask),
      .s_next_route_bank   (next_route_bank),
      .s_next_route_en     (next_route_en),
      .s_next_route_mask   (next_route_mask),
      .s_next_route_off    (next_route_off),
      .s_next_route_param  (next_route_param),
      .s_next_start        (next_start),
      .s_next_unit_write   (next_unit_write),
      .s_next_wr_bank      (next_wr_bank),
      .s_next_wr_en        (next_wr_en),
      .s_next_wr_last      (next_wr_last),
      .s_next_wr_off       (next_wr_off),
      .s_next_wr_old_bank  (next_wr_old_bank),
      .s_next_wr_old_en    (next_wr_old_en),
      .s_next_wr_rest_mask (next_wr_rest_mask),
      .s_next_wr_src       (next_wr_src),
      .s_next_wr_unit_mask (next_wr_unit_mask),
      .s_next_wr_wake      (next_wr_wake),
      .s_next_xw_mask      (next_xw_mask),
      .m_rd_en             (m_rd_en),
      .m_rd_off            (m_rd_off),
      .m_rd_bank           (m_rd_bank),
      .m_rd_addr           (m_rd_addr),
      .m_rd_local          (m_rd_local),
      .m_route_en          (m_route_en),
      .m_route_off         (m_route_off),
      .m_route_bank        (m_route_bank),
      .m_wr_en             (m_wr_en),
      .m_wr_off            (m_wr_off),
      .m_wr_bank           (m_wr_bank),
      .m_wr_src            (m_wr_src),
      .m_wr_old_en         (m_wr_old_en),
      .m_wr_old_bank       (m_wr_old_bank),
      .m_wr_wake           (m_wr_wake),
      .m_unit_write        (m_unit_write),
      .m_divide            (m_divide),
      .m_start             (m_start),
      .m_rd_last           (m_rd_last),
      .m_wr_last           (m_wr_last),
      .m_last              (m_last),
      .m_fu_field          (m_fu_field),
      .m_operands          (m_operands),
      .m_forms_ok          (m_forms_ok),
      .m_route_param       (m_route_param),
      .m_post_info         (m_post_info),
      .m_rd_local_mask     (m_rd_local_mask),
      .m_rd_other_mask     (m_rd_other_mask),
      .m_wr_unit_mask      (m_wr_unit_mask),
      .m_wr_rest_mask      (m_wr_rest_mask),
      .m_xw_mask           (m_xw_mask),
      .m_fu_mask           (m_fu_mask),
      .m_route_mask        (m_route_mask),
      .m_full_local_mask   (m_full_local_mask),
      .m_full_other_mask   (m_full_other_mask),
      .m_full_unit_mask    (m_full_unit_mask),
      .m_full_rest_mask    (m_full_rest_mask),
      .m_full_xw_mask      (m_full_xw_mask),
      .m_full_fu_mask      (m_full_fu_mask),
      .m_ahead_mask        (m_ahead_mask),
      .m_ahead_use         (m_ahead_use),
      .m_ahead_shift       (m_ahead_shift),
      .m_rd_next           (m_rd_next)
  );

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

  // LMUL and the ROB index are not needed for the pattern
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] unused_fields = {
    s_gop[`BV_GOP_LMUL], s_gop[`BV_GOP_ROB], part[4:3], pd_reg_field[5:2]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
