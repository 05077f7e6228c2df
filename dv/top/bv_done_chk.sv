// Bound checks that no register write and no fflags or vxsat contribution of an instruction comes after its done.
module bv_done_chk (
    input logic        clk,
    input logic        rst,
    input logic [31:0] done,         // every micro-op of the entry is done, this cycle's reports included
    input logic [31:0] alloc,
    input logic        kill,
    input logic [31:0] kill_mask,
    input logic        dest_valid,
    input logic [ 4:0] dest_rob,
    input logic [ 5:0] dest_new,
    input logic [ 2:0] post_valid,   // aligned lane returns of one start, per class
    input logic [14:0] post_rob,
    input logic [ 2:0] post_vxsat,
    input logic [ 4:0] post_fflags,  // FP class
    input logic        fdiv_valid,
    input logic [ 4:0] fdiv_rob,
    input logic [ 4:0] fdiv_fflags,
    input logic [15:0] bank_we,      // lane * 4 + bank
    input logic [95:0] bank_addr
);

  localparam int FP = 2;

  // OWNERS
  // A physical register belongs to the entry that took it as a new destination, and is final
  // from that entry's last done until it is taken again. A killed entry sends no done and its
  // index is soon taken again, while its load or permute writes still land until K+8, so a
  // kill drops the ownership of its registers.
  logic [31:0] entry_done_reg;
  logic [ 4:0] owner_reg      [64];
  logic [63:0] owned_reg;
  logic [63:0] final_reg;
  logic [31:0] entry_done;
  logic [63:0] final_now;
  logic [63:0] killed;

  always_comb begin
    entry_done = entry_done_reg | done;
    for (int p = 0; p < 64; p++) begin
      final_now[p] = final_reg[p] | (owned_reg[p] & done[owner_reg[p]]);
      killed[p] = owned_reg[p] & kill & kill_mask[owner_reg[p]];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_done_reg <= '0;
      owned_reg <= '0;
      final_reg <= '0;
    end else begin
      entry_done_reg <= (entry_done_reg | done) & ~alloc;
      final_reg <= final_now;
      owned_reg <= owned_reg & ~killed;
      if (dest_valid) begin
        owner_reg[dest_new] <= dest_rob;
        owned_reg[dest_new] <= !(kill && kill_mask[dest_rob]);
        final_reg[dest_new] <= 1'b0;
      end
    end
  end

  // REGISTER WRITES
  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    for (genvar bank = 0; bank < 4; bank++) begin : g_bank
      localparam int PORT = lane * 4 + bank;
      logic [5:0] preg;
      assign preg = bank_addr[PORT*6+:6];
      a_write_before_done :
      assert property (@(posedge clk) disable iff (rst) bank_we[PORT] |-> !final_now[preg])
      else $error("write to p%0d in lane %0d after the done of its instruction", preg, lane);
    end
  end

  // FLAGS
  for (genvar c = 0; c < 3; c++) begin : g_class
    logic [4:0] rob;
    logic flagged;
    assign rob = post_rob[c*5+:5];
    assign flagged = post_vxsat[c] | ((c == FP) && post_fflags != 5'd0);
    a_flags_before_done :
    assert property (@(posedge clk) disable iff (rst) post_valid[c] && flagged |-> !entry_done[rob])
    else $error("class %0d flags of ROB entry %0d after its done", c, rob);
  end

  a_divide_flags_before_done :
  assert property (@(posedge clk) disable iff (rst)
      fdiv_valid && fdiv_fflags != 5'd0 |-> !entry_done[fdiv_rob])
  else $error("FP divide flags of ROB entry %0d after its done", fdiv_rob);

endmodule

bind bv_vpu bv_done_chk u_bv_done_chk (
    .clk        (clk),
    .rst        (rst),
    .done       (u_dispatch.u_rob.done_vec),
    .alloc      (u_dispatch.u_rob.alloc_hit),
    .kill       (u_dispatch.m_kill),
    .kill_mask  (u_dispatch.m_kill_mask),
    .dest_valid (u_dispatch.u_rob.s_dest_valid),
    .dest_rob   (u_dispatch.u_rob.s_dest_rob),
    .dest_new   (u_dispatch.u_rob.s_dest_new),
    .post_valid (u_lane_seq.post_now_valid),
    .post_rob   (u_lane_seq.post_now_rob),
    .post_vxsat (u_lane_seq.res_vxsat),
    .post_fflags(u_lane_seq.res_fflags),
    .fdiv_valid (u_lane_seq.u_events.fdiv_now),
    .fdiv_rob   (u_lane_seq.u_events.fdiv_now_rob),
    .fdiv_fflags(u_lane_seq.fdiv_fflags),
    .bank_we    ({g_lane[3].u_lane.wr_go, g_lane[2].u_lane.wr_go, g_lane[1].u_lane.wr_go,
                  g_lane[0].u_lane.wr_go}),
    .bank_addr  ({g_lane[3].u_lane.wr_addr, g_lane[2].u_lane.wr_addr, g_lane[1].u_lane.wr_addr,
                  g_lane[0].u_lane.wr_addr})
);
