// Vector instruction decode, legality checks and micro-op split plan.
`include "bv_defs.vh"

module bv_decode (
    input  wire [31:0] s_insn,
    input  wire        s_vill,
    input  wire [ 2:0] s_vsew,
    input  wire [ 2:0] s_vlmul,
    input  wire [10:0] s_vl,
    input  wire [10:0] s_vstart,
    output reg         m_illegal,
    output wire        m_cfg,
    output wire [ 2:0] m_cls,
    output wire [ 2:0] m_shape,
    output wire        m_load,
    output wire        m_store,
    output reg         m_vd_write,
    output reg  [ 7:0] m_uop_mask,
    output reg  [ 3:0] m_nreg,
    output reg  [ 2:0] m_eew,
    output wire [ 2:0] m_lmul,
    output reg  [10:0] m_vl,
    output wire [ 1:0] m_scalar_sel,
    output reg  [ 3:0] m_p1_count,
    output reg  [ 1:0] m_p1_shift,
    output reg  [ 3:0] m_p2_count,
    output reg  [ 1:0] m_p2_shift,
    output reg         m_p2_pair,
    output reg  [ 3:0] m_p3_count
);

  // FIELDS
  wire [4:0] vd = s_insn[`BV_VD];
  wire [4:0] vs1 = s_insn[`BV_VS1];
  wire [4:0] vs2 = s_insn[`BV_VS2];
  wire vm = s_insn[`BV_VM];
  wire [2:0] nf = s_insn[`BV_NF];
  wire signed [4:0] sew_log = {2'b00, s_vsew};
  wire [2:0] mem_eew = (s_insn[14:12] == `BV_WIDTH_E8)  ? 3'd0 :
                       (s_insn[14:12] == `BV_WIDTH_E16) ? 3'd1 :
                       (s_insn[14:12] == `BV_WIDTH_E32) ? 3'd2 : 3'd3;

  // GROUP HELPERS
  function [3:0] group_regs;
    input signed [4:0] log;
    begin
      group_regs = (log <= 0) ? 4'd1 : (4'd1 << log[1:0]);
    end
  endfunction

  function misaligned;
    input [4:0] register;
    input signed [4:0] log;
    begin
      misaligned = (log > 0) && ((register & (group_regs(log) - 5'd1)) != 5'd0);
    end
  endfunction

  function overlaps;
    input [4:0] a;
    input [3:0] a_regs;
    input [4:0] b;
    input [3:0] b_regs;
    begin
      overlaps = ({1'b0, a} < {1'b0, b} + {2'b00, b_regs}) && ({1'b0, b} < {1'b0, a} + {2'b00, a_regs});
    end
  endfunction

  // Widening sources may only overlap the top of the destination group, and only at EMUL >= 1.
  function overlap_illegal;
    input [1:0] rule;
    input [4:0] dest;
    input signed [4:0] target_log;
    input [4:0] source;
    input signed [4:0] source_log;
    reg [3:0] target_regs;
    reg [3:0] source_regs;
    reg hit;
    begin
      target_regs = group_regs(target_log);
      source_regs = group_regs(source_log);
      hit = overlaps(dest, target_regs, source, source_regs);
      case (rule)
        `BV_OV_WIDEN:
        overlap_illegal = hit && !((source_log >= 0) &&
                          ({1'b0, source} + {2'b00, source_regs} == {1'b0, dest} + {2'b00, target_regs}) &&
                          (source > dest));
        `BV_OV_LOW: overlap_illegal = hit && (source != dest);
        `BV_OV_FORBID: overlap_illegal = hit;
        default: overlap_illegal = 1'b0;
      endcase
    end
  endfunction

  // CLASSIFICATION
  wire known;
  wire [3:0] feature;
  wire uses_vtype;
  wire need_vstart0;
  wire vm_must_be_1;
  wire vm_must_be_0;
  wire field_nonzero;
  wire mask_dest;
  wire has_dest;
  wire scalar_only;
  wire [1:0] body_rule;  // 0 per register, 1 vstart < vl, 2 element 0 only, 3 always
  wire signed [4:0] dest_log;
  wire signed [4:0] dest_eew;
  wire use_s1;
  wire signed [4:0] s1_log;
  wire [1:0] s1_rule;
  wire use_s2;
  wire signed [4:0] s2_log;
  wire signed [4:0] s2_eew;
  wire [1:0] s2_rule;
  wire fp_sew;
  wire [10:0] vl_eff;
  wire [1:0] ext_log;
  wire indexed;
  wire segmented;
  wire signed [4:0] idx_log;

  bv_decode_class u_class (
      .s_insn(s_insn),
      .s_vsew(s_vsew),
      .s_vlmul(s_vlmul),
      .s_vl(s_vl),
      .m_known(known),
      .m_feature(feature),
      .m_uses_vtype(uses_vtype),
      .m_need_vstart0(need_vstart0),
      .m_vm_must_be_1(vm_must_be_1),
      .m_vm_must_be_0(vm_must_be_0),
      .m_field_nonzero(field_nonzero),
      .m_mask_dest(mask_dest),
      .m_has_dest(has_dest),
      .m_scalar_only(scalar_only),
      .m_body_rule(body_rule),
      .m_dest_log(dest_log),
      .m_dest_eew(dest_eew),
      .m_use_s1(use_s1),
      .m_s1_log(s1_log),
      .m_s1_rule(s1_rule),
      .m_use_s2(use_s2),
      .m_s2_log(s2_log),
      .m_s2_eew(s2_eew),
      .m_s2_rule(s2_rule),
      .m_fp_sew(fp_sew),
      .m_vl_eff(vl_eff),
      .m_ext_log(ext_log),
      .m_indexed(indexed),
      .m_segmented(segmented),
      .m_idx_log(idx_log),
      .m_cfg(m_cfg),
      .m_cls(m_cls),
      .m_shape(m_shape),
      .m_load(m_load),
      .m_store(m_store),
      .m_scalar_sel(m_scalar_sel),
      .m_lmul(m_lmul)
  );

  // LEGALITY
  wire [3:0] dest_regs = group_regs(dest_log);
  wire [3:0] s1_regs = group_regs(s1_log);
  wire [3:0] s2_regs = group_regs(s2_log);

  wire range_bad = (dest_log > 5'sd3) | (dest_log < -5'sd3) | (dest_eew > 5'sd3) |
                   (dest_eew < 5'sd0) | (use_s1 & ((s1_log > 5'sd3) | (s1_log < -5'sd3))) |
                   (use_s2 & ((s2_log > 5'sd3) | (s2_log < -5'sd3) | (s2_eew < 5'sd0) |
                              (s2_eew > 5'sd3)));

  wire vector_dest = has_dest & ~mask_dest & (m_shape != `BV_SHAPE_MASKGEN);
  wire align_bad = ((has_dest | m_store) & misaligned(
      vd, dest_log
  )) | (use_s1 & misaligned(
      vs1, s1_log
  )) | (use_s2 & misaligned(
      vs2, s2_log
  ));

  // Mask-producing compares may overlap a source only at its lowest register.
  wire [1:0] s1_rule_eff = (m_shape == `BV_SHAPE_MASKGEN) ? `BV_OV_LOW : s1_rule;
  wire [1:0] s2_rule_eff = (m_shape == `BV_SHAPE_MASKGEN) ? `BV_OV_LOW : s2_rule;
  wire overlap_bad = has_dest & ((use_s1 & overlap_illegal(
      s1_rule_eff, vd, dest_log, vs1, s1_log
  )) | (use_s2 & overlap_illegal(
      s2_rule_eff, vd, dest_log, vs2, s2_log
  )));

  // MEMORY GROUPS
  // Field f of a segment access sits at vd + f x EMUL, with a fractional EMUL counted as one
  // register. For stores the data groups are sources and only alignment and range apply.
  wire [6:0] mem_regs = {3'd0, {1'b0, nf} + 4'd1} << ((dest_log > 5'sd0) ? dest_log[1:0] : 2'd0);
  wire [3:0] idx_regs = group_regs(idx_log);
  wire seg_bad = segmented & ((mem_regs > 7'd8) | ({2'b00, vd} + mem_regs > 7'd32));
  wire idx_bad = indexed & ((idx_log > 5'sd3) | (idx_log < -5'sd3) | misaligned(vs2, idx_log));

  // An index group wider than the data may overlap only at its lowest register, a narrower one
  // only the top of the data group, and a segment load may not overlap it at all.
  wire [1:0] idx_rule = ({2'b00, mem_eew} > sew_log) ? `BV_OV_LOW :
                        ({2'b00, mem_eew} < sew_log) ? `BV_OV_WIDEN : `BV_OV_NONE;
  wire idx_overlap_bad = indexed & m_load & (segmented ? overlaps(
      vd, mem_regs[3:0], vs2, idx_regs
  ) : overlap_illegal(
      idx_rule, vd, dest_log, vs2, idx_log
  ));

  wire mask_overlap_bad = ~vm & vector_dest & (vd == 5'd0);
  wire vm_bad = (vm_must_be_1 & ~vm) | (vm_must_be_0 & vm);
  wire vstart_bad = need_vstart0 & (s_vstart != 11'd0);
  wire sew_bad = fp_sew & (s_vsew == `BV_SEW_8);
  wire vtype_bad = uses_vtype & s_vill;

  // A vsetvl is judged by its encoding alone. Keeping it apart keeps the checks below off the
  // path from the instruction port to the speculative vtype, which synthesis does not always find.
  always @(*) begin
    if (m_cfg) begin
      m_illegal = ~known;
    end else begin
      m_illegal = ~known | vtype_bad | range_bad | align_bad | overlap_bad | mask_overlap_bad |
                  vm_bad | vstart_bad | sew_bad | field_nonzero | seg_bad | idx_bad |
                  idx_overlap_bad;
    end
  end

  wire group_permute = has_dest & ~scalar_only &
                       ((feature == `BV_FEAT_SLIDE) | (feature == `BV_FEAT_GATHER) |
                        (feature == `BV_FEAT_COMPRESS) | (feature == `BV_FEAT_IOTA));

  // SPLIT PLAN
  reg [7:0] body;
  reg [11:0] reg_start;
  integer k;
  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      reg_start = k[11:0] << (3'd7 - dest_eew[2:0]);
      body[k] = (k < dest_regs) && (reg_start < {1'b0, vl_eff}) &&
                ((reg_start + (12'd1 << (3'd7 - dest_eew[2:0]))) > {1'b0, s_vstart}) &&
                (s_vstart < vl_eff);
    end
  end

  wire split_shape = (m_shape == `BV_SHAPE_ELEM) | (m_shape == `BV_SHAPE_WIDEN) |
                     (m_shape == `BV_SHAPE_WIDEN_W) | (m_shape == `BV_SHAPE_NARROW) |
                     (m_shape == `BV_SHAPE_EXT);
  reg single_uop;
  always @(*) begin
    case (body_rule)
      2'd1: single_uop = (s_vstart < vl_eff);
      2'd2: single_uop = (s_vstart == 11'd0) && (vl_eff != 11'd0);
      2'd3: single_uop = 1'b1;
      default: single_uop = 1'b1;
    endcase
    if (m_shape == `BV_SHAPE_MASKGEN) single_uop = (s_vstart < vl_eff);
  end

  always @(*) begin
    m_vd_write = has_dest & ~scalar_only;
    m_eew = dest_eew[2:0];
    m_vl = vl_eff;
    // An illegal instruction sends no micro-op whatever its mask, so the mask skips the legality
    // checks, which are the deepest logic here.
    if (m_cfg) begin
      m_uop_mask = 8'd0;
    end else if (split_shape) begin
      m_uop_mask = body;
    end else begin
      m_uop_mask = {7'd0, single_uop};
    end
    // A permute that reads across its group renames every register of its destination group.
    m_nreg = group_permute ? dest_regs :
             (m_shape != `BV_SHAPE_MEM) ? {3'd0, m_vd_write} :
             segmented ? mem_regs[3:0] : dest_regs;
    m_p1_count = ~use_s1 ? 4'd0 :
                 ((m_shape == `BV_SHAPE_MASKGEN) | (feature == `BV_FEAT_GATHER)) ? s1_regs : 4'd1;
    m_p1_shift = ((m_shape == `BV_SHAPE_WIDEN) | (m_shape == `BV_SHAPE_WIDEN_W)) ? 2'd1 : 2'd0;
    m_p2_count = indexed ? idx_regs :
                 ~use_s2 ? 4'd0 :
                 ((m_shape == `BV_SHAPE_MASKGEN) | (m_shape == `BV_SHAPE_WHOLE)) ? s2_regs :
                 ((m_shape == `BV_SHAPE_NARROW) && (s2_log > 5'sd0)) ? 4'd2 : 4'd1;
    m_p2_shift = (m_shape == `BV_SHAPE_WIDEN) ? 2'd1 :
                 (m_shape == `BV_SHAPE_EXT) ? ext_log[1:0] : 2'd0;
    m_p2_pair = (m_shape == `BV_SHAPE_NARROW);
    m_p3_count = m_store ? m_nreg : 4'd0;
  end

endmodule
