// Skew chain: lane-0 commands and write data delayed by one cycle per lane.
`include "bv_defs.vh"

module bv_seq_chain (
    input  wire                                     clk,
    input  wire                                     rst,
    input  wire [                             31:0] s_kill_vec,
    input  wire [                              3:0] s_rd_busy,      // lane 0, this cycle
    input  wire [                             23:0] s_rd_addr,
    input  wire [                              3:0] s_rd_fill,
    input  wire [                              7:0] s_rd_fill_cls,
    input  wire [                              3:0] s_rd_fill_buf,
    input  wire [                              7:0] s_rd_fill_slot,
    input  wire [                              3:0] s_wr_busy,
    input  wire [                             23:0] s_wr_addr,
    input  wire [                             15:0] s_wr_src,
    input  wire [                              3:0] s_wr_old_en,
    input  wire [                              7:0] s_wr_old_bank,
    input  wire [                              7:0] s_wr_age,
    input  wire [                             19:0] s_wr_rob,
    input  wire [                              3:0] s_wr_killable,
    input  wire [   `BV_LANE_CLASSES*`BV_LFU_W-1:0] s_fu_now,
    input  wire [`BV_LANE_CLASSES*4*`BV_LXOP_W-1:0] s_xop,
    input  wire [ `BV_LANE_CLASSES*4*`BV_LXW_W-1:0] s_xwr,
    input  wire [                            255:0] s_ld_wr_data,   // with the grant
    input  wire [                             31:0] s_ld_wr_strb,
    input  wire [                            255:0] s_pm_wr_data,
    input  wire [                             31:0] s_pm_wr_strb,
    input  wire                                     s_pm_wr_late,   // granted late write
    output wire [                 `BV_LCMD_W*4-1:0] m_lane_cmd,
    output reg                                      m_busy
);

  localparam NCLS = `BV_LANE_CLASSES;
  localparam FU_W = `BV_LFU_W;
  localparam COMMON_W = `BV_LCMD_COMMON_W;
  localparam SPEC_W = `BV_LCMD_SPEC_W;
  localparam CW_LAT = 3;  // central write grant to lane-0 write

  genvar c;

  // CENTRAL WRITE DATA
  // A late write brings its data and strobes one cycle after the grant, straight into the last
  // stage, so that a result computed in that cycle still meets its slot.
  reg [287:0] ld_wr_reg[0:CW_LAT-2];
  reg [287:0] pm_wr_reg[0:CW_LAT-2];
  reg pm_wr_late_reg;
  integer cw;

  always @(posedge clk) begin
    if (rst) begin
      pm_wr_late_reg <= 1'b0;
    end else begin
      pm_wr_late_reg <= s_pm_wr_late;
    end
  end

  always @(posedge clk) begin
    ld_wr_reg[0] <= {s_ld_wr_strb, s_ld_wr_data};
    pm_wr_reg[0] <= {s_pm_wr_strb, s_pm_wr_data};
    for (cw = 1; cw < CW_LAT - 1; cw = cw + 1) begin
      ld_wr_reg[cw] <= ld_wr_reg[cw-1];
      pm_wr_reg[cw] <= pm_wr_reg[cw-1];
    end
    if (pm_wr_late_reg) pm_wr_reg[CW_LAT-2] <= {s_pm_wr_strb, s_pm_wr_data};
  end

  // SKEW CHAIN
  // Lane l runs every command l cycles after lane 0; killed writes are dropped between stages.
  reg [COMMON_W-1:0] common_reg[1:3];
  reg [19:0] chain_rob_reg[1:3];
  reg [3:0] chain_killable_reg[1:3];
  wire [COMMON_W-1:0] common[0:3];
  wire [19:0] chain_rob[0:3];
  wire [3:0] chain_killable[0:3];
  reg [COMMON_W-1:0] common_next[1:3];
  reg [SPEC_W-1:0] spec_next[0:3];
  integer sn;
  integer sb;
  integer sc;

  genvar bk;
  generate
    for (bk = 0; bk < 4; bk = bk + 1) begin : g_common
      assign common[0][`BV_LCMD_RD_LSB+bk*`BV_LRD_W+:`BV_LRD_W] = {
        s_rd_fill_slot[bk*2+:2],
        s_rd_fill_buf[bk],
        s_rd_fill_cls[bk*2+:2],
        s_rd_fill[bk],
        s_rd_addr[bk*6+:6],
        s_rd_busy[bk]
      };
      assign common[0][`BV_LCMD_WR_LSB+bk*`BV_LWR_W+:`BV_LWR_W] = {
        s_wr_age[bk*2+:2],
        s_wr_old_bank[bk*2+:2],
        s_wr_old_en[bk],
        s_wr_src[bk*4+:4],
        s_wr_addr[bk*6+:6],
        s_wr_busy[bk]
      };
      assign chain_rob[0][bk*5+:5] = s_wr_rob[bk*5+:5];
      assign chain_killable[0][bk] = s_wr_killable[bk];
    end
    for (c = 0; c < NCLS; c = c + 1) begin : g_fu_now
      assign common[0][`BV_LCMD_FU_LSB+c*FU_W+:FU_W] = s_fu_now[c*FU_W+:FU_W];
    end
    for (c = 1; c < 4; c = c + 1) begin : g_chain
      assign common[c] = common_reg[c];
      assign chain_rob[c] = chain_rob_reg[c];
      assign chain_killable[c] = chain_killable_reg[c];
    end
  endgenerate

  always @(*) begin
    for (sn = 1; sn < 4; sn = sn + 1) begin
      common_next[sn] = common[sn-1];
      for (sb = 0; sb < 4; sb = sb + 1) begin
        if (chain_killable[sn-1][sb] && s_kill_vec[chain_rob[sn-1][sb*5+:5]]) begin
          common_next[sn][`BV_LCMD_WR_LSB+sb*`BV_LWR_W] = 1'b0;
        end
      end
    end
    for (sn = 0; sn < 4; sn = sn + 1) begin
      spec_next[sn] = {SPEC_W{1'b0}};
      for (sc = 0; sc < NCLS; sc = sc + 1) begin
        spec_next[sn][sc*`BV_LXOP_W+:`BV_LXOP_W] = s_xop[(sn*NCLS+sc)*`BV_LXOP_W+:`BV_LXOP_W];
        spec_next[sn][`BV_LCMD_XWR_LSB-COMMON_W+sc*`BV_LXW_W+:`BV_LXW_W] =
            s_xwr[(sc*4+sn)*`BV_LXW_W+:`BV_LXW_W];
      end
      spec_next[sn][`BV_LCMD_LDW_LSB-COMMON_W+:`BV_LCW_W] = {
        ld_wr_reg[CW_LAT-2][256+sn*8+:8], ld_wr_reg[CW_LAT-2][sn*64+:64]
      };
      spec_next[sn][`BV_LCMD_PMW_LSB-COMMON_W+:`BV_LCW_W] = {
        pm_wr_reg[CW_LAT-2][256+sn*8+:8], pm_wr_reg[CW_LAT-2][sn*64+:64]
      };
    end
  end

  always @(posedge clk) begin
    for (sn = 1; sn < 4; sn = sn + 1) begin
      if (rst) begin
        common_reg[sn] <= {COMMON_W{1'b0}};
      end else begin
        common_reg[sn] <= common_next[sn];
      end
      chain_rob_reg[sn] <= chain_rob[sn-1];
      chain_killable_reg[sn] <= chain_killable[sn-1];
    end
  end

  // Lane-specific words are built in lane-0 time and held l more cycles for lane l.
  genvar sl;
  generate
    for (sl = 0; sl < 4; sl = sl + 1) begin : g_spec
      reg [SPEC_W-1:0] spec_reg[0:sl];
      integer d;

      always @(posedge clk) begin
        if (rst) begin
          for (d = 0; d <= sl; d = d + 1) spec_reg[d] <= {SPEC_W{1'b0}};
        end else begin
          spec_reg[0] <= spec_next[sl];
          for (d = 1; d <= sl; d = d + 1) spec_reg[d] <= spec_reg[d-1];
        end
      end

      assign m_lane_cmd[sl*`BV_LCMD_W+:`BV_LCMD_W] = {spec_reg[sl], common[sl]};
    end
  endgenerate

  // BUSY
  integer il;
  integer ib;
  integer ic;

  always @(*) begin
    m_busy = 1'b0;
    for (il = 1; il < 4; il = il + 1) begin
      for (ib = 0; ib < 4; ib = ib + 1) begin
        m_busy = m_busy | common_reg[il][`BV_LCMD_RD_LSB+ib*`BV_LRD_W] |
                 common_reg[il][`BV_LCMD_WR_LSB+ib*`BV_LWR_W];
      end
      for (ic = 0; ic < NCLS; ic = ic + 1) begin
        m_busy = m_busy | common_reg[il][`BV_LCMD_FU_LSB+ic*FU_W];
      end
    end
  end

endmodule
