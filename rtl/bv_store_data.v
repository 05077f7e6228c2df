// Unit-stride data phase of the store unit: register reads, read tags and the beats they form.
`include "bv_defs.vh"

module bv_store_data #(
    parameter PA_W = 48,
    parameter REQS = 17,
    parameter FIFO_DEPTH = 16
) (
    input wire clk,
    input wire rst,
    input wire s_start,
    input wire [4:0] s_start_group,
    input wire [REQS*(PA_W-12)-1:0] s_start_ppn,  // page of every line, first line lowest
    input wire s_reading,
    input wire [4:0] s_rob,
    input wire [1:0] s_slot,
    input wire [38:0] s_base,
    input wire [1:0] s_eew_log,
    input wire [11:0] s_start_el,
    input wire [11:0] s_end_el,
    input wire s_masked,
    input wire [1023:0] s_mask,
    input wire s_reads_ok,
    input wire s_rd_ready,
    input wire [3:0] s_inflight,
    input wire [4:0] s_queue_count,
    input wire s_resp_valid,
    input wire s_resp_untagged,  // an answer with no tag waiting belongs to the element path
    input wire [255:0] s_resp_data,
    output wire m_rd_valid,
    output wire [2:0] m_rd_index,
    output wire [1:0] m_rd_group,
    output wire m_last_fire,
    output wire m_resp,
    output wire m_tag_valid,
    output wire m_tail_beat,
    output wire m_beat_valid,
    output wire m_beat_pair,
    output wire [4:0] m_beat_rob,
    output wire [1:0] m_beat_slot,
    output wire [PA_W-6:0] m_beat_addr,
    output wire [255:0] m_beat_data,
    output wire [31:0] m_beat_strb,
    output wire m_last_resp,
    output wire [4:0] m_last_rob,
    output wire m_seal
);

  localparam PPN_W = PA_W - 12;
  localparam BEAT_W = PA_W - 5;

  integer i;

  reg [PPN_W-1:0] ppn_reg[0:REQS-1];
  reg [5:0] group_issue_reg;
  reg first_reg;  // no data read issued yet

  wire [11:0] start_byte = s_start_el << s_eew_log;
  wire [11:0] end_byte = s_end_el << s_eew_log;
  wire [4:0] base_offset = s_base[4:0];

  // DATA READS
  wire [4:0] group_last = end_byte[9:5] - {4'd0, ~|end_byte[4:0]};
  wire issue_last = (group_issue_reg[4:0] == group_last);
  wire tag_room;

  // Queue credit counts the beats owed by reads in flight and the tails still to come, so it
  // never grows while a read waits to be taken.
  reg [3:0] tails_owed_reg;
  wire [5:0] credit = {1'd0, s_queue_count} + {2'd0, s_inflight} + {2'd0, tails_owed_reg} + 6'd2;

  wire read = s_reading & (credit <= FIFO_DEPTH) & tag_room & s_reads_ok;
  wire fire = read & s_rd_ready;
  wire tail_owed = fire & issue_last & (base_offset != 5'd0);

  assign m_rd_valid  = read;
  assign m_rd_index  = group_issue_reg[4:2];
  assign m_rd_group  = group_issue_reg[1:0];
  assign m_last_fire = fire & issue_last;

  always @(posedge clk) begin
    if (s_start) begin
      group_issue_reg <= {1'b0, s_start_group};
      first_reg <= 1'b1;
      for (i = 0; i < REQS; i = i + 1) begin
        ppn_reg[i] <= s_start_ppn[i*PPN_W+:PPN_W];
      end
    end else if (fire) begin
      group_issue_reg <= group_issue_reg + 6'd1;
      first_reg <= 1'b0;
    end
  end

  // READ TAGS
  // Every data read queues the byte enables and the address of the memory beat that its
  // answer completes, and the page of the beat after it for a tail, so the answers of one
  // store still form beats after the next store has started its reads.
  localparam TAG_W = 5 + 2 + 5 + 3 + 32 + BEAT_W + PPN_W;

  reg [31:0] issue_en;

  always @(*) begin
    for (i = 0; i < 32; i = i + 1) begin
      issue_en[i] = ({group_issue_reg[4:0], i[4:0]} >= start_byte[9:0]) &
          ({1'b0, group_issue_reg[4:0], i[4:0]} < end_byte[10:0]) &
          (~s_masked | s_mask[{group_issue_reg[4:0], i[4:0]}>>s_eew_log]);
    end
  end

  // memory beat j is completed by group j, and the tail beat follows the last group
  wire [33:0] issue_va = s_base[38:5] + {28'd0, group_issue_reg};
  wire [33:0] tail_va = issue_va + 34'd1;
  wire [4:0] issue_req = issue_va[5:1] - s_base[10:6];
  wire [4:0] tail_req = tail_va[5:1] - s_base[10:6];
  reg [PPN_W-1:0] issue_ppn;
  reg [PPN_W-1:0] tail_ppn;

  always @(*) begin
    issue_ppn = {PPN_W{1'b0}};
    tail_ppn  = {PPN_W{1'b0}};
    for (i = 0; i < REQS; i = i + 1) begin
      if (issue_req == i[4:0]) begin
        issue_ppn = ppn_reg[i];
      end
      if (tail_req == i[4:0]) begin
        tail_ppn = ppn_reg[i];
      end
    end
  end

  // the other half of an even beat's line may follow from this store
  wire issue_pair = ~issue_va[0] & (~issue_last | (base_offset != 5'd0));

  wire tag_valid;
  wire [TAG_W-1:0] tag_head;
  wire [3:0] tag_count;
  // Answers come in read order, so those of an older unit-stride store, which still hold
  // tags, come before the first answer of an element store.
  wire resp = s_resp_valid & (tag_valid | ~s_resp_untagged);

  bv_fifo #(
      .WIDTH  (TAG_W),
      .DEPTH  (8),
      .DEPTH_W(3)
  ) u_tags (
      .clk(clk),
      .rst(rst),
      .s_valid(fire),
      .s_ready(tag_room),
      .s_data({
        s_rob,
        s_slot,
        base_offset,
        first_reg,
        issue_last,
        issue_pair,
        issue_en,
        issue_ppn,
        issue_va[6:0],
        tail_ppn
      }),
      .m_valid(tag_valid),
      .m_ready(resp),
      .m_data(tag_head),
      .m_count(tag_count)
  );

  wire [4:0] tag_rob = tag_head[TAG_W-1-:5];
  wire [1:0] tag_slot = tag_head[TAG_W-6-:2];
  wire [4:0] tag_offset = tag_head[TAG_W-8-:5];
  wire tag_first = tag_head[PPN_W+32+BEAT_W+2];
  wire tag_last = tag_head[PPN_W+32+BEAT_W+1];
  wire tag_pair = tag_head[PPN_W+32+BEAT_W];
  wire [31:0] tag_en = tag_head[PPN_W+BEAT_W+:32];
  wire [BEAT_W-1:0] tag_beat = tag_head[PPN_W+:BEAT_W];
  wire [PPN_W-1:0] tag_tail_ppn = tag_head[PPN_W-1:0];
  wire [6:0] tag_tail_index = tag_beat[6:0] + 7'd1;

  // BEAT FORMING
  // Memory beat j takes the top of group j-1 and the bottom of group j,
  // rotated by the base offset within the beat.
  reg [255:0] prev_data_reg;
  reg [31:0] prev_en_reg;
  reg tail_pending_reg;  // the tail beat of the last answered store goes out now
  reg [4:0] tail_rob_reg;
  reg [1:0] tail_slot_reg;
  reg [4:0] tail_offset_reg;
  reg [BEAT_W-1:0] tail_addr_reg;
  wire tail_beat = tail_pending_reg;
  wire [255:0] cur_data = tail_beat ? 256'd0 : s_resp_data;
  wire [31:0] cur_en = tail_beat ? 32'd0 : tag_en;
  wire [31:0] last_en = (tag_first & ~tail_beat) ? 32'd0 : prev_en_reg;
  wire [4:0] offset = tail_beat ? tail_offset_reg : tag_offset;
  wire [511:0] pair_data = {cur_data, prev_data_reg};
  wire [63:0] pair_en = {cur_en, last_en};
  wire [31:0] beat_en = pair_en[6'd32-{1'b0, offset}+:32];
  wire last_resp = resp & tag_last;

  assign m_resp = resp;
  assign m_tag_valid = tag_valid;
  assign m_tail_beat = tail_beat;
  assign m_beat_valid = (resp | tail_beat) & (|beat_en);
  assign m_beat_pair = resp & tag_pair;
  assign m_beat_rob = tail_beat ? tail_rob_reg : tag_rob;
  assign m_beat_slot = tail_beat ? tail_slot_reg : tag_slot;
  assign m_beat_addr = tail_beat ? tail_addr_reg : tag_beat;
  assign m_beat_data = pair_data[{6'd32-{1'b0, offset}, 3'd0}+:256];
  assign m_beat_strb = beat_en;
  assign m_last_resp = last_resp;
  assign m_last_rob = tag_rob;
  assign m_seal = (last_resp & (tag_offset == 5'd0)) | tail_beat;

  always @(posedge clk) begin
    if (rst) begin
      tail_pending_reg <= 1'b0;
      tails_owed_reg   <= 4'd0;
    end else begin
      tail_pending_reg <= last_resp & (tag_offset != 5'd0);
      tails_owed_reg   <= tails_owed_reg + {3'd0, tail_owed} - {3'd0, tail_beat};
    end
  end

  always @(posedge clk) begin
    if (resp) begin
      prev_data_reg <= s_resp_data;
      prev_en_reg <= cur_en;
      tail_rob_reg <= tag_rob;
      tail_slot_reg <= tag_slot;
      tail_offset_reg <= tag_offset;
    end
    if (last_resp) begin
      tail_addr_reg <= {tag_tail_ppn, tag_tail_index};
    end
  end

  wire unused = ^{start_byte[11:10], end_byte[11], issue_va[33:7], tail_va, tag_count};

endmodule
