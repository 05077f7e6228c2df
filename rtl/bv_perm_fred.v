// FP reduction engine of the permute unit: sums in element order, and min and max.
`include "bv_defs.vh"

module bv_perm_fred (
    input wire clk,
    input wire rst,
    input wire s_uop_valid,
    output wire s_uop_ready,
    input wire [`BV_UOP_W-1:0] s_uop,
    input wire s_kill,
    input wire [31:0] s_kill_mask,
    output wire m_rd_valid,
    input wire m_rd_ready,
    output wire [5:0] m_rd_preg,
    output wire [1:0] m_rd_group,
    output wire m_rd_zero,
    input wire s_rd_valid,
    input wire [255:0] s_rd_data,
    output wire m_wr_valid,
    input wire m_wr_ready,
    output wire [5:0] m_wr_preg,
    output wire [1:0] m_wr_group,
    output wire [255:0] m_wr_data,
    output wire m_rdone_valid,
    output wire [4:0] m_rdone_rob,
    output wire m_done_valid,
    output wire [4:0] m_done_rob,
    output wire [4:0] m_done_fflags,
    output wire m_busy
);

  // STATES
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_SRC1_READ = 4'd1;
  localparam [3:0] STATE_SRC1_WAIT = 4'd2;
  localparam [3:0] STATE_MASK_READ = 4'd3;
  localparam [3:0] STATE_MASK_WAIT = 4'd4;
  localparam [3:0] STATE_SRC2_READ = 4'd5;
  localparam [3:0] STATE_SRC2_WAIT = 4'd6;
  localparam [3:0] STATE_ELEMENT = 4'd7;
  localparam [3:0] STATE_ADD = 4'd8;
  localparam [3:0] STATE_OLD_READ = 4'd9;
  localparam [3:0] STATE_OLD_WAIT = 4'd10;
  localparam [3:0] STATE_WRITE = 4'd11;
  localparam [3:0] STATE_DRAIN = 4'd12;
  localparam [3:0] STATE_FINISH = 4'd13;

  // The adder result is taken four cycles after its operands, then registered.
  localparam [2:0] ADD_LATENCY = 3'd4;

  // significand widths, hidden bit included
  localparam integer SIG64 = 53;
  localparam integer SIG32 = 24;
  localparam integer SIG16 = 11;

  reg [3:0] state_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BV_UOP_W-1:0] uop_reg;  // rename and memory fields unused here
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4:0] group_reg;  // vs2 group, 0 to 31
  reg [4:0] slot_reg;  // element within the vs2 group
  reg [1:0] old_group_reg;
  reg [2:0] wait_reg;
  reg in_flight_reg;  // one read at a time
  reg [4:0] flags_reg;
  reg rdone_sent_reg;
  reg any_active_reg;  // an element has been added

  wire [2:0] sew = uop_reg[`BV_UOP_SEW];
  wire [10:0] vl = uop_reg[`BV_UOP_VL];
  wire masked = ~uop_reg[`BV_VM];
  wire [4:0] rob = uop_reg[`BV_UOP_ROB];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] funct6 = uop_reg[`BV_FUNCT6];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] frm = uop_reg[`BV_UOP_FRM];
  wire widen = funct6[5];
  wire minmax = ~widen & funct6[2];
  wire unordered = ~funct6[2] & ~funct6[1];
  wire maximum = funct6[1];
  wire [2:0] dest_sew = widen ? sew + 3'd1 : sew;
  wire kill_hit = s_kill & s_kill_mask[rob];
  reg killed_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BV_PLIST_W-1:0] pd_list = uop_reg[`BV_UOP_PD];
  wire [`BV_PLIST_W-1:0] pold_list = uop_reg[`BV_UOP_POLD];
  wire [`BV_PLIST_W-1:0] p1_list = uop_reg[`BV_UOP_P1];
  wire [`BV_PLIST_W-1:0] p2_list = uop_reg[`BV_UOP_P2];
  wire [7:0] zold_tags = uop_reg[`BV_UOP_ZOLD];
  wire [7:0] z1_tags = uop_reg[`BV_UOP_Z1];
  wire [7:0] z2_tags = uop_reg[`BV_UOP_Z2];
  /* verilator lint_on UNUSEDSIGNAL */

  // GROUP GEOMETRY
  wire [5:0] slots = 6'd32 >> sew;
  wire [10:0] group_first = {1'b0, group_reg, 5'd0} >> sew;
  wire [10:0] element = group_first + {6'd0, slot_reg};
  wire [10:0] groups_needed = (vl + {5'd0, slots} - 11'd1) >> (3'd5 - sew);
  wire last_group = ({6'd0, group_reg} + 11'd1 >= groups_needed);
  wire [1:0] mask_group = group_first[9:8];
  wire [7:0] next_first = group_first[7:0] + {2'd0, slots};
  wire [3:0] after_group = last_group ? STATE_OLD_READ :
                           (masked & (next_first == 8'd0)) ? STATE_MASK_READ : STATE_SRC2_READ;

  // READS
  reg rd_valid;
  reg [5:0] rd_preg;
  reg [1:0] rd_group;
  reg rd_zero;
  always @(*) begin
    rd_valid = 1'b0;
    rd_preg  = pold_list[5:0];
    rd_group = old_group_reg;
    rd_zero  = zold_tags[0];
    case (state_reg)
      STATE_SRC1_READ: begin
        rd_valid = 1'b1;
        rd_preg  = p1_list[5:0];
        rd_group = 2'd0;
        rd_zero  = z1_tags[0];
      end
      STATE_MASK_READ: begin
        rd_valid = 1'b1;
        rd_preg  = uop_reg[`BV_UOP_PM];
        rd_group = mask_group;
        rd_zero  = uop_reg[`BV_UOP_ZM];
      end
      STATE_SRC2_READ: begin
        rd_valid = 1'b1;
        rd_preg  = p2_list[6*group_reg[4:2]+:6];
        rd_group = group_reg[1:0];
        rd_zero  = z2_tags[group_reg[4:2]];
      end
      STATE_OLD_READ: rd_valid = 1'b1;
      default: ;
    endcase
  end
  assign m_rd_valid = rd_valid & ~killed_reg;
  assign m_rd_preg  = rd_preg;
  assign m_rd_group = rd_group;
  assign m_rd_zero  = rd_zero;
  wire rd_fire = m_rd_valid & m_rd_ready;

  // SOURCE GROUPS
  reg [255:0] mask_reg;
  reg [255:0] source_reg;
  reg [255:0] old_reg;
  always @(posedge clk) begin
    if (s_rd_valid & (state_reg == STATE_MASK_WAIT)) mask_reg <= s_rd_data;
    if (s_rd_valid & (state_reg == STATE_SRC2_WAIT)) source_reg <= s_rd_data;
    if (s_rd_valid & (state_reg == STATE_OLD_WAIT)) old_reg <= s_rd_data;
  end

  function [63:0] pick;
    input [255:0] group;
    input [3:0] slot;
    input [2:0] width;
    begin
      case (width)
        `BV_SEW_16: pick = {48'd0, group[16*slot[3:0]+:16]};
        `BV_SEW_32: pick = {32'd0, group[32*slot[2:0]+:32]};
        default: pick = group[64*slot[1:0]+:64];
      endcase
    end
  endfunction

  wire [63:0] operand = pick(source_reg, slot_reg[3:0], sew);
  wire active = (element < vl) & (~masked | mask_reg[element[7:0]]);

  // ACCUMULATOR AND ADDERS
  reg [63:0] accumulator_reg;
  reg [63:0] operand_reg;
  wire [SIG64-1:0] mul64;
  wire [SIG32-1:0] mul32;
  wire [SIG16-1:0] mul16;
  reg [2*SIG64-1:0] product64_reg[0:1];
  reg [2*SIG32-1:0] product32_reg[0:1];
  reg [2*SIG16-1:0] product16_reg[0:1];
  wire [63:0] sum64;
  wire [31:0] sum32;
  wire [15:0] sum16;
  wire [4:0] flags64;
  wire [4:0] flags32;
  wire [4:0] flags16;

  // Every addend is the element times one, so each product is the significand shifted up.
  always @(posedge clk) begin
    product64_reg[0] <= {1'b0, mul64, {(SIG64 - 1) {1'b0}}};
    product64_reg[1] <= product64_reg[0];
    product32_reg[0] <= {1'b0, mul32, {(SIG32 - 1) {1'b0}}};
    product32_reg[1] <= product32_reg[0];
    product16_reg[0] <= {1'b0, mul16, {(SIG16 - 1) {1'b0}}};
    product16_reg[1] <= product16_reg[0];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [SIG64-1:0] one64;
  wire [SIG32-1:0] one32;
  wire [SIG16-1:0] one16;
  /* verilator lint_on UNUSEDSIGNAL */

  bv_fpu_fma_path #(
      .EXP_W       (11),
      .SIG_W       (SIG64),
      .NARROW_EXP_W(8),
      .NARROW_SIG_W(SIG32),
      .PREFIX_ADD  (1)
  ) u_add64 (
      .clk             (clk),
      .s_frm           (frm),
      .s_a             (widen ? {32'd0, operand_reg[31:0]} : operand_reg),
      .s_b             (64'd0),
      .s_c             (accumulator_reg),
      .s_c_narrow_value(32'd0),
      .s_a_narrow      (widen),
      .s_b_narrow      (1'b0),
      .s_c_narrow      (1'b0),
      .s_b_one         (1'b1),
      .s_c_none        (1'b0),
      .s_negate_product(1'b0),
      .s_negate_addend (1'b0),
      .m_mul_a         (mul64),
      .m_mul_b         (one64),
      .s_product       (product64_reg[1]),
      .m_result        (sum64),
      .m_fflags        (flags64)
  );

  bv_fpu_fma_path #(
      .EXP_W       (8),
      .SIG_W       (SIG32),
      .NARROW_EXP_W(5),
      .NARROW_SIG_W(SIG16),
      .PREFIX_ADD  (1)
  ) u_add32 (
      .clk             (clk),
      .s_frm           (frm),
      .s_a             (widen ? {16'd0, operand_reg[15:0]} : operand_reg[31:0]),
      .s_b             (32'd0),
      .s_c             (accumulator_reg[31:0]),
      .s_c_narrow_value(16'd0),
      .s_a_narrow      (widen),
      .s_b_narrow      (1'b0),
      .s_c_narrow      (1'b0),
      .s_b_one         (1'b1),
      .s_c_none        (1'b0),
      .s_negate_product(1'b0),
      .s_negate_addend (1'b0),
      .m_mul_a         (mul32),
      .m_mul_b         (one32),
      .s_product       (product32_reg[1]),
      .m_result        (sum32),
      .m_fflags        (flags32)
  );

  bv_fpu_fma_path #(
      .EXP_W       (5),
      .SIG_W       (SIG16),
      .NARROW_EXP_W(5),
      .NARROW_SIG_W(SIG16),
      .PREFIX_ADD  (1)
  ) u_add16 (
      .clk             (clk),
      .s_frm           (frm),
      .s_a             (operand_reg[15:0]),
      .s_b             (16'd0),
      .s_c             (accumulator_reg[15:0]),
      .s_c_narrow_value(16'd0),
      .s_a_narrow      (1'b0),
      .s_b_narrow      (1'b0),
      .s_c_narrow      (1'b0),
      .s_b_one         (1'b1),
      .s_c_none        (1'b0),
      .s_negate_product(1'b0),
      .s_negate_addend (1'b0),
      .m_mul_a         (mul16),
      .m_mul_b         (one16),
      .s_product       (product16_reg[1]),
      .m_result        (sum16),
      .m_fflags        (flags16)
  );

  reg [63:0] sum;
  reg [ 4:0] sum_flags;
  always @(*) begin
    case (dest_sew)
      `BV_SEW_16: begin
        sum = {48'd0, sum16};
        sum_flags = flags16;
      end
      `BV_SEW_32: begin
        sum = {32'd0, sum32};
        sum_flags = flags32;
      end
      default: begin
        sum = sum64;
        sum_flags = flags64;
      end
    endcase
  end

  // MIN AND MAX
  // The format is decoded into a register at acceptance, because the SEW field fans out widely
  // and sat in front of the 64-bit compare.
  reg [1:0] format_reg;  // FP32, FP16, or neither for FP64

  // unsigned left < right, from a Kogge-Stone carry of left + ~right + 1, because synthesis built
  // the plain compare as a ripple chain
  function below;
    input [63:0] left;
    input [63:0] right;
    reg [63:0] generate_now;
    reg [63:0] propagate_now;
    integer span;
    begin
      generate_now  = left & ~right;
      propagate_now = left ^ ~right;
      generate_now[0] = generate_now[0] | propagate_now[0];
      for (span = 1; span < 64; span = span * 2) begin
        generate_now  = generate_now | (propagate_now & (generate_now << span));
        propagate_now = propagate_now & ((propagate_now << span) | ({64{1'b1}} >> (64 - span)));
      end
      below = ~generate_now[63];
    end
  endfunction

  // NaNs give way to numbers, two NaNs give the canonical NaN, a signaling NaN raises NV, and
  // -0 orders below +0.
  reg [63:0] top_mask;
  reg [63:0] canonical;
  reg acc_sign;
  reg op_sign;
  reg [63:0] acc_magnitude;
  reg [63:0] op_magnitude;
  reg acc_nan;
  reg op_nan;
  reg any_signaling;
  reg op_less;
  reg [63:0] chosen;
  always @(*) begin
    case (format_reg)
      2'b01: begin
        top_mask = 64'h7fff;
        canonical = 64'h7e00;
        acc_sign = accumulator_reg[15];
        op_sign = operand_reg[15];
        acc_nan = (accumulator_reg[14:10] == 5'h1f) & |accumulator_reg[9:0];
        op_nan = (operand_reg[14:10] == 5'h1f) & |operand_reg[9:0];
        any_signaling = (acc_nan & ~accumulator_reg[9]) | (op_nan & ~operand_reg[9]);
      end
      2'b10: begin
        top_mask = 64'h7fffffff;
        canonical = 64'h7fc00000;
        acc_sign = accumulator_reg[31];
        op_sign = operand_reg[31];
        acc_nan = (accumulator_reg[30:23] == 8'hff) & |accumulator_reg[22:0];
        op_nan = (operand_reg[30:23] == 8'hff) & |operand_reg[22:0];
        any_signaling = (acc_nan & ~accumulator_reg[22]) | (op_nan & ~operand_reg[22]);
      end
      default: begin
        top_mask = 64'h7fffffffffffffff;
        canonical = 64'h7ff8000000000000;
        acc_sign = accumulator_reg[63];
        op_sign = operand_reg[63];
        acc_nan = (accumulator_reg[62:52] == 11'h7ff) & |accumulator_reg[51:0];
        op_nan = (operand_reg[62:52] == 11'h7ff) & |operand_reg[51:0];
        any_signaling = (acc_nan & ~accumulator_reg[51]) | (op_nan & ~operand_reg[51]);
      end
    endcase
    acc_magnitude = accumulator_reg & top_mask;
    op_magnitude  = operand_reg & top_mask;
    if (op_sign != acc_sign) begin
      op_less = op_sign;
    end else if (op_sign) begin
      op_less = below(acc_magnitude, op_magnitude);
    end else begin
      op_less = below(op_magnitude, acc_magnitude);
    end
    if (acc_nan & op_nan) begin
      chosen = canonical;
    end else if (acc_nan) begin
      chosen = operand_reg;
    end else if (op_nan) begin
      chosen = accumulator_reg;
    end else begin
      chosen = (op_less ^ maximum) ? operand_reg : accumulator_reg;
    end
  end

  // SUM WITH NO ACTIVE ELEMENT
  // An unordered sum over no active element returns vs1[0], but a NaN there comes back as the
  // canonical NaN, with NV for a signaling one, as Spike does.
  reg [63:0] dest_canonical;
  reg dest_nan;
  reg dest_signaling;
  always @(*) begin
    case (dest_sew)
      `BV_SEW_16: begin
        dest_canonical = 64'h7e00;
        dest_nan = (accumulator_reg[14:10] == 5'h1f) & |accumulator_reg[9:0];
        dest_signaling = ~accumulator_reg[9];
      end
      `BV_SEW_32: begin
        dest_canonical = 64'h7fc00000;
        dest_nan = (accumulator_reg[30:23] == 8'hff) & |accumulator_reg[22:0];
        dest_signaling = ~accumulator_reg[22];
      end
      default: begin
        dest_canonical = 64'h7ff8000000000000;
        dest_nan = (accumulator_reg[62:52] == 11'h7ff) & |accumulator_reg[51:0];
        dest_signaling = ~accumulator_reg[51];
      end
    endcase
  end
  wire quiet_empty = (state_reg == STATE_OLD_READ) & (old_group_reg == 2'd0) & unordered &
                     ~minmax & ~any_active_reg & (vl != 11'd0) & dest_nan;

  // WRITE
  reg [63:0] element0_enable;
  always @(*) begin
    case (dest_sew)
      `BV_SEW_16: element0_enable = 64'hffff;
      `BV_SEW_32: element0_enable = 64'hffffffff;
      default: element0_enable = {64{1'b1}};
    endcase
  end
  reg [255:0] merged;
  always @(*) begin
    merged = old_reg;
    if ((old_group_reg == 2'd0) & (vl != 11'd0)) begin
      merged[63:0] = (accumulator_reg & element0_enable) | (old_reg[63:0] & ~element0_enable);
    end
  end
  assign m_wr_valid = (state_reg == STATE_WRITE) & ~killed_reg;
  assign m_wr_preg  = pd_list[5:0];
  assign m_wr_group = old_group_reg;
  assign m_wr_data  = merged;
  wire wr_fire = m_wr_valid & m_wr_ready;

  // COMPLETION
  wire last_read_back = (state_reg == STATE_OLD_WAIT) & s_rd_valid & (old_group_reg == 2'd3);
  wire rdone_now = last_read_back & ~killed_reg & ~rdone_sent_reg;
  // Done follows the last write grant by a cycle, as it does in the rest of the unit.
  wire done_now = (state_reg == STATE_FINISH);
  wire accept = s_uop_valid & s_uop_ready;
  wire accept_killed = s_kill & s_kill_mask[s_uop[`BV_UOP_ROB]];

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
      killed_reg <= 1'b0;
      in_flight_reg <= 1'b0;
      group_reg <= 5'd0;
      slot_reg <= 5'd0;
      old_group_reg <= 2'd0;
      wait_reg <= 3'd0;
      flags_reg <= 5'd0;
      rdone_sent_reg <= 1'b0;
      any_active_reg <= 1'b0;
    end else begin
      if (rd_fire) in_flight_reg <= 1'b1;
      if (s_rd_valid) in_flight_reg <= 1'b0;
      if (rdone_now) rdone_sent_reg <= 1'b1;
      case (state_reg)
        STATE_IDLE: begin
          if (accept) begin
            state_reg <= STATE_SRC1_READ;
            group_reg <= 5'd0;
            slot_reg <= 5'd0;
            old_group_reg <= 2'd0;
            flags_reg <= 5'd0;
            rdone_sent_reg <= 1'b0;
            any_active_reg <= 1'b0;
          end
        end
        STATE_SRC1_READ, STATE_MASK_READ, STATE_SRC2_READ: begin
          if (rd_fire) state_reg <= state_reg + 4'd1;
        end
        STATE_SRC1_WAIT: begin
          if (s_rd_valid) begin
            state_reg <= (vl == 11'd0) ? STATE_OLD_READ : masked ? STATE_MASK_READ :
                         STATE_SRC2_READ;
          end
        end
        STATE_MASK_WAIT: begin
          if (s_rd_valid) state_reg <= STATE_SRC2_READ;
        end
        STATE_SRC2_WAIT: begin
          if (s_rd_valid) state_reg <= STATE_ELEMENT;
        end
        STATE_ELEMENT: begin
          if (active) begin
            any_active_reg <= 1'b1;
            state_reg <= STATE_ADD;
            wait_reg  <= 3'd0;
          end else begin
            if ({1'b0, slot_reg} + 6'd1 == slots) begin
              slot_reg  <= 5'd0;
              group_reg <= group_reg + 5'd1;
              state_reg <= after_group;
            end else begin
              slot_reg <= slot_reg + 5'd1;
            end
          end
        end
        STATE_ADD: begin
          wait_reg <= wait_reg + 3'd1;
          if (minmax & (wait_reg == 3'd0)) flags_reg <= flags_reg | {any_signaling, 4'd0};
          if (~minmax & (wait_reg == ADD_LATENCY)) flags_reg <= flags_reg | sum_flags;
          if (minmax ? (wait_reg == 3'd0) : (wait_reg == ADD_LATENCY)) begin
            if ({1'b0, slot_reg} + 6'd1 == slots) begin
              slot_reg  <= 5'd0;
              group_reg <= group_reg + 5'd1;
              state_reg <= after_group;
            end else begin
              slot_reg  <= slot_reg + 5'd1;
              state_reg <= STATE_ELEMENT;
            end
          end
        end
        STATE_OLD_WAIT: begin
          if (s_rd_valid) state_reg <= STATE_WRITE;
        end
        STATE_OLD_READ: begin
          if (rd_fire) state_reg <= STATE_OLD_WAIT;
          if (quiet_empty) flags_reg <= flags_reg | {dest_signaling, 4'd0};
        end
        STATE_WRITE: begin
          if (wr_fire) begin
            old_group_reg <= old_group_reg + 2'd1;
            state_reg <= (old_group_reg == 2'd3) ? STATE_FINISH : STATE_OLD_READ;
          end
        end
        STATE_FINISH: state_reg <= STATE_IDLE;
        default: begin
          if (~in_flight_reg | s_rd_valid) state_reg <= STATE_IDLE;
        end
      endcase

      // kill: drop the micro-op once its read in flight is back
      if (accept) killed_reg <= accept_killed;
      else if ((state_reg != STATE_IDLE) & kill_hit) killed_reg <= 1'b1;
      if ((state_reg != STATE_IDLE) & (state_reg != STATE_DRAIN) & killed_reg) begin
        state_reg <= (in_flight_reg & ~s_rd_valid) ? STATE_DRAIN : STATE_IDLE;
      end
    end
  end

  // DATAPATH REGISTERS
  always @(posedge clk) begin
    if (accept) begin
      uop_reg <= s_uop;
      format_reg <= {s_uop[`BV_UOP_SEW] == `BV_SEW_32, s_uop[`BV_UOP_SEW] == `BV_SEW_16};
    end
    if ((state_reg == STATE_SRC1_WAIT) & s_rd_valid) begin
      case (dest_sew)
        `BV_SEW_16: accumulator_reg <= {48'd0, s_rd_data[15:0]};
        `BV_SEW_32: accumulator_reg <= {32'd0, s_rd_data[31:0]};
        default: accumulator_reg <= s_rd_data[63:0];
      endcase
    end
    if (state_reg == STATE_ELEMENT) operand_reg <= operand;
    if ((state_reg == STATE_ADD) & ~minmax & (wait_reg == ADD_LATENCY)) accumulator_reg <= sum;
    if ((state_reg == STATE_ADD) & minmax & (wait_reg == 3'd0)) accumulator_reg <= chosen;
    if (quiet_empty) accumulator_reg <= dest_canonical;
  end

  assign s_uop_ready = (state_reg == STATE_IDLE);
  assign m_rdone_valid = rdone_now;
  assign m_rdone_rob = rob;
  assign m_done_valid = done_now & ~killed_reg;
  assign m_done_rob = rob;
  assign m_done_fflags = flags_reg;
  assign m_busy = (state_reg != STATE_IDLE);

endmodule
