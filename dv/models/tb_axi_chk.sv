// Self-checking test of the AXI checker with legal and broken traffic.
module tb_axi_chk;

  localparam int PA_W = 48;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer            errors = 0;
  logic              unknown_probe = 1'bx;

  reg                m_axi_arvalid = 0;
  reg                m_axi_arready = 0;
  reg     [     5:0] m_axi_arid = 0;
  reg     [PA_W-1:0] m_axi_araddr = 0;
  reg     [     7:0] m_axi_arlen = 0;
  reg     [     2:0] m_axi_arsize = 3'd5;
  reg     [     1:0] m_axi_arburst = 2'b01;
  reg                m_axi_arlock = 0;
  reg     [     3:0] m_axi_arcache = 4'b0011;
  reg     [     2:0] m_axi_arprot = 0;
  reg     [     3:0] m_axi_arqos = 0;
  reg                m_axi_rvalid = 0;
  reg                m_axi_rready = 1;
  reg     [     5:0] m_axi_rid = 0;
  reg     [   255:0] m_axi_rdata = 0;
  reg     [     1:0] m_axi_rresp = 0;
  reg                m_axi_rlast = 0;
  reg                m_axi_awvalid = 0;
  reg                m_axi_awready = 0;
  reg     [     3:0] m_axi_awid = 0;
  reg     [PA_W-1:0] m_axi_awaddr = 0;
  reg     [     7:0] m_axi_awlen = 0;
  reg     [     2:0] m_axi_awsize = 3'd5;
  reg     [     1:0] m_axi_awburst = 2'b01;
  reg                m_axi_awlock = 0;
  reg     [     3:0] m_axi_awcache = 4'b0011;
  reg     [     2:0] m_axi_awprot = 0;
  reg     [     3:0] m_axi_awqos = 0;
  reg                m_axi_wvalid = 0;
  reg                m_axi_wready = 0;
  reg     [   255:0] m_axi_wdata = 0;
  reg     [    31:0] m_axi_wstrb = 0;
  reg                m_axi_wlast = 0;
  reg                m_axi_bvalid = 0;
  reg                m_axi_bready = 1;
  reg     [     3:0] m_axi_bid = 0;
  reg     [     1:0] m_axi_bresp = 0;

  bv_axi_chk #(.PA_W(PA_W)) u_chk (.*);

  // ONE CYCLE PER CALL
  task automatic step();
    @(posedge clk);
    #0.1;
    m_axi_arvalid = 0;
    m_axi_rvalid  = 0;
    m_axi_awvalid = 0;
    m_axi_wvalid  = 0;
    m_axi_bvalid  = 0;
    m_axi_arlen   = 0;
    m_axi_awlen   = 0;
    m_axi_arsize  = 3'd5;
    m_axi_arcache = 4'b0011;
  endtask

  task automatic read(bit [5:0] id, bit [47:0] addr, bit ready = 1, bit [7:0] len = 0);
    m_axi_arvalid = 1;
    m_axi_arready = ready;
    m_axi_arid    = id;
    m_axi_araddr  = addr;
    m_axi_arlen   = len;
    step();
  endtask

  task automatic beat(bit [5:0] id, bit last = 1);
    m_axi_rvalid = 1;
    m_axi_rid    = id;
    m_axi_rlast  = last;
    step();
  endtask

  task automatic write(bit [3:0] id, bit [47:0] addr, bit with_data = 1, bit [7:0] len = 0);
    m_axi_awvalid = 1;
    m_axi_awready = 1;
    m_axi_awid    = id;
    m_axi_awaddr  = addr;
    m_axi_awlen   = len;
    if (with_data) begin
      m_axi_wvalid = 1;
      m_axi_wready = 1;
      m_axi_wstrb  = '1;
      m_axi_wlast  = len == 0;
    end
    step();
  endtask

  task automatic offer_write(bit [3:0] id, bit [47:0] addr, bit aw_ready, bit w_ready);
    m_axi_awvalid = 1;
    m_axi_awready = aw_ready;
    m_axi_awid    = id;
    m_axi_awaddr  = addr;
    m_axi_wvalid  = 1;
    m_axi_wready  = w_ready;
    m_axi_wstrb   = '1;
    m_axi_wlast   = 1;
    step();
  endtask

  task automatic address(bit [3:0] id, bit [47:0] addr);
    m_axi_awvalid = 1;
    m_axi_awready = 1;
    m_axi_awid    = id;
    m_axi_awaddr  = addr;
    step();
  endtask

  task automatic data();
    m_axi_wvalid = 1;
    m_axi_wready = 1;
    m_axi_wstrb  = '1;
    m_axi_wlast  = 1;
    step();
  endtask

  task automatic response(bit [3:0] id);
    m_axi_bvalid = 1;
    m_axi_bid    = id;
    step();
  endtask

  task automatic restart();
    rst = 1;
    step();
    step();
    rst = 0;
    step();
    step();
  endtask

  // EXPECTATIONS
  int unsigned seen_before = 0;

  task automatic expect_pass(string scenario);
    if (u_chk.failures != seen_before) begin
      $error("%s: %0d failures on legal traffic", scenario, u_chk.failures - seen_before);
      errors++;
    end
    seen_before = u_chk.failures;
    restart();
    seen_before = u_chk.failures;
  endtask

  task automatic expect_fail(string scenario);
    step();
    if (u_chk.failures == seen_before) begin
      $error("%s: the checker missed it", scenario);
      errors++;
    end else begin
      $display("caught: %s (%s)", scenario, u_chk.first_failure);
    end
    seen_before = u_chk.failures;
    restart();
    seen_before = u_chk.failures;
    u_chk.first_failure = "";
  endtask

  // SEQUENCE
  initial begin
    u_chk.report_as_error = 1'b0;
    step();
    step();
    rst = 0;
    step();
    step();

    // legal traffic
    read(1, 48'h8000_0040, 0);
    read(1, 48'h8000_0040, 1);
    read(2, 48'h8000_0080, 1, 1);
    beat(2, 0);
    beat(1);
    beat(2, 1);
    offer_write(3, 48'h8000_0100, 1, 0);
    data();
    offer_write(4, 48'h8000_0140, 0, 1);
    address(4, 48'h8000_0140);
    write(5, 48'h8000_0180);
    response(4);
    response(3);
    write(3, 48'h8000_0100);
    write(4, 48'h8000_0120);
    response(3);
    response(5);
    response(4);
    read(1, 48'h8000_0060);
    beat(1);
    expect_pass("legal reads and writes");

    // line writes: AW with the first beat, then the last beat alone
    write(6, 48'h8000_0200, 1, 1);
    data();
    write(7, 48'h8000_0240);
    response(6);
    write(6, 48'h8000_0220);
    response(7);
    response(6);
    expect_pass("line writes beside single beats");

    // broken traffic
    read(1, 48'h8000_0040, 0);
    expect_fail("AR valid dropped before ready");
    read(1, 48'h8000_0040, 0);
    read(1, 48'h8000_0060, 0);
    expect_fail("AR address changed while waiting");
    read(1, 48'h8000_0040, 1, 2);
    expect_fail("three-beat read");
    m_axi_arsize = 3'd4;
    read(1, 48'h8000_0040);
    expect_fail("16-byte read size");
    m_axi_arcache = 4'b0000;
    read(1, 48'h8000_0040);
    expect_fail("read cache attributes");
    read(1, 48'h8000_0050);
    expect_fail("misaligned single beat");
    read(1, 48'h8000_0020, 1, 1);
    expect_fail("two-beat read off its line");
    read(1, 48'h8000_0040);
    read(1, 48'h8000_0080);
    expect_fail("read ID reused while busy");
    data();
    expect_fail("W before its AW");
    write(2, 48'h8000_0040, 0);
    expect_fail("AW raised without its W");
    offer_write(2, 48'h8000_0040, 1, 0);
    m_axi_wvalid = 1;
    address(3, 48'h8000_0080);
    expect_fail("next AW while the last W is still owed");
    offer_write(2, 48'h8000_0040, 0, 1);
    offer_write(2, 48'h8000_0040, 0, 1);
    expect_fail("next W while the last AW is still owed");
    write(2, 48'h8000_0040, 1, 2);
    expect_fail("three-beat write");
    write(2, 48'h8000_0020, 1, 1);
    expect_fail("two-beat write off its line");
    m_axi_awvalid = 1;
    m_axi_awready = 1;
    m_axi_awid    = 2;
    m_axi_awaddr  = 48'h8000_0040;
    m_axi_awlen   = 1;
    m_axi_wvalid  = 1;
    m_axi_wready  = 1;
    m_axi_wstrb   = '1;
    m_axi_wlast   = 1;
    step();
    expect_fail("WLAST on the first of two beats");
    write(2, 48'h8000_0040);
    write(2, 48'h8000_0040);
    response(2);
    response(2);
    expect_pass("second write on the ID of a write awaiting B");
    for (int id = 0; id < 17; id++) write(4'(id), 48'h8000_0000 + 32 * id);
    expect_fail("17 writes awaiting B");
    beat(7);
    expect_fail("R for an idle ID");
    read(1, 48'h8000_0040, 1, 1);
    beat(1, 1);
    expect_fail("RLAST on the first of two beats");
    response(5);
    expect_fail("B for an idle ID");
    rst = 1;
    m_axi_arvalid = 1;
    @(posedge clk);
    #0.1;
    expect_fail("AR valid during reset");
    rst = 1;
    step();
    rst = 0;
    m_axi_awvalid = 1;
    m_axi_awaddr = 48'h8000_0040;
    @(posedge clk);
    #0.1;
    expect_fail("AW valid in the first cycle after reset");
    // a two-state build turns X into 0 and cannot run this case
    if ($isunknown(unknown_probe)) begin
      m_axi_arvalid = 1'bx;
      expect_fail("unknown AR valid");
    end

    if (errors == 0) $display("PASS tb_axi_chk");
    else $display("FAIL tb_axi_chk: %0d errors", errors);
    $finish;
  end

endmodule
