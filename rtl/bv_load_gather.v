// Strided, indexed and segment loads: register reads, translation pass, coalesced line requests.
`include "bv_defs.vh"

module bv_load_gather #(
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
  localparam ELEM_W = 22;

  localparam ST_IDLE = 2'd0;
  localparam ST_SETUP = 2'd1;
  localparam ST_RUN = 2'd2;

  localparam CAUSE_ACCESS = 2'd1;
  localparam CAUSE_MISALIGN = 2'd2;


  // LOAD STATE
  reg [1:0] state_reg;
  reg rst_hold_reg;
  reg [4:0] rob_reg;
  reg indexed_reg;
  reg ff_reg;
  reg [63:0] base_reg;
  reg [63:0] stride_reg;
  reg [1:0] eew_log_reg;
  reg [1:0] idx_eew_log_reg;
  reg [2:0] fields_reg;  // fields minus one
  reg [1:0] field_log_reg;  // registers per field, log 2
  reg [5:0] span_reg;
  reg [10:0] vstart_reg;
  reg [10:0] vl_reg;
  reg [1:0] priv_reg;
  reg sum_reg;
  reg mxr_reg;
  reg [47:0] pd_reg;
  reg [47:0] pold_reg;
  reg [7:0] zold_reg;
  reg [47:0] pidx_reg;
  reg [7:0] zidx_reg;
  reg [5:0] pm_reg;
  reg [5:0] groups_reg;
  reg mask_reads_reg;
  reg [1023:0] mask_reg;

  // SETUP
  reg started_reg;

  // REGISTER READS
  reg [5:0] idx_last_reg;
  reg status_sent_reg;
  reg issued_reg;
  reg rdone_sent_reg;

  // WRITE SIDE
  // The write side finishes the older of two loads (beats, group writes and done) while the
  // front reads, translates and requests the next one. Records carry the front's generation.
  reg [1:0] front_gen_reg;
  reg front_slot_reg;  // half of the old-value buffer
  reg front_in_back_reg;
  reg back_active_reg;
  reg back_same_reg;
  reg [1:0] back_gen_reg;
  reg back_slot_reg;
  reg [4:0] back_rob_reg;
  reg [2:0] back_fields_reg;
  reg [1:0] back_field_log_reg;
  reg [1:0] back_eew_log_reg;
  reg [47:0] back_pd_reg;
  reg [7:0] back_zold_reg;
  reg [LINE_W-1:0] back_hull_low_reg;
  reg [LINE_W-1:0] back_hull_high_reg;
  reg back_hull_valid_reg;

  wire active = (state_reg != ST_IDLE);
  wire kill_now;
  wire kill_back;
  wire quiet = rst | kill_now;
  wire back_quiet = rst | kill_back;
  wire running = (state_reg == ST_RUN);

  // DECODE
  wire [31:0] insn = s_uop[`BV_UOP_INSN];
  wire [1:0] uop_mop = insn[`BV_MOP];
  wire [2:0] uop_nf = insn[`BV_NF];
  wire uop_indexed = uop_mop[0];
  wire uop_strided = (uop_mop == `BV_MOP_STRIDED);
  wire uop_ff = (uop_mop == `BV_MOP_UNIT) & (insn[`BV_LUMOP] == `BV_LUMOP_FF);
  wire [2:0] uop_lmul = s_uop[`BV_UOP_LMUL];
  reg [1:0] width_log;

  always @* begin
    case (insn[14:12])
      `BV_WIDTH_E16: width_log = 2'd1;
      `BV_WIDTH_E32: width_log = 2'd2;
      `BV_WIDTH_E64: width_log = 2'd3;
      default: width_log = 2'd0;
    endcase
  end

  wire [2:0] uop_sew = s_uop[`BV_UOP_SEW];
  wire [1:0] uop_eew_log = uop_indexed ? uop_sew[1:0] : width_log;
  wire [6:0] uop_seg_bytes = {3'd0, {1'b0, uop_nf} + 4'd1} << uop_eew_log;
  wire [3:0] uop_nreg = (s_uop[`BV_UOP_NREG] == 4'd0) ? 4'd1 : s_uop[`BV_UOP_NREG];
  wire [10:0] uop_vstart = s_uop[`BV_UOP_VSTART];
  wire [10:0] uop_first = uop_vstart & ~11'd3;
  wire uop_fire = s_uop_valid & s_uop_ready;
  wire uop_masked = ~insn[`BV_VM];
  wire [10:0] uop_vl = s_uop[`BV_UOP_VL];
  wire [13:0] uop_first_byte = {3'd0, uop_first} << width_log;
  wire [13:0] uop_last_byte = ({3'd0, uop_vl} - 14'd1) << width_log;

  // PASS
  wire [2:0] idx_count;
  wire [3:0] tab_valid;
  wire [4*(PA_W-12)-1:0] tab_vpn;
  wire [4*PPN_W-1:0] tab_ppn;
  wire [3:0] tab_mega;
  wire [10:0] pass_front;
  wire pass_done;
  wire pass_fault;
  wire [10:0] fault_unit;
  wire [1:0] fault_cause;
  wire [63:0] fault_tval;
  wire [LINE_W-1:0] hull_low;
  wire [LINE_W-1:0] hull_high;
  wire hull_valid;
  wire [10:0] r_front;
  wire pass_tlb_valid;
  wire setup_done;
  wire [63:0] setup_acc;
  wire [63:0] setup_stride3;
  wire mask_done;
  wire answer_index;
  wire start = (state_reg == ST_SETUP) & setup_done & mask_done & ~started_reg;

  bv_load_pass #(
      .PA_W(PA_W)
  ) u_pass (
      .clk            (clk),
      .rst            (rst),
      .s_clear        (kill_now | uop_fire),
      .s_start        (start & ~kill_now),
      .s_indexed      (indexed_reg),
      .s_base         (base_reg),
      .s_acc          (setup_acc),
      .s_stride       (stride_reg),
      .s_stride3      (setup_stride3),
      .s_eew_log      (eew_log_reg),
      .s_idx_eew_log  (idx_eew_log_reg),
      .s_span         (span_reg),
      .s_vstart       (vstart_reg),
      .s_vl           (vl_reg),
      .s_mask         (mask_reg),
      .s_priv         (priv_reg),
      .s_sum          (sum_reg),
      .s_mxr          (mxr_reg),
      .s_idx_valid    (answer_index),
      .s_idx_data     (s_rf_rd_data),
      .m_idx_count    (idx_count),
      .m_tlb_valid    (pass_tlb_valid),
      .m_tlb_ready    (m_tlb_ready),
      .m_tlb_vpn      (m_tlb_vpn),
      .m_tlb_priv     (m_tlb_priv),
      .m_tlb_sum      (m_tlb_sum),
      .m_tlb_mxr      (m_tlb_mxr),
      .s_tlb_valid    (s_tlb_valid),
      .s_tlb_result   (s_tlb_result),
      .s_tlb_access   (s_tlb_access),
      .s_tlb_ppn      (s_tlb_ppn),
      .s_tlb_mega     (s_tlb_mega),
      .s_tlb_walk_done(s_tlb_walk_done),
      .s_r_front      (r_front),
      .m_tab_valid    (tab_valid),
      .m_tab_vpn      (tab_vpn),
      .m_tab_ppn      (tab_ppn),
      .m_tab_mega     (tab_mega),
      .m_front        (pass_front),
      .m_done         (pass_done),
      .m_fault        (pass_fault),
      .m_fault_unit   (fault_unit),
      .m_fault_cause  (fault_cause),
      .m_fault_tval   (fault_tval),
      .m_hull_low     (hull_low),
      .m_hull_high    (hull_high),
      .m_hull_valid   (hull_valid)
  );

  assign m_tlb_valid = pass_tlb_valid & ~quiet;

  // REGISTER READS
  wire answer_mask;
  wire answer_old;
  wire tag_slot;
  wire [4:0] tag_index;
  wire tags_empty;
  wire reads_done;

  bv_load_gather_reads u_reads (
      .clk           (clk),
      .rst           (rst),
      .s_clear       (rst | kill_now | uop_fire),
      .s_init        (uop_fire),
      .s_first_group ({1'b0, uop_first_byte[9:5]}),
      .s_quiet       (quiet),
      .s_active      (active),
      .s_setup       (state_reg == ST_SETUP),
      .s_running     (running),
      .s_mask_reads  (mask_reads_reg),
      .s_indexed     (indexed_reg),
      .s_pass_done   (pass_done),
      .s_idx_count   (idx_count),
      .s_idx_last    (idx_last_reg),
      .s_groups      (groups_reg),
      .s_slot        (front_slot_reg),
      .s_pm          (pm_reg),
      .s_pold        (pold_reg),
      .s_zold        (zold_reg),
      .s_pidx        (pidx_reg),
      .s_zidx        (zidx_reg),
      .m_rf_rd_valid (m_rf_rd_valid),
      .m_rf_rd_ready (m_rf_rd_ready),
      .m_rf_rd_preg  (m_rf_rd_preg),
      .m_rf_rd_group (m_rf_rd_group),
      .m_rf_rd_zero  (m_rf_rd_zero),
      .s_rf_rd_valid (s_rf_rd_valid),
      .m_answer_mask (answer_mask),
      .m_answer_index(answer_index),
      .m_answer_old  (answer_old),
      .m_tag_slot    (tag_slot),
      .m_tag_index   (tag_index),
      .m_tags_empty  (tags_empty),
      .m_mask_done   (mask_done),
      .m_reads_done  (reads_done)
  );

  // REQUEST STAGES
  wire [4:0] stq_age = s_stq_rob - s_rob_head;
  wire [4:0] load_age = rob_reg - s_rob_head;
  wire older_store = s_stq_valid & (stq_age < load_age);
  wire track_ready;
  wire req_two;
  wire req_half;
  wire req_valid;
  wire elem_valid;
  wire elem_pop;
  wire [ELEM_W-1:0] elem_head;
  wire rc_move;
  wire r_quiet;
  wire r_finished;
  wire [7:0] r_dest_group;

  bv_load_request #(
      .PA_W(PA_W)
  ) u_request (
      .clk           (clk),
      .rst           (rst),
      .s_clear       (rst | kill_now | uop_fire),
      .s_kill_now    (kill_now),
      .s_kill_back   (kill_back),
      .s_init        (uop_fire),
      .s_init_indexed(uop_indexed),
      .s_first       (uop_first),
      .s_start       (start),
      .s_running     (running),
      .s_indexed     (indexed_reg),
      .s_base        (base_reg),
      .s_stride      (stride_reg),
      .s_eew_log     (eew_log_reg),
      .s_idx_eew_log (idx_eew_log_reg),
      .s_fields      (fields_reg),
      .s_vstart      (vstart_reg),
      .s_vl          (vl_reg),
      .s_mask        (mask_reg),
      .s_gen         (front_gen_reg),
      .s_pass_front  (pass_front),
      .s_pass_done   (pass_done),
      .s_pass_fault  (pass_fault),
      .s_fault_unit  (fault_unit),
      .s_tab_valid   (tab_valid),
      .s_tab_vpn     (tab_vpn),
      .s_tab_ppn     (tab_ppn),
      .s_tab_mega    (tab_mega),
      .s_idx_valid   (answer_index),
      .s_idx_group   (tag_index),
      .s_idx_data    (s_rf_rd_data),
      .m_rd_valid    (m_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_addr     (m_rd_addr),
      .m_rd_two      (req_two),
      .m_rd_half     (req_half),
      .m_rd_line     (m_ldchk_line),
      .m_rd_pending  (req_valid),
      .s_ldchk_block (s_ldchk_block),
      .s_issue_ok    (~older_store & track_ready & ~quiet),
      .m_elem_valid  (elem_valid),
      .m_elem_ready  (elem_pop),
      .m_elem        (elem_head),
      .m_elem_push   (rc_move),
      .m_front       (r_front),
      .m_quiet       (r_quiet),
      .m_finished    (r_finished),
      .m_dest_group  (r_dest_group),
      .m_acc         (setup_acc),
      .m_stride3     (setup_stride3),
      .m_setup_done  (setup_done)
  );

  assign m_rd_two = req_two;
  assign m_rd_rob = rob_reg;
  assign m_ldchk_rob = rob_reg;

  // RECORDS OF THE WRITE SIDE
  wire elem_mine;
  wire elem_apply;
  wire track_mine;
  wire track_apply;
  wire track_two;
  wire track_half;
  wire dead_pending;

  bv_load_records u_records (
      .clk           (clk),
      .rst           (rst),
      .s_kill_front  (kill_now),
      .s_kill_back   (kill_back),
      .s_init        (uop_fire),
      .s_front_gen   (front_gen_reg),
      .s_front_active(active),
      .s_back_gen    (back_gen_reg),
      .s_back_active (back_active_reg),
      .s_track_push  (m_rd_valid & m_rd_ready),
      .s_track_two   (req_two),
      .s_track_half  (req_half),
      .m_track_ready (track_ready),
      .s_elem_valid  (elem_valid),
      .s_elem_gen    (elem_head[21:20]),
      .s_elem_push   (rc_move),
      .m_elem_pop    (elem_pop),
      .m_elem_mine   (elem_mine),
      .s_elem_apply  (elem_apply),
      .m_track_mine  (track_mine),
      .s_track_apply (track_apply),
      .m_track_two   (track_two),
      .m_track_half  (track_half),
      .m_dead_pending(dead_pending)
  );

  // WRITE SIDE
  wire steer_done;
  wire back_load;
  wire next_slot = back_active_reg ? ~back_slot_reg : 1'b0;
  wire back_r_quiet = ~back_same_reg | (r_quiet & running);
  wire back_r_finished = ~back_same_reg | (r_finished & running);

  bv_load_steer u_steer (
      .clk             (clk),
      .rst             (rst),
      .s_clear         (kill_back | back_load),
      .s_active        (back_active_reg),
      .s_fields        (back_fields_reg),
      .s_field_log     (back_field_log_reg),
      .s_eew_log       (back_eew_log_reg),
      .s_pd            (back_pd_reg),
      .s_zold          (back_zold_reg),
      .s_slot          (back_slot_reg),
      .s_elem_valid    (elem_mine),
      .s_elem_ready    (elem_apply),
      .s_elem          (elem_head[19:0]),
      .s_track_valid   (track_mine),
      .s_track_ready   (track_apply),
      .s_track_two     (track_two),
      .s_track_half    (track_half),
      .s_rd_valid      (s_rd_valid & back_active_reg),
      .s_rd_ready      (s_rd_ready),
      .s_rd_data       (s_rd_data),
      .s_old_clear     (uop_fire),
      .s_old_clear_slot(next_slot),
      .s_old_valid     (answer_old),
      .s_old_slot      (tag_slot),
      .s_old_group     (tag_index),
      .s_old_data      (s_rf_rd_data),
      .s_r_quiet       (back_r_quiet),
      .s_r_finished    (back_r_finished),
      .s_r_k           (back_same_reg ? r_dest_group : 8'hff),
      .s_quiet         (back_quiet),
      .m_rf_wr_valid   (m_rf_wr_valid),
      .m_rf_wr_ready   (m_rf_wr_ready),
      .m_rf_wr_preg    (m_rf_wr_preg),
      .m_rf_wr_group   (m_rf_wr_group),
      .m_rf_wr_data    (m_rf_wr_data),
      .m_rf_wr_strb    (m_rf_wr_strb),
      .m_rf_wr_final   (m_rf_wr_final),
      .m_done          (steer_done)
  );

  // COMPLETION
  // A fault-only-first segment load trims vl at a fault past segment 0 instead of trapping.
  wire trim = ff_reg & pass_fault & (fault_unit != 11'd0);
  wire status_now = running & pass_done & ~status_sent_reg;
  wire reads_finished = running & pass_done & reads_done;
  wire rdone_now = reads_finished & ~rdone_sent_reg;
  wire front_finished = running & r_finished & ~req_valid &
      (rdone_sent_reg | rdone_now) & (status_sent_reg | status_now);
  wire done_now = back_active_reg & steer_done & (~back_same_reg | front_finished);
  wire front_release = back_same_reg & front_finished & ~done_now;
  assign back_load = active & ~front_in_back_reg & ~back_active_reg & ~kill_now;

  assign m_status_valid = status_now & ~quiet;
  assign m_status_rob = rob_reg;
  assign m_status_trap = pass_fault & ~trim;
  assign m_status_cause = ~pass_fault ? 5'd0 :
      (fault_cause == CAUSE_MISALIGN) ? `BV_CAUSE_LD_MISALIGN :
      (fault_cause == CAUSE_ACCESS) ? `BV_CAUSE_LD_ACCESS : `BV_CAUSE_LD_PAGE;
  assign m_status_tval = (pass_fault & ~trim) ? fault_tval : 64'd0;
  assign m_status_vstart = (pass_fault & ~trim) ? fault_unit : 11'd0;
  assign m_status_vl_valid = trim;
  assign m_status_vl = trim ? fault_unit : 11'd0;
  assign m_rdone_valid = rdone_now & ~quiet;
  assign m_rdone_rob = rob_reg;
  assign m_done_valid = done_now & ~back_quiet;
  assign m_done_rob = back_rob_reg;

  // STORE CHECK
  wire [4:0] store_age = s_stchk_rob - s_rob_head;
  wire translated = running & pass_done;
  // Until the write side takes the load over, every read it has issued is still unanswered.
  wire reads_open = ~translated | ~r_finished | req_valid |
      (back_same_reg ? ~steer_done : issued_reg);
  wire in_hull = hull_valid & (s_stchk_line >= hull_low) & (s_stchk_line <= hull_high);
  wire front_block = active & (load_age < store_age) & reads_open & (~translated | in_hull);
  wire [4:0] back_age = back_rob_reg - s_rob_head;
  wire back_in_hull = back_hull_valid_reg & (s_stchk_line >= back_hull_low_reg) &
      (s_stchk_line <= back_hull_high_reg);
  wire back_block = back_active_reg & ~back_same_reg & (back_age < store_age) & ~steer_done &
      back_in_hull;
  assign m_stchk_block = front_block | back_block;

  assign s_uop_ready = ~rst & ~rst_hold_reg & ~active & tags_empty & ~dead_pending;
  assign m_idle = ~active & ~back_active_reg & tags_empty;

  // CONTROL
  always @(posedge clk) begin
    rst_hold_reg <= rst;
    if (rst | kill_now) begin
      state_reg <= ST_IDLE;
    end else if (uop_fire) begin
      state_reg <= ST_SETUP;
    end else if (start) begin
      state_reg <= ST_RUN;
    end else if (front_release | (done_now & back_same_reg)) begin
      state_reg <= ST_IDLE;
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
      .m_kill_front  (kill_now),
      .m_kill_back   (kill_back)
  );

  // HANDOFF
  // Loads killed on the front before they queue a record leave nothing to drain, and three of
  // them in a row would bring the count round to the write side's generation, so that one is
  // skipped. No other generation is held when a load is taken, because dead records drain first.
  wire [1:0] gen_step = front_gen_reg + 2'd1;
  wire gen_taken = back_active_reg & (gen_step == back_gen_reg);

  always @(posedge clk) begin
    if (rst) begin
      back_active_reg <= 1'b0;
      back_same_reg <= 1'b0;
      front_in_back_reg <= 1'b0;
      front_gen_reg <= 2'd0;
      front_slot_reg <= 1'b0;
    end else begin
      if (uop_fire) begin
        front_in_back_reg <= 1'b0;
        front_gen_reg <= gen_taken ? gen_step + 2'd1 : gen_step;
        front_slot_reg <= next_slot;
      end
      if (front_release) begin
        back_same_reg <= 1'b0;
      end
      if (back_load) begin
        back_active_reg <= 1'b1;
        back_same_reg <= 1'b1;
        front_in_back_reg <= 1'b1;
      end
      if (done_now | kill_back) begin
        back_active_reg <= 1'b0;
        back_same_reg   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (back_load) begin
      back_gen_reg <= front_gen_reg;
      back_slot_reg <= front_slot_reg;
      back_rob_reg <= rob_reg;
      back_fields_reg <= fields_reg;
      back_field_log_reg <= field_log_reg;
      back_eew_log_reg <= eew_log_reg;
      back_pd_reg <= pd_reg;
      back_zold_reg <= zold_reg;
    end
    if (front_release) begin
      back_hull_low_reg   <= hull_low;
      back_hull_high_reg  <= hull_high;
      back_hull_valid_reg <= hull_valid;
    end
  end

  always @(posedge clk) begin
    if (rst | kill_now | uop_fire) begin
      started_reg <= 1'b0;
      status_sent_reg <= 1'b0;
      rdone_sent_reg <= 1'b0;
      issued_reg <= 1'b0;
    end else begin
      if (start) begin
        started_reg <= 1'b1;
      end
      if (status_now) begin
        status_sent_reg <= 1'b1;
      end
      if (m_rd_valid & m_rd_ready) begin
        issued_reg <= 1'b1;
      end
      if (rdone_now) begin
        rdone_sent_reg <= 1'b1;
      end
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    if (uop_fire) begin
      rob_reg <= s_uop[`BV_UOP_ROB];
      indexed_reg <= uop_indexed;
      ff_reg <= uop_ff;
      base_reg <= s_uop[`BV_UOP_SCALAR];
      stride_reg <= uop_strided ? s_uop[`BV_UOP_RS2] : {57'd0, uop_seg_bytes};
      eew_log_reg <= uop_eew_log;
      idx_eew_log_reg <= width_log;
      fields_reg <= uop_nf;
      field_log_reg <= uop_lmul[2] ? 2'd0 : uop_lmul[1:0];
      span_reg <= uop_seg_bytes[5:0] - 6'd1;
      vstart_reg <= uop_vstart;
      vl_reg <= s_uop[`BV_UOP_VL];
      priv_reg <= s_uop[`BV_UOP_PRIV];
      sum_reg <= s_uop[`BV_UOP_SUM];
      mxr_reg <= s_uop[`BV_UOP_MXR];
      pd_reg <= s_uop[`BV_UOP_PD];
      pold_reg <= s_uop[`BV_UOP_POLD];
      zold_reg <= s_uop[`BV_UOP_ZOLD];
      pidx_reg <= s_uop[`BV_UOP_P2];
      zidx_reg <= s_uop[`BV_UOP_Z2];
      pm_reg <= s_uop[`BV_UOP_PM];
      groups_reg <= {uop_nreg, 2'd0};
      mask_reads_reg <= uop_masked & ~s_uop[`BV_UOP_ZM];
      idx_last_reg <= {1'b0, uop_last_byte[9:5]};
      mask_reg <= {1024{~uop_masked}};
    end else if (answer_mask) begin
      mask_reg[{tag_index[1:0], 8'd0}+:256] <= s_rf_rd_data;
    end
  end

  // Fields of other modes, and address bits that the page table or field already cover.
  wire unused = &{s_uop[502:479], s_uop[464:417], s_uop[368:321], s_uop[220:216], s_uop[87:74],
                  s_uop[48:37], insn[28], insn[19:15], insn[11:0], uop_sew[2],
                  uop_first_byte[13:10], uop_first_byte[4:0], uop_last_byte[13:10],
                  uop_last_byte[4:0], 1'b0};

endmodule
