// Self-checking testbench of the TLB against an Sv39 reference walk.
module tb_tlb;

  import bv_mem_pkg::*;

  localparam int PA_W = 48;
  localparam int PPN_W = PA_W - 12;
  localparam bit [1:0] PRIV_U = 2'd0;
  localparam bit [1:0] PRIV_S = 2'd1;
  localparam bit [1:0] PRIV_M = 2'd3;
  localparam bit [1:0] RES_HIT = 2'd0;
  localparam bit [1:0] RES_MISS = 2'd1;
  localparam bit [1:0] RES_FAULT = 2'd2;
  localparam bit [1:0] EXP_OK = 2'd0;
  localparam bit [1:0] EXP_PAGE = 2'd1;
  localparam bit [1:0] EXP_ACCESS = 2'd2;

  // PAGE TABLES
  localparam longint unsigned ROOT = 64'h8000_0000;
  localparam longint unsigned LEVEL1 = 64'h8000_1000;
  localparam longint unsigned LEVEL0 = 64'h8000_2000;
  localparam longint unsigned DATA = 64'h8010_0000;
  localparam longint unsigned SATP = {4'd8, 16'd0, 44'h8_0000};

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer errors = 0;
  integer seed = 1;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  reg              ld_valid = 1'b0;
  wire             ld_ready;
  reg  [PPN_W-1:0] ld_vpn = 0;
  reg  [      1:0] ld_priv = 0;
  reg              ld_sum = 1'b0;
  reg              ld_mxr = 1'b0;
  wire             ld_resp_valid;
  wire [      1:0] ld_resp_result;
  wire             ld_resp_access;
  wire [PPN_W-1:0] ld_resp_ppn;
  wire             ld_resp_mega;
  reg              st_valid = 1'b0;
  wire             st_ready;
  reg  [PPN_W-1:0] st_vpn = 0;
  reg  [      1:0] st_priv = 0;
  reg              st_sum = 1'b0;
  reg              st_mxr = 1'b0;
  wire             st_resp_valid;
  wire [      1:0] st_resp_result;
  wire             st_resp_access;
  wire [PPN_W-1:0] st_resp_ppn;
  wire             st_resp_mega;
  wire             walk_done;
  wire             ptw_valid;
  wire             ptw_ready;
  wire [      1:0] ptw_id;
  wire [     26:0] ptw_vpn;
  wire             ptw_store;
  wire [      1:0] ptw_priv;
  wire             ptw_sum;
  wire             ptw_mxr;
  wire             walker_valid;
  wire [      1:0] walker_id;
  wire [PPN_W-1:0] walker_ppn;
  wire             walker_mega;
  wire [      5:0] walker_perm;
  wire [      1:0] walker_fault;
  reg              kill = 1'b0;
  reg              flush_valid = 1'b0;
  wire             flush_ready;
  wire             idle;

  // Hand-made answers replace the walker for entries the walker would never produce.
  reg              manual = 1'b0;
  reg              manual_valid = 1'b0;
  reg  [      1:0] manual_id = 0;
  reg  [PPN_W-1:0] manual_ppn = 0;
  reg  [      5:0] manual_perm = 0;
  reg              manual_ready = 1'b0;

  bv_tlb #(
      .PA_W(PA_W)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_kill       (kill),
      .s_ld_valid   (ld_valid),
      .s_ld_ready   (ld_ready),
      .s_ld_vpn     (ld_vpn),
      .s_ld_priv    (ld_priv),
      .s_ld_sum     (ld_sum),
      .s_ld_mxr     (ld_mxr),
      .m_ld_valid   (ld_resp_valid),
      .m_ld_result  (ld_resp_result),
      .m_ld_access  (ld_resp_access),
      .m_ld_ppn     (ld_resp_ppn),
      .m_ld_mega    (ld_resp_mega),
      .s_st_valid   (st_valid),
      .s_st_ready   (st_ready),
      .s_st_vpn     (st_vpn),
      .s_st_priv    (st_priv),
      .s_st_sum     (st_sum),
      .s_st_mxr     (st_mxr),
      .m_st_valid   (st_resp_valid),
      .m_st_result  (st_resp_result),
      .m_st_access  (st_resp_access),
      .m_st_ppn     (st_resp_ppn),
      .m_st_mega    (st_resp_mega),
      .m_walk_done  (walk_done),
      .m_ptw_valid  (ptw_valid),
      .m_ptw_ready  (manual ? manual_ready : ptw_ready),
      .m_ptw_id     (ptw_id),
      .m_ptw_vpn    (ptw_vpn),
      .m_ptw_store  (ptw_store),
      .m_ptw_priv   (ptw_priv),
      .m_ptw_sum    (ptw_sum),
      .m_ptw_mxr    (ptw_mxr),
      .s_ptw_valid  (manual ? manual_valid : walker_valid),
      .s_ptw_id     (manual ? manual_id : walker_id),
      .s_ptw_ppn    (manual ? manual_ppn : walker_ppn),
      .s_ptw_mega   (manual ? 1'b0 : walker_mega),
      .s_ptw_perm   (manual ? manual_perm : walker_perm),
      .s_ptw_fault  (manual ? 2'd0 : walker_fault),
      .s_flush_valid(flush_valid),
      .s_flush_ready(flush_ready),
      .m_idle       (idle)
  );

  bv_walker_model #(
      .PA_W(PA_W)
  ) u_walker (
      .clk         (clk),
      .rst         (rst),
      .s_req_valid (ptw_valid & ~manual),
      .s_req_ready (ptw_ready),
      .s_req_id    (ptw_id),
      .s_req_vpn   (ptw_vpn),
      .s_req_store (ptw_store),
      .s_req_priv  (ptw_priv),
      .s_req_sum   (ptw_sum),
      .s_req_mxr   (ptw_mxr),
      .m_resp_valid(walker_valid),
      .m_resp_id   (walker_id),
      .m_resp_ppn  (walker_ppn),
      .m_resp_mega (walker_mega),
      .m_resp_perm (walker_perm),
      .m_resp_fault(walker_fault)
  );

  // TABLE BUILDING
  function automatic bit [63:0] pte(longint unsigned pa, bit [7:0] flags);
    return {10'd0, 44'(pa >> 12), 2'b00, flags};
  endfunction

  function automatic void put_pte(longint unsigned table_base, int index, bit [63:0] value);
    mem_write64(table_base + 8 * index, value);
  endfunction

  // Leaf flags of level-0 page n: D A G U X W R V
  function automatic bit [7:0] page_flags(int n);
    bit [7:0] flags;
    case (n % 8)
      0: flags = 8'b1100_0111;  // R W
      1: flags = 8'b1100_0011;  // R
      2: flags = 8'b1100_1001;  // X only
      3: flags = 8'b0000_0111;  // R W, A and D clear
      4: flags = 8'b0100_0111;  // R W, D clear
      5: flags = 8'b1100_0110;  // invalid
      6: flags = 8'b1100_0101;  // W without R
      default: flags = 8'b1100_1111;  // R W X
    endcase
    flags[4] = (n / 8) % 2;
    return flags;
  endfunction

  // VPNs: level-0 pages at vpn1 = 1, a 2 MiB page at vpn1 = 2, a misaligned
  // 2 MiB leaf at vpn1 = 3, nothing at vpn1 = 4, a leaf outside memory at
  // vpn1 = 5 and a 1 GiB page at vpn2 = 1.
  function automatic bit [26:0] vpn_of(int kind, int index);
    case (kind)
      0: return {9'd0, 9'd1, 9'(index)};
      1: return {9'd0, 9'd2, 9'(index)};
      2: return {9'd0, 9'd3, 9'(index)};
      3: return {9'd0, 9'd4, 9'(index)};
      4: return {9'd0, 9'd5, 9'(index)};
      default: return {9'd1, 9'(index), 9'(index * 3)};
    endcase
  endfunction

  task automatic build_tables();
    mem_clear();
    put_pte(ROOT, 0, pte(LEVEL1, 8'h01));
    put_pte(ROOT, 1, pte(64'h8000_0000, 8'b1100_1111));
    put_pte(LEVEL1, 1, pte(LEVEL0, 8'h01));
    put_pte(LEVEL1, 2, pte(64'h8040_0000, 8'b1101_0111));
    put_pte(LEVEL1, 3, pte(64'h8041_0000, 8'b1100_0111));
    put_pte(LEVEL1, 5, pte(64'h1000_0000, 8'b1100_0111));
    for (int n = 0; n < 64; n++) begin
      put_pte(LEVEL0, n, pte(DATA + 4096 * ((n * 37) % 97), page_flags(n)));
    end
  endtask

  // REFERENCE WALK
  // Sv39 as the privileged specification gives it, with A and D set by hardware.
  function automatic void reference(input bit [26:0] vpn, input bit store, input bit [1:0] priv,
                                    input bit sum, input bit mxr, output bit [1:0] outcome,
                                    output bit [PPN_W-1:0] ppn);
    longint unsigned table_base = ROOT;
    outcome = EXP_PAGE;
    ppn = 0;
    for (int level = 2; level >= 0; level--) begin
      longint unsigned address = table_base + 8 * vpn[9*level+:9];
      bit [63:0] entry;
      bit [43:0] entry_ppn;
      if (!mem_in_range(address, 8)) begin
        outcome = EXP_ACCESS;
        return;
      end
      entry = mem_read64(address);
      entry_ppn = entry[53:10];
      if (!entry[0] || (!entry[1] && entry[2]) || entry[63:54] != 0) return;
      if (!entry[1] && !entry[3]) begin
        if (level == 0) return;
        table_base = 64'(entry_ppn) << 12;
        continue;
      end
      if (priv == PRIV_U && !entry[4]) return;
      if (priv == PRIV_S && entry[4] && !sum) return;
      if (store && !entry[2]) return;
      if (!store && !(entry[1] || (mxr && entry[3]))) return;
      if (level > 0 && (entry_ppn & ((44'd1 << (9 * level)) - 1)) != 0) return;
      for (int bit_index = 0; bit_index < 9 * level; bit_index++) begin
        entry_ppn[bit_index] = vpn[bit_index];
      end
      if (!mem_in_range(64'(entry_ppn) << 12, 4096)) begin
        outcome = EXP_ACCESS;
        return;
      end
      outcome = EXP_OK;
      ppn = entry_ppn[PPN_W-1:0];
      return;
    end
  endfunction

  // STATISTICS
  integer stat_hits = 0;
  integer stat_misses = 0;
  integer stat_faults = 0;
  integer stat_first_hits = 0;
  integer walks_in_flight = 0;
  integer walks_max = 0;
  integer walks_started = 0;
  bit     ptw_fire_last = 1'b0;
  bit     resp_seen_last = 1'b0;
  bit     walk_done_last = 1'b0;
  integer installs_adjacent = 0;  // walks ended in consecutive cycles

  always @(posedge clk) begin
    walk_done_last <= walk_done;
    if (walk_done && walk_done_last) installs_adjacent <= installs_adjacent + 1;
  end

  always @(posedge clk) begin
    if (rst) begin
      walks_in_flight <= 0;
    end else begin
      walks_in_flight <= walks_in_flight + (ptw_valid & (manual ? manual_ready : ptw_ready)) -
          (manual ? manual_valid : walker_valid);
      if (ptw_valid & (manual ? manual_ready : ptw_ready)) walks_started <= walks_started + 1;
      if (walks_in_flight > walks_max) walks_max <= walks_in_flight;
    end
  end

  // PORT DRIVERS
  // The answer is sampled one cycle after acceptance. A miss is retried after the next
  // walk_done pulse, which may come with the miss itself.
  task automatic lookup(input int port, input bit [26:0] vpn, input bit [1:0] priv, input bit sum,
                        input bit mxr, output bit [1:0] result, output bit access,
                        output bit [PPN_W-1:0] ppn, output int tries);
    bit done_seen;
    int wait_cycles;
    tries = 0;
    forever begin
      if (port == 0) begin
        ld_valid <= 1'b1;
        ld_vpn   <= vpn;
        ld_priv  <= priv;
        ld_sum   <= sum;
        ld_mxr   <= mxr;
      end else begin
        st_valid <= 1'b1;
        st_vpn   <= vpn;
        st_priv  <= priv;
        st_sum   <= sum;
        st_mxr   <= mxr;
      end
      do @(posedge clk); while (!(port == 0 ? ld_ready : st_ready));
      if (port == 0) ld_valid <= 1'b0;
      else st_valid <= 1'b0;
      @(posedge clk);
      tries++;
      if (!(port == 0 ? ld_resp_valid : st_resp_valid)) begin
        $error("port %0d: no answer one cycle after acceptance (cycle %0d)", port, cycle);
        errors++;
        result = RES_FAULT;
        return;
      end
      result = port == 0 ? ld_resp_result : st_resp_result;
      access = port == 0 ? ld_resp_access : st_resp_access;
      ppn = port == 0 ? ld_resp_ppn : st_resp_ppn;
      if (result != RES_MISS) return;
      stat_misses++;
      done_seen   = walk_done;
      wait_cycles = 0;
      while (!done_seen) begin
        @(posedge clk);
        done_seen = walk_done;
        wait_cycles++;
        if (wait_cycles > 2000) begin
          $error("port %0d: VPN %h never resolved", port, vpn);
          for (int k = 0; k < 4; k++)
          $display(
              "slot %0d state %0d vpn %h waiters %b",
              k,
              u_dut.slot_state_reg[k],
              u_dut.slot_vpn_reg[k],
              u_dut.slot_waiters_reg[k]
          );
          errors++;
          return;
        end
      end
    end
  endtask

  task automatic check_lookup(input int port, input bit [26:0] vpn, input bit [1:0] priv,
                              input bit sum, input bit mxr, output int tries);
    bit [1:0] result;
    bit access;
    bit [PPN_W-1:0] ppn;
    bit [1:0] outcome;
    bit [PPN_W-1:0] expected_ppn;
    lookup(port, vpn, priv, sum, mxr, result, access, ppn, tries);
    reference(vpn, port == 1, priv, sum, mxr, outcome, expected_ppn);
    if (result == RES_HIT) stat_hits++;
    if (result == RES_FAULT) stat_faults++;
    if (result == RES_HIT && tries == 1) stat_first_hits++;
    if (outcome == EXP_OK && (result != RES_HIT || ppn != expected_ppn)) begin
      $error("port %0d vpn %h priv %0d sum %0d mxr %0d: expected PPN %h, seen result %0d PPN %h",
             port, vpn, priv, sum, mxr, expected_ppn, result, ppn);
      errors++;
    end
    if (outcome != EXP_OK && (result != RES_FAULT || access != (outcome == EXP_ACCESS))) begin
      $error(
          "port %0d vpn %h priv %0d sum %0d mxr %0d: expected fault %0d, seen result %0d access %0d",
          port, vpn, priv, sum, mxr, outcome, result, access);
      errors++;
    end
  endtask

  function automatic bit [26:0] random_vpn();
    int pick = $urandom_range(0, 99);
    if (pick < 70) return vpn_of(0, $urandom_range(0, 47));
    if (pick < 80) return vpn_of(1, $urandom_range(0, 511));
    if (pick < 90) return vpn_of(5, $urandom_range(0, 15));
    return vpn_of($urandom_range(2, 4), $urandom_range(0, 3));
  endfunction

  task automatic random_traffic(input int port, input int count);
    int tries;
    for (int i = 0; i < count; i++) begin
      check_lookup(port, random_vpn(), $urandom_range(0, 1) ? PRIV_S : PRIV_U, $urandom_range(0, 1),
                   $urandom_range(0, 1), tries);
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end
  endtask

  task automatic do_reset();
    rst <= 1'b1;
    ld_valid <= 1'b0;
    st_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
  endtask

  // Expects the answer of a single lookup without retrying.
  task automatic expect_once(input int port, input bit [PPN_W-1:0] vpn, input bit [1:0] priv,
                             input bit [1:0] expected, input string what);
    if (port == 0) begin
      ld_valid <= 1'b1;
      ld_vpn   <= vpn;
      ld_priv  <= priv;
      ld_sum   <= 1'b0;
      ld_mxr   <= 1'b0;
    end else begin
      st_valid <= 1'b1;
      st_vpn   <= vpn;
      st_priv  <= priv;
      st_sum   <= 1'b0;
      st_mxr   <= 1'b0;
    end
    do @(posedge clk); while (!(port == 0 ? ld_ready : st_ready));
    if (port == 0) ld_valid <= 1'b0;
    else st_valid <= 1'b0;
    @(posedge clk);
    if ((port == 0 ? ld_resp_result : st_resp_result) != expected) begin
      $error("%s: expected result %0d, seen %0d", what, expected,
             port == 0 ? ld_resp_result : st_resp_result);
      errors++;
    end
  endtask

  task automatic wait_walk_done();
    int guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!walk_done && guard < 500);
  endtask

  // DIRECTED CASES
  task automatic test_permissions();
    int tries;
    $display("permissions");
    for (int n = 0; n < 16; n++) begin
      for (int mode = 0; mode < 16; mode++) begin
        check_lookup(mode % 2, vpn_of(0, n), mode[1] ? PRIV_U : PRIV_S, mode[2], mode[3], tries);
      end
    end
    check_lookup(0, vpn_of(5, 3), PRIV_S, 1'b0, 1'b0, tries);
    check_lookup(1, vpn_of(5, 3), PRIV_U, 1'b0, 1'b0, tries);
    check_lookup(0, vpn_of(1, 7), PRIV_S, 1'b0, 1'b0, tries);
    check_lookup(0, vpn_of(2, 0), PRIV_S, 1'b0, 1'b0, tries);
    check_lookup(0, vpn_of(3, 0), PRIV_S, 1'b0, 1'b0, tries);
    check_lookup(0, vpn_of(4, 0), PRIV_S, 1'b0, 1'b0, tries);
  endtask

  task automatic test_dirty_rewalk();
    int tries;
    int walks_before;
    $display("dirty bit rewalk");
    // page 36 has D clear: a load installs it, and the store must walk again
    check_lookup(0, vpn_of(0, 36), PRIV_S, 1'b0, 1'b0, tries);
    check_lookup(0, vpn_of(0, 36), PRIV_S, 1'b0, 1'b0, tries);
    if (tries != 1) begin
      $error("dirty rewalk: second load lookup should hit at once");
      errors++;
    end
    walks_before = walks_started;
    check_lookup(1, vpn_of(0, 36), PRIV_S, 1'b0, 1'b0, tries);
    if (tries < 2 || walks_started == walks_before) begin
      $error("dirty rewalk: store on an entry with D clear did not walk (tries %0d)", tries);
      errors++;
    end
    if (!mem_read64(LEVEL0 + 8 * 36) [7]) begin
      $error("dirty rewalk: D not set in the PTE");
      errors++;
    end
    check_lookup(1, vpn_of(0, 36), PRIV_S, 1'b0, 1'b0, tries);
    if (tries != 1) begin
      $error("dirty rewalk: store after the rewalk should hit at once");
      errors++;
    end
  endtask

  task automatic test_accessed_rewalk();
    bit [26:0] vpn = vpn_of(0, 32);
    $display("accessed bit rewalk");
    // A hand-made answer installs an entry with A clear, which the walker never returns.
    manual <= 1'b1;
    manual_ready <= 1'b0;
    expect_once(0, vpn, PRIV_S, RES_MISS, "A clear: first lookup");
    while (!ptw_valid) @(posedge clk);
    manual_id <= ptw_id;
    manual_ready <= 1'b1;
    @(posedge clk);
    manual_ready <= 1'b0;
    manual_valid <= 1'b1;
    manual_ppn   <= 36'h8_0123;
    manual_perm  <= 6'b000111;
    @(posedge clk);
    manual_valid <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    manual <= 1'b0;
    expect_once(0, vpn, PRIV_S, RES_MISS, "A clear: hit must walk again");
    wait_walk_done();
    expect_once(0, vpn, PRIV_S, RES_HIT, "A clear: after the rewalk");
  endtask

  task automatic test_four_walks();
    bit [1:0] result;
    bit access;
    bit [PPN_W-1:0] ppn;
    int tries;
    int walks_before;
    $display("four walks and hits under misses");
    do_reset();
    u_walker.set_fixed(60);
    @(posedge clk);
    // warm one page, then start five misses and hit the warm page under them
    check_lookup(0, vpn_of(0, 0), PRIV_S, 1'b0, 1'b0, tries);
    walks_max = 0;
    for (int n = 0; n < 5; n++)
      expect_once(n % 2, vpn_of(0, 8 + 8 * (n % 2) + n), PRIV_S, RES_MISS, "distinct miss");
    expect_once(0, vpn_of(0, 8), PRIV_S, RES_MISS, "join of a walk in flight");
    expect_once(0, vpn_of(0, 0), PRIV_S, RES_HIT, "hit under four misses");
    expect_once(1, vpn_of(0, 0), PRIV_S, RES_HIT, "store hit under four misses");
    repeat (80) @(posedge clk);
    // both ports miss on one page in the same cycle: one walk only
    walks_before = walks_started;
    fork
      expect_once(0, vpn_of(0, 2), PRIV_S, RES_MISS, "same page from both ports: load");
      expect_once(1, vpn_of(0, 2), PRIV_S, RES_MISS, "same page from both ports: store");
    join
    repeat (80) @(posedge clk);
    if (walks_started != walks_before + 1) begin
      $error("same page from both ports: %0d walks started", walks_started - walks_before);
      errors++;
    end
    if (walks_max != 4) begin
      $error("four walks: at most %0d walks were in flight", walks_max);
      errors++;
    end
    u_walker.set_random(1, 12, 20);
  endtask

  // Two pages of one 2 MiB page miss on both ports at once, so their walks answer in
  // consecutive cycles and the second install must drop the entry of the first.
  task automatic test_back_to_back_installs();
    $display("back-to-back installs of one 2 MiB page");
    do_reset();
    u_walker.set_fixed(20);
    @(posedge clk);
    fork
      expect_once(0, vpn_of(1, 3), PRIV_U, RES_MISS, "back to back: load miss");
      expect_once(1, vpn_of(1, 7), PRIV_U, RES_MISS, "back to back: store miss");
    join
    repeat (40) @(posedge clk);
    if (installs_adjacent == 0) begin
      $error("back to back: the two installs did not come in consecutive cycles");
      errors++;
    end
    expect_once(0, vpn_of(1, 7), PRIV_U, RES_HIT, "back to back: load hit");
    expect_once(1, vpn_of(1, 3), PRIV_U, RES_HIT, "back to back: store hit");
    u_walker.set_random(1, 12, 20);
  endtask

  task automatic test_kill_during_walk();
    int walks_before;
    int tries;
    bit [26:0] vpn = vpn_of(0, 16);
    bit [26:0] bad = vpn_of(0, 21);
    $display("kill during a walk");
    do_reset();
    u_walker.set_fixed(40);
    expect_once(0, vpn, PRIV_S, RES_MISS, "kill: first miss");
    repeat (5) @(posedge clk);
    kill <= 1'b1;
    @(posedge clk);
    kill <= 1'b0;
    repeat (3) @(posedge clk);
    walks_before = walks_started;
    expect_once(0, vpn, PRIV_S, RES_MISS, "kill: resent access joins the walk");
    wait_walk_done();
    expect_once(0, vpn, PRIV_S, RES_HIT, "kill: walk answer installed after the kill");
    if (walks_started != walks_before) begin
      $error("kill: the resent access started a second walk");
      errors++;
    end
    // a faulting walk is forgotten on kill and walked again
    expect_once(0, bad, PRIV_S, RES_MISS, "kill: faulting page miss");
    repeat (5) @(posedge clk);
    kill <= 1'b1;
    @(posedge clk);
    kill <= 1'b0;
    wait_walk_done();
    expect_once(0, bad, PRIV_S, RES_MISS, "kill: fault forgotten, walk again");
    wait_walk_done();
    expect_once(0, bad, PRIV_S, RES_FAULT, "kill: fault after the new walk");
    expect_once(0, bad, PRIV_S, RES_MISS, "fault told once");
    wait_walk_done();
    check_lookup(0, bad, PRIV_S, 1'b0, 1'b0, tries);
    // The kill is applied a cycle after the pulse. A lookup taken in either cycle leaves no
    // waiter, so the fault of a walk it started is not kept for a later lookup.
    fork
      begin
        @(posedge clk);
        kill <= 1'b0;
      end
      begin
        kill <= 1'b1;
        expect_once(0, vpn_of(0, 29), PRIV_S, RES_MISS, "kill: lookup in the kill cycle");
      end
    join
    kill <= 1'b1;
    @(posedge clk);
    kill <= 1'b0;
    expect_once(0, vpn_of(0, 37), PRIV_S, RES_MISS, "kill: lookup as the kill is applied");
    repeat (100) @(posedge clk);
    expect_once(0, vpn_of(0, 29), PRIV_S, RES_MISS, "kill: no fault kept after a kill-cycle lookup");
    expect_once(0, vpn_of(0, 37), PRIV_S, RES_MISS, "kill: no fault kept after a late lookup");
    wait_walk_done();
    wait_walk_done();
    expect_once(0, vpn_of(0, 29), PRIV_S, RES_FAULT, "kill: fault of the new walk");
    expect_once(0, vpn_of(0, 37), PRIV_S, RES_FAULT, "kill: fault of the second new walk");
    u_walker.set_random(1, 12, 20);
  endtask

  task automatic test_flush();
    int guard;
    int tries;
    $display("flush with walks in flight");
    do_reset();
    u_walker.set_fixed(30);
    check_lookup(0, vpn_of(0, 0), PRIV_S, 1'b0, 1'b0, tries);
    expect_once(0, vpn_of(0, 24), PRIV_S, RES_MISS, "flush: miss before flush");
    expect_once(1, vpn_of(0, 31), PRIV_S, RES_MISS, "flush: store miss before flush");
    flush_valid <= 1'b1;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
      if (flush_ready && !idle) begin
        $error("flush: accepted with a walk in flight");
        errors++;
      end
    end while (!flush_ready && guard < 200);
    flush_valid <= 1'b0;
    if (guard < 20) begin
      $error("flush: accepted after %0d cycles, before the walks could end", guard);
      errors++;
    end
    @(posedge clk);
    expect_once(0, vpn_of(0, 0), PRIV_S, RES_MISS, "flush: entry cleared");
    expect_once(0, vpn_of(0, 24), PRIV_S, RES_MISS, "flush: installed walk cleared");
    wait_walk_done();
    u_walker.set_random(1, 12, 20);
  endtask

  task automatic test_reset_in_traffic();
    $display("reset in mid-traffic");
    u_walker.set_random(5, 30, 10);
    fork
      random_traffic(0, 30);
      random_traffic(1, 30);
      begin
        repeat (40) @(posedge clk);
      end
    join_any
    disable fork;
    rst <= 1'b1;
    ld_valid <= 1'b0;
    st_valid <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (ld_ready || st_ready || flush_ready || ptw_valid) begin
      $error("reset: a port is ready or a walk is requested in reset");
      errors++;
    end
    rst <= 1'b0;
    @(posedge clk);
    if (ld_ready || st_ready || flush_ready) begin
      $error("reset: a port is ready in the cycle reset is released");
      errors++;
    end
    // first access right after reset: the TLB is empty
    expect_once(0, vpn_of(0, 0), PRIV_S, RES_MISS, "reset: entries cleared");
    wait_walk_done();
    expect_once(0, vpn_of(0, 0), PRIV_S, RES_HIT, "reset: walk after reset");
  endtask

  // M privilege without translation: identity answer at once, no walk and no entry
  // that a later S or U access could hit.
  task automatic expect_identity(input int port, input bit [PPN_W-1:0] vpn, input string what);
    int walks_before = walks_started;
    expect_once(port, vpn, PRIV_M, RES_HIT, what);
    if ((port == 0 ? ld_resp_ppn : st_resp_ppn) != vpn ||
        (port == 0 ? ld_resp_mega : st_resp_mega)) begin
      $error("%s: expected identity PPN %h, seen PPN %h mega %0d", what, vpn,
             port == 0 ? ld_resp_ppn : st_resp_ppn, port == 0 ? ld_resp_mega : st_resp_mega);
      errors++;
    end
    repeat (3) @(posedge clk);
    if (walks_started != walks_before || ptw_valid) begin
      $error("%s: an M lookup started a walk", what);
      errors++;
    end
  endtask

  task automatic test_machine_mode();
    int tries;
    bit [26:0] page = vpn_of(0, 9);
    $display("machine mode");
    expect_identity(0, page, "M load lookup");
    expect_identity(1, page, "M store lookup");
    expect_once(0, page, PRIV_S, RES_MISS, "S load lookup after M lookups");
    wait_walk_done();
    check_lookup(0, page, PRIV_S, 1'b0, 1'b0, tries);
    expect_once(1, page, PRIV_S, RES_MISS, "S store lookup after M lookups");
    wait_walk_done();
    check_lookup(1, page, PRIV_S, 1'b0, 1'b0, tries);
    expect_identity(0, page, "M load lookup of a page held for S");
    expect_identity(1, vpn_of(2, 0), "M store lookup of a faulting page");
    expect_identity(0, vpn_of(1, 5), "M load lookup inside a 2 MiB page");
    expect_identity(0, {9'h1a5, page}, "M load lookup above 2^39");
    expect_identity(1, {9'h0c3, vpn_of(1, 5)}, "M store lookup above 2^39");
    expect_once(1, vpn_of(2, 0), PRIV_S, RES_MISS, "S store lookup of a faulting page");
    wait_walk_done();
    check_lookup(1, vpn_of(2, 0), PRIV_S, 1'b0, 1'b0, tries);
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    build_tables();
    u_walker.set_satp(SATP);
    u_walker.set_random(1, 12, 20);
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    test_permissions();
    test_dirty_rewalk();
    test_accessed_rewalk();
    $display("random traffic");
    fork
      random_traffic(0, 400);
      random_traffic(1, 400);
    join
    test_four_walks();
    test_back_to_back_installs();
    test_kill_during_walk();
    test_flush();
    test_reset_in_traffic();
    test_machine_mode();
    build_tables();
    do_reset();
    $display("random traffic after reset");
    fork
      random_traffic(0, 200);
      random_traffic(1, 200);
    join

    u_walker.report();
    $display("lookups: %0d hits (%0d at once), %0d faults, %0d misses; %0d walks", stat_hits,
             stat_first_hits, stat_faults, stat_misses, walks_started);
    if (errors == 0) $display("PASS tb_tlb seed %0d", seed);
    else begin
      $display("FAIL tb_tlb seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_tlb: timeout");
    $fatal(1);
  end

endmodule
