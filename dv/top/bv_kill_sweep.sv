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
  // With +kill_need=A,B the transfers between the units (the probe's list) are
  // noted instead in the kill cycle and the three cycles after it, and each
  // named one must appear in every cycle of its window in the probe.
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
  localparam int TRANSFERS = 35;  // the probe's transfer list
  string     needed[$];  // +kill_need: transfers that must meet the units' kill
  int        transfer_kills[4][TRANSFERS];  // in the kill cycle and the three cycles after it
  int        since_kill = 4;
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
    if ($value$plusargs("kill_need=%s", window)) begin
      automatic int start = 0;
      for (int index = 0; index <= window.len(); index++)
      if (index == window.len() || window[index] == ",") begin
        needed.push_back(window.substr(start, index - 1));
        start = index + 1;
      end
    end
    if (needed.size() != 0 && !enabled) $error("kill sweep: +kill_need needs +kill_sweep");
    if (TRANSFERS != tb_top.probe.KILL_TRANSFERS)
      $error("kill sweep: %0d transfers here, %0d in the probe", TRANSFERS,
             tb_top.probe.KILL_TRANSFERS);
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
      since_kill   = 4;
      await_accept = 1'b0;
      await_ready  = 1'b0;
    end else begin
      // transfers in the kill cycle and the three cycles after it
      since_kill = tb_top.s_kill ? 0 : since_kill < 4 ? since_kill + 1 : 4;
      if (since_kill < 4) begin
        automatic bit [TRANSFERS-1:0] moving = tb_top.probe.kill_transfers();
        for (int index = 0; index < TRANSFERS; index++)
        if (moving[index]) transfer_kills[since_kill][index]++;
      end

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
    if (needed.size() == 0) begin
      foreach (event_kills[index]) begin
        $display("kill sweep: %0d kills with %s in their cycle", event_kills[index],
                 event_names[index]);
        if (event_kills[index] == 0) missed = {missed, " ", event_names[index]};
      end
    end else begin
      for (int index = 0; index < TRANSFERS; index++)
      $display("kill sweep: %s in %0d, %0d, %0d and %0d kills at 0 to 3 cycles after s_kill",
               tb_top.probe.kill_transfer_name(index), transfer_kills[0][index],
               transfer_kills[1][index], transfer_kills[2][index], transfer_kills[3][index]);
      foreach (needed[position]) begin
        int found = -1;
        bit [3:0] window;
        for (int index = 0; index < TRANSFERS; index++)
        if (tb_top.probe.kill_transfer_name(index) == needed[position]) found = index;
        if (found < 0) begin
          $error("kill sweep: +kill_need names no transfer %s", needed[position]);
          failures++;
        end else begin
          window = tb_top.probe.kill_transfer_window(found);
          for (int age = 0; age < 4; age++)
          if (window[age] && transfer_kills[age][found] == 0)
            missed = {missed, $sformatf(" %s(%0d)", needed[position], age)};
        end
      end
    end
    if (next_offset <= last_offset) begin
      $error("kill sweep: the program ended at offset %0d of %0d", next_offset, last_offset);
      failures++;
    end
    if (missed != "") begin
      $error("kill sweep: no kill met%s", missed);
      failures++;
    end
    if (accept_worst > ACCEPT_LIMIT)
      tb_top.missed("kill_sweep_kill_to_accept", $sformatf("%0d", accept_worst),
                    $sformatf("%0d", ACCEPT_LIMIT));
    return failures;
  endfunction

endmodule
