module bv_timing (
    input wire    clk,
    input wire    rst,
    input longint cycle
);

  // Writes are seen as changes of lane 0's bank words, as in bv_measure, so
  // a program must give every measured reduction a result that differs from
  // what its new physical register held before.

  typedef struct {
    string  name;
    bit     reduction;
    int     tag;
    int     vd;
    longint accepted;
    longint issued;
    longint result;
    longint done;
    longint written;
    int     others;  // instructions in flight at the issue besides this one
    int     reads;   // AXI reads outstanding at the issue
  } timed_t;

  bit              latency_on;
  bit              issue_on;
  string           latency_prefix;
  string           issue_prefix;
  int              issue_limit = 12;
  int              issue_busy = 0;  // others that must be in flight at every issue
  int              issue_reads = 0;  // AXI reads that must be outstanding at every issue
  bit       [63:0] vtype;
  timed_t          timed[$];
  int              awaiting_issue[$];
  int              settling[$];
  longint          changes[64][4][$];
  bit       [63:0] last_word[64][4];
  bit              sampled;
  int              errors;

  initial begin
    latency_on = $value$plusargs("measure_latency=%s", latency_prefix);
    issue_on   = $value$plusargs("measure_issue=%s", issue_prefix);
    void'($value$plusargs("issue_limit=%d", issue_limit));
    void'($value$plusargs("issue_busy=%d", issue_busy));
    void'($value$plusargs("issue_reads=%d", issue_reads));
  end

  function automatic void fail(string message);
    errors++;
    $error("timing: cycle %0d: %s", cycle, message);
  endfunction

  // DECODE
  function automatic string shape(bit [63:0] type_bits);
    string lmul[8] = '{"m1", "m2", "m4", "m8", "m_reserved", "mf8", "mf4", "mf2"};
    return $sformatf("e%0d_%s", 8 << type_bits[5:3], lmul[type_bits[2:0]]);
  endfunction

  function automatic string divide_name(bit [31:0] bits);
    string names[4] = '{"vdivu", "vdiv", "vremu", "vrem"};
    if (bits[6:0] != 7'h57 || bits[31:28] != 4'b1000) return "";
    if (bits[14:12] == 3'd2) return {names[bits[27:26]], "_vv"};
    if (bits[14:12] == 3'd6) return {names[bits[27:26]], "_vx"};
    return "";
  endfunction

  function automatic string scalar_name(bit [31:0] bits);
    if (bits[6:0] != 7'h57 || bits[14:12] != 3'd2) return "";
    if (bits[31:26] == 6'b010000 && bits[19:15] == 5'b00000) return "vmv_x_s";
    if (bits[31:26] == 6'b010000 && bits[19:15] == 5'b10000) return "vcpop_m";
    if (bits[31:26] == 6'b000000) return "vredsum_vs";
    return "";
  endfunction

  function automatic void take_vsetvl(bit [31:0] bits, bit [63:0] rs2);
    if (bits[6:0] != 7'h57 || bits[14:12] != 3'd7) return;
    if (!bits[31]) vtype = 64'(bits[30:20]);
    else if (bits[30]) vtype = 64'(bits[29:20]);
    else vtype = rs2;
  endfunction

  function automatic int find_tag(int tag, bit need_done);
    foreach (timed[index])
    if (timed[index].tag == tag && (need_done ? timed[index].done < 0 : timed[index].result < 0))
      return index;
    return -1;
  endfunction

  // SAMPLING
  task automatic take_acceptance();
    timed_t    entry;
    bit [31:0] bits = tb_top.s_insn_bits;
    string     name = "";
    if (!(tb_top.s_insn_valid && tb_top.s_insn_ready && !tb_top.s_kill)) return;
    take_vsetvl(bits, tb_top.s_insn_rs2);
    if (latency_on && divide_name(bits) != "") name = {divide_name(bits), "_", shape(vtype)};
    if (issue_on && scalar_name(bits) != "") name = scalar_name(bits);
    if (name == "") return;
    if (latency_on && !tb_top.idle)
      fail($sformatf("%s accepted while the unit was busy, the latency needs +serial", name));
    entry.name      = name;
    entry.reduction = name == "vredsum_vs";
    entry.tag       = int'(tb_top.s_insn_tag);
    entry.vd        = bits[11:7];
    entry.accepted  = cycle;
    entry.issued    = -1;
    entry.result    = -1;
    entry.done      = -1;
    entry.written   = -1;
    timed.push_back(entry);
    if (issue_on) awaiting_issue.push_back(timed.size() - 1);
  endtask

  // In latency mode the first group-op after acceptance is the instruction's
  // own, because it was accepted into an idle unit. In issue mode every
  // permute-queue issue goes to the oldest measured instruction still waiting.
  task automatic take_issue();
    if (latency_on && tb_top.probe.groups_issued() != 0)
      foreach (timed[index])
      if (timed[index].issued < 0 && timed[index].accepted < cycle) timed[index].issued = cycle;
    if (issue_on && tb_top.probe.permute_issued() && awaiting_issue.size() > 0) begin
      int index = awaiting_issue.pop_front();
      timed[index].issued = cycle;
      timed[index].others = tb_top.core.unretired.size() + tb_top.core.retired.size() - 1;
      timed[index].reads  = tb_top.reads_open;
    end
  endtask

  task automatic take_reports();
    int index;
    if (tb_top.m_result_valid) begin
      index = find_tag(int'(tb_top.m_result_tag), 1'b0);
      if (index >= 0 && !timed[index].reduction) timed[index].result = cycle;
    end
    if (tb_top.m_done_valid) begin
      index = find_tag(int'(tb_top.m_done_tag), 1'b1);
      if (index >= 0) begin
        timed[index].done = cycle;
        if (timed[index].reduction) settling.push_back(index);
      end
    end
  endtask

  // The last change of any lane-0 word of the new vd up to its done report is
  // taken as the reduction's write.
  task automatic take_writes();
    for (int preg = 0; preg < 64; preg++)
    for (int group = 0; group < 4; group++) begin
      bit [63:0] word = tb_top.probe.bank_word(0, (preg + group) % 4, preg);
      if (sampled && word != last_word[preg][group]) begin
        changes[preg][group].push_back(cycle);
        if (changes[preg][group].size() > 16) void'(changes[preg][group].pop_front());
      end
      last_word[preg][group] = word;
    end
    sampled = 1'b1;
    while (settling.size() > 0 && timed[settling[0]].done <= cycle) begin
      int index;
      int preg;
      index = settling.pop_front();
      preg  = tb_top.probe.committed_preg(timed[index].vd);
      for (int group = 0; group < 4; group++)
      for (int position = 0; position < changes[preg][group].size(); position++) begin
        longint at = changes[preg][group][position];
        if (at >= timed[index].issued && at > timed[index].written) timed[index].written = at;
      end
      timed[index].result = timed[index].written;
    end
  endtask

  always @(negedge clk) begin
    if (!latency_on && !issue_on) begin
    end else if (rst) begin
      timed.delete();
      awaiting_issue.delete();
      settling.delete();
      sampled = 1'b0;
      vtype   = 64'h8000_0000_0000_0000;
    end else begin
      take_acceptance();
      take_issue();
      take_reports();
      if (issue_on) take_writes();
    end
  end

  // REPORT
  function automatic int report_latency();
    int worst_accept[string];
    int worst_issue[string];
    int count[string];
    foreach (timed[index]) begin
      string name = timed[index].name;
      if (timed[index].issued < 0 || timed[index].done < 0) begin
        fail($sformatf("%s (tag %h) never issued or never reported done", name, timed[index].tag));
        continue;
      end
      if (!count.exists(name)) begin
        count[name] = 0;
        worst_accept[name] = 0;
        worst_issue[name] = 0;
      end
      count[name]++;
      if (timed[index].done - timed[index].accepted > worst_accept[name])
        worst_accept[name] = int'(timed[index].done - timed[index].accepted);
      if (timed[index].done - timed[index].issued > worst_issue[name])
        worst_issue[name] = int'(timed[index].done - timed[index].issued);
    end
    if (count.size() == 0) fail("no divide was accepted, the latency measure did not run");
    foreach (count[name]) begin
      $display("MEASURE %s_%s_accept_to_done %0d", latency_prefix, name, worst_accept[name]);
      $display("MEASURE %s_%s_issue_to_done %0d", latency_prefix, name, worst_issue[name]);
      $display("timing: %0d of %s", count[name], name);
    end
    return 0;
  endfunction

  function automatic int report_issue();
    string classes[3] = '{"vcpop_m", "vmv_x_s", "vredsum_vs"};
    int    worst[string];
    int    count[string];
    string worst_case[string];
    int    fewest[string];
    foreach (timed[index]) begin
      string name = timed[index].name;
      int    latency;
      if (timed[index].issued < 0 || timed[index].result < 0) begin
        fail($sformatf("%s accepted at cycle %0d: no %s seen", name, timed[index].accepted,
                       timed[index].issued < 0 ? "permute issue" :
                       timed[index].reduction ? "write of vd" : "result"));
        continue;
      end
      latency = int'(timed[index].result - timed[index].issued);
      if (!count.exists(name)) begin
        count[name] = 0;
        worst[name] = latency;
        fewest[name] = timed[index].others;
      end
      count[name]++;
      if (timed[index].others < fewest[name]) fewest[name] = timed[index].others;
      if (timed[index].others < issue_busy || timed[index].reads < issue_reads)
        fail($sformatf("%s issued at cycle %0d with %0d other instructions and %0d reads in flight, %0d and %0d wanted",
                       name, timed[index].issued, timed[index].others, timed[index].reads, issue_busy,
                       issue_reads));
      if (latency >= worst[name]) begin
        worst[name] = latency;
        worst_case[name] = $sformatf(
            "tag %h accepted %0d, issued %0d with %0d others and %0d reads in flight, %s %0d",
            timed[index].tag, timed[index].accepted, timed[index].issued, timed[index].others, timed[index].reads,
            timed[index].reduction ? "written" : "result", timed[index].result);
      end
    end
    foreach (classes[position]) begin
      string name = classes[position];
      if (!count.exists(name)) begin
        fail($sformatf("no %s was measured", name));
        continue;
      end
      $display("MEASURE %s_%s_issue_to_%s %0d %0d", issue_prefix, name,
               name == "vredsum_vs" ? "write" : "result", worst[name], issue_limit);
      $display("timing: %0d of %s, at least %0d others in flight, the last worst %s", count[name],
               name, fewest[name], worst_case[name]);
      if (worst[name] > issue_limit)
        tb_top.missed($sformatf("%s_%s_issue_to_%s", issue_prefix, name,
                                name == "vredsum_vs" ? "write" : "result"),
                      $sformatf("%0d", worst[name]), $sformatf("%0d", issue_limit));
    end
    return 0;
  endfunction

  function automatic int report();
    if (latency_on) void'(report_latency());
    if (issue_on) void'(report_issue());
    return errors;
  endfunction

endmodule
