// Data phase of the store unit: data reads, beats and the write queue of retired stores.
`include "bv_defs.vh"

module bv_store_back #(
    parameter PA_W = 48,
    parameter REQS = 17,
    parameter FIFO_DEPTH = 16,
    parameter COUNT_W = 11
) (
    input wire clk,
    input wire rst,
    input wire s_leave_valid,
    output wire m_leave,  // the front's store leaves to this phase
    input wire [4:0] s_rob,
    input wire s_ordered,
    input wire s_elem,
    input wire s_empty,
    input wire [38:0] s_base,
    input wire [1:0] s_eew_log,
    input wire [11:0] s_start_el,
    input wire [11:0] s_end_el,
    input wire [4:0] s_start_group,
    input wire [REQS*(PA_W-12)-1:0] s_start_ppn,
    input wire s_masked,
    input wire [1023:0] s_mask,
    input wire [47:0] s_pregs,
    input wire [7:0] s_zero,
    input wire [2:0] s_fields,  // fields per segment, less one
    input wire [1:0] s_field_log,
    input wire [10:0] s_pair_start,
    input wire [10:0] s_pair_end,
    input wire [9:0] s_ring_base,
    input wire [4:0] s_first_req,  // first and last line of a unit-stride body
    input wire [4:0] s_last_req,
    input wire [PA_W-7:0] s_hull_low,  // lowest and highest line of an element store
    input wire [PA_W-7:0] s_hull_high,
    input wire s_front_live,  // the front holds a store that is not killed
    input wire s_hull_known,
    input wire s_req_valid,
    input wire [9:0] s_req_el,
    input wire [PA_W-1:0] s_req_addr,
    input wire s_front_want,
    input wire s_front_read,
    output wire m_front_reads_ok,
    output wire m_front_resp_valid,
    output wire m_take_ok,  // every read in flight is a data read
    input wire s_rd_ready,
    output wire m_rd_valid,
    output wire [5:0] m_rd_preg,
    output wire [1:0] m_rd_group,
    output wire m_rd_zero,
    input wire s_rd_resp_valid,
    input wire [255:0] s_rd_resp_data,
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
    output wire m_rdone_valid,
    output wire [4:0] m_rdone_rob,
    output wire m_done_valid,
    output wire [4:0] m_done_rob,
    input wire [PA_W-7:0] s_ldchk_line,
    input wire [4:0] s_ldchk_rob,
    input wire [4:0] s_rob_head,
    output wire m_ldchk_block,
    output wire [PA_W-7:0] m_stchk_line,
    output wire [4:0] m_stchk_rob,
    input wire s_stchk_block,
    output wire [4:0] m_head_rob,
    output wire [10:0] m_pairs_left,  // request entries the element writes still need
    output wire m_idle
);

  localparam PPN_W = PA_W - 12;
  localparam BEAT_W = PA_W - 5;
  localparam DATA_IDLE = 2'd0;
  localparam DATA_READ = 2'd1;
  localparam DATA_ELEM = 2'd3;

  integer i;

  // STORE IN THE DATA PHASE
  // A retired store arrives with a copy of what its reads and writes need, so the front can
  // take and translate the next store meanwhile.
  reg [1:0] data_state_reg;
  reg [4:0] data_rob_reg;
  reg [1:0] data_slot_reg;  // its drain table entry
  reg [38:0] data_base_reg;
  reg [1:0] data_eew_log_reg;
  reg [11:0] data_start_reg;
  reg [11:0] data_end_reg;
  reg data_masked_reg;
  reg [1023:0] data_mask_reg;
  reg [47:0] data_pregs_reg;
  reg [7:0] data_zero_reg;
  reg [2:0] data_fields_reg;
  reg [1:0] data_field_log_reg;
  reg [10:0] data_pair_start_reg;
  reg [10:0] data_pair_end_reg;
  reg [9:0] data_ring_base_reg;
  reg data_ordered_reg;
  reg data_elem_start_reg;
  reg resp_tail_reg;  // the last store to start its reads has a tail beat

  wire data_idle = (data_state_reg == DATA_IDLE);
  wire data_elem_busy = (data_state_reg == DATA_ELEM);

  // READ PORT COUNT
  // The front (mask and index reads) and the data phase share the read port. Reads of only
  // one of them are in flight at a time, so that every answer has a known owner. The front
  // goes first once the data reads in flight have been answered, and a read offered and
  // not taken is offered again in the next cycle.
  reg [3:0] inflight_reg;
  reg owner_data_reg;  // the reads in flight are data reads
  reg data_held_reg;
  wire data_read;
  wire scatter_read;
  wire rf_fire = (s_front_read | m_rd_valid) & s_rd_ready;
  wire data_reads_ok = (data_held_reg | ~s_front_want) & ((inflight_reg == 4'd0) | owner_data_reg);
  wire data_resp_valid = s_rd_resp_valid & owner_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      inflight_reg   <= 4'd0;
      owner_data_reg <= 1'b0;
      data_held_reg  <= 1'b0;
    end else begin
      inflight_reg <= inflight_reg + {3'd0, rf_fire} - {3'd0, s_rd_resp_valid};
      if (rf_fire) begin
        owner_data_reg <= m_rd_valid;
      end
      data_held_reg <= m_rd_valid & ~s_rd_ready;
    end
  end

  assign m_front_reads_ok = ~m_rd_valid & ((inflight_reg == 4'd0) | ~owner_data_reg);
  assign m_front_resp_valid = s_rd_resp_valid & ~owner_data_reg;
  assign m_take_ok = (inflight_reg == 4'd0) | owner_data_reg;

  // UNIT-STRIDE READS AND BEATS
  wire leave;
  wire fifo_ready;
  wire [4:0] fifo_count;
  wire [2:0] issue_reg_index;
  wire [1:0] issue_group;
  wire data_last_fire;
  wire data_resp;
  wire tag_valid;
  wire tail_beat;
  wire beat_push;
  wire beat_pair;
  wire [4:0] beat_rob;
  wire [1:0] beat_slot;
  wire [BEAT_W-1:0] beat_addr;
  wire [255:0] beat_data;
  wire [31:0] beat_en;
  wire data_last_resp;
  wire [4:0] tag_rob;
  wire data_seal;

  bv_store_data #(
      .PA_W      (PA_W),
      .REQS      (REQS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_data (
      .clk            (clk),
      .rst            (rst),
      .s_start        (leave),
      .s_start_group  (s_start_group),
      .s_start_ppn    (s_start_ppn),
      .s_reading      (data_state_reg == DATA_READ),
      .s_rob          (data_rob_reg),
      .s_slot         (data_slot_reg),
      .s_base         (data_base_reg),
      .s_eew_log      (data_eew_log_reg),
      .s_start_el     (data_start_reg),
      .s_end_el       (data_end_reg),
      .s_masked       (data_masked_reg),
      .s_mask         (data_mask_reg),
      .s_reads_ok     (data_reads_ok),
      .s_rd_ready     (s_rd_ready),
      .s_inflight     (inflight_reg),
      .s_queue_count  (fifo_count),
      .s_resp_valid   (data_resp_valid),
      .s_resp_untagged(data_elem_busy),
      .s_resp_data    (s_rd_resp_data),
      .m_rd_valid     (data_read),
      .m_rd_index     (issue_reg_index),
      .m_rd_group     (issue_group),
      .m_last_fire    (data_last_fire),
      .m_resp         (data_resp),
      .m_tag_valid    (tag_valid),
      .m_tail_beat    (tail_beat),
      .m_beat_valid   (beat_push),
      .m_beat_pair    (beat_pair),
      .m_beat_rob     (beat_rob),
      .m_beat_slot    (beat_slot),
      .m_beat_addr    (beat_addr),
      .m_beat_data    (beat_data),
      .m_beat_strb    (beat_en),
      .m_last_resp    (data_last_resp),
      .m_last_rob     (tag_rob),
      .m_seal         (data_seal)
  );

  // ELEMENT READS AND BEATS
  wire resp_busy = tag_valid | tail_beat;
  wire sc_rd_valid;
  wire [2:0] sc_rd_reg;
  wire [1:0] sc_rd_group;
  assign scatter_read = data_elem_busy & sc_rd_valid & data_reads_ok;
  wire [10:0] write_el;
  wire sc_beat_valid;
  wire [BEAT_W-1:0] sc_beat_addr;
  wire [255:0] sc_beat_data;
  wire [31:0] sc_beat_strb;
  wire sc_busy;
  wire [10:0] sc_pairs_left;
  wire sc_done;
  wire sc_reads_done;

  bv_store_scatter #(
      .PA_W      (PA_W),
      .BEAT_DEPTH(FIFO_DEPTH)
  ) u_scatter (
      .clk            (clk),
      .rst            (rst),
      .s_start        (data_elem_start_reg),
      .s_start_el     (data_start_reg[10:0]),
      .s_end_el       (data_end_reg[10:0]),
      .s_start_pair   (data_pair_start_reg),
      .s_end_pair     (data_pair_end_reg),
      .s_fields       (data_fields_reg),
      .s_field_log    (data_field_log_reg),
      .s_eew_log      (data_eew_log_reg),
      .s_ring_base    (data_ring_base_reg),
      .s_req_valid    (s_req_valid),
      .s_req_el       (s_req_el),
      .s_req_addr     (s_req_addr),
      .m_rd_valid     (sc_rd_valid),
      .s_rd_fire      (scatter_read & s_rd_ready),
      .m_rd_reg       (sc_rd_reg),
      .m_rd_group     (sc_rd_group),
      .s_rd_resp_valid(data_resp_valid & data_elem_busy & ~tag_valid),
      .s_rd_resp_data (s_rd_resp_data),
      .s_hold         (resp_busy),
      .m_el           (write_el),
      .s_el_active    (data_mask_reg[write_el[9:0]]),
      .m_beat_valid   (sc_beat_valid),
      .m_beat_addr    (sc_beat_addr),
      .m_beat_data    (sc_beat_data),
      .m_beat_strb    (sc_beat_strb),
      .s_beat_count   (fifo_count),
      .s_beat_ready   (fifo_ready),
      .m_pairs_left   (sc_pairs_left),
      .m_busy         (sc_busy),
      .m_done         (sc_done),
      .m_reads_done   (sc_reads_done)
  );

  assign m_rd_valid = data_read | scatter_read;
  assign m_rd_preg = scatter_read ? data_pregs_reg[sc_rd_reg*6+:6] :
      data_pregs_reg[issue_reg_index*6+:6];
  assign m_rd_group = scatter_read ? sc_rd_group : issue_group;
  assign m_rd_zero = scatter_read ? data_zero_reg[sc_rd_reg] : data_zero_reg[issue_reg_index];

  wire write_push = beat_push | sc_beat_valid;
  wire [4:0] write_rob = sc_beat_valid ? data_rob_reg : beat_rob;
  wire [1:0] write_slot = sc_beat_valid ? data_slot_reg : beat_slot;
  wire [BEAT_W-1:0] write_beat = sc_beat_valid ? sc_beat_addr : beat_addr;
  wire [255:0] write_data = sc_beat_valid ? sc_beat_data : beat_data;
  wire [31:0] write_strb = sc_beat_valid ? sc_beat_strb : beat_en;
  wire write_ordered = sc_beat_valid & data_ordered_reg;

  // HANDOFF
  // A store may start its reads while the answers of older ones are on their way. Behind a
  // store with a tail beat, a unit-stride store starts no earlier than the cycle after the
  // last read, because the register file answers at a fixed latency and the tail takes the
  // answer slot of that cycle. An element store writes only once every older answer is in.
  // Empty stores wait until every answer is in.
  wire handoff_ok = ~s_empty & (s_elem | ~resp_tail_reg);
  wire drain_leave_ready;
  wire [1:0] leave_slot;
  wire leave_open = s_leave_valid &
      ((data_idle & (~resp_busy | ~s_empty)) |
       ((data_state_reg == DATA_READ) & data_last_fire & handoff_ok));
  assign leave   = leave_open & drain_leave_ready;
  assign m_leave = leave;
  wire seal = data_seal | sc_done;
  wire [1:0] seal_slot = sc_done ? data_slot_reg : beat_slot;

  // READS DONE
  wire reads_done = data_last_resp | sc_reads_done | (leave & s_empty);
  wire [4:0] reads_done_rob = data_last_resp ? tag_rob : (leave & s_empty) ? s_rob : data_rob_reg;

  // HULL
  // The hull of the front's store is the span of lines it may write, in up to two pages.
  wire [32:0] hull_first_line = s_base[38:6] + {28'd0, s_first_req};
  wire [32:0] hull_last_line = s_base[38:6] + {28'd0, s_last_req};
  reg [PPN_W-1:0] hull_first_ppn;
  reg [PPN_W-1:0] hull_last_ppn;

  always @(*) begin
    hull_first_ppn = {PPN_W{1'b0}};
    hull_last_ppn  = {PPN_W{1'b0}};
    for (i = 0; i < REQS; i = i + 1) begin
      if (s_first_req == i[4:0]) begin
        hull_first_ppn = s_start_ppn[i*PPN_W+:PPN_W];
      end
      if (s_last_req == i[4:0]) begin
        hull_last_ppn = s_start_ppn[i*PPN_W+:PPN_W];
      end
    end
  end

  wire hull_split = (hull_first_line[32:6] != hull_last_line[32:6]);
  wire hull_empty = s_elem ? (s_hull_low > s_hull_high) : s_empty;
  wire [5:0] hull_a_low = hull_first_line[5:0];
  wire [5:0] hull_a_high = hull_split ? 6'd63 : hull_last_line[5:0];
  wire [5:0] hull_b_high = hull_last_line[5:0];

  // LOAD CHECK
  // A load is blocked by an older front store of unknown hull or whose hull holds its line,
  // and by the drain.
  wire drain_block;
  wire [4:0] load_age = s_ldchk_rob - s_rob_head;
  wire [PPN_W-1:0] check_ppn = s_ldchk_line[PA_W-7:6];
  wire [5:0] check_index = s_ldchk_line[5:0];
  wire front_older = s_front_live & ((s_rob - s_rob_head) < load_age);
  wire unit_hit = ((check_ppn == hull_first_ppn) & (check_index >= hull_a_low) &
      (check_index <= hull_a_high)) |
      (hull_split & (check_ppn == hull_last_ppn) & (check_index <= hull_b_high));
  wire elem_hit = (s_ldchk_line >= s_hull_low) & (s_ldchk_line <= s_hull_high);
  wire front_hit = ~hull_empty & (s_elem ? elem_hit : unit_hit);
  assign m_ldchk_block = (front_older & (~s_hull_known | front_hit)) | drain_block;

  // DRAIN
  wire drain_busy;

  bv_store_drain #(
      .PA_W      (PA_W),
      .FIFO_DEPTH(FIFO_DEPTH),
      .COUNT_W   (COUNT_W)
  ) u_drain (
      .clk             (clk),
      .rst             (rst),
      .s_push_valid    (write_push),
      .s_push_rob      (write_rob),
      .s_push_slot     (write_slot),
      .s_push_beat     (write_beat),
      .s_push_data     (write_data),
      .s_push_strb     (write_strb),
      .s_push_pair     (beat_pair & ~sc_beat_valid),
      .s_push_ordered  (write_ordered),
      .s_push_open     (~data_idle | resp_busy),
      .m_push_ready    (fifo_ready),
      .m_queue_count   (fifo_count),
      .m_wr_valid      (m_wr_valid),
      .m_wr_ready      (m_wr_ready),
      .m_wr_addr       (m_wr_addr),
      .m_wr_data       (m_wr_data),
      .m_wr_strb       (m_wr_strb),
      .m_wr_tag        (m_wr_tag),
      .m_wr_two        (m_wr_two),
      .m_wr_ordered    (m_wr_ordered),
      .s_wr_done_valid (s_wr_done_valid),
      .s_wr_done_tag   (s_wr_done_tag),
      .s_wr_done_two   (s_wr_done_two),
      .m_stchk_line    (m_stchk_line),
      .m_stchk_rob     (m_stchk_rob),
      .s_stchk_block   (s_stchk_block),
      .s_leave_valid   (leave_open),
      .m_leave_ready   (drain_leave_ready),
      .m_leave_slot    (leave_slot),
      .s_leave_rob     (s_rob),
      .s_leave_sealed  (s_empty),
      .s_leave_elem    (s_elem),
      .s_leave_empty   (hull_empty),
      .s_leave_split   (hull_split),
      .s_leave_ppn_a   (hull_first_ppn),
      .s_leave_ppn_b   (hull_last_ppn),
      .s_leave_a_low   (hull_a_low),
      .s_leave_a_high  (hull_a_high),
      .s_leave_b_high  (hull_b_high),
      .s_leave_low     (s_hull_low),
      .s_leave_high    (s_hull_high),
      .s_seal          (seal),
      .s_seal_slot     (seal_slot),
      .s_reads_done    (reads_done),
      .s_reads_done_rob(reads_done_rob),
      .s_rob_head      (s_rob_head),
      .s_ldchk_line    (s_ldchk_line),
      .s_ldchk_rob     (s_ldchk_rob),
      .m_ldchk_block   (drain_block),
      .m_rdone_valid   (m_rdone_valid),
      .m_rdone_rob     (m_rdone_rob),
      .m_done_valid    (m_done_valid),
      .m_done_rob      (m_done_rob),
      .m_head_rob      (m_head_rob),
      .m_busy          (drain_busy)
  );

  // DATA CONTROL
  always @(posedge clk) begin
    if (rst) begin
      data_state_reg <= DATA_IDLE;
      data_elem_start_reg <= 1'b0;
      resp_tail_reg <= 1'b0;
    end else begin
      data_elem_start_reg <= leave & s_elem & ~s_empty;
      if (leave) begin
        data_state_reg <= s_empty ? DATA_IDLE : s_elem ? DATA_ELEM : DATA_READ;
        resp_tail_reg  <= ~s_elem & ~s_empty & (s_base[4:0] != 5'd0);
      end else if (data_last_fire) begin
        data_state_reg <= DATA_IDLE;
      end else if (sc_done) begin
        data_state_reg <= DATA_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (leave) begin
      data_rob_reg <= s_rob;
      data_ordered_reg <= s_ordered;
      data_slot_reg <= leave_slot;
      data_base_reg <= s_base;
      data_eew_log_reg <= s_eew_log;
      data_start_reg <= s_start_el;
      data_end_reg <= s_end_el;
      data_masked_reg <= s_masked;
      data_mask_reg <= s_mask;
      data_pregs_reg <= s_pregs;
      data_zero_reg <= s_zero;
      data_fields_reg <= s_fields;
      data_field_log_reg <= s_field_log;
      data_pair_start_reg <= s_pair_start;
      data_pair_end_reg <= s_pair_end;
      data_ring_base_reg <= s_ring_base;
    end
  end

  // Until the write side starts, every pair of the store is still to be read.
  assign m_pairs_left = ~data_elem_busy ? 11'd0 :
      data_elem_start_reg ? (data_pair_end_reg - data_pair_start_reg) : sc_pairs_left;
  assign m_idle = data_idle & ~drain_busy & (inflight_reg == 4'd0);

  wire unused = ^{data_resp, sc_busy, write_el[10]};

endmodule
