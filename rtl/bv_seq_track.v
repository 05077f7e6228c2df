// Completion tracking of one lane class: reads-done and done of each micro-op after its last group-op.
`include "bv_defs.vh"

module bv_seq_track #(
    parameter ENTRIES   = 8,
    parameter HELD_WAIT = 7   // divider write grant to done
) (
    input  wire        clk,
    input  wire        rst,
    input  wire [31:0] s_kill_vec,
    input  wire        s_push_valid,
    input  wire [ 4:0] s_push_rob,
    input  wire [ 4:0] s_push_rdone_wait,
    input  wire [ 4:0] s_push_done_wait,
    input  wire        s_push_held,        // done follows the held divider write instead
    input  wire        s_held_valid,
    input  wire [ 4:0] s_held_rob,
    output wire        m_room,
    output wire        m_rdone_valid,
    output wire [ 4:0] m_rdone_rob,
    output wire        m_done_valid,
    output wire [ 4:0] m_done_rob,
    output wire        m_busy
);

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
  integer e;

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

  // done never overtakes the reads-done of its own micro-op
  always @(*) begin
    rdone_rob = 5'd0;
    done_rob = 5'd0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      killed[e] = used_reg[e] & s_kill_vec[rob_reg[e]];
      rdone_ready[e] = rdone_pending_reg[e] & (rdone_count_reg[e] == 5'd0) & ~killed[e];
      done_ready[e] = done_pending_reg[e] & (done_count_reg[e] == 5'd0) & ~rdone_pending_reg[e] &
                      ~killed[e];
    end
    free_first = first_of(~used_reg);
    rdone_pick = first_of(rdone_ready);
    done_pick = first_of(done_ready);
    for (e = 0; e < ENTRIES; e = e + 1) begin
      rdone_rob = rdone_rob | ({5{rdone_pick[e]}} & rob_reg[e]);
      done_rob = done_rob | ({5{done_pick[e]}} & rob_reg[e]);
    end
  end

  // Pushes come a cycle after placement, so a last group-op is placed only while two entries
  // are free.
  assign m_room = |(~used_reg & ~free_first);
  assign m_rdone_valid = |rdone_ready;
  assign m_rdone_rob = rdone_rob;
  assign m_done_valid = |done_ready;
  assign m_done_rob = done_rob;
  assign m_busy = |used_reg;

  // ENTRY UPDATE
  integer u;

  always @(posedge clk) begin
    for (u = 0; u < ENTRIES; u = u + 1) begin
      if (rst || killed[u]) begin
        used_reg[u] <= 1'b0;
        rdone_pending_reg[u] <= 1'b0;
        done_pending_reg[u] <= 1'b0;
        held_wait_reg[u] <= 1'b0;
      end else if (s_push_valid && free_first[u]) begin
        used_reg[u] <= 1'b1;
        rdone_pending_reg[u] <= 1'b1;
        done_pending_reg[u] <= ~s_push_held;
        held_wait_reg[u] <= s_push_held;
      end else begin
        if (rdone_pick[u]) rdone_pending_reg[u] <= 1'b0;
        if (done_pick[u]) begin
          done_pending_reg[u] <= 1'b0;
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
      if (s_push_valid && free_first[u] && !used_reg[u]) begin
        rob_reg[u] <= s_push_rob;
        rdone_count_reg[u] <= s_push_rdone_wait - 5'd1;
        done_count_reg[u] <= s_push_done_wait - 5'd1;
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
