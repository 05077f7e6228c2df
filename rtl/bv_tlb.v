// Fully associative TLB with two lookup ports and four walk slots.
`include "bv_defs.vh"

module bv_tlb #(
    parameter PA_W = 48
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_kill,
    input  wire               s_ld_valid,
    output wire               s_ld_ready,
    input  wire [PA_W-12-1:0] s_ld_vpn,
    input  wire [        1:0] s_ld_priv,
    input  wire               s_ld_sum,
    input  wire               s_ld_mxr,
    output wire               m_ld_valid,
    output wire [        1:0] m_ld_result,
    output wire               m_ld_access,
    output wire [PA_W-12-1:0] m_ld_ppn,
    output wire               m_ld_mega,
    input  wire               s_st_valid,
    output wire               s_st_ready,
    input  wire [PA_W-12-1:0] s_st_vpn,
    input  wire [        1:0] s_st_priv,
    input  wire               s_st_sum,
    input  wire               s_st_mxr,
    output wire               m_st_valid,
    output wire [        1:0] m_st_result,
    output wire               m_st_access,
    output wire [PA_W-12-1:0] m_st_ppn,
    output wire               m_st_mega,
    output wire               m_walk_done,
    output wire               m_ptw_valid,
    input  wire               m_ptw_ready,
    output wire [        1:0] m_ptw_id,
    output wire [       26:0] m_ptw_vpn,
    output wire               m_ptw_store,
    output wire [        1:0] m_ptw_priv,
    output wire               m_ptw_sum,
    output wire               m_ptw_mxr,
    input  wire               s_ptw_valid,
    input  wire [        1:0] s_ptw_id,
    input  wire [  PA_W-13:0] s_ptw_ppn,
    input  wire               s_ptw_mega,
    input  wire [        5:0] s_ptw_perm,
    input  wire [        1:0] s_ptw_fault,
    input  wire               s_flush_valid,
    output wire               s_flush_ready,
    output wire               m_idle
);

  localparam ENTRIES = `BV_TLB_ENTRIES;
  localparam WALKS = `BV_WALKS;
  localparam PPN_W = PA_W - 12;

  localparam SLOT_FREE = 2'd0;
  localparam SLOT_REQ = 2'd1;  // waiting for the walker to accept
  localparam SLOT_WALK = 2'd2;
  localparam SLOT_FAULT = 2'd3;  // fault kept for the ports that wait on it

  // ENTRY ARRAY
  reg [ENTRIES-1:0] entry_valid_reg;
  reg [26:0] entry_vpn_reg[0:ENTRIES-1];
  reg [PPN_W-1:0] entry_ppn_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] entry_mega_reg;
  reg [5:0] entry_perm_reg[0:ENTRIES-1];
  reg [4:0] victim_ptr_reg;

  // WALK SLOTS
  reg [1:0] slot_state_reg[0:WALKS-1];
  reg [26:0] slot_vpn_reg[0:WALKS-1];
  reg [WALKS-1:0] slot_store_reg;
  reg [1:0] slot_priv_reg[0:WALKS-1];
  reg [WALKS-1:0] slot_sum_reg;
  reg [WALKS-1:0] slot_mxr_reg;
  reg [1:0] slot_waiters_reg[0:WALKS-1];  // bit 0 load port, bit 1 store port
  reg [WALKS-1:0] slot_access_reg;

  // LOOKUP STAGE
  reg rst_hold_reg;
  reg [1:0] look_valid_reg;
  reg [1:0] look_killed_reg;  // taken in the cycle the kill was applied
  reg [26:0] look_vpn_reg[0:1];
  reg [PPN_W-28:0] look_top_reg[0:1];  // page number bits above Sv39, used in M mode only
  reg [1:0] look_priv_reg[0:1];
  reg [1:0] look_sum_reg;
  reg [1:0] look_mxr_reg;
  reg [1:0] look_hit_reg;
  reg [PPN_W-1:0] look_ppn_reg[0:1];
  reg [1:0] look_mega_reg;
  reg [5:0] look_perm_reg[0:1];
  reg walk_done_reg;

  wire accept_ok = ~rst & ~rst_hold_reg;
  wire [1:0] look_fire = {s_st_valid & accept_ok, s_ld_valid & accept_ok};
  wire [26:0] look_vpn[0:1];
  assign look_vpn[0] = s_ld_vpn[26:0];
  assign look_vpn[1] = s_st_vpn[26:0];

  // WALKER ANSWER
  // The answer is registered before the install because the overlap compare and victim
  // choice do not fit behind the input delay in one cycle. The page of every walk slot is
  // compared with every entry in every cycle, and the compares of the answering slot are
  // registered with the answer, so the install starts from registered match bits.
  reg [ENTRIES-1:0] slot_high_eq[0:WALKS-1];  // page number bits 26 to 9 equal
  reg [ENTRIES-1:0] slot_low_eq[0:WALKS-1];  // bits 8 to 0 equal
  reg [ENTRIES-1:0] answer_high_reg;
  reg [ENTRIES-1:0] answer_low_reg;
  reg again_high_reg;  // the answering page against the page installed in its cycle
  reg again_low_reg;
  reg answer_valid_reg;
  reg [1:0] answer_id_reg;
  reg [26:0] answer_vpn_reg;
  reg [PPN_W-1:0] answer_ppn_reg;
  reg answer_mega_reg;
  reg [5:0] answer_perm_reg;
  reg [1:0] answer_fault_reg;

  always @(posedge clk) begin
    answer_valid_reg <= ~rst & s_ptw_valid;
    answer_id_reg    <= s_ptw_id;
    answer_vpn_reg   <= slot_vpn_reg[s_ptw_id];
    answer_ppn_reg   <= s_ptw_ppn;
    answer_mega_reg  <= s_ptw_mega;
    answer_perm_reg  <= s_ptw_perm;
    answer_fault_reg <= s_ptw_fault;
    answer_high_reg  <= slot_high_eq[s_ptw_id];
    answer_low_reg   <= slot_low_eq[s_ptw_id];
    again_high_reg   <= (slot_vpn_reg[s_ptw_id][26:9] == answer_vpn_reg[26:9]);
    again_low_reg    <= (slot_vpn_reg[s_ptw_id][8:0] == answer_vpn_reg[8:0]);
  end

  // ENTRY COMPARE
  reg     [ENTRIES-1:0] hit_vec  [0:1];
  reg     [  PPN_W-1:0] hit_ppn  [0:1];
  reg     [        1:0] hit_mega;
  reg     [        5:0] hit_perm [0:1];
  integer               port;
  integer               entry;

  always @* begin
    for (port = 0; port < 2; port = port + 1) begin
      hit_ppn[port]  = {PPN_W{1'b0}};
      hit_mega[port] = 1'b0;
      hit_perm[port] = 6'd0;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        hit_vec[port][entry] = entry_valid_reg[entry] &
            (entry_vpn_reg[entry][26:9] == look_vpn[port][26:9]) &
            (entry_mega_reg[entry] | (entry_vpn_reg[entry][8:0] == look_vpn[port][8:0]));
        hit_ppn[port] = hit_ppn[port] | ({PPN_W{hit_vec[port][entry]}} & entry_ppn_reg[entry]);
        hit_mega[port] = hit_mega[port] | (hit_vec[port][entry] & entry_mega_reg[entry]);
        hit_perm[port] = hit_perm[port] | ({6{hit_vec[port][entry]}} & entry_perm_reg[entry]);
      end
    end
  end

  // KILL
  // Every lookup in flight belongs to an unretired instruction, because a load or store reports
  // its status only once it is translated. The kill is registered, clears every waiter in the
  // next cycle and marks the lookups taken in that cycle, so none of them waits on a walk.
  reg kill_reg;

  always @(posedge clk) begin
    rst_hold_reg  <= rst;
    walk_done_reg <= ~rst & answer_valid_reg;
    if (rst) begin
      kill_reg <= 1'b0;
      look_valid_reg <= 2'b00;
      look_killed_reg <= 2'b00;
    end else begin
      kill_reg <= s_kill;
      look_valid_reg <= look_fire;
      look_killed_reg <= {2{kill_reg}};
    end
    look_vpn_reg[0]  <= s_ld_vpn[26:0];
    look_vpn_reg[1]  <= s_st_vpn[26:0];
    look_top_reg[0]  <= s_ld_vpn[PPN_W-1:27];
    look_top_reg[1]  <= s_st_vpn[PPN_W-1:27];
    look_priv_reg[0] <= s_ld_priv;
    look_priv_reg[1] <= s_st_priv;
    look_sum_reg     <= {s_st_sum, s_ld_sum};
    look_mxr_reg     <= {s_st_mxr, s_ld_mxr};
    look_hit_reg     <= {|hit_vec[1], |hit_vec[0]};
    look_ppn_reg[0]  <= hit_ppn[0];
    look_ppn_reg[1]  <= hit_ppn[1];
    look_mega_reg    <= hit_mega;
    look_perm_reg[0] <= hit_perm[0];
    look_perm_reg[1] <= hit_perm[1];
  end

  // A lookup compared in the cycle of an install missed the new entry, and its walk slot is
  // already free. It retries on the walk_done pulse instead of walking the page again.
  reg install_seen_reg;
  reg [26:0] install_vpn_reg;
  reg install_mega_reg;
  wire [1:0] recent_install;

  assign recent_install[0] = install_seen_reg & (install_vpn_reg[26:9] == look_vpn_reg[0][26:9]) &
      (install_mega_reg | (install_vpn_reg[8:0] == look_vpn_reg[0][8:0]));
  assign recent_install[1] = install_seen_reg & (install_vpn_reg[26:9] == look_vpn_reg[1][26:9]) &
      (install_mega_reg | (install_vpn_reg[8:0] == look_vpn_reg[1][8:0]));

  // ANSWER STAGE
  // A hit that fails the permission check faults. A hit on an entry with A clear, or D clear
  // for a store, walks again so that the walker sets the bit.
  // An M-privilege lookup is answered as an identity hit and never walks, joins or installs,
  // because the core does not flush on mret and a later S or U access must not hit it.
  reg [1:0] machine;
  reg [1:0] perm_ok;
  reg [1:0] needs_walk;
  reg [1:0] answer_result[0:1];
  reg [1:0] answer_access;
  reg [1:0] fault_match[0:1];
  reg [WALKS-1:0] fault_vec[0:1];
  reg [WALKS-1:0] join_vec[0:1];
  reg [WALKS-1:0] free_vec;
  reg [WALKS-1:0] spare_vec;
  reg [1:0] alloc_want;
  reg [1:0] alloc_ok;
  reg [1:0] alloc_slot[0:1];
  reg store_joins_load;
  reg [WALKS-1:0] first_pick;
  reg [WALKS-1:0] second_pick;
  reg priv_ok;
  reg rwx_ok;
  integer slot;

  always @* begin
    free_vec  = {WALKS{1'b0}};
    spare_vec = {WALKS{1'b0}};
    for (slot = 0; slot < WALKS; slot = slot + 1) begin
      free_vec[slot]  = (slot_state_reg[slot] == SLOT_FREE);
      spare_vec[slot] = (slot_state_reg[slot] == SLOT_FAULT);
    end

    for (port = 0; port < 2; port = port + 1) begin
      machine[port] = (look_priv_reg[port] == `BV_PRIV_M);
      if (look_priv_reg[port] == `BV_PRIV_U) begin
        priv_ok = look_perm_reg[port][`BV_PERM_U];
      end else begin
        priv_ok = ~look_perm_reg[port][`BV_PERM_U] | look_sum_reg[port];
      end
      if (port == 0) begin
        rwx_ok = look_perm_reg[port][`BV_PERM_R] |
            (look_perm_reg[port][`BV_PERM_X] & look_mxr_reg[port]);
      end else begin
        rwx_ok = look_perm_reg[port][`BV_PERM_W_BIT];
      end
      perm_ok[port] = priv_ok & rwx_ok;
      needs_walk[port] = ~look_perm_reg[port][`BV_PERM_A] |
          ((port == 1) & ~look_perm_reg[port][`BV_PERM_D]);

      for (slot = 0; slot < WALKS; slot = slot + 1) begin
        fault_vec[port][slot] = ~machine[port] & (slot_state_reg[slot] == SLOT_FAULT) &
            slot_waiters_reg[slot][port] & (slot_vpn_reg[slot] == look_vpn_reg[port]);
        join_vec[port][slot] = ~machine[port] & ((slot_state_reg[slot] == SLOT_REQ) |
            (slot_state_reg[slot] == SLOT_WALK)) & (slot_vpn_reg[slot] == look_vpn_reg[port]);
      end

      fault_match[port] = 2'd0;
      for (slot = WALKS - 1; slot >= 0; slot = slot - 1) begin
        if (fault_vec[port][slot]) begin
          fault_match[port] = slot[1:0];
        end
      end

      answer_access[port] = 1'b0;
      alloc_want[port] = 1'b0;
      if (machine[port]) begin
        answer_result[port] = `BV_TLB_HIT;
      end else if (|fault_vec[port]) begin
        answer_result[port] = `BV_TLB_FAULT;
        answer_access[port] = slot_access_reg[fault_match[port]];
      end else if (look_hit_reg[port] & ~perm_ok[port]) begin
        answer_result[port] = `BV_TLB_FAULT;
      end else if (look_hit_reg[port] & ~needs_walk[port]) begin
        answer_result[port] = `BV_TLB_HIT;
      end else begin
        answer_result[port] = `BV_TLB_MISS;
        alloc_want[port] = look_valid_reg[port] & ~look_killed_reg[port] & ~(|join_vec[port]) &
            ~recent_install[port];
      end
    end

    // free slots first, then slots that only hold a fault
    first_pick = (|free_vec) ? lowest(free_vec) : lowest(spare_vec);
    second_pick = (|(free_vec & ~first_pick)) ? lowest(free_vec & ~first_pick) :
        lowest(spare_vec & ~first_pick);

    store_joins_load = alloc_want[0] & alloc_want[1] & (look_vpn_reg[0] == look_vpn_reg[1]);
    alloc_ok[0] = look_valid_reg[0] & alloc_want[0] & (|first_pick);
    alloc_ok[1] = look_valid_reg[1] & alloc_want[1] & ~store_joins_load &
        (alloc_ok[0] ? |second_pick : |first_pick);
    alloc_slot[0] = encode(first_pick);
    alloc_slot[1] = alloc_ok[0] ? encode(second_pick) : encode(first_pick);
  end

  function [WALKS-1:0] lowest;
    input [WALKS-1:0] vec;
    begin
      lowest = vec & ~(vec - 1'b1);
    end
  endfunction

  function [1:0] encode;
    input [WALKS-1:0] onehot;
    integer bit_index;
    begin
      encode = 2'd0;
      for (bit_index = 0; bit_index < WALKS; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) begin
          encode = bit_index[1:0];
        end
      end
    end
  endfunction

  assign m_ld_valid = look_valid_reg[0];
  assign m_ld_result = answer_result[0];
  assign m_ld_access = answer_access[0];
  assign m_ld_ppn = machine[0] ? {look_top_reg[0], look_vpn_reg[0]} :
      look_mega_reg[0] ? {look_ppn_reg[0][PPN_W-1:9], look_vpn_reg[0][8:0]} : look_ppn_reg[0];
  assign m_ld_mega = look_mega_reg[0] & ~machine[0];
  assign m_st_valid = look_valid_reg[1];
  assign m_st_result = answer_result[1];
  assign m_st_access = answer_access[1];
  assign m_st_ppn = machine[1] ? {look_top_reg[1], look_vpn_reg[1]} :
      look_mega_reg[1] ? {look_ppn_reg[1][PPN_W-1:9], look_vpn_reg[1][8:0]} : look_ppn_reg[1];
  assign m_st_mega = look_mega_reg[1] & ~machine[1];

  // WALK REQUEST
  // A request waiting for ready keeps its slot even if a lower slot starts to ask.
  reg [WALKS-1:0] req_vec;
  reg [      1:0] req_slot;
  reg             req_hold_reg;
  reg [      1:0] req_hold_slot_reg;

  always @* begin
    req_vec = {WALKS{1'b0}};
    for (slot = 0; slot < WALKS; slot = slot + 1) begin
      req_vec[slot] = (slot_state_reg[slot] == SLOT_REQ);
    end
    req_slot = req_hold_reg ? req_hold_slot_reg : encode(req_vec & ~(req_vec - 1'b1));
  end

  always @(posedge clk) begin
    req_hold_reg <= ~rst & m_ptw_valid & ~m_ptw_ready;
    req_hold_slot_reg <= req_slot;
  end

  assign m_ptw_valid = accept_ok & (|req_vec);
  assign m_ptw_id    = req_slot;
  assign m_ptw_vpn   = slot_vpn_reg[req_slot];
  assign m_ptw_store = slot_store_reg[req_slot];
  assign m_ptw_priv  = slot_priv_reg[req_slot];
  assign m_ptw_sum   = slot_sum_reg[req_slot];
  assign m_ptw_mxr   = slot_mxr_reg[req_slot];

  wire ptw_fire = m_ptw_valid & m_ptw_ready;
  wire answer_ok = answer_valid_reg & (answer_fault_reg == `BV_PTW_OK);
  wire flush_fire = s_flush_valid & s_flush_ready;

  // SLOT UPDATE
  reg [1:0] slot_state_next[0:WALKS-1];
  reg [1:0] slot_waiters_next[0:WALKS-1];
  reg [1:0] consume_bits;
  reg [1:0] join_bits;
  reg [1:0] alloc_bits;
  reg [1:0] waiters_after;

  always @* begin
    for (slot = 0; slot < WALKS; slot = slot + 1) begin
      consume_bits[0] = look_valid_reg[0] & fault_vec[0][slot] & (fault_match[0] == slot[1:0]);
      consume_bits[1] = look_valid_reg[1] & fault_vec[1][slot] & (fault_match[1] == slot[1:0]);
      // A port that joins a walk of other attributes only waits for it, because the
      // walk's fault need not apply to it. It walks again itself if the page is still absent.
      for (port = 0; port < 2; port = port + 1) begin
        join_bits[port] = look_valid_reg[port] & ~look_killed_reg[port] &
            (answer_result[port] == `BV_TLB_MISS) &
            join_vec[port][slot] & (slot_store_reg[slot] == port[0]) &
            (slot_priv_reg[slot] == look_priv_reg[port]) &
            (slot_sum_reg[slot] == look_sum_reg[port]) & (slot_mxr_reg[slot] == look_mxr_reg[port]);
      end
      alloc_bits[0] = alloc_ok[0] & (alloc_slot[0] == slot[1:0]);
      alloc_bits[1] = alloc_ok[1] & (alloc_slot[1] == slot[1:0]);
      waiters_after = slot_waiters_reg[slot] | join_bits;

      slot_state_next[slot] = slot_state_reg[slot];
      slot_waiters_next[slot] = waiters_after;
      case (slot_state_reg[slot])
        SLOT_REQ: begin
          if (ptw_fire && req_slot == slot[1:0]) begin
            slot_state_next[slot] = SLOT_WALK;
          end
        end
        SLOT_WALK: begin
          if (answer_valid_reg && answer_id_reg == slot[1:0]) begin
            if (answer_ok || waiters_after == 2'b00 || kill_reg) begin
              slot_state_next[slot]   = SLOT_FREE;
              slot_waiters_next[slot] = 2'b00;
            end else begin
              slot_state_next[slot] = SLOT_FAULT;
            end
          end
        end
        SLOT_FAULT: begin
          // A fault is told once to each waiting port, and also forgotten on kill or flush.
          slot_waiters_next[slot] = slot_waiters_reg[slot] & ~consume_bits;
          if (slot_waiters_next[slot] == 2'b00 || kill_reg || flush_fire) begin
            slot_state_next[slot]   = SLOT_FREE;
            slot_waiters_next[slot] = 2'b00;
          end
        end
        default: begin
          slot_waiters_next[slot] = 2'b00;
        end
      endcase

      if (|alloc_bits) begin
        slot_state_next[slot]   = SLOT_REQ;
        slot_waiters_next[slot] = alloc_bits | join_bits;
      end
      if (kill_reg) begin
        slot_waiters_next[slot] = 2'b00;
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < WALKS; slot = slot + 1) begin
      if (rst) begin
        slot_state_reg[slot]   <= SLOT_FREE;
        slot_waiters_reg[slot] <= 2'b00;
      end else begin
        slot_state_reg[slot]   <= slot_state_next[slot];
        slot_waiters_reg[slot] <= slot_waiters_next[slot];
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < WALKS; slot = slot + 1) begin
      if (alloc_ok[0] && alloc_slot[0] == slot[1:0]) begin
        slot_vpn_reg[slot]   <= look_vpn_reg[0];
        slot_store_reg[slot] <= 1'b0;
        slot_priv_reg[slot]  <= look_priv_reg[0];
        slot_sum_reg[slot]   <= look_sum_reg[0];
        slot_mxr_reg[slot]   <= look_mxr_reg[0];
      end else if (alloc_ok[1] && alloc_slot[1] == slot[1:0]) begin
        slot_vpn_reg[slot]   <= look_vpn_reg[1];
        slot_store_reg[slot] <= 1'b1;
        slot_priv_reg[slot]  <= look_priv_reg[1];
        slot_sum_reg[slot]   <= look_sum_reg[1];
        slot_mxr_reg[slot]   <= look_mxr_reg[1];
      end
      if (answer_valid_reg && answer_id_reg == slot[1:0]) begin
        slot_access_reg[slot] <= (answer_fault_reg == `BV_PTW_ACCESS);
      end
    end
  end

  // INSTALL
  // Every entry that overlaps the new page is dropped, so a lookup never hits two entries.
  // The page is read from its walk slot with the answer. The slot cannot be taken again
  // before the install, because it stays in SLOT_WALK until then.
  wire [26:0] install_vpn = answer_vpn_reg;
  reg [ENTRIES-1:0] install_hot_reg;  // entry written by the install of the cycle before
  reg [ENTRIES-1:0] overlap_vec;
  reg [ENTRIES-1:0] overlap_lower;  // some lower bit of overlap_vec is set
  reg [ENTRIES-1:0] free_lower;  // some lower entry is free
  reg overlap_found;
  reg [ENTRIES-1:0] victim_hot;
  reg victim_found;
  integer span;

  // The lowest overlapping entry, else the lowest free one, else the round-robin pointer. The
  // choice stays one-hot, and both lower-bit tests are prefix trees formed side by side, to
  // keep the write enables of the entries short.
  always @* begin
    for (slot = 0; slot < WALKS; slot = slot + 1) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        slot_high_eq[slot][entry] = (entry_vpn_reg[entry][26:9] == slot_vpn_reg[slot][26:9]);
        slot_low_eq[slot][entry]  = (entry_vpn_reg[entry][8:0] == slot_vpn_reg[slot][8:0]);
      end
    end
  end

  // An entry written by the install of the cycle before was compared with its old page, so it
  // takes the compare with the page of that install instead.
  reg rewritten;
  reg high_eq;
  reg low_eq;

  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      rewritten = install_seen_reg & install_hot_reg[entry];
      high_eq = rewritten ? again_high_reg : answer_high_reg[entry];
      low_eq = rewritten ? again_low_reg : answer_low_reg[entry];
      overlap_vec[entry] = entry_valid_reg[entry] & high_eq &
          (entry_mega_reg[entry] | answer_mega_reg | low_eq);
    end
    overlap_lower = {overlap_vec[ENTRIES-2:0], 1'b0};
    free_lower = {~entry_valid_reg[ENTRIES-2:0], 1'b0};
    for (span = 1; span < ENTRIES; span = span * 2) begin
      overlap_lower = overlap_lower | (overlap_lower << span);
      free_lower = free_lower | (free_lower << span);
    end
    overlap_found = |overlap_vec;
    victim_found = overlap_found | ~&entry_valid_reg;
    victim_hot = overlap_found ? (overlap_vec & ~overlap_lower) :
        victim_found ? (~entry_valid_reg & ~free_lower) :
        ({{(ENTRIES - 1) {1'b0}}, 1'b1} << victim_ptr_reg);
  end

  wire install = answer_ok & (slot_state_reg[answer_id_reg] == SLOT_WALK);

  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
      victim_ptr_reg  <= 5'd0;
    end else if (flush_fire) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
    end else if (install) begin
      entry_valid_reg <= (entry_valid_reg & ~overlap_vec) | victim_hot;
      if (~victim_found) begin
        victim_ptr_reg <= victim_ptr_reg + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    install_seen_reg <= install & ~rst;
    install_vpn_reg  <= install_vpn;
    install_mega_reg <= answer_mega_reg;
    install_hot_reg  <= victim_hot;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (install && victim_hot[entry]) begin
        entry_vpn_reg[entry]  <= install_vpn;
        entry_ppn_reg[entry]  <= answer_ppn_reg;
        entry_mega_reg[entry] <= answer_mega_reg;
        entry_perm_reg[entry] <= answer_perm_reg;
      end
    end
  end

  // STATUS
  reg walk_busy;
  always @* begin
    walk_busy = 1'b0;
    for (slot = 0; slot < WALKS; slot = slot + 1) begin
      walk_busy = walk_busy | (slot_state_reg[slot] == SLOT_REQ) |
          (slot_state_reg[slot] == SLOT_WALK);
    end
  end

  assign s_ld_ready    = accept_ok;
  assign s_st_ready    = accept_ok;
  assign s_flush_ready = accept_ok & ~walk_busy & ~(|look_valid_reg);
  assign m_walk_done   = walk_done_reg;
  assign m_idle        = ~walk_busy;

endmodule
