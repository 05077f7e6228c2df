// Completion tracking of one lane class: reads-done and done of each micro-op after its own last read and write.
`include "bv_defs.vh"

module bv_seq_track #(
    parameter ENTRIES   = 8,
    parameter OPEN      = 8,  // micro-ops between first and last group-op, one per queue entry
    parameter HELD_WAIT = 7   // divider write grant to done
) (
    input  wire        clk,
    input  wire        rst,
    input  wire [31:0] s_kill_vec,
    input  wire        s_place_valid,       // a group-op of the class was placed last cycle
    input  wire [ 4:0] s_place_rob,
    input  wire [ 2:0] s_place_idx,
    input  wire        s_place_first,
    input  wire        s_place_last,
    input  wire [ 4:0] s_place_rdone_wait,  // cycles from now to reads-done of this group-op
    input  wire [ 4:0] s_place_write_wait,  // cycles from now to done of this group-op's writes
    input  wire        s_place_held,        // done follows the held divider write instead
    input  wire        s_held_valid,
    input  wire [ 4:0] s_held_rob,
    output wire        m_room,
    output wire        m_rdone_valid,
    output wire [ 4:0] m_rdone_rob,
    output wire        m_done_valid,
    output wire [ 4:0] m_done_rob,
    output wire        m_busy
);

  // Lowest set bit, as a one-hot vector.
  function [ENTRIES-1:0] first_of;
    input [ENTRIES-1:0] bits;
    integer i;
    reg [ENTRIES-1:0] below;
    begin
      below = bits << 1;
      for (i = 1; i < ENTRIES; i = i * 2) below = below | (below << i);
      first_of = bits & ~below;
    end
  endfunction

  function [OPEN-1:0] first_open_of;
    input [OPEN-1:0] bits;
    integer i;
    reg [OPEN-1:0] below;
    begin
      below = bits << 1;
      for (i = 1; i < OPEN; i = i * 2) below = below | (below << i);
      first_open_of = bits & ~below;
    end
  endfunction

  function [4:0] later;
    input [4:0] a;
    input [4:0] b;
    begin
      later = (a > b) ? a : b;
    end
  endfunction

  // OPEN MICRO-OPS
  // A micro-op's group-ops can start out of order and interleave with those of other micro-ops
  // of the class, so the latest read and write of its group-ops so far are kept until its last
  // group-op is placed. Counts run down to zero.
  reg [OPEN-1:0] open_used_reg;
  reg [4:0] open_rob_reg[0:OPEN-1];
  reg [2:0] open_idx_reg[0:OPEN-1];
  reg [4:0] open_rdone_reg[0:OPEN-1];
  reg [4:0] open_write_reg[0:OPEN-1];

  reg [OPEN-1:0] open_killed;
  reg [OPEN-1:0] open_hit;
  reg [OPEN-1:0] open_free;
  reg [4:0] open_rdone;
  reg [4:0] open_write;
  reg [4:0] rdone_wait;
  reg [4:0] write_wait;
  integer o;

  always @(*) begin
    open_rdone = 5'd0;
    open_write = 5'd0;
    for (o = 0; o < OPEN; o = o + 1) begin
      open_killed[o] = open_used_reg[o] & s_kill_vec[open_rob_reg[o]];
      open_hit[o] = open_used_reg[o] & (open_rob_reg[o] == s_place_rob) &
                    (open_idx_reg[o] == s_place_idx);
      open_rdone = open_rdone | ({5{open_hit[o]}} & open_rdone_reg[o]);
      open_write = open_write | ({5{open_hit[o]}} & open_write_reg[o]);
    end
    open_free  = first_open_of(~open_used_reg);
    rdone_wait = s_place_first ? s_place_rdone_wait : later(s_place_rdone_wait, open_rdone);
    write_wait = s_place_first ? s_place_write_wait : later(s_place_write_wait, open_write);
  end

  wire open_take = s_place_valid & s_place_first & ~s_place_last;
  wire open_merge = s_place_valid & ~s_place_first;

  always @(posedge clk) begin
    for (o = 0; o < OPEN; o = o + 1) begin
      if (rst || open_killed[o] || (open_merge && s_place_last && open_hit[o])) begin
        open_used_reg[o] <= 1'b0;
      end else if (open_take && open_free[o]) begin
        open_used_reg[o] <= 1'b1;
      end
    end
  end

  // Counts need no reset; they are read only while their entry is used.
  always @(posedge clk) begin
    for (o = 0; o < OPEN; o = o + 1) begin
      if ((open_take && open_free[o]) || (open_merge && open_hit[o])) begin
        open_rob_reg[o]   <= s_place_rob;
        open_idx_reg[o]   <= s_place_idx;
        open_rdone_reg[o] <= rdone_wait - 5'd1;
        open_write_reg[o] <= write_wait - 5'd1;
      end else begin
        if (open_rdone_reg[o] != 5'd0) open_rdone_reg[o] <= open_rdone_reg[o] - 5'd1;
        if (open_write_reg[o] != 5'd0) open_write_reg[o] <= open_write_reg[o] - 5'd1;
      end
    end
  end

  // CLOSED MICRO-OPS
  wire push_valid = s_place_valid & s_place_last;

  reg [ENTRIES-1:0] used_reg;
  reg [ENTRIES-1:0] rdone_pending_reg;
  reg [ENTRIES-1:0] done_pending_reg;
  reg [ENTRIES-1:0] held_wait_reg;
  reg [4:0] rob_reg[0:ENTRIES-1];
  reg [4:0] rdone_count_reg[0:ENTRIES-1];
  reg [4:0] done_count_reg[0:ENTRIES-1];

  // ENTRY SELECTION
  reg [ENTRIES-1:0] killed;
  reg [ENTRIES-1:0] free_first;
  reg [ENTRIES-1:0] rdone_pick;
  reg [ENTRIES-1:0] done_pick;
  reg [4:0] rdone_rob;
  reg [4:0] done_rob;
  reg [ENTRIES-1:0] rdone_ready;
  reg [ENTRIES-1:0] done_ready;
  reg [ENTRIES-1:0] done_sent;
  integer e;

  // The ROB takes the two reports in either order, so done does not wait for a reads-done that
  // lost its port to another entry.
  always @(*) begin
    rdone_rob = 5'd0;
    done_rob  = 5'd0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      killed[e] = used_reg[e] & s_kill_vec[rob_reg[e]];
      rdone_ready[e] = rdone_pending_reg[e] & (rdone_count_reg[e] == 5'd0);
      done_ready[e] = done_pending_reg[e] & (done_count_reg[e] == 5'd0);
      done_sent[e] = ~done_pending_reg[e] & ~held_wait_reg[e];
    end
    free_first = first_of(~used_reg);
    rdone_pick = first_of(rdone_ready);
    done_pick  = first_of(done_ready);
    for (e = 0; e < ENTRIES; e = e + 1) begin
      rdone_rob = rdone_rob | ({5{rdone_pick[e]}} & rob_reg[e]);
      done_rob  = done_rob | ({5{done_pick[e]}} & rob_reg[e]);
    end
  end

  // Pushes come a cycle after placement, so a last group-op is placed only while two entries
  // are free.
  assign m_room = |(~used_reg & ~free_first);
  assign m_rdone_valid = |rdone_ready;
  assign m_rdone_rob = rdone_rob;
  assign m_done_valid = |done_ready;
  assign m_done_rob = done_rob;
  assign m_busy = (|used_reg) | (|open_used_reg);

  // ENTRY UPDATE
  integer u;

  always @(posedge clk) begin
    for (u = 0; u < ENTRIES; u = u + 1) begin
      if (rst || killed[u]) begin
        used_reg[u] <= 1'b0;
        rdone_pending_reg[u] <= 1'b0;
        done_pending_reg[u] <= 1'b0;
        held_wait_reg[u] <= 1'b0;
      end else if (push_valid && free_first[u]) begin
        used_reg[u] <= 1'b1;
        rdone_pending_reg[u] <= 1'b1;
        done_pending_reg[u] <= ~s_place_held;
        held_wait_reg[u] <= s_place_held;
      end else begin
        if (rdone_pick[u]) rdone_pending_reg[u] <= 1'b0;
        if (done_pick[u]) done_pending_reg[u] <= 1'b0;
        if ((done_pick[u] | done_sent[u]) & (rdone_pick[u] | ~rdone_pending_reg[u])) begin
          used_reg[u] <= 1'b0;
        end
        if (s_held_valid && held_wait_reg[u] && rob_reg[u] == s_held_rob) begin
          held_wait_reg[u] <= 1'b0;
          done_pending_reg[u] <= 1'b1;
        end
      end
    end
  end

  // Counts need no reset; they are read only while their pending bit is set.
  always @(posedge clk) begin
    for (u = 0; u < ENTRIES; u = u + 1) begin
      if (push_valid && free_first[u] && !used_reg[u]) begin
        rob_reg[u] <= s_place_rob;
        rdone_count_reg[u] <= rdone_wait - 5'd1;
        done_count_reg[u] <= write_wait - 5'd1;
      end else begin
        if (rdone_count_reg[u] != 5'd0) rdone_count_reg[u] <= rdone_count_reg[u] - 5'd1;
        if (s_held_valid && held_wait_reg[u] && rob_reg[u] == s_held_rob) begin
          done_count_reg[u] <= HELD_WAIT - 1;
        end else if (done_count_reg[u] != 5'd0) begin
          done_count_reg[u] <= done_count_reg[u] - 5'd1;
        end
      end
    end
  end

endmodule
