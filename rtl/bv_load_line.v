// Line engine of the load unit: unit-stride, fault-only-first, whole-register and mask loads.
`include "bv_defs.vh"

module bv_load_line #(
    parameter PA_W = 48
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 s_uop_valid,
    output wire                 s_uop_ready,
    input  wire [`BV_UOP_W-1:0] s_uop,
    input  wire                 s_kill,
    input  wire [         31:0] s_kill_mask,
    input  wire [          4:0] s_rob_head,
    output wire                 m_tlb_valid,
    input  wire                 m_tlb_ready,
    output wire [  PA_W-12-1:0] m_tlb_vpn,
    output wire [          1:0] m_tlb_priv,
    output wire                 m_tlb_sum,
    output wire                 m_tlb_mxr,
    input  wire                 s_tlb_valid,
    input  wire [          1:0] s_tlb_result,
    input  wire                 s_tlb_access,
    input  wire [  PA_W-12-1:0] s_tlb_ppn,
    input  wire                 s_tlb_mega,
    input  wire                 s_tlb_walk_done,
    output wire                 m_rd_valid,
    input  wire                 m_rd_ready,
    output wire [     PA_W-1:0] m_rd_addr,
    output wire                 m_rd_two,
    output wire [          4:0] m_rd_rob,
    input  wire                 s_rd_valid,
    output wire                 s_rd_ready,
    input  wire [        255:0] s_rd_data,
    output wire                 m_rf_rd_valid,
    input  wire                 m_rf_rd_ready,
    output wire [          5:0] m_rf_rd_preg,
    output wire [          1:0] m_rf_rd_group,
    output wire                 m_rf_rd_zero,
    input  wire                 s_rf_rd_valid,
    input  wire [        255:0] s_rf_rd_data,
    output wire                 m_rf_wr_valid,
    input  wire                 m_rf_wr_ready,
    output wire [          5:0] m_rf_wr_preg,
    output wire [          1:0] m_rf_wr_group,
    output wire [        255:0] m_rf_wr_data,
    output wire [         31:0] m_rf_wr_strb,
    output wire                 m_rf_wr_final,
    output wire                 m_status_valid,
    output wire [          4:0] m_status_rob,
    output wire                 m_status_trap,
    output wire [          4:0] m_status_cause,
    output wire [         63:0] m_status_tval,
    output wire [         10:0] m_status_vstart,
    output wire                 m_status_vl_valid,
    output wire [         10:0] m_status_vl,
    output wire                 m_rdone_valid,
    output wire [          4:0] m_rdone_rob,
    output wire                 m_done_valid,
    output wire [          4:0] m_done_rob,
    input  wire                 s_stq_valid,
    input  wire [          4:0] s_stq_rob,
    output wire [   PA_W-6-1:0] m_ldchk_line,
    output wire [          4:0] m_ldchk_rob,
    input  wire                 s_ldchk_block,
    input  wire [   PA_W-6-1:0] s_stchk_line,
    input  wire [          4:0] s_stchk_rob,
    output wire                 m_stchk_block,
    output wire                 m_idle
);

  localparam PPN_W = PA_W - 12;
  localparam LINE_W = PA_W - 6;
  localparam RING = 4;

  localparam ST_IDLE = 2'd0;
  localparam ST_MASK = 2'd1;
  localparam ST_RUN = 2'd2;
  localparam ST_SETUP = 2'd3;

  localparam ENT_PEND = 3'd0;  // lookup sent, answer next cycle
  localparam ENT_WAIT = 3'd1;  // missed, waiting for a walk to end
  localparam ENT_RETRY = 3'd2;
  localparam ENT_HIT = 3'd3;
  localparam ENT_FAULT = 3'd4;

  localparam CAUSE_PAGE = 2'd0;
  localparam CAUSE_ACCESS = 2'd1;
  localparam CAUSE_MISALIGN = 2'd2;

  integer i;

  // LOAD STATE
  reg [1:0] state_reg;
  reg rst_hold_reg;
  reg [4:0] rob_reg;
  reg [63:0] base_reg;
  reg [1:0] eew_log_reg;
  reg [1:0] priv_reg;
  reg sum_reg;
  reg mxr_reg;
  reg [47:0] pd_reg;
  reg [47:0] pold_reg;
  reg [7:0] zold_reg;
  reg [5:0] pm_reg;
  reg [10:0] start_reg;  // first byte of the destination image to load
  reg [10:0] end_reg;  // byte after the last one
  reg [10:0] first_offset_reg;  // first and last byte counted from the base's line
  reg [52:0] base_up_reg;  // base bits 63:11 plus one
  reg [10:0] last_offset_reg;
  reg [5:0] groups_reg;
  reg [4:0] last_line_reg;
  reg misaligned_reg;
  reg ff_reg;
  reg [1023:0] byte_mask_reg;  // one bit per destination byte, from v0
  reg [2:0] mask_sent_reg;
  reg [2:0] mask_groups_reg;
  reg mask_reads_reg;

  // TRANSLATION STATE
  reg [4:0] line_ptr_reg;
  reg [57:0] line_number_reg;
  reg signed [13:0] window_low_reg;  // first active byte, counted from the current line
  reg signed [13:0] window_high_reg;
  reg line_done_reg;
  reg [1:0] ring_head_reg;
  reg [1:0] ring_tail_reg;
  reg [2:0] ring_count_reg;
  reg [2:0] ent_state_reg[0:RING-1];
  reg [4:0] ent_line_reg[0:RING-1];
  reg [PA_W-12-1:0] ent_vpn_reg[0:RING-1];
  reg [5:0] ent_first_reg[0:RING-1];
  reg [RING-1:0] ent_two_reg;
  reg [RING-1:0] ent_half_reg;
  reg [1:0] ent_cause_reg[0:RING-1];
  reg [PPN_W-1:0] ent_ppn_reg[0:RING-1];
  reg answer_due_reg;
  reg answer_done_seen_reg;  // a walk ended while the lookup was accepted
  reg [1:0] answer_index_reg;
  reg fault_reg;
  reg [1:0] fault_cause_reg;
  reg [10:0] fault_byte_reg;
  reg status_sent_reg;
  reg [LINE_W-1:0] hull_low_reg;
  reg [LINE_W-1:0] hull_high_reg;
  reg hull_valid_reg;

  // WRITE SIDE
  // The write side finishes the older of two loads (old values, beats, group writes,
  // reads-done and done) while the issue side translates and reads for the next one.
  reg back_active_reg;
  reg back_same_reg;  // the issue side still works on the same load
  reg front_in_back_reg;  // the issue side's load has been handed to the write side
  reg [1:0] front_gen_reg;
  reg [1:0] back_gen_reg;
  reg [4:0] back_rob_reg;
  reg [4:0] back_rotate_reg;
  reg [47:0] back_pd_reg;
  reg [47:0] back_pold_reg;
  reg [7:0] back_zold_reg;
  reg [10:0] back_start_reg;
  reg [10:0] back_end_reg;
  reg [5:0] back_groups_reg;
  reg [1023:0] back_mask_reg;
  reg back_translated_reg;
  reg back_fault_reg;
  reg [10:0] fill_end_reg;  // end of the memory bytes, from the next values of the three below
  reg [10:0] back_fault_byte_reg;
  reg [LINE_W-1:0] back_hull_low_reg;
  reg [LINE_W-1:0] back_hull_high_reg;
  reg back_hull_valid_reg;

  // REGISTER READ AND WRITE STATE
  reg rdone_sent_reg;

  wire accept_ok = ~rst & ~rst_hold_reg;
  wire active = (state_reg != ST_IDLE);
  wire kill_front;
  wire kill_back;
  wire quiet = rst | kill_front;
  wire back_quiet = rst | kill_back;

  // DECODE
  wire [4:0] uop_lumop = s_uop[`BV_UOP_INSN_LSB+20+:5];
  wire [2:0] uop_width = s_uop[`BV_UOP_INSN_LSB+12+:3];
  wire is_whole = (uop_lumop == `BV_LUMOP_WHOLE);
  wire is_mask_load = (uop_lumop == `BV_LUMOP_MASK);
  wire is_ff = (uop_lumop == `BV_LUMOP_FF);
  wire is_masked = ~is_whole & ~is_mask_load & ~s_uop[`BV_UOP_INSN_LSB+`BV_VM];
  wire [3:0] uop_nreg = (s_uop[`BV_UOP_NREG] == 4'd0) ? 4'd1 : s_uop[`BV_UOP_NREG];
  wire [10:0] uop_vl = s_uop[`BV_UOP_VL];
  wire [10:0] uop_vstart = s_uop[`BV_UOP_VSTART];
  wire [63:0] uop_base = s_uop[`BV_UOP_SCALAR];
  reg [1:0] uop_eew_log;
  reg [13:0] uop_start;
  reg [13:0] uop_end;
  wire [13:0] uop_total = {3'd0, uop_nreg, 7'd0};
  // Taken unclamped for the first line: a clamped start leaves nothing to load.
  wire [13:0] uop_vstart_bytes = {3'd0, uop_vstart} << uop_eew_log;

  always @* begin
    case (uop_width)
      `BV_WIDTH_E16: uop_eew_log = 2'd1;
      `BV_WIDTH_E32: uop_eew_log = 2'd2;
      `BV_WIDTH_E64: uop_eew_log = 2'd3;
      default: uop_eew_log = 2'd0;
    endcase
    if (is_mask_load) begin
      uop_eew_log = 2'd0;
    end
    uop_start = {3'd0, uop_vstart} << uop_eew_log;
    if (is_whole) begin
      uop_end = uop_total;
    end else if (is_mask_load) begin
      uop_end = ({3'd0, uop_vl} + 14'd7) >> 3;
    end else begin
      uop_end = {3'd0, uop_vl} << uop_eew_log;
    end
    if (uop_end > uop_total) begin
      uop_end = uop_total;
    end
    if (uop_start > uop_end) begin
      uop_start = uop_end;
    end
  end

  wire [10:0] first_offset = first_offset_reg;
  wire [10:0] last_offset = last_offset_reg;
  wire uop_fire = s_uop_valid & s_uop_ready;
  wire uop_mask_reads = is_masked & ~s_uop[`BV_UOP_ZM];

  wire mask_read = (state_reg == ST_MASK) & (mask_sent_reg != mask_groups_reg);

  // REGISTER READ TAGS
  // Every read answer comes back in order a fixed time later, so one tag per read is kept.
  wire tag_push;
  wire tag_ready;
  wire [5:0] old_ptr;
  wire tag_valid;
  wire [6:0] tag_head;
  wire [3:0] tag_count;
  wire tag_is_old = tag_head[6];
  wire [5:0] tag_index = tag_head[5:0];

  bv_fifo #(
      .WIDTH  (7),
      .DEPTH  (8),
      .DEPTH_W(3)
  ) u_tags (
      .clk    (clk),
      .rst    (rst),
      .s_valid(tag_push),
      .s_ready(tag_ready),
      .s_data ({~mask_read, mask_read ? {3'd0, mask_sent_reg} : old_ptr}),
      .m_valid(tag_valid),
      .m_ready(s_rf_rd_valid),
      .m_data (tag_head),
      .m_count(tag_count)
  );

  // LINE WINDOW
  wire [5:0] base_line_offset = base_reg[5:0];
  // The line number and the active byte window of the current line are kept in registers
  // and stepped with the line, to keep the base add off the lookup path.
  wire [57:0] line_number = line_number_reg;
  // The first line number is base line + first line, with the upper bits taken from the base
  // or from its increment, made when the load is taken.
  wire [5:0] first_line_low = {1'b0, base_reg[10:6]} + {1'b0, first_offset[10:6]};
  wire first_carry = first_line_low[5];
  wire signed [13:0] first_line_byte = {3'b000, first_offset[10:6], 6'd0} - {8'd0, base_line_offset};
  wire [2175:0] mask_padded = {1088'd0, byte_mask_reg, 64'd0};
  wire [127:0] mask_pair = mask_padded[{1'b0, line_ptr_reg, 6'd0}+:128];
  wire [127:0] mask_shifted = mask_pair >> (7'd64 - {1'b0, base_line_offset});
  reg [63:0] line_active;
  reg [5:0] line_first;
  reg signed [13:0] byte_pos;

  always @* begin
    for (i = 0; i < 64; i = i + 1) begin
      byte_pos = {8'd0, i[5:0]};
      line_active[i] = mask_shifted[i] & (byte_pos >= window_low_reg) & (byte_pos < window_high_reg);
    end
    line_first = 6'd0;
    for (i = 63; i >= 0; i = i - 1) begin
      if (line_active[i]) begin
        line_first = i[5:0];
      end
    end
  end

  wire line_any = |line_active;
  wire line_low = |line_active[31:0];
  wire line_high = |line_active[63:32];
  // An M-mode address is physical and must lie below 2^PA_W, else it takes an access fault.
  wire machine = (priv_reg == `BV_PRIV_M);
  wire line_canonical = machine ? (line_number[57:PA_W-6] == {(64 - PA_W) {1'b0}}) :
      (line_number[57:32] == {26{line_number[32]}});

  // LOOKUP CHOICE
  reg [RING-1:0] retry_vec;
  reg [RING-1:0] hit_vec;
  reg [RING-1:0] fault_vec;
  reg [RING-1:0] live_vec;
  reg retry_found;
  reg [1:0] retry_index;
  reg [1:0] position;
  reg [1:0] slot;

  always @* begin
    for (i = 0; i < RING; i = i + 1) begin
      position = i[1:0] - ring_head_reg;
      live_vec[i] = {1'b0, position} < ring_count_reg;
      retry_vec[i] = live_vec[i] & (ent_state_reg[i] == ENT_RETRY);
      hit_vec[i] = live_vec[i] & (ent_state_reg[i] == ENT_HIT);
      fault_vec[i] = live_vec[i] & (ent_state_reg[i] == ENT_FAULT);
    end
    retry_found = 1'b0;
    retry_index = ring_head_reg;
    for (i = RING - 1; i >= 0; i = i - 1) begin
      slot = ring_head_reg + i[1:0];
      if (retry_vec[slot]) begin
        retry_found = 1'b1;
        retry_index = slot;
      end
    end
  end

  wire running = (state_reg == ST_RUN) & ~fault_reg;
  wire new_lines = running & ~line_done_reg & ~(|fault_vec);
  wire ring_full = (ring_count_reg == RING);
  wire line_fault = line_any & (misaligned_reg | ~line_canonical);
  wire new_lookup = new_lines & ~ring_full & line_any & ~line_fault & ~retry_found;
  wire new_fault = new_lines & ~ring_full & line_fault & ~retry_found;
  wire line_skip = new_lines & ~line_any;
  wire retry_lookup = running & retry_found;

  assign m_tlb_valid = (retry_lookup | new_lookup) & ~quiet;
  assign m_tlb_vpn   = retry_found ? ent_vpn_reg[retry_index] : line_number[PA_W-7:6];
  assign m_tlb_priv  = priv_reg;
  assign m_tlb_sum   = sum_reg;
  assign m_tlb_mxr   = mxr_reg;

  wire tlb_fire = m_tlb_valid & m_tlb_ready;
  wire line_step = (new_lookup & tlb_fire) | new_fault | line_skip;
  wire ring_push = (new_lookup & tlb_fire) | new_fault;

  // READ ISSUE
  wire [2:0] head_state = ent_state_reg[ring_head_reg];
  wire head_live = (ring_count_reg != 3'd0);
  wire head_hit = head_live & (head_state == ENT_HIT);
  wire head_fault = head_live & (head_state == ENT_FAULT);
  wire [4:0] head_line = ent_line_reg[ring_head_reg];
  wire [5:0] head_line_pa = base_reg[11:6] + {1'b0, head_line};
  wire [LINE_W-1:0] head_pa_line = {ent_ppn_reg[ring_head_reg], head_line_pa};
  wire [4:0] stq_age = s_stq_rob - s_rob_head;
  wire [4:0] load_age = rob_reg - s_rob_head;
  wire older_store = s_stq_valid & (stq_age < load_age);
  wire track_ready;
  wire issue = running & head_hit & ~s_ldchk_block & ~older_store & track_ready;
  wire issue_fire = m_rd_valid & m_rd_ready;
  wire [5:0] first_beat = {head_line, ent_half_reg[ring_head_reg]} - {5'd0, base_reg[5]};

  assign m_rd_valid = issue & ~quiet;
  assign m_rd_addr = {
    head_pa_line, ~ent_two_reg[ring_head_reg] & ent_half_reg[ring_head_reg], 5'd0
  };
  assign m_rd_two = ent_two_reg[ring_head_reg];
  assign m_rd_rob = rob_reg;
  assign m_ldchk_line = head_pa_line;
  assign m_ldchk_rob = rob_reg;

  wire ring_pop = issue_fire | (running & head_fault);
  wire lines_translated = line_done_reg & (hit_vec == live_vec);
  wire translated = (state_reg == ST_RUN) & (fault_reg | lines_translated);

  // RING AND TRANSLATION UPDATE
  wire answer_hit = (state_reg == ST_RUN) & answer_due_reg & s_tlb_valid &
      (s_tlb_result == `BV_TLB_HIT);
  wire [5:0] answer_line_pa = base_reg[11:6] + {1'b0, ent_line_reg[answer_index_reg]};
  wire [LINE_W-1:0] answer_pa_line = {s_tlb_ppn, answer_line_pa};

  always @(posedge clk) begin
    if (rst | kill_front | (state_reg == ST_SETUP)) begin
      ring_head_reg <= 2'd0;
      ring_tail_reg <= 2'd0;
      ring_count_reg <= 3'd0;
      answer_due_reg <= 1'b0;
      fault_reg <= 1'b0;
      hull_valid_reg <= 1'b0;
      line_ptr_reg <= first_offset[10:6];
      line_number_reg <= {first_carry ? base_up_reg : base_reg[63:11], first_line_low[4:0]};
      window_low_reg <= $signed({3'd0, start_reg}) - first_line_byte;
      window_high_reg <= $signed({3'd0, end_reg}) - first_line_byte;
      line_done_reg <= (start_reg == end_reg);
      last_line_reg <= last_offset[10:6];
    end else if (state_reg == ST_RUN) begin
      answer_due_reg <= tlb_fire;
      answer_done_seen_reg <= s_tlb_walk_done;
      answer_index_reg <= retry_found ? retry_index : ring_tail_reg;

      if (line_step) begin
        line_ptr_reg <= line_ptr_reg + 5'd1;
        line_number_reg <= line_number_reg + 58'd1;
        window_low_reg <= window_low_reg - 14'sd64;
        window_high_reg <= window_high_reg - 14'sd64;
        line_done_reg <= (line_ptr_reg == last_line_reg);
      end

      for (i = 0; i < RING; i = i + 1) begin
        if (s_tlb_walk_done && ent_state_reg[i] == ENT_WAIT) begin
          ent_state_reg[i] <= ENT_RETRY;
        end
      end
      if (answer_due_reg & s_tlb_valid) begin
        case (s_tlb_result)
          `BV_TLB_HIT: ent_state_reg[answer_index_reg] <= ENT_HIT;
          `BV_TLB_MISS:
          ent_state_reg[answer_index_reg] <=
              (s_tlb_walk_done | answer_done_seen_reg) ? ENT_RETRY : ENT_WAIT;
          default: ent_state_reg[answer_index_reg] <= ENT_FAULT;
        endcase
        ent_ppn_reg[answer_index_reg]   <= s_tlb_ppn;
        ent_cause_reg[answer_index_reg] <= s_tlb_access ? CAUSE_ACCESS : CAUSE_PAGE;
      end
      if (retry_lookup & tlb_fire) begin
        ent_state_reg[retry_index] <= ENT_PEND;
      end

      if (ring_push) begin
        ent_state_reg[ring_tail_reg] <= new_fault ? ENT_FAULT : ENT_PEND;
        ent_cause_reg[ring_tail_reg] <= misaligned_reg ? CAUSE_MISALIGN :
            machine ? CAUSE_ACCESS : CAUSE_PAGE;
        ent_line_reg[ring_tail_reg] <= line_ptr_reg;
        ent_vpn_reg[ring_tail_reg] <= line_number[PA_W-7:6];
        ent_first_reg[ring_tail_reg] <= line_first;
        ent_two_reg[ring_tail_reg] <= line_low & line_high;
        ent_half_reg[ring_tail_reg] <= ~line_low;
        ring_tail_reg <= ring_tail_reg + 2'd1;
      end
      if (ring_pop) begin
        ring_head_reg <= ring_head_reg + 2'd1;
      end
      ring_count_reg <= ring_count_reg + {2'd0, ring_push} - {2'd0, ring_pop};

      // The oldest entry holds the lowest unread element, so its fault is the precise one.
      if (running & head_fault) begin
        fault_reg <= 1'b1;
        fault_cause_reg <= ent_cause_reg[ring_head_reg];
        fault_byte_reg <= {head_line, ent_first_reg[ring_head_reg]} - {5'd0, base_line_offset};
        ring_count_reg <= 3'd0;
      end

      // The hull grows with every translated line, not with every read sent, because a
      // younger store must not write a line whose read is still held back.
      if (answer_hit) begin
        if (~hull_valid_reg || answer_pa_line < hull_low_reg) begin
          hull_low_reg <= answer_pa_line;
        end
        if (~hull_valid_reg || answer_pa_line > hull_high_reg) begin
          hull_high_reg <= answer_pa_line;
        end
        hull_valid_reg <= 1'b1;
      end
    end
  end

  // OLD VALUE READS
  wire old_read;
  wire old_done;
  wire [5:0] old_preg;

  assign m_rf_rd_valid = mask_read ? tag_ready & ~quiet : old_read & tag_ready & ~back_quiet;
  assign m_rf_rd_preg = mask_read ? pm_reg : old_preg;
  assign m_rf_rd_group = mask_read ? mask_sent_reg[1:0] : old_ptr[1:0];
  assign m_rf_rd_zero = 1'b0;
  assign tag_push = m_rf_rd_valid & m_rf_rd_ready;

  wire old_answer = s_rf_rd_valid & tag_is_old & back_active_reg;
  wire mask_answer = s_rf_rd_valid & ~tag_is_old & (state_reg == ST_MASK);

  // WRITE SIDE
  wire back_load;
  wire written;
  wire reads_pending;
  wire back_open;

  bv_load_fill u_fill (
      .clk            (clk),
      .s_clear        (rst | kill_back | back_load),
      .s_beat_clear   (rst | kill_back),
      .s_quiet        (back_quiet),
      .s_active       (back_active_reg),
      .s_front_active (active),
      .s_front_gen    (front_gen_reg),
      .s_gen          (back_gen_reg),
      .s_rotate       (back_rotate_reg),
      .s_pd           (back_pd_reg),
      .s_zold         (back_zold_reg),
      .s_start        (back_start_reg),
      .s_fill_end     (fill_end_reg),
      .s_groups       (back_groups_reg),
      .s_mask         (back_mask_reg),
      .s_base_rotate  (base_reg[4:0]),
      .s_end          (back_end_reg),
      .s_pold         (back_pold_reg),
      .s_translated   (back_translated_reg),
      .s_fault        (back_fault_reg),
      .s_fault_byte   (back_fault_byte_reg),
      .s_issue        (issue_fire),
      .s_issue_beat   (first_beat),
      .s_issue_two    (ent_two_reg[ring_head_reg]),
      .m_issue_ready  (track_ready),
      .s_rd_valid     (s_rd_valid),
      .s_rd_ready     (s_rd_ready),
      .s_rd_data      (s_rd_data),
      .m_reads_pending(reads_pending),
      .m_back_open    (back_open),
      .m_old_read     (old_read),
      .s_old_taken    (old_read & ~mask_read & tag_push),
      .m_old_ptr      (old_ptr),
      .m_old_preg     (old_preg),
      .m_old_done     (old_done),
      .s_old_valid    (old_answer),
      .s_old_index    (tag_index),
      .s_old_data     (s_rf_rd_data),
      .m_rf_wr_valid  (m_rf_wr_valid),
      .m_rf_wr_ready  (m_rf_wr_ready),
      .m_rf_wr_preg   (m_rf_wr_preg),
      .m_rf_wr_group  (m_rf_wr_group),
      .m_rf_wr_data   (m_rf_wr_data),
      .m_rf_wr_strb   (m_rf_wr_strb),
      .m_rf_wr_final  (m_rf_wr_final),
      .m_written      (written)
  );

  // COMPLETION
  wire rdone_now = back_active_reg & ~rdone_sent_reg & back_translated_reg &
      old_done & (tag_count == 4'd0);
  wire status_now = translated & ~status_sent_reg;
  wire done_now = back_active_reg & written &
      (rdone_sent_reg | rdone_now) & (~back_same_reg | status_sent_reg | status_now);

  // A fault-only-first load trims vl at a fault past element 0 instead of trapping.
  wire [10:0] fault_element = fault_byte_reg >> eew_log_reg;
  wire trim = ff_reg & fault_reg & (fault_element != 11'd0);
  wire trap = fault_reg & ~trim;

  assign m_status_valid = status_now & ~quiet;
  assign m_status_rob = rob_reg;
  assign m_status_trap = trap;
  assign m_status_cause = ~trap ? 5'd0 :
      (fault_cause_reg == CAUSE_MISALIGN) ? `BV_CAUSE_LD_MISALIGN :
      (fault_cause_reg == CAUSE_ACCESS) ? `BV_CAUSE_LD_ACCESS : `BV_CAUSE_LD_PAGE;
  assign m_status_tval = trap ? base_reg + {53'd0, fault_byte_reg} : 64'd0;
  assign m_status_vstart = trap ? fault_element : 11'd0;
  assign m_status_vl_valid = trim;
  assign m_status_vl = trim ? fault_element : 11'd0;
  assign m_rdone_valid = rdone_now & ~back_quiet;
  assign m_rdone_rob = back_rob_reg;
  assign m_done_valid = done_now & ~back_quiet;
  assign m_done_rob = back_rob_reg;

  // STORE CHECK
  wire [4:0] store_age = s_stchk_rob - s_rob_head;
  wire reads_open = ~translated | (|hit_vec) | reads_pending;
  wire in_hull = hull_valid_reg & (s_stchk_line >= hull_low_reg) & (s_stchk_line <= hull_high_reg);
  wire front_block = active & (load_age < store_age) & reads_open & (~translated | in_hull);
  wire [4:0] back_age = back_rob_reg - s_rob_head;
  wire back_in_hull = back_hull_valid_reg & (s_stchk_line >= back_hull_low_reg) &
      (s_stchk_line <= back_hull_high_reg);
  wire back_block = back_active_reg & ~back_same_reg & (back_age < store_age) & back_open &
      back_in_hull;
  assign m_stchk_block = front_block | back_block;

  // Fields of other load modes, and the page size, which the merged PPN already covers.
  wire unused_inputs = &{s_uop[502:479], s_uop[464:321], s_uop[220:152], s_uop[87:81],
                         s_uop[76:37], s_uop[31:26], s_uop[19:15], s_uop[11:0], s_tlb_mega,
                         tag_valid, first_offset[5:0], last_offset[5:0], line_number[5:0],
                         uop_vstart_bytes[13:11]};

  assign s_uop_ready = accept_ok & ~active & (tag_count == 4'd0);
  assign m_idle = ~active & ~back_active_reg & (tag_count == 4'd0);

  // CONTROL
  wire mask_done = (state_reg == ST_MASK) & (mask_sent_reg == mask_groups_reg) &
      (tag_count == 4'd0);
  wire enter_run = ((state_reg == ST_SETUP) & ~mask_reads_reg) | mask_done;
  wire issue_finished = fault_reg | (line_done_reg & (ring_count_reg == 3'd0));
  wire front_release = (state_reg == ST_RUN) & back_same_reg & issue_finished & status_sent_reg;
  // The write side takes the next load in the cycle the last one is done, with no gap.
  assign back_load = (enter_run | (state_reg == ST_RUN)) & ~front_in_back_reg &
      (~back_active_reg | (done_now & ~back_same_reg)) & ~kill_front;

  always @(posedge clk) begin
    rst_hold_reg <= rst;
    if (rst | kill_front) begin
      state_reg <= ST_IDLE;
    end else if (uop_fire) begin
      state_reg <= ST_SETUP;
    end else if (state_reg == ST_SETUP) begin
      state_reg <= mask_reads_reg ? ST_MASK : ST_RUN;
    end else if (mask_done) begin
      state_reg <= ST_RUN;
    end else if (front_release | (done_now & back_same_reg)) begin
      state_reg <= ST_IDLE;
    end
  end

  wire fill_fault = (back_load | back_same_reg) ? (state_reg == ST_RUN) & fault_reg :
      back_fault_reg;
  wire [10:0] fill_fault_byte = (back_load | back_same_reg) ? fault_byte_reg : back_fault_byte_reg;
  wire [10:0] fill_last = back_load ? end_reg : back_end_reg;

  // KILL
  bv_load_kill u_kill (
      .clk           (clk),
      .rst           (rst),
      .s_kill        (s_kill),
      .s_kill_mask   (s_kill_mask),
      .s_uop_fire    (uop_fire),
      .s_uop_rob     (s_uop[`BV_UOP_ROB]),
      .s_front_active(active),
      .s_front_rob   (rob_reg),
      .s_back_load   (back_load),
      .s_back_active (back_active_reg),
      .s_back_rob    (back_rob_reg),
      .m_kill_front  (kill_front),
      .m_kill_back   (kill_back)
  );

  // HANDOFF
  always @(posedge clk) begin
    if (rst) begin
      back_active_reg <= 1'b0;
      back_same_reg <= 1'b0;
      front_in_back_reg <= 1'b0;
      front_gen_reg <= 2'd0;
    end else begin
      if (uop_fire) begin
        front_in_back_reg <= 1'b0;
        front_gen_reg <= front_gen_reg + 2'd1;
      end
      if (front_release) begin
        back_same_reg <= 1'b0;
      end
      if (done_now | kill_back) begin
        back_active_reg <= 1'b0;
        back_same_reg   <= 1'b0;
      end
      if (back_load) begin
        back_active_reg <= 1'b1;
        back_same_reg <= 1'b1;
        front_in_back_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (back_load) begin
      back_gen_reg <= front_gen_reg;
      back_rob_reg <= rob_reg;
      back_rotate_reg <= base_reg[4:0];
      back_pd_reg <= pd_reg;
      back_pold_reg <= pold_reg;
      back_zold_reg <= zold_reg;
      back_start_reg <= start_reg;
      back_end_reg <= end_reg;
      back_groups_reg <= groups_reg;
      back_mask_reg <= byte_mask_reg;
    end
    fill_end_reg <= (fill_fault && fill_fault_byte < fill_last) ? fill_fault_byte : fill_last;
    if (back_load | back_same_reg) begin
      back_translated_reg <= (state_reg == ST_RUN) & translated;
      back_fault_reg <= (state_reg == ST_RUN) & fault_reg;
      back_fault_byte_reg <= fault_byte_reg;
    end
    if (front_release) begin
      back_hull_low_reg   <= hull_low_reg;
      back_hull_high_reg  <= hull_high_reg;
      back_hull_valid_reg <= hull_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (uop_fire) begin
      rob_reg <= s_uop[`BV_UOP_ROB];
      base_reg <= uop_base;
      eew_log_reg <= uop_eew_log;
      priv_reg <= s_uop[`BV_UOP_PRIV];
      sum_reg <= s_uop[`BV_UOP_SUM];
      mxr_reg <= s_uop[`BV_UOP_MXR];
      pd_reg <= s_uop[`BV_UOP_PD];
      pold_reg <= s_uop[`BV_UOP_POLD];
      zold_reg <= s_uop[`BV_UOP_ZOLD];
      pm_reg <= s_uop[`BV_UOP_PM];
      start_reg <= uop_start[10:0];
      end_reg <= uop_end[10:0];
      first_offset_reg <= uop_vstart_bytes[10:0] + {5'd0, uop_base[5:0]};
      base_up_reg <= uop_base[63:11] + 53'd1;
      last_offset_reg <= uop_end[10:0] + {5'd0, uop_base[5:0]} - 11'd1;
      groups_reg <= {uop_nreg, 2'd0};
      mask_reads_reg <= uop_mask_reads;
      misaligned_reg <= |(uop_base[2:0] & ~(3'b111 << uop_eew_log));
      ff_reg <= is_ff;
      mask_groups_reg <= (uop_eew_log == 2'd0) ? 3'd4 : (uop_eew_log == 2'd1) ? 3'd2 : 3'd1;
      byte_mask_reg <= {1024{~is_masked}};
    end else if (mask_answer) begin
      for (i = 0; i < 1024; i = i + 1) begin
        case (eew_log_reg)
          2'd0: if (tag_index[1:0] == i[9:8]) byte_mask_reg[i] <= s_rf_rd_data[i[7:0]];
          2'd1: if (tag_index[0] == i[9]) byte_mask_reg[i] <= s_rf_rd_data[i[8:1]];
          2'd2: byte_mask_reg[i] <= s_rf_rd_data[i[9:2]];
          default: byte_mask_reg[i] <= s_rf_rd_data[{1'b0, i[9:3]}];
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (rst | kill_front | (state_reg == ST_SETUP)) begin
      mask_sent_reg   <= 3'd0;
      status_sent_reg <= 1'b0;
    end else begin
      if (mask_read & tag_push) begin
        mask_sent_reg <= mask_sent_reg + 3'd1;
      end
      if (status_now) begin
        status_sent_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst | kill_back | back_load) begin
      rdone_sent_reg <= 1'b0;
    end else begin
      if (rdone_now) begin
        rdone_sent_reg <= 1'b1;
      end
    end
  end

endmodule
