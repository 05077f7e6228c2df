// Protocol checks on the AXI4 master port of the unit.
//
// Port names follow bv_vpu, so the checker can be bound to the top with (.*).
// UNIQUE_READ_IDS relaxes the unit's own rule for testbenches that drive
// other masters through bv_l2_model, and WRITE_BEATS_MAX = 1 holds a master
// to single-beat writes. Writes may share an ID while earlier ones await B.
// Which writes may do so depends on the bytes they write, and the reference
// model checks that, so this checker only bounds the writes awaiting B.
module bv_axi_chk #(
    parameter PA_W            = 48,
    parameter WRITE_BEATS_MAX = 2,
    parameter UNIQUE_READ_IDS = 1
) (
    input wire clk,
    input wire rst,

    input wire            m_axi_arvalid,
    input wire            m_axi_arready,
    input wire [     5:0] m_axi_arid,
    input wire [PA_W-1:0] m_axi_araddr,
    input wire [     7:0] m_axi_arlen,
    input wire [     2:0] m_axi_arsize,
    input wire [     1:0] m_axi_arburst,
    input wire            m_axi_arlock,
    input wire [     3:0] m_axi_arcache,
    input wire [     2:0] m_axi_arprot,
    input wire [     3:0] m_axi_arqos,
    input wire            m_axi_rvalid,
    input wire            m_axi_rready,
    input wire [     5:0] m_axi_rid,
    input wire [   255:0] m_axi_rdata,
    input wire [     1:0] m_axi_rresp,
    input wire            m_axi_rlast,
    input wire            m_axi_awvalid,
    input wire            m_axi_awready,
    input wire [     3:0] m_axi_awid,
    input wire [PA_W-1:0] m_axi_awaddr,
    input wire [     7:0] m_axi_awlen,
    input wire [     2:0] m_axi_awsize,
    input wire [     1:0] m_axi_awburst,
    input wire            m_axi_awlock,
    input wire [     3:0] m_axi_awcache,
    input wire [     2:0] m_axi_awprot,
    input wire [     3:0] m_axi_awqos,
    input wire            m_axi_wvalid,
    input wire            m_axi_wready,
    input wire [   255:0] m_axi_wdata,
    input wire [    31:0] m_axi_wstrb,
    input wire            m_axi_wlast,
    input wire            m_axi_bvalid,
    input wire            m_axi_bready,
    input wire [     3:0] m_axi_bid,
    input wire [     1:0] m_axi_bresp
);

  // A testbench that provokes failures on purpose clears report_as_error and
  // counts them instead.
  bit report_as_error = 1'b1;
  int unsigned failures = 0;
  string first_failure = "";

  function automatic void failed(string name);
    if (first_failure == "") first_failure = name;
    failures++;
    if (report_as_error) $error("axi: %s failed", name);
  endfunction

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // OUTSTANDING TRANSACTIONS
  reg [7:0] read_count[64];
  reg [1:0] read_beats_left[64];
  reg [63:0] read_busy;
  localparam int WRITES_MAX = 16;  // writes awaiting B
  reg [4:0] write_count[16];
  reg [15:0] write_busy;
  int writes_open;
  reg [7:0] aw_len_queue[$];  // AW accepted, W burst not finished
  reg [4:0] w_early;  // W bursts finished before their AW
  reg [1:0] w_beat;
  reg rst_last = 1'b1;
  reg aw_held = 1'b0;  // AW offered last cycle and not taken
  reg w_held = 1'b0;

  wire aw_new = m_axi_awvalid && !aw_held;
  wire w_new_burst = m_axi_wvalid && !w_held && w_beat == 0;
  reg [7:0] w_len;
  reg aw_waiting;

  always @* begin
    aw_waiting = aw_len_queue.size() > 0;
    w_len = aw_waiting ? aw_len_queue[0] : m_axi_awlen;
    for (int id = 0; id < 64; id++) read_busy[id] = read_count[id] != 0;
    writes_open = 0;
    for (int id = 0; id < 16; id++) begin
      write_busy[id] = write_count[id] != 0;
      writes_open += write_count[id];
    end
  end

  always @(posedge clk) begin
    rst_last <= rst;
    aw_held  <= !rst && m_axi_awvalid && !m_axi_awready;
    w_held   <= !rst && m_axi_wvalid && !m_axi_wready;
    if (rst) begin
      for (int id = 0; id < 64; id++) read_count[id] <= 0;
      for (int id = 0; id < 16; id++) write_count[id] <= 0;
      w_early    <= 0;
      w_beat     <= 0;
      aw_len_queue.delete();
    end else begin
      for (int id = 0; id < 64; id++)
      read_count[id] <= read_count[id] + (ar_fire && m_axi_arid == id ? 8'd1 : 8'd0) -
            (r_fire && m_axi_rlast && m_axi_rid == id ? 8'd1 : 8'd0);
      if (r_fire) read_beats_left[m_axi_rid] <= read_beats_left[m_axi_rid] - 1'b1;
      if (ar_fire) read_beats_left[m_axi_arid] <= m_axi_arlen[1:0] + 1'b1;

      for (int id = 0; id < 16; id++)
      write_count[id] <= write_count[id] + (aw_fire && m_axi_awid == id ? 5'd1 : 5'd0) -
            (b_fire && m_axi_bid == id && write_count[id] != 0 ? 5'd1 : 5'd0);

      // W may finish in the cycle of its AW, ahead of the AW handshake
      if (w_fire) w_beat <= m_axi_wlast ? 2'd0 : w_beat + 1'b1;
      if (aw_waiting) begin
        if (w_fire && m_axi_wlast) void'(aw_len_queue.pop_front());
        if (aw_fire) aw_len_queue.push_back(m_axi_awlen);
      end else if (aw_fire && !(w_fire && m_axi_wlast)) begin
        if (w_early != 0) w_early <= w_early - 1'b1;
        else aw_len_queue.push_back(m_axi_awlen);
      end else if (!aw_fire && w_fire && m_axi_wlast) begin
        w_early <= w_early + 1'b1;
      end
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) rst || rst_last |-> !m_axi_arvalid && !m_axi_awvalid &&
                   !m_axi_wvalid)
  else failed("a_reset_quiet");

  // KNOWN CONTROL
  a_valid_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}
  ))
  else failed("a_valid_known");
  a_ar_known :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> !$isunknown(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else failed("a_ar_known");
  a_aw_known :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> !$isunknown(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else failed("a_aw_known");
  a_w_known :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |-> !$isunknown(
      {m_axi_wstrb, m_axi_wlast}
  ))
  else failed("a_w_known");

  // HANDSHAKES HOLD UNTIL READY
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache}
  ))
  else failed("a_ar_stable");
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache}
  ))
  else failed("a_aw_stable");
  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else failed("a_w_stable");
  a_r_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_rvalid && !m_axi_rready |=>
      m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ))
  else failed("a_r_stable");
  a_b_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_bvalid && !m_axi_bready |=>
      m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ))
  else failed("a_b_stable");

  // REQUEST FIELDS
  a_ar_fields :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |->
      m_axi_arlen <= 1 && m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && !m_axi_arlock && m_axi_arqos == 0)
  else failed("a_ar_fields");
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |->
      m_axi_araddr[4:0] == 0 && (m_axi_arlen == 0 || m_axi_araddr[5] == 1'b0))
  else failed("a_ar_aligned");
  a_aw_fields :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      m_axi_awlen < WRITE_BEATS_MAX && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && !m_axi_awlock && m_axi_awqos == 0)
  else failed("a_aw_fields");
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      m_axi_awaddr[4:0] == 0 && (m_axi_awlen == 0 || m_axi_awaddr[5] == 1'b0))
  else failed("a_aw_aligned");

  // IDS
  a_read_id_free :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && UNIQUE_READ_IDS != 0 |->
      !read_busy[m_axi_arid])
  else failed("a_read_id_free");
  a_write_limit :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> writes_open < WRITES_MAX ||
      b_fire)
  else failed("a_write_limit");

  // RESPONSES MATCH REQUESTS
  a_r_expected :
  assert property (@(posedge clk) disable iff (rst) m_axi_rvalid |-> read_busy[m_axi_rid])
  else failed("a_r_expected");
  a_r_last :
  assert property (@(posedge clk) disable iff (rst) m_axi_rvalid && UNIQUE_READ_IDS != 0 |->
      m_axi_rlast == (read_beats_left[m_axi_rid] == 1))
  else failed("a_r_last");
  a_b_expected :
  assert property (@(posedge clk) disable iff (rst) m_axi_bvalid |-> write_busy[m_axi_bid])
  else failed("a_b_expected");

  // WRITE DATA AFTER ITS ADDRESS
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |-> aw_waiting && w_early == 0 ||
      m_axi_awvalid)
  else failed("a_w_after_aw");
  a_w_last :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |->
      m_axi_wlast == (w_beat == w_len[1:0]))
  else failed("a_w_last");

  // AW AND W RISE TOGETHER
  // A write that is already half taken must finish before the next one is
  // offered, so a new AW or a new W burst never appears alone.
  a_aw_with_w :
  assert property (@(posedge clk) disable iff (rst) aw_new |-> w_new_burst)
  else failed("a_aw_with_w");
  a_w_with_aw :
  assert property (@(posedge clk) disable iff (rst) w_new_burst |-> aw_new)
  else failed("a_w_with_aw");

endmodule
