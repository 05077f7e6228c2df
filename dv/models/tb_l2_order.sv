// Test of the L2 model's write order: in order on one ID, any order across IDs.
module tb_l2_order;

  import bv_mem_pkg::*;

  localparam int PA_W = 48;
  localparam longint unsigned BASE = 64'h8000_0000;
  localparam int IDS = 4;
  localparam int WRITES = 3000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  int errors = 0;
  longint unsigned cycle = 0;

  reg             awvalid_q = 1'b0;
  wire            m_axi_awvalid = awvalid_q && !rst;
  wire            m_axi_awready;
  reg  [     3:0] m_axi_awid = 0;
  reg  [PA_W-1:0] m_axi_awaddr = 0;
  reg             wvalid_q = 1'b0;
  wire            m_axi_wvalid = wvalid_q && !rst;
  wire            m_axi_wready;
  reg  [   255:0] m_axi_wdata = 0;
  wire            m_axi_bvalid;
  wire [     3:0] m_axi_bid;
  wire [     1:0] m_axi_bresp;
  wire            m_axi_arready;
  wire            m_axi_rvalid;
  wire [     5:0] m_axi_rid;
  wire [   255:0] m_axi_rdata;
  wire [     1:0] m_axi_rresp;
  wire            m_axi_rlast;

  bv_l2_model #(
      .PA_W(PA_W)
  ) l2 (
      .clk          (clk),
      .rst          (rst),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(m_axi_arready),
      .s_axi_arid   (6'd0),
      .s_axi_araddr (48'd0),
      .s_axi_arlen  (8'd0),
      .s_axi_arsize (3'd5),
      .s_axi_arburst(2'b01),
      .s_axi_arlock (1'b0),
      .s_axi_arcache(4'b0011),
      .s_axi_arprot (3'b000),
      .s_axi_arqos  (4'd0),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (1'b1),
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
      .s_axi_bready (1'b1),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp)
  );

  // MASTER
  // Each ID writes its own beat, so the memory at a B response shows which of
  // the ID's writes the L2 performed last. Every write carries its sequence
  // number.
  typedef struct {
    longint unsigned seq;
    bit [255:0]      data;
  } sent_t;

  sent_t           sent       [IDS][$];
  longint unsigned seq = 0;
  longint unsigned answered_seq = 0;
  int              answers = 0;
  int              passed = 0;  // B responses ahead of an older write's
  int              error_responses = 0;
  longint unsigned oldest_open;

  function automatic longint unsigned beat_of(int id);
    return BASE + 32 * id;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst) begin
      if (m_axi_awvalid && m_axi_awready) awvalid_q <= 1'b0;
      if (m_axi_wvalid && m_axi_wready) wvalid_q <= 1'b0;
      if (m_axi_bvalid) begin
        sent_t expected;
        bit [255:0] seen;
        if (sent[m_axi_bid].size() == 0) begin
          $display("FAIL: cycle %0d: B on ID %0d with no write open", cycle, m_axi_bid);
          errors++;
        end else begin
          expected = sent[m_axi_bid].pop_front();
          seen = mem_read_beat(beat_of(m_axi_bid));
          if (seen != expected.data) begin
            $display("FAIL: cycle %0d: B of write %0d on ID %0d, memory holds %h", cycle,
                     expected.seq, m_axi_bid, seen[31:0]);
            errors++;
          end
          oldest_open = seq;
          foreach (sent[id]) if (sent[id].size() != 0 && sent[id][0].seq < oldest_open)
            oldest_open = sent[id][0].seq;
          if (expected.seq > oldest_open) passed++;
          if (m_axi_bresp != 2'b00) error_responses++;
          answers++;
        end
      end
      if (!m_axi_awvalid && !m_axi_wvalid && seq < WRITES && $urandom_range(1) == 0) begin
        int id;
        sent_t write;
        id = $urandom_range(IDS - 1);
        write.seq = seq++;
        write.data = {8{32'(write.seq)}};
        sent[id].push_back(write);
        m_axi_awid   <= 4'(id);
        m_axi_awaddr <= PA_W'(beat_of(id));
        m_axi_wdata  <= write.data;
        awvalid_q    <= 1'b1;
        wvalid_q     <= 1'b1;
      end
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst = 1'b0;
    wait (answers == WRITES);
    l2.report();
    $display("%0d writes answered, %0d of them ahead of an older write on another ID", answers,
             passed);
    if (passed == 0 && !l2.fixed_mode) begin
      $display("FAIL: no write was performed ahead of an older one on another ID");
      errors++;
    end
    if ((error_responses != 0) != (l2.error_write_permille != 0)) begin
      $display("FAIL: %0d error responses at %0d per mille", error_responses,
               l2.error_write_permille);
      errors++;
    end
    if (errors == 0) $display("PASS tb_l2_order");
    else $display("FAIL tb_l2_order: %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $display("FAIL tb_l2_order: %0d of %0d writes answered at the time limit", answers, WRITES);
    $finish;
  end

endmodule
