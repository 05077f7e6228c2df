// Lane floating-point unit: the fixed-latency pipelines and the iterative divider side by side.
`include "bv_defs.vh"

module bv_fpu (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_valid,
    output wire        s_ready,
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
    output wire [ 4:0] m_fflags,
    output wire [63:0] m_div_data,
    output wire [ 4:0] m_div_fflags
);

  // Each pipeline claims its own instructions and drives zeros for the others.
  // Their valids repeat the start pipe below, which also covers divides, so they are left open.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        fma_valid;
  wire        misc_valid;
  wire        cvt_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] fma_data;
  wire [ 7:0] fma_bits;
  wire [ 4:0] fma_fflags;
  wire [63:0] misc_data;
  wire [ 7:0] misc_bits;
  wire [ 4:0] misc_fflags;
  wire [63:0] cvt_data;
  wire [ 7:0] cvt_bits;
  wire [ 4:0] cvt_fflags;

  // PIPELINES
  bv_fpu_fma u_fma (
      .clk     (clk),
      .rst     (rst),
      .s_valid (s_valid),
      .s_insn  (s_insn),
      .s_sew   (s_sew),
      .s_frm   (s_frm),
      .s_scalar(s_scalar),
      .s_vs1   (s_vs1),
      .s_vs2   (s_vs2),
      .s_vd    (s_vd),
      .s_mask  (s_mask),
      .s_active(s_active),
      .m_valid (fma_valid),
      .m_data  (fma_data),
      .m_bits  (fma_bits),
      .m_fflags(fma_fflags)
  );

  bv_fpu_misc u_misc (
      .clk     (clk),
      .rst     (rst),
      .s_valid (s_valid),
      .s_insn  (s_insn),
      .s_sew   (s_sew),
      .s_frm   (s_frm),
      .s_scalar(s_scalar),
      .s_vs1   (s_vs1),
      .s_vs2   (s_vs2),
      .s_vd    (s_vd),
      .s_mask  (s_mask),
      .s_active(s_active),
      .m_valid (misc_valid),
      .m_data  (misc_data),
      .m_bits  (misc_bits),
      .m_fflags(misc_fflags)
  );

  bv_fpu_cvt u_cvt (
      .clk     (clk),
      .rst     (rst),
      .s_valid (s_valid),
      .s_insn  (s_insn),
      .s_sew   (s_sew),
      .s_frm   (s_frm),
      .s_scalar(s_scalar),
      .s_vs1   (s_vs1),
      .s_vs2   (s_vs2),
      .s_vd    (s_vd),
      .s_mask  (s_mask),
      .s_active(s_active),
      .m_valid (cvt_valid),
      .m_data  (cvt_data),
      .m_bits  (cvt_bits),
      .m_fflags(cvt_fflags)
  );

  // ITERATIVE DIVIDE AND SQUARE ROOT
  bv_fpu_div u_div (
      .clk     (clk),
      .rst     (rst),
      .s_valid (s_valid),
      .s_insn  (s_insn),
      .s_sew   (s_sew),
      .s_frm   (s_frm),
      .s_scalar(s_scalar),
      .s_vs1   (s_vs1),
      .s_vs2   (s_vs2),
      .s_vd    (s_vd),
      .s_mask  (s_mask),
      .s_active(s_active),
      .m_data  (m_div_data),
      .m_fflags(m_div_fflags)
  );

  // RESULTS
  // Every FP-class start comes out of exactly one pipeline after the FMA latency, or is a divide.
  reg [`BV_LAT_FMA-1:0] valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {`BV_LAT_FMA{1'b0}};
    end else begin
      valid_reg <= {valid_reg[`BV_LAT_FMA-2:0], s_valid};
    end
  end

  assign s_ready  = 1'b1;
  assign m_valid  = valid_reg[`BV_LAT_FMA-1];
  assign m_data   = fma_data | misc_data | cvt_data;
  assign m_bits   = fma_bits | misc_bits | cvt_bits;
  assign m_fflags = fma_fflags | misc_fflags | cvt_fflags;

endmodule
