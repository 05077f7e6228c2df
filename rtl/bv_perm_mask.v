// Mask-logic engine of the permute unit: vmand.mm to vmxnor.mm, streamed one group a cycle.
`include "bv_defs.vh"

module bv_perm_mask (
    input wire clk,
    input wire rst,
    input wire s_uop_valid,
    output wire s_uop_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BV_UOP_W-1:0] s_uop,  // rename, memory and scalar fields unused here
    /* verilator lint_on UNUSEDSIGNAL */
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

  // Four slots cover a read latency of six with three reads a micro-op at one group a cycle.
  localparam integer SLOTS = 4;

  // read kinds, in issue order
  localparam [1:0] KIND_SRC2 = 2'd0;
  localparam [1:0] KIND_SRC1 = 2'd1;
  localparam [1:0] KIND_OLD = 2'd2;

  // PLAN OF A NEW MICRO-OP
  // A group needs vs2 and vs1 when it holds a body bit, and the old group when it holds a tail
  // or prestart bit. Two groups or more of one source are read whole.
  wire [10:0] in_vl = s_uop[`BV_UOP_VL];
  wire [10:0] in_vstart = s_uop[`BV_UOP_VSTART];
  wire in_any_body = (in_vstart < in_vl);
  reg [3:0] in_body;
  reg [3:0] in_full;
  integer g;
  always @(*) begin
    for (g = 0; g < 4; g = g + 1) begin
      in_body[g] = in_any_body & (in_vstart[10:8] <= g[2:0]) &
                   ((in_vl[10:8] > g[2:0]) | ((in_vl[10:8] == g[2:0]) & |in_vl[7:0]));
      in_full[g] = ((in_vstart[10:8] < g[2:0]) | ((in_vstart[10:8] == g[2:0]) & ~|in_vstart[7:0])) &
                   (in_vl[10:8] > g[2:0]);
    end
  end
  wire [3:0] in_old = ~in_full;

  function [2:0] ones;
    input [3:0] bits;
    begin
      ones = {2'd0, bits[0]} + {2'd0, bits[1]} + {2'd0, bits[2]} + {2'd0, bits[3]};
    end
  endfunction

  // group of the one set bit, from the three lower bits
  function [1:0] lowest;
    input [2:0] bits;
    begin
      lowest = bits[0] ? 2'd0 : bits[1] ? 2'd1 : bits[2] ? 2'd2 : 2'd3;
    end
  endfunction

  wire [2:0] in_body_count = ones(in_body);
  wire [2:0] in_old_count = ones(in_old);

  // SLOTS
  // Slots are taken in order. Reads leave from the slot at the read pointer and writes from the
  // slot at the write pointer, and the pointers carry one wrap bit.
  reg [2:0] alloc_ptr_reg;
  reg [2:0] read_ptr_reg;
  reg [2:0] write_ptr_reg;
  reg [2:0] pending_reg[0:SLOTS-1];  // reads still to issue, one bit a kind
  reg [1:0] outstanding_reg[0:SLOTS-1];  // reads issued and not yet answered
  reg killed_reg[0:SLOTS-1];
  reg [4:0] rob_reg[0:SLOTS-1];
  reg [5:0] pd_reg[0:SLOTS-1];
  reg [5:0] p2_reg[0:SLOTS-1];
  reg [5:0] p1_reg[0:SLOTS-1];
  reg [5:0] pold_reg[0:SLOTS-1];
  reg [2:0] zero_reg[0:SLOTS-1];  // old, vs1, vs2
  reg [10:0] vl_reg[0:SLOTS-1];
  reg [10:0] vstart_reg[0:SLOTS-1];
  reg [2:0] function_reg[0:SLOTS-1];
  reg body_whole_reg[0:SLOTS-1];
  reg [1:0] body_group_reg[0:SLOTS-1];
  reg old_whole_reg[0:SLOTS-1];
  reg [1:0] old_group_reg[0:SLOTS-1];
  reg [1023:0] data_reg[0:SLOTS-1];

  wire [2:0] used = alloc_ptr_reg - write_ptr_reg;
  wire [1:0] alloc_slot = alloc_ptr_reg[1:0];
  wire [1:0] read_slot = read_ptr_reg[1:0];
  wire [1:0] write_slot = write_ptr_reg[1:0];

  // The registered kill only sets killed bits, also of a slot taken in the same cycle.
  reg [SLOTS-1:0] held;
  reg [SLOTS-1:0] kill_hit;
  integer s;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      held[s] = ({1'b0, s[1:0] - write_slot} < used);
      kill_hit[s] = held[s] & s_kill & s_kill_mask[rob_reg[s]];
    end
  end

  assign s_uop_ready = (used != 3'd4);
  wire accept = s_uop_valid & s_uop_ready;
  wire accept_killed = s_kill & s_kill_mask[s_uop[`BV_UOP_ROB]];

  // READ ISSUE
  wire reading = (read_ptr_reg != alloc_ptr_reg);
  wire [2:0] read_pending = pending_reg[read_slot];
  wire [1:0] kind = read_pending[0] ? KIND_SRC2 : read_pending[1] ? KIND_SRC1 : KIND_OLD;
  wire tag_ready;
  assign m_rd_valid = reading & (|read_pending) & ~killed_reg[read_slot] & tag_ready;
  wire rd_fire = m_rd_valid & m_rd_ready;
  wire read_whole = (kind == KIND_OLD) ? old_whole_reg[read_slot] : body_whole_reg[read_slot];
  wire [1:0] read_group = (kind == KIND_OLD) ? old_group_reg[read_slot] :
                          body_group_reg[read_slot];
  assign m_rd_preg = (kind == KIND_SRC2) ? p2_reg[read_slot] :
                     (kind == KIND_SRC1) ? p1_reg[read_slot] : pold_reg[read_slot];
  assign m_rd_zero = zero_reg[read_slot][kind];
  assign m_rd_whole = read_whole;
  assign m_rd_group = read_whole ? 2'd0 : read_group;

  wire [2:0] fired_kind = (kind == KIND_SRC2) ? 3'b001 : (kind == KIND_SRC1) ? 3'b010 : 3'b100;
  wire read_slot_finished = ~|(read_pending & ~(rd_fire ? fired_kind : 3'b000));

  // RESPONSE TAGS
  /* verilator lint_off UNUSEDSIGNAL */
  wire tag_valid;
  wire [3:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] tag_slot;
  wire [1:0] tag_kind;
  wire tag_whole;
  wire [1:0] tag_group;
  bv_fifo #(
      .WIDTH  (7),
      .DEPTH  (8),
      .DEPTH_W(3)
  ) u_tags (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rd_fire),
      .s_ready(tag_ready),
      .s_data ({read_slot, kind, read_whole, read_group}),
      .m_valid(tag_valid),
      .m_ready(s_rd_valid),
      .m_data ({tag_slot, tag_kind, tag_whole, tag_group}),
      .m_count(tag_count)
  );

  // RESPONSE MERGE
  // Every group of a response is combined with the slot's group in one shared datapath, and
  // the slot named by the tag loads the result.
  wire [10:0] tag_vl = vl_reg[tag_slot];
  wire [10:0] tag_vstart = vstart_reg[tag_slot];
  wire [2:0] tag_function = function_reg[tag_slot];
  wire [1023:0] tag_data = data_reg[tag_slot];
  wire [1023:0] response = tag_whole ? {s_rd_upper, s_rd_data} : {4{s_rd_data}};

  // body thermometers within a group
  reg [255:0] from_vstart;
  reg [255:0] below_vl;
  integer b;
  always @(*) begin
    for (b = 0; b < 256; b = b + 1) begin
      from_vstart[b] = (b[7:0] >= tag_vstart[7:0]);
      below_vl[b] = (b[7:0] < tag_vl[7:0]);
    end
  end

  reg [1023:0] merged;
  reg [255:0] body;
  reg [255:0] source2;
  reg [255:0] source1;
  always @(*) begin
    for (g = 0; g < 4; g = g + 1) begin
      body = ((tag_vstart[10:8] < g[2:0]) ? {256{1'b1}} :
              (tag_vstart[10:8] == g[2:0]) ? from_vstart : 256'd0) &
             ((tag_vl[10:8] > g[2:0]) ? {256{1'b1}} :
              (tag_vl[10:8] == g[2:0]) ? below_vl : 256'd0);
      source2 = tag_data[256*g+:256];
      source1 = response[256*g+:256];
      case (tag_kind)
        KIND_SRC2: merged[256*g+:256] = source1;
        KIND_SRC1: begin
          case (tag_function)
            3'd0: merged[256*g+:256] = source2 & ~source1;
            3'd1: merged[256*g+:256] = source2 & source1;
            3'd2: merged[256*g+:256] = source2 | source1;
            3'd3: merged[256*g+:256] = source2 ^ source1;
            3'd4: merged[256*g+:256] = source2 | ~source1;
            3'd5: merged[256*g+:256] = ~(source2 & source1);
            3'd6: merged[256*g+:256] = ~(source2 | source1);
            default: merged[256*g+:256] = ~(source2 ^ source1);
          endcase
        end
        default: merged[256*g+:256] = (source2 & body) | (source1 & ~body);
      endcase
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (g = 0; g < 4; g = g + 1) begin
        if (s_rd_valid & (tag_slot == s[1:0]) & (tag_whole | (tag_group == g[1:0]))) begin
          data_reg[s][256*g+:256] <= merged[256*g+:256];
        end
      end
    end
  end

  // last answer of a micro-op
  wire tag_last = s_rd_valid & (pending_reg[tag_slot] == 3'd0) &
                  (outstanding_reg[tag_slot] == 2'd1);
  assign m_rdone_valid = tag_last & ~killed_reg[tag_slot];
  assign m_rdone_rob = rob_reg[tag_slot];

  // WRITES
  reg [1:0] write_group_reg;
  reg done_valid_reg;
  reg [4:0] done_rob_reg;
  wire writing = (write_ptr_reg != read_ptr_reg) & (outstanding_reg[write_slot] == 2'd0);
  assign m_wr_valid = writing & ~killed_reg[write_slot];
  assign m_wr_preg = pd_reg[write_slot];
  assign m_wr_group = write_group_reg;
  wire [1023:0] write_data = data_reg[write_slot];
  assign m_wr_data = write_data[256*write_group_reg+:256];
  wire wr_fire = m_wr_valid & m_wr_ready;
  wire write_last = wr_fire & (write_group_reg == 2'd3);
  wire release_slot = write_last | (writing & killed_reg[write_slot]);

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      alloc_ptr_reg <= 3'd0;
      read_ptr_reg <= 3'd0;
      write_ptr_reg <= 3'd0;
      write_group_reg <= 2'd0;
      done_valid_reg <= 1'b0;
      for (s = 0; s < SLOTS; s = s + 1) begin
        pending_reg[s] <= 3'd0;
        outstanding_reg[s] <= 2'd0;
        killed_reg[s] <= 1'b0;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (held[s] & killed_reg[s]) pending_reg[s] <= 3'd0;
        if (kill_hit[s]) killed_reg[s] <= 1'b1;
      end
      if (accept) begin
        alloc_ptr_reg <= alloc_ptr_reg + 3'd1;
        pending_reg[alloc_slot] <= {in_old_count != 3'd0, in_body_count != 3'd0,
                                    in_body_count != 3'd0};
        killed_reg[alloc_slot] <= accept_killed;
      end

      if (rd_fire) pending_reg[read_slot] <= read_pending & ~fired_kind;
      if (reading & read_slot_finished) read_ptr_reg <= read_ptr_reg + 3'd1;

      for (s = 0; s < SLOTS; s = s + 1) begin
        outstanding_reg[s] <= outstanding_reg[s] +
                              {1'b0, rd_fire & (read_slot == s[1:0])} -
                              {1'b0, s_rd_valid & (tag_slot == s[1:0])};
      end

      if (wr_fire) write_group_reg <= write_group_reg + 2'd1;
      if (release_slot) begin
        write_ptr_reg   <= write_ptr_reg + 3'd1;
        write_group_reg <= 2'd0;
      end
      done_valid_reg <= write_last & ~(s_kill & s_kill_mask[rob_reg[write_slot]]);
    end
  end

  // Done follows the last write grant by a cycle.
  always @(posedge clk) begin
    if (write_last) done_rob_reg <= rob_reg[write_slot];
  end
  assign m_done_valid = done_valid_reg;
  assign m_done_rob = done_rob_reg;

  // MICRO-OP FIELDS
  // Mask registers are single registers, so only entry 0 of each list is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BV_PLIST_W-1:0] in_pd = s_uop[`BV_UOP_PD];
  wire [`BV_PLIST_W-1:0] in_p2 = s_uop[`BV_UOP_P2];
  wire [`BV_PLIST_W-1:0] in_p1 = s_uop[`BV_UOP_P1];
  wire [`BV_PLIST_W-1:0] in_pold = s_uop[`BV_UOP_POLD];
  wire [7:0] in_zold = s_uop[`BV_UOP_ZOLD];
  wire [7:0] in_z1 = s_uop[`BV_UOP_Z1];
  wire [7:0] in_z2 = s_uop[`BV_UOP_Z2];
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    if (accept) begin
      rob_reg[alloc_slot] <= s_uop[`BV_UOP_ROB];
      pd_reg[alloc_slot] <= in_pd[5:0];
      p2_reg[alloc_slot] <= in_p2[5:0];
      p1_reg[alloc_slot] <= in_p1[5:0];
      pold_reg[alloc_slot] <= in_pold[5:0];
      zero_reg[alloc_slot] <= {in_zold[0], in_z1[0], in_z2[0]};
      vl_reg[alloc_slot] <= in_vl;
      vstart_reg[alloc_slot] <= in_vstart;
      function_reg[alloc_slot] <= s_uop[28:26];  // funct6 bits 2:0
      body_whole_reg[alloc_slot] <= (in_body_count > 3'd1);
      body_group_reg[alloc_slot] <= lowest(in_body[2:0]);
      old_whole_reg[alloc_slot] <= (in_old_count > 3'd1);
      old_group_reg[alloc_slot] <= lowest(in_old[2:0]);
    end
  end

  assign m_busy = (used != 3'd0) | done_valid_reg;

endmodule
