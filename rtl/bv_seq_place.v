// Placement test of the staged group-ops of the three lane classes, and the slots of the taken forms.
`include "bv_defs.vh"

module bv_seq_place #(
    parameter H = `BV_SEQ_HORIZON
) (
    input wire [`BV_LANE_CLASSES-1:0] s_valid,
    input wire [`BV_LANE_CLASSES-1:0] s_killed,
    input wire [`BV_LANE_CLASSES*6-1:0] s_pd,
    input wire [`BV_LANE_CLASSES*5-1:0] s_rob,
    input wire [`BV_LANE_CLASSES*8-1:0] s_rd_en,
    input wire [`BV_LANE_CLASSES*40-1:0] s_rd_off,
    input wire [`BV_LANE_CLASSES*16-1:0] s_rd_bank,
    input wire [`BV_LANE_CLASSES*48-1:0] s_rd_addr,
    input wire [`BV_LANE_CLASSES*8-1:0] s_rd_local,
    input wire [`BV_LANE_CLASSES*3-1:0] s_route_en,
    input wire [`BV_LANE_CLASSES*15-1:0] s_route_off,
    input wire [`BV_LANE_CLASSES*6-1:0] s_route_bank,
    input wire [`BV_LANE_CLASSES*H*4-1:0] s_rd_local_mask,
    input wire [`BV_LANE_CLASSES*H*4-1:0] s_rd_other_mask,
    input wire [`BV_LANE_CLASSES*H*4-1:0] s_wr_unit_mask,
    input wire [`BV_LANE_CLASSES*H*4-1:0] s_wr_rest_mask,
    input wire [`BV_LANE_CLASSES*H-1:0] s_xw_mask,
    input wire [`BV_LANE_CLASSES*H-1:0] s_fu_mask,
    input wire [`BV_LANE_CLASSES*3*H-1:0] s_route_mask,
    input wire [`BV_LANE_CLASSES*4-1:0] s_wr_en,
    input wire [`BV_LANE_CLASSES*20-1:0] s_wr_off,
    input wire [`BV_LANE_CLASSES*8-1:0] s_wr_bank,
    input wire [`BV_LANE_CLASSES*16-1:0] s_wr_src,
    input wire [`BV_LANE_CLASSES*4-1:0] s_wr_old_en,
    input wire [`BV_LANE_CLASSES*8-1:0] s_wr_old_bank,
    input wire [`BV_LANE_CLASSES*4-1:0] s_wr_wake,
    input wire [`BV_LANE_CLASSES-1:0] s_unit_write,
    input wire [`BV_LANE_CLASSES-1:0] s_divide,
    input wire [`BV_LANE_CLASSES*5-1:0] s_start,
    input wire [`BV_LANE_CLASSES-1:0] s_last,
    input wire [`BV_LANE_CLASSES*9-1:0] s_forms_ok,
    input wire [H*4-1:0] s_rd_blocked,
    input wire [H*4-1:0] s_wr_blocked,
    input wire [`BV_LANE_CLASSES*H-1:0] s_xw_busy,
    input wire [`BV_LANE_CLASSES*H-1:0] s_fu_busy,
    input wire [9*H-1:0] s_route_busy,
    input wire [1:0] s_divider_busy,
    input wire [`BV_LANE_CLASSES-1:0] s_track_room,
    output wire [`BV_LANE_CLASSES-1:0] m_accept,
    output wire [`BV_LANE_CLASSES*4-1:0] m_form,
    output wire [`BV_LANE_CLASSES*4-1:0] m_delay,
    output wire [`BV_LANE_CLASSES*2-1:0] m_late,
    output wire [`BV_LANE_CLASSES*5-1:0] m_start,
    output wire [`BV_LANE_CLASSES*H*4-1:0] m_rd_en,
    output wire [`BV_LANE_CLASSES*H*24-1:0] m_rd_addr,
    output wire [`BV_LANE_CLASSES*H*4-1:0] m_wr_en,
    output wire [`BV_LANE_CLASSES*H*24-1:0] m_wr_addr,
    output wire [`BV_LANE_CLASSES*H*16-1:0] m_wr_src,
    output wire [`BV_LANE_CLASSES*H*4-1:0] m_wr_old_en,
    output wire [`BV_LANE_CLASSES*H*8-1:0] m_wr_old_bank,
    output wire [`BV_LANE_CLASSES*H*4-1:0] m_wr_wake,
    output wire [`BV_LANE_CLASSES*H*8-1:0] m_wr_age,
    output wire [`BV_LANE_CLASSES*H*20-1:0] m_wr_rob,
    output wire [`BV_LANE_CLASSES*H-1:0] m_fu,
    output wire [`BV_LANE_CLASSES*H-1:0] m_xw,
    output wire [`BV_LANE_CLASSES*3*H-1:0] m_route_en,
    output wire [`BV_LANE_CLASSES*3*H*2-1:0] m_route_bank
);

  // Offsets and bank numbers are summed in integer width and cut to their fields.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam NCLS = `BV_LANE_CLASSES;
  genvar c;

  // FORM TESTS
  // Each class tests its staged pattern against the registered reservations and against the
  // patterns of the classes ahead of it, in 27 forms: started now or up to two cycles later, with
  // the lane-local reads as patterned or up to two cycles earlier, and the unit write at its
  // latency or one or two cycles late. Every form is a fixed shift of the staged slot masks.
  localparam FORMS = 9;
  localparam ALTS = FORMS * 3;
  reg [NCLS*ALTS-1:0] fit;
  reg [NCLS*ALTS-1:0] clear;
  reg [H*4-1:0] rd_union[0:NCLS-1];
  reg [H*4-1:0] wr_union[0:NCLS-1];
  reg [NCLS-1:0] fit_any;
  reg [NCLS*FORMS-1:0] own_fail;
  reg [H*4-1:0] rd_alt;
  reg [H*4-1:0] wr_alt;
  reg [H-1:0] xw_alt;
  reg route_fail;
  reg first_taken;
  integer pc;
  integer pa;
  integer pf;
  integer ph;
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

  always @(*) begin
    rd_alt = {H * 4{1'b0}};
    wr_alt = {H * 4{1'b0}};
    xw_alt = {H{1'b0}};
    route_fail = 1'b0;
    first_taken = 1'b0;
    for (pc = 0; pc < NCLS; pc = pc + 1) begin
      rd_union[pc] = {H * 4{1'b0}};
      wr_union[pc] = {H * 4{1'b0}};
      for (pf = 0; pf < FORMS; pf = pf + 1) begin
        form_delay = pf / 3;
        form_shift = pf % 3;
        rd_alt = ((s_rd_local_mask[pc*H*4+:H*4] << (form_delay * 4)) >> (form_shift * 4)) |
                 (s_rd_other_mask[pc*H*4+:H*4] << (form_delay * 4));
        xw_alt = s_xw_mask[pc*H+:H] << form_delay;
        route_fail = 1'b0;
        for (pch = 0; pch < 3; pch = pch + 1) begin
          if (|(s_route_mask[(pc*3+pch)*H+:H] & (s_route_busy[(pc*3+pch)*H+:H] >> form_delay)))
            route_fail = 1'b1;
        end
        own_fail[pc*FORMS+pf] = (|(rd_alt & s_rd_blocked)) | route_fail |
                                (|(xw_alt & s_xw_busy[pc*H+:H])) |
                                (|(s_fu_mask[pc*H+:H] & (s_fu_busy[pc*H+:H] >> form_delay))) |
                                ~s_forms_ok[pc*FORMS+pf];
        for (pa = 0; pa < 3; pa = pa + 1) begin
          wr_alt = (s_wr_unit_mask[pc*H*4+:H*4] << ((form_delay + pa) * 4)) |
                   (s_wr_rest_mask[pc*H*4+:H*4] << (form_delay * 4));
          fit[pc*ALTS+pf*3+pa] = s_valid[pc] & ~own_fail[pc*FORMS+pf] &
                                 ~(s_divide[pc] & |(s_divider_busy & divider_of_class(pc))) &
                                 ~(s_last[pc] & ~s_track_room[pc]) &
                                 ~(|(wr_alt & s_wr_blocked)) & ((pa == 0) | s_unit_write[pc]);
          if (fit[pc*ALTS+pf*3+pa]) begin
            rd_union[pc] = rd_union[pc] | rd_alt;
            wr_union[pc] = wr_union[pc] | wr_alt;
          end
        end
      end
      fit_any[pc] = |fit[pc*ALTS+:ALTS];
    end

    // The first class takes its first fitting form, so the others test against that form alone.
    // Later classes are tested against every form that fits.
    for (pf = 0; pf < FORMS; pf = pf + 1) begin
      for (pa = 0; pa < 3; pa = pa + 1) begin
        if (!first_taken && fit[pf*3+pa]) begin
          first_taken = 1'b1;
          form_delay = pf / 3;
          form_shift = pf % 3;
          rd_union[0] = ((s_rd_local_mask[0+:H*4] << (form_delay * 4)) >> (form_shift * 4)) |
                        (s_rd_other_mask[0+:H*4] << (form_delay * 4));
          wr_union[0] = (s_wr_unit_mask[0+:H*4] << ((form_delay + pa) * 4)) |
                        (s_wr_rest_mask[0+:H*4] << (form_delay * 4));
        end
      end
    end

    for (pc = 0; pc < NCLS; pc = pc + 1) begin
      for (pf = 0; pf < FORMS; pf = pf + 1) begin
        form_delay = pf / 3;
        form_shift = pf % 3;
        rd_alt = ((s_rd_local_mask[pc*H*4+:H*4] << (form_delay * 4)) >> (form_shift * 4)) |
                 (s_rd_other_mask[pc*H*4+:H*4] << (form_delay * 4));
        for (pa = 0; pa < 3; pa = pa + 1) begin
          wr_alt = (s_wr_unit_mask[pc*H*4+:H*4] << ((form_delay + pa) * 4)) |
                   (s_wr_rest_mask[pc*H*4+:H*4] << (form_delay * 4));
          clear[pc*ALTS+pf*3+pa] = fit[pc*ALTS+pf*3+pa];
          for (ph = 0; ph < pc; ph = ph + 1) begin
            if (fit_any[ph] && ((|(rd_alt & rd_union[ph])) || (|(wr_alt & wr_union[ph])))) begin
              clear[pc*ALTS+pf*3+pa] = 1'b0;
            end
          end
        end
      end
    end
  end

  wire [NCLS*2-1:0] delay_extra;
  wire [NCLS*2-1:0] shift_taken;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_accept
      wire [ ALTS-1:0] ok = clear[c*ALTS+:ALTS];
      // The last form and the latest write are taken when no earlier one fits.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [FORMS-1:0] form_ok;
      genvar f;
      for (f = 0; f < FORMS; f = f + 1) begin : g_form
        assign form_ok[f] = |ok[f*3+:3];
      end
      reg [3:0] form;
      integer f_pick;
      always @(*) begin
        form = 4'd8;
        for (f_pick = FORMS - 1; f_pick >= 0; f_pick = f_pick - 1) begin
          if (form_ok[f_pick]) form = f_pick[3:0];
        end
      end
      wire [2:0] write_ok = ok[form*3+:3];
      /* verilator lint_on UNUSEDSIGNAL */
      // A group-op killed in the stage is dropped here, after the tests, which may still have
      // kept a later class off its slots for this cycle.
      assign m_accept[c] = (|ok) & ~s_killed[c];
      assign m_form[c*4+:4] = form;
      assign delay_extra[c*2+:2] = (form >= 4'd6) ? 2'd2 : (form >= 4'd3) ? 2'd1 : 2'd0;
      assign shift_taken[c*2+:2] = (form == 4'd2 || form == 4'd5 || form == 4'd8) ? 2'd2 :
                                   (form == 4'd1 || form == 4'd4 || form == 4'd7) ? 2'd1 : 2'd0;
      assign m_delay[c*4+:4] = {2'd0, delay_extra[c*2+:2]};
      assign m_late[c*2+:2] = write_ok[0] ? 2'd0 : write_ok[1] ? 2'd1 : 2'd2;
      assign m_start[c*5+:5] = s_start[c*5+:5] + {1'b0, m_delay[c*4+:4]};
    end
  endgenerate

  // TAKEN FORM
  // The pattern of each class is laid out at its base offsets, and the taken form shifts it. The
  // sources of one entry never overlap, so every payload is an OR of its sources.
  reg [H*4*6-1:0] base_rd_local_addr[0:NCLS-1];
  reg [H*4*6-1:0] base_rd_other_addr[0:NCLS-1];
  reg [H*4*4-1:0] base_wr_src[0:NCLS-1][0:2];
  reg [H*4-1:0] base_wr_old_en[0:NCLS-1][0:2];
  reg [H*4*2-1:0] base_wr_old_bank[0:NCLS-1][0:2];
  reg [H*4-1:0] base_wr_wake[0:NCLS-1][0:2];
  reg [H*4*2-1:0] base_wr_age[0:NCLS-1][0:2];
  reg [3*H-1:0] base_route_en[0:NCLS-1];
  reg [3*H*2-1:0] base_route_bank[0:NCLS-1];
  reg [H*4-1:0] take_rd_en[0:NCLS-1];
  reg [H*4*6-1:0] take_rd_addr[0:NCLS-1];
  reg [H*4-1:0] take_wr_en[0:NCLS-1];
  reg [H*4*6-1:0] take_wr_addr[0:NCLS-1];
  reg [H*4*4-1:0] take_wr_src[0:NCLS-1];
  reg [H*4-1:0] take_wr_old_en[0:NCLS-1];
  reg [H*4*2-1:0] take_wr_old_bank[0:NCLS-1];
  reg [H*4-1:0] take_wr_wake[0:NCLS-1];
  reg [H*4*2-1:0] take_wr_age[0:NCLS-1];
  reg [H*4*5-1:0] take_wr_rob[0:NCLS-1];
  reg [H-1:0] take_fu[0:NCLS-1];
  reg [H-1:0] take_xw[0:NCLS-1];
  reg [3*H-1:0] take_route_en[0:NCLS-1];
  reg [3*H*2-1:0] take_route_bank[0:NCLS-1];
  integer tc;
  integer tr;
  integer tl;
  integer te;
  integer base_entry;
  integer take_delay;
  integer take_shift;
  reg [1:0] take_late;
  reg [5:0] class_pd;
  reg [4:0] class_rob;

  always @(*) begin
    take_delay = 0;
    take_shift = 0;
    take_late  = 2'd0;
    class_pd   = 6'd0;
    class_rob  = 5'd0;
    for (tc = 0; tc < NCLS; tc = tc + 1) begin
      base_rd_local_addr[tc] = {H * 4 * 6{1'b0}};
      base_rd_other_addr[tc] = {H * 4 * 6{1'b0}};
      base_route_en[tc] = {3 * H{1'b0}};
      base_route_bank[tc] = {3 * H * 2{1'b0}};
      for (tr = 0; tr < 8; tr = tr + 1) begin
        base_entry = s_rd_off[(tc*8+tr)*5+:5] * 4 + s_rd_bank[(tc*8+tr)*2+:2];
        if (s_rd_en[tc*8+tr] && s_rd_local[tc*8+tr]) begin
          base_rd_local_addr[tc][base_entry*6+:6] = base_rd_local_addr[tc][base_entry*6+:6] |
                                                     s_rd_addr[(tc*8+tr)*6+:6];
        end
        if (s_rd_en[tc*8+tr] && !s_rd_local[tc*8+tr]) begin
          base_rd_other_addr[tc][base_entry*6+:6] = base_rd_other_addr[tc][base_entry*6+:6] |
                                                     s_rd_addr[(tc*8+tr)*6+:6];
        end
      end
      for (tr = 0; tr < 3; tr = tr + 1) begin
        base_entry = tr * H + s_route_off[(tc*3+tr)*5+:5];
        if (s_route_en[tc*3+tr]) begin
          base_route_en[tc][base_entry] = 1'b1;
          base_route_bank[tc][base_entry*2+:2] = s_route_bank[(tc*3+tr)*2+:2];
        end
      end
      for (tl = 0; tl < 3; tl = tl + 1) begin
        base_wr_src[tc][tl] = {H * 4 * 4{1'b0}};
        base_wr_old_en[tc][tl] = {H * 4{1'b0}};
        base_wr_old_bank[tc][tl] = {H * 4 * 2{1'b0}};
        base_wr_wake[tc][tl] = {H * 4{1'b0}};
        base_wr_age[tc][tl] = {H * 4 * 2{1'b0}};
        for (tr = 0; tr < 4; tr = tr + 1) begin
          base_entry = (s_wr_off[(tc*4+tr)*5+:5] + ((tr == 0 && s_unit_write[tc]) ? tl : 0)) * 4 +
                       s_wr_bank[(tc*4+tr)*2+:2];
          if (s_wr_en[tc*4+tr]) begin
            base_wr_src[tc][tl][base_entry*4+:4] = s_wr_src[(tc*4+tr)*4+:4];
            base_wr_old_en[tc][tl][base_entry] = s_wr_old_en[tc*4+tr];
            base_wr_old_bank[tc][tl][base_entry*2+:2] = s_wr_old_bank[(tc*4+tr)*2+:2];
            base_wr_wake[tc][tl][base_entry] = s_wr_wake[tc*4+tr];
            base_wr_age[tc][tl][base_entry*2+:2] = (tr == 0 && s_unit_write[tc]) ? tl[1:0] : 2'd0;
          end
        end
      end
    end

    for (tc = 0; tc < NCLS; tc = tc + 1) begin
      take_delay = delay_extra[tc*2+:2];
      take_shift = shift_taken[tc*2+:2];
      take_late = m_late[tc*2+:2];
      take_rd_en[tc] = ((s_rd_local_mask[tc*H*4+:H*4] << (take_delay * 4)) >> (take_shift * 4)) |
                       (s_rd_other_mask[tc*H*4+:H*4] << (take_delay * 4));
      take_rd_addr[tc] = ((base_rd_local_addr[tc] << (take_delay * 24)) >> (take_shift * 24)) |
                         (base_rd_other_addr[tc] << (take_delay * 24));
      take_xw[tc] = s_xw_mask[tc*H+:H] << take_delay;
      for (tr = 0; tr < 3; tr = tr + 1) begin
        take_route_en[tc][tr*H+:H] = base_route_en[tc][tr*H+:H] << take_delay;
        take_route_bank[tc][tr*H*2+:H*2] = base_route_bank[tc][tr*H*2+:H*2] << (take_delay * 2);
      end
      take_fu[tc] = s_fu_mask[tc*H+:H] << take_delay;
      take_wr_en[tc] = ((s_wr_unit_mask[tc*H*4+:H*4] << (take_late * 4)) |
                        s_wr_rest_mask[tc*H*4+:H*4]) << (take_delay * 4);
      take_wr_src[tc] = base_wr_src[tc][take_late] << (take_delay * 16);
      take_wr_old_en[tc] = base_wr_old_en[tc][take_late] << (take_delay * 4);
      take_wr_old_bank[tc] = base_wr_old_bank[tc][take_late] << (take_delay * 8);
      take_wr_wake[tc] = base_wr_wake[tc][take_late] << (take_delay * 4);
      take_wr_age[tc] = base_wr_age[tc][take_late] << (take_delay * 8);
      if (!m_accept[tc]) begin
        take_rd_en[tc] = {H * 4{1'b0}};
        take_rd_addr[tc] = {H * 4 * 6{1'b0}};
        take_wr_en[tc] = {H * 4{1'b0}};
        take_wr_src[tc] = {H * 4 * 4{1'b0}};
        take_wr_old_en[tc] = {H * 4{1'b0}};
        take_wr_old_bank[tc] = {H * 4 * 2{1'b0}};
        take_wr_wake[tc] = {H * 4{1'b0}};
        take_wr_age[tc] = {H * 4 * 2{1'b0}};
        take_xw[tc] = {H{1'b0}};
        take_route_en[tc] = {3 * H{1'b0}};
        take_route_bank[tc] = {3 * H * 2{1'b0}};
        take_fu[tc] = {H{1'b0}};
      end
      take_wr_addr[tc] = {H * 4 * 6{1'b0}};
      take_wr_rob[tc] = {H * 4 * 5{1'b0}};
      class_pd = s_pd[tc*6+:6];
      class_rob = s_rob[tc*5+:5];
      for (te = 0; te < H * 4; te = te + 1) begin
        take_wr_addr[tc][te*6+:6] = take_wr_en[tc][te] ? class_pd : 6'd0;
        take_wr_rob[tc][te*5+:5]  = take_wr_en[tc][te] ? class_rob : 5'd0;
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
      assign m_wr_src[c*H*16+:H*16] = take_wr_src[c];
      assign m_wr_old_en[c*H*4+:H*4] = take_wr_old_en[c];
      assign m_wr_old_bank[c*H*8+:H*8] = take_wr_old_bank[c];
      assign m_wr_wake[c*H*4+:H*4] = take_wr_wake[c];
      assign m_wr_age[c*H*8+:H*8] = take_wr_age[c];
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
