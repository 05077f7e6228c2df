// Bound checks on the sequencer's slot reservations, central ports and idle output.
module bv_lane_seq_chk #(
    parameter H = `BV_SEQ_HORIZON
) (
    input logic           clk,
    input logic           rst,
    input logic [H*4-1:0] rd_busy,
    input logic [H*4-1:0] wr_busy,
    input logic [H*4-1:0] add_rd_en,
    input logic [H*4-1:0] add_wr_en,
    input logic [   23:0] rd_addr_now,
    input logic [   23:0] wr_addr_now,
    input logic [   71:0] wr_addr_near,
    input logic [    3:0] collect_next,
    input logic [    3:0] fill_now,
    input logic [    2:0] accept,
    input logic [   14:0] start,
    input logic [    2:0] divide,
    input logic [    1:0] divider_busy,
    input logic [    8:0] ahead_grant,
    input logic [   17:0] ahead_bank,
    input logic [3*H*4-1:0] take_rd_en,
    input logic [3*H*4-1:0] take_wr_en,
    input logic [    1:0] divider_grant,
    input logic [    3:0] divider_bank,
    input logic [    3:0] central_next,
    input logic [    3:0] central_second,
    input logic [    3:0] central_write,
    input logic [    2:0] rd_valid,
    input logic [    2:0] rd_ready,
    input logic [    2:0] rd_resp_valid,
    input logic [    1:0] wr_ready,
    input logic [    2:0] gop_ready,
    input logic [    3:0] wake_valid,
    input logic [    2:0] rdone_valid,
    input logic [    2:0] done_valid,
    input logic           idle
);

  localparam RD_LATENCY = 6;
  localparam CW_LAT = 3;

  // Slots taken this cycle by each kind of source, kept apart by construction.
  logic [3:0] ahead_next;
  always_comb begin
    ahead_next = '0;
    for (int a = 0; a < 9; a++) if (ahead_grant[a]) ahead_next[ahead_bank[a*2+:2]] = 1'b1;
  end
  wire [3:0] placed_next = take_rd_en[4+:4] | take_rd_en[H*4+4+:4] | take_rd_en[2*H*4+4+:4];
  wire [3:0] placed_second = take_rd_en[8+:4] | take_rd_en[H*4+8+:4] | take_rd_en[2*H*4+8+:4];
  wire [3:0] divider_write = (divider_grant[0] ? (4'd1 << divider_bank[1:0]) : 4'd0) |
                             (divider_grant[1] ? (4'd1 << divider_bank[3:2]) : 4'd0);
  wire [3:0] placed_write = take_wr_en[CW_LAT*4+:4] | take_wr_en[H*4+CW_LAT*4+:4] |
                            take_wr_en[2*H*4+CW_LAT*4+:4];

  // SLOT RESERVATIONS
  a_rd_slot_free :
  assert property (@(posedge clk) disable iff (rst) (add_rd_en & rd_busy) == '0);
  a_wr_slot_free :
  assert property (@(posedge clk) disable iff (rst) (add_wr_en & wr_busy) == '0);

  // The source and old-word fields of a write are merged a cycle after its slot is taken.
  a_wr_slot_ahead :
  assert property (@(posedge clk) disable iff (rst) add_wr_en[11:0] == '0);

  // Reads taken in one cycle for the next cycle, and writes taken three cycles ahead, come from
  // sources that never meet in one bank.
  a_next_reads_apart :
  assert property (@(posedge clk) disable iff (rst)
      (ahead_next & central_next) == '0 && (ahead_next & placed_next) == '0 &&
      (central_next & placed_next) == '0 && (collect_next & (ahead_next | central_next | placed_next)) == '0);
  // An old-word read of a permute write, two cycles ahead, never meets a group-op placed in the
  // same cycle.
  a_second_reads_apart :
  assert property (@(posedge clk) disable iff (rst) (central_second & placed_second) == '0);
  a_writes_apart :
  assert property (@(posedge clk) disable iff (rst)
      (central_write & divider_write) == '0 && (central_write & placed_write) == '0 &&
      (divider_write & placed_write) == '0);

  // A bank read in the cycle of a write to the same word returns the old word.
  for (genvar b = 0; b < 4; b++) begin : g_bank
    a_no_stale_read :
    assert property (@(posedge clk) disable iff (rst)
        !(rd_busy[b] && wr_busy[b] && rd_addr_now[b*6+:6] == wr_addr_now[b*6+:6]));
  end

  // A read ahead into a collector buffer comes after every reserved write of its word, which is
  // what the descriptor's ready bits promise.
  for (genvar b = 0; b < 4; b++) begin : g_fill
    for (genvar o = 0; o < 3; o++) begin : g_offset
      a_fill_after_write :
      assert property (@(posedge clk) disable iff (rst)
          !(rd_busy[b] && fill_now[b] && wr_busy[o*4+b] &&
            rd_addr_now[b*6+:6] == wr_addr_near[(o*4+b)*6+:6]));
    end
  end

  // The start slots hold eight group-ops, so no start may lie more than nine cycles ahead.
  for (genvar c = 0; c < 3; c++) begin : g_class
    a_start_ahead :
    assert property (@(posedge clk) disable iff (rst) accept[c] |-> start[c*5+:5] <= 9);
  end

  // A divider takes a new run only once the held result of the last run is written.
  a_int_divider_free :
  assert property (@(posedge clk) disable iff (rst) accept[1] && divide[1] |-> !divider_busy[0]);
  a_fp_divider_free :
  assert property (@(posedge clk) disable iff (rst) accept[2] && divide[2] |-> !divider_busy[1]);

  // CENTRAL READS
  // The permute port answers one cycle earlier than the others.
  for (genvar p = 0; p < 3; p++) begin : g_port
    localparam int LATENCY = (p == 2) ? RD_LATENCY - 1 : RD_LATENCY;
    a_rd_answer :
    assert property (@(posedge clk) disable iff (rst)
        rd_valid[p] && rd_ready[p] |-> ##LATENCY rd_resp_valid[p]);
    a_rd_asked :
    assert property (@(posedge clk) disable iff (rst) rd_resp_valid[p] |-> $past(
        rd_valid[p] && rd_ready[p], LATENCY
    ));
  end

  // RESET AND IDLE
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> gop_ready == '0 && rd_ready == '0 && wr_ready == '0);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst)
      idle |-> wake_valid == '0 && rdone_valid == '0 && done_valid == '0);

endmodule

bind bv_lane_seq bv_lane_seq_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .rd_busy      (rd_busy),
    .wr_busy      (wr_busy),
    .add_rd_en    (add_rd_en),
    .add_wr_en    (add_wr_en),
    .rd_addr_now  (rd_addr_now),
    .wr_addr_now  (wr_addr[23:0]),
    .wr_addr_near (wr_addr),
    .collect_next (collect_rd_en),
    .fill_now     (fill_now),
    .accept       (accept),
    .start        (start),
    .divide       (pattern_divide),
    .divider_busy (divider_busy),
    .ahead_grant  (ahead_grant),
    .ahead_bank   (ahead_bank),
    .take_rd_en   (take_rd_en),
    .take_wr_en   (take_wr_en),
    .divider_grant(divider_grant),
    .divider_bank (divider_request_bank),
    .central_next (central_next_banks),
    .central_second(central_second_banks),
    .central_write(central_write_banks),
    .rd_valid     ({s_pm_rd_valid, s_st_rd_valid, s_ld_rd_valid}),
    .rd_ready     ({s_pm_rd_ready, s_st_rd_ready, s_ld_rd_ready}),
    .rd_resp_valid({m_pm_rd_valid, m_st_rd_valid, m_ld_rd_valid}),
    .wr_ready     ({s_pm_wr_ready, s_ld_wr_ready}),
    .gop_ready    (s_gop_ready),
    .wake_valid   (m_wake_valid),
    .rdone_valid  (m_rdone_valid),
    .done_valid   (m_done_valid),
    .idle         (m_idle)
);
