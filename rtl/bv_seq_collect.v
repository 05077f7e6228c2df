// Collector buffers of the lane classes, filled by reads ahead of a whole micro-op.
`include "bv_defs.vh"

module bv_seq_collect (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire [          `BV_LANE_CLASSES-1:0] s_ahead_valid,
    input  wire [`BV_LANE_CLASSES*`BV_AHD_W-1:0] s_ahead,
    input  wire [                          31:0] s_kill_vec,
    input  wire [          `BV_LANE_CLASSES-1:0] s_next_valid,
    input  wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] s_next_gop,       // before the buffered reads
    input  wire [          `BV_LANE_CLASSES-1:0] s_load,
    input  wire [          `BV_LANE_CLASSES-1:0] s_accept,
    input  wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] s_stage_gop,
    input  wire [        `BV_LANE_CLASSES*5-1:0] s_start,          // before the delay
    input  wire [        `BV_LANE_CLASSES*3-1:0] s_delay_pick,     // one-hot
    input  wire [                           3:0] s_rd_free,        // banks free one cycle ahead
    input  wire [                           3:0] s_rd_placed,      // taken by placement, late
    input  wire [   `BV_LANE_CLASSES*9*15-1:0] s_operands,
    output reg  [        `BV_LANE_CLASSES*3-1:0] m_buffered,
    output wire [   `BV_LANE_CLASSES*9*15-1:0] m_operands,
    output wire [                           3:0] m_rd_en,          // one cycle ahead
    output wire [                           3:0] m_rd_offer,       // before placement
    output wire [                          23:0] m_rd_addr,
    output wire [                           3:0] m_fill_now,
    output wire [                           7:0] m_fill_cls_now,
    output wire [                           3:0] m_fill_buf_now,
    output wire [                           7:0] m_fill_slot_now
);

  // Banks and counts are summed in integer width and cut to their fields.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam NCLS = `BV_LANE_CLASSES;
  localparam N = NCLS * 8;  // entry e is class e/8, buffer (e/4)%2, group e%4
  localparam KILL_WINDOW = 4'd8;
  localparam IDX_LSB = 68;  // micro-op index in a group-op
  localparam LAST_BIT = 77;

  localparam [2:0] FREE = 3'd0;
  localparam [2:0] FILLED = 3'd2;
  localparam [2:0] USED = 3'd3;
  localparam [2:0] HELD = 3'd4;

  localparam [1:0] KIND_VS1 = 2'd0;
  localparam [1:0] KIND_VS2 = 2'd1;
  localparam [1:0] KIND_OLD = 2'd2;

  // ENTRIES
  reg [2:0] state_reg[0:N-1];
  reg [4:0] rob_reg[0:N-1];
  reg [2:0] idx_reg[0:N-1];
  reg [1:0] kind_reg[0:N-1];
  reg [5:0] preg_reg[0:N-1];
  reg [1:0] group_reg[0:N-1];
  reg [4:0] count_reg[0:N-1];

  // DESCRIPTORS
  // The descriptor is registered once more here, so that a read ahead is never placed in the
  // cycle of the last write of its group.
  reg [NCLS-1:0] desc_valid_reg;
  reg [NCLS*`BV_AHD_W-1:0] desc_reg;

  always @(posedge clk) begin
    if (rst) begin
      desc_valid_reg <= {NCLS{1'b0}};
    end else begin
      desc_valid_reg <= s_ahead_valid;
    end
    desc_reg <= s_ahead;
  end

  // RECENT KILLS
  // A queue drops a killed micro-op's descriptor a few cycles after the kill, so its ROB index
  // claims no entry for a while.
  reg [31:0] kill_recent_reg;
  reg [ 3:0] kill_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      kill_recent_reg <= 32'd0;
      kill_count_reg  <= 4'd0;
    end else if (|s_kill_vec) begin
      kill_recent_reg <= kill_recent_reg | s_kill_vec;
      kill_count_reg  <= KILL_WINDOW;
    end else if (kill_count_reg != 4'd0) begin
      kill_count_reg <= kill_count_reg - 4'd1;
    end else begin
      kill_recent_reg <= 32'd0;
    end
  end

  // RECENT GROUP-OPS
  // The descriptor of a micro-op still shows for a cycle or two after its first group-op, and it
  // must not claim the entries that group-op has just used.
  reg [NCLS*4*9-1:0] history_reg;
  integer hc;

  always @(posedge clk) begin
    for (hc = 0; hc < NCLS; hc = hc + 1) begin
      if (rst) begin
        history_reg[hc*36+:36] <= 36'd0;
      end else if (s_load[hc] && s_next_valid[hc]) begin
        history_reg[hc*36+:36] <= {
          history_reg[hc*36+:27],
          1'b1,
          s_next_gop[hc*`BV_GOP_W+IDX_LSB+:3],
          s_next_gop[hc*`BV_GOP_W+32+:5]
        };
      end
    end
  end

  // CLAIMS
  reg [NCLS*2-1:0] claim_ok;  // per class and buffer
  reg [NCLS*4-1:0] claim_kind;
  reg [NCLS*12-1:0] claim_preg;
  reg [`BV_AHD_W-1:0] desc;
  reg [8:0] desc_tag;
  reg seen;
  integer cc;
  integer ch;

  always @(*) begin
    claim_ok   = {NCLS * 2{1'b0}};
    claim_kind = {NCLS * 4{1'b0}};
    claim_preg = {NCLS * 12{1'b0}};
    for (cc = 0; cc < NCLS; cc = cc + 1) begin
      desc = desc_reg[cc*`BV_AHD_W+:`BV_AHD_W];
      desc_tag = {1'b1, desc[`BV_AHD_IDX], desc[`BV_AHD_ROB]};
      seen = 1'b0;
      for (ch = 0; ch < 4; ch = ch + 1) seen = seen | (history_reg[cc*36+ch*9+:9] == desc_tag);
      if (desc_valid_reg[cc] && !seen && !kill_recent_reg[desc[`BV_AHD_ROB]] &&
          !s_kill_vec[desc[`BV_AHD_ROB]]) begin
        if (desc[`BV_AHD_R2] && !desc[`BV_AHD_Z2]) begin
          claim_ok[cc*2]        = 1'b1;
          claim_kind[cc*4+:2]   = KIND_VS2;
          claim_preg[cc*12+:6]  = desc[`BV_AHD_P2];
        end else if (desc[`BV_AHD_R1] && !desc[`BV_AHD_Z1]) begin
          claim_ok[cc*2]        = 1'b1;
          claim_kind[cc*4+:2]   = KIND_VS1;
          claim_preg[cc*12+:6]  = desc[`BV_AHD_P1];
        end
        if (desc[`BV_AHD_ROLD] && !desc[`BV_AHD_ZOLD]) begin
          claim_ok[cc*2+1]       = 1'b1;
          claim_kind[cc*4+2+:2]  = KIND_OLD;
          claim_preg[cc*12+6+:6] = desc[`BV_AHD_POLD];
        end else if (desc[`BV_AHD_R1] && !desc[`BV_AHD_Z1] && desc[`BV_AHD_R2] &&
                     !desc[`BV_AHD_Z2]) begin
          claim_ok[cc*2+1]       = 1'b1;
          claim_kind[cc*4+2+:2]  = KIND_VS1;
          claim_preg[cc*12+6+:6] = desc[`BV_AHD_P1];
        end
      end
    end
  end

  // START OFFSETS
  // An entry used by a group-op is held until two cycles before its start, because a read placed
  // then reaches the buffer after that start.
  reg [4:0] start_offset[0:NCLS-1];
  reg [NCLS-1:0] last_placed;
  integer uc;
  integer ud;

  always @(*) begin
    for (uc = 0; uc < NCLS; uc = uc + 1) begin
      start_offset[uc] = s_start[uc*5+:5];
      for (ud = 1; ud < 3; ud = ud + 1) begin
        if (s_delay_pick[uc*3+ud]) start_offset[uc] = s_start[uc*5+:5] + ud[4:0];
      end
      last_placed[uc] = s_accept[uc] & s_stage_gop[uc*`BV_GOP_W+LAST_BIT];
    end
  end

  // PENDING READS
  // A buffer takes the descriptor's register for all four groups at once and reads each group
  // into whichever entry frees first, so the next micro-op's reads go on after its descriptor
  // has moved on.
  reg [3:0] pend_mask_reg[0:NCLS*2-1];
  reg [15:0] pend_tag_reg[0:NCLS*2-1];  // ROB index, micro-op index, kind, register
  reg [16:0] taken_tag_reg[0:NCLS*2-1];
  reg [15:0] source_tag[0:NCLS*2-1];
  reg [3:0] source_mask[0:NCLS*2-1];
  reg [3:0] loaded_group[0:NCLS*2-1];
  reg [NCLS*2-1:0] fresh;
  reg [NCLS*2-1:0] pending;
  reg [NCLS*2-1:0] pend_drop;
  // a few fields of whole group-ops and descriptors are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BV_AHD_W-1:0] pend_desc;
  reg [`BV_GOP_W-1:0] next_gop;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] kind_group;
  integer pb;

  always @(*) begin
    for (pb = 0; pb < NCLS * 2; pb = pb + 1) begin
      pend_desc = desc_reg[(pb/2)*`BV_AHD_W+:`BV_AHD_W];
      pending[pb] = |pend_mask_reg[pb];
      source_tag[pb] = pending[pb] ? pend_tag_reg[pb] : {
        pend_desc[`BV_AHD_ROB], pend_desc[`BV_AHD_IDX], claim_kind[pb*2+:2], claim_preg[pb*6+:6]
      };
      fresh[pb] = claim_ok[pb] && taken_tag_reg[pb] != {1'b1, source_tag[pb]};
      source_mask[pb] = pending[pb] ? pend_mask_reg[pb] : {4{fresh[pb]}};
      next_gop = s_next_gop[(pb/2)*`BV_GOP_W+:`BV_GOP_W];
      case (source_tag[pb][7:6])
        KIND_VS1: kind_group = next_gop[`BV_GOP_G1];
        KIND_VS2: kind_group = next_gop[`BV_GOP_G2];
        default:  kind_group = next_gop[`BV_GOP_GD];
      endcase
      loaded_group[pb] = (s_load[pb/2] && s_next_valid[pb/2] &&
                          next_gop[`BV_GOP_ROB] == source_tag[pb][15:11] &&
                          next_gop[`BV_GOP_IDX] == source_tag[pb][10:8]) ?
          (4'd1 << kind_group) : 4'd0;
      pend_drop[pb] = s_kill_vec[source_tag[pb][15:11]] ||
                      (last_placed[pb/2] &&
                       s_stage_gop[(pb/2)*`BV_GOP_W+32+:5] == source_tag[pb][15:11] &&
                       s_stage_gop[(pb/2)*`BV_GOP_W+IDX_LSB+:3] == source_tag[pb][10:8]);
    end
  end

  reg [NCLS*2-1:0] grant;
  reg [1:0] offer_group[0:NCLS*2-1];
  integer pu;

  always @(posedge clk) begin
    for (pu = 0; pu < NCLS * 2; pu = pu + 1) begin
      if (rst) begin
        pend_mask_reg[pu] <= 4'd0;
        taken_tag_reg[pu] <= 17'd0;
      end else begin
        if (pending[pu] || fresh[pu]) begin
          pend_mask_reg[pu] <= pend_drop[pu] ? 4'd0 :
              source_mask[pu] & ~({3'd0, grant[pu]} << offer_group[pu]) & ~loaded_group[pu];
        end
        if (!pending[pu] && fresh[pu]) taken_tag_reg[pu] <= {1'b1, source_tag[pu]};
        else if (!desc_valid_reg[pu/2]) taken_tag_reg[pu] <= 17'd0;
      end
      if (!pending[pu]) pend_tag_reg[pu] <= source_tag[pu];
    end
  end

  // READS AHEAD
  // Each buffer reads at most one group a cycle, in a free bank one cycle ahead and into its
  // first free entry, the FP class first. A placement in the same cycle wins the bank late in
  // the cycle, and the buffer then tries again.
  reg [NCLS*2-1:0] offer;
  reg [1:0] offer_bank[0:NCLS*2-1];
  reg [1:0] offer_slot[0:NCLS*2-1];
  reg [3:0] offer_en;
  reg [23:0] offer_addr;
  reg [1:0] fill_cls[0:3];
  reg [3:0] fill_buf;
  reg [7:0] fill_slot;
  reg have_slot;
  reg [1:0] free_slot;
  reg [1:0] bank;
  integer rp;
  integer rs;
  integer rg;

  always @(*) begin
    offer = {NCLS * 2{1'b0}};
    offer_en = 4'd0;
    offer_addr = 24'd0;
    fill_buf = 4'd0;
    fill_slot = 8'd0;
    for (rg = 0; rg < 4; rg = rg + 1) fill_cls[rg] = 2'd0;
    for (rp = NCLS * 2 - 1; rp >= 0; rp = rp - 1) begin
      offer_bank[rp] = 2'd0;
      offer_slot[rp] = 2'd0;
      offer_group[rp] = 2'd0;
      have_slot = 1'b0;
      free_slot = 2'd0;
      for (rs = 3; rs >= 0; rs = rs - 1) begin
        if (state_reg[rp*4+rs] == FREE) begin
          have_slot = 1'b1;
          free_slot = rs[1:0];
        end
      end
      for (rg = 3; rg >= 0; rg = rg - 1) begin
        bank = source_tag[rp][1:0] + rg[1:0];
        if (have_slot && source_mask[rp][rg] && s_rd_free[bank] && !offer_en[bank]) begin
          offer[rp] = 1'b1;
          offer_bank[rp] = bank;
          offer_slot[rp] = free_slot;
          offer_group[rp] = rg[1:0];
        end
      end
      if (offer[rp]) begin
        offer_en[offer_bank[rp]] = 1'b1;
        offer_addr[offer_bank[rp]*6+:6] = source_tag[rp][5:0];
        fill_cls[offer_bank[rp]] = rp[2:1];
        fill_buf[offer_bank[rp]] = rp[0];
        fill_slot[offer_bank[rp]*2+:2] = free_slot;
      end
    end
  end

  // Payloads of reservations are ORed, so an address whose read lost its bank is dropped.
  assign m_rd_en = offer_en & ~s_rd_placed;
  assign m_rd_offer = offer_en;
  assign m_rd_addr = offer_addr & {{6{m_rd_en[3]}}, {6{m_rd_en[2]}}, {6{m_rd_en[1]}}, {6{m_rd_en[0]}}};

  always @(*) begin
    for (rp = 0; rp < NCLS * 2; rp = rp + 1) grant[rp] = offer[rp] & ~s_rd_placed[offer_bank[rp]];
  end

  reg [3:0] fill_now_reg;
  reg [7:0] fill_cls_now_reg;
  reg [3:0] fill_buf_now_reg;
  reg [7:0] fill_slot_now_reg;

  always @(posedge clk) begin
    if (rst) begin
      fill_now_reg <= 4'd0;
    end else begin
      fill_now_reg <= m_rd_en;
    end
    fill_cls_now_reg <= {fill_cls[3], fill_cls[2], fill_cls[1], fill_cls[0]};
    fill_buf_now_reg <= fill_buf;
    fill_slot_now_reg <= fill_slot;
  end

  assign m_fill_now = fill_now_reg;
  assign m_fill_cls_now = fill_cls_now_reg;
  assign m_fill_buf_now = fill_buf_now_reg;
  assign m_fill_slot_now = fill_slot_now_reg;

  // MATCH AT THE HANDSHAKE
  // A staged group-op takes an operand from a buffer when the entry's read has been placed, so
  // the word is in the buffer before the earliest start. Masked and lane-crossing group-ops read
  // as before.
  reg [N-1:0] hit;
  reg [NCLS*15-1:0] select;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BV_GOP_W-1:0] gop;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [5:0] operand_preg;
  reg [1:0] operand_group;
  reg operand_en;
  reg plain;
  integer mc;
  integer mk;
  integer me;

  always @(*) begin
    hit = {N{1'b0}};
    m_buffered = {NCLS * 3{1'b0}};
    select = {NCLS * 15{1'b0}};
    for (mc = 0; mc < NCLS; mc = mc + 1) begin
      gop = s_next_gop[mc*`BV_GOP_W+:`BV_GOP_W];
      plain = s_next_valid[mc] && gop[`BV_GOP_SHAPE] == `BV_SHAPE_ELEM &&
              !(gop[`BV_GOP_RDM] && !gop[`BV_GOP_ZM]);
      for (mk = 0; mk < 3; mk = mk + 1) begin
        case (mk)
          0: begin
            operand_en = gop[`BV_GOP_RD1] & ~gop[`BV_GOP_Z1];
            operand_preg = gop[`BV_GOP_P1];
            operand_group = gop[`BV_GOP_G1];
          end
          1: begin
            operand_en = gop[`BV_GOP_RD2] & ~gop[`BV_GOP_Z2];
            operand_preg = gop[`BV_GOP_P2];
            operand_group = gop[`BV_GOP_G2];
          end
          default: begin
            operand_en = gop[`BV_GOP_RDOLD] & ~gop[`BV_GOP_ZOLD];
            operand_preg = gop[`BV_GOP_POLD];
            operand_group = gop[`BV_GOP_GD];
          end
        endcase
        for (me = mc * 8 + 7; me >= mc * 8; me = me - 1) begin
          if (plain && operand_en && !m_buffered[mc*3+mk] && state_reg[me] == FILLED &&
              rob_reg[me] == gop[`BV_GOP_ROB] && idx_reg[me] == gop[`BV_GOP_IDX] &&
              kind_reg[me] == mk && preg_reg[me] == operand_preg &&
              group_reg[me] == operand_group) begin
            m_buffered[mc*3+mk] = 1'b1;
            hit[me] = 1'b1;
            select[(mc*3+mk)*5+:5] = {me[1:0], me[2] ? `BV_OPD_BUF1 : `BV_OPD_BUF0};
          end
        end
      end
    end
  end

  // HELD SELECTS
  // The buffered operands of a staged group-op replace the pattern's selects in every form.
  reg [NCLS*15-1:0] select_reg;
  reg [NCLS*3-1:0] select_use_reg;
  integer sc;

  always @(posedge clk) begin
    for (sc = 0; sc < NCLS; sc = sc + 1) begin
      if (rst) begin
        select_use_reg[sc*3+:3] <= 3'd0;
      end else if (s_load[sc]) begin
        select_use_reg[sc*3+:3] <= m_buffered[sc*3+:3];
      end
      if (s_load[sc]) select_reg[sc*15+:15] <= select[sc*15+:15];
    end
  end

  genvar c;
  genvar f;
  genvar k;
  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_select
      for (f = 0; f < 9; f = f + 1) begin : g_form
        for (k = 0; k < 3; k = k + 1) begin : g_operand
          assign m_operands[((c*9+f)*3+k)*5+:5] = select_use_reg[c*3+k] ?
              select_reg[(c*3+k)*5+:5] : s_operands[((c*9+f)*3+k)*5+:5];
        end
      end
    end
  endgenerate

  genvar e;
  generate
    for (e = 0; e < N; e = e + 1) begin : g_entry
      localparam CLS = e / 8;
      localparam BUF = (e / 4) % 2;
      localparam [1:0] SLOT = e % 4;
      wire [4:0] stage_rob = s_stage_gop[CLS*`BV_GOP_W+32+:5];
      wire [2:0] stage_idx = s_stage_gop[CLS*`BV_GOP_W+IDX_LSB+:3];
      wire own_last = last_placed[CLS] && rob_reg[e] == stage_rob && idx_reg[e] == stage_idx;
      wire fill = grant[CLS*2+BUF] && offer_slot[CLS*2+BUF] == SLOT && !pend_drop[CLS*2+BUF];

      always @(posedge clk) begin
        if (rst) begin
          state_reg[e] <= FREE;
        end else if (state_reg[e] != FREE && s_kill_vec[rob_reg[e]]) begin
          state_reg[e] <= FREE;
        end else begin
          case (state_reg[e])
            FREE: if (fill) state_reg[e] <= FILLED;
            FILLED: begin
              if (hit[e] && s_load[CLS]) state_reg[e] <= USED;
              else if (own_last) state_reg[e] <= FREE;
            end
            USED: begin
              if (s_accept[CLS]) state_reg[e] <= (start_offset[CLS] <= 5'd3) ? FREE : HELD;
            end
            default: if (count_reg[e] <= 5'd1) state_reg[e] <= FREE;
          endcase
        end
        if (state_reg[e] == USED) count_reg[e] <= start_offset[CLS] - 5'd3;
        else count_reg[e] <= count_reg[e] - 5'd1;
        if (fill) begin
          {rob_reg[e], idx_reg[e], kind_reg[e], preg_reg[e]} <= source_tag[CLS*2+BUF];
          group_reg[e] <= offer_group[CLS*2+BUF];
        end
      end
    end
  endgenerate

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
