// One 8-entry issue queue with oldest-first selection, in stepping, in-order or any-order form.
`include "bv_defs.vh"

module bv_sched_queue #(
    parameter KIND = 0  // 0 stepping, 1 load, 2 store, 3 permute
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 s_valid,
    output wire                 s_ready,
    input  wire [`BV_UOP_W-1:0] s_uop,
    input  wire                 s_kill,
    input  wire [         31:0] s_kill_mask,
    input  wire [        255:0] s_board,
    output wire                 m_valid,
    input  wire                 m_ready,
    output wire [`BV_UOP_W-1:0] m_uop,
    output wire [`BV_GOP_W-1:0] m_gop,
    output wire                 m_oldest_valid,
    output wire [`BV_ROB_W-1:0] m_oldest_rob,
    output wire                 m_empty
);

  localparam N = `BV_IQ_DEPTH;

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
  reg  [         63:0] need_reg  [0:N-1];  // whole-register sources
  reg  [        N-1:0] valid_reg;

  // REGISTER READY VECTOR
  wire [         63:0] full;
  genvar p;
  generate
    for (p = 0; p < 64; p = p + 1) begin : g_full
      assign full[p] = &s_board[4*p+:4];
    end
  endgenerate

  // ENTRY FIELDS
  wire [        N-1:0] killed;
  wire [        N-1:0] maskgen;
  wire [        N-1:0] step_ready;
  wire [        N-1:0] step_last;
  wire [        N-1:0] whole_ready;
  wire [`BV_GOP_W-1:0] gop         [0:N-1];

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      wire [`BV_ROB_W-1:0] rob = uop_reg[i][`BV_UOP_ROB];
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
        // The last mask-producing step also copies every old group above its own into the tail.
        wire [3:0] old_groups = (is_maskgen & step_last[i]) ? (4'b1111 << gd) : (4'b0001 << gd);
        wire ok1 = ~rd1 | s_board[{p1, g1}];
        wire ok2 = ~rd2 | s_board[{p2, g2}];
        wire ok_old = &(s_board[{pold, 2'd0}+:4] | ~old_groups);
        wire ok_mask = ~rdm | s_board[{pm, mask_word}];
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
      end else begin : g_whole
        assign maskgen[i] = 1'b0;
        assign step_ready[i] = 1'b0;
        assign step_last[i] = 1'b1;
        assign gop[i] = {`BV_GOP_W{1'b0}};
      end
    end
  endgenerate

  // AGE ORDER
  // Micro-ops arrive in program order, so a new entry is younger than every entry already held.
  // Bit b of row a is set when entry a is older than entry b.
  reg [N-1:0] older_reg[0:N-1];
  reg [N-1:0] older[0:N-1];
  integer a;
  integer b;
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
      eligible[a] = eligible[a] & ~killed[a];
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

  // SOURCE NEEDS OF A NEW ENTRY
  wire [63:0] in_need;
  generate
    if (KIND == 0) begin : g_no_need
      assign in_need = 64'd0;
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
      wire [3:0] in_count1 = ~in_vector_vs1 ? 4'd0 : in_gather ? in_lmul_regs : 4'd1;
      wire [3:0] in_count2 = in_scalar_in ? 4'd0 : in_single_vs2 ? 4'd1 : in_lmul_regs;

      reg [63:0] need;
      integer r;
      always @(*) begin
        need = 64'd0;
        for (r = 0; r < `BV_MAXREG; r = r + 1) begin
          if (KIND == 3) begin
            if (r < in_count1) need[list_entry(s_uop[`BV_UOP_P1], r[2:0])] = 1'b1;
            if (r < in_count2) need[list_entry(s_uop[`BV_UOP_P2], r[2:0])] = 1'b1;
            if (r < in_nreg) need[list_entry(s_uop[`BV_UOP_POLD], r[2:0])] = 1'b1;
          end else begin
            if (r < in_nidx) need[list_entry(s_uop[`BV_UOP_P2], r[2:0])] = 1'b1;
            if ((KIND == 1) && (r < in_nreg)) need[list_entry(s_uop[`BV_UOP_POLD], r[2:0])] = 1'b1;
            if ((KIND == 2) && (r < in_nreg)) need[list_entry(s_uop[`BV_UOP_P3], r[2:0])] = 1'b1;
          end
        end
        if (!s_uop[`BV_VM]) begin
          need[s_uop[`BV_UOP_PM]] = 1'b1;
        end
      end
      assign in_need = need;
    end
  endgenerate

  // FREE SLOT
  reg [`BV_IQ_W-1:0] free_slot;
  always @(*) begin
    free_slot = {`BV_IQ_W{1'b0}};
    for (a = N - 1; a >= 0; a = a - 1) begin
      if (!valid_reg[a]) free_slot = a[`BV_IQ_W-1:0];
    end
  end

  wire in_killed = s_kill & s_kill_mask[s_uop[`BV_UOP_ROB]];
  wire push = s_valid & s_ready & ~in_killed;

  // ENTRY STATE
  reg [N-1:0] valid_next;
  always @(*) begin
    valid_next = valid_reg;
    if (take & ((KIND != 0) | |(grant & step_last))) begin
      valid_next = valid_next & ~grant;
    end
    valid_next = valid_next & ~killed;
    if (push) begin
      valid_next[free_slot] = 1'b1;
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
