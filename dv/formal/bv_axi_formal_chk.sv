`include "bv_defs.vh"

// A busy ID must be freed within this many cycles. The formal jobs set it only where the L2 is
// assumed to answer in bounded time, and 0 turns the check off.
`ifndef BV_AXI_AGE_LIMIT
`ifdef FORMAL
`define BV_AXI_AGE_LIMIT 0
`else
`define BV_AXI_AGE_LIMIT 4096
`endif
`endif

module bv_axi_formal_chk #(
    parameter PA_W = 48
) (
    input wire                     clk,
    input wire                     rst,
    input wire                     s_kill,
    input wire [             31:0] s_kill_mask,
    input wire                     s_rd_two,
    input wire [              4:0] s_rd_rob,
    input wire                     m_rd_valid,
    input wire                     m_rd_ready,
    input wire [         PA_W-1:0] s_wr_addr,
    input wire [              4:0] s_wr_tag,
    input wire                     s_wr_two,
    input wire [             31:0] s_wr_strb,
    input wire                     s_wr_ordered,
    input wire                     m_wr_done_valid,
    input wire [              4:0] m_wr_done_tag,
    input wire                     m_axi_arvalid,
    input wire                     m_axi_arready,
    input wire [              5:0] m_axi_arid,
    input wire [              7:0] m_axi_arlen,
    input wire                     m_axi_rvalid,
    input wire                     m_axi_rready,
    input wire [              5:0] m_axi_rid,
    input wire                     m_axi_awvalid,
    input wire                     m_axi_awready,
    input wire [              3:0] m_axi_awid,
    input wire                     m_axi_wvalid,
    input wire                     m_axi_wready,
    input wire                     m_axi_bvalid,
    input wire                     m_axi_bready,
    input wire [              3:0] m_axi_bid,
    input wire                     rd_accept,
    input wire [`BV_AXI_RID_W-1:0] rd_free_id,
    input wire [ `BV_READ_IDS-1:0] rd_busy_reg,
    input wire                     ar_valid_reg,
    input wire [`BV_AXI_RID_W-1:0] ar_id_reg,
    input wire [`BV_AXI_RID_W-1:0] out_id_reg,
    input wire                     out_beat_reg,
    input wire                     wr_accept,
    input wire                     wr_second,
    input wire                     w_second_reg,
    input wire                     s_wr_valid,
    input wire [`BV_AXI_WID_W-1:0] wr_free_slot,
    input wire [`BV_AXI_WID_W-1:0] wr_target,
    input wire [`BV_WRITE_IDS-1:0] wr_busy_reg,
    input wire                     aw_valid_reg,
    input wire                     w_valid_reg
);

  localparam RIDS = `BV_READ_IDS;
  localparam RID_W = `BV_AXI_RID_W;
  localparam WIDS = `BV_WRITE_IDS;
  localparam WID_W = `BV_AXI_WID_W;
  localparam BEAT_W = PA_W - `BV_BEAT_BITS;
  localparam AGE_LIMIT = `BV_AXI_AGE_LIMIT;

  wire ar_fire = m_axi_arvalid & m_axi_arready;
  wire r_fire = m_axi_rvalid & m_axi_rready;
  wire aw_fire = m_axi_awvalid & m_axi_awready;
  wire w_fire = m_axi_wvalid & m_axi_wready;
  wire b_fire = m_axi_bvalid & m_axi_bready;
  wire take = m_rd_valid & m_rd_ready;
  wire [RID_W-1:0] ar_id = m_axi_arid[RID_W-1:0];
  wire [RID_W-1:0] r_id = m_axi_rid[RID_W-1:0];
  wire [WID_W-1:0] aw_id = m_axi_awid[WID_W-1:0];
  wire [WID_W-1:0] b_id = m_axi_bid[WID_W-1:0];

  // READ SHADOW
  reg [RIDS-1:0] open_reg;
  reg [RIDS-1:0] two_reg;
  reg [RIDS-1:0] sent_reg;  // AR taken by the L2
  reg [RIDS-1:0] killed_reg;
  reg [1:0] arrived_reg[0:RIDS-1];
  reg [1:0] delivered_reg[0:RIDS-1];
  reg [4:0] rob_reg[0:RIDS-1];
  reg [RIDS-1:0] busy_last_reg;

  // The unit applies the kill a cycle after the broadcast, from its own registered copy.
  reg shadow_kill_reg;
  reg [31:0] shadow_kill_mask_reg;
  always @(posedge clk) begin
    shadow_kill_reg <= ~rst & s_kill;
    shadow_kill_mask_reg <= s_kill_mask;
  end

  wire [RIDS-1:0] freed = busy_last_reg & ~rd_busy_reg;
  wire [RIDS-1:0] live = open_reg & ~freed;
  reg [RIDS-1:0] dead;
  reg [RIDS-1:0] complete;
  reg [RIDS-1:0] finished;
  reg [RIDS-1:0] one_phase;
  reg [1:0] expected;

  always @(*) begin
    for (int i = 0; i < RIDS; i = i + 1) begin
      expected = two_reg[i] ? 2'd2 : 2'd1;
      dead[i] = killed_reg[i] | (shadow_kill_reg & shadow_kill_mask_reg[rob_reg[i]]);
      complete[i] = arrived_reg[i] == expected;
      finished[i] = complete[i] && (killed_reg[i] || delivered_reg[i] == expected);
      one_phase[i] = !live[i] ? !(ar_valid_reg && ar_id_reg == i[RID_W-1:0]) :
          ({1'b0, ar_valid_reg && ar_id_reg == i[RID_W-1:0]} +
           {1'b0, sent_reg[i] && !complete[i]} + {1'b0, complete[i]}) == 2'd1;
    end
  end

  wire [1:0] take_expected = two_reg[out_id_reg] ? 2'd2 : 2'd1;
  wire take_in_order = live[out_id_reg] && !killed_reg[out_id_reg] &&
      {1'b0, out_beat_reg} == delivered_reg[out_id_reg] &&
      delivered_reg[out_id_reg] < arrived_reg[out_id_reg] &&
      delivered_reg[out_id_reg] < take_expected;
  wire [1:0] r_expected = two_reg[r_id] ? 2'd2 : 2'd1;
  wire r_legal = m_axi_rid == r_id && live[r_id] && sent_reg[r_id] && arrived_reg[r_id] < r_expected;

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= {RIDS{1'b0}};
      busy_last_reg <= {RIDS{1'b0}};
    end else begin
      busy_last_reg <= rd_busy_reg;
      for (int i = 0; i < RIDS; i = i + 1) begin
        if (rd_accept && rd_free_id == i[RID_W-1:0]) begin
          open_reg[i] <= 1'b1;
          two_reg[i] <= s_rd_two;
          sent_reg[i] <= 1'b0;
          killed_reg[i] <= shadow_kill_reg & shadow_kill_mask_reg[s_rd_rob];
          arrived_reg[i] <= 2'd0;
          delivered_reg[i] <= 2'd0;
          rob_reg[i] <= s_rd_rob;
        end else begin
          if (freed[i]) begin
            open_reg[i] <= 1'b0;
          end
          if (dead[i]) begin
            killed_reg[i] <= 1'b1;
          end
          if (ar_fire && ar_id == i[RID_W-1:0]) begin
            sent_reg[i] <= 1'b1;
          end
          if (r_fire && r_id == i[RID_W-1:0]) begin
            arrived_reg[i] <= arrived_reg[i] + 2'd1;
          end
          if (take && out_id_reg == i[RID_W-1:0]) begin
            delivered_reg[i] <= delivered_reg[i] + 2'd1;
          end
        end
      end
    end
  end

  // WRITE SHADOW
  // One entry per write slot of the unit. AW and W leave in accept order, so the write on the
  // channels is the one accepted last, and a B retires the oldest open write of its ID.
  reg [WIDS-1:0] wopen_reg;
  reg [WIDS-1:0] aw_sent_reg;
  reg [WIDS-1:0] w_sent_reg;  // every W beat of the write sent
  reg [WIDS-1:0] w_half_reg;  // first of two W beats sent
  reg [WIDS-1:0] line_reg;  // two-beat write
  reg [4:0] tag_reg[0:WIDS-1];
  reg [BEAT_W-1:0] beat_reg[0:WIDS-1];
  reg [WID_W-1:0] wid_reg[0:WIDS-1];
  reg [WID_W:0] older_reg[0:WIDS-1];  // open writes of the same ID accepted earlier
  reg [63:0] bytes_reg[0:WIDS-1];  // bytes of the line, the second half of a line write all set
                                   // until its second beat is taken
  reg [WID_W-1:0] last_slot_reg;  // write whose data sits in the W register
  reg done_due_reg;
  reg [4:0] done_tag_reg;
  reg aw_last_reg;
  reg w_last_reg;
  reg accepted_reg;
  reg second_reg;

  // The unit tells stores apart only by their writes, so a store is a run of accepted writes
  // with one tag and one ordering, and a later run may reuse the tag.
  reg [WIDS-1:0] current_reg;  // written by the store now being accepted
  reg last_valid_reg;
  reg [4:0] last_tag_reg;
  reg last_ordered_reg;

  wire [63:0] new_bytes = s_wr_two ? {32'hffff_ffff, s_wr_strb} :
      s_wr_addr[`BV_BEAT_BITS] ? {s_wr_strb, 32'd0} : {32'd0, s_wr_strb};
  reg [WIDS-1:0] same_beat;
  reg [WIDS-1:0] overlap_ids;
  reg [WIDS-1:0] open_ids;
  reg [WIDS-1:0] chain_ids;  // IDs of the open writes of the store now being accepted
  reg [WIDS-1:0] w_phase;
  reg [WIDS-1:0] b_oldest;
  reg [WID_W:0] target_older;
  always @(*) begin
    overlap_ids = {WIDS{1'b0}};
    open_ids = {WIDS{1'b0}};
    chain_ids = {WIDS{1'b0}};
    target_older = {(WID_W + 1) {1'b0}};
    for (int i = 0; i < WIDS; i = i + 1) begin
      same_beat[i] = wopen_reg[i] &&
          beat_reg[i][BEAT_W-1:1] == s_wr_addr[PA_W-1:`BV_LINE_BITS] &&
          (bytes_reg[i] & new_bytes) != 64'd0;
      w_phase[i] = !wopen_reg[i] ||
          (({1'b0, aw_valid_reg && last_slot_reg == i[WID_W-1:0]} +
            {1'b0, aw_sent_reg[i]}) == 2'd1 &&
           (({1'b0, w_valid_reg && last_slot_reg == i[WID_W-1:0]} + {1'b0, w_sent_reg[i]}) == 2'd1 ||
            (w_half_reg[i] && !w_sent_reg[i] && !(w_valid_reg && last_slot_reg == i[WID_W-1:0]))));
      b_oldest[i] = wopen_reg[i] && wid_reg[i] == b_id && older_reg[i] == 0;
    end
    for (int i = 0; i < WIDS; i = i + 1) begin
      if (same_beat[i]) begin
        overlap_ids = overlap_ids | ({{(WIDS - 1) {1'b0}}, 1'b1} << wid_reg[i]);
      end
      if (wopen_reg[i]) begin
        open_ids = open_ids | ({{(WIDS - 1) {1'b0}}, 1'b1} << wid_reg[i]);
      end
      if (wopen_reg[i] && current_reg[i]) begin
        chain_ids = chain_ids | ({{(WIDS - 1) {1'b0}}, 1'b1} << wid_reg[i]);
      end
      if (wopen_reg[i] && wid_reg[i] == wr_target && !(b_fire && b_oldest[i])) begin
        target_older = target_older + 1'b1;
      end
    end
  end

  wire [WIDS-1:0] target_hot = {{(WIDS - 1) {1'b0}}, 1'b1} << wr_target;
  wire same_store = last_valid_reg && last_tag_reg == s_wr_tag && last_ordered_reg == s_wr_ordered;
  wire chain_live = s_wr_ordered && same_store && chain_ids != {WIDS{1'b0}};
  // the ID rule: an ordered store's ID while it has writes open, else the one ID of the
  // overlapped writes, else an ID with no open write
  wire id_legal = chain_live ? (chain_ids == target_hot && (overlap_ids & ~target_hot) == 0) :
      overlap_ids != 0 ? overlap_ids == target_hot : !open_ids[wr_target];
  wire b_legal = m_axi_bid == b_id && |(b_oldest & aw_sent_reg & w_sent_reg);

  reg [4:0] b_tag;
  reg [WID_W-1:0] last_slot_wid;
  always @(*) begin
    b_tag = 5'd0;
    last_slot_wid = {WID_W{1'b0}};
    for (int i = 0; i < WIDS; i = i + 1) begin
      if (b_oldest[i]) begin
        b_tag = b_tag | tag_reg[i];
      end
      if (last_slot_reg == i[WID_W-1:0]) begin
        last_slot_wid = wid_reg[i];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wopen_reg <= {WIDS{1'b0}};
      done_due_reg <= 1'b0;
      aw_last_reg <= 1'b0;
      w_last_reg <= 1'b0;
      accepted_reg <= 1'b0;
      second_reg <= 1'b0;
      last_valid_reg <= 1'b0;
    end else begin
      done_due_reg <= b_fire;
      done_tag_reg <= b_tag;
      aw_last_reg  <= m_axi_awvalid;
      w_last_reg   <= m_axi_wvalid;
      accepted_reg <= wr_accept;
      second_reg   <= wr_second;
      if (wr_accept) begin
        last_slot_reg <= wr_free_slot;
        last_valid_reg <= 1'b1;
        last_tag_reg <= s_wr_tag;
        last_ordered_reg <= s_wr_ordered;
      end
      for (int i = 0; i < WIDS; i = i + 1) begin
        if (wr_accept && wr_free_slot == i[WID_W-1:0]) begin
          wopen_reg[i] <= 1'b1;
          current_reg[i] <= 1'b1;
          aw_sent_reg[i] <= 1'b0;
          w_sent_reg[i] <= 1'b0;
          w_half_reg[i] <= 1'b0;
          line_reg[i] <= s_wr_two;
          tag_reg[i] <= s_wr_tag;
          beat_reg[i] <= s_wr_addr[PA_W-1:`BV_BEAT_BITS];
          wid_reg[i] <= wr_target;
          older_reg[i] <= target_older;
          bytes_reg[i] <= new_bytes;
        end else begin
          if (wr_accept && !same_store) begin
            current_reg[i] <= 1'b0;
          end
          if (b_fire && b_oldest[i]) begin
            wopen_reg[i] <= 1'b0;
          end else if (b_fire && wopen_reg[i] && wid_reg[i] == b_id) begin
            older_reg[i] <= older_reg[i] - 1'b1;
          end
          if (aw_fire && last_slot_reg == i[WID_W-1:0]) begin
            aw_sent_reg[i] <= 1'b1;
          end
          if (wr_second && last_slot_reg == i[WID_W-1:0]) begin
            bytes_reg[i][63:32] <= s_wr_strb;
          end
          if (w_fire && last_slot_reg == i[WID_W-1:0]) begin
            if (line_reg[i] && !w_half_reg[i]) begin
              w_half_reg[i] <= 1'b1;
            end else begin
              w_sent_reg[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // BUSY AGE
  reg [12:0] read_age_reg[0:RIDS-1];
  reg [12:0] write_age_reg[0:WIDS-1];
  reg [RIDS-1:0] read_young;
  reg [WIDS-1:0] write_young;

  always @(posedge clk) begin
    for (int i = 0; i < RIDS; i = i + 1) begin
      if (rst || !rd_busy_reg[i]) begin
        read_age_reg[i] <= 13'd0;
      end else if (read_age_reg[i] != 13'h1fff) begin
        read_age_reg[i] <= read_age_reg[i] + 13'd1;
      end
    end
    for (int i = 0; i < WIDS; i = i + 1) begin
      if (rst || !wr_busy_reg[i]) begin
        write_age_reg[i] <= 13'd0;
      end else if (write_age_reg[i] != 13'h1fff) begin
        write_age_reg[i] <= write_age_reg[i] + 13'd1;
      end
    end
  end

  always @(*) begin
    for (int i = 0; i < RIDS; i = i + 1) begin
      read_young[i] = read_age_reg[i] < AGE_LIMIT;
    end
    for (int i = 0; i < WIDS; i = i + 1) begin
      write_young[i] = write_age_reg[i] < AGE_LIMIT;
    end
  end

  generate
    if (AGE_LIMIT != 0) begin : g_age
      a_read_freed :
      assert property (@(posedge clk) rst || &read_young);
      a_write_freed :
      assert property (@(posedge clk) rst || &write_young);
    end
  endgenerate

  // LINE WRITES
  // A line write starts at an even beat, and its second beat is the next write offered, with
  // the same tag. Under the formal tools this constrains the store side, in simulation it
  // checks the testbench.
  reg [PA_W-7:0] pair_line_reg;
  reg [4:0] pair_tag_reg;

  always @(posedge clk) begin
    if (wr_accept && s_wr_two) begin
      pair_line_reg <= s_wr_addr[PA_W-1:`BV_LINE_BITS];
      pair_tag_reg  <= s_wr_tag;
    end
  end

  wire second_legal = !w_second_reg || !s_wr_valid ||
      (s_wr_addr[PA_W-1:`BV_LINE_BITS] == pair_line_reg && s_wr_addr[`BV_BEAT_BITS] &&
       s_wr_tag == pair_tag_reg);
  wire first_legal = w_second_reg || !s_wr_valid || !s_wr_two || !s_wr_addr[`BV_BEAT_BITS];

`ifdef FORMAL
  m_second_beat :
  assume property (@(posedge clk) rst || second_legal);
  m_first_beat :
  assume property (@(posedge clk) rst || first_legal);
`else
  a_second_beat :
  assert property (@(posedge clk) rst || second_legal);
  a_first_beat :
  assert property (@(posedge clk) rst || first_legal);
`endif

  // L2 BEHAVIOUR
  // Under the formal tools these constrain the L2, in simulation they check its model.
`ifdef FORMAL
  // the L2 returns only beats of reads it has taken, up to their burst length
  m_r_issued :
  assume property (@(posedge clk) rst || !m_axi_rvalid || r_legal);
  // the L2 answers a write once, after taking its AW and its W
  m_b_issued :
  assume property (@(posedge clk) rst || !m_axi_bvalid || b_legal);
`ifdef BV_AXI_FAIR
  // BOUNDED L2
  // Every channel is answered within LATENCY cycles, which turns freeing into a safety check.
  localparam LATENCY = 6;
  reg [3:0] ar_stall_reg;
  reg [3:0] aw_stall_reg;
  reg [3:0] w_stall_reg;
  reg [3:0] second_wait_reg;
  reg [3:0] r_wait_reg[0:RIDS-1];
  reg [3:0] b_wait_reg[0:WIDS-1];
  reg [RIDS-1:0] r_due;
  reg [WIDS-1:0] b_due;

  always @(posedge clk) begin
    ar_stall_reg <= (m_axi_arvalid && !m_axi_arready) ? ar_stall_reg + 4'd1 : 4'd0;
    aw_stall_reg <= (m_axi_awvalid && !m_axi_awready) ? aw_stall_reg + 4'd1 : 4'd0;
    w_stall_reg  <= (m_axi_wvalid && !m_axi_wready) ? w_stall_reg + 4'd1 : 4'd0;
    second_wait_reg <= (w_second_reg && !s_wr_valid) ? second_wait_reg + 4'd1 : 4'd0;
    for (int i = 0; i < RIDS; i = i + 1) begin
      if (rst || !(live[i] && sent_reg[i] && !complete[i]) || (r_fire && r_id == i[RID_W-1:0])) begin
        r_wait_reg[i] <= 4'd0;
      end else begin
        r_wait_reg[i] <= r_wait_reg[i] + 4'd1;
      end
    end
    for (int i = 0; i < WIDS; i = i + 1) begin
      if (rst || !(wopen_reg[i] && aw_sent_reg[i] && w_sent_reg[i])) begin
        b_wait_reg[i] <= 4'd0;
      end else begin
        b_wait_reg[i] <= b_wait_reg[i] + 4'd1;
      end
    end
  end

  always @(*) begin
    for (int i = 0; i < RIDS; i = i + 1) begin
      r_due[i] = r_wait_reg[i] < LATENCY || (m_axi_rvalid && r_id == i[RID_W-1:0]);
    end
    for (int i = 0; i < WIDS; i = i + 1) begin
      b_due[i] = b_wait_reg[i] < LATENCY || (m_axi_bvalid && b_id == i[WID_W-1:0]);
    end
  end

  // the load unit takes every beat at once
  m_rd_taken :
  assume property (@(posedge clk) rst || m_rd_ready);
  // the L2 takes AR, AW and W within the latency
  m_ar_bounded :
  assume property (@(posedge clk) rst || !m_axi_arvalid || m_axi_arready || ar_stall_reg < LATENCY);
  m_aw_bounded :
  assume property (@(posedge clk) rst || !m_axi_awvalid || m_axi_awready || aw_stall_reg < LATENCY);
  m_w_bounded :
  assume property (@(posedge clk) rst || !m_axi_wvalid || m_axi_wready || w_stall_reg < LATENCY);
  // the store side offers the second beat of a line within the latency
  m_second_bounded :
  assume property (@(posedge clk) rst || !w_second_reg || s_wr_valid || second_wait_reg < LATENCY);
  // the L2 sends the next beat of every taken read within the latency
  m_r_bounded :
  assume property (@(posedge clk) rst || &r_due);
  // the L2 sends B within the latency once AW and W are taken
  m_b_bounded :
  assume property (@(posedge clk) rst || &b_due);
`endif
`else
  a_r_issued :
  assert property (@(posedge clk) rst || !r_fire || r_legal);
  a_b_issued :
  assert property (@(posedge clk) rst || !b_fire || b_legal);
`endif

  // READ IDS
  a_read_id_idle :
  assert property (@(posedge clk) rst || !rd_accept || (!rd_busy_reg[rd_free_id] && !live[rd_free_id]));
  a_ar_once :
  assert property (@(posedge clk) rst || !ar_fire || (live[ar_id] && !sent_reg[ar_id]));
  a_ar_len :
  assert property (@(posedge clk) rst || !ar_fire || m_axi_arlen == {7'd0, two_reg[ar_id]});
  a_read_open :
  assert property (@(posedge clk) rst || rd_busy_reg == live);
  a_read_phase :
  assert property (@(posedge clk) rst || &one_phase);

  // READ BEATS
  a_beat_in_order :
  assert property (@(posedge clk) rst || !take || take_in_order);
  a_freed_finished :
  assert property (@(posedge clk) rst || (freed & ~finished) == {RIDS{1'b0}});

  // WRITE SLOTS AND IDS
  a_write_slot_idle :
  assert property (@(posedge clk) rst || !wr_accept || (!wr_busy_reg[wr_free_slot] && !wopen_reg[wr_free_slot]));
  a_write_id_rule :
  assert property (@(posedge clk) rst || !wr_accept || id_legal);
  a_aw_once :
  assert property (@(posedge clk) rst || !aw_fire || (wopen_reg[last_slot_reg] && !aw_sent_reg[last_slot_reg] &&
      last_slot_wid == aw_id));
  a_w_once :
  assert property (@(posedge clk) rst || !w_fire || (wopen_reg[last_slot_reg] && !w_sent_reg[last_slot_reg]));
  a_write_open :
  assert property (@(posedge clk) rst || wr_busy_reg == wopen_reg);
  a_write_phase :
  assert property (@(posedge clk) rst || &w_phase);
  a_aw_w_together :
  assert property (@(posedge clk) rst || !accepted_reg || (m_axi_awvalid && m_axi_wvalid));
  a_aw_from_accept :
  assert property (@(posedge clk) rst || !m_axi_awvalid || aw_last_reg || accepted_reg);
  a_w_from_accept :
  assert property (@(posedge clk) rst || !m_axi_wvalid || w_last_reg || accepted_reg || second_reg);
  a_done_per_b :
  assert property (@(posedge clk) rst || m_wr_done_valid == done_due_reg);
  a_done_tag :
  assert property (@(posedge clk) rst || !m_wr_done_valid || m_wr_done_tag == done_tag_reg);

endmodule

bind bv_axi bv_axi_formal_chk #(
    .PA_W(PA_W)
) u_bv_axi_formal_chk (
    .clk            (clk),
    .rst            (rst),
    .s_kill         (s_kill),
    .s_kill_mask    (s_kill_mask),
    .s_rd_two       (s_rd_two),
    .s_rd_rob       (s_rd_rob),
    .m_rd_valid     (m_rd_valid),
    .m_rd_ready     (m_rd_ready),
    .s_wr_addr      (s_wr_addr),
    .s_wr_tag       (s_wr_tag),
    .s_wr_two       (s_wr_two),
    .s_wr_strb      (s_wr_strb),
    .s_wr_ordered   (s_wr_ordered),
    .m_wr_done_valid(m_wr_done_valid),
    .m_wr_done_tag  (m_wr_done_tag),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bid      (m_axi_bid),
    .rd_accept      (rd_accept),
    .rd_free_id     (rd_free_id),
    .rd_busy_reg    (rd_busy_reg),
    .ar_valid_reg   (ar_valid_reg),
    .ar_id_reg      (ar_id_reg),
    .out_id_reg     (out_id_reg),
    .out_beat_reg   (out_beat_reg),
    .wr_accept      (wr_accept),
    .wr_second      (wr_second),
    .w_second_reg   (w_second_reg),
    .s_wr_valid     (s_wr_valid),
    .wr_free_slot   (wr_free_slot),
    .wr_target      (wr_target),
    .wr_busy_reg    (wr_busy_reg),
    .aw_valid_reg   (aw_valid_reg),
    .w_valid_reg    (w_valid_reg)
);
