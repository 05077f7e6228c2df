// Vector unit top: core port, translation port and AXI4 master around the units.
`include "bv_defs.vh"

module bv_vpu #(
    parameter PA_W  = 48,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst,

    // INSTRUCTION PORT
    input  wire             s_insn_valid,
    output wire             s_insn_ready,
    input  wire [     31:0] s_insn_bits,
    input  wire [TAG_W-1:0] s_insn_tag,
    input  wire [     63:0] s_insn_rs1,
    input  wire [     63:0] s_insn_rs2,
    input  wire [     63:0] s_insn_frs1,
    input  wire [      2:0] s_insn_frm,
    input  wire [      1:0] s_insn_vxrm,
    input  wire [     10:0] s_insn_vstart,
    input  wire [      1:0] s_insn_priv,
    input  wire             s_insn_sum,
    input  wire             s_insn_mxr,

    // STATUS, RESULT, RETIRE, KILL, DONE
    output wire             m_status_valid,
    input  wire             m_status_ready,
    output wire [TAG_W-1:0] m_status_tag,
    output wire             m_status_trap,
    output wire [      4:0] m_status_cause,
    output wire [     63:0] m_status_tval,
    output wire [     10:0] m_status_vstart,
    output wire             m_status_vl_valid,
    output wire [     10:0] m_status_vl,

    output wire             m_result_valid,
    output wire [TAG_W-1:0] m_result_tag,
    output wire             m_result_fp,
    output wire [     63:0] m_result_data,
    output wire             m_result_vcfg,
    output wire [     10:0] m_result_vl,
    output wire [     63:0] m_result_vtype,

    input wire s_retire_valid,
    input wire s_kill,

    output wire             m_done_valid,
    output wire [TAG_W-1:0] m_done_tag,
    output wire [      4:0] m_done_fflags,
    output wire             m_done_vxsat,

    output wire idle,

    // PAGE-TABLE WALKER
    output wire             m_ptw_valid,
    input  wire             m_ptw_ready,
    output wire [      1:0] m_ptw_id,
    output wire [     26:0] m_ptw_vpn,
    output wire             m_ptw_store,
    output wire [      1:0] m_ptw_priv,
    output wire             m_ptw_sum,
    output wire             m_ptw_mxr,
    input  wire             s_ptw_valid,
    input  wire [      1:0] s_ptw_id,
    input  wire [PA_W-13:0] s_ptw_ppn,
    input  wire             s_ptw_mega,
    input  wire [      5:0] s_ptw_perm,
    input  wire [      1:0] s_ptw_fault,

    input  wire s_flush_valid,
    output wire s_flush_ready,

    // AXI4 MASTER
    output wire            m_axi_arvalid,
    input  wire            m_axi_arready,
    output wire [     5:0] m_axi_arid,
    output wire [PA_W-1:0] m_axi_araddr,
    output wire [     7:0] m_axi_arlen,
    output wire [     2:0] m_axi_arsize,
    output wire [     1:0] m_axi_arburst,
    output wire            m_axi_arlock,
    output wire [     3:0] m_axi_arcache,
    output wire [     2:0] m_axi_arprot,
    output wire [     3:0] m_axi_arqos,
    input  wire            m_axi_rvalid,
    output wire            m_axi_rready,
    input  wire [     5:0] m_axi_rid,
    input  wire [   255:0] m_axi_rdata,
    input  wire [     1:0] m_axi_rresp,
    input  wire            m_axi_rlast,
    output wire            m_axi_awvalid,
    input  wire            m_axi_awready,
    output wire [     3:0] m_axi_awid,
    output wire [PA_W-1:0] m_axi_awaddr,
    output wire [     7:0] m_axi_awlen,
    output wire [     2:0] m_axi_awsize,
    output wire [     1:0] m_axi_awburst,
    output wire            m_axi_awlock,
    output wire [     3:0] m_axi_awcache,
    output wire [     2:0] m_axi_awprot,
    output wire [     3:0] m_axi_awqos,
    output wire            m_axi_wvalid,
    input  wire            m_axi_wready,
    output wire [   255:0] m_axi_wdata,
    output wire [    31:0] m_axi_wstrb,
    output wire            m_axi_wlast,
    input  wire            m_axi_bvalid,
    output wire            m_axi_bready,
    input  wire [     3:0] m_axi_bid,
    input  wire [     1:0] m_axi_bresp,

    // BUS ERRORS
    output wire            m_error_valid,
    output wire            m_error_write,
    output wire [PA_W-1:0] m_error_addr,
    output wire [     7:0] m_error_count,
    input  wire            s_error_clear
);

  localparam UOP_W = `BV_UOP_W;
  localparam GOP_W = `BV_GOP_W;
  localparam NLC = `BV_LANE_CLASSES;

  // BROADCASTS FROM DISPATCH
  wire                    kill;
  wire [            31:0] kill_mask;
  wire                    retire_valid;
  wire [             4:0] retire_rob;
  wire [             4:0] rob_head;

  // DISPATCH TO SCHEDULER
  wire                    uop_valid;
  wire                    uop_ready;
  wire [       UOP_W-1:0] uop;
  wire                    sbclr_valid;
  wire [             5:0] sbclr_preg;

  // SCHEDULER OUTPUTS
  wire [         NLC-1:0] gop_valid;
  wire [         NLC-1:0] gop_ready;
  wire [   NLC*GOP_W-1:0] gop;
  wire [         NLC-1:0] ahead_valid;
  wire [NLC*`BV_AHD_W-1:0] ahead;
  wire                    ldq_valid;
  wire                    ldq_ready;
  wire [       UOP_W-1:0] ldq_uop;
  wire                    stq_valid;
  wire                    stq_ready;
  wire [       UOP_W-1:0] stq_uop;
  wire                    pmq_valid;
  wire                    pmq_ready;
  wire [       UOP_W-1:0] pmq_uop;
  wire                    stq_wait_valid;
  wire [             4:0] stq_wait_rob;

  // WAKEUP
  wire [             3:0] wake_valid;
  wire [            23:0] wake_preg;
  wire [             7:0] wake_group;

  // SEQUENCER EVENTS
  wire [         NLC-1:0] seq_rdone_valid;
  wire [       NLC*5-1:0] seq_rdone_rob;
  wire [         NLC-1:0] seq_done_valid;
  wire [       NLC*5-1:0] seq_done_rob;
  wire [       NLC*5-1:0] seq_done_fflags;
  wire [         NLC-1:0] seq_done_vxsat;

  // CENTRAL REGISTER READS (load, store, permute)
  wire                    ld_rf_rd_valid;
  wire                    ld_rf_rd_ready;
  wire [             5:0] ld_rf_rd_preg;
  wire [             1:0] ld_rf_rd_group;
  wire                    ld_rf_rd_zero;
  wire                    ld_rf_rd_resp_valid;
  wire [           255:0] ld_rf_rd_resp_data;
  wire                    st_rf_rd_valid;
  wire                    st_rf_rd_ready;
  wire [             5:0] st_rf_rd_preg;
  wire [             1:0] st_rf_rd_group;
  wire                    st_rf_rd_zero;
  wire                    st_rf_rd_resp_valid;
  wire [           255:0] st_rf_rd_resp_data;
  wire                    pm_rf_rd_valid;
  wire                    pm_rf_rd_ready;
  wire [             5:0] pm_rf_rd_preg;
  wire [             1:0] pm_rf_rd_group;
  wire                    pm_rf_rd_zero;
  wire                    pm_rf_rd_whole;
  wire                    pm_rf_rd_resp_valid;
  wire [           255:0] pm_rf_rd_resp_data;
  wire [           767:0] pm_rf_rd_resp_upper;

  // CENTRAL REGISTER WRITES (load, permute)
  wire                    ld_rf_wr_valid;
  wire                    ld_rf_wr_ready;
  wire [             5:0] ld_rf_wr_preg;
  wire [             1:0] ld_rf_wr_group;
  wire [           255:0] ld_rf_wr_data;
  wire [            31:0] ld_rf_wr_strb;
  wire                    ld_rf_wr_final;
  wire                    pm_rf_wr_valid;
  wire                    pm_rf_wr_ready;
  wire [             5:0] pm_rf_wr_preg;
  wire [             1:0] pm_rf_wr_group;
  wire [           255:0] pm_rf_wr_data;
  wire [            31:0] pm_rf_wr_strb;
  wire                    pm_rf_wr_final;
  wire                    pm_rf_wr_old;
  wire [             5:0] pm_rf_wr_old_preg;
  wire                    pm_rf_wr_late;

  // LANE BUSES
  wire [`BV_LCMD_W*4-1:0] lane_cmd;
  wire [`BV_LRET_W*4-1:0] lane_ret;

  // LOAD UNIT EVENTS
  wire                    ld_status_valid;
  wire [             4:0] ld_status_rob;
  wire                    ld_status_trap;
  wire [             4:0] ld_status_cause;
  wire [            63:0] ld_status_tval;
  wire [            10:0] ld_status_vstart;
  wire                    ld_status_vl_valid;
  wire [            10:0] ld_status_vl;
  wire                    ld_rdone_valid;
  wire [             4:0] ld_rdone_rob;
  wire                    ld_done_valid;
  wire [             4:0] ld_done_rob;

  // STORE UNIT EVENTS
  wire                    st_status_valid;
  wire [             4:0] st_status_rob;
  wire                    st_status_trap;
  wire [             4:0] st_status_cause;
  wire [            63:0] st_status_tval;
  wire [            10:0] st_status_vstart;
  wire                    st_rdone_valid;
  wire [             4:0] st_rdone_rob;
  wire                    st_done_valid;
  wire [             4:0] st_done_rob;

  // PERMUTE UNIT EVENTS
  wire                    pm_rdone_valid;
  wire [             4:0] pm_rdone_rob;
  wire                    pm_done_valid;
  wire [             4:0] pm_done_rob;
  wire [             4:0] pm_done_fflags;
  wire                    pm_done_vxsat;
  wire                    pm_result_valid;
  wire                    pm_result_ready;
  wire [             4:0] pm_result_rob;
  wire                    pm_result_fp;
  wire [            63:0] pm_result_data;

  // IDLE
  wire                    dispatch_idle;
  wire                    sched_idle;
  wire                    seq_idle;
  wire                    perm_idle;
  wire                    mem_idle;

  assign idle = dispatch_idle & sched_idle & seq_idle & perm_idle & mem_idle;

  // DISPATCH AND RENAME
  bv_dispatch #(
      .TAG_W(TAG_W)
  ) u_dispatch (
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
      .m_uop_valid         (uop_valid),
      .m_uop_ready         (uop_ready),
      .m_uop               (uop),
      .m_sbclr_valid       (sbclr_valid),
      .m_sbclr_preg        (sbclr_preg),
      .m_kill              (kill),
      .m_kill_mask         (kill_mask),
      .m_retire_valid      (retire_valid),
      .m_retire_rob        (retire_rob),
      .m_rob_head          (rob_head),
      .s_seq_rdone_valid   (seq_rdone_valid),
      .s_seq_rdone_rob     (seq_rdone_rob),
      .s_seq_done_valid    (seq_done_valid),
      .s_seq_done_rob      (seq_done_rob),
      .s_seq_done_fflags   (seq_done_fflags),
      .s_seq_done_vxsat    (seq_done_vxsat),
      .s_ld_status_valid   (ld_status_valid),
      .s_ld_status_rob     (ld_status_rob),
      .s_ld_status_trap    (ld_status_trap),
      .s_ld_status_cause   (ld_status_cause),
      .s_ld_status_tval    (ld_status_tval),
      .s_ld_status_vstart  (ld_status_vstart),
      .s_ld_status_vl_valid(ld_status_vl_valid),
      .s_ld_status_vl      (ld_status_vl),
      .s_ld_rdone_valid    (ld_rdone_valid),
      .s_ld_rdone_rob      (ld_rdone_rob),
      .s_ld_done_valid     (ld_done_valid),
      .s_ld_done_rob       (ld_done_rob),
      .s_st_status_valid   (st_status_valid),
      .s_st_status_rob     (st_status_rob),
      .s_st_status_trap    (st_status_trap),
      .s_st_status_cause   (st_status_cause),
      .s_st_status_tval    (st_status_tval),
      .s_st_status_vstart  (st_status_vstart),
      .s_st_rdone_valid    (st_rdone_valid),
      .s_st_rdone_rob      (st_rdone_rob),
      .s_st_done_valid     (st_done_valid),
      .s_st_done_rob       (st_done_rob),
      .s_pm_rdone_valid    (pm_rdone_valid),
      .s_pm_rdone_rob      (pm_rdone_rob),
      .s_pm_done_valid     (pm_done_valid),
      .s_pm_done_rob       (pm_done_rob),
      .s_pm_done_fflags    (pm_done_fflags),
      .s_pm_done_vxsat     (pm_done_vxsat),
      .s_pm_result_valid   (pm_result_valid),
      .s_pm_result_ready   (pm_result_ready),
      .s_pm_result_rob     (pm_result_rob),
      .s_pm_result_fp      (pm_result_fp),
      .s_pm_result_data    (pm_result_data),
      .m_idle              (dispatch_idle)
  );

  // SCHEDULER
  bv_sched u_sched (
      .clk          (clk),
      .rst          (rst),
      .s_uop_valid  (uop_valid),
      .s_uop_ready  (uop_ready),
      .s_uop        (uop),
      .s_sbclr_valid(sbclr_valid),
      .s_sbclr_preg (sbclr_preg),
      .s_wake_valid (wake_valid),
      .s_wake_preg  (wake_preg),
      .s_wake_group (wake_group),
      .s_kill       (kill),
      .s_kill_mask  (kill_mask),
      .s_rob_head   (rob_head),
      .m_gop_valid  (gop_valid),
      .m_gop_ready  (gop_ready),
      .m_gop        (gop),
      .m_ahead_valid(ahead_valid),
      .m_ahead      (ahead),
      .m_ld_valid   (ldq_valid),
      .m_ld_ready   (ldq_ready),
      .m_ld_uop     (ldq_uop),
      .m_st_valid   (stq_valid),
      .m_st_ready   (stq_ready),
      .m_st_uop     (stq_uop),
      .m_pm_valid   (pmq_valid),
      .m_pm_ready   (pmq_ready),
      .m_pm_uop     (pmq_uop),
      .m_stq_valid  (stq_wait_valid),
      .m_stq_rob    (stq_wait_rob),
      .m_idle       (sched_idle)
  );

  // LANE SEQUENCER
  bv_lane_seq u_lane_seq (
      .clk             (clk),
      .rst             (rst),
      .s_gop_valid     (gop_valid),
      .s_gop_ready     (gop_ready),
      .s_gop           (gop),
      .s_ahead_valid   (ahead_valid),
      .s_ahead         (ahead),
      .s_kill          (kill),
      .s_kill_mask     (kill_mask),
      .m_wake_valid    (wake_valid),
      .m_wake_preg     (wake_preg),
      .m_wake_group    (wake_group),
      .s_ld_rd_valid   (ld_rf_rd_valid),
      .s_ld_rd_ready   (ld_rf_rd_ready),
      .s_ld_rd_preg    (ld_rf_rd_preg),
      .s_ld_rd_group   (ld_rf_rd_group),
      .s_ld_rd_zero    (ld_rf_rd_zero),
      .m_ld_rd_valid   (ld_rf_rd_resp_valid),
      .m_ld_rd_data    (ld_rf_rd_resp_data),
      .s_st_rd_valid   (st_rf_rd_valid),
      .s_st_rd_ready   (st_rf_rd_ready),
      .s_st_rd_preg    (st_rf_rd_preg),
      .s_st_rd_group   (st_rf_rd_group),
      .s_st_rd_zero    (st_rf_rd_zero),
      .m_st_rd_valid   (st_rf_rd_resp_valid),
      .m_st_rd_data    (st_rf_rd_resp_data),
      .s_pm_rd_valid   (pm_rf_rd_valid),
      .s_pm_rd_ready   (pm_rf_rd_ready),
      .s_pm_rd_preg    (pm_rf_rd_preg),
      .s_pm_rd_group   (pm_rf_rd_group),
      .s_pm_rd_zero    (pm_rf_rd_zero),
      .s_pm_rd_whole   (pm_rf_rd_whole),
      .m_pm_rd_valid   (pm_rf_rd_resp_valid),
      .m_pm_rd_data    (pm_rf_rd_resp_data),
      .m_pm_rd_upper   (pm_rf_rd_resp_upper),
      .s_ld_wr_valid   (ld_rf_wr_valid),
      .s_ld_wr_ready   (ld_rf_wr_ready),
      .s_ld_wr_preg    (ld_rf_wr_preg),
      .s_ld_wr_group   (ld_rf_wr_group),
      .s_ld_wr_data    (ld_rf_wr_data),
      .s_ld_wr_strb    (ld_rf_wr_strb),
      .s_ld_wr_final   (ld_rf_wr_final),
      .s_pm_wr_valid   (pm_rf_wr_valid),
      .s_pm_wr_ready   (pm_rf_wr_ready),
      .s_pm_wr_preg    (pm_rf_wr_preg),
      .s_pm_wr_group   (pm_rf_wr_group),
      .s_pm_wr_data    (pm_rf_wr_data),
      .s_pm_wr_strb    (pm_rf_wr_strb),
      .s_pm_wr_final   (pm_rf_wr_final),
      .s_pm_wr_old     (pm_rf_wr_old),
      .s_pm_wr_old_preg(pm_rf_wr_old_preg),
      .s_pm_wr_late    (pm_rf_wr_late),
      .m_rdone_valid   (seq_rdone_valid),
      .m_rdone_rob     (seq_rdone_rob),
      .m_done_valid    (seq_done_valid),
      .m_done_rob      (seq_done_rob),
      .m_done_fflags   (seq_done_fflags),
      .m_done_vxsat    (seq_done_vxsat),
      .m_lane_cmd      (lane_cmd),
      .s_lane_ret      (lane_ret),
      .m_idle          (seq_idle)
  );

  // LANES
  genvar lane;
  generate
    for (lane = 0; lane < `BV_LANES; lane = lane + 1) begin : g_lane
      bv_lane #(
          .LANE(lane)
      ) u_lane (
          .clk  (clk),
          .rst  (rst),
          .s_cmd(lane_cmd[lane*`BV_LCMD_W+:`BV_LCMD_W]),
          .m_ret(lane_ret[lane*`BV_LRET_W+:`BV_LRET_W])
      );
    end
  endgenerate

  // PERMUTE AND MASK UNIT
  bv_perm u_perm (
      .clk           (clk),
      .rst           (rst),
      .s_uop_valid   (pmq_valid),
      .s_uop_ready   (pmq_ready),
      .s_uop         (pmq_uop),
      .s_kill        (kill),
      .s_kill_mask   (kill_mask),
      .m_rd_valid    (pm_rf_rd_valid),
      .m_rd_ready    (pm_rf_rd_ready),
      .m_rd_preg     (pm_rf_rd_preg),
      .m_rd_group    (pm_rf_rd_group),
      .m_rd_zero     (pm_rf_rd_zero),
      .m_rd_whole    (pm_rf_rd_whole),
      .s_rd_valid    (pm_rf_rd_resp_valid),
      .s_rd_data     (pm_rf_rd_resp_data),
      .s_rd_upper    (pm_rf_rd_resp_upper),
      .m_wr_valid    (pm_rf_wr_valid),
      .m_wr_ready    (pm_rf_wr_ready),
      .m_wr_preg     (pm_rf_wr_preg),
      .m_wr_group    (pm_rf_wr_group),
      .m_wr_data     (pm_rf_wr_data),
      .m_wr_strb     (pm_rf_wr_strb),
      .m_wr_final    (pm_rf_wr_final),
      .m_wr_old      (pm_rf_wr_old),
      .m_wr_old_preg (pm_rf_wr_old_preg),
      .m_wr_late     (pm_rf_wr_late),
      .m_result_valid(pm_result_valid),
      .m_result_ready(pm_result_ready),
      .m_result_rob  (pm_result_rob),
      .m_result_fp   (pm_result_fp),
      .m_result_data (pm_result_data),
      .m_rdone_valid (pm_rdone_valid),
      .m_rdone_rob   (pm_rdone_rob),
      .m_done_valid  (pm_done_valid),
      .m_done_rob    (pm_done_rob),
      .m_done_fflags (pm_done_fflags),
      .m_done_vxsat  (pm_done_vxsat),
      .m_idle        (perm_idle)
  );

  // MEMORY SUBSYSTEM
  bv_mem #(
      .PA_W(PA_W)
  ) u_mem (
      .clk                 (clk),
      .rst                 (rst),
      .s_ld_valid          (ldq_valid),
      .s_ld_ready          (ldq_ready),
      .s_ld_uop            (ldq_uop),
      .s_st_valid          (stq_valid),
      .s_st_ready          (stq_ready),
      .s_st_uop            (stq_uop),
      .s_stq_valid         (stq_wait_valid),
      .s_stq_rob           (stq_wait_rob),
      .s_kill              (kill),
      .s_kill_mask         (kill_mask),
      .s_rob_head          (rob_head),
      .s_retire_valid      (retire_valid),
      .s_retire_rob        (retire_rob),
      .m_ld_rf_rd_valid    (ld_rf_rd_valid),
      .m_ld_rf_rd_ready    (ld_rf_rd_ready),
      .m_ld_rf_rd_preg     (ld_rf_rd_preg),
      .m_ld_rf_rd_group    (ld_rf_rd_group),
      .m_ld_rf_rd_zero     (ld_rf_rd_zero),
      .s_ld_rf_rd_valid    (ld_rf_rd_resp_valid),
      .s_ld_rf_rd_data     (ld_rf_rd_resp_data),
      .m_ld_rf_wr_valid    (ld_rf_wr_valid),
      .m_ld_rf_wr_ready    (ld_rf_wr_ready),
      .m_ld_rf_wr_preg     (ld_rf_wr_preg),
      .m_ld_rf_wr_group    (ld_rf_wr_group),
      .m_ld_rf_wr_data     (ld_rf_wr_data),
      .m_ld_rf_wr_strb     (ld_rf_wr_strb),
      .m_ld_rf_wr_final    (ld_rf_wr_final),
      .m_st_rf_rd_valid    (st_rf_rd_valid),
      .m_st_rf_rd_ready    (st_rf_rd_ready),
      .m_st_rf_rd_preg     (st_rf_rd_preg),
      .m_st_rf_rd_group    (st_rf_rd_group),
      .m_st_rf_rd_zero     (st_rf_rd_zero),
      .s_st_rf_rd_valid    (st_rf_rd_resp_valid),
      .s_st_rf_rd_data     (st_rf_rd_resp_data),
      .m_ld_status_valid   (ld_status_valid),
      .m_ld_status_rob     (ld_status_rob),
      .m_ld_status_trap    (ld_status_trap),
      .m_ld_status_cause   (ld_status_cause),
      .m_ld_status_tval    (ld_status_tval),
      .m_ld_status_vstart  (ld_status_vstart),
      .m_ld_status_vl_valid(ld_status_vl_valid),
      .m_ld_status_vl      (ld_status_vl),
      .m_ld_rdone_valid    (ld_rdone_valid),
      .m_ld_rdone_rob      (ld_rdone_rob),
      .m_ld_done_valid     (ld_done_valid),
      .m_ld_done_rob       (ld_done_rob),
      .m_st_status_valid   (st_status_valid),
      .m_st_status_rob     (st_status_rob),
      .m_st_status_trap    (st_status_trap),
      .m_st_status_cause   (st_status_cause),
      .m_st_status_tval    (st_status_tval),
      .m_st_status_vstart  (st_status_vstart),
      .m_st_rdone_valid    (st_rdone_valid),
      .m_st_rdone_rob      (st_rdone_rob),
      .m_st_done_valid     (st_done_valid),
      .m_st_done_rob       (st_done_rob),
      .m_ptw_valid         (m_ptw_valid),
      .m_ptw_ready         (m_ptw_ready),
      .m_ptw_id            (m_ptw_id),
      .m_ptw_vpn           (m_ptw_vpn),
      .m_ptw_store         (m_ptw_store),
      .m_ptw_priv          (m_ptw_priv),
      .m_ptw_sum           (m_ptw_sum),
      .m_ptw_mxr           (m_ptw_mxr),
      .s_ptw_valid         (s_ptw_valid),
      .s_ptw_id            (s_ptw_id),
      .s_ptw_ppn           (s_ptw_ppn),
      .s_ptw_mega          (s_ptw_mega),
      .s_ptw_perm          (s_ptw_perm),
      .s_ptw_fault         (s_ptw_fault),
      .s_flush_valid       (s_flush_valid),
      .s_flush_ready       (s_flush_ready),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arlock        (m_axi_arlock),
      .m_axi_arcache       (m_axi_arcache),
      .m_axi_arprot        (m_axi_arprot),
      .m_axi_arqos         (m_axi_arqos),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awlock        (m_axi_awlock),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_awqos         (m_axi_awqos),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_error_valid       (m_error_valid),
      .m_error_write       (m_error_write),
      .m_error_addr        (m_error_addr),
      .m_error_count       (m_error_count),
      .s_error_clear       (s_error_clear),
      .m_idle              (mem_idle)
  );

endmodule
