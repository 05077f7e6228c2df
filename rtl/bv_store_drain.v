// Store write queue and the table of stores whose writes await their B responses.
`include "bv_defs.vh"

module bv_store_drain #(
    parameter PA_W = 48,
    parameter FIFO_DEPTH = 8,
    parameter COUNT_W = 11
) (
    input wire clk,
    input wire rst,
    input wire s_push_valid,
    output wire s_push_ready,
    input wire [4:0] s_push_rob,
    input wire [PA_W-6:0] s_push_beat,
    input wire [255:0] s_push_data,
    input wire [31:0] s_push_strb,
    output wire [3:0] m_queue_count,
    output wire m_wr_valid,
    input wire m_wr_ready,
    output wire [PA_W-1:0] m_wr_addr,
    output wire [255:0] m_wr_data,
    output wire [31:0] m_wr_strb,
    output wire [4:0] m_wr_tag,
    input wire s_wr_done_valid,
    input wire [4:0] s_wr_done_tag,
    output wire [PA_W-7:0] m_stchk_line,
    output wire [4:0] m_stchk_rob,
    input wire s_stchk_block,
    input wire s_front_take,
    input wire s_front_busy,
    input wire [4:0] s_front_rob,
    input wire s_leave_valid,
    output wire m_leave_ready,
    input wire s_leave_elem,
    input wire s_leave_empty,
    input wire s_leave_split,
    input wire [PA_W-13:0] s_leave_ppn_a,
    input wire [PA_W-13:0] s_leave_ppn_b,
    input wire [5:0] s_leave_a_low,
    input wire [5:0] s_leave_a_high,
    input wire [5:0] s_leave_b_high,
    input wire [PA_W-7:0] s_leave_low,
    input wire [PA_W-7:0] s_leave_high,
    input wire s_reads_done,
    input wire [4:0] s_rob_head,
    input wire [PA_W-7:0] s_ldchk_line,
    input wire [4:0] s_ldchk_rob,
    output reg m_ldchk_block,
    output wire m_rdone_valid,
    output wire [4:0] m_rdone_rob,
    output wire m_done_valid,
    output wire [4:0] m_done_rob,
    output wire [4:0] m_head_rob,
    output wire m_busy
);

  localparam PPN_W = PA_W - 12;
  localparam DRAINS = 4;
  localparam BEAT_W = PA_W - 5;
  localparam LINE_W = PA_W - 6;
  localparam FIFO_W = 5 + BEAT_W + 256 + 32;

  integer i;

  // WRITE QUEUE
  wire [FIFO_W-1:0] fifo_out;
  wire fifo_valid;
  wire write_fire = m_wr_valid & m_wr_ready;

  bv_fifo #(
      .WIDTH  (FIFO_W),
      .DEPTH  (FIFO_DEPTH),
      .DEPTH_W(3)
  ) u_writes (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_push_valid),
      .s_ready(s_push_ready),
      .s_data ({s_push_rob, s_push_beat, s_push_data, s_push_strb}),
      .m_valid(fifo_valid),
      .m_ready(write_fire),
      .m_data (fifo_out),
      .m_count(m_queue_count)
  );

  // Beats carry their store's ROB index, because the front takes the next store while the
  // last beats of the previous one still wait here.
  wire [4:0] head_rob = fifo_out[FIFO_W-1-:5];
  wire [BEAT_W-1:0] head_beat = fifo_out[FIFO_W-6-:BEAT_W];
  assign m_head_rob = head_rob;
  assign m_stchk_line = head_beat[BEAT_W-1:1];
  assign m_stchk_rob = head_rob;
  assign m_wr_valid = fifo_valid & ~s_stchk_block;
  assign m_wr_addr = {head_beat, 5'd0};
  assign m_wr_data = fifo_out[32+:256];
  assign m_wr_strb = fifo_out[31:0];
  assign m_wr_tag = head_rob;

  // WRITE COUNTS
  reg [COUNT_W-1:0] sent_reg;
  reg [COUNT_W-1:0] acked_reg;
  wire front_ack = s_wr_done_valid & (s_wr_done_tag == s_front_rob) & s_front_busy;
  wire push = s_push_valid & s_push_ready;

  always @(posedge clk) begin
    if (rst) begin
      sent_reg  <= {COUNT_W{1'b0}};
      acked_reg <= {COUNT_W{1'b0}};
    end else if (s_front_take) begin
      sent_reg  <= {COUNT_W{1'b0}};
      acked_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        sent_reg <= sent_reg + 1'b1;
      end
      if (front_ack) begin
        acked_reg <= acked_reg + 1'b1;
      end
    end
  end

  // DRAIN TABLE
  reg [DRAINS-1:0] drain_valid_reg;
  reg [4:0] drain_rob_reg[0:DRAINS-1];
  reg [COUNT_W-1:0] drain_sent_reg[0:DRAINS-1];
  reg [COUNT_W-1:0] drain_acked_reg[0:DRAINS-1];
  reg [DRAINS-1:0] drain_elem_reg;
  reg [LINE_W-1:0] drain_low_reg[0:DRAINS-1];
  reg [LINE_W-1:0] drain_high_reg[0:DRAINS-1];
  reg [DRAINS-1:0] drain_empty_reg;
  reg [DRAINS-1:0] drain_split_reg;
  reg [PPN_W-1:0] drain_ppn_a_reg[0:DRAINS-1];
  reg [PPN_W-1:0] drain_ppn_b_reg[0:DRAINS-1];
  reg [5:0] drain_a_low_reg[0:DRAINS-1];
  reg [5:0] drain_a_high_reg[0:DRAINS-1];
  reg [5:0] drain_b_high_reg[0:DRAINS-1];

  reg [1:0] drain_free;
  reg drain_free_any;
  reg [1:0] drain_finish;
  reg drain_finish_any;

  always @(*) begin
    drain_free = 2'd0;
    drain_free_any = 1'b0;
    drain_finish = 2'd0;
    drain_finish_any = 1'b0;
    for (i = DRAINS - 1; i >= 0; i = i - 1) begin
      if (!drain_valid_reg[i]) begin
        drain_free = i[1:0];
        drain_free_any = 1'b1;
      end
      if (drain_valid_reg[i] && drain_sent_reg[i] == drain_acked_reg[i]) begin
        drain_finish = i[1:0];
        drain_finish_any = 1'b1;
      end
    end
  end

  assign m_leave_ready = drain_free_any;
  wire leave = s_leave_valid & drain_free_any;

  // LOAD CHECK
  wire [4:0] load_age = s_ldchk_rob - s_rob_head;
  wire [PA_W-13:0] check_ppn = s_ldchk_line[PA_W-7:6];
  wire [5:0] check_index = s_ldchk_line[5:0];

  always @(*) begin
    m_ldchk_block = 1'b0;
    for (i = 0; i < DRAINS; i = i + 1) begin
      if (drain_valid_reg[i] && !drain_empty_reg[i] &&
          ((drain_rob_reg[i] - s_rob_head) < load_age) &&
          (drain_elem_reg[i] ?
           ((s_ldchk_line >= drain_low_reg[i]) && (s_ldchk_line <= drain_high_reg[i])) :
           (((check_ppn == drain_ppn_a_reg[i]) && (check_index >= drain_a_low_reg[i]) &&
             (check_index <= drain_a_high_reg[i])) ||
            (drain_split_reg[i] && (check_ppn == drain_ppn_b_reg[i]) &&
             (check_index <= drain_b_high_reg[i]))))) begin
        m_ldchk_block = 1'b1;
      end
    end
  end

  // DRAIN CONTROL
  wire [1:0] done_slot = drain_finish;
  reg done_valid_reg;
  reg [4:0] done_rob_reg;
  reg rdone_valid_reg;
  reg [4:0] rdone_rob_reg;

  always @(posedge clk) begin
    if (rst) begin
      drain_valid_reg <= {DRAINS{1'b0}};
      done_valid_reg  <= 1'b0;
      rdone_valid_reg <= 1'b0;
    end else begin
      done_valid_reg  <= drain_finish_any;
      rdone_valid_reg <= s_reads_done;
      for (i = 0; i < DRAINS; i = i + 1) begin
        if (drain_valid_reg[i] && s_wr_done_valid && s_wr_done_tag == drain_rob_reg[i]) begin
          drain_acked_reg[i] <= drain_acked_reg[i] + 1'b1;
        end
      end
      if (drain_finish_any) begin
        drain_valid_reg[done_slot] <= 1'b0;
      end
      if (leave) begin
        drain_valid_reg[drain_free] <= 1'b1;
        drain_acked_reg[drain_free] <= acked_reg + {{(COUNT_W - 1) {1'b0}}, front_ack};
      end
    end
  end

  always @(posedge clk) begin
    if (drain_finish_any) begin
      done_rob_reg <= drain_rob_reg[done_slot];
    end
    if (s_reads_done) begin
      rdone_rob_reg <= s_front_rob;
    end
    if (leave) begin
      drain_rob_reg[drain_free] <= s_front_rob;
      drain_sent_reg[drain_free] <= sent_reg;
      drain_empty_reg[drain_free] <= s_leave_empty;
      drain_split_reg[drain_free] <= s_leave_split;
      drain_ppn_a_reg[drain_free] <= s_leave_ppn_a;
      drain_ppn_b_reg[drain_free] <= s_leave_ppn_b;
      drain_a_low_reg[drain_free] <= s_leave_a_low;
      drain_a_high_reg[drain_free] <= s_leave_a_high;
      drain_b_high_reg[drain_free] <= s_leave_b_high;
      drain_elem_reg[drain_free] <= s_leave_elem;
      drain_low_reg[drain_free] <= s_leave_low;
      drain_high_reg[drain_free] <= s_leave_high;
    end
  end

  assign m_rdone_valid = rdone_valid_reg;
  assign m_rdone_rob = rdone_rob_reg;
  assign m_done_valid = done_valid_reg;
  assign m_done_rob = done_rob_reg;
  assign m_busy = (|drain_valid_reg) | done_valid_reg | rdone_valid_reg;

endmodule
