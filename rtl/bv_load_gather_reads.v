// Register reads of the gather engine: v0, index and old-value groups, with their answer tags.
`include "bv_defs.vh"

module bv_load_gather_reads (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_clear,
    input  wire        s_init,
    input  wire [ 5:0] s_first_group,
    input  wire        s_quiet,
    input  wire        s_active,
    input  wire        s_setup,
    input  wire        s_running,
    input  wire        s_mask_reads,
    input  wire        s_indexed,
    input  wire        s_pass_done,
    input  wire [ 2:0] s_idx_count,
    input  wire [ 5:0] s_idx_last,
    input  wire [ 5:0] s_groups,
    input  wire        s_slot,
    input  wire [ 5:0] s_pm,
    input  wire [47:0] s_pold,
    input  wire [ 7:0] s_zold,
    input  wire [47:0] s_pidx,
    input  wire [ 7:0] s_zidx,
    output wire        m_rf_rd_valid,
    input  wire        m_rf_rd_ready,
    output wire [ 5:0] m_rf_rd_preg,
    output wire [ 1:0] m_rf_rd_group,
    output wire        m_rf_rd_zero,
    input  wire        s_rf_rd_valid,
    output wire        m_answer_mask,
    output wire        m_answer_index,
    output wire        m_answer_old,
    output wire        m_tag_slot,
    output wire [ 4:0] m_tag_index,
    output wire        m_tags_empty,
    output wire        m_mask_done,
    output wire        m_reads_done
);

  localparam TAG_MASK = 2'd0;
  localparam TAG_INDEX = 2'd1;
  localparam TAG_OLD = 2'd2;

  reg [2:0] mask_sent_reg;
  reg [2:0] mask_got_reg;
  reg [5:0] idx_group_reg;
  reg [2:0] idx_flight_reg;
  reg [5:0] old_ptr_reg;

  // ANSWER TAGS
  // Every read answer comes back in order a fixed time later, so one tag per read is kept.
  wire tag_push;
  wire tag_ready;
  wire tag_valid;
  wire [7:0] tag_head;
  wire [3:0] tag_count;
  wire [1:0] tag_kind = tag_head[7:6];
  reg [7:0] tag_in;

  bv_fifo #(
      .WIDTH  (8),
      .DEPTH  (8),
      .DEPTH_W(3)
  ) u_tags (
      .clk    (clk),
      .rst    (rst),
      .s_valid(tag_push),
      .s_ready(tag_ready),
      .s_data (tag_in),
      .m_valid(tag_valid),
      .m_ready(s_rf_rd_valid),
      .m_data (tag_head),
      .m_count(tag_count)
  );

  // READ CHOICE
  // v0 comes first, then index groups as the pass has room for them, and old values between.
  wire mask_read = s_setup & s_mask_reads & (mask_sent_reg != 3'd4);
  wire idx_read = s_running & s_indexed & ~s_pass_done & (idx_group_reg <= s_idx_last) &
      ({1'b0, s_idx_count} + {1'b0, idx_flight_reg} < 4'd4);
  wire [2:0] old_reg_index = old_ptr_reg[4:2];
  wire old_pending = s_running & (old_ptr_reg != s_groups);
  wire old_skip = old_pending & s_zold[old_reg_index];
  wire old_read = old_pending & ~s_zold[old_reg_index] & ~idx_read;
  wire [2:0] idx_reg_index = idx_group_reg[4:2];

  assign m_rf_rd_valid = (mask_read | idx_read | old_read) & tag_ready & ~s_quiet;
  assign m_rf_rd_preg = mask_read ? s_pm : idx_read ? s_pidx[idx_reg_index*6+:6] :
      s_pold[old_reg_index*6+:6];
  assign m_rf_rd_group = mask_read ? mask_sent_reg[1:0] : idx_read ? idx_group_reg[1:0] :
      old_ptr_reg[1:0];
  assign m_rf_rd_zero = idx_read & ~mask_read & s_zidx[idx_reg_index];
  assign tag_push = m_rf_rd_valid & m_rf_rd_ready;

  always @* begin
    if (mask_read) begin
      tag_in = {TAG_MASK, s_slot, 3'd0, mask_sent_reg[1:0]};
    end else if (idx_read) begin
      tag_in = {TAG_INDEX, s_slot, idx_group_reg[4:0]};
    end else begin
      tag_in = {TAG_OLD, s_slot, old_ptr_reg[4:0]};
    end
  end

  // ANSWERS
  assign m_answer_mask = s_rf_rd_valid & (tag_kind == TAG_MASK) & s_active;
  assign m_answer_index = s_rf_rd_valid & (tag_kind == TAG_INDEX) & s_active;
  assign m_answer_old = s_rf_rd_valid & (tag_kind == TAG_OLD);
  assign m_tag_slot = tag_head[5];
  assign m_tag_index = tag_head[4:0];
  assign m_tags_empty = (tag_count == 4'd0);
  assign m_mask_done = (mask_got_reg == mask_sent_reg) & (~s_mask_reads | (mask_sent_reg == 3'd4));
  assign m_reads_done = (old_ptr_reg == s_groups) & (tag_count == 4'd0) & (idx_flight_reg == 3'd0);

  // COUNTERS
  always @(posedge clk) begin
    if (s_clear) begin
      mask_sent_reg <= 3'd0;
      mask_got_reg <= 3'd0;
      idx_flight_reg <= 3'd0;
      old_ptr_reg <= 6'd0;
    end else begin
      if (mask_read & tag_push) begin
        mask_sent_reg <= mask_sent_reg + 3'd1;
      end
      if (m_answer_mask) begin
        mask_got_reg <= mask_got_reg + 3'd1;
      end
      idx_flight_reg <= idx_flight_reg + {2'd0, idx_read & tag_push} - {2'd0, m_answer_index};
      if (old_skip | (old_read & tag_push)) begin
        old_ptr_reg <= old_ptr_reg + 6'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_init) begin
      idx_group_reg <= s_first_group;
    end else if (idx_read & tag_push) begin
      idx_group_reg <= idx_group_reg + 6'd1;
    end
  end

  wire unused = &{tag_valid, 1'b0};

endmodule
