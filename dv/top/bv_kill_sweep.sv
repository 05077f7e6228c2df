module bv_kill_sweep (
    input wire    clk,
    input wire    rst,
    input longint cycle
);

  // Each acceptance of the marker instruction (+kill_mark, its instruction
  // word) starts a round, and the round kills a set number of cycles after
  // it. The first round kills at the first offset of +kill_sweep=FIRST,LAST
  // and every later round one cycle later, so the rounds move the kill over
  // every cycle of the transfers that follow the marker. The core sends the
  // killed instructions again, so a marker that was killed starts the next
  // round itself. Every kill notes which transfers took place in its cycle.
  localparam int EVENTS = 10;
  localparam int ACCEPT_LIMIT = 6;

  bit        enabled;
  int        first_offset;
  int        last_offset;
  bit [31:0] mark;
  int        next_offset;
  longint    kill_due = -1;
  longint    round_start;
  longint    last_kill = -1;
  bit        await_accept;
  bit        await_ready;
  int        kills;
  int        offsets_hit[int];
  int        accept_worst;
  int        ready_worst;
  int        unanswered;  // kills with nothing left to send
  int        event_kills[EVENTS];
  string     event_names[EVENTS] = '{
      "dispatch_to_queue",
      "queue_to_sequencer",
      "lane_write",
      "permute_issue",
      "permute_write",
      "axi_ar",
      "axi_r",
      "axi_aw",
      "axi_w",
      "axi_b"
  };

  initial begin
    string window;
    enabled = $value$plusargs("kill_sweep=%s", window);
    if (enabled && $sscanf(window, "%d,%d", first_offset, last_offset) != 2)
      $error("kill sweep: +kill_sweep=%s is not FIRST,LAST", window);
    if (enabled && !$value$plusargs("kill_mark=%h", mark))
      $error("kill sweep: +kill_sweep needs +kill_mark=INSN");
    next_offset = first_offset;
  end

  // TRANSFERS IN THE KILL CYCLE
  function automatic bit [EVENTS-1:0] transfers();
    bit [EVENTS-1:0] seen = '0;
    seen[0] = tb_top.probe.uop_transfer();
    seen[1] = tb_top.probe.groups_issued() != 0;
    for (int bank = 0; bank < 4; bank++) if (tb_top.probe.lane0_write(bank) >> 6) seen[2] = 1'b1;
    seen[3] = tb_top.probe.perm_issue();
    seen[4] = tb_top.probe.perm_write() >> 8;
    seen[5] = tb_top.m_axi_arvalid && tb_top.m_axi_arready;
    seen[6] = tb_top.m_axi_rvalid && tb_top.m_axi_rready;
    seen[7] = tb_top.m_axi_awvalid && tb_top.m_axi_awready;
    seen[8] = tb_top.m_axi_wvalid && tb_top.m_axi_wready;
    seen[9] = tb_top.m_axi_bvalid && tb_top.m_axi_bready;
    return seen;
  endfunction

  always @(negedge clk) begin
    if (!enabled) begin
    end else if (rst) begin
      kill_due     = -1;
      await_accept = 1'b0;
      await_ready  = 1'b0;
    end else begin
      // the kill of this cycle
      if (tb_top.s_kill) begin
        bit [EVENTS-1:0] seen;
        seen = transfers();
        if (kill_due >= 0 || last_kill < 0 || cycle != last_kill) begin
          kills++;
          for (int index = 0; index < EVENTS; index++) if (seen[index]) event_kills[index]++;
          if (kill_due >= 0) offsets_hit[int'(cycle - round_start)] = 1;
          kill_due = -1;
        end
        last_kill    = cycle;
        await_accept = 1'b1;
        await_ready  = 1'b1;
      end else begin
        if (await_ready && tb_top.s_insn_ready) begin
          if (cycle - last_kill > ready_worst) ready_worst = int'(cycle - last_kill);
          await_ready = 1'b0;
        end
        if (await_accept && tb_top.s_insn_valid && tb_top.s_insn_ready) begin
          if (cycle - last_kill > accept_worst) accept_worst = int'(cycle - last_kill);
          await_accept = 1'b0;
        end else if (await_accept && cycle - last_kill > ACCEPT_LIMIT) begin
          if (tb_top.s_insn_valid || tb_top.core.next_record < tb_top.core.records.size()) begin
            if (cycle - last_kill > accept_worst) accept_worst = int'(cycle - last_kill);
          end else unanswered++;
          await_accept = 1'b0;
        end
      end

      // a new round at the marker, and the kill request one cycle ahead
      if (tb_top.s_insn_valid && tb_top.s_insn_ready && !tb_top.s_kill &&
          tb_top.s_insn_bits == mark && kill_due < 0 && next_offset <= last_offset) begin
        round_start = cycle;
        kill_due    = cycle + next_offset;
        next_offset++;
      end
      if (kill_due >= 0 && cycle + 1 >= kill_due) tb_top.core.request_kill();
    end
  end

  // REPORT
  function automatic int report();
    int    failures = 0;
    string missed = "";
    if (!enabled) return 0;
    $display("MEASURE kill_sweep_kill_to_accept %0d %0d (%0d kills)", accept_worst, ACCEPT_LIMIT,
             kills);
    $display("MEASURE kill_sweep_kill_to_ready %0d", ready_worst);
    $display("kill sweep: %0d of %0d offsets from %0d to %0d killed on time, %0d kills left nothing to send",
             offsets_hit.size(), last_offset - first_offset + 1, first_offset, last_offset,
             unanswered);
    foreach (event_kills[index]) begin
      $display("kill sweep: %0d kills with %s in their cycle", event_kills[index],
               event_names[index]);
      if (event_kills[index] == 0) missed = {missed, " ", event_names[index]};
    end
    if (next_offset <= last_offset) begin
      $error("kill sweep: the program ended at offset %0d of %0d", next_offset, last_offset);
      failures++;
    end
    if (missed != "") begin
      $error("kill sweep: no kill met%s", missed);
      failures++;
    end
    if (accept_worst > ACCEPT_LIMIT) begin
      $error("kill sweep: an instruction was accepted %0d cycles after a kill, limit %0d",
             accept_worst, ACCEPT_LIMIT);
      failures++;
    end
    return failures;
  endfunction

endmodule
