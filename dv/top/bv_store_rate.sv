module bv_store_rate (
    input wire    clk,
    input wire    rst,
    input longint cycle
);

  // W beats are paired with AW requests in the order both arrive, as AXI4
  // has no write data ID. A request belongs to the unit-stride store with
  // the highest base at or below its address, so the program must give its
  // stores rising bases. Lane 0 register writes in a store's window count as
  // groups of the arithmetic stream beside it.
  typedef struct {
    longint cycle;
    longint addr;
    int     beats;
  } request_t;

  typedef struct {
    int     insn;
    longint first;
    longint last;
    int     beats;
    int     groups;
    int     refused;
  } store_t;

  bit       enabled;
  string    prefix;
  real      limit = 1.0;
  real      stream_limit = 0.0;
  request_t requests[$];
  longint   beat_cycles[$];
  int       lane_writes[longint];
  bit       w_refused[longint];  // W offered and not taken
  bit       count_reads;
  real      read_limit = 0.0;
  longint   read_cycles[$];  // store data reads granted

  initial begin
    enabled = $value$plusargs("measure_store_rate=%s", prefix);
    void'($value$plusargs("store_rate_limit=%f", limit));
    void'($value$plusargs("store_stream_limit=%f", stream_limit));
    count_reads = $test$plusargs("measure_store_reads");
    void'($value$plusargs("store_read_limit=%f", read_limit));
  end

  always @(negedge clk) begin
    if (!enabled) begin
    end else if (rst) begin
      requests.delete();
      beat_cycles.delete();
      lane_writes.delete();
      w_refused.delete();
      read_cycles.delete();
    end else begin
      int writes;
      writes = 0;
      if (tb_top.m_axi_awvalid && tb_top.m_axi_awready)
        requests.push_back('{cycle: cycle, addr: longint'(tb_top.m_axi_awaddr),
                             beats: int'(tb_top.m_axi_awlen) + 1});
      if (tb_top.m_axi_wvalid && tb_top.m_axi_wready) beat_cycles.push_back(cycle);
      if (tb_top.m_axi_wvalid && !tb_top.m_axi_wready) w_refused[cycle] = 1'b1;
      if (tb_top.probe.store_data_read()) read_cycles.push_back(cycle);
      for (int bank = 0; bank < 4; bank++) if (tb_top.probe.lane0_write(bank) >> 6) writes++;
      if (writes > 0) lane_writes[cycle] = writes;
    end
  end

  // the unit-stride store with the highest base at or below the address
  function automatic int owner(longint addr);
    int     found = -1;
    longint base = 0;
    foreach (tb_top.core.insns[index]) begin
      bit [31:0] bits = tb_top.core.insns[index].bits;
      if (bits[6:0] != 7'h27 || bits[27:26] != 2'b00) continue;
      if (longint'(tb_top.core.insns[index].rs1) <= addr &&
          (found < 0 || longint'(tb_top.core.insns[index].rs1) >= base)) begin
        found = index;
        base  = longint'(tb_top.core.insns[index].rs1);
      end
    end
    return found;
  endfunction

  // STORE DATA READS
  // Reads are charged to the unit-stride stores in program order, each store
  // taking one read for every group that holds its elements (vl from the
  // vsetvl before it, the EEW from its width field).
  function automatic int report_reads();
    int  vl = 0;
    int  taken = 0;
    int  stores = 0;
    int  groups_total = 0;
    int  cycles_total = 0;
    real worst = 0.0;
    foreach (tb_top.core.insns[index]) begin
      bit [31:0] bits = tb_top.core.insns[index].bits;
      int        bytes;
      int        groups;
      longint    first;
      longint    last;
      real       rate;
      if (bits[6:0] == 7'h57 && bits[14:12] == 3'd7) vl = tb_top.core.insns[index].result_vl;
      if (bits[6:0] != 7'h27 || bits[27:26] != 2'b00) continue;
      case (bits[14:12])
        3'd0: bytes = 1;
        3'd5: bytes = 2;
        3'd6: bytes = 4;
        default: bytes = 8;
      endcase
      groups = (vl * bytes + 31) / 32;
      if (taken + groups > read_cycles.size()) begin
        $error("store rate: %0d store data reads in all, fewer than the stores need",
               read_cycles.size());
        return 1;
      end
      first = read_cycles[taken];
      last  = read_cycles[taken+groups-1];
      taken += groups;
      rate  = real'(groups) / real'(last - first + 1);
      $display("store rate: store %0d, %s: %0d data reads from cycle %0d to %0d (%0.2f a cycle)",
               stores + 1, tb_top.core.describe(index), groups, first, last, rate);
      if (stores == 0 || rate < worst) worst = rate;
      stores++;
      groups_total += groups;
      cycles_total += int'(last - first + 1);
    end
    if (stores == 0) begin
      $error("store rate: no store data was read, the read measure did not run");
      return 1;
    end
    if (taken != read_cycles.size()) begin
      $error("store rate: %0d store data reads, the stores hold %0d groups", read_cycles.size(),
             taken);
      return 1;
    end
    $display("MEASURE %s_store_data_reads_per_cycle_worst %0.2f 1.00 (%0d stores)", prefix, worst,
             stores);
    $display("MEASURE %s_store_data_reads_per_cycle_mean %0.2f", prefix,
             real'(groups_total) / cycles_total);
    if (worst < read_limit)
      tb_top.missed({prefix, "_store_data_reads_per_cycle_worst"}, $sformatf("%0.2f", worst),
                    $sformatf("%0.2f", read_limit));
    return 0;
  endfunction

  // REPORT
  function automatic int report();
    store_t stores[int];
    int     order[$];
    int     beat = 0;
    int     failures = 0;
    real    worst = 0.0;
    longint window = 0;
    longint beside = 0;
    if (!enabled) return 0;
    foreach (requests[index]) begin
      int insn = owner(requests[index].addr);
      for (int count = 0; count < requests[index].beats && beat < beat_cycles.size(); count++) begin
        longint at = beat_cycles[beat++];
        if (insn < 0) continue;
        if (!stores.exists(insn)) begin
          stores[insn] = '{insn: insn, first: at, last: at, beats: 0, groups: 0, refused: 0};
          order.push_back(insn);
        end
        stores[insn].beats++;
        if (at < stores[insn].first) stores[insn].first = at;
        if (at > stores[insn].last) stores[insn].last = at;
      end
    end
    if (order.size() == 0) begin
      $error("store rate: no store wrote, the measure did not run");
      return 1;
    end

    foreach (order[position]) begin
      store_t store = stores[order[position]];
      int     cycles = int'(store.last - store.first) + 1;
      real    rate = real'(store.beats) / cycles;
      real    stream;
      for (longint at = store.first; at <= store.last; at++) begin
        if (lane_writes.exists(at)) store.groups += lane_writes[at];
        if (w_refused.exists(at)) store.refused++;
      end
      stream = real'(store.groups) / cycles;
      $display("store rate: store %0d, %s: %0d beats from cycle %0d to %0d (%0.2f a cycle), %0d cycles of W refused by the L2, %0.2f lane 0 group writes a cycle beside it",
               position + 1, tb_top.core.describe(store.insn), store.beats, store.first,
               store.last, rate, store.refused, stream);
      if (position == 0 || rate < worst) worst = rate;
      window += cycles;
      beside += store.groups;
    end

    // the worst store, and the arithmetic beside all of them
    $display("MEASURE %s_store_beats_per_cycle_worst %0.2f %0.2f (%0d stores)", prefix, worst,
             limit, order.size());
    $display("MEASURE %s_lane_groups_per_cycle_beside_stores %0.2f", prefix,
             real'(beside) / window);
    if (worst < limit)
      tb_top.missed({prefix, "_store_beats_per_cycle_worst"}, $sformatf("%0.2f", worst),
                    $sformatf("%0.2f", limit));
    if (real'(beside) / window < stream_limit)
      tb_top.missed({prefix, "_lane_groups_per_cycle_beside_stores"},
                    $sformatf("%0.2f", real'(beside) / window), $sformatf("%0.2f", stream_limit));
    if (count_reads) failures += report_reads();
    return failures;
  endfunction

endmodule
