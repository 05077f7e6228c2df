// Slide, gather, compress and iota engine of the permute unit for groups of one register.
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

  // PHASES
  localparam [1:0] PHASE_LOAD = 2'd0;
  localparam [1:0] PHASE_WRITE = 2'd1;
  localparam [1:0] PHASE_FINISH = 2'd2;
  localparam [1:0] PHASE_PACK = 2'd3;

  // Reads 0 to 3 fetch vs2, 4 to 7 the old destination, 8 to 11 vs1 (gather indices or the
  // compress mask) and 12 the v0 group. Steps that an operation does not need are skipped.
  localparam [3:0] READ_OLD = 4'd4;
  localparam [3:0] READ_INDEX = 4'd8;
  localparam [3:0] READ_MASK = 4'd12;

  reg busy_reg;
  reg killed_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BV_UOP_W-1:0] uop_reg;  // rename and memory fields unused here
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] phase_reg;
  reg [3:0] read_count_reg;
  reg [3:0] resp_count_reg;
  reg [3:0] outstanding_reg;
  reg rdone_sent_reg;
  reg [7:0] iota_base_reg;
  reg [2:0] write_next_reg;
  reg [2:0] writes_reg;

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
  wire index_vector = (funct3 == `BV_OPIVV) | compress;
  wire index16 = (funct6 == `BV_F6_VRGATHEREI16);
  wire down = funct6[0] & ~iota & ~compress;
  wire one = (funct3 == `BV_OPMVX) | (funct3 == `BV_OPFVF);

  // only entry 0 of each list is used, since every source and destination is one register
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BV_PLIST_W-1:0] pd_list = uop_reg[`BV_UOP_PD];
  wire [`BV_PLIST_W-1:0] pold_list = uop_reg[`BV_UOP_POLD];
  wire [`BV_PLIST_W-1:0] p1_list = uop_reg[`BV_UOP_P1];
  wire [`BV_PLIST_W-1:0] p2_list = uop_reg[`BV_UOP_P2];
  wire [7:0] zold_tags = uop_reg[`BV_UOP_ZOLD];
  wire [7:0] z1_tags = uop_reg[`BV_UOP_Z1];
  wire [7:0] z2_tags = uop_reg[`BV_UOP_Z2];
  /* verilator lint_on UNUSEDSIGNAL */

  // READS
  wire [3:0] read_end = masked ? 4'd13 : index_vector ? READ_MASK : READ_INDEX;
  function [3:0] step;
    input [3:0] count;
    input skip;
    begin
      step = ((count == READ_INDEX - 4'd1) & skip) ? READ_MASK : count + 4'd1;
    end
  endfunction
  wire skip_index = ~index_vector & masked;

  wire rd_fire = m_rd_valid & m_rd_ready;
  assign m_rd_valid = busy_reg & ~killed_reg & ~cur_killed & (phase_reg == PHASE_LOAD) &
                      (read_count_reg != read_end);
  assign m_rd_group = read_count_reg[1:0];
  reg [5:0] rd_preg;
  reg rd_zero;
  always @(*) begin
    if (read_count_reg == READ_MASK) begin
      rd_preg = uop_reg[`BV_UOP_PM];
      rd_zero = uop_reg[`BV_UOP_ZM];
    end else if (read_count_reg >= READ_INDEX) begin
      rd_preg = p1_list[5:0];
      rd_zero = z1_tags[0];
    end else if (read_count_reg >= READ_OLD) begin
      rd_preg = pold_list[5:0];
      rd_zero = zold_tags[0];
    end else begin
      rd_preg = p2_list[5:0];
      rd_zero = z2_tags[0];
    end
  end
  assign m_rd_preg = rd_preg;
  assign m_rd_zero = rd_zero;

  // SOURCE BUFFERS
  reg [1023:0] source_reg;
  reg [1023:0] old_reg;
  reg [1023:0] index_reg;
  reg [127:0] mask_reg;  // VLMAX is at most 128 elements here
  wire resp_kind_index = (resp_count_reg >= READ_INDEX) & (resp_count_reg < READ_MASK);
  always @(posedge clk) begin
    if (s_rd_valid & (resp_count_reg < READ_OLD)) begin
      source_reg[256*resp_count_reg[1:0]+:256] <= s_rd_data;
    end
    if (s_rd_valid & (resp_count_reg >= READ_OLD) & (resp_count_reg < READ_INDEX)) begin
      old_reg[256*resp_count_reg[1:0]+:256] <= s_rd_data;
    end
    if (s_rd_valid & resp_kind_index) begin
      index_reg[256*resp_count_reg[1:0]+:256] <= s_rd_data;
    end
    if (s_rd_valid & (resp_count_reg == READ_MASK)) begin
      mask_reg <= s_rd_data[127:0];
    end
  end

  // OFFSET
  // Offsets at or past VLMAX act alike, so the scalar saturates at 255 elements. The byte offset
  // wraps at one register, which only happens where every element is left alone or zeroed.
  wire [7:0] offset = one ? 8'd1 : (|scalar[63:8]) ? 8'd255 : scalar[7:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] offset_wide = {3'd0, offset} << sew;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] offset_bytes = offset_wide[6:0];
  wire [6:0] element_bytes = 7'd1 << sew;
  wire [7:0] vlmax = ((lmul == `BV_LMUL_F2) ? 8'd64 : (lmul == `BV_LMUL_F4) ? 8'd32 :
                      (lmul == `BV_LMUL_F8) ? 8'd16 : 8'd128) >> sew;
  wire [10:0] last_element = vl - 11'd1;

  // SCALAR ELEMENT
  reg [63:0] insert_value;
  always @(*) begin
    insert_value = scalar;
    if ((funct3 == `BV_OPFVF) & (sew == `BV_SEW_32) & ~&scalar[63:32]) insert_value = 64'h7fc00000;
    if ((funct3 == `BV_OPFVF) & (sew == `BV_SEW_16) & ~&scalar[63:16]) insert_value = 64'h7e00;
  end

  // GATHER INDEX OF AN ELEMENT
  function [63:0] gather_index;
    input [1023:0] indices;
    input [6:0] position;
    input [2:0] width;
    begin
      case (width)
        `BV_SEW_8: gather_index = {56'd0, indices[8*position+:8]};
        `BV_SEW_16: gather_index = {48'd0, indices[16*position[5:0]+:16]};
        `BV_SEW_32: gather_index = {32'd0, indices[32*position[4:0]+:32]};
        default: gather_index = indices[64*position[3:0]+:64];
      endcase
    end
  endfunction

  // IOTA COUNTS
  // The counts of one destination group come from a parallel prefix over its element bits, on
  // top of the count carried from the groups before it.
  reg [31:0] iota_bits;
  reg [255:0] iota_prefix;  // exclusive count of each element slot, 8 bits a slot
  reg [255:0] iota_sums;
  reg [6:0] iota_element;
  reg [5:0] slots;
  integer k;
  integer level;
  always @(*) begin
    slots = 6'd32 >> sew;
    for (k = 0; k < 32; k = k + 1) begin
      iota_element = ({write_next_reg[1:0], 5'd0} >> sew) + k[6:0];
      iota_bits[k] = (k < slots) & source_reg[{3'd0, iota_element}] & ({4'd0, iota_element} >= vstart) &
                     ({4'd0, iota_element} < vl) & (~masked | mask_reg[iota_element]);
      iota_sums[8*k+:8] = {7'd0, iota_bits[k]};
    end
    for (level = 0; level < 5; level = level + 1) begin
      for (k = 31; k >= 0; k = k - 1) begin
        if (k >= (1 << level)) begin
          iota_sums[8*k+:8] = iota_sums[8*k+:8] + iota_sums[8*(k-(1<<level))+:8];
        end
      end
    end
    for (k = 0; k < 32; k = k + 1) begin
      iota_prefix[8*k+:8] = iota_sums[8*k+:8] - {7'd0, iota_bits[k]};
    end
  end

  // COMPRESS PACKING
  // One selected element moves a cycle, lowest first, into the packed register.
  reg [127:0] pack_left_reg;
  reg [7:0] pack_count_reg;
  reg [1023:0] packed_reg;
  wire [127:0] pack_lowest = pack_left_reg & (~pack_left_reg + 128'd1);
  reg [6:0] pack_from;
  integer p;
  always @(*) begin
    pack_from = 7'd0;
    for (p = 0; p < 128; p = p + 1) begin
      pack_from = pack_from | ({7{pack_lowest[p]}} & p[6:0]);
    end
  end
  wire [ 63:0] pack_value = gather_index(source_reg, pack_from, sew);
  reg  [127:0] pack_select;
  always @(*) begin
    for (p = 0; p < 128; p = p + 1) begin
      pack_select[p] = index_reg[p] & (p < vl);
    end
  end
  always @(posedge clk) begin
    if ((phase_reg == PHASE_PACK) & (pack_left_reg != 128'd0)) begin
      case (sew)
        `BV_SEW_8: packed_reg[8*pack_count_reg[6:0]+:8] <= pack_value[7:0];
        `BV_SEW_16: packed_reg[16*pack_count_reg[5:0]+:16] <= pack_value[15:0];
        `BV_SEW_32: packed_reg[32*pack_count_reg[4:0]+:32] <= pack_value[31:0];
        default: packed_reg[64*pack_count_reg[3:0]+:64] <= pack_value;
      endcase
    end
  end

  // BYTE ROUTES OF ONE DESTINATION GROUP
  // Each destination byte gets a source byte address, or takes the scalar, a zero or the old
  // byte. Routing is registered ahead of the byte crossbar.
  reg [223:0] route_address;  // 7 bits a byte
  reg [31:0] route_take;
  reg [31:0] route_insert;
  reg [31:0] route_zero;
  reg [255:0] route_scalar;
  reg [6:0] byte_index;
  reg [6:0] element;
  reg [2:0] byte_lane;
  reg [63:0] index;
  reg body;
  reg [7:0] iota_value;
  integer b;
  always @(*) begin
    for (b = 0; b < 32; b = b + 1) begin
      byte_index = {write_next_reg[1:0], b[4:0]};
      element = byte_index >> sew;
      byte_lane = byte_index[2:0] & ~(3'b111 << sew);
      body = ({4'd0, element} >= vstart) & ({4'd0, element} < vl) & (~masked | mask_reg[element]);
      index = index_vector ? gather_index(index_reg, element, index16 ? `BV_SEW_16 : sew) : scalar;
      route_scalar[8*b+:8] = insert_value[8*byte_lane+:8];
      route_take[b] = body;
      route_insert[b] = 1'b0;
      route_address[7*b+:7] = byte_index;
      route_zero[b] = 1'b0;
      iota_value = iota_base_reg + iota_prefix[8*(byte_index[4:0]>>sew)+:8];
      if (compress) begin
        route_insert[b] = 1'b1;
        route_take[b] = ({1'b0, element} < pack_count_reg);
        route_scalar[8*b+:8] = packed_reg[8*byte_index+:8];
      end else if (iota) begin
        route_insert[b] = 1'b1;
        route_scalar[8*b+:8] = (byte_lane == 3'd0) ? iota_value : 8'd0;
      end else if (gather) begin
        route_address[7*b+:7] = (index[6:0] << sew) | {4'd0, byte_lane};
        route_zero[b] = (index >= {56'd0, vlmax});
      end else if (down) begin
        route_address[7*b+:7] = byte_index + (one ? element_bytes : offset_bytes);
        route_insert[b] = one & ({4'd0, element} == last_element);
        route_zero[b] = ~one & (({2'd0, element} + {1'b0, offset}) >= {1'b0, vlmax});
      end else begin
        route_address[7*b+:7] = byte_index - (one ? element_bytes : offset_bytes);
        route_insert[b] = one & (element == 7'd0);
        route_take[b] = body & (one | ({1'b0, element} >= offset));
      end
    end
  end

  // WRITE PIPELINE
  reg route_valid_reg;
  reg [1:0] route_group_reg;
  reg [223:0] route_address_reg;
  reg [31:0] route_take_reg;
  reg [31:0] route_insert_reg;
  reg [31:0] route_zero_reg;
  reg [255:0] route_scalar_reg;
  reg out_valid_reg;
  reg [1:0] out_group_reg;
  reg [255:0] out_data_reg;
  wire wr_fire = m_wr_valid & m_wr_ready;
  wire out_load = route_valid_reg & (~out_valid_reg | wr_fire);
  wire route_load = (phase_reg == PHASE_WRITE) & (write_next_reg != 3'd4) &
                    (~route_valid_reg | out_load);

  // BYTE CROSSBAR
  reg [255:0] crossed;
  reg [7:0] picked;
  integer c;
  always @(*) begin
    for (c = 0; c < 32; c = c + 1) begin
      picked = source_reg[8*route_address_reg[7*c+:7]+:8];
      if (route_insert_reg[c]) picked = route_scalar_reg[8*c+:8];
      if (route_zero_reg[c]) picked = 8'd0;
      crossed[8*c+:8] = route_take_reg[c] ? picked : old_reg[8*{route_group_reg, c[4:0]}+:8];
    end
  end

  always @(posedge clk) begin
    if (route_load) begin
      route_group_reg <= write_next_reg[1:0];
      route_address_reg <= route_address;
      route_take_reg <= route_take;
      route_insert_reg <= route_insert;
      route_zero_reg <= route_zero;
      route_scalar_reg <= route_scalar;
    end
    if (out_load) begin
      out_group_reg <= route_group_reg;
      out_data_reg  <= crossed;
    end
  end

  assign m_wr_valid = out_valid_reg & ~killed_reg & ~cur_killed;
  assign m_wr_preg  = pd_list[5:0];
  assign m_wr_group = out_group_reg;
  assign m_wr_data  = out_data_reg;

  // COMPLETION
  wire reads_back = (phase_reg != PHASE_LOAD) | (resp_count_reg == read_end);
  wire rdone_now = busy_reg & ~killed_reg & ~cur_killed & reads_back & ~rdone_sent_reg;
  wire done_now = busy_reg & ~killed_reg & ~cur_killed & (rdone_sent_reg | rdone_now) &
                  (writes_reg == 3'd4);
  wire accept = s_uop_valid & s_uop_ready;
  wire accept_live = accept & ~(s_kill & s_kill_mask[s_uop[`BV_UOP_ROB]]);

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      killed_reg <= 1'b0;
      phase_reg <= PHASE_LOAD;
      read_count_reg <= 4'd0;
      resp_count_reg <= 4'd0;
      outstanding_reg <= 4'd0;
      rdone_sent_reg <= 1'b0;
      write_next_reg <= 3'd0;
      writes_reg <= 3'd0;
      route_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      pack_left_reg <= 128'd0;
      pack_count_reg <= 8'd0;
      iota_base_reg <= 8'd0;
    end else begin
      outstanding_reg <= outstanding_reg + {3'd0, rd_fire} - {3'd0, s_rd_valid};
      if (accept_live) begin
        busy_reg <= 1'b1;
        killed_reg <= 1'b0;
        phase_reg <= PHASE_LOAD;
        read_count_reg <= 4'd0;
        resp_count_reg <= 4'd0;
        rdone_sent_reg <= 1'b0;
        write_next_reg <= 3'd0;
        writes_reg <= 3'd0;
        route_valid_reg <= 1'b0;
        out_valid_reg <= 1'b0;
        iota_base_reg <= 8'd0;
      end else begin
        if (rd_fire) read_count_reg <= step(read_count_reg, skip_index);
        if (s_rd_valid) resp_count_reg <= step(resp_count_reg, skip_index);
        if ((phase_reg == PHASE_LOAD) & ~killed_reg & (resp_count_reg == read_end)) begin
          phase_reg <= compress ? PHASE_PACK : PHASE_WRITE;
          pack_left_reg <= pack_select;
          pack_count_reg <= 8'd0;
        end
        if (phase_reg == PHASE_PACK) begin
          pack_left_reg <= pack_left_reg & ~pack_lowest;
          if (pack_left_reg != 128'd0) pack_count_reg <= pack_count_reg + 8'd1;
          else phase_reg <= PHASE_WRITE;
        end
        if (route_load) iota_base_reg <= iota_base_reg + iota_sums[8*31+:8];
        if (route_load) begin
          write_next_reg  <= write_next_reg + 3'd1;
          route_valid_reg <= 1'b1;
        end else if (out_load) begin
          route_valid_reg <= 1'b0;
        end
        if (out_load) begin
          out_valid_reg <= 1'b1;
        end else if (wr_fire) begin
          out_valid_reg <= 1'b0;
        end
        if (wr_fire) writes_reg <= writes_reg + 3'd1;
        if ((phase_reg == PHASE_WRITE) & (writes_reg == 3'd4)) phase_reg <= PHASE_FINISH;
        if (rdone_now) rdone_sent_reg <= 1'b1;
        if (done_now) busy_reg <= 1'b0;

        // kill: stop, then wait for the reads in flight
        if (busy_reg & cur_killed) begin
          killed_reg <= 1'b1;
          route_valid_reg <= 1'b0;
          out_valid_reg <= 1'b0;
          phase_reg <= PHASE_FINISH;
        end
        if (killed_reg & (outstanding_reg == 4'd0) & ~s_rd_valid) begin
          busy_reg   <= 1'b0;
          killed_reg <= 1'b0;
        end
      end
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
