// Self-checking test of the FIFO, the register slice and the oldest-first arbiter.
module tb_common;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer errors = 0;
  integer seed;

  // FIFO AND SLICE IN SERIES
  reg         in_valid;
  wire        in_ready;
  reg  [15:0] in_data;
  wire        mid_valid;
  wire        mid_ready;
  wire [15:0] mid_data;
  wire        out_valid;
  reg         out_ready;
  wire [15:0] out_data;
  wire [2:0]  fifo_count;

  bv_fifo #(
      .WIDTH  (16),
      .DEPTH  (4),
      .DEPTH_W(2)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(in_valid),
      .s_ready(in_ready),
      .s_data (in_data),
      .m_valid(mid_valid),
      .m_ready(mid_ready),
      .m_data (mid_data),
      .m_count(fifo_count)
  );

  bv_skid #(
      .WIDTH(16)
  ) u_skid (
      .clk    (clk),
      .rst    (rst),
      .s_valid(mid_valid),
      .s_ready(mid_ready),
      .s_data (mid_data),
      .m_valid(out_valid),
      .m_ready(out_ready),
      .m_data (out_data)
  );

  // Reference queue: every accepted word must come out once, in order.
  reg [15:0] ref_q[$];
  integer sent = 0;
  integer received = 0;

  always @(posedge clk) begin
    if (!rst && in_valid && in_ready) begin
      ref_q.push_back(in_data);
      sent = sent + 1;
    end
    if (!rst && out_valid && out_ready) begin
      if (ref_q.size() == 0) begin
        $error("output with nothing sent: %h", out_data);
        errors = errors + 1;
      end else begin
        if (out_data !== ref_q[0]) begin
          $error("order: expected %h seen %h", ref_q[0], out_data);
          errors = errors + 1;
        end
        void'(ref_q.pop_front());
      end
      received = received + 1;
    end
  end

  // ARBITER
  reg  [7:0] arb_req;
  reg  [39:0] arb_rob;
  reg  [4:0] arb_head;
  wire       arb_valid;
  wire [7:0] arb_grant;
  wire [2:0] arb_index;

  bv_arb_oldest #(
      .N    (8),
      .IDX_W(3)
  ) u_arb (
      .s_req  (arb_req),
      .s_rob  (arb_rob),
      .s_head (arb_head),
      .m_valid(arb_valid),
      .m_grant(arb_grant),
      .m_index(arb_index)
  );

  task automatic check_arbiter;
    integer k;
    integer best;
    reg [4:0] best_age;
    reg [4:0] a;
    begin
      best = -1;
      best_age = 5'd31;
      for (k = 0; k < 8; k = k + 1) begin
        a = arb_rob[k*5+:5] - arb_head;
        if (arb_req[k] && (best < 0 || a < best_age)) begin
          best = k;
          best_age = a;
        end
      end
      if (best < 0) begin
        if (arb_valid) begin
          $error("arbiter valid with no request");
          errors = errors + 1;
        end
      end else if (!arb_valid || (arb_rob[arb_index*5+:5] - arb_head) != best_age) begin
        $error("arbiter picked %0d, oldest is %0d", arb_index, best);
        errors = errors + 1;
      end
    end
  endtask

  integer cycle;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    in_valid = 1'b0;
    in_data = 16'd0;
    out_ready = 1'b0;
    arb_req = 8'd0;
    arb_rob = 40'd0;
    arb_head = 5'd0;
    repeat (3) @(posedge clk);
    #0.1 rst = 1'b0;
    for (cycle = 0; cycle < 4000; cycle = cycle + 1) begin
      @(negedge clk);
      if (!in_valid || in_ready) begin
        in_valid = ($random(seed) & 3) != 0;
        in_data = $random(seed);
      end
      out_ready = ($random(seed) & 3) != 0;
      if (cycle == 2000) begin
        // reset in mid-traffic, and a transfer in the first cycle after it
        rst = 1'b1;
        @(negedge clk);
        ref_q.delete();
        rst = 1'b0;
        in_valid = 1'b1;
      end
      arb_req = $random(seed);
      arb_rob = {$random(seed), $random(seed)};
      arb_head = $random(seed);
      #0.1 check_arbiter();
    end
    in_valid = 1'b0;
    out_ready = 1'b1;
    repeat (20) @(posedge clk);
    if (ref_q.size() != 0) begin
      $error("%0d words lost", ref_q.size());
      errors = errors + 1;
    end
    if (errors == 0 && received > 1000) $display("PASS tb_common sent=%0d received=%0d", sent, received);
    else $error("FAIL tb_common errors=%0d received=%0d", errors, received);
    $finish;
  end

endmodule
