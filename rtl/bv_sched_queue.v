// One 8-entry issue queue with oldest-first selection, in stepping, in-order or any-order form.
`include "bv_defs.vh"

module bv_sched_queue #(
    parameter KIND  = 0,  // 0 stepping, 1 load, 2 store, 3 permute
    parameter SLOTS = 33
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 s_valid,
    output wire                 s_ready,
    input  wire [`BV_UOP_W-1:0] s_uop,
    // Each kind keeps only the slots it reads.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  SLOTS*4-1:0] s_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          3:0] s_wake_valid,
    input  wire [         23:0] s_wake_preg,
    input  wire [          7:0] s_wake_group,
    input  wire                 s_kill,
    input  wire [         31:0] s_kill_mask,
    output wire                 m_valid,
    input  wire                 m_ready,
    output wire [`BV_UOP_W-1:0] m_uop,
    output wire [`BV_GOP_W-1:0] m_gop,
    output wire                 m_oldest_valid,
    output wire [`BV_ROB_W-1:0] m_oldest_rob,
    output wire                 m_ahead_valid,
    output wire [`BV_AHD_W-1:0] m_ahead,
    output wire                 m_empty
);

  localparam N = `BV_IQ_DEPTH;

  // SOURCE SLOTS
  // Slot s names one source register and keeps its four group ready bits: the P1 list in
  // slots 0 to 7, P2 in 8 to 15, old destinations in 16 to 23, P3 in 24 to 31 and v0 in 32.
  localparam SLOT_P1 = 0;
  localparam SLOT_P2 = 8;
  localparam SLOT_OLD = 16;
  localparam SLOT_P3 = 24;
  localparam SLOT_PM = 32;

  function slot_used;
    input integer slot;
    begin
      case (KIND)
        0: slot_used = (slot <= SLOT_OLD) || (slot == SLOT_PM);
        1: slot_used = ((slot >= SLOT_P2) && (slot < SLOT_P3)) || (slot == SLOT_PM);
        2: slot_used = ((slot >= SLOT_P2) && (slot < SLOT_OLD)) || (slot >= SLOT_P3);
        default: slot_used = (slot < SLOT_P3) || (slot == SLOT_PM);
      endcase
    end
  endfunction

  function [5:0] list_entry;
    input [`BV_PLIST_W-1:0] list;
    input [2:0] index;
    begin
      list_entry = list[6*index+:6];
    end
  endfunction

  function tag_entry;
    input [7:0] tags;
    input [2:0] index;
    begin
      tag_entry = tags[index];
    end
  endfunction

  reg  [`BV_UOP_W-1:0] uop_reg   [0:N-1];
  reg  [          4:0] step_reg  [0:N-1];
  reg  [    SLOTS-1:0] need_reg  [0:N-1];  // source slots of a whole entry
  reg  [        N-1:0] valid_reg;
  wire [  SLOTS*4-1:0] ready_bits[0:N-1];

  // WAKE GROUPS
  // Bit w of wake_hot[g] is set when wake port w carries group g.
  wire [          3:0] wake_hot  [  0:3];
  genvar g;
  genvar w;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_wake_group
      for (w = 0; w < 4; w = w + 1) begin : g_port
        assign wake_hot[g][w] = s_wake_valid[w] & (s_wake_group[2*w+:2] == g);
      end
    end
  endgenerate

  // FREE SLOT
  reg [`BV_IQ_W-1:0] free_slot;
  integer a;
  integer b;
  always @(*) begin
    free_slot = {`BV_IQ_W{1'b0}};
    for (a = N - 1; a >= 0; a = a - 1) begin
      if (!valid_reg[a]) free_slot = a[`BV_IQ_W-1:0];
    end
  end

  // A micro-op that arrives with the kill is written as a free entry.
  wire in_killed = s_kill & s_kill_mask[s_uop[`BV_UOP_ROB]];
  wire push = s_valid & s_ready;

  // READY BITS
  // A new entry takes its bits from the fill, which already holds this cycle's wakes. After
  // that each bit is set by a wake of its register and group and never cleared, because a
  // register is not reallocated while an entry that reads it is held.
  genvar i;
  genvar s;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_ready
      wire write = push & (free_slot == i);
      wire [`BV_PLIST_W-1:0] list1 = uop_reg[i][`BV_UOP_P1];
      wire [`BV_PLIST_W-1:0] list2 = uop_reg[i][`BV_UOP_P2];
      wire [`BV_PLIST_W-1:0] list_old = uop_reg[i][`BV_UOP_POLD];
      wire [`BV_PLIST_W-1:0] list3 = uop_reg[i][`BV_UOP_P3];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [4*`BV_PLIST_W+5:0] regs = {uop_reg[i][`BV_UOP_PM], list3, list_old, list2, list1};
      /* verilator lint_on UNUSEDSIGNAL */
      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        if (slot_used(s)) begin : g_used
          wire [5:0] preg = regs[6*s+:6];
          wire [3:0] match;
          wire [3:0] set;
          reg  [3:0] ready_reg;
          for (w = 0; w < 4; w = w + 1) begin : g_match
            assign match[w] = (s_wake_preg[6*w+:6] == preg);
          end
          for (g = 0; g < 4; g = g + 1) begin : g_set
            assign set[g] = |(match & wake_hot[g]);
          end
          always @(posedge clk) begin
            if (write) begin
              ready_reg <= s_fill[4*s+:4];
            end else begin
              ready_reg <= ready_reg | set;
            end
          end
          assign ready_bits[i][4*s+:4] = ready_reg;
        end else begin : g_unused
          assign ready_bits[i][4*s+:4] = 4'b1111;
        end
      end
    end
  endgenerate

  // ENTRY FIELDS
  wire [        N-1:0] killed;
  wire [        N-1:0] maskgen;
  wire [        N-1:0] step_ready;
  wire [        N-1:0] step_last;
  wire [        N-1:0] whole_ready;
  wire [`BV_GOP_W-1:0] gop             [0:N-1];

  // Only the stepping kind shows a descriptor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        N-1:0] ahead_candidate;
  wire [`BV_AHD_W-1:0] ahead_fields    [0:N-1];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      wire [`BV_ROB_W-1:0] rob = uop_reg[i][`BV_UOP_ROB];
      wire [SLOTS*4-1:0] ready = ready_bits[i];
      wire [SLOTS-1:0] full;
      for (s = 0; s < SLOTS; s = s + 1) begin : g_full
        assign full[s] = &ready[4*s+:4];
      end
      assign killed[i] = s_kill & s_kill_mask[rob];
      assign whole_ready[i] = ~|(need_reg[i] & ~full);

      if (KIND == 0) begin : g_step
        wire [ 4:0] step = step_reg[i];
        wire [31:0] insn = uop_reg[i][`BV_UOP_INSN];
        wire [ 2:0] shape = uop_reg[i][`BV_UOP_SHAPE];
        wire [ 2:0] sew = uop_reg[i][`BV_UOP_SEW];
        wire [ 2:0] lmul = uop_reg[i][`BV_UOP_LMUL];
        wire [ 2:0] k = uop_reg[i][`BV_UOP_IDX];
        wire [ 2:0] funct3 = insn[`BV_FUNCT3];
        wire [ 5:0] funct6 = insn[`BV_FUNCT6];
        wire [ 4:0] vs1 = insn[`BV_VS1];
        wire        vm = insn[`BV_VM];

        // SHAPE DECODE
        wire        is_narrow = (shape == `BV_SHAPE_NARROW);
        wire        is_maskgen = (shape == `BV_SHAPE_MASKGEN);
        wire        is_widen = (shape == `BV_SHAPE_WIDEN);
        wire        is_widen_w = (shape == `BV_SHAPE_WIDEN_W);
        wire        is_ext = (shape == `BV_SHAPE_EXT);
        assign maskgen[i] = is_maskgen;

        // Source registers of a mask-producing entry, one for fractional LMUL.
        reg [4:0] last;
        always @(*) begin
          if (is_maskgen) begin
            case (lmul)
              `BV_LMUL_2: last = 5'd7;
              `BV_LMUL_4: last = 5'd15;
              `BV_LMUL_8: last = 5'd31;
              default:    last = 5'd3;
            endcase
          end else if (is_narrow) begin
            last = 5'd7;
          end else begin
            last = 5'd3;
          end
        end
        assign step_last[i] = (step == last);

        // OPERAND USE
        wire vector_vs1 = (funct3 == `BV_OPIVV) | (funct3 == `BV_OPFVV) | (funct3 == `BV_OPMVV);
        wire unary = ((funct3 == `BV_OPFVV) & ((funct6 == 6'b010010) | (funct6 == 6'b010011))) |
                     ((funct3 == `BV_OPMVV) & ((funct6 == `BV_F6_VXUNARY0) | (funct6 == `BV_F6_VMUNARY0)));
        wire move = (funct6 == `BV_F6_VMERGE) & vm & (funct3 != `BV_OPMVV);
        wire vid = (funct3 == `BV_OPMVV) & (funct6 == `BV_F6_VMUNARY0) & (vs1 == `BV_VMUNARY0_VID);
        wire rd1 = vector_vs1 & ~unary & ~is_ext;
        // A narrowing op at fractional LMUL has one vs2 register, so its last four steps read none.
        wire rd2 = ~move & ~vid & ~(is_narrow & lmul[2] & step[2]);
        wire rdm = ~vm;

        // SOURCE SLOT AND GROUPS
        // A narrowing op walks two vs2 registers against one vs1 register.
        wire [2:0] slot1 = is_maskgen ? step[4:2] : 3'd0;
        wire [2:0] slot2 = is_maskgen ? step[4:2] : is_narrow ? {2'b00, step[2]} : 3'd0;
        wire [1:0] half_group = {k[0], step[1]};
        reg [1:0] ext_group;
        always @(*) begin
          case (vs1[2:1])
            2'b10:   ext_group = k[1:0];
            2'b01:   ext_group = k[2:1];
            default: ext_group = half_group;
          endcase
        end
        wire [1:0] g1 = (is_widen | is_widen_w) ? half_group : is_narrow ? step[2:1] : step[1:0];
        wire [1:0] g2 = is_widen ? half_group : is_ext ? ext_group : step[1:0];

        // DESTINATION AND MASK GROUPS
        // A widening destination element is twice SEW wide, which halves the mask bits per group.
        wire [2:0] dest_sew = (is_widen | is_widen_w) ? sew + 3'd1 : sew;
        wire [1:0] eighth = is_maskgen ? step[4:3] : k[2:1];
        wire [1:0] mask_word = eighth >> dest_sew;
        wire [1:0] gd = is_maskgen ? mask_word : is_narrow ? step[2:1] : step[1:0];
        wire [4:0] low_bits = ~(5'h1f << (sew + 3'd3));
        wire wr = is_maskgen ? (step_last[i] | ((step & low_bits) == low_bits)) :
                  is_narrow ? step[0] : 1'b1;

        // REGISTERS OF THIS STEP
        wire [5:0] p1 = list_entry(uop_reg[i][`BV_UOP_P1], slot1);
        wire [5:0] p2 = list_entry(uop_reg[i][`BV_UOP_P2], slot2);
        wire [5:0] pd = list_entry(uop_reg[i][`BV_UOP_PD], 3'd0);
        wire [5:0] pold = list_entry(uop_reg[i][`BV_UOP_POLD], 3'd0);
        wire [5:0] pm = uop_reg[i][`BV_UOP_PM];

        // READINESS
        wire [31:0] ready1 = ready[4*SLOT_P1+:32];
        wire [31:0] ready2 = ready[4*SLOT_P2+:32];
        wire [3:0] ready_old = ready[4*SLOT_OLD+:4];
        wire [3:0] ready_mask = ready[4*SLOT_PM+:4];
        wire ok1 = ~rd1 | ready1[{slot1, g1}];
        wire ok2 = ~rd2 | ready2[{slot2, g2}];
        // The last step of a mask-producing entry also copies every group above its own from
        // the old destination, so it waits for all of them.
        wire ok_old = (is_maskgen & step_last[i]) ? &ready_old : ready_old[gd];
        wire ok_mask = ~rdm | ready_mask[mask_word];
        assign step_ready[i] = ok1 & ok2 & ok_old & ok_mask;

        // GROUP-OP
        reg [`BV_GOP_W-1:0] fields;
        always @(*) begin
          fields = {`BV_GOP_W{1'b0}};
          fields[`BV_GOP_INSN] = insn;
          fields[`BV_GOP_ROB] = rob;
          fields[`BV_GOP_SHAPE] = shape;
          fields[`BV_GOP_SEW] = sew;
          fields[`BV_GOP_LMUL] = lmul;
          fields[`BV_GOP_VL] = uop_reg[i][`BV_UOP_VL];
          fields[`BV_GOP_VSTART] = uop_reg[i][`BV_UOP_VSTART];
          fields[`BV_GOP_IDX] = k;
          fields[`BV_GOP_STEP] = step;
          fields[`BV_GOP_FIRST] = (step == 5'd0);
          fields[`BV_GOP_LAST] = step_last[i];
          fields[`BV_GOP_SCALAR] = uop_reg[i][`BV_UOP_SCALAR];
          fields[`BV_GOP_FRM] = uop_reg[i][`BV_UOP_FRM];
          fields[`BV_GOP_VXRM] = uop_reg[i][`BV_UOP_VXRM];
          fields[`BV_GOP_PD] = pd;
          fields[`BV_GOP_GD] = gd;
          fields[`BV_GOP_POLD] = pold;
          fields[`BV_GOP_ZOLD] = tag_entry(uop_reg[i][`BV_UOP_ZOLD], 3'd0);
          fields[`BV_GOP_P1] = p1;
          fields[`BV_GOP_G1] = g1;
          fields[`BV_GOP_Z1] = tag_entry(uop_reg[i][`BV_UOP_Z1], slot1);
          fields[`BV_GOP_P2] = p2;
          fields[`BV_GOP_G2] = g2;
          fields[`BV_GOP_Z2] = tag_entry(uop_reg[i][`BV_UOP_Z2], slot2);
          fields[`BV_GOP_PM] = pm;
          fields[`BV_GOP_ZM] = uop_reg[i][`BV_UOP_ZM];
          fields[`BV_GOP_RD1] = rd1;
          fields[`BV_GOP_RD2] = rd2;
          fields[`BV_GOP_RDOLD] = 1'b1;
          fields[`BV_GOP_RDM] = rdm;
          fields[`BV_GOP_WR] = wr;
        end
        assign gop[i] = fields;

        // READ-AHEAD FIELDS
        // An ELEM micro-op reads register 0 of each list, one group a step.
        assign ahead_candidate[i] = valid_reg[i] & ~killed[i] & (shape == `BV_SHAPE_ELEM) &
                                    (step == 5'd0);
        reg [`BV_AHD_W-1:0] ahead_entry;
        always @(*) begin
          ahead_entry = {`BV_AHD_W{1'b0}};
          ahead_entry[`BV_AHD_ROB] = rob;
          ahead_entry[`BV_AHD_IDX] = k;
          ahead_entry[`BV_AHD_P1] = list_entry(uop_reg[i][`BV_UOP_P1], 3'd0);
          ahead_entry[`BV_AHD_Z1] = tag_entry(uop_reg[i][`BV_UOP_Z1], 3'd0);
          ahead_entry[`BV_AHD_R1] = rd1 & full[SLOT_P1];
          ahead_entry[`BV_AHD_P2] = list_entry(uop_reg[i][`BV_UOP_P2], 3'd0);
          ahead_entry[`BV_AHD_Z2] = tag_entry(uop_reg[i][`BV_UOP_Z2], 3'd0);
          ahead_entry[`BV_AHD_R2] = rd2 & full[SLOT_P2];
          ahead_entry[`BV_AHD_POLD] = pold;
          ahead_entry[`BV_AHD_ZOLD] = tag_entry(uop_reg[i][`BV_UOP_ZOLD], 3'd0);
          ahead_entry[`BV_AHD_ROLD] = full[SLOT_OLD];
        end
        assign ahead_fields[i] = ahead_entry;
      end else begin : g_whole
        assign maskgen[i] = 1'b0;
        assign step_ready[i] = 1'b0;
        assign step_last[i] = 1'b1;
        assign gop[i] = {`BV_GOP_W{1'b0}};
        assign ahead_candidate[i] = 1'b0;
        assign ahead_fields[i] = {`BV_AHD_W{1'b0}};
      end
    end
  endgenerate

  // AGE ORDER
  // Micro-ops arrive in program order, so a new entry is younger than every entry already held.
  // Bit b of row a is set when entry a is older than entry b.
  reg [N-1:0] older_reg[0:N-1];
  reg [N-1:0] older[0:N-1];
  always @(*) begin
    for (a = 0; a < N; a = a + 1) begin
      for (b = 0; b < N; b = b + 1) begin
        older[a][b] = (a == b) | older_reg[a][b];
      end
    end
  end

  // ELIGIBILITY
  reg [N-1:0] oldest;
  reg [N-1:0] eligible;
  reg         older_maskgen;
  always @(*) begin
    for (a = 0; a < N; a = a + 1) begin
      oldest[a] = valid_reg[a];
      older_maskgen = 1'b0;
      for (b = 0; b < N; b = b + 1) begin
        if (b != a) begin
          oldest[a] = oldest[a] & (~valid_reg[b] | older[a][b]);
          older_maskgen = older_maskgen | (valid_reg[b] & maskgen[b] & ~older[a][b]);
        end
      end
      if (KIND == 0) begin
        eligible[a] = valid_reg[a] & step_ready[a] & ~(maskgen[a] & older_maskgen);
      end else if (KIND == 3) begin
        eligible[a] = valid_reg[a] & whole_ready[a];
      end else begin
        eligible[a] = oldest[a] & whole_ready[a];
      end
    end
  end

  // SELECT
  reg [N-1:0] grant;
  always @(*) begin
    for (a = 0; a < N; a = a + 1) begin
      grant[a] = eligible[a];
      for (b = 0; b < N; b = b + 1) begin
        if (b != a) begin
          grant[a] = grant[a] & (~eligible[b] | older[a][b]);
        end
      end
    end
  end

  reg [`BV_UOP_W-1:0] out_uop;
  reg [`BV_GOP_W-1:0] out_gop;
  reg [`BV_ROB_W-1:0] oldest_rob;
  always @(*) begin
    out_uop = {`BV_UOP_W{1'b0}};
    out_gop = {`BV_GOP_W{1'b0}};
    oldest_rob = {`BV_ROB_W{1'b0}};
    for (a = 0; a < N; a = a + 1) begin
      out_uop = out_uop | ({`BV_UOP_W{grant[a]}} & uop_reg[a]);
      out_gop = out_gop | ({`BV_GOP_W{grant[a]}} & gop[a]);
      oldest_rob = oldest_rob | ({`BV_ROB_W{oldest[a]}} & uop_reg[a][`BV_UOP_ROB]);
    end
  end

  wire take = m_valid & m_ready;

  // READ-AHEAD DESCRIPTOR
  // The descriptor is built from registered state only, to keep it off the selection path, and
  // shows the queue a cycle late. Because a ready bit sets at the wake, two cycles ahead of the
  // write, every group shown ready has been written by the cycle it is shown in.
  generate
    if (KIND == 0) begin : g_ahead
      reg     [        N-1:0] ahead_pick;
      reg     [`BV_AHD_W-1:0] ahead_next;
      reg                     ahead_valid_reg;
      reg     [`BV_AHD_W-1:0] ahead_reg;
      integer                 x;
      integer                 y;
      always @(*) begin
        ahead_next = {`BV_AHD_W{1'b0}};
        for (x = 0; x < N; x = x + 1) begin
          ahead_pick[x] = ahead_candidate[x];
          for (y = 0; y < N; y = y + 1) begin
            if (y != x) begin
              ahead_pick[x] = ahead_pick[x] & (~ahead_candidate[y] | older_reg[x][y]);
            end
          end
          ahead_next = ahead_next | ({`BV_AHD_W{ahead_pick[x]}} & ahead_fields[x]);
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          ahead_valid_reg <= 1'b0;
        end else begin
          ahead_valid_reg <= |ahead_candidate;
        end
        ahead_reg <= ahead_next;
      end

      assign m_ahead_valid = ahead_valid_reg;
      assign m_ahead = ahead_reg;
    end else begin : g_no_ahead
      assign m_ahead_valid = 1'b0;
      assign m_ahead = {`BV_AHD_W{1'b0}};
    end
  endgenerate

  // SOURCE NEEDS OF A NEW ENTRY
  wire [SLOTS-1:0] in_need;
  generate
    if (KIND == 0) begin : g_no_need
      assign in_need = {SLOTS{1'b0}};
    end else begin : g_need
      wire [2:0] in_funct3 = s_uop[`BV_FUNCT3];
      wire [5:0] in_funct6 = s_uop[`BV_FUNCT6];
      wire [2:0] in_lmul = s_uop[`BV_UOP_LMUL];
      wire [3:0] in_nreg = s_uop[`BV_UOP_NREG];
      wire [3:0] in_nidx = s_uop[`BV_UOP_NIDX];
      wire [3:0] in_lmul_regs = (in_lmul == `BV_LMUL_2) ? 4'd2 :
                                (in_lmul == `BV_LMUL_4) ? 4'd4 :
                                (in_lmul == `BV_LMUL_8) ? 4'd8 : 4'd1;

      // Permute sources: one mask register, LMUL registers of vs2, or none for scalar moves in.
      wire in_opm = (in_funct3 == `BV_OPMVV);
      wire in_reduce = (in_opm & (in_funct6[5:3] == 3'b000)) |
                       ((in_funct3 == `BV_OPIVV) &
                        ((in_funct6 == `BV_F6_VWREDSUMU) | (in_funct6 == `BV_F6_VWREDSUM))) |
                       ((in_funct3 == `BV_OPFVV) &
                        ((in_funct6[5:3] == 3'b000) | (in_funct6[5:2] == 4'b1100)));
      wire in_mask_logic = in_opm & (in_funct6[5:3] == 3'b011);
      wire in_gather = (in_funct3 == `BV_OPIVV) &
                       ((in_funct6 == `BV_F6_VRGATHER) | (in_funct6 == `BV_F6_VRGATHEREI16));
      wire in_vector_vs1 = in_reduce | in_mask_logic | in_gather |
                           (in_opm & (in_funct6 == `BV_F6_VCOMPRESS));
      wire in_single_vs2 = in_mask_logic |
                           ((in_funct6 == `BV_F6_VWXUNARY0) &
                            ((in_funct3 == `BV_OPMVV) | (in_funct3 == `BV_OPFVV))) |
                           (in_opm & (in_funct6 == `BV_F6_VMUNARY0));
      wire in_scalar_in = (in_funct6 == `BV_F6_VWXUNARY0) &
                          ((in_funct3 == `BV_OPMVX) | (in_funct3 == `BV_OPFVF));
      // vrgatherei16 indices are 16 bits wide, so their group is LMUL x 16 / SEW registers.
      wire [2:0] in_sew = s_uop[`BV_UOP_SEW];
      wire signed [4:0] in_index_log = $signed(
          {{2{in_lmul[2]}}, in_lmul}
      ) + 5'sd1 - $signed(
          {2'b00, in_sew}
      );
      wire [3:0] in_index_regs = (in_index_log <= 5'sd0) ? 4'd1 : (4'd1 << in_index_log[1:0]);
      wire in_index16 = in_gather & (in_funct6 == `BV_F6_VRGATHEREI16);
      wire [3:0] in_count1 = ~in_vector_vs1 ? 4'd0 : in_index16 ? in_index_regs :
                             in_gather ? in_lmul_regs : 4'd1;
      wire [3:0] in_count2 = in_scalar_in ? 4'd0 : in_single_vs2 ? 4'd1 : in_lmul_regs;

      reg [SLOTS-1:0] need;
      integer r;
      always @(*) begin
        need = {SLOTS{1'b0}};
        for (r = 0; r < `BV_MAXREG; r = r + 1) begin
          if (KIND == 3) begin
            need[SLOT_P1+r]  = (r < in_count1);
            need[SLOT_P2+r]  = (r < in_count2);
            need[SLOT_OLD+r] = (r < in_nreg);
          end else begin
            need[SLOT_P2+r] = (r < in_nidx);
            if (KIND == 1) need[SLOT_OLD+r] = (r < in_nreg);
            if (KIND == 2) need[SLOT_P3+r] = (r < in_nreg);
          end
        end
        need[SLOT_PM] = ~s_uop[`BV_VM];
      end
      assign in_need = need;
    end
  endgenerate

  // ENTRY STATE
  reg [N-1:0] valid_next;
  always @(*) begin
    valid_next = valid_reg;
    if (take & ((KIND != 0) | |(grant & step_last))) begin
      valid_next = valid_next & ~grant;
    end
    valid_next = valid_next & ~killed;
    if (push) begin
      valid_next[free_slot] = ~in_killed;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {N{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    for (a = 0; a < N; a = a + 1) begin
      if (rst) begin
        step_reg[a] <= 5'd0;
      end else if (push && (free_slot == a[`BV_IQ_W-1:0])) begin
        step_reg[a] <= 5'd0;
      end else if (take && grant[a]) begin
        step_reg[a] <= step_reg[a] + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      uop_reg[free_slot]  <= s_uop;
      need_reg[free_slot] <= in_need;
    end
  end

  always @(posedge clk) begin
    for (a = 0; a < N; a = a + 1) begin
      if (rst) begin
        older_reg[a] <= {N{1'b0}};
      end else if (push) begin
        older_reg[free_slot][a] <= 1'b0;
        older_reg[a][free_slot] <= 1'b1;
      end
    end
  end

  assign s_ready = ~&valid_reg;
  assign m_valid = |eligible;
  assign m_uop = out_uop;
  assign m_gop = out_gop;
  assign m_oldest_valid = |valid_reg;
  assign m_oldest_rob = oldest_rob;
  assign m_empty = ~|valid_reg;

endmodule
