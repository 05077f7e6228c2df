// Buffer rings, group stages, write buffer and vcompress packer of the shuffle engine.
`include "bv_defs.vh"

module bv_perm_shuffle_path (
    input wire clk,
    input wire rst,
    input wire [3:0] s_running,  // live slots that are not killed
    input wire s_tag_valid,  // a read is sent
    input wire [6:0] s_tag,  // ring read, owner slot, target and ring slot
    input wire s_rd_valid,
    input wire [1023:0] s_rd_data,
    input wire [1:0] s_front,
    input wire s_take_mask,
    input wire s_take_source,
    input wire s_take_old,
    input wire s_take_index,
    input wire s_free_mask,
    input wire s_free_source,
    input wire s_free_old,
    input wire s_free_index,
    input wire s_purge,  // the steps pass over a killed slot
    input wire s_step_valid,
    input wire [1:0] s_step_owner,
    input wire s_step_fresh,
    input wire [5:0] s_step_preg,
    input wire [4:0] s_step_q,  // destination register and group
    input wire [2:0] s_step_pass,
    input wire s_step_first,
    input wire s_step_last,
    input wire [2:0] s_sew,
    input wire [10:0] s_vl,
    input wire [10:0] s_vstart,
    input wire [10:0] s_vlmax,
    input wire s_masked,
    input wire s_compress,
    input wire s_iota,
    input wire s_index16,
    input wire s_index_vector,
    input wire [63:0] s_scalar,
    input wire [2:0] s_front_sew,
    input wire [10:0] s_front_vl,
    input wire [2:0] s_pack_source,
    input wire [6:0] s_pack_fill,
    input wire s_pack_load,
    input wire s_pack_move,
    output wire m_tag_ready,
    output wire m_settled,  // no read in flight
    output wire [1:0] m_resp_owner,
    output wire [2:0] m_source_used,
    output wire [2:0] m_old_used,
    output wire [2:0] m_index_used,
    output wire [1:0] m_source_tail,
    output wire [1:0] m_old_tail,
    output wire [1:0] m_index_tail,
    output wire [3:0] m_mask_filled,
    output wire m_source_filled,  // at the ring head
    output wire m_old_filled,
    output wire m_index_filled,
    output wire m_pack_empty,
    output wire m_pack_moving,
    output wire m_room,
    output wire m_drop_valid,
    output wire [1:0] m_drop_owner,
    output wire m_leave_valid,
    output wire [1:0] m_leave_owner,
    output wire m_wr_valid,
    input wire m_wr_ready,
    output wire [5:0] m_wr_preg,
    output wire [1:0] m_wr_group,
    output wire [255:0] m_wr_data,
    output wire [31:0] m_wr_strb,
    output wire m_wr_final
);

  // READ TAGS
  // The target of each response is one of mask, source, old and index, in that order.
  wire tag_valid;
  wire [6:0] tag_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  bv_fifo #(
      .WIDTH  (7),
      .DEPTH  (8),
      .DEPTH_W(3)
  ) u_tags (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_tag_valid),
      .s_ready(m_tag_ready),
      .s_data (s_tag),
      .m_valid(tag_valid),
      .m_ready(s_rd_valid),
      .m_data (tag_data),
      .m_count(tag_count)
  );
  assign m_settled = ~tag_valid;
  // vcompress reads bypass the rings and leave their flags alone
  wire resp_ring = tag_data[6];
  wire [1:0] resp_owner = tag_data[5:4];
  wire resp_live = s_running[resp_owner];
  wire resp_fills = resp_ring & resp_live;
  wire [1:0] resp_slot = tag_data[1:0];
  wire [3:0] resp_write = s_rd_valid ? (4'd1 << tag_data[3:2]) : 4'd0;
  wire [3:0] resp_fill = resp_write & {resp_fills, resp_fills, resp_fills, resp_live};
  assign m_resp_owner = resp_owner;

  // BUFFER RINGS
  reg [1023:0] mask_reg[0:3];  // one for each slot
  reg [3:0] mask_filled_reg;
  reg [1023:0] source_reg[0:3];
  reg [1023:0] old_reg[0:3];
  reg [1023:0] index_reg[0:3];
  reg [3:0] source_filled_reg;
  reg [3:0] old_filled_reg;
  reg [3:0] index_filled_reg;
  reg [1:0] source_tail_reg;
  reg [1:0] source_head_reg;
  reg [2:0] source_used_reg;
  reg [1:0] old_tail_reg;
  reg [1:0] old_head_reg;
  reg [2:0] old_used_reg;
  reg [1:0] index_tail_reg;
  reg [1:0] index_head_reg;
  reg [2:0] index_used_reg;
  // ring registers each slot holds, so that a killed slot can hand back its share at once
  reg [2:0] source_held_reg[0:3];
  reg [2:0] old_held_reg[0:3];
  reg [2:0] index_held_reg[0:3];
  wire [2:0] purge_source = source_held_reg[s_step_owner];
  wire [2:0] purge_old = old_held_reg[s_step_owner];
  wire [2:0] purge_index = index_held_reg[s_step_owner];

  // slot positions from a head onwards
  function [3:0] span_of;
    input [1:0] head;
    input [2:0] count;
    reg [1:0] offset_in;
    integer i;
    begin
      span_of = 4'd0;
      for (i = 0; i < 4; i = i + 1) begin
        offset_in = i[1:0] - head;
        span_of[i] = ({1'b0, offset_in} < count);
      end
    end
  endfunction
  wire [3:0] purge_source_span = s_purge ? span_of(source_head_reg, purge_source) : 4'd0;
  wire [3:0] purge_old_span = s_purge ? span_of(old_head_reg, purge_old) : 4'd0;
  wire [3:0] purge_index_span = s_purge ? span_of(index_head_reg, purge_index) : 4'd0;

  integer q;
  always @(posedge clk) begin
    if (rst) begin
      mask_filled_reg <= 4'd0;
      source_filled_reg <= 4'd0;
      old_filled_reg <= 4'd0;
      index_filled_reg <= 4'd0;
      source_tail_reg <= 2'd0;
      source_head_reg <= 2'd0;
      source_used_reg <= 3'd0;
      old_tail_reg <= 2'd0;
      old_head_reg <= 2'd0;
      old_used_reg <= 3'd0;
      index_tail_reg <= 2'd0;
      index_head_reg <= 2'd0;
      index_used_reg <= 3'd0;
    end else begin
      if (s_take_mask) mask_filled_reg[s_front] <= 1'b0;
      if (s_free_mask) mask_filled_reg[s_step_owner] <= 1'b0;
      if (resp_fill[0]) mask_filled_reg[resp_owner] <= 1'b1;
      for (q = 0; q < 4; q = q + 1) begin
        if (resp_fill[1] & (resp_slot == q[1:0])) source_filled_reg[q] <= 1'b1;
        if (resp_fill[2] & (resp_slot == q[1:0])) old_filled_reg[q] <= 1'b1;
        if (resp_fill[3] & (resp_slot == q[1:0])) index_filled_reg[q] <= 1'b1;
        if ((s_free_source & (source_head_reg == q[1:0])) | purge_source_span[q])
          source_filled_reg[q] <= 1'b0;
        if ((s_free_old & (old_head_reg == q[1:0])) | purge_old_span[q])
          old_filled_reg[q] <= 1'b0;
        if ((s_free_index & (index_head_reg == q[1:0])) | purge_index_span[q])
          index_filled_reg[q] <= 1'b0;
      end
      if (s_take_source) source_tail_reg <= source_tail_reg + 2'd1;
      source_head_reg <= source_head_reg + {1'b0, s_free_source} +
                         (s_purge ? purge_source[1:0] : 2'd0);
      source_used_reg <= source_used_reg + {2'd0, s_take_source} - {2'd0, s_free_source} -
                         (s_purge ? purge_source : 3'd0);
      if (s_take_old) old_tail_reg <= old_tail_reg + 2'd1;
      old_head_reg <= old_head_reg + {1'b0, s_free_old} + (s_purge ? purge_old[1:0] : 2'd0);
      old_used_reg <= old_used_reg + {2'd0, s_take_old} - {2'd0, s_free_old} -
                      (s_purge ? purge_old : 3'd0);
      if (s_take_index) index_tail_reg <= index_tail_reg + 2'd1;
      index_head_reg <= index_head_reg + {1'b0, s_free_index} +
                        (s_purge ? purge_index[1:0] : 2'd0);
      index_used_reg <= index_used_reg + {2'd0, s_take_index} - {2'd0, s_free_index} -
                        (s_purge ? purge_index : 3'd0);
    end
  end

  always @(posedge clk) begin
    for (q = 0; q < 4; q = q + 1) begin
      if (rst) begin
        source_held_reg[q] <= 3'd0;
        old_held_reg[q] <= 3'd0;
        index_held_reg[q] <= 3'd0;
      end else begin
        source_held_reg[q] <= (s_purge & (s_step_owner == q[1:0])) ? 3'd0 :
            source_held_reg[q] + {2'd0, s_take_source & (s_front == q[1:0])} -
            {2'd0, s_free_source & (s_step_owner == q[1:0])};
        old_held_reg[q] <= (s_purge & (s_step_owner == q[1:0])) ? 3'd0 :
            old_held_reg[q] + {2'd0, s_take_old & (s_front == q[1:0])} -
            {2'd0, s_free_old & (s_step_owner == q[1:0])};
        index_held_reg[q] <= (s_purge & (s_step_owner == q[1:0])) ? 3'd0 :
            index_held_reg[q] + {2'd0, s_take_index & (s_front == q[1:0])} -
            {2'd0, s_free_index & (s_step_owner == q[1:0])};
      end
    end
  end

  assign m_source_used = source_used_reg;
  assign m_old_used = old_used_reg;
  assign m_index_used = index_used_reg;
  assign m_source_tail = source_tail_reg;
  assign m_old_tail = old_tail_reg;
  assign m_index_tail = index_tail_reg;
  assign m_mask_filled = mask_filled_reg;
  assign m_source_filled = source_filled_reg[source_head_reg];
  assign m_old_filled = old_filled_reg[old_head_reg];
  assign m_index_filled = index_filled_reg[index_head_reg];

  // STAGE 1: ELEMENT BITS, INDICES AND OLD BYTES OF THE GROUP
  wire [1:0] step_g = s_step_q[1:0];
  wire [10:0] step_base = {1'b0, s_step_q, 5'd0} >> s_sew;
  wire [1023:0] old_now = old_reg[s_compress ? 2'd0 : old_head_reg];
  wire [1023:0] index_now = index_reg[index_head_reg];
  wire [1023:0] source_now = source_reg[source_head_reg];

  reg [31:0] mask_bits;
  reg [31:0] iota_source_bits;
  wire [1023:0] mask_now = mask_reg[s_step_owner];
  always @(*) begin
    case (s_sew)
      `BV_SEW_8: begin
        mask_bits = mask_now[32*s_step_q+:32];
        iota_source_bits = source_now[32*s_step_q+:32];
      end
      `BV_SEW_16: begin
        mask_bits = {16'd0, mask_now[16*s_step_q+:16]};
        iota_source_bits = {16'd0, source_now[16*s_step_q+:16]};
      end
      `BV_SEW_32: begin
        mask_bits = {24'd0, mask_now[8*s_step_q+:8]};
        iota_source_bits = {24'd0, source_now[8*s_step_q+:8]};
      end
      default: begin
        mask_bits = {28'd0, mask_now[4*s_step_q+:4]};
        iota_source_bits = {28'd0, source_now[4*s_step_q+:4]};
      end
    endcase
  end

  reg [31:0] active;
  reg [10:0] slot_element;
  integer k;
  always @(*) begin
    for (k = 0; k < 32; k = k + 1) begin
      slot_element = step_base + k[10:0];
      active[k] = (k[5:0] < (6'd32 >> s_sew)) & (slot_element >= s_vstart) &
                  (slot_element < s_vl) & (~s_masked | mask_bits[k]) & ~s_compress;
    end
  end

  function [63:0] index_element;
    input [511:0] indices;
    input [4:0] position;
    input [2:0] width;
    begin
      case (width)
        `BV_SEW_8: index_element = {56'd0, indices[8*position+:8]};
        `BV_SEW_16: index_element = {48'd0, indices[16*position+:16]};
        `BV_SEW_32: index_element = {32'd0, indices[32*position[3:0]+:32]};
        default: index_element = indices[64*position[2:0]+:64];
      endcase
    end
  endfunction

  // indices of the group, from the bottom
  reg [511:0] index_slice;
  always @(*) begin
    index_slice = {256'd0, index_now[256*step_g+:256]};
    if (s_index16) begin
      case (s_sew)
        `BV_SEW_8: index_slice = index_now[512*s_step_q[0]+:512];
        `BV_SEW_16: index_slice = {256'd0, index_now[256*s_step_q[1:0]+:256]};
        `BV_SEW_32: index_slice = {384'd0, index_now[128*s_step_q[2:0]+:128]};
        default: index_slice = {448'd0, index_now[64*s_step_q[3:0]+:64]};
      endcase
    end
  end

  // SOURCE ELEMENT OF EACH ELEMENT SLOT
  // An index past VLMAX reads zero.
  reg [31:0] slot_zero;
  reg [351:0] slot_source;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] gather_value;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    for (k = 0; k < 32; k = k + 1) begin
      gather_value = s_index_vector ?
          index_element(index_slice, k[4:0], s_index16 ? `BV_SEW_16 : s_sew) : s_scalar;
      slot_source[11*k+:11] = gather_value[10:0];
      slot_zero[k] = (|gather_value[63:11]) | (gather_value[10:0] >= s_vlmax);
    end
  end

  // ROUTE AND CROSSBAR
  wire route_valid;
  wire s2_valid;
  wire [1:0] s2_owner;
  wire [5:0] s2_preg;
  wire [1:0] s2_group;
  wire s2_final;
  wire [31:0] s2_strobe;
  wire [255:0] crossed;
  bv_perm_route u_route (
      .clk             (clk),
      .rst             (rst),
      .s_valid         (s_step_valid),
      .s_owner         (s_step_owner),
      .s_fresh         (s_step_fresh),
      .s_preg          (s_step_preg),
      .s_group         (step_g),
      .s_pass          (s_step_pass),
      .s_first         (s_step_first),
      .s_last          (s_step_last),
      .s_source_slot   (source_head_reg),
      .s_active        (active),
      .s_iota_bits     (active & iota_source_bits),
      .s_zero          (slot_zero),
      .s_source_element(slot_source),
      .s_old           (old_now[256*step_g+:256]),
      .s_sew           (s_sew),
      .s_iota          (s_iota),
      .s_sources       ({source_reg[3], source_reg[2], source_reg[1], source_reg[0]}),
      .m_route_valid   (route_valid),
      .m_valid         (s2_valid),
      .m_owner         (s2_owner),
      .m_preg          (s2_preg),
      .m_group         (s2_group),
      .m_final         (s2_final),
      .m_strobe        (s2_strobe),
      .m_data          (crossed)
  );

  // WRITE BUFFER
  // Groups of a killed micro-op leave the buffer without a write.
  wire write_valid;
  wire [298:0] write_entry;
  wire [2:0] write_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire write_room;  // steps start only with room, so the buffer is never full at a push
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] write_owner = write_entry[298:297];
  wire write_alive = s_running[write_owner];
  wire write_push = s2_valid & (|s2_strobe) & s_running[s2_owner];
  bv_fifo #(
      .WIDTH  (299),
      .DEPTH  (4),
      .DEPTH_W(2)
  ) u_write (
      .clk    (clk),
      .rst    (rst),
      .s_valid(write_push),
      .s_ready(write_room),
      .s_data ({s2_owner, s2_preg, s2_group, s2_final, s2_strobe, crossed}),
      .m_valid(write_valid),
      .m_ready(m_wr_ready | ~write_alive),
      .m_data (write_entry),
      .m_count(write_count)
  );
  assign m_wr_valid = write_valid & write_alive;
  assign m_wr_preg = write_entry[296:291];
  assign m_wr_group = write_entry[290:289];
  assign m_wr_final = write_entry[288];
  assign m_wr_strb = write_entry[287:256];
  assign m_wr_data = write_entry[255:0];

  // room for every step in flight
  wire [3:0] in_flight = {1'b0, write_count} + {3'd0, route_valid} + {3'd0, s2_valid};
  assign m_room = (in_flight < 4'd4);
  assign m_drop_valid = s2_valid & ~write_push;
  assign m_drop_owner = s2_owner;
  assign m_leave_valid = write_valid & (m_wr_ready | ~write_alive);
  assign m_leave_owner = write_owner;

  // COMPRESS PACKING
  // One selected element moves a cycle, lowest first, into the old register it ranks in,
  // which is then copied out through the group stages.
  reg [127:0] pack_left_reg;
  wire [1023:0] select_mask = mask_reg[s_front];
  reg [127:0] select_window;
  always @(*) begin
    case (s_front_sew)
      `BV_SEW_8: select_window = select_mask[128*s_pack_source+:128];
      `BV_SEW_16: select_window = {64'd0, select_mask[64*s_pack_source+:64]};
      `BV_SEW_32: select_window = {96'd0, select_mask[32*s_pack_source+:32]};
      default: select_window = {112'd0, select_mask[16*s_pack_source+:16]};
    endcase
  end
  // elements of this source register below vl
  wire [10:0] select_base = {1'b0, s_pack_source, 7'd0} >> s_front_sew;
  wire [11:0] select_limit = {1'b0, s_front_vl} - {1'b0, select_base};
  wire [127:0] select_body = select_limit[11] ? 128'd0 :
                             (select_limit[10:7] != 4'd0) ? {128{1'b1}} :
                             ~({128{1'b1}} << select_limit[6:0]);
  wire [127:0] select_bits = select_window & select_body;
  reg [127:0] select_bits_reg;  // ready a cycle ahead of the source data
  integer p;
  // Lowest selected element: the first nonzero byte of the selection, then its first bit.
  // The top bit of a group never decides which bit is lowest.
  /* verilator lint_off UNUSEDSIGNAL */
  function [2:0] first_of_8;
    input [7:0] bits;
    reg [3:0] half;
    reg quarter;
    begin
      half = (|bits[3:0]) ? bits[3:0] : bits[7:4];
      quarter = (|half[1:0]) ? half[0] : half[2];
      first_of_8 = {~|bits[3:0], ~|half[1:0], ~quarter};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [3:0] first_of_16;
    input [15:0] bits;
    reg [7:0] half;
    begin
      half = (|bits[7:0]) ? bits[7:0] : bits[15:8];
      first_of_16 = {~|bits[7:0], first_of_8(half)};
    end
  endfunction

  // A flag per byte of the selection says whether any bit is left in it, so that a move
  // touches one byte only and the loop stays short.
  reg [15:0] pack_bytes_reg;
  wire [3:0] pack_byte = first_of_16(pack_bytes_reg);
  wire [7:0] pack_bits = pack_left_reg[8*pack_byte+:8];
  wire [6:0] pack_from = {pack_byte, first_of_8(pack_bits)};
  wire [7:0] pack_bits_left = pack_bits & (pack_bits - 8'd1);
  assign m_pack_empty = ~|pack_bytes_reg;

  // The element is picked in one cycle and moved in the next.
  reg pack_moving_reg;
  reg [6:0] pack_from_reg;
  reg [6:0] pack_to_reg;
  reg [63:0] pack_value;
  always @(*) begin
    case (s_front_sew)
      `BV_SEW_8: pack_value = {56'd0, source_reg[0][8*pack_from_reg+:8]};
      `BV_SEW_16: pack_value = {48'd0, source_reg[0][16*pack_from_reg[5:0]+:16]};
      `BV_SEW_32: pack_value = {32'd0, source_reg[0][32*pack_from_reg[4:0]+:32]};
      default: pack_value = source_reg[0][64*pack_from_reg[3:0]+:64];
    endcase
  end
  reg [127:0] pack_enable;
  always @(*) begin
    case (s_front_sew)
      `BV_SEW_8: pack_enable = 128'h1 << pack_to_reg;
      `BV_SEW_16: pack_enable = 128'h3 << {pack_to_reg[5:0], 1'b0};
      `BV_SEW_32: pack_enable = 128'hf << {pack_to_reg[4:0], 2'b00};
      default: pack_enable = 128'hff << {pack_to_reg[3:0], 3'b000};
    endcase
  end
  // the element repeated at its width, so that the byte enables place it
  reg [1023:0] pack_data;
  always @(*) begin
    case (s_front_sew)
      `BV_SEW_8: pack_data = {128{pack_value[7:0]}};
      `BV_SEW_16: pack_data = {64{pack_value[15:0]}};
      `BV_SEW_32: pack_data = {32{pack_value[31:0]}};
      default: pack_data = {16{pack_value}};
    endcase
  end
  assign m_pack_moving = pack_moving_reg;

  // The selection is loaded before each pass, so it needs no clearing between micro-ops.
  always @(posedge clk) begin
    if (s_pack_load) begin
      pack_left_reg <= select_bits_reg;
      for (p = 0; p < 16; p = p + 1) pack_bytes_reg[p] <= |select_bits_reg[8*p+:8];
    end else if (s_pack_move) begin
      pack_left_reg[8*pack_byte+:8] <= pack_bits_left;
      pack_bytes_reg[pack_byte] <= |pack_bits_left;
    end
  end

  // BUFFER WRITES
  always @(posedge clk) begin
    pack_moving_reg <= s_pack_move & ~rst;
    select_bits_reg <= select_bits;
    pack_from_reg <= pack_from;
    pack_to_reg <= s_pack_fill;
    if (resp_write[0]) mask_reg[resp_owner] <= s_rd_data;
    if (resp_write[1]) source_reg[resp_slot] <= s_rd_data;
    if (resp_write[2]) old_reg[resp_slot] <= s_rd_data;
    if (resp_write[3]) index_reg[resp_slot] <= s_rd_data;
    for (q = 0; q < 128; q = q + 1) begin
      if (pack_moving_reg & pack_enable[q]) old_reg[0][8*q+:8] <= pack_data[8*q+:8];
    end
  end

endmodule
