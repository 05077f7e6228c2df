module tb_top;

  localparam int PA_W = 48;
  localparam int TAG_W = 8;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1.25 clk = ~clk;

  // CORE PORT
  wire                         s_insn_valid;
  wire                         s_insn_ready;
  wire             [     31:0] s_insn_bits;
  wire             [TAG_W-1:0] s_insn_tag;
  wire             [     63:0] s_insn_rs1;
  wire             [     63:0] s_insn_rs2;
  wire             [     63:0] s_insn_frs1;
  wire             [      2:0] s_insn_frm;
  wire             [      1:0] s_insn_vxrm;
  wire             [     10:0] s_insn_vstart;
  wire             [      1:0] s_insn_priv;
  wire                         s_insn_sum;
  wire                         s_insn_mxr;

  wire                         m_status_valid;
  wire                         m_status_ready;
  wire             [TAG_W-1:0] m_status_tag;
  wire                         m_status_trap;
  wire             [      4:0] m_status_cause;
  wire             [     63:0] m_status_tval;
  wire             [     10:0] m_status_vstart;
  wire                         m_status_vl_valid;
  wire             [     10:0] m_status_vl;

  wire                         m_result_valid;
  wire             [TAG_W-1:0] m_result_tag;
  wire                         m_result_fp;
  wire             [     63:0] m_result_data;
  wire                         m_result_vcfg;
  wire             [     10:0] m_result_vl;
  wire             [     63:0] m_result_vtype;

  wire                         s_retire_valid;
  wire                         s_kill;

  wire                         m_done_valid;
  wire             [TAG_W-1:0] m_done_tag;
  wire             [      4:0] m_done_fflags;
  wire                         m_done_vxsat;

  wire                         idle;

  wire                         s_flush_valid;
  wire                         s_flush_ready;

  // WALKER PORT
  wire                         m_ptw_valid;
  wire                         m_ptw_ready;
  wire             [      1:0] m_ptw_id;
  wire             [     26:0] m_ptw_vpn;
  wire                         m_ptw_store;
  wire             [      1:0] m_ptw_priv;
  wire                         m_ptw_sum;
  wire                         m_ptw_mxr;
  wire                         s_ptw_valid;
  wire             [      1:0] s_ptw_id;
  wire             [PA_W-13:0] s_ptw_ppn;
  wire                         s_ptw_mega;
  wire             [      5:0] s_ptw_perm;
  wire             [      1:0] s_ptw_fault;

  // AXI4
  wire                         m_axi_arvalid;
  wire                         m_axi_arready;
  wire             [      5:0] m_axi_arid;
  wire             [ PA_W-1:0] m_axi_araddr;
  wire             [      7:0] m_axi_arlen;
  wire             [      2:0] m_axi_arsize;
  wire             [      1:0] m_axi_arburst;
  wire                         m_axi_arlock;
  wire             [      3:0] m_axi_arcache;
  wire             [      2:0] m_axi_arprot;
  wire             [      3:0] m_axi_arqos;
  wire                         m_axi_rvalid;
  wire                         m_axi_rready;
  wire             [      5:0] m_axi_rid;
  wire             [    255:0] m_axi_rdata;
  wire             [      1:0] m_axi_rresp;
  wire                         m_axi_rlast;
  wire                         m_axi_awvalid;
  wire                         m_axi_awready;
  wire             [      3:0] m_axi_awid;
  wire             [ PA_W-1:0] m_axi_awaddr;
  wire             [      7:0] m_axi_awlen;
  wire             [      2:0] m_axi_awsize;
  wire             [      1:0] m_axi_awburst;
  wire                         m_axi_awlock;
  wire             [      3:0] m_axi_awcache;
  wire             [      2:0] m_axi_awprot;
  wire             [      3:0] m_axi_awqos;
  wire                         m_axi_wvalid;
  wire                         m_axi_wready;
  wire             [    255:0] m_axi_wdata;
  wire             [     31:0] m_axi_wstrb;
  wire                         m_axi_wlast;
  wire                         m_axi_bvalid;
  wire                         m_axi_bready;
  wire             [      3:0] m_axi_bid;
  wire             [      1:0] m_axi_bresp;

