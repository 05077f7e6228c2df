`include "bv_defs.vh"

module tb_muldiv;

  // OPERATION TABLE
  localparam int KIND_MUL = 0;    // SEW result
  localparam int KIND_MAC = 1;    // SEW result, reads vd
  localparam int KIND_WMUL = 2;   // 2 x SEW result from SEW sources
  localparam int KIND_WMAC = 3;   // 2 x SEW result, reads the wide vd
  localparam int KIND_SMUL = 4;   // vsmul
  localparam int KIND_DIV = 5;    // iterative, merged and held

  typedef struct {
    string    name;
    bit [5:0] funct6;
    bit       opm;
    bit       vv;
    bit       vx;
    int       kind;
  } op_t;

  op_t ops[$];

  function automatic void add_op(string name, bit [5:0] funct6, bit vv, bit vx, int kind,
                                 bit opm = 1);
    op_t op;
    op.name = name;
    op.funct6 = funct6;
    op.opm = opm;
    op.vv = vv;
    op.vx = vx;
    op.kind = kind;
    ops.push_back(op);
  endfunction

  function automatic void build_ops();
    add_op("vmul", `BV_F6_VMUL, 1, 1, KIND_MUL);
    add_op("vmulh", `BV_F6_VMULH, 1, 1, KIND_MUL);
    add_op("vmulhu", `BV_F6_VMULHU, 1, 1, KIND_MUL);
    add_op("vmulhsu", `BV_F6_VMULHSU, 1, 1, KIND_MUL);
    add_op("vwmul", `BV_F6_VWMUL, 1, 1, KIND_WMUL);
    add_op("vwmulu", `BV_F6_VWMULU, 1, 1, KIND_WMUL);
    add_op("vwmulsu", `BV_F6_VWMULSU, 1, 1, KIND_WMUL);
    add_op("vmacc", `BV_F6_VMACC, 1, 1, KIND_MAC);
    add_op("vnmsac", `BV_F6_VNMSAC, 1, 1, KIND_MAC);
    add_op("vmadd", `BV_F6_VMADD, 1, 1, KIND_MAC);
    add_op("vnmsub", `BV_F6_VNMSUB, 1, 1, KIND_MAC);
    add_op("vwmaccu", `BV_F6_VWMACCU, 1, 1, KIND_WMAC);
    add_op("vwmacc", `BV_F6_VWMACC, 1, 1, KIND_WMAC);
    add_op("vwmaccsu", `BV_F6_VWMACCSU, 1, 1, KIND_WMAC);
    add_op("vwmaccus", `BV_F6_VWMACCUS, 0, 1, KIND_WMAC);
    add_op("vsmul", `BV_F6_VSMUL, 1, 1, KIND_SMUL, 0);
    add_op("vdivu", `BV_F6_VDIVU, 1, 1, KIND_DIV);
    add_op("vdiv", `BV_F6_VDIV, 1, 1, KIND_DIV);
    add_op("vremu", `BV_F6_VREMU, 1, 1, KIND_DIV);
    add_op("vrem", `BV_F6_VREM, 1, 1, KIND_DIV);
  endfunction

  function automatic int find_op(string name);
    foreach (ops[i]) if (ops[i].name == name) return i;
    $fatal(1, "no operation %s", name);
    return 0;
  endfunction

  function automatic bit is_wide(int index);
    return ops[index].kind == KIND_WMUL || ops[index].kind == KIND_WMAC;
  endfunction

  function automatic int max_sew(int index);
    return is_wide(index) ? 2 : 3;
  endfunction

  function automatic int div_run(int sew);
    case (sew)
      0: return `BV_DIV_RUN_E8;
      1: return `BV_DIV_RUN_E16;
      2: return `BV_DIV_RUN_E32;
      default: return `BV_DIV_RUN_E64;
    endcase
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

  // fixed-point rounding increment under vxrm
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

  typedef struct {
    int          op;
    logic [31:0] insn;
    logic [2:0]  sew;
    logic [1:0]  vxrm;
    logic [63:0] scalar;
    logic [63:0] vs1;
    logic [63:0] vs2;
    logic [63:0] vd;
    logic [7:0]  mask;
    logic [7:0]  active;
  } txn_t;

  typedef struct {
    logic [63:0] data;
    logic [63:0] care;
    logic        vxsat;
  } expect_t;

  function automatic bit uses_scalar(txn_t t);
    return t.insn[`BV_FUNCT3] == `BV_OPMVX || t.insn[`BV_FUNCT3] == `BV_OPIVX;
  endfunction

  function automatic expect_t model(txn_t t);
    expect_t e;
    op_t op = ops[t.op];
    int sew_bits = 8 << t.sew;
    int dest_bits = is_wide(t.op) ? 2 * sew_bits : sew_bits;
    int count = 64 / dest_bits;
    num_t smax = (num_t'(1) <<< (sew_bits - 1)) - 1;
    num_t smin = -(num_t'(1) <<< (sew_bits - 1));
    e.data = 0;
    e.care = 0;
    e.vxsat = 0;

    for (int i = 0; i < count; i++) begin
      logic [63:0] b_raw = uses_scalar(t) ? t.scalar : field(t.vs1, i, sew_bits);
      logic [63:0] a_raw = field(t.vs2, i, sew_bits);
      logic [63:0] d_raw = field(t.vd, i, dest_bits);
      num_t ua = unsigned_value(a_raw, sew_bits);
      num_t sa = signed_value(a_raw, sew_bits);
      num_t ub = unsigned_value(b_raw, sew_bits);
      num_t sb = signed_value(b_raw, sew_bits);
      num_t ud = unsigned_value(d_raw, dest_bits);
      num_t sd = signed_value(d_raw, dest_bits);
      num_t r = 0;
      logic saturated = 0;

      case (op.name)
        "vmul": r = sa * sb;
        "vmulh": r = (sa * sb) >>> sew_bits;
        "vmulhu": r = (ua * ub) >>> sew_bits;
        "vmulhsu": r = (sa * ub) >>> sew_bits;
        "vwmul": r = sa * sb;
        "vwmulu": r = ua * ub;
        "vwmulsu": r = sa * ub;
        "vmacc": r = sb * sa + sd;
        "vnmsac": r = -(sb * sa) + sd;
        "vmadd": r = sb * signed_value(d_raw, sew_bits) + sa;
        "vnmsub": r = -(sb * signed_value(d_raw, sew_bits)) + sa;
        "vwmaccu": r = ub * ua + ud;
        "vwmacc": r = sb * sa + sd;
        "vwmaccsu": r = sb * ua + sd;
        "vwmaccus": r = ub * sa + sd;
        "vsmul": begin
          r = round_shift(sa * sb, sew_bits - 1, t.vxrm);
          if (r > smax) begin
            r = smax;
            saturated = 1;
          end else if (r < smin) begin
            r = smin;
            saturated = 1;
          end
        end
        "vdivu": r = (ub == 0) ? -1 : ua / ub;
        "vremu": r = (ub == 0) ? ua : ua % ub;
        "vdiv": begin
          if (sb == 0) r = -1;
          else if (sa == smin && sb == -1) r = smin;
          else r = sa / sb;
        end
        "vrem": begin
          if (sb == 0) r = sa;
          else if (sa == smin && sb == -1) r = 0;
          else r = sa % sb;
        end
        default: $fatal(1, "model has no %s", op.name);
      endcase

      // the divider merges inactive elements itself
      if (op.kind == KIND_DIV && !t.active[i]) r = sd;

      if (t.active[i] || op.kind == KIND_DIV) begin
        e.data |= (64'(r) & low_mask(dest_bits)) << (i * dest_bits);
        e.care |= low_mask(dest_bits) << (i * dest_bits);
      end
      if (t.active[i]) e.vxsat |= saturated;
    end
    return e;
  endfunction

  // STIMULUS
  function automatic logic [63:0] edge_value(int bits);
    logic [63:0] value;
    case ($urandom % 14)
      0: value = 0;
      1: value = 1;
      2: value = {64{1'b1}};
      3: value = 64'd1 << (bits - 1);
      4: value = (64'd1 << (bits - 1)) - 1;
      5: value = (64'd1 << (bits - 1)) + 1;
      6: value = {64{1'b1}} - 1;
      7: value = $urandom % 16;
      8: value = -64'($urandom % 16);
      9: value = 64'd1 << ($urandom % bits);
      default: value = {$urandom, $urandom};
    endcase
    return value & low_mask(bits);
  endfunction

  function automatic logic [63:0] edge_word(int bits);
    logic [63:0] word = 0;
    if ($urandom % 6 == 0) return {$urandom, $urandom};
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

  function automatic txn_t make_txn(int index, int sew, logic [1:0] vxrm, int masking = -1);
    txn_t t;
    op_t op = ops[index];
    int sew_bits = 8 << sew;
    int dest_bits = is_wide(index) ? 2 * sew_bits : sew_bits;
    bit vx;
    bit vm;
    logic [2:0] funct3;

    if (op.vv && op.vx) vx = $urandom % 2;
    else vx = op.vx;
    if (op.opm) funct3 = vx ? `BV_OPMVX : `BV_OPMVV;
    else funct3 = vx ? `BV_OPIVX : `BV_OPIVV;
    vm = (masking < 0) ? 1'($urandom) : !masking[0];

    t.op = index;
    t.insn = {op.funct6, vm, 5'($urandom), 5'($urandom), funct3, 5'($urandom), `BV_OP_V};
    t.sew = sew;
    t.vxrm = vxrm;
    t.scalar = {$urandom, $urandom} & ~low_mask(sew_bits) | edge_value(sew_bits);
    t.vs1 = edge_word(sew_bits);
    t.vs2 = edge_word(sew_bits);
    t.vd = edge_word(dest_bits);
    t.mask = random_bits();
    t.active = random_bits();
    if (!vm) t.active &= t.mask;

    // more zero and minus-one divisors
    if (op.kind == KIND_DIV && $urandom % 4 == 0) begin
      logic [63:0] divisor = ($urandom % 2) ? 64'd0 : {64{1'b1}};
      if (vx) t.scalar = t.scalar & ~low_mask(sew_bits) | divisor & low_mask(sew_bits);
      else for (int i = 0; i < 64 / sew_bits; i++) if ($urandom % 2) begin
        t.vs1 = t.vs1 & ~(low_mask(sew_bits) << (i * sew_bits)) |
            ((divisor & low_mask(sew_bits)) << (i * sew_bits));
      end
    end

    // dividends built from a quotient and a remainder at its limits
    if (op.kind == KIND_DIV && $urandom % 3 == 0) begin
      for (int i = 0; i < 64 / sew_bits; i++) begin
        logic [63:0] divisor = vx ? t.scalar & low_mask(sew_bits) : field(t.vs1, i, sew_bits);
        logic [63:0] quotient;
        logic [63:0] remainder;
        logic [63:0] dividend;
        if (divisor == 0) continue;
        case ($urandom % 4)
          0: quotient = $urandom % 4;
          1: quotient = 64'd1 << ($urandom % sew_bits);
          2: quotient = {$urandom, $urandom} >> ($urandom % 64);
          default: quotient = {$urandom, $urandom};
        endcase
        case ($urandom % 4)
          0: remainder = 0;
          1: remainder = divisor - 1;
          2: remainder = divisor >> 1;
          default: remainder = {$urandom, $urandom} % divisor;
        endcase
        if (op.name inside {"vdiv", "vrem"} && $urandom % 2) remainder = -remainder;
        dividend = quotient * divisor + remainder;
        t.vs2 = t.vs2 & ~(low_mask(sew_bits) << (i * sew_bits)) |
            ((dividend & low_mask(sew_bits)) << (i * sew_bits));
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
  reg [63:0] s_vd;
  reg [7:0] s_mask;
  reg [7:0] s_active;
  wire s_ready;
  wire m_valid;
  wire [63:0] m_data;
  wire m_vxsat;
  wire [63:0] m_div_data;

  bv_muldiv u_muldiv (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (s_valid),
      .s_ready   (s_ready),
      .s_insn    (s_insn),
      .s_sew     (s_sew),
      .s_vxrm    (s_vxrm),
      .s_scalar  (s_scalar),
      .s_vs1     (s_vs1),
      .s_vs2     (s_vs2),
      .s_vd      (s_vd),
      .s_mask    (s_mask),
      .s_active  (s_active),
      .m_valid   (m_valid),
      .m_data    (m_data),
      .m_vxsat   (m_vxsat),
      .m_div_data(m_div_data)
  );

  // SCOREBOARD
  localparam int SLOT_IDLE = 0;
  localparam int SLOT_MUL = 1;
  localparam int SLOT_FREE = 2;  // divide start: m_valid not checked

  typedef struct {
    int      kind;
    txn_t    txn;
    expect_t want;
    string   label;
  } slot_t;

  int errors = 0;
  int cycle = 0;
  int planned = 0;
  int checked = 0;
  int held_checks = 0;
  int mul_under_div = 0;
  int abandoned = 0;
  int divides_done = 0;
  bit next_rst = 1;
  bit rst_seen = 1;
  int dump = 0;  // issued operations and expected results, for the comparison with Spike
  slot_t pipe[$];

  bit div_busy = 0;
  bit div_checked = 0;
  int div_due = 0;
  txn_t div_txn;
  expect_t div_want;
  string div_label;

  // last completed run, whose result stays until the next run's result replaces it
  bit kept_valid = 0;
  txn_t kept_txn;
  expect_t kept_want;
  int kept_checks = 0;
  int last_cycle_kills[4] = '{0, 0, 0, 0};

  function automatic string describe(txn_t t);
    return $sformatf("%s.%s sew=%0d vm=%0d vxrm=%0d vs2=%h vs1=%h scalar=%h vd=%h active=%h",
                     ops[t.op].name, uses_scalar(t) ? "vx" : "vv", 8 << t.sew, t.insn[`BV_VM],
                     t.vxrm, t.vs2, t.vs1, t.scalar, t.vd, t.active);
  endfunction

  task automatic report(string label, txn_t t, string what, logic [63:0] expected,
                        logic [63:0] seen);
    errors++;
    if (errors <= 10) begin
      $display("FAIL cycle %0d %s %s: %s expected %h seen %h", cycle, label, describe(t), what,
               expected, seen);
    end
  endtask

  task automatic check_outputs();
    slot_t slot;
    if (pipe.size() >= `BV_LAT_MUL) begin
      slot = pipe.pop_front();
      case (slot.kind)
        SLOT_IDLE: if (m_valid !== 1'b0) report("idle", slot.txn, "m_valid", 0, m_valid);
        SLOT_MUL: begin
          checked++;
          if (m_valid !== 1'b1) report(slot.label, slot.txn, "m_valid", 1, m_valid);
          if ((m_data & slot.want.care) !== slot.want.data) begin
            report(slot.label, slot.txn, "m_data", slot.want.data, m_data & slot.want.care);
          end
          if (m_vxsat !== slot.want.vxsat) begin
            report(slot.label, slot.txn, "m_vxsat", slot.want.vxsat, m_vxsat);
          end
        end
        default: ;
      endcase
    end

    if (div_busy && cycle >= div_due) begin
      if (!div_checked) begin
        checked++;
        divides_done++;
        div_checked = 1;
      end else begin
        held_checks++;
      end
      if (m_div_data !== div_want.data) begin
        report(div_label, div_txn, div_checked && cycle > div_due ? "m_div_data held" :
               "m_div_data", div_want.data, m_div_data);
      end
    end else if (div_busy && kept_valid) begin
      // an abandoned run leaves the last result in place
      kept_checks++;
      if (m_div_data !== kept_want.data) begin
        report("kept", kept_txn, "m_div_data during a later run", kept_want.data, m_div_data);
      end
    end

    if (!rst && !rst_seen && s_ready !== 1'b1) begin
      errors++;
      if (errors <= 10) $display("FAIL cycle %0d s_ready low out of reset", cycle);
    end
  endtask

  // check this cycle's outputs, then drive the next inputs
  task automatic step(bit valid, txn_t t, string label);
    slot_t slot;
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_seen = rst;
    rst = next_rst;
    s_valid = valid;
    s_insn = t.insn;
    s_sew = t.sew;
    s_vxrm = t.vxrm;
    s_scalar = t.scalar;
    s_vs1 = t.vs1;
    s_vs2 = t.vs2;
    s_vd = t.vd;
    s_mask = t.mask;
    s_active = t.active;

    if (valid && !rst && dump != 0) begin
      expect_t want = model(t);
      $fdisplay(dump, "%h %0d %0d %h %h %h %h %h %h %h %h %0d %s", t.insn, t.sew, t.vxrm, t.scalar,
                t.vs1, t.vs2, t.vd, t.mask, t.active, want.data, want.care, want.vxsat,
                ops[t.op].name);
    end

    slot.txn = t;
    slot.label = label;
    slot.kind = SLOT_IDLE;
    if (rst) begin
      // A reset empties the multiplier, so no result may come out of the slots it covers.
      foreach (pipe[i]) begin
        if (pipe[i].kind == SLOT_MUL) planned--;
        pipe[i].kind = SLOT_IDLE;
      end
      if (div_busy && !div_checked) planned--;
      div_busy = 0;
      kept_valid = 0;
      slot.kind = SLOT_IDLE;
    end else if (valid && ops[t.op].kind == KIND_DIV) begin
      if (div_busy && !div_checked) begin
        planned--;
        abandoned++;
        if (cycle == div_due - 1) last_cycle_kills[div_txn.sew]++;
      end else if (div_busy) begin
        kept_valid = 1;
        kept_txn = div_txn;
        kept_want = div_want;
      end
      div_busy = 1;
      div_checked = 0;
      div_due = cycle + div_run(t.sew);
      div_txn = t;
      div_want = model(t);
      div_label = label;
      planned++;
      slot.kind = SLOT_FREE;
    end else if (valid) begin
      slot.kind = SLOT_MUL;
      slot.want = model(t);
      planned++;
      if (div_busy && !div_checked) mul_under_div++;
    end
    pipe.push_back(slot);
  endtask

  task automatic idle();
    txn_t t = make_txn($urandom % ops.size(), 0, $urandom);
    step(0, t, "idle");
  endtask

  task automatic issue(int index, int sew, logic [1:0] vxrm, string label, int masking = -1);
    txn_t t = make_txn(index, sew, vxrm, masking);
    step(1, t, label);
  endtask

  function automatic int random_mul();
    int index;
    do index = $urandom % ops.size(); while (ops[index].kind == KIND_DIV);
    return index;
  endfunction

  function automatic int random_div();
    int index;
    do index = $urandom % ops.size(); while (ops[index].kind != KIND_DIV);
    return index;
  endfunction

  // KNOWN ANSWERS
  // Element 0 alone is active. The answers are typed in from the definitions in the RISC-V "V"
  // Vector Extension, version 1.0, sections 11.10 to 11.14 and 12.3, not taken from the model.
  int known_count = 0;

  task automatic known(string name, int sew, logic [1:0] vxrm, logic [63:0] vs2, logic [63:0] vs1,
                       logic [63:0] vd, logic [63:0] result, logic vxsat = 0);
    txn_t t;
    expect_t want;
    int bits;
    t = make_txn(find_op(name), sew, vxrm, 0);
    t.insn[`BV_FUNCT3] = ops[t.op].opm ? `BV_OPMVV : `BV_OPIVV;
    if (!ops[t.op].vv) begin
      t.insn[`BV_FUNCT3] = `BV_OPMVX;
      t.scalar = vs1;
    end
    t.vs1 = vs1;
    t.vs2 = vs2;
    t.vd = vd;
    t.active = 8'h01;
    bits = is_wide(t.op) ? 16 << sew : 8 << sew;
    want = model(t);
    if ((want.data & low_mask(bits)) !== (result & low_mask(bits)) || want.vxsat !== vxsat) begin
      errors++;
      $display("FAIL model disagrees with known answer: %s expected %h/%0d model %h/%0d",
               describe(t), result, vxsat, want.data, want.vxsat);
    end
    known_count++;
    step(1, t, "known");
    if (ops[t.op].kind == KIND_DIV) repeat (div_run(sew)) idle();
  endtask

  task automatic known4(string name, int sew, logic [63:0] vs2, logic [63:0] vs1,
                        logic [63:0] rnu, logic [63:0] rne, logic [63:0] rdn, logic [63:0] rod,
                        logic vxsat = 0);
    known(name, sew, 0, vs2, vs1, 0, rnu, vxsat);
    known(name, sew, 1, vs2, vs1, 0, rne, vxsat);
    known(name, sew, 2, vs2, vs1, 0, rdn, vxsat);
    known(name, sew, 3, vs2, vs1, 0, rod, vxsat);
  endtask

  task automatic run_known();
    known("vmul", 0, 0, 8'h10, 8'h10, 0, 8'h00);
    known("vmulh", 0, 0, 8'h80, 8'h80, 0, 8'h40);
    known("vmulhu", 0, 0, 8'hff, 8'hff, 0, 8'hfe);
    known("vmulhsu", 0, 0, 8'hff, 8'hff, 0, 8'hff);
    known("vmulhsu", 0, 0, 8'h01, 8'hff, 0, 8'h00);
    known("vmulh", 3, 0, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 0,
          64'h4000_0000_0000_0000);
    known("vmulhu", 3, 0, {64{1'b1}}, {64{1'b1}}, 0, 64'hffff_ffff_ffff_fffe);
    known("vmulhsu", 3, 0, {64{1'b1}}, {64{1'b1}}, 0, {64{1'b1}});
    known("vwmulsu", 0, 0, 8'h80, 8'hff, 0, 16'h8080);
    known("vwmulu", 2, 0, 32'hffff_ffff, 32'hffff_ffff, 0, 64'hffff_fffe_0000_0001);
    known("vwmul", 2, 0, 32'h8000_0000, 32'h8000_0000, 0, 64'h4000_0000_0000_0000);
    known("vwmaccus", 0, 0, 8'hff, 8'hff, 16'h0001, 16'hff02);
    known("vwmaccsu", 0, 0, 8'hff, 8'hff, 16'h0001, 16'hff02);
    known("vmacc", 1, 0, 16'h0003, 16'h0005, 16'h0002, 16'h0011);
    known("vnmsac", 1, 0, 16'h0003, 16'h0005, 16'h0002, 16'hfff3);
    known("vmadd", 1, 0, 16'h0003, 16'h0005, 16'h0002, 16'h000d);
    known("vnmsub", 1, 0, 16'h0003, 16'h0005, 16'h0002, 16'hfff9);

    // vsmul rounding and saturation
    known4("vsmul", 0, 8'h80, 8'h80, 8'h7f, 8'h7f, 8'h7f, 8'h7f, 1);
    known4("vsmul", 0, 8'h40, 8'h40, 8'h20, 8'h20, 8'h20, 8'h20);
    known4("vsmul", 0, 8'h03, 8'h40, 8'h02, 8'h02, 8'h01, 8'h01);
    known4("vsmul", 0, 8'h05, 8'h40, 8'h03, 8'h02, 8'h02, 8'h03);
    known4("vsmul", 0, 8'hff, 8'h40, 8'h00, 8'h00, 8'hff, 8'hff);
    known4("vsmul", 3, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000,
           64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff,
           64'h7fff_ffff_ffff_ffff, 1);
    known4("vsmul", 3, 64'h8000_0000_0000_0000, 64'h7fff_ffff_ffff_ffff,
           64'h8000_0000_0000_0001, 64'h8000_0000_0000_0001, 64'h8000_0000_0000_0001,
           64'h8000_0000_0000_0001);

    // division by zero and overflow
    known("vdivu", 0, 0, 8'h37, 8'h00, 0, 8'hff);
    known("vremu", 0, 0, 8'h37, 8'h00, 0, 8'h37);
    known("vdiv", 0, 0, 8'h37, 8'h00, 0, 8'hff);
    known("vrem", 0, 0, 8'h87, 8'h00, 0, 8'h87);
    known("vdiv", 0, 0, 8'h80, 8'hff, 0, 8'h80);
    known("vrem", 0, 0, 8'h80, 8'hff, 0, 8'h00);
    known("vdiv", 0, 0, 8'h07, 8'hfe, 0, 8'hfd);
    known("vrem", 0, 0, 8'h07, 8'hfe, 0, 8'h01);
    known("vrem", 0, 0, 8'hf9, 8'h02, 0, 8'hff);
    known("vdiv", 3, 0, 64'h8000_0000_0000_0000, {64{1'b1}}, 0, 64'h8000_0000_0000_0000);
    known("vrem", 3, 0, 64'h8000_0000_0000_0000, {64{1'b1}}, 0, 64'h0);
    known("vdivu", 3, 0, {64{1'b1}}, 64'h3, 0, 64'h5555_5555_5555_5555);
    known("vremu", 2, 0, 32'hffff_ffff, 32'h10, 0, 32'h0000_000f);
  endtask

  // DIVIDE RUNS
  // Multiplies fill the run; some runs are cut short by the next start.
  task automatic divide_run(int index, int sew, int masking, bit cut_short);
    int run = div_run(sew);
    int length = cut_short ? 1 + $urandom % (run - 1) : run + $urandom % 4;
    issue(index, sew, $urandom, "divide", masking);
    for (int n = 0; n < length - 1; n++) begin
      if ($urandom % 5 == 0) idle();
      else begin
        int filler = random_mul();
        issue(filler, $urandom % (max_sew(filler) + 1), $urandom, "under divide");
      end
    end
  endtask

  // KILLED RUNS
  // The sequencer drops a killed divide by starting the next one in its place. Here a run is
  // cut by a new start at each cycle of its run, the last included, and the run before it must
  // stay on m_div_data until the new result replaces it.
  task automatic kill_every_cycle(int sew);
    int run = div_run(sew);
    divide_run(random_div(), sew, $urandom % 2, 0);
    for (int cut = 1; cut < run; cut++) begin
      issue(random_div(), sew, $urandom, "killed", $urandom % 2);
      for (int n = 1; n < cut; n++) begin
        if ($urandom % 2) idle();
        else begin
          int filler = random_mul();
          issue(filler, $urandom % (max_sew(filler) + 1), $urandom, "under killed");
        end
      end
      divide_run(random_div(), sew, $urandom % 2, 0);
    end
  endtask

  // WATCHDOG
  int limit_cycles;

  initial begin
    if (!$value$plusargs("limit=%d", limit_cycles)) limit_cycles = 400000;
    repeat (limit_cycles) @(posedge clk);
    $display("FAIL tb_muldiv watchdog after %0d cycles", limit_cycles);
    $fatal(1, "watchdog");
  end

  // SEQUENCE
  int hits[string];

  initial begin
    int seed;
    int sweep;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sweep=%d", sweep)) sweep = 6;
    if (!$value$plusargs("random=%d", total)) total = 20000;
    void'($urandom(seed));
    build_ops();
    begin
      string path;
      if ($value$plusargs("dump=%s", path)) dump = $fopen(path, "w");
    end

    s_valid = 0;
    s_insn = 0;
    s_sew = 0;
    s_vxrm = 0;
    s_scalar = 0;
    s_vs1 = 0;
    s_vs2 = 0;
    s_vd = 0;
    s_mask = 0;
    s_active = 0;
    repeat (3) idle();
    next_rst = 0;
    repeat (2) idle();

    run_known();
    idle();

    // every operation, SEW, vxrm and masking, back to back
    foreach (ops[index]) begin
      for (int sew = 0; sew <= max_sew(index); sew++) begin
        for (int vxrm = 0; vxrm < 4; vxrm++) begin
          for (int masking = 0; masking < 2; masking++) begin
            if (ops[index].kind == KIND_DIV) begin
              repeat (2) divide_run(index, sew, masking, 0);
            end else begin
              repeat (sweep) issue(index, sew, vxrm, "sweep", masking);
            end
            hits[$sformatf("%s/e%0d/rm%0d/m%0d", ops[index].name, 8 << sew, vxrm, masking)]++;
          end
        end
      end
    end

    // abandoned runs at every SEW
    for (int sew = 0; sew < 4; sew++) begin
      repeat (8) divide_run(random_div(), sew, $urandom % 2, 1);
      divide_run(random_div(), sew, $urandom % 2, 0);
    end

    // a run killed at every cycle, at every SEW
    for (int sew = 0; sew < 4; sew++) kill_every_cycle(sew);

    // random mix with gaps, and a reset in mid-traffic
    for (int n = 0; n < total; n++) begin
      automatic int pick = $urandom % 16;
      if (pick < 3) idle();
      else if (pick == 3) divide_run(random_div(), $urandom % 4, $urandom % 2, $urandom % 3 == 0);
      else begin
        automatic int index = random_mul();
        issue(index, $urandom % (max_sew(index) + 1), $urandom, "random");
      end
      if (n == total / 2) begin
        issue(random_div(), 3, 0, "before reset");
        issue(random_mul(), 0, 0, "before reset");
        next_rst = 1;
        idle();
        issue(random_mul(), 1, 0, "in reset");
        next_rst = 0;
        issue(random_mul(), 2, 0, "after reset");
        divide_run(random_div(), 1, 0, 0);
      end
    end
    repeat (`BV_DIV_RUN_E64 + 4) idle();

    $display("tb_muldiv: checked=%0d planned=%0d known=%0d held=%0d kept=%0d under_divide=%0d",
             checked, planned, known_count, held_checks, kept_checks, mul_under_div);
    $display("tb_muldiv: abandoned=%0d, in the last cycle at SEW 8/16/32/64: %0d/%0d/%0d/%0d",
             abandoned, last_cycle_kills[0], last_cycle_kills[1], last_cycle_kills[2],
             last_cycle_kills[3]);
    if (checked != planned) begin
      errors++;
      $display("FAIL tb_muldiv checked %0d of %0d planned checks", checked, planned);
    end
    if (mul_under_div == 0 || abandoned == 0 || divides_done == 0 || held_checks == 0 ||
        kept_checks == 0 || last_cycle_kills[0] == 0 || last_cycle_kills[1] == 0 ||
        last_cycle_kills[2] == 0 || last_cycle_kills[3] == 0) begin
      errors++;
      $display("FAIL tb_muldiv a scenario did not occur");
    end
    if (errors == 0) begin
      $display("PASS tb_muldiv seed=%0d checks=%0d known=%0d divides=%0d combinations=%0d", seed,
               checked, known_count, divides_done, hits.num());
    end else begin
      $error("FAIL tb_muldiv seed=%0d errors=%0d checks=%0d of %0d", seed, errors, checked,
             planned);
    end
    $finish;
  end

endmodule
