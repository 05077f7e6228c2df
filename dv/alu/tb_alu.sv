`include "bv_defs.vh"

module tb_alu;

  // OPERATION TABLE
  localparam int KIND_ELEM = 0;
  localparam int KIND_WIDEN = 1;
  localparam int KIND_WIDEN_W = 2;
  localparam int KIND_NARROW = 3;
  localparam int KIND_EXT = 4;
  localparam int KIND_ID = 5;
  localparam int KIND_WHOLE = 6;

  localparam int VM_FREE = 0;
  localparam int VM_ZERO = 1;
  localparam int VM_ONE = 2;

  typedef struct {
    string    name;
    bit [5:0] funct6;
    bit       opm;
    bit       vv;
    bit       vx;
    bit       vi;
    int       kind;
    bit [4:0] selector;      // vs1 field of the unary groups
    int       vm_rule;
    bit       imm_unsigned;  // uimm5 rather than simm5
    int       min_sew;
    int       max_sew;
  } op_t;

  op_t ops[$];

  function automatic void add_op(string name, bit [5:0] funct6, bit opm, bit vv, bit vx, bit vi,
                                 int kind = KIND_ELEM, int vm_rule = VM_FREE, bit imm_unsigned = 0,
                                 bit [4:0] selector = 0, int min_sew = 0, int max_sew = 3);
    op_t op;
    op.name = name;
    op.funct6 = funct6;
    op.opm = opm;
    op.vv = vv;
    op.vx = vx;
    op.vi = vi;
    op.kind = kind;
    op.selector = selector;
    op.vm_rule = vm_rule;
    op.imm_unsigned = imm_unsigned;
    op.min_sew = min_sew;
    op.max_sew = max_sew;
    ops.push_back(op);
  endfunction

  function automatic void build_ops();
    add_op("vadd", `BV_F6_VADD, 0, 1, 1, 1);
    add_op("vsub", `BV_F6_VSUB, 0, 1, 1, 0);
    add_op("vrsub", `BV_F6_VRSUB, 0, 0, 1, 1);
    add_op("vminu", `BV_F6_VMINU, 0, 1, 1, 0);
    add_op("vmin", `BV_F6_VMIN, 0, 1, 1, 0);
    add_op("vmaxu", `BV_F6_VMAXU, 0, 1, 1, 0);
    add_op("vmax", `BV_F6_VMAX, 0, 1, 1, 0);
    add_op("vand", `BV_F6_VAND, 0, 1, 1, 1);
    add_op("vor", `BV_F6_VOR, 0, 1, 1, 1);
    add_op("vxor", `BV_F6_VXOR, 0, 1, 1, 1);
    add_op("vadc", `BV_F6_VADC, 0, 1, 1, 1, KIND_ELEM, VM_ZERO);
    add_op("vmadc", `BV_F6_VMADC, 0, 1, 1, 1);
    add_op("vsbc", `BV_F6_VSBC, 0, 1, 1, 0, KIND_ELEM, VM_ZERO);
    add_op("vmsbc", `BV_F6_VMSBC, 0, 1, 1, 0);
    add_op("vmerge", `BV_F6_VMERGE, 0, 1, 1, 1, KIND_ELEM, VM_ZERO);
    add_op("vmv.v", `BV_F6_VMERGE, 0, 1, 1, 1, KIND_ELEM, VM_ONE);
    add_op("vmseq", `BV_F6_VMSEQ, 0, 1, 1, 1);
    add_op("vmsne", `BV_F6_VMSNE, 0, 1, 1, 1);
    add_op("vmsltu", `BV_F6_VMSLTU, 0, 1, 1, 0);
    add_op("vmslt", `BV_F6_VMSLT, 0, 1, 1, 0);
    add_op("vmsleu", `BV_F6_VMSLEU, 0, 1, 1, 1);
    add_op("vmsle", `BV_F6_VMSLE, 0, 1, 1, 1);
    add_op("vmsgtu", `BV_F6_VMSGTU, 0, 0, 1, 1);
    add_op("vmsgt", `BV_F6_VMSGT, 0, 0, 1, 1);
    add_op("vsaddu", `BV_F6_VSADDU, 0, 1, 1, 1);
    add_op("vsadd", `BV_F6_VSADD, 0, 1, 1, 1);
    add_op("vssubu", `BV_F6_VSSUBU, 0, 1, 1, 0);
    add_op("vssub", `BV_F6_VSSUB, 0, 1, 1, 0);
    add_op("vsll", `BV_F6_VSLL, 0, 1, 1, 1, KIND_ELEM, VM_FREE, 1);
    add_op("vsrl", `BV_F6_VSRL, 0, 1, 1, 1, KIND_ELEM, VM_FREE, 1);
    add_op("vsra", `BV_F6_VSRA, 0, 1, 1, 1, KIND_ELEM, VM_FREE, 1);
    add_op("vssrl", `BV_F6_VSSRL, 0, 1, 1, 1, KIND_ELEM, VM_FREE, 1);
    add_op("vssra", `BV_F6_VSSRA, 0, 1, 1, 1, KIND_ELEM, VM_FREE, 1);
    add_op("vnsrl", `BV_F6_VNSRL, 0, 1, 1, 1, KIND_NARROW, VM_FREE, 1, 0, 0, 2);
    add_op("vnsra", `BV_F6_VNSRA, 0, 1, 1, 1, KIND_NARROW, VM_FREE, 1, 0, 0, 2);
    add_op("vnclipu", `BV_F6_VNCLIPU, 0, 1, 1, 1, KIND_NARROW, VM_FREE, 1, 0, 0, 2);
    add_op("vnclip", `BV_F6_VNCLIP, 0, 1, 1, 1, KIND_NARROW, VM_FREE, 1, 0, 0, 2);
    add_op("vmvnr", `BV_F6_VMVR, 0, 0, 0, 1, KIND_WHOLE, VM_ONE);
    add_op("vaaddu", `BV_F6_VAADDU, 1, 1, 1, 0);
    add_op("vaadd", `BV_F6_VAADD, 1, 1, 1, 0);
    add_op("vasubu", `BV_F6_VASUBU, 1, 1, 1, 0);
    add_op("vasub", `BV_F6_VASUB, 1, 1, 1, 0);
    add_op("vwaddu", `BV_F6_VWADDU, 1, 1, 1, 0, KIND_WIDEN, VM_FREE, 0, 0, 0, 2);
    add_op("vwadd", `BV_F6_VWADD, 1, 1, 1, 0, KIND_WIDEN, VM_FREE, 0, 0, 0, 2);
    add_op("vwsubu", `BV_F6_VWSUBU, 1, 1, 1, 0, KIND_WIDEN, VM_FREE, 0, 0, 0, 2);
    add_op("vwsub", `BV_F6_VWSUB, 1, 1, 1, 0, KIND_WIDEN, VM_FREE, 0, 0, 0, 2);
    add_op("vwaddu.w", `BV_F6_VWADDU_W, 1, 1, 1, 0, KIND_WIDEN_W, VM_FREE, 0, 0, 0, 2);
    add_op("vwadd.w", `BV_F6_VWADD_W, 1, 1, 1, 0, KIND_WIDEN_W, VM_FREE, 0, 0, 0, 2);
    add_op("vwsubu.w", `BV_F6_VWSUBU_W, 1, 1, 1, 0, KIND_WIDEN_W, VM_FREE, 0, 0, 0, 2);
    add_op("vwsub.w", `BV_F6_VWSUB_W, 1, 1, 1, 0, KIND_WIDEN_W, VM_FREE, 0, 0, 0, 2);
    add_op("vzext.vf2", `BV_F6_VXUNARY0, 1, 1, 0, 0, KIND_EXT, VM_FREE, 0, `BV_VXUNARY0_VZEXT_VF2,
           1, 3);
    add_op("vsext.vf2", `BV_F6_VXUNARY0, 1, 1, 0, 0, KIND_EXT, VM_FREE, 0, `BV_VXUNARY0_VSEXT_VF2,
           1, 3);
    add_op("vzext.vf4", `BV_F6_VXUNARY0, 1, 1, 0, 0, KIND_EXT, VM_FREE, 0, `BV_VXUNARY0_VZEXT_VF4,
           2, 3);
    add_op("vsext.vf4", `BV_F6_VXUNARY0, 1, 1, 0, 0, KIND_EXT, VM_FREE, 0, `BV_VXUNARY0_VSEXT_VF4,
           2, 3);
    add_op("vzext.vf8", `BV_F6_VXUNARY0, 1, 1, 0, 0, KIND_EXT, VM_FREE, 0, `BV_VXUNARY0_VZEXT_VF8,
           3, 3);
    add_op("vsext.vf8", `BV_F6_VXUNARY0, 1, 1, 0, 0, KIND_EXT, VM_FREE, 0, `BV_VXUNARY0_VSEXT_VF8,
           3, 3);
    add_op("vid", `BV_F6_VMUNARY0, 1, 1, 0, 0, KIND_ID, VM_FREE, 0, `BV_VMUNARY0_VID);
  endfunction

  function automatic int find_op(string name);
    foreach (ops[i]) if (ops[i].name == name) return i;
    $fatal(1, "no operation %s", name);
    return 0;
  endfunction

  // REFERENCE MODEL
  typedef logic signed [129:0] num_t;

  function automatic logic [63:0] low_mask(int bits);
    return (bits >= 64) ? {64{1'b1}} : ((64'd1 << bits) - 64'd1);
  endfunction

  function automatic logic [63:0] field(logic [63:0] word, int index, int bits);
    return (word >> (index * bits)) & low_mask(bits);
  endfunction

  function automatic num_t unsigned_value(logic [63:0] value, int bits);
    return $signed({66'd0, value & low_mask(bits)});
  endfunction

  function automatic num_t signed_value(logic [63:0] value, int bits);
    num_t result = unsigned_value(value, bits);
    if (value[bits-1]) result = result - (num_t'(1) <<< bits);
    return result;
  endfunction

  // rounded shift under vxrm
  function automatic num_t round_shift(num_t value, int d, logic [1:0] vxrm);
    logic round_bit;
    logic sticky;
    logic odd;
    logic increment;
    if (d == 0) return value;
    round_bit = value[d-1];
    sticky = (d >= 2) ? ((value & ((num_t'(1) <<< (d - 1)) - 1)) != 0) : 1'b0;
    odd = value[d];
    case (vxrm)
      2'd0: increment = round_bit;
      2'd1: increment = round_bit & (sticky | odd);
      2'd2: increment = 1'b0;
      default: increment = !odd & (round_bit | sticky);
    endcase
    return (value >>> d) + (increment ? 1 : 0);
  endfunction

  function automatic num_t clamp(num_t value, num_t low, num_t high, ref logic saturated);
    if (value > high) begin
      saturated = 1'b1;
      return high;
    end
    if (value < low) begin
      saturated = 1'b1;
      return low;
    end
    return value;
  endfunction

  typedef struct {
    int          op;
    logic [31:0] insn;
    logic [2:0]  sew;
    logic [1:0]  vxrm;
    logic [63:0] scalar;
    logic [63:0] vs1;
    logic [63:0] vs2;
    logic [7:0]  mask;
    logic [7:0]  active;
    logic [10:0] base;
  } txn_t;

  typedef struct {
    logic [63:0] data;
    logic [63:0] data_care;
    logic [7:0]  bits;
    logic [7:0]  bits_care;
    logic        vxsat;
  } expect_t;

  function automatic expect_t model(txn_t t);
    expect_t e;
    op_t op = ops[t.op];
    int sew_bits = 8 << t.sew;
    int wide_bits = 2 * sew_bits;
    int count;
    int dest_bits;
    bit use_scalar = t.insn[`BV_FUNCT3] != `BV_OPIVV && t.insn[`BV_FUNCT3] != `BV_OPMVV;
    bit vm = t.insn[`BV_VM];
    e.data = 0;
    e.data_care = 0;
    e.bits = 0;
    e.bits_care = 0;
    e.vxsat = 0;

    case (op.kind)
      KIND_WIDEN, KIND_WIDEN_W, KIND_NARROW: count = 64 / wide_bits;
      KIND_WHOLE: count = 1;
      default: count = 64 / sew_bits;
    endcase
    dest_bits = (op.kind == KIND_WIDEN || op.kind == KIND_WIDEN_W) ? wide_bits : sew_bits;

    if (op.kind == KIND_WHOLE) begin
      e.data = t.vs2;
      e.data_care = {64{1'b1}};
      return e;
    end

    for (int i = 0; i < count; i++) begin
      logic [63:0] a_raw;
      logic [63:0] b_raw;
      num_t ua, ub, sa, sb, r;
      int   shift;
      logic flag = 0;
      logic saturated = 0;
      num_t carry = t.mask[i] ? 1 : 0;
      num_t umax = (num_t'(1) <<< sew_bits) - 1;
      num_t smax = (num_t'(1) <<< (sew_bits - 1)) - 1;
      num_t smin = -(num_t'(1) <<< (sew_bits - 1));

      b_raw = use_scalar ? t.scalar : field(t.vs1, i, sew_bits);
      case (op.kind)
        KIND_WIDEN_W, KIND_NARROW: a_raw = field(t.vs2, i, wide_bits);
        default: a_raw = field(t.vs2, i, sew_bits);
      endcase
      ub = unsigned_value(b_raw, sew_bits);
      sb = signed_value(b_raw, sew_bits);
      if (op.kind == KIND_WIDEN_W || op.kind == KIND_NARROW) begin
        ua = unsigned_value(a_raw, wide_bits);
        sa = signed_value(a_raw, wide_bits);
      end else begin
        ua = unsigned_value(a_raw, sew_bits);
        sa = signed_value(a_raw, sew_bits);
      end
      shift = int'(ub % sew_bits);
      r = 0;

      case (op.name)
        "vadd": r = ua + ub;
        "vsub": r = ua - ub;
        "vrsub": r = ub - ua;
        "vminu": r = (ua < ub) ? ua : ub;
        "vmin": r = (sa < sb) ? sa : sb;
        "vmaxu": r = (ua > ub) ? ua : ub;
        "vmax": r = (sa > sb) ? sa : sb;
        "vand": r = ua & ub;
        "vor": r = ua | ub;
        "vxor": r = ua ^ ub;
        "vadc": r = ua + ub + carry;
        "vsbc": r = ua - ub - carry;
        "vmadc": flag = ((ua + ub + (vm ? 0 : carry)) >>> sew_bits) != 0;
        "vmsbc": flag = (ua - ub - (vm ? 0 : carry)) < 0;
        "vmerge": r = carry ? ub : ua;
        "vmv.v": r = ub;
        "vmseq": flag = ua == ub;
        "vmsne": flag = ua != ub;
        "vmsltu": flag = ua < ub;
        "vmslt": flag = sa < sb;
        "vmsleu": flag = ua <= ub;
        "vmsle": flag = sa <= sb;
        "vmsgtu": flag = ua > ub;
        "vmsgt": flag = sa > sb;
        "vsaddu": r = clamp(ua + ub, 0, umax, saturated);
        "vsadd": r = clamp(sa + sb, smin, smax, saturated);
        "vssubu": r = clamp(ua - ub, 0, umax, saturated);
        "vssub": r = clamp(sa - sb, smin, smax, saturated);
        "vsll": r = ua <<< shift;
        "vsrl": r = ua >>> shift;
        "vsra": r = sa >>> shift;
        "vssrl": r = round_shift(ua, shift, t.vxrm);
        "vssra": r = round_shift(sa, shift, t.vxrm);
        "vaaddu": r = round_shift(ua + ub, 1, t.vxrm);
        "vaadd": r = round_shift(sa + sb, 1, t.vxrm);
        "vasubu": r = round_shift(ua - ub, 1, t.vxrm);
        "vasub": r = round_shift(sa - sb, 1, t.vxrm);
        "vnsrl": r = ua >>> int'(ub % wide_bits);
        "vnsra": r = sa >>> int'(ub % wide_bits);
        "vnclipu": r = clamp(round_shift(ua, int'(ub % wide_bits), t.vxrm), 0, umax, saturated);
        "vnclip": r = clamp(round_shift(sa, int'(ub % wide_bits), t.vxrm), smin, smax, saturated);
        "vwaddu": r = ua + ub;
        "vwadd": r = sa + sb;
        "vwsubu": r = ua - ub;
        "vwsub": r = sa - sb;
        "vwaddu.w": r = ua + ub;
        "vwadd.w": r = sa + sb;
        "vwsubu.w": r = ua - ub;
        "vwsub.w": r = sa - sb;
        "vid": r = t.base + i;
        default: begin
          if (op.kind == KIND_EXT) begin
            int source_bits = sew_bits >> (4 - op.selector[2:1]);
            logic [63:0] source = field(t.vs2, i, source_bits);
            r = op.selector[0] ? signed_value(source, source_bits) :
                unsigned_value(source, source_bits);
          end else begin
            $fatal(1, "model has no %s", op.name);
          end
        end
      endcase

      if (t.active[i]) begin
        e.data |= (64'(r) & low_mask(dest_bits)) << (i * dest_bits);
        e.data_care |= low_mask(dest_bits) << (i * dest_bits);
        e.bits[i] = flag;
        e.bits_care[i] = 1'b1;
        e.vxsat |= saturated;
      end
    end

    if (!(op.name inside {"vmadc", "vmsbc", "vmseq", "vmsne", "vmsltu", "vmslt", "vmsleu",
                          "vmsle", "vmsgtu", "vmsgt"})) begin
      e.bits_care = 0;
    end else begin
      e.data_care = 0;
    end
    return e;
  endfunction

  // STIMULUS
  function automatic logic [63:0] edge_value(int bits);
    logic [63:0] value;
    case ($urandom % 12)
      0: value = 0;
      1: value = 1;
      2: value = {64{1'b1}};
      3: value = 64'd1 << (bits - 1);
      4: value = (64'd1 << (bits - 1)) - 1;
      5: value = (64'd1 << (bits - 1)) + 1;
      6: value = (64'd1 << (bits - 1)) - 2;
      7: value = {64{1'b1}} - 1;
      8: value = $urandom % 16;
      default: value = {$urandom, $urandom};
    endcase
    return value & low_mask(bits);
  endfunction

  function automatic logic [63:0] edge_word(int bits);
    logic [63:0] word = 0;
    if ($urandom % 8 == 0) return {$urandom, $urandom};
    for (int i = 0; i < 64 / bits; i++) word |= edge_value(bits) << (i * bits);
    return word;
  endfunction

  function automatic logic [7:0] random_bits();
    case ($urandom % 4)
      0: return 8'hff;
      1: return 8'h00;
      default: return $urandom;
    endcase
  endfunction

  function automatic txn_t make_txn(int index, int sew, logic [1:0] vxrm);
    txn_t t;
    op_t op = ops[index];
    int sew_bits = 8 << sew;
    logic [2:0] funct3;
    logic [4:0] vs1_field;
    logic [4:0] vs2_field;
    logic vm;
    int pick;
    logic [4:0] imm = $urandom;

    do begin
      pick = $urandom % 3;
    end while (!((pick == 0 && op.vv) || (pick == 1 && op.vx) || (pick == 2 && op.vi)));
    case (pick)
      0: funct3 = op.opm ? `BV_OPMVV : `BV_OPIVV;
      1: funct3 = op.opm ? `BV_OPMVX : `BV_OPIVX;
      default: funct3 = `BV_OPIVI;
    endcase
    vs1_field = (pick == 2) ? imm : $urandom;
    if (op.kind == KIND_EXT || op.kind == KIND_ID) vs1_field = op.selector;
    case (op.vm_rule)
      VM_ZERO: vm = 0;
      VM_ONE:  vm = 1;
      default: vm = $urandom;
    endcase

    t.op = index;
    if (op.kind == KIND_WHOLE) begin
      vs1_field = 5'(($urandom % 4 == 0) ? 0 : (1 << ($urandom % 3 + 1)) - 1);
    end
    vs2_field = (op.name == "vmv.v") ? 5'd0 : 5'($urandom);
    t.insn = {op.funct6, vm, vs2_field, vs1_field, funct3, 5'($urandom), `BV_OP_V};
    t.sew = sew;
    t.vxrm = vxrm;
    case (pick)
      1: t.scalar = {$urandom, $urandom} & ~low_mask(sew_bits) | edge_value(sew_bits);
      2: t.scalar = op.imm_unsigned ? {59'd0, imm} : {{59{imm[4]}}, imm};
      default: t.scalar = {$urandom, $urandom};
    endcase
    t.vs1 = edge_word(sew_bits);
    case (op.kind)
      KIND_WIDEN_W, KIND_NARROW: t.vs2 = edge_word(2 * sew_bits);
      KIND_EXT: t.vs2 = edge_word(sew_bits >> (4 - op.selector[2:1]));
      default: t.vs2 = edge_word(sew_bits);
    endcase
    t.mask   = random_bits();
    t.active = random_bits();
    t.base   = ($urandom % 256) * (8 >> sew);

    // clip operands near the limits
    if (op.kind == KIND_NARROW && $urandom % 2 == 0) begin
      int wide_bits = 2 * sew_bits;
      for (int i = 0; i < 64 / wide_bits; i++) begin
        int shift = $urandom % wide_bits;
        logic [63:0] limit;
        logic [63:0] value;
        case ($urandom % 3)
          0: limit = 64'd1 << (sew_bits - 1);
          1: limit = -(64'd1 << (sew_bits - 1));
          default: limit = 64'd1 << sew_bits;
        endcase
        value = (limit << shift) + ($urandom % 5) - 2 - ((64'd1 << shift) >> 1);
        t.vs2 = t.vs2 & ~(low_mask(wide_bits) << (i * wide_bits)) |
            ((value & low_mask(wide_bits)) << (i * wide_bits));
        if (pick == 0) begin
          t.vs1 = t.vs1 & ~(low_mask(sew_bits) << (i * sew_bits)) | (64'(shift) << (i * sew_bits));
        end
      end
    end
    return t;
  endfunction

  // DUT
  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  reg s_valid;
  reg [31:0] s_insn;
  reg [2:0] s_sew;
  reg [1:0] s_vxrm;
  reg [63:0] s_scalar;
  reg [63:0] s_vs1;
  reg [63:0] s_vs2;
  reg [7:0] s_mask;
  reg [7:0] s_active;
  reg [10:0] s_elem_base;
  wire m_valid;
  wire [63:0] m_data;
  wire [7:0] m_bits;
  wire m_vxsat;

  bv_alu u_alu (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_valid),
      .s_insn     (s_insn),
      .s_sew      (s_sew),
      .s_vxrm     (s_vxrm),
      .s_scalar   (s_scalar),
      .s_vs1      (s_vs1),
      .s_vs2      (s_vs2),
      .s_mask     (s_mask),
      .s_active   (s_active),
      .s_elem_base(s_elem_base),
      .m_valid    (m_valid),
      .m_data     (m_data),
      .m_bits     (m_bits),
      .m_vxsat    (m_vxsat)
  );

  // DRIVE AND CHECK
  int errors = 0;
  int checked = 0;
  int cycle = 0;
  bit pending = 0;
  bit next_rst = 1;
  txn_t pending_txn;
  expect_t pending_expect;
  string pending_label;

  function automatic string describe(txn_t t);
    return $sformatf(
        "%s f3=%0d vm=%0d sew=%0d vxrm=%0d vs2=%h vs1=%h scalar=%h mask=%h active=%h base=%0d",
        ops[t.op].name,
        t.insn[`BV_FUNCT3],
        t.insn[`BV_VM],
        t.sew,
        t.vxrm,
        t.vs2,
        t.vs1,
        t.scalar,
        t.mask,
        t.active,
        t.base
    );
  endfunction

  task automatic report(string what, logic [63:0] expected, logic [63:0] seen);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d %s %s: %s expected %h seen %h", cycle, pending_label, describe(
               pending_txn), what, expected, seen);
    end
  endtask

  task automatic check_output();
    if (!pending) begin
      if (m_valid !== 1'b0) report("m_valid", 0, m_valid);
      return;
    end
    checked++;
    if (m_valid !== 1'b1) report("m_valid", 1, m_valid);
    if ((m_data & pending_expect.data_care) !== pending_expect.data) begin
      report("m_data", pending_expect.data, m_data & pending_expect.data_care);
    end
    if ((m_bits & pending_expect.bits_care) !== pending_expect.bits) begin
      report("m_bits", pending_expect.bits, m_bits & pending_expect.bits_care);
    end
    if (m_vxsat !== pending_expect.vxsat) report("m_vxsat", pending_expect.vxsat, m_vxsat);
  endtask

  // check last result, drive next
  task automatic step(bit valid, txn_t t, expect_t e, string label);
    @(negedge clk);
    cycle++;
    check_output();
    rst = next_rst;
    s_valid = valid;
    s_insn = t.insn;
    s_sew = t.sew;
    s_vxrm = t.vxrm;
    s_scalar = t.scalar;
    s_vs1 = t.vs1;
    s_vs2 = t.vs2;
    s_mask = t.mask;
    s_active = t.active;
    s_elem_base = t.base;
    pending = valid && !rst;
    pending_txn = t;
    pending_expect = e;
    pending_label = label;
  endtask

  task automatic idle();
    txn_t t;
    expect_t e;
    t = make_txn($urandom % ops.size(), 0, $urandom);
    e = model(t);
    step(0, t, e, "idle");
  endtask

  task automatic random_txn(int index, int sew, logic [1:0] vxrm);
    txn_t t = make_txn(index, sew, vxrm);
    step(1, t, model(t), "random");
  endtask

  task automatic random_any();
    int index = $urandom % ops.size();
    int sew = ops[index].min_sew + $urandom % (ops[index].max_sew - ops[index].min_sew + 1);
    random_txn(index, sew, $urandom);
  endtask

  // KNOWN ANSWERS
  // Element 0 alone is active. The expected values follow the rounding rules of
  // RISC-V "V" Vector Extension, version 1.0, section 3.8, and the saturation
  // rules of section 12. They are typed in, not taken from the model.
  int known_count = 0;

  task automatic known(string name, int sew, logic [1:0] vxrm, logic [63:0] vs2, logic [63:0] vs1,
                       logic [63:0] result, logic vxsat);
    txn_t t;
    expect_t e;
    expect_t from_model;
    op_t op;
    int result_bits;
    t.op = find_op(name);
    op = ops[t.op];
    t.insn = {op.funct6, 1'b1, 5'd2, 5'd1, op.opm ? `BV_OPMVV : `BV_OPIVV, 5'd3, `BV_OP_V};
    t.sew = sew;
    t.vxrm = vxrm;
    t.scalar = {$urandom, $urandom};
    t.vs1 = vs1;
    t.vs2 = vs2;
    t.mask = 0;
    t.active = 8'h01;
    t.base = 0;
    result_bits = (op.kind == KIND_WIDEN || op.kind == KIND_WIDEN_W) ? 16 << sew : 8 << sew;
    e.data = result;
    e.data_care = low_mask(result_bits);
    e.bits = 0;
    e.bits_care = 0;
    e.vxsat = vxsat;
    from_model = model(t);
    if (from_model.data !== e.data || from_model.vxsat !== e.vxsat) begin
      errors++;
      $display("ERROR model disagrees with known answer: %s expected %h/%0d model %h/%0d",
               describe(t), e.data, e.vxsat, from_model.data, from_model.vxsat);
    end
    known_count++;
    step(1, t, e, "known");
  endtask

  // rnu, rne, rdn and rod answers
  task automatic known4(string name, int sew, logic [63:0] vs2, logic [63:0] vs1, logic [63:0] rnu,
                        logic [63:0] rne, logic [63:0] rdn, logic [63:0] rod,
                        logic [3:0] vxsat = 0);
    known(name, sew, 0, vs2, vs1, rnu, vxsat[0]);
    known(name, sew, 1, vs2, vs1, rne, vxsat[1]);
    known(name, sew, 2, vs2, vs1, rdn, vxsat[2]);
    known(name, sew, 3, vs2, vs1, rod, vxsat[3]);
  endtask

  task automatic run_known();
    // averaging add and subtract, 8-bit
    known4("vaaddu", 0, 8'd5, 8'd2, 8'd4, 8'd4, 8'd3, 8'd3);
    known4("vaaddu", 0, 8'd2, 8'd3, 8'd3, 8'd2, 8'd2, 8'd3);
    known4("vaaddu", 0, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff);
    known4("vaadd", 0, 8'h80, 8'h81, 8'h81, 8'h80, 8'h80, 8'h81);
    known4("vaadd", 0, 8'h7f, 8'h7f, 8'h7f, 8'h7f, 8'h7f, 8'h7f);
    known4("vasub", 0, 8'h80, 8'h7f, 8'h81, 8'h80, 8'h80, 8'h81);
    known4("vasubu", 0, 8'h00, 8'h01, 8'h00, 8'h00, 8'hff, 8'hff);
    known4("vasubu", 0, 8'h05, 8'h02, 8'h02, 8'h02, 8'h01, 8'h01);
    known4("vaaddu", 3, 64'hffff_ffff_ffff_ffff, 64'h1, 64'h8000_0000_0000_0000,
           64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000);
    known4("vasub", 3, 64'h0, 64'h1, 64'h0, 64'h0, 64'hffff_ffff_ffff_ffff,
           64'hffff_ffff_ffff_ffff);

    // rounding right shifts
    known4("vssrl", 0, 8'h0b, 8'd2, 8'd3, 8'd3, 8'd2, 8'd3);
    known4("vssrl", 0, 8'h0a, 8'd2, 8'd3, 8'd2, 8'd2, 8'd3);
    known4("vssrl", 0, 8'h0e, 8'd2, 8'd4, 8'd4, 8'd3, 8'd3);
    known4("vssrl", 0, 8'h0e, 8'd10, 8'd4, 8'd4, 8'd3, 8'd3);
    known4("vssra", 0, 8'hf6, 8'd2, 8'hfe, 8'hfe, 8'hfd, 8'hfd);
    known4("vssra", 0, 8'hfa, 8'd2, 8'hff, 8'hfe, 8'hfe, 8'hff);
    known4("vssrl", 1, 16'h8000, 16'd15, 16'd1, 16'd1, 16'd1, 16'd1);
    known4("vssrl", 1, 16'hc000, 16'd15, 16'd2, 16'd2, 16'd1, 16'd1);
    known4("vssrl", 3, 64'hffff_ffff_ffff_ffff, 64'd63, 64'd2, 64'd2, 64'd1, 64'd1);
    known4("vssrl", 3, 64'hffff_ffff_ffff_ffff, 64'd64, 64'hffff_ffff_ffff_ffff,
           64'hffff_ffff_ffff_ffff, 64'hffff_ffff_ffff_ffff, 64'hffff_ffff_ffff_ffff);
    known4("vssra", 2, 32'h8000_0001, 32'd1, 32'hc000_0001, 32'hc000_0000, 32'hc000_0000,
           32'hc000_0001);

    // narrowing clips
    known4("vnclipu", 0, 16'h0fff, 8'd4, 8'hff, 8'hff, 8'hff, 8'hff, 4'b0011);
    known4("vnclipu", 0, 16'h0ff7, 8'd4, 8'hff, 8'hff, 8'hff, 8'hff, 4'b0000);
    known4("vnclipu", 0, 16'h0100, 8'd0, 8'hff, 8'hff, 8'hff, 8'hff, 4'b1111);
    known4("vnclipu", 0, 16'h0100, 8'd17, 8'h80, 8'h80, 8'h80, 8'h80, 4'b0000);
    known4("vnclip", 0, 16'h07f8, 8'd4, 8'h7f, 8'h7f, 8'h7f, 8'h7f, 4'b0011);
    known4("vnclip", 0, 16'hf808, 8'd4, 8'h81, 8'h80, 8'h80, 8'h81, 4'b0000);
    known4("vnclip", 0, 16'hf7f8, 8'd4, 8'h80, 8'h80, 8'h80, 8'h80, 4'b1100);
    known4("vnclip", 2, 64'h0000_0000_7fff_ffff, 32'd0, 32'h7fff_ffff, 32'h7fff_ffff, 32'h7fff_ffff,
           32'h7fff_ffff, 4'b0000);
    known4("vnclip", 2, 64'h0000_0000_8000_0000, 32'd0, 32'h7fff_ffff, 32'h7fff_ffff, 32'h7fff_ffff,
           32'h7fff_ffff, 4'b1111);
    known4("vnclip", 2, 64'hffff_ffff_7fff_ffff, 32'd0, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000,
           32'h8000_0000, 4'b1111);
    known4("vnclip", 2, 64'hffff_ffff_0000_0001, 32'd33, 32'h0, 32'h0, 32'hffff_ffff, 32'hffff_ffff,
           4'b0000);

    // saturating add and subtract
    known4("vsadd", 0, 8'h7f, 8'h01, 8'h7f, 8'h7f, 8'h7f, 8'h7f, 4'b1111);
    known4("vsadd", 0, 8'h80, 8'hff, 8'h80, 8'h80, 8'h80, 8'h80, 4'b1111);
    known4("vsadd", 0, 8'h7f, 8'h80, 8'hff, 8'hff, 8'hff, 8'hff, 4'b0000);
    known4("vsaddu", 0, 8'hff, 8'h01, 8'hff, 8'hff, 8'hff, 8'hff, 4'b1111);
    known4("vssubu", 0, 8'h00, 8'h01, 8'h00, 8'h00, 8'h00, 8'h00, 4'b1111);
    known4("vssub", 0, 8'h80, 8'h01, 8'h80, 8'h80, 8'h80, 8'h80, 4'b1111);
    known4("vssub", 0, 8'h7f, 8'hff, 8'h7f, 8'h7f, 8'h7f, 8'h7f, 4'b1111);
    known4("vsadd", 1, 16'h7fff, 16'h0001, 16'h7fff, 16'h7fff, 16'h7fff, 16'h7fff, 4'b1111);
    known4("vssub", 3, 64'h8000_0000_0000_0000, 64'h1, 64'h8000_0000_0000_0000,
           64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 4'b1111);
  endtask

  // COVERAGE OF THE SWEEP
  int hits[string];

  initial begin
    int seed;
    int sweep;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sweep=%d", sweep)) sweep = 12;
    if (!$value$plusargs("random=%d", total)) total = 20000;
    void'($urandom(seed));
    build_ops();

    s_valid = 0;
    s_insn = 0;
    s_sew = 0;
    s_vxrm = 0;
    s_scalar = 0;
    s_vs1 = 0;
    s_vs2 = 0;
    s_mask = 0;
    s_active = 0;
    s_elem_base = 0;
    repeat (3) idle();
    next_rst = 0;

    // known answers
    run_known();
    idle();

    // every operation, SEW and rounding mode
    foreach (ops[index]) begin
      for (int sew = ops[index].min_sew; sew <= ops[index].max_sew; sew++) begin
        for (int vxrm = 0; vxrm < 4; vxrm++) begin
          repeat (sweep) begin
            random_txn(index, sew, vxrm);
            hits[$sformatf("%s/e%0d/rm%0d", ops[index].name, 8<<sew, vxrm)]++;
          end
        end
      end
    end

    // random mix with gaps, and a reset in mid-traffic
    for (int n = 0; n < total; n++) begin
      if ($urandom % 4 == 0) idle();
      else random_any();
      if (n == total / 2) begin
        next_rst = 1;
        random_any();
        random_any();
        next_rst = 0;
        random_any();
      end
    end
    idle();
    idle();

    if (hits.num() == 0) errors++;
    if (errors == 0 && checked > total / 2) begin
      $display("PASS tb_alu seed=%0d checked=%0d known=%0d combinations=%0d", seed, checked,
               known_count, hits.num());
    end else begin
      $error("FAIL tb_alu seed=%0d errors=%0d checked=%0d", seed, errors, checked);
    end
    $finish;
  end

endmodule
