// Two-entry micro-op output stage between dispatch and the issue queues.
`include "bv_defs.vh"

module bv_dispatch_out (
    input wire clk,
    input wire rst,

    input wire s_kill,
    input wire [`BV_ROB_DEPTH-1:0] s_kill_mask,

    input  wire                 s_valid,
    output wire                 s_ready,
    input  wire [`BV_UOP_W-1:0] s_uop,
    input  wire                 s_last,
    input  wire                 s_known,

    output wire                 m_valid,
    input  wire                 m_ready,
    output wire [`BV_UOP_W-1:0] m_uop,
    output wire                 m_last,
    output wire                 m_known,

    output wire m_busy
);

  reg out_valid_reg;
  reg out_killed_reg;
  reg [`BV_UOP_W-1:0] out_uop_reg;
  reg out_last_reg;
  reg out_known_reg;  // trap-free at dispatch
  reg spare_valid_reg;
  reg spare_killed_reg;
  reg [`BV_UOP_W-1:0] spare_uop_reg;
  reg spare_last_reg;
  reg spare_known_reg;

  // KILL
  // The broadcast is registered here and only marks the held micro-ops, and one that enters in
  // that cycle. Valid and ready read the marks from the next cycle on.
  reg kill_reg;
  reg [`BV_ROB_DEPTH-1:0] kill_mask_reg;
  always @(posedge clk) begin
    if (rst) begin
      kill_reg <= 1'b0;
    end else begin
      kill_reg <= s_kill;
    end
    kill_mask_reg <= s_kill_mask;
  end

  wire out_hit = kill_reg & kill_mask_reg[out_uop_reg[`BV_UOP_ROB]];
  wire spare_hit = kill_reg & kill_mask_reg[spare_uop_reg[`BV_UOP_ROB]];
  wire in_hit = kill_reg & kill_mask_reg[s_uop[`BV_UOP_ROB]];
  wire out_live = out_valid_reg & ~out_killed_reg;
  wire spare_live = spare_valid_reg & ~spare_killed_reg;
  wire out_free = ~out_live | m_ready;

  // STAGE
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg   <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg   <= spare_live | s_valid;
      spare_valid_reg <= 1'b0;
    end else begin
      spare_valid_reg <= spare_live | s_valid;
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      out_uop_reg   <= spare_valid_reg ? spare_uop_reg : s_uop;
      out_last_reg  <= spare_valid_reg ? spare_last_reg : s_last;
      out_known_reg <= spare_valid_reg ? spare_known_reg : s_known;
    end
    if (!out_free && s_valid) begin
      spare_uop_reg   <= s_uop;
      spare_last_reg  <= s_last;
      spare_known_reg <= s_known;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_killed_reg   <= 1'b0;
      spare_killed_reg <= 1'b0;
    end else if (out_free) begin
      out_killed_reg   <= spare_valid_reg ? (spare_killed_reg | spare_hit) : in_hit;
      spare_killed_reg <= 1'b0;
    end else begin
      out_killed_reg   <= out_killed_reg | out_hit;
      spare_killed_reg <= spare_valid_reg ? (spare_killed_reg | spare_hit) : in_hit;
    end
  end

  assign s_ready = ~spare_valid_reg;
  assign m_valid = out_live;
  assign m_uop   = out_uop_reg;
  assign m_last  = out_last_reg;
  assign m_known = out_known_reg;
  assign m_busy  = out_valid_reg | spare_valid_reg;

endmodule
