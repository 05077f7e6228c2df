// Gather, compress and iota engine of the permute unit, one destination group a cycle.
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
    output wire m_rd_whole,
    input wire s_rd_valid,
    input wire [255:0] s_rd_data,
    input wire [767:0] s_rd_upper,
    output wire m_wr_valid,
    input wire m_wr_ready,
    output wire [5:0] m_wr_preg,
    output wire [1:0] m_wr_group,
    output wire [255:0] m_wr_data,
    output wire [31:0] m_wr_strb,
    output wire m_wr_final,
    output wire m_rdone_valid,
    output wire [4:0] m_rdone_rob,
    output wire m_done_valid,
    output wire [4:0] m_done_rob,
    output wire m_busy
);

  // READ STATES
  localparam [2:0] ST_MASK = 3'd0;  // v0, or the vcompress selection
  localparam [2:0] ST_AUX = 3'd1;  // viota mask source
  localparam [2:0] ST_SOURCE = 3'd2;  // vs2 register of the next pass
  localparam [2:0] ST_OLD = 3'd3;  // old destination register
  localparam [2:0] ST_INDEX = 3'd4;  // index registers of one destination register
  localparam [2:0] ST_PACK = 3'd5;  // vcompress, one element a cycle
  localparam [2:0] ST_WRITE = 3'd6;  // vcompress, the four groups of the packed register
  localparam [2:0] ST_DONE = 3'd7;

  // read targets
  localparam [1:0] TO_MASK = 2'd0;
  localparam [1:0] TO_SOURCE = 2'd1;
  localparam [1:0] TO_OLD = 2'd2;
  localparam [1:0] TO_INDEX = 2'd3;

  function [5:0] list_entry;
    input [`BV_PLIST_W-1:0] list;
    input [2:0] index;
    begin
      list_entry = list[6*index+:6];
    end
  endfunction

  // INDEX REGISTERS
  // Index register that holds the indices of a destination group (register step / 4, group
  // step % 4).
  /* verilator lint_off UNUSEDSIGNAL */
  function [2:0] index_of;
    input [4:0] step;
    input wide;
    input [2:0] width;
    reg [4:0] shifted;
    begin
      shifted = step >> (width + 3'd1);
      index_of = wide ? shifted[2:0] : step[4:2];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Last destination group that uses its index register: vrgather.vv takes one register per
  // destination register, and vrgatherei16 one per 2, 4, 8 or 16 groups as SEW grows.
  function index_end;
    input [4:0] step;
    input wide;
    input [2:0] width;
    begin
      index_end = wide ? (index_of(step + 5'd1, 1'b1, width) != index_of(step, 1'b1, width)) :
                         (step[1:0] == 2'd3);
    end
  endfunction

  // MICRO-OP SLOTS
  // Up to four micro-ops are in the engine, taken in slot order: the front reads for the
  // youngest while older ones still route and write. Each slot tracks its reads in flight
  // and its groups in flight.
  reg [`BV_UOP_W-1:0] uop_reg[0:3];
  reg [3:0] live_reg;
  reg [3:0] killed_reg;
  reg [3:0] rdone_sent_reg;
  reg [3:0] steps_done_reg;
  reg [3:0] reads_out_reg[0:3];
  reg [2:0] steps_out_reg[0:3];
  reg [1:0] front_reg;  // slot the reads are for
  reg [1:0] step_reg;  // slot the group steps are for
  reg [1:0] rdone_reg;  // next slot to report reads-done
  reg [1:0] oldest_reg;
  reg [1:0] tail_reg;  // youngest slot
  reg [3:0] reads_sent_reg;  // the front has sent every read of the slot

  // Micro-ops issue out of program order, so a kill can take an older slot and spare a
  // younger one. Each slot is killed on its own, and the registered kill only sets its bit.
  reg [3:0] kill_hit;
  integer kill_slot;
  always @(*) begin
    for (kill_slot = 0; kill_slot < 4; kill_slot = kill_slot + 1)
      kill_hit[kill_slot] = s_kill & s_kill_mask[uop_reg[kill_slot][`BV_UOP_ROB]] &
                            live_reg[kill_slot];
  end
  wire [3:0] running = live_reg & ~killed_reg;

  // FRONT VIEW
  // The front and the group steps each keep a copy of their micro-op, to keep the slot
  // mux off their paths.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BV_UOP_W-1:0] front_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  wire front_alive = live_reg[front_reg] & ~killed_reg[front_reg];
  wire [2:0] front_sew = front_uop[`BV_UOP_SEW];
  wire [10:0] front_vl = front_uop[`BV_UOP_VL];
  wire front_masked = ~front_uop[`BV_VM];
  wire front_compress;
  wire front_iota;
  wire front_index16;
  wire front_index_vector;
  wire [2:0] front_last_reg;
  wire [2:0] front_pass_first;
  wire [2:0] front_pass_last;
  /* verilator lint_off UNUSEDSIGNAL */
  wire front_read_mask;
  wire [10:0] front_vlmax;
  /* verilator lint_on UNUSEDSIGNAL */
  bv_perm_shuffle_decode u_front_decode (
      .s_uop         (front_uop),
      .m_compress    (front_compress),
      .m_iota        (front_iota),
      .m_index16     (front_index16),
      .m_index_vector(front_index_vector),
      .m_read_mask   (front_read_mask),
      .m_last_reg    (front_last_reg),
      .m_vlmax       (front_vlmax),
      .m_pass_first  (front_pass_first),
      .m_pass_last   (front_pass_last)
  );
  wire [2:0] element_shift = 3'd7 - front_sew;
  wire [7:0] register_elements = 8'd128 >> front_sew;

  // STEP VIEW
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BV_UOP_W-1:0] step_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  wire step_alive = live_reg[step_reg] & ~killed_reg[step_reg];
  wire [2:0] sew = step_uop[`BV_UOP_SEW];
  wire [10:0] vl = step_uop[`BV_UOP_VL];
  wire [10:0] vstart = step_uop[`BV_UOP_VSTART];
  wire masked = ~step_uop[`BV_VM];
  wire [63:0] scalar = step_uop[`BV_UOP_SCALAR];
  wire [2:0] last_reg;
  wire [10:0] step_vlmax;
  wire [2:0] pass_first;
  wire [2:0] pass_last;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] step_decoded;  // flags come from the slot, decoded when the micro-op is taken
  /* verilator lint_on UNUSEDSIGNAL */
  bv_perm_shuffle_decode u_step_decode (
      .s_uop         (step_uop),
      .m_compress    (step_decoded[4]),
      .m_iota        (step_decoded[3]),
      .m_index16     (step_decoded[2]),
      .m_index_vector(step_decoded[1]),
      .m_read_mask   (step_decoded[0]),
      .m_last_reg    (last_reg),
      .m_vlmax       (step_vlmax),
      .m_pass_first  (pass_first),
      .m_pass_last   (pass_last)
  );
  reg [3:0] step_flags_reg;
  reg [3:0] slot_flags_reg[0:3];
  reg [2:0] slot_state_reg[0:3];  // first read state
  wire compress = step_flags_reg[3];
  wire iota = step_flags_reg[2];
  wire index16 = step_flags_reg[1];
  wire index_vector = step_flags_reg[0];
  wire [`BV_PLIST_W-1:0] pd_list = step_uop[`BV_UOP_PD];

  // BUFFER RINGS
  // Reads land in rings of four whole registers each (source, old and index), enough to cover
  // the read latency at one group a cycle, also across micro-ops. A ring register is taken
  // when its read is sent, filled when the data arrives, and freed by the group step that
  // last needs it. Micro-ops share the rings in order, so the younger one's reads queue
  // behind the older one's. Each slot has its own v0 buffer.
  wire [2:0] source_used;
  wire [2:0] old_used;
  wire [2:0] index_used;
  wire [1:0] source_tail;
  wire [1:0] old_tail;
  wire [1:0] index_tail;

  // READ PROGRAM
  reg [2:0] state_reg;
  reg [2:0] read_pass_reg;  // passes sent so far
  reg [2:0] read_dest_reg;
  reg [2:0] read_index_reg;  // next index register of the pass
  reg read_index_left_reg;  // index registers remain in this pass

  wire [2:0] read_source = front_pass_first + read_pass_reg;
  wire read_first_pass = (read_pass_reg == 3'd0);
  wire read_last_pass = (read_source == front_pass_last);
  wire [2:0] dest_index_last = index_of({read_dest_reg, 2'b11}, front_index16, front_sew);

  // vcompress packs in buffers that are not kept apart by slot, so it waits for the older
  // micro-op to finish
  wire older_live = (front_reg != oldest_reg);

  // compress
  reg [2:0] pack_dest_reg;
  reg [2:0] pack_source_reg;
  reg [1:0] pack_group_reg;
  reg pack_started_reg;
  reg pack_done_reg;
  reg pack_sent_reg;  // the source read is sent

  wire tag_ready;
  wire settled;
  wire read_want;
  wire read_skip;
  wire [5:0] rd_preg;
  wire rd_zero;
  wire [1:0] rd_target;
  wire [1:0] rd_slot;
  bv_perm_shuffle_read u_read (
      .s_uop         (front_uop),
      .s_at_mask     (state_reg == ST_MASK),
      .s_at_aux      (state_reg == ST_AUX),
      .s_at_source   (state_reg == ST_SOURCE),
      .s_at_old      (state_reg == ST_OLD),
      .s_at_index    (state_reg == ST_INDEX),
      .s_masked      (front_masked),
      .s_compress    (front_compress),
      .s_iota        (front_iota),
      .s_index_vector(front_index_vector),
      .s_older_live  (older_live),
      .s_source_used (source_used),
      .s_old_used    (old_used),
      .s_index_used  (index_used),
      .s_source_tail (source_tail),
      .s_old_tail    (old_tail),
      .s_index_tail  (index_tail),
      .s_pack_sent   (pack_sent_reg),
      .s_pack_source (pack_source_reg),
      .s_pack_dest   (pack_dest_reg),
      .s_source      (read_source),
      .s_first_pass  (read_first_pass),
      .s_dest        (read_dest_reg),
      .s_index       (read_index_reg),
      .s_index_left  (read_index_left_reg),
      .s_index_last  (dest_index_last),
      .m_want        (read_want),
      .m_skip        (read_skip),
      .m_preg        (rd_preg),
      .m_zero        (rd_zero),
      .m_target      (rd_target),
      .m_slot        (rd_slot)
  );

  // A read may still leave in the cycle of a kill, and its data is dropped with the slot.
  assign m_rd_valid = front_alive & read_want & tag_ready;
  assign m_rd_preg = rd_preg;
  assign m_rd_group = 2'd0;
  assign m_rd_zero = rd_zero;
  assign m_rd_whole = 1'b1;
  wire rd_fire = m_rd_valid & m_rd_ready;

  wire [1:0] resp_owner;

  // GROUP STEPS
  // A step routes one destination group in one pass. Its old, index and source data must be
  // in their rings, and a step starts only while the write buffer has room for every step
  // in flight, so the stages below never stall.
  reg [2:0] step_pass_reg;  // passes routed so far
  reg [4:0] step_group_reg;  // destination register and group
  reg step_fresh_reg;  // no step of this micro-op has started
  wire [2:0] step_source = pass_first + step_pass_reg;
  wire step_first = (step_pass_reg == 3'd0);
  wire step_last = (step_source == pass_last);
  wire step_pass_end = (step_group_reg == {last_reg, 2'b11});
  wire step_index_end = step_pass_end | index_end(step_group_reg, index16, sew);

  wire room;
  wire [3:0] mask_filled;
  wire source_filled;
  wire old_filled;
  wire index_filled;
  wire pack_moving;
  wire route_ready = ~steps_done_reg[step_reg] & ~compress & (~masked | mask_filled[step_reg]) &
                     source_filled & (~step_first | old_filled) & (~index_vector | index_filled);
  wire copy_ready = compress & ~steps_done_reg[step_reg] & (state_reg == ST_WRITE) & settled &
                    ~pack_moving;
  wire step_go = step_alive & room & (route_ready | copy_ready);
  wire route_go = step_go & ~compress;
  wire steps_end = (route_go & step_pass_end & step_last) |
                   (step_go & compress & (pack_group_reg == 2'd3) & (pack_dest_reg == last_reg));

  // COMPRESS PACKING
  reg [7:0] pack_fill_reg;  // elements packed into the current destination register
  reg settled_reg;
  wire pack_empty;
  wire pack_full = (pack_fill_reg == register_elements);
  wire [10:0] next_pass_base = ({8'd0, pack_source_reg} + 11'd1) << element_shift;
  wire pack_sources_done = (pack_source_reg == front_last_reg) | (next_pass_base >= front_vl);
  wire pack_step = front_alive & (state_reg == ST_PACK) & settled;
  wire pack_move = pack_step & ~pack_empty & ~pack_full;
  wire pack_load = (state_reg == ST_SOURCE) & front_compress & settled & settled_reg &
                   pack_sent_reg;
  always @(posedge clk) settled_reg <= settled;

  // READ PROGRAM STEPS
  // The read program moves on in the cycle of each read, so that a destination register of a
  // pass costs one cycle for each of its reads.
  wire index_more = front_index_vector & read_index_left_reg &
                    (read_index_reg <= dest_index_last);
  wire index_final = (read_index_reg == dest_index_last) | (read_index_reg == 3'd7);
  wire pass_end_last = read_last_pass | front_iota;
  wire [2:0] dest_end_state = (read_dest_reg != front_last_reg) ?
                              (read_first_pass ? ST_OLD : ST_INDEX) :
                              (pass_end_last ? ST_DONE : ST_SOURCE);
  wire dest_end = ((state_reg == ST_INDEX) & (read_skip | (rd_fire & index_final))) |
                  ((state_reg == ST_OLD) & ~front_compress & rd_fire & ~index_more);
  wire source_pass_end = (state_reg == ST_SOURCE) & ~front_compress & rd_fire &
                         ~read_first_pass & ~front_index_vector;
  reg [2:0] state_next;
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_MASK: if (rd_fire) state_next = front_compress ? ST_OLD : front_iota ? ST_AUX : ST_SOURCE;
      ST_AUX: if (rd_fire) state_next = ST_OLD;
      ST_SOURCE: begin
        if (front_compress) begin
          if (pack_load) state_next = ST_PACK;
        end else if (rd_fire) begin
          state_next = read_first_pass ? ST_OLD : front_index_vector ? ST_INDEX :
                       read_last_pass ? ST_DONE : ST_SOURCE;
        end
      end
      ST_OLD: begin
        if (front_compress) begin
          if (rd_fire) state_next = pack_done_reg ? ST_WRITE :
                                    pack_started_reg ? ST_PACK : ST_SOURCE;
        end else if (rd_fire) begin
          state_next = index_more ? ST_INDEX : dest_end_state;
        end
      end
      ST_INDEX: if (dest_end) state_next = dest_end_state;
      ST_PACK: begin
        if (pack_step & pack_empty & ~pack_sources_done) state_next = ST_SOURCE;
        else if (pack_step & (pack_empty | pack_full)) state_next = ST_WRITE;
      end
      ST_WRITE: begin
        if (step_go & (pack_group_reg == 2'd3))
          state_next = (pack_dest_reg == front_last_reg) ? ST_DONE : ST_OLD;
      end
      default: ;
    endcase
  end

  // FIRST READ OF A NEW MICRO-OP
  // The incoming micro-op is decoded for the flags and the first read state its slot keeps.
  wire [3:0] new_flags;
  wire new_read_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0] new_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  bv_perm_shuffle_decode u_new_decode (
      .s_uop         (s_uop),
      .m_compress    (new_flags[3]),
      .m_iota        (new_flags[2]),
      .m_index16     (new_flags[1]),
      .m_index_vector(new_flags[0]),
      .m_read_mask   (new_read_mask),
      .m_last_reg    (new_unused[2:0]),
      .m_vlmax       (new_unused[13:3]),
      .m_pass_first  (new_unused[16:14]),
      .m_pass_last   (new_unused[19:17])
  );
  wire [2:0] new_state = new_read_mask ? ST_MASK : new_flags[2] ? ST_AUX : ST_SOURCE;

  // COMPLETION
  // Reads-done and done go out oldest first. A micro-op is done once all its steps have
  // started and none is left in the stages or the write buffer.
  wire [1:0] rdone_slot = rdone_reg;
  wire rdone_reads_sent = reads_sent_reg[rdone_slot];
  wire rdone_now = running[rdone_slot] & ~rdone_sent_reg[rdone_slot] & rdone_reads_sent &
                   (reads_out_reg[rdone_slot] == 4'd0);
  wire done_now = running[oldest_reg] & rdone_sent_reg[oldest_reg] &
                  steps_done_reg[oldest_reg] & (steps_out_reg[oldest_reg] == 3'd0);

  // The engine takes a micro-op once the front has sent every read of the last one.
  wire empty = ~|live_reg;
  wire [1:0] new_slot = tail_reg + {1'b0, ~empty};
  assign s_uop_ready = ~live_reg[new_slot];
  wire accept = s_uop_valid & s_uop_ready;
  wire accept_killed = s_kill & s_kill_mask[s_uop[`BV_UOP_ROB]];
  // the step pointer moves on to a younger micro-op once the older one has started every step
  wire step_over = ~empty & (steps_done_reg[step_reg] | steps_end);
  wire step_idle = empty | (step_over & ~live_reg[step_reg+2'd1]);
  wire step_follow = step_over & live_reg[step_reg+2'd1];
  wire step_move = (accept & step_idle) | step_follow;
  wire [1:0] step_next = (accept & step_idle) ? new_slot : step_reg + 2'd1;

  // The front goes straight from the last read of one micro-op to the first of the next.
  wire [1:0] front_after = front_reg + 2'd1;
  wire front_finish = front_alive & (state_reg != ST_DONE) & (state_next == ST_DONE);
  wire front_waiting = live_reg[front_after] & ~reads_sent_reg[front_after] & ~empty &
                       (front_reg != tail_reg);
  wire front_go_next = ((state_reg == ST_DONE) | front_finish) & front_waiting &
                       running[front_after];
  // a killed micro-op that has not started is passed over without reads
  wire front_skip = ((state_reg == ST_DONE) | front_finish) & front_waiting &
                    ~running[front_after];
  wire front_take = empty | (((state_reg == ST_DONE) | front_finish) & ~front_waiting &
                             (front_reg == tail_reg));
  wire front_go_new = accept & front_take;

  // ring moves
  wire take_source = rd_fire & (rd_target == TO_SOURCE) & ~front_compress;
  wire take_old = rd_fire & (rd_target == TO_OLD) & ~front_compress;
  wire take_index = rd_fire & (rd_target == TO_INDEX);
  wire free_source = route_go & step_pass_end;
  wire free_old = route_go & step_first & (step_group_reg[1:0] == 2'd3);
  wire free_index = route_go & index_vector & step_index_end;

  // KILLED SLOTS
  // When the steps reach a killed slot, its ring registers are freed at once and its steps
  // count as done. The slot leaves silently once it is the oldest and nothing of it is in
  // flight. Its late responses still land but mark nothing filled.
  wire purge = live_reg[step_reg] & killed_reg[step_reg] & ~steps_done_reg[step_reg] &
               ((front_reg != step_reg) | (state_reg == ST_DONE));
  wire drop_oldest = live_reg[oldest_reg] & killed_reg[oldest_reg] & steps_done_reg[oldest_reg] &
                     (steps_out_reg[oldest_reg] == 3'd0) & (reads_out_reg[oldest_reg] == 4'd0);
  wire skip_rdone = live_reg[rdone_reg] & killed_reg[rdone_reg];

  // BUFFER RINGS AND GROUP STAGES
  wire [4:0] step_q = compress ? {pack_dest_reg, pack_group_reg} : step_group_reg;
  wire drop_valid;
  wire [1:0] drop_owner;
  wire leave_valid;
  wire [1:0] leave_owner;
  bv_perm_shuffle_path u_path (
      .clk            (clk),
      .rst            (rst),
      .s_running      (running),
      .s_tag_valid    (rd_fire),
      .s_tag          ({~front_compress, front_reg, rd_target, rd_slot}),
      .s_rd_valid     (s_rd_valid),
      .s_rd_data      ({s_rd_upper, s_rd_data}),
      .s_front        (front_reg),
      .s_take_mask    (rd_fire & (rd_target == TO_MASK)),
      .s_take_source  (take_source),
      .s_take_old     (take_old),
      .s_take_index   (take_index),
      .s_free_mask    (steps_end | purge),
      .s_free_source  (free_source),
      .s_free_old     (free_old),
      .s_free_index   (free_index),
      .s_purge        (purge),
      .s_step_valid   (step_go),
      .s_step_owner   (step_reg),
      .s_step_fresh   (step_fresh_reg),
      .s_step_preg    (list_entry(pd_list, step_q[4:2])),
      .s_step_q       (step_q),
      .s_step_pass    (compress ? 3'd0 : step_source),
      .s_step_first   (compress | step_first),
      .s_step_last    (compress | step_last),
      .s_sew          (sew),
      .s_vl           (vl),
      .s_vstart       (vstart),
      .s_vlmax        (step_vlmax),
      .s_masked       (masked),
      .s_compress     (compress),
      .s_iota         (iota),
      .s_index16      (index16),
      .s_index_vector (index_vector),
      .s_scalar       (scalar),
      .s_front_sew    (front_sew),
      .s_front_vl     (front_vl),
      .s_pack_source  (pack_source_reg),
      .s_pack_fill    (pack_fill_reg[6:0]),
      .s_pack_load    (pack_load),
      .s_pack_move    (pack_move),
      .m_tag_ready    (tag_ready),
      .m_settled      (settled),
      .m_resp_owner   (resp_owner),
      .m_source_used  (source_used),
      .m_old_used     (old_used),
      .m_index_used   (index_used),
      .m_source_tail  (source_tail),
      .m_old_tail     (old_tail),
      .m_index_tail   (index_tail),
      .m_mask_filled  (mask_filled),
      .m_source_filled(source_filled),
      .m_old_filled   (old_filled),
      .m_index_filled (index_filled),
      .m_pack_empty   (pack_empty),
      .m_pack_moving  (pack_moving),
      .m_room         (room),
      .m_drop_valid   (drop_valid),
      .m_drop_owner   (drop_owner),
      .m_leave_valid  (leave_valid),
      .m_leave_owner  (leave_owner),
      .m_wr_valid     (m_wr_valid),
      .m_wr_ready     (m_wr_ready),
      .m_wr_preg      (m_wr_preg),
      .m_wr_group     (m_wr_group),
      .m_wr_data      (m_wr_data),
      .m_wr_strb      (m_wr_strb),
      .m_wr_final     (m_wr_final)
  );

  // CONTROL
  integer slot_index;
  always @(posedge clk) begin
    if (rst) begin
      live_reg <= 4'd0;
      killed_reg <= 4'd0;
      state_reg <= ST_DONE;
      front_reg <= 2'd0;
      step_reg <= 2'd0;
      rdone_reg <= 2'd0;
      oldest_reg <= 2'd0;
      tail_reg <= 2'd0;
    end else begin
      if (front_alive) state_reg <= state_next;
      if (live_reg[front_reg] & killed_reg[front_reg]) begin
        state_reg <= ST_DONE;
        reads_sent_reg[front_reg] <= 1'b1;
      end
      killed_reg <= killed_reg | kill_hit;

      for (slot_index = 0; slot_index < 4; slot_index = slot_index + 1) begin
        if (rdone_now & (rdone_slot == slot_index[1:0])) rdone_sent_reg[slot_index] <= 1'b1;
        if ((steps_end | purge) & (step_reg == slot_index[1:0]))
          steps_done_reg[slot_index] <= 1'b1;
      end
      if (rdone_now | skip_rdone) rdone_reg <= rdone_reg + 2'd1;
      if (done_now | drop_oldest) begin
        live_reg[oldest_reg] <= 1'b0;
        oldest_reg <= oldest_reg + 2'd1;
      end
      if (step_move) step_reg <= step_next;
      if (front_finish) reads_sent_reg[front_reg] <= 1'b1;

      if (accept) begin
        live_reg[new_slot] <= 1'b1;
        killed_reg[new_slot] <= accept_killed;
        rdone_sent_reg[new_slot] <= 1'b0;
        steps_done_reg[new_slot] <= 1'b0;
        reads_sent_reg[new_slot] <= 1'b0;
        tail_reg <= new_slot;
        if (empty) begin
          oldest_reg <= new_slot;
          rdone_reg  <= new_slot;
        end
      end
      if (front_go_new) begin
        front_reg <= new_slot;
        state_reg <= new_state;
      end
      if (front_go_next) begin
        front_reg <= front_after;
        state_reg <= slot_state_reg[front_after];
      end
      if (front_skip) begin
        front_reg <= front_after;
        state_reg <= ST_DONE;
        reads_sent_reg[front_after] <= 1'b1;
      end
    end
  end

  // The busy output comes from a flop of its own, because it steers the unit's port muxes.
  wire [3:0] live_next = (live_reg | (accept ? (4'd1 << new_slot) : 4'd0)) &
                         ~((done_now | drop_oldest) ? (4'd1 << oldest_reg) : 4'd0);
  reg busy_reg;
  always @(posedge clk) begin
    busy_reg <= ~rst & |live_next;
  end

  // IN-FLIGHT COUNTS
  always @(posedge clk) begin
    for (slot_index = 0; slot_index < 4; slot_index = slot_index + 1) begin
      if (rst) begin
        reads_out_reg[slot_index] <= 4'd0;
        steps_out_reg[slot_index] <= 3'd0;
      end else begin
        reads_out_reg[slot_index] <= reads_out_reg[slot_index] +
            {3'd0, rd_fire & (front_reg == slot_index[1:0])} -
            {3'd0, s_rd_valid & (resp_owner == slot_index[1:0])};
        steps_out_reg[slot_index] <= steps_out_reg[slot_index] +
            {2'd0, step_go & (step_reg == slot_index[1:0])} -
            {2'd0, drop_valid & (drop_owner == slot_index[1:0])} -
            {2'd0, leave_valid & (leave_owner == slot_index[1:0])};
      end
    end
  end

  // PROGRAM COUNTERS
  always @(posedge clk) begin
    if (front_take | front_go_next) begin
      read_pass_reg <= 3'd0;
      read_dest_reg <= 3'd0;
      read_index_reg <= 3'd0;
      read_index_left_reg <= 1'b1;
      pack_dest_reg <= 3'd0;
      pack_source_reg <= 3'd0;
      pack_group_reg <= 2'd0;
      pack_started_reg <= 1'b0;
      pack_done_reg <= 1'b0;
      pack_sent_reg <= 1'b0;
      pack_fill_reg <= 8'd0;
    end else if (front_alive) begin
      if (take_index) read_index_reg <= read_index_reg + 3'd1;
      if (take_index & (read_index_reg == 3'd7)) read_index_left_reg <= 1'b0;
      if (dest_end & (read_dest_reg != front_last_reg)) read_dest_reg <= read_dest_reg + 3'd1;
      if ((dest_end & (read_dest_reg == front_last_reg)) | source_pass_end) begin
        read_dest_reg <= 3'd0;
        read_index_reg <= 3'd0;
        read_index_left_reg <= 1'b1;
        read_pass_reg <= read_pass_reg + 3'd1;
      end

      // compress
      if (rd_fire & front_compress & (state_reg == ST_SOURCE)) pack_sent_reg <= 1'b1;
      if (pack_load) begin
        pack_started_reg <= 1'b1;
        pack_sent_reg <= 1'b0;
      end
      if (pack_move) pack_fill_reg <= pack_fill_reg + 8'd1;
      if (pack_step & pack_empty & ~pack_sources_done) pack_source_reg <= pack_source_reg + 3'd1;
      if (pack_step & pack_empty & pack_sources_done) pack_done_reg <= 1'b1;
      if (step_go & compress) pack_group_reg <= pack_group_reg + 2'd1;
      if (step_go & compress & (pack_group_reg == 2'd3)) begin
        pack_dest_reg <= pack_dest_reg + 3'd1;
        pack_fill_reg <= pack_full ? 8'd0 : pack_fill_reg;
      end
    end

    // group steps
    if (step_move) begin
      step_pass_reg <= 3'd0;
      step_group_reg <= 5'd0;
      step_fresh_reg <= 1'b1;
    end else if (route_go) begin
      step_group_reg <= step_pass_end ? 5'd0 : step_group_reg + 5'd1;
      if (step_pass_end) step_pass_reg <= step_pass_reg + 3'd1;
    end
    if (step_go & ~step_move) step_fresh_reg <= 1'b0;
  end

  // MICRO-OP COPIES
  // The micro-op port arrives late in the cycle, so a free slot, an idle front and an idle step
  // view load it whether or not it is taken. None of them is read before its micro-op is live.
  always @(posedge clk) begin
    if (s_uop_ready) begin
      uop_reg[new_slot] <= s_uop;
      slot_flags_reg[new_slot] <= new_flags;
      slot_state_reg[new_slot] <= new_state;
    end
    if (front_take) front_uop <= s_uop;
    else if (front_go_next) front_uop <= uop_reg[front_after];
    if (step_idle) begin
      step_uop <= s_uop;
      step_flags_reg <= new_flags;
    end else if (step_follow) begin
      step_uop <= uop_reg[step_reg+2'd1];
      step_flags_reg <= slot_flags_reg[step_reg+2'd1];
    end
  end

  assign m_rdone_valid = rdone_now;
  assign m_rdone_rob = uop_reg[rdone_slot][`BV_UOP_ROB];
  assign m_done_valid = done_now;
  assign m_done_rob = uop_reg[oldest_reg][`BV_UOP_ROB];
  assign m_busy = busy_reg;

endmodule
