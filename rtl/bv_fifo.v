// Register FIFO with valid/ready on both sides.
`include "bv_defs.vh"

module bv_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter DEPTH_W = 2
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [  DEPTH_W:0] m_count
);

  localparam [DEPTH_W:0] FULL = DEPTH[DEPTH_W:0];
  localparam [DEPTH_W:0] LAST_WIDE = FULL - 1'b1;
  localparam [DEPTH_W-1:0] LAST = LAST_WIDE[DEPTH_W-1:0];

  reg [WIDTH-1:0] data_reg[0:DEPTH-1];
  reg [DEPTH_W-1:0] head_reg;
  reg [DEPTH_W-1:0] tail_reg;
  reg [DEPTH_W:0] count_reg;

  wire push = s_valid & s_ready;
  wire pop = m_valid & m_ready;

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      data_reg[tail_reg] <= s_data;
    end
  end

  // POINTERS
  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= 0;
      tail_reg  <= 0;
      count_reg <= 0;
    end else begin
      if (push) begin
        tail_reg <= (tail_reg == LAST) ? {DEPTH_W{1'b0}} : tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= (head_reg == LAST) ? {DEPTH_W{1'b0}} : head_reg + 1'b1;
      end
      count_reg <= count_reg + {{DEPTH_W{1'b0}}, push} - {{DEPTH_W{1'b0}}, pop};
    end
  end

  assign s_ready = (count_reg != FULL);
  assign m_valid = (count_reg != 0);
  assign m_data  = data_reg[head_reg];
  assign m_count = count_reg;

endmodule
