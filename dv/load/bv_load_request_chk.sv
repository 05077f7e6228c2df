// Invariants of the gather engine's request stages: units stay below the pass and the fault.
module bv_load_request_chk #(
    parameter PA_W = 48
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   kill_now,
    input wire                   g_load,
    input wire [           10:0] g_unit_reg,
    input wire [           10:0] pass_front,
    input wire                   u_emit,
    input wire [           10:0] u_unit_reg,
    input wire                   pass_fault,
    input wire [           10:0] fault_unit,
    input wire                   rb_move,
    input wire [           63:0] rb_va_reg,
    input wire [            3:0] tab_valid,
    input wire [ 4*(PA_W-12)-1:0] tab_vpn,
    input wire [            3:0] tab_mega
);

  localparam VPN_W = PA_W - 12;

  // The table is passed in, so that the assertion sees its sampled value.
  function automatic int page_hits(input [63:0] va, input [3:0] valid, input [4*VPN_W-1:0] vpn,
                                   input [3:0] mega);
    int count = 0;
    for (int e = 0; e < 4; e++) begin
      if (valid[e] && vpn[e*VPN_W+9+:VPN_W-9] == va[PA_W-1:21] &&
          (mega[e] || vpn[e*VPN_W+:9] == va[20:12]))
        count++;
    end
    return count;
  endfunction

  // ORDER AGAINST THE PASS
  a_unit_translated :
  assert property (@(posedge clk) disable iff (rst || kill_now) g_load |-> g_unit_reg < pass_front);
  a_nothing_past_fault :
  assert property (@(posedge clk) disable iff (rst || kill_now)
      u_emit && pass_fault |-> u_unit_reg < fault_unit);

  // PAGE TABLE
  a_page_in_table :
  assert property (@(posedge clk) disable iff (rst || kill_now) rb_move |-> page_hits(rb_va_reg, tab_valid, tab_vpn, tab_mega) == 1);

endmodule

bind bv_load_request bv_load_request_chk #(
    .PA_W(PA_W)
) u_bv_load_request_chk (
    .clk       (clk),
    .rst       (rst),
    .kill_now  (s_kill_now),
    .g_load    (g_load),
    .g_unit_reg(g_unit_reg),
    .pass_front(s_pass_front),
    .u_emit    (u_emit),
    .u_unit_reg(u_unit_reg),
    .pass_fault(s_pass_fault),
    .fault_unit(s_fault_unit),
    .rb_move   (rb_move),
    .rb_va_reg (rb_va_reg),
    .tab_valid (s_tab_valid),
    .tab_vpn   (s_tab_vpn),
    .tab_mega  (s_tab_mega)
);
