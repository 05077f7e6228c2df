`include "bv_defs.vh"

module tb_sched;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer                                  errors = 0;
  integer                                  seed;
  integer                                  cycle = 0;
  integer                                  run_cycles;

  // DUT
  reg                                      s_uop_valid;
  wire                                     s_uop_ready;
  reg     [                 `BV_UOP_W-1:0] s_uop;
  reg                                      s_sbclr_valid;
  reg     [                           5:0] s_sbclr_preg;
  reg     [                           3:0] s_wake_valid;
  reg     [                          23:0] s_wake_preg;
  reg     [                           7:0] s_wake_group;
  reg                                      s_kill;
  reg     [                          31:0] s_kill_mask;
  reg     [                           4:0] s_rob_head;
  wire    [          `BV_LANE_CLASSES-1:0] m_gop_valid;
  reg     [          `BV_LANE_CLASSES-1:0] m_gop_ready;
  wire    [`BV_LANE_CLASSES*`BV_GOP_W-1:0] m_gop;
  wire                                     m_ld_valid;
  reg                                      m_ld_ready;
  wire    [                 `BV_UOP_W-1:0] m_ld_uop;
  wire                                     m_st_valid;
  reg                                      m_st_ready;
  wire    [                 `BV_UOP_W-1:0] m_st_uop;
  wire                                     m_pm_valid;
  reg                                      m_pm_ready;
  wire    [                 `BV_UOP_W-1:0] m_pm_uop;
  wire                                     m_stq_valid;
  wire    [                           4:0] m_stq_rob;
  wire                                     m_idle;
  wire    [          `BV_LANE_CLASSES-1:0] m_ahead_valid;
  wire    [`BV_LANE_CLASSES*`BV_AHD_W-1:0] m_ahead;

  bv_sched u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_uop_valid  (s_uop_valid),
      .s_uop_ready  (s_uop_ready),
      .s_uop        (s_uop),
      .s_sbclr_valid(s_sbclr_valid),
      .s_sbclr_preg (s_sbclr_preg),
      .s_wake_valid (s_wake_valid),
      .s_wake_preg  (s_wake_preg),
      .s_wake_group (s_wake_group),
      .s_kill       (s_kill),
      .s_kill_mask  (s_kill_mask),
      .s_rob_head   (s_rob_head),
      .m_gop_valid  (m_gop_valid),
      .m_gop_ready  (m_gop_ready),
      .m_gop        (m_gop),
      .m_ld_valid   (m_ld_valid),
      .m_ld_ready   (m_ld_ready),
      .m_ld_uop     (m_ld_uop),
      .m_st_valid   (m_st_valid),
      .m_st_ready   (m_st_ready),
      .m_st_uop     (m_st_uop),
      .m_pm_valid   (m_pm_valid),
      .m_pm_ready   (m_pm_ready),
      .m_pm_uop     (m_pm_uop),
      .m_stq_valid  (m_stq_valid),
      .m_stq_rob    (m_stq_rob),
      .m_idle       (m_idle),
      .m_ahead_valid(m_ahead_valid),
      .m_ahead      (m_ahead)
  );

  // INSTRUCTION TABLE
  // Operand use is written down here per instruction, so the model never decodes the encoding.
  typedef struct {
    int       cls;
    int       shape;
    bit [2:0] funct3;
    bit [5:0] funct6;
    bit [4:0] vs1;
    bit       rd1;
    bit       rd2;
    int       vm;      // -1 random
    int       count1;  // permute sources, -1 means LMUL registers
    int       count2;
    int       nreg;
  } form_t;

  form_t forms[$];

  function automatic void add_form(int cls, int shape, bit [2:0] f3, bit [5:0] f6, bit [4:0] vs1,
                                   bit rd1, bit rd2, int vm, int c1, int c2, int nreg);
    form_t f;
    f.cls = cls;
    f.shape = shape;
    f.funct3 = f3;
    f.funct6 = f6;
    f.vs1 = vs1;
    f.rd1 = rd1;
    f.rd2 = rd2;
    f.vm = vm;
    f.count1 = c1;
    f.count2 = c2;
    f.nreg = nreg;
    forms.push_back(f);
  endfunction

  task automatic build_forms;
    // lane classes
    add_form(`BV_CLS_INT, `BV_SHAPE_ELEM, `BV_OPIVV, `BV_F6_VADD, 0, 1, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_ELEM, `BV_OPIVX, `BV_F6_VSUB, 0, 0, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_ELEM, `BV_OPIVI, `BV_F6_VAND, 0, 0, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_ELEM, `BV_OPIVV, `BV_F6_VMERGE, 0, 1, 0, 1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_ELEM, `BV_OPIVV, `BV_F6_VMERGE, 0, 1, 1, 0, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_ELEM, `BV_OPIVX, `BV_F6_VMERGE, 0, 0, 0, 1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_ELEM, `BV_OPMVV, `BV_F6_VMUNARY0, `BV_VMUNARY0_VID, 0, 0, -1, 0,
             0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_EXT, `BV_OPMVV, `BV_F6_VXUNARY0, `BV_VXUNARY0_VZEXT_VF2, 0, 1,
             -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_EXT, `BV_OPMVV, `BV_F6_VXUNARY0, `BV_VXUNARY0_VSEXT_VF4, 0, 1,
             -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_EXT, `BV_OPMVV, `BV_F6_VXUNARY0, `BV_VXUNARY0_VZEXT_VF8, 0, 1,
             -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_WIDEN, `BV_OPMVV, `BV_F6_VWADD, 0, 1, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_WIDEN, `BV_OPMVX, `BV_F6_VWADDU, 0, 0, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_WIDEN_W, `BV_OPMVV, `BV_F6_VWADD_W, 0, 1, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_NARROW, `BV_OPIVV, `BV_F6_VNSRL, 0, 1, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_NARROW, `BV_OPIVX, `BV_F6_VNSRA, 0, 0, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_MASKGEN, `BV_OPIVV, `BV_F6_VMSEQ, 0, 1, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_INT, `BV_SHAPE_MASKGEN, `BV_OPIVX, `BV_F6_VMSLT, 0, 0, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_MUL, `BV_SHAPE_ELEM, `BV_OPMVV, `BV_F6_VMUL, 0, 1, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_MUL, `BV_SHAPE_ELEM, `BV_OPMVX, `BV_F6_VMACC, 0, 0, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_MUL, `BV_SHAPE_WIDEN, `BV_OPMVV, `BV_F6_VWMUL, 0, 1, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_FP, `BV_SHAPE_ELEM, `BV_OPFVV, 6'b000000, 0, 1, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_FP, `BV_SHAPE_ELEM, `BV_OPFVF, 6'b101100, 0, 0, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_FP, `BV_SHAPE_ELEM, `BV_OPFVV, 6'b010011, 5'b00000, 0, 1, -1, 0, 0, 1);
    add_form(`BV_CLS_FP, `BV_SHAPE_ELEM, `BV_OPFVF, 6'b010111, 0, 0, 0, 1, 0, 0, 1);
    add_form(`BV_CLS_FP, `BV_SHAPE_MASKGEN, `BV_OPFVV, 6'b011000, 0, 1, 1, -1, 0, 0, 1);
    // permute class
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPMVV, `BV_F6_VREDSUM, 0, 0, 0, -1, 1, -1, 1);
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPIVV, `BV_F6_VWREDSUM, 0, 0, 0, -1, 1, -1, 1);
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPFVV, 6'b000001, 0, 0, 0, -1, 1, -1, 1);
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPMVV, `BV_F6_VWXUNARY0, `BV_VWXUNARY0_VCPOP, 0, 0,
             -1, 0, 1, 0);
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPMVV, `BV_F6_VWXUNARY0, `BV_VWXUNARY0_VMV_X_S, 0,
             0, 1, 0, 1, 0);
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPFVV, `BV_F6_VWXUNARY0, 0, 0, 0, 1, 0, 1, 0);
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPMVX, `BV_F6_VWXUNARY0, 0, 0, 0, 1, 0, 0, 1);
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPFVF, `BV_F6_VWXUNARY0, 0, 0, 0, 1, 0, 0, 1);
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPMVV, `BV_F6_VMAND, 0, 0, 0, 1, 1, 1, 1);
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPMVV, `BV_F6_VMXNOR, 0, 0, 0, 1, 1, 1, 1);
    add_form(`BV_CLS_PERM, `BV_SHAPE_WHOLE, `BV_OPMVV, `BV_F6_VMUNARY0, `BV_VMUNARY0_VMSBF, 0, 0,
             -1, 0, 1, 1);
    // memory
    add_form(`BV_CLS_LD, `BV_SHAPE_MEM, 3'b000, 6'b000000, 0, 0, 0, -1, 0, 0, -1);
    add_form(`BV_CLS_LD, `BV_SHAPE_MEM, 3'b110, 6'b000011, 0, 0, 0, -1, 0, 0, -1);
    add_form(`BV_CLS_ST, `BV_SHAPE_MEM, 3'b000, 6'b000000, 0, 0, 0, -1, 0, 0, 0);
    add_form(`BV_CLS_ST, `BV_SHAPE_MEM, 3'b111, 6'b000001, 0, 0, 0, -1, 0, 0, 0);
  endtask

  // MODEL ENTRY
  typedef struct {
    logic [`BV_UOP_W-1:0] uop;
    int                   step;
    bit                   rd1;
    bit                   rd2;
    int                   need[$];  // whole-register sources
    int                   uid;
  } entry_t;

  entry_t model_q      [  6]                                                 [$];
  entry_t pending      [  $];  // generated, not yet accepted
  int     pending_clear[  $];  // registers to clear before the next micro-op
  bit     board        [256];

  // uop field helpers
  function automatic int fld_rob(logic [`BV_UOP_W-1:0] u);
    return u[`BV_UOP_ROB];
  endfunction
  function automatic int fld_idx(logic [`BV_UOP_W-1:0] u);
    return u[`BV_UOP_IDX];
  endfunction
  function automatic int list_at(logic [`BV_PLIST_W-1:0] l, int i);
    return l[6*i+:6];
  endfunction

  function automatic int age_of(logic [`BV_UOP_W-1:0] u);
    return (((fld_rob(u) - s_rob_head) % 32 + 32) % 32) * 8 + fld_idx(u);
  endfunction

  function automatic int lmul_regs(int lmul);
    case (lmul)
      1: return 2;
      2: return 4;
      3: return 8;
      default: return 1;
    endcase
  endfunction

  // STEP DEFINITION
  // Per step: the reads (list slot, group) and the destination group, from element positions.
  typedef struct {
    int slot;
    int slot1;    // vs1 slot, one register for a narrowing op
    int g1;
    int g2;
    int gd;
    int mg;
    bit wr;
    int last;
    bit no_src2;
  } step_t;

  function automatic step_t step_of(logic [`BV_UOP_W-1:0] u, int s);
    step_t r;
    int shape = u[`BV_UOP_SHAPE];
    int sewb = 8 << u[`BV_UOP_SEW];
    int k = u[`BV_UOP_IDX];
    int deew;
    int e0;
    int off;
    int f;
    int n;
    r.slot = 0;
    r.slot1 = 0;
    r.wr = 1;
    r.no_src2 = 0;
    if (shape == `BV_SHAPE_NARROW) begin
      r.last = 7;
      e0 = (k * 1024 + s * 128) / sewb;
      off = e0 * 2 * sewb - k * 2048;
      r.slot = off / 1024;
      r.g2 = (off % 1024) / 256;
      r.g1 = (e0 * sewb - k * 1024) / 256;
      r.gd = s / 2;
      r.mg = e0 / 256;
      r.wr = s % 2;
      r.no_src2 = (u[`BV_UOP_LMUL] >= 5) && (r.slot == 1);
    end else if (shape == `BV_SHAPE_MASKGEN) begin
      n = lmul_regs(u[`BV_UOP_LMUL]);
      r.last = 4 * n - 1;
      off = s * 256;
      r.slot = off / 1024;
      r.slot1 = r.slot;
      r.g1 = (off % 1024) / 256;
      r.g2 = r.g1;
      e0 = off / sewb;
      r.mg = e0 / 256;
      r.gd = r.mg;
      r.wr = (s == r.last) || ((((s + 1) * 256) / sewb) / 256 != r.mg);
    end else begin
      r.last = 3;
      deew = (shape == `BV_SHAPE_WIDEN || shape == `BV_SHAPE_WIDEN_W) ? 2 * sewb : sewb;
      e0 = (k * 1024 + s * 256) / deew;
      r.gd = s;
      r.mg = e0 / 256;
      r.g1 = s;
      r.g2 = s;
      if (shape == `BV_SHAPE_WIDEN || shape == `BV_SHAPE_WIDEN_W) begin
        off  = e0 * sewb;
        r.g1 = (off % 1024) / 256;
        if (shape == `BV_SHAPE_WIDEN) r.g2 = r.g1;
      end
      if (shape == `BV_SHAPE_EXT) begin
        case (u[17:16])
          2'b11:   f = 2;
          2'b10:   f = 4;
          default: f = 8;
        endcase
        off  = e0 * (sewb / f);
        r.g2 = (off % 1024) / 256;
      end
    end
    return r;
  endfunction

  function automatic bit step_ready(entry_t e);
    step_t t = step_of(e.uop, e.step);
    bit ok = 1;
    if (e.rd1) ok &= board[list_at(e.uop[`BV_UOP_P1], t.slot1)*4+t.g1];
    if (e.rd2 && !t.no_src2) ok &= board[list_at(e.uop[`BV_UOP_P2], t.slot)*4+t.g2];
    ok &= board[list_at(e.uop[`BV_UOP_POLD], 0)*4+t.gd];
    // the last step of a mask-producing entry copies the old groups above its own
    if (e.uop[`BV_UOP_SHAPE] == `BV_SHAPE_MASKGEN && e.step == t.last)
      for (int g = 0; g < 4; g++) ok &= board[list_at(e.uop[`BV_UOP_POLD], 0)*4+g];
    if (!e.uop[`BV_VM]) ok &= board[e.uop[`BV_UOP_PM]*4+t.mg];
    return ok;
  endfunction

  function automatic logic [`BV_GOP_W-1:0] expected_gop(entry_t e);
    logic [`BV_GOP_W-1:0] g;
    step_t t = step_of(e.uop, e.step);
    logic [7:0] z1 = e.uop[`BV_UOP_Z1];
    logic [7:0] z2 = e.uop[`BV_UOP_Z2];
    logic [7:0] zold = e.uop[`BV_UOP_ZOLD];
    g = '0;
    g[`BV_GOP_INSN] = e.uop[`BV_UOP_INSN];
    g[`BV_GOP_ROB] = e.uop[`BV_UOP_ROB];
    g[`BV_GOP_SHAPE] = e.uop[`BV_UOP_SHAPE];
    g[`BV_GOP_SEW] = e.uop[`BV_UOP_SEW];
    g[`BV_GOP_LMUL] = e.uop[`BV_UOP_LMUL];
    g[`BV_GOP_VL] = e.uop[`BV_UOP_VL];
    g[`BV_GOP_VSTART] = e.uop[`BV_UOP_VSTART];
    g[`BV_GOP_IDX] = e.uop[`BV_UOP_IDX];
    g[`BV_GOP_STEP] = e.step;
    g[`BV_GOP_FIRST] = (e.step == 0);
    g[`BV_GOP_LAST] = (e.step == t.last);
    g[`BV_GOP_SCALAR] = e.uop[`BV_UOP_SCALAR];
    g[`BV_GOP_FRM] = e.uop[`BV_UOP_FRM];
    g[`BV_GOP_VXRM] = e.uop[`BV_UOP_VXRM];
    g[`BV_GOP_PD] = list_at(e.uop[`BV_UOP_PD], 0);
    g[`BV_GOP_GD] = t.gd;
    g[`BV_GOP_POLD] = list_at(e.uop[`BV_UOP_POLD], 0);
    g[`BV_GOP_ZOLD] = zold[0];
    g[`BV_GOP_P1] = list_at(e.uop[`BV_UOP_P1], t.slot1);
    g[`BV_GOP_G1] = t.g1;
    g[`BV_GOP_Z1] = z1[t.slot1];
    g[`BV_GOP_P2] = list_at(e.uop[`BV_UOP_P2], t.slot);
    g[`BV_GOP_G2] = t.g2;
    g[`BV_GOP_Z2] = z2[t.slot];
    g[`BV_GOP_PM] = e.uop[`BV_UOP_PM];
    g[`BV_GOP_ZM] = e.uop[`BV_UOP_ZM];
    g[`BV_GOP_RD1] = e.rd1;
    g[`BV_GOP_RD2] = e.rd2 && !t.no_src2;
    g[`BV_GOP_RDOLD] = 1'b1;
    g[`BV_GOP_RDM] = !e.uop[`BV_VM];
    g[`BV_GOP_WR] = t.wr;
    return g;
  endfunction

  function automatic bit whole_ready(entry_t e);
    foreach (e.need[i]) begin
      for (int g = 0; g < 4; g++) if (!board[e.need[i]*4+g]) return 0;
    end
    return 1;
  endfunction

  // KILL TIMING
  // The unit registers the kill and drops the entries it hits at the end of the next cycle, so
  // they can still be selected in the kill cycle and the one after it. A micro-op accepted in
  // that next cycle is dropped as it arrives.
  bit          kill_d1 = 0;
  logic [31:0] kill_d1_mask = 0;
  bit          dead_rob[32];  // killed, and not yet taken again

  int          late_issues = 0;  // killed entries sent before the kill was applied
  int          late_arrivals = 0;  // killed micro-ops dropped as they arrived

  function automatic bit killed_applied(logic [`BV_UOP_W-1:0] u);
    return kill_d1 && kill_d1_mask[fld_rob(u)];
  endfunction

  function automatic bit killed_pending(logic [`BV_UOP_W-1:0] u);
    return (s_kill && s_kill_mask[fld_rob(u)]) || killed_applied(u);
  endfunction

  // SOURCE REGISTERS AND ROB WINDOW
  int free_regs[$];
  int live_regs[$];  // registers a new micro-op may read
  int reg_owner[64];  // ROB index of the producer, -1 for none
  int rob_tail;
  int rob_retired;
  int rob_head_model;
  int next_uid = 0;

  typedef struct {
    int preg;
    int group;
    int due;
    int rob;
  } wake_t;
  wake_t wakes[$];

  int issued_steps = 0;
  int issued_whole = 0;
  int accepted = 0;
  int kills = 0;
  int full_stalls = 0;
  int resets = 0;
  int last_progress = 0;
  bit directed_done = 0;
  int directed_rob[3];
  int directed_first_step4 = -1;
  int directed_compare_start = -1;
  int directed_producer1_done = -1;
  int fill_uid = -1;  // micro-op whose entry-write cycle carries the wake
  int fill_preg;
  int fill_group;
  int fill_cases = 0;
  bit fill_rest = 1;  // wake the other groups after the entry write
  int tail_case_rob[2] = '{-1, -1};
  int tail_case_old = -1;
  int tail_case_last = -1;
  int tail_case_written = -1;
  int store_case_rob[2] = '{-1, -1};
  int store_case_sent = -1;
  int store_case_written = -1;
  bit store_case_left;

  function automatic int rand_range(int lo, int hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic int pick_live();
    return live_regs[$urandom%live_regs.size()];
  endfunction

  function automatic int rob_live_count();
    return ((rob_tail - rob_head_model) % 32 + 32) % 32;
  endfunction

  function automatic bit referenced(int p);
    for (int q = 0; q < 6; q++) begin
      for (int i = 0; i < model_q[q].size(); i++) begin
        for (int j = 0; j < 8; j++) begin
          if (list_at(model_q[q][i].uop[`BV_UOP_P1], j) == p) return 1;
          if (list_at(model_q[q][i].uop[`BV_UOP_P2], j) == p) return 1;
          if (list_at(model_q[q][i].uop[`BV_UOP_P3], j) == p) return 1;
          if (list_at(model_q[q][i].uop[`BV_UOP_POLD], j) == p) return 1;
          if (list_at(model_q[q][i].uop[`BV_UOP_PD], j) == p) return 1;
        end
        if (model_q[q][i].uop[`BV_UOP_PM] == p) return 1;
      end
    end
    foreach (pending[i]) begin
      for (int j = 0; j < 8; j++) begin
        if (list_at(pending[i].uop[`BV_UOP_P1], j) == p) return 1;
        if (list_at(pending[i].uop[`BV_UOP_P2], j) == p) return 1;
        if (list_at(pending[i].uop[`BV_UOP_P3], j) == p) return 1;
        if (list_at(pending[i].uop[`BV_UOP_POLD], j) == p) return 1;
        if (list_at(pending[i].uop[`BV_UOP_PD], j) == p) return 1;
      end
      if (pending[i].uop[`BV_UOP_PM] == p) return 1;
    end
    foreach (wakes[i]) if (wakes[i].preg == p) return 1;
    return 0;
  endfunction

  // Registers go back to the free list once every group is ready and nothing names them.
  task automatic recycle;
    int p;
    if (live_regs.size() <= 24) return;
    p = live_regs[0];
    if (!(board[p*4] && board[p*4+1] && board[p*4+2] && board[p*4+3])) return;
    if (referenced(p)) return;
    void'(live_regs.pop_front());
    reg_owner[p] = -1;
    free_regs.push_back(p);
  endtask

  function automatic int alloc_reg(int rob);
    int i = $urandom % free_regs.size();
    int p = free_regs[i];
    free_regs.delete(i);
    live_regs.push_back(p);
    reg_owner[p] = rob;
    pending_clear.push_back(p);
    return p;
  endfunction

  function automatic logic [`BV_PLIST_W-1:0] random_list();
    logic [`BV_PLIST_W-1:0] l;
    for (int j = 0; j < 8; j++) l[6*j+:6] = pick_live();
    return l;
  endfunction

  // One instruction: its micro-ops are appended to the pending queue.
  task automatic generate_insn(int which, int force_sew, int force_lmul, int force_vm);
    form_t f = forms[which];
    entry_t e;
    int sew;
    int lmul;
    int nuop;
    int rob = rob_tail;
    int vm;
    int emul;
    logic [`BV_UOP_W-1:0] u;
    dead_rob[rob] = 0;
    sew = (force_sew >= 0) ? force_sew : rand_range(0, 3);
    lmul = (force_lmul >= 0) ?
        force_lmul : (($urandom % 4 == 0) ? rand_range(5, 7) : rand_range(0, 3));
    if (f.shape == `BV_SHAPE_WIDEN || f.shape == `BV_SHAPE_WIDEN_W || f.shape == `BV_SHAPE_NARROW) begin
      if (sew == 3) sew = 2;
      if (lmul == 3) lmul = 2;
    end
    if (f.shape == `BV_SHAPE_EXT) begin
      sew = 3;
    end
    vm   = (force_vm >= 0) ? force_vm : (f.vm >= 0) ? f.vm : ($urandom % 3 != 0);
    emul = lmul_regs(lmul);
    if (f.shape == `BV_SHAPE_WIDEN || f.shape == `BV_SHAPE_WIDEN_W)
      emul = (lmul >= 5) ? 1 : 2 * emul;
    nuop = (f.shape == `BV_SHAPE_MASKGEN || f.cls == `BV_CLS_PERM || f.cls == `BV_CLS_LD ||
            f.cls == `BV_CLS_ST) ? 1 : emul;
    if (free_regs.size() < 10) return;
    for (int k = 0; k < nuop; k++) begin
      u = '0;
      u[6:0] = (f.cls == `BV_CLS_LD) ? `BV_OP_LOAD_FP : (f.cls == `BV_CLS_ST) ? `BV_OP_STORE_FP :
          `BV_OP_V;
      u[`BV_FUNCT3] = f.funct3;
      u[`BV_FUNCT6] = f.funct6;
      u[`BV_VS1] = f.vs1;
      u[`BV_VM] = vm;
      u[11:7] = $urandom;
      u[`BV_VS2] = (f.rd2 || f.count2 != 0) ? $urandom : 0;
      u[`BV_UOP_ROB] = rob;
      u[`BV_UOP_CLS] = f.cls;
      u[`BV_UOP_SHAPE] = f.shape;
      u[`BV_UOP_SEW] = sew;
      u[`BV_UOP_EEW] = $urandom;
      u[`BV_UOP_LMUL] = lmul;
      u[`BV_UOP_VL] = $urandom;
      u[`BV_UOP_VSTART] = $urandom;
      u[`BV_UOP_IDX] = k;
      u[`BV_UOP_SCALAR] = {$urandom, $urandom};
      u[`BV_UOP_RS2] = {$urandom, $urandom};
      u[`BV_UOP_FRM] = $urandom;
      u[`BV_UOP_VXRM] = $urandom;
      u[`BV_UOP_P1] = random_list();
      u[`BV_UOP_P2] = random_list();
      u[`BV_UOP_P3] = random_list();
      u[`BV_UOP_POLD] = random_list();
      u[`BV_UOP_PM] = pick_live();
      u[`BV_UOP_ZOLD] = $urandom;
      u[`BV_UOP_Z1] = $urandom;
      u[`BV_UOP_Z2] = $urandom;
      u[`BV_UOP_Z3] = $urandom;
      u[`BV_UOP_ZM] = $urandom;
      e.need.delete();
      if (f.cls == `BV_CLS_LD || f.cls == `BV_CLS_ST) begin
        u[`BV_UOP_NIDX] = ($urandom % 2) ? rand_range(1, 8) : 0;
        u[`BV_UOP_NREG] = rand_range(1, 8);
        u[`BV_UOP_NF]   = $urandom;
        for (int j = 0; j < u[`BV_UOP_NIDX]; j++) e.need.push_back(list_at(u[`BV_UOP_P2], j));
        if (f.cls == `BV_CLS_LD) begin
          for (int j = 0; j < u[`BV_UOP_NREG]; j++) begin
            e.need.push_back(list_at(u[`BV_UOP_POLD], j));
          end
        end else begin
          for (int j = 0; j < u[`BV_UOP_NREG]; j++) begin
            e.need.push_back(list_at(u[`BV_UOP_P3], j));
          end
        end
      end else if (f.cls == `BV_CLS_PERM) begin
        u[`BV_UOP_NREG] = f.nreg;
        for (int j = 0; j < ((f.count1 < 0) ? lmul_regs(lmul) : f.count1); j++)
        e.need.push_back(list_at(u[`BV_UOP_P1], j));
        for (int j = 0; j < ((f.count2 < 0) ? lmul_regs(lmul) : f.count2); j++)
        e.need.push_back(list_at(u[`BV_UOP_P2], j));
        for (int j = 0; j < f.nreg; j++) e.need.push_back(list_at(u[`BV_UOP_POLD], j));
      end else begin
        u[`BV_UOP_NREG] = 1;
      end
      if ((f.cls == `BV_CLS_LD || f.cls == `BV_CLS_ST || f.cls == `BV_CLS_PERM) && !vm)
        e.need.push_back(u[`BV_UOP_PM]);
      e.uop  = u;
      e.step = 0;
      e.rd1  = f.rd1;
      e.rd2  = f.rd2;
      e.uid  = next_uid++;
      pending.push_back(e);
    end
    // destinations, allocated after the sources were picked
    for (int i = pending.size() - nuop; i < pending.size(); i++) begin
      logic [`BV_PLIST_W-1:0] pd = pending[i].uop[`BV_UOP_PD];
      int ndest = (f.cls == `BV_CLS_LD) ? pending[i].uop[`BV_UOP_NREG] :
          (f.cls == `BV_CLS_ST) ? 0 : (f.cls == `BV_CLS_PERM) ? f.nreg : 1;
      for (int j = 0; j < 8; j++) pd[6*j+:6] = (j < ndest) ? alloc_reg(rob) : $urandom;
      pending[i].uop[`BV_UOP_PD] = pd;
    end
    rob_tail = (rob_tail + 1) % 32;
  endtask

  // REFERENCE SELECTION
  function automatic int pick_lane(int q);
    int best = -1;
    int best_age = 1 << 30;
    for (int i = 0; i < model_q[q].size(); i++) begin
      entry_t e = model_q[q][i];
      bit older_maskgen = 0;
      if (!step_ready(e)) continue;
      if (e.uop[`BV_UOP_SHAPE] == `BV_SHAPE_MASKGEN) begin
        for (int j = 0; j < model_q[q].size(); j++) begin
          if (j != i && model_q[q][j].uop[`BV_UOP_SHAPE] == `BV_SHAPE_MASKGEN && age_of(
                  model_q[q][j].uop
              ) < age_of(
                  e.uop
              ))
            older_maskgen = 1;
        end
      end
      if (older_maskgen) continue;
      if (age_of(e.uop) < best_age) begin
        best = i;
        best_age = age_of(e.uop);
      end
    end
    return best;
  endfunction

  function automatic int oldest_of(int q);
    int best = -1;
    int best_age = 1 << 30;
    for (int i = 0; i < model_q[q].size(); i++) begin
      if (age_of(model_q[q][i].uop) < best_age) begin
        best = i;
        best_age = age_of(model_q[q][i].uop);
      end
    end
    return best;
  endfunction

  function automatic int pick_whole(int q);
    int best = -1;
    int best_age = 1 << 30;
    if (q != `BV_CLS_PERM) begin
      best = oldest_of(q);
      if (best >= 0 && !whole_ready(model_q[q][best]))
        best = -1;
      return best;
    end
    for (int i = 0; i < model_q[q].size(); i++) begin
      if (!whole_ready(model_q[q][i])) continue;
      if (age_of(model_q[q][i].uop) < best_age) begin
        best = i;
        best_age = age_of(model_q[q][i].uop);
      end
    end
    return best;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic add_wake(int p, int g, int delay, int rob);
    wake_t w;
    if (dead_rob[rob]) return;
    w.preg  = p;
    w.group = g;
    w.due   = cycle + delay;
    w.rob   = rob;
    wakes.push_back(w);
  endtask

  // CHECK AND MODEL UPDATE
  localparam int LANE_CLASS[3] = '{`BV_CLS_INT, `BV_CLS_MUL, `BV_CLS_FP};

  // READ-AHEAD MODEL
  // The descriptor shown in cycle c+1 is the oldest ELEM entry at step 0 in cycle c, less the
  // entries that the kill frees at the end of c. Operand readiness is the model's scoreboard.
  bit ahead_expect_valid[3] = '{0, 0, 0};
  logic [`BV_AHD_W-1:0] ahead_expect[3];
  int ahead_shown = 0;
  int ahead_ready[3] = '{0, 0, 0};  // vs1, vs2, old destination shown ready
  int ahead_hidden = 0;  // cycles in which a killed entry would have been the oldest
  int ahead_case_uid = -1;
  int ahead_case_rob = -1;
  int ahead_case_operand;
  int ahead_case_push = -1;
  int ahead_case_seen = -1;
  int ahead_cases = 0;

  function automatic bit all_ready(int p);
    return board[p*4] && board[p*4+1] && board[p*4+2] && board[p*4+3];
  endfunction

  function automatic logic [`BV_AHD_W-1:0] ahead_of(entry_t e);
    logic [`BV_AHD_W-1:0] d = '0;
    logic [7:0] z1 = e.uop[`BV_UOP_Z1];
    logic [7:0] z2 = e.uop[`BV_UOP_Z2];
    logic [7:0] zold = e.uop[`BV_UOP_ZOLD];
    int p1 = list_at(e.uop[`BV_UOP_P1], 0);
    int p2 = list_at(e.uop[`BV_UOP_P2], 0);
    int pold = list_at(e.uop[`BV_UOP_POLD], 0);
    d[`BV_AHD_ROB] = fld_rob(e.uop);
    d[`BV_AHD_IDX] = fld_idx(e.uop);
    d[`BV_AHD_P1] = p1;
    d[`BV_AHD_Z1] = z1[0];
    d[`BV_AHD_R1] = e.rd1 && all_ready(p1);
    d[`BV_AHD_P2] = p2;
    d[`BV_AHD_Z2] = z2[0];
    d[`BV_AHD_R2] = e.rd2 && all_ready(p2);
    d[`BV_AHD_POLD] = pold;
    d[`BV_AHD_ZOLD] = zold[0];
    d[`BV_AHD_ROLD] = all_ready(pold);
    return d;
  endfunction

  task automatic check_ahead;
    logic [`BV_AHD_W-1:0] seen;
    for (int c = 0; c < 3; c++) begin
      int q = LANE_CLASS[c];
      int best = -1;
      int best_age = 1 << 30;
      int any_age = 1 << 30;
      bit any_killed = 0;
      seen = m_ahead[c*`BV_AHD_W+:`BV_AHD_W];
      if (m_ahead_valid[c] !== ahead_expect_valid[c])
        fail($sformatf("class %0d descriptor valid %b, model %b", c, m_ahead_valid[c],
                       ahead_expect_valid[c]));
      else if (ahead_expect_valid[c] && seen !== ahead_expect[c])
        fail($sformatf("class %0d descriptor %h, model %h", c, seen, ahead_expect[c]));
      if (m_ahead_valid[c] === 1'b1) begin
        ahead_shown++;
        if (seen[`BV_AHD_R1]) ahead_ready[0]++;
        if (seen[`BV_AHD_R2]) ahead_ready[1]++;
        if (seen[`BV_AHD_ROLD]) ahead_ready[2]++;
        if (seen[`BV_AHD_ROB] == ahead_case_rob && ahead_case_seen < 0 &&
            seen[(ahead_case_operand == 0) ? `BV_AHD_R1 : (ahead_case_operand == 1) ?
                 `BV_AHD_R2 : `BV_AHD_ROLD])
          ahead_case_seen = cycle;
      end

      // next cycle's descriptor
      for (int i = 0; i < model_q[q].size(); i++) begin
        entry_t e = model_q[q][i];
        if (e.uop[`BV_UOP_SHAPE] != `BV_SHAPE_ELEM || e.step != 0) continue;
        if (age_of(e.uop) < any_age) begin
          any_age = age_of(e.uop);
          any_killed = killed_applied(e.uop);
        end
        if (killed_applied(e.uop)) continue;
        if (age_of(e.uop) < best_age) begin
          best = i;
          best_age = age_of(e.uop);
        end
      end
      if (any_killed) ahead_hidden++;
      ahead_expect_valid[c] = best >= 0;
      ahead_expect[c] = (best >= 0) ? ahead_of(model_q[q][best]) : '0;
    end
  endtask

  int sel;
  int q;
  bit progress;
  logic [`BV_GOP_W-1:0] exp_gop;
  logic [`BV_GOP_W-1:0] dut_gop;
  entry_t e;
  step_t t;
  int wq[3];
  bit dv[3];
  bit dr[3];
  logic [`BV_UOP_W-1:0] du[3];
  bit idle;
  int exp_cls;
  bit exp_ready;

  always @(posedge clk) begin
    if (!rst) begin
      progress = 0;
      check_ahead();

      // store queue head, idle, ready
      sel = oldest_of(`BV_CLS_ST);
      if (m_stq_valid !== (sel >= 0) || (sel >= 0 && m_stq_rob !== fld_rob(
              model_q[`BV_CLS_ST][sel].uop
          )))
        fail($sformatf("stq %b/%0d, model %0d", m_stq_valid, m_stq_rob, sel));
      begin
        idle = 1;
        for (int i = 0; i < 6; i++) if (model_q[i].size() != 0) idle = 0;
        if (m_idle !== idle) fail($sformatf("idle %b, model %b", m_idle, idle));
      end
      if (s_uop_valid && !s_uop_ready) full_stalls++;
      if (s_uop_valid) begin
        exp_cls   = s_uop[`BV_UOP_CLS];
        exp_ready = model_q[exp_cls].size() < 8;
        if (s_uop_ready !== exp_ready)
          fail($sformatf("uop ready %b, model %b", s_uop_ready, exp_ready));
      end


      // lane queues
      for (int c = 0; c < 3; c++) begin
        q = LANE_CLASS[c];
        sel = pick_lane(q);
        dut_gop = m_gop[c*`BV_GOP_W+:`BV_GOP_W];
        if (m_gop_valid[c] !== (sel >= 0)) begin
          fail($sformatf("class %0d gop valid %b, model %0d", c, m_gop_valid[c], sel >= 0));
        end else if (sel >= 0) begin
          exp_gop = expected_gop(model_q[q][sel]);
          if (dut_gop !== exp_gop)
            fail($sformatf(
                 "class %0d rob %0d idx %0d step %0d: gop %h expected %h",
                 c,
                 fld_rob(
                     model_q[q][sel].uop
                 ),
                 fld_idx(
                     model_q[q][sel].uop
                 ),
                 model_q[q][sel].step,
                 dut_gop,
                 exp_gop
                 ));
          if (m_gop_ready[c]) begin
            t = step_of(model_q[q][sel].uop, model_q[q][sel].step);
            e = model_q[q][sel];
            if (!step_ready(e)) fail("step issued before its sources were ready");
            if (killed_pending(e.uop)) late_issues++;
            issued_steps++;
            progress = 1;
            if (t.wr)
              add_wake(list_at(e.uop[`BV_UOP_PD], 0), t.gd, rand_range(1, 5), fld_rob(e.uop));
            if (e.uop[`BV_UOP_SHAPE] == `BV_SHAPE_MASKGEN && e.step == t.last) begin
              for (int g = 0; g < 4; g++)
              add_wake(list_at(e.uop[`BV_UOP_PD], 0), g, 2, fld_rob(e.uop));
            end
            if (fld_rob(e.uop) == tail_case_rob[1] && e.step == t.last) tail_case_last = cycle;
            if (directed_done && fld_rob(e.uop) == directed_rob[2] && e.step == 0)
              directed_compare_start = cycle;
            if (directed_done && fld_rob(
                    e.uop
                ) == directed_rob[2] && e.step == 4 && directed_first_step4 < 0)
              directed_first_step4 = cycle;
            if (directed_done && fld_rob(
                    e.uop
                ) == directed_rob[1] && fld_idx(
                    e.uop
                ) == 1 && e.step == 3)
              directed_producer1_done = cycle;
            if (e.step == t.last) model_q[q].delete(sel);
            else model_q[q][sel].step++;
          end
        end
      end

      // whole-entry queues
      begin
        wq[0] = `BV_CLS_LD;
        wq[1] = `BV_CLS_ST;
        wq[2] = `BV_CLS_PERM;
        dv[0] = m_ld_valid;
        dv[1] = m_st_valid;
        dv[2] = m_pm_valid;
        dr[0] = m_ld_ready;
        dr[1] = m_st_ready;
        dr[2] = m_pm_ready;
        du[0] = m_ld_uop;
        du[1] = m_st_uop;
        du[2] = m_pm_uop;
        for (int c = 0; c < 3; c++) begin
          q   = wq[c];
          sel = pick_whole(q);
          if (dv[c] !== (sel >= 0)) begin
            fail($sformatf("queue %0d valid %b, model %0d", q, dv[c], sel >= 0));
          end else if (sel >= 0) begin
            e = model_q[q][sel];
            if (du[c] !== e.uop)
              fail($sformatf(
                   "queue %0d sent rob %0d, model rob %0d", q, fld_rob(du[c]), fld_rob(e.uop)));
            if (dr[c]) begin
              if (killed_pending(e.uop)) late_issues++;
              issued_whole++;
              progress = 1;
              if (q == `BV_CLS_ST) begin
                for (int j = 0; j < e.uop[`BV_UOP_NREG]; j++)
                for (int g = 0; g < 4; g++)
                if (!board[list_at(e.uop[`BV_UOP_P3], j)*4+g])
                  fail($sformatf(
                       "store rob %0d sent before data register %0d group %0d was written",
                       fld_rob(
                           e.uop
                       ),
                       list_at(
                           e.uop[`BV_UOP_P3], j
                       ),
                       g
                       ));
                if (fld_rob(e.uop) == store_case_rob[1]) store_case_sent = cycle;
              end
              if (fld_rob(e.uop) == tail_case_rob[0]) begin
                for (int j = 0; j < e.uop[`BV_UOP_NREG]; j++)
                for (int g = 0; g < 4; g++)
                add_wake(list_at(e.uop[`BV_UOP_PD], j), g, (j == 0 && g != 0) ? 60 + 10 * g : 2,
                         fld_rob(e.uop));
              end else if (q != `BV_CLS_ST) begin
                for (int j = 0; j < e.uop[`BV_UOP_NREG]; j++)
                for (int g = 0; g < 4; g++)
                add_wake(list_at(e.uop[`BV_UOP_PD], j), g, ((directed_done && fld_rob(e.uop
                         ) == directed_rob[0]) || fld_rob(e.uop
                         ) == store_case_rob[0]) ? 80 : (q == `BV_CLS_LD) ? rand_range(2, 60
                         ) : rand_range(2, 12), fld_rob(e.uop));
              end
              model_q[q].delete(sel);
            end
          end
        end
      end

      // kill: wakes at once, entries when the unit applies it
      if (s_kill) begin
        for (int r = 0; r < 32; r++) if (s_kill_mask[r]) dead_rob[r] = 1;
        for (int j = wakes.size() - 1; j >= 0; j--) if (s_kill_mask[wakes[j].rob]) wakes.delete(j);
      end
      if (kill_d1) begin
        for (int i = 0; i < 6; i++) begin
          for (int j = model_q[i].size() - 1; j >= 0; j--) begin
            if (kill_d1_mask[fld_rob(model_q[i][j].uop)]) model_q[i].delete(j);
          end
        end
      end

      // accept
      if (s_uop_valid && s_uop_ready && pending.size() != 0 && pending[0].uid == ahead_case_uid)
        ahead_case_push = cycle;
      if (s_uop_valid && s_uop_ready) begin
        progress = 1;
        if (!killed_applied(s_uop)) begin
          model_q[s_uop[`BV_UOP_CLS]].push_back(pending[0]);
          accepted++;
        end else begin
          late_arrivals++;
        end
        void'(pending.pop_front());
      end

      // scoreboard
      for (int w = 0; w < 4; w++)
      if (s_wake_valid[w]) board[s_wake_preg[6*w+:6]*4+s_wake_group[2*w+:2]] = 1;
      if (s_sbclr_valid) for (int g = 0; g < 4; g++) board[s_sbclr_preg*4+g] = 0;
      if (tail_case_old >= 0 && tail_case_written < 0 && |s_wake_valid && board[tail_case_old*4] &&
          board[tail_case_old*4+1] && board[tail_case_old*4+2] && board[tail_case_old*4+3])
        tail_case_written = cycle;
      if (store_case_rob[0] >= 0 && store_case_written < 0 && |s_wake_valid) begin
        store_case_left = 0;
        foreach (wakes[j]) if (wakes[j].rob == store_case_rob[0]) store_case_left = 1;
        foreach (pending[j]) if (fld_rob(pending[j].uop) == store_case_rob[0]) store_case_left = 1;
        for (int j = 0; j < model_q[`BV_CLS_LD].size(); j++)
        if (fld_rob(model_q[`BV_CLS_LD][j].uop) == store_case_rob[0]) store_case_left = 1;
        if (!store_case_left) store_case_written = cycle;
      end

      kill_d1 = s_kill;
      kill_d1_mask = s_kill_mask;
      if (progress) last_progress = cycle;
      cycle++;
    end else begin
      ahead_expect_valid = '{0, 0, 0};
    end
  end

  // STIMULUS
  int ready_bias;
  int kill_period;
  bit ahead_mix;  // ELEM-heavy phases and frequent kills
  int mix;  // 0 uniform, 1 mostly mask compares, 2 mostly memory, 3 mostly ELEM lane ops

  function automatic int pick_form();
    int i;
    if (mix == 0 || $urandom % 2) return $urandom % forms.size();
    do
    i = $urandom % forms.size();
    while ((mix == 1) ? forms[i].shape != `BV_SHAPE_MASKGEN :
           (mix == 3) ? forms[i].shape != `BV_SHAPE_ELEM :
           (forms[i].cls != `BV_CLS_LD && forms[i].cls != `BV_CLS_ST));
    return i;
  endfunction
  logic [31:0] purge_mask = 0;
  int purge_wait = 0;

  task automatic drive_cycle(bit allow_new, bit allow_kill);
    int n;
    @(negedge clk);
    s_sbclr_valid = 0;
    s_wake_valid = 0;
    s_kill = 0;
    s_kill_mask = 0;

    // wakes that are due, at most four
    n = 0;
    for (int j = 0; j < wakes.size() && n < 4; j++) begin
      if (wakes[j].due <= cycle && ($urandom % 4 != 0)) begin
        s_wake_valid[n] = 1;
        s_wake_preg[6*n+:6] = wakes[j].preg;
        s_wake_group[2*n+:2] = wakes[j].group;
        wakes.delete(j);
        j--;
        n++;
      end
    end

    // release and retire
    if ($urandom % 3 == 0 && rob_retired != rob_tail) rob_retired = (rob_retired + 1) % 32;
    if (rob_head_model != rob_retired) begin
      bit busy = 0;
      for (int i = 0; i < 6; i++)
      for (int j = 0; j < model_q[i].size(); j++)
      if (fld_rob(model_q[i][j].uop) == rob_head_model) busy = 1;
      foreach (pending[j]) if (fld_rob(pending[j].uop) == rob_head_model) busy = 1;
      // wakes still owed by a released instruction would be dropped by a kill of the reused index
      foreach (wakes[j]) if (wakes[j].rob == rob_head_model) busy = 1;
      if (!busy) begin
        // a released index is reused, so its registers must no longer look killable
        for (int p = 0; p < 64; p++) if (reg_owner[p] == rob_head_model) reg_owner[p] = -1;
        rob_head_model = (rob_head_model + 1) % 32;
      end
    end
    s_rob_head = rob_head_model;

    // kill every unretired instruction
    if (allow_kill && ($urandom % kill_period == 0) && rob_retired != rob_tail) begin
      s_kill = 1;
      for (int r = rob_retired; r != rob_tail; r = (r + 1) % 32) s_kill_mask[r] = 1;
      kills++;
    end

    // sbclr before the micro-op that owns the register
    if (pending_clear.size() != 0 && !s_kill) begin
      s_sbclr_valid = 1;
      s_sbclr_preg  = pending_clear.pop_front();
    end

    // micro-op
    // As in the output stage of dispatch, the two killed micro-ops in front can still be offered
    // in the kill cycle and the one after it, and no new one comes before they are purged.
    if (purge_wait == 0) begin
      for (int j = pending.size() - 1; j >= 0; j--) begin
        if (purge_mask[fld_rob(pending[j].uop)]) pending.delete(j);
      end
      purge_mask = 0;
    end else begin
      purge_wait--;
    end
    if (s_kill) begin
      purge_mask = s_kill_mask;
      purge_wait = 1;
      for (int j = pending.size() - 1; j >= 2; j--) begin
        if (s_kill_mask[fld_rob(pending[j].uop)]) pending.delete(j);
      end
      pending_clear.delete();
      for (int p = 0; p < 64; p++) begin
        if (reg_owner[p] >= 0 && s_kill_mask[reg_owner[p]]) begin
          foreach (live_regs[j]) begin
            if (live_regs[j] == p) begin
              live_regs.delete(j);
              break;
            end
          end
          reg_owner[p] = -1;
          free_regs.push_back(p);
        end
      end
      rob_tail = rob_retired;
    end
    if (pending.size() < 4 && allow_new && purge_mask == 0 && rob_live_count() < 28) begin
      recycle();
      generate_insn(pick_form(), -1, -1, -1);
    end
    s_uop_valid = (pending.size() != 0) && (pending_clear.size() == 0) && ($urandom % 8 != 0);
    if (s_kill && pending.size() != 0 && s_kill_mask[fld_rob(pending[0].uop)]) s_uop_valid = 1;
    if (s_uop_valid) s_uop = pending[0].uop;
    else s_uop = {$urandom, $urandom, $urandom};

    // The fill case offers its micro-op to an empty queue together with the wake of its register.
    if (fill_uid >= 0 && pending.size() != 0 && pending[0].uid == fill_uid) begin
      s_uop_valid = pending_clear.size() == 0 && !s_sbclr_valid && n < 4;
      s_uop = {$urandom, $urandom, $urandom};
    end
    if (fill_uid >= 0 && pending.size() != 0 && pending[0].uid == fill_uid && s_uop_valid) begin
      s_uop = pending[0].uop;
      s_wake_valid[n] = 1;
      s_wake_preg[6*n+:6] = fill_preg;
      s_wake_group[2*n+:2] = fill_group;
      if (fill_rest)
        for (int g = 0; g < 4; g++)
          if (g != fill_group) add_wake(fill_preg, g, 2, fld_rob(pending[0].uop));
      fill_uid = -1;
    end

    // backpressure
    for (int c = 0; c < 3; c++) m_gop_ready[c] = ($urandom % 100) < ready_bias;
    m_ld_ready = ($urandom % 100) < ready_bias;
    m_st_ready = ($urandom % 100) < ready_bias;
    m_pm_ready = ($urandom % 100) < ready_bias;
  endtask

  // DIRECTED: MASK COMPARE BEHIND A SPLIT PRODUCER
  // The load result arrives late, so micro-op 1 of the producer waits while the compare reads
  // micro-op 0's register. The compare must not hold up the producer.
  task automatic directed_maskgen;
    entry_t e;
    int late;
    int x0;
    int x1;
    int m;
    int ld_form = -1;
    int add_form_i = -1;
    int cmp_form = -1;
    foreach (forms[i]) begin
      if (ld_form < 0 && forms[i].cls == `BV_CLS_LD) ld_form = i;
      if (add_form_i < 0 && forms[i].shape == `BV_SHAPE_ELEM && forms[i].rd1 && forms[i].rd2 &&
          forms[i].cls == `BV_CLS_INT)
        add_form_i = i;
      if (cmp_form < 0 && forms[i].shape == `BV_SHAPE_MASKGEN && forms[i].cls == `BV_CLS_INT)
        cmp_form = i;
    end
    directed_rob[0] = rob_tail;
    generate_insn(ld_form, 2, 0, 1);
    late = list_at(pending[pending.size()-1].uop[`BV_UOP_PD], 0);
    for (int j = pending.size() - 1; j < pending.size(); j++) begin
      logic [`BV_UOP_W-1:0] u = pending[j].uop;
      u[`BV_UOP_NIDX] = 0;
      pending[j].uop  = u;
      pending[j].need.delete();
      for (int r = 0; r < u[`BV_UOP_NREG]; r++)
      pending[j].need.push_back(list_at(u[`BV_UOP_POLD], r));
    end
    directed_rob[1] = rob_tail;
    generate_insn(add_form_i, 2, 1, 1);
    // micro-op 0 reads initial registers, micro-op 1 reads the late load result
    for (int j = pending.size() - 2; j < pending.size(); j++) begin
      logic [`BV_UOP_W-1:0] u = pending[j].uop;
      u[`BV_UOP_P1]   = {8{6'd1}};
      u[`BV_UOP_P2]   = (j == pending.size() - 1) ? {8{late[5:0]}} : {8{6'd2}};
      u[`BV_UOP_POLD] = {8{6'd3}};
      pending[j].uop  = u;
    end
    x0 = list_at(pending[pending.size()-2].uop[`BV_UOP_PD], 0);
    x1 = list_at(pending[pending.size()-1].uop[`BV_UOP_PD], 0);
    directed_rob[2] = rob_tail;
    generate_insn(cmp_form, 2, 1, 1);
    begin
      logic [`BV_UOP_W-1:0] u = pending[pending.size()-1].uop;
      u[`BV_UOP_P1] = {6'd1, 6'd1, 6'd1, 6'd1, 6'd1, 6'd1, x1[5:0], x0[5:0]};
      u[`BV_UOP_P2] = {6'd1, 6'd1, 6'd1, 6'd1, 6'd1, 6'd1, x1[5:0], x0[5:0]};
      u[`BV_UOP_POLD] = {8{6'd4}};
      pending[pending.size()-1].uop = u;
    end
    // a younger compare with every source ready must wait for the older one
    generate_insn(cmp_form, 0, 0, 1);
    begin
      logic [`BV_UOP_W-1:0] u = pending[pending.size()-1].uop;
      u[`BV_UOP_P1] = {8{6'd5}};
      u[`BV_UOP_P2] = {8{6'd6}};
      u[`BV_UOP_POLD] = {8{6'd7}};
      pending[pending.size()-1].uop = u;
    end
    directed_done = 1;
  endtask

  // DIRECTED: MASK RESULT INTO A REGISTER STILL BEING LOADED
  // The load writes group 0 at once and groups 1 to 3 late. A compare at e8 and LMUL 1/8 writes
  // only mask group 0, so its last step copies groups 1 to 3 from the loaded register.
  task automatic directed_maskgen_tail;
    int ld_form = -1;
    int cmp_form = -1;
    foreach (forms[i]) begin
      if (ld_form < 0 && forms[i].cls == `BV_CLS_LD) ld_form = i;
      if (cmp_form < 0 && forms[i].shape == `BV_SHAPE_MASKGEN && forms[i].cls == `BV_CLS_INT)
        cmp_form = i;
    end
    tail_case_rob[0] = rob_tail;
    generate_insn(ld_form, 2, 0, 1);
    begin
      logic [`BV_UOP_W-1:0] u = pending[pending.size()-1].uop;
      u[`BV_UOP_NIDX] = 0;
      u[`BV_UOP_POLD] = {8{6'd3}};
      pending[pending.size()-1].uop = u;
      pending[pending.size()-1].need.delete();
      pending[pending.size()-1].need.push_back(3);
      tail_case_old = list_at(u[`BV_UOP_PD], 0);
    end
    tail_case_rob[1] = rob_tail;
    generate_insn(cmp_form, 0, 5, 1);
    begin
      logic [`BV_UOP_W-1:0] u = pending[pending.size()-1].uop;
      u[`BV_UOP_P1] = {8{6'd1}};
      u[`BV_UOP_P2] = {8{6'd2}};
      u[`BV_UOP_POLD] = {8{tail_case_old[5:0]}};
      pending[pending.size()-1].uop = u;
    end
  endtask

  // DIRECTED: STORE BEHIND A LONG PRODUCER OF ITS DATA
  // The store has no index or mask source, so only its data registers can hold it back.
  task automatic directed_store_data;
    int ld_form = -1;
    int st_form = -1;
    logic [`BV_UOP_W-1:0] producer;
    foreach (forms[i]) begin
      if (ld_form < 0 && forms[i].cls == `BV_CLS_LD) ld_form = i;
      if (st_form < 0 && forms[i].cls == `BV_CLS_ST) st_form = i;
    end
    store_case_rob[0] = rob_tail;
    generate_insn(ld_form, 3, 3, 1);
    begin
      logic [`BV_UOP_W-1:0] u = pending[pending.size()-1].uop;
      u[`BV_UOP_NIDX] = 0;
      u[`BV_UOP_POLD] = {8{6'd3}};
      pending[pending.size()-1].uop = u;
      pending[pending.size()-1].need.delete();
      pending[pending.size()-1].need.push_back(3);
      producer = u;
    end
    store_case_rob[1] = rob_tail;
    generate_insn(st_form, 3, 3, 1);
    begin
      logic [`BV_UOP_W-1:0] u = pending[pending.size()-1].uop;
      u[`BV_UOP_NIDX] = 0;
      u[`BV_UOP_NREG] = producer[`BV_UOP_NREG];
      u[`BV_UOP_P3] = producer[`BV_UOP_PD];
      pending[pending.size()-1].uop = u;
      pending[pending.size()-1].need.delete();
      for (int j = 0; j < u[`BV_UOP_NREG]; j++)
      pending[pending.size()-1].need.push_back(list_at(u[`BV_UOP_P3], j));
    end
  endtask

  // DIRECTED: WAKE IN THE ENTRY-WRITE CYCLE
  // One micro-op per queue kind, source slot and group. Every source names a ready register
  // except the slot under test, which names a freshly cleared register. The wake of that group
  // comes in the cycle the entry is written and the other groups follow, so the entry issues
  // only if the write took the wake.
  task automatic fill_case(int cls, int slot, int group);
    entry_t e;
    logic [`BV_UOP_W-1:0] u;
    logic [`BV_PLIST_W-1:0] lists[4];
    logic [`BV_PLIST_W-1:0] pd;
    int ready_reg = -1;
    int x;
    int nsrc;
    int ndest;
    int rob = rob_tail;
    foreach (live_regs[i]) begin
      int p = live_regs[i];
      if (board[p*4] && board[p*4+1] && board[p*4+2] && board[p*4+3]) ready_reg = p;
    end
    x = alloc_reg(rob);
    for (int l = 0; l < 4; l++) lists[l] = {8{ready_reg[5:0]}};
    if (slot < 32) lists[slot/8][6*(slot%8)+:6] = x;
    u = '0;
    u[`BV_VM] = 1'b0;
    u[`BV_UOP_ROB] = rob;
    u[`BV_UOP_CLS] = cls;
    u[`BV_UOP_SEW] = `BV_SEW_8;
    u[`BV_UOP_LMUL] = `BV_LMUL_8;
    u[`BV_UOP_P1] = lists[0];
    u[`BV_UOP_P2] = lists[1];
    u[`BV_UOP_POLD] = lists[2];
    u[`BV_UOP_P3] = lists[3];
    u[`BV_UOP_PM] = (slot == 32) ? x : ready_reg;
    e.need.delete();
    e.rd1 = 0;
    e.rd2 = 0;
    nsrc = 8;
    case (cls)
      `BV_CLS_LD, `BV_CLS_ST: begin
        u[6:0] = (cls == `BV_CLS_LD) ? `BV_OP_LOAD_FP : `BV_OP_STORE_FP;
        u[`BV_UOP_SHAPE] = `BV_SHAPE_MEM;
        u[`BV_UOP_NIDX] = nsrc;
        u[`BV_UOP_NREG] = nsrc;
        for (int j = 0; j < nsrc; j++) e.need.push_back(list_at(lists[1], j));
        for (int j = 0; j < nsrc; j++) e.need.push_back(list_at(lists[(cls == `BV_CLS_LD) ? 2 : 3], j));
        ndest = (cls == `BV_CLS_LD) ? nsrc : 0;
      end
      `BV_CLS_PERM: begin
        u[6:0] = `BV_OP_V;
        u[`BV_FUNCT3] = `BV_OPIVV;
        u[`BV_FUNCT6] = `BV_F6_VRGATHER;
        u[`BV_UOP_SHAPE] = `BV_SHAPE_WHOLE;
        u[`BV_UOP_NREG] = nsrc;
        for (int l = 0; l < 3; l++) for (int j = 0; j < nsrc; j++) e.need.push_back(list_at(lists[l], j));
        ndest = nsrc;
      end
      default: begin
        u[6:0] = `BV_OP_V;
        u[`BV_FUNCT3] = `BV_OPIVV;
        u[`BV_FUNCT6] = `BV_F6_VMSEQ;
        u[`BV_UOP_SHAPE] = `BV_SHAPE_MASKGEN;
        u[`BV_UOP_NREG] = 1;
        e.rd1 = 1;
        e.rd2 = 1;
        ndest = 1;
      end
    endcase
    if (cls != `BV_CLS_INT) e.need.push_back(u[`BV_UOP_PM]);
    pd = '0;
    for (int j = 0; j < ndest; j++) pd[6*j+:6] = alloc_reg(rob);
    u[`BV_UOP_PD] = pd;
    e.uop = u;
    e.step = 0;
    e.uid = next_uid++;
    pending.push_back(e);
    rob_tail = (rob_tail + 1) % 32;
    fill_uid = e.uid;
    fill_preg = x;
    fill_group = group;
    for (int i = 0; i < 300; i++) begin
      drive_cycle(0, 0);
      if (fill_uid < 0 && pending.size() == 0 && wakes.size() == 0 && m_idle) break;
    end
    if (fill_uid >= 0 || pending.size() != 0 || !m_idle)
      fail($sformatf(
           "fill case class %0d slot %0d group %0d did not issue (offered %b, queued %0d, wakes %0d)",
           cls, slot, group, fill_uid < 0, pending.size(), wakes.size()));
    fill_cases++;
    for (int i = 0; i < 64; i++) recycle();
  endtask

  task automatic directed_fill;
    // slots read by each kind: P1 0-7, P2 8-15, old destination 16-23, P3 24-31, v0 32
    for (int g = 0; g < 4; g++) begin
      for (int s = 0; s <= 16; s++) fill_case(`BV_CLS_INT, s, g);
      fill_case(`BV_CLS_INT, 32, g);
      for (int s = 8; s < 24; s++) fill_case(`BV_CLS_LD, s, g);
      fill_case(`BV_CLS_LD, 32, g);
      for (int s = 8; s < 16; s++) fill_case(`BV_CLS_ST, s, g);
      for (int s = 24; s <= 32; s++) fill_case(`BV_CLS_ST, s, g);
      for (int s = 0; s < 24; s++) fill_case(`BV_CLS_PERM, s, g);
      fill_case(`BV_CLS_PERM, 32, g);
    end
    $display("directed: %0d micro-ops written in the cycle of their source wake", fill_cases);
  endtask

  // DIRECTED: DESCRIPTOR OF A REGISTER COMPLETED IN THE ENTRY-WRITE CYCLE
  // One ELEM micro-op per lane class, operand and group. The operand names a fresh register
  // whose other three groups are woken first, and the last wake comes with the entry write. The
  // descriptor must show the operand ready two cycles after the write, while the class sink
  // holds the micro-op at step 0.
  task automatic ahead_fill_case(int c, int operand, int group);
    entry_t e;
    logic [`BV_UOP_W-1:0] u;
    logic [`BV_PLIST_W-1:0] lists[3];
    int which = -1;
    int ready_reg = -1;
    int x;
    int rob = rob_tail;
    foreach (forms[i]) begin
      if (which < 0 && forms[i].cls == LANE_CLASS[c] && forms[i].shape == `BV_SHAPE_ELEM &&
          forms[i].rd1 && forms[i].rd2)
        which = i;
    end
    foreach (live_regs[i]) if (all_ready(live_regs[i])) ready_reg = live_regs[i];

    // the fresh register is cleared and three of its groups written before the micro-op
    dead_rob[rob] = 0;
    x = alloc_reg(rob);
    while (pending_clear.size() != 0) drive_cycle(0, 0);
    for (int g = 0; g < 4; g++) if (g != group) add_wake(x, g, 0, rob);
    while (wakes.size() != 0) drive_cycle(0, 0);

    generate_insn(which, 2, 0, 1);
    u = pending[pending.size()-1].uop;
    for (int l = 0; l < 3; l++) lists[l] = {8{ready_reg[5:0]}};
    lists[operand][5:0] = x;
    u[`BV_UOP_P1] = lists[0];
    u[`BV_UOP_P2] = lists[1];
    u[`BV_UOP_POLD] = lists[2];
    pending[pending.size()-1].uop = u;

    // the sink holds step 0 until the descriptor has been seen
    ahead_case_uid = pending[0].uid;
    ahead_case_rob = rob;
    ahead_case_operand = operand;
    ahead_case_push = -1;
    ahead_case_seen = -1;
    fill_uid = pending[0].uid;
    fill_preg = x;
    fill_group = group;
    fill_rest = 0;
    ready_bias = 0;
    for (int i = 0; i < 100 && ahead_case_push < 0; i++) drive_cycle(0, 0);
    repeat (4) drive_cycle(0, 0);
    ready_bias = 100;
    for (int i = 0; i < 300; i++) begin
      drive_cycle(0, 0);
      if (pending.size() == 0 && wakes.size() == 0 && m_idle) break;
    end
    fill_rest = 1;
    if (ahead_case_push < 0 || ahead_case_seen != ahead_case_push + 2)
      fail($sformatf(
           "class %0d operand %0d group %0d: written at %0d, shown ready at %0d", c, operand,
           group, ahead_case_push, ahead_case_seen));
    ahead_case_uid = -1;
    ahead_case_rob = -1;
    ahead_cases++;
    for (int i = 0; i < 64; i++) recycle();
  endtask

  task automatic directed_ahead;
    for (int c = 0; c < 3; c++)
      for (int operand = 0; operand < 3; operand++)
        for (int g = 0; g < 4; g++) ahead_fill_case(c, operand, g);
    $display("directed: %0d descriptors of a register completed in the entry-write cycle",
             ahead_cases);
  endtask

  // RESET IN MID-TRAFFIC
  // The unit and every model behind it start again from their reset state.
  task automatic reset_midway;
    @(negedge clk);
    rst = 1;
    s_uop_valid = 0;
    s_kill = 0;
    s_kill_mask = 0;
    s_wake_valid = 0;
    s_sbclr_valid = 0;
    repeat (2) @(negedge clk);
    for (int i = 0; i < 6; i++) model_q[i].delete();
    pending.delete();
    pending_clear.delete();
    wakes.delete();
    purge_mask = 0;
    purge_wait = 0;
    kill_d1 = 0;
    foreach (dead_rob[r]) dead_rob[r] = 0;
    for (int i = 0; i < 256; i++) board[i] = 1;
    for (int p = 0; p < 64; p++) reg_owner[p] = -1;
    live_regs.delete();
    free_regs.delete();
    for (int p = 0; p < 32; p++) live_regs.push_back(p);
    for (int p = 32; p < 64; p++) free_regs.push_back(p);
    rob_tail = 0;
    rob_retired = 0;
    rob_head_model = 0;
    directed_done = 0;
    rst = 0;
    resets++;
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    ahead_mix = $test$plusargs("ahead_mix");
    void'($urandom(seed));
    build_forms();
    s_uop_valid = 0;
    s_uop = 0;
    s_sbclr_valid = 0;
    s_sbclr_preg = 0;
    s_wake_valid = 0;
    s_wake_preg = 0;
    s_wake_group = 0;
    s_kill = 0;
    s_kill_mask = 0;
    s_rob_head = 0;
    m_gop_ready = 0;
    m_ld_ready = 0;
    m_st_ready = 0;
    m_pm_ready = 0;
    for (int i = 0; i < 256; i++) board[i] = 1;
    for (int p = 0; p < 64; p++) reg_owner[p] = -1;
    for (int p = 0; p < 32; p++) live_regs.push_back(p);
    for (int p = 32; p < 64; p++) free_regs.push_back(p);
    rob_tail = 0;
    rob_retired = 0;
    rob_head_model = 0;
    ready_bias = 90;
    kill_period = 400;
    mix = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 0;

    // directed case, with ready sinks and nothing else in flight
    directed_maskgen();
    repeat (400) drive_cycle(0, 0);
    if (directed_producer1_done < 0 || directed_first_step4 < 0)
      fail("directed mask compare case did not finish");
    else if (directed_first_step4 < directed_producer1_done)
      fail("compare step 4 issued before its source was written");
    else
      $display(
          "directed: compare step 0 at %0d, producer micro-op 1 done at %0d, compare step 4 at %0d",
          directed_compare_start,
          directed_producer1_done,
          directed_first_step4
      );
    if (directed_compare_start < 0 || directed_compare_start > directed_producer1_done)
      fail("compare did not start ahead of the waiting producer micro-op");

    // directed case, mask result merged with a partly loaded register
    directed_maskgen_tail();
    repeat (400) drive_cycle(0, 0);
    if (tail_case_last < 0 || tail_case_written < 0) fail("directed tail case did not finish");
    else if (tail_case_last <= tail_case_written)
      fail($sformatf(
           "compare's last step at %0d, old destination written at %0d",
           tail_case_last,
           tail_case_written
           ));
    else
      $display(
          "directed: old destination written at %0d, compare's last step at %0d",
          tail_case_written,
          tail_case_last
      );
    tail_case_rob = '{-1, -1};
    tail_case_old = -1;

    // directed case, store data from a slow load
    directed_store_data();
    repeat (400) drive_cycle(0, 0);
    if (store_case_sent < 0 || store_case_written < 0) fail("directed store case did not finish");
    else if (store_case_sent <= store_case_written)
      fail($sformatf(
           "store sent at %0d, its data written at %0d", store_case_sent, store_case_written));
    else
      $display(
          "directed: store data written at %0d, store sent at %0d",
          store_case_written,
          store_case_sent
      );
    store_case_rob = '{-1, -1};

    // wakes in the entry-write cycle, every kind, slot and group
    ready_bias = 100;
    directed_fill();
    directed_ahead();
    ready_bias = 90;
    if ($test$plusargs("ahead_only")) begin
      if (errors == 0 && ahead_cases == 36)
        $display("PASS tb_sched ahead seed=%0d cases=%0d", seed, ahead_cases);
      else $error("FAIL tb_sched ahead seed=%0d errors=%0d cases=%0d", seed, errors, ahead_cases);
      $finish;
    end
    if ($test$plusargs("fill_only")) begin
      if (errors == 0 && fill_cases == 308) $display("PASS tb_sched fill seed=%0d cases=%0d", seed, fill_cases);
      else $error("FAIL tb_sched fill seed=%0d errors=%0d cases=%0d", seed, errors, fill_cases);
      $finish;
    end

    // random traffic in phases of backpressure
    for (int i = 0; i < run_cycles; i++) begin
      if (i % 2000 == 0) begin
        ready_bias = rand_range(30, 100);
        kill_period = ($urandom % 2) ? 400 : 40;
        mix = $urandom % 3;
        if (ahead_mix) begin
          kill_period = ($urandom % 2) ? 40 : 15;
          mix = ($urandom % 3 != 0) ? 3 : mix;
        end
      end
      if (i == run_cycles / 2) reset_midway();
      drive_cycle(1, 1);
      if (cycle - last_progress > 2000) begin
        fail("no progress for 2000 cycles");
        break;
      end
    end

    // drain
    ready_bias = 100;
    for (int i = 0; i < 3000; i++) begin
      drive_cycle(0, 0);
      if (pending.size() == 0 && m_idle && wakes.size() == 0) break;
    end
    for (int i = 0; i < 6; i++) begin
      if (model_q[i].size() != 0) fail($sformatf("queue %0d not drained", i));
      for (int j = 0; j < model_q[i].size(); j++) begin
        t = step_of(model_q[i][j].uop, model_q[i][j].step);
        $display(
            "  left: queue %0d rob %0d idx %0d shape %0d step %0d p1 %0d.%0d p2 %0d.%0d old %0d.%0d vm %0d pm %0d.%0d",
            i, fld_rob(model_q[i][j].uop), fld_idx(model_q[i][j].uop),
            model_q[i][j].uop[`BV_UOP_SHAPE], model_q[i][j].step, list_at(
            model_q[i][j].uop[`BV_UOP_P1], t.slot1), t.g1, list_at(
            model_q[i][j].uop[`BV_UOP_P2], t.slot), t.g2, list_at(model_q[i][j].uop[`BV_UOP_POLD], 0
            ), t.gd, model_q[i][j].uop[`BV_VM], model_q[i][j].uop[`BV_UOP_PM], t.mg);
        $display(
            "    ready p1 %b p2 %b old %b pm %b rd1 %b rd2 %b owners %0d %0d %0d %0d head %0d %0d %0d",
            board[list_at(model_q[i][j].uop[`BV_UOP_P1], t.slot1)*4+t.g1], board[list_at(
            model_q[i][j].uop[`BV_UOP_P2], t.slot)*4+t.g2], board[list_at(
            model_q[i][j].uop[`BV_UOP_POLD], 0)*4+t.gd],
            board[model_q[i][j].uop[`BV_UOP_PM]*4+t.mg], model_q[i][j].rd1, model_q[i][j].rd2,
            reg_owner[list_at(model_q[i][j].uop[`BV_UOP_P1], t.slot1)], reg_owner[list_at(
            model_q[i][j].uop[`BV_UOP_P2], t.slot)], reg_owner[list_at(
            model_q[i][j].uop[`BV_UOP_POLD], 0)], reg_owner[model_q[i][j].uop[`BV_UOP_PM]],
            rob_head_model, rob_retired, rob_tail);
      end
    end
    if (!m_idle) fail("not idle after drain");

    if (kills > 10 && (late_issues == 0 || late_arrivals == 0))
      fail($sformatf("kill timing not exercised: %0d late issues, %0d late arrivals", late_issues,
                     late_arrivals));
    if (ahead_mix && (ahead_ready[0] < 100 || ahead_ready[1] < 100 || ahead_ready[2] < 100 ||
                      ahead_hidden == 0))
      fail($sformatf("descriptors not exercised: ready %0d/%0d/%0d, hidden by a kill %0d",
                     ahead_ready[0], ahead_ready[1], ahead_ready[2], ahead_hidden));
    if (errors == 0 && issued_steps > 1000)
      $display(
          "PASS tb_sched seed=%0d accepted=%0d steps=%0d whole=%0d kills=%0d late=%0d/%0d full=%0d resets=%0d ahead=%0d ready=%0d/%0d/%0d hidden=%0d",
          seed,
          accepted,
          issued_steps,
          issued_whole,
          kills,
          late_issues,
          late_arrivals,
          full_stalls,
          resets,
          ahead_shown,
          ahead_ready[0],
          ahead_ready[1],
          ahead_ready[2],
          ahead_hidden
      );
    else
      $error(
          "FAIL tb_sched seed=%0d errors=%0d accepted=%0d steps=%0d",
          seed,
          errors,
          accepted,
          issued_steps
      );
    $finish;
  end

endmodule
