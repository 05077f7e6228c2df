// AXI4 master with in-order read return and ordered writes of one beat or one line.
`include "bv_defs.vh"

module bv_axi #(
    parameter PA_W = 48
) (
    input wire clk,
    input wire rst,
    input wire s_kill,
    input wire [31:0] s_kill_mask,
    input wire s_rd_valid,
    output wire s_rd_ready,
    input wire [PA_W-1:0] s_rd_addr,
    input wire s_rd_two,
    input wire [4:0] s_rd_rob,
    output wire m_rd_valid,
    input wire m_rd_ready,
    output wire [255:0] m_rd_data,
    input wire s_wr_valid,
    output wire s_wr_ready,
    input wire [PA_W-1:0] s_wr_addr,
    input wire [255:0] s_wr_data,
    input wire [31:0] s_wr_strb,
    input wire [4:0] s_wr_tag,
    input wire s_wr_two,
    output wire m_wr_done_valid,
    output wire [4:0] m_wr_done_tag,
    output wire m_wr_done_two,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [5:0] m_axi_arid,
    output wire [PA_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire [3:0] m_axi_arqos,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [5:0] m_axi_rid,
    input wire [255:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [3:0] m_axi_awid,
    output wire [PA_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire [3:0] m_axi_awqos,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire [255:0] m_axi_wdata,
    output wire [31:0] m_axi_wstrb,
    output wire m_axi_wlast,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    input wire [3:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    output wire m_idle
);

  localparam RIDS = `BV_READ_IDS;
  localparam RID_W = `BV_AXI_RID_W;
  localparam WIDS = `BV_WRITE_IDS;
  localparam WID_W = `BV_AXI_WID_W;
  localparam BEAT_W = PA_W - `BV_BEAT_BITS;

  // RUN ENABLE
  // Nothing is accepted while reset is asserted or in the cycle after it. The
  // AXI valids are also gated by reset itself, so they are low from the first
  // reset cycle whatever the start state.
  reg run_reg;

  always @(posedge clk) begin
    if (rst) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  // READ ID TABLE
  reg [RIDS-1:0] rd_busy_reg;
  reg [RIDS-1:0] rd_killed_reg;
  reg [RIDS-1:0] rd_two_reg;
  reg [RIDS-1:0] rd_got0_reg;  // first beat arrived
  reg [RIDS-1:0] rd_got_all_reg;  // last beat arrived
  reg [RIDS-1:0] rd_queued_reg;  // order has not passed it yet
  reg [4:0] rd_rob_reg[0:RIDS-1];

  // per-ID kill this cycle
  reg [RIDS-1:0] rd_kill_now;
  integer i;

  always @(*) begin
    for (i = 0; i < RIDS; i = i + 1) begin
      rd_kill_now[i] = s_kill & s_kill_mask[rd_rob_reg[i]];
    end
  end

  wire [RIDS-1:0] rd_dead = rd_killed_reg | rd_kill_now;

  // free read ID, lowest first
  reg [RID_W-1:0] rd_free_id;
  reg rd_free_any;

  always @(*) begin
    rd_free_id  = {RID_W{1'b0}};
    rd_free_any = 1'b0;
    for (i = RIDS - 1; i >= 0; i = i - 1) begin
      if (!rd_busy_reg[i]) begin
        rd_free_id  = i[RID_W-1:0];
        rd_free_any = 1'b1;
      end
    end
  end

  // AR REGISTER
  reg ar_valid_reg;
  reg [RID_W-1:0] ar_id_reg;
  reg [PA_W-1:0] ar_addr_reg;
  reg ar_two_reg;

  wire ar_free = ~ar_valid_reg | m_axi_arready;
  wire order_ready;
  assign s_rd_ready = run_reg & ~rst & rd_free_any & ar_free & order_ready;
  wire rd_accept = s_rd_valid & s_rd_ready;

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_free) begin
      ar_valid_reg <= rd_accept;
    end
  end

  always @(posedge clk) begin
    if (rd_accept) begin
      ar_id_reg <= rd_free_id;
      ar_two_reg <= s_rd_two;
      ar_addr_reg <= s_rd_two ?
          {s_rd_addr[PA_W-1:`BV_LINE_BITS], {`BV_LINE_BITS{1'b0}}} :
          {s_rd_addr[PA_W-1:`BV_BEAT_BITS], {`BV_BEAT_BITS{1'b0}}};
    end
  end

  assign m_axi_arvalid = ar_valid_reg & ~rst;
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = {7'd0, ar_two_reg};
  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'd0;

  // REQUEST ORDER
  wire order_valid;
  wire [RID_W-1:0] order_id;
  wire order_pop;
  wire [RID_W:0] order_count;

  bv_fifo #(
      .WIDTH  (RID_W),
      .DEPTH  (RIDS),
      .DEPTH_W(RID_W)
  ) u_order (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rd_accept),
      .s_ready(order_ready),
      .s_data (rd_free_id),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (order_id),
      .m_count(order_count)
  );

  // R CHANNEL
  // RRESP is ignored because the L2 is main memory and has no error to report.
  assign m_axi_rready = run_reg & ~rst;
  wire r_fire = m_axi_rvalid & m_axi_rready & rd_busy_reg[m_axi_rid];
  wire r_beat = rd_got0_reg[m_axi_rid];
  wire r_last = ~rd_two_reg[m_axi_rid] | r_beat;
  wire r_keep = r_fire & ~rd_dead[m_axi_rid];

  // READ BUFFER
  // Slot number equals read ID, two words per slot.
  wire ram_rd_en;
  wire [RID_W:0] ram_rd_addr;

  bv_ram_1r1w #(
      .DEPTH (2 * RIDS),
      .WIDTH (`BV_AXI_DATA_W),
      .ADDR_W(RID_W + 1)
  ) u_buffer (
      .clk      (clk),
      .s_wr_en  (r_keep),
      .s_wr_addr({m_axi_rid, r_beat}),
      .s_wr_data(m_axi_rdata),
      .s_wr_mask({`BV_AXI_DATA_W{1'b1}}),
      .s_rd_en  (ram_rd_en),
      .s_rd_addr(ram_rd_addr),
      .m_rd_data(m_rd_data)
  );

  // DELIVERY
  // The output register names the buffer word on the RAM output. While the
  // load unit stalls, the same word is read again, so the data stays put.
  reg out_valid_reg;
  reg [RID_W-1:0] out_id_reg;
  reg out_beat_reg;
  reg head_beat_reg;

  // A beat is withheld in its own kill cycle, because the load unit cannot
  // tell which request a beat belongs to.
  wire out_dead = rd_dead[out_id_reg];
  assign m_rd_valid = out_valid_reg & ~out_dead;
  wire out_take = m_rd_valid & m_rd_ready;
  wire out_last = out_take & (~rd_two_reg[out_id_reg] | out_beat_reg);
  wire out_drop = out_valid_reg & out_dead;
  wire out_free = ~out_valid_reg | out_take | out_drop;

  wire head_dead = order_valid & rd_dead[order_id];
  wire head_ready = order_valid & ~rd_dead[order_id] &
      (head_beat_reg ? rd_got_all_reg[order_id] : rd_got0_reg[order_id]);
  wire head_issue = head_ready & out_free;
  wire head_is_last = ~rd_two_reg[order_id] | head_beat_reg;
  assign order_pop   = head_dead | (head_issue & head_is_last);

  assign ram_rd_en   = 1'b1;
  assign ram_rd_addr = out_free ? {order_id, head_beat_reg} : {out_id_reg, out_beat_reg};

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      head_beat_reg <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_reg <= head_issue;
      end
      if (order_pop) begin
        head_beat_reg <= 1'b0;
      end else if (head_issue) begin
        head_beat_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_free & head_issue) begin
      out_id_reg   <= order_id;
      out_beat_reg <= head_beat_reg;
    end
  end

  // READ ID STATE
  wire [RIDS-1:0] one_id = {{(RIDS - 1) {1'b0}}, 1'b1};
  wire [RIDS-1:0] alloc_hot = rd_accept ? (one_id << rd_free_id) : {RIDS{1'b0}};
  wire [RIDS-1:0] beat_hot = r_fire ? (one_id << m_axi_rid) : {RIDS{1'b0}};
  wire [RIDS-1:0] head_hot = head_dead ? (one_id << order_id) : {RIDS{1'b0}};
  wire [RIDS-1:0] out_hot = (out_drop | out_last) ? (one_id << out_id_reg) : {RIDS{1'b0}};

  // A killed ID stays busy until its last beat has arrived and the order
  // has passed it, because the late beat would land in a reused slot.
  always @(posedge clk) begin
    if (rst) begin
      rd_busy_reg    <= {RIDS{1'b0}};
      rd_killed_reg  <= {RIDS{1'b0}};
      rd_got0_reg    <= {RIDS{1'b0}};
      rd_got_all_reg <= {RIDS{1'b0}};
      rd_queued_reg  <= {RIDS{1'b0}};
    end else begin
      for (i = 0; i < RIDS; i = i + 1) begin
        if (alloc_hot[i]) begin
          rd_busy_reg[i]    <= 1'b1;
          rd_killed_reg[i]  <= s_kill & s_kill_mask[s_rd_rob];
          rd_got0_reg[i]    <= 1'b0;
          rd_got_all_reg[i] <= 1'b0;
          rd_queued_reg[i]  <= 1'b1;
        end else if (rd_busy_reg[i]) begin
          if (rd_kill_now[i]) begin
            rd_killed_reg[i] <= 1'b1;
          end
          if (beat_hot[i]) begin
            rd_got0_reg[i] <= 1'b1;
            if (r_last) begin
              rd_got_all_reg[i] <= 1'b1;
            end
          end
          if (head_hot[i] || out_hot[i]) begin
            rd_queued_reg[i] <= 1'b0;
          end
          if (rd_got_all_reg[i] && !rd_queued_reg[i]) begin
            rd_busy_reg[i] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rd_accept) begin
      rd_rob_reg[rd_free_id] <= s_rd_rob;
      rd_two_reg[rd_free_id] <= s_rd_two;
    end
  end

  // WRITE ID TABLE
  // A write is one beat, or a whole line sent as two beats when s_wr_two marks its first
  // beat. The second beat of a line follows as the next accepted write and takes no ID.
  reg [WIDS-1:0] wr_busy_reg;
  reg [WIDS-1:0] wr_two_reg;
  reg [BEAT_W-1:0] wr_beat_reg[0:WIDS-1];
  reg [4:0] wr_tag_reg[0:WIDS-1];
  reg w_second_reg;  // the next write is the second beat of a line

  reg [WID_W-1:0] wr_free_id;
  reg wr_free_any;
  reg wr_hold;

  always @(*) begin
    wr_free_id  = {WID_W{1'b0}};
    wr_free_any = 1'b0;
    wr_hold     = 1'b0;
    for (i = WIDS - 1; i >= 0; i = i - 1) begin
      if (!wr_busy_reg[i]) begin
        wr_free_id  = i[WID_W-1:0];
        wr_free_any = 1'b1;
      end
      if (wr_busy_reg[i] &&
          wr_beat_reg[i][BEAT_W-1:1] == s_wr_addr[PA_W-1:`BV_LINE_BITS] &&
          (wr_two_reg[i] || s_wr_two ||
           wr_beat_reg[i][0] == s_wr_addr[`BV_BEAT_BITS])) begin
        wr_hold = 1'b1;
      end
    end
  end

  // AW AND W REGISTERS
  // AWVALID and WVALID rise in the same cycle for every write, and the next
  // write waits until both have been taken. The second beat of a line needs
  // only the W register.
  reg aw_valid_reg;
  reg w_valid_reg;
  reg [WID_W-1:0] aw_id_reg;
  reg [PA_W-1:0] aw_addr_reg;
  reg aw_two_reg;
  reg [255:0] w_data_reg;
  reg [31:0] w_strb_reg;
  reg w_last_reg;

  wire aw_free = ~aw_valid_reg | m_axi_awready;
  wire w_free = ~w_valid_reg | m_axi_wready;
  wire wr_first_ready = ~w_second_reg & wr_free_any & ~wr_hold & aw_free & w_free;
  assign s_wr_ready = run_reg & ~rst & (wr_first_ready | (w_second_reg & w_free));
  wire wr_accept = s_wr_valid & s_wr_ready & ~w_second_reg;
  wire wr_second = s_wr_valid & s_wr_ready & w_second_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_valid_reg <= 1'b0;
      w_valid_reg  <= 1'b0;
      w_second_reg <= 1'b0;
    end else begin
      if (aw_free) begin
        aw_valid_reg <= wr_accept;
      end
      if (w_free) begin
        w_valid_reg <= wr_accept | wr_second;
      end
      if (wr_accept & s_wr_two) begin
        w_second_reg <= 1'b1;
      end else if (wr_second) begin
        w_second_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_accept) begin
      aw_id_reg   <= wr_free_id;
      aw_two_reg  <= s_wr_two;
      aw_addr_reg <= s_wr_two ?
          {s_wr_addr[PA_W-1:`BV_LINE_BITS], {`BV_LINE_BITS{1'b0}}} :
          {s_wr_addr[PA_W-1:`BV_BEAT_BITS], {`BV_BEAT_BITS{1'b0}}};
    end
    if (wr_accept | wr_second) begin
      w_data_reg <= s_wr_data;
      w_strb_reg <= s_wr_strb;
      w_last_reg <= ~(wr_accept & s_wr_two);
    end
  end

  assign m_axi_awvalid = aw_valid_reg & ~rst;
  assign m_axi_awid    = aw_id_reg;
  assign m_axi_awaddr  = aw_addr_reg;
  assign m_axi_awlen   = {7'd0, aw_two_reg};
  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_wvalid  = w_valid_reg & ~rst;
  assign m_axi_wdata   = w_data_reg;
  assign m_axi_wstrb   = w_strb_reg;
  assign m_axi_wlast   = w_last_reg;

  // B CHANNEL
  // BRESP is ignored for the same reason as RRESP.
  assign m_axi_bready = run_reg & ~rst;
  wire b_fire = m_axi_bvalid & m_axi_bready & wr_busy_reg[m_axi_bid];

  reg done_valid_reg;
  reg [4:0] done_tag_reg;
  reg done_two_reg;

  wire [WIDS-1:0] one_wid = {{(WIDS - 1) {1'b0}}, 1'b1};
  wire [WIDS-1:0] wr_alloc_hot = wr_accept ? (one_wid << wr_free_id) : {WIDS{1'b0}};
  wire [WIDS-1:0] b_hot = b_fire ? (one_wid << m_axi_bid) : {WIDS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      wr_busy_reg    <= {WIDS{1'b0}};
      done_valid_reg <= 1'b0;
    end else begin
      for (i = 0; i < WIDS; i = i + 1) begin
        if (wr_alloc_hot[i]) begin
          wr_busy_reg[i] <= 1'b1;
        end else if (b_hot[i]) begin
          wr_busy_reg[i] <= 1'b0;
        end
      end
      done_valid_reg <= b_fire;
    end
  end

  always @(posedge clk) begin
    if (wr_accept) begin
      wr_beat_reg[wr_free_id] <= s_wr_addr[PA_W-1:`BV_BEAT_BITS];
      wr_tag_reg[wr_free_id]  <= s_wr_tag;
      wr_two_reg[wr_free_id]  <= s_wr_two;
    end
    if (b_fire) begin
      done_tag_reg <= wr_tag_reg[m_axi_bid];
      done_two_reg <= wr_two_reg[m_axi_bid];
    end
  end

  assign m_wr_done_valid = done_valid_reg;
  assign m_wr_done_tag   = done_tag_reg;
  assign m_wr_done_two   = done_two_reg;

  wire unused_inputs = ^{m_axi_rresp, m_axi_rlast, m_axi_bresp, order_count, s_rd_addr[4:0], s_wr_addr[4:0]};

  // IDLE
  assign m_idle = ~(|rd_busy_reg) & ~(|wr_busy_reg) & ~ar_valid_reg & ~aw_valid_reg &
      ~w_valid_reg & ~w_second_reg & ~done_valid_reg;

endmodule