`ifdef BV_HAS_M_ERROR
  // BUS ERROR PORT
  wire                         m_error_valid;
  wire                         m_error_write;
  wire             [ PA_W-1:0] m_error_addr;
  wire             [      7:0] m_error_count;
  wire                         s_error_clear;
`endif

  // TESTBENCH STATE
  wire             [     63:0] satp;
  wire             [   1023:0] insn_mask;
  wire             [   8191:0] insn_index;
  wire                         finished;
  int                          core_errors;
  longint                      cycle;
  string                       program_path;
  string                       measure_prefix;
  longint unsigned             delay_addr;
  int                          delay_cycles = 0;
  int                          reset_at = 0;
  int                          reads_open;  // AXI reads and writes outstanding
  int                          writes_open;
  int                          reset_cycles = 4;
  longint                      max_cycles = 400000;
  bit                          rst_last = 1'b1;

  // UNIT
  bv_vpu #(
      .PA_W (PA_W),
      .TAG_W(TAG_W)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .s_insn_valid     (s_insn_valid),
      .s_insn_ready     (s_insn_ready),
      .s_insn_bits      (s_insn_bits),
      .s_insn_tag       (s_insn_tag),
      .s_insn_rs1       (s_insn_rs1),
      .s_insn_rs2       (s_insn_rs2),
      .s_insn_frs1      (s_insn_frs1),
      .s_insn_frm       (s_insn_frm),
      .s_insn_vxrm      (s_insn_vxrm),
      .s_insn_vstart    (s_insn_vstart),
      .s_insn_priv      (s_insn_priv),
      .s_insn_sum       (s_insn_sum),
      .s_insn_mxr       (s_insn_mxr),
      .m_status_valid   (m_status_valid),
      .m_status_ready   (m_status_ready),
      .m_status_tag     (m_status_tag),
      .m_status_trap    (m_status_trap),
      .m_status_cause   (m_status_cause),
      .m_status_tval    (m_status_tval),
      .m_status_vstart  (m_status_vstart),
      .m_status_vl_valid(m_status_vl_valid),
      .m_status_vl      (m_status_vl),
      .m_result_valid   (m_result_valid),
      .m_result_tag     (m_result_tag),
      .m_result_fp      (m_result_fp),
      .m_result_data    (m_result_data),
      .m_result_vcfg    (m_result_vcfg),
      .m_result_vl      (m_result_vl),
      .m_result_vtype   (m_result_vtype),
      .s_retire_valid   (s_retire_valid),
      .s_kill           (s_kill),
      .m_done_valid     (m_done_valid),
      .m_done_tag       (m_done_tag),
      .m_done_fflags    (m_done_fflags),
      .m_done_vxsat     (m_done_vxsat),
      .idle             (idle),
