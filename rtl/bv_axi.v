// AXI4 master with in-order read return, same-ID ordering of overlapping writes and bus errors.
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
    input wire s_wr_ordered,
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
    output wire m_error_valid,
    output wire m_error_write,
    output wire [PA_W-1:0] m_error_addr,
    output wire [7:0] m_error_count,
    input wire s_error_clear,
    output wire m_idle
);

  localparam RIDS = `BV_READ_IDS;
  localparam RID_W = `BV_AXI_RID_W;
  localparam WIDS = `BV_WRITE_IDS;
  localparam WID_W = `BV_AXI_WID_W;
  localparam BEAT_W = PA_W - `BV_BEAT_BITS;
  localparam WSLOTS = `BV_WRITE_IDS;
  localparam SLOT_W = `BV_AXI_WID_W;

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
  reg [RIDS-1:0] rd_error_reg;  // an earlier beat carried an error
  reg [4:0] rd_rob_reg[0:RIDS-1];

  // KILL
  // The broadcast is registered, and the copy only marks the IDs it hits and one taken in that
  // cycle. Delivery and the buffer writes read the marks, so a beat of a killed read can still
  // be handed over in the broadcast cycle and the one after it.
  reg kill_reg;
  reg [31:0] kill_mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      kill_reg <= 1'b0;
    end else begin
      kill_reg <= s_kill;
    end
    kill_mask_reg <= s_kill_mask;
  end

  reg [RIDS-1:0] rd_kill_now;
  integer i;
  integer j;

  always @(*) begin
    for (i = 0; i < RIDS; i = i + 1) begin
      rd_kill_now[i] = kill_reg & kill_mask_reg[rd_rob_reg[i]];
    end
  end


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
  assign m_axi_rready = run_reg & ~rst;
  wire r_fire = m_axi_rvalid & m_axi_rready & rd_busy_reg[m_axi_rid];
  wire r_beat = rd_got0_reg[m_axi_rid];
  wire r_last = ~rd_two_reg[m_axi_rid] | r_beat;
  wire r_keep = r_fire & ~rd_killed_reg[m_axi_rid];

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

  wire out_dead = rd_killed_reg[out_id_reg];
  assign m_rd_valid = out_valid_reg & ~out_dead;
  wire out_take = m_rd_valid & m_rd_ready;
  wire out_last = out_take & (~rd_two_reg[out_id_reg] | out_beat_reg);
  wire out_drop = out_valid_reg & out_dead;
  wire out_free = ~out_valid_reg | out_take | out_drop;

  wire head_dead = order_valid & rd_killed_reg[order_id];
  wire head_ready = order_valid & ~rd_killed_reg[order_id] &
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
      rd_error_reg   <= {RIDS{1'b0}};
    end else begin
      for (i = 0; i < RIDS; i = i + 1) begin
        if (alloc_hot[i]) begin
          rd_busy_reg[i]    <= 1'b1;
          rd_killed_reg[i]  <= kill_reg & kill_mask_reg[s_rd_rob];
          rd_got0_reg[i]    <= 1'b0;
          rd_got_all_reg[i] <= 1'b0;
          rd_queued_reg[i]  <= 1'b1;
          rd_error_reg[i]   <= 1'b0;
        end else if (rd_busy_reg[i]) begin
          if (rd_kill_now[i]) begin
            rd_killed_reg[i] <= 1'b1;
          end
          if (beat_hot[i]) begin
            rd_got0_reg[i]  <= 1'b1;
            rd_error_reg[i] <= rd_error_reg[i] | m_axi_rresp[1];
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

  // WRITE SLOTS
  // A write is one beat, or a whole line sent as two beats when s_wr_two marks its first
  // beat. The second beat of a line follows as the next accepted write and takes no slot.
  // Each slot holds one write awaiting its B response, with its AXI ID and its place among
  // the pending writes of that ID, so B responses of one ID retire slots in issue order.
  reg [WSLOTS-1:0] wr_busy_reg;
  reg [WSLOTS-1:0] wr_two_reg;
  reg [WID_W-1:0] wr_id_reg[0:WSLOTS-1];
  reg [SLOT_W-1:0] wr_place_reg[0:WSLOTS-1];  // 0 for the oldest write of its ID
  reg [BEAT_W-1:0] wr_beat_reg[0:WSLOTS-1];
  reg [4:0] wr_tag_reg[0:WSLOTS-1];
  reg [63:0] wr_bytes_reg[0:WSLOTS-1];  // bytes of the line that the write changes
  reg [SLOT_W-1:0] last_slot_reg;  // slot of the last write accepted
  reg [SLOT_W:0] id_count_reg[0:WIDS-1];  // pending writes per ID
  reg w_second_reg;  // the next write is the second beat of a line

  // ordered indexed store that owns an ID
  // A chain ends at the next write of another store and lapses once its ID has no write
  // pending. Tags are ROB indices that come back when the ROB wraps, and a chain left standing
  // would pull a later store with the same tag onto an ID busy with unrelated writes.
  reg chain_valid_reg;  // the last write accepted was ordered
  reg [4:0] chain_tag_reg;
  reg [WID_W-1:0] chain_id_reg;

  // slot and ID views of the table
  reg [WIDS-1:0] id_busy;
  reg [WSLOTS-1:0] on_id[0:WIDS-1];
  reg [SLOT_W-1:0] wr_free_slot;
  reg wr_free_any;
  reg [WID_W-1:0] wr_free_id;

  always @(*) begin
    for (i = 0; i < WIDS; i = i + 1) begin
      id_busy[i] = (id_count_reg[i] != {(SLOT_W + 1) {1'b0}});
      for (j = 0; j < WSLOTS; j = j + 1) begin
        on_id[i][j] = wr_busy_reg[j] & (wr_id_reg[j] == i[WID_W-1:0]);
      end
    end
    wr_free_slot = {SLOT_W{1'b0}};
    wr_free_any  = 1'b0;
    for (i = WSLOTS - 1; i >= 0; i = i - 1) begin
      if (!wr_busy_reg[i]) begin
        wr_free_slot = i[SLOT_W-1:0];
        wr_free_any  = 1'b1;
      end
    end
    wr_free_id = {WID_W{1'b0}};
    for (i = WIDS - 1; i >= 0; i = i - 1) begin
      if (!id_busy[i]) begin
        wr_free_id = i[WID_W-1:0];
      end
    end
  end

  // OVERLAP AND ID CHOICE
  // Writes overlap when they change a common byte. The second beat of a line write counts
  // as every byte of its half until its strobes arrive with it.
  wire [63:0] new_bytes = s_wr_two ? {32'hffff_ffff, s_wr_strb} :
      s_wr_addr[`BV_BEAT_BITS] ? {s_wr_strb, 32'd0} : {32'd0, s_wr_strb};
  reg [WSLOTS-1:0] overlap_slot;
  reg [WIDS-1:0] overlap_id;
  reg [WID_W-1:0] overlap_one;

  always @(*) begin
    for (j = 0; j < WSLOTS; j = j + 1) begin
      overlap_slot[j] = wr_busy_reg[j] &
          (wr_beat_reg[j][BEAT_W-1:1] == s_wr_addr[PA_W-1:`BV_LINE_BITS]) &
          (|(wr_bytes_reg[j] & new_bytes));
    end
    overlap_one = {WID_W{1'b0}};
    for (i = 0; i < WIDS; i = i + 1) begin
      overlap_id[i] = |(overlap_slot & on_id[i]);
      if (overlap_id[i]) begin
        overlap_one = overlap_one | i[WID_W-1:0];
      end
    end
  end

  wire [WIDS-1:0] one_wid = {{(WIDS - 1) {1'b0}}, 1'b1};
  wire overlap_any = |overlap_id;
  wire overlap_many = |(overlap_id & (overlap_id - one_wid));
  wire chain_live = s_wr_ordered & chain_valid_reg & (chain_tag_reg == s_wr_tag) &
      id_busy[chain_id_reg];
  wire [WIDS-1:0] chain_hot = one_wid << chain_id_reg;
  wire chain_clash = |(overlap_id & ~chain_hot);

  wire wr_hold = chain_live ? chain_clash : overlap_many;
  wire [WID_W-1:0] wr_target = chain_live ? chain_id_reg : overlap_any ? overlap_one : wr_free_id;

  // The place of the new write is picked one-hot, from counts that already take this
  // cycle's B response into account, to keep the address compare off a subtract.
  wire [WIDS-1:0] free_hot = one_wid << wr_free_id;
  wire [WIDS-1:0] target_hot = chain_live ? chain_hot : overlap_any ? overlap_id : free_hot;
  reg [SLOT_W:0] place_if_chosen[0:WIDS-1];
  reg [SLOT_W-1:0] target_place;

  always @(*) begin
    target_place = {SLOT_W{1'b0}};
    for (i = 0; i < WIDS; i = i + 1) begin
      place_if_chosen[i] = id_count_reg[i] -
          {{SLOT_W{1'b0}}, m_axi_bvalid & m_axi_bready & id_busy[i] &
                           (m_axi_bid == i[WID_W-1:0])};
      if (target_hot[i]) begin
        target_place = target_place | place_if_chosen[i][SLOT_W-1:0];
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
    if (aw_free) begin
      aw_id_reg <= wr_target;
      aw_two_reg <= s_wr_two;
      aw_addr_reg <= s_wr_two ?
          {s_wr_addr[PA_W-1:`BV_LINE_BITS], {`BV_LINE_BITS{1'b0}}} :
          {s_wr_addr[PA_W-1:`BV_BEAT_BITS], {`BV_BEAT_BITS{1'b0}}};
    end
    if (w_free) begin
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
  assign m_axi_bready = run_reg & ~rst;
  wire b_fire = m_axi_bvalid & m_axi_bready & id_busy[m_axi_bid];

  // the oldest pending write of the answered ID
  reg [WSLOTS-1:0] b_slot_hot;
  reg [4:0] b_tag;
  reg b_two;
  reg [BEAT_W-1:0] b_beat;

  always @(*) begin
    b_tag  = 5'd0;
    b_two  = 1'b0;
    b_beat = {BEAT_W{1'b0}};
    for (j = 0; j < WSLOTS; j = j + 1) begin
      b_slot_hot[j] = b_fire & on_id[m_axi_bid][j] & (wr_place_reg[j] == {SLOT_W{1'b0}});
      if (b_slot_hot[j]) begin
        b_tag  = b_tag | wr_tag_reg[j];
        b_two  = b_two | wr_two_reg[j];
        b_beat = b_beat | wr_beat_reg[j];
      end
    end
  end

  // SLOT STATE
  wire [WSLOTS-1:0] one_slot = {{(WSLOTS - 1) {1'b0}}, 1'b1};
  wire [WSLOTS-1:0] alloc_slot_hot = wr_accept ? (one_slot << wr_free_slot) : {WSLOTS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      wr_busy_reg     <= {WSLOTS{1'b0}};
      chain_valid_reg <= 1'b0;
      for (i = 0; i < WIDS; i = i + 1) begin
        id_count_reg[i] <= {(SLOT_W + 1) {1'b0}};
      end
    end else begin
      for (j = 0; j < WSLOTS; j = j + 1) begin
        if (alloc_slot_hot[j]) begin
          wr_busy_reg[j] <= 1'b1;
        end else if (b_slot_hot[j]) begin
          wr_busy_reg[j] <= 1'b0;
        end
      end
      for (i = 0; i < WIDS; i = i + 1) begin
        if ((wr_accept && target_hot[i]) && !(b_fire && m_axi_bid == i[WID_W-1:0])) begin
          id_count_reg[i] <= id_count_reg[i] + 1'b1;
        end else if (!(wr_accept && target_hot[i]) && (b_fire && m_axi_bid == i[WID_W-1:0])) begin
          id_count_reg[i] <= id_count_reg[i] - 1'b1;
        end
      end
      if (wr_accept) begin
        chain_valid_reg <= s_wr_ordered;
      end
    end
  end

  // A free slot takes the offered write in every cycle, and only the busy bit waits for the
  // accept, which arrives late and would otherwise enable every field of every slot.
  always @(posedge clk) begin
    for (j = 0; j < WSLOTS; j = j + 1) begin
      if (!wr_busy_reg[j]) begin
        wr_id_reg[j]    <= wr_target;
        wr_place_reg[j] <= target_place;
        wr_beat_reg[j]  <= s_wr_addr[PA_W-1:`BV_BEAT_BITS];
        wr_tag_reg[j]   <= s_wr_tag;
        wr_two_reg[j]   <= s_wr_two;
        wr_bytes_reg[j] <= new_bytes;
      end else begin
        if (b_fire && on_id[m_axi_bid][j] && !b_slot_hot[j]) begin
          wr_place_reg[j] <= wr_place_reg[j] - 1'b1;
        end
        if (wr_second && last_slot_reg == j[SLOT_W-1:0]) begin
          wr_bytes_reg[j][63:32] <= s_wr_strb;
        end
      end
    end
    if (wr_accept) begin
      last_slot_reg <= wr_free_slot;
    end
    if (wr_accept & s_wr_ordered) begin
      chain_tag_reg <= s_wr_tag;
      chain_id_reg  <= wr_target;
    end
  end

  reg done_valid_reg;
  reg [4:0] done_tag_reg;
  reg done_two_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= b_fire;
    end
    if (b_fire) begin
      done_tag_reg <= b_tag;
      done_two_reg <= b_two;
    end
  end

  assign m_wr_done_valid = done_valid_reg;
  assign m_wr_done_tag   = done_tag_reg;
  assign m_wr_done_two   = done_two_reg;

  // BUS ERRORS
  // The read address comes from a table written when the read is accepted and read with
  // RID, so it lines up with the pulse one cycle after the last beat.
  wire rd_error_now = r_fire & r_last & (rd_error_reg[m_axi_rid] | m_axi_rresp[1]);
  wire wr_error_now = b_fire & m_axi_bresp[1];
  wire [BEAT_W-1:0] rd_error_beat;
  wire [63:0] rd_addr_word;
  wire [BEAT_W-1:0] rd_ar_beat = {
    s_rd_addr[PA_W-1:`BV_LINE_BITS], s_rd_addr[`BV_BEAT_BITS] & ~s_rd_two
  };

  bv_ram_1r1w #(
      .DEPTH (RIDS),
      .WIDTH (64),
      .ADDR_W(RID_W)
  ) u_read_addr (
      .clk      (clk),
      .s_wr_en  (rd_accept),
      .s_wr_addr(rd_free_id),
      .s_wr_data({{(64 - BEAT_W) {1'b0}}, rd_ar_beat}),
      .s_wr_mask({64{1'b1}}),
      .s_rd_en  (r_fire),
      .s_rd_addr(m_axi_rid),
      .m_rd_data(rd_addr_word)
  );

  assign rd_error_beat = rd_addr_word[BEAT_W-1:0];

  reg error_valid_reg;
  reg error_read_reg;
  reg error_both_reg;
  reg [BEAT_W-1:0] error_wr_beat_reg;
  reg [7:0] error_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      error_valid_reg <= 1'b0;
      error_read_reg  <= 1'b0;
      error_both_reg  <= 1'b0;
      error_count_reg <= 8'd0;
    end else begin
      error_valid_reg <= rd_error_now | wr_error_now;
      error_read_reg  <= rd_error_now;
      error_both_reg  <= rd_error_now & wr_error_now;
      if (s_error_clear) begin
        error_count_reg <= {
          6'd0, error_valid_reg & error_both_reg, error_valid_reg & ~error_both_reg
        };
      end else if (error_valid_reg && error_count_reg != 8'd255) begin
        error_count_reg <= (error_both_reg && error_count_reg != 8'd254) ?
            error_count_reg + 8'd2 : error_count_reg + 8'd1;
      end
    end
    if (b_fire) begin
      error_wr_beat_reg <= b_two ? {b_beat[BEAT_W-1:1], 1'b0} : b_beat;
    end
  end

  assign m_error_valid = error_valid_reg & ~rst;
  assign m_error_write = ~error_read_reg;
  assign m_error_addr = {
    (error_read_reg ? rd_error_beat : error_wr_beat_reg), {`BV_BEAT_BITS{1'b0}}
  };
  assign m_error_count = rst ? 8'd0 : error_count_reg;

  wire unused_inputs = ^{m_axi_rresp[0], m_axi_rlast, m_axi_bresp[0], order_count,
      s_rd_addr[4:0], s_wr_addr[4:0], rd_addr_word[63:BEAT_W]};

  // IDLE
  assign m_idle = ~(|rd_busy_reg) & ~(|wr_busy_reg) & ~ar_valid_reg & ~aw_valid_reg &
      ~w_valid_reg & ~w_second_reg & ~done_valid_reg;

endmodule
