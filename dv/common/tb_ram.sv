// Self-checking test of the RAM wrapper against a word-array model.
module tb_ram;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  integer errors = 0;
  integer checks = 0;
  integer seed;

  // 64 x 64 AND 128 x 64 INSTANCES
  reg         wr_en;
  reg  [ 6:0] wr_addr;
  reg  [63:0] wr_data;
  reg  [63:0] wr_mask;
  reg         rd_en;
  reg  [ 6:0] rd_addr;
  wire [63:0] rd_small;
  wire [63:0] rd_large;

  bv_ram_1r1w #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_small (
      .clk      (clk),
      .s_wr_en  (wr_en & ~wr_addr[6]),
      .s_wr_addr(wr_addr[5:0]),
      .s_wr_data(wr_data),
      .s_wr_mask(wr_mask),
      .s_rd_en  (rd_en),
      .s_rd_addr(rd_addr[5:0]),
      .m_rd_data(rd_small)
  );

  bv_ram_1r1w #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_large (
      .clk      (clk),
      .s_wr_en  (wr_en),
      .s_wr_addr(wr_addr),
      .s_wr_data(wr_data),
      .s_wr_mask(wr_mask),
      .s_rd_en  (rd_en),
      .s_rd_addr(rd_addr),
      .m_rd_data(rd_large)
  );

  // MODEL
  reg [63:0] model_small[0:63];
  reg [63:0] model_large[0:127];
  reg [63:0] expect_small;
  reg [63:0] expect_large;
  reg        expect_valid;

  integer i;
  integer cycle;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = 0;
    rd_addr = 0;
    wr_data = 0;
    wr_mask = 0;
    expect_valid = 1'b0;

    // fill every word once, so no read returns an unknown
    for (i = 0; i < 128; i = i + 1) begin
      @(negedge clk);
      wr_en = 1'b1;
      wr_addr = i;
      wr_data = {$random(seed), $random(seed)};
      wr_mask = {64{1'b1}};
      if (i < 64) model_small[i] = wr_data;
      model_large[i] = wr_data;
    end

    for (cycle = 0; cycle < 5000; cycle = cycle + 1) begin
      @(negedge clk);
      if (expect_valid) begin
        checks = checks + 1;
        if (rd_small !== expect_small && !rd_addr[6]) begin
          $error("64x64 read: expected %h seen %h", expect_small, rd_small);
          errors = errors + 1;
        end
        if (rd_large !== expect_large) begin
          $error("128x64 read: expected %h seen %h", expect_large, rd_large);
          errors = errors + 1;
        end
      end
      wr_en = $random(seed);
      wr_addr = $random(seed);
      wr_data = {$random(seed), $random(seed)};
      wr_mask = {$random(seed), $random(seed)};
      rd_en = $random(seed);
      rd_addr = ($random(seed) & 1) ? wr_addr : $random(seed);
      // read-during-write returns the old word
      expect_valid = rd_en;
      expect_small = model_small[rd_addr[5:0]];
      expect_large = model_large[rd_addr];
      if (wr_en) begin
        if (!wr_addr[6]) model_small[wr_addr[5:0]] = (model_small[wr_addr[5:0]] & ~wr_mask) | (wr_data & wr_mask);
        model_large[wr_addr] = (model_large[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
    end
    if (errors == 0 && checks > 1000) $display("PASS tb_ram checks=%0d", checks);
    else $error("FAIL tb_ram errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
