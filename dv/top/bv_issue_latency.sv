module bv_issue_latency (
    input wire    clk,
    input wire    rst,
    input longint cycle,
    input wire    result_valid  // m_result
);

  // The scalar results are timed to m_result. vredsum has none, so it is
  // timed to the lane 0 write of group 0 of its destination, which holds
  // element 0. Each micro-op is matched to the next such event, which holds
  // while only one permute micro-op runs at a time (+serial).
  localparam int LIMIT = 12;

  typedef struct {
    string  name;
    longint issued;
    int     dest;
  } pending_t;

  bit       enabled;
  pending_t pending[$];
  int       worst[string];
  int       count[string];

  initial enabled = $test$plusargs("measure_issue_serial");

  function automatic string class_of(bit [31:0] insn);
    if (insn[6:0] != 7'b1010111 || insn[14:12] != 3'b010) return "";
    if (insn[31:26] == 6'b010000 && insn[19:15] == 5'b00000) return "vmv_x_s";
    if (insn[31:26] == 6'b010000 && insn[19:15] == 5'b10000) return "vcpop_m";
    if (insn[31:26] == 6'b000000) return "vredsum_vs";
    return "";
  endfunction

  function automatic void record(int index);
    int latency = int'(cycle - pending[index].issued);
    string name = pending[index].name;
    if (!worst.exists(name) || latency > worst[name]) worst[name] = latency;
    count[name] = count.exists(name) ? count[name] + 1 : 1;
    pending.delete(index);
  endfunction

  always @(negedge clk) begin
    if (!enabled) begin
    end else if (rst) begin
      pending.delete();
    end else begin
      // results of this cycle first, then the issue of this cycle
      if (result_valid)
        foreach (pending[index])
        if (pending[index].name != "vredsum_vs") begin
          record(index);
          break;
        end
      for (int bank = 0; bank < 4; bank++) begin
        automatic bit [6:0] write = tb_top.probe.lane0_write(bank);
        if (write[6])
          foreach (pending[index])
          if (pending[index].name == "vredsum_vs" && pending[index].dest == write[5:0] &&
              pending[index].dest % 4 == bank) begin
            record(index);
            break;
          end
      end
      if (tb_top.probe.perm_issue()) begin
        automatic string name = class_of(tb_top.probe.perm_issue_insn());
        if (name != "")
          pending.push_back('{name: name, issued: cycle, dest: tb_top.probe.perm_issue_dest()});
      end
    end
  end

  // One line per class, with the limit, and a failure for each class over it
  // or never seen.
  function automatic int report();
    int failures = 0;
    if (!enabled) return 0;
    foreach (count[name]) begin
      $display("MEASURE issue_%s %0d %0d (%0d measured)", name, worst[name], LIMIT, count[name]);
      if (worst[name] > LIMIT)
        tb_top.missed({"issue_", name}, $sformatf("%0d", worst[name]), $sformatf("%0d", LIMIT));
    end
    if (count.size() < 3) begin
      $error("tb: only %0d of the three scalar-result classes were measured", count.size());
      failures++;
    end
    return failures;
  endfunction

endmodule
