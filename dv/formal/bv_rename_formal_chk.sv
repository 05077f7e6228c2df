`include "bv_defs.vh"

module bv_rename_formal_chk (
    input wire                            clk,
    input wire                            rst,
    input wire                            s_alloc_valid,
    input wire [          `BV_AREG_W-1:0] s_alloc_areg,
    input wire                            m_cand_valid,
    input wire                            alloc,
    input wire                            cand_valid_reg,
    input wire [          `BV_PREG_W-1:0] cand_reg,
    input wire                            recover_reg,
    input wire [           `BV_PREGS-1:0] free_reg,
    input wire [           `BV_PREGS-1:0] awaiting_reg,
    input wire [                     6:0] awaiting_count_reg,
    input wire [`BV_AREGS*`BV_PREG_W-1:0] m_map,
    input wire [          `BV_PREG_W-1:0] commit_reg    [0:`BV_AREGS-1],
    input wire                            s_retire_valid,
    input wire [          `BV_AREG_W-1:0] s_retire_vd,
    input wire [                     7:0] s_retire_mask,
    input wire [         `BV_PLIST_W-1:0] s_retire_new,
    input wire [         `BV_PLIST_W-1:0] s_retire_old,
    input wire                            s_kill
);

  localparam P = `BV_PREGS;
  localparam A = `BV_AREGS;
  localparam PW = `BV_PREG_W;
  localparam AW = `BV_AREG_W;
  localparam RW = PW + 1;

  // SHADOW OF UNRETIRED ALLOCATIONS
  reg [P-1:0] inflight_reg;
  reg [P-1:0] reclaim_reg;  // dropped by a kill, rebuilt into the free list next
  reg [AW-1:0] target_reg[0:P-1];  // architectural register it was allocated for
  reg [PW-1:0] prior_reg[0:P-1];  // mapping it replaced
  reg [RW-1:0] rank_reg[0:P-1];  // 1 for the oldest unretired one of its target

  // COMMITTED MAP AS A VECTOR
  wire [A*PW-1:0] commit_map;
  genvar g;
  generate
    for (g = 0; g < A; g = g + 1) begin : g_commit
      assign commit_map[g*PW+:PW] = commit_reg[g];
    end
  endgenerate

  reg [P-1:0] committed;
  always @(*) begin
    committed = {P{1'b0}};
    for (int a = 0; a < A; a = a + 1) committed[commit_reg[a]] = 1'b1;
  end

  wire [P-1:0] one_preg = {{(P - 1) {1'b0}}, 1'b1};
  wire [A-1:0] one_areg = {{(A - 1) {1'b0}}, 1'b1};
  wire [P-1:0] alloc_hot = alloc ? (one_preg << cand_reg) : {P{1'b0}};
  wire [P-1:0] cand_hot = cand_valid_reg ? (one_preg << cand_reg) : {P{1'b0}};

  // RETIRE LISTS
  reg [P-1:0] retire_new_hot;
  reg [A-1:0] retire_areg_hot;
  reg [7:0] retire_in_flight;
  reg [7:0] retire_target;
  reg [7:0] retire_prior;
  reg [7:0] retire_order;
  reg [AW-1:0] retire_areg;
  reg [PW-1:0] retire_new;
  reg [PW-1:0] retire_old;

  always @(*) begin
    retire_new_hot  = {P{1'b0}};
    retire_areg_hot = {A{1'b0}};
    for (int j = 0; j < 8; j = j + 1) begin
      retire_areg = s_retire_vd + j[AW-1:0];
      retire_new = s_retire_new[j*PW+:PW];
      retire_old = s_retire_old[j*PW+:PW];
      retire_in_flight[j] = inflight_reg[retire_new];
      retire_target[j] = target_reg[retire_new] == retire_areg;
      retire_prior[j] = retire_old == prior_reg[retire_new];
      retire_order[j] = prior_reg[retire_new] == commit_map[retire_areg*PW+:PW];
      if (s_retire_valid && s_retire_mask[j]) begin
        retire_new_hot[retire_new]   = 1'b1;
        retire_areg_hot[retire_areg] = 1'b1;
      end
    end
  end

  wire [7:0] retire_on = s_retire_valid ? s_retire_mask : 8'd0;

  // Two list positions of one retire never name the same architectural register. At full size
  // this holds by construction; at the tiny size positions j and j + 4 would alias.
  reg retire_distinct;
  always @(*) begin
    retire_distinct = 1'b1;
    for (int j = 0; j < 8; j = j + 1) begin
      for (int k = j + 1; k < 8; k = k + 1) begin
        if (retire_on[j] && retire_on[k] && j[AW-1:0] == k[AW-1:0]) retire_distinct = 1'b0;
      end
    end
  end

  // ALLOCATION RANK
  wire [PW-1:0] alloc_prior = m_map[s_alloc_areg*PW+:PW];
  wire [RW-1:0] alloc_rank = (alloc_prior == commit_map[s_alloc_areg*PW+:PW]) ? {{(RW - 1) {1'b0}}, 1'b1} :
      rank_reg[alloc_prior] + 1'b1;

  // SHADOW UPDATE
  wire [P-1:0] inflight_next = (inflight_reg | alloc_hot) & ~retire_new_hot;

  always @(posedge clk) begin
    if (rst) begin
      inflight_reg <= {P{1'b0}};
      reclaim_reg  <= {P{1'b0}};
    end else if (s_kill) begin
      inflight_reg <= {P{1'b0}};
      reclaim_reg  <= inflight_next | (cand_hot & ~alloc_hot);
    end else begin
      inflight_reg <= inflight_next;
      reclaim_reg  <= {P{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < P; p = p + 1) begin
      if (alloc_hot[p]) begin
        target_reg[p] <= s_alloc_areg;
        prior_reg[p]  <= alloc_prior;
        rank_reg[p]   <= alloc_rank - {{(RW - 1) {1'b0}}, retire_areg_hot[s_alloc_areg]};
      end else if (retire_areg_hot[target_reg[p]]) begin
        rank_reg[p] <= rank_reg[p] - 1'b1;
      end
    end
  end

  // REGISTER STATES
  reg  [P-1:0] one_state;
  reg  [P-1:0] at_most_one;
  reg  [P-1:0] in_table;
  reg  [A-1:0] target_busy;
  reg  [P-1:0] chain_ok;
  wire [A-1:0] map_ok;
  reg  [P-1:0] rank_unique;
  reg  [  2:0] states;

  always @(*) begin
    in_table = {P{1'b0}};
    target_busy = {A{1'b0}};
    for (int a = 0; a < A; a = a + 1) begin
      in_table[m_map[a[AW-1:0]*PW+:PW]] = 1'b1;
    end
    for (int p = 0; p < P; p = p + 1) begin
      states = {2'd0, free_reg[p]} + {2'd0, cand_hot[p]} + {2'd0, committed[p]} +
          {2'd0, inflight_reg[p]} + {2'd0, awaiting_reg[p]} + {2'd0, reclaim_reg[p]};
      one_state[p] = states == 3'd1;
      at_most_one[p] = states <= 3'd1;
      if (inflight_reg[p]) begin
        target_busy = target_busy | (one_areg << target_reg[p]);
      end
    end
  end

  // Each unretired allocation points back to the one it replaced, down to the committed map,
  // and the rename table names the youngest of them.
  always @(*) begin
    for (int p = 0; p < P; p = p + 1) begin
      if (!inflight_reg[p]) begin
        chain_ok[p] = 1'b1;
      end else if (rank_reg[p] == {{(RW - 1) {1'b0}}, 1'b1}) begin
        chain_ok[p] = prior_reg[p] == commit_map[target_reg[p]*PW+:PW];
      end else begin
        chain_ok[p] = rank_reg[p] != {RW{1'b0}} && inflight_reg[prior_reg[p]] &&
            target_reg[prior_reg[p]] == target_reg[p] &&
            rank_reg[prior_reg[p]] == rank_reg[p] - 1'b1;
      end
      if (inflight_reg[p]) begin
        chain_ok[p] = chain_ok[p] && rank_reg[p] <= rank_reg[m_map[target_reg[p]*PW+:PW]];
      end
      rank_unique[p] = 1'b1;
      for (int q = 0; q < P; q = q + 1) begin
        if (q != p && inflight_reg[p] && inflight_reg[q] && target_reg[p] == target_reg[q] &&
            rank_reg[p] == rank_reg[q]) begin
          rank_unique[p] = 1'b0;
        end
      end
    end
  end

  generate
    for (g = 0; g < A; g = g + 1) begin : g_map
      wire [PW-1:0] entry = m_map[g*PW+:PW];
      assign map_ok[g] = (entry == commit_map[g*PW+:PW]) ? !target_busy[g] :
          inflight_reg[entry] && target_reg[entry] == g;
    end
  endgenerate

  // ENVIRONMENT
  // Under the formal tools these constrain the inputs, in simulation they check dispatch.
`ifdef FORMAL
  // dispatch takes only an offered candidate
  m_alloc_offered :
  assume property (@(posedge clk) rst || !s_alloc_valid || m_cand_valid);
  // a retire names each architectural register once
  m_retire_distinct :
  assume property (@(posedge clk) rst || retire_distinct);
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_retire
      // the ROB lists only registers allocated since the last kill
      m_retire_in_flight :
      assume property (@(posedge clk) rst || !retire_on[g] || retire_in_flight[g]);
      // list position j belongs to vd + j
      m_retire_target :
      assume property (@(posedge clk) rst || !retire_on[g] || retire_target[g]);
      // the old register is the mapping that the new one replaced
      m_retire_prior :
      assume property (@(posedge clk) rst || !retire_on[g] || retire_prior[g]);
      // the core retires in program order
      m_retire_order :
      assume property (@(posedge clk) rst || !retire_on[g] || retire_order[g]);
    end
  endgenerate
`else
  a_alloc_offered :
  assert property (@(posedge clk) rst || !s_alloc_valid || m_cand_valid);
  a_retire_distinct :
  assert property (@(posedge clk) rst || retire_distinct);
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_retire
      a_retire_in_flight :
      assert property (@(posedge clk) rst || !retire_on[g] || retire_in_flight[g]);
      a_retire_target :
      assert property (@(posedge clk) rst || !retire_on[g] || retire_target[g]);
      a_retire_prior :
      assert property (@(posedge clk) rst || !retire_on[g] || retire_prior[g]);
      a_retire_order :
      assert property (@(posedge clk) rst || !retire_on[g] || retire_order[g]);
    end
  endgenerate
`endif

  // OWNERSHIP
  // The core properties alone are proved unbounded at the tiny size (BV_RENAME_CORE). The others
  // were not decided there in 40 minutes, and are checked by the bounded job.
  a_at_most_one :
  assert property (@(posedge clk) rst || &at_most_one);
  a_reclaim_in_recovery :
  assert property (@(posedge clk) rst || recover_reg || reclaim_reg == {P{1'b0}});
  a_recovery_quiet :
  assert property (@(posedge clk) rst || !recover_reg || (!cand_valid_reg && inflight_reg == {P{1'b0}}));
  a_committed_distinct :
  assert property (@(posedge clk) rst || $countones(committed) == A);
`ifndef BV_RENAME_CORE
  a_one_state :
  assert property (@(posedge clk) rst || &one_state);
  a_table_mapped :
  assert property (@(posedge clk) rst || (in_table & ~(committed | inflight_reg | reclaim_reg)) == {P{1'b0}});
  a_awaiting_count :
  assert property (@(posedge clk) rst || $countones(awaiting_reg) == awaiting_count_reg);
  a_map_youngest :
  assert property (@(posedge clk) rst || recover_reg || &map_ok);

  // RENAME CHAINS
  // The full-size bounded job leaves these out to reach a useful depth. They only serve
  // the unbounded proofs, which run at the reduced sizes.
`ifndef BV_RENAME_NO_CHAIN
  a_chain :
  assert property (@(posedge clk) rst || &chain_ok);
  a_rank_unique :
  assert property (@(posedge clk) rst || &rank_unique);
`endif
`endif

endmodule

bind bv_rename bv_rename_formal_chk u_bv_rename_formal_chk (
    .clk           (clk),
    .rst           (rst),
    .s_alloc_valid (s_alloc_valid),
    .s_alloc_areg  (s_alloc_areg),
    .m_cand_valid  (m_cand_valid),
    .alloc         (alloc),
    .cand_valid_reg(cand_valid_reg),
    .cand_reg      (cand_reg),
    .recover_reg   (recover_reg),
    .free_reg      (free_reg),
    .awaiting_reg  (awaiting_reg),
    .awaiting_count_reg(awaiting_count_reg),
    .m_map         (m_map),
    .commit_reg    (commit_reg),
    .s_retire_valid(s_retire_valid),
    .s_retire_vd   (s_retire_vd),
    .s_retire_mask (s_retire_mask),
    .s_retire_new  (s_retire_new),
    .s_retire_old  (s_retire_old),
    .s_kill        (s_kill)
);
