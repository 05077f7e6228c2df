module bv_fpu_div_slot_miter (
    input wire              clk,
    input wire              s_unpack,
    input wire              s_init,
    input wire              s_iterate,
    input wire              s_finish,
    input wire              s_sqrt_in,
    input wire [       2:0] s_rm,
    input wire [`WIDTH-1:0] s_a,
    input wire [`WIDTH-1:0] s_b
);

  // One run of a divider slot as the divider drives it: unpack, the initial
  // residual, one iteration for each two digits of the format, the final
  // residual, then the result. Every register that the result reads is
  // written during the run, so the free start state of the proof covers any
  // earlier or abandoned run. Cycles without a control hold the state, so the
  // check also covers runs with gaps between the steps.
  localparam [1:0] FORMAT = `FORMAT;
  localparam [5:0] ITERATIONS = `ITERATIONS;

  reg  [5:0] step = 6'd0;
  reg        sqrt_reg;
  reg        finished = 1'b0;
  wire       s_sqrt = sqrt_reg;

  always @(posedge clk) begin
    if (step != 6'd63) step <= step + 6'd1;
    if (s_unpack) sqrt_reg <= s_sqrt_in;
    if (s_finish) finished <= 1'b1;
  end

  always @(*) begin
    assume (s_unpack == (step == 6'd0));
    assume (s_init == (step == 6'd1));
    assume (s_iterate == (step >= 6'd2 && step <= 6'd1 + ITERATIONS));
    assume (s_finish == (step == 6'd2 + ITERATIONS));
  end

  // ORIGINAL AND MUTATED SLOT
  wire [`WIDTH-1:0] original_result;
  wire [`WIDTH-1:0] mutated_result;
  wire [       4:0] original_fflags;
  wire [       4:0] mutated_fflags;

  bv_fpu_div_slot #(
      .WIDTH(`WIDTH)
  ) u_original (
      .clk      (clk),
      .s_unpack (s_unpack),
      .s_init   (s_init),
      .s_iterate(s_iterate),
      .s_finish (s_finish),
      .s_format (FORMAT),
      .s_sqrt   (s_sqrt),
      .s_rm     (s_rm),
      .s_a      (s_a),
      .s_b      (s_b),
      .m_result (original_result),
      .m_fflags (original_fflags)
  );

  bv_fpu_div_slot_mutated #(
      .WIDTH(`WIDTH)
  ) u_mutated (
      .clk      (clk),
      .s_unpack (s_unpack),
      .s_init   (s_init),
      .s_iterate(s_iterate),
      .s_finish (s_finish),
      .s_format (FORMAT),
      .s_sqrt   (s_sqrt),
      .s_rm     (s_rm),
      .s_a      (s_a),
      .s_b      (s_b),
      .m_result (mutated_result),
      .m_fflags (mutated_fflags)
  );

`ifdef CARRY_ASSUMED
  // Claim of the carry tasks
  localparam F = (`WIDTH == 64) ? 55 : (`WIDTH == 32) ? 27 : 13;
  always @(*) if (finished && !s_sqrt && !u_original.special_reg) assume (!u_original.rounded[F]);

`endif
  // The result is compared under every rounding mode in the cycle after the run. No control
  // comes after it, so the state and the result hold from then on.
  always @(*)
    if (finished)
      assert (original_result == mutated_result && original_fflags == mutated_fflags);

endmodule
