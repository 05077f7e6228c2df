module bv_insn_rate (
    input wire    clk,
    input wire    rst,
    input longint cycle
);

  // A burst is the run of instructions that the core sends from an idle unit
  // with nothing in flight until the next such start (+idle_after_store starts
  // each one behind a scalar store). Every cycle in which an instruction is offered and not
  // taken is charged to the instruction taken before it.
  typedef struct {
    longint first;
    longint last;
    int     accepted;
    int     refused;
    int     after_vsetvl;  // refused cycles right behind a vsetvl
    int     vsetvls;
  } burst_t;

  bit        enabled;
  string     prefix;
  real       limit = 1.0;
  burst_t    bursts[$];
  bit        open_burst;
  bit [31:0] last_taken;

  initial begin
    enabled = $value$plusargs("measure_insn_rate=%s", prefix);
    void'($value$plusargs("insn_rate_limit=%f", limit));
  end

  function automatic bit is_vsetvl(bit [31:0] bits);
    return bits[6:0] == 7'h57 && bits[14:12] == 3'd7;
  endfunction

  always @(negedge clk) begin
    if (!enabled) begin
    end else if (rst) begin
      open_burst = 1'b0;
    end else begin
      bit quiet;
      quiet = tb_top.idle && tb_top.core.unretired.size() == 0 && tb_top.core.retired.size() == 0;
      if (quiet) open_burst = 1'b0;
      if (tb_top.s_insn_valid && tb_top.s_insn_ready && !tb_top.s_kill) begin
        if (!open_burst) begin
          bursts.push_back('{first: cycle, last: cycle, accepted: 0, refused: 0, after_vsetvl: 0,
                             vsetvls: 0});
          open_burst = 1'b1;
        end
        bursts[$].last = cycle;
        bursts[$].accepted++;
        if (is_vsetvl(tb_top.s_insn_bits)) bursts[$].vsetvls++;
        last_taken = tb_top.s_insn_bits;
      end else if (open_burst && tb_top.s_insn_valid && !tb_top.s_kill) begin
        bursts[$].refused++;
        if (is_vsetvl(last_taken)) bursts[$].after_vsetvl++;
      end
    end
  end

  // REPORT
  function automatic int report();
    if (!enabled) return 0;
    if (bursts.size() == 0) begin
      $error("insn rate: no instruction was accepted, the measure did not run");
      return 1;
    end
    foreach (bursts[index]) begin
      int  cycles = int'(bursts[index].last - bursts[index].first) + 1;
      real rate = real'(bursts[index].accepted) / cycles;
      $display("MEASURE %s_burst%0d_insns_per_cycle %0.2f %0.2f", prefix, index + 1, rate, limit);
      $display("insn rate: burst %0d: %0d instructions (%0d vsetvl) in %0d cycles from %0d, %0d refused cycles, %0d of them right behind a vsetvl",
               index + 1, bursts[index].accepted, bursts[index].vsetvls, cycles,
               bursts[index].first, bursts[index].refused, bursts[index].after_vsetvl);
      if (rate < limit)
        tb_top.missed($sformatf("%s_burst%0d_insns_per_cycle", prefix, index + 1),
                      $sformatf("%0.2f", rate), $sformatf("%0.2f", limit));
    end
    return 0;
  endfunction

endmodule
