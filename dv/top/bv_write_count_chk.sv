// Counts the writes of every byte of every physical register from its allocation to its release.
`include "bv_defs.vh"

module bv_write_count_chk (
    input wire                   clk,
    input wire                   rst,
    input wire                   alloc,
    input wire [ `BV_PREG_W-1:0] alloc_preg,
    input wire                   retire_valid,
    input wire [            7:0] retire_mask,
    input wire [`BV_PLIST_W-1:0] retire_new,
    input wire                   kill,
    input wire [  `BV_PREGS-1:0] free,
    input wire [            3:0] lane0_go,
    input wire [           23:0] lane0_addr,
    input wire [          255:0] lane0_mask,
    input wire [           15:0] lane0_source,
    input wire [            3:0] lane1_go,
    input wire [           23:0] lane1_addr,
    input wire [          255:0] lane1_mask,
    input wire [           15:0] lane1_source,
    input wire [            3:0] lane2_go,
    input wire [           23:0] lane2_addr,
    input wire [          255:0] lane2_mask,
    input wire [           15:0] lane2_source,
    input wire [            3:0] lane3_go,
    input wire [           23:0] lane3_addr,
    input wire [          255:0] lane3_mask,
    input wire [           15:0] lane3_source,
    input wire                   permute_valid,
    input wire                   permute_ready,
    input wire [ `BV_PREG_W-1:0] permute_preg,
    input wire [            1:0] permute_group,
    input wire                   permute_final
);

  localparam PREGS = `BV_PREGS;
  localparam BYTES = 128;  // 4 lanes x 4 banks x 8 bytes

  // A register is tracked from its allocation until its release, or until a kill that finds it
  // unretired. Retirement only marks it committed, because its writes may still be coming. Each
  // byte counts the bank writes that cover it, up to 2.
  bit [1:0] count[PREGS][BYTES];
  bit permute_only[PREGS][BYTES];  // every write so far came from the permute port
  bit group_final[PREGS][4];  // the permute port has sent the write marked final
  bit tracked[PREGS];
  bit retired[PREGS];
  bit written_twice[PREGS];
  bit [PREGS-1:0] free_last;
  int missing = 0;
  int doubled = 0;
  int late = 0;
  int after_final = 0;
  int permute_rewrites = 0;
  int released = 0;

  // KILLED WRITES
  // Recovery holds a freed register back long enough that no write of its killed owner lands
  // after its next allocation. A second write whose first write came within LATE_WINDOW cycles
  // of the kill before the allocation still fails, and its message gives the distance so that
  // such a write is told from other double writes. The window covers the FMA latency, the two
  // holding cycles of a lane result and the lane stagger.
  localparam LATE_WINDOW = 16;
  int cycle = 0;
  int kill_cycle = -LATE_WINDOW - 1;
  int alloc_cycle[PREGS];
  int first_write[PREGS][BYTES];
  bit [3:0] first_source[PREGS][BYTES];

  wire [15:0] go = {lane3_go, lane2_go, lane1_go, lane0_go};
  wire [95:0] addr = {lane3_addr, lane2_addr, lane1_addr, lane0_addr};
  wire [1023:0] mask = {lane3_mask, lane2_mask, lane1_mask, lane0_mask};
  wire [63:0] source = {lane3_source, lane2_source, lane1_source, lane0_source};

  function automatic string where(int slot);
    return $sformatf("lane %0d bank %0d byte %0d", slot / 32, (slot / 8) % 4, slot % 8);
  endfunction

  // Sampled at the falling edge, where the write port of the coming edge has settled.
  always @(negedge clk) begin
    if (rst) begin
      foreach (tracked[p]) tracked[p] = 1'b0;
      free_last = free;
    end else begin
      // BANK WRITES
      for (int port = 0; port < 16; port++) begin
        if (go[port]) begin
          automatic int preg = addr[port*6+:6];
          automatic bit [3:0] writer = source[port*4+:4];
          for (int k = 0; k < 8; k++) begin
            if (mask[port*64+k*8]) begin
              automatic int slot = port * 8 + k;
              if (tracked[preg] && count[preg][slot] != 2'd0 && !written_twice[preg]) begin
                // The permute port may write a group again until its write marked final, which
                // the port check below holds to. A byte that another source wrote is not its own.
                if (writer == `BV_WSRC_PM && permute_only[preg][slot]) begin
                  permute_rewrites++;
                end else begin
                  written_twice[preg] = 1'b1;
                  doubled++;
                  if (alloc_cycle[preg] >= kill_cycle &&
                      first_write[preg][slot] - kill_cycle <= LATE_WINDOW)
                    late++;
                  $error(
                      "physical register %0d written twice at %s before its release: source %0d in cycle %0d, then source %0d in cycle %0d (allocated in cycle %0d, last kill in cycle %0d)",
                      preg, where(slot), first_source[preg][slot], first_write[preg][slot], writer,
                      cycle, alloc_cycle[preg], kill_cycle);
                end
              end
              if (count[preg][slot] == 2'd0) begin
                first_write[preg][slot]  = cycle;
                first_source[preg][slot] = writer;
                permute_only[preg][slot] = writer == `BV_WSRC_PM;
              end else if (writer != `BV_WSRC_PM) begin
                permute_only[preg][slot] = 1'b0;
              end
              if (count[preg][slot] != 2'd2) count[preg][slot]++;
            end
          end
        end
      end

      // PERMUTE PORT
      if (permute_valid && permute_ready && tracked[permute_preg]) begin
        if (group_final[permute_preg][permute_group]) begin
          after_final++;
          $error("physical register %0d group %0d written by the permute port after its final write",
                 permute_preg, permute_group);
        end
        if (permute_final) group_final[permute_preg][permute_group] = 1'b1;
      end

      // RELEASE
      for (int preg = 0; preg < PREGS; preg++) begin
        if (free[preg] && !free_last[preg] && tracked[preg]) begin
          automatic int unwritten = -1;
          for (int slot = 0; slot < BYTES; slot++) begin
            if (count[preg][slot] == 2'd0 && unwritten < 0) unwritten = slot;
          end
          released++;
          if (unwritten >= 0) begin
            missing++;
            $error("physical register %0d released with %s never written", preg, where(unwritten));
          end
          tracked[preg] = 1'b0;
        end
      end
      free_last = free;

      // RETIREMENT
      if (retire_valid) begin
        for (int j = 0; j < 8; j++) begin
          if (retire_mask[j]) retired[retire_new[j*`BV_PREG_W+:`BV_PREG_W]] = 1'b1;
        end
      end

      // ALLOCATION AND KILL
      // A kill drops every unretired register, one allocated in the same cycle included.
      if (alloc) begin
        alloc_cycle[alloc_preg] = cycle;
        tracked[alloc_preg] = 1'b1;
        retired[alloc_preg] = 1'b0;
        written_twice[alloc_preg] = 1'b0;
        for (int slot = 0; slot < BYTES; slot++) count[alloc_preg][slot] = 2'd0;
        for (int group = 0; group < 4; group++) group_final[alloc_preg][group] = 1'b0;
      end
      if (kill) begin
        foreach (tracked[p]) if (!retired[p]) tracked[p] = 1'b0;
        kill_cycle = cycle;
      end
    end
    cycle++;
  end

  final begin
    $display(
        "write count: %0d cycles, %0d registers released and checked, %0d with an unwritten byte, %0d written twice (%0d within %0d cycles of a kill), %0d group writes after the final one, %0d bytes written again by the permute port",
        cycle, released, missing, doubled, late, LATE_WINDOW, after_final, permute_rewrites);
  end

endmodule

bind bv_vpu bv_write_count_chk u_bv_write_count_chk (
    .clk         (clk),
    .rst         (rst),
    .alloc       (u_dispatch.u_rename.alloc),
    .alloc_preg  (u_dispatch.u_rename.cand_reg),
    .retire_valid(u_dispatch.u_rename.s_retire_valid),
    .retire_mask (u_dispatch.u_rename.s_retire_mask),
    .retire_new  (u_dispatch.u_rename.s_retire_new),
    .kill        (u_dispatch.u_rename.s_kill),
    .free        (u_dispatch.u_rename.free_reg),
    .lane0_go    (g_lane[0].u_lane.wr_go),
    .lane0_addr  (g_lane[0].u_lane.wr_addr),
    .lane0_mask  (g_lane[0].u_lane.wr_mask),
    .lane0_source(g_lane[0].u_lane.wr_src),
    .lane1_go    (g_lane[1].u_lane.wr_go),
    .lane1_addr  (g_lane[1].u_lane.wr_addr),
    .lane1_mask  (g_lane[1].u_lane.wr_mask),
    .lane1_source(g_lane[1].u_lane.wr_src),
    .lane2_go    (g_lane[2].u_lane.wr_go),
    .lane2_addr  (g_lane[2].u_lane.wr_addr),
    .lane2_mask  (g_lane[2].u_lane.wr_mask),
    .lane2_source(g_lane[2].u_lane.wr_src),
    .lane3_go    (g_lane[3].u_lane.wr_go),
    .lane3_addr  (g_lane[3].u_lane.wr_addr),
    .lane3_mask  (g_lane[3].u_lane.wr_mask),
    .lane3_source(g_lane[3].u_lane.wr_src),
    .permute_valid(pm_rf_wr_valid),
    .permute_ready(pm_rf_wr_ready),
    .permute_preg (pm_rf_wr_preg),
    .permute_group(pm_rf_wr_group),
    .permute_final(pm_rf_wr_final)
);
