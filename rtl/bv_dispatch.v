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
  wire                   open = ~rst & rst_done_reg;

  // DECODE STAGE
  reg                    d_valid_reg;
  reg  [           31:0] d_insn_reg;
  reg  [      TAG_W-1:0] d_tag_reg;
  reg  [           63:0] d_rs1_reg;
  reg  [           63:0] d_rs2_reg;
  reg  [           63:0] d_frs1_reg;
  reg  [            2:0] d_frm_reg;
  reg  [            1:0] d_vxrm_reg;
  reg  [           10:0] d_vstart_reg;
  reg  [            1:0] d_priv_reg;
  reg                    d_sum_reg;
  reg                    d_mxr_reg;
  reg                    d_rob_valid_reg;  // ROB entry already taken
  reg  [  `BV_ROB_W-1:0] d_rob_reg;
  reg  [            7:0] d_sent_reg;  // micro-ops already sent
  reg  [            7:0] d_alloc_reg;  // load registers allocated ahead of the micro-op
  reg  [`BV_PLIST_W-1:0] d_pd_reg;
  reg  [`BV_PLIST_W-1:0] d_pold_reg;
  reg  [            7:0] d_zold_reg;
  reg  [ `BV_PREG_W-1:0] d_pm_reg;  // v0 as seen before the first load allocation
  reg                    d_zm_reg;
  reg  [`BV_PLIST_W-1:0] d_p2_reg;  // index registers, likewise
  reg  [            7:0] d_z2_reg;

  wire [            8:0] vtype;
  wire [           10:0] vl;

  // DECODE AT ACCEPTANCE
  // The incoming instruction is decoded against the current vtype and vl and the result is held
  // with it, which keeps decode off the renaming path. A vsetvl sets the speculative vtype and vl
  // when it is accepted, so the instruction behind it is decoded against them in the next cycle.
  localparam DECODED_W = 59;
  wire in_illegal;
  wire in_cfg;
  wire [2:0] in_cls;
  wire [2:0] in_shape;
  wire in_load;
  wire in_store;
  wire in_vd_write;
  wire [7:0] in_uop_mask;
  wire [3:0] in_nreg;
  wire [2:0] in_eew;
  wire [2:0] in_lmul;
  wire [10:0] in_vl_eff;
  wire [1:0] in_scalar_sel;
  wire [3:0] in_p1_count;
  wire [1:0] in_p1_shift;
  wire [3:0] in_p2_count;
  wire [1:0] in_p2_shift;
  wire in_p2_pair;
  wire [3:0] in_p3_count;
  wire illegal;
  wire cfg;
  wire [2:0] cls;
  wire [2:0] shape;
  wire load;
  wire store;
  wire vd_write;
  wire [7:0] uop_mask;
  wire [3:0] nreg;
  wire [2:0] eew;
  wire [2:0] lmul;
  wire [10:0] vl_eff;
  wire [1:0] scalar_sel;
  wire [3:0] p1_count;
  wire [1:0] p1_shift;
  wire [3:0] p2_count;
  wire [1:0] p2_shift;
  wire p2_pair;
  wire [3:0] p3_count;
  reg [DECODED_W-1:0] decoded_reg;


  bv_decode u_decode (
      .s_insn      (s_insn_bits),
      .s_vill      (vtype[8]),
      .s_vsew      (vtype[`BV_VSEW]),
      .s_vlmul     (vtype[`BV_VLMUL]),
      .s_vl        (vl),
      .s_vstart    (s_insn_vstart),
      .m_illegal   (in_illegal),
      .m_cfg       (in_cfg),
      .m_cls       (in_cls),
      .m_shape     (in_shape),
      .m_load      (in_load),
      .m_store     (in_store),
      .m_vd_write  (in_vd_write),
      .m_uop_mask  (in_uop_mask),
      .m_nreg      (in_nreg),
      .m_eew       (in_eew),
      .m_lmul      (in_lmul),
      .m_vl        (in_vl_eff),
      .m_scalar_sel(in_scalar_sel),
      .m_p1_count  (in_p1_count),
      .m_p1_shift  (in_p1_shift),
      .m_p2_count  (in_p2_count),
      .m_p2_shift  (in_p2_shift),
      .m_p2_pair   (in_p2_pair),
      .m_p3_count  (in_p3_count)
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
  reg cfg_result_valid_reg;

  // SEQUENCING
  wire [4:0] vd = d_insn_reg[`BV_VD];
  wire [4:0] vs1 = d_insn_reg[`BV_VS1];
  wire [4:0] vs2 = d_insn_reg[`BV_VS2];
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

  assign s_insn_ready = open & ~recovering & ~ff_wait_reg & (~d_valid_reg | (finish & ~ff_held));
  wire accept = s_insn_valid & s_insn_ready;

  always @(posedge clk) begin
    if (accept) begin
      decoded_reg <= {
        in_illegal,
        in_cfg,
        in_cls,
        in_shape,
        in_load,
        in_store,
        in_vd_write,
        in_uop_mask,
        in_nreg,
        in_eew,
        in_lmul,
        in_vl_eff,
        in_scalar_sel,
        in_p1_count,
        in_p1_shift,
        in_p2_count,
        in_p2_shift,
        in_p2_pair,
        in_p3_count
      };
    end
  end

  assign {
    illegal,
    cfg,
    cls,
    shape,
    load,
    store,
    vd_write,
    uop_mask,
    nreg,
    eew,
    lmul,
    vl_eff,
    scalar_sel,
    p1_count,
    p1_shift,
    p2_count,
    p2_shift,
    p2_pair,
    p3_count
  } = decoded_reg;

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

  // RENAME LOOKUPS
  function [`BV_PREG_W-1:0] lookup;
    input [`BV_AREGS*`BV_PREG_W-1:0] table_bits;
    input [4:0] areg;
    begin
      lookup = table_bits[areg*`BV_PREG_W+:`BV_PREG_W];
    end
  endfunction

  wire [`BV_PREG_W-1:0] alloc_old = lookup(map, alloc_areg);
  wire alloc_zold = ~map_written[alloc_areg];

  always @(posedge clk) begin
    if (alloc_fire && many && d_alloc_reg == 8'd0) begin
      d_pm_reg <= lookup(map, 5'd0);
      d_zm_reg <= ~map_written[0];
    end
    if (alloc_fire && many) begin
      d_pd_reg[alloc_j*`BV_PREG_W+:`BV_PREG_W] <= cand;
      d_pold_reg[alloc_j*`BV_PREG_W+:`BV_PREG_W] <= alloc_old;
      d_zold_reg[alloc_j] <= alloc_zold;
    end
  end

  // MICRO-OP LISTS
  reg [`BV_PLIST_W-1:0] pd_list;
  reg [`BV_PLIST_W-1:0] pold_list;
  reg [7:0] zold_list;
  reg [`BV_PLIST_W-1:0] p1_list;
  reg [7:0] z1_list;
  reg [`BV_PLIST_W-1:0] p2_list;
  reg [7:0] z2_list;
  reg [`BV_PLIST_W-1:0] p3_list;
  reg [7:0] z3_list;
  reg [4:0] p1_base;
  reg [4:0] p2_base;
  integer j;

  always @(*) begin
    pd_list   = {`BV_PLIST_W{1'b0}};
    pold_list = {`BV_PLIST_W{1'b0}};
    zold_list = 8'd0;
    if (many) begin
      pd_list   = d_pd_reg;
      pold_list = d_pold_reg;
      zold_list = d_zold_reg;
      for (j = 0; j < 8; j = j + 1) begin
        if (j >= nreg) begin
          pd_list[j*`BV_PREG_W+:`BV_PREG_W] = {`BV_PREG_W{1'b0}};
          pold_list[j*`BV_PREG_W+:`BV_PREG_W] = {`BV_PREG_W{1'b0}};
          zold_list[j] = 1'b0;
        end
      end
      if (load_left != 8'd0) begin
        pd_list[load_j*`BV_PREG_W+:`BV_PREG_W] = cand;
        pold_list[load_j*`BV_PREG_W+:`BV_PREG_W] = alloc_old;
        zold_list[load_j] = alloc_zold;
      end
    end else if (vd_write) begin
      pd_list[`BV_PREG_W-1:0] = cand;
      pold_list[`BV_PREG_W-1:0] = alloc_old;
      zold_list[0] = alloc_zold;
    end

    p1_base = vs1 + {2'b00, cur_k >> p1_shift};
    p2_base = p2_pair ? (vs2 + {1'b0, cur_k, 1'b0}) : (vs2 + {2'b00, cur_k >> p2_shift});
    p1_list = {`BV_PLIST_W{1'b0}};
    z1_list = 8'd0;
    p2_list = {`BV_PLIST_W{1'b0}};
    z2_list = 8'd0;
    p3_list = {`BV_PLIST_W{1'b0}};
    z3_list = 8'd0;
    for (j = 0; j < 8; j = j + 1) begin
      if (j < p1_count) begin
        p1_list[j*`BV_PREG_W+:`BV_PREG_W] = lookup(map, p1_base + j[4:0]);
        z1_list[j] = ~map_written[p1_base+j[4:0]];
      end
      if (j < p2_count) begin
        p2_list[j*`BV_PREG_W+:`BV_PREG_W] = lookup(map, p2_base + j[4:0]);
        z2_list[j] = ~map_written[p2_base+j[4:0]];
      end
      if (j < p3_count) begin
        p3_list[j*`BV_PREG_W+:`BV_PREG_W] = lookup(map, vd + j[4:0]);
        z3_list[j] = ~map_written[vd+j[4:0]];
      end
    end
  end

  // MICRO-OP
  wire [63:0] scalar = (scalar_sel == 2'd0) ? d_rs1_reg :
                       (scalar_sel == 2'd1) ? d_frs1_reg :
                       (scalar_sel == 2'd2) ? {{59{vs1[4]}}, vs1} : {59'd0, vs1};
  // A load may have renamed v0 or its index registers during its own allocation cycles, and a
  // vslidedown its source group.
  wire early_mask = many & (d_alloc_reg != 8'd0);
  wire [`BV_PREG_W-1:0] pm = early_mask ? d_pm_reg : lookup(map, 5'd0);
  wire zm = early_mask ? d_zm_reg : ~map_written[0];
  always @(posedge clk) begin
    if (alloc_fire && many && d_alloc_reg == 8'd0) begin
      d_p2_reg <= p2_list;
      d_z2_reg <= z2_list;
    end
  end

  wire [`BV_PLIST_W-1:0] p2_sent = early_mask ? d_p2_reg : p2_list;
  wire [7:0] z2_sent = early_mask ? d_z2_reg : z2_list;

  reg [`BV_UOP_W-1:0] uop;
  always @(*) begin
    uop = {`BV_UOP_W{1'b0}};
    uop[`BV_UOP_INSN] = d_insn_reg;
    uop[`BV_UOP_ROB] = rob_index;
    uop[`BV_UOP_CLS] = cls;
    uop[`BV_UOP_SHAPE] = shape;
    uop[`BV_UOP_SEW] = vtype[`BV_VSEW];
    uop[`BV_UOP_EEW] = eew;
    uop[`BV_UOP_LMUL] = lmul;
    uop[`BV_UOP_VL] = vl_eff;
    uop[`BV_UOP_VSTART] = d_vstart_reg;
    uop[`BV_UOP_IDX] = cur_k;
    uop[`BV_UOP_NREG] = nreg;
    uop[`BV_UOP_NIDX] = (load | store) ? p2_count : 4'd0;
    uop[`BV_UOP_NF] = (load | store) ? d_insn_reg[`BV_NF] : 3'd0;
    uop[`BV_UOP_SCALAR] = scalar;
    uop[`BV_UOP_RS2] = d_rs2_reg;
    uop[`BV_UOP_FRM] = d_frm_reg;
    uop[`BV_UOP_VXRM] = d_vxrm_reg;
    uop[`BV_UOP_PRIV] = d_priv_reg;
    uop[`BV_UOP_SUM] = d_sum_reg;
    uop[`BV_UOP_MXR] = d_mxr_reg;
    uop[`BV_UOP_PD] = pd_list;
    uop[`BV_UOP_POLD] = pold_list;
    uop[`BV_UOP_P1] = p1_list;
    uop[`BV_UOP_P2] = p2_sent;
    uop[`BV_UOP_P3] = p3_list;
    uop[`BV_UOP_PM] = pm;
    uop[`BV_UOP_ZOLD] = zold_list;
    uop[`BV_UOP_Z1] = z1_list;
    uop[`BV_UOP_Z2] = z2_sent;
    uop[`BV_UOP_Z3] = z3_list;
    uop[`BV_UOP_ZM] = zm;
  end

  // OUTPUT STAGE
  // Two registers between dispatch and the queues, so the instruction port never waits on the
  // scheduler's ready in the same cycle. Killed micro-ops are dropped here in the cycle of the
  // kill broadcast, as the queues drop them at their input. An instruction counts as dispatched
  // when its last micro-op leaves this stage, so it is never reported, or retired, while a
  // micro-op of it is still held here.
  reg out_valid_reg;
  reg [`BV_UOP_W-1:0] out_uop_reg;
  reg out_last_reg;
  reg out_known_reg;  // trap-free at dispatch
  reg spare_valid_reg;
  reg [`BV_UOP_W-1:0] spare_uop_reg;
  reg spare_last_reg;
  reg spare_known_reg;
  wire out_kill = m_kill & m_kill_mask[out_uop_reg[`BV_UOP_ROB]];
  wire spare_kill = m_kill & m_kill_mask[spare_uop_reg[`BV_UOP_ROB]];
  wire out_live = out_valid_reg & ~out_kill;
  wire spare_live = spare_valid_reg & ~spare_kill;
  wire out_free = ~out_live | m_uop_ready;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg   <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg   <= spare_live | uop_fire;
      spare_valid_reg <= 1'b0;
    end else begin
      spare_valid_reg <= spare_live | uop_fire;
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      out_uop_reg   <= spare_valid_reg ? spare_uop_reg : uop;
      out_last_reg  <= spare_valid_reg ? spare_last_reg : last_uop;
      out_known_reg <= spare_valid_reg ? spare_known_reg : ~(load | store);
    end
    if (!out_free && uop_fire) begin
      spare_uop_reg   <= uop;
      spare_last_reg  <= last_uop;
      spare_known_reg <= ~(load | store);
    end
  end

  assign stage_ready = ~spare_valid_reg;
  assign m_uop_valid = out_live;
  assign m_uop = out_uop_reg;

  // READ RECORD
  // The registers a micro-op reads go into its ROB entry's read set one cycle after it leaves
  // the decode stage. Its instruction cannot retire, and so cannot put its own old registers
  // up for release, before then.
  localparam READ_SLOTS = 4 * `BV_MAXREG + 1;
  reg [READ_SLOTS-1:0] read_use;
  always @(*) begin
    for (j = 0; j < `BV_MAXREG; j = j + 1) begin
      read_use[j] = (j < p1_count);
      read_use[`BV_MAXREG+j] = (j < p2_count);
      read_use[2*`BV_MAXREG+j] = (j < p3_count);
      read_use[3*`BV_MAXREG+j] = many ? (j < nreg) : (vd_write & (j == 0));
    end
    read_use[4*`BV_MAXREG] = ~d_insn_reg[`BV_VM];
  end

  reg read_valid_reg;
  reg [`BV_ROB_W-1:0] read_rob_reg;
  reg [READ_SLOTS-1:0] read_use_reg;
  reg [6*READ_SLOTS-1:0] read_regs_reg;
  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= uop_fire;
    end
    if (uop_fire) begin
      read_rob_reg  <= rob_index;
      read_use_reg  <= read_use;
      read_regs_reg <= {pm, pold_list, p3_list, p2_sent, p1_list};
    end
  end

  reg [`BV_PREGS-1:0] read_set;
  always @(*) begin
    read_set = {`BV_PREGS{1'b0}};
    for (j = 0; j < READ_SLOTS; j = j + 1) begin
      if (read_use_reg[j]) read_set[read_regs_reg[6*j+:6]] = 1'b1;
    end
  end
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
  assign m_sbclr_preg = sbclr_preg_reg;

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
      .clk               (clk),
      .rst               (rst),
      .s_alloc_valid     (alloc_fire),
      .s_alloc_areg      (alloc_areg),
      .s_alloc_rob       (rob_index),
      .m_cand_valid      (cand_valid),
      .m_cand            (cand),
      .s_retire_valid    (commit_valid),
      .s_retire_vd       (commit_vd),
      .s_retire_mask     (commit_mask),
      .s_retire_new      (commit_new),
      .s_retire_old      (commit_old),
      .s_rob_done        (rob_done),
      .s_reading         (reading),
      .s_kill            (s_kill),
      .m_recovering      (recovering),
      .m_map             (map),
      .m_map_written     (map_written),
      .m_awaiting_count  (awaiting_count)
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
      .s_last_valid        (m_uop_valid & m_uop_ready & out_last_reg),
      .s_last_rob          (out_uop_reg[`BV_UOP_ROB]),
      .s_last_known        (out_known_reg),
      .s_read_valid        (read_valid_reg),
      .s_read_rob          (read_rob_reg),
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
  // A vsetvl result waits one cycle in its own register and has priority over the permute unit.
  reg [TAG_W-1:0] cfg_result_tag_reg;
  reg [      8:0] cfg_result_vtype_reg;
  reg [     10:0] cfg_result_vl_reg;
  reg             result_valid_reg;
  reg [TAG_W-1:0] result_tag_reg;
  reg             result_fp_reg;
  reg [     63:0] result_data_reg;
  reg             result_vcfg_reg;
  reg [     10:0] result_vl_reg;
  reg [      8:0] result_vtype_reg;

  assign s_pm_result_ready = open & ~cfg_result_valid_reg;
  assign pm_take = s_pm_result_valid & s_pm_result_ready & lookup_live;
  wire cfg_send = cfg_result_valid_reg & ~s_kill;

  always @(posedge clk) begin
    if (rst) begin
      cfg_result_valid_reg <= 1'b0;
      result_valid_reg <= 1'b0;
    end else begin
      cfg_result_valid_reg <= finish & legal_cfg & ~s_kill;
      result_valid_reg <= cfg_send | pm_take;
    end
  end

  always @(posedge clk) begin
    if (finish) begin
      cfg_result_tag_reg <= d_tag_reg;
      cfg_result_vtype_reg <= d_cfg_vtype_reg;
      cfg_result_vl_reg <= d_cfg_vl_reg;
    end
    if (cfg_send) begin
      result_tag_reg <= cfg_result_tag_reg;
      result_fp_reg <= 1'b0;
      result_data_reg <= {53'd0, cfg_result_vl_reg};
      result_vcfg_reg <= 1'b1;
      result_vl_reg <= cfg_result_vl_reg;
      result_vtype_reg <= cfg_result_vtype_reg;
    end else begin
      result_tag_reg <= lookup_tag;
      result_fp_reg <= s_pm_result_fp;
      result_data_reg <= s_pm_result_data;
      result_vcfg_reg <= 1'b0;
      result_vl_reg <= 11'd0;
      result_vtype_reg <= 9'd0;
    end
  end

  assign m_result_valid = result_valid_reg;
  assign m_result_tag = result_tag_reg;
  assign m_result_fp = result_fp_reg;
  assign m_result_data = result_data_reg;
  assign m_result_vcfg = result_vcfg_reg;
  assign m_result_vl = result_vl_reg;
  assign m_result_vtype = {result_vtype_reg[8], 55'd0, result_vtype_reg[7:0]};

  // IDLE
  assign m_idle = rob_empty & ~d_valid_reg & ~cfg_result_valid_reg & ~result_valid_reg &
                  ~recovering & ~m_kill & ~out_valid_reg & ~spare_valid_reg;

endmodule
