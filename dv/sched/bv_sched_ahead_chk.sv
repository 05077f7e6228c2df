`include "bv_defs.vh"

module bv_sched_ahead_chk #(
    parameter KIND  = 0,
    parameter N     = `BV_IQ_DEPTH,
    parameter SLOTS = 33
) (
    input wire                 clk,
    input wire                 rst,
    input wire [        N-1:0] valid_reg,
    input wire [`BV_UOP_W-1:0] uop_reg        [0:N-1],
    input wire [          4:0] step_reg       [0:N-1],
    input wire [        N-1:0] older_reg      [0:N-1],
    input wire [  SLOTS*4-1:0] ready_bits     [0:N-1],
    input wire                 s_kill,
    input wire [         31:0] s_kill_mask,
    input wire                 m_ahead_valid,
    input wire [`BV_AHD_W-1:0] m_ahead
);

  // OPERAND USE OF AN ELEM MICRO-OP
  // vmv.v.* and vid.v read no vs2, and the unary groups read no vs1.
  function automatic bit reads_vs1(logic [31:0] insn);
    bit vector = insn[`BV_FUNCT3] inside {`BV_OPIVV, `BV_OPFVV, `BV_OPMVV};
    bit fp_unary = insn[`BV_FUNCT3] == `BV_OPFVV && insn[`BV_FUNCT6] inside {6'b010010, 6'b010011};
    bit int_unary = insn[`BV_FUNCT3] == `BV_OPMVV &&
        insn[`BV_FUNCT6] inside {`BV_F6_VXUNARY0, `BV_F6_VMUNARY0};
    return vector && !fp_unary && !int_unary;
  endfunction

  function automatic bit reads_vs2(logic [31:0] insn);
    bit move = insn[`BV_FUNCT6] == `BV_F6_VMERGE && insn[`BV_VM] && insn[`BV_FUNCT3] != `BV_OPMVV;
    bit vid = insn[`BV_FUNCT3] == `BV_OPMVV && insn[`BV_FUNCT6] == `BV_F6_VMUNARY0 &&
        insn[`BV_VS1] == `BV_VMUNARY0_VID;
    return !move && !vid;
  endfunction

  // EXPECTED DESCRIPTOR
  // Worked out from this cycle's queue state, and compared with the register a cycle later.
  logic [N-1:0] candidate;
  logic [N-1:0] oldest;
  logic [`BV_AHD_W-1:0] expected;
  always_comb begin
    expected = '0;
    for (int i = 0; i < N; i++) begin
      candidate[i] = valid_reg[i] && !(s_kill && s_kill_mask[uop_reg[i][`BV_UOP_ROB]]) &&
          uop_reg[i][`BV_UOP_SHAPE] == `BV_SHAPE_ELEM && step_reg[i] == 0;
    end
    for (int i = 0; i < N; i++) begin
      oldest[i] = candidate[i];
      for (int j = 0; j < N; j++) if (j != i && candidate[j] && older_reg[j][i]) oldest[i] = 0;
      if (oldest[i]) begin
        automatic logic [31:0] insn = uop_reg[i][`BV_UOP_INSN];
        automatic logic [7:0] z1 = uop_reg[i][`BV_UOP_Z1];
        automatic logic [7:0] z2 = uop_reg[i][`BV_UOP_Z2];
        automatic logic [7:0] zold = uop_reg[i][`BV_UOP_ZOLD];
        expected[`BV_AHD_ROB] = uop_reg[i][`BV_UOP_ROB];
        expected[`BV_AHD_IDX] = uop_reg[i][`BV_UOP_IDX];
        expected[`BV_AHD_P1] = uop_reg[i][`BV_UOP_P1] & 6'h3f;
        expected[`BV_AHD_Z1] = z1[0];
        expected[`BV_AHD_R1] = reads_vs1(insn) && ready_bits[i][0+:4] == 4'hf;
        expected[`BV_AHD_P2] = uop_reg[i][`BV_UOP_P2] & 6'h3f;
        expected[`BV_AHD_Z2] = z2[0];
        expected[`BV_AHD_R2] = reads_vs2(insn) && ready_bits[i][32+:4] == 4'hf;
        expected[`BV_AHD_POLD] = uop_reg[i][`BV_UOP_POLD] & 6'h3f;
        expected[`BV_AHD_ZOLD] = zold[0];
        expected[`BV_AHD_ROLD] = ready_bits[i][64+:4] == 4'hf;
      end
    end
  end

  logic shown_valid;
  logic [`BV_AHD_W-1:0] shown;
  int oldest_count;
  always_ff @(posedge clk) begin
    shown_valid <= !rst && KIND == 0 && |candidate;
    shown <= expected;
    oldest_count <= $countones(oldest);
  end

  a_ahead_valid :
  assert property (@(posedge clk) disable iff (rst) m_ahead_valid == shown_valid)
  else $error("descriptor valid %b, expected %b", $sampled(m_ahead_valid), $sampled(shown_valid));
  a_ahead_fields :
  assert property (@(posedge clk) disable iff (rst) shown_valid |-> m_ahead == shown)
  else $error("descriptor %h, expected %h", $sampled(m_ahead), $sampled(shown));
  a_ahead_one_oldest :
  assert property (@(posedge clk) disable iff (rst) shown_valid |-> oldest_count == 1);

endmodule

bind bv_sched_queue bv_sched_ahead_chk #(
    .KIND (KIND),
    .SLOTS(SLOTS)
) u_bv_sched_ahead_chk (
    .clk          (clk),
    .rst          (rst),
    .valid_reg    (valid_reg),
    .uop_reg      (uop_reg),
    .step_reg     (step_reg),
    .older_reg    (older_reg),
    .ready_bits   (ready_bits),
    .s_kill       (s_kill),
    .s_kill_mask  (s_kill_mask),
    .m_ahead_valid(m_ahead_valid),
    .m_ahead      (m_ahead)
);
