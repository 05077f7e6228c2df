// Port protocol checks for the TLB.
`include "bv_defs.vh"

module bv_tlb_chk (
    input wire        clk,
    input wire        rst,
    input wire        s_ld_valid,
    input wire        s_ld_ready,
    input wire        m_ld_valid,
    input wire [ 1:0] m_ld_result,
    input wire        s_st_valid,
    input wire        s_st_ready,
    input wire        m_st_valid,
    input wire [ 1:0] m_st_result,
    input wire        m_ptw_valid,
    input wire        m_ptw_ready,
    input wire [ 1:0] m_ptw_id,
    input wire [26:0] m_ptw_vpn,
    input wire        s_flush_ready,
    input wire        m_idle,

    input wire [`BV_TLB_ENTRIES-1:0] entry_valid_reg,
    input wire [                26:0] entry_vpn_reg  [0:`BV_TLB_ENTRIES-1],
    input wire [`BV_TLB_ENTRIES-1:0] entry_mega_reg
);

  // ENTRIES NEVER OVERLAP
  // Otherwise a lookup could hit two entries.
  always @(posedge clk) begin
    if (!rst) begin
      for (int a = 0; a < `BV_TLB_ENTRIES; a++) begin
        for (int b = a + 1; b < `BV_TLB_ENTRIES; b++) begin
          if (entry_valid_reg[a] && entry_valid_reg[b] &&
              entry_vpn_reg[a][26:9] == entry_vpn_reg[b][26:9] &&
              (entry_mega_reg[a] || entry_mega_reg[b] ||
               entry_vpn_reg[a][8:0] == entry_vpn_reg[b][8:0]))
            $error("TLB entries %0d and %0d overlap", a, b);
        end
      end
    end
  end

  // ANSWER TIMING
  a_ld_answer :
  assert property (@(posedge clk) disable iff (rst) s_ld_valid && s_ld_ready |=> m_ld_valid);
  a_ld_no_answer :
  assert property (@(posedge clk) disable iff (rst) !(s_ld_valid && s_ld_ready) |=> !m_ld_valid);
  a_st_answer :
  assert property (@(posedge clk) disable iff (rst) s_st_valid && s_st_ready |=> m_st_valid);
  a_st_no_answer :
  assert property (@(posedge clk) disable iff (rst) !(s_st_valid && s_st_ready) |=> !m_st_valid);
  a_ld_result_code :
  assert property (@(posedge clk) disable iff (rst) m_ld_valid |-> m_ld_result != 2'd3);
  a_st_result_code :
  assert property (@(posedge clk) disable iff (rst) m_st_valid |-> m_st_result != 2'd3);

  // WALK REQUEST
  a_ptw_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_ptw_valid && !m_ptw_ready |=> m_ptw_valid && $stable(
      m_ptw_id
  ) && $stable(
      m_ptw_vpn
  ));

  // FLUSH
  a_flush_idle :
  assert property (@(posedge clk) disable iff (rst) s_flush_ready |-> m_idle);

  // RESET
  a_reset_closed :
  assert property (@(posedge clk)
      rst |-> !s_ld_ready && !s_st_ready && !s_flush_ready && !m_ptw_valid);
  a_release_closed :
  assert property (@(posedge clk) !rst && $past(
      rst
  ) |-> !s_ld_ready && !s_st_ready && !s_flush_ready && !m_ptw_valid);

endmodule

bind bv_tlb bv_tlb_chk u_bv_tlb_chk (.*);
