// One 64-bit lane: register-file banks, operand collector, functional units and masked writeback.
`include "bv_defs.vh"

module bv_lane #(
    parameter LANE = 0
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [`BV_LCMD_W-1:0] s_cmd,
    output wire [`BV_LRET_W-1:0] m_ret
);

  localparam NCLS = `BV_LANE_CLASSES;
  localparam [10:0] LANE_IDX = LANE;

  // COMMAND FIELDS
  wire [                3:0] rd_en;
  wire [               23:0] rd_addr;
  wire [                3:0] rd_fill;
  wire [                7:0] rd_fill_cls;
  wire [                3:0] rd_fill_buf;
  wire [                7:0] rd_fill_slot;
  wire [                3:0] wr_en;
  wire [               23:0] wr_addr;
  wire [               15:0] wr_src;
  wire [                3:0] wr_old_en;
  wire [                7:0] wr_old_bank;
  wire [                7:0] wr_age;
  wire [ NCLS*`BV_LFU_W-1:0] fu_cmd;
  wire [NCLS*`BV_LXOP_W-1:0] xop_cmd;
  wire [ NCLS*`BV_LXW_W-1:0] xwr_cmd;
  wire [      `BV_LCW_W-1:0] ldw_cmd;
  wire [      `BV_LCW_W-1:0] pmw_cmd;

  assign fu_cmd  = s_cmd[`BV_LCMD_FU_LSB+:NCLS*`BV_LFU_W];
  assign xop_cmd = s_cmd[`BV_LCMD_XOP_LSB+:NCLS*`BV_LXOP_W];
  assign xwr_cmd = s_cmd[`BV_LCMD_XWR_LSB+:NCLS*`BV_LXW_W];
  assign ldw_cmd = s_cmd[`BV_LCMD_LDW_LSB+:`BV_LCW_W];
  assign pmw_cmd = s_cmd[`BV_LCMD_PMW_LSB+:`BV_LCW_W];

  genvar b;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_field
      wire [`BV_LRD_W-1:0] rd_field = s_cmd[`BV_LCMD_RD_LSB+b*`BV_LRD_W+:`BV_LRD_W];
      wire [`BV_LWR_W-1:0] wr_field = s_cmd[`BV_LCMD_WR_LSB+b*`BV_LWR_W+:`BV_LWR_W];
      assign rd_en[b]            = rd_field[`BV_LRD_EN];
      assign rd_addr[b*6+:6]     = rd_field[`BV_LRD_ADDR];
      assign rd_fill[b]          = rd_field[`BV_LRD_EN] & rd_field[`BV_LRD_FILL];
      assign rd_fill_cls[b*2+:2] = rd_field[`BV_LRD_CLS];
      assign rd_fill_buf[b]      = rd_field[`BV_LRD_BUF];
      assign rd_fill_slot[b*2+:2] = rd_field[`BV_LRD_SLOT];
      assign wr_en[b]            = wr_field[`BV_LWR_EN];
      assign wr_addr[b*6+:6]     = wr_field[`BV_LWR_ADDR];
      assign wr_src[b*4+:4]      = wr_field[`BV_LWR_SRC];
      assign wr_old_en[b]        = wr_field[`BV_LWR_OLD_EN];
      assign wr_old_bank[b*2+:2] = wr_field[`BV_LWR_OLD_BANK];
      assign wr_age[b*2+:2]      = wr_field[`BV_LWR_AGE];
    end
  endgenerate

  // BYTE AND ELEMENT MASKS
  function [63:0] expand_bytes;
    input [7:0] strb;
    integer i;
    begin
      expand_bytes = 64'd0;
      for (i = 0; i < 64; i = i + 1) expand_bytes[i] = strb[i/8];
    end
  endfunction

  // Element j of a word at element width 2^ewl bytes covers bytes j<<ewl and up.
  function [63:0] expand_elems;
    input [7:0] active;
    input [1:0] ewl;
    integer i;
    begin
      expand_elems = 64'd0;
      for (i = 0; i < 64; i = i + 1) expand_elems[i] = active[(i/8)>>ewl];
    end
  endfunction

  function [63:0] pick_operand;
    input [4:0] sel;
    input [255:0] direct;
    input [255:0] hold1;
    input [255:0] hold2;
    input [255:0] hold3;
    input [511:0] buffered;
    input [31:0] routed;
    begin
      case (sel[2:0])
        `BV_OPD_DIRECT: pick_operand = direct[sel[4:3]*64+:64];
        `BV_OPD_HOLD1: pick_operand = hold1[sel[4:3]*64+:64];
        `BV_OPD_HOLD2: pick_operand = hold2[sel[4:3]*64+:64];
        `BV_OPD_HOLD3: pick_operand = hold3[sel[4:3]*64+:64];
        `BV_OPD_BUF0: pick_operand = buffered[sel[4:3]*64+:64];
        `BV_OPD_BUF1: pick_operand = buffered[256+sel[4:3]*64+:64];
        `BV_OPD_CROSS: pick_operand = {32'd0, routed};
        default: pick_operand = 64'd0;
      endcase
    end
  endfunction

  // BANKS AND OPERAND COLLECTOR
  wire [255:0] bank_data;
  reg  [255:0] hold1_reg;
  reg  [255:0] hold2_reg;
  reg  [255:0] hold3_reg;
  reg  [  3:0] wr_go;
  reg  [255:0] wr_data;
  reg  [255:0] wr_mask;

  generate
    for (b = 0; b < 4; b = b + 1) begin : g_bank
      bv_ram_1r1w #(
          .DEPTH (64),
          .WIDTH (64),
          .ADDR_W(6)
      ) u_ram (
          .clk      (clk),
          .s_wr_en  (wr_go[b]),
          .s_wr_addr(wr_addr[b*6+:6]),
          .s_wr_data(wr_data[b*64+:64]),
          .s_wr_mask(wr_mask[b*64+:64]),
          .s_rd_en  (rd_en[b]),
          .s_rd_addr(rd_addr[b*6+:6]),
          .m_rd_data(bank_data[b*64+:64])
      );
    end
  endgenerate

  // Early operands wait here for at most three cycles.
  always @(posedge clk) begin
    hold1_reg <= bank_data;
    hold2_reg <= hold1_reg;
    hold3_reg <= hold2_reg;
  end

  // COLLECTOR BUFFERS
  // Each class has two buffers of four groups, filled by reads ahead of a whole micro-op. A
  // read fills its entry from the cycle after the bank returns the word.
  reg [3:0] fill_reg;
  reg [7:0] fill_cls_reg;
  reg [3:0] fill_buf_reg;
  reg [7:0] fill_slot_reg;
  reg [NCLS*512-1:0] buffer_reg;
  integer fb;

  always @(posedge clk) begin
    if (rst) begin
      fill_reg <= 4'd0;
    end else begin
      fill_reg <= rd_fill;
    end
    fill_cls_reg <= rd_fill_cls;
    fill_buf_reg <= rd_fill_buf;
    fill_slot_reg <= rd_fill_slot;
  end

  always @(posedge clk) begin
    for (fb = 0; fb < 4; fb = fb + 1) begin
      if (fill_reg[fb]) begin
        buffer_reg[fill_cls_reg[fb*2+:2]*512+fill_buf_reg[fb]*256+fill_slot_reg[fb*2+:2]*64+:64]
            <= bank_data[fb*64+:64];
      end
    end
  end

  // FUNCTIONAL-UNIT START
  wire [NCLS-1:0] fu_valid;
  wire [NCLS*32-1:0] fu_insn;
  wire [NCLS*3-1:0] fu_sew;
  // Only the integer unit takes an element index, and vxrm is two bits of the field.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NCLS*3-1:0] fu_rm;
  wire [NCLS*64-1:0] fu_scalar;
  wire [NCLS*64-1:0] fu_vs1;
  wire [NCLS*64-1:0] fu_vs2;
  wire [NCLS*64-1:0] fu_old;
  wire [NCLS*8-1:0] fu_mask;
  wire [NCLS*8-1:0] fu_active;
  wire [NCLS*11-1:0] fu_base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NCLS*2-1:0] fu_ewl;

  genvar c;
  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_start
      wire [ `BV_LFU_W-1:0] cmd = fu_cmd[c*`BV_LFU_W+:`BV_LFU_W];
      wire [`BV_LXOP_W-1:0] xop = xop_cmd[c*`BV_LXOP_W+:`BV_LXOP_W];
      wire [           1:0] ewl = cmd[`BV_LFU_EWL];
      // each lane takes its own byte of the body bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire [          31:0] body_all = cmd[`BV_LFU_BODY];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [           7:0] body = body_all[LANE*8+:8];
      wire [           7:0] mask = xop[`BV_LXOP_MASK];
      wire [          10:0] lane_offset = LANE_IDX << (2'd3 - ewl);

      assign fu_valid[c] = cmd[`BV_LFU_VALID];
      assign fu_insn[c*32+:32] = cmd[`BV_LFU_INSN];
      assign fu_sew[c*3+:3] = cmd[`BV_LFU_SEW];
      assign fu_rm[c*3+:3] = cmd[`BV_LFU_RM];
      assign fu_scalar[c*64+:64] = cmd[`BV_LFU_SCALAR];
      assign fu_mask[c*8+:8] = mask;
      assign fu_active[c*8+:8] = body & (cmd[`BV_LFU_MASKED] ? mask : 8'hff);
      assign fu_base[c*11+:11] = cmd[`BV_LFU_BASE] + lane_offset;
      assign fu_ewl[c*2+:2] = ewl;
      assign fu_vs1[c*64+:64] = pick_operand(
          cmd[`BV_LFU_V1], bank_data, hold1_reg, hold2_reg, hold3_reg,
          buffer_reg[c*512+:512], xop[`BV_LXOP_X1]
      );
      assign fu_vs2[c*64+:64] = pick_operand(
          cmd[`BV_LFU_V2], bank_data, hold1_reg, hold2_reg, hold3_reg,
          buffer_reg[c*512+:512], xop[`BV_LXOP_X2]
      );
      assign fu_old[c*64+:64] = pick_operand(
          cmd[`BV_LFU_OLD], bank_data, hold1_reg, hold2_reg, hold3_reg,
          buffer_reg[c*512+:512], 32'd0
      );
    end
  endgenerate

  // FUNCTIONAL UNITS
  wire [NCLS-1:0] res_valid;
  wire [NCLS*64-1:0] res_data;
  wire [NCLS*8-1:0] res_bits;
  wire [NCLS-1:0] res_vxsat;
  wire [4:0] res_fflags;
  wire [63:0] div_data;
  wire [63:0] fdiv_data;
  wire [4:0] fdiv_fflags;
  // Both units take a group every cycle, so their ready outputs are left open.
  /* verilator lint_off UNUSEDSIGNAL */
  wire muldiv_ready;
  wire fpu_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bv_alu u_alu (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (fu_valid[`BV_LCLS_INT]),
      .s_insn     (fu_insn[`BV_LCLS_INT*32+:32]),
      .s_sew      (fu_sew[`BV_LCLS_INT*3+:3]),
      .s_vxrm     (fu_rm[`BV_LCLS_INT*3+:2]),
      .s_scalar   (fu_scalar[`BV_LCLS_INT*64+:64]),
      .s_vs1      (fu_vs1[`BV_LCLS_INT*64+:64]),
      .s_vs2      (fu_vs2[`BV_LCLS_INT*64+:64]),
      .s_mask     (fu_mask[`BV_LCLS_INT*8+:8]),
      .s_active   (fu_active[`BV_LCLS_INT*8+:8]),
      .s_elem_base(fu_base[`BV_LCLS_INT*11+:11]),
      .m_valid    (res_valid[`BV_LCLS_INT]),
      .m_data     (res_data[`BV_LCLS_INT*64+:64]),
      .m_bits     (res_bits[`BV_LCLS_INT*8+:8]),
      .m_vxsat    (res_vxsat[`BV_LCLS_INT])
  );

  bv_muldiv u_muldiv (
      .clk     (clk),
      .rst     (rst),
      .s_valid (fu_valid[`BV_LCLS_MUL]),
      .s_ready (muldiv_ready),
      .s_insn  (fu_insn[`BV_LCLS_MUL*32+:32]),
      .s_sew   (fu_sew[`BV_LCLS_MUL*3+:3]),
      .s_vxrm  (fu_rm[`BV_LCLS_MUL*3+:2]),
      .s_scalar(fu_scalar[`BV_LCLS_MUL*64+:64]),
      .s_vs1   (fu_vs1[`BV_LCLS_MUL*64+:64]),
      .s_vs2   (fu_vs2[`BV_LCLS_MUL*64+:64]),
      .s_vd    (fu_old[`BV_LCLS_MUL*64+:64]),
      .s_mask  (fu_mask[`BV_LCLS_MUL*8+:8]),
      .s_active(fu_active[`BV_LCLS_MUL*8+:8]),
      .m_valid (res_valid[`BV_LCLS_MUL]),
      .m_data  (res_data[`BV_LCLS_MUL*64+:64]),
      .m_vxsat (res_vxsat[`BV_LCLS_MUL]),
      .m_div_data(div_data)
  );

  assign res_bits[`BV_LCLS_MUL*8+:8] = 8'd0;

  bv_fpu u_fpu (
      .clk     (clk),
      .rst     (rst),
      .s_valid (fu_valid[`BV_LCLS_FP]),
      .s_ready (fpu_ready),
      .s_insn  (fu_insn[`BV_LCLS_FP*32+:32]),
      .s_sew   (fu_sew[`BV_LCLS_FP*3+:3]),
      .s_frm   (fu_rm[`BV_LCLS_FP*3+:3]),
      .s_scalar(fu_scalar[`BV_LCLS_FP*64+:64]),
      .s_vs1   (fu_vs1[`BV_LCLS_FP*64+:64]),
      .s_vs2   (fu_vs2[`BV_LCLS_FP*64+:64]),
      .s_vd    (fu_old[`BV_LCLS_FP*64+:64]),
      .s_mask  (fu_mask[`BV_LCLS_FP*8+:8]),
      .s_active(fu_active[`BV_LCLS_FP*8+:8]),
      .m_valid (res_valid[`BV_LCLS_FP]),
      .m_data  (res_data[`BV_LCLS_FP*64+:64]),
      .m_bits  (res_bits[`BV_LCLS_FP*8+:8]),
      .m_fflags(res_fflags),
      .m_div_data(fdiv_data),
      .m_div_fflags(fdiv_fflags)
  );

  assign res_vxsat[`BV_LCLS_FP] = 1'b0;

  // RESULT ALIGNMENT
  // The old destination and the active elements travel beside each unit for its latency.
  wire [NCLS*64-1:0] merged;
  wire [ NCLS*8-1:0] res_active;
  reg  [NCLS*64-1:0] merged1_reg;
  reg  [NCLS*64-1:0] merged2_reg;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_align
      localparam LAT = (c == `BV_LCLS_INT) ? `BV_LAT_ALU : (c == `BV_LCLS_MUL) ? `BV_LAT_MUL : `BV_LAT_FMA;
      reg [63:0] old_reg   [0:LAT-1];
      reg [ 7:0] active_reg[0:LAT-1];
      reg [ 1:0] ewl_reg   [0:LAT-1];
      integer i;

      always @(posedge clk) begin
        old_reg[0]    <= fu_old[c*64+:64];
        active_reg[0] <= fu_active[c*8+:8];
        ewl_reg[0]    <= fu_ewl[c*2+:2];
        for (i = 1; i < LAT; i = i + 1) begin
          old_reg[i]    <= old_reg[i-1];
          active_reg[i] <= active_reg[i-1];
          ewl_reg[i]    <= ewl_reg[i-1];
        end
      end

      wire [63:0] keep_new = expand_elems(active_reg[LAT-1], ewl_reg[LAT-1]);
      assign merged[c*64+:64]   = (res_data[c*64+:64] & keep_new) | (old_reg[LAT-1] & ~keep_new);
      assign res_active[c*8+:8] = active_reg[LAT-1];

      // Results that wait for a write port
      always @(posedge clk) begin
        merged1_reg[c*64+:64] <= merged[c*64+:64];
        merged2_reg[c*64+:64] <= merged1_reg[c*64+:64];
      end
    end
  endgenerate

  // WRITEBACK
  integer wb;
  reg [63:0] late_old;
  reg [3:0] src;
  reg [1:0] cls;
  reg [`BV_LXW_W-1:0] xwr;

  always @(*) begin
    for (wb = 0; wb < 4; wb = wb + 1) begin
      src = wr_src[wb*4+:4];
      late_old = wr_old_en[wb] ? bank_data[wr_old_bank[wb*2+:2]*64+:64] : 64'd0;
      wr_go[wb] = wr_en[wb];
      wr_data[wb*64+:64] = 64'd0;
      wr_mask[wb*64+:64] = {64{1'b1}};
      cls = 2'd0;
      xwr = {`BV_LXW_W{1'b0}};
      if (src < `BV_WSRC_XWR) begin
        cls = src[1:0];
        case (wr_age[wb*2+:2])
          2'd1: wr_data[wb*64+:64] = merged1_reg[cls*64+:64];
          2'd2: wr_data[wb*64+:64] = merged2_reg[cls*64+:64];
          default: wr_data[wb*64+:64] = merged[cls*64+:64];
        endcase
      end else if (src < `BV_WSRC_LD) begin
        cls = src[1:0] - 2'd3;
        xwr = xwr_cmd[cls*`BV_LXW_W+:`BV_LXW_W];
        wr_go[wb] = wr_en[wb] & xwr[`BV_LXW_EN];
        wr_data[wb*64+:64] = (xwr[`BV_LXW_DATA] & xwr[`BV_LXW_NEW]) | (late_old & ~xwr[`BV_LXW_NEW]);
      end else if (src == `BV_WSRC_LD) begin
        wr_data[wb*64+:64] = ldw_cmd[`BV_LCW_DATA];
        wr_mask[wb*64+:64] = expand_bytes(ldw_cmd[`BV_LCW_STRB]);
      end else if (src == `BV_WSRC_PM) begin
        wr_data[wb*64+:64] = pmw_cmd[`BV_LCW_DATA];
        wr_mask[wb*64+:64] = expand_bytes(pmw_cmd[`BV_LCW_STRB]);
        // a permute write over the old register keeps its bytes outside the strobes
        if (wr_old_en[wb]) begin
          wr_data[wb*64+:64] = (pmw_cmd[`BV_LCW_DATA] & expand_bytes(pmw_cmd[`BV_LCW_STRB])) |
                               (late_old & ~expand_bytes(pmw_cmd[`BV_LCW_STRB]));
          wr_mask[wb*64+:64] = {64{1'b1}};
        end
      end else if (src == `BV_WSRC_DIV) begin
        wr_data[wb*64+:64] = div_data;
      end else if (src == `BV_WSRC_FDIV) begin
        wr_data[wb*64+:64] = fdiv_data;
      end else begin
        wr_data[wb*64+:64] = late_old;
      end
    end
  end

  // RETURN TO THE SEQUENCER
  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_ret
      assign m_ret[`BV_LRET_CLS_LSB+c*`BV_LRET_CLS_W+:`BV_LRET_CLS_W] = {
        res_vxsat[c] & res_valid[c], res_active[c*8+:8], res_bits[c*8+:8], res_data[c*64+:32]
      };
    end
  endgenerate

  assign m_ret[`BV_LRET_BANK_LSB+:256] = bank_data;
  assign m_ret[`BV_LRET_FFLAGS_LSB+:5] = res_fflags & {5{res_valid[`BV_LCLS_FP]}};
  assign m_ret[`BV_LRET_FDIV_FLAGS_LSB+:5] = fdiv_fflags;

endmodule
