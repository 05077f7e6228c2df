`include "bv_defs.vh"

module bv_sched_ahead_write_chk (
    input wire                                  clk,
    input wire                                  rst,
    input wire [          `BV_LANE_CLASSES-1:0] ahead_valid,
    input wire [`BV_LANE_CLASSES*`BV_AHD_W-1:0] ahead,
    input wire                                  sbclr_valid,
    input wire [                           5:0] sbclr_preg,
    input wire                                  kill,
    input wire [                          15:0] lane_go,
    input wire [                          95:0] lane_addr
);

  // KILLED WRITES
  // A killed group-op can still write a register that has been allocated again, so a write
  // within LATE_WINDOW cycles of a kill is counted apart, as the write count checker does.
  localparam LATE_WINDOW = 16;

  // SHOWN READY
  // Cycle of the first descriptor that showed a register ready since its allocation. No lane
  // may write the register after that cycle, in lane-0 time, until it is allocated again.
  int shown[64];
  int cycle = 0;
  int kill_cycle = -LATE_WINDOW - 1;
  int operands = 0;
  int writes = 0;
  int late = 0;
  int after_kill = 0;

  always @(posedge clk) begin
    if (rst) begin
      foreach (shown[p]) shown[p] = -1;
    end else begin
      for (int l = 0; l < 4; l++) begin
        for (int b = 0; b < 4; b++) begin
          if (lane_go[4*l+b]) begin
            automatic int p = lane_addr[24*l+6*b+:6];
            writes++;
            if (shown[p] >= 0 && cycle - l > shown[p]) begin
              if (cycle - kill_cycle <= LATE_WINDOW) begin
                after_kill++;
              end else begin
                late++;
                $error("lane %0d writes preg %0d group %0d at %0d, shown ready at %0d", l, p,
                       (b - p) & 3, cycle - l, shown[p]);
              end
            end
          end
        end
      end

      if (sbclr_valid) shown[sbclr_preg] = -1;

      for (int c = 0; c < `BV_LANE_CLASSES; c++) begin
        automatic logic [`BV_AHD_W-1:0] d = ahead[c*`BV_AHD_W+:`BV_AHD_W];
        if (ahead_valid[c]) begin
          if (d[`BV_AHD_R1] && shown[d[`BV_AHD_P1]] < 0) shown[d[`BV_AHD_P1]] = cycle;
          if (d[`BV_AHD_R2] && shown[d[`BV_AHD_P2]] < 0) shown[d[`BV_AHD_P2]] = cycle;
          if (d[`BV_AHD_ROLD] && shown[d[`BV_AHD_POLD]] < 0) shown[d[`BV_AHD_POLD]] = cycle;
          operands += d[`BV_AHD_R1] + d[`BV_AHD_R2] + d[`BV_AHD_ROLD];
        end
      end

      if (kill) kill_cycle = cycle;
      cycle++;
    end
  end

  final begin
    $display(
        "ahead write check: %0d operands shown ready, %0d lane writes, %0d after the descriptor, %0d of them within %0d cycles of a kill",
        operands, writes, late + after_kill, after_kill, LATE_WINDOW);
  end

endmodule

bind bv_vpu bv_sched_ahead_write_chk u_bv_sched_ahead_write_chk (
    .clk        (clk),
    .rst        (rst),
    .ahead_valid(u_sched.m_ahead_valid),
    .ahead      (u_sched.m_ahead),
    .sbclr_valid(u_sched.s_sbclr_valid),
    .sbclr_preg (u_sched.s_sbclr_preg),
    .kill       (u_sched.s_kill),
    .lane_go    ({
      g_lane[3].u_lane.wr_go, g_lane[2].u_lane.wr_go, g_lane[1].u_lane.wr_go, g_lane[0].u_lane.wr_go
    }),
    .lane_addr  ({
      g_lane[3].u_lane.wr_addr,
      g_lane[2].u_lane.wr_addr,
      g_lane[1].u_lane.wr_addr,
      g_lane[0].u_lane.wr_addr
    })
);
