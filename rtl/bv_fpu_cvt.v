// FP conversions and the reciprocal estimates.
`include "bv_defs.vh"

module bv_fpu_cvt (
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
    output wire        m_valid,
    output wire [63:0] m_data,
    output wire [ 7:0] m_bits,
    output wire [ 4:0] m_fflags
);

  localparam CTRL_W = 14;
  localparam [2:0] RM_RTZ = 3'd1;

  // DECODE
  wire [5:0] funct6 = s_insn[`BV_FUNCT6];
  wire [4:0] vs1_field = s_insn[`BV_VS1];
  wire opfvv = (s_insn[`BV_OPCODE] == `BV_OP_V) & (s_insn[`BV_FUNCT3] == `BV_OPFVV);
  wire op_convert = opfvv & (funct6 == 6'b010010);
  wire op_estimate = opfvv & (funct6 == 6'b010011) & (vs1_field[4:1] == 4'b0010);
  wire unused_inputs = ^{s_insn[`BV_VS2], s_insn[`BV_VD], s_insn[`BV_VM], s_scalar, s_vs1, s_vd,
                         s_mask, s_active[7:4]};

  wire [1:0] sew = s_sew[1:0];
  wire widen = (vs1_field[4:3] == 2'b01);
  wire narrow = (vs1_field[4:3] == 2'b10);
  wire [1:0] source_width = narrow ? sew + 2'd1 : sew;
  wire [1:0] dest_width = widen ? sew + 2'd1 : sew;
  wire source_fp = (vs1_field[2:1] != 2'b01);  // all but f.xu and f.x
  wire dest_fp = (vs1_field[2:1] == 2'b01) | (vs1_field[2:1] == 2'b10);  // f.xu, f.x, f.f, rod.f.f
  wire int_signed = vs1_field[0];
  wire to_zero = (vs1_field[2:1] == 2'b11);
  wire to_odd = (vs1_field[2:0] == 3'b101);

  // Legal pairs only; FP formats are half, single and double, and SEW 8 only feeds or takes integers.
  wire fp_source_ok = ~source_fp | (source_width != 2'd0);
  wire fp_dest_ok = ~dest_fp | (dest_width != 2'd0);
  reg convert_ok;
  always @(*) begin
    case (vs1_field[4:3])
      2'b00:   convert_ok = (vs1_field[2:1] != 2'b10) & (sew != 2'd0);
      2'b01:   convert_ok = (vs1_field[2:0] != 3'b101) & (sew != 2'd3);
      2'b10:   convert_ok = (sew != 2'd3);
      default: convert_ok = 1'b0;
    endcase
    convert_ok = convert_ok & fp_source_ok & fp_dest_ok & ~s_sew[2];
  end

  wire claim_convert = op_convert & convert_ok;
  wire claim_estimate = op_estimate & (sew != 2'd0) & ~s_sew[2];
  wire start = s_valid & (claim_convert | claim_estimate);

  // {estimate, odd, rm, dst_signed, dst_width, dst_fp, src_signed, src_width, src_fp}
  wire [CTRL_W-1:0] ctrl = claim_estimate ?
      {vs1_field[0] ? 2'd1 : 2'd2, 1'b0, s_frm, 1'b0, sew, 1'b1, 1'b0, sew, 1'b1} :
      {2'd0, to_odd, to_zero ? RM_RTZ : s_frm, int_signed, dest_width, dest_fp, int_signed,
       source_width, source_fp};

  // Elements in the word: 64 over the wider of source and destination.
  wire [1:0] wider = (dest_width > source_width) ? dest_width : source_width;

  // INPUT STAGE
  reg go_reg;
  reg [63:0] source_reg;
  reg [CTRL_W-1:0] ctrl_reg;
  reg [1:0] wider_reg;
  reg [3:0] active_reg;

  always @(posedge clk) begin
    if (rst) begin
      go_reg <= 1'b0;
    end else begin
      go_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      source_reg <= s_vs2;
      ctrl_reg   <= ctrl;
      wider_reg  <= wider;
      active_reg <= s_active[3:0];
    end
  end

  // CONTROL ALONG THE SLOTS
  // Cycle 1 unpacks, 2 normalizes, 3 aligns, 4 rounds and packs into the output register.
  reg [2:0] go_pipe_reg;
  reg [CTRL_W-1:0] ctrl_normalize_reg;
  reg [CTRL_W-1:0] ctrl_align_reg;
  reg [CTRL_W-1:0] ctrl_pack_reg;
  reg [1:0] wider_pipe_reg[0:2];
  reg [3:0] active_pipe_reg[0:2];
  integer i;

  always @(posedge clk) begin
    if (rst) begin
      go_pipe_reg <= 3'd0;
    end else begin
      go_pipe_reg <= {go_pipe_reg[1:0], go_reg};
    end
  end

  always @(posedge clk) begin
    ctrl_normalize_reg <= ctrl_reg;
    ctrl_align_reg <= ctrl_normalize_reg;
    ctrl_pack_reg <= ctrl_align_reg;
    wider_pipe_reg[0] <= wider_reg;
    active_pipe_reg[0] <= active_reg;
    for (i = 1; i < 3; i = i + 1) begin
      wider_pipe_reg[i]  <= wider_pipe_reg[i-1];
      active_pipe_reg[i] <= active_pipe_reg[i-1];
    end
  end

  // ELEMENT SLOTS
  // Slot 0 takes up to 64 bits, slot 1 up to 32, slots 2 and 3 up to 16, on both sides.
  wire [ 1:0] in_width = ctrl_reg[2:1];
  reg  [31:0] slot1_source;
  reg  [15:0] slot2_source;
  reg  [15:0] slot3_source;
  always @(*) begin
    case (in_width)
      2'd0: begin
        slot1_source = {24'd0, source_reg[15:8]};
        slot2_source = {8'd0, source_reg[23:16]};
        slot3_source = {8'd0, source_reg[31:24]};
      end
      2'd1: begin
        slot1_source = {16'd0, source_reg[31:16]};
        slot2_source = source_reg[47:32];
        slot3_source = source_reg[63:48];
      end
      default: begin
        slot1_source = source_reg[63:32];
        slot2_source = 16'd0;
        slot3_source = 16'd0;
      end
    endcase
  end

  wire [63:0] slot0_result;
  wire [31:0] slot1_result;
  wire [15:0] slot2_result;
  wire [15:0] slot3_result;
  wire [ 4:0] slot0_fflags;
  wire [ 4:0] slot1_fflags;
  wire [ 4:0] slot2_fflags;
  wire [ 4:0] slot3_fflags;

  bv_fpu_cvt_slot #(
      .WIDTH(64)
  ) u_slot0 (
      .clk          (clk),
      .s_source     (source_reg),
      .s_ctrl_unpack(ctrl_reg),
      .s_ctrl_align (ctrl_align_reg),
      .s_ctrl_pack  (ctrl_pack_reg),
      .m_result     (slot0_result),
      .m_fflags     (slot0_fflags)
  );

  bv_fpu_cvt_slot #(
      .WIDTH(32)
  ) u_slot1 (
      .clk          (clk),
      .s_source     (slot1_source),
      .s_ctrl_unpack(ctrl_reg),
      .s_ctrl_align (ctrl_align_reg),
      .s_ctrl_pack  (ctrl_pack_reg),
      .m_result     (slot1_result),
      .m_fflags     (slot1_fflags)
  );

  bv_fpu_cvt_slot #(
      .WIDTH(16)
  ) u_slot2 (
      .clk          (clk),
      .s_source     (slot2_source),
      .s_ctrl_unpack(ctrl_reg),
      .s_ctrl_align (ctrl_align_reg),
      .s_ctrl_pack  (ctrl_pack_reg),
      .m_result     (slot2_result),
      .m_fflags     (slot2_fflags)
  );

  bv_fpu_cvt_slot #(
      .WIDTH(16)
  ) u_slot3 (
      .clk          (clk),
      .s_source     (slot3_source),
      .s_ctrl_unpack(ctrl_reg),
      .s_ctrl_align (ctrl_align_reg),
      .s_ctrl_pack  (ctrl_pack_reg),
      .m_result     (slot3_result),
      .m_fflags     (slot3_fflags)
  );

  // RESULT WORD
  wire [1:0] out_width = ctrl_pack_reg[6:5];
  wire [1:0] out_wider = wider_pipe_reg[2];
  wire [3:0] out_active = active_pipe_reg[2][3:0];
  reg  [3:0] live;
  always @(*) begin
    case (out_wider)
      2'd3: live = 4'b0001;
      2'd2: live = 4'b0011;
      default: live = 4'b1111;
    endcase
  end

  wire [63:0] result0 = slot0_result;
  wire [31:0] result1 = slot1_result & {32{live[1]}};
  wire [15:0] result2 = slot2_result & {16{live[2]}};
  wire [15:0] result3 = slot3_result & {16{live[3]}};
  reg  [63:0] result_word;
  always @(*) begin
    case (out_width)
      2'd0: result_word = {32'd0, result3[7:0], result2[7:0], result1[7:0], result0[7:0]};
      2'd1: result_word = {result3, result2, result1[15:0], result0[15:0]};
      2'd2: result_word = {result1, result0[31:0]};
      default: result_word = result0;
    endcase
  end

  wire [3:0] counted = live & out_active[3:0];
  wire [4:0] fflags = (slot0_fflags & {5{counted[0]}}) | (slot1_fflags & {5{counted[1]}}) |
      (slot2_fflags & {5{counted[2]}}) | (slot3_fflags & {5{counted[3]}});

  reg done_reg;
  reg [63:0] data_reg;
  reg [4:0] fflags_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= go_pipe_reg[2];
    end
  end

  always @(posedge clk) begin
    data_reg   <= result_word;
    fflags_reg <= fflags;
  end

  assign m_valid  = done_reg;
  assign m_data   = data_reg & {64{done_reg}};
  assign m_bits   = 8'd0;
  assign m_fflags = fflags_reg & {5{done_reg}};

endmodule
