`include "bv_defs.vh"

module bv_sched_ready_chk #(
    parameter N     = `BV_IQ_DEPTH,
    parameter SLOTS = 33
) (
    input wire                 clk,
    input wire                 rst,
    input wire [        N-1:0] valid_reg,
    input wire [`BV_UOP_W-1:0] uop_reg   [0:N-1],
    input wire [  SLOTS*4-1:0] ready_bits[0:N-1],
    input wire [        255:0] board
);

  // STALE BITS
  // A bit is stale when the scoreboard has the group written and the entry still waits for it.
  reg [N-1:0] stale;
  reg [6*SLOTS-1:0] regs;
  always @(*) begin
    for (int i = 0; i < N; i++) begin
      regs = {
        uop_reg[i][`BV_UOP_PM],
        uop_reg[i][`BV_UOP_P3],
        uop_reg[i][`BV_UOP_POLD],
        uop_reg[i][`BV_UOP_P2],
        uop_reg[i][`BV_UOP_P1]
      };
      stale[i] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        for (int g = 0; g < 4; g++) begin
          if (valid_reg[i] && board[{regs[6*s+:6], g[1:0]}] && !ready_bits[i][4*s+g]) begin
            stale[i] = 1'b1;
          end
        end
      end
    end
  end

  a_ready_covers_board :
  assert property (@(posedge clk) disable iff (rst) stale == {N{1'b0}})
  else $error("queue entries %b hold a clear ready bit for a written group", $sampled(stale));

endmodule

bind bv_sched_queue bv_sched_ready_chk #(
    .SLOTS(SLOTS)
) u_bv_sched_ready_chk (
    .clk       (clk),
    .rst       (rst),
    .valid_reg (valid_reg),
    .uop_reg   (uop_reg),
    .ready_bits(ready_bits),
    .board     (bv_sched.board_reg)
);
