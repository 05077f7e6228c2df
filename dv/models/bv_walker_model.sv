// Usage
//
//   Compile bv_mem_pkg.sv ahead of it. Tables are read from the image that
//   bv_l2_model serves, and A and D are written to it only with +ptw_set_ad.
//
//   Parameters  PA_W (48).
//   Ports       clk, rst, the request side s_req_* (connect the top's m_ptw_*)
//               and the answer side m_resp_* (connect the top's s_ptw_*).
//
//   Plusargs    +seed=N                random stream
//               +satp=HEX              satp at time 0 (mode 0 bare, 8 Sv39)
//               +ptw_fixed=N           every answer N cycles after its request
//               +ptw_lat_min=N         random latency bounds
//               +ptw_lat_max=N
//               +ptw_stall=P           percent of cycles the request is refused
//               +ptw_set_ad            set A and D instead of a page fault
//               +ptw_page_fault=VPN    inject a page fault (hex VPN)
//               +ptw_access_fault=VPN  inject an access fault (hex VPN)
//
//   Tasks       set_satp(satp), set_fixed(lat), set_random(lat_min, lat_max,
//               stall), delay_vpn(vpn, cycles), inject_fault(vpn, fault),
//               clear_faults(), walk(...) for a direct lookup, report,
//               outstanding() for the walks not yet answered.
//
//   A walk reads the tables when its answer is sent. Bare mode and M-mode
//   accesses get an identity mapping whose U bit matches the privilege of the
//   request, so the TLB check passes for that privilege.
module bv_walker_model #(
    parameter PA_W = 48
) (
    input wire clk,
    input wire rst,

    // REQUESTS
    input  wire        s_req_valid,
    output reg         s_req_ready,
    input  wire [ 1:0] s_req_id,
    input  wire [26:0] s_req_vpn,
    input  wire        s_req_store,
    input  wire [ 1:0] s_req_priv,
    input  wire        s_req_sum,
    input  wire        s_req_mxr,

    // ANSWERS
    output reg             m_resp_valid,
    output reg [      1:0] m_resp_id,
    output reg [PA_W-13:0] m_resp_ppn,
    output reg             m_resp_mega,
    output reg [      5:0] m_resp_perm,
    output reg [      1:0] m_resp_fault
);

  import bv_mem_pkg::*;

  localparam bit [1:0] FAULT_NONE = 2'd0;
  localparam bit [1:0] FAULT_PAGE = 2'd1;
  localparam bit [1:0] FAULT_ACCESS = 2'd2;
  localparam bit [1:0] PRIV_U = 2'd0;
  localparam bit [1:0] PRIV_S = 2'd1;
  localparam bit [1:0] PRIV_M = 2'd3;

  // PTE bits
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;

  typedef struct packed {
    bit [1:0]  id;
    bit [26:0] vpn;
    bit        store;
    bit [1:0]  priv;
    bit        sum;
    bit        mxr;
    bit [63:0] due;
  } request_t;

  typedef struct packed {
    bit [43:0] ppn;
    bit        mega;
    bit [5:0]  perm;
    bit [1:0]  fault;
  } answer_t;

  // SETTINGS
  bit              [63:0] satp = 0;
  bit                     fixed_mode = 1'b0;
  int unsigned            fixed_latency = 10;
  int unsigned            latency_min = 1;
  int unsigned            latency_max = 30;
  int unsigned            stall_percent = 20;
  bit                     svade = 1'b1;  // A and D are never written, as in Spike
  bit              [ 1:0] injected               [bit [26:0]];
  int                     vpn_delay              [bit [26:0]];
  longint unsigned        rng_state;

  // STATE
  longint unsigned        cycle = 0;
  request_t               pending                [$];
  bit                     rst_last = 1'b1;

  // STATISTICS
  longint unsigned        stat_walks = 0;
  int                     stat_max_in_flight = 0;
  bit                     measures_printed = 1'b0;
  longint unsigned        stat_cycles_at[5];  // cycles with 0 to 4 walks in flight
  longint unsigned        stat_page_faults = 0;
  longint unsigned        stat_access_faults = 0;
  longint unsigned        stat_ad_updates = 0;

  // RANDOM STREAM
  function automatic int unsigned random_below(int unsigned bound);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return bound == 0 ? 0 : int'(rng_state % bound);
  endfunction

  // CONTROL TASKS
  task automatic set_satp(bit [63:0] value);
    if (value[63:60] != 4'd0 && value[63:60] != 4'd8)
      $error("walker: satp mode %0d is neither bare nor Sv39", value[63:60]);
    satp = value;
  endtask

  task automatic set_fixed(int unsigned lat);
    fixed_mode = 1'b1;
    fixed_latency = lat < 1 ? 1 : lat;
  endtask

  task automatic set_random(int unsigned lat_min, int unsigned lat_max, int unsigned stall);
    fixed_mode = 1'b0;
    latency_min = lat_min < 1 ? 1 : lat_min;
    latency_max = lat_max < latency_min ? latency_min : lat_max;
    stall_percent = stall > 95 ? 95 : stall;
  endtask

  // Injected faults stay until cleared and win over the tables.
  task automatic inject_fault(bit [26:0] vpn, bit [1:0] fault);
    if (fault == FAULT_NONE) injected.delete(vpn);
    else injected[vpn] = fault;
  endtask

  task automatic clear_faults();
    injected.delete();
  endtask

  task automatic delay_vpn(bit [26:0] vpn, int cycles);
    vpn_delay[vpn] = cycles;
  endtask

  function automatic int outstanding();
    return pending.size();
  endfunction

  task automatic report();
    $display("walker: %0d walks, %0d page faults, %0d access faults, %0d A/D updates", stat_walks,
             stat_page_faults, stat_access_faults, stat_ad_updates);
    $display("walker: %0d walks in flight at most, cycles with 1 to 4 in flight: %0d %0d %0d %0d",
             stat_max_in_flight, stat_cycles_at[1], stat_cycles_at[2], stat_cycles_at[3],
             stat_cycles_at[4]);
    if ($test$plusargs("measure_mem") && !measures_printed) begin
      measures_printed = 1'b1;
      $display("MEASURE walks_in_flight %0d", stat_max_in_flight);
    end
  endtask

  // START-UP
  initial begin
    int        value;
    bit [63:0] wide;

    s_req_ready  = 1'b0;
    m_resp_valid = 1'b0;
    m_resp_id    = 0;
    m_resp_ppn   = 0;
    m_resp_mega  = 1'b0;
    m_resp_perm  = 0;
    m_resp_fault = 0;
    rng_state    = 64'h6a09_e667_f3bc_c908;
    if ($value$plusargs("seed=%d", value)) rng_state = rng_state ^ (64'(value) * 64'h9e37_79b9);
    if ($value$plusargs("satp=%h", wide)) set_satp(wide);
    if ($value$plusargs("ptw_fixed=%d", value)) set_fixed(value);
    if ($value$plusargs("ptw_lat_min=%d", value)) latency_min = value < 1 ? 1 : value;
    if ($value$plusargs("ptw_lat_max=%d", value)) latency_max = value;
    if (latency_max < latency_min) latency_max = latency_min;
    if ($value$plusargs("ptw_stall=%d", value)) stall_percent = value > 95 ? 95 : value;
    if ($test$plusargs("ptw_set_ad")) svade = 1'b0;
    if ($value$plusargs("ptw_page_fault=%h", wide)) inject_fault(wide[26:0], FAULT_PAGE);
    if ($value$plusargs("ptw_access_fault=%h", wide)) inject_fault(wide[26:0], FAULT_ACCESS);
  end

  // IDENTITY MAPPING
  function automatic answer_t identity(bit [26:0] vpn, bit [1:0] priv);
    answer_t answer;
    longint unsigned page = 64'(vpn) << 12;
    longint unsigned mega_page = 64'(vpn[26:9]) << 21;

    answer.perm = 6'b110111;
    answer.perm[3] = priv == PRIV_U;
    answer.fault = FAULT_NONE;
    if (mem_in_range(mega_page, 64'h20_0000)) begin
      answer.ppn  = 44'(vpn) & ~44'h1ff;
      answer.mega = 1'b1;
    end else begin
      answer.ppn  = 44'(vpn);
      answer.mega = 1'b0;
      if (!mem_in_range(page, 4096)) answer.fault = FAULT_ACCESS;
    end
    return answer;
  endfunction

  // SV39 WALK
  function automatic answer_t walk(bit [26:0] vpn, bit store, bit [1:0] priv, bit sum, bit mxr);
    answer_t         answer;
    longint unsigned base = 64'(satp[43:0]) << 12;
    bit              translated = 1'b0;

    answer = '0;
    if (satp[63:60] == 4'd0 || priv == PRIV_M) return identity(vpn, priv);

    answer.fault = FAULT_PAGE;
    for (int level = 2; level >= 0; level--) begin
      longint unsigned        pte_addr = base + 8 * 64'(vpn[9*level+:9]);
      bit              [63:0] pte;
      bit              [43:0] ppn;
      bit              [ 7:0] ad;

      if (!mem_in_range(pte_addr, 8)) begin
        answer.fault = FAULT_ACCESS;
        break;
      end
      pte = mem_read64(pte_addr);
      ppn = pte[53:10];

      // reserved, PBMT and N bits
      if (pte[63:54] != 0) break;

      // pointer to the next level
      if (pte[PTE_V] && !pte[PTE_R] && !pte[PTE_W] && !pte[PTE_X]) begin
        if (pte[PTE_D] || pte[PTE_A] || pte[PTE_U]) break;
        base = 64'(ppn) << 12;
        continue;
      end

      // leaf checks
      if (!pte[PTE_V] || !pte[PTE_R] && pte[PTE_W]) break;
      if (pte[PTE_U] ? priv == PRIV_S && !sum : priv != PRIV_S) break;
      if (store ? !(pte[PTE_R] && pte[PTE_W]) : !pte[PTE_R] && !(mxr && pte[PTE_X])) break;
      if (level > 0 && (ppn & ((44'd1 << (9 * level)) - 1)) != 0) break;

      ad = 8'h40 | (store ? 8'h80 : 8'h00);
      if ((pte[7:0] & ad) != ad) begin
        if (svade) break;
        pte[7:0] |= ad;
        mem_write64(pte_addr, pte);
        stat_ad_updates++;
      end

      // 1 GiB leaves are cut down to the 2 MiB piece of the address
      answer.mega  = level > 0;
      answer.ppn   = level == 2 ? {ppn[43:18], vpn[17:9], 9'd0} : ppn;
      answer.perm  = {pte[PTE_D], pte[PTE_A], pte[PTE_U], pte[PTE_X], pte[PTE_W], pte[PTE_R]};
      answer.fault = FAULT_NONE;
      translated   = 1'b1;

      // The bytes of the page itself must be memory, as in Spike's PMA check.
      if (!mem_in_range(64'(answer.ppn) << 12, answer.mega ? 64'h20_0000 : 64'd4096)) begin
        if (answer.mega && mem_in_range((64'(answer.ppn) | 64'(vpn[8:0])) << 12, 4096)) begin
          answer.ppn  = answer.ppn | 44'(vpn[8:0]);
          answer.mega = 1'b0;
        end else begin
          answer.fault = FAULT_ACCESS;
        end
      end
      break;
    end

    if (!translated && answer.fault == FAULT_NONE) answer.fault = FAULT_PAGE;
    if (answer.fault != FAULT_NONE) begin
      answer.ppn  = 0;
      answer.mega = 1'b0;
      answer.perm = 0;
    end
    return answer;
  endfunction

  // ANSWER SELECTION
  function automatic int pick_answer();
    int candidates[$];
    for (int i = 0; i < pending.size(); i++) if (pending[i].due <= cycle) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    if (fixed_mode) return candidates[0];
    return candidates[random_below(candidates.size())];
  endfunction

  // CLOCKED BEHAVIOUR
  always @(posedge clk) begin
    if (rst) begin
      pending.delete();
      s_req_ready  <= 1'b0;
      m_resp_valid <= 1'b0;
      if (s_req_valid === 1'b1) $error("walker: request while reset is asserted");
    end else begin
      int index;

      if ($isunknown(s_req_valid)) $error("walker: request valid is unknown");
      if (rst_last && s_req_valid === 1'b1)
        $error("walker: request in the first cycle after reset");

      // request accepted this cycle
      if (s_req_valid === 1'b1 && s_req_ready) begin
        request_t request;
        request.id = s_req_id;
        request.vpn = s_req_vpn;
        request.store = s_req_store;
        request.priv = s_req_priv;
        request.sum = s_req_sum;
        request.mxr = s_req_mxr;
        request.due = cycle + (fixed_mode ? fixed_latency :
                               latency_min + random_below(latency_max - latency_min + 1));
        if (vpn_delay.exists(s_req_vpn)) request.due += vpn_delay[s_req_vpn];
        if (s_req_priv == 2'd2) $error("walker: reserved privilege 2 requested");
        foreach (pending[i]) begin
          if (pending[i].id == s_req_id)
            $error("walker: ID %0d reused while its walk is in flight", s_req_id);
          if (pending[i].vpn == s_req_vpn)
            $error("walker: second walk for VPN %h in flight", s_req_vpn);
        end
        if (pending.size() >= 4) $error("walker: more than four walks in flight");
        pending.push_back(request);
        if (pending.size() > stat_max_in_flight) stat_max_in_flight = pending.size();
      end

      cycle++;
      stat_cycles_at[pending.size() > 4 ? 4 : pending.size()]++;

      // next cycle's outputs
      s_req_ready  <= fixed_mode || random_below(100) >= stall_percent;
      m_resp_valid <= 1'b0;
      index = pick_answer();
      if (index >= 0) begin
        request_t request;
        answer_t  answer;
        request = pending[index];
        pending.delete(index);
        if (injected.exists(request.vpn)) begin
          answer = '0;
          answer.fault = injected[request.vpn];
        end else begin
          answer = walk(request.vpn, request.store, request.priv, request.sum, request.mxr);
        end
        stat_walks++;
        if (answer.fault == FAULT_PAGE) stat_page_faults++;
        if (answer.fault == FAULT_ACCESS) stat_access_faults++;
        m_resp_valid <= 1'b1;
        m_resp_id    <= request.id;
        m_resp_ppn   <= answer.ppn[PA_W-13:0];
        m_resp_mega  <= answer.mega;
        m_resp_perm  <= answer.perm;
        m_resp_fault <= answer.fault;
      end
    end
    rst_last = rst;
  end

endmodule
