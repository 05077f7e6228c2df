// Bound checks that the sequencer's central port handshakes carry no unknown value after reset.
module bv_central_ready_chk (
    input logic clk,
    input logic rst,
    input logic ld_rd_valid,
    input logic ld_rd_ready,
    input logic st_rd_valid,
    input logic st_rd_ready,
    input logic pm_rd_valid,
    input logic pm_rd_ready,
    input logic ld_wr_valid,
    input logic ld_wr_ready,
    input logic pm_wr_valid,
    input logic pm_wr_ready
);

  // PORTS
  // The readies are taken from the request's register and group. The permute unit clears those
  // fields while it has no request, so its readies are known in every cycle. The load and store
  // units leave them unknown while idle, and their readies are checked only where a valid
  // request meets them.
  logic [4:0] valid;
  logic [4:0] ready;
  logic [4:0] always_known;
  assign valid = {pm_wr_valid, ld_wr_valid, pm_rd_valid, st_rd_valid, ld_rd_valid};
  assign ready = {pm_wr_ready, ld_wr_ready, pm_rd_ready, st_rd_ready, ld_rd_ready};
  assign always_known = 5'b10100;

  function automatic string port_name(int port);
    case (port)
      0: return "load read";
      1: return "store read";
      2: return "permute read";
      3: return "load write";
      default: return "permute write";
    endcase
  endfunction

  for (genvar port = 0; port < 5; port++) begin : g_port
    a_valid_known :
    assert property (@(posedge clk) disable iff (rst) !$isunknown(valid[port]))
    else $error("%s port: valid unknown", port_name(port));

    a_ready_known :
    assert property (@(posedge clk) disable iff (rst)
        valid[port] || always_known[port] |-> !$isunknown(ready[port]))
    else $error("%s port: ready unknown", port_name(port));
  end

endmodule

bind bv_lane_seq bv_central_ready_chk u_bv_central_ready_chk (
    .clk        (clk),
    .rst        (rst),
    .ld_rd_valid(s_ld_rd_valid),
    .ld_rd_ready(s_ld_rd_ready),
    .st_rd_valid(s_st_rd_valid),
    .st_rd_ready(s_st_rd_ready),
    .pm_rd_valid(s_pm_rd_valid),
    .pm_rd_ready(s_pm_rd_ready),
    .ld_wr_valid(s_ld_wr_valid),
    .ld_wr_ready(s_ld_wr_ready),
    .pm_wr_valid(s_pm_wr_valid),
    .pm_wr_ready(s_pm_wr_ready)
);
