module bv_measure (
    input wire    clk,
    input wire    rst,
    input longint cycle,
    input wire    read_issued,  // AR transfer
    input wire    beat_taken    // R transfer
);

  // Group writes are seen as changes of lane 0's bank words, so a write of
  // the value a word already holds is invisible. The programs load and
  // compute fresh random data to avoid that.
  localparam int SETTLE = 4;

  typedef struct {
    int     insn;
    longint sent;
    longint done;
    int     preg[32];
    bit     wrote[32];
  } retired_t;

  typedef struct {
    longint cycle;
    int     preg;
    int     group;
  } write_t;

  bit              enabled;
  string           prefix;
  int              consumer_latency = 5;  // consumer start to its write
  bit              window_any_load;
  retired_t        retired[$];
  write_t          writes[$];
  bit       [63:0] last_word[64][4];
  bit              sampled;
  longint          read_cycles[$];
  longint          beat_cycles[$];
  bv_tlm_pkg::insn_record read_owners[$];  // per read, from the reference model
  bv_tlm_pkg::insn_record beat_owners[$];
  bit              read_pending;
  bit       [5:0]  read_pending_id;

  initial begin
    enabled = $value$plusargs("measure_writes=%s", prefix);
    void'($value$plusargs("consumer_latency=%d", consumer_latency));
    window_any_load = $test$plusargs("window_any_load");
  end

  // RECORDING
  function automatic void note_retirement(int insn, longint sent, int mapping[32],
                                          bit changed[32]);
    retired_t entry;
    if (!enabled) return;
    entry.insn  = insn;
    entry.sent  = sent;
    entry.done  = -1;
    entry.preg  = mapping;
    entry.wrote = changed;
    retired.push_back(entry);
  endfunction

  function automatic void note_done(int index);
    if (enabled && index < retired.size()) retired[index].done = cycle;
  endfunction

  always @(negedge clk) begin
    if (!enabled) begin
    end else if (rst) begin
      retired.delete();
      writes.delete();
      read_cycles.delete();
      beat_cycles.delete();
      read_owners.delete();
      beat_owners.delete();
      read_pending = 1'b0;
      sampled = 1'b0;
    end else begin
      for (int preg = 0; preg < 64; preg++)
      for (int group = 0; group < 4; group++) begin
        automatic bit [63:0] word = tb_top.probe.bank_word(0, (preg + group) % 4, preg);
        if (sampled && word != last_word[preg][group])
          writes.push_back('{cycle: cycle, preg: preg, group: group});
        last_word[preg][group] = word;
      end
      sampled = 1'b1;

      // The reference model files a read at the clock edge that takes it,
      // so its owner is looked up one cycle later.
      if (read_pending) read_owners.push_back(owner_of(read_pending_id));
      read_pending = read_issued;
      read_pending_id = tb_top.m_axi_arid;
      if (read_issued) read_cycles.push_back(cycle);
      if (beat_taken) begin
        beat_cycles.push_back(cycle);
        beat_owners.push_back(owner_of(tb_top.m_axi_rid));
      end
    end
  end

  function automatic bv_tlm_pkg::insn_record owner_of(bit [5:0] id);
    if (tb_top.tlm.reads[id] == null) return null;
    return tb_top.tlm.reads[id].insn;
  endfunction

  // DECODE
  function automatic bit [31:0] bits_of(int index);
    return tb_top.core.insns[retired[index].insn].bits;
  endfunction

  function automatic bit is_arithmetic(int index);
    bit [31:0] bits = bits_of(index);
    return bits[6:0] == 7'h57 && bits[14:12] != 3'd7;
  endfunction

  function automatic bit is_load(int index);
    return tb_top.core.insns[retired[index].insn].mem == 1;
  endfunction

  function automatic bit is_indexed_load(int index);
    return is_load(index) && bits_of(index)[26];
  endfunction

  // A read belongs to a retired load when the reference model filed it under
  // the same instruction word and base address.
  function automatic bit issued_for(bv_tlm_pkg::insn_record owner, int index);
    return owner != null && !owner.killed && owner.bits == bits_of(index) &&
        owner.rs1 == tb_top.core.insns[retired[index].insn].rs1;
  endfunction

  // Write cycles of one group of a physical register while its owner ran
  function automatic longint write_cycle(int preg, int group, longint from_cycle, longint to_cycle,
                                         bit last);
    longint found = -1;
    foreach (writes[index])
    if (writes[index].preg == preg && writes[index].group == group &&
        writes[index].cycle >= from_cycle && writes[index].cycle <= to_cycle) begin
      found = writes[index].cycle;
      if (!last) return found;
    end
    return found;
  endfunction

  // CHAINING
  // For every arithmetic instruction fed by the load just before it: the
  // cycle each group starts (its write less the consumer latency) less the
  // cycle the load wrote that source group.
  function automatic int report_chain();
    int     count = 0;
    int     worst = 0;
    int     limit;
    longint total = 0;
    string  worst_case;
    for (int consumer = 1; consumer < retired.size(); consumer++) begin
      int        producer = consumer - 1;
      bit [31:0] bits = bits_of(consumer);
      int        vd = bits[11:7];
      int        source;
      if (!is_arithmetic(consumer) || !is_load(producer)) continue;
      if (retired[producer].wrote[bits[24:20]]) source = bits[24:20];
      else if (retired[producer].wrote[bits[19:15]]) source = bits[19:15];
      else continue;
      for (int k = 0; k < 8 && vd + k < 32 && source + k < 32; k++) begin
        if (!retired[consumer].wrote[vd+k] || !retired[producer].wrote[source+k]) break;
        for (int group = 0; group < 4; group++) begin
          longint written = write_cycle(retired[producer].preg[source+k], group,
                                        retired[producer].sent, retired[producer].done + SETTLE,
                                        1'b1);
          longint result = write_cycle(retired[consumer].preg[vd+k], group,
                                       retired[consumer].sent, retired[consumer].done + SETTLE,
                                       1'b0);
          int gap;
          if (written < 0 || result < 0) continue;
          gap = int'(result - consumer_latency - written);
          count++;
          total += gap;
          if (count == 1 || gap > worst) begin
            worst = gap;
            worst_case = $sformatf(
                "%s: source p%0d group %0d written at cycle %0d, result p%0d written at %0d",
                tb_top.core.describe(retired[consumer].insn),
                retired[producer].preg[source+k],
                group,
                written,
                retired[consumer].preg[vd+k],
                result
            );
          end
        end
      end
    end
    if (count == 0) begin
      $error("measure: no chained group was seen, the chaining measure did not run");
      return 1;
    end
    $display("MEASURE %s_chain_start_worst %0d 2", prefix, worst);
    $display("MEASURE %s_chain_start_mean %0.2f", prefix, real'(total) / count);
    $display("measure: %0d chained groups, the first worst in %s", count, worst_case);
    if ($value$plusargs("chain_limit=%d", limit) && worst > limit)
      tb_top.missed({prefix, "_chain_start_worst"}, $sformatf("%0d", worst), $sformatf("%0d", limit));
    return 0;
  endfunction

  // ISSUE SLOTS BEHIND A GATHER
  // The window runs from the gather's own first read to its own last beat,
  // so the reads of older loads still in flight do not open it. A slot
  // counts when some other arithmetic instruction writes a group in lane 0
  // one pipeline latency later.
  function automatic int report_slots(int latency);
    int     gather = -1;
    longint first = -1;
    longint last = -1;
    int     used = 0;
    int     percent;
    int     limit;
    bit     busy[longint];
    for (int index = 0; index < retired.size() && gather < 0; index++)
    if (is_indexed_load(index) || window_any_load && is_load(index)) gather = index;
    if (gather < 0) begin
      $error("measure: no gather retired, the issue-slot measure did not run");
      return 1;
    end
    foreach (read_owners[index])
    if (first < 0 && read_cycles[index] >= retired[gather].sent &&
        issued_for(read_owners[index], gather))
      first = read_cycles[index];
    foreach (beat_cycles[index])
    if (beat_cycles[index] >= first && beat_cycles[index] <= retired[gather].done &&
        issued_for(beat_owners[index], gather))
      last = beat_cycles[index];
    if (first < 0 || last < first) begin
      $error("measure: the gather made no read, the issue-slot measure did not run");
      return 1;
    end
    foreach (writes[index]) begin
      longint at = writes[index].cycle;
      if (at < first + latency || at > last + latency || busy.exists(at)) continue;
      foreach (retired[owner])
      if (owner != gather && is_arithmetic(owner) && at >= retired[owner].sent &&
          (retired[owner].done < 0 || at <= retired[owner].done + SETTLE))
        for (int areg = 0; areg < 32; areg++)
        if (retired[owner].wrote[areg] && retired[owner].preg[areg] == writes[index].preg)
          busy[at] = 1'b1;
    end
    used = busy.size();
    percent = int'(100 * used / (last - first + 1));
    $display("MEASURE %s_issue_slots_percent %0d 90", prefix, percent);
    $display("measure: %0d of %0d cycles behind the gather (%0d to %0d) had a group issued",
             used, last - first + 1, first, last);
    if ($value$plusargs("slots_limit=%d", limit) && percent < limit)
      tb_top.missed({prefix, "_issue_slots_percent"}, $sformatf("%0d", percent),
                    $sformatf("%0d", limit));
    return 0;
  endfunction

  // GATHER RATE
  // Elements a cycle of the indexed loads first to last, from the first read
  // after every earlier load was done to the last beat before the last one
  // was. The element count is Spike's vl, less vstart.
  function automatic real gather_rate(int first, int last, string name);
    int     vl = 0;
    int     elements = 0;
    longint start = retired[first].sent;
    longint from = -1;
    longint to = -1;
    for (int index = 0; index <= last; index++) begin
      bit [31:0] bits = bits_of(index);
      if (bits[6:0] == 7'h57 && bits[14:12] == 3'd7)
        vl = tb_top.core.insns[retired[index].insn].result_vl;
      if (index < first && is_load(index) && retired[index].done > start)
        start = retired[index].done;
      if (index >= first && is_indexed_load(index))
        elements += vl - tb_top.core.insns[retired[index].insn].vstart;
    end
    foreach (read_cycles[index])
    if (read_cycles[index] >= start && from < 0) from = read_cycles[index];
    foreach (beat_cycles[index])
    if (beat_cycles[index] >= from && beat_cycles[index] <= retired[last].done)
      to = beat_cycles[index];
    if (from < 0 || to < from || elements == 0) return -1.0;
    $display("measure: %s: %0d elements from cycle %0d to %0d", name, elements, from, to);
    return real'(elements) / real'(to - from + 1);
  endfunction

  // The first indexed load alone, then the indexed loads after it as a run.
  function automatic int report_rate();
    int  gathers[$];
    real single;
    real run;
    real limit = 0.0;
    foreach (retired[index]) if (is_indexed_load(index)) gathers.push_back(index);
    if (gathers.size() < 2) begin
      $error("measure: %0d gathers retired, the gather-rate measure did not run", gathers.size());
      return 1;
    end
    single = gather_rate(gathers[0], gathers[0], "one gather");
    run = gather_rate(gathers[1], gathers[$], "gather run");
    if (single < 0 || run < 0) begin
      $error("measure: a gather made no read, the gather-rate measure did not run");
      return 1;
    end
    $display("MEASURE %s_gather_elements_per_cycle %0.3f 0.75", prefix, single);
    $display("MEASURE %s_gather_run_elements_per_cycle %0.3f 0.75", prefix, run);
    void'($value$plusargs("rate_limit=%f", limit));
    if (single < limit)
      tb_top.missed({prefix, "_gather_elements_per_cycle"}, $sformatf("%0.3f", single),
                    $sformatf("%0.3f", limit));
    if (run < limit)
      tb_top.missed({prefix, "_gather_run_elements_per_cycle"}, $sformatf("%0.3f", run),
                    $sformatf("%0.3f", limit));
    return 0;
  endfunction

  // MASK-LOGIC RATE
  // Each run of consecutive mask-logic instructions is timed from its first group write to its
  // last, and every instruction writes the four groups of its destination.
  function automatic bit is_mask_logic(int index);
    bit [31:0] bits = bits_of(index);
    return bits[6:0] == 7'h57 && bits[14:12] == 3'd2 && bits[31:29] == 3'b011;
  endfunction

  function automatic int report_mask_rate();
    int runs = 0;
    int index = 0;
    while (index < retired.size()) begin
      int     first = index;
      int     count = 0;
      longint from = -1;
      longint to = -1;
      if (!is_mask_logic(index)) begin
        index++;
        continue;
      end
      while (index < retired.size() && is_mask_logic(index)) begin
        int vd = bits_of(index)[11:7];
        for (int group = 0; group < 4; group++) begin
          longint early = write_cycle(retired[index].preg[vd], group, retired[index].sent,
                                      retired[index].done + SETTLE, 1'b0);
          longint late = write_cycle(retired[index].preg[vd], group, retired[index].sent,
                                     retired[index].done + SETTLE, 1'b1);
          if (early >= 0 && (from < 0 || early < from)) from = early;
          if (late > to) to = late;
        end
        count++;
        index++;
      end
      if (from < 0 || to < from) continue;
      runs++;
      $display("MEASURE %s_mask_logic_run%0d_cycles_per_insn %0.2f", prefix, runs,
               real'(to - from + 1) / count);
      $display("MEASURE %s_mask_logic_run%0d_groups_per_cycle %0.2f 1.0", prefix, runs,
               4.0 * count / real'(to - from + 1));
      $display("measure: mask-logic run %0d: %0d instructions, first sent at %0d, writes %0d to %0d",
               runs, count, retired[first].sent, from, to);
    end
    if (runs == 0) begin
      $error("measure: no mask-logic run was written, the mask-logic measure did not run");
      return 1;
    end
    return 0;
  endfunction

  function automatic int report();
    int failures = 0;
    if (!enabled) return 0;
    if ($test$plusargs("measure_chain")) failures += report_chain();
    if ($test$plusargs("measure_slots")) failures += report_slots(consumer_latency + 2);
    if ($test$plusargs("measure_rate")) failures += report_rate();
    if ($test$plusargs("measure_mask")) failures += report_mask_rate();
    return failures;
  endfunction

endmodule
