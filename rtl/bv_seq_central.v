// Central register ports: bank slots for the load, store and permute reads and writes.
`include "bv_defs.vh"

module bv_seq_central (
    input  wire                           clk,
    input  wire                           rst,
    input  wire [                   31:0] s_kill_vec,
    input  wire                           s_ld_rd_valid,
    output wire                           s_ld_rd_ready,
    input  wire [                    5:0] s_ld_rd_preg,
    input  wire [                    1:0] s_ld_rd_group,
    input  wire                           s_ld_rd_zero,
    input  wire                           s_st_rd_valid,
    output wire                           s_st_rd_ready,
    input  wire [                    5:0] s_st_rd_preg,
    input  wire [                    1:0] s_st_rd_group,
    input  wire                           s_st_rd_zero,
    input  wire                           s_pm_rd_valid,
    output wire                           s_pm_rd_ready,
    input  wire [                    5:0] s_pm_rd_preg,
    input  wire [                    1:0] s_pm_rd_group,
    input  wire                           s_pm_rd_zero,
    input  wire                           s_pm_rd_whole,
    input  wire                           s_ld_wr_valid,
    output wire                           s_ld_wr_ready,
    input  wire [                    5:0] s_ld_wr_preg,
    input  wire [                    1:0] s_ld_wr_group,
    input  wire                           s_ld_wr_final,
    input  wire                           s_pm_wr_valid,
    output wire                           s_pm_wr_ready,
    input  wire [                    5:0] s_pm_wr_preg,
    input  wire [                    1:0] s_pm_wr_group,
    input  wire                           s_pm_wr_final,
    input  wire                           s_pm_wr_old,
    input  wire [                    5:0] s_pm_wr_old_preg,
    input  wire                           s_pm_wr_late,
    input  wire [  `BV_SEQ_HORIZON*4-1:0] s_rd_busy,
    input  wire [  `BV_SEQ_HORIZON*4-1:0] s_wr_busy,
    input  wire [                   47:0] s_wr_addr,          // offsets 1 and 2
    input  wire [ `BV_LANE_CLASSES*4-1:0] s_stage_rd_banks,
    input  wire [                    3:0] s_stage_wr_banks,
    input  wire [ `BV_LANE_CLASSES*3-1:0] s_ahead_grant,
    input  wire [ `BV_LANE_CLASSES*6-1:0] s_ahead_bank,
    input  wire [`BV_LANE_CLASSES*18-1:0] s_ahead_addr,
    input  wire [                    1:0] s_divider_waiting,
    input  wire [                    3:0] s_divider_bank,
    input  wire [                    1:0] s_divider_grant,
    input  wire [                   11:0] s_divider_pd,
    input  wire [                    9:0] s_divider_rob,
    output wire [                    3:0] m_rd_request,       // banks asked for
    output wire [                    3:0] m_wr_request,
    output wire [  `BV_SEQ_HORIZON*4-1:0] m_rd_blocked,       // for group-op placement
    output wire [  `BV_SEQ_HORIZON*4-1:0] m_wr_blocked,
    output reg  [                    7:0] m_rd_en,            // offsets 1 and 2
    output reg  [                   47:0] m_rd_addr,
    output reg  [                    3:0] m_wr_en,            // central write offset
    output reg  [                   23:0] m_wr_addr,
    output reg  [                    3:0] m_wr_wake,
    output reg  [                   19:0] m_wr_rob,
    output reg  [                    3:0] m_wr_killable,
    output reg  [                    3:0] m_wr_killed,
    output reg  [                   15:0] m_wr_src,
    output reg  [                    3:0] m_wr_old_en,
    output reg  [                    7:0] m_wr_old_bank,
    output wire                           m_pm_wr_late,       // late data comes next cycle
    output wire [                    2:0] m_crd_en,
    output wire [                    2:0] m_crd_zero,
    output wire [                    5:0] m_crd_bank,
    output wire                           m_crd_whole,
    output wire [                    3:0] m_next_banks,
    output wire [                    3:0] m_second_banks,
    output wire [                    3:0] m_write_banks,
    output reg                            m_busy
);

  // Banks are summed in integer width and cut to their fields.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam H = `BV_SEQ_HORIZON;
  localparam NCLS = `BV_LANE_CLASSES;
  localparam CW_LAT = 3;  // central write grant to lane-0 write
  localparam CR_LAT = 5;  // central read grant to aligned lane words

  // CENTRAL PORT SLOTS
  wire [1:0] ld_wr_bank = s_ld_wr_preg[1:0] + s_ld_wr_group;
  wire [1:0] pm_wr_bank = s_pm_wr_preg[1:0] + s_pm_wr_group;
  wire [1:0] ld_rd_bank = s_ld_rd_preg[1:0] + s_ld_rd_group;
  wire [1:0] st_rd_bank = s_st_rd_preg[1:0] + s_st_rd_group;
  wire [1:0] pm_rd_bank = s_pm_rd_preg[1:0] + s_pm_rd_group;
  // A whole read takes the four groups of one register, one from each bank, in one cycle.
  wire [3:0] pm_rd_banks = s_pm_rd_whole ? 4'hf : (4'd1 << pm_rd_bank);

  // Group-op placement reads only registered state. A central port keeps clear of the banks the
  // group-ops in the stage might take next cycle (the read banks of every operand, and the write
  // bank of an integer result, the only one written three cycles after placement). A refused
  // request holds its bank against new group-ops from the next cycle, and the port then ignores
  // the stage for that bank, so neither side can starve the other.
  reg [3:0] wr_hold_reg;
  wire [3:0] stage_rd_any = s_stage_rd_banks[3:0] | s_stage_rd_banks[7:4] | s_stage_rd_banks[11:8];
  reg [H*4-1:0] rd_guard_reg;
  wire [3:0] rd_taken1 = s_rd_busy[4+:4] | (stage_rd_any & ~rd_guard_reg[4+:4]);
  wire [3:0] wr_taken3 = s_wr_busy[CW_LAT*4+:4] | (s_stage_wr_banks & ~wr_hold_reg);

  // A write with old set keeps the old register's bytes where its strobes are clear. The lanes
  // read the old word one cycle before the write, so that read is reserved at offset 2 beside
  // the write at offset 3.
  wire [1:0] pm_old_bank = s_pm_wr_old_preg[1:0] + s_pm_wr_group;
  wire [3:0] rd_taken2 = s_rd_busy[8+:4] | (stage_rd_any & ~rd_guard_reg[8+:4]);
  wire pm_old_free = ~s_pm_wr_old | (~rd_taken2[pm_old_bank] & ~stale(
      s_wr_busy[8+:4], s_wr_addr[24+:24], pm_old_bank, s_pm_wr_old_preg
  ));

  wire ld_wr_free = ~wr_taken3[ld_wr_bank];
  wire pm_wr_free = ~wr_taken3[pm_wr_bank] & ~(s_ld_wr_valid & (ld_wr_bank == pm_wr_bank)) &
                    pm_old_free;
  wire ld_wr_go = s_ld_wr_valid & ld_wr_free & ~rst;
  wire pm_wr_go = s_pm_wr_valid & pm_wr_free & ~rst;

  // A bank returns the old word when it is read in the cycle it is written. A source woken in the
  // previous cycle is written in the next cycle, and its reads must wait one more cycle.

  wire [3:0] wr_next_en = s_wr_busy[4+:4];
  wire [23:0] wr_next_addr = s_wr_addr[0+:24];

  function stale;
    input [3:0] en;
    input [23:0] addr;
    input [1:0] bank;
    input [5:0] preg;
    begin
      stale = en[bank] & (addr[bank*6+:6] == preg);
    end
  endfunction

  wire ld_rd_clear = s_ld_rd_zero | ~stale(wr_next_en, wr_next_addr, ld_rd_bank, s_ld_rd_preg);
  wire st_rd_clear = s_st_rd_zero | ~stale(wr_next_en, wr_next_addr, st_rd_bank, s_st_rd_preg);
  wire pm_rd_clear = s_pm_rd_zero | ~((pm_rd_banks[0] & stale(
      wr_next_en, wr_next_addr, 2'd0, s_pm_rd_preg
  )) | (pm_rd_banks[1] & stale(
      wr_next_en, wr_next_addr, 2'd1, s_pm_rd_preg
  )) | (pm_rd_banks[2] & stale(
      wr_next_en, wr_next_addr, 2'd2, s_pm_rd_preg
  )) | (pm_rd_banks[3] & stale(
      wr_next_en, wr_next_addr, 2'd3, s_pm_rd_preg
  )));

  // The permute port is served first. Its reads are few and sit on the path of the scalar
  // results, while the load and store streams recover a refused read within a few cycles.
  wire [3:0] rd_busy1 = rd_taken1;
  wire pm_rd_free = s_pm_rd_zero | ~|(rd_busy1 & pm_rd_banks);
  wire pm_rd_go = s_pm_rd_valid & pm_rd_free & pm_rd_clear & ~rst;
  wire [3:0] rd_busy2 = rd_busy1 | ((pm_rd_go & ~s_pm_rd_zero) ? pm_rd_banks : 4'd0);
  wire ld_rd_free = s_ld_rd_zero | ~rd_busy2[ld_rd_bank];
  wire ld_rd_go = s_ld_rd_valid & ld_rd_free & ld_rd_clear & ~rst;
  wire [3:0] rd_busy3 = rd_busy2 | ((ld_rd_go & ~s_ld_rd_zero) ? (4'd1 << ld_rd_bank) : 4'd0);
  wire st_rd_free = s_st_rd_zero | ~rd_busy3[st_rd_bank];
  wire st_rd_go = s_st_rd_valid & st_rd_free & st_rd_clear & ~rst;
  wire [3:0] rd_busy4 = rd_busy3 | ((st_rd_go & ~s_st_rd_zero) ? (4'd1 << st_rd_bank) : 4'd0);

  assign s_ld_wr_ready = ld_wr_free & ~rst;
  assign s_pm_wr_ready = pm_wr_free & ~rst;
  assign s_ld_rd_ready = ld_rd_free & ld_rd_clear & ~rst;
  assign s_st_rd_ready = st_rd_free & st_rd_clear & ~rst;
  assign s_pm_rd_ready = pm_rd_free & pm_rd_clear & ~rst;

  assign m_rd_request =
      ((s_ld_rd_valid & ~s_ld_rd_zero) ? (4'd1 << ld_rd_bank) : 4'd0) |
      ((s_st_rd_valid & ~s_st_rd_zero) ? (4'd1 << st_rd_bank) : 4'd0) |
      ((s_pm_rd_valid & ~s_pm_rd_zero) ? pm_rd_banks : 4'd0);
  assign m_wr_request = (s_ld_wr_valid ? (4'd1 << ld_wr_bank) : 4'd0) |
                                  (s_pm_wr_valid ? (4'd1 << pm_wr_bank) : 4'd0);
  wire [3:0] rd_refused = ((s_ld_rd_valid & ~s_ld_rd_zero & ~ld_rd_go) ? (4'd1 << ld_rd_bank) : 4'd0) |
                          ((s_st_rd_valid & ~s_st_rd_zero & ~st_rd_go) ? (4'd1 << st_rd_bank) : 4'd0) |
                          ((s_pm_rd_valid & ~s_pm_rd_zero & ~pm_rd_go) ? pm_rd_banks : 4'd0) |
                          ((s_pm_wr_valid & s_pm_wr_old & ~pm_wr_go) ? (4'd1 << pm_old_bank) : 4'd0);
  wire [3:0] wr_refused = ((s_ld_wr_valid & ~ld_wr_go) ? (4'd1 << ld_wr_bank) : 4'd0) |
                          ((s_pm_wr_valid & ~pm_wr_go) ? (4'd1 << pm_wr_bank) : 4'd0);

  always @(posedge clk) begin
    if (rst) begin
      wr_hold_reg <= 4'd0;
    end else begin
      wr_hold_reg <= wr_refused;
    end
  end

  // LOAD READ STREAM
  // The load unit reads index, mask and old-destination groups back to back, each in the bank
  // after the last. Group-ops reserve reads up to eight cycles ahead, so a hold that starts with
  // a refusal costs such a read several cycles behind a stream of three-operand group-ops. While
  // the load port asks, placement therefore keeps one bank phase clear at every offset. A read
  // waits at most three cycles for its bank to come round in that phase, and a group-op stream
  // meeting the phase waits until its own free bank matches it, after which both run at full
  // rate. The phase starts with the first request, one cycle after its own read.
  reg stream_live_reg;
  reg [1:0] stream_bank_reg;  // bank in the clear phase in this cycle
  wire stream_live = s_ld_rd_valid & ~s_ld_rd_zero;
  wire [1:0] stream_bank_next = stream_live_reg ? stream_bank_reg + 2'd1 : ld_rd_bank - 2'd1;
  reg [H*4-1:0] rd_guard_next;
  integer so;

  always @(*) begin
    rd_guard_next = {{(H - 1) {rd_refused}}, 4'd0};
    for (so = 1; so < H; so = so + 1) begin
      if (stream_live) rd_guard_next[so*4+((stream_bank_next+so)%4)] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stream_live_reg <= 1'b0;
      stream_bank_reg <= 2'd0;
      rd_guard_reg <= {H * 4{1'b0}};
    end else begin
      stream_live_reg <= stream_live;
      stream_bank_reg <= stream_bank_next;
      rd_guard_reg <= rd_guard_next;
    end
  end

  // DIVIDER WRITE REQUESTS
  // Placement keeps clear of a waiting divider even if a kill drops its request in this cycle,
  // so the kill stays off the placement path.
  wire [3:0] divider_wr_request = (s_divider_waiting[0] ? (4'd1 << s_divider_bank[1:0]) : 4'd0) |
                                  (s_divider_waiting[1] ? (4'd1 << s_divider_bank[3:2]) : 4'd0);
  assign m_rd_blocked = s_rd_busy | rd_guard_reg;
  assign m_wr_blocked = s_wr_busy |
                        ({{H * 4 - 4{1'b0}}, wr_hold_reg | divider_wr_request} << (CW_LAT * 4));

  // SLOTS TAKEN
  // Slots taken by the central ports, held divider results and reads ahead, bank by bank.
  integer ap;
  integer ab;

  always @(*) begin
    m_rd_en = 8'd0;
    m_rd_addr = 48'd0;
    m_wr_en = 4'd0;
    m_wr_addr = 24'd0;
    m_wr_wake = 4'd0;
    m_wr_rob = 20'd0;
    m_wr_killable = 4'd0;
    m_wr_killed = 4'd0;
    m_wr_src = 16'd0;
    m_wr_old_en = 4'd0;
    m_wr_old_bank = 8'd0;
    for (ab = 0; ab < 4; ab = ab + 1) begin
      if (ld_wr_go && ld_wr_bank == ab) begin
        m_wr_en[ab] = 1'b1;
        m_wr_addr[ab*6+:6] = m_wr_addr[ab*6+:6] | s_ld_wr_preg;
        m_wr_wake[ab] = m_wr_wake[ab] | s_ld_wr_final;
        m_wr_src[ab*4+:4] = m_wr_src[ab*4+:4] | `BV_WSRC_LD;
      end
      if (pm_wr_go && pm_wr_bank == ab) begin
        m_wr_en[ab] = 1'b1;
        m_wr_addr[ab*6+:6] = m_wr_addr[ab*6+:6] | s_pm_wr_preg;
        m_wr_wake[ab] = m_wr_wake[ab] | s_pm_wr_final;
        m_wr_src[ab*4+:4] = m_wr_src[ab*4+:4] | `BV_WSRC_PM;
        m_wr_old_en[ab] = s_pm_wr_old;
        m_wr_old_bank[ab*2+:2] = s_pm_wr_old ? pm_old_bank : 2'd0;
      end
      for (ap = 0; ap < 2; ap = ap + 1) begin
        if (s_divider_grant[ap] && s_divider_bank[ap*2+:2] == ab) begin
          m_wr_en[ab] = 1'b1;
          m_wr_addr[ab*6+:6] = m_wr_addr[ab*6+:6] | s_divider_pd[ap*6+:6];
          m_wr_wake[ab] = 1'b1;
          m_wr_rob[ab*5+:5] = m_wr_rob[ab*5+:5] | s_divider_rob[ap*5+:5];
          m_wr_killable[ab] = 1'b1;
          m_wr_killed[ab] = m_wr_killed[ab] | s_kill_vec[s_divider_rob[ap*5+:5]];
          m_wr_src[ab*4+:4] = m_wr_src[ab*4+:4] | ((ap == 0) ? `BV_WSRC_DIV : `BV_WSRC_FDIV);
        end
      end

      if (pm_wr_go && s_pm_wr_old && pm_old_bank == ab) begin
        m_rd_en[4+ab] = 1'b1;
        m_rd_addr[(4+ab)*6+:6] = s_pm_wr_old_preg;
      end
      if (ld_rd_go && !s_ld_rd_zero && ld_rd_bank == ab) begin
        m_rd_en[ab] = 1'b1;
        m_rd_addr[ab*6+:6] = m_rd_addr[ab*6+:6] | s_ld_rd_preg;
      end
      if (st_rd_go && !s_st_rd_zero && st_rd_bank == ab) begin
        m_rd_en[ab] = 1'b1;
        m_rd_addr[ab*6+:6] = m_rd_addr[ab*6+:6] | s_st_rd_preg;
      end
      if (pm_rd_go && !s_pm_rd_zero && pm_rd_banks[ab]) begin
        m_rd_en[ab] = 1'b1;
        m_rd_addr[ab*6+:6] = m_rd_addr[ab*6+:6] | s_pm_rd_preg;
      end
      for (ap = 0; ap < NCLS * 3; ap = ap + 1) begin
        if (s_ahead_grant[ap] && s_ahead_bank[ap*2+:2] == ab) begin
          m_rd_en[ab] = 1'b1;
          m_rd_addr[ab*6+:6] = m_rd_addr[ab*6+:6] | s_ahead_addr[ap*6+:6];
        end
      end
    end
  end

  // CENTRAL READ RESPONSES
  reg [2:0] crd_valid_reg[0:CR_LAT-1];
  reg [2:0] crd_zero_reg[0:CR_LAT-1];
  reg [5:0] crd_bank_reg[0:CR_LAT-1];
  reg crd_whole_reg[0:CR_LAT-1];
  integer cr;

  always @(posedge clk) begin
    if (rst) begin
      for (cr = 0; cr < CR_LAT; cr = cr + 1) crd_valid_reg[cr] <= 3'd0;
    end else begin
      crd_valid_reg[0] <= {pm_rd_go, st_rd_go, ld_rd_go};
      for (cr = 1; cr < CR_LAT; cr = cr + 1) crd_valid_reg[cr] <= crd_valid_reg[cr-1];
    end
    crd_zero_reg[0]  <= {s_pm_rd_zero, s_st_rd_zero, s_ld_rd_zero};
    crd_bank_reg[0]  <= {pm_rd_bank, st_rd_bank, ld_rd_bank};
    crd_whole_reg[0] <= s_pm_rd_whole;
    for (cr = 1; cr < CR_LAT; cr = cr + 1) begin
      crd_zero_reg[cr]  <= crd_zero_reg[cr-1];
      crd_bank_reg[cr]  <= crd_bank_reg[cr-1];
      crd_whole_reg[cr] <= crd_whole_reg[cr-1];
    end
  end

  assign m_crd_en = crd_valid_reg[CR_LAT-1];
  assign m_crd_zero = crd_zero_reg[CR_LAT-1];
  assign m_crd_bank = crd_bank_reg[CR_LAT-1];
  assign m_crd_whole = crd_whole_reg[CR_LAT-1];

  // CHECKED SLOTS
  assign m_next_banks = rd_busy4 & ~rd_busy1;
  assign m_second_banks = (pm_wr_go & s_pm_wr_old) ? (4'd1 << pm_old_bank) : 4'd0;
  assign m_write_banks = (ld_wr_go ? (4'd1 << ld_wr_bank) : 4'd0) |
                         (pm_wr_go ? (4'd1 << pm_wr_bank) : 4'd0);
  assign m_pm_wr_late = pm_wr_go & s_pm_wr_late;

  // BUSY
  integer il;

  always @(*) begin
    m_busy = 1'b0;
    for (il = 0; il < CR_LAT; il = il + 1) m_busy = m_busy | (|crd_valid_reg[il]);
  end

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
