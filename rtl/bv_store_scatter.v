// Write side of strided, indexed and segment stores, one element a cycle in element order.
`include "bv_defs.vh"

module bv_store_scatter #(
    parameter PA_W = 48,
    parameter BEAT_DEPTH = 8
) (
    input wire clk,
    input wire rst,
    input wire s_start,
    input wire [10:0] s_start_el,
    input wire [10:0] s_end_el,
    input wire [10:0] s_start_pair,
    input wire [10:0] s_end_pair,
    input wire [2:0] s_fields,  // fields per segment, less one
    input wire [1:0] s_field_log,  // registers per field, log 2
    input wire [1:0] s_eew_log,
    input wire [9:0] s_ring_base,  // request RAM entry of pair 0
    input wire s_req_valid,
    input wire [9:0] s_req_el,
    input wire [PA_W-1:0] s_req_addr,
    output wire m_rd_valid,
    input wire s_rd_fire,
    output wire [2:0] m_rd_reg,
    output wire [1:0] m_rd_group,
    input wire s_rd_resp_valid,
    input wire [255:0] s_rd_resp_data,
    input wire s_hold,  // an older store still forms beats
    output wire [10:0] m_el,
    input wire s_el_active,
    output wire m_beat_valid,
    output wire [PA_W-6:0] m_beat_addr,
    output wire [255:0] m_beat_data,
    output wire [31:0] m_beat_strb,
    input wire [4:0] s_beat_count,
    input wire s_beat_ready,
    output wire [10:0] m_pairs_left,  // pairs whose request entry is still to be read
    output wire m_busy,
    output wire m_done,
    output wire m_reads_done
);

  localparam BEAT_W = PA_W - 5;
  localparam SLOTS = 8;
  localparam RAM_W = 64;

  integer i;

  // PHASE STATE
  // Elements are walked as (segment, field) pairs. A plain strided or indexed store is a
  // segment store of one field.
  reg running_reg;
  reg [10:0] el_reg;  // segment
  reg [2:0] field_reg;
  reg [10:0] pair_reg;
  reg [10:0] end_reg;
  reg [10:0] end_pair_reg;
  reg [9:0] ring_base_reg;
  reg [2:0] fields_reg;
  reg [1:0] field_log_reg;
  reg [1:0] eew_log_reg;
  reg [5:0] issue_group_reg;
  reg [2:0] issue_field_reg;
  reg [4:0] group_last_reg;

  wire [13:0] start_byte = {3'd0, s_start_el} << s_eew_log;
  wire [13:0] last_byte = {3'd0, s_end_el - 11'd1} << s_eew_log;

  // REQUEST RAM
  // One physical address per translated element, written by the translation pass in pair order.
  wire [RAM_W-1:0] ram_read;
  wire ram_read_en;

  bv_ram_1r1w #(
      .DEPTH (1024),
      .WIDTH (RAM_W),
      .ADDR_W(10)
  ) u_requests (
      .clk      (clk),
      .s_wr_en  (s_req_valid),
      .s_wr_addr(s_req_el),
      .s_wr_data({{(RAM_W - PA_W) {1'b0}}, s_req_addr}),
      .s_wr_mask({RAM_W{1'b1}}),
      .s_rd_en  (ram_read_en),
      .s_rd_addr(ring_base_reg + pair_reg[9:0]),
      .m_rd_data(ram_read)
  );

  // GROUP SLOTS
  // Data groups are read group by group, every field of a group in turn, into a ring of
  // eight slots. A group's fields are freed together once its last segment is written.
  reg [255:0] slot_reg[0:SLOTS-1];
  reg [3:0] issued_reg;
  reg [3:0] arrived_reg;
  reg [3:0] freed_reg;
  reg reads_done_reg;

  wire [3:0] held = issued_reg - freed_reg;
  wire [3:0] ready_slots = arrived_reg - freed_reg;
  wire issue_open = running_reg & (issue_group_reg <= {1'b0, group_last_reg}) &
      (held < SLOTS);
  wire reads_all = (issue_group_reg > {1'b0, group_last_reg}) & (arrived_reg == issued_reg);

  assign m_rd_valid = issue_open;
  wire [3:0] rd_reg = ({1'b0, issue_field_reg} << field_log_reg) + {1'b0, issue_group_reg[4:2]};
  assign m_rd_reg = rd_reg[2:0];
  assign m_rd_group = issue_group_reg[1:0];

  // ELEMENT STAGE
  reg s1_valid_reg;
  reg [63:0] s1_value_reg;

  wire [4:0] el_byte = el_reg[4:0] << eew_log_reg;
  wire [4:0] size_low = (5'd1 << eew_log_reg) - 5'd1;
  wire el_group_end = ((el_byte | size_low) == 5'd31) | (el_reg + 11'd1 == end_reg);
  wire el_last_field = (field_reg == fields_reg);
  wire el_have = (ready_slots > {1'b0, field_reg});
  wire el_open = running_reg & ~s_hold & (pair_reg < end_pair_reg) & el_have &
      (({1'b0, s_beat_count} + {5'd0, s1_valid_reg}) < BEAT_DEPTH);
  wire el_write = el_open & s_el_active;
  wire group_free = el_open & el_last_field & el_group_end;

  assign m_el = el_reg;
  assign ram_read_en = el_write;

  wire [2:0] el_slot = freed_reg[2:0] + field_reg;
  wire [511:0] group_wide = {256'd0, slot_reg[el_slot]};
  wire [63:0] el_value = group_wide[{1'b0, el_byte, 3'd0}+:64];

  // BEAT MERGE
  // Consecutive written elements that share a beat are merged in element order, so a later
  // element's bytes win, also where they overlap, and the memory port sees one write per run.
  reg open_valid_reg;
  reg [BEAT_W-1:0] open_addr_reg;
  reg [255:0] open_data_reg;
  reg [31:0] open_strb_reg;

  wire [PA_W-1:0] s1_addr = ram_read[PA_W-1:0];
  reg [255:0] s1_wide;
  reg [31:0] s1_strb;

  always @(*) begin
    case (eew_log_reg)
      2'd0: begin
        s1_wide = {32{s1_value_reg[7:0]}};
        s1_strb = 32'h1 << s1_addr[4:0];
      end
      2'd1: begin
        s1_wide = {16{s1_value_reg[15:0]}};
        s1_strb = 32'h3 << s1_addr[4:0];
      end
      2'd2: begin
        s1_wide = {8{s1_value_reg[31:0]}};
        s1_strb = 32'hf << s1_addr[4:0];
      end
      default: begin
        s1_wide = {4{s1_value_reg}};
        s1_strb = 32'hff << s1_addr[4:0];
      end
    endcase
  end

  wire s1_same = open_valid_reg & (open_addr_reg == s1_addr[PA_W-1:5]);
  reg [255:0] merged_data;

  always @(*) begin
    for (i = 0; i < 32; i = i + 1) begin
      merged_data[i*8+:8] = s1_strb[i] ? s1_wide[i*8+:8] : open_data_reg[i*8+:8];
    end
  end

  wire pass_end = running_reg & (pair_reg >= end_pair_reg) & ~s1_valid_reg;
  wire flush = pass_end & open_valid_reg & s_beat_ready;
  wire beat_out = (s1_valid_reg & open_valid_reg & ~s1_same) | flush;

  assign m_beat_valid = beat_out;
  assign m_beat_addr = open_addr_reg;
  assign m_beat_data = open_data_reg;
  assign m_beat_strb = open_strb_reg;

  // A fault inside a segment leaves the later fields of its group unread by the pass, so the
  // pass also waits for every read it issued.
  wire finish = pass_end & ~open_valid_reg & reads_all;
  reg done_reg;

  always @(posedge clk) begin
    if (rst) begin
      running_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      open_valid_reg <= 1'b0;
      done_reg <= 1'b0;
      reads_done_reg <= 1'b0;
    end else begin
      done_reg <= finish;
      reads_done_reg <= s_rd_resp_valid & running_reg &
          (issue_group_reg > {1'b0, group_last_reg}) & (arrived_reg + 4'd1 == issued_reg);
      s1_valid_reg <= el_write;

      if (s_start) begin
        running_reg <= 1'b1;
        el_reg <= s_start_el;
        field_reg <= 3'd0;
        pair_reg <= s_start_pair;
        ring_base_reg <= s_ring_base;
        end_reg <= s_end_el;
        end_pair_reg <= s_end_pair;
        fields_reg <= s_fields;
        field_log_reg <= s_field_log;
        eew_log_reg <= s_eew_log;
        issue_group_reg <= {1'b0, start_byte[9:5]};
        issue_field_reg <= 3'd0;
        group_last_reg <= last_byte[9:5];
        issued_reg <= 4'd0;
        arrived_reg <= 4'd0;
        freed_reg <= 4'd0;
      end else if (running_reg) begin
        if (s_rd_fire) begin
          issued_reg <= issued_reg + 4'd1;
          if (issue_field_reg == fields_reg) begin
            issue_field_reg <= 3'd0;
            issue_group_reg <= issue_group_reg + 6'd1;
          end else begin
            issue_field_reg <= issue_field_reg + 3'd1;
          end
        end
        if (s_rd_resp_valid) begin
          arrived_reg <= arrived_reg + 4'd1;
        end
        if (el_open) begin
          pair_reg <= pair_reg + 11'd1;
          if (el_last_field) begin
            field_reg <= 3'd0;
            el_reg <= el_reg + 11'd1;
          end else begin
            field_reg <= field_reg + 3'd1;
          end
        end
        if (group_free) begin
          freed_reg <= freed_reg + {1'b0, fields_reg} + 4'd1;
        end
        if (finish) begin
          running_reg <= 1'b0;
        end
      end

      if (s1_valid_reg) begin
        open_valid_reg <= 1'b1;
        open_addr_reg  <= s1_addr[PA_W-1:5];
        if (s1_same) begin
          open_data_reg <= merged_data;
          open_strb_reg <= open_strb_reg | s1_strb;
        end else begin
          open_data_reg <= s1_wide;
          open_strb_reg <= s1_strb;
        end
      end else if (flush) begin
        open_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_rd_resp_valid && running_reg) begin
      slot_reg[arrived_reg[2:0]] <= s_rd_resp_data;
    end
    if (el_write) begin
      s1_value_reg <= el_value;
    end
  end

  assign m_busy = running_reg;
  assign m_done = done_reg;
  assign m_reads_done = reads_done_reg;

  assign m_pairs_left = running_reg ? (end_pair_reg - pair_reg) : 11'd0;

  wire unused = ^{ram_read, start_byte, last_byte, rd_reg[3]};

endmodule
