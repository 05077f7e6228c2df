// Dispatch and rename: decode, vsetvl, LMUL splitting, ROB and register renaming.
`include "bv_defs.vh"

module bv_dispatch #(
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst,
    input wire s_insn_valid,
    output wire s_insn_ready,
    input wire [31:0] s_insn_bits,
    input wire [TAG_W-1:0] s_insn_tag,
    input wire [63:0] s_insn_rs1,
    input wire [63:0] s_insn_rs2,
    input wire [63:0] s_insn_frs1,
    input wire [2:0] s_insn_frm,
    input wire [1:0] s_insn_vxrm,
    input wire [10:0] s_insn_vstart,
    input wire [1:0] s_insn_priv,
    input wire s_insn_sum,
    input wire s_insn_mxr,
    output wire m_status_valid,
    input wire m_status_ready,
    output wire [TAG_W-1:0] m_status_tag,
    output wire m_status_trap,
    output wire [4:0] m_status_cause,
    output wire [63:0] m_status_tval,
    output wire [10:0] m_status_vstart,
    output wire m_status_vl_valid,
    output wire [10:0] m_status_vl,
    output wire m_result_valid,
    output wire [TAG_W-1:0] m_result_tag,
    output wire m_result_fp,
    output wire [63:0] m_result_data,
    output wire m_result_vcfg,
    output wire [10:0] m_result_vl,
    output wire [63:0] m_result_vtype,
    input wire s_retire_valid,
    input wire s_kill,
    output wire m_done_valid,
    output wire [TAG_W-1:0] m_done_tag,
    output wire [4:0] m_done_fflags,
    output wire m_done_vxsat,
    output wire m_uop_valid,
    input wire m_uop_ready,
    output wire [`BV_UOP_W-1:0] m_uop,
    output wire m_sbclr_valid,
    output wire [5:0] m_sbclr_preg,
    output wire m_kill,
    output wire [31:0] m_kill_mask,
    output wire m_retire_valid,
    output wire [4:0] m_retire_rob,
    output wire [4:0] m_rob_head,
    input wire [`BV_LANE_CLASSES-1:0] s_seq_rdone_valid,
    input wire [`BV_LANE_CLASSES*5-1:0] s_seq_rdone_rob,
    input wire [`BV_LANE_CLASSES-1:0] s_seq_done_valid,
    input wire [`BV_LANE_CLASSES*5-1:0] s_seq_done_rob,
    input wire [`BV_LANE_CLASSES*5-1:0] s_seq_done_fflags,
    input wire [`BV_LANE_CLASSES-1:0] s_seq_done_vxsat,
    input wire s_ld_status_valid,
    input wire [4:0] s_ld_status_rob,
    input wire s_ld_status_trap,
    input wire [4:0] s_ld_status_cause,
    input wire [63:0] s_ld_status_tval,
    input wire [10:0] s_ld_status_vstart,
    input wire s_ld_status_vl_valid,
    input wire [10:0] s_ld_status_vl,
    input wire s_ld_rdone_valid,
    input wire [4:0] s_ld_rdone_rob,
    input wire s_ld_done_valid,
    input wire [4:0] s_ld_done_rob,
    input wire s_st_status_valid,
    input wire [4:0] s_st_status_rob,
    input wire s_st_status_trap,
    input wire [4:0] s_st_status_cause,
    input wire [63:0] s_st_status_tval,
    input wire [10:0] s_st_status_vstart,
    input wire s_st_rdone_valid,
    input wire [4:0] s_st_rdone_rob,
    input wire s_st_done_valid,
    input wire [4:0] s_st_done_rob,
    input wire s_pm_rdone_valid,
    input wire [4:0] s_pm_rdone_rob,
    input wire s_pm_done_valid,
    input wire [4:0] s_pm_done_rob,
    input wire [4:0] s_pm_done_fflags,
    input wire s_pm_done_vxsat,
    input wire s_pm_result_valid,
    output wire s_pm_result_ready,
    input wire [4:0] s_pm_result_rob,
    input wire s_pm_result_fp,
    input wire [63:0] s_pm_result_data,
    output wire m_idle
);


  // RESET RELEASE
  reg rst_done_reg;
  always @(posedge clk) begin
    rst_done_reg <= ~rst;
  end
  wire                 open = ~rst & rst_done_reg;

  // DECODE STAGE
  reg                  d_valid_reg;
  reg  [         31:0] d_insn_reg;
  reg  [    TAG_W-1:0] d_tag_reg;
  reg  [         63:0] d_rs1_reg;
  reg  [         63:0] d_rs2_reg;
  reg  [         63:0] d_frs1_reg;
  reg  [          2:0] d_frm_reg;
  reg  [          1:0] d_vxrm_reg;
  reg  [         10:0] d_vstart_reg;
  reg  [          1:0] d_priv_reg;
  reg                  d_sum_reg;
  reg                  d_mxr_reg;
  reg                  d_rob_valid_reg;  // ROB entry already taken
  reg  [`BV_ROB_W-1:0] d_rob_reg;
  reg  [          7:0] d_sent_reg;  // micro-ops already sent
  reg  [          7:0] d_alloc_reg;  // load registers allocated ahead of the micro-op

  wire [          8:0] vtype;
  wire [         10:0] vl;

  // DECODE AT ACCEPTANCE
  // The incoming instruction is decoded against the current vtype and vl and the result is held
  // with it, which keeps decode off the renaming path. A vsetvl sets the speculative vtype and vl
  // when it is accepted, so the instruction behind it is decoded against them in the next cycle.
  wire                 in_illegal;
  wire                 in_cfg;
  wire                 illegal;
  wire                 cfg;
  wire [          2:0] cls;
  wire [          2:0] shape;
  wire                 load;
  wire                 store;
  wire                 vd_write;
  wire [          7:0] uop_mask;
  wire [          3:0] nreg;
  wire [          2:0] eew;
  wire [          2:0] lmul;
  wire [         10:0] vl_eff;
  wire [          1:0] scalar_sel;
  wire [          3:0] p1_count;
  wire [          1:0] p1_shift;
  wire [          3:0] p2_count;
  wire [          1:0] p2_shift;
  wire                 p2_pair;
  wire [          3:0] p3_count;
  wire                 accept;

  bv_dispatch_decode u_decode (
      .clk         (clk),
      .s_accept    (accept),
      .s_insn      (s_insn_bits),
      .s_vill      (vtype[8]),
      .s_vsew      (vtype[`BV_VSEW]),
      .s_vlmul     (vtype[`BV_VLMUL]),
      .s_vl        (vl),
      .s_vstart    (s_insn_vstart),
      .m_in_illegal(in_illegal),
      .m_in_cfg    (in_cfg),
      .m_illegal   (illegal),
      .m_cfg       (cfg),
      .m_cls       (cls),
      .m_shape     (shape),
      .m_load      (load),
      .m_store     (store),
      .m_vd_write  (vd_write),
      .m_uop_mask  (uop_mask),
      .m_nreg      (nreg),
      .m_eew       (eew),
      .m_lmul      (lmul),
      .m_vl        (vl_eff),
      .m_scalar_sel(scalar_sel),
      .m_p1_count  (p1_count),
      .m_p1_shift  (p1_shift),
      .m_p2_count  (p2_count),
      .m_p2_shift  (p2_shift),
      .m_p2_pair   (p2_pair),
      .m_p3_count  (p3_count)
  );

  // SUBUNITS
  wire rob_room;
  wire [`BV_ROB_W-1:0] rob_tail;
  wire cand_valid;
  wire [`BV_PREG_W-1:0] cand;
  wire recovering;
  wire [`BV_AREGS*`BV_PREG_W-1:0] map;
  wire [`BV_AREGS-1:0] map_written;
  wire [6:0] awaiting_count;
  wire commit_valid;
  wire [`BV_AREG_W-1:0] commit_vd;
  wire [7:0] commit_mask;
  wire [`BV_PLIST_W-1:0] commit_new;
  wire [`BV_PLIST_W-1:0] commit_old;
  wire [8:0] commit_vtype;
  wire [10:0] commit_vl;
  wire [`BV_ROB_DEPTH-1:0] rob_done;
  wire [`BV_PREGS-1:0] reading;
  wire stage_ready;
  wire rob_empty;
  wire lookup_live;
  wire [TAG_W-1:0] lookup_tag;
  wire [8:0] new_vtype;
  wire [10:0] new_vl;
  wire pm_take;

  // SEQUENCING
  wire [4:0] vd = d_insn_reg[`BV_VD];
  wire entry_ok = d_rob_valid_reg | rob_room;
  wire [`BV_ROB_W-1:0] rob_index = d_rob_valid_reg ? d_rob_reg : rob_tail;
  wire has_uop = (uop_mask != 8'd0);
  wire [7:0] remaining = uop_mask & ~d_sent_reg;
  wire [7:0] cur_bit = remaining & (~remaining + 8'd1);
  wire last_uop = ((remaining & ~cur_bit) == 8'd0);

  function [2:0] bit_index;
    input [7:0] onehot;
    integer b;
    begin
      bit_index = 3'd0;
      for (b = 0; b < 8; b = b + 1) begin
        if (onehot[b]) bit_index = b[2:0];
      end
    end
  endfunction

  wire [2:0] cur_k = bit_index(cur_bit);

  // Loads and group permutes take their registers one a cycle ahead and the last one with the
  // micro-op.
  wire many = load | ((cls == `BV_CLS_PERM) & (nreg > 4'd1));
  wire [7:0] load_need = many ? ((8'd1 << nreg) - 8'd1) : 8'd0;
  wire [7:0] load_left = load_need & ~d_alloc_reg;
  wire [7:0] load_bit = load_left & (~load_left + 8'd1);
  wire load_many = ((load_left & ~load_bit) != 8'd0);
  wire [2:0] load_j = bit_index(load_bit);

  wire live = d_valid_reg & ~illegal & ~recovering;
  wire prep_alloc = live & many & has_uop & load_many & entry_ok & cand_valid;
  wire handshake_alloc = many ? (load_left != 8'd0) : vd_write;
  wire uop_valid = live & has_uop & entry_ok & ~(many & load_many) &
                   (~handshake_alloc | cand_valid);
  wire uop_fire = uop_valid & stage_ready;
  wire alloc_fire = prep_alloc | (uop_fire & handshake_alloc);
  wire [2:0] alloc_j = many ? load_j : cur_k;
  wire [4:0] alloc_areg = vd + {2'b00, alloc_j};
  wire finish = d_valid_reg & ~recovering & entry_ok & (illegal | ~has_uop | (uop_fire & last_uop));
  wire rob_alloc = d_valid_reg & ~recovering & ~d_rob_valid_reg & rob_room;

  // FAULT-ONLY-FIRST HOLD
  // Younger instructions wait until the load's status has gone to the core and set the
  // speculative vl, because a trimmed vl changes how they split. Waiting for the core's
  // handshake rather than the load unit's report keeps the core's vl in step with ours.
  wire ff_form = load & (d_insn_reg[`BV_MOP] == `BV_MOP_UNIT) &
                 (d_insn_reg[`BV_LUMOP] == `BV_LUMOP_FF);
  wire ff_held = d_valid_reg & ff_form & ~illegal & has_uop;
  reg ff_wait_reg;
  reg [TAG_W-1:0] ff_tag_reg;
  wire ff_status = ff_wait_reg & m_status_valid & m_status_ready & (m_status_tag == ff_tag_reg);

  always @(posedge clk) begin
    if (rst || s_kill) begin
      ff_wait_reg <= 1'b0;
    end else if (finish && ff_held) begin
      ff_wait_reg <= 1'b1;
    end else if (ff_status) begin
      ff_wait_reg <= 1'b0;
    end
    if (finish) ff_tag_reg <= d_tag_reg;
  end

  // KILL APPLICATION
  // The port opens again only once every unit has marked the killed micro-ops from its own copy
  // of the kill, BV_KILL_APPLY_CYCLES after the ROB's broadcast, because a new instruction may
  // take a killed ROB index again.
  reg [2:0] kill_wait_reg;
  always @(posedge clk) begin
    if (rst) begin
      kill_wait_reg <= 3'd0;
    end else if (s_kill) begin
      kill_wait_reg <= `BV_KILL_APPLY_CYCLES;
    end else if (kill_wait_reg != 3'd0) begin
      kill_wait_reg <= kill_wait_reg - 3'd1;
    end
  end
  wire kill_applied = (kill_wait_reg == 3'd0);

  assign s_insn_ready = open & kill_applied & ~recovering & ~ff_wait_reg &
                        (~d_valid_reg | (finish & ~ff_held));
  assign accept = s_insn_valid & s_insn_ready;

  // An instruction offered in a kill cycle is younger than the kill, so it is dropped.
  always @(posedge clk) begin
    if (rst || s_kill) begin
      d_valid_reg <= 1'b0;
      d_rob_valid_reg <= 1'b0;
      d_sent_reg <= 8'd0;
      d_alloc_reg <= 8'd0;
    end else if (accept) begin
      d_valid_reg <= 1'b1;
      d_rob_valid_reg <= 1'b0;
      d_sent_reg <= 8'd0;
      d_alloc_reg <= 8'd0;
    end else if (finish) begin
      d_valid_reg <= 1'b0;
    end else begin
      if (rob_alloc) begin
        d_rob_valid_reg <= 1'b1;
        d_rob_reg <= rob_tail;
      end
      if (uop_fire) d_sent_reg <= d_sent_reg | cur_bit;
      if (alloc_fire && many) d_alloc_reg <= d_alloc_reg | load_bit;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      d_insn_reg <= s_insn_bits;
      d_tag_reg <= s_insn_tag;
      d_rs1_reg <= s_insn_rs1;
      d_rs2_reg <= s_insn_rs2;
      d_frs1_reg <= s_insn_frs1;
      d_frm_reg <= s_insn_frm;
      d_vxrm_reg <= s_insn_vxrm;
      d_vstart_reg <= s_insn_vstart;
      d_priv_reg <= s_insn_priv;
      d_sum_reg <= s_insn_sum;
      d_mxr_reg <= s_insn_mxr;
    end
  end

  // MICRO-OP
  wire [`BV_UOP_W-1:0] uop;
  wire [`BV_PREG_W-1:0] alloc_old;
  wire read_valid;
  wire [`BV_ROB_W-1:0] read_rob;
  wire [`BV_PREGS-1:0] read_set;

  bv_dispatch_uop u_uop (
      .clk          (clk),
      .rst          (rst),
      .s_insn       (d_insn_reg),
      .s_rs1        (d_rs1_reg),
      .s_frs1       (d_frs1_reg),
      .s_rs2        (d_rs2_reg),
      .s_frm        (d_frm_reg),
      .s_vxrm       (d_vxrm_reg),
      .s_vstart     (d_vstart_reg),
      .s_priv       (d_priv_reg),
      .s_sum        (d_sum_reg),
      .s_mxr        (d_mxr_reg),
      .s_rob        (rob_index),
      .s_cls        (cls),
      .s_shape      (shape),
      .s_sew        (vtype[`BV_VSEW]),
      .s_eew        (eew),
      .s_lmul       (lmul),
      .s_vl         (vl_eff),
      .s_load       (load),
      .s_store      (store),
      .s_vd_write   (vd_write),
      .s_scalar_sel (scalar_sel),
      .s_nreg       (nreg),
      .s_cur_k      (cur_k),
      .s_p1_count   (p1_count),
      .s_p1_shift   (p1_shift),
      .s_p2_count   (p2_count),
      .s_p2_shift   (p2_shift),
      .s_p2_pair    (p2_pair),
      .s_p3_count   (p3_count),
      .s_many       (many),
      .s_alloc_fire (alloc_fire),
      .s_alloc_j    (alloc_j),
      .s_alloc_areg (alloc_areg),
      .s_alloc_done (d_alloc_reg),
      .s_load_left  (load_left),
      .s_load_j     (load_j),
      .s_cand       (cand),
      .s_map        (map),
      .s_map_written(map_written),
      .s_fire       (uop_fire),
      .m_uop        (uop),
      .m_alloc_old  (alloc_old),
      .m_read_valid (read_valid),
      .m_read_rob   (read_rob),
      .m_read_set   (read_set)
  );

  // OUTPUT STAGE
  // Two registers between dispatch and the queues, so the instruction port never waits on the
  // scheduler's ready in the same cycle. An instruction counts as dispatched when its last
  // micro-op leaves the stage, so it is never reported, or retired, while a micro-op of it is
  // still held there.
  wire out_last;
  wire out_known;
  wire out_busy;

  bv_dispatch_out u_out (
      .clk        (clk),
      .rst        (rst),
      .s_kill     (m_kill),
      .s_kill_mask(m_kill_mask),
      .s_valid    (uop_fire),
      .s_ready    (stage_ready),
      .s_uop      (uop),
      .s_last     (last_uop),
      .s_known    (~(load | store)),
      .m_valid    (m_uop_valid),
      .m_ready    (m_uop_ready),
      .m_uop      (m_uop),
      .m_last     (out_last),
      .m_known    (out_known),
      .m_busy     (out_busy)
  );

  // SCOREBOARD CLEAR
  // The clear leaves a cycle after the allocation, together with the earliest micro-op that can
  // carry the register, and still ahead of any micro-op that reads it. A register allocated in
  // the kill cycle is freed again by recovery, so its clear is dropped.
  reg sbclr_valid_reg;
  reg [`BV_PREG_W-1:0] sbclr_preg_reg;
  always @(posedge clk) begin
    if (rst) begin
      sbclr_valid_reg <= 1'b0;
    end else begin
      sbclr_valid_reg <= alloc_fire & ~s_kill;
    end
    sbclr_preg_reg <= cand;
  end

  assign m_sbclr_valid = sbclr_valid_reg;
  assign m_sbclr_preg  = sbclr_preg_reg;

  // VTYPE AND VL
  wire legal_cfg = cfg & ~illegal;
  reg [8:0] d_cfg_vtype_reg;
  reg [10:0] d_cfg_vl_reg;

  bv_vcfg u_vcfg (
      .clk           (clk),
      .rst           (rst),
      .s_cfg_bits    (s_insn_bits[31:15]),
      .s_rd          (s_insn_bits[`BV_VD]),
      .s_rs1         (s_insn_rs1),
      .s_rs2         (s_insn_rs2),
      .s_set_valid   (accept & in_cfg & ~in_illegal & ~s_kill),
      .s_trim_valid  (ff_status & m_status_vl_valid & ~s_kill),
      .s_trim_vl     (m_status_vl),
      .s_commit_valid(commit_valid),
      .s_commit_vtype(commit_vtype),
      .s_commit_vl   (commit_vl),
      .s_recover     (recovering),
      .m_vtype       (vtype),
      .m_vl          (vl),
      .m_new_vtype   (new_vtype),
      .m_new_vl      (new_vl)
  );

  // The vsetvl's own result, kept for its ROB entry and m_result.
  always @(posedge clk) begin
    if (accept) begin
      d_cfg_vtype_reg <= new_vtype;
      d_cfg_vl_reg <= new_vl;
    end
  end

  // RENAME
  bv_rename u_rename (
      .clk             (clk),
      .rst             (rst),
      .s_alloc_valid   (alloc_fire),
      .s_alloc_areg    (alloc_areg),
      .s_alloc_rob     (rob_index),
      .m_cand_valid    (cand_valid),
      .m_cand          (cand),
      .s_retire_valid  (commit_valid),
      .s_retire_vd     (commit_vd),
      .s_retire_mask   (commit_mask),
      .s_retire_new    (commit_new),
      .s_retire_old    (commit_old),
      .s_rob_done      (rob_done),
      .s_reading       (reading),
      .s_kill          (s_kill),
      .m_recovering    (recovering),
      .m_map           (map),
      .m_map_written   (map_written),
      .m_awaiting_count(awaiting_count)
  );

  // REORDER BUFFER

  bv_rob #(
      .TAG_W(TAG_W)
  ) u_rob (
      .clk                 (clk),
      .rst                 (rst),
      .s_alloc_valid       (rob_alloc),
      .s_alloc_tag         (d_tag_reg),
      .s_alloc_trap        (illegal),
      .s_alloc_tval        ({32'd0, d_insn_reg}),
      .s_alloc_vstart      (illegal ? d_vstart_reg : 11'd0),
      .s_alloc_vd          (vd),
      .s_alloc_vtype       (legal_cfg ? d_cfg_vtype_reg : vtype),
      .s_alloc_vl          (legal_cfg ? d_cfg_vl_reg : vl),
      .s_alloc_result      (~illegal & (cls == `BV_CLS_PERM) & has_uop & ~vd_write),
      .m_room              (rob_room),
      .m_tail              (rob_tail),
      .s_dest_valid        (alloc_fire),
      .s_dest_rob          (rob_index),
      .s_dest_index        (alloc_j),
      .s_dest_new          (cand),
      .s_dest_old          (alloc_old),
      .s_uop_valid         (uop_fire),
      .s_uop_rob           (rob_index),
      .s_finish_valid      (finish & (illegal | ~has_uop)),
      .s_finish_rob        (rob_index),
      .s_finish_known      (illegal | ~(load | store)),
      .s_last_valid        (m_uop_valid & m_uop_ready & out_last),
      .s_last_rob          (m_uop[`BV_UOP_ROB]),
      .s_last_known        (out_known),
      .s_read_valid        (read_valid),
      .s_read_rob          (read_rob),
      .s_read_set          (read_set),
      .m_status_valid      (m_status_valid),
      .m_status_ready      (m_status_ready),
      .m_status_tag        (m_status_tag),
      .m_status_trap       (m_status_trap),
      .m_status_cause      (m_status_cause),
      .m_status_tval       (m_status_tval),
      .m_status_vstart     (m_status_vstart),
      .m_status_vl_valid   (m_status_vl_valid),
      .m_status_vl         (m_status_vl),
      .s_retire_valid      (s_retire_valid),
      .s_kill              (s_kill),
      .m_commit_valid      (commit_valid),
      .m_commit_vd         (commit_vd),
      .m_commit_mask       (commit_mask),
      .m_commit_new        (commit_new),
      .m_commit_old        (commit_old),
      .m_commit_vtype      (commit_vtype),
      .m_commit_vl         (commit_vl),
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
      .m_done_valid        (m_done_valid),
      .m_done_tag          (m_done_tag),
      .m_done_fflags       (m_done_fflags),
      .m_done_vxsat        (m_done_vxsat),
      .s_lookup_rob        (s_pm_result_rob),
      .s_lookup_take       (pm_take),
      .m_lookup_live       (lookup_live),
      .m_lookup_tag        (lookup_tag),
      .s_awaiting_count    (awaiting_count),
      .m_done              (rob_done),
      .m_reading           (reading),
      .m_empty             (rob_empty)
  );

  // SCALAR RESULTS
  wire result_busy;

  bv_dispatch_result #(
      .TAG_W(TAG_W)
  ) u_result (
      .clk           (clk),
      .rst           (rst),
      .s_open        (open),
      .s_kill        (s_kill),
      .s_cfg_valid   (finish & legal_cfg),
      .s_cfg_tag     (d_tag_reg),
      .s_cfg_vtype   (d_cfg_vtype_reg),
      .s_cfg_vl      (d_cfg_vl_reg),
      .s_pm_valid    (s_pm_result_valid),
      .s_pm_ready    (s_pm_result_ready),
      .s_pm_live     (lookup_live),
      .s_pm_tag      (lookup_tag),
      .s_pm_fp       (s_pm_result_fp),
      .s_pm_data     (s_pm_result_data),
      .m_pm_take     (pm_take),
      .m_result_valid(m_result_valid),
      .m_result_tag  (m_result_tag),
      .m_result_fp   (m_result_fp),
      .m_result_data (m_result_data),
      .m_result_vcfg (m_result_vcfg),
      .m_result_vl   (m_result_vl),
      .m_result_vtype(m_result_vtype),
      .m_busy        (result_busy)
  );

  // IDLE
  assign m_idle = rob_empty & ~d_valid_reg & ~result_busy & ~recovering & kill_applied & ~out_busy;

endmodule
