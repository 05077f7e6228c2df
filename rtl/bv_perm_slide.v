// Slide engine of the permute unit, one destination group a cycle.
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
    output wire m_rd_whole,
    input wire s_rd_valid,
    input wire [255:0] s_rd_data,
    input wire [767:0] s_rd_upper,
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

  // The source queue holds the read latency plus three groups for one group a cycle.
  localparam SOURCE_DEPTH = 10;
  localparam OLD_SLOTS = 3;
  localparam MASK_SLOTS = 3;
  localparam WRITE_DEPTH = 4;

  // read kinds
  localparam [1:0] KIND_SOURCE = 2'd0;
  localparam [1:0] KIND_OLD = 2'd1;
  localparam [1:0] KIND_MASK = 2'd2;

  function [3:0] source_step;
    input [3:0] position;
    input [1:0] count;
    reg [4:0] sum;
    begin
      sum = {1'b0, position} + {3'd0, count};
      source_step = (sum >= SOURCE_DEPTH) ? sum[3:0] - SOURCE_DEPTH[3:0] : sum[3:0];
    end
  endfunction

  function [1:0] slot_step;
    input [1:0] slot;
    input [1:0] slots;
    begin
      slot_step = (slot == slots - 2'd1) ? 2'd0 : slot + 2'd1;
    end
  endfunction

  // {high, low}: whether a destination group takes source groups base + group + 1 and base + group
  function [1:0] source_use;
    input [4:0] group;
    input [5:0] base;
    input shift_nonzero;
    input none;
    input [4:0] first;
    input [4:0] last;
    reg [6:0] low_index;
    reg [6:0] high_index;
    begin
      low_index = {2'd0, group} + {base[5], base};
      high_index = low_index + 7'd1;
      source_use[0] = ~none & ($signed(low_index) >= $signed({2'd0, first})) &
                      ($signed(low_index) <= $signed({2'd0, last}));
      source_use[1] = ~none & shift_nonzero & ($signed(high_index) >= $signed({2'd0, first})) &
                      ($signed(high_index) <= $signed({2'd0, last}));
    end
  endfunction

  function [5:0] list_entry;
    input [`BV_PLIST_W-1:0] list;
    input [2:0] index;
    begin
      list_entry = list[6*index+:6];
    end
  endfunction

  integer i;

  // DECODE STAGE
  // An accepted micro-op waits here one cycle while its read plan is worked out.
  reg dec_valid;
  reg dec_killed;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BV_UOP_W-1:0] dec_uop;  // memory and unused rename fields
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] d_sew = dec_uop[`BV_UOP_SEW];
  wire [2:0] d_lmul = dec_uop[`BV_UOP_LMUL];
  wire d_masked = ~dec_uop[`BV_VM];
  wire [4:0] d_rob = dec_uop[`BV_UOP_ROB];
  wire d_kill_hit = s_kill & s_kill_mask[d_rob];
  wire [4:0] d_last_group;
  wire [5:0] d_base;
  wire [4:0] d_shift;
  wire d_body;
  wire [9:0] d_low_bytes;
  wire [10:0] d_high_bytes;
  wire [4:0] d_first_body;
  wire [4:0] d_last_body;
  wire d_source_none;
  wire [4:0] d_source_first;
  wire [4:0] d_source_last;
  wire d_start_low;
  wire d_start_high;
  wire [31:0] d_need_old;
  wire [7:0] d_old_registers;
  wire d_has_mask;
  wire d_mask_whole;
  wire [1:0] d_mask_group;
  wire [9:0] d_insert_byte;
  wire [63:0] d_insert_value;
  bv_perm_slide_plan u_plan (
      .s_uop          (dec_uop),
      .m_last_group   (d_last_group),
      .m_base         (d_base),
      .m_shift        (d_shift),
      .m_body         (d_body),
      .m_low_bytes    (d_low_bytes),
      .m_high_bytes   (d_high_bytes),
      .m_first_body   (d_first_body),
      .m_last_body    (d_last_body),
      .m_source_none  (d_source_none),
      .m_source_first (d_source_first),
      .m_source_last  (d_source_last),
      .m_start_low    (d_start_low),
      .m_start_high   (d_start_high),
      .m_need_old     (d_need_old),
      .m_old_registers(d_old_registers),
      .m_has_mask     (d_has_mask),
      .m_mask_whole   (d_mask_whole),
      .m_mask_group   (d_mask_group),
      .m_insert_byte  (d_insert_byte),
      .m_insert_value (d_insert_value)
  );
  wire d_one = (dec_uop[`BV_FUNCT3] == `BV_OPMVX) | (dec_uop[`BV_FUNCT3] == `BV_OPFVF);

  // CONTEXTS
  // Each micro-op past the decode stage holds one of four contexts until its last write leaves.
  reg [3:0] ctx_valid;
  reg [3:0] ctx_killed;
  reg [4:0] ctx_rob[0:3];
  reg [2:0] ctx_sew[0:3];
  reg [3:0] ctx_masked;
  reg [3:0] ctx_narrow;  // LMUL 1/8, whose VLMAX ends inside group 0
  reg [3:0] ctx_body;
  reg [3:0] ctx_has_mask;
  reg [3:0] ctx_insert;
  reg [3:0] ctx_source_none;
  reg [3:0] ctx_start_low;
  reg [3:0] ctx_start_high;
  reg [4:0] ctx_last_group[0:3];
  reg [9:0] ctx_low_bytes[0:3];
  reg [10:0] ctx_high_bytes[0:3];
  reg [4:0] ctx_first_body[0:3];
  reg [4:0] ctx_last_body[0:3];
  reg [5:0] ctx_base[0:3];
  reg [4:0] ctx_shift[0:3];
  reg [4:0] ctx_source_first[0:3];
  reg [4:0] ctx_source_last[0:3];
  reg [31:0] ctx_need_old[0:3];
  reg [9:0] ctx_insert_byte[0:3];
  reg [63:0] ctx_insert_value[0:3];
  reg [`BV_PLIST_W-1:0] ctx_pd[0:3];
  reg [1:0] ctx_tail;  // next context to fill
  reg [1:0] ctx_retire;  // oldest live context
  reg [2:0] ctx_count;


  // READER
  wire ctx_full = (ctx_count == 3'd4);
  wire read_busy;
  wire read_killed;
  wire read_finish;
  wire load = dec_valid & ~dec_killed & ~ctx_full & (~read_busy | read_finish | read_killed);
  wire accept = s_uop_valid & s_uop_ready;
  wire accept_killed = s_kill & s_kill_mask[s_uop[`BV_UOP_ROB]];

  // credits
  reg [3:0] source_used;  // responses in flight and entries held
  reg [1:0] old_used;
  reg [1:0] mask_used;
  wire tag_ready;
  wire [1:0] read_kind;
  wire read_last;
  wire [1:0] read_ctx;
  bv_perm_slide_read u_read (
      .clk            (clk),
      .rst            (rst),
      .s_load         (load),
      .s_ctx          (ctx_tail),
      .s_uop          (dec_uop),
      .s_has_mask     (d_has_mask),
      .s_mask_whole   (d_mask_whole),
      .s_mask_group   (d_mask_group),
      .s_old_registers(d_old_registers),
      .s_need_old     (d_need_old),
      .s_source_none  (d_source_none),
      .s_source_first (d_source_first),
      .s_source_last  (d_source_last),
      .s_base         (d_base),
      .s_shift_nonzero(|d_shift),
      .s_first_body   (d_first_body),
      .s_killed       (ctx_killed),
      .s_mask_room    (mask_used != MASK_SLOTS[1:0]),
      .s_old_room     (old_used != OLD_SLOTS[1:0]),
      .s_source_room  (source_used != SOURCE_DEPTH[3:0]),
      .s_tag_ready    (tag_ready),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_preg      (m_rd_preg),
      .m_rd_group     (m_rd_group),
      .m_rd_zero      (m_rd_zero),
      .m_rd_whole     (m_rd_whole),
      .m_kind         (read_kind),
      .m_last         (read_last),
      .m_finish       (read_finish),
      .m_busy         (read_busy),
      .m_killed       (read_killed),
      .m_ctx          (read_ctx)
  );
  wire rd_fire = m_rd_valid & m_rd_ready;

  // RESPONSE TAGS
  reg [1:0] old_alloc;
  reg [1:0] old_free;
  reg [1:0] mask_alloc;
  reg [1:0] mask_free;
  wire [9:0] tag_in = {read_ctx, read_kind, m_rd_whole, m_rd_group,
                       (read_kind == KIND_MASK) ? mask_alloc : old_alloc, read_last};
  wire tag_valid;
  wire [9:0] tag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  bv_fifo #(
      .WIDTH  (10),
      .DEPTH  (16),
      .DEPTH_W(4)
  ) u_tags (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rd_fire),
      .s_ready(tag_ready),
      .s_data (tag_in),
      .m_valid(tag_valid),
      .m_ready(s_rd_valid),
      .m_data (tag),
      .m_count(tag_count)
  );
  wire [1:0] tag_ctx = tag[9:8];
  wire [1:0] tag_kind = tag[7:6];
  wire tag_whole = tag[5];
  wire [1:0] tag_group = tag[4:3];
  wire [1:0] tag_slot = tag[2:1];
  wire tag_last = tag[0];
  wire arrive_live = s_rd_valid & ~ctx_killed[tag_ctx];
  wire arrive_source = arrive_live & (tag_kind == KIND_SOURCE);
  wire arrive_old = arrive_live & (tag_kind == KIND_OLD);
  wire arrive_mask = arrive_live & (tag_kind == KIND_MASK);
  wire drop_source = s_rd_valid & ctx_killed[tag_ctx] & (tag_kind == KIND_SOURCE);

  // SOURCE QUEUE
  reg [255:0] source_data[0:SOURCE_DEPTH-1];
  reg [1:0] source_ctx[0:SOURCE_DEPTH-1];
  reg [3:0] source_head;
  reg [3:0] source_tail;
  reg [3:0] source_count;
  wire [3:0] source_next_head = source_step(source_head, 2'd1);
  wire [255:0] source_first = source_data[source_head];
  wire [255:0] source_second = source_data[source_next_head];
  always @(posedge clk) begin
    if (arrive_source) begin
      source_data[source_tail] <= s_rd_data;
      source_ctx[source_tail]  <= tag_ctx;
    end
  end

  // OLD AND MASK REGISTERS
  // Each holds one register, filled by a whole read or by a single group. The data sit in the
  // merge stage.
  reg [3:0] old_have[0:OLD_SLOTS-1];
  reg [1:0] old_ctx[0:OLD_SLOTS-1];
  reg [MASK_SLOTS-1:0] mask_have;
  reg [1:0] mask_ctx[0:MASK_SLOTS-1];

  // COMBINE
  // Destination group j of the oldest uncombined context takes source groups j + base and
  // j + base + 1 (when the shift is not zero), which sit at the head of the source queue.
  reg [1:0] comb_ctx;
  reg [2:0] comb_count;  // loaded contexts not yet combined
  reg [4:0] comb_group;
  wire comb_active = (comb_count != 3'd0);
  wire comb_killed = ctx_killed[comb_ctx];
  wire [2:0] c_sew = ctx_sew[comb_ctx];
  wire [5:0] c_base = ctx_base[comb_ctx];
  wire [4:0] c_shift = ctx_shift[comb_ctx];
  wire [4:0] c_source_first = ctx_source_first[comb_ctx];
  wire [4:0] c_source_last = ctx_source_last[comb_ctx];
  wire c_source_none = ctx_source_none[comb_ctx];
  wire [31:0] c_need_old = ctx_need_old[comb_ctx];
  wire [9:0] c_low_bytes = ctx_low_bytes[comb_ctx];
  wire [10:0] c_high_bytes = ctx_high_bytes[comb_ctx];
  wire [9:0] c_insert_byte = ctx_insert_byte[comb_ctx];
  wire [4:0] c_last_group = ctx_last_group[comb_ctx];

  // STEP CONTROLS
  // The source picks and the shift of the current group are registered one step ahead, so the
  // context select and the index arithmetic stay off the shifter. The shifter takes its own
  // copies, one for each quarter of the result.
  reg low_use;
  reg high_use;
  reg [3:0] step_low;
  reg [3:0] step_high;
  reg [4:0] step_shift[0:3];
  reg [3:0] step_narrow;

  // next context and the one a new step starts from
  wire [1:0] start_ctx = comb_ctx + {1'b0, comb_active};
  wire start_decode = load & (comb_count == {2'd0, comb_active});
  wire [4:0] start_shift = start_decode ? d_shift : ctx_shift[start_ctx];
  wire start_narrow = start_decode ? (d_lmul == `BV_LMUL_F8) : ctx_narrow[start_ctx];
  wire [1:0] start_use = start_decode ? {d_start_high, d_start_low} :
                         {ctx_start_high[start_ctx], ctx_start_low[start_ctx]};
  wire [1:0] follow_use = source_use(comb_group + 5'd1, c_base, |c_shift, c_source_none,
                                     c_source_first, c_source_last);
  wire [3:0] source_needed = {3'd0, low_use} + {3'd0, high_use};
  wire group_last = (comb_group == c_last_group);
  wire group_body = ctx_body[comb_ctx] & (comb_group >= ctx_first_body[comb_ctx]) &
                    (comb_group <= ctx_last_body[comb_ctx]);
  wire need_old = c_need_old[comb_group];
  wire register_old = |c_need_old[{comb_group[4:2], 2'b00}+:4];
  wire need_mask = ctx_masked[comb_ctx] & group_body;

  reg c_valid;
  wire [2:0] write_count;
  wire room = ({1'b0, write_count} + {3'd0, c_valid}) < WRITE_DEPTH[3:0];
  wire source_ok = (source_count >= source_needed);
  wire old_ok = ~need_old | old_have[old_free][comb_group[1:0]];
  wire mask_ok = ~need_mask | mask_have[mask_free];
  wire comb_fire = comb_active & ~comb_killed & source_ok & old_ok & mask_ok & room;

  // A killed context gives back its queue entries and registers before the next one starts.
  wire drain_source = comb_active & comb_killed & (source_count != 4'd0) &
                      (source_ctx[source_head] == comb_ctx);
  wire drain_old = comb_active & comb_killed & (old_used != 2'd0) & (old_ctx[old_free] == comb_ctx);
  wire drain_mask = comb_active & comb_killed & (mask_used != 2'd0) &
                    (mask_ctx[mask_free] == comb_ctx);
  wire drain_end = comb_active & comb_killed & ~drain_source & ~drain_old & ~drain_mask &
                   ~(read_busy & (read_ctx == comb_ctx)) & ~(tag_valid & (tag_ctx == comb_ctx)) &
                   room;
  wire comb_next = (comb_fire & group_last) | drain_end;

  wire [3:0] source_pop = comb_fire ? ({3'd0, low_use} + {3'd0, group_last & high_use}) :
                          {3'd0, drain_source};
  wire old_release = (comb_fire & (comb_group[1:0] == 2'd3) & register_old) | drain_old;
  wire mask_release = (comb_fire & group_last & ctx_has_mask[comb_ctx]) | drain_mask;

  // COMBINE REGISTER
  reg c_write;
  reg c_last;
  reg [1:0] c_ctx;
  reg [4:0] c_rob;
  reg [5:0] c_preg;
  reg [1:0] c_group;
  always @(posedge clk) begin
    if (comb_fire | drain_end) begin
      c_write <= comb_fire;
      c_last <= comb_next;
      c_ctx <= comb_ctx;
      c_rob <= ctx_rob[comb_ctx];
      c_preg <= list_entry(ctx_pd[comb_ctx], comb_group[4:2]);
      c_group <= comb_group[1:0];
    end
  end

  // SHIFT, BYTE ENABLES AND MERGE
  wire [255:0] merged;
  bv_perm_slide_merge u_merge (
      .clk           (clk),
      .s_old_valid   (arrive_old),
      .s_mask_valid  (arrive_mask),
      .s_whole       (tag_whole),
      .s_slot        (tag_slot),
      .s_group       (tag_group),
      .s_data        (s_rd_data),
      .s_upper       (s_rd_upper),
      .s_load        (comb_fire | drain_end),
      .s_old_slot    (old_free),
      .s_mask_slot   (mask_free),
      .s_first       (source_first),
      .s_second      (source_second),
      .s_step_low    (step_low),
      .s_step_high   (step_high),
      .s_step_shift  ({step_shift[3], step_shift[2], step_shift[1], step_shift[0]}),
      .s_step_narrow (step_narrow),
      .s_sew         (c_sew),
      .s_dest_group  (comb_group),
      .s_body        (ctx_body[comb_ctx]),
      .s_masked      (ctx_masked[comb_ctx]),
      .s_insert      (ctx_insert[comb_ctx]),
      .s_low_bytes   (c_low_bytes),
      .s_high_bytes  (c_high_bytes),
      .s_insert_byte (c_insert_byte),
      .s_insert_value(ctx_insert_value[comb_ctx]),
      .m_merged      (merged)
  );

  // WRITE PORT
  wire write_valid;
  wire [272:0] write_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  wire write_ready;  // the combine stage counts entries instead
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] w_ctx = write_entry[272:271];
  wire w_write = write_entry[270];
  wire w_last = write_entry[269];
  wire [4:0] w_rob = write_entry[268:264];
  wire w_killed = ctx_killed[w_ctx];
  assign m_wr_valid = write_valid & w_write & ~w_killed;
  assign m_wr_preg = write_entry[263:258];
  assign m_wr_group = write_entry[257:256];
  assign m_wr_data = write_entry[255:0];
  wire write_pop = write_valid & (m_wr_ready | ~w_write | w_killed);
  bv_fifo #(
      .WIDTH  (273),
      .DEPTH  (WRITE_DEPTH),
      .DEPTH_W(2)
  ) u_writes (
      .clk    (clk),
      .rst    (rst),
      .s_valid(c_valid),
      .s_ready(write_ready),
      .s_data ({c_ctx, c_write, c_last, c_rob, c_preg, c_group, merged}),
      .m_valid(write_valid),
      .m_ready(write_pop),
      .m_data (write_entry),
      .m_count(write_count)
  );
  wire retire = write_pop & w_last;

  // EVENTS
  reg rdone_reg;
  reg [4:0] rdone_rob_reg;
  reg done_reg;
  reg [4:0] done_rob_reg;
  assign m_rdone_valid = rdone_reg;
  assign m_rdone_rob = rdone_rob_reg;
  assign m_done_valid = done_reg;
  assign m_done_rob = done_rob_reg;

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      dec_valid <= 1'b0;
      dec_killed <= 1'b0;
      ctx_valid <= 4'd0;
      ctx_killed <= 4'd0;
      ctx_tail <= 2'd0;
      ctx_retire <= 2'd0;
      ctx_count <= 3'd0;
      comb_ctx <= 2'd0;
      comb_count <= 3'd0;
      comb_group <= 5'd0;
      low_use <= 1'b0;
      high_use <= 1'b0;
      step_low <= 4'd0;
      step_high <= 4'd0;
      step_narrow <= 4'd0;
      for (i = 0; i < 4; i = i + 1) step_shift[i] <= 5'd0;
      source_head <= 4'd0;
      source_tail <= 4'd0;
      source_count <= 4'd0;
      source_used <= 4'd0;
      old_alloc <= 2'd0;
      old_free <= 2'd0;
      old_used <= 2'd0;
      mask_alloc <= 2'd0;
      mask_free <= 2'd0;
      mask_used <= 2'd0;
      mask_have <= {MASK_SLOTS{1'b0}};
      for (i = 0; i < OLD_SLOTS; i = i + 1) old_have[i] <= 4'd0;
      c_valid <= 1'b0;
      rdone_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      // decode stage
      if (accept) dec_valid <= 1'b1;
      else if (load | (dec_valid & dec_killed)) dec_valid <= 1'b0;
      if (accept) dec_killed <= accept_killed;
      else if (dec_valid & d_kill_hit) dec_killed <= 1'b1;

      // contexts
      for (i = 0; i < 4; i = i + 1) begin
        if (ctx_valid[i] & s_kill & s_kill_mask[ctx_rob[i]]) ctx_killed[i] <= 1'b1;
      end
      if (load) begin
        ctx_valid[ctx_tail] <= 1'b1;
        ctx_killed[ctx_tail] <= d_kill_hit;
        ctx_tail <= ctx_tail + 2'd1;
      end
      if (retire) begin
        ctx_valid[ctx_retire] <= 1'b0;
        ctx_retire <= ctx_retire + 2'd1;
      end
      ctx_count <= ctx_count + {2'd0, load} - {2'd0, retire};

      // source queue and credits
      if (arrive_source) source_tail <= source_step(source_tail, 2'd1);
      source_head  <= source_step(source_head, source_pop[1:0]);
      source_count <= source_count + {3'd0, arrive_source} - source_pop;
      source_used  <= source_used + {3'd0, rd_fire & (read_kind == KIND_SOURCE)} - source_pop -
                      {3'd0, drop_source};

      // old registers
      if (rd_fire & (read_kind == KIND_OLD)) begin
        old_alloc <= slot_step(old_alloc, OLD_SLOTS[1:0]);
        old_ctx[old_alloc] <= read_ctx;
      end
      if (old_release) old_free <= slot_step(old_free, OLD_SLOTS[1:0]);
      old_used <= old_used + {1'b0, rd_fire & (read_kind == KIND_OLD)} - {1'b0, old_release};
      for (i = 0; i < OLD_SLOTS; i = i + 1) begin
        if (old_release & (old_free == i[1:0])) old_have[i] <= 4'd0;
        if (arrive_old & (tag_slot == i[1:0])) begin
          old_have[i] <= tag_whole ? 4'hf : (old_have[i] | (4'd1 << tag_group));
        end
      end

      // mask registers
      if (rd_fire & (read_kind == KIND_MASK)) begin
        mask_alloc <= slot_step(mask_alloc, MASK_SLOTS[1:0]);
        mask_ctx[mask_alloc] <= read_ctx;
      end
      if (mask_release) begin
        mask_free <= slot_step(mask_free, MASK_SLOTS[1:0]);
        mask_have[mask_free] <= 1'b0;
      end
      if (arrive_mask) mask_have[tag_slot] <= 1'b1;
      mask_used <= mask_used + {1'b0, rd_fire & (read_kind == KIND_MASK)} - {1'b0, mask_release};

      // combine
      if (comb_next) begin
        comb_ctx <= comb_ctx + 2'd1;
        comb_group <= 5'd0;
      end else if (comb_fire) begin
        comb_group <= comb_group + 5'd1;
      end
      comb_count <= comb_count + {2'd0, load} - {2'd0, comb_next};
      if (comb_next | (~comb_active & load)) begin
        {high_use, low_use} <= start_use;
        step_low <= {4{start_use[0]}};
        step_high <= {4{start_use[1]}};
        for (i = 0; i < 4; i = i + 1) step_shift[i] <= start_shift;
        step_narrow <= {4{start_narrow}};
      end else if (comb_fire) begin
        {high_use, low_use} <= follow_use;
        step_low <= {4{follow_use[0]}};
        step_high <= {4{follow_use[1]}};
      end
      c_valid <= comb_fire | drain_end;

      // events
      rdone_reg <= s_rd_valid & tag_last & ~ctx_killed[tag_ctx] &
                   ~(s_kill & s_kill_mask[ctx_rob[tag_ctx]]);
      done_reg <= write_pop & w_last & w_write & ~w_killed & ~(s_kill & s_kill_mask[w_rob]);
    end
  end

  // READER AND CONTEXT FIELDS
  always @(posedge clk) begin
    if (accept) dec_uop <= s_uop;
    if (s_rd_valid) rdone_rob_reg <= ctx_rob[tag_ctx];
    if (write_pop) done_rob_reg <= w_rob;
    if (load) begin
      ctx_rob[ctx_tail] <= d_rob;
      ctx_sew[ctx_tail] <= d_sew;
      ctx_masked[ctx_tail] <= d_masked;
      ctx_narrow[ctx_tail] <= (d_lmul == `BV_LMUL_F8);
      ctx_body[ctx_tail] <= d_body;
      ctx_has_mask[ctx_tail] <= d_has_mask;
      ctx_insert[ctx_tail] <= d_one;
      ctx_source_none[ctx_tail] <= d_source_none;
      ctx_start_low[ctx_tail] <= d_start_low;
      ctx_start_high[ctx_tail] <= d_start_high;
      ctx_last_group[ctx_tail] <= d_last_group;
      ctx_low_bytes[ctx_tail] <= d_low_bytes;
      ctx_high_bytes[ctx_tail] <= d_high_bytes;
      ctx_first_body[ctx_tail] <= d_first_body;
      ctx_last_body[ctx_tail] <= d_last_body;
      ctx_base[ctx_tail] <= d_base;
      ctx_shift[ctx_tail] <= d_shift;
      ctx_source_first[ctx_tail] <= d_source_first;
      ctx_source_last[ctx_tail] <= d_source_last;
      ctx_need_old[ctx_tail] <= d_need_old;
      ctx_insert_byte[ctx_tail] <= d_insert_byte;
      ctx_insert_value[ctx_tail] <= d_insert_value;
      ctx_pd[ctx_tail] <= dec_uop[`BV_UOP_PD];
    end
  end

  assign s_uop_ready = ~dec_valid;
  assign m_busy = dec_valid | (ctx_count != 3'd0) | tag_valid | rdone_reg | done_reg;

endmodule
