`include "bv_defs.vh"

module bv_slide_rate (
    input wire    clk,
    input wire    rst,
    input longint cycle
);

  // A run is a sequence of slides of one kind, LMUL and mask setting taken by the permute unit
  // with no other permute micro-op between them. Each group write is charged to the run whose
  // micro-op owns its physical register. A single unmasked slide at LMUL 8 must write its 32
  // groups on consecutive cycles.
  typedef struct {
    string  name;
    int     lmul;
    bit     masked;
    int     uops;
    int     writes;
    longint accepted;
    longint first_write;
    longint last_write;
  } run_t;

  bit   enabled;
  run_t runs[$];
  int   owner[64];
  bit   open;

  initial enabled = $test$plusargs("measure_slides");

  function automatic string slide_name(bit [31:0] insn);
    string base;
    if (insn[6:0] != 7'b1010111 || insn[31:27] != 5'b00111) return "";
    base = insn[26] ? "down" : "up";
    case (insn[14:12])
      3'b011: return {"vslide", base, ".vi"};
      3'b100: return {"vslide", base, ".vx"};
      3'b110: return {"vslide1", base, ".vx"};
      3'b101: return {"vfslide1", base, ".vf"};
      default: return "";
    endcase
  endfunction

  always @(negedge clk) begin
    if (!enabled) begin
    end else if (rst) begin
      runs.delete();
      foreach (owner[preg]) owner[preg] = -1;
      open = 0;
    end else begin
      if (tb_top.probe.perm_issue()) begin
        automatic bit [`BV_UOP_W-1:0] uop = tb_top.probe.perm_issue_uop();
        automatic string name = slide_name(uop[31:0]);
        automatic int lmul = uop[`BV_UOP_LMUL];
        automatic bit masked = !uop[`BV_VM];
        automatic int owned = (name == "") ? -1 : runs.size();
        if (name != "" && open && runs[$].name == name && runs[$].lmul == lmul &&
            runs[$].masked == masked)
          owned = runs.size() - 1;
        if (owned == runs.size())
          runs.push_back('{name: name, lmul: lmul, masked: masked, uops: 0, writes: 0,
                           accepted: cycle, first_write: -1, last_write: -1});
        if (owned >= 0) runs[owned].uops++;
        open = (name != "");
        for (int index = 0; index < uop[`BV_UOP_NREG]; index++)
        owner[(uop[`BV_UOP_PD]>>(6*index))&6'h3f] = owned;
      end
      begin
        automatic bit [8:0] write = tb_top.probe.perm_write();
        automatic int run = owner[write[5:0]];
        if (write[8] && run >= 0) begin
          if (runs[run].first_write < 0) runs[run].first_write = cycle;
          runs[run].last_write = cycle;
          runs[run].writes++;
        end
      end
    end
  end

  function automatic int report();
    int failures = 0;
    string lmuls[8] = '{"m1", "m2", "m4", "m8", "m_reserved", "mf8", "mf4", "mf2"};
    if (!enabled) return 0;
    foreach (runs[index]) begin
      automatic run_t run = runs[index];
      automatic longint span = run.last_write - run.first_write;
      $display("MEASURE slide_run %0d %s e8 %s%s: %0d micro-ops, %0d group writes, %0d cycles from acceptance to the last write, %0d from the first write to the last, %0.3f groups a cycle",
               index, run.name, lmuls[run.lmul], run.masked ? " masked" : "", run.uops, run.writes,
               run.last_write - run.accepted, span, real'(run.writes) / real'(span + 1));
      if (run.uops == 1 && run.lmul == 3 && !run.masked && (run.writes != 32 || span != 31)) begin
        $error("tb: slide run %0d at LMUL 8 wrote %0d groups over %0d cycles", index, run.writes,
               span + 1);
        failures++;
      end
    end
    if (runs.size() == 0) begin
      $error("tb: no slide was measured");
      failures++;
    end
    return failures;
  endfunction

endmodule
