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

  localparam LINE_W = PA_W - 6;

  localparam ST_IDLE = 2'd0;
  localparam ST_MASK = 2'd1;
  localparam ST_RUN = 2'd2;
  localparam ST_SETUP = 2'd3;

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
  reg misaligned_reg;
  reg ff_reg;
  reg [1023:0] byte_mask_reg;  // one bit per destination byte, from v0
  reg [2:0] mask_sent_reg;
  reg [2:0] mask_groups_reg;
  reg mask_reads_reg;

  reg status_sent_reg;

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
  reg dead_wait_reg;  // reads of a load killed alone may still be queued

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


  // TRANSLATION
  wire fault_reg;
  wire [1:0] fault_cause_reg;
  wire [10:0] fault_byte_reg;
  wire head_hit;
  wire [4:0] head_line;
  wire head_two;
  wire head_half;
  wire [LINE_W-1:0] head_pa_line;
  wire translated;
  wire hit_any;
  wire issue_finished;
  wire [LINE_W-1:0] hull_low;
  wire [LINE_W-1:0] hull_high;
  wire hull_valid;
  wire issue_fire;

  bv_load_ring #(
      .PA_W(PA_W)
  ) u_ring (
      .clk             (clk),
      .s_clear         (rst | kill_front | (state_reg == ST_SETUP)),
      .s_quiet         (quiet),
      .s_run           (state_reg == ST_RUN),
      .s_base          (base_reg),
      .s_base_up       (base_up_reg),
      .s_first_offset  (first_offset_reg),
      .s_last_offset   (last_offset_reg),
      .s_start         (start_reg),
      .s_end           (end_reg),
      .s_mask          (byte_mask_reg),
      .s_misaligned    (misaligned_reg),
      .s_priv          (priv_reg),
      .m_tlb_valid     (m_tlb_valid),
      .m_tlb_ready     (m_tlb_ready),
      .m_tlb_vpn       (m_tlb_vpn),
      .s_tlb_valid     (s_tlb_valid),
      .s_tlb_result    (s_tlb_result),
      .s_tlb_access    (s_tlb_access),
      .s_tlb_ppn       (s_tlb_ppn),
      .s_tlb_walk_done (s_tlb_walk_done),
      .s_issue         (issue_fire),
      .m_head_hit      (head_hit),
      .m_head_line     (head_line),
      .m_head_two      (head_two),
      .m_head_half     (head_half),
      .m_head_pa_line  (head_pa_line),
      .m_translated    (translated),
      .m_hit_any       (hit_any),
      .m_issue_finished(issue_finished),
      .m_fault         (fault_reg),
      .m_fault_cause   (fault_cause_reg),
      .m_fault_byte    (fault_byte_reg),
      .m_hull_low      (hull_low),
      .m_hull_high     (hull_high),
      .m_hull_valid    (hull_valid)
  );

  assign m_tlb_priv = priv_reg;
  assign m_tlb_sum  = sum_reg;
  assign m_tlb_mxr  = mxr_reg;

  // READ ISSUE
  wire running = (state_reg == ST_RUN) & ~fault_reg;
  wire [4:0] stq_age = s_stq_rob - s_rob_head;
  wire [4:0] load_age = rob_reg - s_rob_head;
  wire older_store = s_stq_valid & (stq_age < load_age);
  wire track_ready;
  wire issue = running & head_hit & ~s_ldchk_block & ~older_store & track_ready;
  assign issue_fire = m_rd_valid & m_rd_ready;
  wire [5:0] first_beat = {head_line, head_half} - {5'd0, base_reg[5]};

  assign m_rd_valid = issue & ~quiet;
  assign m_rd_addr = {head_pa_line, ~head_two & head_half, 5'd0};
  assign m_rd_two = head_two;
  assign m_rd_rob = rob_reg;
  assign m_ldchk_line = head_pa_line;
  assign m_ldchk_rob = rob_reg;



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
  wire fill_empty;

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
      .s_issue_two    (head_two),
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
      .m_written      (written),
      .m_empty        (fill_empty)
  );

  // COMPLETION
  // Reads-done also goes out once every group is written, because each old value read by then
  // has been taken by its group write. Done follows it, and would otherwise wait for the next
  // load's v0 reads, which share the tags, and for the old pointer to step over full groups.
  wire rdone_now = back_active_reg & ~rdone_sent_reg & back_translated_reg &
      (written | (old_done & (tag_count == 4'd0)));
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
  wire reads_open = ~translated | hit_any | reads_pending;
  wire in_hull = hull_valid & (s_stchk_line >= hull_low) & (s_stchk_line <= hull_high);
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
                         tag_valid, uop_vstart_bytes[13:11]};

  assign s_uop_ready = accept_ok & ~active & (tag_count == 4'd0) & ~dead_wait_reg;
  assign m_idle = ~active & ~back_active_reg & (tag_count == 4'd0);

  // CONTROL
  wire mask_done = (state_reg == ST_MASK) & (mask_sent_reg == mask_groups_reg) &
      (tag_count == 4'd0);
  wire enter_run = ((state_reg == ST_SETUP) & ~mask_reads_reg) | mask_done;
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

  // A load killed on the issue side alone leaves its reads queued behind the writing load's.
  // The next load waits until the write side is done and the queues are empty, because after
  // a few such kills the 2-bit generation would come round to that of the dead reads.
  always @(posedge clk) begin
    if (rst) begin
      dead_wait_reg <= 1'b0;
    end else if (kill_front & ~kill_back) begin
      dead_wait_reg <= 1'b1;
    end else if (~back_active_reg & fill_empty) begin
      dead_wait_reg <= 1'b0;
    end
  end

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
      back_hull_low_reg   <= hull_low;
      back_hull_high_reg  <= hull_high;
      back_hull_valid_reg <= hull_valid;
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
