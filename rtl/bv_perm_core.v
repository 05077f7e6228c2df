// Core engine of the permute unit: scalar moves, mask counts and sets, integer reductions.
`include "bv_defs.vh"

module bv_perm_core (
    input wire clk,
    input wire rst,
    input wire s_uop_valid,  // offered to this engine, taken when it is idle
    input wire [`BV_UOP_W-1:0] s_uop,
    input wire s_kill,  // registered copy, sets the killed bit only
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
    output wire m_wr_old,
    output wire [5:0] m_wr_old_preg,
    output wire m_wr_late,
    output wire m_result_valid,
    input wire m_result_ready,
    output wire [4:0] m_result_rob,
    output wire m_result_fp,
    output wire [63:0] m_result_data,
    output wire m_rdone_valid,
    output wire m_done_valid,
    output wire [4:0] m_rob,
    output wire m_busy
);

  // OPERATIONS
  localparam [2:0] OP_MOVE_OUT = 3'd0;  // vmv.x.s, vfmv.f.s
  localparam [2:0] OP_MOVE_IN = 3'd1;  // vmv.s.x, vfmv.s.f
  localparam [2:0] OP_COUNT = 3'd2;  // vcpop.m
  localparam [2:0] OP_FIRST = 3'd3;  // vfirst.m
  localparam [2:0] OP_SET = 3'd4;  // vmsbf, vmsif, vmsof
  localparam [2:0] OP_REDUCE = 3'd6;

  // read kinds
  localparam [1:0] KIND_MASK = 2'd0;
  localparam [1:0] KIND_SRC1 = 2'd1;
  localparam [1:0] KIND_SRC2 = 2'd2;
  localparam [1:0] KIND_OLD = 2'd3;

  // read phases
  localparam [1:0] PHASE_SRC1 = 2'd0;
  localparam [1:0] PHASE_BODY = 2'd1;
  localparam [1:0] PHASE_DONE = 2'd3;

  // reduction functions
  localparam [2:0] RED_SUM = 3'd0;
  localparam [2:0] RED_MIN = 3'd5;
  localparam [2:0] RED_MAX = 3'd7;

  function [5:0] list_entry;
    input [`BV_PLIST_W-1:0] list;
    input [2:0] index;
    begin
      list_entry = list[6*index+:6];
    end
  endfunction

  function tag_entry;
    input [7:0] tags;
    input [2:0] index;
    begin
      tag_entry = tags[index];
    end
  endfunction

  // DECODE OF THE INCOMING MICRO-OP
  wire [2:0] in_funct3 = s_uop[`BV_FUNCT3];
  wire [5:0] in_funct6 = s_uop[`BV_FUNCT6];
  wire [4:0] in_vs1 = s_uop[`BV_VS1];
  wire in_opm = (in_funct3 == `BV_OPMVV);
  wire in_unary = (in_funct6 == `BV_F6_VWXUNARY0);
  reg [2:0] in_op;
  always @(*) begin
    if (in_unary & ((in_funct3 == `BV_OPMVX) | (in_funct3 == `BV_OPFVF))) begin
      in_op = OP_MOVE_IN;
    end else if (in_unary & in_opm & (in_vs1 == `BV_VWXUNARY0_VCPOP)) begin
      in_op = OP_COUNT;
    end else if (in_unary & in_opm & (in_vs1 == `BV_VWXUNARY0_VFIRST)) begin
      in_op = OP_FIRST;
    end else if (in_unary) begin
      in_op = OP_MOVE_OUT;
    end else if (in_opm & (in_funct6 == `BV_F6_VMUNARY0)) begin
      in_op = OP_SET;
    end else begin
      in_op = OP_REDUCE;
    end
  end
  wire in_widen = (in_funct3 == `BV_OPIVV);
  wire [2:0] in_red = in_widen ? RED_SUM : in_funct6[2:0];

  // First phase of a new micro-op.
  wire [10:0] in_vl = s_uop[`BV_UOP_VL];
  wire [2:0] in_groups = (in_vl == 11'd0) ? 3'd0 : {1'b0, in_vl[9:8]} + {2'b00, |in_vl[7:0]} +
                         {in_vl[10], 2'b00};
  reg [1:0] in_phase;
  always @(*) begin
    case (in_op)
      OP_REDUCE: in_phase = PHASE_BODY;
      OP_MOVE_IN: in_phase = PHASE_DONE;
      OP_COUNT, OP_FIRST: in_phase = (in_groups == 3'd0) ? PHASE_DONE : PHASE_BODY;
      default: in_phase = PHASE_BODY;
    endcase
  end

  // MICRO-OP STATE
  reg busy_reg;
  reg killed_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BV_UOP_W-1:0] uop_reg;  // memory and rename fields unused here
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2:0] op_reg;
  reg [2:0] red_reg;
  reg widen_reg;
  reg [2:0] groups_reg;  // mask groups read by vcpop and vfirst

  wire [2:0] sew = uop_reg[`BV_UOP_SEW];
  wire [2:0] lmul = uop_reg[`BV_UOP_LMUL];
  wire [10:0] vl = uop_reg[`BV_UOP_VL];
  wire [10:0] vstart = uop_reg[`BV_UOP_VSTART];
  wire masked = ~uop_reg[`BV_VM];
  wire [4:0] rob = uop_reg[`BV_UOP_ROB];
  wire [2:0] funct3 = uop_reg[`BV_FUNCT3];
  wire [2:0] funct6_low = uop_reg[28:26];  // funct6 bits 2:0
  wire [1:0] set_kind = uop_reg[16:15];  // vs1 bits 1:0 of vmsbf, vmsof, vmsif
  wire has_dest = (uop_reg[`BV_UOP_NREG] != 4'd0);
  wire kill_hit = s_kill & s_kill_mask[rob];

  wire [4:0] last_src2 = (lmul == `BV_LMUL_2) ? 5'd1 : (lmul == `BV_LMUL_4) ? 5'd3 :
                         (lmul == `BV_LMUL_8) ? 5'd7 : 5'd0;

  // READ SEQUENCE
  reg [1:0] phase_reg;
  reg [4:0] index_reg;  // body group, or vs2 register for reductions
  reg [1:0] sub_reg;  // read kind within a body group
  reg mask_loaded_reg;

  // READ-SIDE VIEW
  // The first read leaves in the cycle the micro-op is accepted, so until then the read sequence
  // works from the incoming micro-op instead of the registered one.
  wire fresh = ~busy_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BV_UOP_W-1:0] view_uop = fresh ? s_uop : uop_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] view_op = fresh ? in_op : op_reg;
  wire [2:0] view_groups = fresh ? in_groups : groups_reg;
  wire [1:0] view_phase = fresh ? in_phase : phase_reg;
  wire [4:0] view_index = fresh ? 5'd0 : index_reg;
  wire [1:0] view_sub = fresh ? KIND_MASK : sub_reg;
  wire view_mask_loaded = ~fresh & mask_loaded_reg;
  wire [2:0] view_lmul = view_uop[`BV_UOP_LMUL];
  wire view_masked = ~view_uop[`BV_VM];
  wire [4:0] view_last_src2 = (view_lmul == `BV_LMUL_2) ? 5'd1 : (view_lmul == `BV_LMUL_4) ? 5'd3 :
                              (view_lmul == `BV_LMUL_8) ? 5'd7 : 5'd0;

  // A reduction reads each vs2 register whole, and v0 whole only where its mask bits pass group 0.
  wire red_need_mask = view_masked & ~view_mask_loaded;

  // Kinds used in a body group of each operation.
  reg [3:0] body_kinds;
  always @(*) begin
    case (view_op)
      OP_MOVE_OUT: body_kinds = 4'b0100;
      OP_COUNT, OP_FIRST: body_kinds = {2'b01, 1'b0, view_masked};
      OP_SET: body_kinds = {2'b11, 1'b0, view_masked};
      OP_REDUCE: body_kinds = {2'b01, 1'b0, red_need_mask};
      default: body_kinds = 4'b0000;
    endcase
  end

  reg [1:0] kind;
  always @(*) begin
    if (view_phase == PHASE_SRC1) begin
      kind = KIND_SRC1;
    end else if ((view_sub == KIND_MASK) & ~body_kinds[0]) begin
      kind = body_kinds[1] ? KIND_SRC1 : body_kinds[2] ? KIND_SRC2 : KIND_OLD;
    end else if ((view_sub == KIND_SRC1) & ~body_kinds[1]) begin
      kind = body_kinds[2] ? KIND_SRC2 : KIND_OLD;
    end else begin
      kind = view_sub;
    end
  end

  wire [1:0] body_group = view_index[1:0];
  wire [2:0] src2_slot = (view_op == OP_REDUCE) ? view_index[2:0] : 3'd0;
  wire [5:0] p1 = list_entry(view_uop[`BV_UOP_P1], 3'd0);
  wire [5:0] p2 = list_entry(view_uop[`BV_UOP_P2], src2_slot);
  wire [5:0] pold = list_entry(view_uop[`BV_UOP_POLD], 3'd0);

  reg  [5:0] rd_preg;
  reg  [1:0] rd_group;
  reg        rd_zero;
  always @(*) begin
    case (kind)
      KIND_MASK: begin
        rd_preg  = view_uop[`BV_UOP_PM];
        rd_group = (view_op == OP_REDUCE) ? 2'd0 : body_group;
        rd_zero  = view_uop[`BV_UOP_ZM];
      end
      KIND_SRC1: begin
        rd_preg  = p1;
        rd_group = (view_phase == PHASE_SRC1) ? 2'd0 : body_group;
        rd_zero  = tag_entry(view_uop[`BV_UOP_Z1], 3'd0);
      end
      KIND_SRC2: begin
        rd_preg  = p2;
        rd_group = (view_op == OP_REDUCE) ? 2'd0 : body_group;
        rd_zero  = tag_entry(view_uop[`BV_UOP_Z2], src2_slot);
      end
      default: begin
        rd_preg  = pold;
        rd_group = body_group;
        rd_zero  = tag_entry(view_uop[`BV_UOP_ZOLD], 3'd0);
      end
    endcase
  end

  // BUFFERS
  wire tag_valid;
  wire tag_ready;
  wire [1:0] tag_kind;
  wire new_valid;
  wire new_ready;
  wire [511:0] new_data;
  wire old_valid;
  wire old_ready;
  wire [255:0] old_data;
  wire write_valid;
  wire write_ready;
  wire [257:0] write_entry;
  wire old_direct;
  wire [3:0] tag_count;
  wire [3:0] old_count;
  wire [3:0] new_count;
  wire [3:0] write_count;
  reg [3:0] old_flight_reg;

  // Reads stop while the groups already owed to the write port could overflow the buffers.
  wire [4:0] owed = {1'b0, old_flight_reg} + {1'b0, old_count} + {1'b0, write_count};
  wire room = (owed < 5'd6) & (new_count < 4'd6) & new_ready & old_ready;
  wire tag_room = (tag_count != 4'd8) & tag_ready;
  wire reading = (fresh ? s_uop_valid : ~killed_reg) & (view_phase != PHASE_DONE);
  wire core_rd_valid = reading & room & tag_room;
  wire rd_fire = core_rd_valid & m_rd_ready;
  wire view_wide = (view_lmul == `BV_LMUL_4) | (view_lmul == `BV_LMUL_8);
  wire core_rd_whole = (view_op == OP_REDUCE) &
                       (((kind == KIND_MASK) & view_wide) | (kind == KIND_SRC2));

  // next read position
  reg [1:0] phase_next;
  reg [4:0] index_next;
  reg [1:0] sub_next;
  wire [4:0] body_last = (view_op == OP_REDUCE) ? view_last_src2 :
                         (view_op == OP_MOVE_OUT) ? 5'd0 :
                         ((view_op == OP_COUNT) | (view_op == OP_FIRST)) ? {2'b00, view_groups} - 5'd1 : 5'd3;
  wire body_end_kind = (kind == KIND_OLD) | ((kind == KIND_SRC2) & ~body_kinds[3]);
  always @(*) begin
    phase_next = view_phase;
    index_next = view_index;
    sub_next   = view_sub;
    case (view_phase)
      // vs1 of a reduction goes between the first vs2 register and the rest
      PHASE_SRC1: begin
        phase_next = (view_last_src2 != 5'd0) ? PHASE_BODY : PHASE_DONE;
      end
      PHASE_BODY: begin
        if (kind == KIND_MASK) begin
          sub_next = KIND_SRC1;
        end else if (kind == KIND_SRC1) begin
          sub_next = KIND_SRC2;
        end else if (body_end_kind) begin
          sub_next = KIND_MASK;
          if ((view_op == OP_REDUCE) & (view_index == 5'd0)) begin
            index_next = 5'd1;
            phase_next = PHASE_SRC1;
          end else if (view_index == body_last) begin
            index_next = 5'd0;
            phase_next = PHASE_DONE;
          end else begin
            index_next = view_index + 5'd1;
          end
        end else begin
          sub_next = KIND_OLD;
        end
      end
      default: begin
        phase_next = PHASE_DONE;
      end
    endcase
  end

  // RESPONSE TAGS
  wire tag_pop = s_rd_valid;
  bv_fifo #(
      .WIDTH  (2),
      .DEPTH  (8),
      .DEPTH_W(3)
  ) u_tags (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rd_fire),
      .s_ready(tag_ready),
      .s_data (kind),
      .m_valid(tag_valid),
      .m_ready(tag_pop),
      .m_data (tag_kind),
      .m_count(tag_count)
  );

  wire resp_mask = s_rd_valid & (tag_kind == KIND_MASK);
  wire resp_src1 = s_rd_valid & (tag_kind == KIND_SRC1);
  wire resp_src2 = s_rd_valid & (tag_kind == KIND_SRC2);
  wire resp_old = s_rd_valid & (tag_kind == KIND_OLD);

  // SOURCE LATCHES
  wire accept = s_uop_valid & ~busy_reg;
  wire accept_killed = s_kill & s_kill_mask[s_uop[`BV_UOP_ROB]];
  reg [4:0] resp_index_reg;  // body group of the next vs2 response

  // MASK GROUP BITS
  // The body bits of the next vs2 response come from the incoming micro-op in the cycle it is
  // taken.
  wire [255:0] active_bits;
  wire set_any;
  wire [8:0] group_count;
  wire [7:0] lowest_index;
  wire [255:0] set_result;
  reg found_reg;
  reg [10:0] count_reg;
  reg [10:0] first_reg;
  bv_perm_core_bits u_bits (
      .clk           (clk),
      .s_mask_valid  (resp_mask),
      .s_start       (accept),
      .s_start_vstart(s_uop[`BV_UOP_VSTART]),
      .s_start_vl    (s_uop[`BV_UOP_VL]),
      .s_step        (resp_src2),
      .s_group       (resp_index_reg[1:0]),
      .s_vstart      (vstart),
      .s_vl          (vl),
      .s_masked      (masked),
      .s_data        (s_rd_data),
      .s_found       (found_reg),
      .s_set_kind    (set_kind),
      .m_active      (active_bits),
      .m_any         (set_any),
      .m_count       (group_count),
      .m_first       (lowest_index),
      .m_set         (set_result)
  );

  // Mask results wait here for the matching old group.
  wire combine;
  wire push_new = resp_src2 & (op_reg == OP_SET);
  bv_fifo #(
      .WIDTH  (512),
      .DEPTH  (8),
      .DEPTH_W(3)
  ) u_new (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_new),
      .s_ready(new_ready),
      .s_data ({active_bits, set_result}),
      .m_valid(new_valid),
      .m_ready(combine & (op_reg == OP_SET) | (killed_reg & new_valid)),
      .m_data (new_data),
      .m_count(new_count)
  );

  // REDUCTION
  // Inactive elements take the identity of the function, and sums wrap at the tree width because
  // only the low SEW or 2*SEW bits of the result are kept.
  wire red_signed = (red_reg == RED_MIN) | (red_reg == RED_MAX) |
                    (widen_reg & (funct6_low == 3'd1)) | (red_reg == RED_SUM) & ~widen_reg;

  function [63:0] extend;
    input [63:0] value;
    input [2:0] width;
    input sign;
    begin
      case (width)
        3'd0: extend = {{56{sign & value[7]}}, value[7:0]};
        3'd1: extend = {{48{sign & value[15]}}, value[15:0]};
        3'd2: extend = {{32{sign & value[31]}}, value[31:0]};
        default: extend = value;
      endcase
    end
  endfunction

  wire [2:0] dest_width = widen_reg ? sew + 3'd1 : sew;
  wire [1023:0] whole_data = {s_rd_upper, s_rd_data};
  wire red_op = (op_reg == OP_REDUCE);
  wire folded;  // every vs2 register has been folded
  wire fold_next;  // the result is ready in the next cycle
  wire [63:0] reduced;
  bv_perm_reduce u_reduce (
      .clk             (clk),
      .rst             (rst),
      .s_start         (s_uop_valid & ~busy_reg),
      .s_idle          (~busy_reg),
      .s_start_sew     (s_uop[`BV_UOP_SEW]),
      .s_start_vstart  (s_uop[`BV_UOP_VSTART]),
      .s_start_vl      (s_uop[`BV_UOP_VL]),
      .s_function      (red_reg),
      .s_signed        (red_signed),
      .s_sew           (sew),
      .s_vstart        (vstart),
      .s_vl            (vl),
      .s_masked        (masked),
      .s_mask_valid    (resp_mask & red_op),
      .s_mask          (whole_data),
      .s_initial_valid (resp_src1 & red_op),
      .s_initial       (extend(s_rd_data[63:0], dest_width, red_signed)),
      .s_register_valid(resp_src2 & red_op),
      .s_register_last (resp_index_reg == last_src2),
      .s_register      (whole_data),
      .m_done          (folded),
      .m_done_next     (fold_next),
      .m_value         (reduced)
  );

  // OLD GROUPS
  // Mask results take their old groups one at a time through the buffer.
  bv_fifo #(
      .WIDTH  (256),
      .DEPTH  (8),
      .DEPTH_W(3)
  ) u_old (
      .clk    (clk),
      .rst    (rst),
      .s_valid(resp_old & ~old_direct),
      .s_ready(old_ready),
      .s_data (s_rd_data),
      .m_valid(old_valid),
      .m_ready((combine & old_valid) | (killed_reg & old_valid)),
      .m_data (old_data),
      .m_count(old_count)
  );

  // MERGE WITH THE OLD DESTINATION
  reg [1:0] write_group_reg;
  reg [2:0] writes_reg;
  wire [255:0] old_group = old_valid ? old_data : s_rd_data;
  wire [255:0] merged = (new_data[255:0] & new_data[511:256]) | (old_group & ~new_data[511:256]);

  // An old group that arrives with nothing queued ahead of it bypasses its buffer, and a merged
  // group bypasses the write buffer when that is empty.
  wire element_op = (op_reg == OP_REDUCE) | (op_reg == OP_MOVE_IN);
  wire old_present = old_valid | resp_old;
  assign combine = busy_reg & ~element_op & old_present & new_valid & ~killed_reg & write_ready;
  assign old_direct = combine & ~old_valid;
  wire write_direct = combine & ~write_valid & m_wr_ready;

  // ELEMENT WRITES
  // A reduction or a move in writes element 0 and keeps the rest of the old destination, which
  // the lanes read for each write, so the old register never crosses the port. Groups 1 to 3
  // go first and group 0 last. The copies wait for the source reads, whose banks they would
  // otherwise take. The group 0 slot of a reduction is asked for in the cycle before
  // its result is ready, and the data follows the grant by one cycle.
  wire [63:0] scalar = uop_reg[`BV_UOP_SCALAR];
  wire fp_move = (funct3 == `BV_OPFVF);
  reg [63:0] move_value;
  always @(*) begin
    move_value = scalar;
    if (fp_move & (sew == `BV_SEW_32) & ~&scalar[63:32]) move_value = 64'h7fc00000;
    if (fp_move & (sew == `BV_SEW_16) & ~&scalar[63:16]) move_value = 64'h7e00;
  end
  wire [2:0] element0_width = (op_reg == OP_MOVE_IN) ? sew : dest_width;
  wire [63:0] element0_value = (op_reg == OP_MOVE_IN) ? move_value : reduced;
  wire [63:0] element0_enable = (element0_width == 3'd0) ? 64'hff :
                                (element0_width == 3'd1) ? 64'hffff :
                                (element0_width == 3'd2) ? 64'hffffffff : {64{1'b1}};
  wire [7:0] element0_bytes = (element0_width == 3'd0) ? 8'h01 : (element0_width == 3'd1) ? 8'h03 :
                              (element0_width == 3'd2) ? 8'h0f : 8'hff;
  wire element0_write = (vstart < vl);
  wire old_zero = tag_entry(uop_reg[`BV_UOP_ZOLD], 3'd0);

  reg late_reg;  // a late group 0 write was granted in the last cycle
  wire element_group0 = (write_group_reg == 2'd0);
  wire element_result = element_group0 | late_reg;
  wire element_ready = element_group0 ? (op_reg == OP_MOVE_IN) | folded | fold_next :
                                        (phase_reg == PHASE_DONE);
  wire element_valid = busy_reg & element_op & has_dest & ~killed_reg &
                       (writes_reg != 3'd4) & element_ready;
  wire element_late = (op_reg == OP_REDUCE) & element_group0 & ~folded;
  wire element0_now = element_result & element0_write;
  wire [255:0] element_data = {192'd0, element0_now ? element0_value & element0_enable : 64'd0};
  wire [31:0] element_strb = old_zero ? {32{1'b1}} :
                             element0_now ? {24'd0, element0_bytes} : 32'd0;

  // WRITE PORT
  bv_fifo #(
      .WIDTH  (258),
      .DEPTH  (8),
      .DEPTH_W(3)
  ) u_write (
      .clk    (clk),
      .rst    (rst),
      .s_valid(combine & ~write_direct),
      .s_ready(write_ready),
      .s_data ({write_group_reg, merged}),
      .m_valid(write_valid),
      .m_ready(m_wr_ready | killed_reg),
      .m_data (write_entry),
      .m_count(write_count)
  );
  wire merge_wr_valid = (write_valid | combine) & ~killed_reg;
  wire core_wr_valid = merge_wr_valid | element_valid;
  wire [5:0] core_wr_preg = list_entry(uop_reg[`BV_UOP_PD], 3'd0);
  wire [1:0] core_wr_group = element_op ? write_group_reg :
                             write_valid ? write_entry[257:256] : write_group_reg;
  wire [255:0] core_wr_data = (element_op | late_reg) ? element_data :
                              write_valid ? write_entry[255:0] : merged;
  wire [31:0] core_wr_strb = (element_op | late_reg) ? element_strb : {32{1'b1}};
  wire core_wr_old = element_op & ~old_zero;
  wire [5:0] core_wr_old_preg = list_entry(uop_reg[`BV_UOP_POLD], 3'd0);
  wire core_wr_late = element_op & element_late;
  wire wr_fire = core_wr_valid & m_wr_ready;

  // SCALAR RESULT
  reg result_valid_reg;
  reg result_sent_reg;
  reg [63:0] result_reg;
  wire [63:0] out_element = extend(s_rd_data[63:0], sew, 1'b1);
  wire [63:0] box_element = extend(s_rd_data[63:0], sew, 1'b0);
  wire need_result = (op_reg == OP_MOVE_OUT) | (op_reg == OP_COUNT) | (op_reg == OP_FIRST);

  // COMPLETION
  reg rdone_sent_reg;
  reg done_sent_reg;
  wire reads_done = (phase_reg == PHASE_DONE) & ~tag_valid & ~s_rd_valid;
  wire writes_needed = (op_reg != OP_MOVE_OUT) & (op_reg != OP_COUNT) & (op_reg != OP_FIRST) &
                       has_dest;
  wire writes_done = ~writes_needed | (writes_reg == 3'd4);
  wire result_done = ~need_result | result_sent_reg;
  // The lanes read the old destination of an element write two to five cycles after its grant,
  // and reads-done lets that register be released once the instruction has retired. Reads-done
  // therefore waits for the last element write over the old register and OLD_READ_CYCLES more.
  // Done does not wait for it, because the ROB takes the two events in either order, and the
  // micro-op holds the engine until both have gone out.
  localparam [2:0] OLD_READ_CYCLES = 3'd5;
  reg [2:0] old_wait_reg;
  wire old_read = ~core_wr_old | (writes_done & (old_wait_reg == 3'd0));
  wire rdone_now = busy_reg & ~killed_reg & reads_done & old_read & ~rdone_sent_reg;
  wire done_now = busy_reg & ~killed_reg & reads_done & writes_done & result_done &
                  ~done_sent_reg;
  wire finish = busy_reg & ~killed_reg & (rdone_sent_reg | rdone_now) &
                (done_sent_reg | done_now);
  wire drained = ~tag_valid & ~s_rd_valid & ~old_valid & ~new_valid & ~write_valid;

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      killed_reg <= 1'b0;
      phase_reg <= PHASE_DONE;
      index_reg <= 5'd0;
      sub_reg <= KIND_MASK;
      mask_loaded_reg <= 1'b0;
      old_flight_reg <= 4'd0;
      resp_index_reg <= 5'd0;
      write_group_reg <= 2'd0;
      writes_reg <= 3'd0;
      found_reg <= 1'b0;
      count_reg <= 11'd0;
      first_reg <= 11'd0;
      late_reg <= 1'b0;
      result_valid_reg <= 1'b0;
      result_sent_reg <= 1'b0;
      rdone_sent_reg <= 1'b0;
      done_sent_reg <= 1'b0;
      old_wait_reg <= 3'd0;
    end else begin
      // read side
      // A micro-op killed on its way in is taken all the same, because its first read may
      // already have left, and it drains like any other killed one.
      if (accept) begin
        busy_reg   <= 1'b1;
        killed_reg <= accept_killed;
      end
      if (accept | rd_fire) begin
        phase_reg <= rd_fire ? phase_next : in_phase;
        index_reg <= rd_fire ? index_next : 5'd0;
        sub_reg <= rd_fire ? sub_next : KIND_MASK;
        mask_loaded_reg <= rd_fire & (view_mask_loaded | (kind == KIND_MASK));
      end
      old_flight_reg <= old_flight_reg + {3'd0, rd_fire & (kind == KIND_OLD)} - {3'd0, resp_old};

      // response side
      if (accept) begin
        resp_index_reg <= 5'd0;
        found_reg <= 1'b0;
        count_reg <= 11'd0;
        first_reg <= {11{1'b1}};
        write_group_reg <= {1'b0, (in_op == OP_REDUCE) | (in_op == OP_MOVE_IN)};
        writes_reg <= 3'd0;
        result_valid_reg <= 1'b0;
        result_sent_reg <= 1'b0;
        rdone_sent_reg <= 1'b0;
        done_sent_reg <= 1'b0;
      end else begin
        if (resp_src2) begin
          resp_index_reg <= resp_index_reg + 5'd1;
          found_reg <= found_reg | set_any;
          count_reg <= count_reg + {2'd0, group_count};
          if (~found_reg & set_any) begin
            first_reg <= {1'b0, resp_index_reg[1:0], lowest_index};
          end
        end
        if (combine | (element_op & wr_fire)) write_group_reg <= write_group_reg + 2'd1;
        if (wr_fire) writes_reg <= writes_reg + 3'd1;
      end
      if (accept) begin
        old_wait_reg <= 3'd0;
      end else if (wr_fire & core_wr_old) begin
        old_wait_reg <= OLD_READ_CYCLES;
      end else if (old_wait_reg != 3'd0) begin
        old_wait_reg <= old_wait_reg - 3'd1;
      end

      // scalar result
      if (busy_reg & ~killed_reg & need_result & ~result_valid_reg & ~result_sent_reg &
          (phase_reg == PHASE_DONE) & ((op_reg == OP_MOVE_OUT) ? resp_src2 : reads_done)) begin
        result_valid_reg <= 1'b1;
      end
      if (m_result_valid & m_result_ready) begin
        result_valid_reg <= 1'b0;
        result_sent_reg  <= 1'b1;
      end
      late_reg <= wr_fire & core_wr_late;
      if (rdone_now) rdone_sent_reg <= 1'b1;
      if (done_now) done_sent_reg <= 1'b1;
      if (finish) busy_reg <= 1'b0;

      // kill: the micro-op is dropped and the buffers drain
      if (busy_reg & ~finish & kill_hit) begin
        killed_reg <= 1'b1;
        result_valid_reg <= 1'b0;
      end
      if (killed_reg & drained & (old_flight_reg == 4'd0)) begin
        busy_reg   <= 1'b0;
        killed_reg <= 1'b0;
      end
    end
  end

  // DATAPATH REGISTERS
  always @(posedge clk) begin
    if (accept) begin
      uop_reg <= s_uop;
      op_reg <= in_op;
      red_reg <= in_red;
      widen_reg <= in_widen;
      groups_reg <= in_groups;
    end
    if (busy_reg & (op_reg == OP_MOVE_OUT) & resp_src2) begin
      result_reg <= (funct3 == `BV_OPFVV) ? (box_element | ({64{1'b1}} << (7'd8 << sew))) :
                    out_element;
    end else if ((op_reg == OP_COUNT) & reads_done & ~result_valid_reg) begin
      result_reg <= {53'd0, count_reg};
    end else if ((op_reg == OP_FIRST) & reads_done & ~result_valid_reg) begin
      result_reg <= found_reg ? {53'd0, first_reg} : {64{1'b1}};
    end
  end


  // PORTS
  assign m_rd_valid = core_rd_valid;
  assign m_rd_preg = rd_preg;
  assign m_rd_group = rd_group;
  assign m_rd_zero = rd_zero;
  assign m_rd_whole = core_rd_whole;
  assign m_wr_valid = core_wr_valid;
  assign m_wr_preg = core_wr_preg;
  assign m_wr_group = core_wr_group;
  assign m_wr_data = core_wr_data;
  assign m_wr_strb = core_wr_strb;
  assign m_wr_old = core_wr_old;
  assign m_wr_old_preg = core_wr_old_preg;
  assign m_wr_late = core_wr_late;
  assign m_result_valid = result_valid_reg;
  assign m_result_rob = rob;
  assign m_result_fp = (funct3 == `BV_OPFVV);
  assign m_result_data = result_reg;
  assign m_rdone_valid = rdone_now;
  assign m_done_valid = done_now;
  assign m_rob = rob;
  assign m_busy = busy_reg;

endmodule
