// Input stage of the three lane classes and the choice of their reads ahead.
`include "bv_defs.vh"

module bv_seq_stage (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire [          `BV_LANE_CLASSES-1:0] s_gop_valid,
    output wire [          `BV_LANE_CLASSES-1:0] s_gop_ready,
    input  wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] s_gop,
    input  wire [                          31:0] s_kill_vec,
    input  wire [          `BV_LANE_CLASSES-1:0] s_accept,
    input  wire [        `BV_LANE_CLASSES*5-1:0] s_last_start,
    input  wire [                           3:0] s_written_en,     // bank writes of the next cycle
    input  wire [                          23:0] s_written_addr,
    input  wire [                           3:0] s_ahead_blocked,
    input  wire [        `BV_LANE_CLASSES*3-1:0] s_buffered,       // operands of the next group-op
    output wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] m_gop,
    output wire [          `BV_LANE_CLASSES-1:0] m_valid,
    output wire [          `BV_LANE_CLASSES-1:0] m_killed,
    output wire [          `BV_LANE_CLASSES-1:0] m_killed_next,
    output wire [        `BV_LANE_CLASSES*2-1:0] m_age,
    output wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] m_next_gop,
    output wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] m_next_raw,
    output wire [          `BV_LANE_CLASSES-1:0] m_next_valid,
    output wire [        `BV_LANE_CLASSES*8-1:0] m_next_ahead,
    output wire [          `BV_LANE_CLASSES-1:0] m_ahead_chained,
    output wire [          `BV_LANE_CLASSES-1:0] m_ahead_take,
    output wire [          `BV_LANE_CLASSES-1:0] m_load,
    output wire [        `BV_LANE_CLASSES*4-1:0] m_rd_banks,
    output wire [                           3:0] m_wr_banks,
    output wire [        `BV_LANE_CLASSES*3-1:0] m_ahead_grant,
    output wire [      `BV_LANE_CLASSES*3*2-1:0] m_ahead_bank,
    output wire [      `BV_LANE_CLASSES*3*6-1:0] m_ahead_addr
);

  // Banks are summed in integer width and cut to their fields.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam NCLS = `BV_LANE_CLASSES;

  reg  [NCLS*3-1:0] ahead_pick;
  wire [  NCLS-1:0] ahead_direct;
  wire [NCLS*3-1:0] ahead_want;
  genvar c;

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

  // An operand found in a collector buffer is not read again.
  function [`BV_GOP_W-1:0] drop_reads;
    input [`BV_GOP_W-1:0] gop;
    input [2:0] buffered;
    begin
      drop_reads = gop;
      drop_reads[`BV_GOP_RD1] = gop[`BV_GOP_RD1] & ~buffered[0];
      drop_reads[`BV_GOP_RD2] = gop[`BV_GOP_RD2] & ~buffered[1];
      drop_reads[`BV_GOP_RDOLD] = gop[`BV_GOP_RDOLD] & ~buffered[2];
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
          clash[pick] = |(set & ~(en & ~(chained &{3{polarity == 1}}))) | |(set & bank_taken);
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
      wire [`BV_GOP_W-1:0] in_raw = s_gop[c*`BV_GOP_W+:`BV_GOP_W];
      wire [`BV_GOP_W-1:0] in_gop = drop_reads(in_raw, s_buffered[c*3+:3] & {3{~skid_valid_reg}});
      wire [`BV_GOP_W-1:0] skid_gop = drop_reads(skid_gop_reg, s_buffered[c*3+:3]);
      wire take = s_gop_valid[c] & ~skid_valid_reg & ~rst;
      wire main_killed = main_killed_reg | s_kill_vec[main_gop_reg[`BV_GOP_ROB]];
      wire main_free = ~main_valid_reg | s_accept[c] | main_killed_reg;
      wire skid_killed = skid_killed_reg | s_kill_vec[skid_gop_reg[`BV_GOP_ROB]];
      wire in_killed = s_kill_vec[in_gop[`BV_GOP_ROB]];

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
          main_gop_reg    <= skid_valid_reg ? skid_gop : in_gop;
          main_killed_reg <= skid_valid_reg ? skid_killed : in_killed;
          main_age_reg    <= 2'd0;
          main_rd_banks_reg <= read_banks(skid_valid_reg ? skid_gop : in_gop);
          main_wr_bank_reg <= write_bank(skid_valid_reg ? skid_gop : in_gop);
        end else begin
          main_killed_reg <= main_killed;
          if (main_age_reg != 2'd3) main_age_reg <= main_age_reg + 2'd1;
        end
        if (!main_free && take) begin
          skid_gop_reg    <= in_raw;
          skid_killed_reg <= in_killed;
        end else begin
          skid_killed_reg <= skid_killed;
        end
      end

      assign m_gop[c*`BV_GOP_W+:`BV_GOP_W] = main_gop_reg;
      assign m_valid[c] = main_valid_reg & ~rst;
      assign m_killed[c] = main_killed_reg;
      assign m_killed_next[c] = main_killed;
      assign m_age[c*2+:2] = main_age_reg;
      // The pattern of the next group-op is worked out here and held with it.
      assign m_next_gop[c*`BV_GOP_W+:`BV_GOP_W] = skid_valid_reg ? skid_gop : in_gop;
      assign m_next_raw[c*`BV_GOP_W+:`BV_GOP_W] = skid_valid_reg ? skid_gop_reg : in_raw;
      assign m_next_valid[c] = skid_valid_reg | s_gop_valid[c];
      assign m_load[c] = main_free;
      assign m_rd_banks[c*4+:4] = main_valid_reg ? main_rd_banks_reg : 4'd0;
      if (c == `BV_LCLS_INT) begin : g_int_write
        assign m_wr_banks = main_valid_reg ? main_wr_bank_reg : 4'd0;
      end
      assign s_gop_ready[c] = ~skid_valid_reg & ~rst;
      // Reads ahead only pay off while the class's starts are close behind placement, because the
      // collector holds an operand for three cycles at most. They are chosen before placement
      // decides whether the stage frees, and granted only if it does.
      assign ahead_direct[c] = take & ~skid_valid_reg & (s_last_start[c*5+:5] <= 5'd3);
      assign m_ahead_grant[c*3+:3] = ahead_pick[c*3+:3] & {3{main_free}};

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
          s_written_en[3] & (s_written_addr[18+:6] == local_addr[k*6+:6]),
          s_written_en[2] & (s_written_addr[12+:6] == local_addr[k*6+:6]),
          s_written_en[1] & (s_written_addr[6+:6] == local_addr[k*6+:6]),
          s_written_en[0] & (s_written_addr[0+:6] == local_addr[k*6+:6])
        };
        assign chained[k] = written[bank];
      end
      assign {ahead_place, ahead_set} = ahead_choice(
          local_en, local_en & chained, local_bank, s_ahead_blocked
      );
      assign ahead_want[c*3+:3] = ahead_set & {3{ahead_direct[c]}};
      assign m_next_ahead[c*8+:8] = ahead_place;
      assign m_ahead_chained[c] = |(local_en & chained);
      assign m_ahead_take[c] = |ahead_pick[c*3+:3];
      assign m_ahead_bank[c*6+:6] = local_bank;
      assign m_ahead_addr[c*18+:18] = local_addr;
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
          ahead_need[ac0*4+:4] = ahead_need[ac0*4+:4] | (4'd1 << m_ahead_bank[(ac0*3+ak)*2+:2]);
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

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
