// Slide, gather, compress and iota engine of the permute unit, one destination register at a time.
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
    input wire s_rd_valid,
    input wire [255:0] s_rd_data,
    output wire m_wr_valid,
    input wire m_wr_ready,
    output wire [5:0] m_wr_preg,
    output wire [1:0] m_wr_group,
    output wire [255:0] m_wr_data,
    output wire m_rdone_valid,
    output wire [4:0] m_rdone_rob,
    output wire m_done_valid,
    output wire [4:0] m_done_rob,
    output wire m_busy
);

  // STATES
  localparam [2:0] ST_PROLOGUE = 3'd0;  // v0 and the compress or iota mask register
  localparam [2:0] ST_OLD = 3'd1;  // old destination register and its gather indices
  localparam [2:0] ST_SOURCE = 3'd2;  // one vs2 register
  localparam [2:0] ST_CROSS = 3'd3;  // four destination groups through the byte crossbar
  localparam [2:0] ST_PACK = 3'd4;  // one compressed element a cycle
  localparam [2:0] ST_WRITE = 3'd5;
  localparam [2:0] ST_FINISH = 3'd6;

  // read targets
  localparam [1:0] TO_MASK = 2'd0;
  localparam [1:0] TO_OLD = 2'd1;
  localparam [1:0] TO_INDEX = 2'd2;
  localparam [1:0] TO_SOURCE = 2'd3;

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
  reg [2:0] state_reg;
  reg [3:0] read_count_reg;
  reg [2:0] dest_reg;  // destination register within the group
  reg [2:0] pass_reg;  // source register of the current pass
  reg [2:0] cross_group_reg;
  reg [1:0] write_group_reg;
  reg [2:0] crossed_reg;  // groups the crossbar has filled in this pass
  reg rdone_sent_reg;
  reg [10:0] iota_base_reg;
  reg pack_started_reg;
  reg pack_done_reg;
  reg [10:0] pack_count_reg;
  reg [127:0] pack_left_reg;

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
  wire [10:0] dest_base = {1'b0, dest_reg, 7'd0} >> sew;
  wire [10:0] last_element = vl - 11'd1;

  // v0 and the mask source are read only as far as vl reaches
  wire [2:0] mask_groups = (vl > 11'd512) ? 3'd4 : (vl > 11'd256) ? 3'd2 : 3'd1;
  wire [2:0] mask_reads = masked ? mask_groups : 3'd0;
  wire [2:0] aux_reads = (compress | iota) ? mask_groups : 3'd0;

  // OFFSET
  // Offsets past 2047 act like 2047, which is past every VLMAX.
  wire [11:0] offset = one ? 12'd1 : (|scalar[63:11]) ? 12'd2047 : {1'b0, scalar[10:0]};

  // PASSES OF ONE DESTINATION REGISTER
  // A slide reads the two source registers that its destination register draws from, clamped
  // to the group. A scalar-index gather reads the one register that holds its element, and a
  // vector-index gather reads every source register.
  wire signed [13:0] slide_first = up ? ($signed({3'd0, dest_base}) - $signed({2'd0, offset})) :
                                        ($signed({3'd0, dest_base}) + $signed({2'd0, offset}));
  wire signed [13:0] slide_last = slide_first + $signed({6'd0, register_elements}) - 14'sd1;
  wire signed [13:0] first_reg_wide = slide_first >>> element_shift;
  wire signed [13:0] last_reg_wide = slide_last >>> element_shift;
  function [2:0] clamp_reg;
    input signed [13:0] value;
    input [2:0] limit;
    begin
      if (value < 14'sd0) clamp_reg = 3'd0;
      else if (value > $signed({11'd0, limit})) clamp_reg = limit;
      else clamp_reg = value[2:0];
    end
  endfunction
  wire scalar_inside = ~|scalar[63:11] & (scalar[10:0] < vlmax);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] scalar_shifted = scalar[10:0] >> element_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] scalar_reg = scalar_inside ? scalar_shifted[2:0] : 3'd0;
  wire [2:0] pass_first = (index_vector | compress) ? 3'd0 : gather ? scalar_reg :
                          clamp_reg(first_reg_wide, last_reg);
  wire [2:0] pass_last = index_vector ? last_reg : gather ? scalar_reg :
                         clamp_reg(last_reg_wide, last_reg);

  // GATHER INDEX GROUPS
  // The indices of one destination register fill one index register, or for vrgatherei16 two
  // at SEW 8, two groups at SEW 32 and one at SEW 64. Only those groups are read, and they land
  // from the bottom of the index buffer, so an element finds its index at its own position in
  // the destination register.
  wire [4:0] index_start = index16 ? dest_base[8:4] : {dest_reg, 2'b00};
  wire [3:0] index_reads = ~index_vector ? 4'd0 : index16 ? (4'd8 >> sew) : 4'd4;

  // READ PROGRAM
  // ST_PROLOGUE reads v0 at counts 0 to 3 and the mask source at 4 to 7, ST_OLD the old
  // register at 0 to 3 and index groups from 4, and ST_SOURCE the pass register at 0 to 3.
  wire [`BV_PLIST_W-1:0] pd_list = uop_reg[`BV_UOP_PD];
  wire [`BV_PLIST_W-1:0] pold_list = uop_reg[`BV_UOP_POLD];
  wire [`BV_PLIST_W-1:0] p1_list = uop_reg[`BV_UOP_P1];
  wire [`BV_PLIST_W-1:0] p2_list = uop_reg[`BV_UOP_P2];
  wire [7:0] zold_tags = uop_reg[`BV_UOP_ZOLD];
  wire [7:0] z1_tags = uop_reg[`BV_UOP_Z1];
  wire [7:0] z2_tags = uop_reg[`BV_UOP_Z2];

  wire [2:0] index_count = read_count_reg[2:0] - 3'd4;
  wire [4:0] index_group = index_start + {2'd0, index_count};
  reg read_want;
  reg read_last;
  reg [5:0] rd_preg;
  reg [1:0] rd_group;
  reg rd_zero;
  reg [1:0] rd_target;
  reg [2:0] rd_slot;
  always @(*) begin
    read_want = 1'b0;
    read_last = 1'b0;
    rd_preg = uop_reg[`BV_UOP_PM];
    rd_zero = uop_reg[`BV_UOP_ZM];
    rd_group = read_count_reg[1:0];
    rd_target = TO_MASK;
    rd_slot = {1'b0, read_count_reg[1:0]};
    case (state_reg)
      ST_PROLOGUE: begin
        if (read_count_reg < 4'd4) begin
          read_want = ({1'b0, read_count_reg[2:0]} < {1'b0, mask_reads});
          read_last = ({1'b0, read_count_reg[2:0]} + 4'd1 >= {1'b0, mask_reads});
        end else begin
          read_want = ({1'b0, index_count[2:0]} < {1'b0, aux_reads});
          read_last = ({1'b0, index_count[2:0]} + 4'd1 >= {1'b0, aux_reads});
          rd_preg = compress ? list_entry(p1_list, 3'd0) : list_entry(p2_list, 3'd0);
          rd_zero = compress ? z1_tags[0] : z2_tags[0];
          rd_target = compress ? TO_INDEX : TO_SOURCE;
        end
      end
      ST_OLD: begin
        read_want = 1'b1;
        read_last = (read_count_reg == 4'd3 + index_reads);
        if (read_count_reg < 4'd4) begin
          rd_preg = list_entry(pold_list, dest_reg);
          rd_zero = zold_tags[dest_reg];
          rd_target = TO_OLD;
        end else begin
          rd_preg = list_entry(p1_list, index_group[4:2]);
          rd_zero = z1_tags[index_group[4:2]];
          rd_group = index_group[1:0];
          rd_target = TO_INDEX;
          rd_slot = index_count[2:0];
        end
      end
      ST_SOURCE: begin
        read_want = (read_count_reg < 4'd4);
        read_last = (read_count_reg == 4'd3);
        rd_preg = list_entry(p2_list, pass_reg);
        rd_zero = z2_tags[pass_reg];
        rd_target = TO_SOURCE;
      end
      default: ;
    endcase
  end

  wire tag_ready;
  wire tag_valid;
  wire [4:0] tag_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire reading = busy_reg & ~killed_reg & ~cur_killed & read_want;
  assign m_rd_valid = reading & tag_ready;
  assign m_rd_preg = rd_preg;
  assign m_rd_group = rd_group;
  assign m_rd_zero = rd_zero;
  wire rd_fire = m_rd_valid & m_rd_ready;

  bv_fifo #(
      .WIDTH  (5),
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
  // every response has landed in its buffer
  wire settled = ~tag_valid;

  // BUFFERS
  reg [1023:0] mask_reg;
  reg [1023:0] dest_data_reg;  // destination register being assembled
  reg [2047:0] index_reg;  // gather indices, or the compress selection in the low half
  reg [1023:0] source_reg;  // one vs2 register, or the iota mask source
  wire [1:0] resp_target = tag_data[4:3];
  wire [2:0] resp_slot = tag_data[2:0];

  // GATHER INDEX OF AN ELEMENT
  function [63:0] gather_index;
    input [2047:0] indices;
    input [6:0] position;
    input [2:0] width;
    begin
      case (width)
        `BV_SEW_8: gather_index = {56'd0, indices[8*position+:8]};
        `BV_SEW_16: gather_index = {48'd0, indices[16*position+:16]};
        `BV_SEW_32: gather_index = {32'd0, indices[32*position[4:0]+:32]};
        default: gather_index = indices[64*position[3:0]+:64];
      endcase
    end
  endfunction

  // SCALAR ELEMENT
  reg [63:0] insert_value;
  always @(*) begin
    insert_value = scalar;
    if ((funct3 == `BV_OPFVF) & (sew == `BV_SEW_32) & ~&scalar[63:32]) insert_value = 64'h7fc00000;
    if ((funct3 == `BV_OPFVF) & (sew == `BV_SEW_16) & ~&scalar[63:16]) insert_value = 64'h7e00;
  end

  // IOTA COUNTS
  // The counts of one destination group come from a parallel prefix over its element bits, on
  // top of the count carried from the groups before it.
  wire [10:0] group_base = dest_base + ({4'd0, cross_group_reg[1:0], 5'd0} >> sew);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1023:0] iota_window = source_reg >> group_base;
  wire [1023:0] mask_window = mask_reg >> group_base;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] iota_bits;
  reg [255:0] iota_sums;  // inclusive count of each element slot, 8 bits a slot
  reg [5:0] slots;
  reg [10:0] slot_element;
  integer k;
  integer level;
  always @(*) begin
    slots = 6'd32 >> sew;
    for (k = 0; k < 32; k = k + 1) begin
      slot_element = group_base + k[10:0];
      iota_bits[k] = (k < slots) & iota_window[k] & (slot_element >= vstart) &
                     (slot_element < vl) & (~masked | mask_window[k]);
      iota_sums[8*k+:8] = {7'd0, iota_bits[k]};
    end
    for (level = 0; level < 5; level = level + 1) begin
      for (k = 31; k >= 0; k = k - 1) begin
        if (k >= (1 << level)) begin
          iota_sums[8*k+:8] = iota_sums[8*k+:8] + iota_sums[8*(k-(1<<level))+:8];
        end
      end
    end
  end

  // v0 bits of the destination register
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1023:0] dest_mask_wide = mask_reg >> dest_base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [127:0] dest_mask = dest_mask_wide[127:0];

  // BYTE ROUTES OF ONE DESTINATION GROUP
  // Each destination byte gets a source byte address, or takes the scalar or a zero. A byte is
  // written in the pass whose register holds its source, and zeros and scalars in every pass.
  // Routes are registered ahead of the byte crossbar.
  reg [223:0] route_address;  // 7 bits a byte
  reg [31:0] route_enable;
  reg [31:0] route_insert;
  reg [31:0] route_zero;
  reg [255:0] route_scalar;
  reg [6:0] byte_index;
  reg [6:0] local_element;
  reg [2:0] byte_lane;
  reg [10:0] element;
  reg [63:0] gather_at;
  reg [11:0] source_element;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [14:0] source_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [10:0] iota_value;
  reg [4:0] slot;
  reg body;
  reg zero;
  reg insert;
  reg reach;
  integer b;
  always @(*) begin
    for (b = 0; b < 32; b = b + 1) begin
      byte_index = {cross_group_reg[1:0], b[4:0]};
      local_element = byte_index >> sew;
      byte_lane = byte_index[2:0] & ~(3'b111 << sew);
      element = dest_base + {4'd0, local_element};
      body = (element >= vstart) & (element < vl) & (~masked | dest_mask[local_element]);
      gather_at = index_vector ? gather_index(index_reg, local_element,
                                          index16 ? `BV_SEW_16 : sew) : scalar;
      zero = 1'b0;
      insert = 1'b0;
      reach = 1'b1;
      if (gather) begin
        zero = (|gather_at[63:11]) | (gather_at[10:0] >= vlmax);
        source_element = {1'b0, gather_at[10:0]};
      end else if (down) begin
        source_element = {1'b0, element} + offset;
        zero = ~one & (source_element >= {1'b0, vlmax});
        insert = one & (element == last_element);
      end else begin
        source_element = {1'b0, element} - offset;
        insert = one & (element == 11'd0);
        reach = ({1'b0, element} >= offset);
      end
      source_byte = {source_element, 3'd0} >> (3'd3 - sew);
      slot = b[4:0] >> sew;
      iota_value = iota_base_reg + {3'd0, iota_sums[8*slot+:8]} - {10'd0, iota_bits[slot]};
      route_address[7*b+:7] = source_byte[6:0] | {4'd0, byte_lane};
      route_zero[b] = zero;
      route_insert[b] = insert;
      route_scalar[8*b+:8] = insert_value[8*byte_lane+:8];
      route_enable[b] = body & (insert | (reach & (zero | (source_byte[9:7] == pass_reg))));
      if (iota) begin
        route_insert[b] = 1'b1;
        route_zero[b] = 1'b0;
        route_scalar[8*b+:8] = (byte_lane == 3'd0) ? iota_value[7:0] :
                               (byte_lane == 3'd1) ? {5'd0, iota_value[10:8]} : 8'd0;
        route_enable[b] = body;
      end
    end
  end

  // CROSSBAR
  reg route_valid_reg;
  reg [1:0] route_group_reg;
  reg [223:0] route_address_reg;
  reg [31:0] route_enable_reg;
  reg [31:0] route_insert_reg;
  reg [31:0] route_zero_reg;
  reg [255:0] route_scalar_reg;
  wire route_load = busy_reg & ~killed_reg & (state_reg == ST_CROSS) & settled &
                    ~cross_group_reg[2];

  reg [255:0] crossed;
  reg [31:0] crossed_enable;
  reg [7:0] picked;
  integer c;
  always @(*) begin
    for (c = 0; c < 32; c = c + 1) begin
      picked = source_reg[8*route_address_reg[7*c+:7]+:8];
      if (route_insert_reg[c]) picked = route_scalar_reg[8*c+:8];
      if (route_zero_reg[c]) picked = 8'd0;
      crossed[8*c+:8] = picked;
      crossed_enable[c] = route_valid_reg & route_enable_reg[c];
    end
  end

  always @(posedge clk) begin
    if (route_load) begin
      route_group_reg <= cross_group_reg[1:0];
      route_address_reg <= route_address;
      route_enable_reg <= route_enable;
      route_insert_reg <= route_insert;
      route_zero_reg <= route_zero;
      route_scalar_reg <= route_scalar;
    end
  end

  // COMPRESS PACKING
  // One selected element moves a cycle, lowest first, into the destination register it ranks
  // in. The selection of the current source register sits in pack_left_reg.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1023:0] select_window = index_reg[1023:0] >> ({8'd0, pass_reg} << element_shift);
  /* verilator lint_on UNUSEDSIGNAL */
  reg [127:0] select_bits;
  reg [10:0] select_element;
  integer p;
  always @(*) begin
    for (p = 0; p < 128; p = p + 1) begin
      select_element = ({8'd0, pass_reg} << element_shift) + p[10:0];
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
  wire [63:0] pack_value = gather_index({1024'd0, source_reg}, pack_from, sew);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] pack_local_wide = pack_count_reg - dest_base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] pack_local = pack_local_wide[7:0];
  wire pack_full = (pack_local == register_elements);
  wire pack_empty = (pack_left_reg == 128'd0);
  wire [10:0] next_pass_base = ({8'd0, pass_reg} + 11'd1) << element_shift;
  wire pack_sources_done = (pass_reg == last_reg) | (next_pass_base >= vl);
  wire pack_step = busy_reg & ~killed_reg & (state_reg == ST_PACK) & settled;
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

  // DESTINATION ASSEMBLY
  integer q;
  always @(posedge clk) begin
    if (s_rd_valid & (resp_target == TO_MASK)) mask_reg[256*resp_slot[1:0]+:256] <= s_rd_data;
    if (s_rd_valid & (resp_target == TO_INDEX)) index_reg[256*resp_slot+:256] <= s_rd_data;
    if (s_rd_valid & (resp_target == TO_SOURCE)) source_reg[256*resp_slot[1:0]+:256] <= s_rd_data;
    if (s_rd_valid & (resp_target == TO_OLD)) dest_data_reg[256*resp_slot[1:0]+:256] <= s_rd_data;
    for (q = 0; q < 32; q = q + 1) begin
      if (crossed_enable[q]) dest_data_reg[8*{route_group_reg, q[4:0]}+:8] <= crossed[8*q+:8];
    end
    for (q = 0; q < 128; q = q + 1) begin
      if (pack_move & pack_enable[q]) dest_data_reg[8*q+:8] <= pack_data[8*q+:8];
    end
  end

  // WRITE PORT
  // In the last pass a group is written as soon as the crossbar has filled it.
  wire last_pass = iota | (pass_reg == pass_last);
  wire early_write = (state_reg == ST_CROSS) & last_pass & ({1'b0, write_group_reg} < crossed_reg);
  wire write_on = busy_reg & ~killed_reg & ~cur_killed & settled &
                  ((state_reg == ST_WRITE) | early_write);
  assign m_wr_valid = write_on;
  assign m_wr_preg = list_entry(pd_list, dest_reg);
  assign m_wr_group = write_group_reg;
  assign m_wr_data = dest_data_reg[256*write_group_reg+:256];
  wire wr_fire = m_wr_valid & m_wr_ready;
  wire dest_written = wr_fire & (write_group_reg == 2'd3);

  // COMPLETION
  wire reads_back = ((state_reg == ST_WRITE) & (dest_reg == last_reg) & settled) |
                    (state_reg == ST_FINISH);
  wire rdone_now = busy_reg & ~killed_reg & ~cur_killed & reads_back & ~rdone_sent_reg;
  wire done_now = busy_reg & ~killed_reg & ~cur_killed & (rdone_sent_reg | rdone_now) &
                  (state_reg == ST_FINISH);
  wire accept = s_uop_valid & s_uop_ready;
  wire accept_live = accept & ~(s_kill & s_kill_mask[s_uop[`BV_UOP_ROB]]);

  // NEXT STATE
  wire cross_done = cross_group_reg[2] & ~route_valid_reg;
  reg [2:0] state_next;
  reg [3:0] read_count_next;
  always @(*) begin
    state_next = state_reg;
    read_count_next = read_count_reg;
    case (state_reg)
      ST_PROLOGUE: begin
        if (read_count_reg < 4'd4) begin
          if (~read_want | (rd_fire & read_last)) read_count_next = 4'd4;
          else if (rd_fire) read_count_next = read_count_reg + 4'd1;
        end else if (~read_want | (rd_fire & read_last)) begin
          state_next = ST_OLD;
          read_count_next = 4'd0;
        end else if (rd_fire) begin
          read_count_next = read_count_reg + 4'd1;
        end
      end
      ST_OLD: begin
        if (rd_fire) read_count_next = read_count_reg + 4'd1;
        if (rd_fire & read_last) begin
          read_count_next = 4'd0;
          if (iota) state_next = ST_CROSS;
          else if (compress) state_next = pack_done_reg ? ST_WRITE :
                                          pack_started_reg ? ST_PACK : ST_SOURCE;
          else state_next = ST_SOURCE;
        end
      end
      ST_SOURCE: begin
        if (rd_fire) read_count_next = read_count_reg + 4'd1;
        if ((read_count_reg == 4'd4) & settled) begin
          state_next = compress ? ST_PACK : ST_CROSS;
          read_count_next = 4'd0;
        end
      end
      ST_CROSS: begin
        if (dest_written) state_next = (dest_reg == last_reg) ? ST_FINISH : ST_OLD;
        else if (cross_done) state_next = last_pass ? ST_WRITE : ST_SOURCE;
      end
      ST_PACK: begin
        if (pack_step & pack_empty & ~pack_sources_done) state_next = ST_SOURCE;
        else if (pack_step & (pack_empty | pack_full)) state_next = ST_WRITE;
      end
      ST_WRITE: begin
        if (dest_written) state_next = (dest_reg == last_reg) ? ST_FINISH : ST_OLD;
      end
      default: ;
    endcase
  end

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      killed_reg <= 1'b0;
      state_reg <= ST_FINISH;
      read_count_reg <= 4'd0;
      dest_reg <= 3'd0;
      pass_reg <= 3'd0;
      cross_group_reg <= 3'd4;
      write_group_reg <= 2'd0;
      crossed_reg <= 3'd0;
      rdone_sent_reg <= 1'b0;
      route_valid_reg <= 1'b0;
      iota_base_reg <= 11'd0;
      pack_started_reg <= 1'b0;
      pack_done_reg <= 1'b0;
      pack_count_reg <= 11'd0;
      pack_left_reg <= 128'd0;
    end else if (accept_live) begin
      busy_reg <= 1'b1;
      killed_reg <= 1'b0;
      state_reg <= ST_PROLOGUE;
      read_count_reg <= 4'd0;
      dest_reg <= 3'd0;
      pass_reg <= 3'd0;
      cross_group_reg <= 3'd4;
      write_group_reg <= 2'd0;
      crossed_reg <= 3'd0;
      rdone_sent_reg <= 1'b0;
      route_valid_reg <= 1'b0;
      iota_base_reg <= 11'd0;
      pack_started_reg <= 1'b0;
      pack_done_reg <= 1'b0;
      pack_count_reg <= 11'd0;
      pack_left_reg <= 128'd0;
    end else if (busy_reg & (killed_reg | cur_killed)) begin
      // kill: stop, then wait for the reads in flight
      killed_reg <= 1'b1;
      route_valid_reg <= 1'b0;
      state_reg <= ST_FINISH;
      if (killed_reg & settled & ~s_rd_valid) begin
        busy_reg   <= 1'b0;
        killed_reg <= 1'b0;
      end
    end else if (busy_reg) begin
      state_reg <= state_next;
      read_count_reg <= read_count_next;

      // passes
      if ((state_reg == ST_OLD) & (state_next == ST_SOURCE)) pass_reg <= pass_first;
      if ((state_reg == ST_CROSS) & (state_next == ST_SOURCE)) pass_reg <= pass_reg + 3'd1;
      if ((state_reg == ST_PACK) & (state_next == ST_SOURCE)) pass_reg <= pass_reg + 3'd1;
      if ((state_reg == ST_SOURCE) & (state_next != ST_SOURCE)) cross_group_reg <= 3'd0;
      if ((state_reg == ST_OLD) & (state_next == ST_CROSS)) cross_group_reg <= 3'd0;
      if (route_load) cross_group_reg <= cross_group_reg + 3'd1;
      route_valid_reg <= route_load;
      if (state_reg != ST_CROSS) crossed_reg <= 3'd0;
      else if (route_valid_reg) crossed_reg <= crossed_reg + 3'd1;
      if (route_load & iota) iota_base_reg <= iota_base_reg + {3'd0, iota_sums[8*31+:8]};

      // compress
      if ((state_reg == ST_SOURCE) & (state_next == ST_PACK)) begin
        pack_left_reg <= select_bits;
        pack_started_reg <= 1'b1;
      end
      if (pack_move) begin
        pack_left_reg  <= pack_left_reg & ~pack_lowest;
        pack_count_reg <= pack_count_reg + 11'd1;
      end
      if (pack_step & pack_empty & pack_sources_done) pack_done_reg <= 1'b1;

      // destination registers
      if (wr_fire) write_group_reg <= write_group_reg + 2'd1;
      if (dest_written & (dest_reg != last_reg)) dest_reg <= dest_reg + 3'd1;

      if (rdone_now) rdone_sent_reg <= 1'b1;
      if (done_now) busy_reg <= 1'b0;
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
