// Memory subsystem: load and store units, translation and the AXI4 memory port.
`include "bv_defs.vh"

module bv_mem #(
    parameter PA_W = 48
) (
    input wire clk,
    input wire rst,

    // MEMORY QUEUES
    input  wire                 s_ld_valid,
    output wire                 s_ld_ready,
    input  wire [`BV_UOP_W-1:0] s_ld_uop,
    input  wire                 s_st_valid,
    output wire                 s_st_ready,
    input  wire [`BV_UOP_W-1:0] s_st_uop,
    input  wire                 s_stq_valid,
    input  wire [          4:0] s_stq_rob,

    // BROADCASTS FROM DISPATCH
    input wire        s_kill,
    input wire [31:0] s_kill_mask,
    input wire [ 4:0] s_rob_head,
    input wire        s_retire_valid,
    input wire [ 4:0] s_retire_rob,

    // CENTRAL REGISTER PORTS
    output wire         m_ld_rf_rd_valid,
    input  wire         m_ld_rf_rd_ready,
    output wire [  5:0] m_ld_rf_rd_preg,
    output wire [  1:0] m_ld_rf_rd_group,
    output wire         m_ld_rf_rd_zero,
    input  wire         s_ld_rf_rd_valid,
    input  wire [255:0] s_ld_rf_rd_data,
    output wire         m_ld_rf_wr_valid,
    input  wire         m_ld_rf_wr_ready,
    output wire [  5:0] m_ld_rf_wr_preg,
    output wire [  1:0] m_ld_rf_wr_group,
    output wire [255:0] m_ld_rf_wr_data,
    output wire [ 31:0] m_ld_rf_wr_strb,
    output wire         m_ld_rf_wr_final,
    output wire         m_st_rf_rd_valid,
    input  wire         m_st_rf_rd_ready,
    output wire [  5:0] m_st_rf_rd_preg,
    output wire [  1:0] m_st_rf_rd_group,
    output wire         m_st_rf_rd_zero,
    input  wire         s_st_rf_rd_valid,
    input  wire [255:0] s_st_rf_rd_data,

    // LOAD AND STORE EVENTS
    output wire        m_ld_status_valid,
    output wire [ 4:0] m_ld_status_rob,
    output wire        m_ld_status_trap,
    output wire [ 4:0] m_ld_status_cause,
    output wire [63:0] m_ld_status_tval,
    output wire [10:0] m_ld_status_vstart,
    output wire        m_ld_status_vl_valid,
    output wire [10:0] m_ld_status_vl,
    output wire        m_ld_rdone_valid,
    output wire [ 4:0] m_ld_rdone_rob,
    output wire        m_ld_done_valid,
    output wire [ 4:0] m_ld_done_rob,
    output wire        m_st_status_valid,
    output wire [ 4:0] m_st_status_rob,
    output wire        m_st_status_trap,
    output wire [ 4:0] m_st_status_cause,
    output wire [63:0] m_st_status_tval,
    output wire [10:0] m_st_status_vstart,
    output wire        m_st_rdone_valid,
    output wire [ 4:0] m_st_rdone_rob,
    output wire        m_st_done_valid,
    output wire [ 4:0] m_st_done_rob,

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
    input  wire            s_error_clear,

    output wire m_idle
);

  localparam PPN_W = PA_W - 12;
  localparam LINE_W = PA_W - 6;

  // LOAD-STORE ORDERING
  wire [LINE_W-1:0] ldchk_line;
  wire [       4:0] ldchk_rob;
  wire              ldchk_block;
  wire [LINE_W-1:0] stchk_line;
  wire [       4:0] stchk_rob;
  wire              stchk_block;

  // TRANSLATION
  wire              ld_tlb_valid;
  wire              ld_tlb_ready;
  wire [ PPN_W-1:0] ld_tlb_vpn;
  wire [       1:0] ld_tlb_priv;
  wire              ld_tlb_sum;
  wire              ld_tlb_mxr;
  wire              ld_tlb_resp_valid;
  wire [       1:0] ld_tlb_resp_result;
  wire              ld_tlb_resp_access;
  wire [ PPN_W-1:0] ld_tlb_resp_ppn;
  wire              ld_tlb_resp_mega;
  wire              st_tlb_valid;
  wire              st_tlb_ready;
  wire [   PPN_W-1:0] st_tlb_vpn;
  wire [       1:0] st_tlb_priv;
  wire              st_tlb_sum;
  wire              st_tlb_mxr;
  wire              st_tlb_resp_valid;
  wire [       1:0] st_tlb_resp_result;
  wire              st_tlb_resp_access;
  wire [ PPN_W-1:0] st_tlb_resp_ppn;
  wire              st_tlb_resp_mega;
  wire              tlb_walk_done;

  // MEMORY PORT
  wire              mem_rd_valid;
  wire              mem_rd_ready;
  wire [  PA_W-1:0] mem_rd_addr;
  wire              mem_rd_two;
  wire [       4:0] mem_rd_rob;
  wire              mem_rd_resp_valid;
  wire              mem_rd_resp_ready;
  wire [     255:0] mem_rd_resp_data;
  wire              mem_wr_valid;
  wire              mem_wr_ready;
  wire [  PA_W-1:0] mem_wr_addr;
  wire [     255:0] mem_wr_data;
  wire [      31:0] mem_wr_strb;
  wire [       4:0] mem_wr_tag;
  wire              mem_wr_two;
  wire              mem_wr_ordered;
  wire              mem_wr_done_valid;
  wire [       4:0] mem_wr_done_tag;
  wire              mem_wr_done_two;

  // IDLE
  wire              load_idle;
  wire              store_idle;
  wire              tlb_idle;
  wire              axi_idle;

  assign m_idle = load_idle & store_idle & tlb_idle & axi_idle;

  // LOAD UNIT
  bv_load #(
      .PA_W(PA_W)
  ) u_load (
      .clk              (clk),
      .rst              (rst),
      .s_uop_valid      (s_ld_valid),
      .s_uop_ready      (s_ld_ready),
      .s_uop            (s_ld_uop),
      .s_kill           (s_kill),
      .s_kill_mask      (s_kill_mask),
      .s_rob_head       (s_rob_head),
      .m_tlb_valid      (ld_tlb_valid),
      .m_tlb_ready      (ld_tlb_ready),
      .m_tlb_vpn        (ld_tlb_vpn),
      .m_tlb_priv       (ld_tlb_priv),
      .m_tlb_sum        (ld_tlb_sum),
      .m_tlb_mxr        (ld_tlb_mxr),
      .s_tlb_valid      (ld_tlb_resp_valid),
      .s_tlb_result     (ld_tlb_resp_result),
      .s_tlb_access     (ld_tlb_resp_access),
      .s_tlb_ppn        (ld_tlb_resp_ppn),
      .s_tlb_mega       (ld_tlb_resp_mega),
      .s_tlb_walk_done  (tlb_walk_done),
      .m_rd_valid       (mem_rd_valid),
      .m_rd_ready       (mem_rd_ready),
      .m_rd_addr        (mem_rd_addr),
      .m_rd_two         (mem_rd_two),
      .m_rd_rob         (mem_rd_rob),
      .s_rd_valid       (mem_rd_resp_valid),
      .s_rd_ready       (mem_rd_resp_ready),
      .s_rd_data        (mem_rd_resp_data),
      .m_rf_rd_valid    (m_ld_rf_rd_valid),
      .m_rf_rd_ready    (m_ld_rf_rd_ready),
      .m_rf_rd_preg     (m_ld_rf_rd_preg),
      .m_rf_rd_group    (m_ld_rf_rd_group),
      .m_rf_rd_zero     (m_ld_rf_rd_zero),
      .s_rf_rd_valid    (s_ld_rf_rd_valid),
      .s_rf_rd_data     (s_ld_rf_rd_data),
      .m_rf_wr_valid    (m_ld_rf_wr_valid),
      .m_rf_wr_ready    (m_ld_rf_wr_ready),
      .m_rf_wr_preg     (m_ld_rf_wr_preg),
      .m_rf_wr_group    (m_ld_rf_wr_group),
      .m_rf_wr_data     (m_ld_rf_wr_data),
      .m_rf_wr_strb     (m_ld_rf_wr_strb),
      .m_rf_wr_final    (m_ld_rf_wr_final),
      .m_status_valid   (m_ld_status_valid),
      .m_status_rob     (m_ld_status_rob),
      .m_status_trap    (m_ld_status_trap),
      .m_status_cause   (m_ld_status_cause),
      .m_status_tval    (m_ld_status_tval),
      .m_status_vstart  (m_ld_status_vstart),
      .m_status_vl_valid(m_ld_status_vl_valid),
      .m_status_vl      (m_ld_status_vl),
      .m_rdone_valid    (m_ld_rdone_valid),
      .m_rdone_rob      (m_ld_rdone_rob),
      .m_done_valid     (m_ld_done_valid),
      .m_done_rob       (m_ld_done_rob),
      .s_stq_valid      (s_stq_valid),
      .s_stq_rob        (s_stq_rob),
      .m_ldchk_line     (ldchk_line),
      .m_ldchk_rob      (ldchk_rob),
      .s_ldchk_block    (ldchk_block),
      .s_stchk_line     (stchk_line),
      .s_stchk_rob      (stchk_rob),
      .m_stchk_block    (stchk_block),
      .m_idle           (load_idle)
  );

  // STORE UNIT
  bv_store #(
      .PA_W(PA_W)
  ) u_store (
      .clk            (clk),
      .rst            (rst),
      .s_uop_valid    (s_st_valid),
      .s_uop_ready    (s_st_ready),
      .s_uop          (s_st_uop),
      .s_kill         (s_kill),
      .s_kill_mask    (s_kill_mask),
      .s_rob_head     (s_rob_head),
      .s_retire_valid (s_retire_valid),
      .s_retire_rob   (s_retire_rob),
      .m_tlb_valid    (st_tlb_valid),
      .m_tlb_ready    (st_tlb_ready),
      .m_tlb_vpn      (st_tlb_vpn),
      .m_tlb_priv     (st_tlb_priv),
      .m_tlb_sum      (st_tlb_sum),
      .m_tlb_mxr      (st_tlb_mxr),
      .s_tlb_valid    (st_tlb_resp_valid),
      .s_tlb_result   (st_tlb_resp_result),
      .s_tlb_access   (st_tlb_resp_access),
      .s_tlb_ppn      (st_tlb_resp_ppn),
      .s_tlb_mega     (st_tlb_resp_mega),
      .s_tlb_walk_done(tlb_walk_done),
      .m_rf_rd_valid  (m_st_rf_rd_valid),
      .m_rf_rd_ready  (m_st_rf_rd_ready),
      .m_rf_rd_preg   (m_st_rf_rd_preg),
      .m_rf_rd_group  (m_st_rf_rd_group),
      .m_rf_rd_zero   (m_st_rf_rd_zero),
      .s_rf_rd_valid  (s_st_rf_rd_valid),
      .s_rf_rd_data   (s_st_rf_rd_data),
      .m_wr_valid     (mem_wr_valid),
      .m_wr_ready     (mem_wr_ready),
      .m_wr_addr      (mem_wr_addr),
      .m_wr_data      (mem_wr_data),
      .m_wr_strb      (mem_wr_strb),
      .m_wr_tag       (mem_wr_tag),
      .m_wr_two       (mem_wr_two),
      .m_wr_ordered   (mem_wr_ordered),
      .s_wr_done_valid(mem_wr_done_valid),
      .s_wr_done_tag  (mem_wr_done_tag),
      .s_wr_done_two  (mem_wr_done_two),
      .m_status_valid (m_st_status_valid),
      .m_status_rob   (m_st_status_rob),
      .m_status_trap  (m_st_status_trap),
      .m_status_cause (m_st_status_cause),
      .m_status_tval  (m_st_status_tval),
      .m_status_vstart(m_st_status_vstart),
      .m_rdone_valid  (m_st_rdone_valid),
      .m_rdone_rob    (m_st_rdone_rob),
      .m_done_valid   (m_st_done_valid),
      .m_done_rob     (m_st_done_rob),
      .s_ldchk_line   (ldchk_line),
      .s_ldchk_rob    (ldchk_rob),
      .m_ldchk_block  (ldchk_block),
      .m_stchk_line   (stchk_line),
      .m_stchk_rob    (stchk_rob),
      .s_stchk_block  (stchk_block),
      .m_idle         (store_idle)
  );

  // TRANSLATION
  bv_tlb #(
      .PA_W(PA_W)
  ) u_tlb (
      .clk          (clk),
      .rst          (rst),
      .s_kill       (s_kill),
      .s_ld_valid   (ld_tlb_valid),
      .s_ld_ready   (ld_tlb_ready),
      .s_ld_vpn     (ld_tlb_vpn),
      .s_ld_priv    (ld_tlb_priv),
      .s_ld_sum     (ld_tlb_sum),
      .s_ld_mxr     (ld_tlb_mxr),
      .m_ld_valid   (ld_tlb_resp_valid),
      .m_ld_result  (ld_tlb_resp_result),
      .m_ld_access  (ld_tlb_resp_access),
      .m_ld_ppn     (ld_tlb_resp_ppn),
      .m_ld_mega    (ld_tlb_resp_mega),
      .s_st_valid   (st_tlb_valid),
      .s_st_ready   (st_tlb_ready),
      .s_st_vpn     (st_tlb_vpn),
      .s_st_priv    (st_tlb_priv),
      .s_st_sum     (st_tlb_sum),
      .s_st_mxr     (st_tlb_mxr),
      .m_st_valid   (st_tlb_resp_valid),
      .m_st_result  (st_tlb_resp_result),
      .m_st_access  (st_tlb_resp_access),
      .m_st_ppn     (st_tlb_resp_ppn),
      .m_st_mega    (st_tlb_resp_mega),
      .m_walk_done  (tlb_walk_done),
      .m_ptw_valid  (m_ptw_valid),
      .m_ptw_ready  (m_ptw_ready),
      .m_ptw_id     (m_ptw_id),
      .m_ptw_vpn    (m_ptw_vpn),
      .m_ptw_store  (m_ptw_store),
      .m_ptw_priv   (m_ptw_priv),
      .m_ptw_sum    (m_ptw_sum),
      .m_ptw_mxr    (m_ptw_mxr),
      .s_ptw_valid  (s_ptw_valid),
      .s_ptw_id     (s_ptw_id),
      .s_ptw_ppn    (s_ptw_ppn),
      .s_ptw_mega   (s_ptw_mega),
      .s_ptw_perm   (s_ptw_perm),
      .s_ptw_fault  (s_ptw_fault),
      .s_flush_valid(s_flush_valid),
      .s_flush_ready(s_flush_ready),
      .m_idle       (tlb_idle)
  );

  // MEMORY PORT
  bv_axi #(
      .PA_W(PA_W)
  ) u_axi (
      .clk            (clk),
      .rst            (rst),
      .s_kill         (s_kill),
      .s_kill_mask    (s_kill_mask),
      .s_rd_valid     (mem_rd_valid),
      .s_rd_ready     (mem_rd_ready),
      .s_rd_addr      (mem_rd_addr),
      .s_rd_two       (mem_rd_two),
      .s_rd_rob       (mem_rd_rob),
      .m_rd_valid     (mem_rd_resp_valid),
      .m_rd_ready     (mem_rd_resp_ready),
      .m_rd_data      (mem_rd_resp_data),
      .s_wr_valid     (mem_wr_valid),
      .s_wr_ready     (mem_wr_ready),
      .s_wr_addr      (mem_wr_addr),
      .s_wr_data      (mem_wr_data),
      .s_wr_strb      (mem_wr_strb),
      .s_wr_tag       (mem_wr_tag),
      .s_wr_two       (mem_wr_two),
      .s_wr_ordered   (mem_wr_ordered),
      .m_wr_done_valid(mem_wr_done_valid),
      .m_wr_done_tag  (mem_wr_done_tag),
      .m_wr_done_two  (mem_wr_done_two),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arqos    (m_axi_arqos),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_error_valid  (m_error_valid),
      .m_error_write  (m_error_write),
      .m_error_addr   (m_error_addr),
      .m_error_count  (m_error_count),
      .s_error_clear  (s_error_clear),
      .m_idle         (axi_idle)
  );

endmodule
