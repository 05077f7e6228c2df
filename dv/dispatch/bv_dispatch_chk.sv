// Handshake checks on the micro-op and status ports of dispatch.
`include "bv_defs.vh"

module bv_dispatch_chk #(
    parameter TAG_W = 8
) (
    input wire              clk,
    input wire              rst,
    input wire              s_kill,
    input wire              s_insn_ready,
    input wire              m_uop_valid,
    input wire              m_uop_ready,
    input wire [     503:0] m_uop,
    input wire              m_status_valid,
    input wire              m_status_ready,
    input wire [TAG_W+92:0] status_bits,
    input wire              s_retire_valid,
    input wire              m_kill,
    input wire [      31:0] m_kill_mask,
    input wire              m_retire_valid,
    input wire [       4:0] m_retire_rob
);

  reg rst_d;
  always @(posedge clk) rst_d <= rst;

  // KILL WINDOW
  // Set in the cycles after a kill until every unit has applied it.
  reg [`BV_KILL_APPLY_CYCLES-1:0] kill_age_reg;
  always @(posedge clk) begin
    if (rst) kill_age_reg <= '0;
    else kill_age_reg <= (kill_age_reg << 1) | s_kill;
  end
  wire kill_recent = s_kill || (kill_age_reg != 0);

  // MICRO-OPS
  // A kill may take back an offered micro-op until it is applied.
  a_uop_stable :
  assert property (@(posedge clk) disable iff (rst)
                   m_uop_valid && !m_uop_ready && !kill_recent |=> m_uop_valid && $stable(
      m_uop
  ));

  // The port stays closed until every unit has applied the kill.
  a_closed_after_kill :
  assert property (@(posedge clk) disable iff (rst) kill_age_reg != 0 |-> !s_insn_ready);

  // STATUS
  a_status_stable :
  assert property (@(posedge clk) disable iff (rst)
                   m_status_valid && !m_status_ready && !s_kill |=> m_status_valid && $stable(
      status_bits
  ));

  // RESET
  a_closed_in_reset :
  assert property (@(posedge clk) (rst || rst_d) |-> !s_insn_ready);

  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !m_uop_valid && !m_status_valid);

  // BROADCASTS
  a_retired_not_killed :
  assert property (@(posedge clk) disable iff (rst)
                   m_kill && m_retire_valid |-> !m_kill_mask[m_retire_rob]);

endmodule

bind bv_dispatch bv_dispatch_chk #(
    .TAG_W(TAG_W)
) u_bv_dispatch_chk (
    .clk(clk),
    .rst(rst),
    .s_kill(s_kill),
    .s_insn_ready(s_insn_ready),
    .m_uop_valid(m_uop_valid),
    .m_uop_ready(m_uop_ready),
    .m_uop(m_uop),
    .m_status_valid(m_status_valid),
    .m_status_ready(m_status_ready),
    .status_bits({
      m_status_tag,
      m_status_trap,
      m_status_cause,
      m_status_tval,
      m_status_vstart,
      m_status_vl_valid,
      m_status_vl
    }),
    .s_retire_valid(s_retire_valid),
    .m_kill(m_kill),
    .m_kill_mask(m_kill_mask),
    .m_retire_valid(m_retire_valid),
    .m_retire_rob(m_retire_rob)
);
