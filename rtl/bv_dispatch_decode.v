// Decode of an accepted instruction, held for the decode stage of dispatch.
`include "bv_defs.vh"

module bv_dispatch_decode (
    input wire        clk,
    input wire        s_accept,
    input wire [31:0] s_insn,
    input wire        s_vill,
    input wire [ 2:0] s_vsew,
    input wire [ 2:0] s_vlmul,
    input wire [10:0] s_vl,
    input wire [10:0] s_vstart,

    // this cycle's instruction
    output wire m_in_illegal,
    output wire m_in_cfg,

    // the instruction in the decode stage
    output wire        m_illegal,
    output wire        m_cfg,
    output wire [ 2:0] m_cls,
    output wire [ 2:0] m_shape,
    output wire        m_load,
    output wire        m_store,
    output wire        m_vd_write,
    output wire [ 7:0] m_uop_mask,
    output wire [ 3:0] m_nreg,
    output wire [ 2:0] m_eew,
    output wire [ 2:0] m_lmul,
    output wire [10:0] m_vl,
    output wire [ 1:0] m_scalar_sel,
    output wire [ 3:0] m_p1_count,
    output wire [ 1:0] m_p1_shift,
    output wire [ 3:0] m_p2_count,
    output wire [ 1:0] m_p2_shift,
    output wire        m_p2_pair,
    output wire [ 3:0] m_p3_count
);

  localparam DECODED_W = 59;

  wire [ 2:0] in_cls;
  wire [ 2:0] in_shape;
  wire        in_load;
  wire        in_store;
  wire        in_vd_write;
  wire [ 7:0] in_uop_mask;
  wire [ 3:0] in_nreg;
  wire [ 2:0] in_eew;
  wire [ 2:0] in_lmul;
  wire [10:0] in_vl;
  wire [ 1:0] in_scalar_sel;
  wire [ 3:0] in_p1_count;
  wire [ 1:0] in_p1_shift;
  wire [ 3:0] in_p2_count;
  wire [ 1:0] in_p2_shift;
  wire        in_p2_pair;
  wire [ 3:0] in_p3_count;

  bv_decode u_decode (
      .s_insn      (s_insn),
      .s_vill      (s_vill),
      .s_vsew      (s_vsew),
      .s_vlmul     (s_vlmul),
      .s_vl        (s_vl),
      .s_vstart    (s_vstart),
      .m_illegal   (m_in_illegal),
      .m_cfg       (m_in_cfg),
      .m_cls       (in_cls),
      .m_shape     (in_shape),
      .m_load      (in_load),
      .m_store     (in_store),
      .m_vd_write  (in_vd_write),
      .m_uop_mask  (in_uop_mask),
      .m_nreg      (in_nreg),
      .m_eew       (in_eew),
      .m_lmul      (in_lmul),
      .m_vl        (in_vl),
      .m_scalar_sel(in_scalar_sel),
      .m_p1_count  (in_p1_count),
      .m_p1_shift  (in_p1_shift),
      .m_p2_count  (in_p2_count),
      .m_p2_shift  (in_p2_shift),
      .m_p2_pair   (in_p2_pair),
      .m_p3_count  (in_p3_count)
  );

  // DECODED FIELDS
  reg [DECODED_W-1:0] decoded_reg;

  always @(posedge clk) begin
    if (s_accept) begin
      decoded_reg <= {
        m_in_illegal,
        m_in_cfg,
        in_cls,
        in_shape,
        in_load,
        in_store,
        in_vd_write,
        in_uop_mask,
        in_nreg,
        in_eew,
        in_lmul,
        in_vl,
        in_scalar_sel,
        in_p1_count,
        in_p1_shift,
        in_p2_count,
        in_p2_shift,
        in_p2_pair,
        in_p3_count
      };
    end
  end

  assign {
    m_illegal,
    m_cfg,
    m_cls,
    m_shape,
    m_load,
    m_store,
    m_vd_write,
    m_uop_mask,
    m_nreg,
    m_eew,
    m_lmul,
    m_vl,
    m_scalar_sel,
    m_p1_count,
    m_p1_shift,
    m_p2_count,
    m_p2_shift,
    m_p2_pair,
    m_p3_count
  } = decoded_reg;

endmodule
