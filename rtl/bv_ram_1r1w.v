// One-read one-write RAM with a bit write mask and one cycle of read latency.
`include "bv_defs.vh"

module bv_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              s_wr_en,
    input  wire [ADDR_W-1:0] s_wr_addr,
    input  wire [ WIDTH-1:0] s_wr_data,
    input  wire [ WIDTH-1:0] s_wr_mask,
    input  wire              s_rd_en,
    input  wire [ADDR_W-1:0] s_rd_addr,
    output wire [ WIDTH-1:0] m_rd_data
);

`ifdef BV_ASAP7
  // MACRO TILING
  // Tiles are 64 bits wide and 64 or 128 words deep; WIDTH must be a multiple of 64.
  localparam TILE_DEPTH = (DEPTH > 64) ? 128 : 64;
  localparam TILE_ADDR_W = (DEPTH > 64) ? 7 : 6;
  localparam COLS = WIDTH / 64;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam ROW_W = (ROWS > 1) ? ADDR_W - TILE_ADDR_W : 1;

  wire [ROWS*WIDTH-1:0] row_data;
  reg  [     ROW_W-1:0] rd_row_reg;

  always @(posedge clk) begin
    if (s_rd_en) begin
      rd_row_reg <= (ROWS > 1) ? s_rd_addr[ADDR_W-1-:ROW_W] : {ROW_W{1'b0}};
    end
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire wr_hit;
      wire rd_hit;
      if (ROWS > 1) begin : g_sel
        assign wr_hit = (s_wr_addr[ADDR_W-1-:ROW_W] == row);
        assign rd_hit = (s_rd_addr[ADDR_W-1-:ROW_W] == row);
      end else begin : g_one
        assign wr_hit = 1'b1;
        assign rd_hit = 1'b1;
      end
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (TILE_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (s_rd_en & rd_hit),
              .wen_in   (s_wr_en & wr_hit),
              .raddr_in (s_rd_addr[TILE_ADDR_W-1:0]),
              .waddr_in (s_wr_addr[TILE_ADDR_W-1:0]),
              .wdata_in (s_wr_data[col*64+:64]),
              .wmask_in (s_wr_mask[col*64+:64]),
              .rdata_out(row_data[row*WIDTH+col*64+:64])
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (s_rd_en & rd_hit),
              .wen_in   (s_wr_en & wr_hit),
              .raddr_in (s_rd_addr[TILE_ADDR_W-1:0]),
              .waddr_in (s_wr_addr[TILE_ADDR_W-1:0]),
              .wdata_in (s_wr_data[col*64+:64]),
              .wmask_in (s_wr_mask[col*64+:64]),
              .rdata_out(row_data[row*WIDTH+col*64+:64])
          );
        end
      end
    end
  endgenerate

  assign m_rd_data = row_data[rd_row_reg*WIDTH+:WIDTH];
`else
  // BEHAVIOURAL MODEL
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (s_wr_en) begin
      mem_reg[s_wr_addr] <= (mem_reg[s_wr_addr] & ~s_wr_mask) | (s_wr_data & s_wr_mask);
    end
  end

  // Read during write of the same word returns the old contents; no user relies on a bypass.
  always @(posedge clk) begin
    if (s_rd_en) begin
      rd_data_reg <= mem_reg[s_rd_addr];
    end
  end

  assign m_rd_data = rd_data_reg;
`endif

endmodule
