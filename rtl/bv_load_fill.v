// Write side of the line engine: issued reads, aligned beats, old values and group writes.
`include "bv_defs.vh"

module bv_load_fill (
    input  wire          clk,
    input  wire          s_clear,
    input  wire          s_beat_clear,
    input  wire          s_quiet,
    input  wire          s_active,
    input  wire          s_front_active,
    input  wire [   1:0] s_front_gen,
    input  wire [   1:0] s_gen,
    input  wire [   4:0] s_rotate,
    input  wire [  47:0] s_pd,
    input  wire [   7:0] s_zold,
    input  wire [  10:0] s_start,
    input  wire [  10:0] s_fill_end,
    input  wire [   5:0] s_groups,
    input  wire [1023:0] s_mask,
    input  wire [   4:0] s_base_rotate,
    input  wire [  10:0] s_end,
    input  wire [  47:0] s_pold,
    input  wire          s_translated,
    input  wire          s_fault,
    input  wire [  10:0] s_fault_byte,
    input  wire          s_issue,
    input  wire [   5:0] s_issue_beat,
    input  wire          s_issue_two,
    output wire          m_issue_ready,
    input  wire          s_rd_valid,
    output wire          s_rd_ready,
    input  wire [ 255:0] s_rd_data,
    output wire          m_reads_pending,
    output wire          m_back_open,
    output wire          m_old_read,
    input  wire          s_old_taken,
    output wire [   5:0] m_old_ptr,
    output wire [   5:0] m_old_preg,
    output wire          m_old_done,
    input  wire          s_old_valid,
    input  wire [   5:0] s_old_index,
    input  wire [ 255:0] s_old_data,
    output wire          m_rf_wr_valid,
    input  wire          m_rf_wr_ready,
    output wire [   5:0] m_rf_wr_preg,
    output wire [   1:0] m_rf_wr_group,
    output wire [ 255:0] m_rf_wr_data,
    output wire [  31:0] m_rf_wr_strb,
    output wire          m_rf_wr_final,
    output wire          m_written,
    output wire          m_empty
);

  integer i;

  reg [5:0] old_ptr_reg;
  reg beat_second_reg;
  reg [5:0] write_ptr_reg;
  reg [31:0] old_valid_reg;
  reg old_fresh_reg;
  reg carry_valid_reg;
  reg [5:0] carry_tag_reg;
  reg [255:0] carry_data_reg;

  // ISSUED READS
  // Reads of both loads share one queue in issue order. An entry of a load killed on the issue
  // side alone is dropped when it reaches the head, because the memory port drops its beats.
  wire track_valid;
  wire [6:0] track_head;
  wire [5:0] track_count;
  wire beat_accept = s_rd_valid & s_rd_ready;
  wire beat_last = ~track_head[0] | beat_second_reg;
  wire [1:0] track_gen;
  wire track_mine = track_valid & s_active & (track_gen == s_gen);
  wire track_dead = track_valid & ~track_mine & ~(s_front_active & (track_gen == s_front_gen));
  wire track_take = track_valid & ~track_dead;

  bv_fifo #(
      .WIDTH  (9),
      .DEPTH  (32),
      .DEPTH_W(5)
  ) u_track (
      .clk    (clk),
      .rst    (s_beat_clear),
      .s_valid(s_issue),
      .s_ready(m_issue_ready),
      .s_data ({s_front_gen, s_issue_beat, s_issue_two}),
      .m_valid(track_valid),
      .m_ready((beat_accept & beat_last) | track_dead),
      .m_data ({track_gen, track_head}),
      .m_count(track_count)
  );

  always @(posedge clk) begin
    if (s_beat_clear | track_dead) begin
      beat_second_reg <= 1'b0;
    end else if (beat_accept) begin
      beat_second_reg <= ~beat_last;
    end
  end

  // BEAT ALIGNMENT
  // Beats are rotated so that byte j of a group sits at byte j of the rotated beat. Beats of
  // the issuing load are taken as soon as the writing load has all of its own, and wait
  // here with their generation, so a stream of loads keeps one beat a cycle across the
  // handover.
  wire [4:0] rotate = track_mine ? s_rotate : s_base_rotate;
  wire [5:0] beat_tag = track_head[6:1] + {5'd0, beat_second_reg};
  wire [511:0] beat_twice = {s_rd_data, s_rd_data};
  wire [255:0] beat_rotated = beat_twice[{1'b0, rotate, 3'd0}+:256];
  wire beats_ready;
  wire beat_present;
  wire beat_ready;
  wire [263:0] beat_out;
  wire [3:0] beat_count;
  wire [1:0] beat_gen = beat_out[263:262];
  wire beat_valid = beat_present & s_active & (beat_gen == s_gen);
  wire beat_dead = beat_present & ~beat_valid & ~(s_front_active & (beat_gen == s_front_gen));

  bv_fifo #(
      .WIDTH  (264),
      .DEPTH  (6),
      .DEPTH_W(3)
  ) u_beats (
      .clk    (clk),
      .rst    (s_beat_clear),
      .s_valid(s_rd_valid & track_take),
      .s_ready(beats_ready),
      .s_data ({track_gen, beat_tag, beat_rotated}),
      .m_valid(beat_present),
      .m_ready(beat_ready | beat_dead),
      .m_data (beat_out),
      .m_count(beat_count)
  );

  assign s_rd_ready = beats_ready & track_take;
  assign m_reads_pending = (track_count != 6'd0) | beat_present;
  assign m_back_open = track_take | beat_present;

  // OLD VALUE READS
  wire [2:0] old_reg_index = old_ptr_reg[4:2];
  wire old_zero = s_zold[old_reg_index];
  wire [31:0] old_group_mask = s_mask[{old_ptr_reg[4:0], 5'd0}+:32];
  wire [10:0] old_group_start = {1'b0, old_ptr_reg[4:0], 5'd0};
  wire old_full = (&old_group_mask) & (old_group_start >= s_start) &
      ({1'b0, old_group_start} + 12'd32 <= {1'b0, s_end});
  wire old_after_fault = s_fault & ({1'b0, s_fault_byte} < {1'b0, old_group_start} + 12'd32);
  wire old_pending = s_active & (old_ptr_reg != s_groups);
  wire old_wait = old_full & ~s_translated;
  wire old_need = ~old_zero & (~old_full | old_after_fault);
  wire old_skip = old_pending & ~old_wait & ~old_need;

  assign m_old_read = old_pending & ~old_wait & old_need;
  assign m_old_ptr  = old_ptr_reg;
  assign m_old_preg = s_pold[old_reg_index*6+:6];
  assign m_old_done = (old_ptr_reg == s_groups);

  // OLD VALUE BUFFER
  wire [  5:0] write_next;
  wire [255:0] old_data;

  bv_ram_1r1w #(
      .DEPTH (64),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_old (
      .clk      (clk),
      .s_wr_en  (s_old_valid),
      .s_wr_addr(s_old_index),
      .s_wr_data(s_old_data),
      .s_wr_mask({256{1'b1}}),
      .s_rd_en  (1'b1),
      .s_rd_addr(write_next),
      .m_rd_data(old_data)
  );

  // GROUP WRITER
  wire [ 4:0] group = write_ptr_reg[4:0];
  wire [ 2:0] group_reg_index = group[4:2];
  wire [10:0] group_start = {1'b0, group, 5'd0};
  wire [31:0] group_mask = s_mask[{group, 5'd0}+:32];
  wire [ 5:0] low_limit = 6'd32 - {1'b0, s_rotate};
  reg  [31:0] from_memory;
  reg  [31:0] low_part;
  reg  [11:0] byte_index;

  always @* begin
    for (i = 0; i < 32; i = i + 1) begin
      byte_index = {1'b0, group_start} + {7'd0, i[4:0]};
      from_memory[i] = group_mask[i] & (byte_index >= {1'b0, s_start}) &
          (byte_index < {1'b0, s_fill_end});
      low_part[i] = ({1'b0, i[4:0]} < low_limit);
    end
  end

  wire [5:0] in_tag = beat_out[261:256];
  wire [255:0] in_data = beat_out[255:0];
  wire need_low = |(from_memory & low_part);
  wire need_high = |(from_memory & ~low_part);
  wire need_old = ~(&from_memory);
  wire in_is_group = beat_valid & (in_tag == write_ptr_reg);
  wire in_is_next = beat_valid & (in_tag == write_ptr_reg + 6'd1);
  wire have_group = carry_valid_reg & (carry_tag_reg == write_ptr_reg);
  wire low_ok = ~need_low | have_group | (in_is_group & ~need_high);
  wire high_ok = ~need_high | (in_is_next & (have_group | ~need_low));
  wire old_ok = ~need_old | s_zold[group_reg_index] | old_fresh_reg;
  wire writing = s_active & (write_ptr_reg != s_groups);
  wire write_valid = writing & low_ok & high_ok & old_ok;
  wire write_fire = m_rf_wr_valid & m_rf_wr_ready;
  wire [255:0] low_data = have_group ? carry_data_reg : in_data;
  wire [255:0] old_value = s_zold[group_reg_index] ? 256'd0 : old_data;
  reg [255:0] merged;

  always @* begin
    for (i = 0; i < 32; i = i + 1) begin
      if (~from_memory[i]) begin
        merged[i*8+:8] = old_value[i*8+:8];
      end else if (low_part[i]) begin
        merged[i*8+:8] = low_data[i*8+:8];
      end else begin
        merged[i*8+:8] = in_data[i*8+:8];
      end
    end
  end

  assign beat_ready = (in_is_group & need_low & ~have_group) | (write_fire & need_high);
  assign write_next = write_fire ? write_ptr_reg + 6'd1 : write_ptr_reg;

  assign m_rf_wr_valid = write_valid & ~s_quiet;
  assign m_rf_wr_preg = s_pd[group_reg_index*6+:6];
  assign m_rf_wr_group = group[1:0];
  assign m_rf_wr_data = merged;
  assign m_rf_wr_strb = {32{1'b1}};
  assign m_rf_wr_final = 1'b1;
  assign m_written = s_active & (write_ptr_reg == s_groups);
  assign m_empty = (track_count == 6'd0) & (beat_count == 4'd0);

  // STATE
  always @(posedge clk) begin
    if (s_clear) begin
      old_ptr_reg <= 6'd0;
      old_valid_reg <= 32'd0;
      old_fresh_reg <= 1'b0;
      write_ptr_reg <= 6'd0;
      carry_valid_reg <= 1'b0;
    end else begin
      if (old_skip | s_old_taken) begin
        old_ptr_reg <= old_ptr_reg + 6'd1;
      end
      if (s_old_valid) begin
        old_valid_reg[s_old_index[4:0]] <= 1'b1;
      end

      // The buffer answers a cycle after the address, and a word written in that
      // cycle is read stale, so the flag is sampled with the address.
      old_fresh_reg <= old_valid_reg[write_next[4:0]];

      if (write_fire) begin
        write_ptr_reg <= write_ptr_reg + 6'd1;
      end
      if (beat_ready) begin
        carry_valid_reg <= 1'b1;
        carry_tag_reg   <= in_tag;
        carry_data_reg  <= in_data;
      end
    end
  end

  wire unused = &{beat_count, 1'b0};

endmodule
