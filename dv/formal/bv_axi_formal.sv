`include "bv_defs.vh"

module bv_axi_formal #(
    parameter PA_W = 8
) (
    input wire            clk,
    input wire            rst,
    input wire            s_kill,
    input wire [    31:0] s_kill_mask,
    input wire            s_rd_valid,
    input wire [PA_W-1:0] s_rd_addr,
    input wire            s_rd_two,
    input wire [     4:0] s_rd_rob,
    input wire            m_rd_ready,
    input wire            s_wr_valid,
    input wire [PA_W-1:0] s_wr_addr,
    input wire [   255:0] s_wr_data,
    input wire [    31:0] s_wr_strb,
    input wire [     4:0] s_wr_tag,
    input wire            s_wr_two,
    input wire            s_wr_ordered,
    input wire            s_error_clear,
    input wire            m_axi_arready,
    input wire            m_axi_rvalid,
    input wire [     5:0] m_axi_rid,
    input wire [   255:0] m_axi_rdata,
    input wire [     1:0] m_axi_rresp,
    input wire            m_axi_rlast,
    input wire            m_axi_awready,
    input wire            m_axi_wready,
    input wire            m_axi_bvalid,
    input wire [     3:0] m_axi_bid,
    input wire [     1:0] m_axi_bresp
);

  // RESET
  // The first cycle is a reset, and later resets are left to the solver.
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire            unit_rst = rst | ~started_reg;

  // UNIT
  wire            s_rd_ready;
  wire            m_rd_valid;
  wire [   255:0] m_rd_data;
  wire            s_wr_ready;
  wire            m_wr_done_valid;
  wire [     4:0] m_wr_done_tag;
  wire            m_wr_done_two;
  wire            m_axi_arvalid;
  wire [     5:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire [     7:0] m_axi_arlen;
  wire [     2:0] m_axi_arsize;
  wire [     1:0] m_axi_arburst;
  wire            m_axi_arlock;
  wire [     3:0] m_axi_arcache;
  wire [     2:0] m_axi_arprot;
  wire [     3:0] m_axi_arqos;
  wire            m_axi_rready;
  wire            m_axi_awvalid;
  wire [     3:0] m_axi_awid;
  wire [PA_W-1:0] m_axi_awaddr;
  wire [     7:0] m_axi_awlen;
  wire [     2:0] m_axi_awsize;
  wire [     1:0] m_axi_awburst;
  wire            m_axi_awlock;
  wire [     3:0] m_axi_awcache;
  wire [     2:0] m_axi_awprot;
  wire [     3:0] m_axi_awqos;
  wire            m_axi_wvalid;
  wire [   255:0] m_axi_wdata;
  wire [    31:0] m_axi_wstrb;
  wire            m_axi_wlast;
  wire            m_axi_bready;
  wire            m_idle;
  wire            m_error_valid;
  wire            m_error_write;
  wire [PA_W-1:0] m_error_addr;
  wire [     7:0] m_error_count;

  bv_axi #(
      .PA_W(PA_W)
  ) u_axi (
      .clk            (clk),
      .rst            (unit_rst),
      .s_kill         (s_kill),
      .s_kill_mask    (s_kill_mask),
      .s_rd_valid     (s_rd_valid),
      .s_rd_ready     (s_rd_ready),
      .s_rd_addr      (s_rd_addr),
      .s_rd_two       (s_rd_two),
      .s_rd_rob       (s_rd_rob),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_data      (m_rd_data),
      .s_wr_valid     (s_wr_valid),
      .s_wr_ready     (s_wr_ready),
      .s_wr_addr      (s_wr_addr),
      .s_wr_data      (s_wr_data),
      .s_wr_strb      (s_wr_strb),
      .s_wr_tag       (s_wr_tag),
      .s_wr_two       (s_wr_two),
      .s_wr_ordered   (s_wr_ordered),
      .m_wr_done_valid(m_wr_done_valid),
      .m_wr_done_tag  (m_wr_done_tag),
      .m_wr_done_two  (m_wr_done_two),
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
      .m_idle         (m_idle)
  );

  // REACHABILITY
  reg taken_last_reg;
  reg [1:0] running_reg;
  reg [`BV_WRITE_IDS-1:0] write_seen_reg;  // an AW went out on the ID and its B has not come

  always @(posedge clk) begin
    if (unit_rst) begin
      write_seen_reg <= {`BV_WRITE_IDS{1'b0}};
    end else begin
      if (m_axi_bvalid && m_axi_bready) begin
        write_seen_reg[m_axi_bid[`BV_AXI_WID_W-1:0]] <= 1'b0;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        write_seen_reg[m_axi_awid[`BV_AXI_WID_W-1:0]] <= 1'b1;
      end
    end
    taken_last_reg <= m_rd_valid && m_rd_ready && !unit_rst;
    running_reg <= unit_rst ? 2'd0 : (running_reg == 2'd3) ? 2'd3 : running_reg + 2'd1;
  end

  c_two_beats :
  cover property (@(posedge clk) !unit_rst && taken_last_reg && m_rd_valid && m_rd_ready);
  c_write_done :
  cover property (@(posedge clk) !unit_rst && m_wr_done_valid);
  c_line_done :
  cover property (@(posedge clk) !unit_rst && m_wr_done_valid && m_wr_done_two);
  c_killed_beat :
  cover property (@(posedge clk) !unit_rst && s_kill && m_axi_rvalid && m_axi_rready);
  c_same_id :
  cover property (@(posedge clk) !unit_rst && m_axi_awvalid && m_axi_awready &&
      write_seen_reg[m_axi_awid[`BV_AXI_WID_W-1:0]]);
  c_read_error :
  cover property (@(posedge clk) !unit_rst && m_error_valid && !m_error_write);
  c_reads_full :
  cover property (@(posedge clk) !unit_rst && running_reg == 2'd3 && !s_rd_ready && !m_axi_arvalid);

endmodule
