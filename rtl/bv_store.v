// Store unit: unit-stride, whole-register, mask, strided, indexed and segment stores.
`include "bv_defs.vh"

module bv_store #(
    parameter PA_W = 48
) (
    input wire clk,
    input wire rst,
    input wire s_uop_valid,
    output wire s_uop_ready,
    input wire [`BV_UOP_W-1:0] s_uop,
    input wire s_kill,
    input wire [31:0] s_kill_mask,
    input wire [4:0] s_rob_head,
    input wire s_retire_valid,
    input wire [4:0] s_retire_rob,
    output wire m_tlb_valid,
    input wire m_tlb_ready,
    output wire [PA_W-13:0] m_tlb_vpn,
    output wire [1:0] m_tlb_priv,
    output wire m_tlb_sum,
    output wire m_tlb_mxr,
    input wire s_tlb_valid,
    input wire [1:0] s_tlb_result,
    input wire s_tlb_access,
    input wire [PA_W-12-1:0] s_tlb_ppn,
    input wire s_tlb_mega,
    input wire s_tlb_walk_done,
    output wire m_rf_rd_valid,
    input wire m_rf_rd_ready,
    output wire [5:0] m_rf_rd_preg,
    output wire [1:0] m_rf_rd_group,
    output wire m_rf_rd_zero,
    input wire s_rf_rd_valid,
    input wire [255:0] s_rf_rd_data,
    output wire m_wr_valid,
    input wire m_wr_ready,
    output wire [PA_W-1:0] m_wr_addr,
    output wire [255:0] m_wr_data,
    output wire [31:0] m_wr_strb,
    output wire [4:0] m_wr_tag,
    output wire m_wr_two,
    output wire m_wr_ordered,
    input wire s_wr_done_valid,
    input wire [4:0] s_wr_done_tag,
    input wire s_wr_done_two,
    output wire m_status_valid,
    output wire [4:0] m_status_rob,
    output wire m_status_trap,
    output wire [4:0] m_status_cause,
    output wire [63:0] m_status_tval,
    output wire [10:0] m_status_vstart,
    output wire m_rdone_valid,
    output wire [4:0] m_rdone_rob,
    output wire m_done_valid,
    output wire [4:0] m_done_rob,
    input wire [PA_W-6-1:0] s_ldchk_line,
    input wire [4:0] s_ldchk_rob,
    output wire m_ldchk_block,
    output wire [PA_W-6-1:0] m_stchk_line,
    output wire [4:0] m_stchk_rob,
    input wire s_stchk_block,
    output wire m_idle
);

  localparam PPN_W = PA_W - 12;
  localparam REQS = 17;  // lines touched by 1024 bytes at any offset
  localparam FIFO_DEPTH = 16;

  localparam ST_IDLE = 4'd0;
  localparam ST_MASK = 4'd1;
  localparam ST_XLATE = 4'd2;
  localparam ST_SCAN = 4'd3;
  localparam ST_RETIRE = 4'd4;
  localparam ST_PREP = 4'd8;
  localparam ST_ENTER = 4'd10;
  localparam LINE_W = PA_W - 6;
  localparam COUNT_W = 11;

  // ENTRY DECODE
  // The micro-op is registered as it is taken and decoded in the next cycle, because it
  // arrives late from the scheduler's select.
  reg [38:0] base_reg;
  reg [24:0] base_high_reg;  // VA bits 63:39

  wire uop_take = s_uop_valid & s_uop_ready;
  wire [63:0] uop_base = {base_high_reg, base_reg};
  wire uop_ordered;
  wire [2:0] uop_seg_fields;
  wire uop_unit_seg;
  wire uop_elem;
  wire uop_indexed;
  wire uop_masked;
  wire [1:0] uop_eew_log;
  wire [1:0] uop_width_log;
  wire [11:0] uop_end;
  wire [11:0] uop_start;
  wire uop_misaligned;
  wire [5:0] uop_fields;
  wire [1:0] uop_field_log;
  wire [13:0] uop_first_pos;

  bv_store_decode u_decode (
      .clk           (clk),
      .s_take        (uop_take),
      .s_uop         (s_uop),
      .s_base_low    (base_reg[5:0]),
      .m_ordered     (uop_ordered),
      .m_seg_fields  (uop_seg_fields),
      .m_unit_seg    (uop_unit_seg),
      .m_elem        (uop_elem),
      .m_indexed     (uop_indexed),
      .m_masked      (uop_masked),
      .m_eew_log     (uop_eew_log),
      .m_width_log   (uop_width_log),
      .m_end         (uop_end),
      .m_start       (uop_start),
      .m_misaligned  (uop_misaligned),
      .m_fields      (uop_fields),
      .m_field_log   (uop_field_log),
      .m_first_pos   (uop_first_pos)
  );

  // FRONT ENTRY
  reg [3:0] state_reg;
  reg [4:0] rob_reg;
  reg [1:0] eew_log_reg;
  reg [11:0] start_reg;  // first body element
  reg [11:0] end_reg;  // one past the last element that may be written
  reg masked_reg;
  reg misaligned_reg;
  reg [1:0] priv_reg;
  reg sum_reg;
  reg mxr_reg;
  reg [47:0] entry_pregs_reg;
  reg [7:0] entry_zero_reg;
  reg [5:0] mask_preg_reg;
  reg [1023:0] mask_reg;
  reg retired_reg;
  reg hull_known_reg;
  reg elem_reg;
  reg [63:0] stride_reg;
  reg [47:0] idx_pregs_reg;
  reg [7:0] idx_zero_reg;
  reg mask_zero_reg;

  wire front_busy = (state_reg != ST_IDLE);

  // KILL
  // The kill is registered here and only marks the front store, or the one taken in that
  // cycle, as killed. Every decision reads the killed bit a cycle later. Retired stores in the
  // data phase and the drain are never killed.
  reg kill_reg;
  reg [31:0] kill_mask_reg;
  reg killed_reg;
  wire kill_front = kill_reg & kill_mask_reg[rob_reg] & front_busy & ~retired_reg;
  wire kill_take = kill_reg & kill_mask_reg[s_uop[`BV_UOP_ROB]];
  wire front_kill = front_busy & killed_reg;
  wire retire_now = s_retire_valid & (s_retire_rob == rob_reg) & front_busy;

  // byte span of the body and the lines it touches
  wire [11:0] start_byte = start_reg << eew_log_reg;
  wire [11:0] end_byte = end_reg << eew_log_reg;
  wire body_empty = (end_reg <= start_reg);
  wire [11:0] first_pos = {6'd0, base_reg[5:0]} + start_byte;
  wire [11:0] last_pos = {6'd0, base_reg[5:0]} + end_byte - 12'd1;
  wire [4:0] first_req = first_pos[10:6];
  wire [4:0] last_req = last_pos[10:6];

  // READ PORT
  // The data phase counts the reads in flight and lends the port to the front.
  wire front_want;
  wire data_read;
  wire front_reads_ok;
  wire front_rf_valid;
  wire take_ok;
  wire rf_fire = m_rf_rd_valid & m_rf_rd_ready;

  wire [63:0] take_base = s_uop[`BV_UOP_SCALAR];
  assign s_uop_ready = ~rst & (state_reg == ST_IDLE) & take_ok;

  // MASK READS
  reg [2:0] mask_issue_reg;
  reg [2:0] mask_got_reg;
  wire mask_want = (state_reg == ST_MASK) & ~mask_issue_reg[2] & ~killed_reg;
  wire mask_read = mask_want & front_reads_ok;

  // TRANSLATION
  reg answer_reg;
  reg squash_reg;
  reg walk_prev_reg;

  wire machine = (priv_reg == `BV_PRIV_M);
  wire line_xlate = (state_reg == ST_XLATE) & ~elem_reg;
  wire line_step = line_xlate & ~misaligned_reg & ~body_empty;
  wire line_lookup;
  wire [PA_W-13:0] line_vpn;
  wire outside;
  wire [4:0] fault_req;
  wire line_last;
  wire [REQS*PPN_W-1:0] leave_ppn;

  // ELEMENT CURSOR
  wire [63:0] uop_stride = uop_unit_seg ? ({58'd0, uop_fields} << uop_eew_log) : stride_reg;
  wire el_prep_last;
  wire el_lookup;
  wire [PA_W-13:0] el_vpn;
  wire idx_want;
  wire [2:0] idx_reg_index;
  wire [1:0] idx_group;
  wire el_trap;
  wire [4:0] el_trap_cause;
  wire [10:0] el_trap_vstart;
  wire [63:0] el_trap_tval;
  wire [11:0] el_trap_end;
  wire el_pass_end;
  wire [10:0] el_pair_start;
  wire [10:0] el_pair_end;
  wire [LINE_W-1:0] hull_low;
  wire [LINE_W-1:0] hull_high;

  wire idx_read = idx_want & front_reads_ok;
  assign front_want = mask_want | idx_want;

  wire lookup = line_lookup | el_lookup;
  wire lookup_fire = lookup & m_tlb_ready;
  // The element cursor sees only its own lookups, which keeps the line path of unit-stride
  // stores off its loop.
  wire el_lookup_fire = el_lookup & m_tlb_ready;
  wire answer = s_tlb_valid & answer_reg & ~squash_reg & (state_reg == ST_XLATE) & ~killed_reg;
  wire answer_hit = answer & (s_tlb_result == `BV_TLB_HIT);
  wire answer_miss = answer & (s_tlb_result == `BV_TLB_MISS);
  wire answer_fault = answer & (s_tlb_result == `BV_TLB_FAULT);
  wire walk_seen = walk_prev_reg | s_tlb_walk_done;

  assign m_tlb_valid = lookup;
  assign m_tlb_vpn = elem_reg ? el_vpn : line_vpn;
  assign m_tlb_priv  = priv_reg;
  assign m_tlb_sum   = sum_reg;
  assign m_tlb_mxr   = mxr_reg;

  // FAULT SCAN
  wire scan_done;
  wire scan_hit;
  wire scan_in_line;
  wire [10:0] scan_element;
  wire [4:0] scan_cause;
  wire [4:0] scan_req;
  wire [11:0] scan_from;
  wire scan_skip;

  bv_store_scan u_scan (
      .clk          (clk),
      .rst          (rst),
      .s_clear      (uop_take),
      .s_start_skip (line_xlate & (misaligned_reg | body_empty)),
      .s_start_fault(line_step & (answer_fault | outside)),
      .s_body_empty (body_empty),
      .s_start_el   (start_reg),
      .s_fault_req  (fault_req),
      .s_fault_cause(((answer_fault & s_tlb_access) | (outside & machine)) ?
                     `BV_CAUSE_ST_ACCESS : `BV_CAUSE_ST_PAGE),
      .s_run        (state_reg == ST_SCAN),
      .s_mask       (mask_reg),
      .s_masked     (masked_reg),
      .s_end        (end_reg),
      .s_base_low   (base_reg[5:0]),
      .s_eew_log    (eew_log_reg),
      .m_done       (scan_done),
      .m_hit        (scan_hit),
      .m_in_line    (scan_in_line),
      .m_element    (scan_element),
      .m_cause      (scan_cause),
      .m_req        (scan_req),
      .m_from       (scan_from),
      .m_skip       (scan_skip)
  );

  // LINE TRANSLATION
  bv_store_lines #(
      .PA_W(PA_W),
      .REQS(REQS)
  ) u_lines (
      .clk             (clk),
      .rst             (rst),
      .s_enter         (state_reg == ST_ENTER),
      .s_enter_req     (uop_misaligned ? 5'd0 : uop_first_pos[10:6]),
      .s_step          (line_step),
      .s_open          (line_step & ~killed_reg),
      .s_base          (uop_base),
      .s_machine       (machine),
      .s_last_req      (last_req),
      .s_answer_pending(answer_reg),
      .s_tlb_ready     (m_tlb_ready),
      .s_answer_hit    (answer_hit),
      .s_answer_miss   (answer_miss),
      .s_answer_fault  (answer_fault),
      .s_walk_seen     (walk_seen),
      .s_walk_done     (s_tlb_walk_done),
      .s_ppn           (s_tlb_ppn),
      .s_resume        ((state_reg == ST_SCAN) & scan_done & scan_hit & ~scan_in_line),
      .s_resume_req    (scan_req),
      .m_lookup        (line_lookup),
      .m_vpn           (line_vpn),
      .m_outside       (outside),
      .m_fault_req     (fault_req),
      .m_last          (line_last),
      .m_ppn           (leave_ppn)
  );

  // STATUS
  reg status_valid_reg;
  reg status_trap_reg;
  reg [4:0] status_cause_reg;
  reg [10:0] status_vstart_reg;
  reg [63:0] status_tval_reg;

  assign m_status_valid = status_valid_reg & ~killed_reg;
  assign m_status_rob = rob_reg;
  assign m_status_trap = status_trap_reg;
  assign m_status_cause = status_cause_reg;
  assign m_status_tval = ~status_trap_reg ? 64'd0 : elem_reg ? status_tval_reg :
      (uop_base + ({53'd0, status_vstart_reg} << eew_log_reg));
  assign m_status_vstart = status_vstart_reg;

  // DATA PHASE
  wire leave;
  wire [5:0] data_rd_preg;
  wire [1:0] data_rd_group;
  wire data_rd_zero;
  wire [10:0] pairs_left;
  wire [9:0] ring_base;
  wire back_idle;

  assign m_rf_rd_valid = mask_read | idx_read | data_read;
  assign m_rf_rd_preg = mask_read ? mask_preg_reg : idx_read ? idx_pregs_reg[idx_reg_index*6+:6] :
      data_rd_preg;
  assign m_rf_rd_group = mask_read ? mask_issue_reg[1:0] : idx_read ? idx_group : data_rd_group;
  assign m_rf_rd_zero = mask_read ? 1'b0 : idx_read ? idx_zero_reg[idx_reg_index] : data_rd_zero;

  // ELEMENT CURSOR INSTANCE
  wire el_req_valid;
  wire [9:0] el_req_el;
  wire [PA_W-1:0] el_req_addr;

  bv_store_element #(
      .PA_W(PA_W)
  ) u_element (
      .clk                (clk),
      .rst                (rst),
      .s_take             (uop_take & (state_reg == ST_IDLE)),
      .s_enter            (state_reg == ST_ENTER),
      .s_enter_start      (uop_start),
      .s_enter_stride     (uop_stride),
      .s_enter_fields     (uop_seg_fields),
      .s_enter_eew_log    (uop_eew_log),
      .s_enter_idx_eew_log(uop_width_log),
      .s_enter_indexed    (uop_indexed),
      .s_prep             (state_reg == ST_PREP),
      .s_leave            (leave & elem_reg),
      .s_pairs_left       (pairs_left),
      .m_ring_base        (ring_base),
      .m_prep_last        (el_prep_last),
      .s_active           ((state_reg == ST_XLATE) & elem_reg & ~killed_reg),
      .s_base             (uop_base),
      .s_machine          (machine),
      .s_start            (start_reg),
      .s_end              (end_reg),
      .s_mask             (mask_reg),
      .s_walk_done        (s_tlb_walk_done),
      .s_walk_seen        (walk_seen),
      .s_answer_pending   (answer_reg),
      .m_lookup           (el_lookup),
      .m_vpn              (el_vpn),
      .s_lookup_fire      (el_lookup_fire),
      .s_answer_hit       (answer_hit),
      .s_answer_miss      (answer_miss),
      .s_answer_fault     (answer_fault),
      .s_answer_access    (s_tlb_access),
      .s_answer_ppn       (s_tlb_ppn),
      .m_idx_want         (idx_want),
      .m_idx_reg          (idx_reg_index),
      .m_idx_group        (idx_group),
      .s_idx_offer        (idx_read),
      .s_idx_fire         (rf_fire & idx_read),
      .s_idx_resp_valid   (front_rf_valid),
      .s_resp_data        (s_rf_rd_data),
      .m_trap             (el_trap),
      .m_trap_cause       (el_trap_cause),
      .m_trap_vstart      (el_trap_vstart),
      .m_trap_tval        (el_trap_tval),
      .m_trap_end         (el_trap_end),
      .m_pass_end         (el_pass_end),
      .m_pair_start       (el_pair_start),
      .m_pair_end         (el_pair_end),
      .m_hull_low         (hull_low),
      .m_hull_high        (hull_high),
      .m_req_valid        (el_req_valid),
      .m_req_el           (el_req_el),
      .m_req_addr         (el_req_addr)
  );

  // DATA PHASE INSTANCE
  wire [4:0] head_rob;  // oldest store in the drain

  bv_store_back #(
      .PA_W      (PA_W),
      .REQS      (REQS),
      .FIFO_DEPTH(FIFO_DEPTH),
      .COUNT_W   (COUNT_W)
  ) u_back (
      .clk            (clk),
      .rst            (rst),
      .s_leave_valid  ((state_reg == ST_RETIRE) & retired_reg),
      .m_leave        (leave),
      .s_rob          (rob_reg),
      .s_ordered      (uop_ordered),
      .s_elem         (elem_reg),
      .s_empty        (body_empty),
      .s_base         (base_reg),
      .s_eew_log      (eew_log_reg),
      .s_start_el     (start_reg),
      .s_end_el       (end_reg),
      .s_start_group  (start_byte[9:5]),
      .s_start_ppn    (leave_ppn),
      .s_masked       (masked_reg),
      .s_mask         (mask_reg),
      .s_pregs        (entry_pregs_reg),
      .s_zero         (entry_zero_reg),
      .s_fields       (uop_seg_fields),
      .s_field_log    (uop_field_log),
      .s_pair_start   (el_pair_start),
      .s_pair_end     (el_pair_end),
      .s_ring_base    (ring_base),
      .s_first_req    (first_req),
      .s_last_req     (last_req),
      .s_hull_low     (hull_low),
      .s_hull_high    (hull_high),
      .s_front_live   (front_busy & ~killed_reg),
      .s_hull_known   (hull_known_reg),
      .s_req_valid    (el_req_valid),
      .s_req_el       (el_req_el),
      .s_req_addr     (el_req_addr),
      .s_front_want   (front_want),
      .s_front_read   (mask_read | idx_read),
      .m_front_reads_ok(front_reads_ok),
      .m_front_resp_valid(front_rf_valid),
      .m_take_ok      (take_ok),
      .s_rd_ready     (m_rf_rd_ready),
      .m_rd_valid     (data_read),
      .m_rd_preg      (data_rd_preg),
      .m_rd_group     (data_rd_group),
      .m_rd_zero      (data_rd_zero),
      .s_rd_resp_valid(s_rf_rd_valid),
      .s_rd_resp_data (s_rf_rd_data),
      .m_wr_valid     (m_wr_valid),
      .m_wr_ready     (m_wr_ready),
      .m_wr_addr      (m_wr_addr),
      .m_wr_data      (m_wr_data),
      .m_wr_strb      (m_wr_strb),
      .m_wr_tag       (m_wr_tag),
      .m_wr_two       (m_wr_two),
      .m_wr_ordered   (m_wr_ordered),
      .s_wr_done_valid(s_wr_done_valid),
      .s_wr_done_tag  (s_wr_done_tag),
      .s_wr_done_two  (s_wr_done_two),
      .m_rdone_valid  (m_rdone_valid),
      .m_rdone_rob    (m_rdone_rob),
      .m_done_valid   (m_done_valid),
      .m_done_rob     (m_done_rob),
      .s_ldchk_line   (s_ldchk_line),
      .s_ldchk_rob    (s_ldchk_rob),
      .s_rob_head     (s_rob_head),
      .m_ldchk_block  (m_ldchk_block),
      .m_stchk_line   (m_stchk_line),
      .m_stchk_rob    (m_stchk_rob),
      .s_stchk_block  (s_stchk_block),
      .m_head_rob     (head_rob),
      .m_pairs_left   (pairs_left),
      .m_idle         (back_idle)
  );

  // FRONT CONTROL
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      kill_reg <= 1'b0;
      killed_reg <= 1'b0;
      retired_reg <= 1'b0;
      hull_known_reg <= 1'b0;
      answer_reg <= 1'b0;
      squash_reg <= 1'b0;
      walk_prev_reg <= 1'b0;
      status_valid_reg <= 1'b0;
      mask_issue_reg <= 3'd0;
      mask_got_reg <= 3'd0;
    end else begin
      walk_prev_reg <= s_tlb_walk_done;
      kill_reg <= s_kill;
      if (kill_front) begin
        killed_reg <= 1'b1;
      end
      status_valid_reg <= 1'b0;
      answer_reg <= lookup_fire;
      squash_reg <= lookup_fire & ~elem_reg & (answer_miss | answer_fault);
      if (retire_now) begin
        retired_reg <= 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (uop_take) begin
            killed_reg <= kill_take;
            retired_reg <= 1'b0;
            hull_known_reg <= 1'b0;
            mask_issue_reg <= 3'd0;
            mask_got_reg <= 3'd0;
            state_reg <= ST_ENTER;
          end
        end

        ST_ENTER: begin
          if (uop_elem & ~uop_indexed & (uop_start != 12'd0)) begin
            state_reg <= ST_PREP;
          end else begin
            state_reg <= (uop_masked & ~mask_zero_reg) ? ST_MASK : ST_XLATE;
          end
        end

        ST_PREP: begin
          if (el_prep_last) begin
            state_reg <= (masked_reg & ~mask_zero_reg) ? ST_MASK : ST_XLATE;
          end
        end

        ST_MASK: begin
          if (rf_fire & mask_read) begin
            mask_issue_reg <= mask_issue_reg + 3'd1;
          end
          if (front_rf_valid) begin
            mask_got_reg <= mask_got_reg + 3'd1;
            if (mask_got_reg == 3'd3) begin
              state_reg <= ST_XLATE;
            end
          end
        end

        ST_XLATE: begin
          if (elem_reg) begin
            if (el_trap) begin
              status_valid_reg <= 1'b1;
              status_trap_reg <= 1'b1;
              status_cause_reg <= el_trap_cause;
              status_vstart_reg <= el_trap_vstart;
              status_tval_reg <= el_trap_tval;
              hull_known_reg <= 1'b1;
              state_reg <= ST_RETIRE;
            end else if (el_pass_end) begin
              status_valid_reg <= 1'b1;
              status_trap_reg <= 1'b0;
              status_cause_reg <= 5'd0;
              status_vstart_reg <= 11'd0;
              hull_known_reg <= 1'b1;
              state_reg <= ST_RETIRE;
            end
          end else if (misaligned_reg | body_empty) begin
            // A misaligned or empty store is not translated. The scan finds
            // its first active element.
            state_reg <= ST_SCAN;
          end else begin
            if (answer_fault | outside) begin
              state_reg <= ST_SCAN;
            end
            if (answer_hit && line_last) begin
              status_valid_reg <= 1'b1;
              status_trap_reg <= 1'b0;
              status_cause_reg <= 5'd0;
              status_vstart_reg <= 11'd0;
              hull_known_reg <= 1'b1;
              state_reg <= ST_RETIRE;
            end
          end
        end

        ST_SCAN: begin
          if (scan_done) begin
            if (scan_hit && scan_in_line) begin
              status_trap_reg   <= 1'b1;
              status_cause_reg  <= scan_cause;
              status_vstart_reg <= scan_element;
            end else begin
              status_trap_reg   <= 1'b0;
              status_cause_reg  <= 5'd0;
              status_vstart_reg <= 11'd0;
            end
            if (scan_hit && !scan_in_line) begin
              // The faulting line holds no active element, so translation goes on.
              state_reg <= ST_XLATE;
            end else begin
              status_valid_reg <= 1'b1;
              hull_known_reg <= 1'b1;
              state_reg <= ST_RETIRE;
            end
          end
        end

        ST_RETIRE: begin
          if (leave) begin
            state_reg <= ST_IDLE;
          end
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase

      if (front_kill) begin
        state_reg <= ST_IDLE;
        answer_reg <= 1'b0;
        squash_reg <= 1'b0;
        status_valid_reg <= 1'b0;
      end
    end
  end

  // ENTRY FIELDS AND TABLES
  always @(posedge clk) begin
    kill_mask_reg <= s_kill_mask;
    if (uop_take && state_reg == ST_IDLE) begin
      rob_reg <= s_uop[`BV_UOP_ROB];
      base_reg <= take_base[38:0];
      base_high_reg <= take_base[63:39];
      priv_reg <= s_uop[`BV_UOP_PRIV];
      sum_reg <= s_uop[`BV_UOP_SUM];
      mxr_reg <= s_uop[`BV_UOP_MXR];
      entry_pregs_reg <= s_uop[`BV_UOP_P3];
      entry_zero_reg <= s_uop[`BV_UOP_Z3];
      mask_preg_reg <= s_uop[`BV_UOP_PM];
      mask_zero_reg <= s_uop[`BV_UOP_ZM];
      stride_reg <= s_uop[`BV_UOP_RS2];
      idx_pregs_reg <= s_uop[`BV_UOP_P2];
      idx_zero_reg <= s_uop[`BV_UOP_Z2];
    end
    if (state_reg == ST_ENTER) begin
      eew_log_reg <= uop_eew_log;
      start_reg <= uop_start;
      end_reg <= uop_end;
      masked_reg <= uop_masked;
      misaligned_reg <= uop_misaligned;
      mask_reg <= {1024{~uop_masked}};
      elem_reg <= uop_elem;
    end
    if (state_reg == ST_MASK && front_rf_valid) begin
      mask_reg[{mask_got_reg[1:0], 8'd0}+:256] <= s_rf_rd_data;
    end
    // After a fault nothing at or above the faulting line is written, and a
    // misaligned store writes nothing at all.
    if (state_reg == ST_SCAN && scan_done && !(scan_hit && !scan_in_line)) begin
      end_reg <= scan_skip ? start_reg : scan_from;
    end
    if (state_reg == ST_XLATE && elem_reg && el_trap) begin
      end_reg <= el_trap_end;
    end
  end

  wire unused_inputs = ^{s_uop, s_tlb_mega, first_pos, last_pos, uop_first_pos, head_rob};

  assign m_idle = ~front_busy & back_idle;

endmodule
