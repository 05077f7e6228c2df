`include "bv_defs.vh"

module tb_fpu;

  // VECTORS
  typedef struct {
    bit          divide;
    string       name;
    logic [31:0] insn;
    logic [2:0]  sew;
    logic [2:0]  frm;
    logic [63:0] scalar;
    logic [63:0] vs1;
    logic [63:0] vs2;
    logic [63:0] vd;
    logic [7:0]  mask;
    logic [7:0]  active;
    logic [63:0] data;
    logic [63:0] care;
    logic [7:0]  bits;
    logic [7:0]  bits_care;
    logic [4:0]  fflags;
  } vector_t;

  vector_t vectors[$];
  int errors = 0;

  task automatic load_vectors(string path);
    int handle;
    int line_number = 0;
    string text;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL tb_fpu cannot open vector file %s", path);
      $fatal(1, "no vectors");
    end
    while (!$feof(handle)) begin
      vector_t v;
      string kind;
      int fields;
      text = "";
      void'($fgets(text, handle));
      line_number++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      fields = $sscanf(text, "%s %s %h %h %h %h %h %h %h %h %h %h %h %h %h %h", kind, v.name,
                       v.insn, v.sew, v.frm, v.scalar, v.vs1, v.vs2, v.vd, v.mask, v.active,
                       v.data, v.care, v.bits, v.bits_care, v.fflags);
      if (fields != 16 || !(kind == "P" || kind == "D")) begin
        $display("FAIL tb_fpu %s line %0d unreadable: %s", path, line_number, text);
        $fatal(1, "bad vector file");
      end
      v.divide = kind == "D";
      vectors.push_back(v);
    end
    $fclose(handle);
  endtask

  function automatic int fdiv_run(logic [2:0] sew);
    case (sew)
      3'd1: return `BV_FDIV_RUN_H;
      3'd2: return `BV_FDIV_RUN_S;
      default: return `BV_FDIV_RUN_D;
    endcase
  endfunction

  // DUT
  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  reg s_valid;
  reg [31:0] s_insn;
  reg [2:0] s_sew;
  reg [2:0] s_frm;
  reg [63:0] s_scalar;
  reg [63:0] s_vs1;
  reg [63:0] s_vs2;
  reg [63:0] s_vd;
  reg [7:0] s_mask;
  reg [7:0] s_active;
  wire s_ready;
  wire m_valid;
  wire [63:0] m_data;
  wire [7:0] m_bits;
  wire [4:0] m_fflags;
  wire [63:0] m_div_data;
  wire [4:0] m_div_fflags;

  bv_fpu u_fpu (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (s_valid),
      .s_ready     (s_ready),
      .s_insn      (s_insn),
      .s_sew       (s_sew),
      .s_frm       (s_frm),
      .s_scalar    (s_scalar),
      .s_vs1       (s_vs1),
      .s_vs2       (s_vs2),
      .s_vd        (s_vd),
      .s_mask      (s_mask),
      .s_active    (s_active),
      .m_valid     (m_valid),
      .m_data      (m_data),
      .m_bits      (m_bits),
      .m_fflags    (m_fflags),
      .m_div_data  (m_div_data),
      .m_div_fflags(m_div_fflags)
  );

  // SCOREBOARD
  localparam int SLOT_IDLE = 0;
  localparam int SLOT_PIPE = 1;
  localparam int SLOT_DIVIDE = 2;
  localparam int SLOT_RESET = 3;  // cut by a reset

  typedef struct {
    int kind;
    int index;
  } slot_t;

  int cycle = 0;
  int checked = 0;
  int held_checks = 0;
  int pipe_under_divide = 0;
  int abandoned = 0;
  int cancelled = 0;
  bit next_rst = 1;
  bit rst_seen = 1;
  slot_t pipe[$];
  int work[$];
  bit done[];

  bit div_busy = 0;
  bit div_checked = 0;
  int div_due = 0;
  int div_index = 0;
  int div_start = 0;
  bit div_killer = 0;  // this run abandoned the one before it

  // last completed run, whose result stays until the next run's result replaces it
  bit kept_valid = 0;
  int kept_index = 0;
  int kept_checks = 0;

  // abandoned runs by format (SEW 16, 32, 64) and by the cycle of the run that was cut
  bit kill_sweep = 0;
  int kills[4][64];
  bit format_seen[4];

  function automatic string describe(int index);
    vector_t v = vectors[index];
    return $sformatf("%s sew=%0d frm=%0d vs2=%h vs1=%h scalar=%h vd=%h mask=%h active=%h",
                     v.name, 8 << v.sew, v.frm, v.vs2, v.vs1, v.scalar, v.vd, v.mask, v.active);
  endfunction

  task automatic report(int index, string what, logic [63:0] expected, logic [63:0] seen);
    errors++;
    if (errors <= 10) begin
      $display("FAIL cycle %0d %s: %s expected %h seen %h", cycle, describe(index), what, expected,
               seen);
    end
  endtask

  task automatic check_outputs();
    slot_t slot;
    if (pipe.size() >= `BV_LAT_FMA) begin
      slot = pipe.pop_front();
      case (slot.kind)
        SLOT_IDLE: begin
          if (m_valid !== 1'b0) begin
            errors++;
            if (errors <= 10) $display("FAIL cycle %0d m_valid %b after an idle cycle", cycle, m_valid);
          end
          if (m_fflags !== 5'd0) begin
            errors++;
            if (errors <= 10) $display("FAIL cycle %0d m_fflags %b after an idle cycle", cycle, m_fflags);
          end
        end
        // Every start, a divide included, gives m_valid, and no pipeline claims a divide, so its
        // flags must be clear. The lane ORs m_fflags in whenever m_valid is high.
        SLOT_DIVIDE: begin
          if (m_valid !== 1'b1) begin
            errors++;
            if (errors <= 10) $display("FAIL cycle %0d m_valid %b after a divide start", cycle, m_valid);
          end
          if (m_fflags !== 5'd0) begin
            errors++;
            if (errors <= 10) begin
              $display("FAIL cycle %0d m_fflags %b after a divide start", cycle, m_fflags);
            end
          end
        end
        SLOT_RESET: begin
          if (m_valid !== 1'b0) begin
            errors++;
            if (errors <= 10) $display("FAIL cycle %0d m_valid %b after a reset", cycle, m_valid);
          end
        end
        SLOT_PIPE: begin
          vector_t v = vectors[slot.index];
          checked++;
          done[slot.index] = 1;
          if (m_valid !== 1'b1) report(slot.index, "m_valid", 1, m_valid);
          if ((m_data & v.care) !== v.data) report(slot.index, "m_data", v.data, m_data & v.care);
          if ((m_bits & v.bits_care) !== v.bits) begin
            report(slot.index, "m_bits", v.bits, m_bits & v.bits_care);
          end
          if (m_fflags !== v.fflags) report(slot.index, "m_fflags", v.fflags, m_fflags);
        end
        default: ;
      endcase
    end

    if (div_busy && cycle >= div_due) begin
      vector_t v = vectors[div_index];
      if (!div_checked) begin
        checked++;
        done[div_index] = 1;
        div_checked = 1;
      end else begin
        held_checks++;
      end
      if (m_div_data !== v.data) begin
        report(div_index, cycle > div_due ? "m_div_data held" : "m_div_data", v.data, m_div_data);
      end
      if (m_div_fflags !== v.fflags) begin
        report(div_index, cycle > div_due ? "m_div_fflags held" : "m_div_fflags", v.fflags,
               m_div_fflags);
      end
    end else if (div_busy && kept_valid) begin
      // an abandoned run leaves the last result in place
      vector_t v = vectors[kept_index];
      kept_checks++;
      if (m_div_data !== v.data) begin
        report(kept_index, "m_div_data during a later run", v.data, m_div_data);
      end
      if (m_div_fflags !== v.fflags) begin
        report(kept_index, "m_div_fflags during a later run", v.fflags, m_div_fflags);
      end
    end

    if (!rst && !rst_seen && s_ready !== 1'b1) begin
      errors++;
      if (errors <= 10) $display("FAIL cycle %0d s_ready low out of reset", cycle);
    end
  endtask

  // check this cycle's outputs, then drive the next inputs
  task automatic step(bit valid, int index);
    slot_t slot;
    vector_t v;
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_seen = rst;
    rst = next_rst;
    if (valid) begin
      v = vectors[index];
    end else begin
      v = vectors[$urandom % vectors.size()];
    end
    s_valid = valid;
    s_insn = v.insn;
    s_sew = v.sew;
    s_frm = v.frm;
    s_scalar = v.scalar;
    s_vs1 = v.vs1;
    s_vs2 = v.vs2;
    s_vd = v.vd;
    s_mask = v.mask;
    s_active = v.active;

    slot.kind = SLOT_IDLE;
    slot.index = index;
    if (rst) begin
      // work in flight is abandoned by the reset and issued again later
      foreach (pipe[i]) begin
        if (pipe[i].kind == SLOT_PIPE) begin
          work.push_back(pipe[i].index);
          cancelled++;
        end
        pipe[i].kind = SLOT_RESET;
      end
      if (div_busy && !div_checked) begin
        work.push_back(div_index);
        cancelled++;
      end
      if (valid) begin
        work.push_back(index);
        cancelled++;
      end
      div_busy = 0;
      kept_valid = 0;
      slot.kind = SLOT_RESET;
    end else if (valid && v.divide) begin
      div_killer = div_busy && !div_checked;
      if (div_killer) begin
        work.push_back(div_index);
        abandoned++;
        kills[vectors[div_index].sew][cycle-div_start]++;
      end else if (div_busy) begin
        kept_valid = 1;
        kept_index = div_index;
      end
      div_busy = 1;
      div_start = cycle;
      div_checked = 0;
      div_due = cycle + fdiv_run(v.sew);
      div_index = index;
      slot.kind = SLOT_DIVIDE;
    end else if (valid) begin
      slot.kind = SLOT_PIPE;
      if (div_busy && !div_checked) pipe_under_divide++;
    end
    pipe.push_back(slot);
  endtask

  task automatic idle();
    step(0, 0);
  endtask

  // first cycle of the running divide, from the next cycle on, at which no run of its format
  // has been cut yet, or 0 when there is none
  function automatic int uncut_cycle();
    int sew = vectors[div_index].sew;
    for (int at = cycle + 1 - div_start; at < fdiv_run(sew); at++) begin
      if (at > 0 && kills[sew][at] == 0) return at;
    end
    return 0;
  endfunction

  // formats whose divides were seen but not cut at every cycle of their run
  function automatic string uncut_formats();
    string missing = "";
    for (int sew = 1; sew < 4; sew++) begin
      if (!format_seen[sew]) continue;
      for (int at = 1; at < fdiv_run(sew); at++) begin
        if (kills[sew][at] == 0) begin
          missing = {missing, $sformatf(" FP%0d", 8 << sew)};
          break;
        end
      end
    end
    return missing;
  endfunction

  // WATCHDOG
  int limit_cycles;

  initial begin
    if (!$value$plusargs("limit=%d", limit_cycles)) limit_cycles = 2000000;
    repeat (limit_cycles) @(posedge clk);
    $display("FAIL tb_fpu watchdog after %0d cycles", limit_cycles);
    $fatal(1, "watchdog");
  end

  // SEQUENCE
  initial begin
    int seed;
    string path;
    automatic int issued = 0;
    int reset_at;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    kill_sweep = $test$plusargs("kill_sweep");
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL tb_fpu no +vectors file given");
      $fatal(1, "no vectors");
    end
    void'($urandom(seed));
    load_vectors(path);
    $display("tb_fpu: %0d vectors from %s", vectors.size(), path);
    if (vectors.size() == 0) begin
      $display("FAIL tb_fpu %s holds no vectors", path);
      $fatal(1, "no vectors");
    end
    done = new[vectors.size()];
    foreach (vectors[i]) work.push_back(i);
    reset_at = vectors.size() / 2;

    s_valid = 0;
    s_insn = 0;
    s_sew = 0;
    s_frm = 0;
    s_scalar = 0;
    s_vs1 = 0;
    s_vs2 = 0;
    s_vd = 0;
    s_mask = 0;
    s_active = 0;
    repeat (3) idle();
    next_rst = 0;
    repeat (2) idle();

    while (work.size() != 0) begin
      automatic int index = work.pop_front();
      if ($urandom % 6 == 0) idle();

      // A divide waits for the running one, or sometimes abandons it. The sweep cuts runs at
      // each of their cycles in turn, the last included, and lets every cutting run finish.
      if (vectors[index].divide) format_seen[vectors[index].sew] = 1;
      if (vectors[index].divide && div_busy && !div_checked) begin
        automatic int cut = kill_sweep && !div_killer ? uncut_cycle() : 0;
        if (cut != 0) begin
          while (cycle + 1 < div_start + cut) idle();
        end else if (kill_sweep || $urandom % 6 != 0) begin
          while (div_busy && cycle < div_due - 1) idle();
          repeat ($urandom % 3) idle();
        end
      end
      step(1, index);
      issued++;

      if (issued == reset_at) begin
        next_rst = 1;
        idle();
        if (work.size() != 0) step(1, work.pop_front());
        next_rst = 0;
        if (work.size() != 0) step(1, work.pop_front());
      end
    end
    repeat (`BV_FDIV_RUN_D + `BV_LAT_FMA + 4) idle();

    begin
      automatic int missing = 0;
      foreach (done[i]) if (!done[i]) missing++;
      $display("tb_fpu: %s vectors=%0d checks=%0d held=%0d kept=%0d under_divide=%0d abandoned=%0d",
               path, vectors.size(), checked, held_checks, kept_checks, pipe_under_divide,
               abandoned);
      for (int sew = 1; sew < 4; sew++) begin
        automatic int last = kills[sew][fdiv_run(sew)-1];
        if (format_seen[sew]) begin
          $display("tb_fpu: FP%0d runs cut in their last cycle: %0d", 8 << sew, last);
        end
      end
      if (kill_sweep && uncut_formats() != "") begin
        errors++;
        $display("FAIL tb_fpu runs not cut at every cycle for%s", uncut_formats());
      end
      if (missing != 0) begin
        errors++;
        $display("FAIL tb_fpu %0d of %0d vectors were never checked", missing, vectors.size());
      end
    end
    if (errors == 0) begin
      $display("PASS tb_fpu seed=%0d checks=%0d vectors=%0d", seed, checked, vectors.size());
    end else begin
      $error("FAIL tb_fpu seed=%0d errors=%0d checks=%0d vectors=%0d", seed, errors, checked,
             vectors.size());
    end
    $finish;
  end

endmodule
