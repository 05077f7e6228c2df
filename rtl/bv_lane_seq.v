// Lane sequencer: issues group-ops in lane-0 time and drives the skew chain to the four lanes.
`include "bv_defs.vh"

module bv_lane_seq (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire [          `BV_LANE_CLASSES-1:0] s_gop_valid,
    output wire [          `BV_LANE_CLASSES-1:0] s_gop_ready,
    input  wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] s_gop,
    input  wire                                  s_kill,
    input  wire [                          31:0] s_kill_mask,
    output wire [                           3:0] m_wake_valid,
    output wire [                          23:0] m_wake_preg,
    output wire [                           7:0] m_wake_group,
    input  wire                                  s_ld_rd_valid,
    output wire                                  s_ld_rd_ready,
    input  wire [                           5:0] s_ld_rd_preg,
    input  wire [                           1:0] s_ld_rd_group,
    input  wire                                  s_ld_rd_zero,
    output wire                                  m_ld_rd_valid,
    output wire [                         255:0] m_ld_rd_data,
    input  wire                                  s_st_rd_valid,
    output wire                                  s_st_rd_ready,
    input  wire [                           5:0] s_st_rd_preg,
    input  wire [                           1:0] s_st_rd_group,
    input  wire                                  s_st_rd_zero,
    output wire                                  m_st_rd_valid,
    output wire [                         255:0] m_st_rd_data,
    input  wire                                  s_pm_rd_valid,
    output wire                                  s_pm_rd_ready,
    input  wire [                           5:0] s_pm_rd_preg,
    input  wire [                           1:0] s_pm_rd_group,
    input  wire                                  s_pm_rd_zero,
    input  wire                                  s_pm_rd_whole,
    output wire                                  m_pm_rd_valid,
    output wire [                         255:0] m_pm_rd_data,
    output wire [                         767:0] m_pm_rd_upper,
    input  wire                                  s_ld_wr_valid,
    output wire                                  s_ld_wr_ready,
    input  wire [                           5:0] s_ld_wr_preg,
    input  wire [                           1:0] s_ld_wr_group,
    input  wire [                         255:0] s_ld_wr_data,
    input  wire [                          31:0] s_ld_wr_strb,
    input  wire                                  s_ld_wr_final,
    input  wire                                  s_pm_wr_valid,
    output wire                                  s_pm_wr_ready,
    input  wire [                           5:0] s_pm_wr_preg,
    input  wire [                           1:0] s_pm_wr_group,
    input  wire [                         255:0] s_pm_wr_data,
    input  wire [                          31:0] s_pm_wr_strb,
    input  wire                                  s_pm_wr_final,
    input  wire                                  s_pm_wr_old,
    input  wire [                           5:0] s_pm_wr_old_preg,
    input  wire                                  s_pm_wr_late,
    output wire [          `BV_LANE_CLASSES-1:0] m_rdone_valid,
    output wire [        `BV_LANE_CLASSES*5-1:0] m_rdone_rob,
    output wire [          `BV_LANE_CLASSES-1:0] m_done_valid,
    output wire [        `BV_LANE_CLASSES*5-1:0] m_done_rob,
    output wire [        `BV_LANE_CLASSES*5-1:0] m_done_fflags,
    output wire [          `BV_LANE_CLASSES-1:0] m_done_vxsat,
    output wire [              `BV_LCMD_W*4-1:0] m_lane_cmd,
    input  wire [              `BV_LRET_W*4-1:0] s_lane_ret,
    output wire                                  m_idle
);


  // Offsets and bank numbers are summed in integer width and cut to their fields.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam H = `BV_SEQ_HORIZON;
  localparam NCLS = `BV_LANE_CLASSES;
  localparam FU_W = `BV_LFU_W;
  localparam COMMON_W = `BV_LCMD_COMMON_W;
  localparam SPEC_W = `BV_LCMD_SPEC_W;
  localparam CW_LAT = 3;  // central write grant to lane-0 write
  localparam CR_LAT = 5;  // central read grant to aligned lane words
  localparam FDIV_FLAGS_LAT = 6;  // held write grant to its aligned lane returns

  // KILL
  // The kill is registered here and only sets the killed bit of every stage and entry, in the
  // cycle after it arrives. Every later decision reads those bits.
  reg kill_reg;
  reg [31:0] kill_mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      kill_reg <= 1'b0;
    end else begin
      kill_reg <= s_kill;
    end
    kill_mask_reg <= s_kill_mask;
  end

  wire [31:0] kill_vec = kill_reg ? kill_mask_reg : 32'd0;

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

  // CENTRAL PORT SLOTS
  wire [1:0] ld_wr_bank = s_ld_wr_preg[1:0] + s_ld_wr_group;
  wire [1:0] pm_wr_bank = s_pm_wr_preg[1:0] + s_pm_wr_group;
  wire [1:0] ld_rd_bank = s_ld_rd_preg[1:0] + s_ld_rd_group;
  wire [1:0] st_rd_bank = s_st_rd_preg[1:0] + s_st_rd_group;
  wire [1:0] pm_rd_bank = s_pm_rd_preg[1:0] + s_pm_rd_group;
  // A whole read takes the four groups of one register, one from each bank, in one cycle.
  wire [3:0] pm_rd_banks = s_pm_rd_whole ? 4'hf : (4'd1 << pm_rd_bank);

  // Group-op placement reads only registered state. A central port keeps clear of the banks the
  // group-ops in the stage might take next cycle (the read banks of every operand, and the write
  // bank of an integer result, the only one written three cycles after placement). A refused
  // request holds its bank against new group-ops from the next cycle, and the port then ignores
  // the stage for that bank, so neither side can starve the other.
  reg [3:0] wr_hold_reg;
  wire [NCLS*4-1:0] stage_rd_banks;
  wire [3:0] stage_wr_banks;
  wire [3:0] stage_rd_any = stage_rd_banks[3:0] | stage_rd_banks[7:4] | stage_rd_banks[11:8];
  reg [H*4-1:0] rd_guard_reg;
  wire [3:0] rd_taken1 = rd_busy_reg[4+:4] | (stage_rd_any & ~rd_guard_reg[4+:4]);
  wire [3:0] wr_taken3 = wr_busy_reg[CW_LAT*4+:4] | (stage_wr_banks & ~wr_hold_reg);

  // A write with old set keeps the old register's bytes where its strobes are clear. The lanes
  // read the old word one cycle before the write, so that read is reserved at offset 2 beside
  // the write at offset 3.
  wire [1:0] pm_old_bank = s_pm_wr_old_preg[1:0] + s_pm_wr_group;
  wire [3:0] rd_taken2 = rd_busy_reg[8+:4] | (stage_rd_any & ~rd_guard_reg[8+:4]);
  wire pm_old_free = ~s_pm_wr_old | (~rd_taken2[pm_old_bank] &
      ~stale(wr_busy_reg[8+:4], wr_addr_reg[8*6+:24], pm_old_bank, s_pm_wr_old_preg));

  wire ld_wr_free = ~wr_taken3[ld_wr_bank];
  wire pm_wr_free = ~wr_taken3[pm_wr_bank] & ~(s_ld_wr_valid & (ld_wr_bank == pm_wr_bank)) &
                    pm_old_free;
  wire ld_wr_go = s_ld_wr_valid & ld_wr_free & ~rst;
  wire pm_wr_go = s_pm_wr_valid & pm_wr_free & ~rst;

  // A bank returns the old word when it is read in the cycle it is written. A source woken in the
  // previous cycle is written in the next cycle, and its reads must wait one more cycle.
  wire [3:0] wr_next_en = wr_busy_reg[4+:4];
  wire [23:0] wr_next_addr = wr_addr_reg[4*6+:24];

  function stale;
    input [3:0] en;
    input [23:0] addr;
    input [1:0] bank;
    input [5:0] preg;
    begin
      stale = en[bank] & (addr[bank*6+:6] == preg);
    end
  endfunction

  wire ld_rd_clear = s_ld_rd_zero | ~stale(wr_next_en, wr_next_addr, ld_rd_bank, s_ld_rd_preg);
  wire st_rd_clear = s_st_rd_zero | ~stale(wr_next_en, wr_next_addr, st_rd_bank, s_st_rd_preg);
  wire pm_rd_clear = s_pm_rd_zero | ~(
      (pm_rd_banks[0] & stale(wr_next_en, wr_next_addr, 2'd0, s_pm_rd_preg)) |
      (pm_rd_banks[1] & stale(wr_next_en, wr_next_addr, 2'd1, s_pm_rd_preg)) |
      (pm_rd_banks[2] & stale(wr_next_en, wr_next_addr, 2'd2, s_pm_rd_preg)) |
      (pm_rd_banks[3] & stale(wr_next_en, wr_next_addr, 2'd3, s_pm_rd_preg)));

  // The permute port is served first. Its reads are few and sit on the path of the scalar
  // results, while the load and store streams recover a refused read within a few cycles.
  wire [3:0] rd_busy1 = rd_taken1;
  wire pm_rd_free = s_pm_rd_zero | ~|(rd_busy1 & pm_rd_banks);
  wire pm_rd_go = s_pm_rd_valid & pm_rd_free & pm_rd_clear & ~rst;
  wire [3:0] rd_busy2 = rd_busy1 | ((pm_rd_go & ~s_pm_rd_zero) ? pm_rd_banks : 4'd0);
  wire ld_rd_free = s_ld_rd_zero | ~rd_busy2[ld_rd_bank];
  wire ld_rd_go = s_ld_rd_valid & ld_rd_free & ld_rd_clear & ~rst;
  wire [3:0] rd_busy3 = rd_busy2 | ((ld_rd_go & ~s_ld_rd_zero) ? (4'd1 << ld_rd_bank) : 4'd0);
  wire st_rd_free = s_st_rd_zero | ~rd_busy3[st_rd_bank];
  wire st_rd_go = s_st_rd_valid & st_rd_free & st_rd_clear & ~rst;
  wire [3:0] rd_busy4 = rd_busy3 | ((st_rd_go & ~s_st_rd_zero) ? (4'd1 << st_rd_bank) : 4'd0);

  assign s_ld_wr_ready = ld_wr_free & ~rst;
  assign s_pm_wr_ready = pm_wr_free & ~rst;
  assign s_ld_rd_ready = ld_rd_free & ld_rd_clear & ~rst;
  assign s_st_rd_ready = st_rd_free & st_rd_clear & ~rst;
  assign s_pm_rd_ready = pm_rd_free & pm_rd_clear & ~rst;

  wire [3:0] central_rd_request =
      ((s_ld_rd_valid & ~s_ld_rd_zero) ? (4'd1 << ld_rd_bank) : 4'd0) |
      ((s_st_rd_valid & ~s_st_rd_zero) ? (4'd1 << st_rd_bank) : 4'd0) |
      ((s_pm_rd_valid & ~s_pm_rd_zero) ? pm_rd_banks : 4'd0);
  wire [3:0] central_wr_request = (s_ld_wr_valid ? (4'd1 << ld_wr_bank) : 4'd0) |
                                  (s_pm_wr_valid ? (4'd1 << pm_wr_bank) : 4'd0);
  wire [3:0] rd_refused = ((s_ld_rd_valid & ~s_ld_rd_zero & ~ld_rd_go) ? (4'd1 << ld_rd_bank) : 4'd0) |
                          ((s_st_rd_valid & ~s_st_rd_zero & ~st_rd_go) ? (4'd1 << st_rd_bank) : 4'd0) |
                          ((s_pm_rd_valid & ~s_pm_rd_zero & ~pm_rd_go) ? pm_rd_banks : 4'd0) |
                          ((s_pm_wr_valid & s_pm_wr_old & ~pm_wr_go) ? (4'd1 << pm_old_bank) : 4'd0);
  wire [3:0] wr_refused = ((s_ld_wr_valid & ~ld_wr_go) ? (4'd1 << ld_wr_bank) : 4'd0) |
                          ((s_pm_wr_valid & ~pm_wr_go) ? (4'd1 << pm_wr_bank) : 4'd0);

  always @(posedge clk) begin
    if (rst) begin
      wr_hold_reg <= 4'd0;
    end else begin
      wr_hold_reg <= wr_refused;
    end
  end

  // LOAD READ STREAM
  // The load unit reads index, mask and old-destination groups back to back, each in the bank
  // after the last. Group-ops reserve reads up to eight cycles ahead, so a hold that starts with
  // a refusal costs such a read several cycles behind a stream of three-operand group-ops. While
  // the load port asks, placement therefore keeps one bank phase clear at every offset. A read
  // waits at most three cycles for its bank to come round in that phase, and a group-op stream
  // meeting the phase waits until its own free bank matches it, after which both run at full
  // rate. The phase starts with the first request, one cycle after its own read.
  reg stream_live_reg;
  reg [1:0] stream_bank_reg;  // bank in the clear phase in this cycle
  wire stream_live = s_ld_rd_valid & ~s_ld_rd_zero;
  wire [1:0] stream_bank_next = stream_live_reg ? stream_bank_reg + 2'd1 : ld_rd_bank - 2'd1;
  reg [H*4-1:0] rd_guard_next;
  integer so;

  always @(*) begin
    rd_guard_next = {{(H - 1) {rd_refused}}, 4'd0};
    for (so = 1; so < H; so = so + 1) begin
      if (stream_live) rd_guard_next[so*4+((stream_bank_next+so)%4)] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stream_live_reg <= 1'b0;
      stream_bank_reg <= 2'd0;
      rd_guard_reg <= {H * 4{1'b0}};
    end else begin
      stream_live_reg <= stream_live;
      stream_bank_reg <= stream_bank_next;
      rd_guard_reg <= rd_guard_next;
    end
  end

  wire [H*4-1:0] rd_blocked = rd_busy_reg | rd_guard_reg;

  // DIVIDER WRITE REQUESTS
  wire [1:0] divider_busy;
  // only the integer divider's request is read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] divider_request;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] divider_waiting;
  wire [3:0] divider_request_bank;
  wire [1:0] divider_grant;
  wire [11:0] divider_pd;
  wire [9:0] divider_rob;
  wire [1:0] divider_last;
  // Placement keeps clear of a waiting divider even if a kill drops its request in this cycle,
  // so the kill stays off the placement path.
  wire [3:0] divider_wr_request = (divider_waiting[0] ? (4'd1 << divider_request_bank[1:0]) : 4'd0) |
                                  (divider_waiting[1] ? (4'd1 << divider_request_bank[3:2]) : 4'd0);
  wire [H*4-1:0] wr_blocked = wr_busy_reg |
                              ({{H * 4 - 4{1'b0}}, wr_hold_reg | divider_wr_request} << (CW_LAT * 4));

  // INPUT STAGE
  reg [4:0] last_start_reg[0:NCLS-1];
  // Group-ops are placed from a register, one cycle after the handshake. The stage has a skid
  // entry, so ready depends on occupancy only and a full-rate stream is never throttled.
  wire [NCLS*`BV_GOP_W-1:0] stage_gop;
  wire [NCLS-1:0] stage_valid;
  wire [NCLS-1:0] stage_killed;
  wire [NCLS-1:0] stage_killed_next;
  wire [NCLS*2-1:0] stage_age;
  wire [NCLS*`BV_GOP_W-1:0] stage_next_gop;
  wire [NCLS*8-1:0] stage_next_ahead;
  wire [NCLS-1:0] stage_ahead_chained;
  wire [NCLS-1:0] stage_ahead_take;
  wire [NCLS-1:0] stage_load;
  wire [NCLS-1:0] accept;
  wire [NCLS*3-1:0] ahead_grant;
  reg [NCLS*3-1:0] ahead_pick;
  wire [NCLS-1:0] ahead_direct;
  wire [NCLS*3*2-1:0] ahead_bank;
  wire [NCLS*3*6-1:0] ahead_addr;
  wire [NCLS*3-1:0] ahead_want;
  reg [3:0] stage_rd_next;
  wire [3:0] ahead_blocked = rd_busy_reg[4+:4] | central_rd_request | stage_rd_next;

  // BANKS A STAGED GROUP-OP MAY TAKE NEXT CYCLE
  // Lane-crossing and masked group-ops are taken to read any bank. The functions read a few
  // fields of a whole group-op.
  /* verilator lint_off UNUSEDSIGNAL */
  function [3:0] read_banks;
    input [`BV_GOP_W-1:0] gop;
    reg [5:0] p1;
    reg [5:0] p2;
    reg [5:0] pold;
    reg [2:0] shape;
    begin
      p1 = gop[`BV_GOP_P1];
      p2 = gop[`BV_GOP_P2];
      pold = gop[`BV_GOP_POLD];
      shape = gop[`BV_GOP_SHAPE];
      read_banks = 4'd0;
      if (gop[`BV_GOP_RD1] && !gop[`BV_GOP_Z1])
        read_banks = read_banks | (4'd1 << (p1[1:0] + gop[`BV_GOP_G1]));
      if (gop[`BV_GOP_RD2] && !gop[`BV_GOP_Z2])
        read_banks = read_banks | (4'd1 << (p2[1:0] + gop[`BV_GOP_G2]));
      if (gop[`BV_GOP_RDOLD] && !gop[`BV_GOP_ZOLD])
        read_banks = read_banks | (4'd1 << (pold[1:0] + gop[`BV_GOP_GD]));
      if ((gop[`BV_GOP_RDM] && !gop[`BV_GOP_ZM]) || shape != `BV_SHAPE_ELEM) read_banks = 4'hf;
    end
  endfunction

  function [3:0] write_bank;
    input [`BV_GOP_W-1:0] gop;
    reg [5:0] pd;
    begin
      pd = gop[`BV_GOP_PD];
      write_bank = 4'd1 << (pd[1:0] + gop[`BV_GOP_GD]);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // READ-AHEAD CHOICE
  // A group-op reads its lane-local operands in the cycle after placement, or, for operands not
  // being chained, one cycle earlier into the collector. Of the early sets that give every operand
  // its own bank phase (bank, less one if read after placement) and find their banks free, a
  // group-op with a chained operand takes the largest and any other the smallest. A stream of such
  // group-ops one cycle apart then never meets itself, and a chained operand keeps its read in the
  // cycle after the write while that cycle stays free for the reads ahead of the next micro-op.
  // The set is returned below the one-hot place of its candidate in the order above. Both
  // orders are tried in parallel, and whether an operand is chained only selects one.
  function [10:0] ahead_choice;
    input [2:0] en;
    input [2:0] chained;
    input [5:0] bank;
    input [3:0] taken;  // banks already read in the cycle after the handshake
    reg [2:0] set;
    reg [2:0] bank_taken;
    reg [2:0] same;  // pairs 01, 02, 12 in one bank
    reg [2:0] first_after;  // first of the pair one bank after the second
    reg [2:0] second_after;
    reg [7:0] clash;
    reg [7:0] earlier;
    reg [21:0] choice;  // without and with a chained operand
    integer polarity;
    integer pick;
    integer i;
    integer j;
    integer pair;
    begin
      for (i = 0; i < 3; i = i + 1) bank_taken[i] = taken[bank[i*2+:2]];
      pair = 0;
      for (i = 0; i < 3; i = i + 1) begin
        for (j = i + 1; j < 3; j = j + 1) begin
          same[pair] = en[i] & en[j] & (bank[i*2+:2] == bank[j*2+:2]);
          first_after[pair] = en[i] & en[j] & (bank[i*2+:2] == bank[j*2+:2] + 2'd1);
          second_after[pair] = en[i] & en[j] & (bank[j*2+:2] == bank[i*2+:2] + 2'd1);
          pair = pair + 1;
        end
      end
      for (polarity = 0; polarity < 2; polarity = polarity + 1) begin
        choice[polarity*11+:11] = 11'd0;
        earlier = 8'd0;
        for (pick = 0; pick < 8; pick = pick + 1) begin
          case (pick)
            0: set = 3'b111;
            1: set = 3'b011;
            2: set = 3'b101;
            3: set = 3'b110;
            4: set = 3'b001;
            5: set = 3'b010;
            6: set = 3'b100;
            default: set = 3'b000;
          endcase
          if (polarity == 0) set = ~set;
          // an operand read ahead is read one bank phase later than one read after placement
          clash[pick] = |(set & ~(en & ~(chained & {3{polarity == 1}}))) | |(set & bank_taken);
          pair = 0;
          for (i = 0; i < 3; i = i + 1) begin
            for (j = i + 1; j < 3; j = j + 1) begin
              if (set[i] == set[j]) clash[pick] = clash[pick] | same[pair];
              else if (set[i]) clash[pick] = clash[pick] | second_after[pair];
              else clash[pick] = clash[pick] | first_after[pair];
              pair = pair + 1;
            end
          end
        end
        for (pick = 0; pick < 8; pick = pick + 1) begin
          case (pick)
            0: set = 3'b111;
            1: set = 3'b011;
            2: set = 3'b101;
            3: set = 3'b110;
            4: set = 3'b001;
            5: set = 3'b010;
            6: set = 3'b100;
            default: set = 3'b000;
          endcase
          if (polarity == 0) set = ~set;
          if (!clash[pick] && !(|earlier)) begin
            choice[polarity*11+:3] = choice[polarity*11+:3] | set;
            choice[polarity*11+3+pick] = 1'b1;
          end
          earlier[pick] = ~clash[pick];
        end
      end
      ahead_choice = (|chained) ? choice[11+:11] : choice[0+:11];
    end
  endfunction

  genvar c;
  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_stage
      reg [`BV_GOP_W-1:0] main_gop_reg;
      reg main_valid_reg;
      reg main_killed_reg;
      reg [1:0] main_age_reg;
      reg [3:0] main_rd_banks_reg;
      // only the integer class writes three cycles after placement
      /* verilator lint_off UNUSEDSIGNAL */
      reg [3:0] main_wr_bank_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [`BV_GOP_W-1:0] skid_gop_reg;
      reg skid_valid_reg;
      reg skid_killed_reg;
      wire [`BV_GOP_W-1:0] in_gop = s_gop[c*`BV_GOP_W+:`BV_GOP_W];
      wire take = s_gop_valid[c] & ~skid_valid_reg & ~rst;
      wire main_killed = main_killed_reg | kill_vec[main_gop_reg[`BV_GOP_ROB]];
      wire main_free = ~main_valid_reg | accept[c] | main_killed_reg;
      wire skid_killed = skid_killed_reg | kill_vec[skid_gop_reg[`BV_GOP_ROB]];
      wire in_killed = kill_vec[in_gop[`BV_GOP_ROB]];

      always @(posedge clk) begin
        if (rst) begin
          main_valid_reg <= 1'b0;
          skid_valid_reg <= 1'b0;
        end else if (main_free) begin
          main_valid_reg <= skid_valid_reg | take;
          skid_valid_reg <= 1'b0;
        end else begin
          skid_valid_reg <= skid_valid_reg | take;
        end
      end

      // A group-op killed while it waits here is dropped without a placement.
      always @(posedge clk) begin
        if (main_free) begin
          main_gop_reg    <= skid_valid_reg ? skid_gop_reg : in_gop;
          main_killed_reg <= skid_valid_reg ? skid_killed : in_killed;
          main_age_reg    <= 2'd0;
          main_rd_banks_reg <= read_banks(skid_valid_reg ? skid_gop_reg : in_gop);
          main_wr_bank_reg <= write_bank(skid_valid_reg ? skid_gop_reg : in_gop);
        end else begin
          main_killed_reg <= main_killed;
          if (main_age_reg != 2'd3) main_age_reg <= main_age_reg + 2'd1;
        end
        if (!main_free && take) begin
          skid_gop_reg    <= in_gop;
          skid_killed_reg <= in_killed;
        end else begin
          skid_killed_reg <= skid_killed;
        end
      end

      assign stage_gop[c*`BV_GOP_W+:`BV_GOP_W] = main_gop_reg;
      assign stage_valid[c] = main_valid_reg & ~rst;
      assign stage_killed[c] = main_killed_reg;
      assign stage_killed_next[c] = main_killed;
      assign stage_age[c*2+:2] = main_age_reg;
      // The pattern of the next group-op is worked out here and held with it.
      assign stage_next_gop[c*`BV_GOP_W+:`BV_GOP_W] = skid_valid_reg ? skid_gop_reg : in_gop;
      assign stage_load[c] = main_free;
      assign stage_rd_banks[c*4+:4] = main_valid_reg ? main_rd_banks_reg : 4'd0;
      if (c == `BV_LCLS_INT) begin : g_int_write
        assign stage_wr_banks = main_valid_reg ? main_wr_bank_reg : 4'd0;
      end
      assign s_gop_ready[c] = ~skid_valid_reg & ~rst;
      // Reads ahead only pay off while the class's starts are close behind placement, because the
      // collector holds an operand for three cycles at most. They are chosen before placement
      // decides whether the stage frees, and granted only if it does.
      assign ahead_direct[c] = take & ~skid_valid_reg & (last_start_reg[c] <= 5'd3);
      assign ahead_grant[c*3+:3] = ahead_pick[c*3+:3] & {3{main_free}};

      // READ AHEAD
      // Of two lane-local operands in one bank, the one not being chained is read in the next
      // cycle into the collector, so the chained one alone keeps its read in the cycle after the
      // write and the group-op can still start two cycles after that write.
      wire [2:0] in_shape = in_gop[`BV_GOP_SHAPE];
      wire in_widen = (in_shape == `BV_SHAPE_WIDEN) | (in_shape == `BV_SHAPE_WIDEN_W);
      wire in_cross1 = in_widen | (in_shape == `BV_SHAPE_NARROW);
      wire in_cross2 = (in_shape == `BV_SHAPE_WIDEN) | (in_shape == `BV_SHAPE_EXT);
      wire in_post = (in_shape == `BV_SHAPE_NARROW) | (in_shape == `BV_SHAPE_MASKGEN);
      wire in_rd1 = in_gop[`BV_GOP_RD1] & ~in_gop[`BV_GOP_Z1];
      wire in_rd2 = in_gop[`BV_GOP_RD2] & ~in_gop[`BV_GOP_Z2];
      wire in_mask = in_gop[`BV_GOP_RDM] & ~in_gop[`BV_GOP_ZM];
      wire in_any_cross = (in_rd1 & in_cross1) | (in_rd2 & in_cross2) | in_mask;
      wire [2:0] local_en = {
        in_gop[`BV_GOP_RDOLD] & ~in_gop[`BV_GOP_ZOLD] & ~in_post,
        in_rd2 & ~in_cross2,
        in_rd1 & ~in_cross1
      } & {3{~in_any_cross}};
      wire [5:0] old_preg = in_gop[`BV_GOP_POLD];
      wire [5:0] vs2_preg = in_gop[`BV_GOP_P2];
      wire [5:0] vs1_preg = in_gop[`BV_GOP_P1];
      wire [1:0] old_bank = old_preg[1:0] + in_gop[`BV_GOP_GD];
      wire [1:0] vs2_bank = vs2_preg[1:0] + in_gop[`BV_GOP_G2];
      wire [1:0] vs1_bank = vs1_preg[1:0] + in_gop[`BV_GOP_G1];
      wire [5:0] local_bank = {old_bank, vs2_bank, vs1_bank};
      wire [17:0] local_addr = {old_preg, vs2_preg, vs1_preg};
      wire [2:0] chained;
      wire [2:0] ahead_set;
      wire [7:0] ahead_place;
      genvar k;
      for (k = 0; k < 3; k = k + 1) begin : g_operand
        wire [1:0] bank = local_bank[k*2+:2];
        // compared in every bank while the bank is summed
        wire [3:0] written = {
          wr_next_en[3] & (wr_next_addr[18+:6] == local_addr[k*6+:6]),
          wr_next_en[2] & (wr_next_addr[12+:6] == local_addr[k*6+:6]),
          wr_next_en[1] & (wr_next_addr[6+:6] == local_addr[k*6+:6]),
          wr_next_en[0] & (wr_next_addr[0+:6] == local_addr[k*6+:6])
        };
        assign chained[k] = written[bank];
      end
      assign {ahead_place, ahead_set} = ahead_choice(
          local_en, local_en & chained, local_bank, ahead_blocked
      );
      assign ahead_want[c*3+:3] = ahead_set & {3{ahead_direct[c]}};
      assign stage_next_ahead[c*8+:8] = ahead_place;
      assign stage_ahead_chained[c] = |(local_en & chained);
      assign stage_ahead_take[c] = |ahead_pick[c*3+:3];
      assign ahead_bank[c*6+:6] = local_bank;
      assign ahead_addr[c*18+:18] = local_addr;
    end
  endgenerate

  // A class takes its whole read-ahead set or none of it, in class order, one read per bank.
  // The clashes between classes are found in parallel.
  reg [NCLS*4-1:0] ahead_need;
  reg [NCLS-1:0] ahead_ok;
  integer ac0;
  integer ac1;
  integer ak;

  always @(*) begin
    ahead_pick = {NCLS * 3{1'b0}};
    ahead_need = {NCLS * 4{1'b0}};
    ahead_ok   = {NCLS{1'b0}};
    for (ac0 = 0; ac0 < NCLS; ac0 = ac0 + 1) begin
      for (ak = 0; ak < 3; ak = ak + 1) begin
        if (ahead_want[ac0*3+ak])
          ahead_need[ac0*4+:4] = ahead_need[ac0*4+:4] | (4'd1 << ahead_bank[(ac0*3+ak)*2+:2]);
      end
    end
    // The chosen sets already keep clear of the blocked banks.
    for (ac0 = 0; ac0 < NCLS; ac0 = ac0 + 1) begin
      ahead_ok[ac0] = 1'b1;
      for (ac1 = 0; ac1 < ac0; ac1 = ac1 + 1) begin
        ahead_ok[ac0] = ahead_ok[ac0] &
                        ~(ahead_ok[ac1] & |(ahead_need[ac0*4+:4] & ahead_need[ac1*4+:4]));
      end
      ahead_pick[ac0*3+:3] = ahead_want[ac0*3+:3] & {3{ahead_ok[ac0]}};
    end
  end


  // GROUP-OP PATTERNS
  localparam FORMS = 9;  // start forms per class, see bv_seq_place
  wire [NCLS*8-1:0] pattern_rd_en;
  wire [NCLS*40-1:0] pattern_rd_off;
  wire [NCLS*16-1:0] pattern_rd_bank;
  wire [NCLS*48-1:0] pattern_rd_addr;
  wire [NCLS*3-1:0] pattern_route_en;
  wire [NCLS*15-1:0] pattern_route_off;
  wire [NCLS*6-1:0] pattern_route_bank;
  wire [NCLS*4-1:0] pattern_wr_en;
  wire [NCLS*20-1:0] pattern_wr_off;
  wire [NCLS*8-1:0] pattern_wr_bank;
  wire [NCLS*16-1:0] pattern_wr_src;
  wire [NCLS*4-1:0] pattern_wr_old_en;
  wire [NCLS*8-1:0] pattern_wr_old_bank;
  wire [NCLS*4-1:0] pattern_wr_wake;
  wire [NCLS-1:0] pattern_unit_write;
  wire [NCLS-1:0] pattern_divide;
  wire [NCLS*5-1:0] pattern_start;
  wire [NCLS*5-1:0] pattern_rd_last;
  wire [NCLS*5-1:0] pattern_wr_last;
  wire [NCLS-1:0] pattern_last;
  localparam FIELD_W = `BV_LFU_MASKED + 1;
  wire [NCLS*FIELD_W-1:0] pattern_fu_field;
  wire [NCLS*9*15-1:0] pattern_operands;
  wire [NCLS*9-1:0] pattern_forms_ok;
  wire [NCLS*8-1:0] pattern_rd_local;
  wire [NCLS*15-1:0] pattern_route_param;
  wire [NCLS*24-1:0] pattern_post_info;
  wire [NCLS*H*4-1:0] pattern_rd_local_mask;
  wire [NCLS*H*4-1:0] pattern_rd_other_mask;
  wire [NCLS*H*4-1:0] pattern_wr_unit_mask;
  wire [NCLS*H*4-1:0] pattern_wr_rest_mask;
  wire [NCLS*H-1:0] pattern_xw_mask;
  wire [NCLS*H-1:0] pattern_fu_mask;
  wire [NCLS*3*H-1:0] pattern_route_mask;
  wire [NCLS*4-1:0] pattern_rd_next;
  wire [NCLS*H*4-1:0] pattern_full_local_mask;
  wire [NCLS*H*4-1:0] pattern_full_other_mask;
  wire [NCLS*H*4-1:0] pattern_full_unit_mask;
  wire [NCLS*H*4-1:0] pattern_full_rest_mask;
  wire [NCLS*H-1:0] pattern_full_xw_mask;
  wire [NCLS*H-1:0] pattern_full_fu_mask;
  wire [NCLS*16-1:0] pattern_ahead_mask;
  wire [NCLS-1:0] pattern_ahead_use;
  wire [NCLS*3-1:0] pattern_ahead_shift;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_pattern
      bv_seq_pattern #(
          .CLS(c)
      ) u_pattern (
          .clk          (clk),
          .s_load       (stage_load[c]),
          .s_gop        (stage_next_gop[c*`BV_GOP_W+:`BV_GOP_W]),
          .s_ahead      (stage_next_ahead[c*8+:8]),
          .s_ahead_chained(stage_ahead_chained[c]),
          .s_ahead_take (stage_ahead_take[c]),
          .s_age        (stage_age[c*2+:2]),
          .s_last_start (last_start_reg[c]),
          .m_rd_en      (pattern_rd_en[c*8+:8]),
          .m_rd_off     (pattern_rd_off[c*40+:40]),
          .m_rd_bank    (pattern_rd_bank[c*16+:16]),
          .m_rd_addr    (pattern_rd_addr[c*48+:48]),
          .m_route_en   (pattern_route_en[c*3+:3]),
          .m_route_off  (pattern_route_off[c*15+:15]),
          .m_route_bank (pattern_route_bank[c*6+:6]),
          .m_wr_en      (pattern_wr_en[c*4+:4]),
          .m_wr_off     (pattern_wr_off[c*20+:20]),
          .m_wr_bank    (pattern_wr_bank[c*8+:8]),
          .m_wr_src     (pattern_wr_src[c*16+:16]),
          .m_wr_old_en  (pattern_wr_old_en[c*4+:4]),
          .m_wr_old_bank(pattern_wr_old_bank[c*8+:8]),
          .m_wr_wake    (pattern_wr_wake[c*4+:4]),
          .m_unit_write (pattern_unit_write[c]),
          .m_divide     (pattern_divide[c]),
          .m_start      (pattern_start[c*5+:5]),
          .m_rd_last    (pattern_rd_last[c*5+:5]),
          .m_wr_last    (pattern_wr_last[c*5+:5]),
          .m_last       (pattern_last[c]),
          .m_fu_field   (pattern_fu_field[c*FIELD_W+:FIELD_W]),
          .m_operands   (pattern_operands[c*135+:135]),
          .m_forms_ok   (pattern_forms_ok[c*9+:9]),
          .m_rd_local   (pattern_rd_local[c*8+:8]),
          .m_route_param(pattern_route_param[c*15+:15]),
          .m_post_info  (pattern_post_info[c*24+:24]),
          .m_rd_local_mask(pattern_rd_local_mask[c*H*4+:H*4]),
          .m_rd_other_mask(pattern_rd_other_mask[c*H*4+:H*4]),
          .m_wr_unit_mask(pattern_wr_unit_mask[c*H*4+:H*4]),
          .m_wr_rest_mask(pattern_wr_rest_mask[c*H*4+:H*4]),
          .m_xw_mask    (pattern_xw_mask[c*H+:H]),
          .m_fu_mask    (pattern_fu_mask[c*H+:H]),
          .m_route_mask (pattern_route_mask[c*3*H+:3*H]),
          .m_full_local_mask(pattern_full_local_mask[c*H*4+:H*4]),
          .m_full_other_mask(pattern_full_other_mask[c*H*4+:H*4]),
          .m_full_unit_mask(pattern_full_unit_mask[c*H*4+:H*4]),
          .m_full_rest_mask(pattern_full_rest_mask[c*H*4+:H*4]),
          .m_full_xw_mask(pattern_full_xw_mask[c*H+:H]),
          .m_full_fu_mask(pattern_full_fu_mask[c*H+:H]),
          .m_ahead_mask (pattern_ahead_mask[c*16+:16]),
          .m_ahead_use  (pattern_ahead_use[c]),
          .m_ahead_shift(pattern_ahead_shift[c*3+:3]),
          .m_rd_next    (pattern_rd_next[c*4+:4])
      );
    end
  endgenerate

  integer rn;

  always @(*) begin
    stage_rd_next = 4'd0;
    for (rn = 0; rn < NCLS; rn = rn + 1) begin
      if (stage_valid[rn]) stage_rd_next = stage_rd_next | pattern_rd_next[rn*4+:4];
    end
  end

  // PLACEMENT
  wire [NCLS-1:0] track_room;
  wire [NCLS*4-1:0] form_taken;
  wire [NCLS*4-1:0] delay;
  wire [NCLS*3-1:0] delay_pick;
  wire [NCLS*2-1:0] late;
  // the integer class's start above the slot ring is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NCLS*5-1:0] start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NCLS*H*4-1:0] take_rd_en;
  wire [NCLS*H*24-1:0] take_rd_addr;
  wire [NCLS*H*4-1:0] take_wr_en;
  wire [NCLS*H*24-1:0] take_wr_addr;
  wire [NCLS*H*4-1:0] take_wr_wake;
  wire [NCLS*H*20-1:0] take_wr_rob;
  wire [NCLS*H-1:0] take_fu;
  wire [NCLS*H-1:0] take_xw;
  wire [NCLS*3*H-1:0] take_route_en;
  wire [NCLS*3*H*2-1:0] take_route_bank;
  wire [NCLS*6-1:0] stage_pd;
  wire [NCLS*5-1:0] stage_rob;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_stage_fields
      assign stage_pd[c*6+:6]  = stage_gop[c*`BV_GOP_W+147+:6];
      assign stage_rob[c*5+:5] = stage_gop[c*`BV_GOP_W+32+:5];
    end
  endgenerate

  bv_seq_place u_place (
      .s_valid       (stage_valid),
      .s_killed      (stage_killed),
      .s_pd          (stage_pd),
      .s_rob         (stage_rob),
      .s_rd_en       (pattern_rd_en),
      .s_rd_off      (pattern_rd_off),
      .s_rd_bank     (pattern_rd_bank),
      .s_rd_addr     (pattern_rd_addr),
      .s_rd_local    (pattern_rd_local),
      .s_route_en    (pattern_route_en),
      .s_route_off   (pattern_route_off),
      .s_route_bank  (pattern_route_bank),
      .s_rd_local_mask(pattern_rd_local_mask),
      .s_rd_other_mask(pattern_rd_other_mask),
      .s_wr_unit_mask(pattern_wr_unit_mask),
      .s_wr_rest_mask(pattern_wr_rest_mask),
      .s_xw_mask     (pattern_xw_mask),
      .s_fu_mask     (pattern_fu_mask),
      .s_route_mask  (pattern_route_mask),
      .s_full_local_mask(pattern_full_local_mask),
      .s_full_other_mask(pattern_full_other_mask),
      .s_full_unit_mask(pattern_full_unit_mask),
      .s_full_rest_mask(pattern_full_rest_mask),
      .s_full_xw_mask(pattern_full_xw_mask),
      .s_full_fu_mask(pattern_full_fu_mask),
      .s_ahead_mask  (pattern_ahead_mask),
      .s_ahead_use   (pattern_ahead_use),
      .s_ahead_shift (pattern_ahead_shift),
      .s_wr_en       (pattern_wr_en),
      .s_wr_off      (pattern_wr_off),
      .s_wr_bank     (pattern_wr_bank),
      .s_wr_wake     (pattern_wr_wake),
      .s_unit_write  (pattern_unit_write),
      .s_divide      (pattern_divide),
      .s_start       (pattern_start),
      .s_last        (pattern_last),
      .s_forms_ok    (pattern_forms_ok),
      .s_rd_blocked  (rd_blocked),
      .s_wr_blocked  (wr_blocked),
      .s_xw_busy     (xw_busy_reg),
      .s_fu_busy     (fu_busy_reg),
      .s_route_busy  (route_en_reg),
      .s_divider_busy(divider_busy),
      .s_track_room  (track_room),
      .m_accept      (accept),
      .m_form        (form_taken),
      .m_delay       (delay),
      .m_delay_pick  (delay_pick),
      .m_late        (late),
      .m_start       (start),
      .m_rd_en       (take_rd_en),
      .m_rd_addr     (take_rd_addr),
      .m_wr_en       (take_wr_en),
      .m_wr_addr     (take_wr_addr),
      .m_wr_wake     (take_wr_wake),
      .m_wr_rob      (take_wr_rob),
      .m_fu          (take_fu),
      .m_xw          (take_xw),
      .m_route_en    (take_route_en),
      .m_route_bank  (take_route_bank)
  );

  // START SLOT RING
  reg [2:0] slot_reg;
  wire [2:0] pop_slot = slot_reg + 3'd1;
  wire [NCLS*3-1:0] push_slot;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_push
      // summed for every delay before the delay is known
      wire [2:0] slot_base = slot_reg + pattern_start[c*5+:3];
      assign push_slot[c*3+:3] = ({3{delay_pick[c*3]}} & slot_base) |
                                 ({3{delay_pick[c*3+1]}} & (slot_base + 3'd1)) |
                                 ({3{delay_pick[c*3+2]}} & (slot_base + 3'd2));
    end
  endgenerate

  // Routed operands land in the start slot of their group-op.
  reg [NCLS*3*H*3-1:0] take_route_slot;
  integer rs;

  always @(*) begin
    take_route_slot = {NCLS * 3 * H * 3{1'b0}};
    for (rs = 0; rs < NCLS * 3 * H; rs = rs + 1) begin
      if (take_route_en[rs]) take_route_slot[rs*3+:3] = push_slot[(rs/(3*H))*3+:3];
    end
  end

  // RESERVATION UPDATE
  reg [H*4-1:0] add_rd_en;
  reg [H*4*6-1:0] add_rd_addr;
  reg [H*4-1:0] add_wr_en;
  reg [H*4*6-1:0] add_wr_addr;
  reg [H*4-1:0] add_wr_wake;
  reg [H*4*5-1:0] add_wr_rob;
  reg [H*4-1:0] add_wr_killable;
  reg [H*4-1:0] add_wr_killed;  // taken in the cycle its kill is applied
  reg [NCLS*H-1:0] add_fu;
  reg [NCLS*H-1:0] add_xw;
  reg [9*H-1:0] add_route_en;
  reg [9*H*2-1:0] add_route_bank;
  reg [9*H*3-1:0] add_route_slot;
  integer ac;
  integer ap;
  integer ab;
  integer entry;

  always @(*) begin
    add_rd_en       = {H * 4{1'b0}};
    add_rd_addr     = {H * 4 * 6{1'b0}};
    add_wr_en       = {H * 4{1'b0}};
    add_wr_addr     = {H * 4 * 6{1'b0}};
    add_wr_wake     = {H * 4{1'b0}};
    add_wr_rob      = {H * 4 * 5{1'b0}};
    add_wr_killable = {H * 4{1'b0}};
    add_wr_killed   = {H * 4{1'b0}};
    add_fu          = {NCLS * H{1'b0}};
    add_xw          = {NCLS * H{1'b0}};
    add_route_en    = {9 * H{1'b0}};
    add_route_bank  = {9 * H * 2{1'b0}};
    add_route_slot  = {9 * H * 3{1'b0}};
    entry           = 0;

    // central ports, held divider results and reads ahead, bank by bank
    for (ab = 0; ab < 4; ab = ab + 1) begin
      entry = CW_LAT * 4 + ab;
      if (ld_wr_go && ld_wr_bank == ab) begin
        add_wr_en[entry] = 1'b1;
        add_wr_addr[entry*6+:6] = add_wr_addr[entry*6+:6] | s_ld_wr_preg;
        add_wr_wake[entry] = add_wr_wake[entry] | s_ld_wr_final;
      end
      if (pm_wr_go && pm_wr_bank == ab) begin
        add_wr_en[entry] = 1'b1;
        add_wr_addr[entry*6+:6] = add_wr_addr[entry*6+:6] | s_pm_wr_preg;
        add_wr_wake[entry] = add_wr_wake[entry] | s_pm_wr_final;
      end
      for (ap = 0; ap < 2; ap = ap + 1) begin
        if (divider_grant[ap] && divider_request_bank[ap*2+:2] == ab) begin
          add_wr_en[entry] = 1'b1;
          add_wr_addr[entry*6+:6] = add_wr_addr[entry*6+:6] | divider_pd[ap*6+:6];
          add_wr_wake[entry] = 1'b1;
          add_wr_rob[entry*5+:5] = add_wr_rob[entry*5+:5] | divider_rob[ap*5+:5];
          add_wr_killable[entry] = 1'b1;
          add_wr_killed[entry] = add_wr_killed[entry] | kill_vec[divider_rob[ap*5+:5]];
        end
      end

      if (pm_wr_go && s_pm_wr_old && pm_old_bank == ab) begin
        add_rd_en[8+ab] = 1'b1;
        add_rd_addr[(8+ab)*6+:6] = add_rd_addr[(8+ab)*6+:6] | s_pm_wr_old_preg;
      end

      entry = 4 + ab;
      if (ld_rd_go && !s_ld_rd_zero && ld_rd_bank == ab) begin
        add_rd_en[entry] = 1'b1;
        add_rd_addr[entry*6+:6] = add_rd_addr[entry*6+:6] | s_ld_rd_preg;
      end
      if (st_rd_go && !s_st_rd_zero && st_rd_bank == ab) begin
        add_rd_en[entry] = 1'b1;
        add_rd_addr[entry*6+:6] = add_rd_addr[entry*6+:6] | s_st_rd_preg;
      end
      if (pm_rd_go && !s_pm_rd_zero && pm_rd_banks[ab]) begin
        add_rd_en[entry] = 1'b1;
        add_rd_addr[entry*6+:6] = add_rd_addr[entry*6+:6] | s_pm_rd_preg;
      end
      for (ap = 0; ap < NCLS * 3; ap = ap + 1) begin
        if (ahead_grant[ap] && ahead_bank[ap*2+:2] == ab) begin
          add_rd_en[entry] = 1'b1;
          add_rd_addr[entry*6+:6] = add_rd_addr[entry*6+:6] | ahead_addr[ap*6+:6];
        end
      end
    end

    // group-ops, each entry filled by at most one source
    for (ac = 0; ac < NCLS; ac = ac + 1) begin
      add_rd_en       = add_rd_en | take_rd_en[ac*H*4+:H*4];
      add_rd_addr     = add_rd_addr | take_rd_addr[ac*H*24+:H*24];
      add_wr_en       = add_wr_en | take_wr_en[ac*H*4+:H*4];
      add_wr_addr     = add_wr_addr | take_wr_addr[ac*H*24+:H*24];
      add_wr_wake     = add_wr_wake | take_wr_wake[ac*H*4+:H*4];
      add_wr_rob      = add_wr_rob | take_wr_rob[ac*H*20+:H*20];
      add_wr_killable = add_wr_killable | take_wr_en[ac*H*4+:H*4];
      add_wr_killed   = add_wr_killed | (take_wr_en[ac*H*4+:H*4] & {H * 4{stage_killed_next[ac]}});
    end
    add_fu = take_fu;
    add_xw = take_xw;
    add_route_en = take_route_en;
    add_route_bank = take_route_bank;
    add_route_slot = take_route_slot;
  end

  // Slots taken this cycle by each kind of source, kept apart by construction. Only the bound
  // checker reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [3:0] ahead_next_banks;
  integer an;

  always @(*) begin
    ahead_next_banks = 4'd0;
    for (an = 0; an < NCLS * 3; an = an + 1) begin
      if (ahead_grant[an]) ahead_next_banks = ahead_next_banks | (4'd1 << ahead_bank[an*2+:2]);
    end
  end

  wire [3:0] central_next_banks = rd_busy4 & ~rd_busy1;
  wire [3:0] placed_next_banks = take_rd_en[4+:4] | take_rd_en[H*4+4+:4] | take_rd_en[2*H*4+4+:4];
  wire [3:0] central_second_banks = (pm_wr_go & s_pm_wr_old) ? (4'd1 << pm_old_bank) : 4'd0;
  wire [3:0] placed_second_banks = take_rd_en[8+:4] | take_rd_en[H*4+8+:4] |
                                   take_rd_en[2*H*4+8+:4];
  wire [3:0] central_write_banks = (ld_wr_go ? (4'd1 << ld_wr_bank) : 4'd0) |
                                   (pm_wr_go ? (4'd1 << pm_wr_bank) : 4'd0);
  wire [3:0] divider_write_banks = (divider_grant[0] ? (4'd1 << divider_request_bank[1:0]) : 4'd0) |
                                   (divider_grant[1] ? (4'd1 << divider_request_bank[3:2]) : 4'd0);
  wire [3:0] placed_write_banks = take_wr_en[CW_LAT*4+:4] | take_wr_en[H*4+CW_LAT*4+:4] |
                                  take_wr_en[2*H*4+CW_LAT*4+:4];
  /* verilator lint_on UNUSEDSIGNAL */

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
                              ~(wr_killable_reg[ke+4] & kill_vec[wr_rob_reg[(ke+4)*5+:5]])) |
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
  reg pay_ld_reg;
  reg [1:0] pay_ld_bank_reg;
  reg pay_pm_reg;
  reg [1:0] pay_pm_bank_reg;
  reg pay_pm_old_reg;
  reg [1:0] pay_pm_old_bank_reg;
  reg [1:0] pay_div_reg;
  reg [3:0] pay_div_bank_reg;

  always @(posedge clk) begin
    if (rst) begin
      pay_accept_reg <= {NCLS{1'b0}};
      pay_ld_reg     <= 1'b0;
      pay_pm_reg     <= 1'b0;
      pay_div_reg    <= 2'd0;
    end else begin
      pay_accept_reg <= accept;
      pay_ld_reg     <= ld_wr_go;
      pay_pm_reg     <= pm_wr_go;
      pay_div_reg    <= divider_grant;
    end
    pay_delay_reg       <= delay_pick;
    pay_late_reg        <= late;
    pay_unit_reg        <= pattern_unit_write;
    pay_en_reg          <= pattern_wr_en;
    pay_off_reg         <= pattern_wr_off;
    pay_bank_reg        <= pattern_wr_bank;
    pay_src_reg         <= pattern_wr_src;
    pay_old_en_reg      <= pattern_wr_old_en;
    pay_old_bank_reg    <= pattern_wr_old_bank;
    pay_ld_bank_reg     <= ld_wr_bank;
    pay_pm_bank_reg     <= pm_wr_bank;
    pay_pm_old_reg      <= s_pm_wr_old;
    pay_pm_old_bank_reg <= pm_old_bank;
    pay_div_bank_reg    <= divider_request_bank;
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
      if (pay_ld_reg && pay_ld_bank_reg == pe % 4)
        pend_src[pe*4+:4] = pend_src[pe*4+:4] | `BV_WSRC_LD;
      if (pay_pm_reg && pay_pm_bank_reg == pe % 4) begin
        pend_src[pe*4+:4] = pend_src[pe*4+:4] | `BV_WSRC_PM;
        pend_old_en[pe] = pay_pm_old_reg;
        pend_old_bank[pe*2+:2] = pay_pm_old_reg ? pay_pm_old_bank_reg : 2'd0;
      end
      if (pay_div_reg[0] && pay_div_bank_reg[1:0] == pe % 4)
        pend_src[pe*4+:4] = pend_src[pe*4+:4] | `BV_WSRC_DIV;
      if (pay_div_reg[1] && pay_div_bank_reg[3:2] == pe % 4)
        pend_src[pe*4+:4] = pend_src[pe*4+:4] | `BV_WSRC_FDIV;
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
        wr_killable_reg[ke] <= add_wr_killable[ke+4] |
                               (wr_busy_reg[ke+4] & wr_killable_reg[ke+4]);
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

  // CLASS HORIZONS
  // The latest start of each class, counted down, orders the mask packer. The last read and
  // write of each placed group-op go to completion tracking a cycle later, from registers, off
  // the placement path.
  reg [NCLS-1:0] placed_reg;
  reg [NCLS-1:0] placed_first_reg;
  reg [NCLS-1:0] placed_last_reg;
  reg [NCLS-1:0] placed_held_reg;
  reg [4:0] placed_rob_reg[0:NCLS-1];
  reg [2:0] placed_idx_reg[0:NCLS-1];
  reg [4:0] placed_rd_base_reg[0:NCLS-1];
  reg [4:0] placed_wr_base_reg[0:NCLS-1];
  reg [1:0] placed_delay_reg[0:NCLS-1];
  reg [1:0] placed_late_reg[0:NCLS-1];
  reg [4:0] placed_rd_last[0:NCLS-1];
  reg [4:0] placed_wr_last[0:NCLS-1];
  reg [NCLS-1:0] start_later;
  reg [NCLS*5-1:0] start_before;
  integer hc;
  integer hd;

  // The last read and write of the group-op placed last cycle are summed from registers.
  always @(*) begin
    for (hc = 0; hc < NCLS; hc = hc + 1) begin
      placed_rd_last[hc] = placed_rd_base_reg[hc] + {3'd0, placed_delay_reg[hc]};
      placed_wr_last[hc] = placed_wr_base_reg[hc] + {3'd0, placed_delay_reg[hc]} +
                           {3'd0, placed_late_reg[hc]};
    end
  end

  // The comparison is made for every delay before the delay is known.
  always @(*) begin
    for (hc = 0; hc < NCLS; hc = hc + 1) begin
      start_later[hc] = 1'b0;
      start_before[hc*5+:5] = 5'd0;
      for (hd = 0; hd < 3; hd = hd + 1) begin
        start_later[hc] = start_later[hc] |
                          (delay_pick[hc*3+hd] & (pattern_start[hc*5+:5] + hd > last_start_reg[hc]));
        start_before[hc*5+:5] = start_before[hc*5+:5] |
                                ({5{delay_pick[hc*3+hd]}} & (pattern_start[hc*5+:5] + hd[4:0] - 5'd1));
      end
    end
  end

  always @(posedge clk) begin
    for (hc = 0; hc < NCLS; hc = hc + 1) begin
      if (rst) begin
        last_start_reg[hc] <= 5'd0;
        placed_reg[hc] <= 1'b0;
      end else begin
        if (accept[hc] && start_later[hc]) last_start_reg[hc] <= start_before[hc*5+:5];
        else if (last_start_reg[hc] != 5'd0) last_start_reg[hc] <= last_start_reg[hc] - 5'd1;
        placed_reg[hc] <= accept[hc] & ~stage_killed_next[hc];
      end
      placed_first_reg[hc] <= stage_gop[hc*`BV_GOP_W+76];
      placed_last_reg[hc] <= pattern_last[hc];
      placed_held_reg[hc] <= pattern_divide[hc];
      placed_rob_reg[hc] <= stage_gop[hc*`BV_GOP_W+32+:5];
      placed_idx_reg[hc] <= stage_gop[hc*`BV_GOP_W+68+:3];
      placed_rd_base_reg[hc] <= pattern_rd_last[hc*5+:5];
      placed_wr_base_reg[hc] <= pattern_wr_last[hc*5+:5];
      placed_delay_reg[hc] <= delay[hc*4+:2];
      placed_late_reg[hc] <= late[hc*2+:2];
    end
  end

  // START SLOTS
  // A class starts at most one group-op a cycle, so its payload waits in the slot of its start
  // cycle. Eight slots suffice while no group-op starts more than nine cycles after placement.
  // mask channels use 32 of their 128 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9*128-1:0] route_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9*15-1:0] route_param;
  wire [NCLS-1:0] pop;
  wire [NCLS*FU_W-1:0] head_field;
  wire [NCLS*5-1:0] head_rob;
  wire [NCLS*24-1:0] head_post;
  reg [FU_W-1:0] fu_now_reg[0:NCLS-1];
  wire [NCLS*4*`BV_LXOP_W-1:0] xop_next;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_slot
      reg [FU_W-1:0] field_mem[0:7];
      reg [4:0] rob_mem[0:7];
      reg [14:0] param_mem[0:7];
      reg [23:0] post_mem[0:7];
      reg [31:0] mask_mem[0:7];
      reg [127:0] x1_mem[0:7];
      reg [127:0] x2_mem[0:7];
      wire [2:0] route_now;
      wire [8:0] route_slot;
      wire [2:0] slot_in = push_slot[c*3+:3];
      wire [14:0] operands_taken = pattern_operands[(c*FORMS+form_taken[c*4+:4])*15+:15];
      genvar ch;
      genvar ln;

      for (ch = 0; ch < 3; ch = ch + 1) begin : g_route
        assign route_now[ch] = route_en_reg[(c*3+ch)*H];
        assign route_slot[ch*3+:3] = route_slot_reg[((c*3+ch)*H)*3+:3];
        assign route_param[(c*3+ch)*15+:15] = param_mem[route_slot[ch*3+:3]];
      end

      // A routed operand is kept with a flag that the push clears, so a push writes three flags
      // and not the operands themselves.
      reg [7:0] routed_reg[0:2];
      integer rf;

      always @(posedge clk) begin
        if (route_now[0]) mask_mem[route_slot[2:0]] <= route_data[(c*3)*128+:32];
        if (route_now[1]) x1_mem[route_slot[5:3]] <= route_data[(c*3+1)*128+:128];
        if (route_now[2]) x2_mem[route_slot[8:6]] <= route_data[(c*3+2)*128+:128];
        if (accept[c]) begin
          field_mem[slot_in] <= {operands_taken, pattern_fu_field[c*FIELD_W+:FIELD_W]};
          rob_mem[slot_in]   <= stage_gop[c*`BV_GOP_W+32+:5];
          param_mem[slot_in] <= pattern_route_param[c*15+:15];
          post_mem[slot_in]  <= pattern_post_info[c*24+:24];
        end
        // A payload may be pushed into the slot whose payload starts next; the push wins
        for (rf = 0; rf < 8; rf = rf + 1) begin
          if (accept[c] && slot_in == rf[2:0]) begin
            routed_reg[0][rf] <= 1'b0;
            routed_reg[1][rf] <= 1'b0;
            routed_reg[2][rf] <= 1'b0;
          end else begin
            if (route_now[0] && route_slot[2:0] == rf[2:0]) routed_reg[0][rf] <= 1'b1;
            if (route_now[1] && route_slot[5:3] == rf[2:0]) routed_reg[1][rf] <= 1'b1;
            if (route_now[2] && route_slot[8:6] == rf[2:0]) routed_reg[2][rf] <= 1'b1;
          end
        end
      end

      // Operands routed in the pop cycle bypass their slot
      wire [31:0] mask_head = (route_now[0] && route_slot[2:0] == pop_slot) ?
          route_data[(c*3)*128+:32] : ({32{routed_reg[0][pop_slot]}} & mask_mem[pop_slot]);
      wire [127:0] x1_head = (route_now[1] && route_slot[5:3] == pop_slot) ?
          route_data[(c*3+1)*128+:128] : ({128{routed_reg[1][pop_slot]}} & x1_mem[pop_slot]);
      wire [127:0] x2_head = (route_now[2] && route_slot[8:6] == pop_slot) ?
          route_data[(c*3+2)*128+:128] : ({128{routed_reg[2][pop_slot]}} & x2_mem[pop_slot]);

      // A start whose micro-op is killed while it waits here does not reach the lanes, so a
      // divider freed by the kill cannot be restarted under a newer run.
      reg [7:0] slot_killed_reg;
      integer sk;

      always @(posedge clk) begin
        for (sk = 0; sk < 8; sk = sk + 1) begin
          if (rst) slot_killed_reg[sk] <= 1'b0;
          else if (accept[c] && slot_in == sk[2:0]) slot_killed_reg[sk] <= stage_killed_next[c];
          else if (kill_vec[rob_mem[sk]]) slot_killed_reg[sk] <= 1'b1;
        end
      end

      assign pop[c] = fu_busy_reg[c*H+1] & ~slot_killed_reg[pop_slot];
      assign head_field[c*FU_W+:FU_W] = field_mem[pop_slot];
      assign head_rob[c*5+:5] = rob_mem[pop_slot];
      assign head_post[c*24+:24] = post_mem[pop_slot];
      for (ln = 0; ln < 4; ln = ln + 1) begin : g_xop
        assign xop_next[(ln*NCLS+c)*`BV_LXOP_W+:`BV_LXOP_W] = pop[c] ? {
          x2_head[ln*32+:32], x1_head[ln*32+:32], mask_head[ln*8+:8]
        } : {`BV_LXOP_W{1'b0}};
      end
    end
  endgenerate

  integer fc;

  always @(posedge clk) begin
    if (rst) slot_reg <= 3'd0;
    else slot_reg <= slot_reg + 3'd1;
    for (fc = 0; fc < NCLS; fc = fc + 1) begin
      if (rst) begin
        fu_now_reg[fc] <= {FU_W{1'b0}};
      end else begin
        fu_now_reg[fc] <= pop[fc] ? head_field[fc*FU_W+:FU_W] : {FU_W{1'b0}};
      end
    end
  end

  // RESULT TRACKING
  // Each start is followed to the cycle its four lane results are aligned.
  localparam PD = `BV_LAT_FMA + 4;
  reg [PD-1:0] post_valid_reg[0:NCLS-1];
  reg [4:0] post_rob_reg[0:NCLS-1][0:PD-1];
  reg [23:0] post_reg[0:NCLS-1][0:PD-1];
  reg [NCLS-1:0] post_now_valid;
  reg [NCLS*24-1:0] post_now;
  reg [4:0] post_now_rob[0:NCLS-1];
  integer pn;
  integer ps;
  reg [3:0] pt;

  always @(*) begin
    for (pn = 0; pn < NCLS; pn = pn + 1) begin
      pt = ((pn == `BV_LCLS_INT) ? `BV_LAT_ALU : (pn == `BV_LCLS_MUL) ? `BV_LAT_MUL : `BV_LAT_FMA) + 3;
      post_now_valid[pn] = post_valid_reg[pn][pt];
      post_now[pn*24+:24] = post_reg[pn][pt];
      post_now_rob[pn] = post_rob_reg[pn][pt];
    end
  end

  always @(posedge clk) begin
    for (pn = 0; pn < NCLS; pn = pn + 1) begin
      if (rst) begin
        post_valid_reg[pn] <= {PD{1'b0}};
      end else begin
        post_valid_reg[pn][0] <= pop[pn] & ~kill_vec[head_rob[pn*5+:5]];
        for (ps = 1; ps < PD; ps = ps + 1) begin
          post_valid_reg[pn][ps] <= post_valid_reg[pn][ps-1] & ~kill_vec[post_rob_reg[pn][ps-1]];
        end
      end
      post_rob_reg[pn][0] <= head_rob[pn*5+:5];
      post_reg[pn][0] <= head_post[pn*24+:24];
      for (ps = 1; ps < PD; ps = ps + 1) begin
        post_rob_reg[pn][ps] <= post_rob_reg[pn][ps-1];
        post_reg[pn][ps] <= post_reg[pn][ps-1];
      end
    end
  end

  // LANE-CROSS STAGE
  reg [2:0] crd_valid_reg[0:CR_LAT-1];
  reg [2:0] crd_zero_reg[0:CR_LAT-1];
  reg [5:0] crd_bank_reg[0:CR_LAT-1];
  reg crd_whole_reg[0:CR_LAT-1];
  wire [2:0] crd_valid;
  wire [3*256-1:0] crd_data;
  wire [NCLS*4*`BV_LXW_W-1:0] xwr;
  wire [NCLS-1:0] res_vxsat;
  wire [4:0] res_fflags;
  wire [4:0] fdiv_fflags;
  integer cr;

  always @(posedge clk) begin
    if (rst) begin
      for (cr = 0; cr < CR_LAT; cr = cr + 1) crd_valid_reg[cr] <= 3'd0;
    end else begin
      crd_valid_reg[0] <= {pm_rd_go, st_rd_go, ld_rd_go};
      for (cr = 1; cr < CR_LAT; cr = cr + 1) crd_valid_reg[cr] <= crd_valid_reg[cr-1];
    end
    crd_zero_reg[0] <= {s_pm_rd_zero, s_st_rd_zero, s_ld_rd_zero};
    crd_bank_reg[0] <= {pm_rd_bank, st_rd_bank, ld_rd_bank};
    crd_whole_reg[0] <= s_pm_rd_whole;
    for (cr = 1; cr < CR_LAT; cr = cr + 1) begin
      crd_zero_reg[cr] <= crd_zero_reg[cr-1];
      crd_bank_reg[cr] <= crd_bank_reg[cr-1];
      crd_whole_reg[cr] <= crd_whole_reg[cr-1];
    end
  end

  wire [ 8:0] route_now_all;
  wire [17:0] route_bank_now;

  generate
    for (c = 0; c < 9; c = c + 1) begin : g_route_now
      assign route_now_all[c] = route_en_reg[c*H];
      assign route_bank_now[c*2+:2] = route_bank_reg[(c*H)*2+:2];
    end
  endgenerate

  bv_seq_xlane u_xlane (
      .clk          (clk),
      .rst          (rst),
      .s_lane_ret   (s_lane_ret),
      .s_route_en   (route_now_all),
      .s_route_bank (route_bank_now),
      .s_route_param(route_param),
      .m_route_data (route_data),
      .s_crd_en     (crd_valid_reg[CR_LAT-1]),
      .s_crd_zero   (crd_zero_reg[CR_LAT-1]),
      .s_crd_bank   (crd_bank_reg[CR_LAT-1]),
      .s_crd_whole  (crd_whole_reg[CR_LAT-1]),
      .m_crd_valid  (crd_valid),
      .m_crd_data   (crd_data),
      .m_crd_upper  (m_pm_rd_upper),
      .s_post_valid (post_now_valid),
      .s_post       (post_now),
      .m_xwr        (xwr),
      .m_vxsat      (res_vxsat),
      .m_fflags     (res_fflags),
      .m_fdiv_fflags(fdiv_fflags)
  );

  assign m_ld_rd_valid = crd_valid[0];
  assign m_st_rd_valid = crd_valid[1];
  assign m_pm_rd_valid = crd_valid[2];
  assign m_ld_rd_data  = crd_data[0+:256];
  assign m_st_rd_data  = crd_data[256+:256];
  assign m_pm_rd_data  = crd_data[512+:256];

  // CENTRAL WRITE DATA
  // A late write brings its data and strobes one cycle after the grant, straight into the last
  // stage, so that a result computed in that cycle still meets its slot.
  reg [287:0] ld_wr_reg[0:CW_LAT-2];
  reg [287:0] pm_wr_reg[0:CW_LAT-2];
  reg pm_wr_late_reg;
  integer cw;

  always @(posedge clk) begin
    if (rst) begin
      pm_wr_late_reg <= 1'b0;
    end else begin
      pm_wr_late_reg <= pm_wr_go & s_pm_wr_late;
    end
  end

  always @(posedge clk) begin
    ld_wr_reg[0] <= {s_ld_wr_strb, s_ld_wr_data};
    pm_wr_reg[0] <= {s_pm_wr_strb, s_pm_wr_data};
    for (cw = 1; cw < CW_LAT - 1; cw = cw + 1) begin
      ld_wr_reg[cw] <= ld_wr_reg[cw-1];
      pm_wr_reg[cw] <= pm_wr_reg[cw-1];
    end
    if (pm_wr_late_reg) pm_wr_reg[CW_LAT-2] <= {s_pm_wr_strb, s_pm_wr_data};
  end

  // SKEW CHAIN
  // Lane l runs every command l cycles after lane 0; killed writes are dropped between stages.
  reg [COMMON_W-1:0] common_reg[1:3];
  reg [19:0] chain_rob_reg[1:3];
  reg [3:0] chain_killable_reg[1:3];
  wire [COMMON_W-1:0] common[0:3];
  wire [19:0] chain_rob[0:3];
  wire [3:0] chain_killable[0:3];
  reg [COMMON_W-1:0] common_next[1:3];
  reg [SPEC_W-1:0] spec_next[0:3];
  integer sn;
  integer sb;
  integer sc;

  genvar bk;
  generate
    for (bk = 0; bk < 4; bk = bk + 1) begin : g_common
      assign common[0][`BV_LCMD_RD_LSB+bk*`BV_LRD_W+:`BV_LRD_W] = {
        rd_addr_reg[bk*6+:6], rd_busy_reg[bk]
      };
      assign common[0][`BV_LCMD_WR_LSB+bk*`BV_LWR_W+:`BV_LWR_W] = {
        wr_age_reg[bk*2+:2],
        wr_old_bank_reg[bk*2+:2],
        wr_old_en_reg[bk],
        wr_src_reg[bk*4+:4],
        wr_addr_reg[bk*6+:6],
        wr_busy_reg[bk]
      };
      assign chain_rob[0][bk*5+:5] = wr_rob_reg[bk*5+:5];
      assign chain_killable[0][bk] = wr_killable_reg[bk];
    end
    for (c = 0; c < NCLS; c = c + 1) begin : g_fu_now
      assign common[0][`BV_LCMD_FU_LSB+c*FU_W+:FU_W] = fu_now_reg[c];
    end
    for (c = 1; c < 4; c = c + 1) begin : g_chain
      assign common[c] = common_reg[c];
      assign chain_rob[c] = chain_rob_reg[c];
      assign chain_killable[c] = chain_killable_reg[c];
    end
  endgenerate

  always @(*) begin
    for (sn = 1; sn < 4; sn = sn + 1) begin
      common_next[sn] = common[sn-1];
      for (sb = 0; sb < 4; sb = sb + 1) begin
        if (chain_killable[sn-1][sb] && kill_vec[chain_rob[sn-1][sb*5+:5]]) begin
          common_next[sn][`BV_LCMD_WR_LSB+sb*`BV_LWR_W] = 1'b0;
        end
      end
    end
    for (sn = 0; sn < 4; sn = sn + 1) begin
      spec_next[sn] = {SPEC_W{1'b0}};
      for (sc = 0; sc < NCLS; sc = sc + 1) begin
        spec_next[sn][sc*`BV_LXOP_W+:`BV_LXOP_W] = xop_next[(sn*NCLS+sc)*`BV_LXOP_W+:`BV_LXOP_W];
        spec_next[sn][`BV_LCMD_XWR_LSB-COMMON_W+sc*`BV_LXW_W+:`BV_LXW_W] =
            xwr[(sc*4+sn)*`BV_LXW_W+:`BV_LXW_W];
      end
      spec_next[sn][`BV_LCMD_LDW_LSB-COMMON_W+:`BV_LCW_W] = {
        ld_wr_reg[CW_LAT-2][256+sn*8+:8], ld_wr_reg[CW_LAT-2][sn*64+:64]
      };
      spec_next[sn][`BV_LCMD_PMW_LSB-COMMON_W+:`BV_LCW_W] = {
        pm_wr_reg[CW_LAT-2][256+sn*8+:8], pm_wr_reg[CW_LAT-2][sn*64+:64]
      };
    end
  end

  always @(posedge clk) begin
    for (sn = 1; sn < 4; sn = sn + 1) begin
      if (rst) begin
        common_reg[sn] <= {COMMON_W{1'b0}};
      end else begin
        common_reg[sn] <= common_next[sn];
      end
      chain_rob_reg[sn] <= chain_rob[sn-1];
      chain_killable_reg[sn] <= chain_killable[sn-1];
    end
  end

  // Lane-specific words are built in lane-0 time and held l more cycles for lane l.
  genvar sl;
  generate
    for (sl = 0; sl < 4; sl = sl + 1) begin : g_spec
      reg [SPEC_W-1:0] spec_reg[0:sl];
      integer d;

      always @(posedge clk) begin
        if (rst) begin
          for (d = 0; d <= sl; d = d + 1) spec_reg[d] <= {SPEC_W{1'b0}};
        end else begin
          spec_reg[0] <= spec_next[sl];
          for (d = 1; d <= sl; d = d + 1) spec_reg[d] <= spec_reg[d-1];
        end
      end

      assign m_lane_cmd[sl*`BV_LCMD_W+:`BV_LCMD_W] = {spec_reg[sl], common[sl]};
    end
  endgenerate

  // WAKEUPS
  generate
    for (bk = 0; bk < 4; bk = bk + 1) begin : g_wake
      localparam [1:0] BANK = bk;
      localparam WAKE_ENTRY = `BV_WAKE_LEAD * 4 + bk;
      wire [5:0] preg = wr_addr_reg[WAKE_ENTRY*6+:6];
      assign m_wake_valid[bk] = wr_busy_reg[WAKE_ENTRY] & wr_wake_reg[WAKE_ENTRY];
      assign m_wake_preg[bk*6+:6] = preg;
      assign m_wake_group[bk*2+:2] = BANK - preg[1:0];
    end
  endgenerate

  // DIVIDERS
  // The integer divider starts through the multiply slot and the FP divider through the FP slot.
  // Each asks for a write slot at the central write offset once its result is held.
  wire [3:0] divider_slot_busy = wr_busy_reg[CW_LAT*4+:4] | central_wr_request;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_divider
      localparam CLS = (c == 0) ? `BV_LCLS_MUL : `BV_LCLS_FP;
      wire [1:0] sew = stage_gop[CLS*`BV_GOP_W+40+:2];
      wire [4:0] div_rob = stage_gop[CLS*`BV_GOP_W+32+:5];
      wire [5:0] pd = stage_gop[CLS*`BV_GOP_W+147+:6];
      wire [1:0] gd = stage_gop[CLS*`BV_GOP_W+153+:2];
      wire last = stage_gop[CLS*`BV_GOP_W+77];
      wire [3:0] ahead_request = (c == 1 && divider_request[0]) ?
          (4'd1 << divider_request_bank[1:0]) : 4'd0;

      bv_seq_div #(
          .FP(c)
      ) u_div (
          .clk           (clk),
          .rst           (rst),
          .s_kill_vec    (kill_vec),
          .s_start_valid (accept[CLS] & pattern_divide[CLS] & ~stage_killed_next[CLS]),
          .s_start_offset(pattern_start[CLS*5+:5]),
          .s_start_delay (delay_pick[CLS*3+:3]),
          .s_sew         (sew),
          .s_rob         (div_rob),
          .s_pd          (pd),
          .s_gd          (gd),
          .s_last        (last),
          .s_bank_busy   (divider_slot_busy | ahead_request),
          .m_busy        (divider_busy[c]),
          .m_request     (divider_request[c]),
          .m_waiting     (divider_waiting[c]),
          .m_request_bank(divider_request_bank[c*2+:2]),
          .m_grant       (divider_grant[c]),
          .m_pd          (divider_pd[c*6+:6]),
          .m_rob         (divider_rob[c*5+:5]),
          .m_last        (divider_last[c])
      );
    end
  endgenerate

  // COMPLETION EVENTS
  wire [NCLS-1:0] track_busy;
  reg [31:0] vxsat_reg[0:NCLS-1];
  reg [4:0] fflags_reg[0:31];

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_track
      // offsets of the group-op placed last cycle, seen from this cycle
      wire [4:0] rdone_wait = placed_rd_last[c] + 5'd3;
      wire [4:0] write_wait = placed_wr_last[c] + 5'd3;
      wire held_valid;
      wire [4:0] held_rob;

      if (c == `BV_LCLS_MUL) begin : g_int_held
        assign held_valid = divider_grant[0] & divider_last[0];
        assign held_rob   = divider_rob[4:0];
      end else if (c == `BV_LCLS_FP) begin : g_fp_held
        assign held_valid = divider_grant[1] & divider_last[1];
        assign held_rob   = divider_rob[9:5];
      end else begin : g_no_held
        assign held_valid = 1'b0;
        assign held_rob   = 5'd0;
      end

      bv_seq_track u_track (
          .clk               (clk),
          .rst               (rst),
          .s_kill_vec        (kill_vec),
          .s_place_valid     (placed_reg[c] & ~kill_vec[placed_rob_reg[c]]),
          .s_place_rob       (placed_rob_reg[c]),
          .s_place_idx       (placed_idx_reg[c]),
          .s_place_first     (placed_first_reg[c]),
          .s_place_last      (placed_last_reg[c]),
          .s_place_rdone_wait(rdone_wait),
          .s_place_write_wait(write_wait),
          .s_place_held      (placed_held_reg[c]),
          .s_held_valid      (held_valid),
          .s_held_rob        (held_rob),
          .m_room            (track_room[c]),
          .m_rdone_valid     (m_rdone_valid[c]),
          .m_rdone_rob       (m_rdone_rob[c*5+:5]),
          .m_done_valid      (m_done_valid[c]),
          .m_done_rob        (m_done_rob[c*5+:5]),
          .m_busy            (track_busy[c])
      );

      assign m_done_vxsat[c] = vxsat_reg[c][m_done_rob[c*5+:5]];
      assign m_done_fflags[c*5+:5] = (c == `BV_LCLS_FP) ? fflags_reg[m_done_rob[c*5+:5]] : 5'd0;
    end
  endgenerate

  // FP divider flags are taken from the aligned lane returns of the held write.
  reg [FDIV_FLAGS_LAT-1:0] fdiv_valid_reg;
  reg [4:0] fdiv_rob_reg[0:FDIV_FLAGS_LAT-1];
  integer fd;

  always @(posedge clk) begin
    if (rst) begin
      fdiv_valid_reg <= {FDIV_FLAGS_LAT{1'b0}};
    end else begin
      fdiv_valid_reg[0] <= divider_grant[1] & ~kill_vec[divider_rob[9:5]];
      for (fd = 1; fd < FDIV_FLAGS_LAT; fd = fd + 1) begin
        fdiv_valid_reg[fd] <= fdiv_valid_reg[fd-1] & ~kill_vec[fdiv_rob_reg[fd-1]];
      end
    end
    fdiv_rob_reg[0] <= divider_rob[9:5];
    for (fd = 1; fd < FDIV_FLAGS_LAT; fd = fd + 1) fdiv_rob_reg[fd] <= fdiv_rob_reg[fd-1];
  end

  wire fdiv_now = fdiv_valid_reg[FDIV_FLAGS_LAT-1];
  wire [4:0] fdiv_now_rob = fdiv_rob_reg[FDIV_FLAGS_LAT-1];
  integer ec;
  integer er;

  always @(posedge clk) begin
    for (ec = 0; ec < NCLS; ec = ec + 1) begin
      for (er = 0; er < 32; er = er + 1) begin
        if (rst || kill_vec[er]) begin
          vxsat_reg[ec][er] <= 1'b0;
        end else if (post_now_valid[ec] && post_now_rob[ec] == er[4:0] && res_vxsat[ec]) begin
          vxsat_reg[ec][er] <= 1'b1;
        end else if (m_done_valid[ec] && m_done_rob[ec*5+:5] == er[4:0]) begin
          vxsat_reg[ec][er] <= 1'b0;
        end
      end
    end
    // A done report clears the flags it carries, and flags of a later micro-op of the same
    // instruction that arrive in that cycle are kept for its own report.
    for (er = 0; er < 32; er = er + 1) begin
      if (rst || kill_vec[er]) begin
        fflags_reg[er] <= 5'd0;
      end else begin
        fflags_reg[er] <=
            ((m_done_valid[`BV_LCLS_FP] && m_done_rob[`BV_LCLS_FP*5+:5] == er[4:0]) ? 5'd0 : fflags_reg[er]) |
            ((post_now_valid[`BV_LCLS_FP] && post_now_rob[`BV_LCLS_FP] == er[4:0]) ? res_fflags : 5'd0) |
            ((fdiv_now && fdiv_now_rob == er[4:0]) ? fdiv_fflags : 5'd0);
      end
    end
  end

  // IDLE
  reg busy_any;
  integer il;
  integer ib;
  integer ic;

  always @(*) begin
    busy_any = (|stage_valid) | (|rd_busy_reg) | (|wr_busy_reg) | (|fu_busy_reg) |
               (|route_en_reg) | (|crd_valid) | (|track_busy) | (|divider_busy) |
               (|fdiv_valid_reg);
    for (il = 0; il < CR_LAT; il = il + 1) begin
      busy_any = busy_any | (|crd_valid_reg[il]);
    end
    for (ic = 0; ic < NCLS; ic = ic + 1) begin
      busy_any = busy_any | (|post_valid_reg[ic]) | fu_now_reg[ic][`BV_LFU_VALID];
    end
    for (il = 1; il < 4; il = il + 1) begin
      for (ib = 0; ib < 4; ib = ib + 1) begin
        busy_any = busy_any | common_reg[il][`BV_LCMD_RD_LSB+ib*`BV_LRD_W] |
                   common_reg[il][`BV_LCMD_WR_LSB+ib*`BV_LWR_W];
      end
      for (ic = 0; ic < NCLS; ic = ic + 1) begin
        busy_any = busy_any | common_reg[il][`BV_LCMD_FU_LSB+ic*FU_W];
      end
    end
  end

  assign m_idle = ~busy_any;

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