`ifdef BV_HAS_M_ERROR
      .m_error_valid    (m_error_valid),
      .m_error_write    (m_error_write),
      .m_error_addr     (m_error_addr),
      .m_error_count    (m_error_count),
      .s_error_clear    (s_error_clear),
`endif
      .m_ptw_valid      (m_ptw_valid),
      .m_ptw_ready      (m_ptw_ready),
      .m_ptw_id         (m_ptw_id),
      .m_ptw_vpn        (m_ptw_vpn),
      .m_ptw_store      (m_ptw_store),
      .m_ptw_priv       (m_ptw_priv),
      .m_ptw_sum        (m_ptw_sum),
      .m_ptw_mxr        (m_ptw_mxr),
      .s_ptw_valid      (s_ptw_valid),
      .s_ptw_id         (s_ptw_id),
      .s_ptw_ppn        (s_ptw_ppn),
      .s_ptw_mega       (s_ptw_mega),
      .s_ptw_perm       (s_ptw_perm),
      .s_ptw_fault      (s_ptw_fault),
      .s_flush_valid    (s_flush_valid),
      .s_flush_ready    (s_flush_ready),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp)
  );

  // CORE
  bv_core_model #(
      .TAG_W(TAG_W)
  ) core (
      .clk              (clk),
      .rst              (rst),
      .m_insn_valid     (s_insn_valid),
      .m_insn_ready     (s_insn_ready),
      .m_insn_bits      (s_insn_bits),
      .m_insn_tag       (s_insn_tag),
      .m_insn_rs1       (s_insn_rs1),
      .m_insn_rs2       (s_insn_rs2),
      .m_insn_frs1      (s_insn_frs1),
      .m_insn_frm       (s_insn_frm),
      .m_insn_vxrm      (s_insn_vxrm),
      .m_insn_vstart    (s_insn_vstart),
      .m_insn_priv      (s_insn_priv),
      .m_insn_sum       (s_insn_sum),
      .m_insn_mxr       (s_insn_mxr),
      .s_status_valid   (m_status_valid),
      .s_status_ready   (m_status_ready),
      .s_status_tag     (m_status_tag),
      .s_status_trap    (m_status_trap),
      .s_status_cause   (m_status_cause),
      .s_status_tval    (m_status_tval),
      .s_status_vstart  (m_status_vstart),
      .s_status_vl_valid(m_status_vl_valid),
      .s_status_vl      (m_status_vl),
      .s_result_valid   (m_result_valid),
      .s_result_tag     (m_result_tag),
      .s_result_fp      (m_result_fp),
      .s_result_data    (m_result_data),
      .s_result_vcfg    (m_result_vcfg),
      .s_result_vl      (m_result_vl),
      .s_result_vtype   (m_result_vtype),
      .m_retire_valid   (s_retire_valid),
      .m_kill           (s_kill),
      .s_done_valid     (m_done_valid),
      .s_done_tag       (m_done_tag),
      .s_done_fflags    (m_done_fflags),
      .s_done_vxsat     (m_done_vxsat),
      .idle             (idle),
      .m_flush_valid    (s_flush_valid),
      .m_flush_ready    (s_flush_ready),
      .satp             (satp),
      .insn_mask        (insn_mask),
      .insn_index       (insn_index),
      .finished         (finished),
      .errors           (core_errors),
      .cycle            (cycle)
  );

  // MEMORY AND WALKER
  bv_l2_model #(
      .PA_W(PA_W)
  ) l2 (
      .clk          (clk),
      .rst          (rst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arlock (m_axi_arlock),
      .s_axi_arcache(m_axi_arcache),
      .s_axi_arprot (m_axi_arprot),
      .s_axi_arqos  (m_axi_arqos),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awlock (m_axi_awlock),
      .s_axi_awcache(m_axi_awcache),
      .s_axi_awprot (m_axi_awprot),
      .s_axi_awqos  (m_axi_awqos),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp)
  );

  bv_walker_model #(
      .PA_W(PA_W)
  ) walker (
      .clk         (clk),
      .rst         (rst),
      .s_req_valid (m_ptw_valid),
      .s_req_ready (m_ptw_ready),
      .s_req_id    (m_ptw_id),
      .s_req_vpn   (m_ptw_vpn),
      .s_req_store (m_ptw_store),
      .s_req_priv  (m_ptw_priv),
      .s_req_sum   (m_ptw_sum),
      .s_req_mxr   (m_ptw_mxr),
      .m_resp_valid(s_ptw_valid),
      .m_resp_id   (s_ptw_id),
      .m_resp_ppn  (s_ptw_ppn),
      .m_resp_mega (s_ptw_mega),
      .m_resp_perm (s_ptw_perm),
      .m_resp_fault(s_ptw_fault)
  );

  bv_axi_chk #(.PA_W(PA_W)) axi_chk (.*);

