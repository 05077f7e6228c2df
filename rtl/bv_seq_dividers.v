// Write-back of the held results of the integer and FP dividers.
`include "bv_defs.vh"

module bv_seq_dividers (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire [                          31:0] s_kill_vec,
    // the integer class has no divider
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `BV_LANE_CLASSES-1:0] s_accept,
    input  wire [          `BV_LANE_CLASSES-1:0] s_killed,
    input  wire [          `BV_LANE_CLASSES-1:0] s_divide,
    input  wire [        `BV_LANE_CLASSES*5-1:0] s_start,
    input  wire [        `BV_LANE_CLASSES*3-1:0] s_delay_pick,
    input  wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] s_stage_gop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                           3:0] s_bank_busy,   // at the central write offset
    output wire [                           1:0] m_busy,
    output wire [                           1:0] m_waiting,
    output wire [                           3:0] m_request_bank,
    output wire [                           1:0] m_grant,
    output wire [                          11:0] m_pd,
    output wire [                           9:0] m_rob,
    output wire [                           1:0] m_last
);

  // The integer divider starts through the multiply slot and the FP divider through the FP slot.
  // Each asks for a write slot at the central write offset once its result is held, the integer
  // divider first.
  // only the integer divider's request is read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] request;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_divider
      localparam CLS = (c == 0) ? `BV_LCLS_MUL : `BV_LCLS_FP;
      // a few fields of the staged group-op are read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`BV_GOP_W-1:0] gop = s_stage_gop[CLS*`BV_GOP_W+:`BV_GOP_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [3:0] ahead_request = (c == 1 && request[0]) ? (4'd1 << m_request_bank[1:0]) : 4'd0;

      bv_seq_div #(
          .FP(c)
      ) u_div (
          .clk           (clk),
          .rst           (rst),
          .s_kill_vec    (s_kill_vec),
          .s_start_valid (s_accept[CLS] & s_divide[CLS] & ~s_killed[CLS]),
          .s_start_offset(s_start[CLS*5+:5]),
          .s_start_delay (s_delay_pick[CLS*3+:3]),
          .s_sew         (gop[41:40]),
          .s_rob         (gop[`BV_GOP_ROB]),
          .s_pd          (gop[`BV_GOP_PD]),
          .s_gd          (gop[`BV_GOP_GD]),
          .s_last        (gop[`BV_GOP_LAST]),
          .s_bank_busy   (s_bank_busy | ahead_request),
          .m_busy        (m_busy[c]),
          .m_request     (request[c]),
          .m_waiting     (m_waiting[c]),
          .m_request_bank(m_request_bank[c*2+:2]),
          .m_grant       (m_grant[c]),
          .m_pd          (m_pd[c*6+:6]),
          .m_rob         (m_rob[c*5+:5]),
          .m_last        (m_last[c])
      );
    end
  endgenerate

endmodule
