// Rename table, committed map, free list and release of old physical registers.
`include "bv_defs.vh"

module bv_rename (
    input  wire                            clk,
    input  wire                            rst,
    // allocation, one per cycle
    input  wire                            s_alloc_valid,
    input  wire [          `BV_AREG_W-1:0] s_alloc_areg,
    input  wire [           `BV_ROB_W-1:0] s_alloc_rob,
    output wire                            m_cand_valid,
    output wire [          `BV_PREG_W-1:0] m_cand,
    // retirement of one ROB entry
    input  wire                            s_retire_valid,
    input  wire [          `BV_AREG_W-1:0] s_retire_vd,
    input  wire [                     7:0] s_retire_mask,
    input  wire [         `BV_PLIST_W-1:0] s_retire_new,
    input  wire [         `BV_PLIST_W-1:0] s_retire_old,
    // ROB state used by release
    input  wire [       `BV_ROB_DEPTH-1:0] s_rob_done,
    input  wire [           `BV_PREGS-1:0] s_reading,
    // kill recovery
    input  wire                            s_kill,
    output wire                            m_recovering,
    // lookups
    output wire [`BV_AREGS*`BV_PREG_W-1:0] m_map,
    output wire [           `BV_AREGS-1:0] m_map_written,
    output wire [                     6:0] m_awaiting_count
);

  // STATE
  reg [`BV_PREG_W-1:0] map_reg[0:`BV_AREGS-1];
  reg [`BV_PREG_W-1:0] commit_reg[0:`BV_AREGS-1];
  reg [`BV_PREGS-1:0] free_reg;
  reg cand_valid_reg;
  reg [`BV_PREG_W-1:0] cand_reg;
  reg [`BV_PREGS-1:0] written_reg;  // allocated since reset
  reg [`BV_AREGS-1:0] map_written_reg;  // the same flag of each table entry
  reg [`BV_PREGS-1:0] pending_reg;  // allocated, writer not yet done
  reg [`BV_ROB_W-1:0] owner_reg[0:`BV_PREGS-1];  // ROB entry that writes it
  reg [`BV_PREGS-1:0] awaiting_reg;
  reg recover_reg;

  integer i;
  integer j;

  // ALLOCATION
  wire alloc = s_alloc_valid & cand_valid_reg;
  wire [`BV_PREGS-1:0] alloc_hit = alloc ? ({{(`BV_PREGS - 1) {1'b0}}, 1'b1} << cand_reg) :
                                           {`BV_PREGS{1'b0}};

  // RETIREMENT
  reg [`BV_PREGS-1:0] retire_old_hit;
  always @(*) begin
    retire_old_hit = {`BV_PREGS{1'b0}};
    for (j = 0; j < 8; j = j + 1) begin
      if (s_retire_valid && s_retire_mask[j]) begin
        retire_old_hit[s_retire_old[j*`BV_PREG_W+:`BV_PREG_W]] = 1'b1;
      end
    end
  end

  // RELEASE
  // An old register is released once its replacer has retired (it is awaiting), no ROB entry
  // still has it in its read set, and its own writer is done, so all four groups are written.
  wire [`BV_PREGS-1:0] release_ok = awaiting_reg & ~s_reading & ~pending_reg;

  // COMMITTED MAP
  // Recovery restores the map and rebuilds the free list from the next-state committed map, so
  // a retirement in the kill cycle or in the recovery cycle is kept.
  reg [`BV_PREG_W-1:0] commit_next[0:`BV_AREGS-1];
  reg [`BV_PREGS-1:0] committed_next;
  always @(*) begin
    for (i = 0; i < `BV_AREGS; i = i + 1) begin
      commit_next[i] = commit_reg[i];
    end
    for (j = 0; j < 8; j = j + 1) begin
      if (s_retire_valid && s_retire_mask[j]) begin
        commit_next[s_retire_vd+j[`BV_AREG_W-1:0]] = s_retire_new[j*`BV_PREG_W+:`BV_PREG_W];
      end
    end
    committed_next = {`BV_PREGS{1'b0}};
    for (i = 0; i < `BV_AREGS; i = i + 1) begin
      committed_next[commit_next[i]] = 1'b1;
    end
  end

  // FREE LIST
  wire [`BV_PREGS-1:0] awaiting_next = (awaiting_reg & ~release_ok) | retire_old_hit;

  // COOLING
  // A register freed by kill recovery can still take bank writes of its killed owner. The load
  // and permute units apply the kill BV_KILL_APPLY_CYCLES after the ROB's broadcast, so a write
  // granted up to two cycles after the kill reaches lane 3 up to eight cycles after it. Such
  // a register is picked only COOL_CYCLES after recovery and allocated ten cycles after the kill
  // at the earliest, so every write between its allocation and its release belongs to its new
  // owner. A register released in normal operation has no write left, since its writer
  // reported done after its last write in every lane.
  localparam COOL_CYCLES = 3'd7;
  reg [2:0] cool_reg[0:`BV_PREGS-1];
  reg [`BV_PREGS-1:0] cold_reg;  // free long enough to be picked
  wire [`BV_PREGS-1:0] free_next;

  generate
    genvar c;
    for (c = 0; c < `BV_PREGS; c = c + 1) begin : g_cool
      wire becomes_free = recover_reg & free_next[c] & ~free_reg[c];
      always @(posedge clk) begin
        if (rst) begin
          cool_reg[c] <= 3'd0;
          cold_reg[c] <= 1'b1;
        end else if (becomes_free) begin
          cool_reg[c] <= COOL_CYCLES;
          cold_reg[c] <= 1'b0;
        end else if (cool_reg[c] != 3'd0) begin
          cool_reg[c] <= cool_reg[c] - 3'd1;
          cold_reg[c] <= (cool_reg[c] == 3'd1);
        end
      end
    end
  endgenerate

  wire [`BV_PREGS-1:0] pickable = free_reg & cold_reg;

  reg pick_valid;
  reg [`BV_PREG_W-1:0] pick;
  always @(*) begin
    pick_valid = 1'b0;
    pick = {`BV_PREG_W{1'b0}};
    for (i = `BV_PREGS - 1; i >= 0; i = i - 1) begin
      if (pickable[i]) begin
        pick_valid = 1'b1;
        pick = i[`BV_PREG_W-1:0];
      end
    end
  end

  wire refill = ~recover_reg & ~s_kill & pick_valid & (~cand_valid_reg | alloc);
  wire [`BV_PREGS-1:0] pick_hit = refill ? ({{(`BV_PREGS - 1) {1'b0}}, 1'b1} << pick) :
                                           {`BV_PREGS{1'b0}};

  // Recovery rebuilds the list as the complement of committed and awaiting.
  assign free_next = recover_reg ? ~(committed_next | awaiting_next) :
                                   ((free_reg & ~pick_hit) | release_ok);

  always @(posedge clk) begin
    if (rst) begin
      free_reg <= {{(`BV_PREGS - `BV_AREGS) {1'b1}}, {`BV_AREGS{1'b0}}};
      cand_valid_reg <= 1'b0;
      cand_reg <= {`BV_PREG_W{1'b0}};
      recover_reg <= 1'b0;
    end else begin
      recover_reg <= s_kill;
      free_reg <= free_next;
      if (recover_reg) begin
        cand_valid_reg <= 1'b0;
      end else begin
        if (s_kill) begin
          cand_valid_reg <= 1'b0;
        end else if (refill) begin
          cand_valid_reg <= 1'b1;
          cand_reg <= pick;
        end else if (alloc) begin
          cand_valid_reg <= 1'b0;
        end
      end
    end
  end

  // MAPS
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < `BV_AREGS; i = i + 1) begin
        map_reg[i] <= i[`BV_PREG_W-1:0];
        commit_reg[i] <= i[`BV_PREG_W-1:0];
      end
    end else begin
      if (recover_reg) begin
        for (i = 0; i < `BV_AREGS; i = i + 1) begin
          map_reg[i] <= commit_next[i];
        end
      end else if (alloc) begin
        map_reg[s_alloc_areg] <= cand_reg;
      end
      for (i = 0; i < `BV_AREGS; i = i + 1) begin
        commit_reg[i] <= commit_next[i];
      end
    end
  end

  // WRITTEN FLAGS
  // A register reads as zero until it is first allocated after reset. Dispatch reads the flag
  // of each table entry from a copy kept beside the table, which saves a lookup after the map
  // lookup. The copy is rebuilt with the table in recovery.
  always @(posedge clk) begin
    if (rst) begin
      written_reg <= {`BV_PREGS{1'b0}};
      map_written_reg <= {`BV_AREGS{1'b0}};
    end else begin
      written_reg <= written_reg | alloc_hit;
      if (recover_reg) begin
        for (i = 0; i < `BV_AREGS; i = i + 1) begin
          map_written_reg[i] <= written_reg[commit_next[i]];
        end
      end else if (alloc) begin
        map_written_reg[s_alloc_areg] <= 1'b1;
      end
    end
  end

  // REGISTER STATE
  always @(posedge clk) begin
    if (rst) begin
      pending_reg  <= {`BV_PREGS{1'b0}};
      awaiting_reg <= {`BV_PREGS{1'b0}};
    end else begin
      for (i = 0; i < `BV_PREGS; i = i + 1) begin
        pending_reg[i] <= alloc_hit[i] | (pending_reg[i] & ~s_rob_done[owner_reg[i]]);
      end
      awaiting_reg <= awaiting_next;
    end
  end

  // An owner index is read only while the register is pending.
  always @(posedge clk) begin
    if (alloc) begin
      owner_reg[cand_reg] <= s_alloc_rob;
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < `BV_AREGS; g = g + 1) begin : g_map
      assign m_map[g*`BV_PREG_W+:`BV_PREG_W] = map_reg[g];
    end
  endgenerate

  // The count follows the set: old registers of a retirement come in, released ones go out. A
  // retirement never names a register that is already awaiting, so no register is counted
  // twice. This keeps the retirement lists off the count.
  reg [6:0] released_count;
  reg [3:0] retired_count;
  always @(*) begin
    released_count = 7'd0;
    for (i = 0; i < `BV_PREGS; i = i + 1) begin
      released_count = released_count + {6'd0, release_ok[i]};
    end
    retired_count = 4'd0;
    for (j = 0; j < 8; j = j + 1) begin
      retired_count = retired_count + {3'd0, s_retire_valid & s_retire_mask[j]};
    end
  end

  reg [6:0] awaiting_count_reg;
  always @(posedge clk) begin
    if (rst) begin
      awaiting_count_reg <= 7'd0;
    end else begin
      awaiting_count_reg <= awaiting_count_reg - released_count + {3'd0, retired_count};
    end
  end

  assign m_cand_valid = cand_valid_reg & ~recover_reg;
  assign m_cand = cand_reg;
  assign m_map_written = map_written_reg;
  assign m_recovering = recover_reg;
  assign m_awaiting_count = awaiting_count_reg;

endmodule
