// Grant checks for the oldest-first arbiter.
`include "bv_defs.vh"
module bv_arb_oldest_chk #(
    parameter N = 8,
    parameter IDX_W = 3
) (
    input wire [          N-1:0] s_req,
    input wire [N*`BV_ROB_W-1:0] s_rob,
    input wire [  `BV_ROB_W-1:0] s_head,
    input wire                   m_valid,
    input wire [          N-1:0] m_grant,
    input wire [      IDX_W-1:0] m_index
);

  function automatic [`BV_ROB_W-1:0] age(input integer i);
    age = s_rob[i*`BV_ROB_W+:`BV_ROB_W] - s_head;
  endfunction

  always_comb begin
    if (m_valid) begin
      for (int j = 0; j < N; j++) begin
        if (s_req[j]) begin
          a_oldest : assert final (age(m_index) <= age(j));
        end
      end
      a_one_grant : assert final ($onehot(m_grant));
      a_grant_req : assert final ((m_grant & ~s_req) == 0);
      a_index : assert final (m_grant[m_index]);
    end else begin
      a_no_grant : assert final (m_grant == 0);
    end
  end

endmodule

bind bv_arb_oldest bv_arb_oldest_chk #(
    .N    (N),
    .IDX_W(IDX_W)
) u_bv_arb_oldest_chk (.*);
