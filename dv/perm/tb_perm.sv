`include "bv_defs.vh"

module tb_perm;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer errors = 0;
  integer seed;
  integer cycle = 0;
  integer count;
  integer rd_latency;

  always @(posedge clk) cycle <= cycle + 1;

  // WATCHDOG
  // A run stops once its errors pass the report limit or it runs far past its normal length.
  localparam integer CYCLE_LIMIT = 2000000;
  always @(posedge clk) begin
    if (errors > 20 || cycle > CYCLE_LIMIT) begin
      $error("FAIL tb_perm watchdog at cycle %0d with %0d errors", cycle, errors);
      $finish;
    end
  end

  // DUT
  reg                  s_uop_valid;
  wire                 s_uop_ready;
  reg  [`BV_UOP_W-1:0] s_uop;
  reg                  s_kill;
  reg  [         31:0] s_kill_mask;
  wire                 m_rd_valid;
  reg                  m_rd_ready;
  wire [          5:0] m_rd_preg;
  wire [          1:0] m_rd_group;
  wire                 m_rd_zero;
  reg                  s_rd_valid;
  reg  [        255:0] s_rd_data;
  wire                 m_rd_whole;
  reg  [        767:0] s_rd_upper;
  wire                 m_wr_valid;
  reg                  m_wr_ready;
  wire [          5:0] m_wr_preg;
  wire [          1:0] m_wr_group;
  wire [        255:0] m_wr_data;
  wire [         31:0] m_wr_strb;
  wire                 m_wr_final;
  wire                 m_wr_old;
  wire [          5:0] m_wr_old_preg;
  wire                 m_wr_late;
  wire                 m_result_valid;
  reg                  m_result_ready;
  wire [          4:0] m_result_rob;
  wire                 m_result_fp;
  wire [         63:0] m_result_data;
  wire                 m_rdone_valid;
  wire [          4:0] m_rdone_rob;
  wire                 m_done_valid;
  wire [          4:0] m_done_rob;
  wire [          4:0] m_done_fflags;
  wire                 m_done_vxsat;
  wire                 m_idle;

  bv_perm u_dut (
      .clk           (clk),
      .rst           (rst),
      .s_uop_valid   (s_uop_valid),
      .s_uop_ready   (s_uop_ready),
      .s_uop         (s_uop),
      .s_kill        (s_kill),
      .s_kill_mask   (s_kill_mask),
      .m_rd_valid    (m_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_preg     (m_rd_preg),
      .m_rd_group    (m_rd_group),
      .m_rd_zero     (m_rd_zero),
      .s_rd_valid    (s_rd_valid),
      .m_rd_whole    (m_rd_whole),
      .s_rd_data     (s_rd_data),
      .s_rd_upper    (s_rd_upper),
      .m_wr_valid    (m_wr_valid),
      .m_wr_ready    (m_wr_ready),
      .m_wr_preg     (m_wr_preg),
      .m_wr_group    (m_wr_group),
      .m_wr_data     (m_wr_data),
      .m_wr_strb     (m_wr_strb),
      .m_wr_final    (m_wr_final),
      .m_wr_old      (m_wr_old),
      .m_wr_old_preg (m_wr_old_preg),
      .m_wr_late     (m_wr_late),
      .m_result_valid(m_result_valid),
      .m_result_ready(m_result_ready),
      .m_result_rob  (m_result_rob),
      .m_result_fp   (m_result_fp),
      .m_result_data (m_result_data),
      .m_rdone_valid (m_rdone_valid),
      .m_rdone_rob   (m_rdone_rob),
      .m_done_valid  (m_done_valid),
      .m_done_rob    (m_done_rob),
      .m_done_fflags (m_done_fflags),
      .m_done_vxsat  (m_done_vxsat),
      .m_idle        (m_idle)
  );

  // REGISTER FILE MODEL
  logic [1023:0] regs[64];
  // A whole read answers with all four groups of the register. Its groups above 0 are
  // scrambled on an ordinary read, so a unit that takes them there fails.
  logic [1023:0] pipe_data[$];
  int pipe_due[$];
  int ready_bias;

  always @(posedge clk) begin
    s_rd_valid <= 1'b0;
    if (!rst) begin
      if (m_rd_valid && m_rd_ready) begin
        if (m_rd_whole && m_rd_group != 0) fail("whole read of a group other than 0");
        if (m_rd_zero) pipe_data.push_back(1024'd0);
        else if (m_rd_whole) pipe_data.push_back(regs[m_rd_preg]);
        else pipe_data.push_back({{24{$urandom}}, regs[m_rd_preg][256*m_rd_group+:256]});
        pipe_due.push_back(cycle + rd_latency);
      end
      if (pipe_due.size() != 0 && pipe_due[0] == cycle + 1) begin
        s_rd_valid <= 1'b1;
        {s_rd_upper, s_rd_data} <= pipe_data.pop_front();
        void'(pipe_due.pop_front());
      end
    end else begin
      pipe_data.delete();
      pipe_due.delete();
    end
  end

  always @(negedge clk) begin
    m_rd_ready = ($urandom % 100) < ready_bias;
    m_wr_ready = ($urandom % 100) < ready_bias;
    m_result_ready = ($urandom % 100) < ready_bias;
  end

  // EXPECTED RESULTS
  typedef enum {
    MV_X_S,
    FMV_F_S,
    MV_S_X,
    FMV_S_F,
    CPOP,
    FIRST,
    MSBF,
    MSIF,
    MSOF,
    MLOGIC,
    RED,
    WRED,
    SLIDEUP,
    SLIDEDOWN,
    SLIDE1UP,
    SLIDE1DOWN,
    FSLIDE1UP,
    FSLIDE1DOWN,
    GATHER_VV,
    GATHER_VX,
    GATHER_VI,
    GATHER_EI16,
    COMPRESS,
    IOTA,
    FRED
  } op_t;
  localparam int OP_COUNT = 24;  // FRED runs from its vector file only

  logic [`BV_UOP_W-1:0] uop;
  op_t op;
  int sew;
  int lmul;
  int vl;
  int vstart;
  bit vm;
  int func;  // low bits of funct6
  int rob = 0;
  int pd;
  int pold;
  int p1;
  int pd_group[8];  // register r of a permute group; entry 0 is pd, pold or p1
  int pold_group[8];
  int p1_group[8];
  bit zold_group[8];
  bit z1_group[8];
  int dests;
  int p2[8];
  int pm;
  bit z1;
  bit z2;
  bit zold;
  bit zm;
  logic [63:0] scalar;

  bit has_dest;
  bit has_result;
  logic [1023:0] expect_vd;
  logic [63:0] expect_result;
  bit expect_fp;
  logic [4:0] expect_fflags = 0;

  // observed
  logic [8191:0] expect_group;
  logic [8191:0] seen_vd;
  int writes_seen[8][4];  // final writes of each group
  int group_writes;
  int source_reads;  // groups of vs2 read
  int results_seen;
  int rdone_seen;
  int done_seen;
  int start_cycle;
  int result_cycle;
  int group0_cycle;
  int last_write_cycle;
  int old_grant_cycle;  // last grant of a write that merges the old register
  bit killed;
  int kill_cycle;
  int done_at_kill;

  // The unit registers the kill and applies it to its killed bits one cycle later, so a killed
  // micro-op may still send, read, write or report in the kill cycle and the one after.
  localparam int KILL_APPLY = `BV_KILL_APPLY_CYCLES;

  // The lanes read the old register of a write with old set one cycle before they write, lane 0
  // two cycles after the grant and lane 3 five. Reads-done releases that register, so it must
  // come after the lane 3 read, one cycle later as for the lane classes.
  localparam int OLD_READ_LAG = 6;

  // DONE DEADLINE
  // An engine reports done one cycle after its last write grant, read response or scalar result,
  // and the unit holds the report DONE_LAG cycles more. Responses carry no tag, and the micro-ops
  // of a gather, mask-logic or slide stream share or overlap their sources, so in a stream the
  // deadline runs from acceptance and the micro-op's own writes only. The slide and mask-logic
  // engines time done from the last write grant alone, and a gather writes after its last response.
  localparam int DONE_LAG = 6;
  localparam int DONE_LIMIT = 1 + DONE_LAG;
  int last_own_event[32];  // by ROB index, from acceptance on

  always @(posedge clk) begin
    if (!rst) begin
      if (s_uop_valid && s_uop_ready) last_own_event[s_uop[`BV_UOP_ROB]] = cycle;
      if (m_result_valid && m_result_ready) last_own_event[m_result_rob] = cycle;
    end
  end

  // A later pass of vrgather.vv or vrgatherei16 routes every destination group, writing or not,
  // and done follows its last step, which the ports do not show.
  function automatic bit multi_pass_gather();
    return (op == GATHER_VV || op == GATHER_EI16) && lmul inside {1, 2, 3};
  endfunction

  task automatic check_done_lag(string what);
    int lag = cycle - last_own_event[m_done_rob];
    if (lag > DONE_LIMIT)
      fail($sformatf("%s ROB %0d: done %0d cycles after its last own event at cycle %0d, limit %0d",
                     what, m_done_rob, lag, last_own_event[m_done_rob], DONE_LIMIT));
  endtask

  function automatic logic [1023:0] read_reg(int p, bit zero);
    return zero ? 1024'd0 : regs[p];
  endfunction

  function automatic logic [63:0] element(logic [8191:0] group, int idx, int sewb);
    logic [63:0] v = 0;
    for (int b = 0; b < sewb; b++) v[b] = group[idx*sewb+b];
    return v;
  endfunction

  function automatic logic [63:0] sext(logic [63:0] v, int bits);
    logic [63:0] r = v;
    for (int b = bits; b < 64; b++) r[b] = v[bits-1];
    return r;
  endfunction

  function automatic logic [63:0] zext(logic [63:0] v, int bits);
    logic [63:0] r = v;
    for (int b = bits; b < 64; b++) r[b] = 1'b0;
    return r;
  endfunction

  function automatic void set_element(ref logic [1023:0] vd, input int idx, input int sewb,
                                      input logic [63:0] v);
    for (int b = 0; b < sewb; b++) vd[idx*sewb+b] = v[b];
  endfunction

  function automatic int regs_of(int l);
    return (l == 1) ? 2 : (l == 2) ? 4 : (l == 3) ? 8 : 1;
  endfunction

  function automatic int vlmax(int s, int l);
    int elems = 1024 / (8 << s);
    if (l <= 3) return elems * regs_of(l);
    return elems >> (8 - l);
  endfunction

  task automatic compute_expected;
    logic [1023:0] v0 = read_reg(pm, zm);
    logic [1023:0] vs1 = read_reg(p1, z1);
    logic [1023:0] old = read_reg(pold, zold);
    logic [1023:0] src;
    logic [8191:0] group;
    int sewb = 8 << sew;
    int dbits;
    bit found;
    logic [63:0] acc;
    logic [63:0] x;
    src = read_reg(p2[0], z2);
    for (int r = 0; r < 8; r++) group[1024*r+:1024] = read_reg(p2[r], z2);
    expect_vd = old;
    expect_result = 0;
    expect_fp = 0;
    case (op)
      MV_X_S:  expect_result = sext(element(group, 0, sewb), sewb);
      FMV_F_S: begin
        expect_result = element(group, 0, sewb);
        for (int b = sewb; b < 64; b++) expect_result[b] = 1'b1;
        expect_fp = 1;
      end
      MV_S_X, FMV_S_F: begin
        x = scalar;
        if (op == FMV_S_F && sewb == 32 && scalar[63:32] != 32'hffffffff) x = 64'h7fc00000;
        if (op == FMV_S_F && sewb == 16 && scalar[63:16] != 48'hffffffffffff) x = 64'h7e00;
        if (vstart < vl) for (int b = 0; b < sewb; b++) expect_vd[b] = x[b];
      end
      CPOP: begin
        for (int i = 0; i < vl; i++) if (src[i] && (vm || v0[i])) expect_result++;
      end
      FIRST: begin
        expect_result = '1;
        for (int i = vl - 1; i >= 0; i--) if (src[i] && (vm || v0[i])) expect_result = i;
      end
      MSBF, MSIF, MSOF: begin
        found = 0;
        for (int i = 0; i < vl; i++) begin
          if (vm || v0[i]) begin
            case (op)
              MSBF: expect_vd[i] = !found && !src[i];
              MSIF: expect_vd[i] = !found;
              default: expect_vd[i] = !found && src[i];
            endcase
            if (src[i]) found = 1;
          end
        end
      end
      MLOGIC: begin
        for (int i = vstart; i < vl; i++) begin
          case (func)
            0: expect_vd[i] = src[i] & !vs1[i];
            1: expect_vd[i] = src[i] & vs1[i];
            2: expect_vd[i] = src[i] | vs1[i];
            3: expect_vd[i] = src[i] ^ vs1[i];
            4: expect_vd[i] = src[i] | !vs1[i];
            5: expect_vd[i] = !(src[i] & vs1[i]);
            6: expect_vd[i] = !(src[i] | vs1[i]);
            default: expect_vd[i] = !(src[i] ^ vs1[i]);
          endcase
        end
      end
      RED, WRED: begin
        dbits = (op == WRED) ? 2 * sewb : sewb;
        acc   = element({7168'd0, vs1}, 0, dbits);
        for (int i = 0; i < vl; i++) begin
          if (!(vm || v0[i])) continue;
          x = element(group, i, sewb);
          if (op == WRED) begin
            x   = (func == 1) ? sext(x, sewb) : zext(x, sewb);
            acc = acc + x;
          end else begin
            case (func)
              0: acc = acc + x;
              1: acc = acc & x;
              2: acc = acc | x;
              3: acc = acc ^ x;
              4: acc = (zext(x, sewb) < zext(acc, sewb)) ? x : acc;
              5: acc = ($signed(sext(x, sewb)) < $signed(sext(acc, sewb))) ? x : acc;
              6: acc = (zext(x, sewb) > zext(acc, sewb)) ? x : acc;
              default: acc = ($signed(sext(x, sewb)) > $signed(sext(acc, sewb))) ? x : acc;
            endcase
          end
        end
        if (vl > 0) for (int b = 0; b < dbits; b++) expect_vd[b] = acc[b];
      end
      SLIDEUP, SLIDEDOWN, SLIDE1UP, SLIDE1DOWN, FSLIDE1UP, FSLIDE1DOWN: begin
        // offsets compare as unsigned 64-bit values
        logic [64:0] offset = (op == SLIDEUP || op == SLIDEDOWN) ? {1'b0, scalar} : 65'd1;
        int max = vlmax(sew, lmul);
        x = scalar;
        if (op == FSLIDE1UP || op == FSLIDE1DOWN) begin
          if (sewb == 32 && scalar[63:32] != 32'hffffffff) x = 64'h7fc00000;
          if (sewb == 16 && scalar[63:16] != 48'hffffffffffff) x = 64'h7e00;
        end
        for (int i = vstart; i < vl; i++) begin
          if (!(vm || v0[i])) continue;
          case (op)
            SLIDEUP: if (65'(i) >= offset) set_element(expect_vd, i, sewb, element({7168'd0, src}, i - int'(offset), sewb));
            SLIDEDOWN:
            set_element(expect_vd, i, sewb, (65'(i) + offset < 65'(max)) ?
                        element({7168'd0, src}, i + int'(offset), sewb) : 64'd0);
            SLIDE1UP, FSLIDE1UP:
            set_element(expect_vd, i, sewb, (i == 0) ? x : element({7168'd0, src}, i - 1, sewb));
            default:
            set_element(expect_vd, i, sewb, (i == vl - 1) ? x : element({7168'd0, src}, i + 1, sewb));
          endcase
        end
      end
      GATHER_VV, GATHER_VX, GATHER_VI, GATHER_EI16: begin
        int max = vlmax(sew, lmul);
        logic [63:0] index;
        for (int i = vstart; i < vl; i++) begin
          if (!(vm || v0[i])) continue;
          index = (op == GATHER_EI16) ? element({7168'd0, vs1}, i, 16) :
                  (op == GATHER_VV) ? element({7168'd0, vs1}, i, sewb) : scalar;
          set_element(expect_vd, i, sewb, (index >= 64'(max)) ? 64'd0 :
                      element({7168'd0, src}, int'(index), sewb));
        end
      end
      COMPRESS: begin
        int k = 0;
        for (int i = 0; i < vl; i++) begin
          if (vs1[i]) begin
            set_element(expect_vd, k, sewb, element({7168'd0, src}, i, sewb));
            k++;
          end
        end
      end
      IOTA: begin
        int count = 0;
        for (int i = vstart; i < vl; i++) begin
          if (!(vm || v0[i])) continue;
          set_element(expect_vd, i, sewb, 64'(count));
          if (src[i]) count++;
        end
      end
      default: ;
    endcase
  endtask

  function automatic void set_group_element(ref logic [8191:0] vd, input int idx, input int sewb,
                                            input logic [63:0] v);
    for (int b = 0; b < sewb; b++) vd[idx*sewb+b] = v[b];
  endfunction

  // Reference for slides, gathers, vcompress and viota over whole register groups.
  task automatic compute_group_expected;
    logic [1023:0] v0 = read_reg(pm, zm);
    logic [8191:0] src = '0;
    logic [8191:0] indices = '0;
    logic [8191:0] old = '0;
    int sewb = 8 << sew;
    int max = vlmax(sew, lmul);
    logic [63:0] x;
    for (int r = 0; r < 8; r++) begin
      src[1024*r+:1024] = read_reg(p2[r], z2);
      indices[1024*r+:1024] = read_reg(p1_group[r], z1_group[r]);
      old[1024*r+:1024] = read_reg(pold_group[r], zold_group[r]);
    end
    expect_group = old;
    case (op)
      SLIDEUP, SLIDEDOWN, SLIDE1UP, SLIDE1DOWN, FSLIDE1UP, FSLIDE1DOWN: begin
        // offsets compare as unsigned 64-bit values
        logic [64:0] offset = (op == SLIDEUP || op == SLIDEDOWN) ? {1'b0, scalar} : 65'd1;
        x = scalar;
        if (op == FSLIDE1UP || op == FSLIDE1DOWN) begin
          if (sewb == 32 && scalar[63:32] != 32'hffffffff) x = 64'h7fc00000;
          if (sewb == 16 && scalar[63:16] != 48'hffffffffffff) x = 64'h7e00;
        end
        for (int i = vstart; i < vl; i++) begin
          if (!(vm || v0[i])) continue;
          case (op)
            SLIDEUP:
            if (65'(i) >= offset)
              set_group_element(expect_group, i, sewb, element(src, i - int'(offset), sewb));
            SLIDEDOWN:
            set_group_element(expect_group, i, sewb, (65'(i) + offset < 65'(max)) ?
                              element(src, i + int'(offset), sewb) : 64'd0);
            SLIDE1UP, FSLIDE1UP:
            set_group_element(expect_group, i, sewb, (i == 0) ? x : element(src, i - 1, sewb));
            default:
            set_group_element(expect_group, i, sewb, (i == vl - 1) ? x : element(src, i + 1, sewb));
          endcase
        end
      end
      GATHER_VV, GATHER_VX, GATHER_VI, GATHER_EI16: begin
        logic [63:0] index;
        for (int i = vstart; i < vl; i++) begin
          if (!(vm || v0[i])) continue;
          index = (op == GATHER_EI16) ? element(indices, i, 16) :
                  (op == GATHER_VV) ? element(indices, i, sewb) : scalar;
          set_group_element(expect_group, i, sewb, (index >= 64'(max)) ? 64'd0 :
                            element(src, int'(index), sewb));
        end
      end
      COMPRESS: begin
        int k = 0;
        for (int i = 0; i < vl; i++) begin
          if (indices[i]) begin
            set_group_element(expect_group, k, sewb, element(src, i, sewb));
            k++;
          end
        end
      end
      IOTA: begin
        int count = 0;
        for (int i = vstart; i < vl; i++) begin
          if (!(vm || v0[i])) continue;
          set_group_element(expect_group, i, sewb, 64'(count));
          if (src[i]) count++;
        end
      end
      default: ;
    endcase
  endtask

  // Slide offsets: zero, small, around VLMAX, far past it and past 2^63.
  function automatic logic [63:0] pick_offset(int max);
    case ($urandom % 8)
      0: return 0;
      1: return 1;
      2: return (max > 0) ? max - 1 : 0;
      3: return max;
      4: return max + $urandom % 300;
      5: return {1'b1, 31'd0, 32'($urandom % 4)};
      6: return {$urandom, $urandom};
      default: return $urandom % (max + 1);
    endcase
  endfunction

  // RANDOM MICRO-OP
  bit full_vl = 0;
  // Directed slide fields: a forced vl, mask setting, vstart class and offset, and a register
  // file kept across the micro-ops of a stream. Negative means random.
  int force_vl = -1;
  int force_vm = -1;
  int force_vstart = -1;
  bit force_offset = 0;
  logic [63:0] forced_offset;
  bit keep_regs = 0;
  int force_func = -1;
  bit written_old = 0;  // the destination's old register never reads as zero

  function automatic bit is_slide(op_t o);
    return o >= SLIDEUP && o <= FSLIDE1DOWN;
  endfunction

  function automatic int pick_vl(int max);
    if (full_vl) return max;
    case ($urandom % 6)
      0: return 0;
      1: return 1;
      2: return max;
      3: return (max > 1) ? max - 1 : max;
      default: return $urandom % (max + 1);
    endcase
  endfunction

  task automatic fill_regs();
    for (int p = 0; p < 64; p++)
      regs[p] = {32{$urandom}} ^ {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                  $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                  $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                  $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                  $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                  $urandom, $urandom};
  endtask

  task automatic make_uop(int force_op, int force_sew, int force_lmul);
    int used[64];
    int max;
    bit [2:0] f3;
    bit [5:0] f6;
    bit [4:0] vs1f;
    int nreg;
    int n2;
    op = (force_op >= 0) ? op_t'(force_op) : op_t'($urandom % OP_COUNT);
    sew = (force_sew >= 0) ? force_sew : $urandom % 4;
    lmul = (force_lmul >= 0) ? force_lmul : (($urandom % 4 == 0) ? 5 + $urandom % 3 : $urandom % 4);
    if ((op == FMV_F_S || op == FMV_S_F) && sew == 0) sew = 1 + $urandom % 3;
    if (op == WRED && sew == 3) sew = 2;
    if ((op == FSLIDE1UP || op == FSLIDE1DOWN) && sew == 0) sew = 1 + $urandom % 3;
    // the vrgatherei16 index group is at most eight registers
    if (op == GATHER_EI16 && sew == 0 && lmul == 3) lmul = 2;
    if (lmul >= 5 && vlmax(sew, lmul) == 0) lmul = 0;
    vm = (op == MV_X_S || op == FMV_F_S || op == MV_S_X || op == FMV_S_F || op == MLOGIC ||
          op == COMPRESS) ? 1 :
        $urandom % 2;
    if (force_vm >= 0 && is_slide(op)) vm = force_vm;
    max = vlmax(sew, lmul);
    vl = pick_vl(max);
    if (force_vl >= 0) vl = (force_vl > max) ? max : force_vl;
    case (op)
      MV_S_X, FMV_S_F, MLOGIC, MV_X_S, FMV_F_S: begin
        case ($urandom % 5)
          0: vstart = 0;
          1: vstart = vl;
          2: vstart = (vl > 0) ? vl - 1 : 0;
          3: vstart = vl + $urandom % 8;
          default: vstart = (vl > 0) ? $urandom % vl : 0;
        endcase
        if (vstart > 1023) vstart = 1023;
      end
      GATHER_VV, GATHER_VX, GATHER_VI, GATHER_EI16: begin
        case (full_vl ? 0 : $urandom % 4)
          1: vstart = (vl > 0) ? $urandom % vl : 0;
          2: vstart = vl + $urandom % 4;
          default: vstart = 0;
        endcase
        if (vstart > 1023) vstart = 1023;
      end
      default: vstart = 0;
    endcase
    if (is_slide(op) && force_vstart >= 0) begin
      case (force_vstart)
        0: vstart = 0;
        1: vstart = (vl > 1) ? 1 + $urandom % (vl - 1) : 0;
        2: vstart = (vl > 0) ? vl - 1 : 0;
        3: vstart = vl;
        default: vstart = vl + 1 + $urandom % 8;
      endcase
    end
    func = $urandom % 8;
    if (force_func >= 0) func = force_func;
    nreg = 1;
    case (op)
      MV_X_S: begin
        f3   = `BV_OPMVV;
        f6   = `BV_F6_VWXUNARY0;
        vs1f = `BV_VWXUNARY0_VMV_X_S;
        nreg = 0;
      end
      FMV_F_S: begin
        f3   = `BV_OPFVV;
        f6   = `BV_F6_VWXUNARY0;
        vs1f = 0;
        nreg = 0;
      end
      MV_S_X: begin
        f3   = `BV_OPMVX;
        f6   = `BV_F6_VWXUNARY0;
        vs1f = 0;
      end
      FMV_S_F: begin
        f3   = `BV_OPFVF;
        f6   = `BV_F6_VWXUNARY0;
        vs1f = 0;
      end
      CPOP: begin
        f3   = `BV_OPMVV;
        f6   = `BV_F6_VWXUNARY0;
        vs1f = `BV_VWXUNARY0_VCPOP;
        nreg = 0;
      end
      FIRST: begin
        f3   = `BV_OPMVV;
        f6   = `BV_F6_VWXUNARY0;
        vs1f = `BV_VWXUNARY0_VFIRST;
        nreg = 0;
      end
      MSBF: begin
        f3   = `BV_OPMVV;
        f6   = `BV_F6_VMUNARY0;
        vs1f = `BV_VMUNARY0_VMSBF;
      end
      MSIF: begin
        f3   = `BV_OPMVV;
        f6   = `BV_F6_VMUNARY0;
        vs1f = `BV_VMUNARY0_VMSIF;
      end
      MSOF: begin
        f3   = `BV_OPMVV;
        f6   = `BV_F6_VMUNARY0;
        vs1f = `BV_VMUNARY0_VMSOF;
      end
      MLOGIC: begin
        f3   = `BV_OPMVV;
        f6   = {3'b011, func[2:0]};
        vs1f = $urandom;
      end
      RED: begin
        f3   = `BV_OPMVV;
        f6   = {3'b000, func[2:0]};
        vs1f = $urandom;
      end
      WRED: begin
        func = $urandom % 2;
        if (force_func >= 0) func = force_func;
        f3   = `BV_OPIVV;
        f6   = func ? `BV_F6_VWREDSUM : `BV_F6_VWREDSUMU;
        vs1f = $urandom;
      end
      SLIDEUP, SLIDEDOWN: begin
        f3   = ($urandom % 2) ? `BV_OPIVI : `BV_OPIVX;
        f6   = (op == SLIDEUP) ? `BV_F6_VSLIDEUP : `BV_F6_VSLIDEDOWN;
        vs1f = $urandom;
      end
      SLIDE1UP, SLIDE1DOWN: begin
        f3   = `BV_OPMVX;
        f6   = (op == SLIDE1UP) ? `BV_F6_VSLIDE1UP : `BV_F6_VSLIDE1DOWN;
        vs1f = $urandom;
      end
      FSLIDE1UP, FSLIDE1DOWN: begin
        f3   = `BV_OPFVF;
        f6   = (op == FSLIDE1UP) ? `BV_F6_VSLIDE1UP : `BV_F6_VSLIDE1DOWN;
        vs1f = $urandom;
      end
      GATHER_VV, GATHER_VX, GATHER_VI: begin
        f3   = (op == GATHER_VV) ? `BV_OPIVV : (op == GATHER_VX) ? `BV_OPIVX : `BV_OPIVI;
        f6   = `BV_F6_VRGATHER;
        vs1f = $urandom;
      end
      GATHER_EI16: begin
        f3   = `BV_OPIVV;
        f6   = `BV_F6_VRGATHEREI16;
        vs1f = $urandom;
      end
      COMPRESS: begin
        f3   = `BV_OPMVV;
        f6   = `BV_F6_VCOMPRESS;
        vs1f = $urandom;
      end
      default: begin
        f3   = `BV_OPMVV;
        f6   = `BV_F6_VMUNARY0;
        vs1f = `BV_VMUNARY0_VIOTA;
      end
    endcase

    // distinct registers
    foreach (used[i]) used[i] = 0;
    foreach (pd_group[i]) pd_group[i] = pick_free(used);
    foreach (pold_group[i]) pold_group[i] = pick_free(used);
    foreach (p1_group[i]) p1_group[i] = pick_free(used);
    pd   = pd_group[0];
    pold = pold_group[0];
    p1   = p1_group[0];
    pm   = pick_free(used);
    foreach (p2[i]) p2[i] = pick_free(used);
    foreach (z1_group[i]) z1_group[i] = ($urandom % 8 == 0);
    foreach (zold_group[i]) zold_group[i] = ($urandom % 8 == 0);
    if (written_old) zold_group[0] = 0;
    z1   = z1_group[0];
    z2   = ($urandom % 8 == 0);
    zold = zold_group[0];
    zm   = ($urandom % 8 == 0);
    if (!keep_regs) fill_regs();
    scalar = {$urandom, $urandom};
    if (op == SLIDEUP || op == SLIDEDOWN || op == GATHER_VX || op == GATHER_VI) begin
      // the immediate form carries its zero-extended uimm in the scalar field
      scalar = (f3 == `BV_OPIVI) ? 64'(vs1f) : pick_offset(max);
    end
    if ((op == SLIDEUP || op == SLIDEDOWN) && force_offset) begin
      scalar = forced_offset;
      f3 = (forced_offset < 32 && $urandom % 2) ? `BV_OPIVI : `BV_OPIVX;
      if (f3 == `BV_OPIVI) vs1f = forced_offset[4:0];
    end
    // gather indices mostly inside VLMAX, with some just past it
    if ((op == GATHER_VV || op == GATHER_EI16) && ($urandom % 4 != 0)) begin
      int index_bits = (op == GATHER_EI16) ? 16 : (8 << sew);
      for (int i = 0; i < 8192 / index_bits; i++) begin
        logic [63:0] index = $urandom % (max + 4);
        // now and then an index far past VLMAX, up to the top of its width
        if ($urandom % 16 == 0) index = {$urandom, $urandom} | (64'd1 << ($urandom % 64));
        for (int b = 0; b < index_bits; b++) regs[p1_group[i/(1024/index_bits)]][(i%(1024/index_bits))*index_bits+b] = index[b];
      end
    end
    if ((op == FSLIDE1UP || op == FSLIDE1DOWN) && ($urandom % 4 != 0)) begin
      if (sew == 2) scalar[63:32] = '1;
      if (sew == 1) scalar[63:16] = '1;
    end
    if ((op == FMV_S_F) && ($urandom % 2)) begin
      if (sew == 2) scalar[63:32] = '1;
      if (sew == 1) scalar[63:16] = '1;
    end

    uop = '0;
    uop[6:0] = `BV_OP_V;
    uop[11:7] = $urandom;
    uop[`BV_FUNCT3] = f3;
    uop[`BV_VS1] = vs1f;
    uop[`BV_VS2] = $urandom;
    uop[`BV_VM] = vm;
    uop[`BV_FUNCT6] = f6;
    uop[`BV_UOP_ROB] = rob;
    uop[`BV_UOP_CLS] = `BV_CLS_PERM;
    uop[`BV_UOP_SHAPE] = `BV_SHAPE_WHOLE;
    uop[`BV_UOP_SEW] = sew;
    uop[`BV_UOP_EEW] = sew;
    uop[`BV_UOP_LMUL] = lmul;
    uop[`BV_UOP_VL] = vl;
    uop[`BV_UOP_VSTART] = vstart;
    uop[`BV_UOP_NREG] = nreg;
    uop[`BV_UOP_SCALAR] = scalar;
    uop[`BV_UOP_RS2] = {$urandom, $urandom};
    for (int j = 0; j < 8; j++) begin
      uop[`BV_UOP_PD] = uop[`BV_UOP_PD] | (48'(pd_group[j]) << (6 * j));
      uop[`BV_UOP_POLD] = uop[`BV_UOP_POLD] | (48'(pold_group[j]) << (6 * j));
      uop[`BV_UOP_P1] = uop[`BV_UOP_P1] | (48'(p1_group[j]) << (6 * j));
    end
    for (int j = 0; j < 8; j++) uop[`BV_UOP_P2] = uop[`BV_UOP_P2] | (48'(p2[j]) << (6 * j));
    uop[`BV_UOP_P3] = {$urandom, $urandom};
    uop[`BV_UOP_PM] = pm;
    for (int j = 0; j < 8; j++) begin
      uop[`BV_UOP_ZOLD] = uop[`BV_UOP_ZOLD] | (8'(zold_group[j]) << j);
      uop[`BV_UOP_Z1] = uop[`BV_UOP_Z1] | (8'(z1_group[j]) << j);
    end
    uop[`BV_UOP_Z2] = {8{z2}};
    uop[`BV_UOP_ZM] = zm;
    has_dest = (nreg != 0);
    has_result = (op == MV_X_S || op == FMV_F_S || op == CPOP || op == FIRST);
    dests = 1;
    if (op >= SLIDEUP && op <= IOTA) begin
      dests = (lmul >= 1 && lmul <= 3) ? regs_of(lmul) : 1;
      uop[`BV_UOP_NREG] = dests;
      compute_expected();
      compute_group_expected();
    end else begin
      compute_expected();
      expect_group = '0;
      expect_group[1023:0] = expect_vd;
    end
  endtask

  function automatic int pick_free(ref int used[64]);
    int p;
    do p = $urandom % 64; while (used[p]);
    used[p] = 1;
    return p;
  endfunction

  // FP REDUCTION CASES
  // Each case takes a random setup and then loads its own operands and expected element 0.
  task automatic make_fred(int fop, int fsew, int flmul, int fvl, int fvm, int frm,
                           logic [63:0] fvs1, logic [63:0] fexpected, logic [4:0] fflags,
                           logic [63:0] felements[$], logic [1023:0] fmask);
    int sewb = 8 << fsew;
    int dbits = (fop >= 4) ? 2 * sewb : sewb;
    logic [8191:0] group = '0;
    bit [5:0] f6;
    make_uop(IOTA, fsew, flmul);
    op = FRED;
    lmul = flmul;
    vl = fvl;
    vm = fvm;
    z1 = 0;
    z2 = 0;
    zm = 0;
    case (fop)
      0: f6 = 6'b000001;
      1: f6 = 6'b000011;
      2: f6 = 6'b000101;
      3: f6 = 6'b000111;
      4: f6 = 6'b110001;
      default: f6 = 6'b110011;
    endcase
    for (int i = 0; i < fvl; i++) for (int b = 0; b < sewb; b++) group[i*sewb+b] = felements[i][b];
    for (int r = 0; r < 8; r++) regs[p2[r]] = group[1024*r+:1024];
    for (int b = 0; b < 64; b++) regs[p1][b] = fvs1[b];
    regs[pm] = fmask;
    uop[`BV_FUNCT3] = `BV_OPFVV;
    uop[`BV_FUNCT6] = f6;
    uop[`BV_VM] = fvm;
    uop[`BV_UOP_VL] = fvl;
    uop[`BV_UOP_LMUL] = flmul;
    uop[`BV_UOP_FRM] = frm;
    uop[`BV_UOP_Z1] = 8'd0;
    uop[`BV_UOP_Z2] = 8'd0;
    uop[`BV_UOP_ZM] = 1'b0;
    has_dest = 1;
    has_result = 0;
    uop[`BV_UOP_NREG] = 1;
    dests = 1;
    expect_vd = read_reg(pold, zold);
    for (int b = 0; b < dbits; b++) expect_vd[b] = fexpected[b];
    expect_group = '0;
    expect_group[1023:0] = expect_vd;
    expect_fflags = fflags;
  endtask

  task automatic run_fred_file(string path);
    int fd = $fopen(path, "r");
    int fop, fsew, flmul, fvl, fvm, frm, got;
    logic [63:0] fvs1, fexpected, value;
    logic [4:0] fflags;
    logic [1023:0] fmask;
    logic [63:0] felements[$];
    int cases = 0;
    if (fd == 0) begin
      fail($sformatf("cannot open FP reduction vectors %s", path));
      return;
    end
    while (!$feof(fd)) begin
      got = $fscanf(fd, "%d %d %d %d %d %d %h %h %h", fop, fsew, flmul, fvl, fvm, frm, fvs1,
                    fexpected, fflags);
      if (got <= 0) break;
      if (got != 9) begin
        fail("unparsed FP reduction vector line");
        break;
      end
      felements.delete();
      for (int i = 0; i < fvl; i++) begin
        if ($fscanf(fd, "%h", value) != 1) fail("short FP reduction vector line");
        felements.push_back(value);
      end
      if ($fscanf(fd, "%h", fmask) != 1) fail("FP reduction vector line without a mask");
      make_fred(fop, fsew, flmul, fvl, fvm, frm, fvs1, fexpected, fflags, felements, fmask);
      run_uop(1, -1);
      expect_fflags = 0;
      cases++;
    end
    $fclose(fd);
    $display("COVER FRED %0d", cases);
    if (cases == 0) fail("no FP reduction vectors read");
  endtask

  // STREAM STATE
  // Back-to-back slides, each with its own ROB index and destination registers. Events must
  // come in stream order, and a killed micro-op may write only before its kill.
  localparam int SLIDE_STREAM_MAX = 16;
  bit slide_stream_mode = 0;
  int slide_stream_count;
  int slide_stream_accepted;
  logic [`BV_UOP_W-1:0] slide_stream_uop[SLIDE_STREAM_MAX];
  logic [8191:0] slide_stream_expect[SLIDE_STREAM_MAX];
  logic [8191:0] slide_stream_seen[SLIDE_STREAM_MAX];
  string slide_stream_what[SLIDE_STREAM_MAX];
  int slide_stream_dests[SLIDE_STREAM_MAX];
  int slide_stream_pd[SLIDE_STREAM_MAX][8];
  int slide_stream_rob[SLIDE_STREAM_MAX];
  int slide_stream_writes[SLIDE_STREAM_MAX][8][4];
  bit slide_stream_killed[SLIDE_STREAM_MAX];
  int slide_stream_kill_cycle[SLIDE_STREAM_MAX];
  int slide_stream_rdone[SLIDE_STREAM_MAX];
  int slide_stream_done[SLIDE_STREAM_MAX];
  int slide_stream_rdone_next;
  int slide_stream_done_next;
  int slide_stream_first_write;
  int slide_stream_last_write;
  int slide_stream_group_writes;

  function automatic bit slide_stream_late(int k);
    return slide_stream_killed[k] && cycle >= slide_stream_kill_cycle[k] + KILL_APPLY;
  endfunction

  function automatic int slide_stream_find_rob(int r, int from);
    for (int k = from; k < slide_stream_accepted; k++) if (slide_stream_rob[k] == r) return k;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst && slide_stream_mode) begin
      if (m_wr_valid && m_wr_ready) begin
        automatic int k = -1;
        automatic int r = -1;
        for (int u = 0; u < slide_stream_accepted; u++)
        for (int j = 0; j < slide_stream_dests[u]; j++)
        if (slide_stream_pd[u][j] == m_wr_preg) begin
          k = u;
          r = j;
        end
        if (k < 0) begin
          fail($sformatf("slide stream: write of preg %0d with no live micro-op", m_wr_preg));
        end else if (slide_stream_late(k)) begin
          fail($sformatf("slide stream: write for micro-op %0d after its kill", k));
        end else if (!slide_stream_killed[k]) begin
          if (slide_stream_writes[k][r][m_wr_group] != 0)
            fail($sformatf("slide stream: micro-op %0d register %0d group %0d written twice", k, r,
                           m_wr_group));
          slide_stream_writes[k][r][m_wr_group]++;
          slide_stream_seen[k][1024*r+256*m_wr_group+:256] = m_wr_data;
          last_own_event[slide_stream_rob[k]] = cycle;
          if (slide_stream_first_write < 0) slide_stream_first_write = cycle;
          slide_stream_last_write = cycle;
          slide_stream_group_writes++;
        end
      end
      if (m_rdone_valid) begin
        automatic int k = slide_stream_find_rob(m_rdone_rob, slide_stream_rdone_next);
        if (k >= 0 && slide_stream_killed[k] && !slide_stream_late(k)) begin
        end else if (k < 0 || slide_stream_killed[k]) fail($sformatf("slide stream: stray rdone for ROB %0d", m_rdone_rob));
        else begin
          for (int u = slide_stream_rdone_next; u < k; u++)
          if (!slide_stream_killed[u]) fail($sformatf("slide stream: rdone of micro-op %0d out of order", k));
          slide_stream_rdone[k]++;
          slide_stream_rdone_next = k + 1;
        end
      end
      if (m_done_valid) begin
        automatic int k = slide_stream_find_rob(m_done_rob, slide_stream_done_next);
        if (k >= 0 && slide_stream_killed[k] && !slide_stream_late(k)) begin
        end else if (k < 0 || slide_stream_killed[k]) fail($sformatf("slide stream: stray done for ROB %0d", m_done_rob));
        else begin
          for (int u = slide_stream_done_next; u < k; u++)
          if (!slide_stream_killed[u]) fail($sformatf("slide stream: done of micro-op %0d out of order", k));
          if (slide_stream_rdone[k] == 0) fail($sformatf("slide stream: done before rdone for micro-op %0d", k));
          check_done_lag($sformatf("slide stream micro-op %0d (%s)", k, slide_stream_what[k]));
          slide_stream_done[k]++;
          slide_stream_done_next = k + 1;
        end
      end
    end
  end

  // PORT MONITORS
  // A write over the old register keeps the old bytes of the named register outside the
  // strobes, as the lanes do. A late write takes its data and strobes in the next cycle.
  bit active = 0;
  bit stream_on = 0;  // the stream monitor checks the ports instead
  bit late_pending = 0;
  bit late_over_old;
  int late_index;
  logic [255:0] late_old;

  function automatic logic [255:0] strobe_bits(logic [31:0] strb);
    for (int b = 0; b < 256; b++) strobe_bits[b] = strb[b/8];
  endfunction

  // stream of independent micro-ops
  localparam int GATHER_STREAM_UOPS = 16;
  bit gather_streaming = 0;
  int gather_stream_pd[GATHER_STREAM_UOPS];
  int gather_stream_finals[GATHER_STREAM_UOPS][4];
  logic [1023:0] gather_stream_seen[GATHER_STREAM_UOPS];
  int gather_stream_rob;
  int gather_stream_rdones;
  int gather_stream_dones;
  int gather_stream_next_rdone;  // micro-op index of the next reads-done expected
  int gather_stream_next_done;
  int gather_stream_killed;  // micro-op killed alone in mid-stream, or -1
  int gather_stream_kill_cycle;
  int gather_stream_last_write;

  // vs2 groups read, a whole read counting four
  always @(posedge clk) begin
    if (!rst && active && m_rd_valid && m_rd_ready)
      foreach (p2[j]) if (m_rd_preg == p2[j]) source_reads += m_rd_whole ? 4 : 1;
  end

  always @(posedge clk) begin
    if (!rst && !stream_on && !slide_stream_mode) begin
      if (late_pending) begin
        if (!late_over_old && m_wr_strb !== '1) fail("partial late group write");
        seen_vd[256*late_index+:256] = (m_wr_data & strobe_bits(m_wr_strb)) |
                                       (late_old & ~strobe_bits(m_wr_strb));
        late_pending = 0;
      end
      if (m_wr_valid && m_wr_ready && gather_streaming) begin
        int k = -1;
        for (int j = 0; j < GATHER_STREAM_UOPS; j++) if (m_wr_preg == gather_stream_pd[j]) k = j;
        if (k < 0) begin
          fail($sformatf("stream write to preg %0d", m_wr_preg));
        end else if (k == gather_stream_killed) begin
          if (cycle >= gather_stream_kill_cycle + KILL_APPLY) fail("stream write of a killed micro-op");
        end else begin
          if (gather_stream_finals[k][m_wr_group] != 0) fail("stream group written after its final write");
          if (m_wr_final) gather_stream_finals[k][m_wr_group]++;
          for (int b = 0; b < 32; b++)
            if (m_wr_strb[b]) gather_stream_seen[k][256*m_wr_group+8*b+:8] = m_wr_data[8*b+:8];
          gather_stream_last_write = cycle;
          last_own_event[(gather_stream_rob + k) % 32] = cycle;
        end
      end else if (m_wr_valid && m_wr_ready) begin
        if (!active || killed) begin
          fail($sformatf("write of preg %0d with no live micro-op", m_wr_preg));
        end else begin
          int r = -1;
          for (int j = 0; j < dests; j++) if (m_wr_preg == pd_group[j]) r = j;
          if (!has_dest || r < 0) begin
            fail($sformatf("write to preg %0d, destination %0d", m_wr_preg, pd));
          end else begin
            // bytes land by strobe, and the write with final set must be the group's last
            if (writes_seen[r][m_wr_group] != 0)
              fail($sformatf("register %0d group %0d written after its final write", r,
                             m_wr_group));
            if (m_wr_final) writes_seen[r][m_wr_group]++;
            if (m_wr_old && (zold_group[r] || m_wr_old_preg != pold_group[r]))
              fail($sformatf("write over old preg %0d, old destination %0d", m_wr_old_preg,
                             pold_group[r]));
            if (m_wr_old) begin
              if (rdone_seen != 0)
                fail($sformatf("%s: write over old preg %0d after reads-done", op.name(),
                               m_wr_old_preg));
              old_grant_cycle = cycle;
            end
            if (m_wr_late) begin
              late_pending = 1;
              late_index = 4 * r + m_wr_group;
              late_over_old = m_wr_old;
              late_old = m_wr_old ? regs[m_wr_old_preg][256*m_wr_group+:256] : 256'd0;
            end else if (m_wr_old) begin
              seen_vd[1024*r+256*m_wr_group+:256] =
                  (m_wr_data & strobe_bits(m_wr_strb)) |
                  (regs[m_wr_old_preg][256*m_wr_group+:256] & ~strobe_bits(m_wr_strb));
            end else begin
              for (int k = 0; k < 32; k++)
                if (m_wr_strb[k]) seen_vd[1024*r+256*m_wr_group+8*k+:8] = m_wr_data[8*k+:8];
            end
            group_writes++;
            last_own_event[rob] = cycle;
            if (m_wr_group == 0 && r == 0 && m_wr_final) group0_cycle = cycle - start_cycle;
            last_write_cycle = cycle - start_cycle;
          end
        end
      end
      if (m_result_valid && m_result_ready) begin
        if (!active || killed || !has_result) fail("unexpected scalar result");
        else begin
          results_seen++;
          result_cycle = cycle - start_cycle;
          if (m_result_rob != rob) fail("result ROB index");
          if (m_result_data !== expect_result || m_result_fp !== expect_fp)
            fail($sformatf(
                 "%s sew %0d vl %0d: result %h fp %b, expected %h fp %b",
                 op.name(),
                 sew,
                 vl,
                 m_result_data,
                 m_result_fp,
                 expect_result,
                 expect_fp
                 ));
        end
      end
      if (gather_streaming && m_rdone_valid) begin
        // a killed micro-op may have reported its reads before the kill
        if (gather_stream_next_rdone == gather_stream_killed &&
            m_rdone_rob == (gather_stream_rob + gather_stream_next_rdone + 1) % 32)
          gather_stream_next_rdone++;
        if (m_rdone_rob != (gather_stream_rob + gather_stream_next_rdone) % 32) fail("stream rdone out of order");
        if (gather_stream_next_rdone == gather_stream_killed &&
            cycle >= gather_stream_kill_cycle + KILL_APPLY)
          fail("stream rdone of a killed micro-op");
        if (gather_stream_next_rdone != gather_stream_killed) gather_stream_rdones++;
        gather_stream_next_rdone++;
      end
      if (gather_streaming && m_done_valid) begin
        if (gather_stream_next_done == gather_stream_killed &&
            m_done_rob == (gather_stream_rob + gather_stream_next_done) % 32) begin
          if (cycle >= gather_stream_kill_cycle + KILL_APPLY) fail("stream done of a killed micro-op");
          gather_stream_next_done++;
        end else begin
          if (gather_stream_next_done == gather_stream_killed) gather_stream_next_done++;
          if (m_done_rob != (gather_stream_rob + gather_stream_next_done) % 32)
            fail("stream done out of order");
          if (gather_stream_next_done >= gather_stream_next_rdone) fail("stream done before its rdone");
          check_done_lag($sformatf("gather stream micro-op %0d", gather_stream_next_done));
          gather_stream_dones++;
          gather_stream_next_done++;
        end
      end
      if (!gather_streaming && active && s_rd_valid) last_own_event[rob] = cycle;
      if (!gather_streaming && m_rdone_valid) begin
        if (!active || killed || m_rdone_rob != rob) fail("stray rdone");
        if (old_grant_cycle >= 0 && cycle < old_grant_cycle + OLD_READ_LAG)
          fail($sformatf("%s: reads-done %0d cycles after a write over the old register",
                         op.name(), cycle - old_grant_cycle));
        rdone_seen++;
      end
      if (!gather_streaming && m_done_valid) begin
        if (!active || killed || m_done_rob != rob) fail("stray done");
        if (rdone_seen == 0) fail("done before rdone");
        if (active && !killed && m_done_rob == rob && !multi_pass_gather())
          check_done_lag($sformatf("%s sew %0d lmul %0d vl %0d vstart %0d", op.name(), sew, lmul, vl,
                                   vstart));
        if (m_done_fflags !== expect_fflags || m_done_vxsat != 0)
          fail($sformatf("%s: fflags %b, expected %b", op.name(), m_done_fflags, expect_fflags));
        done_seen++;
      end
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  // ONE MICRO-OP
  int latency_worst[4];  // vcpop.m, vmv.x.s, vredsum, masked vredsum
  int kills = 0;
  int kills_taken_after = 0;  // killed micro-ops taken in the cycle after their kill
  int resets = 0;
  int op_runs[OP_COUNT];
  int group_runs[OP_COUNT];  // runs at LMUL 2 to 8
  int group_cycles[OP_COUNT][2][4];  // longest run at SEW 8 and 64 without backpressure, by LMUL
  int source_reads_worst = 0;

  task automatic run_uop(bit allow_kill, int measure);
    int kill_at;
    int kill_lead = 0;
    int wait_cycles;
    seen_vd = 'x;
    foreach (writes_seen[i, g]) writes_seen[i][g] = 0;
    group_writes = 0;
    source_reads = 0;
    last_write_cycle = -1;
    old_grant_cycle = -1;
    results_seen = 0;
    rdone_seen = 0;
    done_seen = 0;
    killed = 0;
    done_at_kill = 0;
    group0_cycle = -1;
    result_cycle = -1;
    // long group operations are also killed deep into their passes
    kill_at = (allow_kill && ($urandom % 12 == 0)) ? $urandom % ((dests > 1) ? 160 : 16) : -1;

    @(negedge clk);
    s_uop = uop;
    while (!s_uop_ready) @(negedge clk);
    // A micro-op killed on its way in arrives in the kill cycle or in the one after it.
    if (kill_at == 0 && $urandom % 2 == 0) begin
      kill_lead = 1;
      s_kill = 1;
      s_kill_mask = (32'h1 << rob) | $urandom;
      @(negedge clk);
      s_kill = 0;
      s_kill_mask = 0;
      if (!s_uop_ready) fail("not ready in the cycle after a kill");
      kills_taken_after++;
    end else if (kill_at == 0) begin
      s_kill = 1;
      s_kill_mask = (32'h1 << rob) | $urandom;
    end
    s_uop_valid = 1;
    @(posedge clk);
    active = 1;
    start_cycle = cycle;
    @(negedge clk);
    s_uop_valid = 0;
    s_uop = {$urandom, $urandom};
    s_kill = 0;
    s_kill_mask = 0;
    if (kill_at == 0) begin
      repeat (KILL_APPLY - 1 - kill_lead) @(negedge clk);
      killed = 1;
      done_at_kill = done_seen;
    end

    wait_cycles = 0;
    // ordered FP sums take one element per adder latency
    while (!killed && done_seen == 0 && wait_cycles < ((op == FRED || dests > 1) ? 20000 : 2000)) begin
      if (kill_at > 0 && wait_cycles == kill_at && ($urandom % 4 == 0)) begin
        // reset in mid-operation, with the register-file model reset alongside
        rst = 1;
        @(posedge clk);
        killed = 1;
        @(negedge clk);
        @(negedge clk);
        rst = 0;
        resets++;
      end else if (kill_at > 0 && wait_cycles == kill_at) begin
        s_kill = 1;
        s_kill_mask = (32'h1 << rob) | ($urandom & ~(32'h1 << rob));
        @(negedge clk);
        s_kill = 0;
        s_kill_mask = 0;
        repeat (KILL_APPLY - 1) @(negedge clk);
        killed = 1;
        done_at_kill = done_seen;
      end else if (allow_kill && ($urandom % 40 == 0)) begin
        // a kill of other instructions only, which this micro-op must ride through
        s_kill = 1;
        s_kill_mask = $urandom & ~(32'h1 << rob);
        @(negedge clk);
        s_kill = 0;
        s_kill_mask = 0;
      end else begin
        @(negedge clk);
      end
      wait_cycles++;
    end

    if (killed) begin
      kills++;
      // the unit must come back idle without writing anything for the killed micro-op
      wait_cycles = 0;
      while (!m_idle && wait_cycles < 200) begin
        @(negedge clk);
        wait_cycles++;
      end
      repeat (rd_latency + 2) @(negedge clk);
      if (!m_idle) fail("not idle after a kill or reset");
      if (done_seen != done_at_kill) fail("done reported for a killed micro-op");
    end else begin
      if (done_seen == 0)
        fail($sformatf("%s sew %0d lmul %0d vl %0d: no done", op.name(), sew, lmul, vl));
      repeat (2) @(negedge clk);
      if (done_seen != 1 || rdone_seen != 1)
        fail($sformatf("%s: done %0d rdone %0d", op.name(), done_seen, rdone_seen));
      if (has_result && results_seen != 1)
        fail($sformatf("%s: %0d results", op.name(), results_seen));
      if (has_dest) begin
        for (int r = 0; r < dests; r++) begin
          for (int g = 0; g < 4; g++) begin
            if (writes_seen[r][g] != 1)
              fail($sformatf("%s: register %0d group %0d has %0d final writes", op.name(), r,
                             g, writes_seen[r][g]));
          end
        end
        for (int r = 0; r < dests; r++) begin
          if (seen_vd[1024*r+:1024] !== expect_group[1024*r+:1024])
            fail($sformatf(
                 "%s sew %0d lmul %0d vl %0d vstart %0d vm %0d func %0d scalar %h: register %0d differs\n seen     %h\n expected %h",
                 op.name(),
                 sew,
                 lmul,
                 vl,
                 vstart,
                 vm,
                 func,
                 scalar,
                 r,
                 seen_vd[1024*r+:1024],
                 expect_group[1024*r+:1024]
                 ));
        end
      end else begin
        foreach (writes_seen[r, g])
        if (writes_seen[r][g] != 0) fail("write from an operation with no destination");
      end
      op_runs[op]++;
      if (dests > 1) group_runs[op]++;
      if (measure == 3 && last_write_cycle > group_cycles[op][sew/3][lmul])
        group_cycles[op][sew/3][lmul] = last_write_cycle;
      if (measure >= 0) begin
        int lat = (measure == 2) ? group0_cycle : result_cycle;
        int slot = (measure == 2 && !vm) ? 3 : measure;
        if (lat > latency_worst[slot]) latency_worst[slot] = lat;
      end
    end
    active = 0;
    rob = (rob + 1) % 32;
    count++;
  endtask

  // MASK-LOGIC STREAMS
  // Up to 16 mask-logic micro-ops go in back to back, each with its own destination, and the
  // monitor matches writes by register and events by ROB index. Registers stay fixed for the
  // whole stream. A kill takes one micro-op and every later one, as the core's kills do, or
  // only instructions outside the stream.
  localparam int STREAM_MAX = 16;
  int stream_n;
  logic [`BV_UOP_W-1:0] stream_uop[STREAM_MAX];
  logic [1023:0] stream_expect[STREAM_MAX];
  int stream_rob[STREAM_MAX];
  int stream_pd[STREAM_MAX];
  int stream_vl[STREAM_MAX];
  int stream_vstart[STREAM_MAX];
  int stream_func[STREAM_MAX];
  bit stream_accepted[STREAM_MAX];
  bit stream_killed[STREAM_MAX];
  int stream_kill_cycle[STREAM_MAX];
  int stream_writes[STREAM_MAX][4];
  logic [1023:0] stream_seen[STREAM_MAX];
  int stream_rdone[STREAM_MAX];
  int stream_done[STREAM_MAX];
  int stream_rdone_next;
  int stream_done_next;
  int stream_first_accept;
  int stream_first_write;
  int stream_last_write;
  int stream_last_done;
  int stream_kills = 0;
  int stream_count = 0;
  int stream_classes[5];  // vl 0, 1, part of a word, part of a group, 1024

  function automatic bit mask_logic(int f, bit vs2, bit vs1);
    case (f)
      0: return vs2 & !vs1;
      1: return vs2 & vs1;
      2: return vs2 | vs1;
      3: return vs2 ^ vs1;
      4: return vs2 | !vs1;
      5: return !(vs2 & vs1);
      6: return !(vs2 | vs1);
      default: return !(vs2 ^ vs1);
    endcase
  endfunction

  function automatic int stream_index(int r);
    for (int k = 0; k < stream_n; k++) if (stream_rob[k] == r) return k;
    return -1;
  endfunction

  // The next event in order must belong to k, with only killed micro-ops skipped.
  // An event of a killed micro-op is dropped up to the cycle its kill is applied.
  function automatic bit stream_late(int k);
    return stream_killed[k] && cycle >= stream_kill_cycle[k] + KILL_APPLY;
  endfunction

  function automatic bit stream_in_order(int k, int next);
    if (k < next) return 0;
    for (int j = next; j < k; j++) if (!stream_killed[j]) return 0;
    return 1;
  endfunction

  always @(posedge clk) begin
    if (!rst && stream_on) begin
      if (s_uop_valid && s_uop_ready && stream_first_accept < 0) stream_first_accept = cycle;
      if (m_wr_valid && m_wr_ready) begin
        automatic int k = -1;
        for (int j = 0; j < stream_n; j++)
        if (stream_accepted[j] && stream_pd[j] == m_wr_preg) k = j;
        if (k < 0) fail($sformatf("stream: write of preg %0d owned by no micro-op", m_wr_preg));
        else if (stream_late(k)) fail($sformatf("stream: write for killed micro-op %0d", k));
        else if (!stream_killed[k]) begin
          if (stream_writes[k][m_wr_group] != 0)
            fail($sformatf("stream: micro-op %0d group %0d written twice", k, m_wr_group));
          stream_writes[k][m_wr_group]++;
          stream_seen[k][256*m_wr_group+:256] = m_wr_data;
          last_own_event[stream_rob[k]] = cycle;
          if (!m_wr_final || m_wr_strb !== '1) fail("stream: partial or non-final group write");
          if (stream_first_write < 0) stream_first_write = cycle;
          stream_last_write = cycle;
        end
      end
      if (m_rdone_valid) begin
        automatic int k = stream_index(m_rdone_rob);
        if (k >= 0 && stream_accepted[k] && stream_killed[k] && !stream_late(k)) begin
        end else if (k < 0 || !stream_accepted[k] || stream_killed[k] ||
            !stream_in_order(k, stream_rdone_next))
          fail($sformatf("stream: rdone for ROB %0d out of order", m_rdone_rob));
        else begin
          stream_rdone[k]++;
          stream_rdone_next = k + 1;
        end
      end
      if (m_done_valid) begin
        automatic int k = stream_index(m_done_rob);
        if (k >= 0 && stream_accepted[k] && stream_killed[k] && !stream_late(k)) begin
        end else if (k < 0 || !stream_accepted[k] || stream_killed[k] ||
            !stream_in_order(k, stream_done_next))
          fail($sformatf("stream: done for ROB %0d out of order", m_done_rob));
        else begin
          if (stream_rdone[k] == 0) fail("stream: done before rdone");
          check_done_lag($sformatf("mask stream micro-op %0d", k));
          for (int g = 0; g < 4; g++)
          if (stream_writes[k][g] != 1) fail($sformatf("stream: done of %0d before its writes", k));
          if (m_done_fflags !== 0 || m_done_vxsat !== 0) fail("stream: flags on a mask-logic done");
          stream_done[k]++;
          stream_done_next = k + 1;
          stream_last_done = cycle;
        end
      end
      if (m_result_valid) fail("stream: scalar result from mask logic");
    end
  end

  // vl of one of the five classes
  function automatic int pick_mask_vl(int kind);
    int v;
    case (kind)
      0: return 0;
      1: return 1;
      2: return 2 + $urandom % 62;
      3: begin
        do v = 2 + $urandom % 1022; while (v % 256 == 0);
        return v;
      end
      default: return 1024;
    endcase
  endfunction

  task automatic make_stream(int n, int force_vl, int force_vstart, int force_func, int force_sew,
                             int force_lmul);
    int used[64];
    int kind;
    foreach (used[i]) used[i] = 0;
    for (int p = 0; p < 64; p++) for (int w = 0; w < 32; w++) regs[p][32*w+:32] = $urandom;
    stream_n = n;
    for (int k = 0; k < n; k++) begin
      int p2k, p1k, poldk;
      bit z2k, z1k, zoldk;
      logic [1023:0] vs2, vs1, old;
      int sewk, lmulk;
      kind = $urandom % 5;
      stream_vl[k] = (force_vl >= 0) ? force_vl : pick_mask_vl(kind);
      if (force_vl < 0) stream_classes[kind]++;
      if (force_vstart >= 0) stream_vstart[k] = force_vstart;
      else begin
        case ($urandom % 6)
          0: stream_vstart[k] = (stream_vl[k] > 0) ? $urandom % stream_vl[k] : 0;
          1: stream_vstart[k] = stream_vl[k] + $urandom % 4;
          2: stream_vstart[k] = 256 * ($urandom % 4) + $urandom % 3;
          default: stream_vstart[k] = 0;
        endcase
        if (stream_vstart[k] > 1023) stream_vstart[k] = 1023;
      end
      stream_func[k] = (force_func >= 0) ? force_func : $urandom % 8;
      sewk = (force_sew >= 0) ? force_sew : $urandom % 4;
      lmulk = (force_lmul >= 0) ? force_lmul : 3;
      if (vlmax(sewk, lmulk) < stream_vl[k]) sewk = 0;
      stream_pd[k] = pick_free(used);
      p2k = $urandom % 64;
      p1k = $urandom % 64;
      poldk = $urandom % 64;
      z2k = ($urandom % 8 == 0);
      z1k = ($urandom % 8 == 0);
      zoldk = ($urandom % 8 == 0);
      vs2 = read_reg(p2k, z2k);
      vs1 = read_reg(p1k, z1k);
      old = read_reg(poldk, zoldk);
      stream_expect[k] = old;
      for (int i = stream_vstart[k]; i < stream_vl[k]; i++)
        stream_expect[k][i] = mask_logic(stream_func[k], vs2[i], vs1[i]);
      stream_rob[k] = (rob + k) % 32;
      stream_uop[k] = '0;
      stream_uop[k][6:0] = `BV_OP_V;
      stream_uop[k][11:7] = $urandom;
      stream_uop[k][`BV_FUNCT3] = `BV_OPMVV;
      stream_uop[k][`BV_VS1] = $urandom;
      stream_uop[k][`BV_VS2] = $urandom;
      stream_uop[k][`BV_VM] = 1'b1;
      stream_uop[k][`BV_FUNCT6] = {3'b011, 3'(stream_func[k])};
      stream_uop[k][`BV_UOP_ROB] = stream_rob[k];
      stream_uop[k][`BV_UOP_CLS] = `BV_CLS_PERM;
      stream_uop[k][`BV_UOP_SHAPE] = `BV_SHAPE_WHOLE;
      stream_uop[k][`BV_UOP_SEW] = sewk;
      stream_uop[k][`BV_UOP_EEW] = sewk;
      stream_uop[k][`BV_UOP_LMUL] = lmulk;
      stream_uop[k][`BV_UOP_VL] = stream_vl[k];
      stream_uop[k][`BV_UOP_VSTART] = stream_vstart[k];
      stream_uop[k][`BV_UOP_NREG] = 1;
      stream_uop[k][`BV_UOP_SCALAR] = {$urandom, $urandom};
      // list entries and tags above entry 0 are noise that the unit must not use
      stream_uop[k][`BV_UOP_PD] = {{7{6'($urandom)}}, 6'(stream_pd[k])};
      stream_uop[k][`BV_UOP_POLD] = {{7{6'($urandom)}}, 6'(poldk)};
      stream_uop[k][`BV_UOP_P1] = {{7{6'($urandom)}}, 6'(p1k)};
      stream_uop[k][`BV_UOP_P2] = {{7{6'($urandom)}}, 6'(p2k)};
      stream_uop[k][`BV_UOP_PM] = $urandom;
      stream_uop[k][`BV_UOP_ZOLD] = {7'($urandom), zoldk};
      stream_uop[k][`BV_UOP_Z1] = {7'($urandom), z1k};
      stream_uop[k][`BV_UOP_Z2] = {7'($urandom), z2k};
      stream_accepted[k] = 0;
      stream_killed[k] = 0;
      stream_rdone[k] = 0;
      stream_done[k] = 0;
      stream_seen[k] = 'x;
      for (int g = 0; g < 4; g++) stream_writes[k][g] = 0;
    end
  endtask

  function automatic bit stream_done_pending();
    for (int j = 0; j < stream_n; j++) if (!stream_killed[j] && stream_done[j] == 0) return 1;
    return 0;
  endfunction

  task automatic run_stream(bit allow_kill);
    int k = 0;
    int wait_cycles;
    stream_rdone_next = 0;
    stream_done_next = 0;
    stream_first_accept = -1;
    stream_first_write = -1;
    stream_last_write = -1;
    stream_last_done = -1;
    stream_on = 1;
    while (k < stream_n) begin
      @(negedge clk);
      s_kill = 0;
      s_kill_mask = 0;
      if (allow_kill && ($urandom % 30 == 0)) begin
        s_kill = 1;
        if ($urandom % 3 == 0) begin
          // instructions outside the stream only
          s_kill_mask = $urandom;
          for (int j = 0; j < stream_n; j++) s_kill_mask[stream_rob[j]] = 1'b0;
        end else begin
          int from = $urandom % (k + 1);
          for (int j = from; j < stream_n; j++) begin
            s_kill_mask[stream_rob[j]] = 1'b1;
            if (!stream_killed[j]) stream_kill_cycle[j] = cycle;
            stream_killed[j] = 1;
          end
          stream_kills++;
        end
      end
      if (stream_killed[k]) begin
        // the queue may still send a killed micro-op until the kill has been applied
        s_uop_valid = (cycle < stream_kill_cycle[k] + KILL_APPLY) && ($urandom % 4 != 0);
        s_uop = stream_uop[k];
        @(posedge clk);
        if (s_uop_valid && s_uop_ready) begin
          stream_accepted[k] = 1;
          if (cycle > stream_kill_cycle[k]) kills_taken_after++;
        end
        k++;
      end else begin
        s_uop_valid = 1;
        s_uop = stream_uop[k];
        @(posedge clk);
        if (s_uop_ready) begin
          stream_accepted[k] = 1;
          k++;
        end
      end
    end
    @(negedge clk);
    s_uop_valid = 0;
    s_uop = {$urandom, $urandom};
    s_kill = 0;
    s_kill_mask = 0;

    wait_cycles = 0;
    while (wait_cycles < 3000 && (!m_idle || stream_done_pending())) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (rd_latency + 2) @(negedge clk);
    if (!m_idle) fail("stream: not idle at the end");
    stream_on = 0;
    for (int j = 0; j < stream_n; j++) begin
      if (stream_killed[j]) continue;
      if (stream_done[j] != 1 || stream_rdone[j] != 1)
        fail($sformatf("stream: micro-op %0d done %0d rdone %0d", j, stream_done[j],
                       stream_rdone[j]));
      for (int g = 0; g < 4; g++)
      if (stream_writes[j][g] != 1)
        fail($sformatf("stream: micro-op %0d group %0d written %0d times", j, g,
                       stream_writes[j][g]));
      if (stream_seen[j] !== stream_expect[j])
        fail($sformatf(
             "stream: micro-op %0d func %0d vl %0d vstart %0d differs\n seen     %h\n expected %h",
             j, stream_func[j], stream_vl[j], stream_vstart[j], stream_seen[j],
             stream_expect[j]));
      op_runs[MLOGIC]++;
    end
    rob = (rob + stream_n) % 32;
    count += stream_n;
    stream_count++;
  endtask

  // Rate of a stream of 16 independent vmand.mm with free ports
  task automatic measure_stream(int sew_code, int lmul_code, int stream_vl_value, string label);
    real per_insn;
    real per_cycle;
    ready_bias = 100;
    make_stream(16, stream_vl_value, 0, 1, sew_code, lmul_code);
    run_stream(0);
    per_insn = real'(stream_last_write - stream_first_accept + 1) / 16.0;
    per_cycle = 64.0 / real'(stream_last_write - stream_first_write + 1);
    $display("MEASURE perm vmand.mm stream %s (read latency %0d): %0.2f cycles per instruction, %0.2f groups written per cycle",
             label, rd_latency, per_insn, per_cycle);
  endtask

  // BACK-TO-BACK SLIDES
  // Builds a stream on one register file. Sources may overlap other micro-ops' destinations,
  // because the register model is never written.
  task automatic make_slide_stream(int n, int force_op, int force_sew, int force_lmul);
    int next_pd = 0;
    fill_regs();
    keep_regs = 1;
    slide_stream_count = 0;
    for (int k = 0; k < n; k++) begin
      int o = (force_op >= 0) ? force_op : int'(SLIDEUP) + $urandom % 6;
      make_uop(o, force_sew, force_lmul);
      if (next_pd + dests > 64) break;
      for (int j = 0; j < 8; j++) pd_group[j] = (j < dests) ? next_pd + j : 0;
      next_pd += dests;
      uop[`BV_UOP_PD] = '0;
      for (int j = 0; j < 8; j++) uop[`BV_UOP_PD] = uop[`BV_UOP_PD] | (48'(pd_group[j]) << (6 * j));
      slide_stream_uop[k] = uop;
      slide_stream_expect[k] = expect_group;
      slide_stream_dests[k] = dests;
      slide_stream_rob[k] = rob;
      for (int j = 0; j < 8; j++) slide_stream_pd[k][j] = pd_group[j];
      slide_stream_what[k] = $sformatf("%s sew %0d lmul %0d vl %0d vstart %0d vm %0d scalar %h", op.name(),
                                 sew, lmul, vl, vstart, vm, scalar);
      rob = (rob + 1) % 32;
      slide_stream_count++;
    end
    keep_regs = 0;
  endtask

  int slide_stream_kills = 0;
  int slide_streams_run = 0;

  task automatic run_slide_stream(bit allow_kill);
    int kill_at = (allow_kill && ($urandom % 3 == 0)) ? $urandom % (slide_stream_count * 10) : -1;
    int offer_limit = slide_stream_count;
    int wait_cycles = 0;
    int live_done;
    slide_stream_accepted = 0;
    slide_stream_rdone_next = 0;
    slide_stream_done_next = 0;
    slide_stream_first_write = -1;
    slide_stream_last_write = -1;
    slide_stream_group_writes = 0;
    for (int k = 0; k < slide_stream_count; k++) begin
      slide_stream_seen[k] = 'x;
      slide_stream_killed[k] = 0;
      slide_stream_rdone[k] = 0;
      slide_stream_done[k] = 0;
      for (int r = 0; r < 8; r++) for (int g = 0; g < 4; g++) slide_stream_writes[k][r][g] = 0;
    end
    slide_stream_mode = 1;
    @(negedge clk);
    forever begin
      live_done = 1;
      for (int k = 0; k < slide_stream_count; k++) if (!slide_stream_killed[k] && slide_stream_done[k] == 0) live_done = 0;
      if (live_done || wait_cycles > 4000) break;
      s_uop_valid = (slide_stream_accepted < offer_limit);
      s_uop = (slide_stream_accepted < offer_limit) ? slide_stream_uop[slide_stream_accepted] : {$urandom, $urandom};
      if (wait_cycles == kill_at) begin
        // the target and every younger micro-op, as a real kill does
        int target = 0;
        while (target < slide_stream_accepted && slide_stream_done[target] != 0) target++;
        if (target < slide_stream_accepted) target = target + $urandom % (slide_stream_accepted - target + 1);
        s_kill = 1;
        s_kill_mask = $urandom;
        for (int k = 0; k < slide_stream_count; k++) s_kill_mask[slide_stream_rob[k]] = (k >= target);
        offer_limit = target;
        if (slide_stream_accepted >= target) s_uop_valid = 0;
      end else if (allow_kill && ($urandom % 40 == 0)) begin
        s_kill = 1;
        s_kill_mask = $urandom;
        for (int k = 0; k < slide_stream_count; k++) s_kill_mask[slide_stream_rob[k]] = 0;
      end
      #0.5;
      if (s_uop_valid && s_uop_ready) slide_stream_accepted++;
      @(posedge clk);
      if (s_kill) begin
        for (int k = 0; k < slide_stream_count; k++)
        if (s_kill_mask[slide_stream_rob[k]] && !slide_stream_killed[k]) begin
          slide_stream_killed[k] = 1;
          slide_stream_kill_cycle[k] = cycle;
        end
      end
      @(negedge clk);
      s_kill = 0;
      s_kill_mask = 0;
      s_uop_valid = 0;
      wait_cycles++;
    end
    if (offer_limit < slide_stream_count) slide_stream_kills++;

    // quiet and idle again
    wait_cycles = 0;
    while (!m_idle && wait_cycles < 300) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (rd_latency + 2) @(negedge clk);
    if (!m_idle) fail("slide stream: not idle at the end");
    slide_stream_mode = 0;

    for (int k = 0; k < slide_stream_count; k++) begin
      // a done after the kill was applied has failed in the monitor
      if (slide_stream_killed[k]) continue;
      if (k >= slide_stream_accepted) fail($sformatf("slide stream: micro-op %0d never accepted", k));
      if (slide_stream_done[k] != 1 || slide_stream_rdone[k] != 1)
        fail($sformatf("slide stream: micro-op %0d (%s): done %0d rdone %0d", k, slide_stream_what[k],
                       slide_stream_done[k], slide_stream_rdone[k]));
      for (int r = 0; r < slide_stream_dests[k]; r++) begin
        for (int g = 0; g < 4; g++)
        if (slide_stream_writes[k][r][g] != 1)
          fail($sformatf("slide stream: micro-op %0d register %0d group %0d written %0d times", k, r, g,
                         slide_stream_writes[k][r][g]));
        if (slide_stream_seen[k][1024*r+:1024] !== slide_stream_expect[k][1024*r+:1024])
          fail($sformatf("slide stream: micro-op %0d (%s): register %0d differs\n seen     %h\n expected %h",
                         k, slide_stream_what[k], r, slide_stream_seen[k][1024*r+:1024],
                         slide_stream_expect[k][1024*r+:1024]));
      end
    end
    slide_streams_run++;
    count += slide_stream_accepted;
  endtask

  // Cycles from acceptance to the last write and from the first write to the last, LMUL 8,
  // SEW 8, vl = VLMAX, unmasked, free ports.
  task automatic measure_lmul8(int o, logic [63:0] offset, bit immediate, output int to_last,
                               output int first_to_last);
    force_vm = 1;
    force_vstart = 0;
    force_offset = 1;
    forced_offset = offset;
    full_vl = 1;
    make_uop(o, 0, 3);
    uop[`BV_FUNCT3] = immediate ? `BV_OPIVI : `BV_OPIVX;
    if (immediate) uop[`BV_VS1] = offset[4:0];
    run_uop(0, -1);
    to_last = last_write_cycle;
    first_to_last = last_write_cycle - group0_cycle;
    full_vl = 0;
    force_vm = -1;
    force_vstart = -1;
    force_offset = 0;
  endtask

  // Groups written per cycle over a stream of 16 vslidedown.vi at LMUL 1, SEW 8, vl = VLMAX.
  task automatic measure_slide_stream(int mask_setting, output real rate);
    force_vm = mask_setting;
    force_vstart = 0;
    force_offset = 1;
    forced_offset = 1 + $urandom % 31;
    full_vl = 1;
    make_slide_stream(16, SLIDEDOWN, 0, 0);
    for (int k = 0; k < slide_stream_count; k++) begin
      // every micro-op takes the immediate form
      slide_stream_uop[k][`BV_FUNCT3] = `BV_OPIVI;
      slide_stream_uop[k][`BV_VS1] = forced_offset[4:0];
    end
    run_slide_stream(0);
    rate = real'(slide_stream_group_writes) / real'(slide_stream_last_write - slide_stream_first_write + 1);
    full_vl = 0;
    force_vm = -1;
    force_vstart = -1;
    force_offset = 0;
  endtask

  // Slide offsets by class: zero, one, across a group, random, VLMAX - 1, VLMAX, past VLMAX,
  // past 2^63, all ones, and a large value whose low bits are small.
  function automatic logic [63:0] class_offset(int class_index, int max, int s);
    case (class_index)
      0: return 0;
      1: return 1;
      2: return (32 >> s) + 1;
      3: return (max > 0) ? $urandom % max : 0;
      4: return (max > 0) ? max - 1 : 0;
      5: return max;
      6: return max + 1 + $urandom % 300;
      7: return {1'b1, 31'd0, 32'($urandom % 4)};
      8: return '1;
      default: return {32'd1, 32'($urandom % 8)};
    endcase
  endfunction
  localparam int OFFSET_CLASSES = 10;

  // GATHER STREAMS
  // Independent vrgather.vv micro-ops at LMUL 1 are offered back to back. They share their
  // sources and differ in destination, so each must produce the same register.
  task automatic gather_run_stream(int gather_stream_sew, bit gather_stream_vm, bit kill_one, output real rate);
    int used[64];
    int first_cycle;
    int wait_cycles;
    logic [`BV_UOP_W-1:0] base_uop;
    make_uop(GATHER_VV, gather_stream_sew, 0);
    // the mask setting is forced and the expected register recomputed
    vm = gather_stream_vm;
    uop[`BV_VM] = vm;
    compute_expected();
    compute_group_expected();
    base_uop = uop;
    foreach (used[i]) used[i] = 0;
    foreach (pd_group[i]) used[pd_group[i]] = 1;
    foreach (pold_group[i]) used[pold_group[i]] = 1;
    foreach (p1_group[i]) used[p1_group[i]] = 1;
    foreach (p2[i]) used[p2[i]] = 1;
    used[pm] = 1;
    gather_stream_pd[0] = pd;
    for (int k = 1; k < GATHER_STREAM_UOPS; k++) gather_stream_pd[k] = pick_free(used);
    foreach (gather_stream_finals[k, g]) gather_stream_finals[k][g] = 0;
    foreach (gather_stream_seen[k]) gather_stream_seen[k] = 'x;
    gather_stream_rob = rob;
    gather_stream_rdones = 0;
    gather_stream_dones = 0;
    gather_stream_next_rdone = 0;
    gather_stream_next_done = 0;
    gather_stream_killed = kill_one ? 2 + $urandom % (GATHER_STREAM_UOPS - 4) : -1;
    gather_stream_kill_cycle = 1 << 30;
    gather_stream_last_write = -1;
    gather_streaming = 1;
    first_cycle = -1;
    for (int k = 0; k < GATHER_STREAM_UOPS; k++) begin
      @(negedge clk);
      s_uop_valid = 1;
      s_uop = base_uop;
      s_uop[`BV_UOP_ROB] = (gather_stream_rob + k) % 32;
      s_uop[`BV_UOP_PD] = 48'(gather_stream_pd[k]);
      @(posedge clk);
      while (!s_uop_ready) @(posedge clk);
      if (first_cycle < 0) first_cycle = cycle;
      // the kill of one micro-op alone, as when micro-ops issue out of program order
      if (k == gather_stream_killed) begin
        fork
          begin
            int delay = $urandom % 12;
            repeat (delay) @(negedge clk);
            @(negedge clk);
            s_kill = 1;
            s_kill_mask = 32'h1 << ((gather_stream_rob + gather_stream_killed) % 32);
            @(posedge clk);
            gather_stream_kill_cycle = cycle;
            @(negedge clk);
            s_kill = 0;
            s_kill_mask = 0;
          end
        join_none
      end
    end
    @(negedge clk);
    s_uop_valid = 0;
    wait_cycles = 0;
    while (gather_stream_dones < GATHER_STREAM_UOPS - kill_one && wait_cycles < 20000) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (4) @(negedge clk);
    gather_streaming = 0;
    if (gather_stream_dones != GATHER_STREAM_UOPS - kill_one || gather_stream_rdones != GATHER_STREAM_UOPS - kill_one)
      fail($sformatf("stream: %0d rdone, %0d done", gather_stream_rdones, gather_stream_dones));
    wait_cycles = 0;
    while (!m_idle && wait_cycles < 200) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!m_idle) fail("not idle after a stream");
    for (int k = 0; k < GATHER_STREAM_UOPS; k++) begin
      if (k == gather_stream_killed) continue;
      for (int g = 0; g < 4; g++)
        if (gather_stream_finals[k][g] != 1) fail($sformatf("stream micro-op %0d group %0d final writes %0d",
                                                     k, g, gather_stream_finals[k][g]));
      if (gather_stream_seen[k] !== expect_group[1023:0])
        fail($sformatf("stream micro-op %0d: register differs\n seen     %h\n expected %h", k,
                       gather_stream_seen[k], expect_group[1023:0]));
    end
    rate = 4.0 * GATHER_STREAM_UOPS / (gather_stream_last_write - first_cycle + 1);
    rob = (gather_stream_rob + GATHER_STREAM_UOPS) % 32;
  endtask

  // RUN
  op_t old_ops[4] = '{MV_S_X, FMV_S_F, RED, WRED};  // core writes over the old register
  int uops;
  int streams;
  string fred_path;
  bit slide_sweep;
  int slide_streams;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("uops=%d", uops)) uops = 3000;
    if (!$value$plusargs("rd_latency=%d", rd_latency)) rd_latency = 3;
    if (!$value$plusargs("streams=%d", streams)) streams = 40;
    slide_sweep = $test$plusargs("slide_sweep");
    if (!$value$plusargs("slide_streams=%d", slide_streams)) slide_streams = 150;
    void'($urandom(seed));
    count = 0;
    s_uop_valid = 0;
    s_uop = 0;
    s_kill = 0;
    s_kill_mask = 0;
    s_rd_valid = 0;
    s_rd_data = 0;
    s_rd_upper = 0;
    ready_bias = 100;
    latency_worst = '{-1, -1, -1, -1};
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 0;

    // scalar-result latency with free ports, LMUL=1, every SEW and both mask settings
    for (int i = 0; i < 64; i++) begin
      make_uop(CPOP, i % 4, 0);
      run_uop(0, 0);
      make_uop(MV_X_S, i % 4, 0);
      run_uop(0, 1);
      make_uop(RED, i % 4, 0);
      if (vl == 0) begin
        make_uop(RED, i % 4, 0);
      end
      if (vl != 0) run_uop(0, 2);
    end
    $display(
        "MEASURE perm latency (read latency %0d): vcpop.m %0d, vmv.x.s %0d, vredsum %0d, masked vredsum %0d cycles",
        rd_latency, latency_worst[0], latency_worst[1], latency_worst[2], latency_worst[3]);
    if (latency_worst[0] > 12 || latency_worst[1] > 12 || latency_worst[2] > 12 ||
        latency_worst[3] > 12)
      fail("scalar-result latency above 12 cycles");

    // writes over the old register, with the write port held back
    if ($test$plusargs("old_sweep")) begin
      for (int i = 0; i < 8; i++) begin
        foreach (old_ops[o]) begin
          for (int w = 0; w < 4; w++) begin
            ready_bias = (i % 2 == 0) ? 100 : 10 + $urandom % 40;
            make_uop(old_ops[o], w, -1);
            run_uop(0, -1);
          end
        end
      end
    end

    // every function at every SEW and LMUL over a written old register, with free ports
    if ($test$plusargs("full_old_sweep")) begin
      int runs;
      runs = 0;
      ready_bias = 100;
      written_old = 1;
      foreach (old_ops[o]) begin
        for (int w = 0; w < 4; w++) begin
          if ((old_ops[o] == FMV_S_F && w == 0) || (old_ops[o] == WRED && w == 3)) continue;
          for (int f = 0; f < ((old_ops[o] == RED) ? 8 : (old_ops[o] == WRED) ? 2 : 1); f++) begin
            for (int l = 0; l < 8; l++) begin
              if (l == 4) continue;
              for (int full = 0; full < 2; full++) begin
                force_func = f;
                force_vl = full ? 1024 : -1;
                make_uop(old_ops[o], w, l);
                run_uop(0, -1);
                if (old_grant_cycle < 0)
                  fail($sformatf("%s sew %0d lmul %0d: no write over the old register", op.name(),
                                 sew, lmul));
                runs++;
              end
            end
          end
        end
      end
      written_old = 0;
      force_func = -1;
      force_vl = -1;
      $display("COVER FULL_OLD_SWEEP %0d", runs);
    end

    // every gather form at every SEW and LMUL, with backpressure and kills
    for (int i = 0; i < ((uops >= 1000) ? 4 : 1); i++) begin
      for (int o = GATHER_VV; o <= GATHER_EI16; o++) begin
        for (int w = 0; w < 4; w++) begin
          for (int l = 0; l < 8; l++) begin
            if (l == 4) continue;
            ready_bias = 30 + $urandom % 71;
            make_uop(o, w, l);
            if (lmul != l) continue;
            run_uop(1, -1);
          end
        end
      end
    end

    // random operations with backpressure and kills
    for (int i = 0; i < uops; i++) begin
      if (i % 500 == 0) ready_bias = 30 + $urandom % 71;
      make_uop(-1, -1, -1);
      run_uop(1, -1);
    end

    if ($value$plusargs("fred_vectors=%s", fred_path)) run_fred_file(fred_path);

    // mask-logic streams with backpressure and kills, then the stream rate with free ports
    for (int i = 0; i < streams; i++) begin
      ready_bias = (i % 4 == 0) ? 100 : 30 + $urandom % 71;
      make_stream(1 + $urandom % STREAM_MAX, -1, -1, -1, -1, -1);
      run_stream(i % 3 == 1);
    end
    $display("COVER MLOGIC streams %0d kills %0d vl classes %0d %0d %0d %0d %0d", stream_count,
             stream_kills, stream_classes[0], stream_classes[1], stream_classes[2],
             stream_classes[3], stream_classes[4]);
    if (streams >= 12 && stream_kills == 0) fail("no stream saw a kill");
    measure_stream(0, 3, 1024, "e8 m8 vl 1024");
    measure_stream(2, 0, 32, "e32 m1 vl 32");

    // slides at every SEW, LMUL and offset class, with random masks, vl and vstart
    if (slide_sweep) begin
      int lmuls[7] = '{5, 6, 7, 0, 1, 2, 3};
      int sweep_runs = 0;
      for (int sw = 0; sw < 4; sw++) begin
        foreach (lmuls[l]) begin
          for (int o = SLIDEUP; o <= FSLIDE1DOWN; o++) begin
            if ((o == FSLIDE1UP || o == FSLIDE1DOWN) && sw == 0) continue;
            for (int c = 0; c < ((o <= SLIDEDOWN) ? OFFSET_CLASSES : 3); c++) begin
              ready_bias = ($urandom % 2) ? 100 : 30 + $urandom % 71;
              force_vstart = ($urandom % 2) ? 0 : $urandom % 5;
              force_offset = (o <= SLIDEDOWN);
              forced_offset = class_offset(c, vlmax(sw, lmuls[l]), sw);
              make_uop(o, sw, lmuls[l]);
              run_uop(1, -1);
              sweep_runs++;
            end
          end
        end
      end
      force_vstart = -1;
      force_offset = 0;
      $display("COVER SLIDE_SWEEP %0d", sweep_runs);

      // back-to-back slides with backpressure and kills
      for (int i = 0; i < slide_streams; i++) begin
        ready_bias = ($urandom % 3 == 0) ? 100 : 30 + $urandom % 71;
        force_vstart = ($urandom % 2) ? 0 : $urandom % 5;
        make_slide_stream(2 + $urandom % 15, -1, -1, ($urandom % 2) ? 0 : -1);
        force_vstart = -1;
        run_slide_stream(1);
      end
      $display("COVER SLIDE_STREAMS %0d killed %0d", slide_streams_run, slide_stream_kills);

      // rate with free ports
      begin
        int to_last;
        int first_to_last;
        int worst_to_last[2] = '{0, 0};
        int worst_span[2] = '{0, 0};
        logic [63:0] down_offsets[4] = '{1, 5, 17, 31};
        logic [63:0] up_offsets[4] = '{1, 40, 100, 500};
        real rate_plain;
        real rate_masked;
        ready_bias = 100;
        for (int i = 0; i < 4; i++) begin
          measure_lmul8(SLIDEDOWN, down_offsets[i], 1, to_last, first_to_last);
          if (to_last > worst_to_last[0]) worst_to_last[0] = to_last;
          if (first_to_last > worst_span[0]) worst_span[0] = first_to_last;
          measure_lmul8(SLIDEUP, up_offsets[i], 0, to_last, first_to_last);
          if (to_last > worst_to_last[1]) worst_to_last[1] = to_last;
          if (first_to_last > worst_span[1]) worst_span[1] = first_to_last;
        end
        $display("MEASURE slide LMUL 8 SEW 8 (read latency %0d): vslidedown.vi %0d cycles to last write, %0d first to last; vslideup.vx %0d, %0d",
                 rd_latency, worst_to_last[0], worst_span[0], worst_to_last[1], worst_span[1]);
        if (worst_span[0] != 31 || worst_span[1] != 31)
          fail("LMUL 8 slide writes do not follow one a cycle");
        measure_slide_stream(1, rate_plain);
        measure_slide_stream(0, rate_masked);
        $display("MEASURE slide stream of 16 vslidedown.vi LMUL 1 SEW 8 (read latency %0d): %0.3f groups a cycle, masked %0.3f",
                 rd_latency, rate_plain, rate_masked);
      end
    end

    // permute cycles per register group, SEW 8 and 64, full vl, free ports
    ready_bias = 100;
    full_vl = 1;
    foreach (group_cycles[i, w, l]) group_cycles[i][w][l] = -1;
    for (int i = 0; i < 8; i++) begin
      foreach (group_cycles[o]) begin
        if (op_t'(o) < SLIDEUP || op_t'(o) > IOTA) continue;
        for (int w = 0; w < 2; w++) begin
          for (int l = 0; l < 4; l++) begin
            if (op_t'(o) == GATHER_EI16 && w == 0 && l == 3) continue;
            make_uop(o, 3 * w, l);
            run_uop(0, 3);
            if (op_t'(o) == GATHER_VV && l == 3 && w == 0) begin
              if (source_reads > source_reads_worst) source_reads_worst = source_reads;
            end
          end
        end
      end
    end
    foreach (group_cycles[o]) begin
      if (op_t'(o) < SLIDEUP || op_t'(o) > IOTA) continue;
      for (int w = 0; w < 2; w++)
        $display("MEASURE perm %s SEW %0d cycles to last write: LMUL 1 %0d, LMUL 2 %0d, LMUL 4 %0d, LMUL 8 %0d",
                 op_t'(o).name(), 8 << (3 * w), group_cycles[o][w][0], group_cycles[o][w][1],
                 group_cycles[o][w][2], group_cycles[o][w][3]);
    end
    $display("MEASURE perm vrgather.vv LMUL 8 SEW 8 source registers read: %0d",
             source_reads_worst / 4);
    if (source_reads_worst > 32) fail("vrgather.vv at LMUL 8 reads a source register twice");

    // back-to-back gathers at LMUL 1
    begin
      real rate;
      real worst[2] = '{4.0, 4.0};
      for (int w = 0; w < 4; w++) begin
        for (int m = 0; m < 2; m++) begin
          gather_run_stream(w, m, 0, rate);
          if (rate < worst[m]) worst[m] = rate;
        end
      end
      $display("MEASURE perm stream of %0d vrgather.vv LMUL 1: %0.2f groups written per cycle masked, %0.2f unmasked",
               GATHER_STREAM_UOPS, worst[0], worst[1]);
      // gather_streams with one micro-op killed in their midst
      for (int i = 0; i < 8; i++) gather_run_stream(i % 4, i / 4, 1, rate);
    end

    for (int i = 0; i < OP_COUNT; i++) begin
      $display("COVER %s %0d", op_t'(i).name(), op_runs[i]);
      if (uops >= 1000 && op_runs[i] == 0) fail($sformatf("%s never completed", op_t'(i).name()));
      if (uops >= 1000 && op_t'(i) >= SLIDEUP && op_t'(i) <= IOTA && group_runs[i] == 0)
        fail($sformatf("%s never completed at LMUL above 1", op_t'(i).name()));
    end
    $display("COVER killed micro-ops taken in the cycle after their kill %0d", kills_taken_after);
    if (errors == 0)
      $display("PASS tb_perm seed=%0d uops=%0d kills=%0d resets=%0d", seed, count, kills, resets);
    else $error("FAIL tb_perm seed=%0d errors=%0d uops=%0d", seed, errors, count);
    $finish;
  end

endmodule
