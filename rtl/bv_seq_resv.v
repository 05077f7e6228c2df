// Slot reservations: bank reads and writes, unit starts and routed operands by cycle ahead.
`include "bv_defs.vh"

module bv_seq_resv (
    input wire clk,
    input wire rst,
    input wire [31:0] s_kill_vec,
    input wire [`BV_LANE_CLASSES-1:0] s_class_killed,  // in the stage
    input wire [7:0] s_central_rd_en,  // offsets 1 and 2
    input wire [47:0] s_central_rd_addr,
    input wire [3:0] s_central_wr_en,  // central write offset
    input wire [23:0] s_central_wr_addr,
    input wire [3:0] s_central_wr_wake,
    input wire [19:0] s_central_wr_rob,
    input wire [3:0] s_central_wr_killable,
    input wire [3:0] s_central_wr_killed,
    input wire [15:0] s_central_wr_src,
    input wire [3:0] s_central_wr_old_en,
    input wire [7:0] s_central_wr_old_bank,
    input wire [`BV_LANE_CLASSES*`BV_SEQ_HORIZON*4-1:0] s_take_rd_en,
    input wire [`BV_LANE_CLASSES*`BV_SEQ_HORIZON*24-1:0] s_take_rd_addr,
    input wire [`BV_LANE_CLASSES*`BV_SEQ_HORIZON*4-1:0] s_take_wr_en,
    input wire [`BV_LANE_CLASSES*`BV_SEQ_HORIZON*24-1:0] s_take_wr_addr,
    input wire [`BV_LANE_CLASSES*`BV_SEQ_HORIZON*4-1:0] s_take_wr_wake,
    input wire [`BV_LANE_CLASSES*`BV_SEQ_HORIZON*20-1:0] s_take_wr_rob,
    input wire [`BV_LANE_CLASSES*`BV_SEQ_HORIZON-1:0] s_take_fu,
    input wire [`BV_LANE_CLASSES*`BV_SEQ_HORIZON-1:0] s_take_xw,
    input wire [9*`BV_SEQ_HORIZON-1:0] s_take_route_en,
    input wire [9*`BV_SEQ_HORIZON*2-1:0] s_take_route_bank,
    input wire [9*`BV_SEQ_HORIZON*3-1:0] s_take_route_slot,
    input wire [`BV_LANE_CLASSES-1:0] s_accept,
    input wire [`BV_LANE_CLASSES*3-1:0] s_delay_pick,
    input wire [`BV_LANE_CLASSES*2-1:0] s_late,
    input wire [`BV_LANE_CLASSES-1:0] s_unit_write,
    input wire [`BV_LANE_CLASSES*4-1:0] s_wr_en,
    input wire [`BV_LANE_CLASSES*20-1:0] s_wr_off,
    input wire [`BV_LANE_CLASSES*8-1:0] s_wr_bank,
    input wire [`BV_LANE_CLASSES*16-1:0] s_wr_src,
    input wire [`BV_LANE_CLASSES*4-1:0] s_wr_old_en,
    input wire [`BV_LANE_CLASSES*8-1:0] s_wr_old_bank,
    output wire [`BV_SEQ_HORIZON*4-1:0] m_rd_busy,
    output wire [23:0] m_rd_addr_now,  // lane 0, this cycle
    output wire [`BV_SEQ_HORIZON*4-1:0] m_wr_busy,
    output wire [71:0] m_wr_addr_near,  // offsets 0 to 2
    output wire [15:0] m_wr_src_now,
    output wire [3:0] m_wr_old_en_now,
    output wire [7:0] m_wr_old_bank_now,
    output wire [7:0] m_wr_age_now,
    output wire [19:0] m_wr_rob_now,
    output wire [3:0] m_wr_killable_now,
    output wire [3:0] m_wake_flag,  // at the wake lead
    output wire [`BV_LANE_CLASSES*`BV_SEQ_HORIZON-1:0] m_fu_busy,
    output wire [`BV_LANE_CLASSES*`BV_SEQ_HORIZON-1:0] m_xw_busy,
    output wire [9*`BV_SEQ_HORIZON-1:0] m_route_en,
    output wire [17:0] m_route_bank_now,
    output wire [26:0] m_route_slot_now,
    output wire [`BV_SEQ_HORIZON*4-1:0] m_add_rd_en,
    output wire [`BV_SEQ_HORIZON*4-1:0] m_add_wr_en
);

  // Offsets are summed in integer width and cut to their fields.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam H = `BV_SEQ_HORIZON;
  localparam NCLS = `BV_LANE_CLASSES;
  localparam CW_LAT = 3;  // central write grant to lane-0 write

  // RESERVATIONS
  // Entry o describes the cycle o cycles from now; entry 0 is what lane 0 does this cycle.
  reg [H*4-1:0] rd_busy_reg;
  reg [H*4*6-1:0] rd_addr_reg;
  reg [H*4-1:0] wr_busy_reg;
  reg [H*4*6-1:0] wr_addr_reg;
  reg [H*4*4-1:0] wr_src_reg;
  reg [H*4-1:0] wr_old_en_reg;
  reg [H*4*2-1:0] wr_old_bank_reg;
  reg [H*4-1:0] wr_wake_reg;
  reg [H*4*2-1:0] wr_age_reg;
  reg [H*4*5-1:0] wr_rob_reg;
  reg [H*4-1:0] wr_killable_reg;
  reg [NCLS*H-1:0] fu_busy_reg;
  reg [NCLS*H-1:0] xw_busy_reg;
  reg [9*H-1:0] route_en_reg;
  reg [9*H*2-1:0] route_bank_reg;
  reg [9*H*3-1:0] route_slot_reg;

  // NEW SLOTS
  reg [H*4-1:0] add_rd_en;
  reg [H*4*6-1:0] add_rd_addr;
  reg [H*4-1:0] add_wr_en;
  reg [H*4*6-1:0] add_wr_addr;
  reg [H*4-1:0] add_wr_wake;
  reg [H*4*5-1:0] add_wr_rob;
  reg [H*4-1:0] add_wr_killable;
  reg [H*4-1:0] add_wr_killed;  // taken in the cycle its kill is applied
  integer ac;

  always @(*) begin
    add_rd_en                    = {H * 4{1'b0}};
    add_rd_addr                  = {H * 4 * 6{1'b0}};
    add_wr_en                    = {H * 4{1'b0}};
    add_wr_addr                  = {H * 4 * 6{1'b0}};
    add_wr_wake                  = {H * 4{1'b0}};
    add_wr_rob                   = {H * 4 * 5{1'b0}};
    add_wr_killable              = {H * 4{1'b0}};
    add_wr_killed                = {H * 4{1'b0}};

    // central ports, held divider results and reads ahead
    add_rd_en[4+:8]              = s_central_rd_en;
    add_rd_addr[4*6+:48]         = s_central_rd_addr;
    add_wr_en[CW_LAT*4+:4]       = s_central_wr_en;
    add_wr_addr[CW_LAT*4*6+:24]  = s_central_wr_addr;
    add_wr_wake[CW_LAT*4+:4]     = s_central_wr_wake;
    add_wr_rob[CW_LAT*4*5+:20]   = s_central_wr_rob;
    add_wr_killable[CW_LAT*4+:4] = s_central_wr_killable;
    add_wr_killed[CW_LAT*4+:4]   = s_central_wr_killed;

    // group-ops, each entry filled by at most one source
    for (ac = 0; ac < NCLS; ac = ac + 1) begin
      add_rd_en       = add_rd_en | s_take_rd_en[ac*H*4+:H*4];
      add_rd_addr     = add_rd_addr | s_take_rd_addr[ac*H*24+:H*24];
      add_wr_en       = add_wr_en | s_take_wr_en[ac*H*4+:H*4];
      add_wr_addr     = add_wr_addr | s_take_wr_addr[ac*H*24+:H*24];
      add_wr_wake     = add_wr_wake | s_take_wr_wake[ac*H*4+:H*4];
      add_wr_rob      = add_wr_rob | s_take_wr_rob[ac*H*20+:H*20];
      add_wr_killable = add_wr_killable | s_take_wr_en[ac*H*4+:H*4];
      add_wr_killed   = add_wr_killed | (s_take_wr_en[ac*H*4+:H*4] & {H * 4{s_class_killed[ac]}});
    end
  end

  wire [NCLS*H-1:0] add_fu = s_take_fu;
  wire [NCLS*H-1:0] add_xw = s_take_xw;
  wire [9*H-1:0] add_route_en = s_take_route_en;
  wire [9*H*2-1:0] add_route_bank = s_take_route_bank;
  wire [9*H*3-1:0] add_route_slot = s_take_route_slot;

  // Each entry moves one step closer every cycle; killed writes are dropped on the way.
  integer ke;

  always @(posedge clk) begin
    if (rst) begin
      rd_busy_reg  <= {H * 4{1'b0}};
      wr_busy_reg  <= {H * 4{1'b0}};
      fu_busy_reg  <= {NCLS * H{1'b0}};
      xw_busy_reg  <= {NCLS * H{1'b0}};
      route_en_reg <= {9 * H{1'b0}};
    end else begin
      for (ke = 0; ke < H * 4; ke = ke + 1) begin
        if (ke < (H - 1) * 4) begin
          rd_busy_reg[ke] <= rd_busy_reg[ke+4] | add_rd_en[ke+4];
          wr_busy_reg[ke] <= (wr_busy_reg[ke+4] &
                              ~(wr_killable_reg[ke+4] & s_kill_vec[wr_rob_reg[(ke+4)*5+:5]])) |
                             (add_wr_en[ke+4] & ~add_wr_killed[ke+4]);
        end else begin
          rd_busy_reg[ke] <= 1'b0;
          wr_busy_reg[ke] <= 1'b0;
        end
      end
      for (ke = 0; ke < NCLS * H; ke = ke + 1) begin
        if (ke % H != H - 1) begin
          fu_busy_reg[ke] <= fu_busy_reg[ke+1] | add_fu[ke+1];
          xw_busy_reg[ke] <= xw_busy_reg[ke+1] | add_xw[ke+1];
        end else begin
          fu_busy_reg[ke] <= 1'b0;
          xw_busy_reg[ke] <= 1'b0;
        end
      end
      for (ke = 0; ke < 9 * H; ke = ke + 1) begin
        if (ke % H != H - 1) route_en_reg[ke] <= route_en_reg[ke+1] | add_route_en[ke+1];
        else route_en_reg[ke] <= 1'b0;
      end
    end
  end

  // Payload fields need no reset; every use is qualified by an enable above. A new slot is
  // only ever taken where none was held, and every new payload is zero outside its slots, so
  // a payload is the new one ORed with the old one of a held slot. The held bit is a register,
  // which keeps the late enables of placement off the payload.
  //
  // The source, old-word and age fields are read only when the write reaches lane 0, and no
  // write is taken less than three cycles ahead. They are therefore laid out a cycle after the
  // slot is taken, from registers of that cycle's choices, which keeps them off the placement
  // path.
  reg [NCLS-1:0] pay_accept_reg;
  reg [NCLS*3-1:0] pay_delay_reg;  // one-hot
  reg [NCLS*2-1:0] pay_late_reg;  // unit write one or two cycles late
  reg [NCLS-1:0] pay_unit_reg;
  reg [NCLS*4-1:0] pay_en_reg;
  reg [NCLS*20-1:0] pay_off_reg;
  reg [NCLS*8-1:0] pay_bank_reg;
  reg [NCLS*16-1:0] pay_src_reg;
  reg [NCLS*4-1:0] pay_old_en_reg;
  reg [NCLS*8-1:0] pay_old_bank_reg;
  reg [15:0] pay_central_src_reg;
  reg [3:0] pay_central_old_en_reg;
  reg [7:0] pay_central_old_bank_reg;

  always @(posedge clk) begin
    if (rst) begin
      pay_accept_reg <= {NCLS{1'b0}};
      pay_central_src_reg <= 16'd0;
      pay_central_old_en_reg <= 4'd0;
    end else begin
      pay_accept_reg <= s_accept;
      pay_central_src_reg <= s_central_wr_src;
      pay_central_old_en_reg <= s_central_wr_old_en;
    end
    pay_delay_reg            <= s_delay_pick;
    pay_late_reg             <= s_late;
    pay_unit_reg             <= s_unit_write;
    pay_en_reg               <= s_wr_en;
    pay_off_reg              <= s_wr_off;
    pay_bank_reg             <= s_wr_bank;
    pay_src_reg              <= s_wr_src;
    pay_old_en_reg           <= s_wr_old_en;
    pay_old_bank_reg         <= s_wr_old_bank;
    pay_central_old_bank_reg <= s_central_wr_old_bank;
  end

  // Fields of last cycle's new slots, at their offsets of last cycle.
  reg [H*4*4-1:0] pend_src;
  reg [H*4-1:0] pend_old_en;
  reg [H*4*2-1:0] pend_old_bank;
  reg [H*4*2-1:0] pend_age;
  reg [4:0] pay_offset;
  reg [1:0] pay_lateness;
  integer pc;
  integer pw;
  integer pe;

  always @(*) begin
    pend_src      = {H * 4 * 4{1'b0}};
    pend_old_en   = {H * 4{1'b0}};
    pend_old_bank = {H * 4 * 2{1'b0}};
    pend_age      = {H * 4 * 2{1'b0}};
    pay_offset    = 5'd0;
    pay_lateness  = 2'd0;
    for (pc = 0; pc < NCLS; pc = pc + 1) begin
      for (pw = 0; pw < 4; pw = pw + 1) begin
        pay_lateness = (pw == 0 && pay_unit_reg[pc]) ?
            ({1'b0, pay_late_reg[pc*2]} | {pay_late_reg[pc*2+1], 1'b0}) : 2'd0;
        pay_offset = pay_off_reg[(pc*4+pw)*5+:5] + {3'd0, pay_lateness} +
                     {3'd0, pay_delay_reg[pc*3+2], pay_delay_reg[pc*3+1]};
        for (pe = 0; pe < H * 4; pe = pe + 1) begin
          if (pay_accept_reg[pc] && pay_en_reg[pc*4+pw] && pay_offset == pe / 4 &&
              pay_bank_reg[(pc*4+pw)*2+:2] == pe % 4) begin
            pend_src[pe*4+:4] = pend_src[pe*4+:4] | pay_src_reg[(pc*4+pw)*4+:4];
            pend_old_en[pe] = pend_old_en[pe] | pay_old_en_reg[pc*4+pw];
            pend_old_bank[pe*2+:2] = pend_old_bank[pe*2+:2] | pay_old_bank_reg[(pc*4+pw)*2+:2];
            pend_age[pe*2+:2] = pend_age[pe*2+:2] | pay_lateness;
          end
        end
      end
    end
    for (pe = CW_LAT * 4; pe < CW_LAT * 4 + 4; pe = pe + 1) begin
      pend_src[pe*4+:4] = pend_src[pe*4+:4] | pay_central_src_reg[(pe%4)*4+:4];
      pend_old_en[pe] = pend_old_en[pe] | pay_central_old_en_reg[pe%4];
      pend_old_bank[pe*2+:2] = pend_old_bank[pe*2+:2] | pay_central_old_bank_reg[(pe%4)*2+:2];
    end
  end

  always @(posedge clk) begin
    for (ke = 0; ke < H * 4; ke = ke + 1) begin
      if (ke < (H - 1) * 4) begin
        rd_addr_reg[ke*6+:6] <= add_rd_addr[(ke+4)*6+:6] |
                                ({6{rd_busy_reg[ke+4]}} & rd_addr_reg[(ke+4)*6+:6]);
        wr_addr_reg[ke*6+:6] <= add_wr_addr[(ke+4)*6+:6] |
                                ({6{wr_busy_reg[ke+4]}} & wr_addr_reg[(ke+4)*6+:6]);
        if (ke < (H - 2) * 4) begin
          wr_src_reg[ke*4+:4] <= {4{wr_busy_reg[ke+4]}} &
                                 (pend_src[(ke+8)*4+:4] | wr_src_reg[(ke+4)*4+:4]);
          wr_old_en_reg[ke] <= wr_busy_reg[ke+4] & (pend_old_en[ke+8] | wr_old_en_reg[ke+4]);
          wr_old_bank_reg[ke*2+:2] <= {2{wr_busy_reg[ke+4]}} &
                                      (pend_old_bank[(ke+8)*2+:2] | wr_old_bank_reg[(ke+4)*2+:2]);
          wr_age_reg[ke*2+:2] <= {2{wr_busy_reg[ke+4]}} &
                                 (pend_age[(ke+8)*2+:2] | wr_age_reg[(ke+4)*2+:2]);
        end else begin
          wr_src_reg[ke*4+:4]      <= 4'd0;
          wr_old_en_reg[ke]        <= 1'b0;
          wr_old_bank_reg[ke*2+:2] <= 2'd0;
          wr_age_reg[ke*2+:2]      <= 2'd0;
        end
        wr_wake_reg[ke] <= add_wr_wake[ke+4] | (wr_busy_reg[ke+4] & wr_wake_reg[ke+4]);
        wr_rob_reg[ke*5+:5] <= add_wr_rob[(ke+4)*5+:5] |
                               ({5{wr_busy_reg[ke+4]}} & wr_rob_reg[(ke+4)*5+:5]);
        wr_killable_reg[ke] <= add_wr_killable[ke+4] | (wr_busy_reg[ke+4] & wr_killable_reg[ke+4]);
      end else begin
        rd_addr_reg[ke*6+:6]     <= 6'd0;
        wr_addr_reg[ke*6+:6]     <= 6'd0;
        wr_src_reg[ke*4+:4]      <= 4'd0;
        wr_old_en_reg[ke]        <= 1'b0;
        wr_old_bank_reg[ke*2+:2] <= 2'd0;
        wr_wake_reg[ke]          <= 1'b0;
        wr_age_reg[ke*2+:2]      <= 2'd0;
        wr_rob_reg[ke*5+:5]      <= 5'd0;
        wr_killable_reg[ke]      <= 1'b0;
      end
    end
    for (ke = 0; ke < 9 * H; ke = ke + 1) begin
      if (ke % H == H - 1) begin
        route_bank_reg[ke*2+:2] <= 2'd0;
        route_slot_reg[ke*3+:3] <= 3'd0;
      end else begin
        route_bank_reg[ke*2+:2] <= add_route_bank[(ke+1)*2+:2] |
                                   ({2{route_en_reg[ke+1]}} & route_bank_reg[(ke+1)*2+:2]);
        route_slot_reg[ke*3+:3] <= add_route_slot[(ke+1)*3+:3] |
                                   ({3{route_en_reg[ke+1]}} & route_slot_reg[(ke+1)*3+:3]);
      end
    end
  end

  assign m_rd_busy = rd_busy_reg;
  assign m_rd_addr_now = rd_addr_reg[23:0];
  assign m_wr_busy = wr_busy_reg;
  assign m_wr_addr_near = wr_addr_reg[71:0];
  assign m_wr_src_now = wr_src_reg[15:0];
  assign m_wr_old_en_now = wr_old_en_reg[3:0];
  assign m_wr_old_bank_now = wr_old_bank_reg[7:0];
  assign m_wr_age_now = wr_age_reg[7:0];
  assign m_wr_rob_now = wr_rob_reg[19:0];
  assign m_wr_killable_now = wr_killable_reg[3:0];
  assign m_wake_flag = wr_wake_reg[`BV_WAKE_LEAD*4+:4];
  assign m_fu_busy = fu_busy_reg;
  assign m_xw_busy = xw_busy_reg;
  assign m_route_en = route_en_reg;

  genvar ch;
  generate
    for (ch = 0; ch < 9; ch = ch + 1) begin : g_route_now
      assign m_route_bank_now[ch*2+:2] = route_bank_reg[(ch*H)*2+:2];
      assign m_route_slot_now[ch*3+:3] = route_slot_reg[(ch*H)*3+:3];
    end
  endgenerate
  assign m_add_rd_en = add_rd_en;
  assign m_add_wr_en = add_wr_en;

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
