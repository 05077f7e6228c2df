// Write side of a strided, indexed or segment load: steers returned elements into field groups.
`include "bv_defs.vh"

module bv_load_steer (
    input  wire         clk,
    input  wire         rst,
    input  wire         s_clear,
    input  wire         s_active,
    input  wire [  2:0] s_fields,
    input  wire [  1:0] s_field_log,
    input  wire [  1:0] s_eew_log,
    input  wire [ 47:0] s_pd,
    input  wire [  7:0] s_zold,
    input  wire         s_slot,
    input  wire         s_elem_valid,
    output wire         s_elem_ready,
    input  wire [ 19:0] s_elem,
    input  wire         s_track_valid,
    output wire         s_track_ready,
    input  wire         s_track_two,
    input  wire         s_track_half,
    input  wire         s_rd_valid,
    output wire         s_rd_ready,
    input  wire [255:0] s_rd_data,
    input  wire         s_old_clear,
    input  wire         s_old_clear_slot,
    input  wire         s_old_valid,
    input  wire         s_old_slot,
    input  wire [  4:0] s_old_group,
    input  wire [255:0] s_old_data,
    input  wire         s_r_quiet,
    input  wire         s_r_finished,
    input  wire [  7:0] s_r_k,
    input  wire         s_quiet,
    output wire         m_rf_wr_valid,
    input  wire         m_rf_wr_ready,
    output wire [  5:0] m_rf_wr_preg,
    output wire [  1:0] m_rf_wr_group,
    output wire [255:0] m_rf_wr_data,
    output wire [ 31:0] m_rf_wr_strb,
    output wire         m_rf_wr_final,
    output wire         m_done
);

  localparam FIELDS = 8;

  integer f;
  integer b;

  // ELEMENT RECORD
  wire elem_new = s_elem[19];
  wire [5:0] elem_offset = s_elem[18:13];
  wire [4:0] elem_k = s_elem[12:8];
  wire [4:0] elem_pos = s_elem[7:3];
  wire [2:0] elem_field = s_elem[2:0];

  // STATE
  reg [5:0] cur_k_reg;
  reg have_first_reg;
  reg [511:0] line_reg;
  reg [255:0] asm_data_reg[0:FIELDS-1];
  reg [31:0] asm_mask_reg[0:FIELDS-1];
  reg [255:0] wb_data_reg[0:FIELDS-1];
  reg [31:0] wb_mask_reg[0:FIELDS-1];
  reg [3:0] wb_count_reg;
  reg [2:0] wb_field_reg;
  reg [4:0] wb_k_reg;
  reg [63:0] old_valid_reg;
  reg old_fresh_reg;
  reg [4:0] old_addr_reg;

  wire [5:0] groups_per_field = 6'd4 << s_field_log;

  // BEATS
  // Beats are taken only as elements use them, so a beat of a younger load never waits
  // here and nothing is left to drop when that load is killed.
  wire beat_valid = s_rd_valid;
  wire beat_take;
  wire [255:0] beat_data = s_rd_data;

  // ELEMENT APPLY
  // The first element of a request takes the request's beats. A single beat is used at once,
  // and the first of two beats waits in the line register for the second.
  // The first element of the next group is taken in the cycle that flushes the last one.
  wire flush;
  wire [5:0] apply_k = flush ? cur_k_reg + 6'd1 : cur_k_reg;
  wire in_group = s_elem_valid & (elem_k == apply_k[4:0]) & (apply_k != groups_per_field);
  wire need_beats = in_group & elem_new;
  wire take_first = need_beats & s_track_valid & s_track_two & ~have_first_reg & beat_valid;
  wire apply = in_group & (~elem_new | (s_track_valid & beat_valid &
                                        (~s_track_two | have_first_reg)));
  reg [511:0] source;

  always @* begin
    source = line_reg;
    if (elem_new) begin
      if (s_track_two) begin
        source = {beat_data, line_reg[255:0]};
      end else if (s_track_half) begin
        source = {beat_data, line_reg[255:0]};
      end else begin
        source = {line_reg[511:256], beat_data};
      end
    end
  end

  wire [575:0] source_padded = {64'd0, source};
  wire [63:0] value = source_padded[{1'b0, elem_offset, 3'd0}+:64];
  reg [255:0] insert_data;
  reg [31:0] insert_mask;
  reg [2:0] lane_byte;
  wire [2:0] size_mask = ~(3'b111 << s_eew_log);
  wire [4:0] elem_first = elem_pos & ~{2'd0, size_mask};

  // An element is aligned to its size in both the line and the group, so each group byte
  // takes the value byte at its own position within the element.
  always @* begin
    for (b = 0; b < 32; b = b + 1) begin
      lane_byte = b[2:0] & size_mask;
      insert_data[b*8+:8] = value[{lane_byte, 3'd0}+:8];
      insert_mask[b] = ((b[4:0] & ~{2'd0, size_mask}) == elem_first);
    end
  end

  // FLUSH
  // A group is complete once the element stream has moved past it.
  wire passed = (s_elem_valid & (elem_k != cur_k_reg[4:0])) |
      (~s_elem_valid & s_r_quiet & (s_r_finished | (s_r_k > {2'd0, cur_k_reg})));
  assign flush = s_active & (cur_k_reg != groups_per_field) & (wb_count_reg == 4'd0) & passed;

  // GROUP WRITER
  wire [4:0] wb_abs = ({2'd0, wb_field_reg} << (2 + s_field_log)) | wb_k_reg;
  wire [4:0] wb_next_abs = ({2'd0, wb_field_reg + 3'd1} << (2 + s_field_log)) | wb_k_reg;
  wire wb_zero = s_zold[wb_abs[4:2]];
  wire writing = (wb_count_reg != 4'd0);
  wire write_valid = writing & (wb_zero | (old_fresh_reg & (old_addr_reg == wb_abs)));
  wire write_fire = m_rf_wr_valid & m_rf_wr_ready;
  wire [4:0] ram_addr = ~writing ? cur_k_reg[4:0] : (write_fire ? wb_next_abs : wb_abs);
  wire [255:0] old_data;
  reg [255:0] merged;

  bv_ram_1r1w #(
      .DEPTH (64),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_old (
      .clk      (clk),
      .s_wr_en  (s_old_valid),
      .s_wr_addr({s_old_slot, s_old_group}),
      .s_wr_data(s_old_data),
      .s_wr_mask({256{1'b1}}),
      .s_rd_en  (1'b1),
      .s_rd_addr({s_slot, ram_addr}),
      .m_rd_data(old_data)
  );

  always @* begin
    for (b = 0; b < 32; b = b + 1) begin
      if (wb_mask_reg[wb_field_reg][b]) begin
        merged[b*8+:8] = wb_data_reg[wb_field_reg][b*8+:8];
      end else begin
        merged[b*8+:8] = wb_zero ? 8'd0 : old_data[b*8+:8];
      end
    end
  end

  assign m_rf_wr_valid = write_valid & ~s_quiet;
  assign m_rf_wr_preg = s_pd[wb_abs[4:2]*6+:6];
  assign m_rf_wr_group = wb_abs[1:0];
  assign m_rf_wr_data = merged;
  assign m_rf_wr_strb = {32{1'b1}};
  assign m_rf_wr_final = 1'b1;

  assign s_elem_ready = apply;
  assign s_track_ready = apply & elem_new;
  assign beat_take = take_first | (apply & elem_new);
  assign s_rd_ready = beat_take;
  assign m_done = (cur_k_reg == groups_per_field) & ~writing;

  // STATE UPDATE
  always @(posedge clk) begin
    if (rst | s_clear) begin
      cur_k_reg <= 6'd0;
      have_first_reg <= 1'b0;
      wb_count_reg <= 4'd0;
      old_fresh_reg <= 1'b0;
      for (f = 0; f < FIELDS; f = f + 1) begin
        asm_mask_reg[f] <= 32'd0;
      end
    end else begin
      if (take_first) begin
        have_first_reg <= 1'b1;
      end else if (apply & elem_new) begin
        have_first_reg <= 1'b0;
      end
      if (flush) begin
        cur_k_reg <= cur_k_reg + 6'd1;
        wb_count_reg <= {1'b0, s_fields} + 4'd1;
        for (f = 0; f < FIELDS; f = f + 1) begin
          asm_mask_reg[f] <= 32'd0;
        end
      end else if (write_fire) begin
        wb_count_reg <= wb_count_reg - 4'd1;
      end
      if (apply) begin
        asm_mask_reg[elem_field] <= (flush ? 32'd0 : asm_mask_reg[elem_field]) | insert_mask;
      end

      // The buffer answers a cycle after the address, and a word written in that cycle is
      // read stale, so the flag is sampled with the address.
      old_fresh_reg <= old_valid_reg[{s_slot, ram_addr}];
    end
  end

  // OLD VALUES
  // Each of the two loads in flight keeps its old values in one half of the buffer.
  always @(posedge clk) begin
    if (rst) begin
      old_valid_reg <= 64'd0;
    end else begin
      if (s_old_clear) begin
        old_valid_reg[{s_old_clear_slot, 5'd0}+:32] <= 32'd0;
      end
      if (s_old_valid) begin
        old_valid_reg[{s_old_slot, s_old_group}] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    old_addr_reg <= ram_addr;
    if (take_first) begin
      line_reg[255:0] <= beat_data;
    end
    if (apply & elem_new) begin
      line_reg <= source;
    end
    if (apply) begin
      for (b = 0; b < 32; b = b + 1) begin
        if (insert_mask[b]) begin
          asm_data_reg[elem_field][b*8+:8] <= insert_data[b*8+:8];
        end
      end
    end
    if (flush) begin
      wb_field_reg <= 3'd0;
      wb_k_reg <= cur_k_reg[4:0];
      for (f = 0; f < FIELDS; f = f + 1) begin
        wb_data_reg[f] <= asm_data_reg[f];
        wb_mask_reg[f] <= asm_mask_reg[f];
      end
    end else if (write_fire) begin
      wb_field_reg <= wb_field_reg + 3'd1;
    end
  end

endmodule
