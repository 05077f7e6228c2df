// Random store test: store unit, memory port and L2 model against a byte-level reference.
module tb_store;

  import bv_mem_pkg::*;

  localparam int PA_W = 48;
  localparam longint unsigned PHYS_BASE = 64'h8000_0000;
  localparam longint unsigned VIRT_BASE = 64'h4000_0000;
  localparam int PAGES = 64;
  // Last page below 2^38, whose successor is outside the Sv39 range. It shares page 63's
  // frame and kind.
  localparam longint unsigned TOP_VA = 64'h3f_ffff_f000;
  // M-mode stores address the first FRAMES frames above PHYS_BASE and the last frame below
  // 2^PA_W. FAR_OFFSET in an index lands far above 2^PA_W, and its low PA_W bits alias a
  // frame outside both, so a lookup of the truncated address is caught.
  localparam int FRAMES = 256;
  localparam longint unsigned TOP_PA = (64'd1 << PA_W) - 64'd4096;
  localparam longint unsigned FAR_OFFSET = (64'd1 << 50) + 64'h0100_0000;
  localparam int RF_LAT_MAX = 8;  // register-file answer latency, at most
  int walk_min = 4;
  int walk_max = 30;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer errors = 0;
  integer seed = 1;
  int stores_total = 300;
  longint unsigned cycle = 0;

  // STORE UNIT PORTS
  reg                      uop_valid;
  wire                     uop_ready;
  reg  [`BV_UOP_W-1:0]     uop;
  reg                      kill;
  reg  [             31:0] kill_mask;
  reg  [              4:0] rob_head;
  reg                      retire_valid;
  reg  [              4:0] retire_rob;
  wire                     tlb_valid;
  reg                      tlb_ready;
  wire [      PA_W-13:0]   tlb_vpn;
  wire [              1:0] tlb_priv;
  wire                     tlb_sum;
  wire                     tlb_mxr;
  reg                      tlb_resp_valid;
  reg  [              1:0] tlb_resp_result;
  reg                      tlb_resp_access;
  reg  [      PA_W-13:0]   tlb_resp_ppn;
  reg                      walk_done;
  wire                     rf_valid;
  reg                      rf_ready;
  wire [              5:0] rf_preg;
  wire [              1:0] rf_group;
  wire                     rf_zero;
  reg                      rf_resp_valid;
  reg  [            255:0] rf_resp_data;
  wire                     wr_valid;
  wire                     wr_ready;
  wire [       PA_W-1:0]   wr_addr;
  wire [            255:0] wr_data;
  wire [             31:0] wr_strb;
  wire [              4:0] wr_tag;
  wire                     wr_ordered;
  wire                     wr_done_valid;
  wire [              4:0] wr_done_tag;
  wire                     wr_two;
  wire                     wr_done_two;
  wire                     status_valid;
  wire [              4:0] status_rob;
  wire                     status_trap;
  wire [              4:0] status_cause;
  wire [             63:0] status_tval;
  wire [             10:0] status_vstart;
  wire                     rdone_valid;
  wire [              4:0] rdone_rob;
  wire                     done_valid;
  wire [              4:0] done_rob;
  reg  [        PA_W-7:0]  ldchk_line;
  reg  [              4:0] ldchk_rob;
  wire                     ldchk_block;
  wire [        PA_W-7:0]  stchk_line;
  wire [              4:0] stchk_rob;
  reg                      stchk_block;
  wire                     store_idle;
  wire                     axi_idle;

  // AXI
  wire                     m_axi_arvalid;
  wire                     m_axi_arready;
  wire [              5:0] m_axi_arid;
  wire [       PA_W-1:0]   m_axi_araddr;
  wire [              7:0] m_axi_arlen;
  wire [              2:0] m_axi_arsize;
  wire [              1:0] m_axi_arburst;
  wire                     m_axi_arlock;
  wire [              3:0] m_axi_arcache;
  wire [              2:0] m_axi_arprot;
  wire [              3:0] m_axi_arqos;
  wire                     m_axi_rvalid;
  wire                     m_axi_rready;
  wire [              5:0] m_axi_rid;
  wire [            255:0] m_axi_rdata;
  wire [              1:0] m_axi_rresp;
  wire                     m_axi_rlast;
  wire                     m_axi_awvalid;
  wire                     m_axi_awready;
  wire [              3:0] m_axi_awid;
  wire [       PA_W-1:0]   m_axi_awaddr;
  wire [              7:0] m_axi_awlen;
  wire [              2:0] m_axi_awsize;
  wire [              1:0] m_axi_awburst;
  wire                     m_axi_awlock;
  wire [              3:0] m_axi_awcache;
  wire [              2:0] m_axi_awprot;
  wire [              3:0] m_axi_awqos;
  wire                     m_axi_wvalid;
  wire                     m_axi_wready;
  wire [            255:0] m_axi_wdata;
  wire [             31:0] m_axi_wstrb;
  wire                     m_axi_wlast;
  wire                     m_axi_bvalid;
  wire                     m_axi_bready;
  wire [              3:0] m_axi_bid;
  wire [              1:0] m_axi_bresp;

  bv_store #(
      .PA_W(PA_W)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .s_uop_valid    (uop_valid),
      .s_uop_ready    (uop_ready),
      .s_uop          (uop),
      .s_kill         (kill),
      .s_kill_mask    (kill_mask),
      .s_rob_head     (rob_head),
      .s_retire_valid (retire_valid),
      .s_retire_rob   (retire_rob),
      .m_tlb_valid    (tlb_valid),
      .m_tlb_ready    (tlb_ready),
      .m_tlb_vpn      (tlb_vpn),
      .m_tlb_priv     (tlb_priv),
      .m_tlb_sum      (tlb_sum),
      .m_tlb_mxr      (tlb_mxr),
      .s_tlb_valid    (tlb_resp_valid),
      .s_tlb_result   (tlb_resp_result),
      .s_tlb_access   (tlb_resp_access),
      .s_tlb_ppn      (tlb_resp_ppn),
      .s_tlb_mega     (1'b0),
      .s_tlb_walk_done(walk_done),
      .m_rf_rd_valid  (rf_valid),
      .m_rf_rd_ready  (rf_ready),
      .m_rf_rd_preg   (rf_preg),
      .m_rf_rd_group  (rf_group),
      .m_rf_rd_zero   (rf_zero),
      .s_rf_rd_valid  (rf_resp_valid),
      .s_rf_rd_data   (rf_resp_data),
      .m_wr_valid     (wr_valid),
      .m_wr_ready     (wr_ready),
      .m_wr_addr      (wr_addr),
      .m_wr_data      (wr_data),
      .m_wr_strb      (wr_strb),
      .m_wr_tag       (wr_tag),
      .m_wr_two       (wr_two),
      .m_wr_ordered   (wr_ordered),
      .s_wr_done_valid(wr_done_valid),
      .s_wr_done_tag  (wr_done_tag),
      .s_wr_done_two  (wr_done_two),
      .m_status_valid (status_valid),
      .m_status_rob   (status_rob),
      .m_status_trap  (status_trap),
      .m_status_cause (status_cause),
      .m_status_tval  (status_tval),
      .m_status_vstart(status_vstart),
      .m_rdone_valid  (rdone_valid),
      .m_rdone_rob    (rdone_rob),
      .m_done_valid   (done_valid),
      .m_done_rob     (done_rob),
      .s_ldchk_line   (ldchk_line),
      .s_ldchk_rob    (ldchk_rob),
      .m_ldchk_block  (ldchk_block),
      .m_stchk_line   (stchk_line),
      .m_stchk_rob    (stchk_rob),
      .s_stchk_block  (stchk_block),
      .m_idle         (store_idle)
  );

  bv_axi #(
      .PA_W(PA_W)
  ) u_axi (
      .clk            (clk),
      .rst            (rst),
      .s_kill         (kill),
      .s_kill_mask    (kill_mask),
      .s_rd_valid     (1'b0),
      .s_rd_ready     (),
      .s_rd_addr      ({PA_W{1'b0}}),
      .s_rd_two       (1'b0),
      .s_rd_rob       (5'd0),
      .m_rd_valid     (),
      .m_rd_ready     (1'b1),
      .m_rd_data      (),
      .s_wr_valid     (wr_valid),
      .s_wr_ready     (wr_ready),
      .s_wr_addr      (wr_addr),
      .s_wr_data      (wr_data),
      .s_wr_strb      (wr_strb),
      .s_wr_tag       (wr_tag),
      .s_wr_two       (wr_two),
      .s_wr_ordered   (wr_ordered),
      .m_wr_done_valid(wr_done_valid),
      .m_wr_done_tag  (wr_done_tag),
      .m_wr_done_two  (wr_done_two),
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
      .m_error_valid  (),
      .m_error_write  (),
      .m_error_addr   (),
      .m_error_count  (),
      .s_error_clear  (1'b0),
      .m_idle         (axi_idle)
  );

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

  bv_axi_chk #(
      .PA_W(PA_W)
  ) chk (
      .*
  );

  // REGISTER FILE AND PAGES
  bit [1023:0] rf[64];
  bit [1:0] page_kind[PAGES];  // 0 mapped, 1 page fault, 2 access fault
  bit page_cached[PAGES];

  function automatic longint unsigned page_phys(int page);
    return PHYS_BASE + 64'((page * 5) & 8'hff) * 4096;
  endfunction

  function automatic int page_of(longint unsigned va);
    if (va >= TOP_VA && va < TOP_VA + 4096) return PAGES - 1;
    return int'((va - VIRT_BASE) >> 12);
  endfunction

  function automatic bit canonical(longint unsigned va);
    return va[63:38] == '0 || va[63:38] == '1;
  endfunction

  // STORES
  typedef struct {
    bit [4:0]        rob;
    bit              machine;
    int              eew_log;
    int              kind;  // 0 unit stride, 1 whole register, 2 mask, 3 strided, 4 unordered, 5 ordered
    longint          stride;
    int              idx_eew_log;
    bit [5:0]        idx_preg[8];
    bit              idx_zero[8];
    int              nreg;  // registers of one field
    int              nf;  // fields per segment
    int              vl;
    int              vstart;
    bit              masked;
    longint unsigned base;
    bit [5:0]        data_preg[8];
    bit              data_zero[8];
    bit [5:0]        mask_preg;
    bit              mask_zero;
    // expected results
    bit              trap;
    int              cause;
    int              fault_element;
    int              fault_field;
    longint unsigned tval;
    // progress
    bit              status_seen;
    bit              retired;
    bit              killed;
    int              kill_cycle;
    bit              rdone_seen;
    bit              done_seen;
    bit              accepted;
    int              retire_delay;
    bit              lines[longint unsigned];  // physical lines it writes
  } store_t;

  store_t stores[$];
  bit [7:0] ref_image[longint unsigned];
  bit unknown_bytes[longint unsigned];  // written by stores abandoned at reset
  bit [7:0] either_bytes[longint unsigned][$];  // values two unordered elements left
  int stat_kinds[6];
  int reset_at = 0;
  int next_rob = 0;
  int sent = 0;
  int stat_traps = 0;
  int stat_killed = 0;
  int stat_late_status = 0;  // status of a store killed a cycle before
  int stat_element_overlap = 0;  // cycles an element store translates beside an element data phase
  int stat_room_waits = 0;  // cycles a lookup waits for request RAM entries
  int stat_writes = 0;
  int stat_blocks = 0;
  int stat_walk_race = 0;
  int stat_background = 0;
  bit background_walks = 1'b1;
  int stuck_cycles = 0;
  int stat_line_blocks = 0;
  int stat_resets = 0;
  int stat_skipped_lines = 0;
  int stat_misaligned = 0;
  int stat_tail_beats = 0;
  int stat_line_writes = 0;  // two-beat writes
  int stat_reads_overlap = 0;  // stores that began reading while an older one still did
  int stat_front_overlap = 0;  // cycles with a store in the front and another in the data phase
  int stat_outside = 0;  // traps at the end of the Sv39 range
  bit only_elements = 1'b0;
  bit only_segments = 1'b0;
  int segment_odds = 0;  // segment stores per 20 stores of the unit-stride, strided and indexed kinds
  int stat_segments = 0;
  int stat_field_traps = 0;  // traps at a field above the first
  bit streaming = 1'b0;  // send every cycle and retire at once
  bit aligned_bases = 1'b0;  // most unit-stride bases on a 32-byte boundary
  bit long_stores = 1'b0;  // element stores of the most pairs their EMUL allows, at EEW 8
  int idx_preg_base[4] = '{32, 40, 48, 24};
  int machine_odds = 0;  // M-mode stores per 20
  int stat_machine = 0;
  int stat_far = 0;  // access faults at or above 2^PA_W

  function automatic int find_store(bit [4:0] rob);
    foreach (stores[i]) if (stores[i].rob == rob && !stores[i].killed && !stores[i].done_seen) return i;
    return -1;
  endfunction

  // The unit applies a kill BV_KILL_APPLY_CYCLES cycles after the bus, so a status decided
  // before that may still leave for a store killed on the bus.
  function automatic bit killed_late(bit [4:0] rob);
    foreach (stores[i])
      if (stores[i].rob == rob && stores[i].killed && cycle - stores[i].kill_cycle < `BV_KILL_APPLY_CYCLES)
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit element_active(store_t s, int element);
    if (!s.masked) return 1'b1;
    if (s.mask_zero) return 1'b0;
    return rf[s.mask_preg][element];
  endfunction

  function automatic longint unsigned element_index(store_t s, int e);
    int ib = 1 << s.idx_eew_log;
    int pos = e * ib;
    longint unsigned value = 0;
    if (s.idx_zero[pos/128]) return 0;
    for (int k = 0; k < ib; k++) value[8*k+:8] = rf[s.idx_preg[pos/128]][8*((pos%128)+k)+:8];
    return value;
  endfunction

  // address of the first field of segment e
  function automatic longint unsigned element_va(store_t s, int e);
    if (s.kind == 3) return s.base + 64'(e) * 64'(s.stride);
    if (s.kind >= 4) return s.base + element_index(s, e);
    return s.base + 64'((e * s.nf) << s.eew_log);
  endfunction

  function automatic longint unsigned field_va(store_t s, int e, int f);
    return element_va(s, e) + 64'(f << s.eew_log);
  endfunction

  // Field f of a segment store sits f x EMUL registers above the first data register.
  function automatic bit [7:0] field_byte(store_t s, int e, int f, int k);
    int b = f * s.nreg * 128 + (e << s.eew_log) + k;
    return s.data_zero[b/128] ? 8'h00 : rf[s.data_preg[b/128]][8*(b%128)+:8];
  endfunction

  // number of (segment, field) pairs below the fault, in element order from vstart
  function automatic bit pair_written(store_t s, int e, int f);
    return !s.trap || e < s.fault_element || (e == s.fault_element && f < s.fault_field);
  endfunction

  function automatic longint unsigned phys(longint unsigned va);
    return page_phys(page_of(va)) + (va & 12'hfff);
  endfunction

  // Frames of the memory comparison: the pages' frames, or with M-mode stores every frame
  // above PHYS_BASE and then the last one below 2^PA_W.
  function automatic longint unsigned frame_base(int p);
    if (machine_odds == 0) return page_phys(p);
    return p == FRAMES ? TOP_PA : PHYS_BASE + 64'(p) * 4096;
  endfunction

  function automatic bit below_pa(longint unsigned va);
    return va >> PA_W == 0;
  endfunction

  // An M-mode address is physical.
  function automatic longint unsigned store_pa(store_t s, longint unsigned va);
    return s.machine ? va : phys(va);
  endfunction

  function automatic bit addressable(store_t s, longint unsigned va);
    return s.machine ? below_pa(va) : canonical(va);
  endfunction

  function automatic int element_count(store_t s);
    int n;
    int limit = s.nreg * 128 >> s.eew_log;
    if (s.kind == 1) n = s.nreg * 128;
    else if (s.kind == 2) n = (s.vl + 7) / 8;
    else n = s.vl;
    return n > limit ? limit : n;
  endfunction

  // Expected outcome, element by element.
  function automatic void predict(ref store_t s);
    int bytes = 1 << s.eew_log;
    int n = element_count(s);
    s.trap = 1'b0;
    s.fault_field = 0;
    for (int e = s.vstart; e < n; e++) begin
      if (!element_active(s, e)) continue;
      for (int f = 0; f < s.nf; f++) begin
        longint unsigned va = field_va(s, e, f);
        int kind;
        if (va % bytes != 0) begin
          s.trap = 1'b1;
          s.cause = 6;
        end else if (s.machine) begin
          if (!below_pa(va)) begin
            s.trap  = 1'b1;
            s.cause = 7;
          end
        end else if (!canonical(va)) begin
          s.trap  = 1'b1;
          s.cause = 15;
        end else begin
          kind = page_kind[page_of(va)];
          if (kind != 0) begin
            s.trap = 1'b1;
            s.cause = kind == 1 ? 15 : 7;
          end
        end
        if (s.trap) begin
          s.fault_element = e;
          s.fault_field = f;
          s.tval = va;
          return;
        end
      end
    end
  endfunction

  function automatic void mark_lines(ref store_t s);
    int bytes = 1 << s.eew_log;
    int n = element_count(s);
    int last = s.trap ? s.fault_element + 1 : n;
    for (int e = s.vstart; e < last; e++) begin
      if (!element_active(s, e)) continue;
      for (int f = 0; f < s.nf; f++)
        if (pair_written(s, e, f)) s.lines[store_pa(s, field_va(s, e, f)) >> 6] = 1'b1;
    end
  endfunction

  function automatic void mark_unknown(store_t s);
    int bytes = 1 << s.eew_log;
    int n = element_count(s);
    for (int e = s.vstart; e < n; e++)
      for (int f = 0; f < s.nf; f++)
        for (int k = 0; k < bytes; k++) begin
          longint unsigned va = field_va(s, e, f) + k;
          if (addressable(s, va)) unknown_bytes[store_pa(s, va)] = 1'b1;
        end
  endfunction

  // Memory effect of a retired store. Elements are applied in element order, the fields of a
  // segment in field order. A trap in a segment keeps the fields below the faulting one, which
  // the specification leaves to the implementation and Spike does. Where two elements of an
  // unordered scatter write one byte with different values, either may remain.
  function automatic void apply(store_t s);
    int bytes = 1 << s.eew_log;
    int n = element_count(s);
    int last = s.trap ? s.fault_element + 1 : n;
    bit [7:0] written[longint unsigned][$];
    for (int e = s.vstart; e < last; e++) begin
      if (!element_active(s, e)) continue;
      for (int f = 0; f < s.nf; f++) begin
        if (!pair_written(s, e, f)) continue;
        for (int k = 0; k < bytes; k++) begin
          longint unsigned pa = store_pa(s, field_va(s, e, f) + k);
          bit [7:0] value = field_byte(s, e, f, k);
          ref_image[pa] = value;
          unknown_bytes.delete(pa);
          either_bytes.delete(pa);
          written[pa].push_back(value);
        end
      end
    end
    if (s.kind == 4)
      foreach (written[pa]) begin
        bit [7:0] values[$] = written[pa];
        foreach (values[j]) if (values[j] != ref_image[pa]) either_bytes[pa] = values;
      end
  endfunction

  // BANDWIDTH MODE
  bit measuring = 1'b0;
  int measure_eew = 0;
  int measure_page = 2;
  int measure_beats = 0;
  longint unsigned measure_first_write = 0;
  longint unsigned measure_last_write = 0;
  longint unsigned measure_first_accept = 0;
  longint unsigned measure_last_done = 0;
  int measure_elements = 0;
  string measure_shape = "aligned";
  int measure_latency = 20;

  // Unit-stride store of eight registers at VLMAX from a line-aligned base in a mapped page.
  // Other shapes: "unaligned" moves the base 8 bytes up, "strided" stores the same bytes
  // element by element with a stride of one element, and "stride_zero" is a vsse8.v of 369
  // elements with a zero stride to the last byte of a page.
  function automatic store_t measured_store();
    store_t s;
    s.rob = 5'(next_rob);
    next_rob++;
    s.kind = 0;
    s.eew_log = measure_eew;
    s.nreg = 8;
    s.nf = 1;
    s.vl = 1024 >> measure_eew;
    s.vstart = 0;
    s.masked = 1'b0;
    s.base = VIRT_BASE + 64'(measure_page) * 4096 + 64'd1024;
    measure_page = measure_page == 40 ? 2 : measure_page + 1;
    if (measure_shape == "unaligned") s.base += 8;
    if (measure_shape == "strided") begin
      s.kind = 3;
      s.stride = 64'd1 << measure_eew;
    end
    if (measure_shape == "stride_zero") begin
      s.kind = 3;
      s.stride = 0;
      s.eew_log = 0;
      s.nreg = 4;
      s.vl = 369;
      s.base = s.base - 64'd1024 + 64'd4095;
    end
    for (int r = 0; r < 8; r++) begin
      s.data_preg[r] = 6'(8 * measure_eew + r);
      s.data_zero[r] = 1'b0;
    end
    s.mask_preg = 6'd0;
    s.mask_zero = 1'b0;
    s.status_seen = 0;
    s.retired = 0;
    s.killed = 0;
    s.rdone_seen = 0;
    s.done_seen = 0;
    s.accepted = 0;
    s.retire_delay = 0;
    predict(s);
    mark_lines(s);
    return s;
  endfunction

  // M-mode bases: anywhere in the frames above PHYS_BASE, now and then in the last KiB
  // below 2^PA_W, so that the store runs past it, or far above it.
  function automatic longint unsigned machine_base(store_t s, int room);
    longint unsigned base = PHYS_BASE + 64'($urandom_range(FRAMES * 4096 - room));
    int pick = $urandom_range(9);
    if (pick < 3) base = TOP_PA + 64'(4096 - $urandom_range(1, 1024));
    if (pick == 3) base = base + FAR_OFFSET;
    return base & ~64'((1 << s.eew_log) - 1);
  endfunction

  function automatic bit machine_in_range(longint unsigned va);
    return (va >= PHYS_BASE && va < PHYS_BASE + FRAMES * 4096) || va >= TOP_PA;
  endfunction

  function automatic store_t random_store();
    store_t s;
    int bytes;
    int n;
    int pick;
    s.rob = 5'(next_rob);
    next_rob++;
    s.machine = machine_odds > 0 && $urandom_range(19) < machine_odds;
    if (s.machine) stat_machine++;
    pick = $urandom_range(19);
    s.kind = pick < 8 ? 0 : pick < 10 ? 1 : pick < 11 ? 2 : pick < 14 ? 3 : pick < 17 ? 4 : 5;
    if (only_elements) s.kind = 3 + $urandom_range(2);
    if (only_segments) s.kind = $urandom_range(3) == 0 ? 0 : 3 + $urandom_range(2);
    s.nf = 1;
    if (segment_odds > 0 && s.kind != 1 && s.kind != 2 && $urandom_range(19) < segment_odds) begin
      s.nf = 2 + $urandom_range(6);
      return element_store(s);
    end
    if (s.kind >= 3) return element_store(s);
    s.eew_log = s.kind == 0 ? $urandom_range(3) : 0;
    s.nreg = s.kind == 1 ? (1 << $urandom_range(3)) : (1 << $urandom_range(3));
    if (s.kind == 2) s.nreg = 1;
    bytes = 1 << s.eew_log;
    n = s.nreg * 128 >> s.eew_log;
    s.vl = 1 + $urandom_range(s.kind == 2 ? 1023 : n - 1);
    if ($urandom_range(3) == 0) s.vl = s.kind == 2 ? 1024 : n;
    s.vstart = $urandom_range(4) == 0 ? $urandom_range(element_count(s)) : 0;
    s.masked = s.kind == 0 && $urandom_range(2) == 0;
    s.base = VIRT_BASE + 64'($urandom_range(PAGES * 4096 - 2048));
    // often overlap the previous store, so that same-line writes meet
    if (stores.size() > 0 && $urandom_range(2) == 0) begin
      s.base = stores[stores.size()-1].base + 64'($urandom_range(512)) - 64'd256;
      if (s.base < VIRT_BASE || s.base > VIRT_BASE + PAGES * 4096 - 2048) s.base = VIRT_BASE + 64'd4096;
    end
    s.base = s.base & ~64'(bytes - 1);
    if (aligned_bases && $urandom_range(3) != 0) s.base = s.base & ~64'd31;
    // now and then near the end of the Sv39 range, so that the store runs out of it
    if ($urandom_range(24) == 0) s.base = TOP_VA + 64'(4096 - $urandom_range(1, 1024)) & ~64'(bytes - 1);
    if (s.machine) s.base = machine_base(s, 2048);
    if ($urandom_range(19) == 0) s.base = s.base | 64'($urandom_range(bytes - 1));
    for (int r = 0; r < 8; r++) begin
      s.data_preg[r] = 6'($urandom_range(63));
      s.data_zero[r] = $urandom_range(15) == 0;
    end
    s.mask_preg = $urandom_range(1) ? 6'($urandom_range(63)) : 6'($urandom_range(60, 63));
    s.mask_zero = $urandom_range(15) == 0;
    s.status_seen = 0;
    s.retired = 0;
    s.killed = 0;
    s.rdone_seen = 0;
    s.done_seen = 0;
    s.accepted = 0;
    s.retire_delay = streaming ? 0 : $urandom_range(3) == 0 ? $urandom_range(40) : $urandom_range(3);
    predict(s);
    mark_lines(s);
    return s;
  endfunction

  function automatic void clear_progress(ref store_t s);
    s.status_seen = 0;
    s.retired = 0;
    s.killed = 0;
    s.rdone_seen = 0;
    s.done_seen = 0;
    s.accepted = 0;
    s.retire_delay = streaming ? 0 : $urandom_range(3) == 0 ? $urandom_range(40) : $urandom_range(3);
  endfunction

  function automatic bit in_range(longint unsigned va);
    return (va >= VIRT_BASE && va < VIRT_BASE + PAGES * 4096) || (va >= TOP_VA && va < TOP_VA + 4096) ||
        !canonical(va);
  endfunction

  // A first segment that ends in the next page, mostly a faulting one, so that a later field
  // may fault alone.
  function automatic longint unsigned straddle_base(store_t s, int span);
    int page = $urandom_range(1, PAGES - 2);
    for (int attempt = 0; attempt < 8 && page_kind[page] == 0; attempt++) page = $urandom_range(1, PAGES - 2);
    return VIRT_BASE + 64'(page) * 4096 - 64'($urandom_range(1, span - 1)) & ~64'((1 << s.eew_log) - 1);
  endfunction

  // Strided, indexed and segment stores. Every element address falls in a mapped page, in the
  // page below the top of the Sv39 range, or outside that range.
  function automatic store_t element_store(store_t s);
    int bytes;
    int n;
    int span;
    int emul_log;
    bit fits;
    s.eew_log = long_stores ? 0 : $urandom_range(3);
    bytes = 1 << s.eew_log;
    if (s.nf == 1) begin
      s.nreg = long_stores ? 8 : 1 << $urandom_range(3);
      s.idx_eew_log = long_stores ? 0 : $urandom_range(3);
      if (s.kind >= 4) while ((s.nreg << s.idx_eew_log >> s.eew_log) > 8) s.nreg = s.nreg / 2;
      n = s.nreg * 128 >> s.eew_log;
    end else begin
      // EMUL from 1/8 up to the largest that keeps every field within eight registers
      emul_log = $urandom_range(s.nf <= 2 ? 5 : s.nf <= 4 ? 4 : 3) - 3;
      if (long_stores) emul_log = s.nf <= 2 ? 2 : s.nf <= 4 ? 1 : 0;
      s.nreg = emul_log > 0 ? 1 << emul_log : 1;
      n = emul_log >= 0 ? (128 << emul_log) >> s.eew_log : (128 >> -emul_log) >> s.eew_log;
      s.idx_eew_log = $urandom_range(3);
      if (emul_log + s.idx_eew_log - s.eew_log > 3 || emul_log + s.idx_eew_log - s.eew_log < -3)
        s.idx_eew_log = s.eew_log;
      stat_segments++;
    end
    span = s.nf * bytes;
    s.vl = 1 + $urandom_range(n - 1);
    if ($urandom_range(3) == 0 || long_stores) s.vl = n;
    s.vstart = $urandom_range(5) == 0 ? $urandom_range(s.vl) : 0;
    s.masked = $urandom_range(2) == 0;
    for (int r = 0; r < 8; r++) begin
      s.data_preg[r] = 6'($urandom_range(63));
      s.data_zero[r] = $urandom_range(15) == 0;
      s.idx_preg[r] = 6'(idx_preg_base[s.idx_eew_log] + r);
      s.idx_zero[r] = $urandom_range(23) == 0;
    end
    s.mask_preg = $urandom_range(1) ? 6'($urandom_range(63)) : 6'($urandom_range(60, 63));
    s.mask_zero = $urandom_range(15) == 0;
    s.stride = 0;
    if (s.kind == 3) begin
      for (int attempt = 0; attempt < 20; attempt++) begin
        case ($urandom_range(9))
          0: s.stride = 0;
          1: s.stride = bytes;
          2: s.stride = -bytes;
          3: s.stride = 3 * bytes;
          4: s.stride = 64;
          5: s.stride = 4096;
          6: s.stride = -4096 - bytes;
          7: s.stride = longint'($urandom_range(64)) * bytes - 32 * bytes;
          8: s.stride = 4096 + 64;
          default: s.stride = -2 * bytes;
        endcase
        if ($urandom_range(15) == 0) s.stride = s.stride + 1;
        if (attempt > 10) s.vl = 1 + $urandom_range(7);
        s.base = VIRT_BASE + 64'($urandom_range(PAGES * 4096 - 1)) & ~64'(bytes - 1);
        if (s.nf > 1 && $urandom_range(3) == 0) s.base = straddle_base(s, span);
        if ($urandom_range(19) == 0) s.base = TOP_VA + 64'($urandom_range(4095)) & ~64'(bytes - 1);
        if (s.machine) begin
          s.base = machine_base(s, 1);
          // a stride of 2^PA_W keeps the low bits, so a truncated address hits the base again
          if ($urandom_range(7) == 0) s.stride = 64'd1 << PA_W;
        end
        fits = 1'b1;
        for (int e = 0; e < s.vl && fits; e++)
          fits = s.machine ? machine_in_range(element_va(s, e)) && machine_in_range(element_va(s, e) + span - 1) :
              in_range(element_va(s, e)) && in_range(element_va(s, e) + span - 1);
        if (fits) break;
      end
      if (!fits) begin
        s.stride = bytes;
        s.vl = 1;
        s.base = s.machine ? PHYS_BASE + 64'd4096 : VIRT_BASE + 64'd4096;
      end
    end else if (s.kind == 0) begin
      // unit-stride segments, now and then running out of the Sv39 range or misaligned
      s.base = VIRT_BASE + 64'($urandom_range(PAGES * 4096 - 2048)) & ~64'(bytes - 1);
      if ($urandom_range(3) == 0) s.base = straddle_base(s, span) - 64'($urandom_range(s.vl - 1) * span);
      if ($urandom_range(24) == 0) s.base = TOP_VA + 64'(4096 - $urandom_range(1, 1024)) & ~64'(bytes - 1);
      if (s.machine) s.base = machine_base(s, 2048 * s.nf);
      if ($urandom_range(19) == 0) s.base = s.base | 64'($urandom_range(bytes - 1));
    end else begin
      s.base = VIRT_BASE + 64'($urandom_range(PAGES * 4096 - 32768 - 64)) & ~64'(bytes - 1);
      if (s.machine) s.base = machine_base(s, 32768 + 64);
      if ($urandom_range(39) == 0) s.base = s.base | 64'($urandom_range(bytes - 1));
    end
    s.vstart = s.vstart > s.vl ? s.vl : s.vstart;
    clear_progress(s);
    stat_kinds[s.kind]++;
    predict(s);
    mark_lines(s);
    return s;
  endfunction

  function automatic bit [`BV_UOP_W-1:0] encode(store_t s);
    bit [`BV_UOP_W-1:0] u = '0;
    bit [31:0] insn;
    bit [2:0] width;
    bit [4:0] sumop;
    bit [47:0] pregs;
    bit [7:0] zeros;
    case (s.eew_log)
      1: width = `BV_WIDTH_E16;
      2: width = `BV_WIDTH_E32;
      3: width = `BV_WIDTH_E64;
      default: width = `BV_WIDTH_E8;
    endcase
    sumop = s.kind == 1 ? `BV_LUMOP_WHOLE : (s.kind == 2 ? `BV_LUMOP_MASK : `BV_LUMOP_PLAIN);
    insn = {3'(s.kind == 1 ? s.nreg - 1 : s.nf - 1), 1'b0, `BV_MOP_UNIT, !s.masked, sumop, 5'd10, width, 5'd8,
            `BV_OP_STORE_FP};
    if (s.kind >= 3) begin
      // the width field sizes the indices of an indexed store
      case (s.kind >= 4 ? s.idx_eew_log : s.eew_log)
        1: width = `BV_WIDTH_E16;
        2: width = `BV_WIDTH_E32;
        3: width = `BV_WIDTH_E64;
        default: width = `BV_WIDTH_E8;
      endcase
      insn = {3'(s.nf - 1), 1'b0, s.kind == 3 ? `BV_MOP_STRIDED : s.kind == 4 ? `BV_MOP_IDX_UNORD : `BV_MOP_IDX_ORD,
              !s.masked, s.kind == 3 ? 5'd11 : 5'd16, 5'd10, width, 5'd8, `BV_OP_STORE_FP};
    end
    u[`BV_UOP_INSN] = insn;
    u[`BV_UOP_ROB] = s.rob;
    u[`BV_UOP_CLS] = `BV_CLS_ST;
    u[`BV_UOP_SHAPE] = `BV_SHAPE_MEM;
    u[`BV_UOP_EEW] = 3'(s.eew_log);
    u[`BV_UOP_SEW] = 3'(s.eew_log);
    u[`BV_UOP_RS2] = s.stride;
    u[`BV_UOP_VL] = 11'(s.kind == 1 ? s.nreg * 128 : s.vl);
    u[`BV_UOP_VSTART] = 11'(s.vstart);
    u[`BV_UOP_NREG] = 4'(s.nreg * s.nf);
    u[`BV_UOP_SCALAR] = s.base;
    u[`BV_UOP_PRIV] = s.machine ? `BV_PRIV_M : `BV_PRIV_S;
    for (int r = 0; r < 8; r++) begin
      pregs[6*r+:6] = s.data_preg[r];
      zeros[r] = s.data_zero[r];
    end
    u[`BV_UOP_P3] = pregs;
    u[`BV_UOP_Z3] = zeros;
    if (s.kind >= 4) begin
      for (int r = 0; r < 8; r++) begin
        pregs[6*r+:6] = s.idx_preg[r];
        zeros[r] = s.idx_zero[r];
      end
      u[`BV_UOP_P2] = pregs;
      u[`BV_UOP_Z2] = zeros;
      u[`BV_UOP_NIDX] = 4'((s.nreg << s.idx_eew_log >> s.eew_log) == 0 ? 1 : s.nreg << s.idx_eew_log >> s.eew_log);
    end
    u[`BV_UOP_PM] = s.mask_preg;
    u[`BV_UOP_ZM] = s.mask_zero;
    return u;
  endfunction

  task automatic fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // FAKE TLB
  // Four walk slots as in the TLB. A miss on a page not being walked takes a free slot, and
  // at most one walk ends in a cycle.
  localparam int WALKS = 4;
  int walk_left[WALKS];
  int walk_page[WALKS];
  int walk_ending = -1;
  int walks_busy = 0;
  int walks_peak = 0;
  int walks_expect = 0;
  bit lookup_pending = 0;
  bit [26:0] lookup_vpn;

  function automatic int walk_slot_of(int page);
    foreach (walk_page[w]) if (walk_page[w] == page) return w;
    return -1;
  endfunction

  function automatic int walk_slot_free();
    foreach (walk_page[w]) if (walk_page[w] < 0) return w;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      tlb_resp_valid <= 1'b0;
      walk_done <= 1'b0;
      tlb_ready <= 1'b0;
      foreach (walk_page[w]) begin
        walk_page[w] = -1;
        walk_left[w] = 0;
      end
      walk_ending = -1;
    end else begin
      int page;
      int slot;

      // lookups see the table as it was before this edge
      tlb_resp_valid <= 1'b0;
      if (tlb_valid && tlb_ready && tlb_priv == `BV_PRIV_M) begin
        // M mode: the identity, and only for frames that a store may write
        automatic longint unsigned frame = 64'(tlb_vpn) << 12;
        tlb_resp_valid <= 1'b1;
        tlb_resp_access <= 1'b0;
        tlb_resp_ppn <= tlb_vpn;
        tlb_resp_result <= `BV_TLB_HIT;
        if (!machine_in_range(frame)) fail($sformatf("M-mode lookup of frame %h outside memory", frame));
      end else if (tlb_valid && tlb_ready) begin
        page = tlb_vpn[26:0] == 27'(TOP_VA >> 12) ? PAGES - 1 :
            int'(tlb_vpn[26:0]) - int'(VIRT_BASE >> 12);
        tlb_resp_valid <= 1'b1;
        tlb_resp_access <= page_kind[page] == 2;
        tlb_resp_ppn <= 36'(page_phys(page) >> 12);
        if (page < 0 || page >= PAGES) begin
          fail($sformatf("lookup of unmapped vpn %h", tlb_vpn));
        end else if (!page_cached[page]) begin
          // a miss starts a walk when no slot walks the page and one is free
          tlb_resp_result <= `BV_TLB_MISS;
          slot = walk_slot_free();
          if (walk_slot_of(page) < 0 && slot >= 0) begin
            walk_page[slot] = page;
            walk_left[slot] = $urandom_range(walk_min, walk_max);
          end
          if (walk_done) stat_walk_race++;
        end else if (page_kind[page] != 0) begin
          tlb_resp_result <= `BV_TLB_FAULT;
          page_cached[page] = 1'b0;
        end else begin
          tlb_resp_result <= `BV_TLB_HIT;
        end
      end

      // the walk answer is installed at the edge that ends the pulse
      if (walk_done) begin
        page_cached[walk_page[walk_ending]] = 1'b1;
        walk_page[walk_ending] = -1;
        walk_ending = -1;
      end
      walk_done <= 1'b0;
      slot = walk_slot_free();
      if (slot >= 0 && background_walks && $urandom_range(99) == 0) begin
        // a walk for the load port, which the store may have to wait behind
        page = $urandom_range(PAGES - 1);
        if (walk_slot_of(page) < 0) begin
          walk_page[slot] = page;
          walk_left[slot] = $urandom_range(walk_min, walk_max);
          stat_background++;
        end
      end
      walks_busy = 0;
      foreach (walk_page[w]) begin
        if (walk_page[w] < 0 || w == walk_ending) continue;
        walks_busy++;
        if (walk_left[w] > 0) walk_left[w]--;
        if (walk_left[w] == 0 && walk_ending < 0) begin
          walk_ending = w;
          walk_done <= 1'b1;
        end
      end
      if (walks_busy > walks_peak) walks_peak = walks_busy;

      tlb_ready <= measuring || $urandom_range(9) != 0;
    end
  end

  // FAKE REGISTER READ PORT
  int rf_latency = 4;  // cycles from acceptance to the answer
  reg [RF_LAT_MAX-1:0] rf_pipe_valid;
  reg [255:0] rf_pipe_data[RF_LAT_MAX];

  always @(posedge clk) begin
    if (rst) begin
      rf_pipe_valid <= '0;
      rf_resp_valid <= 1'b0;
      rf_ready <= 1'b0;
    end else begin
      rf_pipe_valid <= {rf_pipe_valid[RF_LAT_MAX-2:0], rf_valid && rf_ready};
      rf_pipe_data[0] <= rf_zero ? 256'd0 : rf[rf_preg][256*rf_group+:256];
      for (int k = 1; k < RF_LAT_MAX; k++) rf_pipe_data[k] <= rf_pipe_data[k-1];
      rf_resp_valid <= rf_pipe_valid[rf_latency-2];
      rf_resp_data <= rf_pipe_data[rf_latency-2];
      rf_ready <= measuring || $urandom_range(4) != 0;
    end
  end

  // CORE: SEND, RETIRE, KILL
  bit kill_enable = 1'b1;
  int kill_odds = 1500;

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      uop_valid <= 1'b0;
      retire_valid <= 1'b0;
      kill <= 1'b0;
    end else begin
      int head;
      retire_valid <= 1'b0;
      kill <= 1'b0;

      // entry accepted
      if (uop_valid && uop_ready) begin
        if (!(kill && kill_mask[uop[`BV_UOP_ROB]])) begin
          sent++;
          stores[stores.size()-1].accepted = 1'b1;
          if (measuring && measure_first_accept == 0) measure_first_accept = cycle;
        end
        uop_valid <= 1'b0;
      end

      // status
      if (status_valid) begin
        automatic int i = find_store(status_rob);
        if (i < 0 && killed_late(status_rob)) stat_late_status++;
        else if (i < 0) fail($sformatf("status for unknown rob %0d", status_rob));
        else begin
          if (stores[i].status_seen) fail($sformatf("second status for rob %0d", status_rob));
          stores[i].status_seen = 1'b1;
          if (status_trap != stores[i].trap) fail($sformatf("rob %0d: trap %0d expected %0d", status_rob, status_trap, stores[i].trap));
          else if (status_trap && (status_cause != stores[i].cause || status_vstart != stores[i].fault_element ||
                                   status_tval != stores[i].tval))
            fail($sformatf("rob %0d: cause %0d vstart %0d tval %h, expected %0d %0d %h", status_rob, status_cause,
                           status_vstart, status_tval, stores[i].cause, stores[i].fault_element, stores[i].tval));
          if (status_trap) stat_traps++;
          if (status_trap && stores[i].trap && stores[i].fault_field > 0) stat_field_traps++;
          if (status_trap && !canonical(status_tval) && !stores[i].machine) stat_outside++;
          if (status_trap && !below_pa(status_tval) && stores[i].machine) stat_far++;
        end
      end

      // A kill on the bus now takes effect before the next retirement is chosen, so a
      // killed store is never retired in the cycle after its kill.
      if (kill) begin
        if (uop_valid && kill_mask[uop[`BV_UOP_ROB]]) uop_valid <= 1'b0;
        foreach (stores[i]) if (kill_mask[stores[i].rob] && !stores[i].retired && !stores[i].killed) begin
          stores[i].killed = 1'b1;
          stores[i].kill_cycle = cycle;
          stat_killed++;
        end
        // The ROB tail rewinds to the youngest survivor, so a retired store that is still
        // draining never shares its index with a younger one.
        for (int i = stores.size() - 1; i >= 0; i--)
          if (!stores[i].killed) begin
            next_rob = (int'(stores[i].rob) + 1) % 32;
            break;
          end
      end

      // oldest store waiting for retirement
      head = -1;
      foreach (stores[i]) if (head < 0 && !stores[i].killed && !stores[i].retired) head = i;

      if (head >= 0 && stores[head].status_seen && !status_valid) begin
        if (stores[head].retire_delay > 0) stores[head].retire_delay--;
        else begin
          retire_valid <= 1'b1;
          retire_rob <= stores[head].rob;
          stores[head].retired = 1'b1;
          apply(stores[head]);
          // a trap makes the core kill every younger entry
          if (stores[head].trap) begin
            automatic bit [31:0] mask = '0;
            foreach (stores[i]) if (i > head && !stores[i].killed) mask[stores[i].rob] = 1'b1;
            if (mask != 0 || uop_valid) begin
              if (uop_valid) mask[uop[`BV_UOP_ROB]] = 1'b1;
              kill <= 1'b1;
              kill_mask <= mask;
            end
          end
        end
      end else if (kill_enable && head >= 0 && $urandom_range(kill_odds - 1) == 0) begin
        // interrupt: kill every unretired store
        automatic bit [31:0] mask = '0;
        foreach (stores[i]) if (!stores[i].killed && !stores[i].retired) mask[stores[i].rob] = 1'b1;
        if (uop_valid) mask[uop[`BV_UOP_ROB]] = 1'b1;
        kill <= 1'b1;
        kill_mask <= mask;
      end

      // next entry
      if ((!uop_valid || uop_ready || (kill && kill_mask[uop[`BV_UOP_ROB]])) && stores_sent() < stores_total && !kill &&
          (measuring || streaming || $urandom_range(2) == 0) && stores_in_flight() < 8) begin
        automatic store_t s = measuring ? measured_store() : random_store();
        stores.push_back(s);
        uop <= encode(s);
        uop_valid <= 1'b1;
      end
    end
  end

  function automatic int stores_sent();
    return stores.size();
  endfunction

  function automatic int oldest_waiting();
    foreach (stores[i]) if (!stores[i].killed && stores[i].accepted && !stores[i].status_seen) return i;
    return -1;
  endfunction

  function automatic int stores_in_flight();
    int n = 0;
    foreach (stores[i]) if (!stores[i].killed && !stores[i].done_seen) n++;
    return n;
  endfunction

  // head of the unreleased window
  always @(*) begin
    rob_head = 5'd0;
    for (int i = stores.size() - 1; i >= 0; i--) if (!stores[i].killed && !stores[i].done_seen) rob_head = stores[i].rob;
  end

  // WRITES, DONE AND CHECKS
  reg wr_valid_last;
  reg [PA_W-1:0] wr_addr_last;

  always @(posedge clk) begin
    if (rst) begin
      stchk_block <= 1'b0;
      wr_valid_last <= 1'b0;
    end else begin
      int i;
      stchk_block <= !measuring && $urandom_range(5) == 0;
      if (stchk_block && wr_valid) fail("write offered while the load unit blocks it");
      if (wr_valid && stchk_line != wr_addr[PA_W-1:6]) fail("store check line differs from the write");
      if (wr_valid && stchk_rob != wr_tag) fail("store check rob differs from the write tag");
      if (wr_valid && wr_ready) begin
        i = find_store(wr_tag);
        stat_writes++;
        if (i < 0) fail($sformatf("write for unknown rob %0d", wr_tag));
        else if (!stores[i].retired) fail($sformatf("write for rob %0d before retirement", wr_tag));
        if (wr_strb == 0) fail("write with no strobe");
        if (i >= 0 && wr_ordered != (stores[i].kind == 5))
          fail($sformatf("write for rob %0d with ordered %0d, kind %0d", wr_tag, wr_ordered, stores[i].kind));
        if (measuring) begin
          if (measure_beats == 0) measure_first_write = cycle;
          measure_last_write = cycle;
          measure_beats++;
        end
      end
      if (rdone_valid) begin
        i = find_store(rdone_rob);
        if (i < 0) fail($sformatf("reads done for unknown rob %0d", rdone_rob));
        else begin
          if (stores[i].rdone_seen) fail($sformatf("second reads-done for rob %0d", rdone_rob));
          stores[i].rdone_seen = 1'b1;
        end
      end
      if (done_valid) begin
        i = find_store(done_rob);
        if (i < 0) fail($sformatf("done for unknown rob %0d", done_rob));
        else begin
          if (stores[i].done_seen) fail($sformatf("second done for rob %0d", done_rob));
          if (!stores[i].retired) fail($sformatf("done for rob %0d before retirement", done_rob));
          stores[i].done_seen = 1'b1;
          measure_last_done = cycle;
        end
      end
    end
  end

  // LOAD CHECK
  // An older store whose status is not yet known must block every line. The front may still
  // hold a killed store under the index of an unaccepted one for a few cycles.
  always @(posedge clk) begin
    if (!rst) begin
      automatic int oldest_unknown = -1;
      foreach (stores[i])
        if (oldest_unknown < 0 && !stores[i].killed && stores[i].accepted && stores[i].status_seen == 0)
          oldest_unknown = i;
      if (oldest_unknown >= 0 && !ldchk_block && 5'(ldchk_rob - rob_head) > 5'(stores[oldest_unknown].rob - rob_head) &&
          dut.front_busy && dut.rob_reg == stores[oldest_unknown].rob)
        fail($sformatf("load check passed an older store of unknown hull (rob %0d, load rob %0d, head %0d, state %0d, known %0d)",
                       stores[oldest_unknown].rob, ldchk_rob, rob_head, dut.state_reg, dut.hull_known_reg));
      if (ldchk_block) stat_blocks++;

      // An older store with a known hull must block every line it writes.
      foreach (stores[i])
        if (!ldchk_block && stores[i].accepted && !stores[i].killed && stores[i].status_seen &&
            !stores[i].done_seen && !(done_valid && done_rob == stores[i].rob) &&
            5'(stores[i].rob - rob_head) < 5'(ldchk_rob - rob_head) &&
            stores[i].lines.exists(64'(ldchk_line)))
          fail($sformatf("load check of line %h passed older store rob %0d that writes it", ldchk_line,
                         stores[i].rob));
        else if (ldchk_block && stores[i].lines.exists(64'(ldchk_line))) stat_line_blocks++;

      // corner counts inside the unit
      if (dut.state_reg == 4'd3 && dut.u_scan.done_reg && dut.u_scan.hit_reg && !dut.u_scan.m_in_line) stat_skipped_lines++;
      if (dut.state_reg == 4'd3 && dut.u_scan.done_reg && dut.u_scan.skip_reg && dut.u_scan.hit_reg) stat_misaligned++;
      if (dut.u_back.tail_beat && dut.u_back.beat_push) stat_tail_beats++;
      if (wr_valid && wr_ready && wr_two) stat_line_writes++;
      if (dut.leave && (dut.u_back.tag_valid || !dut.u_back.data_idle)) stat_reads_overlap++;
      if (dut.front_busy && !dut.u_back.data_idle) stat_front_overlap++;
      if (dut.state_reg == 4'd2 && dut.elem_reg && dut.u_back.data_state_reg == 2'd3) stat_element_overlap++;
      if (dut.u_element.el_ready && dut.u_element.el_active_reg && !dut.u_element.room_reg && dut.pairs_left != 0)
        stat_room_waits++;

      // A store that got MISS must not wait while no walk is in flight.
      if (oldest_waiting() >= 0 && walks_busy == 0 && !walk_done && !tlb_valid &&
          !(dut.elem_reg && !dut.u_lines.walk_wait_reg)) stuck_cycles++;
      else stuck_cycles = 0;
      if (stuck_cycles == 64) fail("store waits for translation with no walk in flight");
      if (store_idle && ldchk_block) fail("load check blocked with the store unit idle");
      ldchk_rob <= 5'($urandom_range(31));
      ldchk_line <= (PA_W - 6)'((PHYS_BASE + 64'($urandom_range(255)) * 4096 + 64'($urandom_range(4095))) >> 6);
      if (stores.size() > 0 && $urandom_range(1) == 0) begin
        automatic int pick = stores.size() - 1 - $urandom_range(stores.size() > 4 ? 3 : stores.size() - 1);
        automatic longint unsigned line;
        automatic int skip = $urandom_range(stores[pick].lines.size());
        if (stores[pick].lines.first(line)) begin
          while (skip > 0 && stores[pick].lines.next(line)) skip--;
          ldchk_line <= (PA_W - 6)'(line);
        end
      end
    end
  end

  // One run of count stores at one EEW, sent back to back with 20 cycles of memory latency.
  // A run checked against the target must write one beat in every cycle from its first
  // write to its last.
  task automatic measure(int eew_log, int count, bit checked);
    int waited = 0;
    measure_eew = eew_log;
    measure_beats = 0;
    measure_first_accept = 0;
    stores_total = stores.size() + count;
    while ((stores.size() < stores_total || stores_in_flight() != 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) fail($sformatf("measured stores at EEW %0d never finished", 8 << eew_log));
    $display(
        "MEASURE store_bw_%s_e%0d stores=%0d beats=%0d write_cycles=%0d beats_per_cycle=%.2f store_cycles=%0d stream_beats_per_cycle=%.2f memory_latency=%0d",
        measure_shape, 8 << eew_log, count, measure_beats, measure_last_write - measure_first_write + 1,
        real'(measure_beats) / real'(measure_last_write - measure_first_write + 1),
        measure_last_done - measure_first_accept,
        real'(measure_beats) / real'(measure_last_done - measure_first_accept), measure_latency);
    if (measure_shape == "strided" || measure_shape == "stride_zero") begin
      measure_elements = measure_shape == "stride_zero" ? 369 * count : (1024 >> eew_log) * count;
      $display("MEASURE store_elements_%s_e%0d stores=%0d elements=%0d cycles_per_element=%.2f", measure_shape,
               8 << eew_log, count, measure_elements,
               real'(measure_last_done - measure_first_accept) / real'(measure_elements));
    end
    if (checked && measure_beats != measure_last_write - measure_first_write + 1)
      fail($sformatf("%0d stores at EEW %0d wrote %0d beats in %0d cycles, below one beat a cycle", count,
                     8 << eew_log, measure_beats, measure_last_write - measure_first_write + 1));
    repeat (10) @(posedge clk);
  endtask

  // SEQUENCE
  initial begin
    int waited;
    int bad;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stores=%d", stores_total));
    if ($test$plusargs("no_kill")) kill_enable = 1'b0;
    only_elements = $test$plusargs("elements");
    if ($test$plusargs("segments")) begin
      only_segments = 1'b1;
      segment_odds = 20;
    end
    void'($value$plusargs("segment_odds=%d", segment_odds));
    streaming = $test$plusargs("stream");
    aligned_bases = $test$plusargs("aligned");
    long_stores = $test$plusargs("long");
    measuring = $test$plusargs("measure");
    void'($value$plusargs("kill_odds=%d", kill_odds));
    void'($value$plusargs("rf_latency=%d", rf_latency));
    if (rf_latency < 2 || rf_latency > RF_LAT_MAX + 1) fail($sformatf("rf_latency %0d out of range", rf_latency));
    void'($value$plusargs("walk_min=%d", walk_min));
    if ($test$plusargs("no_background")) background_walks = 1'b0;
    void'($value$plusargs("walks_expect=%d", walks_expect));
    void'($value$plusargs("walk_max=%d", walk_max));
    void'($value$plusargs("machine_odds=%d", machine_odds));
    if (machine_odds > 0) mem_add_range(TOP_PA, 4096);
    void'($urandom(seed));
    for (int p = 0; p < 64; p++) for (int w = 0; w < 32; w++) rf[p][32*w+:32] = $urandom();
    // index registers per index EEW: offsets below 32 KiB, mostly multiples of 8
    for (int w = 0; w < 4; w++)
      for (int p = idx_preg_base[w]; p < idx_preg_base[w] + 8; p++)
        for (int j = 0; j < (128 >> w); j++) begin
          automatic longint unsigned value = $urandom_range(w == 0 ? 31 : 4095) * 8;
          if ($urandom_range(63) == 0) value = value + $urandom_range(7);
          if (w == 3 && machine_odds > 0 && $urandom_range(39) == 0) value = value + FAR_OFFSET;
          for (int k = 0; k < (1 << w); k++) rf[p][8*((j << w)+k)+:8] = value[8*k+:8];
        end
    // sparse masks leave whole lines without an active element
    for (int p = 60; p < 64; p++) for (int b = 0; b < 1024; b++) rf[p][b] = $urandom_range(47) == 0;
    for (int p = 0; p < PAGES; p++) begin
      automatic int pick = $urandom_range(31);
      page_kind[p] = pick == 0 ? 2'd2 : (pick < 3 ? 2'd1 : 2'd0);
      page_cached[p] = $urandom_range(1);
    end
    ldchk_rob = 0;
    ldchk_line = 0;
    if (measuring) begin
      stores_total = 0;
      kill_enable = 1'b0;
      background_walks = 1'b0;
      void'($value$plusargs("measure_shape=%s", measure_shape));
      void'($value$plusargs("measure_latency=%d", measure_latency));
      l2.set_fixed(measure_latency);
      for (int p = 0; p < PAGES; p++) begin
        page_kind[p] = 2'd0;
        page_cached[p] = 1'b1;
      end
    end

    repeat (4) @(posedge clk);
    rst <= 1'b0;

    // reset in mid-traffic: stores in flight are abandoned and their bytes become unknown
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      repeat (reset_at) @(posedge clk);
      rst <= 1'b1;
      // the checks of this edge still see the stores in flight
      @(negedge clk);
      foreach (stores[i])
        if (!stores[i].killed && !stores[i].done_seen) begin
          mark_unknown(stores[i]);
          stores[i].killed = 1'b1;
        end
      repeat (3) @(posedge clk);
      foreach (stores[i])
        if (!stores[i].killed && !stores[i].done_seen) begin
          mark_unknown(stores[i]);
          stores[i].killed = 1'b1;
        end
      rst <= 1'b0;
      stat_resets++;
    end

    if (measuring) begin
      automatic string target = "all";
      void'($value$plusargs("measure_target=%s", target));
      if (measure_shape == "stride_zero") begin
        measure(0, 1, 1'b0);
      end else begin
        for (int eew_log = 0; eew_log < 4; eew_log++) begin
          measure(eew_log, 1, target != "none");
          measure(eew_log, 4, target == "all");
        end
      end
    end

    waited = 0;
    while ((stores.size() < stores_total || stores_in_flight() != 0) && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (stores_in_flight() != 0) fail($sformatf("%0d stores never finished", stores_in_flight()));
    if (!store_idle || !axi_idle) fail("units not idle at the end");
    foreach (stores[i]) if (!stores[i].killed && (!stores[i].status_seen || !stores[i].rdone_seen))
      fail($sformatf("rob %0d: status %0d reads-done %0d", stores[i].rob, stores[i].status_seen, stores[i].rdone_seen));

    bad = 0;
    for (int p = 0; p < (machine_odds > 0 ? FRAMES + 1 : PAGES); p++)
      for (longint unsigned a = frame_base(p); a < frame_base(p) + 4096; a++) begin
        automatic bit [7:0] expect_byte = ref_image.exists(a) ? ref_image[a] : 8'h00;
        automatic bit either = 1'b0;
        automatic bit [7:0] choices[$];
        if (either_bytes.exists(a)) choices = either_bytes[a];
        foreach (choices[j]) if (choices[j] == mem_read_byte(a)) either = 1'b1;
        if (mem_read_byte(a) !== expect_byte && !unknown_bytes.exists(a) && !either) begin
          if (bad < 10) fail($sformatf("memory %h: %h expected %h", a, mem_read_byte(a), expect_byte));
          bad++;
        end
      end
    if (bad != 0) fail($sformatf("%0d bytes differ from the reference", bad));

    $display("unit %0d, whole %0d, mask %0d, strided %0d, unordered %0d, ordered %0d, segment %0d (traps at a later field %0d)",
             stat_kinds[0], stat_kinds[1], stat_kinds[2], stat_kinds[3], stat_kinds[4], stat_kinds[5], stat_segments,
             stat_field_traps);
    $display("stores %0d, traps %0d, killed %0d, writes %0d, load-check blocks %0d (%0d on a written line), walk races %0d, other walks %0d, resets %0d\nfaulting lines skipped %0d, misaligned traps %0d, tail beats %0d, traps outside Sv39 %0d",
             stores.size(), stat_traps, stat_killed, stat_writes, stat_blocks, stat_line_blocks, stat_walk_race,
             stat_background, stat_resets, stat_skipped_lines, stat_misaligned, stat_tail_beats,
             stat_outside);
    $display("line writes %0d, stores reading behind an older one %0d, cycles translating beside a data phase %0d",
             stat_line_writes, stat_reads_overlap, stat_front_overlap);
    $display("status reports of a store killed a cycle before %0d", stat_late_status);
    $display("cycles translating an element store beside an element data phase %0d, waiting for request RAM entries %0d",
             stat_element_overlap, stat_room_waits);
    $display("walks in flight at most %0d", walks_peak);
    $display("M-mode stores %0d, access faults at or above 2^PA_W %0d", stat_machine, stat_far);
    if (walks_peak < walks_expect) fail($sformatf("at most %0d walks in flight, %0d expected", walks_peak, walks_expect));
    if (!measuring && (stat_writes < 200 || stat_traps == 0)) fail("too little traffic to judge");
    if (only_segments && stat_field_traps == 0) fail("no trap at a field above the first");
    if (machine_odds > 0 && stat_far == 0) fail("no M-mode store faulted at or above 2^PA_W");
    if (errors == 0) $display("PASS tb_store seed %0d", seed);
    else begin
      $display("FAIL tb_store seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_store: timeout");
    $fatal(1);
  end

endmodule
