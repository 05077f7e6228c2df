module bv_perm_rate (
    input wire    clk,
    input wire    rst,
    input longint cycle
);

  // Writes are taken from lane 0's bank write ports, so a write of the value
  // a word already holds still counts. The destination registers of an
  // instruction come from the committed map the cycle after it retires.

  typedef struct {
    int          order;      // position among every accepted instruction
    bit   [31:0] bits;
    string       key;
    bit          rated;
    int          tag;
    int          vd;
    int          registers;
    int          preg[8];
    bit          retired;
    bit          mapped;
    bit          killed;
    longint      accepted;
    longint      issued;
    longint      done;
  } tracked_t;

  typedef struct {
    longint cycle;
    int     group;
  } write_t;

  bit            enabled;
  string         prefix;
  real           limit = 1.0;
  bit     [63:0] vtype;
  int            accepted_count;
  tracked_t      tracked[$];
  int            unretired[$];   // index into tracked, or -1 for an untracked instruction
  int            map_due[$];     // retired last cycle, committed map readable now
  write_t        writes[64][$];
  int            errors;

  initial begin
    enabled = $value$plusargs("measure_perm_rate=%s", prefix);
    void'($value$plusargs("perm_rate_limit=%f", limit));
  end

  function automatic void fail(string message);
    errors++;
    $error("perm_rate: %s", message);
  endfunction

  // DECODE
  function automatic string shape(bit [63:0] type_bits);
    string lmul[8] = '{"m1", "m2", "m4", "m8", "m_reserved", "mf8", "mf4", "mf2"};
    return $sformatf("e%0d_%s", 8 << type_bits[5:3], lmul[type_bits[2:0]]);
  endfunction

  function automatic int group_registers(bit [63:0] type_bits);
    return type_bits[2] ? 1 : 1 << type_bits[1:0];
  endfunction

  // The instruction class of a permute write stream, or "" for any other
  function automatic string class_of(bit [31:0] bits);
    bit [5:0] funct6 = bits[31:26];
    bit [2:0] funct3 = bits[14:12];
    bit       vector_integer = funct3 == 3'd0 || funct3 == 3'd3 || funct3 == 3'd4;
    if (bits[6:0] != 7'h57) return "";
    if (funct6 == 6'b001110 && (funct3 == 3'd3 || funct3 == 3'd4)) return "vslideup";
    if (funct6 == 6'b001111 && (funct3 == 3'd3 || funct3 == 3'd4)) return "vslidedown";
    if (funct6 == 6'b001110 && (funct3 == 3'd5 || funct3 == 3'd6)) return "vslide1up";
    if (funct6 == 6'b001111 && (funct3 == 3'd5 || funct3 == 3'd6)) return "vslide1down";
    if (funct6 == 6'b001100 && funct3 == 3'd0) return "vrgather_vv";
    if (funct6 == 6'b001100 && vector_integer) return "vrgather_vx";
    if (funct6 == 6'b001110 && funct3 == 3'd0) return "vrgatherei16";
    if (funct6 == 6'b010111 && funct3 == 3'd2) return "vcompress";
    if (funct6[5:3] == 3'b011 && funct3 == 3'd2 && bits[25]) return "mask_logic";
    return "";
  endfunction

  // The plan's rate of one group a cycle covers slides, vrgather at LMUL 1
  // and mask logic.
  function automatic bit rated_class(string name, bit [63:0] type_bits);
    if (name == "mask_logic") return 1'b1;
    if (name == "vslideup" || name == "vslidedown" || name == "vslide1up" || name == "vslide1down")
      return 1'b1;
    if (name == "vrgather_vv" || name == "vrgather_vx") return group_registers(type_bits) == 1;
    return 1'b0;
  endfunction

  function automatic void take_vsetvl(bit [31:0] bits, bit [63:0] rs2);
    if (bits[6:0] != 7'h57 || bits[14:12] != 3'd7) return;
    if (!bits[31]) vtype = 64'(bits[30:20]);
    else if (bits[30]) vtype = 64'(bits[29:20]);
    else vtype = rs2;
  endfunction

  // SAMPLING
  // Every event is sampled at the negative edge before the clock edge that
  // takes it.
  task automatic take_map();
    while (map_due.size() > 0) begin
      int index = map_due.pop_front();
      for (int position = 0; position < tracked[index].registers; position++)
      tracked[index].preg[position] = tb_top.probe.committed_preg(tracked[index].vd + position);
      tracked[index].mapped = 1'b1;
    end
  endtask

  task automatic take_retire_and_kill();
    if (tb_top.s_retire_valid && unretired.size() > 0) begin
      int index = unretired.pop_front();
      if (index >= 0) begin
        tracked[index].retired = 1'b1;
        map_due.push_back(index);
      end
    end
    if (tb_top.s_kill) begin
      foreach (unretired[position])
      if (unretired[position] >= 0) tracked[unretired[position]].killed = 1'b1;
      unretired.delete();
    end
  endtask

  task automatic take_acceptance();
    tracked_t  entry;
    bit [31:0] bits = tb_top.s_insn_bits;
    string     name;
    if (!(tb_top.s_insn_valid && tb_top.s_insn_ready && !tb_top.s_kill)) return;
    take_vsetvl(bits, tb_top.s_insn_rs2);
    name = class_of(bits);
    accepted_count++;
    if (name == "") begin
      unretired.push_back(-1);
      return;
    end
    entry.order     = accepted_count;
    entry.bits      = bits;
    entry.key       = {name, bits[25] ? "" : "_masked", "_", shape(vtype)};
    entry.rated     = rated_class(name, vtype);
    entry.tag       = int'(tb_top.s_insn_tag);
    entry.vd        = bits[11:7];
    entry.registers = name == "mask_logic" ? 1 : group_registers(vtype);
    entry.retired   = 1'b0;
    entry.mapped    = 1'b0;
    entry.killed    = 1'b0;
    entry.accepted  = cycle;
    entry.issued    = -1;
    entry.done      = -1;
    tracked.push_back(entry);
    unretired.push_back(tracked.size() - 1);
  endtask

  // The queue picks the oldest ready entry, so an issue is matched by its
  // instruction word to the oldest waiting instruction.
  task automatic take_issue();
    bit [31:0] bits;
    if (!tb_top.probe.permute_issued()) return;
    bits = tb_top.probe.perm_issue_insn();
    foreach (tracked[index])
    if (!tracked[index].killed && tracked[index].issued < 0 && tracked[index].bits == bits) begin
      tracked[index].issued = cycle;
      break;
    end
  endtask

  task automatic take_done();
    if (!tb_top.m_done_valid) return;
    foreach (tracked[index])
    if (tracked[index].retired && tracked[index].done < 0 &&
        tracked[index].tag == int'(tb_top.m_done_tag)) begin
      tracked[index].done = cycle;
      break;
    end
  endtask

  task automatic take_writes();
    for (int bank = 0; bank < 4; bank++) begin
      bit [6:0] write = tb_top.probe.lane0_write(bank);
      if (write[6]) writes[write[5:0]].push_back('{cycle: cycle, group: (bank - write[5:0]) & 3});
    end
  endtask

  always @(negedge clk) begin
    if (!enabled) begin
    end else if (rst) begin
      tracked.delete();
      unretired.delete();
      map_due.delete();
      foreach (writes[preg]) writes[preg].delete();
      vtype = 64'h8000_0000_0000_0000;
    end else begin
      take_map();
      take_retire_and_kill();
      take_done();
      take_acceptance();
      take_issue();
      take_writes();
    end
  end

  // REPORT
  typedef struct {
    string  key;
    bit     rated;
    int     count;
    int     groups;
    int     expected;
    longint accepted;
    longint issued;
    longint first;
    longint last;
  } stream_t;

  // Lane 0 writes of one instruction's destination registers from its issue
  // to its done report
  function automatic void add_writes(int index, ref stream_t stream);
    longint window_end = tracked[index].done < 0 ? cycle : tracked[index].done;
    for (int position = 0; position < tracked[index].registers; position++) begin
      write_t list[$] = writes[tracked[index].preg[position]];
      bit     seen[4] = '{4{1'b0}};
      foreach (list[write]) begin
        write_t entry = list[write];
        if (entry.cycle < tracked[index].issued || entry.cycle > window_end) continue;
        seen[entry.group] = 1'b1;
        if (stream.first < 0 || entry.cycle < stream.first) stream.first = entry.cycle;
        if (entry.cycle > stream.last) stream.last = entry.cycle;
      end
      foreach (seen[group]) stream.groups += seen[group];
    end
    stream.expected += 4 * tracked[index].registers;
  endfunction

  function automatic void report_stream(stream_t stream, int repeat_count);
    string name = repeat_count > 1 ? $sformatf("%s_%s_%0d", prefix, stream.key, repeat_count)
                                   : $sformatf("%s_%s", prefix, stream.key);
    real   rate;
    if (stream.groups == 0 || stream.issued < 0) begin
      fail($sformatf("%s: %0d instructions, no destination write%s seen", name, stream.count,
                     stream.issued < 0 ? " and no permute issue" : ""));
      return;
    end
    rate = real'(stream.groups) / real'(stream.last - stream.first + 1);
    $display("perm_rate: %s: %0d instructions, %0d of %0d groups, accepted %0d, issued %0d, writes %0d to %0d",
             name, stream.count, stream.groups, stream.expected, stream.accepted, stream.issued,
             stream.first, stream.last);
    if (stream.rated) $display("MEASURE %s_groups_per_cycle %.3f %.3f", name, rate, limit);
    else $display("MEASURE %s_groups_per_cycle %.3f", name, rate);
    $display("MEASURE %s_issue_to_last_write %0d", name, stream.last - stream.issued);
    $display("MEASURE %s_accept_to_last_write %0d", name, stream.last - stream.accepted);
    if (stream.groups != stream.expected)
      fail($sformatf("%s: %0d of %0d destination groups written", name, stream.groups,
                     stream.expected));
    if (stream.rated && rate < limit)
      tb_top.missed({name, "_groups_per_cycle"}, $sformatf("%.3f", rate), $sformatf("%.3f", limit));
  endfunction

  function automatic int report();
    stream_t stream;
    int      seen[string];
    int      rated_streams = 0;
    int      previous = -2;
    bit      open = 1'b0;
    if (!enabled) return 0;
    foreach (tracked[index]) begin
      if (tracked[index].killed) continue;
      if (!tracked[index].mapped) begin
        fail($sformatf("%s (tag %h) accepted at cycle %0d never retired", tracked[index].key,
                       tracked[index].tag, tracked[index].accepted));
        continue;
      end
      if (tracked[index].issued < 0)
        fail($sformatf("%s (tag %h) accepted at cycle %0d never left the permute queue",
                       tracked[index].key, tracked[index].tag, tracked[index].accepted));

      // a stream is a run of consecutive instructions of one class and shape
      if (!open || tracked[index].order != previous + 1 || tracked[index].key != stream.key) begin
        if (open) begin
          seen[stream.key] = seen.exists(stream.key) ? seen[stream.key] + 1 : 1;
          rated_streams += stream.rated;
          report_stream(stream, seen[stream.key]);
        end
        stream = '{key: tracked[index].key, rated: tracked[index].rated, count: 0, groups: 0,
                   expected: 0, accepted: tracked[index].accepted, issued: tracked[index].issued,
                   first: -1, last: -1};
        open = 1'b1;
      end
      previous = tracked[index].order;
      stream.count++;
      if (tracked[index].issued >= 0) begin
        if (stream.issued < 0 || tracked[index].issued < stream.issued)
          stream.issued = tracked[index].issued;
        add_writes(index, stream);
      end
    end
    if (open) begin
      seen[stream.key] = seen.exists(stream.key) ? seen[stream.key] + 1 : 1;
      rated_streams += stream.rated;
      report_stream(stream, seen[stream.key]);
    end
    if (rated_streams == 0) fail("no slide, LMUL 1 vrgather or mask logic stream was measured");
    return errors;
  endfunction

endmodule
