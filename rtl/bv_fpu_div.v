// Iterative FP divide and square root on every element of the lane word at once.
`include "bv_defs.vh"

module bv_fpu_div (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_valid,
    input  wire [31:0] s_insn,
    input  wire [ 2:0] s_sew,
    input  wire [ 2:0] s_frm,
    input  wire [63:0] s_scalar,
    input  wire [63:0] s_vs1,
    input  wire [63:0] s_vs2,
    input  wire [63:0] s_vd,
    input  wire [ 7:0] s_mask,
    input  wire [ 7:0] s_active,
    output wire [63:0] m_data,
    output wire [ 4:0] m_fflags
);

  // Cycle of the run, counted from the start: unpack at 1, initial residual at 2, two quotient
  // digits a cycle from 3, then the final residual and the rounding, whose result shows at RUN.
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] UNPACK = 6'd1;
  localparam [COUNT_W-1:0] INIT = 6'd2;
  localparam [COUNT_W-1:0] FIRST_STEP = 6'd3;

  // DECODE
  wire [5:0] funct6 = s_insn[`BV_FUNCT6];
  wire [2:0] funct3 = s_insn[`BV_FUNCT3];
  wire opfvv = (funct3 == `BV_OPFVV);
  wire opfvf = (funct3 == `BV_OPFVF);
  wire fp_width = (s_sew == `BV_SEW_16) | (s_sew == `BV_SEW_32) | (s_sew == `BV_SEW_64);
  wire op_div = (funct6 == 6'b100000) & (opfvv | opfvf);
  wire op_rdiv = (funct6 == 6'b100001) & opfvf;
  wire op_sqrt = (funct6 == 6'b010011) & opfvv & (s_insn[`BV_VS1] == 5'b00000);
  wire start = s_valid & (s_insn[`BV_OPCODE] == `BV_OP_V) & fp_width & (op_div | op_rdiv | op_sqrt);
  wire unused_inputs = ^{s_insn[`BV_VS2], s_insn[`BV_VD], s_insn[`BV_VM], s_mask, s_active[7:4]};

  wire [63:0] scalar_word;

  bv_fpu_scalar u_scalar (
      .s_sew   (s_sew),
      .s_scalar(s_scalar),
      .m_word  (scalar_word)
  );

  // vfdiv: vs2 / vs1 or vs2 / f; vfrdiv: f / vs2; vfsqrt: vs2
  wire [63:0] numerator = op_rdiv ? scalar_word : s_vs2;
  wire [63:0] denominator = op_rdiv ? s_vs2 : opfvf ? scalar_word : s_vs1;

  // RUN CONTROL
  reg [COUNT_W-1:0] count_reg;
  reg [1:0] format_reg;
  reg sqrt_reg;
  reg [2:0] rm_reg;
  reg [63:0] a_reg;
  reg [63:0] b_reg;
  reg [63:0] old_reg;
  reg [3:0] active_reg;

  reg [COUNT_W-1:0] last_step;  // final digit cycle
  always @(*) begin
    case (format_reg)
      2'd1: last_step = `BV_FDIV_RUN_H - 3;
      2'd2: last_step = `BV_FDIV_RUN_S - 3;
      default: last_step = `BV_FDIV_RUN_D - 3;
    endcase
  end

  wire finish = (count_reg == last_step + 6'd1);
  wire done = (count_reg == last_step + 6'd2);

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (start) begin
      count_reg <= UNPACK;
    end else if (done) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (count_reg != {COUNT_W{1'b0}}) begin
      count_reg <= count_reg + 6'd1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      format_reg <= s_sew[1:0];
      sqrt_reg   <= op_sqrt;
      rm_reg     <= s_frm;
      a_reg      <= numerator;
      b_reg      <= denominator;
      old_reg    <= s_vd;
      active_reg <= s_active[3:0];
    end
  end

  // ELEMENT SLOTS
  // Slot 0 takes any format, slot 1 up to single, slots 2 and 3 half only.
  wire unpack = (count_reg == UNPACK);
  wire init = (count_reg == INIT);
  wire iterate = (count_reg >= FIRST_STEP) & (count_reg <= last_step);

  wire [63:0] slot0_a = a_reg;
  wire [63:0] slot0_b = b_reg;
  wire [31:0] slot1_a = (format_reg == 2'd1) ? {16'd0, a_reg[31:16]} : a_reg[63:32];
  wire [31:0] slot1_b = (format_reg == 2'd1) ? {16'd0, b_reg[31:16]} : b_reg[63:32];
  wire [63:0] slot0_result;
  wire [31:0] slot1_result;
  wire [15:0] slot2_result;
  wire [15:0] slot3_result;
  wire [4:0] slot0_fflags;
  wire [4:0] slot1_fflags;
  wire [4:0] slot2_fflags;
  wire [4:0] slot3_fflags;

  bv_fpu_div_slot #(
      .WIDTH(64)
  ) u_slot0 (
      .clk      (clk),
      .s_unpack (unpack),
      .s_init   (init),
      .s_iterate(iterate),
      .s_finish (finish),
      .s_format (format_reg),
      .s_sqrt   (sqrt_reg),
      .s_rm     (rm_reg),
      .s_a      (slot0_a),
      .s_b      (slot0_b),
      .m_result (slot0_result),
      .m_fflags (slot0_fflags)
  );

  bv_fpu_div_slot #(
      .WIDTH(32)
  ) u_slot1 (
      .clk      (clk),
      .s_unpack (unpack),
      .s_init   (init),
      .s_iterate(iterate),
      .s_finish (finish),
      .s_format (format_reg),
      .s_sqrt   (sqrt_reg),
      .s_rm     (rm_reg),
      .s_a      (slot1_a),
      .s_b      (slot1_b),
      .m_result (slot1_result),
      .m_fflags (slot1_fflags)
  );

  bv_fpu_div_slot #(
      .WIDTH(16)
  ) u_slot2 (
      .clk      (clk),
      .s_unpack (unpack),
      .s_init   (init),
      .s_iterate(iterate),
      .s_finish (finish),
      .s_format (format_reg),
      .s_sqrt   (sqrt_reg),
      .s_rm     (rm_reg),
      .s_a      (a_reg[47:32]),
      .s_b      (b_reg[47:32]),
      .m_result (slot2_result),
      .m_fflags (slot2_fflags)
  );

  bv_fpu_div_slot #(
      .WIDTH(16)
  ) u_slot3 (
      .clk      (clk),
      .s_unpack (unpack),
      .s_init   (init),
      .s_iterate(iterate),
      .s_finish (finish),
      .s_format (format_reg),
      .s_sqrt   (sqrt_reg),
      .s_rm     (rm_reg),
      .s_a      (a_reg[63:48]),
      .s_b      (b_reg[63:48]),
      .m_result (slot3_result),
      .m_fflags (slot3_fflags)
  );

  // MERGE WITH THE OLD DESTINATION
  // The element mask is fixed at the start, so it is expanded once, off the rounding path.
  reg [63:0] keep_new_reg;
  always @(posedge clk) begin
    if (unpack) begin
      case (format_reg)
        2'd1: begin
          keep_new_reg <= {
            {16{active_reg[3]}}, {16{active_reg[2]}}, {16{active_reg[1]}}, {16{active_reg[0]}}
          };
        end
        2'd2: keep_new_reg <= {{32{active_reg[1]}}, {32{active_reg[0]}}};
        default: keep_new_reg <= {64{active_reg[0]}};
      endcase
    end
  end

  reg [63:0] result_word;
  reg [ 4:0] fflags;
  always @(*) begin
    case (format_reg)
      2'd1: begin
        result_word = {slot3_result, slot2_result, slot1_result[15:0], slot0_result[15:0]};
        fflags = (slot0_fflags & {5{active_reg[0]}}) | (slot1_fflags & {5{active_reg[1]}}) |
            (slot2_fflags & {5{active_reg[2]}}) | (slot3_fflags & {5{active_reg[3]}});
      end
      2'd2: begin
        result_word = {slot1_result, slot0_result[31:0]};
        fflags = (slot0_fflags & {5{active_reg[0]}}) | (slot1_fflags & {5{active_reg[1]}});
      end
      default: begin
        result_word = slot0_result;
        fflags = slot0_fflags & {5{active_reg[0]}};
      end
    endcase
  end

  reg [63:0] data_reg;
  reg [ 4:0] fflags_reg;

  // A start in the last cycle of a run abandons that run like a start in any earlier cycle.
  always @(posedge clk) begin
    if (done && !start) begin
      data_reg   <= (result_word & keep_new_reg) | (old_reg & ~keep_new_reg);
      fflags_reg <= fflags;
    end
  end

  assign m_data   = data_reg;
  assign m_fflags = fflags_reg;

endmodule
