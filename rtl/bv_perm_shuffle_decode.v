// Operation flags and pass range of one micro-op in the shuffle engine.
`include "bv_defs.vh"

module bv_perm_shuffle_decode (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BV_UOP_W-1:0] s_uop,  // a few fields only
    /* verilator lint_on UNUSEDSIGNAL */
    output wire m_compress,
    output wire m_iota,
    output wire m_index16,  // vrgatherei16
    output wire m_index_vector,  // indices come from a vector register
    output wire m_read_mask,  // the first read is v0 or the vcompress selection
    output wire [2:0] m_last_reg,  // last register of the group
    output wire [10:0] m_vlmax,
    output wire [2:0] m_pass_first,
    output wire [2:0] m_pass_last
);

  wire [2:0] funct3 = s_uop[`BV_FUNCT3];
  wire [5:0] funct6 = s_uop[`BV_FUNCT6];
  wire [2:0] sew = s_uop[`BV_UOP_SEW];
  wire [2:0] lmul = s_uop[`BV_UOP_LMUL];
  wire [63:0] index = s_uop[`BV_UOP_SCALAR];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] element_register;  // only the register number is kept
  /* verilator lint_on UNUSEDSIGNAL */

  wire gather = (funct6 == `BV_F6_VRGATHER) |
                ((funct6 == `BV_F6_VRGATHEREI16) & (funct3 == `BV_OPIVV));
  assign m_compress = (funct3 == `BV_OPMVV) & (funct6 == `BV_F6_VCOMPRESS);
  assign m_iota = (funct3 == `BV_OPMVV) & (funct6 == `BV_F6_VMUNARY0);
  assign m_index16 = (funct3 == `BV_OPIVV) & (funct6 == `BV_F6_VRGATHEREI16);
  assign m_index_vector = gather & (funct3 == `BV_OPIVV);
  assign m_read_mask = ~s_uop[`BV_VM] | m_compress;

  // A register holds 128 >> SEW elements at every LMUL. Fractional groups use one register.
  assign m_last_reg = (lmul == `BV_LMUL_2) ? 3'd1 : (lmul == `BV_LMUL_4) ? 3'd3 :
                      (lmul == `BV_LMUL_8) ? 3'd7 : 3'd0;
  assign m_vlmax = ((lmul == `BV_LMUL_F2) ? 11'd64 : (lmul == `BV_LMUL_F4) ? 11'd32 :
                    (lmul == `BV_LMUL_F8) ? 11'd16 : ({m_last_reg, 7'd0} + 11'd128)) >> sew;

  // A scalar-index gather passes over the one register that holds its element. Every other
  // operation passes over all source registers, and viota once over its mask source.
  wire scalar_gather = gather & (funct3 != `BV_OPIVV);
  assign element_register = index[10:0] >> (3'd7 - sew);
  assign m_pass_first = (scalar_gather & ~|index[63:11] & (index[10:0] < m_vlmax)) ?
                        element_register[2:0] : 3'd0;
  assign m_pass_last = scalar_gather ? m_pass_first : m_iota ? 3'd0 : m_last_reg;

endmodule
