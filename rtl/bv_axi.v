// Stub of bv_axi: final ports, placeholder body.
`include "bv_defs.vh"

module bv_axi #(
    parameter PA_W = 48
) (
  input wire clk,
  input wire rst,
  input wire s_kill,
  input wire [31:0] s_kill_mask,
  input wire s_rd_valid,
  output wire s_rd_ready,
  input wire [PA_W-1:0] s_rd_addr,
  input wire s_rd_two,
  input wire [4:0] s_rd_rob,
  output wire m_rd_valid,
  input wire m_rd_ready,
  output wire [255:0] m_rd_data,
  input wire s_wr_valid,
  output wire s_wr_ready,
  input wire [PA_W-1:0] s_wr_addr,
  input wire [255:0] s_wr_data,
  input wire [31:0] s_wr_strb,
  input wire [4:0] s_wr_tag,
  output wire m_wr_done_valid,
  output wire [4:0] m_wr_done_tag,
  output wire m_axi_arvalid,
  input wire m_axi_arready,
  output wire [5:0] m_axi_arid,
  output wire [PA_W-1:0] m_axi_araddr,
  output wire [7:0] m_axi_arlen,
  output wire [2:0] m_axi_arsize,
  output wire [1:0] m_axi_arburst,
  output wire m_axi_arlock,
  output wire [3:0] m_axi_arcache,
  output wire [2:0] m_axi_arprot,
  output wire [3:0] m_axi_arqos,
  input wire m_axi_rvalid,
  output wire m_axi_rready,
  input wire [5:0] m_axi_rid,
  input wire [255:0] m_axi_rdata,
  input wire [1:0] m_axi_rresp,
  input wire m_axi_rlast,
  output wire m_axi_awvalid,
  input wire m_axi_awready,
  output wire [3:0] m_axi_awid,
  output wire [PA_W-1:0] m_axi_awaddr,
  output wire [7:0] m_axi_awlen,
  output wire [2:0] m_axi_awsize,
  output wire [1:0] m_axi_awburst,
  output wire m_axi_awlock,
  output wire [3:0] m_axi_awcache,
  output wire [2:0] m_axi_awprot,
  output wire [3:0] m_axi_awqos,
  output wire m_axi_wvalid,
  input wire m_axi_wready,
  output wire [255:0] m_axi_wdata,
  output wire [31:0] m_axi_wstrb,
  output wire m_axi_wlast,
  input wire m_axi_bvalid,
  output wire m_axi_bready,
  input wire [3:0] m_axi_bid,
  input wire [1:0] m_axi_bresp,
  output wire m_idle
);

  assign s_rd_ready = 0;
  assign m_rd_valid = 0;
  assign m_rd_data = 0;
  assign s_wr_ready = 0;
  assign m_wr_done_valid = 0;
  assign m_wr_done_tag = 0;
  assign m_axi_arvalid = 0;
  assign m_axi_arid = 0;
  assign m_axi_araddr = 0;
  assign m_axi_arlen = 0;
  assign m_axi_arsize = 0;
  assign m_axi_arburst = 0;
  assign m_axi_arlock = 0;
  assign m_axi_arcache = 0;
  assign m_axi_arprot = 0;
  assign m_axi_arqos = 0;
  assign m_axi_rready = 0;
  assign m_axi_awvalid = 0;
  assign m_axi_awid = 0;
  assign m_axi_awaddr = 0;
  assign m_axi_awlen = 0;
  assign m_axi_awsize = 0;
  assign m_axi_awburst = 0;
  assign m_axi_awlock = 0;
  assign m_axi_awcache = 0;
  assign m_axi_awprot = 0;
  assign m_axi_awqos = 0;
  assign m_axi_wvalid = 0;
  assign m_axi_wdata = 0;
  assign m_axi_wstrb = 0;
  assign m_axi_wlast = 0;
  assign m_axi_bready = 0;
  assign m_idle = 1'b1;

endmodule
