module bv_chain_banks;

  // Chained groups of +measure_chain sorted by the bank offsets of the
  // accumulator (or, with +chain_banks_other, of the other source) and the
  // destination from the loaded register. The records come from bv_measure,
  // so +measure_writes must be on as well.
  localparam int SETTLE = 4;

  bit    enabled;
  bit    verbose;
  bit    by_other;  // file by the other source, for consumers without an accumulator
  string prefix;

  initial begin
    enabled  = $value$plusargs("measure_chain_banks=%s", prefix);
    verbose  = $test$plusargs("chain_banks_verbose");
    by_other = $test$plusargs("chain_banks_other");
  end

  function automatic int offset(int from, int to);
    return ((to - from) % 4 + 4) % 4;
  endfunction

  function automatic int report();
    int worst[4][4];
    int count[4][4];
    int covered = 0;
    int overall = -1;
    int limit = 2;
    int failures = 0;
    string key = by_other ? "other" : "acc";
    string operand = by_other ? "other source" : "accumulator";
    if (!enabled) return 0;
    void'($value$plusargs("chain_limit=%d", limit));
    foreach (count[a, d]) begin
      count[a][d] = 0;
      worst[a][d] = -1;
    end

    for (int consumer = 1; consumer < tb_top.measure.retired.size(); consumer++) begin
      int        producer = consumer - 1;
      bit [31:0] bits = tb_top.measure.bits_of(consumer);
      int        vd = bits[11:7];
      int        source;
      int        other;
      if (!tb_top.measure.is_arithmetic(consumer) || !tb_top.measure.is_load(producer)) continue;
      if (tb_top.measure.retired[producer].wrote[bits[24:20]]) begin
        source = bits[24:20];
        other  = bits[19:15];
      end else if (tb_top.measure.retired[producer].wrote[bits[19:15]]) begin
        source = bits[19:15];
        other  = bits[24:20];
      end else continue;

      for (int k = 0; k < 8 && vd + k < 32 && source + k < 32; k++) begin
        int loaded;
        int accumulated;
        int result;
        int gap = -1;
        if (!tb_top.measure.retired[consumer].wrote[vd+k] ||
            !tb_top.measure.retired[producer].wrote[source+k])
          break;
        loaded      = tb_top.measure.retired[producer].preg[source+k];
        accumulated = tb_top.measure.retired[producer].preg[by_other ? other + k : vd + k];
        result      = tb_top.measure.retired[consumer].preg[vd+k];

        // worst start over the four groups of this register
        for (int group = 0; group < 4; group++) begin
          longint written = tb_top.measure.write_cycle(
              loaded, group, tb_top.measure.retired[producer].sent,
              tb_top.measure.retired[producer].done + SETTLE, 1'b1);
          longint start = tb_top.measure.write_cycle(
              result, group, tb_top.measure.retired[consumer].sent,
              tb_top.measure.retired[consumer].done + SETTLE, 1'b0);
          if (written < 0 || start < 0) continue;
          start -= tb_top.measure.consumer_latency;
          if (int'(start - written) > gap) gap = int'(start - written);
        end
        if (gap < 0) continue;

        count[offset(loaded, accumulated)][offset(loaded, result)]++;
        if (gap > worst[offset(loaded, accumulated)][offset(loaded, result)])
          worst[offset(loaded, accumulated)][offset(loaded, result)] = gap;
        if (verbose)
          $display("chain banks: %s register %0d: loaded p%0d, accumulator p%0d, other p%0d, result p%0d, worst start %0d",
                   tb_top.core.describe(tb_top.measure.retired[consumer].insn), k, loaded,
                   accumulated, tb_top.measure.retired[producer].preg[other+k], result, gap);
      end
    end

    // one line per offset pair, the worst over all of them last
    foreach (count[a, d]) begin
      if (count[a][d] == 0) begin
        $error("chain banks: no chained register with the %s %0d and the result %0d banks past the loaded one",
               operand, a, d);
        failures++;
        continue;
      end
      covered++;
      if (worst[a][d] > overall) overall = worst[a][d];
      $display("MEASURE %s_chain_start_%s%0d_dest%0d %0d %0d (%0d registers)", prefix, key, a,
               d, worst[a][d], limit, count[a][d]);
    end
    $display("MEASURE %s_chain_start_worst %0d %0d (%0d of 16 bank offsets)", prefix, overall,
             limit, covered);
    if (overall > limit)
      tb_top.missed({prefix, "_chain_start_worst"}, $sformatf("%0d", overall),
                    $sformatf("%0d", limit));
    return failures;
  endfunction

endmodule
