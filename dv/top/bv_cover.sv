// Functional cover points of the test plan, sampled at the unit's ports and a few named registers.
`include "bv_defs.vh"

module bv_cover #(
    parameter TAG_W = 8
) (
    input wire             clk,
    input wire             rst,
    input wire             s_insn_valid,
    input wire             s_insn_ready,
    input wire [     31:0] s_insn_bits,
    input wire [TAG_W-1:0] s_insn_tag,
    input wire [     63:0] s_insn_rs1,
    input wire [     63:0] s_insn_rs2,
    input wire [     10:0] s_insn_vstart,
    input wire             m_status_valid,
    input wire             m_status_ready,
    input wire [TAG_W-1:0] m_status_tag,
    input wire             m_status_trap,
    input wire [      4:0] m_status_cause,
    input wire [     63:0] m_status_tval,
    input wire [     10:0] m_status_vstart,
    input wire             m_status_vl_valid,
    input wire             s_kill,
    input wire             s_ptw_valid,
    input wire [      8:0] vtype,
    input wire [     10:0] vl,
    input wire             decoded_illegal,
    input wire             decoded_cfg,
    input wire [      2:0] decoded_class,
    input wire [     31:0] rob_valid,
    input wire [     31:0] rob_dispatched,
    input wire [     31:0] rob_known,
    input wire [     31:0] rob_retired,
    input wire             load_idle,
    input wire             store_idle,
    input wire             perm_idle,
    input wire             seq_idle,
    input wire             tlb_idle,
    input wire             axi_idle,
    input wire             gather_start,
    input wire [      1:0] gather_mop,
    input wire             gather_join,
    input wire             gather_lookup
);

  // MEMORY MODES
  localparam MODE_UNIT = 0;
  localparam MODE_STRIDED = 1;
  localparam MODE_INDEX_UNORDERED = 2;
  localparam MODE_INDEX_ORDERED = 3;
  localparam MODE_WHOLE = 4;
  localparam MODE_MASK = 5;
  localparam MODE_FIRST_FAULT = 6;
  localparam MODE_SEGMENT_UNIT = 7;
  localparam MODE_SEGMENT_STRIDED = 8;
  localparam MODE_SEGMENT_INDEXED = 9;
  localparam MODE_SEGMENT_FIRST_FAULT = 10;

  // ELEMENT POSITION OF A TRAP
  localparam POSITION_FIRST = 0;
  localparam POSITION_MIDDLE = 1;
  localparam POSITION_LAST = 2;

  typedef struct {
    bit memory;
    bit load;
    int mode;
    int eew_log;
    int fields;
    int vstart;
    int elements;  // vstart runs up to this, in the unit of the access
    bit [63:0] base;
    bit [63:0] stride;
  } record_t;

  record_t records[int];

  // DECODE OF AN ACCEPTED INSTRUCTION
  wire accept = s_insn_valid & s_insn_ready;
  wire [6:0] opcode = s_insn_bits[6:0];
  wire is_load = opcode == 7'h07;
  wire is_store = opcode == 7'h27;
  wire [1:0] mop = s_insn_bits[`BV_MOP];
  wire [4:0] lumop = s_insn_bits[`BV_LUMOP];
  wire [2:0] nf = s_insn_bits[`BV_NF];
  wire [2:0] width = s_insn_bits[14:12];

  function automatic int eew_log_of(bit [2:0] field);
    case (field)
      `BV_WIDTH_E8: return 0;
      `BV_WIDTH_E16: return 1;
      `BV_WIDTH_E32: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic int mode_of(bit [1:0] m, bit [4:0] u, bit [2:0] n);
    if (m == `BV_MOP_UNIT) begin
      if (u == `BV_LUMOP_WHOLE) return MODE_WHOLE;
      if (u == `BV_LUMOP_MASK) return MODE_MASK;
      if (u == `BV_LUMOP_FF) return n != 0 ? MODE_SEGMENT_FIRST_FAULT : MODE_FIRST_FAULT;
      return n != 0 ? MODE_SEGMENT_UNIT : MODE_UNIT;
    end
    if (m == `BV_MOP_STRIDED) return n != 0 ? MODE_SEGMENT_STRIDED : MODE_STRIDED;
    if (n != 0) return MODE_SEGMENT_INDEXED;
    return m == `BV_MOP_IDX_ORD ? MODE_INDEX_ORDERED : MODE_INDEX_UNORDERED;
  endfunction

  // SAMPLED VALUES
  int class_id;
  int sew_log;
  int lmul_code;
  bit unmasked;
  bit store_access;
  int mode;
  int eew_log;
  int cause;
  int position;
  bit fault_first_at_zero;
  bit fault_first_trim;
  bit segment_straddle_middle;
  bit gather_alias_cross;
  bit scatter_half_translated;
  bit vstart_lmul8;
  int rob_count;
  bit rob_undispatched;
  bit rob_unknown;
  bit rob_unretired;
  bit rob_retired_pending;
  bit busy_load;
  bit busy_store;
  bit busy_perm;
  bit busy_sequencer;
  bit busy_walk;
  bit busy_memory_port;
  int transfer;

  // COVERGROUPS
  covergroup cg_class;
    cp_class: coverpoint class_id {
      bins load = {`BV_CLS_LD};
      bins store = {`BV_CLS_ST};
      bins integer_alu = {`BV_CLS_INT};
      bins multiply = {`BV_CLS_MUL};
      bins float = {`BV_CLS_FP};
      bins permute = {`BV_CLS_PERM};
    }
    cp_sew: coverpoint sew_log {bins e8 = {0}; bins e16 = {1}; bins e32 = {2}; bins e64 = {3};}
    cp_lmul: coverpoint lmul_code {
      bins m1 = {0};
      bins m2 = {1};
      bins m4 = {2};
      bins m8 = {3};
      bins mf8 = {5};
      bins mf4 = {6};
      bins mf2 = {7};
    }
    cp_mask: coverpoint unmasked {bins masked = {0}; bins unmasked = {1};}
    x_class: cross cp_class, cp_sew, cp_lmul, cp_mask;
  endgroup

  covergroup cg_memory;
    cp_direction: coverpoint store_access {bins load = {0}; bins store = {1};}
    cp_mode: coverpoint mode {
      bins unit = {MODE_UNIT};
      bins strided = {MODE_STRIDED};
      bins index_unordered = {MODE_INDEX_UNORDERED};
      bins index_ordered = {MODE_INDEX_ORDERED};
      bins whole = {MODE_WHOLE};
      bins mask = {MODE_MASK};
      bins first_fault = {MODE_FIRST_FAULT};
      bins segment_unit = {MODE_SEGMENT_UNIT};
      bins segment_strided = {MODE_SEGMENT_STRIDED};
      bins segment_indexed = {MODE_SEGMENT_INDEXED};
      bins segment_first_fault = {MODE_SEGMENT_FIRST_FAULT};
    }
    cp_eew: coverpoint eew_log {bins e8 = {0}; bins e16 = {1}; bins e32 = {2}; bins e64 = {3};}
    x_memory: cross cp_direction, cp_mode, cp_eew;
  endgroup

  covergroup cg_trap;
    cp_cause: coverpoint cause {
      bins illegal = {2};
      bins load_misaligned = {4};
      bins load_access = {5};
      bins store_misaligned = {6};
      bins store_access = {7};
      bins load_page = {13};
      bins store_page = {15};
    }
    cp_position: coverpoint position {
      bins first = {POSITION_FIRST}; bins middle = {POSITION_MIDDLE}; bins last = {POSITION_LAST};
    }
    x_trap: cross cp_cause, cp_position;
  endgroup

  covergroup cg_kill;
    cp_occupancy: coverpoint rob_count {
      bins empty = {0}; bins one = {1}; bins some = {[2 : 31]}; bins full = {32};
    }
    cp_undispatched: coverpoint rob_undispatched {bins yes = {1};}
    cp_unknown: coverpoint rob_unknown {bins yes = {1};}
    cp_reported: coverpoint rob_unretired {bins yes = {1};}
    cp_retired: coverpoint rob_retired_pending {bins yes = {1};}
  endgroup

  covergroup cg_reset;
    cp_load: coverpoint busy_load {bins busy = {1};}
    cp_store: coverpoint busy_store {bins busy = {1};}
    cp_permute: coverpoint busy_perm {bins busy = {1};}
    cp_sequencer: coverpoint busy_sequencer {bins busy = {1};}
    cp_walk: coverpoint busy_walk {bins busy = {1};}
    cp_memory_port: coverpoint busy_memory_port {bins busy = {1};}
  endgroup

  covergroup cg_corner;
    cp_fault_first_at_zero: coverpoint fault_first_at_zero {bins yes = {1};}
    cp_fault_first_trim: coverpoint fault_first_trim {bins yes = {1};}
    cp_segment_straddle_middle: coverpoint segment_straddle_middle {bins yes = {1};}
    cp_gather_alias_cross: coverpoint gather_alias_cross {bins yes = {1};}
    cp_scatter_half_translated: coverpoint scatter_half_translated {bins yes = {1};}
    cp_vstart_lmul8: coverpoint vstart_lmul8 {bins yes = {1};}
  endgroup

  // A transfer between two units (the probe's list, in its order) in the first
  // and the second cycle of its window around a kill. Transfers whose window
  // is the s_kill cycle alone have no second bin.
  localparam int KILL_TRANSFERS = 35;

  covergroup cg_kill_transfer_first;
    cp_transfer: coverpoint transfer {bins moving[] = {[0 : KILL_TRANSFERS - 1]};}
  endgroup

  covergroup cg_kill_transfer_second;
    cp_transfer: coverpoint transfer {
      bins moving[] = {[6 : 8], [11 : 14], [16 : 18], [21 : 23], [25 : 29], [31 : 34]};
    }
  endgroup

  cg_class class_cover = new;
  cg_memory memory_cover = new;
  cg_trap trap_cover = new;
  cg_kill kill_cover = new;
  cg_reset reset_cover = new;
  cg_corner corner_cover = new;
  cg_kill_transfer_first kill_transfer_first_cover = new;
  cg_kill_transfer_second kill_transfer_second_cover = new;

  // TRACKING
  bit rst_last = 1'b1;
  int since_kill = 3;
  int scatter_walks[int];  // unreported indexed stores and the walks answered since their acceptance
  int gather_joins = 0;
  int gather_lookups = 0;
  bit gather_indexed = 1'b0;

  task automatic clear_corners();
    fault_first_at_zero = 0;
    fault_first_trim = 0;
    segment_straddle_middle = 0;
    gather_alias_cross = 0;
    scatter_half_translated = 0;
    vstart_lmul8 = 0;
  endtask

  // Sampled at the falling edge, where the handshakes of the coming edge have settled.
  always @(negedge clk) begin
    // RESET UNDER TRAFFIC
    if (rst && !rst_last) begin
      busy_load = !load_idle;
      busy_store = !store_idle;
      busy_perm = !perm_idle;
      busy_sequencer = !seq_idle;
      busy_walk = !tlb_idle;
      busy_memory_port = !axi_idle;
      reset_cover.sample();
    end
    rst_last = rst;

    if (rst) begin
      since_kill = 3;
      records.delete();
      scatter_walks.delete();
      gather_joins   = 0;
      gather_lookups = 0;
      gather_indexed = 0;
    end else begin
      // ACCEPTED INSTRUCTIONS
      if (accept) begin
        automatic record_t r;
        r.memory = is_load | is_store;
        r.load = is_load;
        r.mode = mode_of(mop, lumop, nf);
        r.eew_log = eew_log_of(width);
        r.fields = nf + 1;
        r.vstart = s_insn_vstart;
        r.base = s_insn_rs1;
        r.stride = mop == `BV_MOP_STRIDED ? s_insn_rs2 : 64'((nf + 1) << r.eew_log);
        case (r.mode)
          MODE_WHOLE: r.elements = (nf + 1) * (`BV_VLEN / 8 >> r.eew_log);
          MODE_MASK: r.elements = (vl + 7) / 8;
          default: r.elements = vl;
        endcase
        records[s_insn_tag] = r;

        clear_corners();
        vstart_lmul8 = s_insn_vstart != 0 && vtype[`BV_VLMUL] == 3'd3 && !decoded_illegal &&
            !decoded_cfg;
        corner_cover.sample();

        if (!decoded_illegal && !decoded_cfg) begin
          class_id  = decoded_class;
          sew_log   = vtype[`BV_VSEW];
          lmul_code = vtype[`BV_VLMUL];
          unmasked  = s_insn_bits[`BV_VM];
          class_cover.sample();
          if (r.memory) begin
            store_access = is_store;
            mode = r.mode;
            eew_log = r.eew_log;
            memory_cover.sample();
          end
          if (is_store && (r.mode == MODE_INDEX_UNORDERED || r.mode == MODE_INDEX_ORDERED)) begin
            scatter_walks[s_insn_tag] = 0;
          end
        end
      end

      // STATUS REPORTS
      if (m_status_valid && m_status_ready && records.exists(m_status_tag)) begin
        automatic record_t r = records[m_status_tag];
        clear_corners();
        if (m_status_trap) begin
          cause = m_status_cause;
          if (m_status_vstart == r.vstart) position = POSITION_FIRST;
          else if (m_status_vstart == r.elements - 1) position = POSITION_LAST;
          else position = POSITION_MIDDLE;
          trap_cover.sample();
        end
        if (r.mode == MODE_FIRST_FAULT || r.mode == MODE_SEGMENT_FIRST_FAULT) begin
          fault_first_at_zero = m_status_trap && m_status_vstart == 0;
          fault_first_trim = m_status_vl_valid;
        end
        if (r.load && r.fields == 8 && m_status_trap &&
            (r.mode == MODE_SEGMENT_UNIT || r.mode == MODE_SEGMENT_STRIDED)) begin
          automatic bit [63:0] segment = r.base + r.stride * m_status_vstart;
          automatic bit [63:0] last_byte = segment + (64'd8 << r.eew_log) - 64'd1;
          automatic bit [63:0] field = (m_status_tval - segment) >> r.eew_log;
          segment_straddle_middle = segment[63:12] != last_byte[63:12] && field > 0 && field < 7;
        end
        corner_cover.sample();
        records.delete(m_status_tag);
        scatter_walks.delete(m_status_tag);
      end

      // KILLS
      if (s_ptw_valid) begin
        foreach (scatter_walks[tag]) scatter_walks[tag]++;
      end
      if (s_kill) begin
        rob_count = $countones(rob_valid);
        rob_undispatched = |(rob_valid & ~rob_dispatched);
        rob_unknown = |(rob_valid & rob_dispatched & ~rob_known);
        rob_unretired = |(rob_valid & rob_known & ~rob_retired);
        rob_retired_pending = |(rob_valid & rob_retired);
        kill_cover.sample();
        clear_corners();
        foreach (scatter_walks[tag]) if (scatter_walks[tag] != 0) scatter_half_translated = 1;
        corner_cover.sample();
        scatter_walks.delete();
      end

      // TRANSFERS AROUND A KILL
      since_kill = s_kill ? 0 : since_kill < 3 ? since_kill + 1 : 3;
      if (since_kill < 3) begin
        automatic bit [KILL_TRANSFERS-1:0] moving = tb_top.probe.kill_transfers();
        for (int index = 0; index < KILL_TRANSFERS; index++) begin
          automatic bit [3:0] window = tb_top.probe.kill_transfer_window(index);
          automatic bit opens = since_kill == 0 || !window[since_kill-1];
          transfer = index;
          if (moving[index] && window[since_kill] && opens) kill_transfer_first_cover.sample();
          if (moving[index] && window[since_kill] && !opens) kill_transfer_second_cover.sample();
        end
      end

      // GATHER MICRO-OPS
      // An indexed micro-op that joined elements into one line request and looked up two pages.
      if (gather_join) gather_joins++;
      if (gather_lookup) gather_lookups++;
      if (gather_start) begin
        clear_corners();
        gather_alias_cross = gather_indexed && gather_joins != 0 && gather_lookups >= 2;
        corner_cover.sample();
        gather_indexed = gather_mop == `BV_MOP_IDX_UNORD || gather_mop == `BV_MOP_IDX_ORD;
        gather_joins   = 0;
        gather_lookups = 0;
      end
    end
  end

endmodule

bind bv_vpu bv_cover #(
    .TAG_W(TAG_W)
) u_bv_cover (
    .clk              (clk),
    .rst              (rst),
    .s_insn_valid     (s_insn_valid),
    .s_insn_ready     (s_insn_ready),
    .s_insn_bits      (s_insn_bits),
    .s_insn_tag       (s_insn_tag),
    .s_insn_rs1       (s_insn_rs1),
    .s_insn_rs2       (s_insn_rs2),
    .s_insn_vstart    (s_insn_vstart),
    .m_status_valid   (m_status_valid),
    .m_status_ready   (m_status_ready),
    .m_status_tag     (m_status_tag),
    .m_status_trap    (m_status_trap),
    .m_status_cause   (m_status_cause),
    .m_status_tval    (m_status_tval),
    .m_status_vstart  (m_status_vstart),
    .m_status_vl_valid(m_status_vl_valid),
    .s_kill           (s_kill),
    .s_ptw_valid      (s_ptw_valid),
    .vtype            (u_dispatch.vtype),
    .vl               (u_dispatch.vl),
    .decoded_illegal  (u_dispatch.in_illegal),
    .decoded_cfg      (u_dispatch.in_cfg),
    .decoded_class    (u_dispatch.u_decode.in_cls),
    .rob_valid        (u_dispatch.u_rob.valid_reg),
    .rob_dispatched   (u_dispatch.u_rob.dispatched_reg),
    .rob_known        (u_dispatch.u_rob.known_reg),
    .rob_retired      (u_dispatch.u_rob.retired_reg),
    .load_idle        (u_mem.load_idle),
    .store_idle       (u_mem.store_idle),
    .perm_idle        (perm_idle),
    .seq_idle         (seq_idle),
    .tlb_idle         (u_mem.tlb_idle),
    .axi_idle         (u_mem.axi_idle),
    .gather_start     (u_mem.u_load.u_gather.s_uop_valid & u_mem.u_load.u_gather.s_uop_ready),
    .gather_mop       (u_mem.u_load.u_gather.s_uop[`BV_UOP_INSN_LSB+26+:2]),
    .gather_join      (u_mem.u_load.u_gather.u_request.rc_join),
    .gather_lookup    (u_mem.u_load.u_gather.m_tlb_valid & u_mem.u_load.u_gather.m_tlb_ready)
);
