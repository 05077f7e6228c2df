`include "bv_defs.vh"

module bv_scalar_traffic (
    input wire    clk,
    input wire    rst,
    input longint cycle
);

  // vcpop.m, vmv.x.s and vredsum.vs timed from leaving the permute queue to
  // m_result, or for vredsum.vs to the lane 0 write of group 0 of its new
  // destination, which holds element 0. Each permute issue is matched by its
  // instruction word to the oldest accepted instruction still waiting, so
  // other permutes may run between them. The physical registers come from
  // the issued micro-op, and every case is filed under the banks of vs1, v0
  // and vd counted from the bank of vs2.
  localparam int TRAFFIC = 4;  // FMA, gather, store, slide

  typedef struct {
    string            name;
    bit               masked;
    int               tag;
    bit [31:0]        bits;
    longint           accepted;
    longint           issued;
    longint           ended;
    int               vs2;
    int               vs1;
    int               mask;
    int               vd;
    int               others;
    bit [TRAFFIC-1:0] traffic;
  } timed_t;

  bit                   enabled;
  string                prefix;
  int                   limit = 12;
  string                need_text = "";
  bit     [TRAFFIC-1:0] need;
  timed_t               timed[$];
  int                   waiting[$];  // accepted, not yet issued
  int                   running[$];  // issued, not yet ended
  longint               last_fp_group = -100;
  longint               last_slide_issue = -100;
  int                   errors;

  initial begin
    enabled = $value$plusargs("measure_scalar_traffic=%s", prefix);
    void'($value$plusargs("scalar_limit=%d", limit));
    void'($value$plusargs("scalar_need=%s", need_text));
    need = '0;
    for (int position = 0; position < need_text.len(); position++)
    case (need_text.getc(position))
      "F": need[0] = 1'b1;
      "G": need[1] = 1'b1;
      "S": need[2] = 1'b1;
      "L": need[3] = 1'b1;
      default: ;
    endcase
  end

  function automatic void fail(string message);
    errors++;
    $error("scalar traffic: cycle %0d: %s", cycle, message);
  endfunction

  // DECODE
  function automatic string class_of(bit [31:0] bits);
    if (bits[6:0] != 7'h57 || bits[14:12] != 3'd2) return "";
    if (bits[31:26] == 6'b010000 && bits[19:15] == 5'b00000) return "vmv_x_s";
    if (bits[31:26] == 6'b010000 && bits[19:15] == 5'b10000) return "vcpop_m";
    if (bits[31:26] == 6'b000000) return "vredsum_vs";
    return "";
  endfunction

  function automatic bit [TRAFFIC-1:0] traffic_of(bit [31:0] bits);
    bit [TRAFFIC-1:0] kind = '0;
    kind[0] = bits[6:0] == 7'h57 && (bits[14:12] == 3'd1 || bits[14:12] == 3'd5) &&
        bits[31:29] == 3'b101;
    kind[1] = bits[6:0] == 7'h07 && bits[26];
    kind[2] = bits[6:0] == 7'h27;
    kind[3] = bits[6:0] == 7'h57 && bits[31:27] == 5'b00111 &&
        (bits[14:12] == 3'd0 || bits[14:12] == 3'd3 || bits[14:12] == 3'd4);
    return kind;
  endfunction

  // The FMA stream counts while an FP group-op went to the sequencer in the
  // last four cycles, the gather while AXI reads are outstanding, the store
  // while AXI writes await B, and a slide for 16 cycles from its permute
  // issue, which at LMUL 4 is the least it takes to write its groups.
  function automatic bit [TRAFFIC-1:0] traffic_now(output int others);
    bit [TRAFFIC-1:0] kind = '0;
    others = 0;
    foreach (tb_top.core.unretired[index]) begin
      kind |= traffic_of(tb_top.core.insns[tb_top.core.unretired[index].insn].bits);
      others++;
    end
    foreach (tb_top.core.retired[index]) begin
      kind |= traffic_of(tb_top.core.insns[tb_top.core.retired[index].insn].bits);
      others++;
    end
    others--;
    kind[0] = cycle - last_fp_group <= 4;
    kind[1] = tb_top.reads_open > 0;
    kind[2] = tb_top.writes_open > 0;
    kind[3] = cycle - last_slide_issue < 16;
    return kind;
  endfunction

  function automatic int bank_offset(int from, int to);
    return ((to - from) % 4 + 4) % 4;
  endfunction

  // SAMPLING
  always @(negedge clk) begin
    if (!enabled) begin
    end else if (rst) begin
      timed.delete();
      waiting.delete();
      running.delete();
      last_fp_group = -100;
      last_slide_issue = -100;
    end else begin
      bit [`BV_UOP_W-1:0] uop;
      string name;

      // results and group 0 writes of this cycle, then the issue of this cycle
      if (tb_top.m_result_valid)
        foreach (running[position])
        if (timed[running[position]].tag == int'(tb_top.m_result_tag) &&
            timed[running[position]].name != "vredsum_vs") begin
          timed[running[position]].ended = cycle;
          running.delete(position);
          break;
        end
      for (int bank = 0; bank < 4; bank++) begin
        bit [6:0] write;
        write = tb_top.probe.lane0_write(bank);
        if (write[6])
          foreach (running[position])
          if (timed[running[position]].name == "vredsum_vs" &&
              timed[running[position]].vd == int'(write[5:0]) &&
              timed[running[position]].vd % 4 == bank) begin
            timed[running[position]].ended = cycle;
            running.delete(position);
            break;
          end
      end

      if (tb_top.probe.groups_issued() >> `BV_LCLS_FP & 1) last_fp_group = cycle;

      if (tb_top.probe.perm_issue()) begin
        uop = tb_top.probe.perm_issue_uop();
        if (traffic_of(uop[31:0]) >> 3 & 1) last_slide_issue = cycle;
        foreach (waiting[position])
        if (timed[waiting[position]].bits == uop[31:0]) begin
          int index;
          index = waiting[position];
          timed[index].issued = cycle;
          timed[index].vs2    = int'(uop[`BV_UOP_P2] & 48'h3f);
          timed[index].vs1    = int'(uop[`BV_UOP_P1] & 48'h3f);
          timed[index].vd     = int'(uop[`BV_UOP_PD] & 48'h3f);
          timed[index].mask   = int'(uop[`BV_UOP_PM]);
          timed[index].traffic = traffic_now(timed[index].others);
          waiting.delete(position);
          running.push_back(index);
          break;
        end
      end

      if (tb_top.s_insn_valid && tb_top.s_insn_ready && !tb_top.s_kill) begin
        name = class_of(tb_top.s_insn_bits);
        if (name != "")
          timed.push_back('{name: name, masked: !tb_top.s_insn_bits[25],
                            tag: int'(tb_top.s_insn_tag), bits: tb_top.s_insn_bits,
                            accepted: cycle, issued: -1, ended: -1, vs2: 0, vs1: 0, mask: 0,
                            vd: 0, others: 0, traffic: '0});
        if (name != "") waiting.push_back(timed.size() - 1);
      end
    end
  end

  // REPORT
  // Cases are filed by class and masking, under the offsets that matter to
  // the class: vd for vmv.x.s, v0 for vcpop.m, vs1, v0 and vd for vredsum.vs.
  function automatic string placement(timed_t entry);
    string text = "";
    if (entry.name == "vredsum_vs")
      text = $sformatf("vs1+%0d", bank_offset(entry.vs2, entry.vs1));
    if (entry.masked)
      text = {text, text == "" ? "" : "_", $sformatf("v0+%0d", bank_offset(entry.vs2, entry.mask))};
    if (entry.name == "vredsum_vs")
      text = {text, $sformatf("_vd+%0d", bank_offset(entry.vs2, entry.vd))};
    return text;
  endfunction

  function automatic int expected_placements(string name, bit masked);
    if (name == "vredsum_vs") return masked ? 64 : 16;
    if (name == "vcpop_m") return masked ? 4 : 1;
    return 1;
  endfunction

  // With +scalar_need the worst case is taken over the instructions that
  // issued with that traffic in flight, and a class with none fails.
  function automatic int report();
    string classes[3] = '{"vcpop_m", "vmv_x_s", "vredsum_vs"};
    int    worst[string];
    int    worst_all[string];
    string worst_case[string];
    int    cases[string][string];
    int    missing[TRAFFIC] = '{default: 0};
    if (!enabled) return 0;
    foreach (timed[index]) begin
      string key;
      int    latency;
      if (timed[index].issued < 0 || timed[index].ended < 0) begin
        fail($sformatf("%s accepted at cycle %0d: no %s seen", timed[index].name,
                       timed[index].accepted, timed[index].issued < 0 ? "permute issue" :
                       timed[index].name == "vredsum_vs" ? "write of vd group 0" : "result"));
        continue;
      end
      key = {timed[index].name, timed[index].masked ? "_masked" : ""};
      latency = int'(timed[index].ended - timed[index].issued);
      for (int kind = 0; kind < TRAFFIC; kind++) if (!timed[index].traffic[kind]) missing[kind]++;
      if (!cases.exists(key) || !cases[key].exists(placement(timed[index])))
        cases[key][placement(timed[index])] = 0;
      cases[key][placement(timed[index])]++;
      if (!worst_all.exists(key) || latency > worst_all[key]) worst_all[key] = latency;
      if ((timed[index].traffic & need) != need) continue;
      if (!worst.exists(key) || latency > worst[key]) begin
        worst[key] = latency;
        worst_case[key] = $sformatf(
            "tag %h issued at %0d, vs2 p%0d, vs1 p%0d, v0 p%0d, vd p%0d, %0d others in flight, ended %0d",
            timed[index].tag, timed[index].issued, timed[index].vs2, timed[index].vs1,
            timed[index].mask, timed[index].vd, timed[index].others, timed[index].ended);
      end
    end
    $display("scalar traffic: %0d timed, issued without FMA %0d, without gather %0d, without store %0d, without slide %0d",
             timed.size(), missing[0], missing[1], missing[2], missing[3]);

    foreach (classes[position])
    for (int masked = 0; masked < 2; masked++) begin
      string key = {classes[position], masked ? "_masked" : ""};
      int    wanted = expected_placements(classes[position], masked);
      if (classes[position] == "vmv_x_s" && masked) continue;
      if (!worst_all.exists(key)) begin
        fail($sformatf("no %s was measured", key));
        continue;
      end
      if (cases[key].size() < wanted) begin
        string missed = "";
        if (classes[position] == "vredsum_vs")
          for (int text = 0; text < (masked ? 64 : 16); text++) begin
            string name = $sformatf("vs1+%0d", text % 4);
            if (masked) name = {name, $sformatf("_v0+%0d", text / 4 % 4)};
            name = {name, $sformatf("_vd+%0d", masked ? text / 16 : text / 4)};
            if (!cases[key].exists(name)) missed = {missed, " ", name};
          end
        fail($sformatf("%s met %0d of its %0d bank placements, missing%s", key, cases[key].size(),
                       wanted, missed));
      end
      if (!worst.exists(key)) begin
        fail($sformatf("no %s issued with %s traffic in flight", key, need_text));
        continue;
      end
      $display("MEASURE %s_%s_issue_to_%s %0d %0d (%0d of %0d bank placements)", prefix, key,
               classes[position] == "vredsum_vs" ? "write" : "result", worst[key], limit,
               cases[key].size(), wanted);
      $display("scalar traffic: worst %s with %s traffic: %s, %0d in any traffic", key,
               need_text == "" ? "any" : need_text, worst_case[key], worst_all[key]);
      if (worst[key] > limit)
        tb_top.missed($sformatf("%s_%s_issue_to_%s", prefix, key,
                                classes[position] == "vredsum_vs" ? "write" : "result"),
                      $sformatf("%0d", worst[key]), $sformatf("%0d", limit));
    end
    return errors;
  endfunction

endmodule
