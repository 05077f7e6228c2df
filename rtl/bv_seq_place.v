// Places one group-op of a lane class into free bank read and write slots.
`include "bv_defs.vh"

module bv_seq_place #(
    parameter CLS = 0,
    parameter NC  = `BV_SEQ_HORIZON
) (
    input  wire                 s_valid,
    input  wire [`BV_GOP_W-1:0] s_gop,
    input  wire [     NC*4-1:0] s_rbusy,
    input  wire [     NC*4-1:0] s_wbusy,
    input  wire [       NC-1:0] s_xwbusy,
    input  wire [       NC-1:0] s_evrbusy,
    input  wire [       NC-1:0] s_evdbusy,
    input  wire [     3*NC-1:0] s_routebusy,
    input  wire [          4:0] s_lastf,
    input  wire [          4:0] s_wmax,
    input  wire [       NC-1:0] s_fubusy,
    output wire                 m_ready,
    output wire                 m_accept,
    output wire [     NC*4-1:0] m_rbusy,
    output wire [     NC*4-1:0] m_wbusy,
    output reg  [     NC*4-1:0] m_rd_set,
    output reg  [   NC*4*6-1:0] m_rd_addr,
    output reg  [     NC*4-1:0] m_wr_set,
    output reg  [   NC*4*6-1:0] m_wr_addr,
    output reg  [   NC*4*4-1:0] m_wr_src,
    output reg  [     NC*4-1:0] m_wr_old_en,
    output reg  [   NC*4*2-1:0] m_wr_old_bank,
    output reg  [     NC*4-1:0] m_wr_wake,
    output reg  [   NC*4*2-1:0] m_wr_age,
    output reg  [          4:0] m_wmax,
    output reg  [       NC-1:0] m_xw_set,
    output reg  [     3*NC-1:0] m_route_set,
    output reg  [   3*NC*2-1:0] m_route_bank,
    output reg  [       NC-1:0] m_evr_set,
    output reg  [       NC-1:0] m_evd_set,
    output reg  [          4:0] m_fu_off,
    output wire [`BV_LFU_W-1:0] m_fu_field,
    output wire [         14:0] m_route_param,
    output wire [         23:0] m_post
);

  // Slot arithmetic mixes short offsets with integer loop indices; every sum stays inside the horizon.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam XA = `BV_XLANE_AHEAD;
  localparam ALIGN = 4;  // bank read to all four lane words in hand
  localparam LAT = (CLS == `BV_LCLS_INT) ? `BV_LAT_ALU : (CLS == `BV_LCLS_MUL) ? `BV_LAT_MUL : `BV_LAT_FMA;
  localparam [3:0] SRC_FU = `BV_WSRC_FU + CLS;
  localparam [3:0] SRC_XWR = `BV_WSRC_XWR + CLS;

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
  wire [5:0] pd = s_gop[`BV_GOP_PD];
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

  // READ LIST
  // Reads 0 to 3: vs1, vs2, carried old destination, v0 word.
  wire           cross1 = rd1 & (is_widen | is_narrow);
  wire           cross2 = rd2 & (is_widen | is_ext) & (shape != `BV_SHAPE_WIDEN_W);
  wire    [ 3:0] rq_en = {rdm & ~zm, rdold & ~zold & ~is_post, rd2 & ~z2, rd1 & ~z1};
  wire    [ 3:0] rq_cross = {1'b1, 1'b0, cross2, cross1};
  wire    [ 7:0] rq_bank = {pm[1:0] + base[9:8], pold[1:0] + gd, p2[1:0] + g2, p1[1:0] + g1};
  wire    [23:0] rq_addr = {pm, pold, p2, p1};
  wire           any_cross = |(rq_en & rq_cross);
  wire    [ 4:0] xoff = any_cross ? XA : 5'd0;

  // WRITE LIST
  // Writes 0 to 3 sit at consecutive cycles from the first; only mask results use more than one.
  wire    [ 1:0] narrow_group = step[2:1];
  wire    [ 1:0] mask_group = base[9:8];
  wire    [ 8:0] mask_end = {1'b0, base[7:0]} + (9'd32 >> sew[1:0]);
  wire           mask_emit = (mask_end == 9'h100) | last;
  reg     [ 3:0] wq_en;
  reg     [ 3:0] wq_post;
  reg     [ 3:0] wq_wake;
  reg     [ 7:0] wq_group;
  reg     [ 4:0] wq_first;
  reg     [ 3:0] wq_copy;
  integer        w;

  always @(*) begin
    wq_en    = 4'd0;
    wq_post  = 4'd0;
    wq_wake  = 4'd0;
    wq_copy  = 4'd0;
    wq_group = {2'd3, 2'd2, 2'd1, gd};
    wq_first = LAT;
    if (is_narrow) begin
      wq_en[0]      = 1'b1;
      wq_post[0]    = 1'b1;
      wq_wake[0]    = step[0];
      wq_group[1:0] = narrow_group;
      wq_first      = LAT + XA;
    end else if (is_maskgen) begin
      wq_first = LAT + XA;
      wq_group[1:0] = mask_group;
      wq_en[0] = mask_emit;
      wq_post[0] = 1'b1;
      wq_wake[0] = 1'b1;
      for (w = 1; w < 4; w = w + 1) begin
        wq_group[w*2+:2] = mask_group + w[1:0];
        if (last && (mask_group + w) <= 3) begin
          wq_en[w]   = 1'b1;
          wq_post[w] = 1'b1;
          wq_wake[w] = 1'b1;
          wq_copy[w] = 1'b1;
        end
      end
    end else begin
      wq_en[0]   = wr;
      wq_wake[0] = 1'b1;
    end
  end

  wire [2:0] write_count = wq_en[0] + wq_en[1] + wq_en[2] + wq_en[3];
  wire [4:0] last_write = (write_count == 3'd0) ? 5'd0 : {2'd0, write_count} - 5'd1;

  // PLACEMENT TRIALS
  // Trial s starts the unit s cycles late, with reads up to three cycles early and the write up to two late.
  wire [3:0] trial_ok;
  wire [3:0] trial_fit;  // fits but for the unit start slot
  wire [NC*4-1:0] trial_rbusy[0:3];
  wire [7:0] trial_early[0:3];
  wire [1:0] trial_late[0:3];
  wire unit_write = wq_en[0] & ~wq_post[0];

  genvar s;
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_trial
      reg [NC*4-1:0] busy;
      reg [7:0] early;
      reg [1:0] late;
      reg ok;
      reg taken;
      integer done_at;
      integer rdone_at;
      integer k;
      integer e;
      integer off;
      integer wo;
      wire [4:0] f = 5'd2 + xoff + s;

      always @(*) begin
        busy  = s_rbusy;
        early = 8'd0;
        late  = 2'd0;
        taken = 1'b0;
        off   = 0;
        wo    = 0;
        done_at = 0;
        rdone_at = 0;
        ok    = ~is_post | (f > s_lastf);
        for (k = 3; k >= 0; k = k - 1) begin
          if (rq_en[k]) begin
            taken = 1'b0;
            for (e = 0; e < 4; e = e + 1) begin
              off = f - 1 - (rq_cross[k] ? XA : 0) - e;
              if (!taken && off >= 1 && !busy[off*4+rq_bank[k*2+:2]] &&
                  !(rq_cross[k] && s_routebusy[((k == 3) ? 0 : k + 1)*NC+off+ALIGN])) begin
                taken = 1'b1;
                busy[off*4+rq_bank[k*2+:2]] = 1'b1;
                early[k*2+:2] = e[1:0];
              end
            end
            if (!taken) ok = 1'b0;
          end
        end
        if (unit_write) begin
          taken = 1'b0;
          for (e = 0; e < 3; e = e + 1) begin
            wo = f + wq_first + e;
            if (!taken && !s_wbusy[wo*4+((pd[1:0]+gd)&2'd3)]) begin
              taken = 1'b1;
              late  = e[1:0];
            end
          end
          if (!taken) ok = 1'b0;
        end
        for (k = 0; k < 4; k = k + 1) begin
          if (wq_en[k] && wq_post[k]) begin
            wo = f + wq_first + k;
            if (s_wbusy[wo*4+((pd[1:0]+wq_group[k*2+:2])&2'd3)]) ok = 1'b0;
            if (wq_post[k] && s_xwbusy[wo]) ok = 1'b0;
            if (wq_post[k] && !zold) begin
              if (busy[(wo-1)*4+((pold[1:0]+wq_group[k*2+:2])&2'd3)]) ok = 1'b0;
              busy[(wo-1)*4+((pold[1:0]+wq_group[k*2+:2])&2'd3)] = 1'b1;
            end
          end
        end
        if (last) begin
          wo = f + wq_first + last_write + late;
          rdone_at = (is_post && write_count != 0) ? wo + 3 : ((f > s_lastf) ? f : s_lastf) + 3;
          done_at = (is_post || wo > s_wmax) ? wo + 4 : s_wmax + 4;
          if (done_at <= rdone_at) done_at = rdone_at + 1;
          if (s_evdbusy[done_at] || s_evrbusy[rdone_at]) ok = 1'b0;
        end
      end

      assign trial_ok[s]    = ok & ~s_fubusy[f];
      assign trial_fit[s]   = ok;
      assign trial_rbusy[s] = busy;
      assign trial_early[s] = early;
      assign trial_late[s]  = late;
    end
  endgenerate

  wire [1:0] pick = trial_ok[0] ? 2'd0 : trial_ok[1] ? 2'd1 : trial_ok[2] ? 2'd2 : 2'd3;
  wire [7:0] early_pick = trial_early[pick];
  wire [4:0] f_pick = 5'd2 + xoff + pick;
  wire [1:0] late_pick = trial_late[pick];

  // STREAM RETURN
  // A class that starts every cycle keeps the start offset it was pushed to, because each start fills
  // the slot the next group-op would need. When a trial two or more cycles earlier fails only on
  // that slot, the group-op is refused for a cycle so the stream can move back, at the cost of one start.
  wire [3:0] slot_only = trial_fit & ~trial_ok;
  wire [3:0] two_below = (pick == 2'd3) ? 4'b0011 : (pick == 2'd2) ? 4'b0001 : 4'b0000;
  wire stream_return = |(slot_only & two_below);

  assign m_ready  = |trial_ok & ~stream_return;
  assign m_accept = s_valid & m_ready;
  assign m_rbusy  = m_accept ? trial_rbusy[pick] : s_rbusy;
  assign m_wbusy  = s_wbusy | (m_accept ? m_wr_set : {NC * 4{1'b0}});

  // RESERVATIONS OF THE CHOSEN TRIAL
  integer r;
  integer ro;
  integer wbank;
  integer rdone_off;
  integer done_off;

  always @(*) begin
    ro            = 0;
    wbank         = 0;
    rdone_off     = 0;
    done_off      = 0;
    m_rd_set      = {NC * 4{1'b0}};
    m_rd_addr     = {NC * 4 * 6{1'b0}};
    m_wr_set      = {NC * 4{1'b0}};
    m_wr_addr     = {NC * 4 * 6{1'b0}};
    m_wr_src      = {NC * 4 * 4{1'b0}};
    m_wr_old_en   = {NC * 4{1'b0}};
    m_wr_old_bank = {NC * 4 * 2{1'b0}};
    m_wr_wake     = {NC * 4{1'b0}};
    m_wr_age      = {NC * 4 * 2{1'b0}};
    m_wmax        = 5'd0;
    m_xw_set      = {NC{1'b0}};
    m_route_set   = {3 * NC{1'b0}};
    m_route_bank  = {3 * NC * 2{1'b0}};
    m_evr_set     = {NC{1'b0}};
    m_evd_set     = {NC{1'b0}};
    m_fu_off      = f_pick;
    if (m_accept) begin
      for (r = 0; r < 4; r = r + 1) begin
        if (rq_en[r]) begin
          ro = f_pick - 1 - (rq_cross[r] ? XA : 0) - early_pick[r*2+:2];
          m_rd_set[ro*4+rq_bank[r*2+:2]] = 1'b1;
          m_rd_addr[(ro*4+rq_bank[r*2+:2])*6+:6] = rq_addr[r*6+:6];
          if (rq_cross[r]) begin
            m_route_set[((r==3)?0 : r+1)*NC+ro+ALIGN] = 1'b1;
            m_route_bank[(((r==3)?0 : r+1)*NC+ro+ALIGN)*2+:2] = rq_bank[r*2+:2];
          end
        end
      end
      for (r = 0; r < 4; r = r + 1) begin
        if (wq_en[r]) begin
          ro = f_pick + wq_first + r + (wq_post[r] ? 0 : late_pick);
          wbank = (pd[1:0] + wq_group[r*2+:2]) & 2'd3;
          m_wr_age[(ro*4+wbank)*2+:2] = wq_post[r] ? 2'd0 : late_pick;
          if (!wq_post[r]) m_wmax = ro[4:0];
          m_wr_set[ro*4+wbank] = 1'b1;
          m_wr_addr[(ro*4+wbank)*6+:6] = pd;
          m_wr_src[(ro*4+wbank)*4+:4] = wq_copy[r] ? `BV_WSRC_COPY : wq_post[r] ? SRC_XWR : SRC_FU;
          m_wr_wake[ro*4+wbank] = wq_wake[r];
          if (wq_post[r]) begin
            m_xw_set[ro] = 1'b1;
            if (!zold) begin
              m_wr_old_en[ro*4+wbank] = 1'b1;
              m_wr_old_bank[(ro*4+wbank)*2+:2] = pold[1:0] + wq_group[r*2+:2];
              m_rd_set[(ro-1)*4+((pold[1:0]+wq_group[r*2+:2])&2'd3)] = 1'b1;
              m_rd_addr[((ro-1)*4+((pold[1:0]+wq_group[r*2+:2])&2'd3))*6+:6] = pold;
            end
          end
        end
      end
      if (last) begin
        ro = f_pick + wq_first + last_write + late_pick;
        rdone_off = (is_post && write_count != 0) ? ro + 3 : ((f_pick > s_lastf) ? f_pick : s_lastf) + 3;
        done_off = (is_post || ro > s_wmax) ? ro + 4 : s_wmax + 4;
        if (done_off <= rdone_off) done_off = rdone_off + 1;
        m_evr_set[rdone_off] = 1'b1;
        m_evd_set[done_off]  = 1'b1;
      end
    end
  end

  // START PAYLOAD
  function [4:0] operand;
    input en;
    input routed;
    input [1:0] bank;
    input [1:0] early;
    begin
      if (!en) operand = {2'd0, `BV_OPD_NONE};
      else if (routed) operand = {2'd0, `BV_OPD_CROSS};
      else if (early == 2'd3) operand = {bank, `BV_OPD_HOLD3};
      else operand = {bank, `BV_OPD_DIRECT + {1'b0, early}};
    end
  endfunction

  wire masked = rdm & ~mask_is_data;
  wire [2:0] rm = (CLS == `BV_LCLS_FP) ? s_gop[`BV_GOP_FRM] : {1'b0, s_gop[`BV_GOP_VXRM]};

  assign m_fu_field = {
    operand(rq_en[2], 1'b0, rq_bank[5:4], early_pick[5:4]),
    operand(rq_en[1] | (rd2 & cross2), cross2, rq_bank[3:2], early_pick[3:2]),
    operand(rq_en[0] | (rd1 & cross1), cross1, rq_bank[1:0], early_pick[1:0]),
    masked,
    body,
    ewl,
    base,
    s_gop[`BV_GOP_SCALAR],
    rm,
    sew,
    insn,
    1'b1
  };

  assign m_route_param = {ewl, base[7:0], fl, q};
  assign m_post = {is_maskgen, is_narrow, sew, step, first, last, mask_emit, base};

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

  // LMUL and the ROB index are not needed for placement
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] unused_fields = {s_gop[`BV_GOP_LMUL], s_gop[`BV_GOP_ROB], part[4:3]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
