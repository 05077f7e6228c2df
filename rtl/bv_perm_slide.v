// Slide engine of the permute unit for source and destination groups of one register.
`include "bv_defs.vh"

module bv_perm_slide (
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
  localparam [1:0] PHASE_SHIFT = 2'd1;
  localparam [1:0] PHASE_WRITE = 2'd2;
  localparam [1:0] PHASE_FINISH = 2'd3;

  // Reads 0 to 3 fetch vs2, 4 to 7 the old destination and 8 the v0 group.
  localparam [3:0] READ_OLD = 4'd4;
  localparam [3:0] READ_MASK = 4'd8;

  reg busy_reg;
  reg killed_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BV_UOP_W-1:0] uop_reg;  // rename and memory fields unused here
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] phase_reg;
  reg [3:0] read_count_reg;
  reg [3:0] resp_count_reg;
  reg rdone_sent_reg;
  reg [2:0] write_next_reg;
  reg [2:0] writes_reg;

  wire [2:0] sew = uop_reg[`BV_UOP_SEW];
  wire [2:0] lmul = uop_reg[`BV_UOP_LMUL];
  wire [10:0] vl = uop_reg[`BV_UOP_VL];
  wire [10:0] vstart = uop_reg[`BV_UOP_VSTART];
  wire masked = ~uop_reg[`BV_VM];
  wire [4:0] rob = uop_reg[`BV_UOP_ROB];
  wire [2:0] funct3 = uop_reg[`BV_FUNCT3];
  wire down = uop_reg[26];  // funct6 bit 0
  wire one = (funct3 == `BV_OPMVX) | (funct3 == `BV_OPFVF);
  wire [63:0] scalar = uop_reg[`BV_UOP_SCALAR];
  wire cur_killed = s_kill & s_kill_mask[rob];
  // only entry 0 of each list is used, since source and destination are one register
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BV_PLIST_W-1:0] pd_list = uop_reg[`BV_UOP_PD];
  wire [`BV_PLIST_W-1:0] pold_list = uop_reg[`BV_UOP_POLD];
  wire [`BV_PLIST_W-1:0] p2_list = uop_reg[`BV_UOP_P2];
  wire [7:0] zold_tags = uop_reg[`BV_UOP_ZOLD];
  wire [7:0] z2_tags = uop_reg[`BV_UOP_Z2];
  /* verilator lint_on UNUSEDSIGNAL */

  // READS
  wire [3:0] read_total = masked ? 4'd9 : 4'd8;
  wire [3:0] outstanding = read_count_reg - resp_count_reg;
  wire rd_fire = m_rd_valid & m_rd_ready;
  assign m_rd_valid = busy_reg & ~killed_reg & ~cur_killed & (phase_reg == PHASE_LOAD) &
                      (read_count_reg != read_total);
  assign m_rd_preg = (read_count_reg == READ_MASK) ? uop_reg[`BV_UOP_PM] :
                     (read_count_reg >= READ_OLD) ? pold_list[5:0] : p2_list[5:0];
  assign m_rd_group = read_count_reg[1:0];
  assign m_rd_zero = (read_count_reg == READ_MASK) ? uop_reg[`BV_UOP_ZM] :
                     (read_count_reg >= READ_OLD) ? zold_tags[0] : z2_tags[0];

  // SOURCE BUFFERS
  reg [1023:0] source_reg;
  reg [1023:0] old_reg;
  reg [127:0] mask_reg;  // VLMAX is at most 128 elements here
  always @(posedge clk) begin
    if (s_rd_valid & (resp_count_reg < READ_OLD)) begin
      source_reg[256*resp_count_reg[1:0]+:256] <= s_rd_data;
    end
    if (s_rd_valid & (resp_count_reg >= READ_OLD) & (resp_count_reg < READ_MASK)) begin
      old_reg[256*resp_count_reg[1:0]+:256] <= s_rd_data;
    end
    if (s_rd_valid & (resp_count_reg == READ_MASK)) begin
      mask_reg <= s_rd_data[127:0];
    end
  end

  // OFFSET
  // Offsets at or past VLMAX act alike, so the scalar saturates at 255 elements and the byte
  // offset at one register.
  wire [7:0] offset = one ? 8'd1 : (|scalar[63:8]) ? 8'd255 : scalar[7:0];
  wire [10:0] offset_wide = {3'd0, offset} << sew;
  wire [7:0] offset_bytes = (offset_wide > 11'd128) ? 8'd128 : offset_wide[7:0];
  wire [7:0] vlmax = ((lmul == `BV_LMUL_F2) ? 8'd64 : (lmul == `BV_LMUL_F4) ? 8'd32 :
                      (lmul == `BV_LMUL_F8) ? 8'd16 : 8'd128) >> sew;

  // SHIFTER
  // Both directions share one right shift: up places the source above a zero register and
  // shifts by the rest of the register.
  wire [7:0] shift_bytes = down ? offset_bytes : 8'd128 - offset_bytes;
  wire [2047:0] shift_in = down ? {1024'd0, source_reg} : {source_reg, 1024'd0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2047:0] shift_out = shift_in >> {shift_bytes, 3'd0};  // low register kept
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1023:0] shifted_reg;
  always @(posedge clk) begin
    if (phase_reg == PHASE_SHIFT) shifted_reg <= shift_out[1023:0];
  end

  // SCALAR ELEMENT
  reg [63:0] insert_value;
  always @(*) begin
    insert_value = scalar;
    if ((funct3 == `BV_OPFVF) & (sew == `BV_SEW_32) & ~&scalar[63:32]) insert_value = 64'h7fc00000;
    if ((funct3 == `BV_OPFVF) & (sew == `BV_SEW_16) & ~&scalar[63:16]) insert_value = 64'h7e00;
  end
  wire [10:0] last_element = vl - 11'd1;

  // MERGE OF ONE DESTINATION GROUP
  reg [255:0] merged;
  reg [6:0] byte_index;
  reg [6:0] element;
  reg [2:0] byte_lane;
  reg body;
  reg take;
  reg [7:0] value;
  integer b;
  always @(*) begin
    for (b = 0; b < 32; b = b + 1) begin
      byte_index = {write_next_reg[1:0], b[4:0]};
      element = byte_index >> sew;
      byte_lane = byte_index[2:0] & ~(3'b111 << sew);
      body = ({4'd0, element} >= vstart) & ({4'd0, element} < vl) &
             (~masked | mask_reg[element]);
      value = shifted_reg[8*byte_index+:8];
      take = body;
      if (one & ~down & (element == 7'd0)) begin
        value = insert_value[8*byte_lane+:8];
      end else if (one & down & ({4'd0, element} == last_element)) begin
        value = insert_value[8*byte_lane+:8];
      end else if (~one & ~down) begin
        take = body & ({1'b0, element} >= offset);
      end else if (~one & down & (({2'd0, element} + {1'b0, offset}) >= {1'b0, vlmax})) begin
        value = 8'd0;
      end
      merged[8*b+:8] = take ? value : old_reg[8*byte_index+:8];
    end
  end

  // WRITE STAGE
  reg out_valid_reg;
  reg [1:0] out_group_reg;
  reg [255:0] out_data_reg;
  wire wr_fire = m_wr_valid & m_wr_ready;
  wire out_load = (phase_reg == PHASE_WRITE) & (write_next_reg != 3'd4) &
                  (~out_valid_reg | wr_fire);
  always @(posedge clk) begin
    if (out_load) begin
      out_group_reg <= write_next_reg[1:0];
      out_data_reg  <= merged;
    end
  end

  assign m_wr_valid = out_valid_reg & ~killed_reg & ~cur_killed;
  assign m_wr_preg = pd_list[5:0];
  assign m_wr_group = out_group_reg;
  assign m_wr_data = out_data_reg;

  // COMPLETION
  wire reads_back = (phase_reg != PHASE_LOAD) | (resp_count_reg == read_total);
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
      rdone_sent_reg <= 1'b0;
      write_next_reg <= 3'd0;
      writes_reg <= 3'd0;
      out_valid_reg <= 1'b0;
    end else begin
      if (accept_live) begin
        busy_reg <= 1'b1;
        killed_reg <= 1'b0;
        phase_reg <= PHASE_LOAD;
        read_count_reg <= 4'd0;
        resp_count_reg <= 4'd0;
        rdone_sent_reg <= 1'b0;
        write_next_reg <= 3'd0;
        writes_reg <= 3'd0;
        out_valid_reg <= 1'b0;
      end else begin
        if (rd_fire) read_count_reg <= read_count_reg + 4'd1;
        if (s_rd_valid) resp_count_reg <= resp_count_reg + 4'd1;
        if ((phase_reg == PHASE_LOAD) & ~killed_reg & (resp_count_reg == read_total)) begin
          phase_reg <= PHASE_SHIFT;
        end
        if (phase_reg == PHASE_SHIFT) phase_reg <= PHASE_WRITE;
        if (out_load) begin
          write_next_reg <= write_next_reg + 3'd1;
          out_valid_reg  <= 1'b1;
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
          out_valid_reg <= 1'b0;
          phase_reg <= PHASE_FINISH;
        end
        if (killed_reg & (outstanding == 4'd0) & ~s_rd_valid) begin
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