`ifdef BV_HAS_M_ERROR
  bv_error_chk #(
      .PA_W(PA_W)
  ) error_chk (
      .clk          (clk),
      .rst          (rst),
      .m_error_valid(m_error_valid),
      .m_error_write(m_error_write),
      .m_error_addr (m_error_addr),
      .m_error_count(m_error_count),
      .s_error_clear(s_error_clear)
  );
`endif

  bv_tlm #(
      .PA_W (PA_W),
      .TAG_W(TAG_W)
  ) tlm (
      .*
  );

  bv_probe probe ();

  bv_measure measure (
      .clk        (clk),
      .rst        (rst),
      .cycle      (cycle),
      .read_issued(m_axi_arvalid && m_axi_arready),
      .beat_taken (m_axi_rvalid && m_axi_rready)
  );

  bv_timing timing (
      .clk  (clk),
      .rst  (rst),
      .cycle(cycle)
  );

  bv_perm_rate perm_rate (
      .clk  (clk),
      .rst  (rst),
      .cycle(cycle)
  );

  bv_issue_latency issue_latency (
      .clk         (clk),
      .rst         (rst),
      .cycle       (cycle),
      .result_valid(m_result_valid)
  );

  bv_slide_rate slide_rate (
      .clk  (clk),
      .rst  (rst),
      .cycle(cycle)
  );

  bv_chain_banks chain_banks ();

  bv_store_rate store_rate (
      .clk  (clk),
      .rst  (rst),
      .cycle(cycle)
  );

  bv_scalar_traffic scalar_traffic (
      .clk  (clk),
      .rst  (rst),
      .cycle(cycle)
  );

  bv_insn_rate insn_rate (
      .clk  (clk),
      .rst  (rst),
      .cycle(cycle)
  );

  bv_kill_sweep kill_sweep (
      .clk  (clk),
      .rst  (rst),
      .cycle(cycle)
  );

  bv_mem_status mem_status (
      .clk  (clk),
      .rst  (rst),
      .cycle(cycle)
  );

  always @(satp) walker.set_satp(satp);

  // The reference model takes v0 while the instruction is still on offer
  always @(s_insn_valid, s_insn_tag, insn_mask)
    if (s_insn_valid)
      tlm.set_mask(32'(s_insn_tag), insn_mask);

  // and the byte offsets of an indexed access, zero-extended from the index EEW
  always @(s_insn_valid, s_insn_tag, s_insn_bits, insn_index)
    if (s_insn_valid && (s_insn_bits[6:0] == 7'h07 || s_insn_bits[6:0] == 7'h27) &&
        s_insn_bits[26]) begin
      int              bytes;
      longint unsigned offsets[];
      bytes   = s_insn_bits[14:12] == 3'b000 ? 1 : 1 << s_insn_bits[13:12];
      offsets = new[8192 / (8 * bytes)];
      foreach (offsets[i]) begin
        // static in this block, so it is cleared here and not in its declaration
        bit [63:0] word;
        word = '0;
        for (int b = 0; b < bytes; b++) word[b*8+:8] = insn_index[(i*bytes+b)*8+:8];
        offsets[i] = word;
      end
      tlm.set_indices(32'(s_insn_tag), offsets);
    end

  // RESET
  // Every reset reloads the program image, because stores that the unit or
  // the core performed before it must not leak into the rerun from the start.
  task automatic load_image();
    bv_mem_pkg::mem_clear();
    if (bv_mem_pkg::mem_load_hex({program_path, ".init.hex"}) < 0)
      $error("tb: cannot read %s.init.hex", program_path);
    if (delay_cycles > 0) l2.delay_line(delay_addr, delay_cycles);
  endtask

  initial begin
    void'($value$plusargs("program=%s", program_path));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("l2_delay_addr=%h", delay_addr));
    void'($value$plusargs("l2_delay_cycles=%d", delay_cycles));
    load_image();

    repeat (8) @(posedge clk);
    rst <= 1'b0;

    // reset again in mid-traffic
    if (reset_at > 0) begin
      repeat (reset_at) @(posedge clk);
      if ($test$plusargs("reset_on_write"))
        for (int wait_cycles = 0; wait_cycles < 2000 && writes_open == 0; wait_cycles++)
        @(posedge clk);
      $display("tb: reset at cycle %0d with %0d instructions unretired", cycle,
               core.unretired.size());
      rst <= 1'b1;
      repeat (reset_cycles) @(posedge clk);
      load_image();
      rst <= 1'b0;
    end
  end

  // first instruction offered in the first cycle after reset
  always @(posedge clk) begin
    rst_last <= rst;
    if (rst_last && !rst && !s_insn_valid && core.records.size() > 0 &&
        core.first_offer_due())
      $error("tb: no instruction offered in the first cycle after reset");
    if (rst_last && !rst && s_insn_valid) count("first_cycle_offer");
    if (rst && !rst_last && !idle) count("reset_busy");
  end

  // REGISTER WRITE CHECK
  // At each retirement the new committed map names the physical registers
  // the instruction wrote. Each is compared with Spike's value once the
  // instruction is done. A register that a younger retirement has already
  // replaced may be freed and reused, even for the same architectural
  // register, before the done report arrives, so it passes if it held
  // Spike's value at any sample since the retirement.
  typedef struct {
    int          insn;
    int          retire_index;
    int          areg;
    int          preg;
    bit [1023:0] expected;
    bit          matched;
    bit          replaced;
  } write_check_t;

  write_check_t    write_checks                                                  [$];
  bit              [1023:0] spike_vreg                                           [32];
  bit                       spike_known                                          [32];
  int                       committed_map                                        [32];
  int                       retires_taken;
  int                       dones_taken;
  int                       registers_checked;
  int                       registers_replaced;  // checked against their samples
  int                       write_errors;

  function automatic void write_error(write_check_t check, bit [1023:0] seen, string when);
    int word = 0;
    write_errors++;
    if (write_errors > 20) return;
    while (word < 15 && seen[64*word+:64] == check.expected[64*word+:64]) word++;
    $error("tb: cycle %0d: v%0d (p%0d) of %s %s: word %0d is %h, Spike has %h", cycle, check.areg,
           check.preg, core.describe(check.insn), when, word, seen[64*word+:64],
           check.expected[64*word+:64]);
  endfunction

  task automatic take_retirement(int insn, bit trapped, longint sent_cycle);
    int    mapping[32];
    bit    check_areg[32];
    int    first;

    for (int areg = 0; areg < 32; areg++) begin
      mapping[areg]    = probe.committed_preg(areg);
      check_areg[areg] = mapping[areg] != committed_map[areg];
    end
    measure.note_retirement(insn, sent_cycle, mapping, check_areg);
    foreach (write_checks[index])
    if (check_areg[write_checks[index].areg]) write_checks[index].replaced = 1'b1;

    // a trap leaves Spike's partial writes unlogged
    if (trapped) begin
      for (int areg = 0; areg < 32; areg++) if (check_areg[areg]) spike_known[areg] = 1'b0;
    end else begin
      first = core.insns[insn].write_first;
      for (int write = first; write < first + core.insns[insn].write_count; write++) begin
        spike_vreg[core.vreg_writes[write].vreg]  = core.vreg_writes[write].value;
        spike_known[core.vreg_writes[write].vreg] = 1'b1;
        check_areg[core.vreg_writes[write].vreg]  = 1'b1;
      end
      for (int areg = 0; areg < 32; areg++)
      if (check_areg[areg] && spike_known[areg] && probe.CONNECTED)
        write_checks.push_back('{
                               insn: insn,
                               retire_index: retires_taken,
                               areg: areg,
                               preg: mapping[areg],
                               expected: spike_vreg[areg],
                               matched: 1'b0,
                               replaced: 1'b0
                               });
    end
    committed_map = mapping;
    retires_taken++;
  endtask

  task automatic take_done_checks();
    bit [1023:0] seen;
    while (write_checks.size() > 0 && write_checks[0].retire_index == dones_taken) begin
      write_check_t check = write_checks.pop_front();
      seen = probe.physical_register(check.preg);
      registers_checked++;
      if (!check.replaced) begin
        if (seen !== check.expected) write_error(check, seen, "after its done report");
      end else begin
        registers_replaced++;
        if (!check.matched) write_error(check, seen, "never matched before it was replaced");
      end
    end
    measure.note_done(dones_taken);
    dones_taken++;
  endtask

  always @(negedge clk) begin
    if (rst) begin
      write_checks.delete();
      retires_taken = 0;
      dones_taken   = 0;
      for (int areg = 0; areg < 32; areg++) begin
        spike_vreg[areg]    = '0;
        spike_known[areg]   = 1'b1;
        committed_map[areg] = probe.committed_preg(areg);
      end
    end else begin
      if (core.retire_events.size() > 1)
        $error("tb: cycle %0d: %0d retirements in one cycle", cycle, core.retire_events.size());
      while (core.retire_events.size() > 0) begin
        take_retirement(core.retire_events[0].insn, core.retire_events[0].trapped,
                        core.retire_events[0].sent_cycle);
        void'(core.retire_events.pop_front());
      end
      foreach (write_checks[index])
      if (!write_checks[index].matched &&
          probe.physical_register(write_checks[index].preg) === write_checks[index].expected)
        write_checks[index].matched = 1'b1;
      while (dones_taken < core.done_events) take_done_checks();
    end
  end

  // FINISH
  function automatic int check_registers();
    bit [1023:0] seen;
    int          mismatches = 0;
    if (!probe.CONNECTED && probe.NETLIST) begin
      $display("tb: netlist run, registers are not visible and go unchecked");
      return 0;
    end
    if (!probe.CONNECTED) begin
      $error("tb: register probe is not connected to the unit, final registers unchecked");
      return 1;
    end
    for (int index = 0; index < 32; index++) begin
      seen = probe.arch_register(index);
      if (seen !== core.final_vreg[index]) begin
        $error("tb: v%0d is %h, Spike has %h", index, seen, core.final_vreg[index]);
        mismatches++;
      end
    end
    if (mismatches == 0) $display("tb: 32 vector registers match Spike");
    return mismatches;
  endfunction

  // MISSED MEASURES
  // A measure over its limit is reported here and not raised as an error, so
  // that the runner can tell a known shortfall from any other failure.
  int measures_missed = 0;

  function automatic void missed(string name, string seen, string limit);
    $display("MISSED %s %s %s", name, seen, limit);
    measures_missed++;
  endfunction

  task automatic finish_test();
    int register_mismatches;
    int memory_mismatches;
    int events_missing;
    int measure_errors;
    int timing_errors;
    int walk_errors;
    int error_port_errors;
    repeat (4) @(posedge clk);
    if (write_checks.size() > 0)
      $error("tb: %0d register writes of retired instructions were never checked",
             write_checks.size());
    register_mismatches = check_registers();
    memory_mismatches   = core.check_memory();
    events_missing      = check_events();
    if (memory_mismatches == 0) $display("tb: memory image matches Spike");
    if (write_errors > 0)
      $error("tb: %0d of %0d register writes differ from Spike", write_errors, registers_checked);
    else
      $display("tb: %0d register writes match Spike, %0d of them replaced before the check",
               registers_checked, registers_replaced);
    core.report();
    l2.report();
    walker.report();
    tlm.report();
    if ($value$plusargs("measure=%s", measure_prefix)) core.report_measures(measure_prefix);
    core.report_old_dest();
    core.report_read_back();
    measure_errors = measure.report() + issue_latency.report() + perm_rate.report() +
                     slide_rate.report() + chain_banks.report() + store_rate.report() +
                     scalar_traffic.report() + insn_rate.report() + kill_sweep.report() +
                     mem_status.report();
    timing_errors = timing.report();
    walk_errors = check_walks();
    error_port_errors = check_error_port();

    // FINAL LINE
    if (core.errors == 0 && tlm.violations == 0 && register_mismatches == 0 &&
        memory_mismatches == 0 && events_missing == 0 && write_errors == 0 &&
        measure_errors == 0 && timing_errors == 0 && walk_errors == 0 &&
        error_port_errors == 0 && write_checks.size() == 0 && measures_missed == 0)
      $display("PASS %s", program_path);
    else
      $display(
          "FAIL %s: %0d core errors, %0d reference model violations, %0d register mismatches, %0d memory mismatches, %0d register write errors, %0d unchecked writes, %0d missing events, %0d measure errors, %0d timing errors, %0d walk errors, %0d error port errors, %0d missed measures",
          program_path,
          core.errors,
          tlm.violations,
          register_mismatches,
          memory_mismatches,
          write_errors,
          write_checks.size(),
          events_missing,
          measure_errors,
          timing_errors,
          walk_errors,
          error_port_errors,
          measures_missed
      );
    $finish;
  endtask

  initial begin
    wait (!rst);
    if (reset_at > 0) begin
      wait (rst);
      wait (!rst);
    end
    wait (finished);
    finish_test();
  end

  // RESET QUIET
  bit rst_before = 1'b0;  // rst as sampled at the previous edge

  // The first reset edge itself still shows the state from before it.
  always @(posedge clk) begin
    rst_before <= rst;
    if (rst_before && (s_insn_ready || s_flush_ready || m_status_valid || m_result_valid ||
                       m_done_valid || m_ptw_valid))
      $error("tb: a port is active during reset or in the first cycle after it");
  end

  // EVENTS
  // Counted at the ports, so a directed test can show that its case happened.
  int        events                                                     [string];
  bit [ 3:0] walk_busy;
  bit [ 3:0] walk_orphaned;  // its requester was killed during the walk
  bit [26:0] walk_vpn                                                   [4];
  bit        verbose = $test$plusargs("core_verbose");

  function automatic bit memory_insn(bit [31:0] bits);
    return (bits[6:0] == 7'h07 || bits[6:0] == 7'h27) &&
        (bits[14:12] == 3'd0 || bits[14:12] >= 3'd5);
  endfunction

  function automatic void count(string name);
    if (events.exists(name)) events[name]++;
    else events[name] = 1;
  endfunction

  always @(posedge clk) begin
    if (rst && !rst_last && (reads_open != 0 || writes_open != 0)) count("reset_traffic");
    if (rst) begin
      walk_busy     = 0;
      walk_orphaned = 0;
      reads_open    = 0;
      writes_open   = 0;
    end else begin
      if (s_insn_valid && s_insn_ready && !s_kill && memory_insn(s_insn_bits))
        for (int id = 0; id < 4; id++)
        if (walk_busy[id] && walk_orphaned[id] && walk_vpn[id] == s_insn_rs1[38:12])
          count("walk_rejoin");
      if (verbose) begin
        if (m_ptw_valid && m_ptw_ready)
          $display("tb: cycle %0d walk %0d for VPN %h", cycle, m_ptw_id, m_ptw_vpn);
        if (s_ptw_valid) $display("tb: cycle %0d walk %0d answered", cycle, s_ptw_id);
        if (m_axi_arvalid && m_axi_arready)
          $display(
              "tb: cycle %0d AR ID %0d at %h, %0d beats",
              cycle,
              m_axi_arid,
              m_axi_araddr,
              m_axi_arlen + 1
          );
        if (m_axi_rvalid && m_axi_rready)
          $display("tb: cycle %0d R ID %0d last %0d", cycle, m_axi_rid, m_axi_rlast);
        if (m_axi_awvalid && m_axi_awready)
          $display("tb: cycle %0d AW ID %0d at %h", cycle, m_axi_awid, m_axi_awaddr);
        if (m_axi_bvalid && m_axi_bready) $display("tb: cycle %0d B ID %0d", cycle, m_axi_bid);
        if (m_axi_rvalid && s_kill && tlm.reads[m_axi_rid] != null &&
            tlm.reads[m_axi_rid].insn != null)
          $display(
              "tb: cycle %0d R beat ID %0d of insn %0d offered in the kill cycle, ready %0d",
              cycle,
              m_axi_rid,
              tlm.reads[m_axi_rid].insn.seq,
              m_axi_rready
          );
      end
      if (m_axi_rvalid && s_kill) count("kill_cycle_rvalid");
      if (s_flush_valid && walk_busy != 0) count("flush_walk");

      // a walk answered in the flush cycle counts as answered
      if (s_flush_valid && s_flush_ready &&
          (walk_busy & ~(s_ptw_valid ? 4'b0001 << s_ptw_id : 4'b0000)) != 0)
        $error("tb: flush accepted with a walk in flight");
      if (s_ptw_valid) begin
        walk_busy[s_ptw_id] = 1'b0;
        walk_orphaned[s_ptw_id] = 1'b0;
      end
      if (m_ptw_valid && m_ptw_ready) begin
        walk_busy[m_ptw_id] = 1'b1;
        walk_vpn[m_ptw_id]  = m_ptw_vpn;
      end
      if (s_kill && walk_busy != 0) begin
        count("kill_walk");
        walk_orphaned = walk_busy;
      end
      if (m_axi_arvalid && m_axi_arready) reads_open++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) reads_open--;
      if (m_axi_awvalid && m_axi_awready) writes_open++;
      if (m_axi_bvalid && m_axi_bready) writes_open--;
    end
  end

  // Every event named in +expect=A,B must have happened at least once.
  function automatic int check_events();
    string list;
    string name;
    int    start;
    int    missing = 0;
    events["kill_beat"]        = tlm.stat_kill_cycle_beats;
    events["late_beat"]        = tlm.stat_ghost_beats;
    events["w_first"]          = tlm.stat_w_first;
    events["scalar_then_load"] = core.scalar_then_load;
    events["load_waits_store"] = core.load_after_store;
    events["batch_kill"]       = core.batch_kills;
    events["store_before_drain"] = core.stores_before_drain;
    events["beat_two_ids"]     = tlm.stat_beat_two_ids;
    events["store_passes_load"] = tlm.stat_passed_loads;
    events["four_walks"]       = walker.stat_max_in_flight >= 4;
    events["held_writes"]      = l2.stat_held_writes;
    foreach (events[key]) $display("tb: event %s %0d", key, events[key]);
    if (!$value$plusargs("expect=%s", list)) return 0;
    list  = {list, ","};
    start = 0;
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] != ",") continue;
      name  = list.substr(start, i - 1);
      start = i + 1;
      if (name != "" && (!events.exists(name) || events[name] == 0)) begin
        $error("tb: expected event %s never happened", name);
        missing++;
      end
    end
    return missing;
  endfunction


  // KILL DURING A SCATTER
  // +kill_after_walks=N kills once N store walks have been answered since the
  // first indexed store was accepted. The killed copy must write nothing, so
  // no AW may go out from that acceptance until the next retirement after
  // the kill, which is the re-sent copy's. Every walk in flight at the kill
  // must still be answered.
  int         kill_after_walks = 0;
  bit         scatter_armed;
  bit         scatter_killed;
  bit         scatter_closed;
  bit  [ 3:0] walk_open;
  bit  [ 3:0] walk_store;
  bit  [ 3:0] walk_at_kill;  // walks in flight at the kill, cleared as answered
  int         store_answers;
  int         walks_at_kill;
  int         scatter_writes;
  longint     scatter_accepted;
  longint     scatter_kill_cycle;

  initial void'($value$plusargs("kill_after_walks=%d", kill_after_walks));

  function automatic bit indexed_store(bit [31:0] bits);
    return bits[6:0] == 7'h27 && bits[26] && (bits[14:12] == 3'd0 || bits[14:12] >= 3'd5);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      walk_open  = 0;
      walk_store = 0;
      if (scatter_killed && walk_at_kill != 0) $error("tb: reset with walks of the kill unanswered");
      scatter_armed  = 1'b0;
      scatter_killed = 1'b0;
      scatter_closed = 1'b0;
      walk_at_kill   = 0;
      store_answers  = 0;
      scatter_writes = 0;
    end else begin
      if (s_flush_valid && s_flush_ready && core.store_not_done()) count("flush_before_drain");

      if (kill_after_walks > 0 && scatter_armed && !scatter_closed) begin
        if (m_axi_awvalid && m_axi_awready) begin
          scatter_writes++;
          $error("tb: cycle %0d: AW at %h while the scatter accepted at cycle %0d is %s", cycle,
                 m_axi_awaddr, scatter_accepted,
                 scatter_killed ? "killed and its copy unretired" : "unretired");
        end
        if (scatter_killed && s_retire_valid) scatter_closed = 1'b1;
      end

      // walks
      if (s_ptw_valid) begin
        if (scatter_armed && !scatter_killed && walk_store[s_ptw_id]) store_answers++;
        walk_open[s_ptw_id]    = 1'b0;
        walk_store[s_ptw_id]   = 1'b0;
        walk_at_kill[s_ptw_id] = 1'b0;
      end
      if (m_ptw_valid && m_ptw_ready) begin
        walk_open[m_ptw_id]  = 1'b1;
        walk_store[m_ptw_id] = m_ptw_store;
      end

      if (kill_after_walks > 0) begin
        if (!scatter_armed && s_insn_valid && s_insn_ready && !s_kill &&
            indexed_store(s_insn_bits)) begin
          scatter_armed    = 1'b1;
          scatter_accepted = cycle;
        end
        if (scatter_armed && !scatter_killed && s_kill) begin
          scatter_killed     = 1'b1;
          scatter_kill_cycle = cycle;
          walk_at_kill       = walk_open;
          walks_at_kill      = $countones(walk_open);
        end
        if (scatter_armed && !scatter_killed && store_answers >= kill_after_walks)
          core.request_kill();
      end
    end
  end

  function automatic int check_walks();
    int failures = 0;
    if (walker.outstanding() != 0 || walk_open != 0) begin
      $error("tb: %0d walks still outstanding at the end", walker.outstanding());
      failures++;
    end
    if (kill_after_walks == 0) return failures;
    if (!scatter_killed) begin
      $error("tb: the scatter was never killed (%0d store walks answered)", store_answers);
      return failures + 1;
    end
    if (walk_at_kill != 0) begin
      $error("tb: walks %b in flight at the kill were never answered", walk_at_kill);
      failures++;
    end
    if (!scatter_closed) begin
      $error("tb: the re-sent scatter never retired");
      failures++;
    end
    failures += scatter_writes;
    $display("tb: scatter accepted at cycle %0d, killed at %0d after %0d store walks with %0d in flight, %0d writes before its copy retired",
             scatter_accepted, scatter_kill_cycle, store_answers, walks_at_kill, scatter_writes);
    return failures;
  endfunction

  // Error responses can only be checked on the bus error port.
  function automatic int check_error_port();
`ifdef BV_HAS_M_ERROR
    return error_chk.report();
`else
    if (l2.stat_injected_reads + l2.stat_injected_writes == 0) return 0;
    $error("tb: the L2 gave error responses, and the unit has no bus error port to check");
    return 1;
`endif
  endfunction

  always @(posedge clk)
    if (cycle > max_cycles) begin
      $error("tb: cycle limit %0d reached", max_cycles);
      core.report();
      $display("FAIL %s: cycle limit", program_path);
      $finish;
    end

endmodule
