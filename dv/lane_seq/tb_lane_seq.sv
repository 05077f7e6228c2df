// Unit testbench of the lane sequencer and four lanes against a model of the register layout.
`include "bv_defs.vh"

module tb_lane_seq;

  // CLOCK AND RESET
  bit   clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  int cycle = 0;
  int errors = 0;
  bit check_done_timing = $test$plusargs("check_done_timing");
  int seed = 1;

  localparam NCLS = 3;
  localparam int LAT[3] = '{`BV_LAT_ALU, `BV_LAT_MUL, `BV_LAT_FMA};
  localparam RD_LATENCY = 6;  // one less on the permute port
  // The sequencer registers the kill, so a killed micro-op may still write, wake and report in
  // the cycle after the one in which the kill is seen here.
  localparam KILL_LAG = `BV_KILL_APPLY_CYCLES - 1;

  // DUT
  logic [NCLS-1:0] gop_valid;
  wire [NCLS-1:0] gop_ready;
  logic [NCLS*`BV_GOP_W-1:0] gop;
  logic kill;
  logic [31:0] kill_mask;
  logic [NCLS-1:0] ahead_valid;
  logic [NCLS*`BV_AHD_W-1:0] ahead;
  wire [3:0] wake_valid;
  wire [23:0] wake_preg;
  wire [7:0] wake_group;
  logic [2:0] rd_valid;
  wire [2:0] rd_ready;
  logic [5:0] rd_preg[3];
  logic [1:0] rd_group[3];
  logic [2:0] rd_zero;
  logic rd_whole = 1'b0;  // permute port only
  wire [767:0] rd_resp_upper;
  wire [2:0] rd_resp_valid;
  wire [255:0] rd_resp_data[3];
  logic [1:0] wr_valid;
  wire [1:0] wr_ready;
  logic [5:0] wr_preg[2];
  logic [1:0] wr_group[2];
  logic [255:0] wr_data[2];
  logic [31:0] wr_strb[2];
  logic [1:0] wr_final;
  wire [NCLS-1:0] rdone_valid;
  wire [NCLS*5-1:0] rdone_rob;
  wire [NCLS-1:0] done_valid;
  wire [NCLS*5-1:0] done_rob;
  wire [NCLS*5-1:0] done_fflags;
  wire [NCLS-1:0] done_vxsat;
  wire [`BV_LCMD_W*4-1:0] lane_cmd;
  wire [`BV_LRET_W*4-1:0] lane_ret;
  wire idle;

  bv_lane_seq u_seq (
      .clk          (clk),
      .rst          (rst),
      .s_gop_valid  (gop_valid),
      .s_gop_ready  (gop_ready),
      .s_gop        (gop),
      .s_ahead_valid(ahead_valid),
      .s_ahead      (ahead),
      .s_kill       (kill),
      .s_kill_mask  (kill_mask),
      .m_wake_valid (wake_valid),
      .m_wake_preg  (wake_preg),
      .m_wake_group (wake_group),
      .s_ld_rd_valid(rd_valid[0]),
      .s_ld_rd_ready(rd_ready[0]),
      .s_ld_rd_preg (rd_preg[0]),
      .s_ld_rd_group(rd_group[0]),
      .s_ld_rd_zero (rd_zero[0]),
      .m_ld_rd_valid(rd_resp_valid[0]),
      .m_ld_rd_data (rd_resp_data[0]),
      .s_st_rd_valid(rd_valid[1]),
      .s_st_rd_ready(rd_ready[1]),
      .s_st_rd_preg (rd_preg[1]),
      .s_st_rd_group(rd_group[1]),
      .s_st_rd_zero (rd_zero[1]),
      .m_st_rd_valid(rd_resp_valid[1]),
      .m_st_rd_data (rd_resp_data[1]),
      .s_pm_rd_valid(rd_valid[2]),
      .s_pm_rd_ready(rd_ready[2]),
      .s_pm_rd_preg (rd_preg[2]),
      .s_pm_rd_group(rd_group[2]),
      .s_pm_rd_zero (rd_zero[2]),
      .s_pm_rd_whole(rd_whole),
      .m_pm_rd_valid(rd_resp_valid[2]),
      .m_pm_rd_data (rd_resp_data[2]),
      .m_pm_rd_upper(rd_resp_upper),
      .s_ld_wr_valid(wr_valid[0]),
      .s_ld_wr_ready(wr_ready[0]),
      .s_ld_wr_preg (wr_preg[0]),
      .s_ld_wr_group(wr_group[0]),
      .s_ld_wr_data (wr_data[0]),
      .s_ld_wr_strb (wr_strb[0]),
      .s_ld_wr_final(wr_final[0]),
      .s_pm_wr_valid(wr_valid[1]),
      .s_pm_wr_ready(wr_ready[1]),
      .s_pm_wr_preg (wr_preg[1]),
      .s_pm_wr_group(wr_group[1]),
      .s_pm_wr_data (wr_data[1]),
      .s_pm_wr_strb (wr_strb[1]),
      .s_pm_wr_final(wr_final[1]),
      .s_pm_wr_old(1'b0),
      .s_pm_wr_old_preg(6'd0),
      .s_pm_wr_late(1'b0),
      .m_rdone_valid(rdone_valid),
      .m_rdone_rob  (rdone_rob),
      .m_done_valid (done_valid),
      .m_done_rob   (done_rob),
      .m_done_fflags(done_fflags),
      .m_done_vxsat (done_vxsat),
      .m_lane_cmd   (lane_cmd),
      .s_lane_ret   (lane_ret),
      .m_idle       (idle)
  );

  // LANES AND PROBES
  logic fu_valid[4][3];
  logic [31:0] fu_insn[4][3];
  logic [2:0] fu_sew[4][3];
  logic [63:0] fu_scalar[4][3];
  logic [63:0] fu_vs1[4][3];
  logic [63:0] fu_vs2[4][3];
  logic [63:0] fu_vd[4][3];
  logic [7:0] fu_mask[4][3];
  logic [7:0] fu_active[4][3];
  logic [10:0] fu_base[4];
  logic [63:0] fu_res[4][3];
  logic [7:0] fu_bits[4][3];
  logic fu_vxsat[4][3];
  logic bank_we[4][4];
  logic [5:0] bank_waddr[4][4];
  logic [63:0] bank_wdata[4][4];
  logic [63:0] bank_wmask[4][4];
  logic bank_re[4][4];

  for (genvar l = 0; l < 4; l++) begin : g_lane
    bv_lane #(
        .LANE(l)
    ) u_lane (
        .clk  (clk),
        .rst  (rst),
        .s_cmd(lane_cmd[l*`BV_LCMD_W+:`BV_LCMD_W]),
        .m_ret(lane_ret[l*`BV_LRET_W+:`BV_LRET_W])
    );

    always_comb begin
      fu_valid[l][0]  = u_lane.u_alu.s_valid;
      fu_insn[l][0]   = u_lane.u_alu.s_insn;
      fu_sew[l][0]    = u_lane.u_alu.s_sew;
      fu_scalar[l][0] = u_lane.u_alu.s_scalar;
      fu_vs1[l][0]    = u_lane.u_alu.s_vs1;
      fu_vs2[l][0]    = u_lane.u_alu.s_vs2;
      fu_vd[l][0]     = 64'd0;
      fu_mask[l][0]   = u_lane.u_alu.s_mask;
      fu_active[l][0] = u_lane.u_alu.s_active;
      fu_base[l]      = u_lane.u_alu.s_elem_base;
      fu_res[l][0]    = u_lane.u_alu.m_data;
      fu_bits[l][0]   = u_lane.u_alu.m_bits;
      fu_vxsat[l][0]  = u_lane.u_alu.m_vxsat;
      fu_valid[l][1]  = u_lane.u_muldiv.s_valid;
      fu_insn[l][1]   = u_lane.u_muldiv.s_insn;
      fu_sew[l][1]    = u_lane.u_muldiv.s_sew;
      fu_scalar[l][1] = u_lane.u_muldiv.s_scalar;
      fu_vs1[l][1]    = u_lane.u_muldiv.s_vs1;
      fu_vs2[l][1]    = u_lane.u_muldiv.s_vs2;
      fu_vd[l][1]     = u_lane.u_muldiv.s_vd;
      fu_mask[l][1]   = u_lane.u_muldiv.s_mask;
      fu_active[l][1] = u_lane.u_muldiv.s_active;
      fu_res[l][1]    = u_lane.u_muldiv.m_data;
      fu_bits[l][1]   = 8'd0;
      fu_vxsat[l][1]  = u_lane.u_muldiv.m_vxsat;
      fu_valid[l][2]  = u_lane.u_fpu.s_valid;
      fu_insn[l][2]   = u_lane.u_fpu.s_insn;
      fu_sew[l][2]    = u_lane.u_fpu.s_sew;
      fu_scalar[l][2] = u_lane.u_fpu.s_scalar;
      fu_vs1[l][2]    = u_lane.u_fpu.s_vs1;
      fu_vs2[l][2]    = u_lane.u_fpu.s_vs2;
      fu_vd[l][2]     = u_lane.u_fpu.s_vd;
      fu_mask[l][2]   = u_lane.u_fpu.s_mask;
      fu_active[l][2] = u_lane.u_fpu.s_active;
      fu_res[l][2]    = u_lane.u_fpu.m_data;
      fu_bits[l][2]   = u_lane.u_fpu.m_bits;
      fu_vxsat[l][2]  = 1'b0;
    end

    for (genvar b = 0; b < 4; b++) begin : g_bank
      always_comb begin
        bank_we[l][b]    = u_lane.g_bank[b].u_ram.s_wr_en;
        bank_waddr[l][b] = u_lane.g_bank[b].u_ram.s_wr_addr;
        bank_wdata[l][b] = u_lane.g_bank[b].u_ram.s_wr_data;
        bank_wmask[l][b] = u_lane.g_bank[b].u_ram.s_wr_mask;
        bank_re[l][b]    = u_lane.g_bank[b].u_ram.s_rd_en;
      end
    end
  end

  // DIVIDER STAND-IN
  // The lane dividers are placeholders, so each lane's held results come from this model: a value
  // computed from the start operands, readable from run length cycles after the start until the
  // next start, and a poison word before that.
  localparam logic [63:0] POISON = 64'hbad0_bad0_bad0_bad0;
  logic [63:0] div_hold[4][2];
  logic [4:0] fdiv_flags_hold[4];
  logic [63:0] div_value[4][2];
  logic [4:0] div_flags[4];
  int div_ready[4][2];
  int div_uid[4][2];
  int div_start_count = 0;
  int div_write_count = 0;

  for (genvar l = 0; l < 4; l++) begin : g_standin
    initial begin
      force g_lane[l].u_lane.div_data = div_hold[l][0];
      force g_lane[l].u_lane.fdiv_data = div_hold[l][1];
      force g_lane[l].u_lane.fdiv_fflags = fdiv_flags_hold[l];
    end
  end

  function automatic int div_run(int d, int sew);
    if (d == 0) begin
      case (sew)
        0: return `BV_DIV_RUN_E8;
        1: return `BV_DIV_RUN_E16;
        2: return `BV_DIV_RUN_E32;
        default: return `BV_DIV_RUN_E64;
      endcase
    end
    case (sew)
      1: return `BV_FDIV_RUN_H;
      2: return `BV_FDIV_RUN_S;
      default: return `BV_FDIV_RUN_D;
    endcase
  endfunction

  function automatic void standin_update();
    for (int l = 0; l < 4; l++) begin
      for (int d = 0; d < 2; d++)
      div_hold[l][d] = (cycle >= div_ready[l][d]) ? div_value[l][d] : POISON;
      fdiv_flags_hold[l] = (cycle >= div_ready[l][1]) ? div_flags[l] : 5'h1f;
    end
  endfunction

  // Register-file probe: lane l, bank b, word p.
  function automatic logic [63:0] probe(int l, int b, int p);
    case (l * 4 + b)
      0: return g_lane[0].u_lane.g_bank[0].u_ram.mem_reg[p];
      1: return g_lane[0].u_lane.g_bank[1].u_ram.mem_reg[p];
      2: return g_lane[0].u_lane.g_bank[2].u_ram.mem_reg[p];
      3: return g_lane[0].u_lane.g_bank[3].u_ram.mem_reg[p];
      4: return g_lane[1].u_lane.g_bank[0].u_ram.mem_reg[p];
      5: return g_lane[1].u_lane.g_bank[1].u_ram.mem_reg[p];
      6: return g_lane[1].u_lane.g_bank[2].u_ram.mem_reg[p];
      7: return g_lane[1].u_lane.g_bank[3].u_ram.mem_reg[p];
      8: return g_lane[2].u_lane.g_bank[0].u_ram.mem_reg[p];
      9: return g_lane[2].u_lane.g_bank[1].u_ram.mem_reg[p];
      10: return g_lane[2].u_lane.g_bank[2].u_ram.mem_reg[p];
      11: return g_lane[2].u_lane.g_bank[3].u_ram.mem_reg[p];
      12: return g_lane[3].u_lane.g_bank[0].u_ram.mem_reg[p];
      13: return g_lane[3].u_lane.g_bank[1].u_ram.mem_reg[p];
      14: return g_lane[3].u_lane.g_bank[2].u_ram.mem_reg[p];
      default: return g_lane[3].u_lane.g_bank[3].u_ram.mem_reg[p];
    endcase
  endfunction

  // MODEL STATE
  typedef enum int {
    FREE,
    STABLE,
    FRESH,
    SPENT
  } reg_state_e;

  logic [255:0] rf[64][4];
  reg_state_e state[64];
  int rdy_at[64][4];
  int wake_count[64][4];
  int wake_cycle[64][4];
  int readers[64];
  int kill_cycle_of[64];
  int free_at[64];

  class Uop;
    int id;
    int cls;
    int shape;
    int sew;
    int vl;
    int vstart;
    int k;
    int rob;
    bit [31:0] insn;
    bit [63:0] scalar;
    bit [2:0] rm;
    int p1[8];
    int p2[8];
    int nsrc;
    bit z1, z2, zold, zm;
    bit rd1, rd2, rdold, rdm;
    bit mask_data;
    int pold;
    int pm;
    int pd;
    int fl;
    int nsteps;
    int next_step;
    bit killed;
    int kill_at;
    bit rdone_seen;
    bit divide;
    bit [4:0] fflags;
    bit done_seen;
    int writes_seen;
    int last_write = -1;  // lane-0 time, over all four lanes
    int rdone_cycle = -1;
    int last_start3;
    bit vxsat;
    bit [1023:0] mbits;
    bit [1023:0] mtake;
    int deps[$];
  endclass

  class Gop;
    Uop u;
    int step;
    int p1, g1, p2, g2, gd;
    int issue;
    int nres;
    bit [31:0] insn;
    logic [63:0] res[4];
    logic [7:0] bits[4];
    logic [7:0] act[4];
  endclass

  class Exp;
    logic [63:0] data;
    logic [63:0] mask;
    bit final_;
    int uid;
  endclass

  Uop active[$];
  Uop all_uops[int];
  Gop startq[4][3][$];
  Gop resq[4][3][$];
  int res_due[4][3][$];
  Exp expq[1024][$];
  int next_id = 0;
  int next_rob = 0;
  int crd_preg[3][$];
  int crd_group[3][$];
  bit crd_zero[3][$];
  int crd_cycle[3][$];
  bit crd_whole[$];
  int rd_whole_count = 0;
  logic [2:0] rd_taken = '0;
  int rd_wait[3];
  int rd_fresh_count = 0;
  int rd_wait_max = 0;
  int rd_clash_count = 0;
  bit stop_new = 0;
  Gop cur_gop[3];
  int pending_stable[$];
  bit mix_mode = 0;
  int mix_kind = 0;
  int stream_preg = -1;  // load-port stream of kind 3: register and next group
  int stream_group = 0;
  int stream_reads = 0;
  int stream_wait_max = 0;
  bit directed = 0;
  int dir_wr_preg[$];
  int dir_wr_group[$];
  int combo_gap = 0;

  // LAYOUT RULES
  function automatic int uop_ewl(Uop u);
    if (u.shape == `BV_SHAPE_WIDEN || u.shape == `BV_SHAPE_WIDEN_W || u.shape == `BV_SHAPE_NARROW)
      return u.sew + 1;
    return u.sew;
  endfunction

  function automatic int step_base(Uop u, int s);
    int ewl = uop_ewl(u);
    if (u.shape == `BV_SHAPE_NARROW) return (8 * u.k + s) * (32 >> ewl);
    if (u.shape == `BV_SHAPE_MASKGEN) return s * (32 >> ewl);
    return (4 * u.k + s) * (32 >> ewl);
  endfunction

  function automatic bit v0_bit(Uop u, int i);
    if (u.zm) return 1'b0;
    return rf[u.pm][i/256][i%256];
  endfunction

  function automatic logic [63:0] word(int p, int g, int l);
    return rf[p][g][l*64+:64];
  endfunction

  function automatic bit mask_emit(Uop u, int s);
    int b = step_base(u, s);
    return ((b % 256) + (32 >> u.sew) == 256) || (s == u.nsteps - 1);
  endfunction

  // Groups read by step s, in the form the scheduler presents them.
  function automatic void step_groups(Uop u, int s, output int p1, g1, p2, g2, gd);
    p1 = u.p1[0];
    p2 = u.p2[0];
    gd = s % 4;
    g1 = s % 4;
    g2 = s % 4;
    case (u.shape)
      `BV_SHAPE_WIDEN: begin
        g1 = 2 * (u.k % 2) + s / 2;
        g2 = g1;
      end
      `BV_SHAPE_WIDEN_W: g1 = 2 * (u.k % 2) + s / 2;
      `BV_SHAPE_EXT: g2 = ((4 * u.k + s) >> u.fl) % 4;
      `BV_SHAPE_NARROW: begin
        p2 = u.p2[s/4];
        g1 = s / 2;
        gd = s / 2;
      end
      `BV_SHAPE_MASKGEN: begin
        p1 = u.p1[s/4];
        p2 = u.p2[s/4];
        gd = step_base(u, s) / 256;
      end
      default: ;
    endcase
  endfunction

  function automatic bit [`BV_GOP_W-1:0] pack_gop(Gop g);
    bit [`BV_GOP_W-1:0] v = '0;
    Uop u = g.u;
    v[`BV_GOP_INSN] = g.insn;
    v[`BV_GOP_ROB] = u.rob;
    v[`BV_GOP_SHAPE] = u.shape;
    v[`BV_GOP_SEW] = u.sew;
    v[`BV_GOP_VL] = u.vl;
    v[`BV_GOP_VSTART] = u.vstart;
    v[`BV_GOP_IDX] = u.k;
    v[`BV_GOP_STEP] = g.step;
    v[`BV_GOP_FIRST] = (g.step == 0);
    v[`BV_GOP_LAST] = (g.step == u.nsteps - 1);
    v[`BV_GOP_SCALAR] = u.scalar;
    v[`BV_GOP_FRM] = u.rm;
    v[`BV_GOP_VXRM] = u.rm[1:0];
    v[`BV_GOP_PD] = u.pd;
    v[`BV_GOP_GD] = g.gd;
    v[`BV_GOP_POLD] = u.pold;
    v[`BV_GOP_ZOLD] = u.zold;
    v[`BV_GOP_P1] = g.p1;
    v[`BV_GOP_G1] = g.g1;
    v[`BV_GOP_Z1] = u.z1;
    v[`BV_GOP_P2] = g.p2;
    v[`BV_GOP_G2] = g.g2;
    v[`BV_GOP_Z2] = u.z2;
    v[`BV_GOP_PM] = u.pm;
    v[`BV_GOP_ZM] = u.zm;
    v[`BV_GOP_RD1] = u.rd1;
    v[`BV_GOP_RD2] = u.rd2;
    v[`BV_GOP_RDOLD] = u.rdold;
    v[`BV_GOP_RDM] = u.rdm;
    v[`BV_GOP_WR] = 1'b1;
    return v;
  endfunction

  // Operand bytes of a widening or extending source: part q of F = 2^fl.
  function automatic logic [63:0] narrow_part(logic [255:0] grp, int q, int fl, int l);
    int bits = 64 >> fl;
    logic [255:0] sh = grp >> (q * (256 >> fl) + l * bits);
    logic [63:0] m = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    return sh[63:0] & m;
  endfunction

  // EXPECTED FUNCTIONAL-UNIT INPUTS
  function automatic bit check_start(Gop g, int l, int c, bit report);
    Uop u = g.u;
    int ewl = uop_ewl(u);
    int n = 8 >> ewl;
    int base = step_base(u, g.step) + l * n;
    logic [63:0] vs1 = 0, vs2 = 0, vd = 0;
    logic [7:0] mask = 0, act = 0;
    int q;
    for (int j = 0; j < n; j++) begin
      int i = base + j;
      bit body = (i >= u.vstart) && (i < u.vl);
      if (u.rdm) mask[j] = v0_bit(u, i);
      act[j] = body && (!u.rdm || u.mask_data || mask[j]);
    end
    q = (u.shape == `BV_SHAPE_EXT) ? ((4 * u.k + g.step) % (1 << u.fl)) : (g.step % 2);
    if (u.rd1 && !u.z1) begin
      if (u.shape == `BV_SHAPE_WIDEN || u.shape == `BV_SHAPE_WIDEN_W || u.shape == `BV_SHAPE_NARROW)
        vs1 = narrow_part(rf[g.p1][g.g1], q, 1, l);
      else vs1 = word(g.p1, g.g1, l);
    end
    if (u.rd2 && !u.z2) begin
      if (u.shape == `BV_SHAPE_WIDEN) vs2 = narrow_part(rf[g.p2][g.g2], q, 1, l);
      else if (u.shape == `BV_SHAPE_EXT) vs2 = narrow_part(rf[g.p2][g.g2], q, u.fl, l);
      else vs2 = word(g.p2, g.g2, l);
    end
    if (u.rdold && !u.zold && u.shape != `BV_SHAPE_NARROW && u.shape != `BV_SHAPE_MASKGEN)
      vd = word(u.pold, g.gd, l);
    if (!report) begin
      if (fu_insn[l][c] !== g.insn || fu_sew[l][c] !== u.sew[2:0] || fu_scalar[l][c] !== u.scalar ||
          fu_vs1[l][c] !== vs1 || fu_vs2[l][c] !== vs2 || (c != 0 && fu_vd[l][c] !== vd) ||
          fu_mask[l][c] !== mask || fu_active[l][c] !== act ||
          (c == 0 && fu_base[l] !== base[10:0]))
        return 0;
      g.act[l] = act;
      return 1;
    end
    if (fu_insn[l][c] !== g.insn || fu_sew[l][c] !== u.sew[2:0] || fu_scalar[l][c] !== u.scalar ||
        fu_vs1[l][c] !== vs1 || fu_vs2[l][c] !== vs2 || (c != 0 && fu_vd[l][c] !== vd) ||
        fu_mask[l][c] !== mask || fu_active[l][c] !== act ||
        (c == 0 && fu_base[l] !== base[10:0])) begin
      errors++;
      $display(
          "ERROR cycle %0d lane %0d class %0d uop %0d shape %0d sew %0d step %0d: start inputs",
          cycle, l, c, u.id, u.shape, u.sew, g.step);
      $display("  vs1 exp %h seen %h, vs2 exp %h seen %h, vd exp %h seen %h", vs1, fu_vs1[l][c],
               vs2, fu_vs2[l][c], vd, fu_vd[l][c]);
      $display("  mask exp %h seen %h, active exp %h seen %h, base exp %0d seen %0d", mask,
               fu_mask[l][c], act, fu_active[l][c], base, fu_base[l]);
    end
    g.act[l] = act;
    return 0;
  endfunction

  function automatic logic [63:0] expand(logic [7:0] a, int ewl);
    logic [63:0] m;
    for (int i = 0; i < 64; i++) m[i] = a[(i/8)>>ewl];
    return m;
  endfunction

  function automatic void push_exp(int p, int g, int l, logic [63:0] data, logic [63:0] mask,
                                   bit fin, int uid);
    Exp e = new();
    e.data = data;
    e.mask = mask;
    e.final_ = fin;
    e.uid = uid;
    expq[p*16+g*4+l].push_back(e);
  endfunction

  function automatic logic [63:0] old_word(Uop u, int g, int l);
    return u.zold ? 64'd0 : word(u.pold, g, l);
  endfunction

  // A divide start loads the stand-in of its lane and expects the held result to be written once,
  // at or after the end of the run and before that divider's next start.
  task automatic standin_start(Gop g, int l, int c);
    Uop u = g.u;
    int d = c - 1;
    logic [63:0] value = fu_vs1[l][c] ^ {fu_vs2[l][c][62:0], fu_vs2[l][c][63]} ^ ~fu_vd[l][c] ^
                         {56'd0, fu_active[l][c]} ^ {u.id[15:0], 48'd0};
    if (u.killed) return;
    if (div_uid[l][d] >= 0) begin
      errors++;
      $display("ERROR cycle %0d lane %0d: divider %0d restarted before its held result was written",
               cycle, l, d);
    end
    div_uid[l][d] = u.id;
    div_start_count++;
    div_value[l][d] = value;
    div_ready[l][d] = cycle + div_run(d, u.sew) - 1;
    if (d == 1) begin
      div_flags[l] = value[4:0] ^ value[9:5];
      if (!u.killed) u.fflags |= div_flags[l];
    end
    push_exp(u.pd, g.gd, l, value, '1, 1'b1, u.id);
  endtask

  // EXPECTED WRITES
  task automatic result_done(Gop g, int l);
    Uop u = g.u;
    int ewl = uop_ewl(u);
    g.nres++;
    if (u.killed && u.kill_at <= cycle) return;
    if (u.shape != `BV_SHAPE_NARROW && u.shape != `BV_SHAPE_MASKGEN) begin
      logic [63:0] keep = expand(g.act[l], ewl);
      logic [63:0] old = (u.rdold && !u.zold) ? word(u.pold, g.gd, l) : 64'd0;
      push_exp(u.pd, g.gd, l, (g.res[l] & keep) | (old & ~keep), '1, 1'b1, u.id);
      return;
    end
    if (g.nres < 4) return;
    if (u.shape == `BV_SHAPE_NARROW) begin
      int h = g.step % 2;
      for (int d = 2 * h; d < 2 * h + 2; d++) begin
        int sp = 2 * (d - 2 * h);
        logic [63:0] data = {g.res[sp+1][31:0], g.res[sp][31:0]};
        logic [63:0] keep;
        for (int i = 0; i < 64; i++) keep[i] = g.act[sp+i/32][((i%32)/8)>>u.sew];
        push_exp(u.pd, g.step / 2, d, (data & keep) | (old_word(u, g.step / 2, d) & ~keep), '1,
                 h == 1, u.id);
      end
    end else begin
      int n = 8 >> u.sew;
      int base = step_base(u, g.step);
      int dg = base / 256;
      for (int ln = 0; ln < 4; ln++) begin
        for (int j = 0; j < n; j++) begin
          u.mbits[base+ln*n+j] = g.bits[ln][j];
          u.mtake[base+ln*n+j] = g.act[ln][j];
        end
      end
      if (mask_emit(u, g.step)) begin
        for (int d = 0; d < 4; d++) begin
          logic [63:0] w = old_word(u, dg, d);
          for (int i = 0; i < 64; i++) if (u.mtake[dg*256+d*64+i]) w[i] = u.mbits[dg*256+d*64+i];
          push_exp(u.pd, dg, d, w, '1, 1'b1, u.id);
        end
        if (g.step == u.nsteps - 1) begin
          for (int gg = dg + 1; gg < 4; gg++)
          for (int d = 0; d < 4; d++) push_exp(u.pd, gg, d, old_word(u, gg, d), '1, 1'b1, u.id);
        end
      end
    end
  endtask

  // MONITORS
  logic [`BV_LCMD_COMMON_W-1:0] common_hist[$];
  int mix_reads = 0;
  int mix_writes = 0;
  int mix_cycles = 0;
  int mix_gops = 0;
  bit measuring = 0;
  int mix_stall = 0;
  bit rate_only = 0;
  int start_delay_sum = 0;
  int start_count = 0;
  int chain_gap_sum = 0;
  int chain_gap_max = 0;
  int chain_count = 0;
  int shape_count[8];
  int masked_count = 0;
  int zero_count = 0;
  int chained_count = 0;
  int kill_count = 0;
  int central_rd_count = 0;
  int central_wr_count = 0;

  function automatic logic [`BV_LCMD_COMMON_W-1:0] common_of(int l);
    return lane_cmd[l*`BV_LCMD_W+:`BV_LCMD_COMMON_W];
  endfunction

  bit done_port_busy[NCLS][int];  // cycles in which each class reported a done

  function automatic Uop find_uop(int cls, int rob);
    foreach (active[i])
    if (active[i].cls == cls && active[i].rob == rob && !active[i].killed) return active[i];
    return null;
  endfunction

  function automatic bit killed_lately(int cls, int rob);
    foreach (active[i])
    if (active[i].cls == cls && active[i].rob == rob && active[i].killed &&
        cycle <= active[i].kill_at + KILL_LAG)
      return 1;
    return 0;
  endfunction

  int done_count = 0;
  // A group-op offered to a class must be taken within this many cycles.
  localparam GOP_WAIT_MAX = 2000;
  int gop_wait[NCLS];

  task automatic monitor();
    // group-op acceptance
    for (int c = 0; c < NCLS; c++) begin
      gop_wait[c] = (gop_valid[c] && !gop_ready[c]) ? gop_wait[c] + 1 : 0;
      if (gop_wait[c] == GOP_WAIT_MAX) begin
        errors++;
        $display("ERROR cycle %0d class %0d: group-op not taken in %0d cycles", cycle, c,
                 GOP_WAIT_MAX);
      end
      if (gop_valid[c] && gop_ready[c]) begin
        Gop g = cur_gop[c];
        g.issue = cycle;
        g.u.next_step++;
        shape_count[g.u.shape]++;
        if (g.u.rdm) masked_count++;
        if (g.u.z1 || g.u.z2 || g.u.zold || g.u.zm) zero_count++;
        if (g.u.deps.size() > 0) chained_count++;
        for (int l = 0; l < 4; l++) startq[l][c].push_back(g);
        if (measuring) mix_gops++;
      end
    end

    // functional-unit starts and results
    for (int l = 0; l < 4; l++) begin
      for (int c = 0; c < NCLS; c++) begin
        while (res_due[l][c].size() > 0 && res_due[l][c][0] == cycle) begin
          Gop g = resq[l][c].pop_front();
          void'(res_due[l][c].pop_front());
          g.res[l]  = fu_res[l][c];
          g.bits[l] = fu_bits[l][c];
          if (fu_vxsat[l][c] === 1'b1) g.u.vxsat = 1'b1;
          result_done(g, l);
        end
        if (fu_valid[l][c]) begin
          if (startq[l][c].size() == 0) begin
            errors++;
            $display("ERROR cycle %0d lane %0d class %0d: start with no group-op", cycle, l, c);
          end else begin
            Gop g = null;
            foreach (startq[l][c][i]) begin
              if (g == null && check_start(startq[l][c][i], l, c, 0)) begin
                g = startq[l][c][i];
                startq[l][c].delete(i);
              end
            end
            // A group-op killed before its placement is dropped and never starts.
            while (g == null && startq[l][c].size() > 1 && startq[l][c][0].u.killed)
            void'(startq[l][c].pop_front());
            if (g == null) begin
              g = startq[l][c].pop_front();
              void'(check_start(g, l, c, 1));
            end
            if (l == 3 && g.step == g.u.nsteps - 1) g.u.last_start3 = cycle;
            if (l == 0 && measuring) begin
              start_delay_sum += cycle - g.issue;
              start_count++;
              if (directed && g.u.deps.size() > 0) begin
                int gap = cycle - (wake_cycle[g.p1][g.g1] + 2);
                if (gap > combo_gap) combo_gap = gap;
              end
              if (mix_kind == 2 && g.u.deps.size() > 0) begin
                int gap = cycle - (wake_cycle[g.p1][g.g1] + 2);
                chain_gap_sum += gap;
                chain_count++;
                if (gap > chain_gap_max) chain_gap_max = gap;
              end
            end
            if (g.u.divide) begin
              standin_start(g, l, c);
            end else begin
              resq[l][c].push_back(g);
              res_due[l][c].push_back(cycle + LAT[c]);
            end
          end
        end
      end
    end

    // completion events
    for (int c = 0; c < NCLS; c++) begin
      if (rdone_valid[c]) begin
        Uop u = find_uop(c, rdone_rob[c*5+:5]);
        if (u == null && killed_lately(c, rdone_rob[c*5+:5])) begin
        end else if (u == null || u.rdone_seen || u.last_start3 < 0 || u.last_start3 > cycle) begin
          errors++;
          $display("ERROR cycle %0d class %0d: unexpected rdone rob %0d", cycle, c,
                   rdone_rob[c*5+:5]);
        end else begin
          u.rdone_seen  = 1;
          u.rdone_cycle = cycle;
        end
      end
      if (done_valid[c]) begin
        Uop u = find_uop(c, done_rob[c*5+:5]);
        if (u == null && killed_lately(c, done_rob[c*5+:5])) begin
        end else if (u == null || u.done_seen || u.writes_seen != 16) begin
          errors++;
          $display("ERROR cycle %0d class %0d: unexpected done rob %0d (writes %0d)", cycle, c,
                   done_rob[c*5+:5], (u == null) ? -1 : u.writes_seen);
        end else begin
          // done comes four cycles after the last write in lane-0 time, or later only while the
          // class's port carries other done reports, in either order with reads-done; divides
          // are always held to it, other classes with +check_done_timing
          int due = u.last_write + 4;
          while (due < cycle && done_port_busy[c].exists(due)) due++;
          if ((u.divide || check_done_timing) &&
              (cycle < u.last_write + 4 || cycle > due)) begin
            errors++;
            $display("ERROR cycle %0d class %0d: done of rob %0d, last write %0d, rdone %0d",
                     cycle, c, u.rob, u.last_write, u.rdone_cycle);
          end
          u.done_seen = 1;
          done_count++;
          done_port_busy[c][cycle] = 1;
          if (done_vxsat[c] !== u.vxsat || done_fflags[c*5+:5] !== u.fflags) begin
            errors++;
            $display("ERROR cycle %0d class %0d: done flags of rob %0d", cycle, c, u.rob);
          end
        end
      end
    end

    // bank writes
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 4; b++) begin
        if (bank_we[l][b]) begin
          int p = bank_waddr[l][b];
          int g = (b - p) & 3;
          int key = p * 16 + g * 4 + l;
          if (mix_mode && l == 0) mix_writes++;
          if (expq[key].size() == 0) begin
            if (!(state[p] == SPENT && kill_cycle_of[p] + KILL_LAG >= cycle)) begin
              errors++;
              $display("ERROR cycle %0d lane %0d: unexpected write preg %0d group %0d", cycle, l,
                       p, g);
            end
            // a late write of a killed micro-op still changes the bank
            rf[p][g][l*64+:64] = (rf[p][g][l*64+:64] & ~bank_wmask[l][b]) |
                                 (bank_wdata[l][b] & bank_wmask[l][b]);
          end else begin
            Exp e = expq[key].pop_front();
            if (e.mask !== bank_wmask[l][b] || (bank_wdata[l][b] & e.mask) !== (e.data & e.mask))
            begin
              errors++;
              $display("ERROR cycle %0d lane %0d: write preg %0d group %0d exp %h/%h seen %h/%h",
                       cycle, l, p, g, e.data, e.mask, bank_wdata[l][b], bank_wmask[l][b]);
            end
            rf[p][g][l*64+:64] = (rf[p][g][l*64+:64] & ~e.mask) | (e.data & e.mask);
            if (e.uid >= 0) all_uops[e.uid].writes_seen++;
            // A narrowing step can write lanes 2 and 3 only, so every lane counts, taken back to
            // lane-0 time.
            if (e.uid >= 0 && cycle - l > all_uops[e.uid].last_write)
              all_uops[e.uid].last_write = cycle - l;
            for (int d = 0; d < 2; d++) begin
              if (e.uid >= 0 && div_uid[l][d] == e.uid) begin
                div_uid[l][d] = -1;
                div_write_count++;
              end
            end
            if (l == 0 && e.final_ && wake_cycle[p][g] != cycle - 2) begin
              errors++;
              $display(
                  "ERROR cycle %0d: write preg %0d group %0d without wake 2 cycles before (wake %0d)",
                  cycle, p, g, wake_cycle[p][g]);
            end
          end
        end
      end
    end

    // wakeups
    for (int b = 0; b < 4; b++) begin
      if (wake_valid[b]) begin
        int p = wake_preg[b*6+:6];
        int g = wake_group[b*2+:2];
        if (((p + g) & 3) != b) begin
          errors++;
          $display("ERROR cycle %0d: wake on port %0d for preg %0d group %0d", cycle, b, p, g);
        end
        if (state[p] == SPENT && cycle > kill_cycle_of[p] + KILL_LAG) begin
          errors++;
          $display("ERROR cycle %0d: wake of killed preg %0d group %0d", cycle, p, g);
        end
        wake_count[p][g]++;
        wake_cycle[p][g] = cycle;
        rdy_at[p][g] = cycle;
        if (wake_count[p][g] != 1) begin
          errors++;
          $display("ERROR cycle %0d: preg %0d group %0d woken %0d times", cycle, p, g,
                   wake_count[p][g]);
        end
      end
    end

    // central reads
    for (int port = 0; port < 3; port++) begin
      if (rd_resp_valid[port]) begin
        if (crd_cycle[port].size() == 0) begin
          errors++;
          $display("ERROR cycle %0d: read response on port %0d with none pending", cycle, port);
        end else begin
          // No write reaches a group between its read and the response, so rf holds the value read.
          int p = crd_preg[port].pop_front();
          int g = crd_group[port].pop_front();
          bit zero = crd_zero[port].pop_front();
          logic [255:0] d = zero ? 256'd0 : rf[p][g];
          int t = crd_cycle[port].pop_front();
          bit whole = (port == 2) ? crd_whole.pop_front() : 1'b0;
          logic [767:0] upper = zero ? 768'd0 : {rf[p][3], rf[p][2], rf[p][1]};
          readers[p]--;
          if (whole && upper !== rd_resp_upper) begin
            errors++;
            $display("ERROR cycle %0d: whole read of preg %0d, groups 1 to 3", cycle, p);
          end
          if (d !== rd_resp_data[port] || cycle - t != RD_LATENCY - (port == 2)) begin
            errors++;
            $display("ERROR cycle %0d port %0d: read data or latency (%0d)", cycle, port,
                     cycle - t);
          end
        end
      end
      if (rd_valid[port] && rd_ready[port]) begin
        crd_preg[port].push_back(rd_preg[port]);
        crd_group[port].push_back(rd_group[port]);
        crd_zero[port].push_back(rd_zero[port]);
        crd_cycle[port].push_back(cycle);
        if (port == 2) crd_whole.push_back(rd_whole);
        if (port == 2 && rd_whole) rd_whole_count++;
        rd_taken[port] = 1'b1;
        central_rd_count++;
      end
    end

    // skew chain
    common_hist.push_front(common_of(0));
    if (common_hist.size() > 4) void'(common_hist.pop_back());
    for (int l = 1; l < 4; l++) begin
      if (common_hist.size() > l) begin
        logic [`BV_LCMD_COMMON_W-1:0] exp_c = common_hist[l];
        logic [`BV_LCMD_COMMON_W-1:0] seen = common_of(l);
        for (int b = 0; b < 4; b++) begin
          int en = `BV_LCMD_WR_LSB + b * `BV_LWR_W;
          if (exp_c[en] && !seen[en]) exp_c[en] = 1'b0;
        end
        if (seen !== exp_c) begin
          errors++;
          $display("ERROR cycle %0d: lane %0d command differs from lane 0 %0d cycles earlier",
                   cycle, l, l);
        end
      end
    end

    standin_update();
    if (mix_mode && measuring) begin
      for (int c = 0; c < 3; c++) begin
        if (gop_valid[c] && !gop_ready[c]) mix_stall++;
      end
    end
    if (mix_mode) begin
      mix_cycles++;
      for (int b = 0; b < 4; b++) if (bank_re[0][b]) mix_reads++;
    end
  endtask

  // STIMULUS

  function automatic int pick_stable();
    int tries = 0;
    int p;
    do begin
      p = $urandom_range(63);
      tries++;
    end while (state[p] != STABLE && tries < 200);
    if (state[p] != STABLE) return -1;
    return p;
  endfunction

  function automatic int pick_free();
    int list[$];
    for (int p = 0; p < 64; p++)
    if (state[p] == FREE && free_at[p] <= cycle && readers[p] == 0) list.push_back(p);
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size()-1)];
  endfunction

  function automatic void set_fresh(int p);
    state[p] = FRESH;
    for (int g = 0; g < 4; g++) begin
      rdy_at[p][g] = 1 << 30;
      wake_count[p][g] = 0;
      wake_cycle[p][g] = -10;
    end
  endfunction

  function automatic Uop new_uop(int c);
    Uop u = new();
    int shape_pick = $urandom_range(99);
    u.id  = next_id++;
    u.cls = c;
    for (int tries = 0; tries < 32; tries++) begin
      bit used = 0;
      foreach (active[i]) if (active[i].rob == next_rob) used = 1;
      if (!used) break;
      next_rob = (next_rob + 1) % 32;
    end
    u.rob = next_rob;
    next_rob = (next_rob + 1) % 32;
    u.shape = `BV_SHAPE_ELEM;
    if (c != 1 && shape_pick < 12) u.shape = `BV_SHAPE_MASKGEN;
    else if (shape_pick < 24) u.shape = `BV_SHAPE_WIDEN;
    else if (shape_pick < 32) u.shape = `BV_SHAPE_WIDEN_W;
    else if (c == 0 && shape_pick < 42) u.shape = `BV_SHAPE_NARROW;
    else if (c == 0 && shape_pick < 50) u.shape = `BV_SHAPE_EXT;
    foreach (active[i])
    if (active[i].cls == c && active[i].shape == `BV_SHAPE_MASKGEN && u.shape == `BV_SHAPE_MASKGEN)
      u.shape = `BV_SHAPE_ELEM;
    u.sew = $urandom_range(3);
    if (u.shape == `BV_SHAPE_WIDEN || u.shape == `BV_SHAPE_WIDEN_W || u.shape == `BV_SHAPE_NARROW)
      u.sew = $urandom_range(2);
    u.fl = 1;
    if (u.shape == `BV_SHAPE_EXT) begin
      u.sew = $urandom_range(1, 3);
      u.fl  = $urandom_range(1, u.sew);
    end
    u.k = $urandom_range(7);
    u.nsrc = 1;
    if (u.shape == `BV_SHAPE_MASKGEN) begin
      u.nsrc = 1 << $urandom_range(3);
      u.k = 0;
    end
    u.nsteps = (u.shape == `BV_SHAPE_NARROW) ? 8 : (u.shape == `BV_SHAPE_MASKGEN) ? 4 * u.nsrc : 4;
    begin
      int elems = (u.shape == `BV_SHAPE_MASKGEN) ? u.nsrc * (128 >> u.sew) : 8 * (128 >> uop_ewl(
          u
      ));
      u.vl = $urandom_range(3) == 0 ? elems : $urandom_range(elems);
      u.vstart = $urandom_range(3) == 0 ? $urandom_range(u.vl) : 0;
      if (u.vl > 1024) u.vl = 1024;
    end
    u.rd1 = $urandom_range(3) != 0;
    u.rd2 = (u.shape != `BV_SHAPE_ELEM) || $urandom_range(5) != 0;
    if (u.shape == `BV_SHAPE_EXT) u.rd1 = 0;
    u.rdold = 1;
    u.rdm = $urandom_range(2) == 0;
    u.z1 = $urandom_range(9) == 0;
    u.z2 = $urandom_range(9) == 0;
    u.zold = $urandom_range(9) == 0;
    u.zm = $urandom_range(9) == 0;
    u.mask_data = 0;
    u.insn = {6'b000000, ~u.rdm, 5'($urandom), 5'($urandom), `BV_OPIVV, 5'($urandom), `BV_OP_V};
    if (u.rdm && $urandom_range(3) == 0 && u.shape == `BV_SHAPE_ELEM && c == 0) begin
      u.insn[`BV_FUNCT6] = `BV_F6_VADC;
      u.mask_data = 1;
    end
    if (u.shape == `BV_SHAPE_EXT) begin
      u.insn[`BV_FUNCT3] = `BV_OPMVV;
      u.insn[`BV_FUNCT6] = `BV_F6_VXUNARY0;
      u.insn[19:15] = (u.fl == 1) ? `BV_VXUNARY0_VZEXT_VF2 : (u.fl == 2) ? `BV_VXUNARY0_VZEXT_VF4 :
                                                                          `BV_VXUNARY0_VZEXT_VF8;
    end
    // Some multiply-class and FP micro-ops are divides, which run on the iterative units.
    if (c != 0 && u.shape == `BV_SHAPE_ELEM && $urandom_range(5) == 0) begin
      u.divide = 1;
      if (c == 1) begin
        u.insn[`BV_FUNCT3] = `BV_OPMVV;
        u.insn[`BV_FUNCT6] = {4'b1000, 2'($urandom)};
      end else begin
        u.sew = $urandom_range(1, 3);
        case ($urandom_range(
            2
        ))
          0: begin
            u.insn[`BV_FUNCT3] = `BV_OPFVV;
            u.insn[`BV_FUNCT6] = 6'b100000;
          end
          1: begin
            u.insn[`BV_FUNCT3] = `BV_OPFVF;
            u.insn[`BV_FUNCT6] = 6'b100001;
          end
          default: begin
            u.insn[`BV_FUNCT3] = `BV_OPFVV;
            u.insn[`BV_FUNCT6] = 6'b010011;
            u.insn[`BV_VS1] = 5'd0;
          end
        endcase
      end
    end
    u.scalar = {$urandom, $urandom};
    u.rm = $urandom_range(7);
    u.last_start3 = -1;
    u.kill_at = 1 << 30;
    return u;
  endfunction

  // A stable register in a bank other than those of registers a and b
  function automatic int pick_stable_apart(int a, int b);
    for (int tries = 0; tries < 64; tries++) begin
      int p = pick_stable();
      if (p >= 0 && p % 4 != a % 4 && p % 4 != b % 4) return p;
    end
    return -1;
  endfunction

  // Source registers come from stable ones or from results still being written.
  function automatic int pick_source(Uop u);
    if (!mix_mode && $urandom_range(3) == 0) begin
      Uop cands[$];
      foreach (active[i])
      if (!active[i].killed && active[i].id != u.id && state[active[i].pd] == FRESH)
        cands.push_back(active[i]);
      if (cands.size() > 0) begin
        Uop pu = cands[$urandom_range(cands.size()-1)];
        u.deps.push_back(pu.id);
        return pu.pd;
      end
    end
    return pick_stable();
  endfunction

  function automatic bit start_uop(int c);
    Uop u = new_uop(c);
    int pd = pick_free();
    if (pd < 0) return 0;
    if (mix_mode) begin
      u.divide = 0;
      u.insn[`BV_FUNCT6] = 6'b000000;
      u.insn[`BV_FUNCT3] = `BV_OPIVV;
      u.shape = `BV_SHAPE_ELEM;
      u.nsteps = 4;
      u.sew = 3;
      u.vl = 1024;
      u.vstart = 0;
      u.rdm = 0;
      u.rdold = (mix_kind != 0 && c == 2);
      u.rd1 = (mix_kind == 0) ? (c == 0) : (c == 2);
      u.rd2 = (mix_kind == 0) ? 1'b1 : (c == 2);
      u.z1 = 0;
      u.z2 = 0;
      u.zold = 0;
      u.insn[25] = 1'b1;
    end
    for (int i = 0; i < u.nsrc; i++) begin
      u.p1[i] = pick_source(u);
      u.p2[i] = pick_source(u);
      if (u.p1[i] < 0 || u.p2[i] < 0) return 0;
    end
    if (u.shape == `BV_SHAPE_NARROW) begin
      u.p2[1] = pick_source(u);
      if (u.p2[1] < 0) return 0;
    end
    // The chained stream takes vs1 from the youngest result still being written. Its three
    // sources sit in different banks, because three reads of one bank cannot fit two cycles.
    if (mix_mode && mix_kind == 2) begin
      for (int i = active.size() - 1; i >= 0; i--) begin
        if (active[i].cls == c && !active[i].killed && state[active[i].pd] == FRESH) begin
          u.p1[0] = active[i].pd;
          u.deps.push_back(active[i].id);
          break;
        end
      end
      u.p2[0] = pick_stable_apart(u.p1[0], u.p1[0]);
      u.pold  = pick_stable_apart(u.p1[0], u.p2[0]);
      if (u.p2[0] < 0 || u.pold < 0) return 0;
    end else begin
      u.pold = pick_source(u);
    end
    u.pm = pick_source(u);
    if (u.pold < 0 || u.pm < 0) return 0;
    u.pd = pd;
    set_fresh(pd);
    for (int i = 0; i < u.nsrc; i++) begin
      readers[u.p1[i]]++;
      readers[u.p2[i]]++;
    end
    readers[u.p2[1]]++;
    readers[u.pold]++;
    readers[u.pm]++;
    active.push_back(u);
    all_uops[u.id] = u;
    return 1;
  endfunction

  function automatic bit group_ready(int p, int g, bit z);
    return z || rdy_at[p][g] <= cycle;
  endfunction

  function automatic bit step_ready(Uop u, int s);
    int p1, g1, p2, g2, gd;
    int mg = step_base(u, s) / 256;
    step_groups(u, s, p1, g1, p2, g2, gd);
    if (u.rd1 && !group_ready(p1, g1, u.z1)) return 0;
    if (u.rd2 && !group_ready(p2, g2, u.z2)) return 0;
    if (u.rdm && !group_ready(u.pm, mg, u.zm)) return 0;
    if (u.rdold) for (int g = 0; g < 4; g++) if (!group_ready(u.pold, g, u.zold)) return 0;
    return 1;
  endfunction

  // READ-AHEAD DESCRIPTORS
  // Each class shows its oldest element-wise micro-op with no group-op sent. An operand is
  // named ready a cycle after the wake of its last group, as the queue's register does.
  function automatic bit whole_ready(int p, bit z);
    if (z) return 0;
    for (int g = 0; g < 4; g++) if (rdy_at[p][g] > cycle - 1) return 0;
    return 1;
  endfunction

  task automatic drive_ahead();
    ahead_valid = '0;
    ahead = '0;
    for (int c = 0; c < NCLS; c++) begin
      foreach (active[i]) begin
        Uop u = active[i];
        logic [`BV_AHD_W-1:0] d = '0;
        if (u.cls != c || u.killed || u.next_step != 0 || u.shape != `BV_SHAPE_ELEM) continue;
        d[`BV_AHD_ROB] = u.rob;
        d[`BV_AHD_IDX] = u.k;
        d[`BV_AHD_P1] = u.p1[0];
        d[`BV_AHD_Z1] = u.z1;
        d[`BV_AHD_R1] = u.rd1 && whole_ready(u.p1[0], u.z1);
        d[`BV_AHD_P2] = u.p2[0];
        d[`BV_AHD_Z2] = u.z2;
        d[`BV_AHD_R2] = u.rd2 && whole_ready(u.p2[0], u.z2);
        d[`BV_AHD_POLD] = u.pold;
        d[`BV_AHD_ZOLD] = u.zold;
        d[`BV_AHD_ROLD] = u.rdold && whole_ready(u.pold, u.zold);
        ahead_valid[c] = 1'b1;
        ahead[c*`BV_AHD_W+:`BV_AHD_W] = d;
        break;
      end
    end
  endtask

  task automatic drive();
    gop_valid = '0;
    for (int c = 0; c < NCLS; c++) begin
      Uop cands[$];
      int n_active = 0;
      foreach (active[i]) begin
        if (active[i].cls == c && !active[i].killed && active[i].next_step < active[i].nsteps) begin
          n_active++;
          if (step_ready(active[i], active[i].next_step)) cands.push_back(active[i]);
        end
      end
      if (mix_mode && !((mix_kind == 0) ? (c != 2) : (mix_kind == 1) ? (c != 1) : (c == 2)))
        continue;
      if (!stop_new && n_active < 2 && active.size() < 14 && ($urandom_range(3) != 0 || mix_mode))
        void'(start_uop(c));
      cur_gop[c] = null;
      if (cands.size() > 0 && (mix_mode || $urandom_range(4) != 0)) begin
        Gop g = new();
        g.u = cands[mix_mode?0 : $urandom_range(cands.size()-1)];
        g.step = g.u.next_step;
        step_groups(g.u, g.step, g.p1, g.g1, g.p2, g.g2, g.gd);
        // The vd field is free for the lanes, so it tags the step to keep starts apart.
        g.insn = g.u.insn;
        g.insn[`BV_VD] = g.step;
        cur_gop[c] = g;
        gop_valid[c] = 1'b1;
        gop[c*`BV_GOP_W+:`BV_GOP_W] = pack_gop(g);
      end else begin
        gop[c*`BV_GOP_W+:`BV_GOP_W] = {`BV_GOP_W{1'b1}};
      end
    end
  endtask

  // Central writes fill a fresh register one group at a time, some groups in several parts.
  int cw_preg [2] = '{-1, -1};
  int cw_group[2];
  int cw_parts[2];

  // A fresh group whose wake has been seen: its last write may still be on the way to the bank.
  function automatic bit pick_announced(output int p, output int g);
    for (int tries = 0; tries < 16; tries++) begin
      p = $urandom_range(63);
      g = $urandom_range(3);
      if (state[p] == FRESH && wake_count[p][g] == 1 && rdy_at[p][g] <= cycle) return 1;
    end
    return 0;
  endfunction

  // A request is held until it is taken, which must happen within twice the booking horizon.
  localparam RD_WAIT_MAX = 2 * `BV_SEQ_HORIZON;

  task automatic drive_central();
    if (mix_mode && mix_kind == 3) begin
      drive_stream();
      return;
    end
    for (int port = 0; port < 3; port++) begin
      if (rd_valid[port] && !rd_taken[port]) begin
        rd_wait[port]++;
        if (rd_wait[port] > rd_wait_max) rd_wait_max = rd_wait[port];
        if (rd_wait[port] == RD_WAIT_MAX) begin
          errors++;
          $display(
              "ERROR cycle %0d: read on port %0d of preg %0d group %0d zero %0b not taken in %0d cycles",
              cycle, port, rd_preg[port], rd_group[port], rd_zero[port], RD_WAIT_MAX);
        end
        continue;
      end
      rd_valid[port] = 1'b0;
      rd_taken[port] = 1'b0;
      rd_wait[port]  = 0;
      if (!mix_mode && !stop_new && $urandom_range(3) == 0) begin
        int p, g;
        bit found;
        if ($urandom_range(2) == 0) begin
          found = pick_announced(p, g);
          if (found) rd_fresh_count++;
        end else begin
          p = pick_stable();
          g = $urandom_range(3);
          found = (p >= 0);
        end
        // steer half of the requests onto the bank another port is asking for
        if (found && port > 0 && rd_valid[port-1] && $urandom_range(
                1
            ) == 0 && state[p] == STABLE) begin
          g = (((rd_preg[port-1] + rd_group[port-1]) & 3) - p) & 3;
          rd_clash_count++;
        end
        if (found) begin
          readers[p]++;
          rd_valid[port] = 1'b1;
          rd_preg[port]  = p;
          rd_group[port] = g;
          rd_zero[port]  = $urandom_range(7) == 0;
          // a quarter of the permute port's reads of settled registers take all four groups
          if (port == 2) begin
            rd_whole = state[p] == STABLE && $urandom_range(3) == 0;
            if (rd_whole) rd_group[port] = 2'd0;
          end
        end
      end
    end
    for (int port = 0; port < 2; port++) begin
      wr_valid[port] = 1'b0;
      if (directed && port == 0 && dir_wr_preg.size() > 0) begin
        wr_valid[0] = 1'b1;
        wr_preg[0] = dir_wr_preg[0];
        wr_group[0] = dir_wr_group[0];
        wr_data[0] = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        wr_strb[0] = 32'hffffffff;
        wr_final[0] = 1'b1;
      end
      if (mix_mode) continue;
      if (cw_preg[port] < 0 && !stop_new && $urandom_range(15) == 0) begin
        cw_preg[port] = pick_free();
        if (cw_preg[port] >= 0) begin
          set_fresh(cw_preg[port]);
          cw_group[port] = 0;
          cw_parts[port] = $urandom_range(1, 3);
        end
      end
      if (cw_preg[port] >= 0 && $urandom_range(2) != 0) begin
        wr_valid[port] = 1'b1;
        wr_preg[port] = cw_preg[port];
        wr_group[port] = cw_group[port];
        wr_data[port] = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        wr_strb[port] = (cw_parts[port] == 1) ? 32'hffffffff : $urandom;
        wr_final[port] = (cw_parts[port] == 1);
      end
    end
  endtask

  // The load port asks for the four groups of one stable register after another, a new
  // request in the cycle after each is taken, as the load unit reads index registers.
  task automatic drive_stream();
    if (rd_valid[0] && !rd_taken[0]) begin
      rd_wait[0]++;
      if (measuring && rd_wait[0] > stream_wait_max) stream_wait_max = rd_wait[0];
      return;
    end
    if (rd_taken[0] && measuring) stream_reads++;
    rd_valid[0] = 1'b0;
    rd_taken[0] = 1'b0;
    rd_wait[0]  = 0;
    if (stop_new) return;
    if (stream_preg < 0 || stream_group == 4) begin
      stream_preg  = pick_stable();
      stream_group = 0;
      if (stream_preg < 0) return;
    end
    readers[stream_preg]++;
    rd_valid[0] = 1'b1;
    rd_preg[0]  = stream_preg;
    rd_group[0] = stream_group;
    rd_zero[0]  = 1'b0;
    stream_group++;
  endtask

  task automatic central_accepts();
    for (int port = 0; port < 2; port++) begin
      if (wr_valid[port] && wr_ready[port]) begin
        int p = wr_preg[port];
        int g = wr_group[port];
        central_wr_count++;
        for (int l = 0; l < 4; l++) begin
          logic [63:0] m;
          for (int i = 0; i < 64; i++) m[i] = wr_strb[port][l*8+i/8];
          push_exp(p, g, l, wr_data[port][l*64+:64], m, wr_final[port], -1);
        end
        if (directed) begin
          void'(dir_wr_preg.pop_front());
          void'(dir_wr_group.pop_front());
          continue;
        end
        cw_parts[port]--;
        if (cw_parts[port] == 0) begin
          cw_group[port]++;
          cw_parts[port] = $urandom_range(1, 3);
          if (cw_group[port] == 4) begin
            cw_preg[port] = -1;
            pending_stable.push_back(p);
          end
        end
      end
    end
  endtask

  // Registers become sources once every group is written and announced.
  task automatic retire();
    for (int i = pending_stable.size() - 1; i >= 0; i--) begin
      int p = pending_stable[i];
      bit ok = 1;
      for (int g = 0; g < 4; g++) begin
        if (rdy_at[p][g] > cycle) ok = 0;
        for (int l = 0; l < 4; l++) if (expq[p*16+g*4+l].size() != 0) ok = 0;
      end
      if (ok) begin
        state[p] = STABLE;
        pending_stable.delete(i);
      end
    end
    for (int i = active.size() - 1; i >= 0; i--) begin
      Uop u = active[i];
      if (u.done_seen && (u.rdone_seen || (u.killed && cycle > u.kill_at + KILL_LAG))) begin
        for (int g = 0; g < 4; g++) begin
          if (wake_count[u.pd][g] != 1) begin
            errors++;
            $display("ERROR uop %0d: preg %0d group %0d woken %0d times", u.id, u.pd, g,
                     wake_count[u.pd][g]);
          end
        end
        release_sources(u);
        state[u.pd] = STABLE;
        active.delete(i);
      end else if (u.killed && cycle > u.kill_at + 40) begin
        release_sources(u);
        state[u.pd]   = FREE;
        free_at[u.pd] = cycle;
        active.delete(i);
      end
    end
    // keep a free pool by letting old stable registers go
    begin
      int nfree = 0;
      for (int p = 0; p < 64; p++) if (state[p] == FREE) nfree++;
      for (int tries = 0; tries < 8 && nfree < 12; tries++) begin
        int p = $urandom_range(63);
        if (state[p] == STABLE && readers[p] == 0) begin
          state[p]   = FREE;
          free_at[p] = cycle;
          nfree++;
        end
      end
    end
  endtask

  function automatic void release_sources(Uop u);
    for (int i = 0; i < u.nsrc; i++) begin
      readers[u.p1[i]]--;
      readers[u.p2[i]]--;
    end
    readers[u.p2[1]]--;
    readers[u.pold]--;
    readers[u.pm]--;
  endfunction

  // KILL AND RESET
  task automatic pick_kill();
    kill = 1'b0;
    kill_mask = '0;
    if (mix_mode || active.size() < 3 || $urandom_range(60) != 0) return;
    begin
      Uop victim = active[$urandom_range(active.size()-1)];
      bit changed = 1;
      int ids[$];
      if (victim.killed || victim.done_seen) return;
      ids.push_back(victim.id);
      while (changed) begin
        changed = 0;
        foreach (active[i]) begin
          foreach (active[i].deps[j]) begin
            if (active[i].deps[j] inside {ids} && !(active[i].id inside {ids})) begin
              ids.push_back(active[i].id);
              changed = 1;
            end
          end
        end
      end
      foreach (ids[i]) kill_mask[all_uops[ids[i]].rob] = 1'b1;
      kill = 1'b1;
    end
  endtask

  task automatic apply_kill();
    if (!kill) return;
    kill_count++;
    foreach (active[i]) begin
      // A micro-op that is done but not yet reads-done loses its reads-done to the kill.
      if (kill_mask[active[i].rob] && active[i].done_seen && !active[i].rdone_seen &&
          !active[i].killed) begin
        active[i].killed  = 1;
        active[i].kill_at = cycle;
      end
      if (kill_mask[active[i].rob] && !active[i].done_seen && !active[i].killed) begin
        Uop u = active[i];
        u.killed = 1;
        u.kill_at = cycle;
        state[u.pd] = SPENT;
        for (int l = 0; l < 4; l++)
        for (int d = 0; d < 2; d++) if (div_uid[l][d] == u.id) div_uid[l][d] = -1;
        kill_cycle_of[u.pd] = cycle;
        for (int g = 0; g < 4; g++)
        for (int l = 0; l < 4; l++) begin
          for (int e = expq[u.pd*16+g*4+l].size() - 1; e >= 0; e--)
          if (expq[u.pd*16+g*4+l][e].uid == u.id) expq[u.pd*16+g*4+l].delete(e);
        end
      end
    end
  endtask

  task automatic model_reset();
    for (int l = 0; l < 4; l++) for (int d = 0; d < 2; d++) div_uid[l][d] = -1;
    foreach (active[i]) begin
      state[active[i].pd]   = FREE;
      free_at[active[i].pd] = cycle + 40;
    end
    active.delete();
    for (int l = 0; l < 4; l++)
      for (int c = 0; c < 3; c++) begin
        startq[l][c].delete();
        resq[l][c].delete();
        res_due[l][c].delete();
      end
    for (int i = 0; i < 1024; i++) expq[i].delete();
    for (int port = 0; port < 3; port++) begin
      crd_preg[port].delete();
      crd_group[port].delete();
      crd_zero[port].delete();
      crd_cycle[port].delete();
      crd_whole.delete();
      rd_taken[port] = 1'b0;
      rd_wait[port]  = 0;
    end
    for (int port = 0; port < 2; port++) begin
      if (cw_preg[port] >= 0) begin
        state[cw_preg[port]]   = FREE;
        free_at[cw_preg[port]] = cycle + 40;
      end
      cw_preg[port] = -1;
    end
    foreach (pending_stable[i]) state[pending_stable[i]] = FREE;
    pending_stable.delete();
    for (int p = 0; p < 64; p++) begin
      readers[p] = 0;
      if (state[p] == SPENT) state[p] = FREE;
    end
    common_hist.delete();
  endtask

  // CHAINING OVER BANK PHASES
  // Two consecutive FP micro-ops chained on a load-like stream that writes X then Y one group a
  // cycle. Each reads its chained source, a second source and its old destination. The sweep
  // covers every bank of Y against X and of each micro-op's other two registers against its
  // chained source (4^5 cases), and every chained group must start within two cycles of its write.
  function automatic Uop chain_uop(int p1, int p2, int pold, int pd, int producer);
    Uop u = new();
    u.id = next_id++;
    u.cls = 2;
    u.rob = next_rob;
    next_rob = (next_rob + 1) % 32;
    u.shape = `BV_SHAPE_ELEM;
    u.sew = 3;
    u.vl = 1024;
    u.vstart = 0;
    u.k = 0;
    u.nsrc = 1;
    u.nsteps = 4;
    u.fl = 1;
    u.insn = {6'b000000, 1'b1, 5'd0, 5'd0, `BV_OPIVV, 5'd0, `BV_OP_V};
    u.rd1 = 1;
    u.rd2 = 1;
    u.rdold = 1;
    u.p1[0] = p1;
    u.p2[0] = p2;
    u.p2[1] = p2;
    u.pold = pold;
    u.pm = p2;
    u.pd = pd;
    u.last_start3 = -1;
    u.kill_at = 1 << 30;
    u.deps.push_back(producer);
    readers[p1]++;
    readers[p2] += 2;
    readers[pold]++;
    readers[p2]++;
    active.push_back(u);
    all_uops[u.id] = u;
    return u;
  endfunction

  localparam CHAIN_LEAD = 8;

  task automatic chain_phases();
    int late_cases = 0;
    int worst = 0;
    int cases = 0;
    stop_new = 1;
    directed = 1;
    mix_mode = 1;
    mix_kind = 2;
    for (int code = 0; code < 1024; code++) begin
      int x = 40 + 4 * (code % 2);
      int y = 48 + (code % 4);
      int a = 0 + ((code / 4) % 4);
      int b = 8 + ((code / 16) % 4);
      int c2 = 16 + ((code / 64) % 4);
      int d = 24 + ((code / 256) % 4);
      int pd0 = 52 + ((code / 4) % 4);
      int pd1 = 56 + ((code / 16) % 4);
      int t = 0;
      Uop u0, u1;
      set_fresh(x);
      set_fresh(y);
      set_fresh(pd0);
      set_fresh(pd1);
      u0 = chain_uop(x, a, b, pd0, -1);
      u1 = chain_uop(y, c2, d, pd1, -1);
      // The loaded data comes CHAIN_LEAD cycles after the micro-ops, as memory answers later.
      for (int i = 0; i < CHAIN_LEAD; i++) step_cycle(1);
      t = CHAIN_LEAD;
      for (int g = 0; g < 4; g++) begin
        dir_wr_preg.push_back(x);
        dir_wr_group.push_back(g);
      end
      for (int g = 0; g < 4; g++) begin
        dir_wr_preg.push_back(y);
        dir_wr_group.push_back(g);
      end
      combo_gap = 0;
      measuring = 1;
      while ((active.size() > 0 || dir_wr_preg.size() > 0) && t < 300) begin
        step_cycle(1);
        t++;
      end
      measuring = 0;
      if (active.size() > 0) begin
        errors++;
        $display("ERROR case %0d: micro-ops not done", code);
        break;
      end
      cases++;
      if (combo_gap > worst) worst = combo_gap;
      if (combo_gap > 2) begin
        late_cases++;
        if (late_cases <= 16)
          $display(
              "  late case: x%%4 %0d y%%4 %0d | %0d %0d | %0d %0d -> write to start %0d",
              x % 4,
              y % 4,
              a % 4,
              b % 4,
              c2 % 4,
              d % 4,
              combo_gap
          );
      end
      state[x]   = FREE;
      state[y]   = FREE;
      state[pd0] = FREE;
      state[pd1] = FREE;
      for (int i = 0; i < 4; i++) step_cycle(1);
    end
    $display("MEASURE chain_phases cases=%0d late=%0d worst_write_to_start=%0d", cases, late_cases,
             worst);
    if (late_cases > 0) begin
      errors++;
      $display("ERROR: chained starts later than two cycles after the write in %0d cases",
               late_cases);
    end
    directed = 0;
    mix_mode = 0;
    stop_new = 0;
  endtask

  // MAIN
  int reset_at;
  int total_cycles;

  task automatic step_cycle(bit do_drive);
    @(posedge clk);
    cycle++;
    if (!rst) begin
      monitor();
      apply_kill();
      central_accepts();
    end
    retire();
    @(negedge clk);
    if (do_drive && !rst) begin
      drive();
      drive_ahead();
      drive_central();
      pick_kill();
    end else begin
      gop_valid = '0;
      ahead_valid = '0;
      rd_valid = '0;
      wr_valid = '0;
      kill = 1'b0;
    end
  endtask

  task automatic drain();
    int t = 0;
    stop_new = 1;
    while ((active.size() > 0 || cw_preg[0] >= 0 || cw_preg[1] >= 0 || (rd_valid & ~rd_taken) != 0 ||
            !idle) && t < 3000) begin
      step_cycle(1);
      t++;
    end
    for (int i = 0; i < 4; i++) step_cycle(0);
    if (active.size() > 0 || !idle) begin
      errors++;
      $display("ERROR cycle %0d: not drained (%0d micro-ops left, idle %0b)", cycle, active.size(),
               idle);
      foreach (active[i])
      $display(
          "  uop %0d class %0d shape %0d step %0d/%0d rdone %0b done %0b writes %0d",
          active[i].id,
          active[i].cls,
          active[i].shape,
          active[i].next_step,
          active[i].nsteps,
          active[i].rdone_seen,
          active[i].done_seen,
          active[i].writes_seen
      );
    end
    for (int i = 0; i < 1024; i++) begin
      if (expq[i].size() != 0) begin
        errors++;
        $display("ERROR: write to preg %0d group %0d lane %0d never seen", i / 16, (i / 4) % 4,
                 i % 4);
      end
    end
    stop_new = 0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    total_cycles = 4000;
    for (int l = 0; l < 4; l++) begin
      for (int d = 0; d < 2; d++) begin
        div_uid[l][d]   = -1;
        div_ready[l][d] = 1 << 30;
        div_value[l][d] = POISON;
      end
      div_flags[l] = '0;
    end
    standin_update();
    void'($value$plusargs("cycles=%d", total_cycles));
    gop_valid = '0;
    gop = '0;
    ahead_valid = '0;
    ahead = '0;
    kill = 1'b0;
    kill_mask = '0;
    rd_valid = '0;
    rd_zero = '0;
    wr_valid = '0;
    wr_final = '0;
    for (int i = 0; i < 3; i++) begin
      rd_preg[i]  = 0;
      rd_group[i] = 0;
    end
    for (int i = 0; i < 2; i++) begin
      wr_preg[i]  = 0;
      wr_group[i] = 0;
      wr_data[i]  = 0;
      wr_strb[i]  = 0;
    end
    for (int p = 0; p < 64; p++) begin
      state[p] = FREE;
      readers[p] = 0;
      free_at[p] = 0;
      kill_cycle_of[p] = -1;
      for (int g = 0; g < 4; g++) begin
        rf[p][g] = 'x;
        rdy_at[p][g] = 0;
        wake_count[p][g] = 0;
        wake_cycle[p][g] = -10;
      end
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    // fill every register through the load write port, which takes a bank only in its turn
    for (int p = 0; p < 64; p++) begin
      set_fresh(p);
      for (int g = 0; g < 4; g++) begin
        int taken_before;
        wr_valid[0] = 1'b1;
        wr_preg[0] = p;
        wr_group[0] = g;
        wr_data[0] = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        wr_strb[0] = '1;
        wr_final[0] = 1'b1;
        do begin
          taken_before = central_wr_count;
          @(posedge clk);
          cycle++;
          monitor();
          central_accepts();
          @(negedge clk);
        end while (central_wr_count == taken_before);
      end
    end
    wr_valid = '0;
    for (int i = 0; i < 8; i++) step_cycle(0);
    for (int p = 0; p < 64; p++) state[p] = (p < 40) ? STABLE : FREE;

    // random traffic with a reset in the middle
    rate_only = $test$plusargs("rate") || $test$plusargs("chain_phases") ||
                $test$plusargs("load_stream");
    reset_at  = total_cycles / 2 + $urandom_range(200);
    for (int i = 0; i < (rate_only ? 0 : total_cycles); i++) begin
      if (i == reset_at) begin
        @(negedge clk);
        rst = 1'b1;
        gop_valid = '0;
        rd_valid = '0;
        wr_valid = '0;
        kill = 1'b0;
        repeat (3) step_cycle(0);
        model_reset();
        @(negedge clk);
        rst = 1'b0;
        if (!idle) begin
          errors++;
          $display("ERROR cycle %0d: not idle after reset", cycle);
        end
      end
      step_cycle(1);
    end
    drain();

    // sustained mixed streams
    for (int kind = 0; kind < ($test$plusargs("rate") ? 3 : 0); kind++) begin
      mix_mode = 1;
      mix_kind = kind;
      for (int i = 0; i < 60; i++) step_cycle(1);
      mix_reads = 0;
      mix_writes = 0;
      mix_cycles = 0;
      mix_gops = 0;
      mix_stall = 0;
      start_delay_sum = 0;
      start_count = 0;
      measuring = 1;
      for (int i = 0; i < 400; i++) step_cycle(1);
      measuring = 0;
      // A chained FMA must start within two cycles of the write of its source group.
      if (kind == 2) begin
        $display("MEASURE mix=fp_fma_chain chained_starts=%0d write_to_start=%0.2f max=%0d",
                 chain_count, real'(chain_gap_sum) / chain_count, chain_gap_max);
        if (chain_count == 0 || chain_gap_max > 2) begin
          errors++;
          $display("ERROR: chained FMA start later than two cycles after its source write");
        end
        mix_mode = 0;
        drain();
        continue;
      end
      $display(
          "MEASURE mix=%s reads_per_cycle=%0.2f writes_per_cycle=%0.2f group_ops_per_cycle=%0.2f refused=%0d issue_to_start=%0.2f",
          kind == 0 ? "int_vv+mul_vx" : "fp_fma_vv+int_vx", real'(mix_reads) / mix_cycles,
          real'(mix_writes) / mix_cycles, real'(mix_gops) / mix_cycles, mix_stall,
          real'(start_delay_sum) / start_count);
      if (real'(mix_reads) / mix_cycles < 2.9 || real'(mix_writes) / mix_cycles < 1.9) begin
        errors++;
        $display("ERROR: sustained rate below 3 reads and 2 writes a cycle");
      end
      mix_mode = 0;
      drain();
    end

    // an FP stream of three reads a group-op beside a load-port stream of group reads
    if ($test$plusargs("load_stream")) begin
      mix_mode = 1;
      mix_kind = 3;
      for (int i = 0; i < 60; i++) step_cycle(1);
      mix_cycles = 0;
      mix_gops = 0;
      stream_reads = 0;
      stream_wait_max = 0;
      measuring = 1;
      for (int i = 0; i < 400; i++) step_cycle(1);
      measuring = 0;
      $display(
          "MEASURE mix=fp_fma_vv+load_stream group_ops_per_cycle=%0.2f load_reads_per_cycle=%0.2f longest_load_wait=%0d",
          real'(mix_gops) / mix_cycles, real'(stream_reads) / mix_cycles, stream_wait_max);
      // The clear bank phase of the load port comes round to every bank within three cycles.
      if (stream_reads == 0 || stream_wait_max > 3) begin
        errors++;
        $display("ERROR: a load-port read waited %0d cycles beside an FP stream", stream_wait_max);
      end
      mix_mode = 0;
      stream_preg = -1;
      drain();
    end

    if ($test$plusargs("chain_phases")) chain_phases();

    // register file against the model
    for (int p = 0; p < 64; p++) begin
      if (state[p] != STABLE) continue;
      for (int g = 0; g < 4; g++) begin
        for (int l = 0; l < 4; l++) begin
          if (probe(l, (p + g) % 4, p) !== rf[p][g][l*64+:64]) begin
            errors++;
            $display("ERROR: register file preg %0d group %0d lane %0d", p, g, l);
          end
        end
      end
    end

    $display("uops %0d done %0d cycles %0d", next_id, done_count, cycle);
    // Kills take a few micro-ops at a time, so most must finish; a sequencer that stops placing
    // would otherwise pass once its stuck micro-ops are killed.
    if (2 * done_count < next_id) begin
      errors++;
      $display("ERROR: only %0d of %0d micro-ops reported done", done_count, next_id);
    end
    $display("group-ops elem %0d widen %0d widen_w %0d narrow %0d maskgen %0d ext %0d",
             shape_count[`BV_SHAPE_ELEM], shape_count[`BV_SHAPE_WIDEN],
             shape_count[`BV_SHAPE_WIDEN_W], shape_count[`BV_SHAPE_NARROW],
             shape_count[`BV_SHAPE_MASKGEN], shape_count[`BV_SHAPE_EXT]);
    $display("masked %0d zero-tagged %0d chained %0d kills %0d central reads %0d writes %0d",
             masked_count, zero_count, chained_count, kill_count, central_rd_count,
             central_wr_count);
    $display(
        "central reads of announced groups %0d, steered onto a busy bank %0d, longest wait %0d",
        rd_fresh_count, rd_clash_count, rd_wait_max);
    $display("whole-register reads on the permute port %0d", rd_whole_count);
    $display("divider starts %0d, held results written %0d", div_start_count, div_write_count);
    if (errors == 0) $display("PASS tb_lane_seq seed %0d", seed);
    else $display("FAIL tb_lane_seq seed %0d errors %0d", seed, errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_lane_seq timeout");
    $finish;
  end

endmodule
