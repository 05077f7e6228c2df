// Gather, slide, compress and iota engine of the permute unit, one destination group a cycle.
`include "bv_defs.vh"

module bv_perm_shuffle (
    input wire clk,
    input wire rst,
    input wire s_uop_valid,
    output wire s_uop_ready,
    input wire [`BV_UOP_W-1:0] s_uop,
    input wire s_kill,
    input wire [31:0] s_kill_mask,
    output wire m_rd_valid,
    input wire m_rd_ready,
    output wire [5:0] m_rd_preg,
    output wire [1:0] m_rd_group,
    output wire m_rd_zero,
    output wire m_rd_whole,
    input wire s_rd_valid,
    input wire [255:0] s_rd_data,
    input wire [767:0] s_rd_upper,
    output wire m_wr_valid,
    input wire m_wr_ready,
    output wire [5:0] m_wr_preg,
    output wire [1:0] m_wr_group,
    output wire [255:0] m_wr_data,
    output wire [31:0] m_wr_strb,
    output wire m_wr_final,
    output wire m_rdone_valid,
    output wire [4:0] m_rdone_rob,
    output wire m_done_valid,
    output wire [4:0] m_done_rob,
    output wire m_busy
);

  // READ STATES
  localparam [2:0] ST_MASK = 3'd0;  // v0, or the vcompress selection
  localparam [2:0] ST_AUX = 3'd1;  // viota mask source
  localparam [2:0] ST_SOURCE = 3'd2;  // vs2 register of the next pass
  localparam [2:0] ST_OLD = 3'd3;  // old destination register
  localparam [2:0] ST_INDEX = 3'd4;  // index registers of one destination register
  localparam [2:0] ST_PACK = 3'd5;  // vcompress, one element a cycle
  localparam [2:0] ST_WRITE = 3'd6;  // vcompress, the four groups of the packed register
  localparam [2:0] ST_DONE = 3'd7;

  // read targets
  localparam [1:0] TO_MASK = 2'd0;
  localparam [1:0] TO_SOURCE = 2'd1;
  localparam [1:0] TO_OLD = 2'd2;
  localparam [1:0] TO_INDEX = 2'd3;

  // byte choices of the crossbar
  localparam [1:0] PICK_OLD = 2'd0;
  localparam [1:0] PICK_SOURCE = 2'd1;
  localparam [1:0] PICK_INSERT = 2'd2;
  localparam [1:0] PICK_ZERO = 2'd3;

  function [5:0] list_entry;
    input [`BV_PLIST_W-1:0] list;
    input [2:0] index;
    begin
      list_entry = list[6*index+:6];
    end
  endfunction

  reg busy_reg;
  reg killed_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BV_UOP_W-1:0] uop_reg;  // rename and memory fields unused here
  /* verilator lint_on UNUSEDSIGNAL */

  wire [2:0] sew = uop_reg[`BV_UOP_SEW];
  wire [2:0] lmul = uop_reg[`BV_UOP_LMUL];
  wire [10:0] vl = uop_reg[`BV_UOP_VL];
  wire [10:0] vstart = uop_reg[`BV_UOP_VSTART];
  wire masked = ~uop_reg[`BV_VM];
  wire [4:0] rob = uop_reg[`BV_UOP_ROB];
  wire [2:0] funct3 = uop_reg[`BV_FUNCT3];
  wire [5:0] funct6 = uop_reg[`BV_FUNCT6];
  wire [63:0] scalar = uop_reg[`BV_UOP_SCALAR];
  wire cur_killed = s_kill & s_kill_mask[rob];
  wire live = busy_reg & ~killed_reg & ~cur_killed;

  // OPERATION
  wire gather = (funct6 == `BV_F6_VRGATHER) | ((funct6 == `BV_F6_VRGATHEREI16) &
                                               (funct3 == `BV_OPIVV));
  wire compress = (funct3 == `BV_OPMVV) & (funct6 == `BV_F6_VCOMPRESS);
  wire iota = (funct3 == `BV_OPMVV) & (funct6 == `BV_F6_VMUNARY0);
  wire index_vector = gather & (funct3 == `BV_OPIVV);
  wire index16 = index_vector & (funct6 == `BV_F6_VRGATHEREI16);
  wire slide = ~gather & ~compress & ~iota;
  wire down = slide & funct6[0];
  wire up = slide & ~funct6[0];
  wire one = (funct3 == `BV_OPMVX) | (funct3 == `BV_OPFVF);

  // GROUP SHAPE
  // A register holds 128 >> SEW elements at every LMUL. Fractional groups use one register.
  wire [2:0] last_reg = (lmul == `BV_LMUL_2) ? 3'd1 : (lmul == `BV_LMUL_4) ? 3'd3 :
                        (lmul == `BV_LMUL_8) ? 3'd7 : 3'd0;
  wire [2:0] element_shift = 3'd7 - sew;
  wire [7:0] register_elements = 8'd128 >> sew;
  wire [10:0] vlmax = ((lmul == `BV_LMUL_F2) ? 11'd64 : (lmul == `BV_LMUL_F4) ? 11'd32 :
                       (lmul == `BV_LMUL_F8) ? 11'd16 : ({last_reg, 7'd0} + 11'd128)) >> sew;

  // Offsets past 2047 act like 2047, which is past every VLMAX.
  wire [11:0] offset = one ? 12'd1 : (|scalar[63:11]) ? 12'd2047 : {1'b0, scalar[10:0]};

  // PASSES
  // A scalar-index gather passes over the one register that holds its element. Every other
  // operation passes over all source registers, and viota once over its mask source.
  wire scalar_inside = ~|scalar[63:11] & (scalar[10:0] < vlmax);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] scalar_shifted = scalar[10:0] >> element_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] pass_first = (gather & ~index_vector & scalar_inside) ? scalar_shifted[2:0] : 3'd0;
  wire [2:0] pass_last = (gather & ~index_vector) ? pass_first : iota ? 3'd0 : last_reg;

  // Index register that holds the indices of destination group q (register q / 4, group q % 4).
  function [2:0] index_of;
    input [4:0] q;
    input wide;
    input [2:0] width;
    begin
      index_of = wide ? (q >> (width + 3'd1)) : q[4:2];
    end
  endfunction

  // Last destination group that uses its index register: vrgather.vv takes one register per
  // destination register, and vrgatherei16 one per 2, 4, 8 or 16 groups as SEW grows.
  function index_end;
    input [4:0] q;
    input wide;
    input [2:0] width;
    begin
      index_end = wide ? (index_of(q + 5'd1, 1'b1, width) != index_of(q, 1'b1, width)) :
                         (q[1:0] == 2'd3);
    end
  endfunction

  // BUFFER RINGS
  // Reads land in rings of whole registers: two source registers, so that the next pass is
  // read during this one, and four old and four index registers, enough to cover the read
  // latency at one group a cycle. A slot is taken when its read is sent, filled when the
  // data arrives, and freed by the route stage after the last group that needs it.
  reg [1023:0] mask_reg;
  reg mask_filled_reg;
  reg [1023:0] source_reg[0:1];
  reg [1023:0] old_reg[0:3];
  reg [1023:0] index_reg[0:3];
  reg [1:0] source_filled_reg;
  reg [3:0] old_filled_reg;
  reg [3:0] index_filled_reg;
  reg source_tail_reg;
  reg source_head_reg;
  reg [1:0] source_used_reg;
  reg [1:0] old_tail_reg;
  reg [1:0] old_head_reg;
  reg [2:0] old_used_reg;
  reg [1:0] index_tail_reg;
  reg [1:0] index_head_reg;
  reg [2:0] index_used_reg;

  // READ PROGRAM
  reg [2:0] state_reg;
  reg [2:0] read_pass_reg;  // passes sent so far
  reg [2:0] read_dest_reg;
  reg [2:0] read_index_reg;  // next index register of the pass
  reg read_index_left_reg;  // index registers remain in this pass

  wire [`BV_PLIST_W-1:0] pd_list = uop_reg[`BV_UOP_PD];
  wire [`BV_PLIST_W-1:0] pold_list = uop_reg[`BV_UOP_POLD];
  wire [`BV_PLIST_W-1:0] p1_list = uop_reg[`BV_UOP_P1];
  wire [`BV_PLIST_W-1:0] p2_list = uop_reg[`BV_UOP_P2];
  wire [7:0] zold_tags = uop_reg[`BV_UOP_ZOLD];
  wire [7:0] z1_tags = uop_reg[`BV_UOP_Z1];
  wire [7:0] z2_tags = uop_reg[`BV_UOP_Z2];

  wire [2:0] read_source = pass_first + read_pass_reg;
  wire read_first_pass = (read_pass_reg == 3'd0);
  wire read_last_pass = (read_source == pass_last);
  wire [2:0] dest_index_last = index_of({read_dest_reg, 2'b11}, index16, sew);

  // compress
  reg [2:0] pack_dest_reg;
  reg [2:0] pack_source_reg;
  reg [1:0] pack_group_reg;
  reg pack_started_reg;
  reg pack_done_reg;
  reg [1:0] read_count_reg;  // 1 once the source read is sent

  wire tag_ready;
  wire settled;
  reg read_want;
  reg read_skip;
  reg [5:0] rd_preg;
  reg rd_zero;
  reg [1:0] rd_target;
  reg [1:0] rd_slot;
  always @(*) begin
    read_want = 1'b0;
    read_skip = 1'b0;
    rd_preg = uop_reg[`BV_UOP_PM];
    rd_zero = uop_reg[`BV_UOP_ZM];
    rd_target = TO_MASK;
    rd_slot = 2'd0;
    case (state_reg)
      ST_MASK: begin
        read_want = masked | compress;
        read_skip = ~read_want;
        if (compress) begin
          rd_preg = list_entry(p1_list, 3'd0);
          rd_zero = z1_tags[0];
        end
      end
      ST_AUX: begin
        read_want = iota & (source_used_reg != 2'd2);
        read_skip = ~iota;
        rd_preg = list_entry(p2_list, 3'd0);
        rd_zero = z2_tags[0];
        rd_target = TO_SOURCE;
        rd_slot = {1'b0, source_tail_reg};
      end
      ST_SOURCE: begin
        if (compress) begin
          read_want = (read_count_reg == 2'd0);
          rd_preg = list_entry(p2_list, pack_source_reg);
          rd_zero = z2_tags[pack_source_reg];
          rd_slot = 2'd0;
        end else begin
          read_want = (source_used_reg != 2'd2);
          rd_preg = list_entry(p2_list, read_source);
          rd_zero = z2_tags[read_source];
          rd_slot = {1'b0, source_tail_reg};
        end
        rd_target = TO_SOURCE;
      end
      ST_OLD: begin
        if (compress) begin
          read_want = 1'b1;
          rd_preg = list_entry(pold_list, pack_dest_reg);
          rd_zero = zold_tags[pack_dest_reg];
          rd_slot = 2'd0;
        end else begin
          read_want = read_first_pass & (old_used_reg != 3'd4);
          read_skip = ~read_first_pass;
          rd_preg = list_entry(pold_list, read_dest_reg);
          rd_zero = zold_tags[read_dest_reg];
          rd_slot = old_tail_reg;
        end
        rd_target = TO_OLD;
      end
      ST_INDEX: begin
        read_want = index_vector & read_index_left_reg & (read_index_reg <= dest_index_last) &
                    (index_used_reg != 3'd4);
        read_skip = ~index_vector | ~read_index_left_reg | (read_index_reg > dest_index_last);
        rd_preg = list_entry(p1_list, read_index_reg);
        rd_zero = z1_tags[read_index_reg];
        rd_target = TO_INDEX;
        rd_slot = index_tail_reg;
      end
      default: ;
    endcase
  end

  wire tag_valid;
  wire [3:0] tag_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  assign m_rd_valid = live & read_want & tag_ready;
  assign m_rd_preg = rd_preg;
  assign m_rd_group = 2'd0;
  assign m_rd_zero = rd_zero;
  assign m_rd_whole = 1'b1;
  wire rd_fire = m_rd_valid & m_rd_ready;

  bv_fifo #(
      .WIDTH  (4),
      .DEPTH  (8),
      .DEPTH_W(3)
  ) u_tags (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rd_fire),
      .s_ready(tag_ready),
      .s_data ({rd_target, rd_slot}),
      .m_valid(tag_valid),
      .m_ready(s_rd_valid),
      .m_data (tag_data),
      .m_count(tag_count)
  );
  assign settled = ~tag_valid;
  wire [1:0] resp_target = tag_data[3:2];
  wire [1:0] resp_slot = tag_data[1:0];
  wire [1023:0] resp_data = {s_rd_upper, s_rd_data};

  // GROUP STEPS
  // A step routes one destination group in one pass. Its old, index and source data must be
  // in their rings, and a step starts only while the write buffer has room for every step
  // in flight, so the stages below never stall.
  reg [2:0] step_pass_reg;  // passes routed so far
  reg [4:0] step_group_reg;  // destination register and group
  reg steps_done_reg;
  wire [2:0] step_source = pass_first + step_pass_reg;
  wire step_first = (step_pass_reg == 3'd0);
  wire step_last = (step_source == pass_last);
  wire step_pass_end = (step_group_reg == {last_reg, 2'b11});
  wire step_index_end = step_pass_end | index_end(step_group_reg, index16, sew);

  reg s1_valid_reg;
  reg s2_valid_reg;
  wire [2:0] write_count;
  wire [3:0] in_flight = {1'b0, write_count} + {3'd0, s1_valid_reg} + {3'd0, s2_valid_reg};
  wire room = (in_flight < 4'd4);

  wire route_ready = ~steps_done_reg & ~compress & (~masked | mask_filled_reg) &
                     source_filled_reg[source_head_reg] &
                     (~step_first | old_filled_reg[old_head_reg]) &
                     (~index_vector | index_filled_reg[index_head_reg]);
  wire copy_ready = compress & (state_reg == ST_WRITE) & settled;
  wire step_go = live & room & (route_ready | copy_ready);
  wire route_go = step_go & ~compress;

  // STAGE 1: ELEMENT BITS, INDICES AND OLD BYTES OF THE GROUP
  wire [4:0] step_q = compress ? {pack_dest_reg, pack_group_reg} : step_group_reg;
  wire [1:0] step_g = step_q[1:0];
  wire [10:0] step_base = {1'b0, step_q, 5'd0} >> sew;
  wire [1023:0] old_now = old_reg[compress ? 2'd0 : old_head_reg];
  wire [1023:0] index_now = index_reg[index_head_reg];
  wire [1023:0] source_now = source_reg[source_head_reg];

  reg [31:0] mask_bits;
  reg [31:0] iota_source_bits;
  always @(*) begin
    case (sew)
      `BV_SEW_8: begin
        mask_bits = mask_reg[32*step_q+:32];
        iota_source_bits = source_now[32*step_q+:32];
      end
      `BV_SEW_16: begin
        mask_bits = {16'd0, mask_reg[16*step_q+:16]};
        iota_source_bits = {16'd0, source_now[16*step_q+:16]};
      end
      `BV_SEW_32: begin
        mask_bits = {24'd0, mask_reg[8*step_q+:8]};
        iota_source_bits = {24'd0, source_now[8*step_q+:8]};
      end
      default: begin
        mask_bits = {28'd0, mask_reg[4*step_q+:4]};
        iota_source_bits = {28'd0, source_now[4*step_q+:4]};
      end
    endcase
  end

  reg [31:0] active;
  reg [10:0] slot_element;
  integer k;
  always @(*) begin
    for (k = 0; k < 32; k = k + 1) begin
      slot_element = step_base + k[10:0];
      active[k] = (k[5:0] < (6'd32 >> sew)) & (slot_element >= vstart) & (slot_element < vl) &
                  (~masked | mask_bits[k]) & ~compress;
    end
  end

  // indices of the group, from the bottom
  reg [511:0] index_slice;
  always @(*) begin
    index_slice = {256'd0, index_now[256*step_g+:256]};
    if (index16) begin
      case (sew)
        `BV_SEW_8: index_slice = index_now[512*step_q[0]+:512];
        `BV_SEW_16: index_slice = {256'd0, index_now[256*step_q[1:0]+:256]};
        `BV_SEW_32: index_slice = {384'd0, index_now[128*step_q[2:0]+:128]};
        default: index_slice = {448'd0, index_now[64*step_q[3:0]+:64]};
      endcase
    end
  end

  reg [4:0] s1_q_reg;
  reg [10:0] s1_base_reg;
  reg [2:0] s1_pass_reg;
  reg s1_first_reg;
  reg s1_last_reg;
  reg s1_source_reg;
  reg [31:0] s1_active_reg;
  reg [31:0] s1_iota_reg;
  reg [511:0] s1_index_reg;
  reg [255:0] s1_old_reg;
  always @(posedge clk) begin
    s1_q_reg <= step_q;
    s1_base_reg <= step_base;
    s1_pass_reg <= compress ? 3'd0 : step_source;
    s1_first_reg <= compress | step_first;
    s1_last_reg <= compress | step_last;
    s1_source_reg <= source_head_reg;
    s1_active_reg <= active;
    s1_iota_reg <= active & iota_source_bits;
    s1_index_reg <= index_slice;
    s1_old_reg <= old_now[256*step_g+:256];
  end

  // STAGE 2: BYTE ROUTES
  // Each destination byte takes a source byte, the scalar, a zero or its old value. The first
  // pass writes every byte, later passes only the bytes whose source lies in their register.
  // A group is final in the last pass, or earlier once none of its bytes waits for a later one.
  reg [63:0] insert_value;
  always @(*) begin
    insert_value = scalar;
    if ((funct3 == `BV_OPFVF) & (sew == `BV_SEW_32) & ~&scalar[63:32]) insert_value = 64'h7fc00000;
    if ((funct3 == `BV_OPFVF) & (sew == `BV_SEW_16) & ~&scalar[63:16]) insert_value = 64'h7e00;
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

  // iota counts: a parallel prefix over the group's bits on top of the count carried in
  reg [10:0] iota_base_reg;
  reg [255:0] iota_sums;  // inclusive count of each element slot, 8 bits a slot
  integer level;
  integer j;
  always @(*) begin
    for (j = 0; j < 32; j = j + 1) iota_sums[8*j+:8] = {7'd0, s1_iota_reg[j]};
    for (level = 0; level < 5; level = level + 1) begin
      for (j = 31; j >= 0; j = j - 1) begin
        if (j >= (1 << level)) begin
          iota_sums[8*j+:8] = iota_sums[8*j+:8] + iota_sums[8*(j-(1<<level))+:8];
        end
      end
    end
  end

  reg [63:0] value;
  reg [11:0] source_element;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [14:0] source_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [10:0] element;
  reg [10:0] iota_value;
  reg [4:0] local_element;
  reg [4:0] slot;
  reg [2:0] byte_lane;
  reg zero;
  reg insert;
  reg reach;
  reg hit;
  reg [31:0] pending;
  reg [63:0] route_pick;
  reg [223:0] route_address;
  reg [31:0] route_strobe;
  reg [255:0] route_insert;
  integer b;
  always @(*) begin
    for (b = 0; b < 32; b = b + 1) begin
      local_element = b[4:0] >> sew;
      byte_lane = b[2:0] & ~(3'b111 << sew);
      element = s1_base_reg + {6'd0, local_element};
      value = index_vector ? index_element(s1_index_reg, local_element,
                                           index16 ? `BV_SEW_16 : sew) : scalar;
      zero = 1'b0;
      insert = 1'b0;
      reach = 1'b1;
      if (gather) begin
        zero = (|value[63:11]) | (value[10:0] >= vlmax);
        source_element = {1'b0, value[10:0]};
      end else if (down) begin
        source_element = {1'b0, element} + offset;
        zero = ~one & (source_element >= {1'b0, vlmax});
        insert = one & (element == vl - 11'd1);
      end else begin
        source_element = {1'b0, element} - offset;
        insert = one & (element == 11'd0);
        reach = ({1'b0, element} >= offset) | insert;
      end
      if (iota) begin
        zero = 1'b0;
        insert = 1'b1;
        reach = 1'b1;
      end
      source_byte = {source_element, 3'd0} >> (3'd3 - sew);
      hit = ~zero & ~insert & (source_byte[9:7] == s1_pass_reg);
      pending[b] = s1_active_reg[local_element] & reach & ~zero & ~insert &
                   (source_byte[9:7] > s1_pass_reg);
      route_address[7*b+:7] = source_byte[6:0] | {4'd0, byte_lane};
      route_pick[2*b+:2] = PICK_OLD;
      if (s1_active_reg[local_element] & reach) begin
        if (insert) route_pick[2*b+:2] = PICK_INSERT;
        else if (zero) route_pick[2*b+:2] = PICK_ZERO;
        else if (hit) route_pick[2*b+:2] = PICK_SOURCE;
      end
      route_strobe[b] = s1_first_reg | (s1_active_reg[local_element] & reach & hit);
      slot = b[4:0] >> sew;
      iota_value = iota_base_reg + {3'd0, iota_sums[8*slot+:8]} - {10'd0, s1_iota_reg[slot]};
      route_insert[8*b+:8] = iota ? ((byte_lane == 3'd0) ? iota_value[7:0] :
                                     (byte_lane == 3'd1) ? {5'd0, iota_value[10:8]} : 8'd0) :
                                    insert_value[8*byte_lane+:8];
    end
  end

  reg [4:0] s2_q_reg;
  reg s2_source_reg;
  reg s2_final_reg;
  reg s2_write_reg;
  reg [63:0] s2_pick_reg;
  reg [223:0] s2_address_reg;
  reg [31:0] s2_strobe_reg;
  reg [255:0] s2_insert_reg;
  reg [255:0] s2_old_reg;
  always @(posedge clk) begin
    s2_q_reg <= s1_q_reg;
    s2_source_reg <= s1_source_reg;
    s2_final_reg <= s1_last_reg | ~|pending;
    s2_write_reg <= |route_strobe;
    s2_pick_reg <= route_pick;
    s2_address_reg <= route_address;
    s2_strobe_reg <= route_strobe;
    s2_insert_reg <= route_insert;
    s2_old_reg <= s1_old_reg;
  end

  // STAGE 3: BYTE CROSSBAR
  wire [1023:0] crossbar_source = source_reg[s2_source_reg];
  reg [255:0] crossed;
  integer c;
  always @(*) begin
    for (c = 0; c < 32; c = c + 1) begin
      case (s2_pick_reg[2*c+:2])
        PICK_SOURCE: crossed[8*c+:8] = crossbar_source[8*s2_address_reg[7*c+:7]+:8];
        PICK_INSERT: crossed[8*c+:8] = s2_insert_reg[8*c+:8];
        PICK_ZERO: crossed[8*c+:8] = 8'd0;
        default: crossed[8*c+:8] = s2_old_reg[8*c+:8];
      endcase
    end
  end

  // WRITE BUFFER
  wire write_valid;
  wire [296:0] write_entry;
  wire write_push = s2_valid_reg & s2_write_reg & ~killed_reg;
  bv_fifo #(
      .WIDTH  (297),
      .DEPTH  (4),
      .DEPTH_W(2)
  ) u_write (
      .clk    (clk),
      .rst    (rst),
      .s_valid(write_push),
      .s_ready(),
      .s_data ({list_entry(pd_list, s2_q_reg[4:2]), s2_q_reg[1:0], s2_final_reg, s2_strobe_reg,
                crossed}),
      .m_valid(write_valid),
      .m_ready(m_wr_ready | killed_reg),
      .m_data (write_entry),
      .m_count(write_count)
  );
  assign m_wr_valid = write_valid & live;
  assign m_wr_preg = write_entry[296:291];
  assign m_wr_group = write_entry[290:289];
  assign m_wr_final = write_entry[288];
  assign m_wr_strb = write_entry[287:256];
  assign m_wr_data = write_entry[255:0];

  // COMPRESS PACKING
  // One selected element moves a cycle, lowest first, into the old register it ranks in,
  // which is then copied out through the group stages.
  reg [10:0] pack_count_reg;
  reg [127:0] pack_left_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1023:0] select_window = mask_reg >> ({8'd0, pack_source_reg} << element_shift);
  /* verilator lint_on UNUSEDSIGNAL */
  reg [127:0] select_bits;
  reg [10:0] select_element;
  integer p;
  always @(*) begin
    for (p = 0; p < 128; p = p + 1) begin
      select_element = ({8'd0, pack_source_reg} << element_shift) + p[10:0];
      select_bits[p] = select_window[p] & (p < register_elements) & (select_element < vl);
    end
  end
  wire [127:0] pack_lowest = pack_left_reg & (~pack_left_reg + 128'd1);
  reg [6:0] pack_from;
  always @(*) begin
    pack_from = 7'd0;
    for (p = 0; p < 128; p = p + 1) begin
      pack_from = pack_from | ({7{pack_lowest[p]}} & p[6:0]);
    end
  end
  reg [63:0] pack_value;
  always @(*) begin
    case (sew)
      `BV_SEW_8: pack_value = {56'd0, source_reg[0][8*pack_from+:8]};
      `BV_SEW_16: pack_value = {48'd0, source_reg[0][16*pack_from[5:0]+:16]};
      `BV_SEW_32: pack_value = {32'd0, source_reg[0][32*pack_from[4:0]+:32]};
      default: pack_value = source_reg[0][64*pack_from[3:0]+:64];
    endcase
  end
  wire [10:0] pack_dest_base = {1'b0, pack_dest_reg, 7'd0} >> sew;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] pack_local_wide = pack_count_reg - pack_dest_base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] pack_local = pack_local_wide[7:0];
  wire pack_full = (pack_local == register_elements);
  wire pack_empty = (pack_left_reg == 128'd0);
  wire [10:0] next_pass_base = ({8'd0, pack_source_reg} + 11'd1) << element_shift;
  wire pack_sources_done = (pack_source_reg == last_reg) | (next_pass_base >= vl);
  wire pack_step = live & (state_reg == ST_PACK) & settled;
  wire pack_move = pack_step & ~pack_empty & ~pack_full;
  reg [127:0] pack_enable;
  always @(*) begin
    case (sew)
      `BV_SEW_8: pack_enable = 128'h1 << pack_local[6:0];
      `BV_SEW_16: pack_enable = 128'h3 << {pack_local[5:0], 1'b0};
      `BV_SEW_32: pack_enable = 128'hf << {pack_local[4:0], 2'b00};
      default: pack_enable = 128'hff << {pack_local[3:0], 3'b000};
    endcase
  end
  // the element repeated at its width, so that the byte enables place it
  reg [1023:0] pack_data;
  always @(*) begin
    case (sew)
      `BV_SEW_8: pack_data = {128{pack_value[7:0]}};
      `BV_SEW_16: pack_data = {64{pack_value[15:0]}};
      `BV_SEW_32: pack_data = {32{pack_value[31:0]}};
      default: pack_data = {16{pack_value}};
    endcase
  end

  // BUFFER WRITES
  integer q;
  always @(posedge clk) begin
    if (s_rd_valid & (resp_target == TO_MASK)) mask_reg <= resp_data;
    if (s_rd_valid & (resp_target == TO_SOURCE)) source_reg[resp_slot[0]] <= resp_data;
    if (s_rd_valid & (resp_target == TO_OLD)) old_reg[resp_slot] <= resp_data;
    if (s_rd_valid & (resp_target == TO_INDEX)) index_reg[resp_slot] <= resp_data;
    for (q = 0; q < 128; q = q + 1) begin
      if (pack_move & pack_enable[q]) old_reg[0][8*q+:8] <= pack_data[8*q+:8];
    end
  end

  // READ PROGRAM STEPS
  wire read_done = rd_fire | read_skip;
  reg [2:0] state_next;
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_MASK: if (read_done) state_next = compress ? ST_OLD : ST_AUX;
      ST_AUX: if (read_done) state_next = iota ? ST_OLD : ST_SOURCE;
      ST_SOURCE: begin
        if (compress) begin
          if (settled & ~rd_fire & (read_count_reg != 2'd0)) state_next = ST_PACK;
        end else if (read_done) begin
          state_next = ST_OLD;
        end
      end
      ST_OLD: begin
        if (compress) begin
          if (rd_fire) state_next = pack_done_reg ? ST_WRITE :
                                    pack_started_reg ? ST_PACK : ST_SOURCE;
        end else if (read_done) begin
          state_next = ST_INDEX;
        end
      end
      ST_INDEX: begin
        if (read_skip) begin
          if (read_dest_reg != last_reg) state_next = ST_OLD;
          else if (read_last_pass | iota) state_next = ST_DONE;
          else state_next = ST_SOURCE;
        end
      end
      ST_PACK: begin
        if (pack_step & pack_empty & ~pack_sources_done) state_next = ST_SOURCE;
        else if (pack_step & (pack_empty | pack_full)) state_next = ST_WRITE;
      end
      ST_WRITE: begin
        if (step_go & (pack_group_reg == 2'd3))
          state_next = (pack_dest_reg == last_reg) ? ST_DONE : ST_OLD;
      end
      default: ;
    endcase
  end

  // COMPLETION
  wire drained = ~s1_valid_reg & ~s2_valid_reg & ~write_valid;
  reg rdone_sent_reg;
  wire reads_back = (state_reg == ST_DONE) & settled;
  wire rdone_now = live & reads_back & ~rdone_sent_reg;
  wire steps_finished = compress ? (state_reg == ST_DONE) : steps_done_reg;
  wire done_now = live & (rdone_sent_reg | rdone_now) & steps_finished & drained;
  wire accept = s_uop_valid & s_uop_ready;
  wire accept_live = accept & ~(s_kill & s_kill_mask[s_uop[`BV_UOP_ROB]]);

  // ring moves
  wire take_source = rd_fire & (rd_target == TO_SOURCE) & ~compress;
  wire take_old = rd_fire & (rd_target == TO_OLD) & ~compress;
  wire take_index = rd_fire & (rd_target == TO_INDEX);
  wire free_source = route_go & step_pass_end;
  wire free_old = route_go & step_first & (step_group_reg[1:0] == 2'd3);
  wire free_index = route_go & index_vector & step_index_end;

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      killed_reg <= 1'b0;
      state_reg <= ST_DONE;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      steps_done_reg <= 1'b1;
      rdone_sent_reg <= 1'b0;
    end else if (accept_live) begin
      busy_reg <= 1'b1;
      killed_reg <= 1'b0;
      state_reg <= ST_MASK;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      steps_done_reg <= 1'b0;
      rdone_sent_reg <= 1'b0;
    end else if (busy_reg & (killed_reg | cur_killed)) begin
      // kill: stop, then wait for the reads in flight and empty the write buffer
      killed_reg <= 1'b1;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      state_reg <= ST_DONE;
      if (killed_reg & settled & ~s_rd_valid & ~write_valid) begin
        busy_reg   <= 1'b0;
        killed_reg <= 1'b0;
      end
    end else if (busy_reg) begin
      state_reg <= state_next;
      s1_valid_reg <= step_go;
      s2_valid_reg <= s1_valid_reg;
      if (route_go & step_pass_end & step_last) steps_done_reg <= 1'b1;
      if (rdone_now) rdone_sent_reg <= 1'b1;
      if (done_now) busy_reg <= 1'b0;
    end
  end

  // PROGRAM COUNTERS
  always @(posedge clk) begin
    if (accept) begin
      read_pass_reg <= 3'd0;
      read_dest_reg <= 3'd0;
      read_index_reg <= 3'd0;
      read_index_left_reg <= 1'b1;
      read_count_reg <= 2'd0;
      step_pass_reg <= 3'd0;
      step_group_reg <= 5'd0;
      iota_base_reg <= 11'd0;
      pack_dest_reg <= 3'd0;
      pack_source_reg <= 3'd0;
      pack_group_reg <= 2'd0;
      pack_started_reg <= 1'b0;
      pack_done_reg <= 1'b0;
      pack_count_reg <= 11'd0;
      pack_left_reg <= 128'd0;
      mask_filled_reg <= 1'b0;
      source_filled_reg <= 2'd0;
      old_filled_reg <= 4'd0;
      index_filled_reg <= 4'd0;
      source_tail_reg <= 1'b0;
      source_head_reg <= 1'b0;
      source_used_reg <= 2'd0;
      old_tail_reg <= 2'd0;
      old_head_reg <= 2'd0;
      old_used_reg <= 3'd0;
      index_tail_reg <= 2'd0;
      index_head_reg <= 2'd0;
      index_used_reg <= 3'd0;
    end else begin
      // read program
      if (busy_reg & ~killed_reg) begin
        if ((state_reg == ST_INDEX) & take_index) read_index_reg <= read_index_reg + 3'd1;
        if ((state_reg == ST_INDEX) & take_index & (read_index_reg == 3'd7))
          read_index_left_reg <= 1'b0;
        if ((state_reg == ST_INDEX) & read_skip & (read_dest_reg != last_reg))
          read_dest_reg <= read_dest_reg + 3'd1;
        if ((state_reg == ST_INDEX) & read_skip & (read_dest_reg == last_reg)) begin
          read_dest_reg <= 3'd0;
          read_index_reg <= 3'd0;
          read_index_left_reg <= 1'b1;
          read_pass_reg <= read_pass_reg + 3'd1;
        end
      end

      // buffer rings
      if (s_rd_valid & (resp_target == TO_MASK)) mask_filled_reg <= 1'b1;
      for (q = 0; q < 4; q = q + 1) begin
        if (s_rd_valid & (resp_target == TO_SOURCE) & (resp_slot == q[1:0]))
          source_filled_reg[q[0]] <= 1'b1;
        if (s_rd_valid & (resp_target == TO_OLD) & (resp_slot == q[1:0]))
          old_filled_reg[q] <= 1'b1;
        if (s_rd_valid & (resp_target == TO_INDEX) & (resp_slot == q[1:0]))
          index_filled_reg[q] <= 1'b1;
        if (free_source & (source_head_reg == q[0])) source_filled_reg[q[0]] <= 1'b0;
        if (free_old & (old_head_reg == q[1:0])) old_filled_reg[q] <= 1'b0;
        if (free_index & (index_head_reg == q[1:0])) index_filled_reg[q] <= 1'b0;
      end
      if (take_source) source_tail_reg <= ~source_tail_reg;
      if (free_source) source_head_reg <= ~source_head_reg;
      source_used_reg <= source_used_reg + {1'b0, take_source} - {1'b0, free_source};
      if (take_old) old_tail_reg <= old_tail_reg + 2'd1;
      if (free_old) old_head_reg <= old_head_reg + 2'd1;
      old_used_reg <= old_used_reg + {2'd0, take_old} - {2'd0, free_old};
      if (take_index) index_tail_reg <= index_tail_reg + 2'd1;
      if (free_index) index_head_reg <= index_head_reg + 2'd1;
      index_used_reg <= index_used_reg + {2'd0, take_index} - {2'd0, free_index};

      // group steps
      if (route_go) begin
        step_group_reg <= step_pass_end ? 5'd0 : step_group_reg + 5'd1;
        if (step_pass_end) step_pass_reg <= step_pass_reg + 3'd1;
      end
      if (s1_valid_reg & iota) iota_base_reg <= iota_base_reg + {3'd0, iota_sums[8*31+:8]};

      // compress
      if (rd_fire & compress & (state_reg == ST_SOURCE)) read_count_reg <= 2'd1;
      if ((state_reg == ST_SOURCE) & (state_next == ST_PACK)) begin
        pack_left_reg <= select_bits;
        pack_started_reg <= 1'b1;
        read_count_reg <= 2'd0;
      end
      if (pack_move) begin
        pack_left_reg  <= pack_left_reg & ~pack_lowest;
        pack_count_reg <= pack_count_reg + 11'd1;
      end
      if ((state_reg == ST_PACK) & (state_next == ST_SOURCE))
        pack_source_reg <= pack_source_reg + 3'd1;
      if (pack_step & pack_empty & pack_sources_done) pack_done_reg <= 1'b1;
      if (step_go & compress) pack_group_reg <= pack_group_reg + 2'd1;
      if (step_go & compress & (pack_group_reg == 2'd3)) pack_dest_reg <= pack_dest_reg + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (accept) uop_reg <= s_uop;
  end

  assign s_uop_ready = ~busy_reg;
  assign m_rdone_valid = rdone_now;
  assign m_rdone_rob = rob;
  assign m_done_valid = done_now;
  assign m_done_rob = rob;
  assign m_busy = busy_reg;

endmodule
