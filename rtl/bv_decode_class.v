// Instruction classification: unit class, operand shape, group sizes and the rules each form obeys.
`include "bv_defs.vh"

module bv_decode_class (
    // The destination field is checked by the caller.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [31:0] s_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        [ 2:0] s_vsew,
    input  wire        [ 2:0] s_vlmul,
    input  wire        [10:0] s_vl,
    output wire               m_known,
    output wire        [ 3:0] m_feature,
    output wire               m_uses_vtype,
    output wire               m_need_vstart0,
    output wire               m_vm_must_be_1,
    output wire               m_vm_must_be_0,
    output wire               m_field_nonzero,
    output wire               m_mask_dest,
    output wire               m_has_dest,
    output wire               m_scalar_only,
    output wire        [ 1:0] m_body_rule,
    output wire signed [ 4:0] m_dest_log,
    output wire signed [ 4:0] m_dest_eew,
    output wire               m_use_s1,
    output wire signed [ 4:0] m_s1_log,
    output wire        [ 1:0] m_s1_rule,
    output wire               m_use_s2,
    output wire signed [ 4:0] m_s2_log,
    output wire signed [ 4:0] m_s2_eew,
    output wire        [ 1:0] m_s2_rule,
    output wire               m_fp_sew,
    output wire        [10:0] m_vl_eff,
    output wire        [ 1:0] m_ext_log,
    output wire               m_indexed,
    output wire               m_segmented,
    output wire signed [ 4:0] m_idx_log,
    output reg                m_cfg,
    output reg         [ 2:0] m_cls,
    output reg         [ 2:0] m_shape,
    output reg                m_load,
    output reg                m_store,
    output reg         [ 1:0] m_scalar_sel,
    output reg         [ 2:0] m_lmul
);

  localparam SCALAR_RS1 = 2'd0;
  localparam SCALAR_FRS1 = 2'd1;
  localparam SCALAR_SIMM = 2'd2;
  localparam SCALAR_UIMM = 2'd3;

  // FIELDS
  wire [6:0] opcode = s_insn[`BV_OPCODE];
  wire [2:0] funct3 = s_insn[`BV_FUNCT3];
  wire [4:0] vs1 = s_insn[`BV_VS1];
  wire [4:0] vs2 = s_insn[`BV_VS2];
  wire vm = s_insn[`BV_VM];
  wire [5:0] funct6 = s_insn[`BV_FUNCT6];
  wire [1:0] mop = s_insn[`BV_MOP];
  wire mew = s_insn[`BV_MEW];
  wire [2:0] nf = s_insn[`BV_NF];
  wire [4:0] lumop = s_insn[`BV_LUMOP];

  wire signed [4:0] lmul_log = {{2{s_vlmul[2]}}, s_vlmul};
  wire signed [4:0] sew_log = {2'b00, s_vsew};

  wire form_v = (funct3 == `BV_OPIVV) | (funct3 == `BV_OPMVV) | (funct3 == `BV_OPFVV);
  wire form_x = (funct3 == `BV_OPIVX) | (funct3 == `BV_OPMVX) | (funct3 == `BV_OPFVF);
  wire form_i = (funct3 == `BV_OPIVI);
  wire opi = (funct3 == `BV_OPIVV) | (funct3 == `BV_OPIVX) | (funct3 == `BV_OPIVI);
  wire opm = (funct3 == `BV_OPMVV) | (funct3 == `BV_OPMVX);
  wire opf = (funct3 == `BV_OPFVV) | (funct3 == `BV_OPFVF);

  wire [2:0] mem_eew = (s_insn[14:12] == `BV_WIDTH_E8)  ? 3'd0 :
                       (s_insn[14:12] == `BV_WIDTH_E16) ? 3'd1 :
                       (s_insn[14:12] == `BV_WIDTH_E32) ? 3'd2 : 3'd3;
  wire mem_width_ok = (s_insn[14:12] == `BV_WIDTH_E8) | (s_insn[14:12] == `BV_WIDTH_E16) |
                      (s_insn[14:12] == `BV_WIDTH_E32) | (s_insn[14:12] == `BV_WIDTH_E64);
  wire whole_nf_ok = (nf == 3'd0) | (nf == 3'd1) | (nf == 3'd3) | (nf == 3'd7);
  wire [4:0] whole_log = (nf == 3'd7) ? 5'sd3 : (nf == 3'd3) ? 5'sd2 : (nf == 3'd1) ? 5'sd1 : 5'sd0;

  // CLASSIFICATION
  reg known;
  reg [3:0] feature;
  reg uses_vtype;
  reg need_vstart0;
  reg vm_must_be_1;
  reg vm_must_be_0;
  reg field_nonzero;
  reg mask_dest;
  reg has_dest;
  reg scalar_only;
  reg [1:0] body_rule;  // 0 per register, 1 vstart < vl, 2 element 0 only, 3 always
  reg signed [4:0] dest_log;
  reg signed [4:0] dest_eew;
  reg use_s1;
  reg signed [4:0] s1_log;
  reg [1:0] s1_rule;
  reg use_s2;
  reg signed [4:0] s2_log;
  reg signed [4:0] s2_eew;
  reg [1:0] s2_rule;
  reg fp_sew;
  reg [10:0] vl_eff;
  reg [4:0] ext_log;
  reg indexed;
  reg segmented;
  reg signed [4:0] idx_log;

  always @(*) begin
    known = 1'b0;
    feature = `BV_FEAT_NONE;
    uses_vtype = 1'b1;
    need_vstart0 = 1'b0;
    vm_must_be_1 = 1'b0;
    vm_must_be_0 = 1'b0;
    field_nonzero = 1'b0;
    mask_dest = 1'b0;
    has_dest = 1'b1;
    scalar_only = 1'b0;
    body_rule = 2'd0;
    dest_log = lmul_log;
    dest_eew = sew_log;
    use_s1 = form_v;
    s1_log = lmul_log;
    s1_rule = `BV_OV_NONE;
    use_s2 = 1'b1;
    s2_log = lmul_log;
    s2_eew = sew_log;
    s2_rule = `BV_OV_NONE;
    fp_sew = 1'b0;
    vl_eff = s_vl;
    ext_log = 5'd0;
    indexed = 1'b0;
    segmented = 1'b0;
    idx_log = 5'sd0;
    m_cfg = 1'b0;
    m_cls = `BV_CLS_INT;
    m_shape = `BV_SHAPE_ELEM;
    m_load = 1'b0;
    m_store = 1'b0;
    m_scalar_sel = form_i ? SCALAR_SIMM : (funct3 == `BV_OPFVF) ? SCALAR_FRS1 : SCALAR_RS1;
    m_lmul = s_vlmul;

    if (opcode == `BV_OP_V && funct3 == `BV_OPCFG) begin
      // VSETVL FAMILY
      m_cfg = 1'b1;
      uses_vtype = 1'b0;
      has_dest = 1'b0;
      use_s1 = 1'b0;
      use_s2 = 1'b0;
      known = ~s_insn[31] | (s_insn[31:30] == 2'b11) | (s_insn[30:25] == 6'b000000);
    end else if (opcode == `BV_OP_V && opi) begin
      // INTEGER OPI
      case (funct6)
        `BV_F6_VADD, `BV_F6_VAND, `BV_F6_VOR, `BV_F6_VXOR, `BV_F6_VSADDU, `BV_F6_VSADD:
        known = 1'b1;
        `BV_F6_VSUB, `BV_F6_VMINU, `BV_F6_VMIN, `BV_F6_VMAXU, `BV_F6_VMAX, `BV_F6_VSSUBU, `BV_F6_VSSUB:
        known = ~form_i;
        `BV_F6_VRSUB: known = ~form_v;
        `BV_F6_VSLL, `BV_F6_VSRL, `BV_F6_VSRA, `BV_F6_VSSRL, `BV_F6_VSSRA: begin
          known = 1'b1;
          if (form_i) m_scalar_sel = SCALAR_UIMM;
        end
        `BV_F6_VADC, `BV_F6_VSBC: begin
          known = (funct6 == `BV_F6_VADC) | ~form_i;
          vm_must_be_0 = 1'b1;
        end
        `BV_F6_VMADC, `BV_F6_VMSBC: begin
          known   = (funct6 == `BV_F6_VMADC) | ~form_i;
          m_shape = `BV_SHAPE_MASKGEN;
        end
        `BV_F6_VMERGE: begin
          known = 1'b1;
          if (vm) begin
            // vmv.v.v, vmv.v.x, vmv.v.i
            field_nonzero = (vs2 != 5'd0);
            use_s2 = 1'b0;
          end
        end
        `BV_F6_VMSEQ, `BV_F6_VMSNE, `BV_F6_VMSLEU, `BV_F6_VMSLE: begin
          known   = 1'b1;
          m_shape = `BV_SHAPE_MASKGEN;
        end
        `BV_F6_VMSLTU, `BV_F6_VMSLT: begin
          known   = ~form_i;
          m_shape = `BV_SHAPE_MASKGEN;
        end
        `BV_F6_VMSGTU, `BV_F6_VMSGT: begin
          known   = ~form_v;
          m_shape = `BV_SHAPE_MASKGEN;
        end
        `BV_F6_VSMUL: begin
          known = 1'b1;
          if (form_i) begin
            // vmv<nr>r.v copies whole registers and ignores vl, but traps with vill as Spike does
            known = (vs1 == 5'd0) | (vs1 == 5'd1) | (vs1 == 5'd3) | (vs1 == 5'd7);
            vm_must_be_1 = 1'b1;
            dest_log = (vs1 == 5'd7) ? 5'sd3 : (vs1 == 5'd3) ? 5'sd2 : (vs1 == 5'd1) ? 5'sd1 : 5'sd0;
            s2_log = dest_log;
            vl_eff = {7'd0, vs1[2:0] + 4'd1} << (3'd7 - s_vsew);
          end else begin
            m_cls = `BV_CLS_MUL;
          end
        end
        `BV_F6_VNSRL, `BV_F6_VNSRA, `BV_F6_VNCLIPU, `BV_F6_VNCLIP: begin
          known = 1'b1;
          if (form_i) m_scalar_sel = SCALAR_UIMM;
          m_shape = `BV_SHAPE_NARROW;
          s2_log  = lmul_log + 5'sd1;
          s2_eew  = sew_log + 5'sd1;
          s2_rule = `BV_OV_LOW;
        end
        `BV_F6_VWREDSUMU, `BV_F6_VWREDSUM: begin
          known = form_v;
          m_cls = `BV_CLS_PERM;
          m_shape = `BV_SHAPE_WHOLE;
          need_vstart0 = 1'b1;
          mask_dest = 1'b1;
          body_rule = 2'd1;
          dest_log = 5'sd0;
          dest_eew = sew_log + 5'sd1;
          s1_log = 5'sd0;
        end
        `BV_F6_VRGATHER: begin
          known = 1'b1;
          if (form_i) m_scalar_sel = SCALAR_UIMM;
          m_cls   = `BV_CLS_PERM;
          m_shape = `BV_SHAPE_WHOLE;
          s1_rule = `BV_OV_FORBID;
          s2_rule = `BV_OV_FORBID;
          feature = `BV_FEAT_GATHER;
        end
        `BV_F6_VSLIDEUP, `BV_F6_VSLIDEDOWN: begin
          // vrgatherei16.vv shares the vslideup code
          known = ~form_v | (funct6 == `BV_F6_VSLIDEUP);
          if (form_i) m_scalar_sel = SCALAR_UIMM;
          if (form_v) s1_log = lmul_log + 5'sd1 - sew_log;
          m_cls   = `BV_CLS_PERM;
          m_shape = `BV_SHAPE_WHOLE;
          s2_rule = (funct6 == `BV_F6_VSLIDEUP) ? `BV_OV_FORBID : `BV_OV_NONE;
          s1_rule = `BV_OV_FORBID;
          feature = form_v ? `BV_FEAT_GATHER : `BV_FEAT_SLIDE;
        end
        default: known = 1'b0;
      endcase
    end else if (opcode == `BV_OP_V && opm) begin
      // INTEGER OPM
      case (funct6)
        `BV_F6_VREDSUM, `BV_F6_VREDAND, `BV_F6_VREDOR, `BV_F6_VREDXOR,
        `BV_F6_VREDMINU, `BV_F6_VREDMIN, `BV_F6_VREDMAXU, `BV_F6_VREDMAX: begin
          known = form_v;
          m_cls = `BV_CLS_PERM;
          m_shape = `BV_SHAPE_WHOLE;
          need_vstart0 = 1'b1;
          mask_dest = 1'b1;
          body_rule = 2'd1;
          dest_log = 5'sd0;
          s1_log = 5'sd0;
        end
        `BV_F6_VAADDU, `BV_F6_VAADD, `BV_F6_VASUBU, `BV_F6_VASUB: known = 1'b1;
        `BV_F6_VSLIDE1UP, `BV_F6_VSLIDE1DOWN: begin
          known   = form_x;
          m_cls   = `BV_CLS_PERM;
          m_shape = `BV_SHAPE_WHOLE;
          s2_rule = (funct6 == `BV_F6_VSLIDE1UP) ? `BV_OV_FORBID : `BV_OV_NONE;
          feature = `BV_FEAT_SLIDE;
        end
        `BV_F6_VWXUNARY0: begin
          m_cls   = `BV_CLS_PERM;
          m_shape = `BV_SHAPE_WHOLE;
          use_s1  = 1'b0;
          if (form_v) begin
            // vmv.x.s, vcpop.m, vfirst.m
            known = (vs1 == `BV_VWXUNARY0_VMV_X_S) | (vs1 == `BV_VWXUNARY0_VCPOP) |
                    (vs1 == `BV_VWXUNARY0_VFIRST);
            vm_must_be_1 = (vs1 == `BV_VWXUNARY0_VMV_X_S);
            need_vstart0 = (vs1 != `BV_VWXUNARY0_VMV_X_S);
            has_dest = 1'b0;
            scalar_only = 1'b1;
            body_rule = 2'd3;
            s2_log = 5'sd0;
          end else begin
            // vmv.s.x
            known = 1'b1;
            vm_must_be_1 = 1'b1;
            field_nonzero = (vs2 != 5'd0);
            use_s2 = 1'b0;
            dest_log = 5'sd0;
            body_rule = 2'd2;
          end
        end
        `BV_F6_VXUNARY0: begin
          known   = form_v && (vs1[4:3] == 2'b00) && (vs1[2:1] != 2'b00);
          use_s1  = 1'b0;
          m_shape = `BV_SHAPE_EXT;
          ext_log = (vs1[2:1] == 2'b01) ? 5'd3 : (vs1[2:1] == 2'b10) ? 5'd2 : 5'd1;
          s2_log  = lmul_log - ext_log;
          s2_eew  = sew_log - ext_log;
          s2_rule = `BV_OV_WIDEN;
        end
        `BV_F6_VMUNARY0: begin
          use_s1 = 1'b0;
          if (vs1 == `BV_VMUNARY0_VID) begin
            known = form_v;
            field_nonzero = (vs2 != 5'd0);
            use_s2 = 1'b0;
          end else if (vs1 == `BV_VMUNARY0_VIOTA) begin
            known = form_v;
            need_vstart0 = 1'b1;
            m_cls = `BV_CLS_PERM;
            m_shape = `BV_SHAPE_WHOLE;
            s2_log = 5'sd0;
            s2_rule = `BV_OV_FORBID;
            feature = `BV_FEAT_IOTA;
          end else begin
            // vmsbf.m, vmsof.m, vmsif.m
            known = form_v && ((vs1 == `BV_VMUNARY0_VMSBF) | (vs1 == `BV_VMUNARY0_VMSOF) |
                               (vs1 == `BV_VMUNARY0_VMSIF));
            need_vstart0 = 1'b1;
            m_cls = `BV_CLS_PERM;
            m_shape = `BV_SHAPE_WHOLE;
            body_rule = 2'd1;
            dest_log = 5'sd0;
            s2_log = 5'sd0;
            s2_rule = `BV_OV_FORBID;
          end
        end
        `BV_F6_VCOMPRESS: begin
          known = form_v;
          vm_must_be_1 = 1'b1;
          need_vstart0 = 1'b1;
          m_cls = `BV_CLS_PERM;
          m_shape = `BV_SHAPE_WHOLE;
          s1_log = 5'sd0;
          s1_rule = `BV_OV_FORBID;
          s2_rule = `BV_OV_FORBID;
          feature = `BV_FEAT_COMPRESS;
        end
        `BV_F6_VMANDN, `BV_F6_VMAND, `BV_F6_VMOR, `BV_F6_VMXOR,
        `BV_F6_VMORN, `BV_F6_VMNAND, `BV_F6_VMNOR, `BV_F6_VMXNOR: begin
          known = form_v;
          vm_must_be_1 = 1'b1;
          m_cls = `BV_CLS_PERM;
          m_shape = `BV_SHAPE_WHOLE;
          body_rule = 2'd1;
          dest_log = 5'sd0;
          s1_log = 5'sd0;
          s2_log = 5'sd0;
        end
        `BV_F6_VDIVU, `BV_F6_VDIV, `BV_F6_VREMU, `BV_F6_VREM, `BV_F6_VMULHU, `BV_F6_VMUL,
        `BV_F6_VMULHSU, `BV_F6_VMULH, `BV_F6_VMADD, `BV_F6_VNMSUB, `BV_F6_VMACC, `BV_F6_VNMSAC: begin
          known = 1'b1;
          m_cls = `BV_CLS_MUL;
        end
        `BV_F6_VWADDU, `BV_F6_VWADD, `BV_F6_VWSUBU, `BV_F6_VWSUB: begin
          known   = 1'b1;
          m_shape = `BV_SHAPE_WIDEN;
        end
        `BV_F6_VWADDU_W, `BV_F6_VWADD_W, `BV_F6_VWSUBU_W, `BV_F6_VWSUB_W: begin
          known   = 1'b1;
          m_shape = `BV_SHAPE_WIDEN_W;
        end
        `BV_F6_VWMULU, `BV_F6_VWMULSU, `BV_F6_VWMUL, `BV_F6_VWMACCU, `BV_F6_VWMACC, `BV_F6_VWMACCSU: begin
          known   = 1'b1;
          m_cls   = `BV_CLS_MUL;
          m_shape = `BV_SHAPE_WIDEN;
        end
        `BV_F6_VWMACCUS: begin
          known   = form_x;
          m_cls   = `BV_CLS_MUL;
          m_shape = `BV_SHAPE_WIDEN;
        end
        default: known = 1'b0;
      endcase
      // widening forms: destination at 2*SEW and 2*LMUL
      if (m_shape == `BV_SHAPE_WIDEN || m_shape == `BV_SHAPE_WIDEN_W) begin
        dest_log = lmul_log + 5'sd1;
        dest_eew = sew_log + 5'sd1;
        s1_rule  = `BV_OV_WIDEN;
        s2_rule  = (m_shape == `BV_SHAPE_WIDEN) ? `BV_OV_WIDEN : `BV_OV_NONE;
        if (m_shape == `BV_SHAPE_WIDEN_W) begin
          s2_log = lmul_log + 5'sd1;
          s2_eew = sew_log + 5'sd1;
        end
      end
    end else if (opcode == `BV_OP_V && opf) begin
      // FLOATING POINT
      fp_sew = 1'b1;
      m_cls  = `BV_CLS_FP;
      known  = 1'b1;
      if (funct6 == 6'b010000) begin
        m_cls = `BV_CLS_PERM;
        m_shape = `BV_SHAPE_WHOLE;
        vm_must_be_1 = 1'b1;
        use_s1 = 1'b0;
        if (form_v) begin
          // vfmv.f.s
          known = (vs1 == 5'd0);
          has_dest = 1'b0;
          scalar_only = 1'b1;
          body_rule = 2'd3;
          s2_log = 5'sd0;
        end else begin
          // vfmv.s.f
          field_nonzero = (vs2 != 5'd0);
          use_s2 = 1'b0;
          dest_log = 5'sd0;
          body_rule = 2'd2;
        end
      end else begin
        case (funct6)
          6'b000000, 6'b000010, 6'b000100, 6'b000110, 6'b001000, 6'b001001, 6'b001010,
          6'b100000, 6'b100100, 6'b101000, 6'b101001, 6'b101010, 6'b101011,
          6'b101100, 6'b101101, 6'b101110, 6'b101111:
          known = 1'b1;
          6'b100001, 6'b100111: known = form_x;
          6'b010111: begin
            known = form_x;
            if (vm) begin
              field_nonzero = (vs2 != 5'd0);
              use_s2 = 1'b0;
            end
          end
          6'b000001, 6'b000011, 6'b000101, 6'b000111, 6'b110001, 6'b110011: begin
            // FP reductions
            // vfwredusum and vfwredosum are reserved at SEW 64, where 2*SEW exceeds ELEN.
            known = form_v & ~(funct6[5] & (s_vsew == `BV_SEW_64));
            m_cls = `BV_CLS_PERM;
            m_shape = `BV_SHAPE_WHOLE;
            need_vstart0 = 1'b1;
            mask_dest = 1'b1;
            body_rule = 2'd1;
            dest_log = 5'sd0;
            s1_log = 5'sd0;
            feature = `BV_FEAT_FP_REDUCTION;
          end
          6'b001110, 6'b001111: begin
            known   = form_x;
            m_cls   = `BV_CLS_PERM;
            m_shape = `BV_SHAPE_WHOLE;
            s2_rule = (funct6 == 6'b001110) ? `BV_OV_FORBID : `BV_OV_NONE;
            feature = `BV_FEAT_SLIDE;
          end
          6'b010010: begin
            // conversions: single, widening, narrowing
            known = form_v && (vs1[4:3] != 2'b11) && (vs1[4] | (vs1[2:0] != 3'b101)) &&
                    !((vs1[4:3] == 2'b00) && (vs1[2:1] == 2'b10));
            use_s1 = 1'b0;
            // 8-bit integers to FP16 and back also run at SEW 8
            if ((vs1[4:1] == 4'b0101) | ((vs1[4:3] == 2'b10) & (vs1[2:1] != 2'b01) & (vs1[2:1] != 2'b10)))
              fp_sew = 1'b0;
            if (vs1[4:3] == 2'b01) m_shape = `BV_SHAPE_WIDEN;
            if (vs1[4:3] == 2'b10) m_shape = `BV_SHAPE_NARROW;
          end
          6'b010011: begin
            known  = form_v && ((vs1 == 5'd0) | (vs1 == 5'd4) | (vs1 == 5'd5) | (vs1 == 5'd16));
            use_s1 = 1'b0;
          end
          6'b011000, 6'b011001, 6'b011011, 6'b011100: begin
            known   = 1'b1;
            m_shape = `BV_SHAPE_MASKGEN;
          end
          6'b011101, 6'b011111: begin
            known   = form_x;
            m_shape = `BV_SHAPE_MASKGEN;
          end
          6'b110000, 6'b110010, 6'b111000, 6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
            known   = 1'b1;
            m_shape = `BV_SHAPE_WIDEN;
          end
          6'b110100, 6'b110110: begin
            known   = 1'b1;
            m_shape = `BV_SHAPE_WIDEN_W;
          end
          default: known = 1'b0;
        endcase
        if (m_shape == `BV_SHAPE_WIDEN || m_shape == `BV_SHAPE_WIDEN_W) begin
          dest_log = lmul_log + 5'sd1;
          dest_eew = sew_log + 5'sd1;
          s1_rule  = `BV_OV_WIDEN;
          s2_rule  = (m_shape == `BV_SHAPE_WIDEN) ? `BV_OV_WIDEN : `BV_OV_NONE;
          if (m_shape == `BV_SHAPE_WIDEN_W) begin
            s2_log = lmul_log + 5'sd1;
            s2_eew = sew_log + 5'sd1;
          end
        end
        if (m_shape == `BV_SHAPE_NARROW) begin
          s2_log  = lmul_log + 5'sd1;
          s2_eew  = sew_log + 5'sd1;
          s2_rule = `BV_OV_LOW;
        end
      end
    end else if ((opcode == `BV_OP_LOAD_FP || opcode == `BV_OP_STORE_FP) && mem_width_ok) begin
      // LOADS AND STORES
      m_cls = (opcode == `BV_OP_LOAD_FP) ? `BV_CLS_LD : `BV_CLS_ST;
      m_shape = `BV_SHAPE_MEM;
      m_scalar_sel = SCALAR_RS1;
      m_load = (opcode == `BV_OP_LOAD_FP);
      m_store = ~m_load;
      has_dest = m_load;
      use_s1 = 1'b0;
      use_s2 = 1'b0;
      dest_eew = {2'b00, mem_eew};
      dest_log = {2'b00, mem_eew} - sew_log + lmul_log;
      if (mop == `BV_MOP_UNIT) begin
        if (lumop == `BV_LUMOP_PLAIN) begin
          known = ~mew;
          segmented = (nf != 3'd0);
          if (segmented) feature = `BV_FEAT_SEGMENT;
        end else if (lumop == `BV_LUMOP_WHOLE) begin
          known = ~mew & whole_nf_ok & (m_load | (mem_eew == 3'd0));
          uses_vtype = 1'b0;
          vm_must_be_1 = 1'b1;
          dest_log = whole_log;
        end else if (lumop == `BV_LUMOP_MASK) begin
          known = ~mew & (nf == 3'd0) & (mem_eew == 3'd0);
          vm_must_be_1 = 1'b1;
          dest_log = 5'sd0;
        end else begin
          // fault-only-first
          known = ~mew & m_load & (lumop == `BV_LUMOP_FF);
          segmented = (nf != 3'd0);
          feature = segmented ? `BV_FEAT_SEGMENT : `BV_FEAT_FAULT_FIRST;
        end
      end else begin
        // strided and indexed
        known = ~mew;
        segmented = (nf != 3'd0);
        feature = segmented ? `BV_FEAT_SEGMENT : (mop == `BV_MOP_STRIDED) ? `BV_FEAT_STRIDED : `BV_FEAT_INDEXED;
        // Indexed data takes SEW and LMUL from vtype, and the width field sizes the indices.
        if (mop[0]) begin
          indexed  = 1'b1;
          idx_log  = {2'b00, mem_eew} - sew_log + lmul_log;
          dest_eew = sew_log;
          dest_log = lmul_log;
        end
      end
      m_lmul = dest_log[2:0];
      // A store reads its data group and never writes a register.
      if (m_store) mask_dest = 1'b1;
    end

    // Spike raises illegal instruction on a nonzero vstart for every vector instruction other
    // than loads, stores and vsetvl, and the unit follows it.
    if ((opcode == `BV_OP_V) && ~m_cfg) need_vstart0 = 1'b1;

    // compares write one mask register
    if (m_shape == `BV_SHAPE_MASKGEN) dest_log = 5'sd0;
  end

  // OUTPUTS
  assign m_known = known;
  assign m_feature = feature;
  assign m_uses_vtype = uses_vtype;
  assign m_need_vstart0 = need_vstart0;
  assign m_vm_must_be_1 = vm_must_be_1;
  assign m_vm_must_be_0 = vm_must_be_0;
  assign m_field_nonzero = field_nonzero;
  assign m_mask_dest = mask_dest;
  assign m_has_dest = has_dest;
  assign m_scalar_only = scalar_only;
  assign m_body_rule = body_rule;
  assign m_dest_log = dest_log;
  assign m_dest_eew = dest_eew;
  assign m_use_s1 = use_s1;
  assign m_s1_log = s1_log;
  assign m_s1_rule = s1_rule;
  assign m_use_s2 = use_s2;
  assign m_s2_log = s2_log;
  assign m_s2_eew = s2_eew;
  assign m_s2_rule = s2_rule;
  assign m_fp_sew = fp_sew;
  assign m_vl_eff = vl_eff;
  assign m_ext_log = ext_log[1:0];
  assign m_indexed = indexed;
  assign m_segmented = segmented;
  assign m_idx_log = idx_log;

endmodule
