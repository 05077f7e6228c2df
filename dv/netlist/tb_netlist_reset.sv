// Synthesized netlist of the vector unit started from unknown state, reset with idle inputs.
`timescale 1ns / 1ps

module tb_netlist_reset;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;

  logic clk = 1'b0;
  logic rst = 1'b1;
  int   errors = 0;

  // IDLE INPUTS
  wire          s_insn_ready;
  wire          m_status_valid;
  wire [   7:0] m_status_tag;
  wire          m_status_trap;
  wire [   4:0] m_status_cause;
  wire [  63:0] m_status_tval;
  wire [  10:0] m_status_vstart;
  wire          m_status_vl_valid;
  wire [  10:0] m_status_vl;
  wire          m_result_valid;
  wire [   7:0] m_result_tag;
  wire          m_result_fp;
  wire [  63:0] m_result_data;
  wire          m_result_vcfg;
  wire [  10:0] m_result_vl;
  wire [  63:0] m_result_vtype;
  wire          m_done_valid;
  wire [   7:0] m_done_tag;
  wire [   4:0] m_done_fflags;
  wire          m_done_vxsat;
  wire          idle;
  wire          m_ptw_valid;
  wire [   1:0] m_ptw_id;
  wire [  26:0] m_ptw_vpn;
  wire          m_ptw_store;
  wire [   1:0] m_ptw_priv;
  wire          m_ptw_sum;
  wire          m_ptw_mxr;
  wire          s_flush_ready;
  wire          m_axi_arvalid;
  wire [   5:0] m_axi_arid;
  wire [  47:0] m_axi_araddr;
  wire [   7:0] m_axi_arlen;
  wire [   2:0] m_axi_arsize;
  wire [   1:0] m_axi_arburst;
  wire          m_axi_arlock;
  wire [   3:0] m_axi_arcache;
  wire [   2:0] m_axi_arprot;
  wire [   3:0] m_axi_arqos;
  wire          m_axi_rready;
  wire          m_axi_awvalid;
  wire [   3:0] m_axi_awid;
  wire [  47:0] m_axi_awaddr;
  wire [   7:0] m_axi_awlen;
  wire [   2:0] m_axi_awsize;
  wire [   1:0] m_axi_awburst;
  wire          m_axi_awlock;
  wire [   3:0] m_axi_awcache;
  wire [   2:0] m_axi_awprot;
  wire [   3:0] m_axi_awqos;
  wire          m_axi_wvalid;
  wire [ 255:0] m_axi_wdata;
  wire [  31:0] m_axi_wstrb;
  wire          m_axi_wlast;
  wire          m_axi_bready;
  wire          m_error_valid;
  wire          m_error_write;
  wire [  47:0] m_error_addr;
  wire [   7:0] m_error_count;

  bv_vpu dut (
      .clk              (clk),
      .rst              (rst),
      .s_insn_valid     (1'b0),
      .s_insn_ready     (s_insn_ready),
      .s_insn_bits      (32'd0),
      .s_insn_tag       (8'd0),
      .s_insn_rs1       (64'd0),
      .s_insn_rs2       (64'd0),
      .s_insn_frs1      (64'd0),
      .s_insn_frm       (3'd0),
      .s_insn_vxrm      (2'd0),
      .s_insn_vstart    (11'd0),
      .s_insn_priv      (2'd0),
      .s_insn_sum       (1'b0),
      .s_insn_mxr       (1'b0),
      .m_status_valid   (m_status_valid),
      .m_status_ready   (1'b1),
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
      .s_retire_valid   (1'b0),
      .s_kill           (1'b0),
      .m_done_valid     (m_done_valid),
      .m_done_tag       (m_done_tag),
      .m_done_fflags    (m_done_fflags),
      .m_done_vxsat     (m_done_vxsat),
      .idle             (idle),
      .m_ptw_valid      (m_ptw_valid),
      .m_ptw_ready      (1'b1),
      .m_ptw_id         (m_ptw_id),
      .m_ptw_vpn        (m_ptw_vpn),
      .m_ptw_store      (m_ptw_store),
      .m_ptw_priv       (m_ptw_priv),
      .m_ptw_sum        (m_ptw_sum),
      .m_ptw_mxr        (m_ptw_mxr),
      .s_ptw_valid      (1'b0),
      .s_ptw_id         (2'd0),
      .s_ptw_ppn        (36'd0),
      .s_ptw_mega       (1'b0),
      .s_ptw_perm       (6'd0),
      .s_ptw_fault      (2'd0),
      .s_flush_valid    (1'b0),
      .s_flush_ready    (s_flush_ready),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (1'b1),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_rvalid     (1'b0),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (6'd0),
      .m_axi_rdata      (256'd0),
      .m_axi_rresp      (2'd0),
      .m_axi_rlast      (1'b0),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (1'b1),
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
      .m_axi_wready     (1'b1),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (1'b0),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (4'd0),
      .m_axi_bresp      (2'd0),
      .m_error_valid    (m_error_valid),
      .m_error_write    (m_error_write),
      .m_error_addr     (m_error_addr),
      .m_error_count    (m_error_count),
      .s_error_clear    (1'b0)
  );

  always #1.25 clk = ~clk;

  // CONTROL OUTPUTS
  // Every valid and ready output and the idle flag. A payload counts only while its valid is
  // asserted, because the interface leaves it undefined otherwise.
  string unknown_names[$];

  task automatic note(string name, logic [63:0] value);
    if ($isunknown(value)) unknown_names.push_back(name);
  endtask

  task automatic check_known(int cycle);
    unknown_names.delete();
    note("s_insn_ready", s_insn_ready);
    note("s_flush_ready", s_flush_ready);
    note("idle", idle);
    note("m_status_valid", m_status_valid);
    note("m_result_valid", m_result_valid);
    note("m_done_valid", m_done_valid);
    note("m_ptw_valid", m_ptw_valid);
    note("m_axi_arvalid", m_axi_arvalid);
    note("m_axi_rready", m_axi_rready);
    note("m_axi_awvalid", m_axi_awvalid);
    note("m_axi_wvalid", m_axi_wvalid);
    note("m_axi_bready", m_axi_bready);
    note("m_error_valid", m_error_valid);
    if (m_status_valid === 1'b1) begin
      note("m_status_tag", m_status_tag);
      note("m_status_trap", m_status_trap);
      note("m_status_cause", m_status_cause);
      note("m_status_tval", m_status_tval);
      note("m_status_vstart", m_status_vstart);
      note("m_status_vl_valid", m_status_vl_valid);
      note("m_status_vl", m_status_vl);
    end
    if (m_done_valid === 1'b1) begin
      note("m_done_tag", m_done_tag);
      note("m_done_fflags", m_done_fflags);
      note("m_done_vxsat", m_done_vxsat);
    end
    if (unknown_names.size() != 0) begin
      string names = "";
      foreach (unknown_names[index]) names = {names, " ", unknown_names[index]};
      errors++;
      if (errors <= 4) $display("ERROR cycle %0d after reset: unknown%s", cycle, names);
    end
    if (m_status_valid === 1'b1 || m_result_valid === 1'b1 || m_done_valid === 1'b1 ||
        m_ptw_valid === 1'b1 || m_axi_arvalid === 1'b1 || m_axi_awvalid === 1'b1 ||
        m_axi_wvalid === 1'b1 || m_error_valid === 1'b1) begin
      errors++;
      if (errors <= 4) $display("ERROR cycle %0d after reset: a valid output with no input", cycle);
    end
  endtask

  // SEQUENCE
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 1'b0;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known(cycle);
    end
    if (idle !== 1'b1) begin
      errors++;
      $display("ERROR idle is %b after %0d cycles with no input", idle, CHECK_CYCLES);
    end
    if (errors == 0) begin
      $display("PASS every control output known from the first cycle after %0d reset cycles",
               RESET_CYCLES);
    end else begin
      $error("FAIL %0d cycles with an unknown or unexpected control output", errors);
    end
    $finish;
  end

endmodule
