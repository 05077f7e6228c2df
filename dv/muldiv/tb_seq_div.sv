`include "bv_defs.vh"

// One divider's write-back with random starts, kills and taken write slots, against a model
// of the write-back rules.
module seq_div_bench #(
    parameter FP = 0
) (
    input  wire clk,
    input  wire rst,
    input  int  cycle,
    output int  errors,
    output int  grants,
    output int  drops,
    output int  kills_waiting,
    output int  kills_after_grant
);

  reg [31:0] kill_vec = 0;
  reg start_valid = 0;
  reg [4:0] start_offset = 0;
  // The unit takes the offset before the placement delay and the delay one-hot; their sum is the
  // offset the model uses.
  reg [1:0] start_delay = 0;
  wire [4:0] start_base = start_offset - {3'd0, start_delay};
  wire [2:0] start_delay_hot = 3'd1 << start_delay;
  wire waiting;
  reg [1:0] sew = 0;
  reg [4:0] rob = 0;
  reg [5:0] pd = 0;
  reg [1:0] gd = 0;
  reg last = 0;
  reg [3:0] bank_busy = 0;
  wire busy;
  wire request;
  wire [1:0] request_bank;
  wire grant;
  wire [5:0] grant_pd;
  wire [4:0] grant_rob;
  wire grant_last;

  bv_seq_div #(
      .FP(FP)
  ) u_div (
      .clk           (clk),
      .rst           (rst),
      .s_kill_vec    (kill_vec),
      .s_start_valid (start_valid),
      .s_start_offset(start_base),
      .s_start_delay (start_delay_hot),
      .s_sew         (sew),
      .s_rob         (rob),
      .s_pd          (pd),
      .s_gd          (gd),
      .s_last        (last),
      .s_bank_busy   (bank_busy),
      .m_busy        (busy),
      .m_request     (request),
      .m_waiting     (waiting),
      .m_request_bank(request_bank),
      .m_grant       (grant),
      .m_pd          (grant_pd),
      .m_rob         (grant_rob),
      .m_last        (grant_last)
  );

  function automatic int run_length(logic [1:0] format);
    if (FP != 0) begin
      case (format)
        2'd1: return `BV_FDIV_RUN_H;
        2'd2: return `BV_FDIV_RUN_S;
        default: return `BV_FDIV_RUN_D;
      endcase
    end
    case (format)
      2'd0: return `BV_DIV_RUN_E8;
      2'd1: return `BV_DIV_RUN_E16;
      2'd2: return `BV_DIV_RUN_E32;
      default: return `BV_DIV_RUN_E64;
    endcase
  endfunction

  // MODEL
  // A run placed at p starts in lane 0 at p + offset and holds its result from p + offset + run.
  // The request for the write three cycles ahead may go out from p + offset + run - 3, and not
  // before p + 1. The divider stays busy until the cycle after the grant. The kill vector is the
  // sequencer's registered copy, so a request or grant in the kill cycle still goes out, and the
  // kill frees the divider in the next cycle and drops any later write.
  bit model_busy = 0;
  bit model_granted = 0;
  int model_grant_cycle = 0;
  int model_request_from = 0;
  logic [4:0] model_rob;
  logic [5:0] model_pd;
  logic [1:0] model_gd;
  logic model_last;

  task automatic report(string what, logic [31:0] expected, logic [31:0] seen);
    errors++;
    if (errors <= 10) begin
      $display("FAIL cycle %0d FP=%0d rob=%0d: %s expected %0h seen %0h", cycle, FP, model_rob,
               what, expected, seen);
    end
  endtask

  // outputs of this cycle against the model, then the model's next state
  task automatic check_and_advance();
    bit killed = model_busy && !model_granted && kill_vec[model_rob];
    bit killed_after = model_busy && model_granted && kill_vec[model_rob];
    bit want_request = model_busy && !model_granted && cycle >= model_request_from;
    logic [1:0] bank = model_pd[1:0] + model_gd;
    bit want_grant = want_request && !bank_busy[bank];

    if (busy !== model_busy) report("m_busy", model_busy, busy);
    if (request !== want_request) report("m_request", want_request, request);
    if (request && waiting !== 1'b1) report("m_waiting", 1, waiting);
    if (grant !== want_grant) report("m_grant", want_grant, grant);
    if (want_request) begin
      if (request_bank !== bank) report("m_request_bank", bank, request_bank);
      if (grant_pd !== model_pd) report("m_pd", model_pd, grant_pd);
      if (grant_rob !== model_rob) report("m_rob", model_rob, grant_rob);
      if (grant_last !== model_last) report("m_last", model_last, grant_last);
    end

    if (killed) begin
      if (want_grant) grants++;
      else drops++;
      if (cycle >= model_request_from) kills_waiting++;
      model_busy = 0;
    end else if (killed_after) begin
      kills_after_grant++;
      model_busy = 0;
    end else if (want_grant) begin
      grants++;
      model_granted = 1;
      model_grant_cycle = cycle;
    end else if (model_busy && model_granted && cycle == model_grant_cycle + 1) begin
      model_busy = 0;
    end

    if (start_valid) begin
      model_busy = 1;
      model_granted = 0;
      model_request_from = cycle + start_offset + run_length(sew) - 3;
      if (model_request_from < cycle + 1) model_request_from = cycle + 1;
      model_rob = rob;
      model_pd = pd;
      model_gd = gd;
      model_last = last;
    end
  endtask

  // STIMULUS
  // Kills name the running micro-op now and then, and other entries more often. A start is
  // offered only while the divider is free, as the placement does, and never for a killed
  // micro-op. The outputs are checked once the inputs of the cycle have settled.
  always @(negedge clk) begin
    kill_vec = 0;
    if ($urandom % 40 == 0) kill_vec = {$urandom} & ~(32'd1 << model_rob);
    if (model_busy && $urandom % 60 == 0) kill_vec[model_rob] = 1'b1;
    bank_busy = ($urandom % 3 == 0) ? 4'($urandom) : 4'd0;
    start_valid = 0;
    if (!rst && !busy && $urandom % 3 == 0) begin
      start_valid = 1;
      start_offset = $urandom % 12;
      start_delay = (start_offset < 2) ? start_offset[1:0] : 2'($urandom % 3);
      sew = (FP != 0) ? 2'd1 + 2'($urandom % 3) : 2'($urandom);
      rob = $urandom;
      pd = $urandom;
      gd = $urandom;
      last = $urandom;
      if (kill_vec[rob]) kill_vec[rob] = 1'b0;
    end
    #0.1;
    if (!rst) check_and_advance();
  end

endmodule

module tb_seq_div;

  reg clk = 1'b0;
  reg rst = 1'b1;
  int cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  int errors[2];
  int grants[2];
  int drops[2];
  int kills_waiting[2];
  int kills_after_grant[2];

  seq_div_bench #(
      .FP(0)
  ) u_int (
      .clk              (clk),
      .rst              (rst),
      .cycle            (cycle),
      .errors           (errors[0]),
      .grants           (grants[0]),
      .drops            (drops[0]),
      .kills_waiting    (kills_waiting[0]),
      .kills_after_grant(kills_after_grant[0])
  );

  seq_div_bench #(
      .FP(1)
  ) u_fp (
      .clk              (clk),
      .rst              (rst),
      .cycle            (cycle),
      .errors           (errors[1]),
      .grants           (grants[1]),
      .drops            (drops[1]),
      .kills_waiting    (kills_waiting[1]),
      .kills_after_grant(kills_after_grant[1])
  );

  initial begin
    int seed;
    int length;
    bit scenarios_seen;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", length)) length = 200000;
    void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (length) @(negedge clk);
    scenarios_seen = 1;

    for (int unit = 0; unit < 2; unit++) begin
      $display("tb_seq_div: %s grants=%0d dropped=%0d killed_waiting=%0d killed_after_grant=%0d",
               unit == 0 ? "integer" : "FP", grants[unit], drops[unit], kills_waiting[unit],
               kills_after_grant[unit]);
      if (grants[unit] == 0 || kills_waiting[unit] == 0 || kills_after_grant[unit] == 0 ||
          drops[unit] == kills_waiting[unit]) begin
        scenarios_seen = 0;
      end
    end
    if (!scenarios_seen) $display("FAIL tb_seq_div a scenario did not occur");
    if (errors[0] == 0 && errors[1] == 0 && scenarios_seen) begin
      $display("PASS tb_seq_div seed=%0d", seed);
    end else begin
      $error("FAIL tb_seq_div seed=%0d errors=%0d/%0d", seed, errors[0], errors[1]);
    end
    $finish;
  end

endmodule
