// Test of the bus error checker against a model of the port, with faults.
module tb_error_chk;

  localparam int PA_W = 48;
  localparam longint unsigned BASE = 64'h8000_0000;
  localparam int PHASE_CYCLES = 4000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  int errors = 0;

  // AXI
  reg             arvalid_q = 1'b0;
  wire            m_axi_arvalid = arvalid_q && !rst;
  wire            m_axi_arready;
  reg  [     5:0] m_axi_arid = 0;
  reg  [PA_W-1:0] m_axi_araddr = 0;
  reg  [     7:0] m_axi_arlen = 0;
  wire            m_axi_rvalid;
  wire            m_axi_rready = 1'b1;
  wire [     5:0] m_axi_rid;
  wire [   255:0] m_axi_rdata;
  wire [     1:0] m_axi_rresp;
  wire            m_axi_rlast;
  reg             awvalid_q = 1'b0;
  reg             wvalid_q = 1'b0;
  wire            m_axi_awvalid = awvalid_q && !rst;
  wire            m_axi_awready;
  reg  [     3:0] m_axi_awid = 0;
  reg  [PA_W-1:0] m_axi_awaddr = 0;
  wire            m_axi_wvalid = wvalid_q && !rst;
  reg  [   255:0] m_axi_wdata = 0;
  wire            m_axi_wready;
  wire            m_axi_bvalid;
  wire            m_axi_bready = 1'b1;
  wire [     3:0] m_axi_bid;
  wire [     1:0] m_axi_bresp;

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
      .s_axi_arsize (3'd5),
      .s_axi_arburst(2'b01),
      .s_axi_arlock (1'b0),
      .s_axi_arcache(4'b0011),
      .s_axi_arprot (3'b000),
      .s_axi_arqos  (4'd0),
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
      .s_axi_awlen  (8'd0),
      .s_axi_awsize (3'd5),
      .s_axi_awburst(2'b01),
      .s_axi_awlock (1'b0),
      .s_axi_awcache(4'b0011),
      .s_axi_awprot (3'b000),
      .s_axi_awqos  (4'd0),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (32'hffff_ffff),
      .s_axi_wlast  (1'b1),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp)
  );

  // MASTER
  // Reads on free IDs, single-beat writes on four IDs, several per ID.
  bit [63:0] read_busy = 0;
  int writes_open[16];
  bit traffic_on = 1'b1;

  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (rst) begin
      arvalid_q <= 1'b0;
      awvalid_q <= 1'b0;
      wvalid_q  <= 1'b0;
      read_busy = 0;
      foreach (writes_open[id]) writes_open[id] = 0;
    end else begin
      if (r_fire && m_axi_rlast) read_busy[m_axi_rid] = 1'b0;
      if (m_axi_arvalid && m_axi_arready) arvalid_q <= 1'b0;
      if (m_axi_awvalid && m_axi_awready) awvalid_q <= 1'b0;
      if (m_axi_wvalid && m_axi_wready) wvalid_q <= 1'b0;
      if (b_fire) writes_open[m_axi_bid]--;

      if (traffic_on && (!m_axi_arvalid || m_axi_arready) && $urandom_range(1) == 0) begin
        int id;
        id = $urandom_range(63);
        if (!read_busy[id]) begin
          read_busy[id] = 1'b1;
          m_axi_arid   <= 6'(id);
          m_axi_arlen  <= 8'($urandom_range(1));
          m_axi_araddr <= PA_W'(BASE + 64 * $urandom_range(255));
          arvalid_q    <= 1'b1;
        end
      end
      if (traffic_on && !m_axi_awvalid && !m_axi_wvalid && $urandom_range(2) == 0) begin
        int id;
        longint unsigned addr;
        id   = $urandom_range(3);
        addr = BASE + 32 * $urandom_range(511);
        writes_open[id]++;
        m_axi_wdata  <= {8{$urandom}};
        m_axi_awid   <= 4'(id);
        m_axi_awaddr <= PA_W'(addr);
        awvalid_q    <= 1'b1;
        wvalid_q     <= 1'b1;
      end
    end
  end


  // PORT MODEL
  // Follows the rules of the bus error port, and breaks one of them when
  // told to.
  typedef enum int {
    FAULT_NONE,
    FAULT_DROP,
    FAULT_ADDRESS,
    FAULT_WRAP,
    FAULT_CLEAR,
    FAULT_WRITE_FIRST
  } fault_t;

  fault_t          fault = FAULT_NONE;
  reg              m_error_valid = 1'b0;
  reg              m_error_write = 1'b0;
  reg   [PA_W-1:0] m_error_addr = 0;
  reg   [     7:0] m_error_count = 0;
  wire             s_error_clear;
  int              reported = 0;  // errors of the pulse on the port
  bit              read_error   [64];
  longint unsigned read_addr    [64];
  longint unsigned write_addrs  [16][$];

  always @(posedge clk) begin
    if (rst) begin
      m_error_valid <= 1'b0;
      m_error_count <= 0;
      reported = 0;
      foreach (read_error[id]) read_error[id] = 1'b0;
      foreach (write_addrs[id]) write_addrs[id].delete();
    end else begin
      bit read_now;
      bit write_now;
      int next_count;
      read_now  = r_fire && m_axi_rlast && (read_error[m_axi_rid] || m_axi_rresp != 0);
      write_now = b_fire && m_axi_bresp != 0;
      if (r_fire) read_error[m_axi_rid] = !m_axi_rlast && (read_error[m_axi_rid] || m_axi_rresp != 0);

      if (s_error_clear && fault != FAULT_CLEAR) next_count = reported;
      else if (s_error_clear) next_count = 0;
      else next_count = m_error_count + reported;
      if (next_count > 255) next_count = fault == FAULT_WRAP ? next_count % 256 : 255;
      m_error_count <= 8'(next_count);

      m_error_valid <= (read_now || write_now) && !(fault == FAULT_DROP && $urandom_range(3) == 0);
      if (read_now && !(write_now && fault == FAULT_WRITE_FIRST)) begin
        m_error_write <= 1'b0;
        m_error_addr  <= PA_W'(read_addr[m_axi_rid]) ^ (fault == FAULT_ADDRESS ? 48'h20 : 48'h0);
      end else begin
        m_error_write <= 1'b1;
        m_error_addr  <= PA_W'(write_addrs[m_axi_bid][0]);
      end
      reported = int'(read_now) + int'(write_now);
      if (b_fire) void'(write_addrs[m_axi_bid].pop_front());
      if (m_axi_arvalid && m_axi_arready) read_addr[m_axi_arid] = m_axi_araddr;
      if (m_axi_awvalid && m_axi_awready) write_addrs[m_axi_awid].push_back(m_axi_awaddr);
    end
  end

  bv_error_chk #(
      .PA_W(PA_W)
  ) chk (
      .clk          (clk),
      .rst          (rst),
      .m_error_valid(m_error_valid),
      .m_error_write(m_error_write),
      .m_error_addr (m_error_addr),
      .m_error_count(m_error_count),
      .s_error_clear(s_error_clear)
  );

  // PHASES
  task automatic run_phase(fault_t phase_fault, int read_permille, int write_permille,
                           int clear_permille);
    int seen = chk.errors;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    fault = phase_fault;
    l2.error_read_permille = read_permille;
    l2.error_write_permille = write_permille;
    chk.clear_permille = clear_permille;
    rst = 1'b0;
    repeat (PHASE_CYCLES) @(posedge clk);
    traffic_on = 1'b0;
    repeat (400) @(posedge clk);
    traffic_on = 1'b1;
    if (phase_fault == FAULT_NONE && chk.errors != seen) begin
      $display("FAIL: %0d mismatches on a correct port (%0d, %0d, %0d)", chk.errors - seen,
               read_permille, write_permille, clear_permille);
      errors++;
    end
    if (phase_fault != FAULT_NONE && chk.errors == seen) begin
      $display("FAIL: fault %s missed", phase_fault.name());
      errors++;
    end
    if (phase_fault != FAULT_NONE)
      $display("caught: %s (%0d mismatches)", phase_fault.name(), chk.errors - seen);
  endtask

  initial begin
    run_phase(FAULT_NONE, 100, 100, 0);
    run_phase(FAULT_NONE, 300, 300, 30);
    run_phase(FAULT_NONE, 950, 950, 0);
    run_phase(FAULT_NONE, 600, 0, 500);
    // reset while errors are outstanding
    l2.error_read_permille  = 500;
    l2.error_write_permille = 500;
    repeat (37) @(posedge clk);
    run_phase(FAULT_NONE, 500, 500, 20);
    if (chk.saturated_cycles == 0 || chk.double_reports == 0 || chk.clears_with_error == 0) begin
      $display("FAIL: no saturation, double report or clear beside a report (%0d, %0d, %0d)",
               chk.saturated_cycles, chk.double_reports, chk.clears_with_error);
      errors++;
    end
    chk.report();
    chk.report_as_error = 1'b0;
    run_phase(FAULT_DROP, 300, 300, 0);
    run_phase(FAULT_ADDRESS, 300, 0, 0);
    run_phase(FAULT_WRAP, 950, 950, 0);
    run_phase(FAULT_CLEAR, 600, 600, 200);
    run_phase(FAULT_WRITE_FIRST, 600, 600, 0);
    l2.report();
    if (errors == 0) $display("PASS tb_error_chk");
    else $display("FAIL tb_error_chk: %0d errors", errors);
    $finish;
  end

endmodule
