// Issue queues, group scoreboard and oldest-ready selection of the vector unit.
`include "bv_defs.vh"

module bv_sched (
    input wire clk,
    input wire rst,
    input wire s_uop_valid,
    output wire s_uop_ready,
    input wire [`BV_UOP_W-1:0] s_uop,
    input wire s_sbclr_valid,
    input wire [5:0] s_sbclr_preg,
    input wire [3:0] s_wake_valid,
    input wire [23:0] s_wake_preg,
    input wire [7:0] s_wake_group,
    input wire s_kill,
    input wire [31:0] s_kill_mask,
    // The queues keep their own age order, so the head is not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [4:0] s_rob_head,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`BV_LANE_CLASSES-1:0] m_gop_valid,
    input wire [`BV_LANE_CLASSES-1:0] m_gop_ready,
    output wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] m_gop,
    output wire [`BV_LANE_CLASSES-1:0] m_ahead_valid,
    output wire [`BV_LANE_CLASSES*`BV_AHD_W-1:0] m_ahead,
    output wire m_ld_valid,
    input wire m_ld_ready,
    output wire [`BV_UOP_W-1:0] m_ld_uop,
    output wire m_st_valid,
    input wire m_st_ready,
    output wire [`BV_UOP_W-1:0] m_st_uop,
    output wire m_pm_valid,
    input wire m_pm_ready,
    output wire [`BV_UOP_W-1:0] m_pm_uop,
    output wire m_stq_valid,
    output wire [4:0] m_stq_rob,
    output wire m_idle
);

  // KILL
  // The queues take the kill a cycle after the broadcast, from this copy, and mark their entries
  // with it. A micro-op written in that cycle is checked as it is written.
  reg kill_reg;
  reg [31:0] kill_mask_reg;
  always @(posedge clk) begin
    if (rst) begin
      kill_reg <= 1'b0;
    end else begin
      kill_reg <= s_kill;
    end
    kill_mask_reg <= s_kill_mask;
  end

  // SCOREBOARD
  // Bit 4p+g is group g of physical register p. A clear and a wake of the same register in one
  // cycle cannot both be live, because a register is freed only after its last wake; the clear wins.
  reg [255:0] board_reg;
  reg [255:0] board_next;
  integer w;
  always @(*) begin
    board_next = board_reg;
    for (w = 0; w < 4; w = w + 1) begin
      if (s_wake_valid[w]) begin
        board_next[{s_wake_preg[6*w+:6], s_wake_group[2*w+:2]}] = 1'b1;
      end
    end
    if (s_sbclr_valid) begin
      board_next[{s_sbclr_preg, 2'd0}+:4] = 4'b0000;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      board_reg <= {256{1'b1}};
    end else begin
      board_reg <= board_next;
    end
  end

  // FILL OF A NEW ENTRY
  // Each source slot of the incoming micro-op reads its four bits from the next-state board, so
  // a wake in the entry-write cycle is not lost.
  localparam SLOTS = 33;
  wire [`BV_PLIST_W-1:0] in_list1 = s_uop[`BV_UOP_P1];
  wire [`BV_PLIST_W-1:0] in_list2 = s_uop[`BV_UOP_P2];
  wire [`BV_PLIST_W-1:0] in_list_old = s_uop[`BV_UOP_POLD];
  wire [`BV_PLIST_W-1:0] in_list3 = s_uop[`BV_UOP_P3];
  wire [6*SLOTS-1:0] in_regs = {s_uop[`BV_UOP_PM], in_list3, in_list_old, in_list2, in_list1};
  wire [4*SLOTS-1:0] fill;
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_fill
      assign fill[4*s+:4] = board_next[{in_regs[6*s+:6], 2'b00}+:4];
    end
  endgenerate

  // CLASS ROUTING
  wire [2:0] cls = s_uop[`BV_UOP_CLS];
  wire [5:0] in_ready;
  wire [5:0] empty;
  wire [5:0] in_valid;
  genvar q;
  generate
    for (q = 0; q < 6; q = q + 1) begin : g_route
      assign in_valid[q] = s_uop_valid & (cls == q);
    end
  endgenerate

  // Classes 6 and 7 are never produced by dispatch and are accepted and dropped.
  wire [7:0] class_ready = {2'b11, in_ready};
  assign s_uop_ready = class_ready[cls];

  // STEPPING QUEUES
  wire [`BV_UOP_W-1:0] unused_uop[0:2];
  wire [2:0] unused_oldest;
  wire [`BV_ROB_W-1:0] unused_rob[0:2];
  localparam [8:0] LANE_QUEUE = {`BV_CLS_FP, `BV_CLS_MUL, `BV_CLS_INT};
  genvar c;
  generate
    for (c = 0; c < `BV_LANE_CLASSES; c = c + 1) begin : g_lane_queue
      bv_sched_queue #(
          .KIND(0)
      ) u_queue (
          .clk           (clk),
          .rst           (rst),
          .s_valid       (in_valid[LANE_QUEUE[3*c+:3]]),
          .s_ready       (in_ready[LANE_QUEUE[3*c+:3]]),
          .s_uop         (s_uop),
          .s_kill        (kill_reg),
          .s_kill_mask   (kill_mask_reg),
          .s_fill        (fill),
          .s_wake_valid  (s_wake_valid),
          .s_wake_preg   (s_wake_preg),
          .s_wake_group  (s_wake_group),
          .m_valid       (m_gop_valid[c]),
          .m_ready       (m_gop_ready[c]),
          .m_uop         (unused_uop[c]),
          .m_gop         (m_gop[c*`BV_GOP_W+:`BV_GOP_W]),
          .m_oldest_valid(unused_oldest[c]),
          .m_oldest_rob  (unused_rob[c]),
          .m_ahead_valid (m_ahead_valid[c]),
          .m_ahead       (m_ahead[c*`BV_AHD_W+:`BV_AHD_W]),
          .m_empty       (empty[LANE_QUEUE[3*c+:3]])
      );
    end
  endgenerate

  // LOAD QUEUE
  wire [`BV_GOP_W-1:0] unused_gop[0:2];
  wire [2:0] unused_ahead_valid;
  wire [`BV_AHD_W-1:0] unused_ahead[0:2];
  wire unused_ld_oldest;
  wire [`BV_ROB_W-1:0] unused_ld_rob;
  bv_sched_queue #(
      .KIND(1)
  ) u_load_queue (
      .clk           (clk),
      .rst           (rst),
      .s_valid       (in_valid[`BV_CLS_LD]),
      .s_ready       (in_ready[`BV_CLS_LD]),
      .s_uop         (s_uop),
      .s_kill        (kill_reg),
      .s_kill_mask   (kill_mask_reg),
      .s_fill        (fill),
      .s_wake_valid  (s_wake_valid),
      .s_wake_preg   (s_wake_preg),
      .s_wake_group  (s_wake_group),
      .m_valid       (m_ld_valid),
      .m_ready       (m_ld_ready),
      .m_uop         (m_ld_uop),
      .m_gop         (unused_gop[0]),
      .m_oldest_valid(unused_ld_oldest),
      .m_oldest_rob  (unused_ld_rob),
      .m_ahead_valid (unused_ahead_valid[0]),
      .m_ahead       (unused_ahead[0]),
      .m_empty       (empty[`BV_CLS_LD])
  );

  // STORE QUEUE
  bv_sched_queue #(
      .KIND(2)
  ) u_store_queue (
      .clk           (clk),
      .rst           (rst),
      .s_valid       (in_valid[`BV_CLS_ST]),
      .s_ready       (in_ready[`BV_CLS_ST]),
      .s_uop         (s_uop),
      .s_kill        (kill_reg),
      .s_kill_mask   (kill_mask_reg),
      .s_fill        (fill),
      .s_wake_valid  (s_wake_valid),
      .s_wake_preg   (s_wake_preg),
      .s_wake_group  (s_wake_group),
      .m_valid       (m_st_valid),
      .m_ready       (m_st_ready),
      .m_uop         (m_st_uop),
      .m_gop         (unused_gop[1]),
      .m_oldest_valid(m_stq_valid),
      .m_oldest_rob  (m_stq_rob),
      .m_ahead_valid (unused_ahead_valid[1]),
      .m_ahead       (unused_ahead[1]),
      .m_empty       (empty[`BV_CLS_ST])
  );

  // PERMUTE QUEUE
  wire unused_pm_oldest;
  wire [`BV_ROB_W-1:0] unused_pm_rob;
  bv_sched_queue #(
      .KIND(3)
  ) u_perm_queue (
      .clk           (clk),
      .rst           (rst),
      .s_valid       (in_valid[`BV_CLS_PERM]),
      .s_ready       (in_ready[`BV_CLS_PERM]),
      .s_uop         (s_uop),
      .s_kill        (kill_reg),
      .s_kill_mask   (kill_mask_reg),
      .s_fill        (fill),
      .s_wake_valid  (s_wake_valid),
      .s_wake_preg   (s_wake_preg),
      .s_wake_group  (s_wake_group),
      .m_valid       (m_pm_valid),
      .m_ready       (m_pm_ready),
      .m_uop         (m_pm_uop),
      .m_gop         (unused_gop[2]),
      .m_oldest_valid(unused_pm_oldest),
      .m_oldest_rob  (unused_pm_rob),
      .m_ahead_valid (unused_ahead_valid[2]),
      .m_ahead       (unused_ahead[2]),
      .m_empty       (empty[`BV_CLS_PERM])
  );

  assign m_idle = &empty;

endmodule
