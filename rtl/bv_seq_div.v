// Write-back of one lane divider: run length, held-result write slot and busy state.
`include "bv_defs.vh"

module bv_seq_div #(
    parameter FP = 0
) (
    input  wire        clk,
    input  wire        rst,
    input  wire [31:0] s_kill_vec,
    input  wire        s_start_valid,
    input  wire [ 4:0] s_start_offset,  // before the delay of the taken form
    input  wire [ 2:0] s_start_delay,   // that delay, one-hot
    input  wire [ 1:0] s_sew,
    input  wire [ 4:0] s_rob,
    input  wire [ 5:0] s_pd,
    input  wire [ 1:0] s_gd,
    input  wire        s_last,
    input  wire [ 3:0] s_bank_busy,     // write slots taken at the request offset
    output wire        m_busy,
    output wire        m_request,
    output wire        m_waiting,
    output wire [ 1:0] m_request_bank,
    output wire        m_grant,
    output wire [ 5:0] m_pd,
    output wire [ 4:0] m_rob,
    output wire        m_last
);

  localparam REQUEST_OFFSET = 3;

  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] RUNNING = 2'd1;
  localparam [1:0] WAITING = 2'd2;  // result held, asking for a write slot
  localparam [1:0] DRAIN = 2'd3;  // slot granted, keep the next start past the write

  reg [1:0] state_reg;
  reg [5:0] count_reg;
  reg [4:0] rob_reg;
  reg [5:0] pd_reg;
  reg [1:0] bank_reg;  // bank of the held result, summed at the start
  reg last_reg;

  // RUN LENGTH
  reg [5:0] run;

  always @(*) begin
    if (FP != 0) begin
      case (s_sew)
        2'd1: run = `BV_FDIV_RUN_H;
        2'd2: run = `BV_FDIV_RUN_S;
        default: run = `BV_FDIV_RUN_D;
      endcase
    end else begin
      case (s_sew)
        2'd0: run = `BV_DIV_RUN_E8;
        2'd1: run = `BV_DIV_RUN_E16;
        2'd2: run = `BV_DIV_RUN_E32;
        default: run = `BV_DIV_RUN_E64;
      endcase
    end
  end

  // The request at offset 3 may go out once lane 0 holds the result at that offset.
  // The request offset is summed for every delay before the delay is known.
  wire [5:0] request_base = {1'b0, s_start_offset} + run - REQUEST_OFFSET - 6'd1;
  wire [5:0] first_request = ({6{s_start_delay[0]}} & request_base) |
                             ({6{s_start_delay[1]}} & (request_base + 6'd1)) |
                             ({6{s_start_delay[2]}} & (request_base + 6'd2));

  wire killed = (state_reg != IDLE) & s_kill_vec[rob_reg];
  wire [1:0] bank = bank_reg;
  wire grant = (state_reg == WAITING) & ~s_bank_busy[bank];

  always @(posedge clk) begin
    if (rst || killed) begin
      state_reg <= IDLE;
    end else begin
      case (state_reg)
        IDLE: if (s_start_valid) state_reg <= (first_request == 6'd0) ? WAITING : RUNNING;
        RUNNING: if (count_reg == 6'd1) state_reg <= WAITING;
        WAITING: if (grant) state_reg <= DRAIN;
        default: state_reg <= IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == IDLE && s_start_valid) begin
      count_reg <= first_request;
      rob_reg   <= s_rob;
      pd_reg    <= s_pd;
      bank_reg  <= s_pd[1:0] + s_gd;
      last_reg  <= s_last;
    end else if (count_reg != 6'd0) begin
      count_reg <= count_reg - 6'd1;
    end
  end

  assign m_busy = (state_reg != IDLE);
  assign m_request = (state_reg == WAITING);
  assign m_waiting = (state_reg == WAITING);
  assign m_request_bank = bank;
  assign m_grant = grant;
  assign m_pd = pd_reg;
  assign m_rob = rob_reg;
  assign m_last = last_reg;

endmodule
