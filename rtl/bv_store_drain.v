// Store write queue and the table of stores whose writes await their B responses.
`include "bv_defs.vh"

module bv_store_drain #(
    parameter PA_W = 48,
    parameter FIFO_DEPTH = 16,
    parameter COUNT_W = 11
) (
    input wire clk,
    input wire rst,
    input wire s_push_valid,
    input wire [4:0] s_push_rob,
    input wire [1:0] s_push_slot,
    input wire [PA_W-6:0] s_push_beat,
    input wire [255:0] s_push_data,
    input wire [31:0] s_push_strb,
    input wire s_push_pair,
    input wire s_push_ordered,
    input wire s_push_open,
    output wire m_push_ready,
    output wire [4:0] m_queue_count,
    output wire m_wr_valid,
    input wire m_wr_ready,
    output wire [PA_W-1:0] m_wr_addr,
    output wire [255:0] m_wr_data,
    output wire [31:0] m_wr_strb,
    output wire [4:0] m_wr_tag,
    output wire m_wr_two,
    output wire m_wr_ordered,
    input wire s_wr_done_valid,
    input wire [4:0] s_wr_done_tag,
    input wire s_wr_done_two,
    output wire [PA_W-7:0] m_stchk_line,
    output wire [4:0] m_stchk_rob,
    input wire s_stchk_block,
    input wire s_leave_valid,
    output wire m_leave_ready,
    output wire [1:0] m_leave_slot,
    input wire [4:0] s_leave_rob,
    input wire s_leave_sealed,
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
    input wire s_seal,
    input wire [1:0] s_seal_slot,
    input wire s_reads_done,
    input wire [4:0] s_reads_done_rob,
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
  localparam QUEUE_W = 4;  // pointer width, for the depth of 16

  integer i;

  // WRITE QUEUE
  // The queue is read at its head and at the entry behind it, so that a beat
  // can leave together with the other half of its line.
  reg [4:0] queue_rob_reg[0:FIFO_DEPTH-1];
  reg [BEAT_W-1:0] queue_beat_reg[0:FIFO_DEPTH-1];
  reg [255:0] queue_data_reg[0:FIFO_DEPTH-1];
  reg [31:0] queue_strb_reg[0:FIFO_DEPTH-1];
  reg [FIFO_DEPTH-1:0] queue_pair_reg;
  reg [FIFO_DEPTH-1:0] queue_ordered_reg;
  reg [QUEUE_W-1:0] queue_head_reg;
  reg [QUEUE_W-1:0] queue_tail_reg;
  reg [QUEUE_W:0] queue_count_reg;
  reg second_reg;  // the head is the second half of a line already begun

  wire [QUEUE_W-1:0] queue_next = queue_head_reg + 1'b1;
  wire [4:0] head_rob = queue_rob_reg[queue_head_reg];
  wire [BEAT_W-1:0] head_beat = queue_beat_reg[queue_head_reg];
  wire head_pair = queue_pair_reg[queue_head_reg];
  wire [4:0] next_rob = queue_rob_reg[queue_next];
  wire [BEAT_W-1:0] next_beat = queue_beat_reg[queue_next];
  wire queue_valid = (queue_count_reg != 0);
  wire next_valid = (queue_count_reg > 1);

  // A beat marked as a pair waits while its store may still send the other half of the
  // line, and leaves alone if the next beat turns out to be another.
  wire next_partner = next_valid & (next_rob == head_rob) &
      (next_beat[BEAT_W-1:1] == head_beat[BEAT_W-1:1]) & next_beat[0];
  wire head_two = ~second_reg & head_pair & ~head_beat[0] & next_partner;
  wire head_wait = ~second_reg & head_pair & ~head_beat[0] & ~next_valid & s_push_open;

  wire write_fire = m_wr_valid & m_wr_ready;
  wire push = s_push_valid & m_push_ready;

  always @(posedge clk) begin
    if (push) begin
      queue_rob_reg[queue_tail_reg] <= s_push_rob;
      queue_beat_reg[queue_tail_reg] <= s_push_beat;
      queue_data_reg[queue_tail_reg] <= s_push_data;
      queue_strb_reg[queue_tail_reg] <= s_push_strb;
      queue_pair_reg[queue_tail_reg] <= s_push_pair;
      queue_ordered_reg[queue_tail_reg] <= s_push_ordered;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      queue_head_reg <= {QUEUE_W{1'b0}};
      queue_tail_reg <= {QUEUE_W{1'b0}};
      queue_count_reg <= {(QUEUE_W + 1) {1'b0}};
      second_reg <= 1'b0;
    end else begin
      if (push) begin
        queue_tail_reg <= queue_tail_reg + 1'b1;
      end
      if (write_fire) begin
        queue_head_reg <= queue_next;
        second_reg <= head_two;
      end
      queue_count_reg <= queue_count_reg + {{QUEUE_W{1'b0}}, push} -
          {{QUEUE_W{1'b0}}, write_fire};
    end
  end

  assign m_push_ready = (queue_count_reg != FIFO_DEPTH[QUEUE_W:0]);
  assign m_queue_count = queue_count_reg;
  assign m_head_rob = head_rob;
  assign m_stchk_line = head_beat[BEAT_W-1:1];
  assign m_stchk_rob = head_rob;
  assign m_wr_valid = queue_valid & ~head_wait & ~s_stchk_block;
  assign m_wr_addr = {head_beat, 5'd0};
  assign m_wr_data = queue_data_reg[queue_head_reg];
  assign m_wr_strb = queue_strb_reg[queue_head_reg];
  assign m_wr_tag = head_rob;
  assign m_wr_two = head_two;
  assign m_wr_ordered = queue_ordered_reg[queue_head_reg];

  // DRAIN TABLE
  // An entry opens when its store starts its data reads and is sealed once every beat
  // of it is in the queue. Each beat counts into the entry of its store.
  reg [DRAINS-1:0] drain_valid_reg;
  reg [DRAINS-1:0] drain_open_reg;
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
      if (drain_valid_reg[i] && !drain_open_reg[i] &&
          drain_sent_reg[i] == drain_acked_reg[i]) begin
        drain_finish = i[1:0];
        drain_finish_any = 1'b1;
      end
    end
  end

  assign m_leave_ready = drain_free_any;
  assign m_leave_slot = drain_free;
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
  wire [COUNT_W-1:0] ack_step = {{(COUNT_W - 2) {1'b0}}, s_wr_done_two, ~s_wr_done_two};
  reg done_valid_reg;
  reg [4:0] done_rob_reg;
  reg rdone_valid_reg;
  reg [4:0] rdone_rob_reg;

  always @(posedge clk) begin
    if (rst) begin
      drain_valid_reg <= {DRAINS{1'b0}};
      drain_open_reg  <= {DRAINS{1'b0}};
      done_valid_reg  <= 1'b0;
      rdone_valid_reg <= 1'b0;
    end else begin
      done_valid_reg  <= drain_finish_any;
      rdone_valid_reg <= s_reads_done;
      for (i = 0; i < DRAINS; i = i + 1) begin
        if (drain_valid_reg[i] && s_wr_done_valid && s_wr_done_tag == drain_rob_reg[i]) begin
          drain_acked_reg[i] <= drain_acked_reg[i] + ack_step;
        end
      end
      if (push) begin
        drain_sent_reg[s_push_slot] <= drain_sent_reg[s_push_slot] + 1'b1;
      end
      if (s_seal) begin
        drain_open_reg[s_seal_slot] <= 1'b0;
      end
      if (drain_finish_any) begin
        drain_valid_reg[done_slot] <= 1'b0;
      end
      if (leave) begin
        drain_valid_reg[drain_free] <= 1'b1;
        drain_open_reg[drain_free] <= ~s_leave_sealed;
        drain_sent_reg[drain_free] <= {COUNT_W{1'b0}};
        drain_acked_reg[drain_free] <= {COUNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (drain_finish_any) begin
      done_rob_reg <= drain_rob_reg[done_slot];
    end
    if (s_reads_done) begin
      rdone_rob_reg <= s_reads_done_rob;
    end
    if (leave) begin
      drain_rob_reg[drain_free] <= s_leave_rob;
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
