// Killed bits of the two loads an engine holds, set from the unit's registered kill.
`include "bv_defs.vh"

module bv_load_kill (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_kill,
    input  wire [31:0] s_kill_mask,
    input  wire        s_uop_fire,
    input  wire [ 4:0] s_uop_rob,
    input  wire        s_front_active,
    input  wire [ 4:0] s_front_rob,
    input  wire        s_back_load,
    input  wire        s_back_active,
    input  wire [ 4:0] s_back_rob,
    output wire        m_kill_front,
    output wire        m_kill_back
);

  reg  front_killed_reg;
  reg  back_killed_reg;

  wire uop_hit = s_kill & s_kill_mask[s_uop_rob];
  wire front_hit = s_kill & s_kill_mask[s_front_rob];
  wire back_hit = s_kill & s_kill_mask[s_back_rob];

  // A load taken or handed to the write side in the apply cycle is checked as it moves.
  always @(posedge clk) begin
    if (rst) begin
      front_killed_reg <= 1'b0;
      back_killed_reg  <= 1'b0;
    end else begin
      if (s_uop_fire) begin
        front_killed_reg <= uop_hit;
      end else if (front_hit) begin
        front_killed_reg <= 1'b1;
      end
      if (s_back_load) begin
        back_killed_reg <= front_killed_reg | front_hit;
      end else if (back_hit) begin
        back_killed_reg <= 1'b1;
      end
    end
  end

  assign m_kill_front = front_killed_reg & s_front_active;
  assign m_kill_back  = back_killed_reg & s_back_active;

endmodule
