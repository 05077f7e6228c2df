// Gather request stages: first strided address, unit addresses, fields, page table, coalescing.
`include "bv_defs.vh"

module bv_load_request #(
    parameter PA_W = 48
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_clear,
    input  wire                   s_kill_now,
    input  wire                   s_kill_back,
    input  wire                   s_init,
    input  wire                   s_init_indexed,
    input  wire [           10:0] s_first,
    input  wire                   s_start,
    input  wire                   s_running,
    input  wire                   s_indexed,
    input  wire [           63:0] s_base,
    input  wire [           63:0] s_stride,
    input  wire [            1:0] s_eew_log,
    input  wire [            1:0] s_idx_eew_log,
    input  wire [            2:0] s_fields,
    input  wire [           10:0] s_vstart,
    input  wire [           10:0] s_vl,
    input  wire [         1023:0] s_mask,
    input  wire [            1:0] s_gen,
    input  wire [           10:0] s_pass_front,
    input  wire                   s_pass_done,
    input  wire                   s_pass_fault,
    input  wire [           10:0] s_fault_unit,
    input  wire [            3:0] s_tab_valid,
    input  wire [4*(PA_W-12)-1:0] s_tab_vpn,
    input  wire [4*(PA_W-12)-1:0] s_tab_ppn,
    input  wire [            3:0] s_tab_mega,
    input  wire                   s_idx_valid,
    input  wire [            4:0] s_idx_group,
    input  wire [          255:0] s_idx_data,
    output wire                   m_rd_valid,
    input  wire                   m_rd_ready,
    output wire [       PA_W-1:0] m_rd_addr,
    output wire                   m_rd_two,
    output wire                   m_rd_half,
    output wire [     PA_W-6-1:0] m_rd_line,
    output wire                   m_rd_pending,
    input  wire                   s_ldchk_block,
    input  wire                   s_issue_ok,
    output wire                   m_elem_valid,
    input  wire                   m_elem_ready,
    output wire [           21:0] m_elem,
    output wire                   m_elem_push,
    output wire [           10:0] m_front,
    output wire                   m_quiet,
    output wire                   m_finished,
    output wire [            7:0] m_dest_group,
    output wire [           63:0] m_acc,
    output wire [           63:0] m_stride3,
    output wire                   m_setup_done
);

  localparam PPN_W = PA_W - 12;
  localparam LINE_W = PA_W - 6;
  localparam ENTRIES = 4;
  localparam ELEM_W = 22;
  localparam REQ_W = LINE_W + 2;

  integer e;

  // A 64-bit add as two 32-bit halves with the upper half selected by the carry, to keep
  // address adds inside one cycle.
  function [63:0] add64;
    input [63:0] a;
    input [63:0] b;
    reg [32:0] low;
    reg [31:0] high0;
    reg [31:0] high1;
    begin
      low   = {1'b0, a[31:0]} + {1'b0, b[31:0]};
      high0 = a[63:32] + b[63:32];
      high1 = a[63:32] + b[63:32] + 32'd1;
      add64 = {low[32] ? high1 : high0, low[31:0]};
    end
  endfunction

  // SETUP STATE
  reg [4:0] mul_left_reg;
  reg [31:0] half_low_reg;
  reg half_carry_reg;
  reg [31:0] acc_half_reg;
  reg acc_carry_reg;
  reg [31:0] half_low2_reg;
  reg half_carry2_reg;
  reg [63:0] product_reg;
  reg [10:0] mul_bits_reg;
  reg [63:0] acc_reg;
  reg [63:0] stride3_reg;

  // STAGES
  reg [10:0] g_unit_reg;
  reg [31:0] g_low_reg;  // strided address {g_high + g_carry, g_low}
  reg [31:0] g_high_reg;
  reg g_carry_reg;
  reg x_valid_reg;
  reg [10:0] x_unit_reg;
  reg [63:0] x_value_reg;  // index, or {g_high, g_low} of a strided unit
  reg x_carry_reg;
  reg h_valid_reg;
  reg [10:0] h_unit_reg;
  reg [31:0] h_low_reg;  // unit address {h_high + h_add + h_carry, h_low}
  reg [31:0] h_high_reg;
  reg [31:0] h_add_reg;
  reg h_carry_reg;
  reg u_valid_reg;
  reg [10:0] u_unit_reg;
  reg [63:0] u_base_reg;
  reg [2:0] u_field_reg;
  reg rb_valid_reg;
  reg [10:0] rb_unit_reg;
  reg [2:0] rb_field_reg;
  reg [63:0] rb_va_reg;
  reg rc_valid_reg;
  reg [10:0] rc_unit_reg;
  reg [2:0] rc_field_reg;
  reg [LINE_W-1:0] rc_line_reg;
  reg [5:0] rc_offset_reg;
  reg rc_same_reg;  // the element joins the open request
  reg open_valid_reg;  // the last request sent, which later elements may join
  reg [LINE_W-1:0] open_line_reg;
  reg open_half_reg;

  // SETUP
  // The first strided address, base + first x stride, is multiplied out one bit in two
  // cycles, low half then high half, and the last two cycles add the base and form
  // three times the stride.
  wire [63:0] shifted = {product_reg[62:0], 1'b0};
  wire [63:0] addend = mul_bits_reg[10] ? s_stride : 64'd0;
  wire [63:0] stride2 = {s_stride[62:0], 1'b0};
  wire [32:0] step_low = {1'b0, shifted[31:0]} + {1'b0, addend[31:0]};
  wire [32:0] acc_low = {1'b0, s_base[31:0]} + {1'b0, product_reg[31:0]};
  wire [32:0] stride3_low = {1'b0, s_stride[31:0]} + {1'b0, stride2[31:0]};

  always @(posedge clk) begin
    if (s_init) begin
      product_reg  <= 64'd0;
      mul_bits_reg <= s_first;
      mul_left_reg <= (s_init_indexed | (s_first == 11'd0)) ? 5'd2 : 5'd24;
    end else if (mul_left_reg != 5'd0) begin
      mul_left_reg <= mul_left_reg - 5'd1;
      if (mul_left_reg == 5'd1) begin
        acc_reg <= {s_base[63:32] + product_reg[63:32] + {31'd0, acc_carry_reg}, acc_half_reg};
        stride3_reg <= {s_stride[63:32] + stride2[63:32] + {31'd0, half_carry2_reg}, half_low2_reg};
      end else if (mul_left_reg[0]) begin
        product_reg  <= {shifted[63:32] + addend[63:32] + {31'd0, half_carry_reg}, half_low_reg};
        mul_bits_reg <= {mul_bits_reg[9:0], 1'b0};
      end
    end
  end

  // Each low half has its own register, so no state decode sits after the adders.
  always @(posedge clk) begin
    {half_carry_reg, half_low_reg} <= step_low;
    {acc_carry_reg, acc_half_reg} <= acc_low;
    {half_carry2_reg, half_low2_reg} <= stride3_low;
  end

  assign m_acc = acc_reg;
  assign m_stride3 = stride3_reg;
  assign m_setup_done = (mul_left_reg == 5'd0);

  // INDEX COPY
  // The request stages read the indices again after the pass, so every group is kept.
  wire [ 10:0] g_next;
  wire [ 12:0] g_next_byte = {2'd0, g_next} << s_idx_eew_log;
  wire [255:0] idx_ram_data;

  bv_ram_1r1w #(
      .DEPTH (64),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_index (
      .clk      (clk),
      .s_wr_en  (s_idx_valid),
      .s_wr_addr({1'b0, s_idx_group}),
      .s_wr_data(s_idx_data),
      .s_wr_mask({256{1'b1}}),
      .s_rd_en  (1'b1),
      .s_rd_addr({1'b0, g_next_byte[9:5]}),
      .m_rd_data(idx_ram_data)
  );

  // UNIT GENERATOR
  wire [  4:0] g_byte = g_unit_reg[4:0] << s_idx_eew_log;
  wire [319:0] idx_padded = {64'd0, idx_ram_data};
  wire [ 63:0] idx_raw = idx_padded[{1'b0, g_byte, 3'd0}+:64];
  reg  [ 63:0] idx_value;

  always @* begin
    case (s_idx_eew_log)
      2'd0: idx_value = {56'd0, idx_raw[7:0]};
      2'd1: idx_value = {48'd0, idx_raw[15:0]};
      2'd2: idx_value = {32'd0, idx_raw[31:0]};
      default: idx_value = idx_raw;
    endcase
  end

  wire u_free;
  wire h_free;
  wire x_free;
  wire g_avail = s_running & (g_unit_reg < s_pass_front) & (g_unit_reg < s_vl);
  wire g_active = (g_unit_reg >= s_vstart) & s_mask[g_unit_reg[9:0]];
  wire g_load = g_avail & g_active & x_free;
  wire g_step = g_load | (g_avail & ~g_active);
  assign g_next = g_step ? g_unit_reg + 11'd1 : g_unit_reg;

  // FIELD EMITTER
  wire rb_free;
  wire u_emit = u_valid_reg & rb_free;
  wire u_last = (u_field_reg == s_fields);
  assign u_free = ~u_valid_reg | (u_emit & u_last);
  wire h_move = h_valid_reg & u_free;
  assign h_free = ~h_valid_reg | h_move;
  wire x_move = x_valid_reg & h_free;
  assign x_free = ~x_valid_reg | x_move;

  // PAGE TABLE LOOKUP
  reg [PPN_W-1:0] rb_ppn;
  reg [PPN_W-1:0] entry_vpn;
  reg [PPN_W-1:0] entry_ppn;

  always @* begin
    rb_ppn = {PPN_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_vpn = s_tab_vpn[e*PPN_W+:PPN_W];
      entry_ppn = s_tab_ppn[e*PPN_W+:PPN_W];
      if (s_tab_valid[e] && (entry_vpn[PPN_W-1:9] == rb_va_reg[PA_W-1:21]) &&
          (s_tab_mega[e] || (entry_vpn[8:0] == rb_va_reg[20:12]))) begin
        rb_ppn = rb_ppn | (s_tab_mega[e] ? {entry_ppn[PPN_W-1:9], rb_va_reg[20:12]} : entry_ppn);
      end
    end
  end

  wire rc_free;
  wire rb_move = rb_valid_reg & rc_free;
  assign rb_free = ~rb_valid_reg | rb_move;
  assign m_front = rb_valid_reg ? rb_unit_reg : u_valid_reg ? u_unit_reg :
      h_valid_reg ? h_unit_reg : x_valid_reg ? x_unit_reg : g_unit_reg;

  // COALESCING
  // A request for one beat is queued with its first element, and consecutive elements in the
  // same half line join it for as long as they come. Joining needs no change to the request,
  // and the write side keeps the beat until the next request's first element, so a run of
  // any length costs one read and the element queue never waits on its own beats.
  wire elem_ready;
  wire req_ready;
  // The join test is made as an element enters the stage, against the request that will be
  // open then, to keep the line compare off the stage's ready chain.
  wire rc_same = rc_same_reg;
  wire rc_join = rc_valid_reg & rc_same & elem_ready;
  wire rc_open = rc_valid_reg & ~rc_same & elem_ready & req_ready;
  wire rc_move = rc_join | rc_open;
  assign rc_free = ~rc_valid_reg | rc_move;
  wire [LINE_W-1:0] rb_line = {rb_ppn, rb_va_reg[11:6]};
  wire [LINE_W-1:0] next_open_line = rc_open ? rc_line_reg : open_line_reg;
  wire next_open_half = rc_open ? rc_offset_reg[5] : open_half_reg;
  wire [12:0] rc_dest = {2'd0, rc_unit_reg} << s_eew_log;
  wire [ELEM_W-1:0] elem_in = {
    s_gen, rc_open, rc_offset_reg, rc_dest[9:5], rc_dest[4:0], rc_field_reg
  };
  wire [REQ_W-1:0] req_in = {rc_line_reg, 1'b0, rc_offset_reg[5]};
  wire [6:0] elem_count;

  bv_fifo #(
      .WIDTH  (ELEM_W),
      .DEPTH  (64),
      .DEPTH_W(6)
  ) u_elems (
      .clk    (clk),
      .rst    (rst | s_kill_back),
      .s_valid(rc_move),
      .s_ready(elem_ready),
      .s_data (elem_in),
      .m_valid(m_elem_valid),
      .m_ready(m_elem_ready),
      .m_data (m_elem),
      .m_count(elem_count)
  );

  wire req_valid;
  wire [REQ_W-1:0] req_head;
  wire [2:0] req_count;

  bv_fifo #(
      .WIDTH  (REQ_W),
      .DEPTH  (4),
      .DEPTH_W(2)
  ) u_reqs (
      .clk    (clk),
      .rst    (rst | s_kill_now),
      .s_valid(rc_open),
      .s_ready(req_ready),
      .s_data (req_in),
      .m_valid(req_valid),
      .m_ready(m_rd_valid & m_rd_ready),
      .m_data (req_head),
      .m_count(req_count)
  );

  assign m_elem_push = rc_move;

  // READ ISSUE
  wire [LINE_W-1:0] req_line = req_head[REQ_W-1:2];
  wire req_two = req_head[1];
  wire req_half = req_head[0];

  assign m_rd_valid = req_valid & ~s_ldchk_block & s_issue_ok;
  assign m_rd_addr = {req_line, ~req_two & req_half, 5'd0};
  assign m_rd_two = req_two;
  assign m_rd_half = req_half;
  assign m_rd_line = req_line;
  assign m_rd_pending = req_valid;

  // PROGRESS
  wire [12:0] g_dest = {2'd0, g_unit_reg} << s_eew_log;
  assign m_quiet = ~x_valid_reg & ~h_valid_reg & ~u_valid_reg & ~rb_valid_reg & ~rc_valid_reg;
  assign m_finished = s_pass_done & m_quiet & ((g_unit_reg >= s_vl) |
                                               (s_pass_fault & (g_unit_reg >= s_fault_unit)));
  assign m_dest_group = g_dest[12:5];

  // STAGE VALIDS
  always @(posedge clk) begin
    if (s_clear) begin
      x_valid_reg <= 1'b0;
      h_valid_reg <= 1'b0;
      u_valid_reg <= 1'b0;
      rb_valid_reg <= 1'b0;
      rc_valid_reg <= 1'b0;
      rc_same_reg <= 1'b0;
      open_valid_reg <= 1'b0;
    end else begin
      if (g_load) begin
        x_valid_reg <= 1'b1;
      end else if (x_move) begin
        x_valid_reg <= 1'b0;
      end
      if (x_move) begin
        h_valid_reg <= 1'b1;
      end else if (h_move) begin
        h_valid_reg <= 1'b0;
      end
      if (h_move) begin
        u_valid_reg <= 1'b1;
      end else if (u_emit & u_last) begin
        u_valid_reg <= 1'b0;
      end
      if (u_emit) begin
        rb_valid_reg <= 1'b1;
      end else if (rb_move) begin
        rb_valid_reg <= 1'b0;
      end
      if (rb_move) begin
        rc_valid_reg <= 1'b1;
      end else if (rc_move) begin
        rc_valid_reg <= 1'b0;
      end
      if (rb_move) begin
        rc_same_reg <= (open_valid_reg | rc_open) & (rb_line == next_open_line) &
            (rb_va_reg[5] == next_open_half);
      end
      if (rc_open) begin
        open_valid_reg <= 1'b1;
      end
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    if (s_init) begin
      g_unit_reg <= s_first;
    end else if (g_step) begin
      g_unit_reg <= g_unit_reg + 11'd1;
      {g_carry_reg, g_low_reg} <= {1'b0, g_low_reg} + {1'b0, s_stride[31:0]};
      g_high_reg <= g_high_reg + s_stride[63:32] + {31'd0, g_carry_reg};
    end
    if (s_start) begin
      g_low_reg   <= acc_reg[31:0];
      g_high_reg  <= acc_reg[63:32];
      g_carry_reg <= 1'b0;
    end
    if (g_load) begin
      x_unit_reg  <= g_unit_reg;
      x_value_reg <= s_indexed ? idx_value : {g_high_reg, g_low_reg};
      x_carry_reg <= g_carry_reg;
    end
    if (x_move) begin
      h_unit_reg <= x_unit_reg;
      {h_carry_reg, h_low_reg} <= s_indexed ?
          {1'b0, s_base[31:0]} + {1'b0, x_value_reg[31:0]} : {1'b0, x_value_reg[31:0]};
      h_high_reg <= s_indexed ? s_base[63:32] : x_value_reg[63:32];
      h_add_reg <= s_indexed ? x_value_reg[63:32] : {31'd0, x_carry_reg};
    end
    if (h_move) begin
      u_unit_reg  <= h_unit_reg;
      u_base_reg  <= {h_high_reg + h_add_reg + {31'd0, h_carry_reg}, h_low_reg};
      u_field_reg <= 3'd0;
    end else if (u_emit) begin
      u_field_reg <= u_field_reg + 3'd1;
    end
    if (u_emit) begin
      rb_unit_reg  <= u_unit_reg;
      rb_field_reg <= u_field_reg;
      rb_va_reg    <= add64(u_base_reg, {61'd0, u_field_reg} << s_eew_log);
    end
    if (rb_move) begin
      rc_unit_reg   <= rb_unit_reg;
      rc_field_reg  <= rb_field_reg;
      rc_line_reg   <= rb_line;
      rc_offset_reg <= rb_va_reg[5:0];
    end
    if (rc_open) begin
      open_line_reg <= rc_line_reg;
      open_half_reg <= rc_offset_reg[5];
    end
  end

  // Address bits that the page table or field already cover.
  wire unused = &{rb_va_reg[63:PA_W], elem_count, req_count, g_next_byte[12:10],
                  g_next_byte[4:0], rc_dest[12:10], g_dest[4:0], 1'b0};

endmodule
