// Reorder buffer: in-order status, retirement, completion counting and release.
`include "bv_defs.vh"

module bv_rob #(
    parameter TAG_W = 8
) (
    input  wire                          clk,
    input  wire                          rst,
    // allocation
    input  wire                          s_alloc_valid,
    input  wire [             TAG_W-1:0] s_alloc_tag,
    input  wire                          s_alloc_trap,
    input  wire [                  63:0] s_alloc_tval,
    input  wire [                  10:0] s_alloc_vstart,
    input  wire [        `BV_AREG_W-1:0] s_alloc_vd,
    input  wire [                   8:0] s_alloc_vtype,
    input  wire [                  10:0] s_alloc_vl,
    input  wire                          s_alloc_result,
    output wire                          m_room,
    output wire [         `BV_ROB_W-1:0] m_tail,
    // destinations, micro-ops and end of dispatch
    input  wire                          s_dest_valid,
    input  wire [         `BV_ROB_W-1:0] s_dest_rob,
    input  wire [                   2:0] s_dest_index,
    input  wire [        `BV_PREG_W-1:0] s_dest_new,
    input  wire [        `BV_PREG_W-1:0] s_dest_old,
    input  wire                          s_uop_valid,
    input  wire [         `BV_ROB_W-1:0] s_uop_rob,
    input  wire                          s_finish_valid,
    input  wire [         `BV_ROB_W-1:0] s_finish_rob,
    input  wire                          s_finish_known,
    // last micro-op of an instruction handed to the queues
    input  wire                          s_last_valid,
    input  wire [         `BV_ROB_W-1:0] s_last_rob,
    input  wire                          s_last_known,
    // registers read by one micro-op, recorded a cycle after it leaves dispatch
    input  wire                          s_read_valid,
    input  wire [         `BV_ROB_W-1:0] s_read_rob,
    input  wire [         `BV_PREGS-1:0] s_read_set,
    // status to the core
    output wire                          m_status_valid,
    input  wire                          m_status_ready,
    output wire [             TAG_W-1:0] m_status_tag,
    output wire                          m_status_trap,
    output wire [                   4:0] m_status_cause,
    output wire [                  63:0] m_status_tval,
    output wire [                  10:0] m_status_vstart,
    output wire                          m_status_vl_valid,
    output wire [                  10:0] m_status_vl,
    // retirement and kill
    input  wire                          s_retire_valid,
    input  wire                          s_kill,
    output wire                          m_commit_valid,
    output wire [        `BV_AREG_W-1:0] m_commit_vd,
    output wire [                   7:0] m_commit_mask,
    output wire [       `BV_PLIST_W-1:0] m_commit_new,
    output wire [       `BV_PLIST_W-1:0] m_commit_old,
    output wire [                   8:0] m_commit_vtype,
    output wire [                  10:0] m_commit_vl,
    output wire                          m_kill,
    output wire [                  31:0] m_kill_mask,
    output wire                          m_retire_valid,
    output wire [                   4:0] m_retire_rob,
    output wire [                   4:0] m_rob_head,
    // completion events
    input  wire [  `BV_LANE_CLASSES-1:0] s_seq_rdone_valid,
    input  wire [`BV_LANE_CLASSES*5-1:0] s_seq_rdone_rob,
    input  wire [  `BV_LANE_CLASSES-1:0] s_seq_done_valid,
    input  wire [`BV_LANE_CLASSES*5-1:0] s_seq_done_rob,
    input  wire [`BV_LANE_CLASSES*5-1:0] s_seq_done_fflags,
    input  wire [  `BV_LANE_CLASSES-1:0] s_seq_done_vxsat,
    input  wire                          s_ld_status_valid,
    input  wire [                   4:0] s_ld_status_rob,
    input  wire                          s_ld_status_trap,
    input  wire [                   4:0] s_ld_status_cause,
    input  wire [                  63:0] s_ld_status_tval,
    input  wire [                  10:0] s_ld_status_vstart,
    input  wire                          s_ld_status_vl_valid,
    input  wire [                  10:0] s_ld_status_vl,
    input  wire                          s_ld_rdone_valid,
    input  wire [                   4:0] s_ld_rdone_rob,
    input  wire                          s_ld_done_valid,
    input  wire [                   4:0] s_ld_done_rob,
    input  wire                          s_st_status_valid,
    input  wire [                   4:0] s_st_status_rob,
    input  wire                          s_st_status_trap,
    input  wire [                   4:0] s_st_status_cause,
    input  wire [                  63:0] s_st_status_tval,
    input  wire [                  10:0] s_st_status_vstart,
    input  wire                          s_st_rdone_valid,
    input  wire [                   4:0] s_st_rdone_rob,
    input  wire                          s_st_done_valid,
    input  wire [                   4:0] s_st_done_rob,
    input  wire                          s_pm_rdone_valid,
    input  wire [                   4:0] s_pm_rdone_rob,
    input  wire                          s_pm_done_valid,
    input  wire [                   4:0] s_pm_done_rob,
    input  wire [                   4:0] s_pm_done_fflags,
    input  wire                          s_pm_done_vxsat,
    // done reports, in order
    output wire                          m_done_valid,
    output wire [             TAG_W-1:0] m_done_tag,
    output wire [                   4:0] m_done_fflags,
    output wire                          m_done_vxsat,
    // scalar result lookup
    input  wire [                   4:0] s_lookup_rob,
    input  wire                          s_lookup_take,
    output wire                          m_lookup_live,
    output wire [             TAG_W-1:0] m_lookup_tag,
    // state for register release
    input  wire [                   6:0] s_awaiting_count,
    output wire [     `BV_ROB_DEPTH-1:0] m_done,
    output wire [         `BV_PREGS-1:0] m_reading,
    output wire                          m_empty
);

  localparam DEPTH = `BV_ROB_DEPTH;
  localparam PTR_W = `BV_ROB_W + 1;
  localparam EVENTS = `BV_LANE_CLASSES + 3;

  // ENTRIES
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] retired_reg;
  reg [DEPTH-1:0] dispatched_reg;
  reg [DEPTH-1:0] known_reg;
  reg [DEPTH-1:0] result_wait_reg;  // scalar result not yet passed on
  reg [TAG_W-1:0] tag_reg[0:DEPTH-1];
  reg [DEPTH-1:0] trap_reg;
  reg [4:0] cause_reg[0:DEPTH-1];
  reg [63:0] tval_reg[0:DEPTH-1];
  reg [10:0] vstart_reg[0:DEPTH-1];
  reg [DEPTH-1:0] vl_valid_reg;
  reg [10:0] vl_reg[0:DEPTH-1];
  reg [3:0] uops_reg[0:DEPTH-1];
  reg [3:0] rdones_reg[0:DEPTH-1];
  reg [3:0] dones_reg[0:DEPTH-1];
  reg [4:0] fflags_reg[0:DEPTH-1];
  reg [DEPTH-1:0] vxsat_reg;
  reg [`BV_AREG_W-1:0] vd_reg[0:DEPTH-1];
  reg [7:0] dest_mask_reg[0:DEPTH-1];
  reg [`BV_PREG_W-1:0] new_reg[0:DEPTH*8-1];
  reg [`BV_PREG_W-1:0] old_reg[0:DEPTH*8-1];
  reg [8:0] cfg_vtype_reg[0:DEPTH-1];  // vtype after the instruction
  reg [10:0] cfg_vl_reg[0:DEPTH-1];
  reg [`BV_PREGS-1:0] read_set_reg[0:DEPTH-1];

  // POINTERS
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] retire_reg;
  reg [PTR_W-1:0] report_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [5:0] olds_reported_reg;  // old registers of reported, unretired entries

  reg kill_reg;
  reg [31:0] kill_mask_reg;
  reg retire_out_reg;
  reg [4:0] retire_rob_reg;
  reg done_valid_reg;
  reg [TAG_W-1:0] done_tag_reg;
  reg [4:0] done_fflags_reg;
  reg done_vxsat_reg;

  integer e;
  integer p;
  integer j;

  wire [`BV_ROB_W-1:0] head = head_reg[`BV_ROB_W-1:0];
  wire [`BV_ROB_W-1:0] tail = tail_reg[`BV_ROB_W-1:0];
  wire [`BV_ROB_W-1:0] report = report_reg[`BV_ROB_W-1:0];
  wire [`BV_ROB_W-1:0] retire = retire_reg[`BV_ROB_W-1:0];
  wire [PTR_W-1:0] count = tail_reg - head_reg;

  // EVENT COUNTS
  wire [EVENTS-1:0] rdone_valid = {
    s_pm_rdone_valid, s_st_rdone_valid, s_ld_rdone_valid, s_seq_rdone_valid
  };
  wire [EVENTS*5-1:0] rdone_rob = {s_pm_rdone_rob, s_st_rdone_rob, s_ld_rdone_rob, s_seq_rdone_rob};
  wire [EVENTS-1:0] done_valid = {
    s_pm_done_valid, s_st_done_valid, s_ld_done_valid, s_seq_done_valid
  };
  wire [EVENTS*5-1:0] done_rob = {s_pm_done_rob, s_st_done_rob, s_ld_done_rob, s_seq_done_rob};
  wire [EVENTS*5-1:0] done_fflags = {s_pm_done_fflags, 10'd0, s_seq_done_fflags};
  wire [EVENTS-1:0] done_vxsat = {s_pm_done_vxsat, 2'b00, s_seq_done_vxsat};

  reg [3:0] rdone_add[0:DEPTH-1];
  reg [3:0] done_add[0:DEPTH-1];
  reg [4:0] fflags_add[0:DEPTH-1];
  reg [DEPTH-1:0] vxsat_add;
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      rdone_add[e]  = 4'd0;
      done_add[e]   = 4'd0;
      fflags_add[e] = 5'd0;
      vxsat_add[e]  = 1'b0;
      for (p = 0; p < EVENTS; p = p + 1) begin
        if (rdone_valid[p] && rdone_rob[p*5+:5] == e[4:0]) rdone_add[e] = rdone_add[e] + 4'd1;
        if (done_valid[p] && done_rob[p*5+:5] == e[4:0]) begin
          done_add[e]   = done_add[e] + 4'd1;
          fflags_add[e] = fflags_add[e] | done_fflags[p*5+:5];
          vxsat_add[e]  = vxsat_add[e] | done_vxsat[p];
        end
      end
    end
  end

  // COMPLETION
  // Events of this cycle count at once, so an entry can leave in the cycle its last done arrives.
  reg [DEPTH-1:0] done_vec;
  reg [DEPTH-1:0] rdone_vec;
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      rdone_vec[e] = valid_reg[e] & dispatched_reg[e] & (rdones_reg[e] + rdone_add[e] == uops_reg[e]);
      done_vec[e] = valid_reg[e] & dispatched_reg[e] & (dones_reg[e] + done_add[e] == uops_reg[e]);
    end
  end

  // STATUS REPORT
  reg [3:0] report_dests;
  reg [3:0] retire_dests;
  always @(*) begin
    report_dests = 4'd0;
    retire_dests = 4'd0;
    for (j = 0; j < 8; j = j + 1) begin
      report_dests = report_dests + {3'd0, dest_mask_reg[report][j]};
      retire_dests = retire_dests + {3'd0, dest_mask_reg[retire][j]};
    end
  end

  // Withholding keeps 8 entries and 8 registers in reserve for the cycle after a kill.
  wire [PTR_W-1:0] held_entries = report_reg - head_reg;
  wire [7:0] held_regs = {1'b0, s_awaiting_count} + {2'b00, olds_reported_reg} +
                         {4'd0, report_dests};
  wire report_exists = (report_reg != tail_reg);
  wire status_valid = report_exists & known_reg[report] & (held_entries < `BV_RELEASE_CAP) &
                      (held_regs <= `BV_RELEASE_CAP);
  wire report_fire = status_valid & m_status_ready;

  // RETIREMENT
  wire retire_fire = s_retire_valid & (retire_reg != report_reg);
  wire [DEPTH-1:0] retire_hit = retire_fire ? (32'd1 << retire) : 32'd0;
  wire [DEPTH-1:0] retired_now = retired_reg | retire_hit;
  wire [PTR_W-1:0] retire_next = retire_reg + {{(PTR_W - 1) {1'b0}}, retire_fire};

  // RELEASE
  // An entry stays until its scalar result has been tagged, even when the result comes after done.
  wire release_fire = (count != 0) & valid_reg[head] & retired_reg[head] & rdone_vec[head] &
                      done_vec[head] & ~result_wait_reg[head];
  wire [DEPTH-1:0] release_hit = release_fire ? (32'd1 << head) : 32'd0;

  // ALLOCATION
  wire alloc_fire = s_alloc_valid & ~s_kill & (count != DEPTH);
  wire [DEPTH-1:0] alloc_hit = alloc_fire ? (32'd1 << tail) : 32'd0;
  // An entry taken in the kill cycle is killed too, because its first micro-op may have left.
  wire [DEPTH-1:0] kill_hit = s_kill ? ((valid_reg & ~retired_now) |
                                        (s_alloc_valid ? (32'd1 << tail) : 32'd0)) : 32'd0;

  // POINTER UPDATE
  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {PTR_W{1'b0}};
      retire_reg <= {PTR_W{1'b0}};
      report_reg <= {PTR_W{1'b0}};
      tail_reg <= {PTR_W{1'b0}};
      olds_reported_reg <= 6'd0;
    end else begin
      head_reg   <= head_reg + {{(PTR_W - 1) {1'b0}}, release_fire};
      retire_reg <= retire_next;
      if (s_kill) begin
        report_reg <= retire_next;
        tail_reg <= retire_next;
        olds_reported_reg <= 6'd0;
      end else begin
        report_reg <= report_reg + {{(PTR_W - 1) {1'b0}}, report_fire};
        tail_reg <= tail_reg + {{(PTR_W - 1) {1'b0}}, alloc_fire};
        olds_reported_reg <= olds_reported_reg + (report_fire ? {2'b00, report_dests} : 6'd0) -
                             (retire_fire ? {2'b00, retire_dests} : 6'd0);
      end
    end
  end

  // ENTRY FLAGS
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {DEPTH{1'b0}};
      retired_reg <= {DEPTH{1'b0}};
      dispatched_reg <= {DEPTH{1'b0}};
      known_reg <= {DEPTH{1'b0}};
      result_wait_reg <= {DEPTH{1'b0}};
    end else begin
      result_wait_reg <= (result_wait_reg & ~alloc_hit &
                          ~(s_lookup_take ? (32'd1 << s_lookup_rob) : 32'd0)) |
                         (s_alloc_result ? alloc_hit : 32'd0);
      valid_reg <= (valid_reg | alloc_hit) & ~release_hit & ~kill_hit;
      retired_reg <= (retired_now & ~alloc_hit) & ~release_hit;
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (alloc_hit[e]) begin
          dispatched_reg[e] <= s_finish_valid && s_finish_rob == e[4:0];
          known_reg[e] <= s_finish_valid && s_finish_rob == e[4:0] && s_finish_known;
        end else if (valid_reg[e]) begin
          if (s_finish_valid && s_finish_rob == e[4:0]) begin
            dispatched_reg[e] <= 1'b1;
            if (s_finish_known) known_reg[e] <= 1'b1;
          end
          if (s_last_valid && s_last_rob == e[4:0]) begin
            dispatched_reg[e] <= 1'b1;
            if (s_last_known) known_reg[e] <= 1'b1;
          end
          if ((s_ld_status_valid && s_ld_status_rob == e[4:0]) ||
              (s_st_status_valid && s_st_status_rob == e[4:0])) begin
            known_reg[e] <= 1'b1;
          end
        end
      end
    end
  end

  // ENTRY CONTENTS
  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (alloc_hit[e]) begin
        tag_reg[e] <= s_alloc_tag;
        trap_reg[e] <= s_alloc_trap;
        cause_reg[e] <= s_alloc_trap ? `BV_CAUSE_ILLEGAL : 5'd0;
        tval_reg[e] <= s_alloc_tval;
        vstart_reg[e] <= s_alloc_vstart;
        vl_valid_reg[e] <= 1'b0;
        vl_reg[e] <= 11'd0;
        vd_reg[e] <= s_alloc_vd;
        cfg_vtype_reg[e] <= s_alloc_vtype;
        cfg_vl_reg[e] <= s_alloc_vl;
      end else if (s_ld_status_valid && s_ld_status_rob == e[4:0]) begin
        trap_reg[e] <= s_ld_status_trap;
        cause_reg[e] <= s_ld_status_cause;
        tval_reg[e] <= s_ld_status_tval;
        vstart_reg[e] <= s_ld_status_vstart;
        vl_valid_reg[e] <= s_ld_status_vl_valid;
        vl_reg[e] <= s_ld_status_vl;
        if (s_ld_status_vl_valid) cfg_vl_reg[e] <= s_ld_status_vl;
      end else if (s_st_status_valid && s_st_status_rob == e[4:0]) begin
        trap_reg[e]   <= s_st_status_trap;
        cause_reg[e]  <= s_st_status_cause;
        tval_reg[e]   <= s_st_status_tval;
        vstart_reg[e] <= s_st_status_vstart;
      end
    end
  end

  // COUNTERS AND DESTINATIONS
  always @(posedge clk) begin
    if (rst) begin
      for (e = 0; e < DEPTH; e = e + 1) begin
        uops_reg[e] <= 4'd0;
        rdones_reg[e] <= 4'd0;
        dones_reg[e] <= 4'd0;
        fflags_reg[e] <= 5'd0;
        dest_mask_reg[e] <= 8'd0;
      end
      vxsat_reg <= {DEPTH{1'b0}};
    end else begin
      for (e = 0; e < DEPTH; e = e + 1) begin
        uops_reg[e] <= (alloc_hit[e] ? 4'd0 : uops_reg[e]) +
                       {3'd0, s_uop_valid && s_uop_rob == e[4:0]};
        rdones_reg[e] <= (alloc_hit[e] ? 4'd0 : rdones_reg[e]) + (valid_reg[e] ? rdone_add[e] : 4'd0);
        dones_reg[e] <= (alloc_hit[e] ? 4'd0 : dones_reg[e]) + (valid_reg[e] ? done_add[e] : 4'd0);
        fflags_reg[e] <= (alloc_hit[e] ? 5'd0 : fflags_reg[e]) | (valid_reg[e] ? fflags_add[e] : 5'd0);
        vxsat_reg[e] <= (~alloc_hit[e] & vxsat_reg[e]) | (valid_reg[e] & vxsat_add[e]);
        dest_mask_reg[e] <= (alloc_hit[e] ? 8'd0 : dest_mask_reg[e]) |
                            ((s_dest_valid && s_dest_rob == e[4:0]) ? (8'd1 << s_dest_index) : 8'd0);
      end
    end
  end

  always @(posedge clk) begin
    if (s_dest_valid) begin
      new_reg[{s_dest_rob, s_dest_index}] <= s_dest_new;
      old_reg[{s_dest_rob, s_dest_index}] <= s_dest_old;
    end
  end

  // READ SETS
  // A set is cleared when its entry is reads-done, killed, released or taken again. The record
  // of a micro-op comes before any of its reads can finish, so it is never cleared early, and a
  // record for an entry killed in the cycle before is dropped.
  reg [`BV_PREGS-1:0] reading;
  always @(*) begin
    reading = {`BV_PREGS{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      reading = reading | read_set_reg[e];
    end
  end

  // The clear of a finished entry is registered once to keep the completion events off the wide
  // set, which delays its release by a cycle. A new entry clears at once.
  reg [DEPTH-1:0] read_clear_reg;
  always @(posedge clk) begin
    if (rst) begin
      read_clear_reg <= {DEPTH{1'b0}};
    end else begin
      read_clear_reg <= rdone_vec | kill_hit | release_hit;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (rst || read_clear_reg[e] || alloc_hit[e]) begin
        read_set_reg[e] <= {`BV_PREGS{1'b0}};
      end else if (s_read_valid && s_read_rob == e[`BV_ROB_W-1:0] && valid_reg[e]) begin
        read_set_reg[e] <= read_set_reg[e] | s_read_set;
      end
    end
  end

  // BROADCASTS
  always @(posedge clk) begin
    if (rst) begin
      kill_reg <= 1'b0;
      kill_mask_reg <= 32'd0;
      retire_out_reg <= 1'b0;
      retire_rob_reg <= 5'd0;
      done_valid_reg <= 1'b0;
      done_tag_reg <= {TAG_W{1'b0}};
      done_fflags_reg <= 5'd0;
      done_vxsat_reg <= 1'b0;
    end else begin
      kill_reg <= s_kill;
      kill_mask_reg <= kill_hit;
      retire_out_reg <= retire_fire;
      retire_rob_reg <= retire;
      done_valid_reg <= release_fire;
      done_tag_reg <= tag_reg[head];
      done_fflags_reg <= fflags_reg[head] | fflags_add[head];
      done_vxsat_reg <= vxsat_reg[head] | vxsat_add[head];
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_commit
      assign m_commit_new[g*`BV_PREG_W+:`BV_PREG_W] = new_reg[{retire, g[2:0]}];
      assign m_commit_old[g*`BV_PREG_W+:`BV_PREG_W] = old_reg[{retire, g[2:0]}];
    end
  endgenerate

  assign m_room = (count != DEPTH);
  assign m_tail = tail;
  assign m_status_valid = status_valid;
  assign m_status_tag = tag_reg[report];
  assign m_status_trap = trap_reg[report];
  assign m_status_cause = cause_reg[report];
  assign m_status_tval = tval_reg[report];
  assign m_status_vstart = vstart_reg[report];
  assign m_status_vl_valid = vl_valid_reg[report];
  assign m_status_vl = vl_reg[report];
  assign m_commit_valid = retire_fire;
  assign m_commit_vd = vd_reg[retire];
  assign m_commit_mask = dest_mask_reg[retire];
  assign m_commit_vtype = cfg_vtype_reg[retire];
  assign m_commit_vl = cfg_vl_reg[retire];
  assign m_kill = kill_reg;
  assign m_kill_mask = kill_mask_reg;
  assign m_retire_valid = retire_out_reg;
  assign m_retire_rob = retire_rob_reg;
  assign m_rob_head = head;
  assign m_done_valid = done_valid_reg;
  assign m_done_tag = done_tag_reg;
  assign m_done_fflags = done_fflags_reg;
  assign m_done_vxsat = done_vxsat_reg;
  assign m_lookup_live = valid_reg[s_lookup_rob] & ~kill_hit[s_lookup_rob];
  assign m_lookup_tag = tag_reg[s_lookup_rob];
  assign m_done = done_vec;
  assign m_reading = reading;
  assign m_empty = (count == 0);

endmodule
