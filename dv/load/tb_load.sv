// Self-checking testbench of the load unit with the TLB, walker, memory and register-file models.
`include "bv_defs.vh"

module tb_load;

  import bv_mem_pkg::*;

  localparam int PA_W = 48;
  localparam int PPN_W = PA_W - 12;
  localparam int RF_LATENCY = 2;

  // ADDRESS MAP
  // VA 0x20_0000 + 4 KiB * n maps page n of a level-0 table, and VA 0x40_0000 a 2 MiB page.
  localparam longint unsigned ROOT = 64'h8000_0000;
  localparam longint unsigned LEVEL1 = 64'h8000_1000;
  localparam longint unsigned LEVEL0 = 64'h8000_2000;
  localparam longint unsigned DATA = 64'h8010_0000;
  localparam longint unsigned MEGA_PA = 64'h8040_0000;
  localparam longint unsigned PAGES_VA = 64'h20_0000;
  localparam longint unsigned MEGA_VA = 64'h40_0000;
  localparam longint unsigned HIGH_PA = 64'h5a_3c00_0000;  // M-mode data above 2^38
  localparam longint unsigned TOP_PA = 64'h1_0000_0000_0000;  // 2^PA_W
  localparam int PAGES = 64;
  localparam longint unsigned SATP = {4'd8, 16'd0, 44'h8_0000};

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer errors = 0;
  integer seed = 1;
  int current_rob = 0;
  bit pair_running = 1'b0;
  int oldest_rob = 0;  // oldest load still in flight, for the store-query check
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // A stuck unit fails at once, so that a hang costs no more than one guard time.
  task automatic stuck(string what);
    $display("FAIL tb_load seed %0d: %s", seed, what);
    $fatal(1);
  endtask

  // DUT SIGNALS
  reg                  uop_valid = 1'b0;
  wire                 uop_ready;
  reg  [`BV_UOP_W-1:0] uop = '0;
  reg                  kill = 1'b0;
  reg  [         31:0] kill_mask = 0;
  reg  [          4:0] rob_head = 0;
  wire                 tlb_valid;
  wire                 tlb_ready;
  wire [PA_W-12-1:0] tlb_vpn;
  wire [          1:0] tlb_priv;
  wire                 tlb_sum;
  wire                 tlb_mxr;
  wire                 tlb_resp_valid;
  wire [          1:0] tlb_resp_result;
  wire                 tlb_resp_access;
  wire [    PPN_W-1:0] tlb_resp_ppn;
  wire                 tlb_resp_mega;
  wire                 walk_done;
  wire                 rd_valid;
  wire                 rd_ready;
  wire [     PA_W-1:0] rd_addr;
  wire                 rd_two;
  wire [          4:0] rd_rob;
  wire                 beat_valid;
  wire                 beat_ready;
  wire [        255:0] beat_data;
  wire                 rf_rd_valid;
  reg                  rf_rd_ready = 1'b0;
  wire [          5:0] rf_rd_preg;
  wire [          1:0] rf_rd_group;
  wire                 rf_rd_zero;
  reg                  rf_resp_valid = 1'b0;
  reg  [        255:0] rf_resp_data = 0;
  wire                 rf_wr_valid;
  reg                  rf_wr_ready = 1'b0;
  wire [          5:0] rf_wr_preg;
  wire [          1:0] rf_wr_group;
  wire [        255:0] rf_wr_data;
  wire [         31:0] rf_wr_strb;
  wire                 rf_wr_final;
  wire                 status_valid;
  wire [          4:0] status_rob;
  wire                 status_trap;
  wire [          4:0] status_cause;
  wire [         63:0] status_tval;
  wire [         10:0] status_vstart;
  wire                 status_vl_valid;
  wire [         10:0] status_vl;
  wire                 rdone_valid;
  wire [          4:0] rdone_rob;
  wire                 done_valid;
  wire [          4:0] done_rob;
  reg                  stq_valid = 1'b0;
  reg  [          4:0] stq_rob = 0;
  wire [   PA_W-6-1:0] ldchk_line;
  wire [          4:0] ldchk_rob;
  reg                  ldchk_block = 1'b0;
  reg  [   PA_W-6-1:0] stchk_line = 0;
  reg  [          4:0] stchk_rob = 0;
  wire                 stchk_block;
  wire                 load_idle;
  wire                 ptw_valid;
  wire                 ptw_ready;
  wire [          1:0] ptw_id;
  wire [         26:0] ptw_vpn;
  wire                 ptw_store;
  wire [          1:0] ptw_priv;
  wire                 ptw_sum;
  wire                 ptw_mxr;
  wire                 walker_valid;
  wire [          1:0] walker_id;
  wire [    PPN_W-1:0] walker_ppn;
  wire                 walker_mega;
  wire [          5:0] walker_perm;
  wire [          1:0] walker_fault;
  wire                 tlb_idle;
  wire                 flush_ready;

  bv_load #(
      .PA_W(PA_W)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .s_uop_valid      (uop_valid),
      .s_uop_ready      (uop_ready),
      .s_uop            (uop),
      .s_kill           (kill),
      .s_kill_mask      (kill_mask),
      .s_rob_head       (rob_head),
      .m_tlb_valid      (tlb_valid),
      .m_tlb_ready      (tlb_ready),
      .m_tlb_vpn        (tlb_vpn),
      .m_tlb_priv       (tlb_priv),
      .m_tlb_sum        (tlb_sum),
      .m_tlb_mxr        (tlb_mxr),
      .s_tlb_valid      (tlb_resp_valid),
      .s_tlb_result     (tlb_resp_result),
      .s_tlb_access     (tlb_resp_access),
      .s_tlb_ppn        (tlb_resp_ppn),
      .s_tlb_mega       (tlb_resp_mega),
      .s_tlb_walk_done  (walk_done),
      .m_rd_valid       (rd_valid),
      .m_rd_ready       (rd_ready),
      .m_rd_addr        (rd_addr),
      .m_rd_two         (rd_two),
      .m_rd_rob         (rd_rob),
      .s_rd_valid       (beat_valid),
      .s_rd_ready       (beat_ready),
      .s_rd_data        (beat_data),
      .m_rf_rd_valid    (rf_rd_valid),
      .m_rf_rd_ready    (rf_rd_ready),
      .m_rf_rd_preg     (rf_rd_preg),
      .m_rf_rd_group    (rf_rd_group),
      .m_rf_rd_zero     (rf_rd_zero),
      .s_rf_rd_valid    (rf_resp_valid),
      .s_rf_rd_data     (rf_resp_data),
      .m_rf_wr_valid    (rf_wr_valid),
      .m_rf_wr_ready    (rf_wr_ready),
      .m_rf_wr_preg     (rf_wr_preg),
      .m_rf_wr_group    (rf_wr_group),
      .m_rf_wr_data     (rf_wr_data),
      .m_rf_wr_strb     (rf_wr_strb),
      .m_rf_wr_final    (rf_wr_final),
      .m_status_valid   (status_valid),
      .m_status_rob     (status_rob),
      .m_status_trap    (status_trap),
      .m_status_cause   (status_cause),
      .m_status_tval    (status_tval),
      .m_status_vstart  (status_vstart),
      .m_status_vl_valid(status_vl_valid),
      .m_status_vl      (status_vl),
      .m_rdone_valid    (rdone_valid),
      .m_rdone_rob      (rdone_rob),
      .m_done_valid     (done_valid),
      .m_done_rob       (done_rob),
      .s_stq_valid      (stq_valid),
      .s_stq_rob        (stq_rob),
      .m_ldchk_line     (ldchk_line),
      .m_ldchk_rob      (ldchk_rob),
      .s_ldchk_block    (ldchk_block),
      .s_stchk_line     (stchk_line),
      .s_stchk_rob      (stchk_rob),
      .m_stchk_block    (stchk_block),
      .m_idle           (load_idle)
  );

  bv_tlb #(
      .PA_W(PA_W)
  ) u_tlb (
      .clk          (clk),
      .rst          (rst),
      .s_kill       (kill),
      .s_ld_valid   (tlb_valid),
      .s_ld_ready   (tlb_ready),
      .s_ld_vpn     (tlb_vpn),
      .s_ld_priv    (tlb_priv),
      .s_ld_sum     (tlb_sum),
      .s_ld_mxr     (tlb_mxr),
      .m_ld_valid   (tlb_resp_valid),
      .m_ld_result  (tlb_resp_result),
      .m_ld_access  (tlb_resp_access),
      .m_ld_ppn     (tlb_resp_ppn),
      .m_ld_mega    (tlb_resp_mega),
      .s_st_valid   (1'b0),
      .s_st_ready   (),
      .s_st_vpn     (27'd0),
      .s_st_priv    (2'd0),
      .s_st_sum     (1'b0),
      .s_st_mxr     (1'b0),
      .m_st_valid   (),
      .m_st_result  (),
      .m_st_access  (),
      .m_st_ppn     (),
      .m_st_mega    (),
      .m_walk_done  (walk_done),
      .m_ptw_valid  (ptw_valid),
      .m_ptw_ready  (ptw_ready),
      .m_ptw_id     (ptw_id),
      .m_ptw_vpn    (ptw_vpn),
      .m_ptw_store  (ptw_store),
      .m_ptw_priv   (ptw_priv),
      .m_ptw_sum    (ptw_sum),
      .m_ptw_mxr    (ptw_mxr),
      .s_ptw_valid  (walker_valid),
      .s_ptw_id     (walker_id),
      .s_ptw_ppn    (walker_ppn),
      .s_ptw_mega   (walker_mega),
      .s_ptw_perm   (walker_perm),
      .s_ptw_fault  (walker_fault),
      .s_flush_valid(1'b0),
      .s_flush_ready(flush_ready),
      .m_idle       (tlb_idle)
  );

  bv_walker_model #(
      .PA_W(PA_W)
  ) u_walker (
      .clk         (clk),
      .rst         (rst),
      .s_req_valid (ptw_valid),
      .s_req_ready (ptw_ready),
      .s_req_id    (ptw_id),
      .s_req_vpn   (ptw_vpn),
      .s_req_store (ptw_store),
      .s_req_priv  (ptw_priv),
      .s_req_sum   (ptw_sum),
      .s_req_mxr   (ptw_mxr),
      .m_resp_valid(walker_valid),
      .m_resp_id   (walker_id),
      .m_resp_ppn  (walker_ppn),
      .m_resp_mega (walker_mega),
      .m_resp_perm (walker_perm),
      .m_resp_fault(walker_fault)
  );

  // PAGE TABLES AND DATA
  function automatic bit [63:0] pte(longint unsigned pa, bit [7:0] flags);
    return {10'd0, 44'(pa >> 12), 2'b00, flags};
  endfunction

  function automatic bit page_faults(int n);
    return n % 13 == 7;
  endfunction

  task automatic build_memory();
    mem_clear();
    mem_write64(ROOT, pte(LEVEL1, 8'h01));
    mem_write64(LEVEL1 + 8 * 1, pte(LEVEL0, 8'h01));
    mem_write64(LEVEL1 + 8 * 2, pte(MEGA_PA, 8'b1100_0111));
    for (int n = 0; n < PAGES; n++) begin
      longint unsigned pa = DATA + 4096 * ((n * 29) % 101);
      if (n == 50) pa = 64'h1000_0000;
      mem_write64(LEVEL0 + 8 * n, pte(pa, page_faults(n) ? 8'b1100_0110 : 8'b1100_0111));
      if (n != 50) begin
        for (int b = 0; b < 4096; b += 8) mem_write64(pa + b, {$urandom, $urandom});
      end
    end
    for (int b = 0; b < 262144; b += 8) mem_write64(MEGA_PA + b, {$urandom, $urandom});
    for (int b = 0; b < 65536; b += 8) mem_write64(HIGH_PA + b, {$urandom, $urandom});
  endtask

  // REFERENCE TRANSLATION
  // Sv39 for a supervisor load with SUM and MXR clear; returns 0, 13 or 5 as the cause.
  function automatic int translate(longint unsigned va, output longint unsigned pa);
    longint unsigned table_base = ROOT;
    pa = 0;
    if (va[63:38] != {26{va[38]}}) return 13;
    for (int level = 2; level >= 0; level--) begin
      longint unsigned address = table_base + 8 * ((va >> (12 + 9 * level)) & 511);
      bit [63:0] entry;
      longint unsigned page;
      if (!mem_in_range(address, 8)) return 5;
      entry = mem_read64(address);
      if (!entry[0] || (!entry[1] && entry[2])) return 13;
      if (!entry[1] && !entry[3]) begin
        if (level == 0) return 13;
        table_base = 64'(entry[53:10]) << 12;
        continue;
      end
      if (entry[4] || !entry[1]) return 13;
      page = 64'(entry[53:10]) << 12;
      if (level > 0 && (page & ((64'd1 << (12 + 9 * level)) - 1)) != 0) return 13;
      pa = page + (va & ((64'd1 << (12 + 9 * level)) - 1));
      if (!mem_in_range(pa, 1)) return 5;
      return 0;
    end
    return 13;
  endfunction

  // REGISTER FILE MODEL
  bit [255:0] rf_data[64][4];
  bit [255:0] old_image[2][8][4];
  int rf_writes[64][4];
  bit [255:0] rd_pipe_data[RF_LATENCY];
  bit rd_pipe_valid[RF_LATENCY];
  int rf_ready_percent = 80;

  always @(posedge clk) begin
    for (int s = RF_LATENCY - 1; s > 0; s--) begin
      rd_pipe_valid[s] = rd_pipe_valid[s-1];
      rd_pipe_data[s]  = rd_pipe_data[s-1];
    end
    rd_pipe_valid[0] = rf_rd_valid && rf_rd_ready && !rst;
    if (rst) for (int s = 0; s < RF_LATENCY; s++) rd_pipe_valid[s] = 1'b0;
    rd_pipe_data[0] = rf_rd_zero ? 256'd0 : rf_data[rf_rd_preg][rf_rd_group];
    rf_resp_valid <= rd_pipe_valid[RF_LATENCY-1];
    rf_resp_data  <= rd_pipe_data[RF_LATENCY-1];
    if (rf_wr_valid && rf_wr_ready && !rst) begin
      if (rf_wr_strb != 32'hffff_ffff || !rf_wr_final) begin
        $error("group write with partial strobes or without final");
        errors++;
      end
      for (int b = 0; b < 32; b++) begin
        if (rf_wr_strb[b]) rf_data[rf_wr_preg][rf_wr_group][8*b+:8] = rf_wr_data[8*b+:8];
      end
      rf_writes[rf_wr_preg][rf_wr_group]++;
    end
    rf_rd_ready <= $urandom_range(0, 99) < rf_ready_percent;
    rf_wr_ready <= $urandom_range(0, 99) < rf_ready_percent;
  end

  // MEMORY PORT
  // With +axi the reads go through bv_axi to the L2 model. Otherwise a stand-in returns
  // the beats in request order. Both drop the beats of killed loads.
  bit use_axi = 1'b0;
  initial use_axi = $test$plusargs("axi");

  reg stand_rd_ready = 1'b0;
  reg stand_beat_valid = 1'b0;
  reg [255:0] stand_beat_data = 0;
  wire axi_rd_ready;
  wire axi_beat_valid;
  wire [255:0] axi_beat_data;

  assign rd_ready   = use_axi ? axi_rd_ready : stand_rd_ready;
  assign beat_valid = use_axi ? axi_beat_valid : stand_beat_valid;
  assign beat_data  = use_axi ? axi_beat_data : stand_beat_data;

  wire            arvalid;
  wire            arready;
  wire [     5:0] arid;
  wire [PA_W-1:0] araddr;
  wire [     7:0] arlen;
  wire [     2:0] arsize;
  wire [     1:0] arburst;
  wire            arlock;
  wire [     3:0] arcache;
  wire [     2:0] arprot;
  wire [     3:0] arqos;
  wire            rvalid;
  wire            rready;
  wire [     5:0] rid;
  wire [   255:0] rdata;
  wire [     1:0] rresp;
  wire            rlast;
  wire            awvalid;
  wire            awready;
  wire [     3:0] awid;
  wire [PA_W-1:0] awaddr;
  wire [     7:0] awlen;
  wire [     2:0] awsize;
  wire [     1:0] awburst;
  wire            awlock;
  wire [     3:0] awcache;
  wire [     2:0] awprot;
  wire [     3:0] awqos;
  wire            wvalid;
  wire            wready;
  wire [   255:0] wdata;
  wire [    31:0] wstrb;
  wire            wlast;
  wire            bvalid;
  wire            bready;
  wire [     3:0] bid;
  wire [     1:0] bresp;
  wire            axi_idle;

  bv_axi #(
      .PA_W(PA_W)
  ) u_axi (
      .clk            (clk),
      .rst            (rst),
      .s_kill         (kill),
      .s_kill_mask    (kill_mask),
      .s_rd_valid     (rd_valid & use_axi),
      .s_rd_ready     (axi_rd_ready),
      .s_rd_addr      (rd_addr),
      .s_rd_two       (rd_two),
      .s_rd_rob       (rd_rob),
      .m_rd_valid     (axi_beat_valid),
      .m_rd_ready     (beat_ready & use_axi),
      .m_rd_data      (axi_beat_data),
      .s_wr_valid     (1'b0),
      .s_wr_ready     (),
      .s_wr_addr      ({PA_W{1'b0}}),
      .s_wr_data      (256'd0),
      .s_wr_strb      (32'd0),
      .s_wr_tag       (5'd0),
      .s_wr_two       (1'b0),
      .s_wr_ordered   (1'b0),
      .m_wr_done_valid(),
      .m_wr_done_tag  (),
      .m_wr_done_two  (),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arlock   (arlock),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_arqos    (arqos),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awlock   (awlock),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_awqos    (awqos),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_error_valid  (),
      .m_error_write  (),
      .m_error_addr   (),
      .m_error_count  (),
      .s_error_clear  (1'b0),
      .m_idle         (axi_idle)
  );

  bv_l2_model #(
      .PA_W(PA_W)
  ) u_l2 (
      .clk          (clk),
      .rst          (rst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock (arlock),
      .s_axi_arcache(arcache),
      .s_axi_arprot (arprot),
      .s_axi_arqos  (arqos),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock (awlock),
      .s_axi_awcache(awcache),
      .s_axi_awprot (awprot),
      .s_axi_awqos  (awqos),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp)
  );

  typedef struct {
    bit [255:0] data;
    bit [4:0] rob;
    longint unsigned due;
  } beat_t;
  beat_t beat_queue[$];
  int mem_latency_min = 4;
  int mem_latency_max = 30;
  int mem_ready_percent = 80;
  int mem_gap_percent = 10;

  always @(posedge clk) begin
    if (rst) begin
      beat_queue.delete();
      stand_beat_valid <= 1'b0;
      stand_rd_ready   <= 1'b0;
    end else begin
      if (stand_beat_valid && beat_ready && !use_axi) void'(beat_queue.pop_front());
      if (rd_valid && stand_rd_ready && !use_axi) begin
        automatic int lat = $urandom_range(mem_latency_min, mem_latency_max);
        for (int b = 0; b < (rd_two ? 2 : 1); b++) begin
          beat_t beat;
          beat.data = mem_read_beat((rd_addr & ~(rd_two ? 64'd63 : 64'd31)) + 32 * b);
          beat.rob  = rd_rob;
          beat.due  = cycle + lat;
          beat_queue.push_back(beat);
        end
      end
      if (kill) begin
        for (int q = beat_queue.size() - 1; q >= 0; q--) begin
          if (kill_mask[beat_queue[q].rob]) beat_queue.delete(q);
        end
      end
      stand_beat_valid <= 1'b0;
      if (beat_queue.size() != 0 && beat_queue[0].due <= cycle && $urandom_range(
              0, 99
          ) >= mem_gap_percent) begin
        stand_beat_valid <= 1'b1;
        stand_beat_data  <= beat_queue[0].data;
      end
      stand_rd_ready <= $urandom_range(0, 99) < mem_ready_percent;
    end
  end

  task automatic memory_fixed(int latency);
    if (use_axi) begin
      u_l2.set_fixed(latency);
    end else begin
      mem_latency_min   = latency;
      mem_latency_max   = latency;
      mem_ready_percent = 100;
      mem_gap_percent   = 0;
    end
  endtask

  task automatic memory_random();
    if (use_axi) begin
      u_l2.set_random(4, 30, 10);
    end else begin
      mem_latency_min   = 4;
      mem_latency_max   = 30;
      mem_ready_percent = 80;
      mem_gap_percent   = 10;
    end
  endtask

  // READ MONITOR
  // Lines whose beats have not been handed to the load unit, for the store-query check.
  typedef struct {
    bit [PA_W-7:0] line;
    bit [4:0] rob;
  } open_beat_t;
  open_beat_t open_beats[$];
  int beats_returned = 0;
  longint unsigned first_read_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_read_cycle = 0;
  int reads_issued = 0;

  always @(posedge clk) begin
    if (rst) begin
      open_beats.delete();
    end else begin
      if (beat_valid && beat_ready) begin
        void'(open_beats.pop_front());
        if (beats_returned == 0) first_beat_cycle = cycle;
        beats_returned++;
        last_beat_cycle = cycle;
      end
      if (rd_valid && rd_ready) begin
        if (ldchk_block || (stq_valid && ((stq_rob - rob_head) & 31) < ((rd_rob - rob_head) & 31)))
        begin
          $error("read issued while an older store blocks it");
          errors++;
        end
        if (beats_returned == 0 && open_beats.size() == 0) first_read_cycle = cycle;
        last_read_cycle = cycle;
        reads_issued++;
        for (int b = 0; b < (rd_two ? 2 : 1); b++) begin
          open_beat_t beat;
          beat.line = rd_addr[PA_W-1:6];
          beat.rob  = rd_rob;
          open_beats.push_back(beat);
        end
      end
      if (kill) begin
        for (int q = open_beats.size() - 1; q >= 0; q--) begin
          if (kill_mask[open_beats[q].rob]) open_beats.delete(q);
        end
      end
    end
  end

  // KILL APPLICATION
  // A killed load may still report or read in the kill cycle and the one after, while the
  // unit applies the kill. From then on until its ROB index is sent again, nothing may name it.
  bit [31:0] dead_robs = 0;
  bit [31:0] dying_robs[$];
  int late_kill_events = 0;

  always @(posedge clk) begin
    if (rst) begin
      dead_robs = 0;
      dying_robs.delete();
    end else begin
      if ((status_valid && dead_robs[status_rob]) || (rdone_valid && dead_robs[rdone_rob]) ||
          (done_valid && dead_robs[done_rob]) || (rd_valid && dead_robs[rd_rob])) begin
        $error("a killed load reported or read after the unit applied the kill (cycle %0d)",
               cycle);
        errors++;
        late_kill_events++;
      end
      dying_robs.push_back(kill ? kill_mask : 32'd0);
      if (dying_robs.size() >= `BV_KILL_APPLY_CYCLES) dead_robs |= dying_robs.pop_front();
      if (uop_valid && uop_ready) dead_robs[uop[`BV_UOP_ROB]] = 1'b0;
    end
  end

  // STORE-SIDE TRAFFIC
  // Half of the store queries name a line whose beat has not been handed over yet, and a
  // sixth a line of the last load sent that it has translated but not yet asked for.
  int block_percent = 20;
  int stchk_blocked = 0;
  int stchk_held_blocked = 0;
  bit [PA_W-7:0] held_lines[$];  // lines of the last load sent with no read issued yet
  bit probe_on = 1'b0;  // a younger store asks for probe_line alone
  bit [PA_W-7:0] probe_line;
  int probe_free = 0;  // cycles the translated load let the probe pass
  int probe_blocked = 0;

  always @(posedge clk) begin
    if (rst || kill) begin
      held_lines.delete();
    end else if (rd_valid && rd_ready) begin
      foreach (held_lines[q])
      if (held_lines[q] == rd_addr[PA_W-1:6]) begin
        held_lines.delete(q);
        break;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      automatic bit pending_line = 1'b0;
      automatic bit held_line = 1'b0;
      foreach (open_beats[q]) if (open_beats[q].line == stchk_line) pending_line = 1'b1;
      foreach (held_lines[q]) if (held_lines[q] == stchk_line) held_line = 1'b1;
      if (stchk_rob > current_rob && pending_line && !stchk_block) begin
        $error("store query for line %h younger than the load was not blocked (cycle %0d)",
               stchk_line, cycle);
        errors++;
      end
      if (stchk_rob > current_rob && held_line && rob_status[current_rob] != 0 && !kill) begin
        if (!stchk_block) begin
          $error("store query for line %h, which the translated load has still to read, was not blocked (cycle %0d)",
                 stchk_line, cycle);
          errors++;
        end else stchk_held_blocked++;
      end
      if (stchk_rob < oldest_rob && stchk_block) begin
        $error("store query older than the load was blocked (cycle %0d)", cycle);
        errors++;
      end
      if (stchk_block) stchk_blocked++;
      if (probe_on && stchk_line == probe_line && rob_status[current_rob] != 0 && done_count == 0) begin
        if (stchk_block) probe_blocked++;
        else probe_free++;
      end
    end
    ldchk_block <= $urandom_range(0, 99) < block_percent;
    stq_valid   <= $urandom_range(0, 99) < block_percent;
    stq_rob     <= $urandom_range(0, 31);
    stchk_rob   <= $urandom_range(0, 31);
    if (probe_on) begin
      stchk_line <= probe_line;
      stchk_rob  <= 5'(current_rob + 1);
    end else if (open_beats.size() != 0 && $urandom_range(0, 1)) begin
      stchk_line <= open_beats[$urandom_range(0, open_beats.size()-1)].line;
    end else if (held_lines.size() != 0 && $urandom_range(0, 2) == 0) begin
      stchk_line <= held_lines[$urandom_range(0, held_lines.size()-1)];
    end else begin
      stchk_line <= {$urandom, $urandom};
    end
  end

  // EVENT MONITOR
  int status_count;
  int rdone_count;
  int done_count;
  int done_total = 0;  // never cleared, for loads in flight together
  bit seen_trap;
  int seen_cause;
  longint unsigned seen_tval;
  int seen_vstart;
  longint unsigned accept_cycle;
  longint unsigned done_cycle;

  // the same reports per ROB index, cleared when a load with that index is sent
  int rob_status[32];
  int rob_rdone[32];
  int rob_done[32];
  bit rob_trap[32];
  int rob_cause[32];
  longint unsigned rob_tval[32];
  int rob_vstart[32];
  bit rob_vl_valid[32];
  int rob_vl[32];

  always @(posedge clk) begin
    if (!rst) begin
      if (status_valid) begin
        rob_status[status_rob]++;
        rob_trap[status_rob]   = status_trap;
        rob_cause[status_rob]  = status_cause;
        rob_tval[status_rob]   = status_tval;
        rob_vstart[status_rob] = status_vstart;
        rob_vl_valid[status_rob] = status_vl_valid;
        rob_vl[status_rob] = status_vl;
      end
      if (rdone_valid) rob_rdone[rdone_rob]++;
      if (done_valid) begin
        rob_done[done_rob]++;
        if (rob_status[done_rob] == 0 || rob_rdone[done_rob] == 0) begin
          $error("rob %0d: done before status or reads-done", done_rob);
          errors++;
        end
      end
      if (status_valid) begin
        status_count++;
        seen_trap   = status_trap;
        seen_cause  = status_cause;
        seen_tval   = status_tval;
        seen_vstart = status_vstart;
      end
      if (rdone_valid) rdone_count++;
      if (done_valid) begin
        done_count++;
        done_total++;
        done_cycle = cycle;
        if (!pair_running && (status_count == 0 || rdone_count == 0)) begin
          $error("done before status or reads-done");
          errors++;
        end
      end
    end
  end

  // LOAD STIMULUS
  localparam int KIND_UNIT = 0;
  localparam int KIND_WHOLE = 1;
  localparam int KIND_MASK = 2;
  localparam int KIND_STRIDED = 3;
  localparam int KIND_UNORDERED = 4;
  localparam int KIND_ORDERED = 5;
  localparam int KIND_SEGMENT = 6;

  typedef struct {
    int kind;  // one of KIND_*; segments of every mode have nf > 1
    int eew_log;  // data EEW
    int idx_eew_log;
    int nf;
    int emul_log;
    longint stride;
    bit ff;
    int nidx;
    bit [7:0] zidx;
    int nreg;
    int vl;
    int vstart;
    bit masked;
    longint unsigned base;
    int rob;
    bit [7:0] zold;
    bit zm;
    int bank;  // destinations 32 registers up in bank 1
    bit machine;  // M mode, untranslated
  } load_t;

  // M mode: the address is physical, and an access fault at or above 2^PA_W.
  int machine_percent = 0;

  function automatic int translate_for(load_t ld, longint unsigned va, output longint unsigned pa);
    if (!ld.machine) return translate(va, pa);
    pa = va;
    return va >= TOP_PA ? 5 : 0;
  endfunction

  // Moves a load to M mode now and then, into the data above 2^38 or just below 2^PA_W.
  task automatic maybe_machine(inout load_t ld);
    if ($urandom_range(0, 99) >= machine_percent) return;
    ld.machine = 1'b1;
    if ($urandom_range(0, 7) == 0) ld.base = TOP_PA - 64 * $urandom_range(1, 64) + ld.base % 64;
    else ld.base = HIGH_PA + 4096 * $urandom_range(0, 12) + ld.base % 4096;
  endtask

  int stat_loads = 0;
  int stat_traps = 0;
  int stat_machine = 0;  // M-mode loads above 2^38
  int stat_machine_faults = 0;  // access faults at 2^PA_W
  int stat_killed = 0;
  int stat_pairs = 0;
  int stat_overlap = 0;  // cycles with the next load issuing while the last one is written
  int stat_front_kills = 0;  // kills of the next load alone while the last one is written

  always @(posedge clk) begin
    if (!rst && u_dut.u_line.back_active_reg && !u_dut.u_line.back_same_reg && u_dut.u_line.active) begin
      stat_overlap++;
      if (u_dut.u_line.kill_front && !u_dut.u_line.kill_back) stat_front_kills++;
    end
  end
  int stat_bytes = 0;
  int stat_trims = 0;
  int stat_gather_overlap = 0;  // cycles with a gather written while the next one issues
  int stat_gather_front_kills = 0;
  int stat_resent_behind_dead = 0;  // cycles a re-send waits on records of its killed send
  bit resent_running = 1'b0;

  always @(posedge clk) begin
    if (!rst && u_dut.u_gather.back_active_reg && !u_dut.u_gather.back_same_reg &&
        u_dut.u_gather.active) begin
      stat_gather_overlap++;
      if (u_dut.u_gather.kill_now && !u_dut.u_gather.kill_back) stat_gather_front_kills++;
    end
    if (!rst && resent_running && uop_valid && u_dut.u_gather.dead_pending &&
        u_dut.u_gather.back_active_reg)
      stat_resent_behind_dead++;
  end

  function automatic bit [2:0] width_code(int eew_log);
    case (eew_log)
      0: return 3'b000;
      1: return 3'b101;
      2: return 3'b110;
      default: return 3'b111;
    endcase
  endfunction

  function automatic bit indexed(load_t ld);
    return ld.kind == KIND_UNORDERED || ld.kind == KIND_ORDERED;
  endfunction

  function automatic bit general(load_t ld);
    return ld.kind >= KIND_STRIDED || ld.ff;
  endfunction

  function automatic int fields(load_t ld);
    return ld.nf < 1 ? 1 : ld.nf;
  endfunction

  function automatic int field_regs(load_t ld);
    return ld.emul_log <= 0 ? 1 : 1 << ld.emul_log;
  endfunction

  function automatic bit [31:0] encode(load_t ld);
    bit [31:0] insn;
    bit [ 2:0] width;
    if (general(ld)) begin
      insn = 0;
      insn[6:0] = 7'b0000111;
      insn[11:7] = 5'd8;
      insn[14:12] = width_code(indexed(ld) ? ld.idx_eew_log : ld.eew_log);
      insn[19:15] = 5'd10;
      insn[24:20] = indexed(ld) ? 5'd12 : ld.kind == KIND_STRIDED ? 5'd11 : ld.ff ? 5'b10000 : 5'd0;
      insn[25] = !ld.masked;
      insn[27:26] = ld.kind == KIND_STRIDED ? 2'b10 : ld.kind == KIND_UNORDERED ? 2'b01 :
          ld.kind == KIND_ORDERED ? 2'b11 : 2'b00;
      insn[31:29] = 3'(fields(ld) - 1);
      return insn;
    end
    case (ld.eew_log)
      0: width = 3'b000;
      1: width = 3'b101;
      2: width = 3'b110;
      default: width = 3'b111;
    endcase
    insn = 0;
    insn[6:0] = 7'b0000111;
    insn[11:7] = 5'd8;
    insn[14:12] = width;
    insn[19:15] = 5'd10;
    insn[25] = !ld.masked;
    if (ld.kind == 1) begin
      insn[24:20] = 5'b01000;
      insn[31:29] = 3'(ld.nreg - 1);
    end else if (ld.kind == 2) begin
      insn[24:20] = 5'b01011;
      insn[14:12] = 3'b000;
    end
    return insn;
  endfunction

  // Physical registers: destinations 0-7, old values 8-15, v0 at 16.
  function automatic bit [`BV_UOP_W-1:0] make_uop(load_t ld);
    bit [`BV_UOP_W-1:0] word = '0;
    word[`BV_UOP_INSN] = encode(ld);
    word[`BV_UOP_ROB] = 5'(ld.rob);
    word[`BV_UOP_CLS] = `BV_CLS_LD;
    word[`BV_UOP_SHAPE] = `BV_SHAPE_MEM;
    word[`BV_UOP_EEW] = 3'(ld.eew_log);
    word[`BV_UOP_VL] = 11'(ld.vl);
    word[`BV_UOP_VSTART] = 11'(ld.vstart);
    word[`BV_UOP_NREG] = 4'(ld.nreg);
    word[`BV_UOP_SCALAR] = ld.base;
    word[`BV_UOP_PRIV] = ld.machine ? 2'd3 : 2'd1;
    for (int k = 0; k < 8; k++) begin
      word[225+6*k+:6] = 6'(32 * ld.bank + k);
      word[273+6*k+:6] = 6'(32 * ld.bank + 8 + k);
    end
    word[`BV_UOP_ZOLD] = ld.zold;
    word[`BV_UOP_PM]   = 6'(32 * ld.bank + 16);
    word[`BV_UOP_ZM]   = ld.zm;
    if (general(ld)) begin
      word[`BV_UOP_SEW] = 3'(ld.eew_log);
      word[`BV_UOP_LMUL] = 3'(ld.emul_log);
      word[`BV_UOP_NIDX] = 4'(ld.nidx);
      word[`BV_UOP_RS2] = ld.stride;
      for (int k = 0; k < ld.nidx; k++) word[369+6*k+:6] = 6'(32 * ld.bank + 17 + k);
      word[`BV_UOP_Z2] = ld.zidx;
    end
    return word;
  endfunction

  function automatic bit mask_bit(load_t ld, int element);
    if (!ld.masked) return 1'b1;
    if (ld.zm) return 1'b0;
    return rf_data[32*ld.bank+16][element/256][element%256];
  endfunction

  // Index of element i, read from the index register image (zero for a never-written register).
  function automatic longint unsigned index_of(load_t ld, int element);
    int ib = 1 << ld.idx_eew_log;
    int byte_at = element * ib;
    int r = byte_at / 128;
    longint unsigned value = 0;
    if (ld.zidx[r]) return 0;
    for (int k = 0; k < ib; k++) begin
      int d = byte_at + k;
      value |= longint'(rf_data[32*ld.bank+17+d/128][(d/32)%4][8*(d%32)+:8]) << (8 * k);
    end
    return value;
  endfunction

  // Virtual address of field f of segment (or element) i.
  function automatic longint unsigned field_va(load_t ld, int element, int f);
    longint unsigned eb = 1 << ld.eew_log;
    case (ld.kind)
      KIND_STRIDED: return ld.base + longint'(element) * ld.stride + f * eb;
      KIND_UNORDERED, KIND_ORDERED: return ld.base + index_of(ld, element) + f * eb;
      default: return ld.base + (longint'(element) * fields(ld) + f) * eb;
    endcase
  endfunction

  task automatic random_load(output load_t ld, input int kind);
    int emul_log;
    int page;
    ld = '{default: 0};
    ld.bank = 0;
    ld.kind = kind;
    ld.eew_log = $urandom_range(0, 3);
    ld.masked = 1'b0;
    ld.rob = $urandom_range(0, 31);
    ld.zold = $urandom_range(0, 9) == 0 ? 8'($urandom) : 8'd0;
    ld.zm = $urandom_range(0, 19) == 0;
    if (kind == 0) begin
      emul_log = $urandom_range(0, 6) - 3;
      ld.nreg = emul_log < 0 ? 1 : 1 << emul_log;
      ld.emul_log = emul_log;
      ld.vl = (128 >> ld.eew_log) * ld.nreg;
      if (emul_log < 0) ld.vl = ld.vl >> -emul_log;
      if ($urandom_range(0, 2) != 0) ld.vl = $urandom_range(0, ld.vl);
      ld.masked = $urandom_range(0, 2) == 0;
    end else if (kind == 1) begin
      ld.nreg = 1 << $urandom_range(0, 3);
      ld.vl   = $urandom_range(0, 64);
    end else begin
      ld.eew_log = 0;
      ld.nreg = 1;
      ld.vl = $urandom_range(0, 1024);
    end
    ld.vstart = $urandom_range(0, 3) == 0 ? $urandom_range(0, ld.vl) : 0;
    page = $urandom_range(0, PAGES - 2);
    if ($urandom_range(0, 9) == 0) ld.base = MEGA_VA + $urandom_range(0, 8191);
    else ld.base = PAGES_VA + 4096 * page + $urandom_range(0, 4095);
    if ($urandom_range(0, 19) != 0) ld.base &= ~((64'd1 << ld.eew_log) - 1);
    maybe_machine(ld);
  endtask

  // Strided, indexed and segment loads, and fault-only-first forms. Addresses mostly fall in
  // the mapped pages or the 2 MiB page, with strides and indices that cross lines and pages,
  // alias lines, run backwards or stand still, and now and then leave the mapped range.
  task automatic random_general(output load_t ld, input int kind);
    int vlmax;
    int page;
    int nreg;
    ld = '{default: 0};
    ld.kind = kind;
    ld.rob = $urandom_range(0, 31);
    ld.eew_log = $urandom_range(0, 3);
    ld.nf = kind == KIND_SEGMENT ? $urandom_range(2, 8) : ($urandom_range(0, 2) == 0 ? $urandom_range(2, 8) : 1);
    ld.ff = kind == KIND_SEGMENT && $urandom_range(0, 2) == 0;
    do begin
      ld.emul_log = $urandom_range(0, 6) - 3;
      if (indexed(ld)) begin
        ld.idx_eew_log = $urandom_range(0, 3);
        nreg = ld.idx_eew_log - ld.eew_log + ld.emul_log;
      end else nreg = 0;
    end while (fields(ld) * field_regs(ld) > 8 || nreg > 3 || nreg < -3);
    ld.nidx = indexed(ld) ? (nreg <= 0 ? 1 : 1 << nreg) : 0;
    ld.nreg = fields(ld) * field_regs(ld);
    vlmax = (128 >> ld.eew_log) * field_regs(ld);
    if (ld.emul_log < 0) vlmax = vlmax >> -ld.emul_log;
    ld.vl = $urandom_range(0, 3) == 0 ? vlmax : $urandom_range(0, vlmax);
    ld.vstart = $urandom_range(0, 3) == 0 ? $urandom_range(0, ld.vl) : 0;
    ld.masked = $urandom_range(0, 2) == 0;
    ld.zold = $urandom_range(0, 9) == 0 ? 8'($urandom) : 8'd0;
    ld.zm = $urandom_range(0, 19) == 0;
    ld.zidx = $urandom_range(0, 19) == 0 ? 8'($urandom) : 8'd0;
    page = $urandom_range(0, PAGES - 2);
    if ($urandom_range(0, 4) == 0) ld.base = MEGA_VA + $urandom_range(0, 8191);
    else ld.base = PAGES_VA + 4096 * page + $urandom_range(0, 4095);
    if ($urandom_range(0, 29) != 0) ld.base &= ~((64'd1 << ld.eew_log) - 1);
    case ($urandom_range(0, 5))
      0: ld.stride = 0;
      1: ld.stride = -(longint'($urandom_range(1, 600)) << ld.eew_log);
      2: ld.stride = longint'($urandom_range(1, 40)) << ld.eew_log;
      3: ld.stride = longint'($urandom_range(1, 3000)) << ld.eew_log;
      4: ld.stride = 64 * $urandom_range(1, 80);
      default: ld.stride = fields(ld) << ld.eew_log;
    endcase
    if ($urandom_range(0, 29) == 0) ld.stride += 1;
    maybe_machine(ld);
  endtask

  // Random indices for the index registers of an indexed load, written before it is sent.
  task automatic fill_indices(load_t ld);
    int ib = 1 << ld.idx_eew_log;
    longint unsigned span = ld.base >= MEGA_VA && ld.base < MEGA_VA + 64'h20_0000 ? 16384 : 4096 * 8;
    int mode = $urandom_range(0, 3);
    if (!indexed(ld)) return;
    if (gather_fill > 0) begin
      mode = 1;
      span = gather_fill;
    end
    for (int i = 0; i < ld.nidx * 128 / ib; i++) begin
      longint unsigned value;
      case (mode)
        0: value = $urandom_range(0, 3) * 8;  // aliasing a few lines
        1: value = $urandom_range(0, int'(span) - 1);
        2: value = 4096 - 32 + $urandom_range(0, 63);  // around a page boundary
        default: value = $urandom_range(0, 4095);
      endcase
      if (gather_fill > 0 || $urandom_range(0, 29) != 0) value &= ~((64'd1 << ld.eew_log) - 1);
      if (gather_fill < 0 && $urandom_range(0, 199) == 0) value = {$urandom, $urandom};
      if (ib < 8) value &= (64'd1 << (8 * ib)) - 1;
      for (int k = 0; k < ib; k++) begin
        int d = i * ib + k;
        rf_data[32*ld.bank+17+d/128][(d/32)%4][8*(d%32)+:8] = value[8*k+:8];
      end
    end
  endtask

  // REFERENCE AND CHECK
  // The reference walks segments in order and fields within each: the first faulting field
  // ends the load at its segment, whose fields are all left old.
  task automatic check_general(load_t ld);
    int eb = 1 << ld.eew_log;
    int fregs = field_regs(ld);
    int fault_seg = -1;
    int cause = 0;
    longint unsigned fault_va = 0;
    int fill_end;
    bit trim;
    for (int i = ld.vstart; i < ld.vl && fault_seg < 0; i++) begin
      if (!mask_bit(ld, i)) continue;
      for (int f = 0; f < fields(ld); f++) begin
        longint unsigned pa;
        longint unsigned va = field_va(ld, i, f);
        int field_cause = va % eb != 0 ? 4 : translate_for(ld, va, pa);
        if (field_cause != 0) begin
          fault_seg = i;
          cause = field_cause;
          fault_va = va;
          break;
        end
      end
    end
    trim = ld.ff && fault_seg > 0;
    fill_end = fault_seg >= 0 ? fault_seg : ld.vl;

    if (rob_status[ld.rob] != 1 || rob_rdone[ld.rob] != 1 || rob_done[ld.rob] != 1) begin
      $error("load rob %0d: %0d status, %0d reads-done, %0d done reports", ld.rob,
             rob_status[ld.rob], rob_rdone[ld.rob], rob_done[ld.rob]);
      errors++;
    end
    if (rob_trap[ld.rob] != (fault_seg >= 0 && !trim) || rob_vl_valid[ld.rob] != trim ||
        (trim && rob_vl[ld.rob] != fault_seg) ||
        (fault_seg >= 0 && !trim && (rob_cause[ld.rob] != cause ||
                                      rob_vstart[ld.rob] != fault_seg ||
                                      rob_tval[ld.rob] != fault_va))) begin
      $error(
          "load kind %0d base %h eew %0d nf %0d stride %0d vl %0d vstart %0d ff %0d: expected trap %0d cause %0d vstart %0d tval %h trim %0d, seen trap %0d cause %0d vstart %0d tval %h vl_valid %0d vl %0d",
          ld.kind, ld.base, 8 << ld.eew_log, fields(ld), ld.stride, ld.vl, ld.vstart, ld.ff,
          fault_seg >= 0 && !trim, cause, fault_seg, fault_va, trim, rob_trap[ld.rob],
          rob_cause[ld.rob], rob_vstart[ld.rob], rob_tval[ld.rob], rob_vl_valid[ld.rob],
          rob_vl[ld.rob]);
      errors++;
    end
    if (fault_seg >= 0 && !trim) stat_traps++;
    if (fault_seg >= 0 && !trim && ld.machine && cause == 5) stat_machine_faults++;
    if (trim) stat_trims++;

    for (int k = 0; k < ld.nreg; k++) begin
      for (int g = 0; g < 4; g++) begin
        if (rf_writes[32*ld.bank+k][g] != 1) begin
          $error("load rob %0d: destination %0d group %0d written %0d times", ld.rob, k, g,
                 rf_writes[32*ld.bank+k][g]);
          errors++;
        end
      end
    end
    for (int f = 0; f < fields(ld); f++) begin
      for (int d = 0; d < fregs * 128; d++) begin
        int r = f * fregs + d / 128;
        int i = d / eb;
        bit [7:0] expected;
        bit [7:0] seen = rf_data[32*ld.bank+r][(d/32)%4][8*(d%32)+:8];
        expected = ld.zold[r] ? 8'd0 : old_image[ld.bank][r][(d/32)%4][8*(d%32)+:8];
        if (i >= ld.vstart && i < fill_end && mask_bit(ld, i)) begin
          longint unsigned pa;
          void'(translate_for(ld, field_va(ld, i, f) + d % eb, pa));
          expected = mem_read_byte(pa);
          stat_bytes++;
        end
        if (seen !== expected) begin
          $error(
              "load kind %0d base %h eew %0d nf %0d emul %0d stride %0d vl %0d vstart %0d masked %0d: field %0d byte %0d expected %h seen %h",
              ld.kind, ld.base, 8 << ld.eew_log, fields(ld), ld.emul_log, ld.stride, ld.vl,
              ld.vstart, ld.masked, f, d, expected, seen);
          errors++;
          return;
        end
      end
    end
  endtask

  task automatic check_load(load_t ld);
    if (general(ld)) begin
      check_general(ld);
      return;
    end
    check_load_unit(ld);
  endtask

  task automatic check_load_unit(load_t ld);
    int eb = 1 << ld.eew_log;
    int evl;
    int total = ld.nreg * 128;
    int fault_element = -1;
    int cause = 0;
    longint unsigned fault_va = 0;
    int fill_end;
    evl = ld.kind == 1 ? total / eb : ld.kind == 2 ? (ld.vl + 7) / 8 : ld.vl;
    for (int e = ld.vstart; e < evl && fault_element < 0; e++) begin
      longint unsigned pa;
      longint unsigned va = ld.base + e * eb;
      int element_cause;
      if (!mask_bit(ld, e)) continue;
      if (ld.base % eb != 0) element_cause = 4;
      else element_cause = translate_for(ld, va, pa);
      if (element_cause != 0) begin
        fault_element = e;
        cause = element_cause;
        fault_va = va;
      end
    end
    fill_end = fault_element >= 0 ? fault_element * eb : evl * eb;

    if (rob_status[ld.rob] != 1 || rob_rdone[ld.rob] != 1 || rob_done[ld.rob] != 1) begin
      $error("load rob %0d: %0d status, %0d reads-done, %0d done reports", ld.rob,
             rob_status[ld.rob], rob_rdone[ld.rob], rob_done[ld.rob]);
      errors++;
    end
    if (rob_trap[ld.rob] != (fault_element >= 0) ||
        (fault_element >= 0 && (rob_cause[ld.rob] != cause ||
                                rob_vstart[ld.rob] != fault_element ||
                                rob_tval[ld.rob] != fault_va))) begin
      $error(
          "load base %h eew %0d vl %0d vstart %0d: expected trap %0d cause %0d vstart %0d tval %h, seen trap %0d cause %0d vstart %0d tval %h",
          ld.base, 8 << ld.eew_log, ld.vl, ld.vstart, fault_element >= 0, cause, fault_element,
          fault_va, rob_trap[ld.rob], rob_cause[ld.rob], rob_vstart[ld.rob], rob_tval[ld.rob]);
      errors++;
    end
    if (fault_element >= 0) stat_traps++;
    if (fault_element >= 0 && ld.machine && cause == 5) stat_machine_faults++;

    for (int k = 0; k < ld.nreg; k++) begin
      for (int g = 0; g < 4; g++) begin
        if (rf_writes[32*ld.bank+k][g] != 1) begin
          $error("load rob %0d: destination %0d group %0d written %0d times", ld.rob, k, g,
                 rf_writes[32*ld.bank+k][g]);
          errors++;
        end
      end
    end
    for (int d = 0; d < total; d++) begin
      bit [7:0] expected;
      bit [7:0] seen = rf_data[32*ld.bank+d/128][(d/32)%4][8*(d%32)+:8];
      bit [7:0] old = ld.zold[d/128] ? 8'd0 : old_image[ld.bank][d/128][(d/32)%4][8*(d%32)+:8];
      expected = old;
      if (d >= ld.vstart * eb && d < fill_end && mask_bit(ld, d / eb)) begin
        longint unsigned pa;
        void'(translate_for(ld, ld.base + d, pa));
        expected = mem_read_byte(pa);
        stat_bytes++;
      end
      if (seen !== expected) begin
        $error(
            "load base %h eew %0d nreg %0d vl %0d vstart %0d masked %0d: byte %0d expected %h seen %h",
            ld.base, 8 << ld.eew_log, ld.nreg, ld.vl, ld.vstart, ld.masked, d, expected, seen);
        errors++;
        break;
      end
    end
  endtask

  task automatic prepare_registers();
    for (int p = 0; p < 64; p++) begin
      for (int g = 0; g < 4; g++) begin
        rf_data[p][g]   = {8{$urandom}};
        rf_writes[p][g] = 0;
      end
    end
    for (int b = 0; b < 2; b++)
    for (int k = 0; k < 8; k++) for (int g = 0; g < 4; g++) old_image[b][k][g] = rf_data[32*b+8+k][g];
  endtask

  // Physical lines the load reads: those of its active bytes below the first fault.
  function automatic void plan_lines(load_t ld);
    int eb = 1 << ld.eew_log;
    int total = ld.nreg * 128;
    int evl = ld.kind == 1 ? total / eb : ld.kind == 2 ? (ld.vl + 7) / 8 : ld.vl;
    held_lines.delete();
    if (general(ld)) begin
      for (int i = ld.vstart; i < ld.vl; i++) begin
        bit [PA_W-7:0] segment_lines[$];
        if (!mask_bit(ld, i)) continue;
        // no field of a faulting segment is read
        for (int f = 0; f < fields(ld); f++) begin
          longint unsigned pa;
          longint unsigned va = field_va(ld, i, f);
          if (va % (1 << ld.eew_log) != 0 || translate_for(ld, va, pa) != 0) return;
          segment_lines.push_back(pa[PA_W-1:6]);
        end
        foreach (segment_lines[n]) begin
          bit known = 1'b0;
          foreach (held_lines[q]) if (held_lines[q] == segment_lines[n]) known = 1'b1;
          if (!known) held_lines.push_back(segment_lines[n]);
        end
      end
      return;
    end
    for (int e = ld.vstart; e < evl; e++) begin
      longint unsigned pa;
      bit known = 1'b0;
      if (!mask_bit(ld, e)) continue;
      if (ld.base % eb != 0) return;
      for (int k = 0; k < eb; k++) begin
        if (translate_for(ld, ld.base + e * eb + k, pa) != 0) return;
        foreach (held_lines[q]) if (held_lines[q] == pa[PA_W-1:6]) known = 1'b1;
        if (!known) held_lines.push_back(pa[PA_W-1:6]);
        known = 1'b0;
      end
    end
  endfunction

  // The event counts are cleared at acceptance, after any report of the previous load.
  bit keep_indices = 1'b0;

  task automatic send(load_t ld);
    if (!keep_indices) fill_indices(ld);
    uop <= make_uop(ld);
    uop_valid <= 1'b1;
    do @(posedge clk); while (!uop_ready);
    status_count = 0;
    rdone_count  = 0;
    done_count   = 0;
    current_rob  = ld.rob;
    if (!pair_running) oldest_rob = ld.rob;
    rob_status[ld.rob] = 0;
    rob_rdone[ld.rob] = 0;
    rob_done[ld.rob] = 0;
    plan_lines(ld);
    accept_cycle = cycle;
    uop_valid <= 1'b0;
  endtask

  task automatic wait_done(load_t ld, output bit finished);
    int guard = 0;
    finished = 0;
    while (done_count == 0 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (done_count == 0) begin
      $error("load base %h eew %0d vl %0d vstart %0d never finished", ld.base, 8 << ld.eew_log,
             ld.vl, ld.vstart);
      stuck("a load never finished");
    end
    finished = 1;
    repeat (RF_LATENCY + 2) @(posedge clk);
  endtask

  task automatic run_load(load_t ld);
    bit finished;
    prepare_registers();
    send(ld);
    wait_done(ld, finished);
    if (finished) check_load(ld);
    stat_loads++;
    if (ld.machine) stat_machine++;
  endtask

  task automatic run_killed(load_t ld);
    int wait_cycles = $urandom_range(0, 40);
    longint unsigned kill_edge;
    prepare_registers();
    send(ld);
    for (int c = 0; c < wait_cycles && done_count == 0; c++) @(posedge clk);
    if (done_count != 0) return;
    kill <= 1'b1;
    kill_mask <= 32'd1 << ld.rob;
    @(posedge clk);
    kill_edge = cycle;
    kill <= 1'b0;
    kill_mask <= 0;
    repeat (3) @(posedge clk);
    // a done sampled before the unit has applied the kill is legal
    if (done_count != 0 && done_cycle >= kill_edge + `BV_KILL_APPLY_CYCLES) begin
      $error("killed load reported done after the unit applied the kill");
      errors++;
    end
    stat_killed++;
  endtask

  // Two loads sent back to back, the second into registers 32 and up, so that the second is
  // translated and read while the first is still written. Sometimes the second, or both,
  // are killed at a random point.
  task automatic run_pair(load_t first, load_t second, int kill_which);
    longint unsigned kill_edge = 0;
    int guard = 0;
    bit first_live = 1'b1;
    bit second_live = 1'b1;
    first.bank = 0;
    second.bank = 1;
    first.rob = $urandom_range(0, 14);
    second.rob = first.rob + $urandom_range(1, 16);
    prepare_registers();
    pair_running = 1'b1;
    oldest_rob = first.rob;
    send(first);
    send(second);
    if (kill_which != 0) begin
      // the younger alone is killed mostly while the older is still written
      if (kill_which == 1)
        while (guard++ < 300 && rob_done[second.rob] == 0 &&
               !(u_dut.u_line.back_active_reg && !u_dut.u_line.back_same_reg && u_dut.u_line.active) &&
               !(u_dut.u_gather.back_active_reg && !u_dut.u_gather.back_same_reg &&
                 u_dut.u_gather.active))
          @(posedge clk);
      guard = 0;
      repeat ($urandom_range(0, kill_which == 1 ? 12 : 60)) @(posedge clk);
      if (rob_done[second.rob] == 0) begin
        kill <= 1'b1;
        kill_mask <= (32'd1 << second.rob) | (kill_which == 2 ? 32'd1 << first.rob : 32'd0);
        @(posedge clk);
        kill_edge = cycle;
        kill <= 1'b0;
        kill_mask <= 0;
        second_live = 1'b0;
        if (kill_which == 2 && rob_done[first.rob] == 0) first_live = 1'b0;
        stat_killed++;
      end
    end
    while (guard < 20000 && ((first_live && rob_done[first.rob] == 0) ||
                             (second_live && rob_done[second.rob] == 0))) begin
      @(posedge clk);
      guard++;
      if (rob_done[first.rob] != 0) oldest_rob = second.rob;
    end
    repeat (RF_LATENCY + 40) @(posedge clk);
    pair_running = 1'b0;
    if (guard >= 20000) begin
      $error("pair of loads rob %0d and %0d never finished", first.rob, second.rob);
      stuck("a pair of loads never finished");
    end
    if (!second_live && rob_done[second.rob] != 0 &&
        done_cycle >= kill_edge + `BV_KILL_APPLY_CYCLES) begin
      $error("killed load rob %0d reported done after its kill", second.rob);
      errors++;
    end
    if (first_live) check_load(first);
    if (second_live) check_load(second);
    stat_loads += first_live + second_live;
    stat_pairs++;
  endtask

  // A unit-stride load killed on the front alone once it has sent a read, while an older one
  // waits on 150 cycles of memory, and another sent at once with the same ROB index, five
  // times, so that the issue side's 2-bit generation comes round while the dead reads are
  // still queued. Each killed load has another page, offset and length, so a dead read taken
  // for a live one shows in the data.
  task automatic run_line_resent(load_t first, load_t second);
    int guard = 0;
    first.bank = 0;
    second.bank = 1;
    first.rob = $urandom_range(0, 14);
    second.rob = first.rob + $urandom_range(1, 16);
    memory_fixed(150);
    prepare_registers();
    pair_running = 1'b1;
    oldest_rob = first.rob;
    send(first);
    for (int n = 0; n < 5; n++) begin
      int pages[5] = '{10, 11, 12, 14, 15};
      load_t killed = second;
      killed.base = PAGES_VA + 4096 * pages[n] + 64'(8 * (n + 1));
      killed.vl = 128 - 16 * (n + 1);
      send(killed);
      guard = 0;
      while (guard++ < 2000 && !(rd_valid && rd_ready && rd_rob == second.rob)) @(posedge clk);
      if (guard >= 2000) stuck("the re-sent unit-stride load sent no read");
      @(posedge clk);
      kill <= 1'b1;
      kill_mask <= 32'd1 << second.rob;
      @(posedge clk);
      kill <= 1'b0;
      kill_mask <= 0;
      stat_killed++;
      repeat (`BV_KILL_APPLY_CYCLES - 1) @(posedge clk);
    end
    send(second);
    guard = 0;
    while (guard < 20000 && (rob_done[first.rob] == 0 || rob_done[second.rob] == 0)) begin
      @(posedge clk);
      guard++;
      if (rob_done[first.rob] != 0) oldest_rob = second.rob;
    end
    repeat (RF_LATENCY + 40) @(posedge clk);
    pair_running = 1'b0;
    memory_random();
    if (guard >= 20000) stuck("a re-sent unit-stride load never finished");
    check_load(first);
    check_load(second);
    stat_loads += 2;
  endtask

  // A strided load killed on the front alone once all its elements are queued behind an older
  // one that waits on slow memory, then sent again at once with the same ROB index. The
  // records of the killed send are still queued behind the older load's.
  task automatic run_resent(load_t first, load_t second);
    int guard = 0;
    first.bank = 0;
    second.bank = 1;
    first.rob = $urandom_range(0, 14);
    second.rob = first.rob + $urandom_range(1, 16);
    memory_fixed(150);
    prepare_registers();
    pair_running = 1'b1;
    resent_running = 1'b1;
    oldest_rob = first.rob;
    send(first);
    send(second);
    while (guard++ < 2000 && !(u_dut.u_gather.running && u_dut.u_gather.r_finished &&
                               u_dut.u_gather.back_active_reg && !u_dut.u_gather.back_same_reg))
      @(posedge clk);
    if (guard < 2000) begin
      kill <= 1'b1;
      kill_mask <= 32'd1 << second.rob;
      @(posedge clk);
      kill <= 1'b0;
      kill_mask <= 0;
      stat_killed++;
      // the ROB index comes back only once the unit has applied the kill
      repeat (`BV_KILL_APPLY_CYCLES - 1) @(posedge clk);
      send(second);
    end
    guard = 0;
    while (guard < 20000 && (rob_done[first.rob] == 0 || rob_done[second.rob] == 0)) begin
      @(posedge clk);
      guard++;
      if (rob_done[first.rob] != 0) oldest_rob = second.rob;
    end
    repeat (RF_LATENCY + 40) @(posedge clk);
    pair_running = 1'b0;
    resent_running = 1'b0;
    memory_random();
    if (guard >= 20000) stuck("a re-sent gather never finished");
    check_load(first);
    check_load(second);
    stat_loads += 2;
    stat_pairs++;
  endtask

  // A gather with one read waiting on 120 cycles of memory, its status sent, while a younger
  // gather is taken and killed alone three times before it queues a record, then taken a
  // fourth time. A 2-bit generation counted per load taken would bring the fourth copy round
  // to the older load's. Each killed copy has another base, so records or beats taken by the
  // wrong load show in the data of both.
  int front_kills_clean = 0;  // copies killed with no record queued while the older waited
  int front_kills_judged = 0;  // rounds whose last copy was taken before the older was done

  task automatic run_gather_front_kills(load_t first, load_t second);
    int guard = 0;
    int clean = 0;
    first.bank = 0;
    second.bank = 1;
    first.rob = $urandom_range(0, 14);
    second.rob = first.rob + $urandom_range(1, 16);
    memory_fixed(120);
    prepare_registers();
    pair_running = 1'b1;
    oldest_rob = first.rob;
    send(first);
    for (int n = 0; n < 3; n++) begin
      load_t killed = second;
      killed.base = second.base + 64'(256 * (n + 1) + 2 * n);
      send(killed);
      repeat ($urandom_range(0, 5)) @(posedge clk);
      kill <= 1'b1;
      kill_mask <= 32'd1 << second.rob;
      @(posedge clk);
      kill <= 1'b0;
      kill_mask <= 0;
      stat_killed++;
      guard = 0;
      while (guard++ < 20 && u_dut.u_gather.active) @(posedge clk);
      @(posedge clk);
      if (u_dut.u_gather.back_active_reg && !u_dut.u_gather.dead_pending &&
          rob_done[first.rob] == 0)
        clean++;
    end
    send(second);
    if (clean == 3 && rob_done[first.rob] == 0) front_kills_judged++;
    front_kills_clean += clean;
    guard = 0;
    while (guard < 20000 && (rob_done[first.rob] == 0 || rob_done[second.rob] == 0)) begin
      @(posedge clk);
      guard++;
      if (rob_done[first.rob] != 0) oldest_rob = second.rob;
    end
    repeat (RF_LATENCY + 40) @(posedge clk);
    pair_running = 1'b0;
    memory_random();
    if (guard >= 20000) stuck("a gather behind three killed copies never finished");
    check_load(first);
    check_load(second);
    stat_loads += 2;
  endtask

  // BANDWIDTH
  task automatic measure(int eew_log);
    load_t ld;
    longint unsigned beats_before;
    real rate;
    real load_cycles;
    memory_fixed(20);
    rf_ready_percent = 100;
    block_percent = 0;
    ld.kind = 0;
    ld.eew_log = eew_log;
    ld.nreg = 8;
    ld.vl = (128 >> eew_log) * 8;
    ld.vstart = 0;
    ld.masked = 0;
    ld.rob = 3;
    ld.zold = 0;
    ld.zm = 0;
    ld.bank = 0;
    ld.base = PAGES_VA + 4096 * 2 + 1024;
    run_load(ld);
    beats_returned = 0;
    reads_issued   = 0;
    run_load(ld);
    rate = real'(beats_returned) / real'(last_beat_cycle - first_beat_cycle + 1);
    load_cycles = real'(done_cycle - accept_cycle);
    $display(
        "MEASURE load_bw_e%0d%s beats=%0d reads=%0d read_cycles=%0d beats_per_cycle=%.2f load_cycles=%.0f memory_latency=20",
        8 << eew_log, use_axi ? "_axi" : "", beats_returned, reads_issued,
        last_read_cycle - first_read_cycle + 1, rate, load_cycles);
    memory_random();
    rf_ready_percent = 80;
    block_percent = 20;
  endtask

  // Four vle64.v at LMUL 8 sent back to back, each as soon as the unit takes it.
  task automatic measure_stream();
    load_t ld;
    longint unsigned start_cycle;
    int done_before;
    memory_fixed(20);
    rf_ready_percent = 100;
    block_percent = 0;
    ld.kind = 0;
    ld.eew_log = 3;
    ld.nreg = 8;
    ld.vl = 128;
    ld.vstart = 0;
    ld.masked = 0;
    ld.rob = 3;
    ld.zold = 0;
    ld.zm = 0;
    ld.bank = 0;
    ld.base = PAGES_VA + 4096 * 2 + 1024;
    prepare_registers();
    run_load(ld);
    beats_returned = 0;
    start_cycle = cycle;
    done_before = done_total;
    // a done report can follow the next send, so only the per-entry order checks apply
    pair_running = 1'b1;
    for (int n = 0; n < 4; n++) begin
      ld.rob = 3 + n;
      send(ld);
    end
    while (done_total - done_before < 4) @(posedge clk);
    pair_running = 1'b0;
    $display(
        "MEASURE load_stream_e64%s loads=4 beats=%0d cycles=%0d beats_per_cycle=%.2f beat_span=%0d beats_per_cycle_in_span=%.2f to_first_read=%0d to_first_beat=%0d last_beat_to_done=%0d memory_latency=20",
        use_axi ? "_axi" : "", beats_returned, cycle - start_cycle,
        real'(beats_returned) / real'(cycle - start_cycle), last_beat_cycle - first_beat_cycle + 1,
        real'(beats_returned) / real'(last_beat_cycle - first_beat_cycle + 1),
        first_read_cycle - start_cycle, first_beat_cycle - start_cycle, cycle - last_beat_cycle);
    repeat (RF_LATENCY + 2) @(posedge clk);
    memory_random();
    rf_ready_percent = 80;
    block_percent = 20;
  endtask

  // GATHER RATE
  // vluxei64.v at e64 and m8 with random aligned indices into a 256 KiB table inside the
  // 2 MiB page, 40-cycle memory and no backpressure: one gather alone, then a run of eight.
  int gather_fill = -1;

  task automatic measure_gather();
    load_t ld;
    longint unsigned start_cycle;
    int done_before;
    int reads_before;
    memory_fixed(40);
    rf_ready_percent = 100;
    block_percent = 0;
    ld = '{default: 0};
    ld.kind = KIND_UNORDERED;
    ld.eew_log = 3;
    ld.idx_eew_log = 3;
    ld.emul_log = 3;
    ld.nreg = 8;
    ld.nidx = 8;
    ld.vl = 128;
    ld.rob = 3;
    ld.base = MEGA_VA;
    gather_fill = 262144;
    prepare_registers();
    run_load(ld);
    reads_before = reads_issued;
    prepare_registers();
    start_cycle = cycle;
    run_load(ld);
    $display(
        "MEASURE gather_one%s elements=128 reads=%0d cycles=%0d elements_per_cycle=%.2f memory_latency=40",
        use_axi ? "_axi" : "", reads_issued - reads_before, done_cycle - accept_cycle,
        128.0 / real'(done_cycle - accept_cycle));
    prepare_registers();
    fill_indices(ld);
    keep_indices = 1'b1;
    pair_running = 1'b1;
    start_cycle = cycle;
    done_before = done_total;
    for (int n = 0; n < 8; n++) begin
      ld.rob = 3 + n;
      send(ld);
    end
    while (done_total - done_before < 8) @(posedge clk);
    $display(
        "MEASURE gather_run%s gathers=8 elements=1024 cycles=%0d elements_per_cycle=%.2f memory_latency=40",
        use_axi ? "_axi" : "", cycle - start_cycle, 1024.0 / real'(cycle - start_cycle));
    gather_fill = -1;
    keep_indices = 1'b0;
    pair_running = 1'b0;
    repeat (RF_LATENCY + 2) @(posedge clk);
    memory_random();
    rf_ready_percent = 80;
    block_percent = 20;
  endtask

  // Line hull of a gather in the 2 MiB page: its indices stay in the first 16 KiB, and a
  // younger store to a line 1 MiB further into the page must pass it once it is translated.
  task automatic hull_probe();
    load_t ld;
    memory_fixed(150);
    rf_ready_percent = 100;
    block_percent = 0;
    ld = '{default: 0};
    ld.kind = KIND_UNORDERED;
    ld.eew_log = 3;
    ld.idx_eew_log = 3;
    ld.emul_log = 3;
    ld.nreg = 8;
    ld.nidx = 8;
    ld.vl = 128;
    ld.rob = 3;
    ld.base = MEGA_VA;
    gather_fill = 16384;
    probe_line = (MEGA_PA + 64'h10_0000) >> 6;
    probe_free = 0;
    probe_blocked = 0;
    prepare_registers();
    probe_on = 1'b1;
    run_load(ld);
    probe_on = 1'b0;
    gather_fill = -1;
    $display("hull probe: a younger store to another line of the 2 MiB page passed %0d cycles, blocked %0d",
             probe_free, probe_blocked);
    if (probe_free < 50 || probe_blocked != 0) begin
      $error("a gather held a younger store to a line outside its hull");
      errors++;
    end
    repeat (RF_LATENCY + 2) @(posedge clk);
    memory_random();
    rf_ready_percent = 80;
    block_percent = 20;
  endtask

  // MAIN
  initial begin
    load_t ld;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("machine_percent=%d", machine_percent));
    void'($urandom(seed));
    build_memory();
    u_walker.set_satp(SATP);
    u_walker.set_random(2, 20, 10);
    memory_random();
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    if ($test$plusargs("line_resent")) begin
      $display("unit-stride loads sent again after a kill behind a slow one");
      for (int n = 0; n < 4; n++) begin
        load_t first;
        load_t second;
        random_load(first, KIND_UNIT);
        first.eew_log = 0;
        first.nreg = 8;
        first.emul_log = 3;
        first.vl = 1024;
        first.vstart = 0;
        first.masked = 0;
        first.base = PAGES_VA + 4096 * 2 + 64 * n;
        random_load(second, KIND_UNIT);
        second.eew_log = 0;
        second.nreg = 1;
        second.emul_log = 0;
        second.vl = 128;
        second.vstart = 0;
        second.masked = 0;
        second.base = PAGES_VA + 4096 * 4 + 64 * n + 200;
        run_line_resent(first, second);
      end
      if (errors == 0) $display("PASS tb_load seed %0d", seed);
      else begin
        $display("FAIL tb_load seed %0d: %0d errors", seed, errors);
        $fatal(1);
      end
      $finish;
    end

    if ($test$plusargs("gather_front_kills")) begin
      $display("gathers killed on the front alone behind one that waits for its beat");
      for (int n = 0; n < 8; n++) begin
        load_t first;
        load_t second;
        automatic bit machine = n % 2 == 0;
        automatic longint unsigned area = MEGA_VA + 4096 * $urandom_range(0, 3);
        if (machine) area = HIGH_PA + 4096 * $urandom_range(0, 12);
        // six elements from one byte, one single-beat read
        first = '{default: 0};
        first.kind = KIND_STRIDED;
        first.eew_log = 0;
        first.emul_log = -2;
        first.nreg = 1;
        first.vl = 6;
        first.machine = machine;
        first.base = area + $urandom_range(0, 4095);
        first.stride = 0;
        // four elements 32 bytes apart, one single-beat read each
        second = '{default: 0};
        second.kind = KIND_STRIDED;
        second.eew_log = 1;
        second.emul_log = -1;
        second.nreg = 1;
        second.vl = 4;
        second.machine = machine;
        second.base = area + 4096 + 2 * $urandom_range(0, 1023);
        second.stride = 32;
        run_gather_front_kills(first, second);
      end
      $display("copies killed with no record queued: %0d, rounds judged: %0d", front_kills_clean,
               front_kills_judged);
      if (front_kills_judged < 6) begin
        $error("too few rounds with three clean kills ahead of the older gather's beat");
        errors++;
      end
      if (errors == 0) $display("PASS tb_load seed %0d", seed);
      else begin
        $display("FAIL tb_load seed %0d: %0d errors", seed, errors);
        $fatal(1);
      end
      $finish;
    end

    for (int e = 0; e < 4; e++) measure(e);
    measure_stream();
    measure_gather();
    hull_probe();

    $display("vle32 at m8 faulting at element 100");
    ld.kind = 0;
    ld.eew_log = 2;
    ld.nreg = 8;
    ld.vl = 256;
    ld.vstart = 0;
    ld.masked = 0;
    ld.rob = 5;
    ld.zold = 0;
    ld.zm = 0;
    ld.bank = 0;
    ld.base = PAGES_VA + 4096 * 7 - 400;
    run_load(ld);
    if (seen_vstart != 100 || !seen_trap) begin
      $error("vle32 m8: expected a trap at element 100, seen trap %0d vstart %0d", seen_trap,
             seen_vstart);
      errors++;
    end
    ld.vstart = 60;
    ld.masked = 1;
    run_load(ld);

    $display("random unit-stride loads");
    for (int n = 0; n < 150; n++) begin
      random_load(ld, 0);
      run_load(ld);
    end
    $display("whole-register and mask loads");
    for (int n = 0; n < 60; n++) begin
      random_load(ld, 1 + n % 2);
      run_load(ld);
    end
    $display("fault-only-first unit-stride loads");
    ld = '{default: 0};
    ld.kind = KIND_UNIT;
    ld.ff = 1;
    ld.eew_log = 2;
    ld.emul_log = 3;
    ld.nreg = 8;
    ld.vl = 256;
    ld.rob = 6;
    ld.base = PAGES_VA + 4096 * 7;
    run_load(ld);
    if (!seen_trap || seen_vstart != 0) begin
      $error("vle32ff faulting at element 0 must trap");
      errors++;
    end
    ld.base = PAGES_VA + 4096 * 7 - 400;
    run_load(ld);
    if (seen_trap || !rob_vl_valid[ld.rob] || rob_vl[ld.rob] != 100) begin
      $error("vle32ff faulting at element 100 must trim vl to 100");
      errors++;
    end
    for (int n = 0; n < 60; n++) begin
      random_load(ld, KIND_UNIT);
      ld.ff = 1;
      run_load(ld);
    end
    $display("strided loads");
    for (int n = 0; n < 150; n++) begin
      random_general(ld, KIND_STRIDED);
      run_load(ld);
    end
    $display("indexed loads");
    for (int n = 0; n < 150; n++) begin
      random_general(ld, n % 2 ? KIND_ORDERED : KIND_UNORDERED);
      run_load(ld);
    end
    $display("segment loads");
    for (int n = 0; n < 100; n++) begin
      random_general(ld, KIND_SEGMENT);
      run_load(ld);
    end
    $display("kills");
    for (int n = 0; n < 30; n++) begin
      random_load(ld, n % 3);
      run_killed(ld);
      random_load(ld, 0);
      run_load(ld);
    end
    $display("kills of strided, indexed and segment loads");
    for (int n = 0; n < 30; n++) begin
      random_general(ld, KIND_STRIDED + n % 4);
      run_killed(ld);
      random_general(ld, KIND_STRIDED + (n / 4) % 4);
      run_load(ld);
    end
    $display("mixed loads back to back");
    for (int n = 0; n < 40; n++) begin
      load_t second;
      if (n % 2) random_general(ld, KIND_STRIDED + n % 4);
      else random_load(ld, KIND_UNIT);
      random_general(second, KIND_STRIDED + (n / 2) % 4);
      run_pair(ld, second, n % 5 == 3 ? 1 : (n % 5 == 4 ? 2 : 0));
    end
    $display("loads back to back");
    for (int n = 0; n < 90; n++) begin
      load_t second;
      random_load(ld, n % 3);
      random_load(second, (n / 3) % 3);
      run_pair(ld, second, n % 5 == 3 ? 1 : (n % 5 == 4 ? 2 : 0));
    end
    $display("reset in mid-traffic");
    for (int n = 0; n < 16; n++) begin
      if (n % 2) random_general(ld, KIND_STRIDED + n % 4);
      else random_load(ld, 0);
      prepare_registers();
      send(ld);
      repeat ($urandom_range(0, 40)) @(posedge clk);
      rst <= 1'b1;
      repeat (2) @(posedge clk);
      rst <= 1'b0;
      if (n % 4 == 1) random_general(ld, KIND_UNORDERED);
      else random_load(ld, 0);
      prepare_registers();
      fill_indices(ld);
      status_count = 0;
      rdone_count  = 0;
      done_count   = 0;
      current_rob  = ld.rob;
      oldest_rob   = ld.rob;
      rob_status[ld.rob] = 0;
      rob_rdone[ld.rob] = 0;
      rob_done[ld.rob] = 0;
      // the next load is offered in the first cycle after reset
      uop <= make_uop(ld);
      uop_valid <= 1'b1;
      @(posedge clk);
      if (uop_ready) begin
        $error("load accepted in the cycle reset was released");
        errors++;
      end
      do @(posedge clk); while (!uop_ready);
      uop_valid <= 1'b0;
      begin
        bit finished;
        wait_done(ld, finished);
        if (finished) check_load(ld);
      end
    end

    $display("strided loads sent again after a kill behind a slow one");
    for (int n = 0; n < 8; n++) begin
      load_t second;
      for (int k = 0; k < 2; k++) begin
        random_general(ld, KIND_STRIDED);
        ld.nf = 1;
        ld.eew_log = 0;
        ld.emul_log = -3;
        ld.nreg = 1;
        ld.vl = $urandom_range(4, 16);
        ld.vstart = 0;
        ld.base = MEGA_VA + ($urandom_range(0, 4095) & ~((64'd1 << ld.eew_log) - 1));
        ld.stride = longint'($urandom_range(1, 40)) << ld.eew_log;
        if (k == 0) second = ld;
      end
      run_resent(ld, second);
    end

    u_walker.report();
    $display(
        "loads: %0d checked, %0d trapped, %0d killed, %0d bytes from memory, %0d store queries blocked, %0d pairs",
        stat_loads, stat_traps, stat_killed, stat_bytes, stchk_blocked, stat_pairs);
    $display("two loads in flight for %0d cycles, %0d kills of the younger alone", stat_overlap,
             stat_front_kills);
    $display("store queries blocked on a translated line not yet read: %0d", stchk_held_blocked);
    $display("two gathers in flight for %0d cycles, %0d kills of the younger alone, %0d vl trims",
             stat_gather_overlap, stat_gather_front_kills, stat_trims);
    $display("gathers sent again held by records of their killed send for %0d cycles",
             stat_resent_behind_dead);
    if (stat_overlap < 500 || stat_front_kills == 0 || stat_gather_overlap < 500 ||
        stat_gather_front_kills == 0 || stat_resent_behind_dead == 0) begin
      $error("too little overlap of two loads to judge");
      errors++;
    end
    if (machine_percent > 0) begin
      $display("M-mode loads %0d, with an access fault at 2^PA_W %0d", stat_machine,
               stat_machine_faults);
      if (stat_machine < 50 || stat_machine_faults < 5) begin
        $error("too few M-mode loads to judge");
        errors++;
      end
    end
    if (errors == 0) $display("PASS tb_load seed %0d", seed);
    else begin
      $display("FAIL tb_load seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL tb_load: timeout");
    $fatal(1);
  end

endmodule
