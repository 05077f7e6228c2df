// Unit testbench of dispatch and rename with a reference model of the instruction rules.
`include "bv_defs.vh"

module tb_dispatch;

  localparam TAG_W = 8;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer seed;
  integer errors = 0;
  integer cycle = 0;
  // 0 random, 1 directed, 2 kills placed on releases, 3 acceptance rate, 4 the same with vsetvli,
  // 5 Spike verdicts
  integer mode;

  // DUT PORTS
  reg s_insn_valid;
  wire s_insn_ready;
  reg [31:0] s_insn_bits;
  reg [TAG_W-1:0] s_insn_tag;
  reg [63:0] s_insn_rs1;
  reg [63:0] s_insn_rs2;
  reg [63:0] s_insn_frs1;
  reg [2:0] s_insn_frm;
  reg [1:0] s_insn_vxrm;
  reg [10:0] s_insn_vstart;
  reg [1:0] s_insn_priv;
  reg s_insn_sum;
  reg s_insn_mxr;
  wire m_status_valid;
  reg m_status_ready;
  wire [TAG_W-1:0] m_status_tag;
  wire m_status_trap;
  wire [4:0] m_status_cause;
  wire [63:0] m_status_tval;
  wire [10:0] m_status_vstart;
  wire m_status_vl_valid;
  wire [10:0] m_status_vl;
  wire m_result_valid;
  wire [TAG_W-1:0] m_result_tag;
  wire m_result_fp;
  wire [63:0] m_result_data;
  wire m_result_vcfg;
  wire [10:0] m_result_vl;
  wire [63:0] m_result_vtype;
  reg s_retire_valid;
  reg s_kill;
  wire m_done_valid;
  wire [TAG_W-1:0] m_done_tag;
  wire [4:0] m_done_fflags;
  wire m_done_vxsat;
  wire m_uop_valid;
  reg m_uop_ready;
  wire [`BV_UOP_W-1:0] m_uop;
  wire m_sbclr_valid;
  wire [5:0] m_sbclr_preg;
  wire m_kill;
  wire [31:0] m_kill_mask;
  wire m_retire_valid;
  wire [4:0] m_retire_rob;
  wire [4:0] m_rob_head;
  reg [2:0] s_seq_rdone_valid;
  reg [14:0] s_seq_rdone_rob;
  reg [2:0] s_seq_done_valid;
  reg [14:0] s_seq_done_rob;
  reg [14:0] s_seq_done_fflags;
  reg [2:0] s_seq_done_vxsat;
  reg s_ld_status_valid;
  reg [4:0] s_ld_status_rob;
  reg s_ld_status_trap;
  reg [4:0] s_ld_status_cause;
  reg [63:0] s_ld_status_tval;
  reg [10:0] s_ld_status_vstart;
  reg s_ld_status_vl_valid;
  reg [10:0] s_ld_status_vl;
  reg s_ld_rdone_valid;
  reg [4:0] s_ld_rdone_rob;
  reg s_ld_done_valid;
  reg [4:0] s_ld_done_rob;
  reg s_st_status_valid;
  reg [4:0] s_st_status_rob;
  reg s_st_status_trap;
  reg [4:0] s_st_status_cause;
  reg [63:0] s_st_status_tval;
  reg [10:0] s_st_status_vstart;
  reg s_st_rdone_valid;
  reg [4:0] s_st_rdone_rob;
  reg s_st_done_valid;
  reg [4:0] s_st_done_rob;
  reg s_pm_rdone_valid;
  reg [4:0] s_pm_rdone_rob;
  reg s_pm_done_valid;
  reg [4:0] s_pm_done_rob;
  reg [4:0] s_pm_done_fflags;
  reg s_pm_done_vxsat;
  reg s_pm_result_valid;
  wire s_pm_result_ready;
  reg [4:0] s_pm_result_rob;
  reg s_pm_result_fp;
  reg [63:0] s_pm_result_data;
  wire m_idle;

  bv_dispatch #(
      .TAG_W(TAG_W)
  ) u_dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_insn_valid        (s_insn_valid),
      .s_insn_ready        (s_insn_ready),
      .s_insn_bits         (s_insn_bits),
      .s_insn_tag          (s_insn_tag),
      .s_insn_rs1          (s_insn_rs1),
      .s_insn_rs2          (s_insn_rs2),
      .s_insn_frs1         (s_insn_frs1),
      .s_insn_frm          (s_insn_frm),
      .s_insn_vxrm         (s_insn_vxrm),
      .s_insn_vstart       (s_insn_vstart),
      .s_insn_priv         (s_insn_priv),
      .s_insn_sum          (s_insn_sum),
      .s_insn_mxr          (s_insn_mxr),
      .m_status_valid      (m_status_valid),
      .m_status_ready      (m_status_ready),
      .m_status_tag        (m_status_tag),
      .m_status_trap       (m_status_trap),
      .m_status_cause      (m_status_cause),
      .m_status_tval       (m_status_tval),
      .m_status_vstart     (m_status_vstart),
      .m_status_vl_valid   (m_status_vl_valid),
      .m_status_vl         (m_status_vl),
      .m_result_valid      (m_result_valid),
      .m_result_tag        (m_result_tag),
      .m_result_fp         (m_result_fp),
      .m_result_data       (m_result_data),
      .m_result_vcfg       (m_result_vcfg),
      .m_result_vl         (m_result_vl),
      .m_result_vtype      (m_result_vtype),
      .s_retire_valid      (s_retire_valid),
      .s_kill              (s_kill),
      .m_done_valid        (m_done_valid),
      .m_done_tag          (m_done_tag),
      .m_done_fflags       (m_done_fflags),
      .m_done_vxsat        (m_done_vxsat),
      .m_uop_valid         (m_uop_valid),
      .m_uop_ready         (m_uop_ready),
      .m_uop               (m_uop),
      .m_sbclr_valid       (m_sbclr_valid),
      .m_sbclr_preg        (m_sbclr_preg),
      .m_kill              (m_kill),
      .m_kill_mask         (m_kill_mask),
      .m_retire_valid      (m_retire_valid),
      .m_retire_rob        (m_retire_rob),
      .m_rob_head          (m_rob_head),
      .s_seq_rdone_valid   (s_seq_rdone_valid),
      .s_seq_rdone_rob     (s_seq_rdone_rob),
      .s_seq_done_valid    (s_seq_done_valid),
      .s_seq_done_rob      (s_seq_done_rob),
      .s_seq_done_fflags   (s_seq_done_fflags),
      .s_seq_done_vxsat    (s_seq_done_vxsat),
      .s_ld_status_valid   (s_ld_status_valid),
      .s_ld_status_rob     (s_ld_status_rob),
      .s_ld_status_trap    (s_ld_status_trap),
      .s_ld_status_cause   (s_ld_status_cause),
      .s_ld_status_tval    (s_ld_status_tval),
      .s_ld_status_vstart  (s_ld_status_vstart),
      .s_ld_status_vl_valid(s_ld_status_vl_valid),
      .s_ld_status_vl      (s_ld_status_vl),
      .s_ld_rdone_valid    (s_ld_rdone_valid),
      .s_ld_rdone_rob      (s_ld_rdone_rob),
      .s_ld_done_valid     (s_ld_done_valid),
      .s_ld_done_rob       (s_ld_done_rob),
      .s_st_status_valid   (s_st_status_valid),
      .s_st_status_rob     (s_st_status_rob),
      .s_st_status_trap    (s_st_status_trap),
      .s_st_status_cause   (s_st_status_cause),
      .s_st_status_tval    (s_st_status_tval),
      .s_st_status_vstart  (s_st_status_vstart),
      .s_st_rdone_valid    (s_st_rdone_valid),
      .s_st_rdone_rob      (s_st_rdone_rob),
      .s_st_done_valid     (s_st_done_valid),
      .s_st_done_rob       (s_st_done_rob),
      .s_pm_rdone_valid    (s_pm_rdone_valid),
      .s_pm_rdone_rob      (s_pm_rdone_rob),
      .s_pm_done_valid     (s_pm_done_valid),
      .s_pm_done_rob       (s_pm_done_rob),
      .s_pm_done_fflags    (s_pm_done_fflags),
      .s_pm_done_vxsat     (s_pm_done_vxsat),
      .s_pm_result_valid   (s_pm_result_valid),
      .s_pm_result_ready   (s_pm_result_ready),
      .s_pm_result_rob     (s_pm_result_rob),
      .s_pm_result_fp      (s_pm_result_fp),
      .s_pm_result_data    (s_pm_result_data),
      .m_idle              (m_idle)
  );

  integer port_id[3][6];  // instruction behind each event port this cycle
  integer pm_result_id;
  reg s_pm_result_ready_sampled;
  integer last_retired_rob;
  bit restored_seen;

  // REFERENCE MODEL TYPES
  localparam DST_NONE = 0;  // scalar result or store
  localparam DST_VEC = 1;  // LMUL group at SEW
  localparam DST_WIDE = 2;  // 2*LMUL group at 2*SEW
  localparam DST_MASK = 3;  // one mask register
  localparam DST_ONE = 4;  // one register holding element 0 (vmv.s.x)
  localparam DST_RED = 5;  // reduction result in one register
  localparam DST_MEM = 6;  // load data group

  localparam SRC_NONE = 0;
  localparam SRC_VEC = 1;  // LMUL group at SEW
  localparam SRC_WIDE = 2;  // 2*LMUL group at 2*SEW
  localparam SRC_EXT = 3;  // LMUL/f group at SEW/f
  localparam SRC_ONE = 4;  // one register

  localparam BODY_SPLIT = 0;
  localparam BODY_VL = 1;
  localparam BODY_E0 = 2;
  localparam BODY_ALWAYS = 3;

  localparam OPCODE_LOAD = `BV_OP_LOAD_FP;
  localparam OPCODE_STORE = `BV_OP_STORE_FP;
  localparam F_RESERVED = 1;
  localparam F_UNBUILT = 2;
  localparam F_GROUP = 4;  // permute that renames its whole destination group as one micro-op

  typedef struct {
    bit [31:0] bits;
    string name;
    int cfg;
    int flags;  // F_RESERVED, F_UNBUILT
    int cls;
    int shape;
    int dst;
    int src1;
    int src2;
    int ext_log;
    int vm_req;
    int vstart0;
    int fp;
    int no_vtype;
    int body;
    int forbid_vs2;
    int forbid_vs1;
    int scalar_kind;  // 0 rs1, 1 frs1, 2 simm, 3 uimm
    int nr;  // vmv<nr>r register count
    int mem_eew;
    int mem_log;  // whole or mask EMUL, -9 when it follows vtype
    int store;
    int load;
    int indexed;
    int scalar_result;
    int fp_result;
  } op_t;

  // INSTRUCTION RECORDS
  localparam MAXI = 4096;
  op_t ins_op[MAXI];
  reg [63:0] ins_rs1[MAXI];
  reg [63:0] ins_rs2[MAXI];
  reg [63:0] ins_frs1[MAXI];
  integer ins_vstart[MAXI];
  integer ins_tag[MAXI];
  integer ins_rob[MAXI];
  integer ins_illegal[MAXI];
  string ins_why[MAXI];
  integer ins_vill[MAXI];
  integer ins_sew[MAXI];
  integer ins_lmul[MAXI];
  integer ins_vl[MAXI];
  integer ins_new_vill[MAXI];
  integer ins_new_vtype[MAXI];
  integer ins_new_vl[MAXI];
  integer ins_uops[MAXI];  // expected micro-op count
  bit [7:0] ins_kmask[MAXI];
  integer ins_seen[MAXI];
  integer ins_rdones[MAXI];
  integer ins_dones[MAXI];
  integer ins_fflags[MAXI];
  integer ins_vxsat[MAXI];
  integer ins_state[MAXI];  // 0 sent, 1 reported, 2 retired, 3 released, 4 killed
  integer ins_trap[MAXI];
  integer ins_cause[MAXI];
  reg [63:0] ins_tval[MAXI];
  integer ins_tvstart[MAXI];
  integer ins_status_known[MAXI];
  integer ins_result_due[MAXI];
  reg [63:0] ins_result_data[MAXI];
  integer ins_nalloc[MAXI];
  integer ins_areg[MAXI][8];
  integer ins_newp[MAXI][8];
  integer ins_oldp[MAXI][8];
  integer ins_long[MAXI];
  bit [63:0] ins_reads[MAXI];  // registers its micro-ops read, from the reference lists

  integer n_ins = 0;  // next instruction id
  integer oldest_live = 0;  // first id not yet released or killed
  integer next_report = 0;
  integer next_retire = 0;

  // ARCHITECTURAL MODEL
  integer spec_vill;
  integer spec_sew;
  integer spec_lmul;
  integer spec_vl;
  integer com_vill;
  integer com_sew;
  integer com_lmul;
  integer com_vl;
  integer com_vtype;
  integer spec_vtype;
  integer tb_map[32];
  integer tb_commit[32];
  bit tb_written[64];
  bit tb_awaiting[64];
  integer tb_replacer[64];
  integer tb_writer[64];
  bit tb_sbclr[64];
  integer next_rob;
  integer next_tag;

  // COVERAGE COUNTS
  integer cov_kill_retire = 0;
  integer cov_release_kill = 0;  // a register released in the kill cycle
  integer cov_release_recovery = 0;  // a register released in the recovery cycle
  integer kill_quiet_until = 0;
  bit kill_late = 0;
  integer cov_kill_report = 0;
  integer cov_kill_full = 0;
  integer cov_rob_full = 0;
  integer cov_free_empty = 0;
  integer cov_status_held = 0;
  integer cov_illegal[string];
  integer cov_split[string];
  integer cov_group[string];  // permutes renamed as a group of more than one register
  integer cov_cfg[string];
  integer cov_uops = 0;
  integer cov_reset = 0;
  integer cov_empty_body = 0;

  function automatic int lmul_log(int code);
    return (code >= 4) ? code - 8 : code;
  endfunction

  function automatic int regs_of(int log);
    return (log <= 0) ? 1 : (1 << log);
  endfunction

  function automatic int rnd(int n);
    return $urandom % n;
  endfunction

  task automatic fail(string what);
    errors = errors + 1;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // OPERATION TABLE
  // Builds one encoding of a named operation and its rules, restated from the vector specification.
  function automatic op_t make_op(int which, int form);
    op_t o;
    bit [5:0] f6;
    bit [2:0] f3;
    int vd, vs1, vs2, vm;
    o = '{name: "", default: 0};
    o.cls = `BV_CLS_INT;
    o.shape = `BV_SHAPE_ELEM;
    o.dst = DST_VEC;
    o.src1 = (form == 0) ? SRC_VEC : SRC_NONE;
    o.src2 = SRC_VEC;
    o.vm_req = -1;
    o.body = BODY_SPLIT;
    o.mem_log = -9;
    vd = rnd(32);
    vs1 = rnd(32);
    vs2 = rnd(32);
    vm = rnd(4) != 0;
    f3 = (form == 0) ? 3'b000 : (form == 1) ? 3'b100 : 3'b011;
    f6 = 0;
    case (which)
      0: begin
        o.name = "vadd";
        f6 = 6'b000000;
      end
      1: begin
        o.name = "vsub";
        f6 = 6'b000010;
        if (form == 2) o.flags = F_RESERVED;
      end
      2: begin
        o.name = "vrsub";
        f6 = 6'b000011;
        if (form == 0) o.flags = F_RESERVED;
      end
      3: begin
        o.name = "vmax";
        f6 = 6'b000111;
        if (form == 2) o.flags = F_RESERVED;
      end
      4: begin
        o.name = "vxor";
        f6 = 6'b001011;
      end
      5: begin
        o.name = "vsadd";
        f6 = 6'b100001;
      end
      6: begin
        o.name = "vssrl";
        f6 = 6'b101010;
        if (form == 2) o.scalar_kind = 3;
      end
      7: begin
        o.name = "vsll";
        f6 = 6'b100101;
        if (form == 2) o.scalar_kind = 3;
      end
      8: begin
        o.name = "vaadd";
        f6 = 6'b001001;
        f3 = (form == 0) ? 3'b010 : 3'b110;
        if (form == 2) o.scalar_kind = 0;
      end
      9: begin
        o.name = "vadc";
        f6 = 6'b010000;
        o.vm_req = 0;
        vm = rnd(6) == 0;
      end
      10: begin
        o.name = "vmerge";
        f6 = 6'b010111;
        if (vm) begin
          o.name = "vmv.v";
          o.src2 = SRC_NONE;
          vs2 = (rnd(8) == 0) ? 3 : 0;
          if (vs2 != 0) o.flags = F_RESERVED;
        end
      end
      11: begin
        o.name = "vmseq";
        f6 = 6'b011000;
        o.shape = `BV_SHAPE_MASKGEN;
        o.dst = DST_MASK;
        o.body = BODY_VL;
      end
      12: begin
        o.name = "vmsgt";
        f6 = 6'b011111;
        o.shape = `BV_SHAPE_MASKGEN;
        o.dst = DST_MASK;
        o.body = BODY_VL;
        if (form == 0) o.flags = F_RESERVED;
      end
      13: begin
        o.name = "vmadc";
        f6 = 6'b010001;
        o.shape = `BV_SHAPE_MASKGEN;
        o.dst = DST_MASK;
        o.body = BODY_VL;
      end
      14: begin
        o.name = "vwadd";
        f6 = 6'b110001;
        f3 = (form == 0) ? 3'b010 : 3'b110;
        o.scalar_kind = 0;
        o.shape = `BV_SHAPE_WIDEN;
        o.dst = DST_WIDE;
      end
      15: begin
        o.name = "vwsubu.w";
        f6 = 6'b110110;
        f3 = (form == 0) ? 3'b010 : 3'b110;
        o.scalar_kind = 0;
        o.shape = `BV_SHAPE_WIDEN_W;
        o.dst = DST_WIDE;
        o.src2 = SRC_WIDE;
      end
      16: begin
        o.name = "vnsrl";
        f6 = 6'b101100;
        if (form == 2) o.scalar_kind = 3;
        o.shape = `BV_SHAPE_NARROW;
        o.src2  = SRC_WIDE;
      end
      17: begin
        o.name = "vnclip";
        f6 = 6'b101111;
        if (form == 2) o.scalar_kind = 3;
        o.shape = `BV_SHAPE_NARROW;
        o.src2  = SRC_WIDE;
      end
      18: begin
        o.ext_log = 1 + rnd(3);
        o.name = (o.ext_log == 1) ? "vzext.vf2" : (o.ext_log == 2) ? "vsext.vf4" : "vzext.vf8";
        f6 = 6'b010010;
        f3 = 3'b010;
        vs1 = (o.ext_log == 1) ? 5'b00110 : (o.ext_log == 2) ? 5'b00101 : 5'b00010;
        o.shape = `BV_SHAPE_EXT;
        o.src1 = SRC_NONE;
        o.src2 = SRC_EXT;
      end
      19: begin
        o.name = "vid";
        f6 = 6'b010100;
        f3 = 3'b010;
        vs1 = 5'b10001;
        o.src1 = SRC_NONE;
        o.src2 = SRC_NONE;
        vs2 = (rnd(8) == 0) ? 1 : 0;
        if (vs2 != 0) o.flags = F_RESERVED;
      end
      20: begin
        o.nr = 1 << rnd(4);
        o.name = "vmvnr";
        f6 = 6'b100111;
        f3 = 3'b011;
        vs1 = o.nr - 1;
        if (rnd(10) == 0) begin
          vs1 = 2;
          o.flags = F_RESERVED;
        end
        // vill traps a whole-register move too, as Spike does
        o.src1 = SRC_NONE;
        o.scalar_kind = 2;
        o.vm_req = 1;
      end
      21: begin
        o.name = "vmv.x.s";
        f6 = 6'b010000;
        f3 = 3'b010;
        vs1 = 0;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_NONE;
        o.src1 = SRC_NONE;
        o.src2 = SRC_ONE;
        o.vm_req = 1;
        o.body = BODY_ALWAYS;
        o.scalar_result = 1;
      end
      22: begin
        o.name = (rnd(2) == 0) ? "vcpop" : "vfirst";
        f6 = 6'b010000;
        f3 = 3'b010;
        vs1 = (o.name == "vcpop") ? 5'b10000 : 5'b10001;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_NONE;
        o.src1 = SRC_NONE;
        o.src2 = SRC_ONE;
        o.vstart0 = 1;
        o.body = BODY_ALWAYS;
        o.scalar_result = 1;
      end
      23: begin
        o.name = "vmv.s.x";
        f6 = 6'b010000;
        f3 = 3'b110;
        vs2 = 0;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_ONE;
        o.src1 = SRC_NONE;
        o.src2 = SRC_NONE;
        o.vm_req = 1;
        o.body = BODY_E0;
        o.scalar_kind = 0;
      end
      24: begin
        o.name = (rnd(2) == 0) ? "vfmv.f.s" : "vfmv.s.f";
        f6 = 6'b010000;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.fp = 1;
        o.vm_req = 1;
        o.src1 = SRC_NONE;
        if (o.name == "vfmv.f.s") begin
          f3 = 3'b001;
          vs1 = 0;
          o.dst = DST_NONE;
          o.src2 = SRC_ONE;
          o.body = BODY_ALWAYS;
          o.scalar_result = 1;
          o.fp_result = 1;
        end else begin
          f3 = 3'b101;
          vs2 = 0;
          o.dst = DST_ONE;
          o.src2 = SRC_NONE;
          o.body = BODY_E0;
          o.scalar_kind = 1;
        end
      end
      25: begin
        o.name = "vmsbf";
        f6 = 6'b010100;
        f3 = 3'b010;
        vs1 = 5'b00001 + rnd(3);
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_ONE;
        o.src1 = SRC_NONE;
        o.src2 = SRC_ONE;
        o.vstart0 = 1;
        o.body = BODY_VL;
        o.forbid_vs2 = 1;
      end
      26: begin
        o.name = "vmand";
        f6 = 6'b011000 + rnd(8);
        f3 = 3'b010;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_ONE;
        o.src1 = SRC_ONE;
        o.src2 = SRC_ONE;
        o.vm_req = 1;
        o.body = BODY_VL;
        vm = rnd(10) != 0;
      end
      27: begin
        o.name = "vredsum";
        f6 = rnd(8);
        f3 = 3'b010;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_RED;
        o.src1 = SRC_ONE;
        o.src2 = SRC_VEC;
        o.vstart0 = 1;
        o.body = BODY_VL;
      end
      28: begin
        o.name = "vwredsum";
        f6 = 6'b110000 + rnd(2);
        f3 = 3'b000;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_RED;
        o.ext_log = -1;
        o.src1 = SRC_ONE;
        o.src2 = SRC_VEC;
        o.vstart0 = 1;
        o.body = BODY_VL;
      end
      // multiply and FP, then the ones not built in this release
      29: begin
        o.name = "vfadd";
        f6 = 6'b000000;
        f3 = (form == 0) ? 3'b001 : 3'b101;
        o.fp = 1;
        o.cls = `BV_CLS_FP;
      end
      30: begin
        o.name = "vmul";
        f6 = 6'b100101;
        f3 = (form == 0) ? 3'b010 : 3'b110;
        o.cls = `BV_CLS_MUL;
      end
      31: begin
        o.name = "vsmul";
        f6 = 6'b100111;
        f3 = (form == 0) ? 3'b000 : 3'b100;
        o.cls = `BV_CLS_MUL;
      end
      32: begin
        o.name = "vslideup";
        f6 = 6'b001110;
        f3 = 3'b100;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.src1 = SRC_NONE;
        o.forbid_vs2 = 1;
        o.body = BODY_ALWAYS;
        o.flags = F_GROUP;
      end
      33: begin
        o.name = "vrgather";
        f6 = 6'b001100;
        f3 = 3'b000;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.src1 = SRC_VEC;
        o.forbid_vs1 = 1;
        o.forbid_vs2 = 1;
        o.body = BODY_ALWAYS;
        o.flags = F_GROUP;
      end
      34: begin
        o.name = "vcompress";
        f6 = 6'b010111;
        f3 = 3'b010;
        vm = 1;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.src1 = SRC_ONE;
        o.vm_req = 1;
        o.vstart0 = 1;
        o.forbid_vs1 = 1;
        o.forbid_vs2 = 1;
        o.body = BODY_ALWAYS;
        o.flags = F_GROUP;
      end
      35: begin
        o.name = "viota";
        f6 = 6'b010100;
        f3 = 3'b010;
        vs1 = 5'b10000;
        o.src1 = SRC_NONE;
        o.src2 = SRC_ONE;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.vstart0 = 1;
        o.forbid_vs2 = 1;
        o.body = BODY_ALWAYS;
        o.flags = F_GROUP;
      end
      36: begin
        o.name = "vfredusum";
        f6 = 6'b000001;
        f3 = 3'b001;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_RED;
        o.src1 = SRC_ONE;
        o.src2 = SRC_VEC;
        o.vstart0 = 1;
        o.body = BODY_VL;
        o.fp = 1;
      end
      37: begin
        o.name = "vslide1down";
        f6 = 6'b001111;
        f3 = 3'b110;
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.src1 = SRC_NONE;
        o.body = BODY_ALWAYS;
        o.flags = F_GROUP;
      end
      38: begin
        o.name = "vwmul";
        f6 = 6'b111011;
        f3 = 3'b110;
        o.cls = `BV_CLS_MUL;
        o.shape = `BV_SHAPE_WIDEN;
        o.dst = DST_WIDE;
      end
      // reserved encodings
      39: begin
        o.name = "opi-reserved";
        f6 = 6'b010100;
        f3 = 3'b000;
        o.flags = F_RESERVED;
      end
      40: begin
        o.name = "opm-reserved";
        f6 = 6'b101000;
        f3 = 3'b010;
        o.flags = F_RESERVED;
      end
      41: begin
        o.name = "vwxunary0-reserved";
        f6 = 6'b010000;
        f3 = 3'b010;
        vs1 = 5'b00111;
        o.src1 = SRC_NONE;
        o.flags = F_RESERVED;
      end
      42: begin
        o.name = "vandn";
        f6 = 6'b000001;
        f3 = 3'b000;
        o.flags = F_RESERVED;
      end
      43: begin
        o.name = "vmv.x.s-masked";
        f6 = 6'b010000;
        f3 = 3'b010;
        vs1 = 0;
        vm = 0;
        o.src1 = SRC_NONE;
        o.flags = F_RESERVED;
      end
      default: begin
        o.name = "vadd";
        f6 = 6'b000000;
      end
    endcase
    if (f3 == 3'b011) o.scalar_kind = (o.scalar_kind == 3) ? 3 : 2;
    else if (f3 == 3'b101) o.scalar_kind = 1;
    else o.scalar_kind = 0;
    if (o.src1 == SRC_VEC && f3 != 3'b000 && f3 != 3'b010 && f3 != 3'b001) o.src1 = SRC_NONE;
    if (rnd(4) != 0) begin
      vd = align_reg(vd, o, 0);
      if (o.src2 != SRC_NONE) vs2 = align_reg(vs2, o, 2);
      if (o.src1 != SRC_NONE) vs1 = align_reg(vs1, o, 1);
    end
    o.bits = {f6, vm[0], vs2[4:0], vs1[4:0], f3, vd[4:0], `BV_OP_V};
    return o;
  endfunction

  // Picks a register aligned for the current configuration most of the time.
  function automatic int align_reg(int r, op_t o, int which);
    int log;
    int lm;
    lm  = lmul_log(spec_lmul);
    log = lm;
    if (which == 0 && o.dst == DST_WIDE) log = lm + 1;
    if (which == 2 && o.src2 == SRC_WIDE) log = lm + 1;
    if (which == 2 && o.src2 == SRC_EXT) log = lm - o.ext_log;
    if (o.nr != 0) log = (o.nr == 8) ? 3 : (o.nr == 4) ? 2 : (o.nr == 2) ? 1 : 0;
    if (log <= 0) return r;
    if (log > 3) log = 3;
    return r & ~((1 << log) - 1);
  endfunction

  function automatic op_t make_mem(int store_op);
    op_t o;
    int sel, width, nf, vd, mop, lumop, vm, mew;
    bit [6:0] opcode;
    o = '{name: "", default: 0};
    o.cls = store_op ? `BV_CLS_ST : `BV_CLS_LD;
    o.shape = `BV_SHAPE_MEM;
    o.dst = store_op ? DST_NONE : DST_MEM;
    o.store = store_op;
    o.load = !store_op;
    o.vm_req = -1;
    o.body = BODY_ALWAYS;
    o.mem_log = -9;
    sel = rnd(20);
    o.mem_eew = rnd(4);
    width = (o.mem_eew == 0) ? 0 : (o.mem_eew == 1) ? 5 : (o.mem_eew == 2) ? 6 : 7;
    nf = 0;
    mop = 0;
    lumop = 0;
    mew = 0;
    vm = rnd(4) != 0;
    vd = rnd(32);
    if (sel < 9) begin
      o.name = store_op ? "vse" : "vle";
    end else if (sel < 12) begin
      o.name = store_op ? "vsm" : "vlm";
      lumop = 5'b01011;
      o.mem_eew = 0;
      width = 0;
      o.mem_log = 0;
      vm = rnd(10) != 0;
      o.vm_req = 1;
    end else if (sel < 15) begin
      o.name = store_op ? "vsnr" : "vlnr";
      lumop = 5'b01000;
      nf = (1 << rnd(4)) - 1;
      o.mem_log = (nf == 7) ? 3 : (nf == 3) ? 2 : (nf == 1) ? 1 : 0;
      if (store_op && rnd(3) != 0) begin
        o.mem_eew = 0;
        width = 0;
      end
      if (store_op && o.mem_eew != 0) o.flags = F_RESERVED;
      o.no_vtype = 1;
      o.vm_req = 1;
      vm = rnd(10) != 0;
      if (rnd(10) == 0) begin
        nf = 2;
        o.flags = F_RESERVED;
      end
      if (rnd(3) != 0) vd = vd & ~((1 << o.mem_log) - 1);
    end else if (sel == 15) begin
      o.name = "strided";
      mop = 2;
      if (rnd(3) == 0) nf = 1 + rnd(7);
    end else if (sel == 16) begin
      // the index group sits in the lumop field
      int log;
      o.name = "indexed";
      o.indexed = 1;
      mop = 1 + 2 * rnd(2);
      if (rnd(3) == 0) nf = 1 + rnd(7);
      lumop = rnd(32);
      log = o.mem_eew - spec_sew + lmul_log(spec_lmul);
      if (log > 0 && log <= 3 && rnd(3) != 0) lumop = lumop & ~((1 << log) - 1);
      if (rnd(3) == 0) lumop = vd;
    end else if (sel == 17) begin
      o.name = "segment";
      nf = 1 + rnd(7);
    end else if (sel == 18) begin
      o.name = store_op ? "mem-reserved" : "vleff";
      lumop  = 5'b10000;
      if (rnd(3) == 0) nf = 1 + rnd(7);
      if (store_op) o.flags = F_RESERVED;
    end else begin
      o.name = "mew";
      mew = 1;
      o.flags = F_RESERVED;
    end
    if (o.mem_log == -9 && rnd(3) != 0) begin
      // align to the data EMUL
      int log;
      log = o.indexed ? lmul_log(spec_lmul) : o.mem_eew - spec_sew + lmul_log(spec_lmul);
      if (log > 0 && log <= 3) vd = vd & ~((1 << log) - 1);
    end
    opcode = store_op ? OPCODE_STORE : OPCODE_LOAD;
    o.bits = {nf[2:0], mew[0], mop[1:0], vm[0], lumop[4:0], 5'd10, width[2:0], vd[4:0], opcode};
    return o;
  endfunction

  function automatic op_t make_cfg();
    op_t o;
    int form, sew, lm, rd, rs1;
    bit [10:0] vt;
    o = '{name: "", default: 0};
    o.cfg = 1;
    o.mem_log = -9;
    form = rnd(3);
    sew = (rnd(25) == 0) ? 4 + rnd(4) : rnd(4);
    lm = rnd(8);
    if (lm == 4 && rnd(4) != 0) lm = 0;
    if (lm >= 5 && sew > lm - 5 && rnd(3) != 0) sew = lm - 5;
    vt = {3'b000, rnd(2) == 0, rnd(2) == 0, sew[2:0], lm[2:0]};
    if (rnd(20) == 0) vt[8+rnd(3)] = 1'b1;
    rd  = (rnd(3) == 0) ? 0 : 1 + rnd(31);
    rs1 = (rnd(3) == 0) ? 0 : 1 + rnd(31);
    if (form == 0) begin
      o.name = "vsetvli";
      o.bits = {1'b0, vt, rs1[4:0], 3'b111, rd[4:0], `BV_OP_V};
    end else if (form == 1) begin
      o.name = "vsetivli";
      o.bits = {2'b11, vt[9:0], rs1[4:0], 3'b111, rd[4:0], `BV_OP_V};
    end else begin
      o.name = "vsetvl";
      o.bits = {7'b1000000, 5'd11, rs1[4:0], 3'b111, rd[4:0], `BV_OP_V};
      if (rnd(15) == 0) begin
        o.bits[31:25] = 7'b1000010;
        o.flags = F_RESERVED;
        o.name = "cfg-reserved";
      end
    end
    return o;
  endfunction

  // SPIKE VERDICTS
  // Mode 5 sends every row of the verdict table behind a vsetvli to its vtype and lets the unit
  // drain before the next row. The row's trap is Spike's, and the model must agree with it.
  typedef struct {
    string form;
    int sew;
    int lmul;
    int avl;
    bit [31:0] bits;
    int trap;
  } verdict_t;

  verdict_t verdicts[$];
  integer verdict_row[MAXI];  // table row of an instruction, -1 for its vsetvli
  integer verdict_next = 0;
  bit verdict_cfg_sent = 0;
  integer verdict_checked = 0;
  integer verdict_traps = 0;
  bit verdict_reset = 0;

  task automatic load_verdicts(string path);
    int handle, line_number, fields;
    string text;
    verdict_t v;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL tb_dispatch cannot open verdict table %s", path);
      $fatal(1, "no verdicts");
    end
    line_number = 0;
    while (!$feof(handle)) begin
      text = "";
      void'($fgets(text, handle));
      line_number++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      fields = $sscanf(text, "%s %d %d %d %h %d", v.form, v.sew, v.lmul, v.avl, v.bits, v.trap);
      if (fields != 6 || v.trap < 0 || v.trap > 1) begin
        $display("FAIL tb_dispatch %s line %0d unreadable: %s", path, line_number, text);
        $fatal(1, "bad verdict table");
      end
      verdicts.push_back(v);
    end
    $fclose(handle);
    if (verdicts.size() == 0) begin
      $display("FAIL tb_dispatch %s holds no rows", path);
      $fatal(1, "empty verdict table");
    end
  endtask

  // Describes a table row the way make_op and make_mem do, from its own fields.
  function automatic op_t verdict_op(verdict_t v);
    op_t o;
    bit [5:0] f6;
    bit [2:0] f3;
    bit [4:0] vs1, vs2;
    bit [2:0] nf;
    bit vm;
    o = '{name: "", default: 0};
    o.bits = v.bits;
    o.name = v.form;
    f6 = v.bits[31:26];
    vm = v.bits[25];
    vs2 = v.bits[24:20];
    vs1 = v.bits[19:15];
    f3 = v.bits[14:12];
    nf = v.bits[31:29];
    o.cls = `BV_CLS_INT;
    o.shape = `BV_SHAPE_ELEM;
    o.dst = DST_VEC;
    o.src1 = (f3 == 3'b000 || f3 == 3'b001 || f3 == 3'b010) ? SRC_VEC : SRC_NONE;
    o.src2 = SRC_VEC;
    o.vm_req = -1;
    o.body = BODY_SPLIT;
    o.mem_log = -9;
    o.scalar_kind = (f3 == 3'b011) ? 2 : (f3 == 3'b101) ? 1 : 0;
    if (f3 == 3'b101 || f3 == 3'b001) begin
      o.cls = `BV_CLS_FP;
      o.fp  = 1;
    end
    case (v.form)
      "vmvnr": begin
        o.nr = vs1 + 1;
        if (vs1 != 0 && vs1 != 1 && vs1 != 3 && vs1 != 7) o.flags = F_RESERVED;
        o.vm_req = 1;
      end
      "vadc": o.vm_req = 0;
      "vmadc": begin
        o.shape = `BV_SHAPE_MASKGEN;
        o.dst = DST_MASK;
        o.body = BODY_VL;
      end
      "vmerge", "vfmerge": begin
        if (vm) begin
          o.src2 = SRC_NONE;
          if (vs2 != 0) o.flags = F_RESERVED;
        end
        if (v.form == "vfmerge" && f3 != 3'b101) o.flags = F_RESERVED;
      end
      "vcompress": begin
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.src1 = SRC_ONE;
        o.vm_req = 1;
        o.vstart0 = 1;
        o.forbid_vs1 = 1;
        o.forbid_vs2 = 1;
        o.body = BODY_ALWAYS;
        o.flags = F_GROUP;
      end
      "vmand": begin
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_ONE;
        o.src1 = SRC_ONE;
        o.src2 = SRC_ONE;
        o.vm_req = 1;
        o.body = BODY_VL;
      end
      "vwxunary0", "vfmv.f.s": begin
        // vmv.x.s and vfmv.f.s, or vcpop.m and vfirst.m, which may be masked
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_NONE;
        o.src1 = SRC_NONE;
        o.src2 = SRC_ONE;
        o.body = BODY_ALWAYS;
        o.scalar_result = 1;
        o.fp_result = o.fp;
        if (vs1 == 0) o.vm_req = 1;
        else o.vstart0 = 1;
      end
      "vmv.s.x", "vfmv.s.f": begin
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_ONE;
        o.src2 = SRC_NONE;
        o.vm_req = 1;
        o.body = BODY_E0;
        if (vs2 != 0) o.flags = F_RESERVED;
      end
      "vlr", "vsr", "vlm", "vsm": begin
        o.store = v.bits[6:0] == OPCODE_STORE;
        o.load = !o.store;
        o.cls = o.store ? `BV_CLS_ST : `BV_CLS_LD;
        o.shape = `BV_SHAPE_MEM;
        o.dst = o.store ? DST_NONE : DST_MEM;
        o.src1 = SRC_NONE;
        o.src2 = SRC_NONE;
        o.body = BODY_ALWAYS;
        o.fp = 0;
        o.scalar_kind = 0;
        o.mem_eew = (f3 == 3'b101) ? 1 : (f3 == 3'b110) ? 2 : (f3 == 3'b111) ? 3 : 0;
        o.vm_req = 1;
        if (v.form == "vlr" || v.form == "vsr") begin
          o.mem_log = (nf == 7) ? 3 : (nf == 3) ? 2 : (nf == 1) ? 1 : 0;
          o.no_vtype = 1;
          if (nf != 0 && nf != 1 && nf != 3 && nf != 7) o.flags = F_RESERVED;
          if (o.store && o.mem_eew != 0) o.flags = F_RESERVED;
        end else o.mem_log = 0;
      end
      "vfwred", "vwred": begin
        o.cls = `BV_CLS_PERM;
        o.shape = `BV_SHAPE_WHOLE;
        o.dst = DST_RED;
        o.ext_log = -1;
        o.src1 = SRC_ONE;
        o.vstart0 = 1;
        o.body = BODY_VL;
      end
      "vfwiden", "vwiden": begin
        o.shape = `BV_SHAPE_WIDEN;
        o.dst   = DST_WIDE;
        if (v.form == "vwiden" && f6[3]) o.cls = `BV_CLS_MUL;
      end
      "vfwiden.w", "vwiden.w": begin
        o.shape = `BV_SHAPE_WIDEN_W;
        o.dst   = DST_WIDE;
        o.src2  = SRC_WIDE;
      end
      "vfwcvt": begin
        // integers to FP, the only widening conversions with an integer source, run at SEW 8
        o.shape = `BV_SHAPE_WIDEN;
        o.dst = DST_WIDE;
        o.src1 = SRC_NONE;
        o.fp = vs1[2:1] != 2'b01;
      end
      "vfncvt": begin
        // FP to integers read FP16 at SEW 8
        o.shape = `BV_SHAPE_NARROW;
        o.src1 = SRC_NONE;
        o.src2 = SRC_WIDE;
        o.fp = vs1[2:1] == 2'b01 || vs1[2:1] == 2'b10;
      end
      "vnarrow": begin
        o.shape = `BV_SHAPE_NARROW;
        o.src2  = SRC_WIDE;
        if (f3 == 3'b011) o.scalar_kind = 3;
      end
      "vext": begin
        o.ext_log = 4 - vs1[2:1];
        o.shape = `BV_SHAPE_EXT;
        o.src1 = SRC_NONE;
        o.src2 = SRC_EXT;
      end
      default: begin
        $display("FAIL tb_dispatch verdict form %s unknown", v.form);
        $fatal(1, "bad verdict table");
      end
    endcase
    return o;
  endfunction

  // LEGALITY AND SPLITTING REFERENCE
  function automatic void reference(int id);
    op_t o;
    int lm, sew, vl, vstart, vd, vs1, vs2, vm;
    int dlog, deew, s1log, s2log, s2eew, n, epr, k, lo, hi;
    string why;
    o = ins_op[id];
    lm = lmul_log(spec_lmul);
    sew = spec_sew;
    vl = spec_vl;
    vstart = ins_vstart[id];
    vd = o.bits[11:7];
    vs1 = o.bits[19:15];
    vs2 = o.bits[24:20];
    vm = o.bits[25];
    ins_vill[id] = spec_vill;
    ins_sew[id] = sew;
    ins_lmul[id] = spec_lmul;
    ins_vl[id] = vl;
    ins_uops[id] = 0;
    ins_kmask[id] = 0;
    why = "";

    if (o.cfg) begin
      if (o.flags & F_RESERVED) why = "reserved";
      else begin
        cfg_reference(id);
        cov_cfg[o.name] = cov_cfg.exists(o.name) ? cov_cfg[o.name] + 1 : 1;
      end
      ins_illegal[id] = (why != "");
      if (why != "") cov_illegal["cfg reserved"] = 1;
      return;
    end

    // effective widths and group sizes
    dlog = lm;
    deew = sew;
    if (o.dst == DST_WIDE) begin
      dlog = lm + 1;
      deew = sew + 1;
    end
    if (o.dst == DST_MASK || o.dst == DST_ONE || o.dst == DST_RED) dlog = 0;
    if (o.dst == DST_RED && o.ext_log == -1) deew = sew + 1;
    if (o.load || o.store) begin
      deew = o.mem_eew;
      dlog = (o.mem_log != -9) ? o.mem_log : o.mem_eew - sew + lm;
      if (o.indexed) begin
        deew = sew;
        dlog = lm;
      end
    end
    if (o.nr != 0) dlog = (o.nr == 8) ? 3 : (o.nr == 4) ? 2 : (o.nr == 2) ? 1 : 0;
    s1log = (o.src1 == SRC_ONE) ? 0 : lm;
    s2log = lm;
    s2eew = sew;
    if (o.src2 == SRC_ONE) s2log = 0;
    if (o.src2 == SRC_WIDE) begin
      s2log = lm + 1;
      s2eew = sew + 1;
    end
    if (o.src2 == SRC_EXT) begin
      s2log = lm - o.ext_log;
      s2eew = sew - o.ext_log;
    end
    if (o.nr != 0) s2log = dlog;

    if (o.flags & F_RESERVED) why = "reserved encoding";
    else if ((o.flags & F_UNBUILT) != 0) why = {"not built ", o.name};
    else if (!o.no_vtype && spec_vill) why = "vill";
    else if (o.vm_req == 1 && vm == 0) why = "vm must be 1";
    else if (o.vm_req == 0 && vm == 1) why = "vm must be 0";
    else if (o.fp && sew == 0) why = "fp sew 8";
    else if (dlog > 3 || dlog < -3 || deew > 3) why = "dest emul or eew";
    else if ((o.src2 == SRC_WIDE || o.src2 == SRC_EXT) && (s2log > 3 || s2log < -3 || s2eew < 0 || s2eew > 3))
      why = "source emul or eew";
    // Spike widens the rule of the specification to every instruction but loads and stores.
    else if ((o.vstart0 || (!o.load && !o.store)) && vstart != 0) why = "vstart";
    else if (o.dst != DST_NONE && dlog > 0 && (vd % (1 << dlog)) != 0) why = "misaligned vd";
    else if (o.store && dlog > 0 && (vd % (1 << dlog)) != 0) why = "misaligned vs3";
    else if (o.src1 == SRC_VEC && s1log > 0 && (vs1 % (1 << s1log)) != 0) why = "misaligned vs1";
    else if (o.src2 != SRC_NONE && o.src2 != SRC_ONE && s2log > 0 && (vs2 % (1 << s2log)) != 0)
      why = "misaligned vs2";
    else if (vm == 0 && vd == 0 && (o.dst == DST_VEC || o.dst == DST_WIDE || o.dst == DST_MEM ||
                                    (o.dst == DST_ONE && o.name != "vmand")))
      why = "masked vd v0";
    else if (o.forbid_vs2 && groups_meet(vd, regs_of(dlog), vs2, regs_of(s2log)))
      why = "vd overlaps vs2";
    else if (o.forbid_vs1 && groups_meet(vd, regs_of(dlog), vs1, regs_of(s1log)))
      why = "vd overlaps vs1";
    else if (overlap_bad(o, vd, dlog, vs1, s1log, vs2, s2log)) why = "overlap";
    else if (o.indexed && (o.mem_eew - sew + lm > 3 || o.mem_eew - sew + lm < -3))
      why = "index emul";
    else if (o.indexed && o.mem_eew - sew + lm > 0 && vs2 % (1 << (o.mem_eew - sew + lm)) != 0)
      why = "misaligned index";
    else if (o.mem_log == -9 && (o.load || o.store) &&
             (mem_fields(o) * regs_of(dlog) > 8 || vd + mem_fields(o) * regs_of(dlog) > 32))
      why = "segment registers";
    else if (o.indexed && o.load && index_overlap_bad(o, sew, lm)) why = "index overlap";

    ins_illegal[id] = (why != "");
    ins_why[id] = why;
    if (why != "") begin
      cov_illegal[why] = cov_illegal.exists(why) ? cov_illegal[why] + 1 : 1;
      return;
    end

    // micro-ops
    if (o.nr != 0) begin
      vl   = o.nr * (128 >> sew);
      deew = sew;
    end
    if (o.load || o.store || o.body == BODY_ALWAYS) begin
      ins_kmask[id] = 8'd1;
    end else if (o.body == BODY_VL || o.dst == DST_MASK) begin
      ins_kmask[id] = (vstart < vl) ? 8'd1 : 8'd0;
    end else if (o.body == BODY_E0) begin
      ins_kmask[id] = (vstart == 0 && vl > 0) ? 8'd1 : 8'd0;
    end else begin
      n   = regs_of(dlog);
      epr = 128 >> deew;
      for (k = 0; k < n; k++) begin
        lo = k * epr;
        hi = lo + epr;
        if (lo < vl && hi > vstart && vstart < vl) ins_kmask[id][k] = 1'b1;
      end
      cov_split[$sformatf(
          "%s lmul %0d sew %0d",
          (o.shape == `BV_SHAPE_ELEM) ? "elem" :
                (o.shape == `BV_SHAPE_WIDEN) ? "widen" : (o.shape == `BV_SHAPE_WIDEN_W) ? "widen_w" :
                (o.shape == `BV_SHAPE_NARROW) ? "narrow" : "ext",
          lm,
          sew
      )] = 1;
    end
    ins_uops[id] = $countones(ins_kmask[id]);
    if (ins_uops[id] == 0) cov_empty_body++;
  endfunction

  function automatic int mem_fields(op_t o);
    return (o.mem_log == -9) ? o.bits[31:29] + 1 : 1;
  endfunction

  // RVV overlap rules between the data and index groups of an indexed load
  function automatic bit index_overlap_bad(op_t o, int sew, int lm);
    int vd, vs2, ilog, dn, n2;
    vd = o.bits[11:7];
    vs2 = o.bits[24:20];
    ilog = o.mem_eew - sew + lm;
    dn = mem_fields(o) * regs_of(lm);
    n2 = regs_of(ilog);
    if (!groups_meet(vd, dn, vs2, n2)) return 0;
    if (mem_fields(o) > 1) return 1;
    if (o.mem_eew > sew) return vd != vs2;
    if (o.mem_eew < sew) return !(ilog >= 0 && vs2 + n2 == vd + dn && vs2 > vd);
    return 0;
  endfunction

  function automatic bit overlap_bad(op_t o, int vd, int dlog, int vs1, int s1log, int vs2,
                                     int s2log);
    int dn, n1, n2;
    bit bad;
    dn  = regs_of(dlog);
    n1  = regs_of(s1log);
    n2  = regs_of(s2log);
    bad = 0;
    if (o.dst == DST_WIDE) begin
      // a narrower source may only sit in the top half, and only with EMUL >= 1
      if (o.src1 == SRC_VEC && groups_meet(
              vd, dn, vs1, n1
          ) && !(s1log >= 0 && vs1 + n1 == vd + dn && vs1 > vd))
        bad = 1;
      if (o.src2 == SRC_VEC && groups_meet(
              vd, dn, vs2, n2
          ) && !(s2log >= 0 && vs2 + n2 == vd + dn && vs2 > vd))
        bad = 1;
    end
    if (o.src2 == SRC_EXT && groups_meet(
            vd, dn, vs2, n2
        ) && !(s2log >= 0 && vs2 + n2 == vd + dn && vs2 > vd))
      bad = 1;
    if (o.dst == DST_VEC && o.src2 == SRC_WIDE && groups_meet(vd, dn, vs2, n2) && vd != vs2)
      bad = 1;
    if (o.dst == DST_MASK) begin
      if (o.src1 == SRC_VEC && groups_meet(vd, 1, vs1, n1) && vd != vs1) bad = 1;
      if (o.src2 == SRC_VEC && groups_meet(vd, 1, vs2, n2) && vd != vs2) bad = 1;
    end
    return bad;
  endfunction

  function automatic int nth_bit(bit [7:0] mask, int n);
    int j;
    for (j = 0; j < 8; j++) begin
      if (mask[j]) begin
        if (n == 0) return j;
        n--;
      end
    end
    return -1;
  endfunction

  function automatic bit groups_meet(int a, int na, int b, int nb);
    return (a < b + nb) && (b < a + na);
  endfunction

  function automatic void cfg_reference(int id);
    op_t o;
    reg [63:0] vt;
    int sew, lm, vlmax, rd, rs1, vill;
    reg [63:0] avl;
    o   = ins_op[id];
    rd  = o.bits[11:7];
    rs1 = o.bits[19:15];
    if (o.bits[31] == 1'b0) vt = {53'd0, o.bits[30:20]};
    else if (o.bits[31:30] == 2'b11) vt = {54'd0, o.bits[29:20]};
    else vt = ins_rs2[id];
    sew = vt[5:3];
    lm = lmul_log(vt[2:0]);
    vill = (vt[63:8] != 0) || (vt[2:0] == 3'b100) || (sew > 3) ||
           (lm < 0 && (8 << sew) > (64 >> -lm));
    vlmax = vill ? 0 : ((128 >> sew) << 3) >> (3 - lm);
    if (vill) ins_new_vl[id] = 0;
    else if (o.bits[31:30] == 2'b11) ins_new_vl[id] = (rs1 > vlmax) ? vlmax : rs1;
    else if (rs1 != 0) begin
      avl = ins_rs1[id];
      ins_new_vl[id] = (avl > vlmax) ? vlmax : avl;
    end else if (rd != 0) ins_new_vl[id] = vlmax;
    else ins_new_vl[id] = (spec_vl > vlmax) ? vlmax : spec_vl;
    ins_new_vill[id]  = vill;
    ins_new_vtype[id] = vill ? 0 : vt[7:0];
    if (vill) cov_cfg["vill"] = 1;
    if (!vill && rs1 != 0 && o.bits[31:30] != 2'b11 && ins_rs1[id] > vlmax)
      cov_cfg["avl above vlmax"] = 1;
    if (rs1 == 0 && o.bits[31:30] != 2'b11) cov_cfg[(rd==0)?"rs1 x0 rd x0" : "rs1 x0 rd set"] = 1;
  endfunction

  // EXPECTED MICRO-OP LISTS
  // Register k of a group is the architectural register base + k.
  task automatic check_uop(int id, int k);
    op_t o;
    reg [`BV_UOP_W-1:0] u;
    int lm, sew, vd, vs1, vs2, dlog, n, j, areg, p, expect_p, count2, first2;
    int s1log, s2log;
    int want_pd[8];
    int got;
    o   = ins_op[id];
    u   = m_uop;
    lm  = lmul_log(ins_lmul[id]);
    sew = ins_sew[id];
    vd  = o.bits[11:7];
    vs1 = o.bits[19:15];
    vs2 = o.bits[24:20];
    if (u[`BV_UOP_INSN] !== o.bits)
      fail($sformatf("uop insn %h expected %h", u[`BV_UOP_INSN], o.bits));
    if (u[`BV_UOP_ROB] !== ins_rob[id][4:0])
      fail($sformatf("uop rob %0d expected %0d", u[`BV_UOP_ROB], ins_rob[id]));
    if (u[`BV_UOP_IDX] !== k[2:0])
      fail($sformatf("%s uop index %0d expected %0d", o.name, u[`BV_UOP_IDX], k));
    if (u[`BV_UOP_CLS] !== o.cls[2:0])
      fail($sformatf("%s class %0d expected %0d", o.name, u[`BV_UOP_CLS], o.cls));
    if (u[`BV_UOP_SHAPE] !== o.shape[2:0])
      fail($sformatf("%s shape %0d expected %0d", o.name, u[`BV_UOP_SHAPE], o.shape));
    if (u[`BV_UOP_SEW] !== sew[2:0]) fail("uop sew");
    if (u[`BV_UOP_VSTART] !== ins_vstart[id][10:0]) fail("uop vstart");
    if (u[`BV_UOP_FRM] !== 3'd5 || u[`BV_UOP_VXRM] !== 2'd2 || u[`BV_UOP_PRIV] !== 2'd1 ||
        u[`BV_UOP_SUM] !== 1'b1 || u[`BV_UOP_MXR] !== 1'b0)
      fail("uop side fields");
    if (u[`BV_UOP_RS2] !== ins_rs2[id]) fail("uop rs2");
    case (o.scalar_kind)
      0:
      if ((o.bits[14:12] == 3'b100 || o.bits[14:12] == 3'b110) && u[`BV_UOP_SCALAR] !== ins_rs1[id])
        fail("uop scalar rs1");
      1: if (u[`BV_UOP_SCALAR] !== ins_frs1[id]) fail("uop scalar frs1");
      2: if (u[`BV_UOP_SCALAR] !== {{59{vs1[4]}}, vs1[4:0]}) fail("uop scalar simm");
      3: if (u[`BV_UOP_SCALAR] !== {59'd0, vs1[4:0]}) fail("uop scalar uimm");
      default: ;
    endcase
    if ((o.load || o.store) && u[`BV_UOP_SCALAR] !== ins_rs1[id]) fail("memory base");

    // expected widths
    dlog = lm;
    if (o.dst == DST_WIDE) dlog = lm + 1;
    if (o.load || o.store) dlog = (o.mem_log != -9) ? o.mem_log : o.mem_eew - sew + lm;
    if (o.indexed) dlog = lm;
    if (o.nr != 0) dlog = (o.nr == 8) ? 3 : (o.nr == 4) ? 2 : (o.nr == 2) ? 1 : 0;
    if (o.load || o.store) begin
      if (u[`BV_UOP_EEW] !== (o.indexed ? sew[2:0] : o.mem_eew[2:0])) fail("memory eew");
      if (u[`BV_UOP_LMUL] !== dlog[2:0]) fail("memory emul");
      if (u[`BV_UOP_NF] !== o.bits[31:29]) fail("memory nf");
    end
    if (o.dst == DST_WIDE && u[`BV_UOP_EEW] !== sew[2:0] + 3'd1) fail("widening eew");
    begin
      int want_vl;
      want_vl = ins_vl[id];
      if (o.nr != 0) want_vl = o.nr * (128 >> sew);
      if (u[`BV_UOP_VL] !== want_vl[10:0])
        fail($sformatf("%s uop vl %0d expected %0d", o.name, u[`BV_UOP_VL], want_vl));
    end

    // destination
    for (j = 0; j < 8; j++) want_pd[j] = -1;
    n = 0;
    if (o.load || (o.flags & F_GROUP) != 0) begin
      n = o.load ? mem_fields(o) * regs_of(dlog) : regs_of(dlog);
      for (j = 0; j < n; j++) want_pd[j] = vd + j;
      if (!o.load && n > 1) cov_group[o.name] = cov_group.exists(o.name) ? cov_group[o.name] + 1 : 1;
    end else if (o.dst != DST_NONE) begin
      n = 1;
      want_pd[0] = (o.shape == `BV_SHAPE_MASKGEN || o.dst == DST_ONE || o.dst == DST_RED) ? vd : vd + k;
    end
    if (u[`BV_UOP_NREG] !== ((o.store) ? mem_fields(o) * regs_of(dlog) : n))
      fail($sformatf("%s nreg %0d", o.name, u[`BV_UOP_NREG]));
    for (j = 0; j < 8; j++) begin
      p = u[`BV_UOP_PD] >> (6 * j) & 6'h3f;
      if (want_pd[j] >= 0) begin
        areg = want_pd[j];
        if (!tb_sbclr[p]) fail($sformatf("%s destination p%0d had no sbclr", o.name, p));
        tb_sbclr[p] = 0;
        expect_p = tb_map[areg];
        if ((u[`BV_UOP_POLD] >> (6 * j) & 6'h3f) != expect_p)
          fail($sformatf(
               "%s old of v%0d is p%0d expected p%0d",
               o.name,
               areg,
               u[`BV_UOP_POLD] >> (6 * j) & 6'h3f,
               expect_p
               ));
        if (((u[`BV_UOP_ZOLD] >> j) & 1'b1) != !tb_written[expect_p]) fail("zold tag");
        ins_reads[id][expect_p] = 1'b1;
        ins_areg[id][ins_nalloc[id]] = areg;
        ins_newp[id][ins_nalloc[id]] = p;
        ins_oldp[id][ins_nalloc[id]] = expect_p;
        ins_nalloc[id]++;
      end
    end

    // sources
    s1log = (o.src1 == SRC_ONE) ? 0 : lm;
    s2log = lm;
    if (o.src2 == SRC_ONE) s2log = 0;
    if (o.src2 == SRC_WIDE) s2log = lm + 1;
    if (o.src2 == SRC_EXT) s2log = lm - o.ext_log;
    if (o.nr != 0) s2log = dlog;
    if (o.src1 != SRC_NONE) begin
      if (o.shape == `BV_SHAPE_MASKGEN)
        check_list(u[`BV_UOP_P1], u[`BV_UOP_Z1], vs1, regs_of(s1log), "p1", id);
      else if (o.shape == `BV_SHAPE_WIDEN || o.shape == `BV_SHAPE_WIDEN_W)
        check_list(u[`BV_UOP_P1], u[`BV_UOP_Z1], vs1 + k / 2, 1, "p1", id);
      else if (o.shape == `BV_SHAPE_WHOLE)
        check_list(u[`BV_UOP_P1], u[`BV_UOP_Z1], vs1, regs_of(s1log), "p1", id);
      else check_list(u[`BV_UOP_P1], u[`BV_UOP_Z1], vs1 + k, 1, "p1", id);
    end else if (u[`BV_UOP_P1] != 0) fail("p1 not empty");
    if (o.src2 != SRC_NONE) begin
      count2 = 1;
      first2 = vs2 + k;
      if (o.shape == `BV_SHAPE_MASKGEN || o.shape == `BV_SHAPE_WHOLE) begin
        first2 = vs2;
        count2 = regs_of(s2log);
      end else if (o.shape == `BV_SHAPE_WIDEN) first2 = vs2 + k / 2;
      else if (o.shape == `BV_SHAPE_NARROW) begin
        first2 = vs2 + 2 * k;
        count2 = (s2log > 0) ? 2 : 1;
      end else if (o.shape == `BV_SHAPE_EXT) first2 = vs2 + (k >> o.ext_log);
      check_list(u[`BV_UOP_P2], u[`BV_UOP_Z2], first2, count2, "p2", id);
    end else if (o.indexed) begin
      count2 = regs_of(o.mem_eew - sew + lm);
      check_list(u[`BV_UOP_P2], u[`BV_UOP_Z2], vs2, count2, "p2", id);
      if (u[`BV_UOP_NIDX] !== count2[3:0]) fail($sformatf("%s nidx %0d", o.name, u[`BV_UOP_NIDX]));
    end else if (u[`BV_UOP_P2] != 0) fail("p2 not empty");
    if (o.store)
      check_list(u[`BV_UOP_P3], u[`BV_UOP_Z3], vd, mem_fields(o) * regs_of(dlog), "p3", id);
    if (u[`BV_UOP_PM] != tb_map[0]) fail("mask register");
    if (!o.bits[25]) ins_reads[id][tb_map[0]] = 1'b1;
    if (u[`BV_UOP_ZM] != !tb_written[tb_map[0]]) fail("mask zero tag");

    // rename after the sources were read
    for (j = ins_nalloc[id] - n; j < ins_nalloc[id]; j++) begin
      tb_map[ins_areg[id][j]] = ins_newp[id][j];
      tb_written[ins_newp[id][j]] = 1;
      tb_writer[ins_newp[id][j]] = id;
    end
  endtask

  task automatic check_list(reg [47:0] plist, reg [7:0] zlist, int first, int count, string name,
                            int id);
    int j, p, want;
    for (j = 0; j < 8; j++) begin
      p = plist >> (6 * j) & 6'h3f;
      if (j < count) begin
        want = tb_map[(first+j)%32];
        ins_reads[id][want] = 1'b1;
        if (p != want)
          fail($sformatf("%s entry %0d is p%0d expected p%0d (v%0d)", name, j, p, want, first + j));
        if (zlist[j] != !tb_written[want]) fail($sformatf("%s zero tag of p%0d", name, want));
      end else if (p != 0 || zlist[j] != 0) begin
        fail($sformatf("%s entry %0d should be empty", name, j));
      end
    end
  endtask

  // PHYSICAL REGISTER MODEL
  function automatic bit preg_in_use(int p);
    int a, i, j;
    for (a = 0; a < 32; a++) if (tb_map[a] == p || tb_commit[a] == p) return 1;
    if (tb_awaiting[p]) return 1;
    for (i = oldest_live; i < n_ins; i++) begin
      if (ins_state[i] == 4) continue;
      for (j = 0; j < ins_nalloc[i]; j++) if (ins_newp[i][j] == p && ins_state[i] < 2) return 1;
    end
    return 0;
  endfunction

  function automatic bit ins_rdone(int i);
    return ins_rdones[i] == ins_uops[i] && ins_seen[i] == ins_uops[i];
  endfunction

  function automatic bit ins_done(int i);
    return ins_dones[i] == ins_uops[i] && ins_seen[i] == ins_uops[i];
  endfunction

  // Releases old registers whose conditions hold in the reference; the design may be later, never
  // earlier. A register waits for every live instruction that reads it to be reads-done and for
  // its writer to be done.
  task automatic model_release();
    int p, i;
    bit ok;
    for (p = 0; p < 64; p++) begin
      if (!tb_awaiting[p]) continue;
      ok = 1;
      for (i = oldest_live; i < n_ins && ok; i++)
      if (ins_state[i] != 4 && ins_reads[i][p] && !ins_rdone(i)) ok = 0;
      if (tb_writer[p] >= 0 && !ins_done(tb_writer[p])) ok = 0;
      if (ok) tb_awaiting[p] = 0;
    end
  endtask

  // FAKE UNITS
  typedef struct {
    int due;
    int id;
    int port;    // 0..2 lane classes, 3 load, 4 store, 5 permute
    int fflags;
    int vxsat;
  } event_t;

  event_t rdone_q [$];
  event_t done_q  [$];
  event_t status_q[$];
  event_t result_q[$];

  function automatic int class_port(int cls);
    case (cls)
      `BV_CLS_LD: return 3;
      `BV_CLS_ST: return 4;
      `BV_CLS_PERM: return 5;
      `BV_CLS_MUL: return 1;
      `BV_CLS_FP: return 2;
      default: return 0;
    endcase
  endfunction

  function automatic int delay(int id);
    if (mode >= 3) return 2;
    if (ins_long[id]) return 150 + rnd(150);
    return (rnd(8) == 0) ? 5 + rnd(40) : 1 + rnd(4);
  endfunction

  task automatic schedule_uop(int id);
    event_t ev;
    int d;
    ev.id = id;
    ev.port = class_port(ins_op[id].cls);
    ev.fflags = (ev.port == 0 || ev.port == 3 || ev.port == 4) ? 0 : rnd(32);
    ev.vxsat = (ev.port == 0 || ev.port == 5) ? (rnd(4) == 0) : 0;
    d = delay(id);
    ev.due = cycle + d;
    rdone_q.push_back(ev);
    if (!ins_op[id].store) begin
      ev.due = cycle + d + delay(id);
      done_q.push_back(ev);
    end
    if (ins_op[id].load || ins_op[id].store) begin
      ev.due = cycle + 1 + rnd(6);
      status_q.push_back(ev);
    end
    if (ins_op[id].scalar_result) begin
      ev.due = cycle + 2 + rnd(6);
      result_q.push_back(ev);
    end
  endtask

  function automatic void drop_killed(ref event_t q[$]);
    event_t keep[$];
    foreach (q[i]) if (ins_state[q[i].id] != 4) keep.push_back(q[i]);
    q = keep;
  endfunction

  // CORE MODEL STATE
  integer pending_id = -1;  // instruction on s_insn
  integer kill_at = -1;
  integer kill_cycle = -1;
  integer stop_send = 0;
  integer hold_retire = 0;
  integer expect_kill_check = 0;
  reg [31:0] expect_kill_mask;
  reg [31:0] must_kill_mask;
  reg [31:0] last_kill_mask = 0;
  integer cov_uop_after_kill = 0;
  integer expect_retire_rob;
  integer expect_retire = 0;
  integer sent_limit;
  integer long_phase = 0;
  integer wide_phase = 0;
  integer rate_cycles = 0;  // cycles of the rate window
  integer rate_accepts = 0;  // instructions accepted in it
  integer uop_stall = 0;
  integer dones_seen = 0;
  integer results_seen = 0;
  integer ready_wait = -1;

  task automatic model_reset();
    int a;
    spec_vill = 1;
    spec_sew = 0;
    spec_lmul = 0;
    spec_vl = 0;
    spec_vtype = 0;
    com_vill = 1;
    com_sew = 0;
    com_lmul = 0;
    com_vl = 0;
    com_vtype = 0;
    for (a = 0; a < 32; a++) begin
      tb_map[a] = a;
      tb_commit[a] = a;
    end
    for (a = 0; a < 64; a++) begin
      tb_written[a] = 0;
      tb_awaiting[a] = 0;
      tb_writer[a] = -1;
      tb_sbclr[a] = 0;
    end
    for (a = oldest_live; a < n_ins; a++) ins_state[a] = 4;
    oldest_live = n_ins;
    next_report = n_ins;
    next_retire = n_ins;
    next_rob = 0;
    last_retired_rob = 31;
    s_pm_result_valid = 0;
    rdone_q.delete();
    done_q.delete();
    status_q.delete();
    result_q.delete();
    pending_id = -1;
    kill_at = -1;
    stop_send = 0;
    expect_kill_check = 0;
    expect_retire = 0;
    ready_wait = -1;
    kill_cycle = -1;
  endtask

  // Creates the next instruction of the stream.
  task automatic new_instruction();
    int id, pick;
    op_t o;
    id   = n_ins;
    pick = rnd(100);
    if (mode == 1 && long_phase) begin
      o = make_op(0, 0);
    end else if (mode == 3) begin
      // unmasked vadd.vv at e64, m1 behind one vsetvli, one micro-op each
      if (!spec_vill && spec_lmul == 0 && spec_sew == 3) begin
        o = make_op(0, 0);
        o.bits[25] = 1'b1;
      end else begin
        o = make_cfg();
        o.name = "vsetvli";
        o.flags = 0;
        o.bits = {1'b0, 11'b00000011000, 5'd0, 3'b111, 5'd1, `BV_OP_V};
      end
    end else if (mode == 4) begin
      // every third instruction a vsetvli that flips between e32 and e64 at m1, the rest vadd.vv
      if (id % 3 == 0) begin
        o = make_cfg();
        o.name = "vsetvli";
        o.flags = 0;
        o.bits = {1'b0, 5'd0, (id % 2 == 0) ? 3'b011 : 3'b010, 3'b000, 5'd0, 3'b111, 5'd1, `BV_OP_V};
      end else begin
        o = make_op(0, 0);
        o.bits[25] = 1'b1;
      end
    end else if (mode == 5) begin
      if (!verdict_cfg_sent) begin
        o = '{name: "vsetvli", default: 0};
        o.cfg = 1;
        o.mem_log = -9;
        o.bits = {
          1'b0,
          3'b000,
          2'b11,
          3'(verdicts[verdict_next].sew),
          3'(verdicts[verdict_next].lmul),
          5'd1,
          3'b111,
          5'd0,
          `BV_OP_V
        };
      end else begin
        o = verdict_op(verdicts[verdict_next]);
      end
    end else if (wide_phase) begin
      // vsetvli x1, x0, e8, m8 then vadd.vv v8, v16, v24 style traffic that drains the free list
      if (!spec_vill && spec_lmul == 3 && spec_sew == 0) begin
        o = make_op(0, 0);
        o.bits[11:7] = 8 * rnd(4);
        o.bits[19:15] = 8 * rnd(4);
        o.bits[24:20] = 8 * rnd(4);
        o.bits[25] = 1'b1;
      end else begin
        o = make_cfg();
        o.name = "vsetvli";
        o.flags = 0;
        o.bits = {1'b0, 11'b00000000011, 5'd0, 3'b111, 5'd1, `BV_OP_V};
      end
    end else if (pick < 12) begin
      o = make_cfg();
    end else if (pick < 22) begin
      o = make_mem(rnd(2));
    end else if (pick < 32) begin
      o = make_op(29 + rnd(15), rnd(3));
    end else begin
      o = make_op(rnd(29), rnd(3));
    end
    ins_op[id] = o;
    ins_rs1[id] = (rnd(6) == 0) ? {$urandom, $urandom} : rnd(1200);
    verdict_row[id] = -1;
    if (mode == 5) begin
      if (verdict_cfg_sent) begin
        verdict_row[id] = verdict_next;
        verdict_next++;
      end else begin
        ins_rs1[id] = verdicts[verdict_next].avl;
      end
      verdict_cfg_sent = !verdict_cfg_sent;
    end
    ins_rs2[id] = (rnd(25) == 0) ?
        {$urandom, $urandom} : {56'd0, 1'b0, 1'b0, rnd(25) == 0 ? 3'd4 + 3'(rnd(4)) : 3'(rnd(4)),
                                (rnd(8) == 0) ? 3'd4 : 3'(rnd(4))};
    ins_frs1[id] = {$urandom, $urandom};
    ins_vstart[id] = (rnd(8) == 0 && !wide_phase && mode < 3) ? rnd(300) : 0;
    ins_tag[id] = next_tag;
    next_tag = (next_tag + 1) % 256;
    ins_state[id] = 0;
    ins_seen[id] = 0;
    ins_rdones[id] = 0;
    ins_dones[id] = 0;
    ins_fflags[id] = 0;
    ins_vxsat[id] = 0;
    ins_nalloc[id] = 0;
    ins_reads[id] = 0;
    ins_status_known[id] = 0;
    ins_trap[id] = 0;
    ins_result_due[id] = 0;
    ins_long[id] = long_phase;
    ins_rob[id] = -1;
    n_ins = n_ins + 1;
    pending_id = id;
  endtask

  // Applies an accepted instruction to the speculative state.
  task automatic accept(int id);
    reference(id);
    if (verdict_row[id] >= 0 && ins_illegal[id] != verdicts[verdict_row[id]].trap) begin
      fail($sformatf(
           "%s %h at sew %0d lmul %0d: the model %s it, Spike %s",
           ins_op[id].name,
           ins_op[id].bits,
           spec_sew,
           spec_lmul,
           ins_illegal[id] ? "traps" : "accepts",
           verdicts[verdict_row[id]].trap ? "traps" : "accepts"
           ));
      ins_illegal[id] = verdicts[verdict_row[id]].trap;
      ins_why[id] = "Spike";
      if (ins_illegal[id]) begin
        ins_uops[id]  = 0;
        ins_kmask[id] = 0;
      end
    end
    ins_rob[id] = next_rob;
    next_rob = (next_rob + 1) % 32;
    if (ins_op[id].cfg && !ins_illegal[id]) begin
      spec_vill = ins_new_vill[id];
      spec_sew = ins_new_vill[id] ? 0 : ins_new_vtype[id][5:3];
      spec_lmul = ins_new_vill[id] ? 0 : ins_new_vtype[id][2:0];
      spec_vtype = ins_new_vtype[id];
      spec_vl = ins_new_vl[id];
      ins_result_due[id] = 1;
    end
    if (ins_illegal[id]) begin
      ins_trap[id] = 1;
      ins_cause[id] = 2;
      ins_tval[id] = {32'd0, ins_op[id].bits};
      ins_tvstart[id] = ins_vstart[id];
      ins_status_known[id] = 1;
    end else if (!(ins_op[id].load || ins_op[id].store)) begin
      ins_status_known[id] = 1;
      ins_tvstart[id] = 0;
    end
    if (ins_op[id].scalar_result && !ins_illegal[id]) ins_result_due[id] = 1;
  endtask

  // SAMPLING AND CHECKING
  task automatic sample ();
    int id, k, j, p, a;
    bit [31:0] mask;
    // done reports in program order
    if (m_done_valid) begin
      id = oldest_live;
      while (id < n_ins && ins_state[id] == 4) id++;
      if (id >= n_ins || ins_state[id] != 2) fail("done report with nothing retired");
      else begin
        if (m_done_tag !== ins_tag[id][7:0])
          fail($sformatf("done tag %0d expected %0d", m_done_tag, ins_tag[id]));
        if (!ins_done(id))
          fail($sformatf(
               "done report for %s before it was done (%0d of %0d done, %0d seen)",
               ins_op[id].name,
               ins_dones[id],
               ins_uops[id],
               ins_seen[id]
               ));
        if (m_done_fflags !== ins_fflags[id][4:0] || m_done_vxsat !== ins_vxsat[id][0])
          fail($sformatf(
               "done flags %h/%b expected %h/%b",
               m_done_fflags,
               m_done_vxsat,
               ins_fflags[id],
               ins_vxsat[id]
               ));
        for (j = 0; j < ins_nalloc[id]; j++) begin
          if (tb_awaiting[ins_oldp[id][j]] && tb_replacer[ins_oldp[id][j]] == id) begin
            p = ins_oldp[id][j];
            fail($sformatf(
                 "%0d %s released before its old p%0d (writer %0d done %0d, replacer %0d)",
                 id,
                 ins_op[id].name,
                 p,
                 tb_writer[p],
                 (tb_writer[p] >= 0) ? ins_done(
                     tb_writer[p]
                 ) : 1,
                 tb_replacer[p]
                 ));
          end
        end
        ins_state[id] = 3;
        dones_seen++;
      end
      while (oldest_live < n_ins && ins_state[oldest_live] >= 3) oldest_live++;
    end

    // scalar results
    if (m_result_valid) begin
      id = -1;
      for (k = n_ins - 1; k >= 0 && k >= n_ins - 300; k--) begin
        if (ins_tag[k] == m_result_tag && ins_result_due[k] == 1) begin
          id = k;
          break;
        end
      end
      if (id < 0) fail($sformatf("unexpected result for tag %0d", m_result_tag));
      else begin
        if (ins_op[id].cfg) begin
          if (!m_result_vcfg || m_result_vl !== ins_new_vl[id][10:0] || m_result_data !== ins_new_vl[id] ||
              m_result_vtype !== (ins_new_vill[id] ? 64'h8000000000000000 : ins_new_vtype[id]))
            fail($sformatf(
                 "%s result vl %0d vtype %h expected %0d %h",
                 ins_op[id].name,
                 m_result_vl,
                 m_result_vtype,
                 ins_new_vl[id],
                 ins_new_vill[id] ? 64'h8000000000000000 : ins_new_vtype[id]
                 ));
        end else begin
          if (m_result_vcfg || m_result_data !== ins_result_data[id] || m_result_fp !== ins_op[id].fp_result[0])
            fail("permute result");
        end
        ins_result_due[id] = 2;
        results_seen++;
      end
    end

    // kill and retire broadcasts
    if (m_kill) begin
      if (!expect_kill_check) fail("kill broadcast without a kill");
      if ((m_kill_mask & ~expect_kill_mask) != 0 || (must_kill_mask & ~m_kill_mask) != 0)
        fail($sformatf(
             "kill mask %h allowed %h required %h", m_kill_mask, expect_kill_mask, must_kill_mask));
      expect_kill_check = 0;
    end else if (expect_kill_check) fail("kill broadcast missing");
    if (m_retire_valid !== expect_retire[0] || (expect_retire && m_retire_rob !== expect_retire_rob[4:0]))
      fail("retire broadcast");
    expect_retire = 0;

    // scoreboard clears
    if (m_sbclr_valid) begin
      if (preg_in_use(m_sbclr_preg))
        fail($sformatf("p%0d allocated while still in use", m_sbclr_preg));
      if (tb_sbclr[m_sbclr_preg]) fail("p allocated twice");
      tb_sbclr[m_sbclr_preg] = 1;
    end

    // micro-ops
    // A micro-op of a killed instruction can still leave until the kill is applied.
    if (m_uop_valid && m_uop_ready && kill_cycle >= 0 && cycle - kill_cycle >= 1 &&
        cycle - kill_cycle <= `BV_KILL_APPLY_CYCLES && last_kill_mask[m_uop[`BV_UOP_ROB]]) begin
      cov_uop_after_kill++;
    end else if (m_uop_valid && m_uop_ready) begin
      id = oldest_live;
      while (id < n_ins && (ins_state[id] == 4 || ins_seen[id] == ins_uops[id] || ins_rob[id] < 0))
      id++;
      if (id >= n_ins || ins_rob[id] < 0) fail("micro-op for no instruction");
      else begin
        check_uop(id, nth_bit(ins_kmask[id], ins_seen[id]));
        ins_seen[id]++;
        cov_uops++;
        schedule_uop(id);
        if (ins_op[id].scalar_result) ins_result_data[id] = {$urandom, $urandom};
      end
    end

    // status
    if (m_status_valid && m_status_ready) begin
      id = next_report;
      while (id < n_ins && ins_state[id] == 4) id++;
      if (id >= n_ins) fail("status with nothing sent");
      else begin
        if (m_status_tag !== ins_tag[id][7:0])
          fail($sformatf(
               "status tag %0d expected %0d (%s)", m_status_tag, ins_tag[id], ins_op[id].name));
        else if (!ins_status_known[id]) fail("status before the unit reported");
        else if (m_status_trap !== ins_trap[id][0] ||
                 (ins_trap[id] && (m_status_cause !== ins_cause[id][4:0] || m_status_tval !== ins_tval[id] ||
                                   m_status_vstart !== ins_tvstart[id][10:0])) ||
                 (!ins_trap[id] && m_status_vstart !== ins_tvstart[id][10:0]))
          fail($sformatf(
               "%s %h status trap %b cause %0d vstart %0d expected %0d %0d %0d (%s) vtype vill %0d sew %0d lmul %0d vl %0d vstart %0d",
               ins_op[id].name,
               ins_op[id].bits,
               m_status_trap,
               m_status_cause,
               m_status_vstart,
               ins_trap[id],
               ins_cause[id],
               ins_tvstart[id],
               ins_why[id],
               ins_vill[id],
               ins_sew[id],
               ins_lmul[id],
               ins_vl[id],
               ins_vstart[id]
               ));
        if (m_status_trap !== ins_trap[id][0])
          $display("  design vtype %h vl %0d", u_dut.vtype, u_dut.vl);
        check_caps(id);
        if (verdict_row[id] >= 0) begin
          verdict_checked++;
          verdict_traps += ins_illegal[id];
          // The unit is reset after a row it decoded against Spike, because the model has lost step
          // with it, and the rows behind it are still checked.
          if (m_status_trap !== ins_trap[id][0] && verdict_next < verdicts.size())
            verdict_reset = 1;
        end
        ins_state[id] = 1;
        next_report   = id + 1;
      end
    end

    // retirement, applied before a kill in the same cycle
    if (s_retire_valid) begin
      id = next_retire;
      while (id < n_ins && ins_state[id] == 4) id++;
      ins_state[id] = 2;
      if ($test$plusargs("trace"))
        $display(
            "cycle %0d retire %0d %s rob %0d design commit vtype %h",
            cycle,
            id,
            ins_op[id].name,
            ins_rob[id],
            u_dut.u_vcfg.commit_vtype_reg
        );
      next_retire = id + 1;
      expect_retire = 1;
      expect_retire_rob = ins_rob[id];
      last_retired_rob = ins_rob[id];
      for (j = 0; j < ins_nalloc[id]; j++) begin
        tb_commit[ins_areg[id][j]]   = ins_newp[id][j];
        tb_awaiting[ins_oldp[id][j]] = 1;
        tb_replacer[ins_oldp[id][j]] = id;
      end
      if (ins_op[id].cfg && !ins_illegal[id]) begin
        com_vill = ins_new_vill[id];
        com_sew  = spec_sew_of(id, 0);
        com_lmul = spec_sew_of(id, 1);
        com_vl   = ins_new_vl[id];
      end
      if (ins_op[id].store && ins_uops[id] != 0) begin
        event_t ev;
        ev.id = id;
        ev.port = 4;
        ev.fflags = 0;
        ev.vxsat = 0;
        ev.due = cycle + delay(id);
        done_q.push_back(ev);
      end
      if (ins_trap[id]) begin
        kill_at   = cycle + rnd(3);
        stop_send = 1;
      end
    end

    if (s_kill) begin
      if ($test$plusargs("trace")) $display("cycle %0d kill", cycle);
      mask = 0;
      must_kill_mask = 0;
      for (id = oldest_live; id < n_ins; id++) begin
        if (ins_state[id] < 2 && ins_rob[id] >= 0) begin
          if (ins_seen[id] > 0 || ins_state[id] == 1) must_kill_mask[ins_rob[id]] = 1;
          mask[ins_rob[id]] = 1;
          ins_state[id] = 4;
        end
      end
      for (id = oldest_live; id < n_ins; id++) if (ins_state[id] == 2) mask[ins_rob[id]] = 0;
      expect_kill_mask  = mask;
      last_kill_mask    = mask;
      expect_kill_check = 1;
      if (u_dut.u_rob.count == 32) cov_kill_full++;
      if (s_retire_valid) cov_kill_retire++;
      if (m_status_valid && m_status_ready) cov_kill_report++;
      for (a = 0; a < 32; a++) tb_map[a] = tb_commit[a];
      for (a = 0; a < 64; a++) tb_sbclr[a] = 0;
      spec_vill = com_vill;
      spec_sew = com_sew;
      spec_lmul = com_lmul;
      spec_vl = com_vl;
      next_rob = (last_retired_rob + 1) % 32;
      next_report = n_ins;
      pending_id = -1;
      drop_killed(rdone_q);
      drop_killed(done_q);
      drop_killed(status_q);
      drop_killed(result_q);
      kill_cycle = cycle;
      kill_quiet_until = cycle + 40;
      restored_seen = 0;
      stop_send = 0;
      kill_at = -1;
      ready_wait = 0;
      // reserves promised by the withholding rule
      k = 0;
      for (id = oldest_live; id < n_ins; id++) if (ins_state[id] == 2) k++;
      if (k > 24) fail($sformatf("%0d retired entries unreleased at a kill", k));
      k = 0;
      for (p = 0; p < 64; p++) if (tb_awaiting[p]) k++;
      if (k > 24) fail($sformatf("%0d registers awaiting release at a kill", k));
      while (oldest_live < n_ins && ins_state[oldest_live] >= 3) oldest_live++;
    end

    // accepted instruction
    if (mode >= 3 && cycle >= 200 && cycle < 2200) begin
      rate_cycles++;
      if (s_insn_valid && s_insn_ready) rate_accepts++;
    end
    if (s_insn_valid && s_insn_ready) begin
      if (s_kill) fail("instruction driven in a kill cycle");
      accept(pending_id);
      if ($test$plusargs("trace"))
        $display(
            "cycle %0d accept %0d %s %h rob %0d illegal %0d (%s) uops %0d",
            cycle,
            pending_id,
            ins_op[pending_id].name,
            ins_op[pending_id].bits,
            ins_rob[pending_id],
            ins_illegal[pending_id],
            ins_why[pending_id],
            ins_uops[pending_id]
        );
      pending_id = -1;
    end

    // events seen by the design this cycle
    for (k = 0; k < 3; k++) begin
      if (s_seq_rdone_valid[k]) ins_rdones[ev_id(0, k)]++;
      if (s_seq_done_valid[k])
        done_event(ev_id(1, k), s_seq_done_fflags[k*5+:5], s_seq_done_vxsat[k]);
    end
    if (s_ld_rdone_valid) ins_rdones[ev_id(0, 3)]++;
    if (s_st_rdone_valid) ins_rdones[ev_id(0, 4)]++;
    if (s_pm_rdone_valid) ins_rdones[ev_id(0, 5)]++;
    if (s_ld_done_valid) done_event(ev_id(1, 3), 0, 0);
    if (s_st_done_valid) done_event(ev_id(1, 4), 0, 0);
    if (s_pm_done_valid) done_event(ev_id(1, 5), s_pm_done_fflags, s_pm_done_vxsat);
    if (s_ld_status_valid) ins_status_known[ev_id(2, 3)] = 1;
    if (s_st_status_valid) ins_status_known[ev_id(2, 4)] = 1;
    model_release();

    // timing promises after a kill
    if (kill_cycle >= 0) begin
      if (cycle - kill_cycle >= 1 && cycle - kill_cycle <= 4 && !restored_seen) begin
        restored_seen = 1;
        for (a = 0; a < 32; a++) if (u_dut.u_rename.map_reg[a] != tb_commit[a]) restored_seen = 0;
        if (!restored_seen && cycle - kill_cycle == 4)
          fail("rename table not restored 4 cycles after the kill");
      end
      if (s_insn_ready) ready_wait = -1;
      if (ready_wait >= 0 && cycle - kill_cycle >= 6) begin
        fail("instruction port not ready 6 cycles after a kill");
        ready_wait = -1;
      end
    end

    if (u_dut.u_rob.count == 32) cov_rob_full++;
    if (!u_dut.u_rename.cand_valid_reg && u_dut.d_valid_reg && !u_dut.recovering) cov_free_empty++;
    if (u_dut.u_rob.report_exists && u_dut.u_rob.known_reg[u_dut.u_rob.report] && !m_status_valid)
      cov_status_held++;
  endtask

  function automatic int spec_sew_of(int id, int which);
    if (ins_new_vill[id]) return 0;
    return which ? ins_new_vtype[id][2:0] : ins_new_vtype[id][5:3];
  endfunction

  function automatic int ev_id(int kind, int port);
    return port_id[kind][port];
  endfunction

  task automatic done_event(int id, int fflags, int vxsat);
    ins_dones[id]++;
    ins_fflags[id] |= fflags;
    ins_vxsat[id] |= vxsat;
  endtask

  task automatic check_caps(int id);
    int held, regs, i, p;
    held = 0;
    regs = 0;
    for (i = oldest_live; i < id; i++) if (ins_state[i] == 1 || ins_state[i] == 2) held++;
    for (p = 0; p < 64; p++) if (tb_awaiting[p]) regs++;
    for (i = oldest_live; i <= id; i++) if (ins_state[i] == 1 || i == id) regs += ins_nalloc[i];
    if (held + 1 > 24) fail($sformatf("status reported with %0d entries held", held));
    if (regs > 24) fail($sformatf("status reported with %0d registers held", regs));
  endtask

  // DRIVING
  task automatic drive_events();
    int k, n;
    event_t ev;
    s_seq_rdone_valid = 0;
    s_seq_done_valid  = 0;
    s_seq_done_fflags = 0;
    s_seq_done_vxsat  = 0;
    s_ld_rdone_valid  = 0;
    s_st_rdone_valid  = 0;
    s_pm_rdone_valid  = 0;
    s_ld_done_valid   = 0;
    s_st_done_valid   = 0;
    s_pm_done_valid   = 0;
    s_ld_status_valid = 0;
    s_st_status_valid = 0;
    s_pm_done_fflags  = 0;
    s_pm_done_vxsat   = 0;
    for (k = 0; k < 6; k++) begin
      n = first_due(rdone_q, k);
      if (n >= 0) begin
        ev = rdone_q[n];
        rdone_q.delete(n);
        port_id[0][k] = ev.id;
        case (k)
          0, 1, 2: begin
            s_seq_rdone_valid[k] = 1;
            s_seq_rdone_rob[k*5+:5] = ins_rob[ev.id];
          end
          3: begin
            s_ld_rdone_valid = 1;
            s_ld_rdone_rob   = ins_rob[ev.id];
          end
          4: begin
            s_st_rdone_valid = 1;
            s_st_rdone_rob   = ins_rob[ev.id];
          end
          default: begin
            s_pm_rdone_valid = 1;
            s_pm_rdone_rob   = ins_rob[ev.id];
          end
        endcase
      end
      n = first_due(done_q, k);
      if (n >= 0 && !(k == 4 && ins_state[done_q[n].id] < 2)) begin
        ev = done_q[n];
        done_q.delete(n);
        port_id[1][k] = ev.id;
        case (k)
          0, 1, 2: begin
            s_seq_done_valid[k] = 1;
            s_seq_done_rob[k*5+:5] = ins_rob[ev.id];
            s_seq_done_fflags[k*5+:5] = ev.fflags;
            s_seq_done_vxsat[k] = ev.vxsat;
          end
          3: begin
            s_ld_done_valid = 1;
            s_ld_done_rob   = ins_rob[ev.id];
          end
          4: begin
            s_st_done_valid = 1;
            s_st_done_rob   = ins_rob[ev.id];
          end
          default: begin
            s_pm_done_valid = 1;
            s_pm_done_rob = ins_rob[ev.id];
            s_pm_done_fflags = ev.fflags;
            s_pm_done_vxsat = ev.vxsat;
          end
        endcase
      end
    end
    for (k = 3; k < 5; k++) begin
      n = first_due(status_q, k);
      if (n >= 0) begin
        ev = status_q[n];
        status_q.delete(n);
        port_id[2][k] = ev.id;
        ins_trap[ev.id] = (rnd(8) == 0);
        ins_cause[ev.id] = (k == 3) ? 13 : 15;
        ins_tval[ev.id] = {$urandom, $urandom};
        ins_tvstart[ev.id] = ins_trap[ev.id] ? rnd(64) : 0;
        if (k == 3) begin
          s_ld_status_valid = 1;
          s_ld_status_rob = ins_rob[ev.id];
          s_ld_status_trap = ins_trap[ev.id];
          s_ld_status_cause = ins_cause[ev.id];
          s_ld_status_tval = ins_tval[ev.id];
          s_ld_status_vstart = ins_tvstart[ev.id];
          s_ld_status_vl_valid = 0;
          s_ld_status_vl = 0;
        end else begin
          s_st_status_valid = 1;
          s_st_status_rob = ins_rob[ev.id];
          s_st_status_trap = ins_trap[ev.id];
          s_st_status_cause = ins_cause[ev.id];
          s_st_status_tval = ins_tval[ev.id];
          s_st_status_vstart = ins_tvstart[ev.id];
        end
      end
    end
    // permute results wait for ready
    if (!(s_pm_result_valid && !s_pm_result_ready_sampled)) begin
      s_pm_result_valid = 0;
      n = first_due(result_q, 5);
      if (n >= 0) begin
        ev = result_q[n];
        result_q.delete(n);
        s_pm_result_valid = 1;
        s_pm_result_rob = ins_rob[ev.id];
        s_pm_result_fp = ins_op[ev.id].fp_result;
        s_pm_result_data = ins_result_data[ev.id];
        pm_result_id = ev.id;
      end
    end else if (ins_state[pm_result_id] == 4) begin
      s_pm_result_valid = 0;
    end
  endtask

  always @(posedge clk) s_pm_result_ready_sampled <= s_pm_result_ready;

  // no port accepts during reset
  always @(posedge clk) begin
    if (rst && (s_insn_ready || s_pm_result_ready)) fail("port ready during reset");
  end

  function automatic int first_due(ref event_t q[$], input int port);
    foreach (q[i]) if (q[i].port == port && q[i].due <= cycle) return i;
    return -1;
  endfunction

  task automatic drive();
    int id;
    // kill decisions
    s_kill = 0;
    s_retire_valid = 0;
    if (kill_at >= 0 && cycle >= kill_at) s_kill = 1;
    else if (mode == 0 && rnd(400) == 0) s_kill = 1;

    // retire the oldest reported instruction
    if (!hold_retire && !(stop_send && !s_kill) && (mode >= 3 || rnd(3) != 0)) begin
      id = next_retire;
      while (id < n_ins && ins_state[id] == 4) id++;
      if (id < n_ins && ins_state[id] == 1) s_retire_valid = 1;
    end
    if (stop_send && !s_kill) s_retire_valid = 0;

    m_status_ready = (mode >= 3) || (rnd(5) != 0);
    if (mode == 0 && m_status_valid && rnd(60) == 0) s_kill = 1;
    m_uop_ready = (uop_stall > 0) ? 0 : (mode >= 3 || rnd(6) != 0);
    if (uop_stall > 0) uop_stall--;
    else if (mode < 3 && rnd(300) == 0) uop_stall = 30 + rnd(60);

    // instruction stream
    if (s_kill) begin
      s_insn_valid = 0;
      if (pending_id >= 0) ins_state[pending_id] = 4;
      pending_id = -1;
    end else if (!s_insn_valid || pending_id < 0) begin
      if (!stop_send && n_ins < sent_limit && (mode >= 3 || rnd(5) != 0) &&
          (mode != 5 || verdict_cfg_sent || oldest_live == n_ins)) begin
        new_instruction();
        s_insn_valid = 1;
        s_insn_bits = ins_op[pending_id].bits;
        s_insn_tag = ins_tag[pending_id];
        s_insn_rs1 = ins_rs1[pending_id];
        s_insn_rs2 = ins_rs2[pending_id];
        s_insn_frs1 = ins_frs1[pending_id];
        s_insn_vstart = ins_vstart[pending_id];
      end else begin
        s_insn_valid = 0;
      end
    end
    drive_events();
    if (mode == 2 && !s_kill) place_kill();
  endtask

  // KILLS PLACED ON RELEASES
  // A register whose last reader becomes reads-done in this cycle is released by the design in
  // the next cycle. The kill goes into this cycle, so the release falls in the recovery cycle, or
  // into the next one, so it falls in the kill cycle. The two placements alternate.
  function automatic bit release_next();
    int extra[int];
    bit ok;
    for (int k = 0; k < 6; k++) begin
      bit fired;
      case (k)
        0, 1, 2: fired = s_seq_rdone_valid[k];
        3: fired = s_ld_rdone_valid;
        4: fired = s_st_rdone_valid;
        default: fired = s_pm_rdone_valid;
      endcase
      if (fired) extra[port_id[0][k]] = extra.exists(port_id[0][k]) ? extra[port_id[0][k]] + 1 : 1;
    end
    if (extra.num() == 0) return 0;
    for (int p = 0; p < 64; p++) begin
      bit waits_now = 0;
      if (!tb_awaiting[p]) continue;
      if (tb_writer[p] >= 0 && !ins_done(tb_writer[p])) continue;
      ok = 1;
      for (int i = oldest_live; i < n_ins && ok; i++) begin
        if (ins_state[i] == 4 || !ins_reads[i][p] || ins_rdone(i)) continue;
        waits_now = 1;
        if (!(extra.exists(i) && ins_seen[i] == ins_uops[i] &&
              ins_rdones[i] + extra[i] == ins_uops[i]))
          ok = 0;
      end
      if (ok && waits_now) return 1;
    end
    return 0;
  endfunction

  task automatic place_kill();
    if (kill_at >= 0 || cycle < kill_quiet_until || !release_next()) return;
    kill_late = !kill_late;
    if (kill_late) begin
      kill_at = cycle + 1;
      return;
    end
    s_kill = 1;
    s_insn_valid = 0;
    if (pending_id >= 0) ins_state[pending_id] = 4;
    pending_id = -1;
  endtask

  c_release_in_kill :
  cover property (@(posedge clk) disable iff (rst) s_kill && u_dut.u_rename.release_ok != 0)
    cov_release_kill++;
  c_release_in_recovery :
  cover property (@(posedge clk) disable iff (rst)
                  u_dut.u_rename.recover_reg && u_dut.u_rename.release_ok != 0)
    cov_release_recovery++;

  // MAIN
  integer i;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    void'($urandom(seed));
    next_tag = 0;
    s_insn_valid = 0;
    s_insn_bits = 0;
    s_insn_tag = 0;
    s_insn_rs1 = 0;
    s_insn_rs2 = 0;
    s_insn_frs1 = 0;
    s_insn_frm = 3'd5;
    s_insn_vxrm = 2'd2;
    s_insn_vstart = 0;
    s_insn_priv = 2'd1;
    s_insn_sum = 1'b1;
    s_insn_mxr = 1'b0;
    m_status_ready = 0;
    s_retire_valid = 0;
    s_kill = 0;
    m_uop_ready = 0;
    s_pm_result_valid = 0;
    s_seq_rdone_rob = 0;
    s_seq_done_rob = 0;
    drive_events();
    model_reset();
    sent_limit = (mode == 1) ? 1600 : 2500;
    if (mode == 5) begin
      string path;
      if (!$value$plusargs("verdicts=%s", path)) begin
        $display("FAIL tb_dispatch mode 5 needs +verdicts");
        $fatal(1, "no verdicts");
      end
      load_verdicts(path);
      sent_limit = 2 * verdicts.size();
    end

    // an instruction is offered in the first cycle after reset
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 0;
    new_instruction();
    s_insn_valid = 1;
    s_insn_bits = ins_op[pending_id].bits;
    s_insn_tag = ins_tag[pending_id];
    s_insn_rs1 = ins_rs1[pending_id];
    s_insn_rs2 = ins_rs2[pending_id];
    s_insn_frs1 = ins_frs1[pending_id];
    s_insn_vstart = ins_vstart[pending_id];
    @(posedge clk);
    if (s_insn_ready) fail("instruction port ready in the cycle after reset");

    for (i = 0; i < 60000 && !(n_ins >= sent_limit && oldest_live == n_ins && m_idle); i++) begin
      @(negedge clk);
      cycle = cycle + 1;
      // directed phases
      if (mode == 1 && cycle == 1000) begin
        wide_phase  = 1;
        hold_retire = 1;
      end
      if (mode == 1 && cycle == 1150) hold_retire = 0;
      if (mode == 1 && cycle == 1400) wide_phase = 0;
      if (mode == 1 && cycle == 2000) begin
        long_phase  = 1;
        hold_retire = 0;
      end
      if (mode == 1 && cycle == 2300) begin
        long_phase = 0;
        kill_at = cycle + 200;
      end
      if ((cycle == 5000 && mode != 5) || (mode == 0 && cycle % 7919 == 0) || verdict_reset) begin
        verdict_reset = 0;
        // reset in mid-traffic, then an instruction in the first cycle after it
        rst = 1;
        cov_reset++;
        @(negedge clk);
        cycle = cycle + 1;
        @(negedge clk);
        cycle = cycle + 1;
        model_reset();
        s_kill = 0;
        s_retire_valid = 0;
        rst = 0;
        new_instruction();
        s_insn_valid = 1;
        s_insn_bits = ins_op[pending_id].bits;
        s_insn_tag = ins_tag[pending_id];
        s_insn_rs1 = ins_rs1[pending_id];
        s_insn_rs2 = ins_rs2[pending_id];
        s_insn_frs1 = ins_frs1[pending_id];
        s_insn_vstart = ins_vstart[pending_id];
        drive_events();
        @(posedge clk);
        if (s_insn_ready) fail("instruction port ready in the cycle after reset");
        continue;
      end
      drive();
      @(posedge clk);
      if (rst) begin
        if (s_insn_ready || m_status_valid || m_uop_valid) fail("activity during reset");
      end else begin
        sample ();
      end
    end

    // drain checks
    if (!m_idle) begin
      fail("unit not idle at the end");
      $display(
          "  head %0d retire %0d report %0d tail %0d awaiting %0d olds %0d valid %h retired %h done %h rdone %h wait %h known %h",
          u_dut.u_rob.head_reg, u_dut.u_rob.retire_reg, u_dut.u_rob.report_reg,
          u_dut.u_rob.tail_reg, u_dut.u_rename.awaiting_count_reg, u_dut.u_rob.olds_reported_reg,
          u_dut.u_rob.valid_reg, u_dut.u_rob.retired_reg, u_dut.u_rob.done_vec,
          u_dut.u_rob.rdone_vec, u_dut.u_rob.result_wait_reg, u_dut.u_rob.known_reg);
      $display("  next_retire %0d state %0d n_ins %0d oldest %0d", next_retire,
               ins_state[next_retire], n_ins, oldest_live);
    end
    for (i = 0; i < 64; i++) if (tb_awaiting[i]) fail($sformatf("p%0d still awaiting release", i));
    begin
      int free_count;
      free_count = $countones(u_dut.u_rename.free_reg) + u_dut.u_rename.cand_valid_reg;
      if (free_count != 32)
        fail($sformatf("%0d free registers at the end, expected 32", free_count));
    end
    for (i = 0; i < n_ins; i++)
    if (ins_state[i] == 3 && ins_result_due[i] == 1)
      fail($sformatf("result of %s missing", ins_op[i].name));

    $display("instructions %0d micro-ops %0d done reports %0d results %0d cycles %0d", n_ins,
             cov_uops, dones_seen, results_seen, cycle);
    $display(
        "kills with retire %0d with report %0d with full ROB %0d; ROB full cycles %0d; free list empty %0d; status held %0d; resets %0d; empty bodies %0d",
        cov_kill_retire, cov_kill_report, cov_kill_full, cov_rob_full, cov_free_empty,
        cov_status_held, cov_reset, cov_empty_body);
    foreach (cov_illegal[s]) $display("illegal: %-24s %0d", s, cov_illegal[s]);
    foreach (cov_cfg[s]) $display("vsetvl: %s", s);
    $display("split shapes covered: %0d", cov_split.num());
    foreach (cov_group[s]) $display("group permute: %-12s %0d", s, cov_group[s]);
    if (mode == 0 && cov_group.num() == 0) fail("a permute never renamed a group of registers");
    $display("releases in the kill cycle %0d, in the recovery cycle %0d", cov_release_kill,
             cov_release_recovery);
    $display("micro-ops of killed instructions sent before the kill was applied %0d",
             cov_uop_after_kill);
    if (mode == 2 && (cov_release_kill == 0 || cov_release_recovery == 0 || cov_kill_retire == 0))
      fail("a kill never met a release in its kill or recovery cycle, or a retirement");
    if (mode == 5) begin
      $display("verdict rows %0d, reported %0d, %0d of them traps", verdicts.size(),
               verdict_checked, verdict_traps);
      if (verdict_checked != verdicts.size()) fail("a verdict row was never reported");
    end
    if (mode == 3 || mode == 4) begin
      $display("MEASURE dispatch_rate%s %0d instructions in %0d cycles", (mode == 4) ? "_vsetvl" : "",
               rate_accepts, rate_cycles);
      if (rate_cycles == 0 || rate_accepts * 100 < rate_cycles * 95)
        fail("fewer than 0.95 instructions accepted a cycle");
    end
    if (errors == 0 && dones_seen > 100) $display("PASS tb_dispatch seed=%0d", seed);
    else $display("FAIL tb_dispatch seed=%0d errors=%0d", seed, errors);
    if (errors != 0) $error("FAIL");
    $finish;
  end

endmodule
