// Self-checking test of the walker model over hand-built Sv39 tables.
module tb_walker_model;

  import bv_mem_pkg::*;

  localparam int PA_W = 48;
  localparam int STRESS_WALKS = 3000;

  // PTE flags
  localparam bit [7:0] V = 8'h01;
  localparam bit [7:0] R = 8'h02;
  localparam bit [7:0] W = 8'h04;
  localparam bit [7:0] X = 8'h08;
  localparam bit [7:0] U = 8'h10;
  localparam bit [7:0] A = 8'h40;
  localparam bit [7:0] D = 8'h80;

  localparam bit [1:0] OK = 2'd0;
  localparam bit [1:0] PAGE = 2'd1;
  localparam bit [1:0] ACCESS = 2'd2;

  localparam longint unsigned ROOT = 64'h8010_0000;
  localparam longint unsigned LEVEL1 = 64'h8010_1000;
  localparam longint unsigned LEVEL0 = 64'h8010_2000;
  localparam bit [63:0] SATP_SV39 = {4'd8, 16'd0, 44'h80100};

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer                      errors = 0;
  longint unsigned             cycle = 0;

  reg                          req_valid_q;
  wire                         req_valid = req_valid_q && !rst;
  wire                         req_ready;
  reg              [      1:0] req_id;
  reg              [     26:0] req_vpn;
  reg                          req_store;
  reg              [      1:0] req_priv;
  reg                          req_sum;
  reg                          req_mxr;
  wire                         resp_valid;
  wire             [      1:0] resp_id;
  wire             [PA_W-13:0] resp_ppn;
  wire                         resp_mega;
  wire             [      5:0] resp_perm;
  wire             [      1:0] resp_fault;

  bv_walker_model #(
      .PA_W(PA_W)
  ) u_walker (
      .clk         (clk),
      .rst         (rst),
      .s_req_valid (req_valid),
      .s_req_ready (req_ready),
      .s_req_id    (req_id),
      .s_req_vpn   (req_vpn),
      .s_req_store (req_store),
      .s_req_priv  (req_priv),
      .s_req_sum   (req_sum),
      .s_req_mxr   (req_mxr),
      .m_resp_valid(resp_valid),
      .m_resp_id   (resp_id),
      .m_resp_ppn  (resp_ppn),
      .m_resp_mega (resp_mega),
      .m_resp_perm (resp_perm),
      .m_resp_fault(resp_fault)
  );

  // CASES
  typedef struct packed {
    bit [26:0] vpn;
    bit        store;
    bit [1:0]  priv;
    bit        sum;
    bit        mxr;
    bit [1:0]  fault;
    bit [35:0] ppn;
    bit        mega;
    bit [5:0]  perm;
  } case_t;

  case_t cases[$];
  case_t issue_queue[$];
  case_t in_flight[4];
  bit [3:0] busy = 0;
  int max_in_flight = 1;
  int answered = 0;
  int out_of_order = 0;
  longint unsigned issue_seq[4];
  longint unsigned seq_next = 0;

  function automatic case_t make(bit [26:0] vpn, bit store, bit [1:0] priv, bit sum, bit mxr,
                                 bit [1:0] fault, bit [35:0] ppn = 0, bit mega = 0,
                                 bit [5:0] perm = 0);
    case_t entry;
    entry.vpn   = vpn;
    entry.store = store;
    entry.priv  = priv;
    entry.sum   = sum;
    entry.mxr   = mxr;
    entry.fault = fault;
    entry.ppn   = ppn;
    entry.mega  = mega;
    entry.perm  = perm;
    return entry;
  endfunction

  function automatic bit [63:0] pte(bit [43:0] ppn, bit [7:0] flags);
    return {10'd0, ppn, 2'd0, flags};
  endfunction

  task automatic fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // PAGE TABLES
  task automatic build_tables();
    mem_clear();
    mem_write64(ROOT + 8 * 0, pte(44'h10000, V));
    mem_write64(ROOT + 8 * 1, pte(44'h80101, V));
    mem_write64(ROOT + 8 * 2, pte(44'h80000, V | R | W | X | A | D));
    mem_write64(ROOT + 8 * 3, 64'd0);

    mem_write64(LEVEL1 + 8 * 0, pte(44'h80102, V));
    mem_write64(LEVEL1 + 8 * 1, pte(44'h80400, V | R | W | X | U | A | D));
    mem_write64(LEVEL1 + 8 * 2, pte(44'h80401, V | R | U | A));
    mem_write64(LEVEL1 + 8 * 3, pte(44'h80103, V | A));

    mem_write64(LEVEL0 + 8 * 0, pte(44'h80200, V | R | W | U | A | D));
    mem_write64(LEVEL0 + 8 * 1, pte(44'h80201, V | R | U));
    mem_write64(LEVEL0 + 8 * 2, pte(44'h80202, V | R | W | U));
    mem_write64(LEVEL0 + 8 * 3, pte(44'h80203, V | X | U | A));
    mem_write64(LEVEL0 + 8 * 4, pte(44'h80204, V | R | W | A | D));
    mem_write64(LEVEL0 + 8 * 5, pte(44'h80205, R | W | U | A | D));
    mem_write64(LEVEL0 + 8 * 6, pte(44'h80206, V | W | U | A | D));
    mem_write64(LEVEL0 + 8 * 7, pte(44'h80207, V | R | U | A) | 64'h0040_0000_0000_0000);
    mem_write64(LEVEL0 + 8 * 8, pte(44'h10000, V | R | U));
    mem_write64(LEVEL0 + 8 * 9, pte(44'h80209, V | R | W | U | A | D));
    mem_write64(LEVEL0 + 8 * 10, pte(44'h8020a, V | R | W | U));
  endtask

  // Ordered so that every access that sets A or D comes before the accesses
  // that see the new bits.
  task automatic build_cases();
    cases.push_back(make(27'h40000, 0, 0, 0, 0, OK, 36'h80200, 0, 6'b111011));
    cases.push_back(make(27'h40000, 1, 0, 0, 0, OK, 36'h80200, 0, 6'b111011));
    cases.push_back(make(27'h40001, 0, 0, 0, 0, OK, 36'h80201, 0, 6'b011001));
    cases.push_back(make(27'h40001, 1, 0, 0, 0, PAGE));
    cases.push_back(make(27'h40002, 1, 0, 0, 0, OK, 36'h80202, 0, 6'b111011));
    cases.push_back(make(27'h40002, 0, 0, 0, 0, OK, 36'h80202, 0, 6'b111011));
    cases.push_back(make(27'h40003, 0, 0, 0, 0, PAGE));
    cases.push_back(make(27'h40003, 0, 0, 0, 1, OK, 36'h80203, 0, 6'b011100));
    cases.push_back(make(27'h40004, 0, 0, 0, 0, PAGE));
    cases.push_back(make(27'h40004, 0, 1, 0, 0, OK, 36'h80204, 0, 6'b110011));
    cases.push_back(make(27'h40005, 0, 1, 0, 0, PAGE));
    cases.push_back(make(27'h40006, 0, 0, 0, 0, PAGE));
    cases.push_back(make(27'h40007, 0, 0, 0, 0, PAGE));
    cases.push_back(make(27'h40008, 0, 0, 0, 0, ACCESS));
    cases.push_back(make(27'h40009, 0, 1, 0, 0, PAGE));
    cases.push_back(make(27'h40009, 0, 1, 1, 0, OK, 36'h80209, 0, 6'b111011));
    cases.push_back(make(27'h40205, 0, 0, 0, 0, OK, 36'h80400, 1, 6'b111111));
    cases.push_back(make(27'h40205, 1, 0, 0, 0, OK, 36'h80400, 1, 6'b111111));
    cases.push_back(make(27'h40400, 0, 0, 0, 0, PAGE));
    cases.push_back(make(27'h40600, 0, 1, 0, 0, PAGE));
    cases.push_back(make(27'h81234, 0, 1, 0, 0, OK, 36'h81200, 1, 6'b110111));
    cases.push_back(make(27'h81234, 0, 0, 0, 0, PAGE));
    cases.push_back(make(27'h00001, 0, 1, 0, 0, ACCESS));
    cases.push_back(make(27'hc0000, 0, 1, 0, 0, PAGE));
    cases.push_back(make(27'h40000, 0, 3, 0, 0, ACCESS));
    cases.push_back(make(27'h80010, 1, 3, 0, 0, OK, 36'h80000, 1, 6'b110111));
  endtask

  // REQUESTER
  function automatic bit vpn_in_flight(bit [26:0] vpn);
    for (int id = 0; id < 4; id++) if (busy[id] && in_flight[id].vpn == vpn) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int count_busy();
    return busy[0] + busy[1] + busy[2] + busy[3];
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      req_valid_q <= 1'b0;
      busy = 0;
    end else begin

      // answer
      if (resp_valid) begin
        case_t expected;
        expected = in_flight[resp_id];
        if (!busy[resp_id]) begin
          fail($sformatf("answer for idle ID %0d", resp_id));
        end else begin
          for (int id = 0; id < 4; id++)
          if (busy[id] && issue_seq[id] < issue_seq[resp_id]) begin
            out_of_order++;
            break;
          end
          if (resp_fault != expected.fault)
            fail($sformatf(
                 "VPN %h store %0d priv %0d: fault %0d, expected %0d",
                 expected.vpn,
                 expected.store,
                 expected.priv,
                 resp_fault,
                 expected.fault
                 ));
          else if (expected.fault == OK && (resp_ppn != expected.ppn ||
                                             resp_mega != expected.mega ||
                                             resp_perm != expected.perm))
            fail($sformatf(
                 "VPN %h: PPN %h mega %0d perm %b, expected %h %0d %b",
                 expected.vpn,
                 resp_ppn,
                 resp_mega,
                 resp_perm,
                 expected.ppn,
                 expected.mega,
                 expected.perm
                 ));
          busy[resp_id] = 1'b0;
          answered++;
        end
      end

      // request accepted
      if (req_valid && req_ready) begin
        busy[req_id] = 1'b1;
        issue_seq[req_id] = seq_next++;
      end

      // next request
      if (!req_valid || req_ready) begin
        req_valid_q <= 1'b0;
        if (issue_queue.size() > 0 && count_busy() + (req_valid && req_ready) < max_in_flight &&
            !vpn_in_flight(
                issue_queue[0].vpn
            )) begin
          case_t next;
          int    id;
          next = issue_queue.pop_front();
          id   = 0;
          while (busy[id]) id++;
          in_flight[id] = next;
          req_valid_q <= 1'b1;
          req_id    <= id;
          req_vpn   <= next.vpn;
          req_store <= next.store;
          req_priv  <= next.priv;
          req_sum   <= next.sum;
          req_mxr   <= next.mxr;
        end
      end
    end
  end

  task automatic run(case_t entry);
    issue_queue.push_back(entry);
    while (issue_queue.size() != 0 || busy != 0 || req_valid) @(posedge clk);
  endtask

  task automatic expect_pte(longint unsigned addr, bit [7:0] flags);
    bit [7:0] seen;
    seen = mem_read_byte(addr);
    if (seen != flags) fail($sformatf("PTE at %h has flags %h, expected %h", addr, seen, flags));
  endtask

  // SEQUENCE
  initial begin
    req_valid_q = 1'b0;
    build_tables();
    build_cases();
    u_walker.set_satp(SATP_SV39);
    u_walker.svade = 1'b0;  // the table cases below expect A and D updates

    repeat (3) @(posedge clk);
    rst <= 1'b0;
    repeat (2) @(posedge clk);

    // one walk at a time, in table order
    foreach (cases[i]) run(cases[i]);
    expect_pte(LEVEL0 + 8 * 1, V | R | U | A);
    expect_pte(LEVEL0 + 8 * 2, V | R | W | U | A | D);
    expect_pte(LEVEL0 + 8 * 8, V | R | U | A);
    expect_pte(LEVEL1 + 8 * 1, V | R | W | X | U | A | D);

    // injected faults win over the tables
    u_walker.inject_fault(27'h40000, PAGE);
    u_walker.inject_fault(27'h40205, ACCESS);
    run(make(27'h40000, 0, 0, 0, 0, PAGE));
    run(make(27'h40205, 0, 0, 0, 0, ACCESS));
    u_walker.clear_faults();
    run(cases[0]);

    // page fault instead of setting A
    u_walker.svade = 1'b1;
    run(make(27'h4000a, 0, 0, 0, 0, PAGE));
    expect_pte(LEVEL0 + 8 * 10, V | R | W | U);
    u_walker.svade = 1'b0;
    run(make(27'h4000a, 0, 0, 0, 0, OK, 36'h8020a, 0, 6'b011011));
    expect_pte(LEVEL0 + 8 * 10, V | R | W | U | A);

    // bare mode
    u_walker.set_satp(64'd0);
    run(make(27'h80123, 0, 0, 0, 0, OK, 36'h80000, 1, 6'b111111));
    run(make(27'h80123, 1, 1, 0, 0, OK, 36'h80000, 1, 6'b110111));
    run(make(27'h7ffff, 0, 1, 0, 0, ACCESS));
    u_walker.set_satp(SATP_SV39);

    // reset with walks in flight, then a walk right after
    max_in_flight = 4;
    for (int i = 0; i < 8; i++) issue_queue.push_back(cases[i]);
    repeat (3) @(posedge clk);
    rst <= 1'b1;
    issue_queue.delete();
    repeat (2) @(posedge clk);
    rst <= 1'b0;
    repeat (2) @(posedge clk);
    run(cases[0]);

    // four in flight, random cases
    for (int i = 0; i < STRESS_WALKS; i++)
    issue_queue.push_back(cases[$urandom_range(cases.size()-1)]);
    while (issue_queue.size() != 0 || busy != 0 || req_valid) @(posedge clk);

    u_walker.report();
    $display("answered %0d, out of order %0d", answered, out_of_order);
    if (out_of_order == 0) fail("answers never came out of order");
    if (errors == 0) $display("PASS tb_walker_model");
    else $display("FAIL tb_walker_model: %0d errors", errors);
    $finish;
  end

endmodule
