// Ownership checks of the physical registers, bound into the rename module.
module bv_preg_chk (
    input wire         clk,
    input wire         rst,
    input wire         recover_reg,
    input wire         alloc,
    input wire [  5:0] cand_reg,
    input wire         cand_valid_reg,
    input wire [ 63:0] free_reg,
    input wire [  5:0] commit_reg    [0:31],
    input wire [ 63:0] awaiting_reg,
    input wire [191:0] m_map,
    input wire         s_retire_valid,
    input wire [  7:0] s_retire_mask,
    input wire [ 47:0] s_retire_new,
    input wire         s_kill
);

  // COMMITTED MAP AS A SET
  reg [63:0] committed;
  always @(*) begin
    committed = 64'd0;
    for (int a = 0; a < 32; a++) committed[commit_reg[a]] = 1'b1;
  end

  // SHADOW OF UNRETIRED OWNERSHIP
  reg [63:0] inflight;
  reg [63:0] retire_new;
  integer j;
  always @(*) begin
    retire_new = 64'd0;
    for (j = 0; j < 8; j = j + 1) begin
      if (s_retire_valid && s_retire_mask[j]) retire_new[s_retire_new[j*6+:6]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || s_kill) inflight <= 64'd0;
    else inflight <= (inflight | (alloc ? (64'd1 << cand_reg) : 64'd0)) & ~retire_new;
  end

  // EXACTLY ONE STATE PER REGISTER
  wire [63:0] free = free_reg | (cand_valid_reg ? (64'd1 << cand_reg) : 64'd0);
  reg [63:0] one_state;
  reg [63:0] in_table;
  integer p;
  always @(*) begin
    in_table = 64'd0;
    for (p = 0; p < 32; p = p + 1) in_table[m_map[p*6+:6]] = 1'b1;
    for (p = 0; p < 64; p = p + 1) begin
      one_state[p] = ({3'd0, free[p]} + {3'd0, committed[p]} + {3'd0, inflight[p]} +
                      {3'd0, awaiting_reg[p]}) == 4'd1;
    end
  end

  // Checked at the falling edge, where every register of the cycle has settled. The free list
  // is rebuilt in the cycle after a kill, so that cycle is skipped.
  a_one_state :
  assert property (@(negedge clk) disable iff (rst || recover_reg) &one_state)
  else
    $error(
        "physical registers %h are not in exactly one state (free %h committed %h inflight %h awaiting %h)",
        ~$sampled(
            one_state
        ),
        $sampled(
            free
        ),
        $sampled(
            committed
        ),
        $sampled(
            inflight
        ),
        $sampled(
            awaiting_reg
        )
    );

  a_table_mapped :
  assert property (@(negedge clk) disable iff (rst || recover_reg)
                   (in_table & ~(committed | inflight)) == 64'd0)
  else
    $error(
        "rename table holds registers %h that are neither committed nor in flight",
        in_table & ~(committed | inflight)
    );

  a_committed_distinct :
  assert property (@(negedge clk) disable iff (rst) $countones(committed) == 32);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc |-> cand_valid_reg && !recover_reg);

endmodule

bind bv_rename bv_preg_chk u_bv_preg_chk (
    .clk           (clk),
    .rst           (rst),
    .recover_reg   (recover_reg),
    .alloc         (alloc),
    .cand_reg      (cand_reg),
    .cand_valid_reg(cand_valid_reg),
    .free_reg      (free_reg),
    .commit_reg    (commit_reg),
    .awaiting_reg  (awaiting_reg),
    .m_map         (m_map),
    .s_retire_valid(s_retire_valid),
    .s_retire_mask (s_retire_mask),
    .s_retire_new  (s_retire_new),
    .s_kill        (s_kill)
);
