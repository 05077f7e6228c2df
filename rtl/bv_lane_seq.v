// Lane sequencer: issues group-ops in lane-0 time and drives the skew chain to the four lanes.
`include "bv_defs.vh"

module bv_lane_seq (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire [          `BV_LANE_CLASSES-1:0] s_gop_valid,
    output wire [          `BV_LANE_CLASSES-1:0] s_gop_ready,
    input  wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] s_gop,
    input  wire                                  s_kill,
    input  wire [                          31:0] s_kill_mask,
    output wire [                           3:0] m_wake_valid,
    output wire [                          23:0] m_wake_preg,
    output wire [                           7:0] m_wake_group,
    input  wire                                  s_ld_rd_valid,
    output wire                                  s_ld_rd_ready,
    input  wire [                           5:0] s_ld_rd_preg,
    input  wire [                           1:0] s_ld_rd_group,
    input  wire                                  s_ld_rd_zero,
    output wire                                  m_ld_rd_valid,
    output wire [                         255:0] m_ld_rd_data,
    input  wire                                  s_st_rd_valid,
    output wire                                  s_st_rd_ready,
    input  wire [                           5:0] s_st_rd_preg,
    input  wire [                           1:0] s_st_rd_group,
    input  wire                                  s_st_rd_zero,
    output wire                                  m_st_rd_valid,
    output wire [                         255:0] m_st_rd_data,
    input  wire                                  s_pm_rd_valid,
    output wire                                  s_pm_rd_ready,
    input  wire [                           5:0] s_pm_rd_preg,
    input  wire [                           1:0] s_pm_rd_group,
    input  wire                                  s_pm_rd_zero,
    output wire                                  m_pm_rd_valid,
    output wire [                         255:0] m_pm_rd_data,
    input  wire                                  s_ld_wr_valid,
    output wire                                  s_ld_wr_ready,
    input  wire [                           5:0] s_ld_wr_preg,
    input  wire [                           1:0] s_ld_wr_group,
    input  wire [                         255:0] s_ld_wr_data,
    input  wire [                          31:0] s_ld_wr_strb,
    input  wire                                  s_ld_wr_final,
    input  wire                                  s_pm_wr_valid,
    output wire                                  s_pm_wr_ready,
    input  wire [                           5:0] s_pm_wr_preg,
    input  wire [                           1:0] s_pm_wr_group,
    input  wire [                         255:0] s_pm_wr_data,
    input  wire [                          31:0] s_pm_wr_strb,
    input  wire                                  s_pm_wr_final,
    output wire [          `BV_LANE_CLASSES-1:0] m_rdone_valid,
    output wire [        `BV_LANE_CLASSES*5-1:0] m_rdone_rob,
    output wire [          `BV_LANE_CLASSES-1:0] m_done_valid,
    output wire [        `BV_LANE_CLASSES*5-1:0] m_done_rob,
    output wire [        `BV_LANE_CLASSES*5-1:0] m_done_fflags,
    output wire [          `BV_LANE_CLASSES-1:0] m_done_vxsat,
    output wire [              `BV_LCMD_W*4-1:0] m_lane_cmd,
    input  wire [              `BV_LRET_W*4-1:0] s_lane_ret,
    output wire                                  m_idle
);

  localparam NC = `BV_SEQ_HORIZON;
  localparam NCLS = `BV_LANE_CLASSES;
  localparam FU_W = `BV_LFU_W;
  localparam COMMON_W = `BV_LCMD_COMMON_W;
  localparam SPEC_W = `BV_LCMD_SPEC_W;
  localparam CW_LAT = 3;  // central write grant to lane-0 write
  localparam CR_LAT = 5;  // central read grant to aligned lane words

  wire [31:0] kill_vec = s_kill ? s_kill_mask : 32'd0;

  // CALENDAR
  // Entry o describes the cycle o cycles from now; entry 0 is what lane 0 does this cycle.
  reg [NC*4-1:0] cal_rd_en;
  reg [NC*4*6-1:0] cal_rd_addr;
  reg [NC*4-1:0] cal_wr_en;
  reg [NC*4*6-1:0] cal_wr_addr;
  reg [NC*4*4-1:0] cal_wr_src;
  reg [NC*4-1:0] cal_wr_old_en;
  reg [NC*4*2-1:0] cal_wr_old_bank;
  reg [NC*4-1:0] cal_wr_wake;
  reg [NC*4*5-1:0] cal_wr_rob;
  reg [NC*4*2-1:0] cal_wr_age;
  reg [NC*4-1:0] cal_wr_gop;
  reg [NCLS*NC-1:0] cal_fu;
  reg [NCLS*NC-1:0] cal_xw;
  reg [9*NC-1:0] cal_route_en;
  reg [9*NC*2-1:0] cal_route_bank;
  reg [9*NC*3-1:0] cal_route_entry;
  reg [NCLS*NC-1:0] cal_evr;
  reg [NCLS*NC*5-1:0] cal_evr_rob;
  reg [NCLS*NC-1:0] cal_evd;
  reg [NCLS*NC*5-1:0] cal_evd_rob;

  // CENTRAL PORT SLOTS
  wire [1:0] ld_wr_bank = s_ld_wr_preg[1:0] + s_ld_wr_group;
  wire [1:0] pm_wr_bank = s_pm_wr_preg[1:0] + s_pm_wr_group;
  wire [1:0] ld_rd_bank = s_ld_rd_preg[1:0] + s_ld_rd_group;
  wire [1:0] st_rd_bank = s_st_rd_preg[1:0] + s_st_rd_group;
  wire [1:0] pm_rd_bank = s_pm_rd_preg[1:0] + s_pm_rd_group;

  wire ld_wr_free = ~cal_wr_en[CW_LAT*4+ld_wr_bank];
  wire pm_wr_free = ~cal_wr_en[CW_LAT*4+pm_wr_bank] & ~(s_ld_wr_valid & ld_wr_free & (ld_wr_bank == pm_wr_bank));
  wire ld_wr_go = s_ld_wr_valid & ld_wr_free & ~rst;
  wire pm_wr_go = s_pm_wr_valid & pm_wr_free & ~rst;

  // STALE READ GUARD
  // A bank returns the old word when it is read in the cycle it is written. A source woken in the
  // previous cycle is written in the next cycle, and its reads must wait one more cycle.
  wire [3:0] wr_next_en = cal_wr_en[4+:4];
  wire [23:0] wr_next_addr = cal_wr_addr[4*6+:24];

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
  wire pm_rd_clear = s_pm_rd_zero | ~stale(wr_next_en, wr_next_addr, pm_rd_bank, s_pm_rd_preg);

  wire [3:0] rd_busy1 = cal_rd_en[4+:4];
  wire ld_rd_free = s_ld_rd_zero | ~rd_busy1[ld_rd_bank];
  wire ld_rd_go = s_ld_rd_valid & ld_rd_free & ld_rd_clear & ~rst;
  wire [3:0] rd_busy2 = rd_busy1 | ((ld_rd_go & ~s_ld_rd_zero) ? (4'd1 << ld_rd_bank) : 4'd0);
  wire st_rd_free = s_st_rd_zero | ~rd_busy2[st_rd_bank];
  wire st_rd_go = s_st_rd_valid & st_rd_free & st_rd_clear & ~rst;
  wire [3:0] rd_busy3 = rd_busy2 | ((st_rd_go & ~s_st_rd_zero) ? (4'd1 << st_rd_bank) : 4'd0);
  wire pm_rd_free = s_pm_rd_zero | ~rd_busy3[pm_rd_bank];
  wire pm_rd_go = s_pm_rd_valid & pm_rd_free & pm_rd_clear & ~rst;
  wire [3:0] rd_busy4 = rd_busy3 | ((pm_rd_go & ~s_pm_rd_zero) ? (4'd1 << pm_rd_bank) : 4'd0);

  assign s_ld_wr_ready = ld_wr_free & ~rst;
  assign s_pm_wr_ready = pm_wr_free & ~rst;
  assign s_ld_rd_ready = ld_rd_free & ld_rd_clear & ~rst;
  assign s_st_rd_ready = st_rd_free & st_rd_clear & ~rst;
  assign s_pm_rd_ready = pm_rd_free & pm_rd_clear & ~rst;

  // Each term is gated by its go because an idle port may leave its bank undriven.
  wire [NC*4-1:0] one_slot = {{NC * 4 - 1{1'b0}}, 1'b1};
  wire [NC*4-1:0] central_wr = (ld_wr_go ? one_slot << (CW_LAT * 4 + ld_wr_bank) : {NC * 4{1'b0}}) |
                               (pm_wr_go ? one_slot << (CW_LAT * 4 + pm_wr_bank) : {NC * 4{1'b0}});
  wire [NC*4-1:0] central_rd = {cal_rd_en[NC*4-1:8], rd_busy4, cal_rd_en[3:0]};

  // A refused central read keeps new group-op reads off its bank until it is taken, because slots
  // booked ahead by a steady stream could otherwise refuse it for as long as the stream lasts.
  wire [3:0] rd_hold = ((s_ld_rd_valid & ~s_ld_rd_zero & ~ld_rd_go) ? (4'd1 << ld_rd_bank) : 4'd0) |
                       ((s_st_rd_valid & ~s_st_rd_zero & ~st_rd_go) ? (4'd1 << st_rd_bank) : 4'd0) |
                       ((s_pm_rd_valid & ~s_pm_rd_zero & ~pm_rd_go) ? (4'd1 << pm_rd_bank) : 4'd0);
  wire [NC*4-1:0] hold_slots = {{(NC - 2) {rd_hold}}, 8'd0};

  // INPUT STAGE
  // Group-ops are placed from a register, one cycle after the handshake. The stage has a skid entry,
  // so ready depends on occupancy only and a full-rate stream is never throttled.
  wire [NCLS*`BV_GOP_W-1:0] stage_gop;
  wire [NCLS-1:0] stage_valid;
  wire [NCLS-1:0] stage_killed;
  wire [NCLS-1:0] accept;

  genvar c;
  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_stage
      reg [`BV_GOP_W-1:0] main_gop_reg;
      reg main_valid_reg;
      reg main_killed_reg;
      reg [`BV_GOP_W-1:0] skid_gop_reg;
      reg skid_valid_reg;
      reg skid_killed_reg;
      wire [`BV_GOP_W-1:0] in_gop = s_gop[c*`BV_GOP_W+:`BV_GOP_W];
      wire take = s_gop_valid[c] & ~skid_valid_reg & ~rst;
      wire main_free = ~main_valid_reg | accept[c];
      wire main_killed = main_killed_reg | kill_vec[main_gop_reg[`BV_GOP_ROB]];
      wire skid_killed = skid_killed_reg | kill_vec[skid_gop_reg[`BV_GOP_ROB]];
      wire in_killed = kill_vec[in_gop[`BV_GOP_ROB]];

      always @(posedge clk) begin
        if (rst) begin
          main_valid_reg <= 1'b0;
          skid_valid_reg <= 1'b0;
        end else if (main_free) begin
          main_valid_reg <= skid_valid_reg | take;
          skid_valid_reg <= 1'b0;
        end else begin
          skid_valid_reg <= skid_valid_reg | take;
        end
      end

      // A group-op killed while it waits here is still placed, but neither writes nor reports.
      always @(posedge clk) begin
        if (main_free) begin
          main_gop_reg    <= skid_valid_reg ? skid_gop_reg : in_gop;
          main_killed_reg <= skid_valid_reg ? skid_killed : in_killed;
        end else begin
          main_killed_reg <= main_killed;
        end
        if (!main_free && take) begin
          skid_gop_reg    <= in_gop;
          skid_killed_reg <= in_killed;
        end else begin
          skid_killed_reg <= skid_killed;
        end
      end

      assign stage_gop[c*`BV_GOP_W+:`BV_GOP_W] = main_gop_reg;
      assign stage_valid[c] = main_valid_reg;
      assign stage_killed[c] = main_killed;
      assign s_gop_ready[c] = ~skid_valid_reg & ~rst;
    end
  endgenerate

  // GROUP-OP PLACEMENT
  wire [NC*4-1:0] rbusy_chain[0:NCLS];
  wire [NC*4-1:0] wbusy_chain[0:NCLS];
  wire [NC*4-1:0] p_rd_set[0:NCLS-1];
  wire [NC*4*6-1:0] p_rd_addr[0:NCLS-1];
  wire [NC*4-1:0] p_wr_set[0:NCLS-1];
  wire [NC*4*6-1:0] p_wr_addr[0:NCLS-1];
  wire [NC*4*4-1:0] p_wr_src[0:NCLS-1];
  wire [NC*4-1:0] p_wr_old_en[0:NCLS-1];
  wire [NC*4*2-1:0] p_wr_old_bank[0:NCLS-1];
  wire [NC*4-1:0] p_wr_wake[0:NCLS-1];
  wire [NC*4*2-1:0] p_wr_age[0:NCLS-1];
  wire [4:0] p_wmax[0:NCLS-1];
  wire [NC-1:0] p_xw_set[0:NCLS-1];
  wire [3*NC-1:0] p_route_set[0:NCLS-1];
  wire [3*NC*2-1:0] p_route_bank[0:NCLS-1];
  wire [NC-1:0] p_evr_set[0:NCLS-1];
  wire [NC-1:0] p_evd_set[0:NCLS-1];
  wire [4:0] p_fu_off[0:NCLS-1];
  wire [FU_W-1:0] p_fu_field[0:NCLS-1];
  wire [14:0] p_route_param[0:NCLS-1];
  wire [23:0] p_post[0:NCLS-1];
  wire [NCLS-1:0] gop_killed;

  reg [4:0] lastf_reg[0:NCLS-1];
  reg [4:0] wmax_reg[0:NCLS-1];
  reg [2:0] slot_reg;
  wire [2:0] pop_slot = slot_reg + 3'd1;
  wire [2:0] push_slot[0:NCLS-1];

  assign rbusy_chain[0] = central_rd | hold_slots;
  assign wbusy_chain[0] = cal_wr_en | central_wr;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_place
      wire [`BV_GOP_W-1:0] gop = stage_gop[c*`BV_GOP_W+:`BV_GOP_W];
      // Placement only ever sees its own stage, so its ready output is not needed.
      /* verilator lint_off UNUSEDSIGNAL */
      wire ready;
      /* verilator lint_on UNUSEDSIGNAL */

      bv_seq_place #(
          .CLS(c)
      ) u_place (
          .s_valid      (stage_valid[c] & ~rst),
          .s_gop        (gop),
          .s_rbusy      (rbusy_chain[c]),
          .s_wbusy      (wbusy_chain[c]),
          .s_xwbusy     (cal_xw[c*NC+:NC]),
          .s_evrbusy    (cal_evr[c*NC+:NC]),
          .s_evdbusy    (cal_evd[c*NC+:NC]),
          .s_routebusy  (cal_route_en[c*3*NC+:3*NC]),
          .s_lastf      (lastf_reg[c]),
          .s_wmax       (wmax_reg[c]),
          .s_fubusy     (cal_fu[c*NC+:NC]),
          .m_ready      (ready),
          .m_accept     (accept[c]),
          .m_rbusy      (rbusy_chain[c+1]),
          .m_wbusy      (wbusy_chain[c+1]),
          .m_rd_set     (p_rd_set[c]),
          .m_rd_addr    (p_rd_addr[c]),
          .m_wr_set     (p_wr_set[c]),
          .m_wr_addr    (p_wr_addr[c]),
          .m_wr_src     (p_wr_src[c]),
          .m_wr_old_en  (p_wr_old_en[c]),
          .m_wr_old_bank(p_wr_old_bank[c]),
          .m_wr_wake    (p_wr_wake[c]),
          .m_wr_age     (p_wr_age[c]),
          .m_wmax       (p_wmax[c]),
          .m_xw_set     (p_xw_set[c]),
          .m_route_set  (p_route_set[c]),
          .m_route_bank (p_route_bank[c]),
          .m_evr_set    (p_evr_set[c]),
          .m_evd_set    (p_evd_set[c]),
          .m_fu_off     (p_fu_off[c]),
          .m_fu_field   (p_fu_field[c]),
          .m_route_param(p_route_param[c]),
          .m_post       (p_post[c])
      );

      assign push_slot[c]  = slot_reg + p_fu_off[c][2:0];
      assign gop_killed[c] = stage_killed[c];
    end
  endgenerate

  // CALENDAR UPDATE
  integer a_cls;
  integer a_ch;
  integer a_o;
  integer a_b;
  integer k_e;
  integer k_cls;
  integer k_o;
  integer p_e;
  integer fp_cls;
  integer pn_cls;
  reg [3:0] pn_st;
  integer ps_cls;
  integer ps_st;
  integer cr_st;
  integer cw_st;
  integer cn_lane;
  integer cn_b;
  integer cn_cls;
  integer cs_lane;
  integer ev_cls;
  integer ev_r;
  reg [NC*4-1:0] add_rd_en;
  reg [NC*4*6-1:0] add_rd_addr;
  reg [NC*4-1:0] add_wr_en;
  reg [NC*4*6-1:0] add_wr_addr;
  reg [NC*4*4-1:0] add_wr_src;
  reg [NC*4-1:0] add_wr_old_en;
  reg [NC*4*2-1:0] add_wr_old_bank;
  reg [NC*4-1:0] add_wr_wake;
  reg [NC*4*2-1:0] add_wr_age;
  reg [NC*4*5-1:0] add_wr_rob;
  reg [NC*4-1:0] add_wr_gop;
  reg [NCLS*NC-1:0] add_fu;
  reg [NCLS*NC-1:0] add_xw;
  reg [9*NC-1:0] add_route_en;
  reg [9*NC*2-1:0] add_route_bank;
  reg [9*NC*3-1:0] add_route_entry;
  reg [NCLS*NC-1:0] add_evr;
  reg [NCLS*NC*5-1:0] add_evr_rob;
  reg [NCLS*NC-1:0] add_evd;
  reg [NCLS*NC*5-1:0] add_evd_rob;

  always @(*) begin
    add_rd_en       = 0;
    add_rd_addr     = 0;
    add_wr_en       = 0;
    add_wr_addr     = 0;
    add_wr_src      = 0;
    add_wr_old_en   = 0;
    add_wr_old_bank = 0;
    add_wr_wake     = 0;
    add_wr_age      = 0;
    add_wr_rob      = 0;
    add_wr_gop      = 0;
    add_fu          = 0;
    add_xw          = 0;
    add_route_en    = 0;
    add_route_bank  = 0;
    add_route_entry = 0;
    add_evr         = 0;
    add_evr_rob     = 0;
    add_evd         = 0;
    add_evd_rob     = 0;

    // central ports
    if (ld_wr_go) begin
      add_wr_en[CW_LAT*4+ld_wr_bank] = 1'b1;
      add_wr_addr[(CW_LAT*4+ld_wr_bank)*6+:6] = s_ld_wr_preg;
      add_wr_src[(CW_LAT*4+ld_wr_bank)*4+:4] = `BV_WSRC_LD;
      add_wr_wake[CW_LAT*4+ld_wr_bank] = s_ld_wr_final;
    end
    if (pm_wr_go) begin
      add_wr_en[CW_LAT*4+pm_wr_bank] = 1'b1;
      add_wr_addr[(CW_LAT*4+pm_wr_bank)*6+:6] = s_pm_wr_preg;
      add_wr_src[(CW_LAT*4+pm_wr_bank)*4+:4] = `BV_WSRC_PM;
      add_wr_wake[CW_LAT*4+pm_wr_bank] = s_pm_wr_final;
    end
    if (ld_rd_go && !s_ld_rd_zero) begin
      add_rd_en[4+ld_rd_bank] = 1'b1;
      add_rd_addr[(4+ld_rd_bank)*6+:6] = s_ld_rd_preg;
    end
    if (st_rd_go && !s_st_rd_zero) begin
      add_rd_en[4+st_rd_bank] = 1'b1;
      add_rd_addr[(4+st_rd_bank)*6+:6] = s_st_rd_preg;
    end
    if (pm_rd_go && !s_pm_rd_zero) begin
      add_rd_en[4+pm_rd_bank] = 1'b1;
      add_rd_addr[(4+pm_rd_bank)*6+:6] = s_pm_rd_preg;
    end

    // group-ops; a group-op killed on arrival still runs but neither writes nor reports
    for (a_cls = 0; a_cls < NCLS; a_cls = a_cls + 1) begin
      if (accept[a_cls]) begin
        add_rd_en = add_rd_en | p_rd_set[a_cls];
        add_rd_addr = add_rd_addr | p_rd_addr[a_cls];
        add_fu[a_cls*NC+{27'd0, p_fu_off[a_cls]}] = 1'b1;
        add_xw[a_cls*NC+:NC] = p_xw_set[a_cls];
        for (a_ch = 0; a_ch < 3; a_ch = a_ch + 1) begin
          for (a_o = 0; a_o < NC; a_o = a_o + 1) begin
            if (p_route_set[a_cls][a_ch*NC+a_o]) begin
              add_route_en[(a_cls*3+a_ch)*NC+a_o] = 1'b1;
              add_route_bank[((a_cls*3+a_ch)*NC+a_o)*2+:2] = p_route_bank[a_cls][(a_ch*NC+a_o)*2+:2];
              add_route_entry[((a_cls*3+a_ch)*NC+a_o)*3+:3] = push_slot[a_cls];
            end
          end
        end
        if (!gop_killed[a_cls]) begin
          add_wr_en = add_wr_en | p_wr_set[a_cls];
          add_wr_addr = add_wr_addr | p_wr_addr[a_cls];
          add_wr_src = add_wr_src | p_wr_src[a_cls];
          add_wr_old_en = add_wr_old_en | p_wr_old_en[a_cls];
          add_wr_old_bank = add_wr_old_bank | p_wr_old_bank[a_cls];
          add_wr_wake = add_wr_wake | p_wr_wake[a_cls];
          add_wr_age = add_wr_age | p_wr_age[a_cls];
          add_wr_gop = add_wr_gop | p_wr_set[a_cls];
          for (a_b = 0; a_b < NC * 4; a_b = a_b + 1) begin
            if (p_wr_set[a_cls][a_b]) add_wr_rob[a_b*5+:5] = stage_gop[a_cls*`BV_GOP_W+32+:5];
          end
          add_evr[a_cls*NC+:NC] = p_evr_set[a_cls];
          add_evd[a_cls*NC+:NC] = p_evd_set[a_cls];
          for (a_o = 0; a_o < NC; a_o = a_o + 1) begin
            if (p_evr_set[a_cls][a_o])
              add_evr_rob[(a_cls*NC+a_o)*5+:5] = stage_gop[a_cls*`BV_GOP_W+32+:5];
            if (p_evd_set[a_cls][a_o])
              add_evd_rob[(a_cls*NC+a_o)*5+:5] = stage_gop[a_cls*`BV_GOP_W+32+:5];
          end
        end
      end
    end
  end

  // Each entry moves one step closer every cycle; killed writes and events are dropped on the way.

  always @(posedge clk) begin
    if (rst) begin
      cal_rd_en    <= 0;
      cal_wr_en    <= 0;
      cal_fu       <= 0;
      cal_xw       <= 0;
      cal_route_en <= 0;
      cal_evr      <= 0;
      cal_evd      <= 0;
    end else begin
      for (k_e = 0; k_e < NC * 4; k_e = k_e + 1) begin
        if (k_e < (NC - 1) * 4) begin
          cal_rd_en[k_e] <= cal_rd_en[k_e+4] | add_rd_en[k_e+4];
          cal_wr_en[k_e] <= (cal_wr_en[k_e+4] & ~(cal_wr_gop[k_e+4] & kill_vec[cal_wr_rob[(k_e+4)*5+:5]])) |
                          add_wr_en[k_e+4];
        end else begin
          cal_rd_en[k_e] <= 1'b0;
          cal_wr_en[k_e] <= 1'b0;
        end
      end
      for (k_cls = 0; k_cls < NCLS; k_cls = k_cls + 1) begin
        for (k_o = 0; k_o < NC; k_o = k_o + 1) begin
          if (k_o < NC - 1) begin
            cal_fu[k_cls*NC+k_o] <= cal_fu[k_cls*NC+k_o+1] | add_fu[k_cls*NC+k_o+1];
            cal_xw[k_cls*NC+k_o] <= cal_xw[k_cls*NC+k_o+1] | add_xw[k_cls*NC+k_o+1];
            cal_evr[k_cls*NC+k_o] <= (cal_evr[k_cls*NC+k_o+1] & ~kill_vec[cal_evr_rob[(k_cls*NC+k_o+1)*5+:5]]) |
                                 add_evr[k_cls*NC+k_o+1];
            cal_evd[k_cls*NC+k_o] <= (cal_evd[k_cls*NC+k_o+1] & ~kill_vec[cal_evd_rob[(k_cls*NC+k_o+1)*5+:5]]) |
                                 add_evd[k_cls*NC+k_o+1];
          end else begin
            cal_fu[k_cls*NC+k_o]  <= 1'b0;
            cal_xw[k_cls*NC+k_o]  <= 1'b0;
            cal_evr[k_cls*NC+k_o] <= 1'b0;
            cal_evd[k_cls*NC+k_o] <= 1'b0;
          end
        end
      end
      for (k_e = 0; k_e < 9 * NC; k_e = k_e + 1) begin
        if (k_e % NC != NC - 1) cal_route_en[k_e] <= cal_route_en[k_e+1] | add_route_en[k_e+1];
        else cal_route_en[k_e] <= 1'b0;
      end
    end
  end

  // Payload fields need no reset; every use is qualified by an enable above.
  always @(posedge clk) begin
    for (p_e = (NC - 1) * 4; p_e < NC * 4; p_e = p_e + 1) begin
      cal_rd_addr[p_e*6+:6]     <= 6'd0;
      cal_wr_addr[p_e*6+:6]     <= 6'd0;
      cal_wr_src[p_e*4+:4]      <= 4'd0;
      cal_wr_old_en[p_e]        <= 1'b0;
      cal_wr_old_bank[p_e*2+:2] <= 2'd0;
      cal_wr_wake[p_e]          <= 1'b0;
      cal_wr_age[p_e*2+:2]      <= 2'd0;
      cal_wr_rob[p_e*5+:5]      <= 5'd0;
      cal_wr_gop[p_e]           <= 1'b0;
    end
    for (p_e = 0; p_e < (NC - 1) * 4; p_e = p_e + 1) begin
      cal_rd_addr[p_e*6+:6]       <= add_rd_en[p_e+4] ? add_rd_addr[(p_e+4)*6+:6] : cal_rd_addr[(p_e+4)*6+:6];
      cal_wr_addr[p_e*6+:6]       <= add_wr_en[p_e+4] ? add_wr_addr[(p_e+4)*6+:6] : cal_wr_addr[(p_e+4)*6+:6];
      cal_wr_src[p_e*4+:4]        <= add_wr_en[p_e+4] ? add_wr_src[(p_e+4)*4+:4] : cal_wr_src[(p_e+4)*4+:4];
      cal_wr_old_en[p_e] <= add_wr_en[p_e+4] ? add_wr_old_en[p_e+4] : cal_wr_old_en[p_e+4];
      cal_wr_old_bank[p_e*2+:2]   <= add_wr_en[p_e+4] ? add_wr_old_bank[(p_e+4)*2+:2] :
                                                    cal_wr_old_bank[(p_e+4)*2+:2];
      cal_wr_wake[p_e] <= add_wr_en[p_e+4] ? add_wr_wake[p_e+4] : cal_wr_wake[p_e+4];
      cal_wr_age[p_e*2+:2]        <= add_wr_en[p_e+4] ? add_wr_age[(p_e+4)*2+:2] : cal_wr_age[(p_e+4)*2+:2];
      cal_wr_rob[p_e*5+:5]        <= add_wr_en[p_e+4] ? add_wr_rob[(p_e+4)*5+:5] : cal_wr_rob[(p_e+4)*5+:5];
      cal_wr_gop[p_e] <= add_wr_en[p_e+4] ? add_wr_gop[p_e+4] : cal_wr_gop[p_e+4];
    end
    for (p_e = 0; p_e < 9 * NC; p_e = p_e + 1) begin
      if (p_e % NC == NC - 1) begin
        cal_route_bank[p_e*2+:2]  <= 2'd0;
        cal_route_entry[p_e*3+:3] <= 3'd0;
      end else begin
        cal_route_bank[p_e*2+:2]  <= add_route_en[p_e+1] ? add_route_bank[(p_e+1)*2+:2] :
                                                        cal_route_bank[(p_e+1)*2+:2];
        cal_route_entry[p_e*3+:3] <= add_route_en[p_e+1] ? add_route_entry[(p_e+1)*3+:3] :
                                                        cal_route_entry[(p_e+1)*3+:3];
      end
    end
    for (p_e = 0; p_e < NCLS * NC; p_e = p_e + 1) begin
      if (p_e % NC == NC - 1) begin
        cal_evr_rob[p_e*5+:5] <= 5'd0;
        cal_evd_rob[p_e*5+:5] <= 5'd0;
      end else begin
        cal_evr_rob[p_e*5+:5] <= add_evr[p_e+1] ? add_evr_rob[(p_e+1)*5+:5] : cal_evr_rob[(p_e+1)*5+:5];
        cal_evd_rob[p_e*5+:5] <= add_evd[p_e+1] ? add_evd_rob[(p_e+1)*5+:5] : cal_evd_rob[(p_e+1)*5+:5];
      end
    end
  end

  // START SLOTS
  // A class starts at most one group-op a cycle, so its payload waits in the slot of its start cycle.
  // Eight slots suffice while no group-op starts more than nine cycles after acceptance, because a
  // slot is then refilled no earlier than the cycle its previous payload is read. Each class keeps
  // its own slot arrays to hold every array under the synthesis memory limit.
  // mask channels use 32 of their 128 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9*128-1:0] route_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9*15-1:0] route_param;
  wire [NCLS-1:0] pop;
  wire [NCLS*FU_W-1:0] head_field;
  wire [NCLS*5-1:0] head_rob;
  wire [NCLS*24-1:0] head_post;
  reg [FU_W-1:0] fu_now_reg[0:NCLS-1];
  wire [NCLS*4*`BV_LXOP_W-1:0] xop_next;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_slot
      reg [FU_W-1:0] field_mem[0:7];
      reg [4:0] rob_mem[0:7];
      reg [14:0] param_mem[0:7];
      reg [23:0] post_mem[0:7];
      reg [31:0] mask_mem[0:7];
      reg [127:0] x1_mem[0:7];
      reg [127:0] x2_mem[0:7];
      wire [2:0] route_now;
      wire [8:0] route_slot;
      genvar ch;
      genvar ln;

      for (ch = 0; ch < 3; ch = ch + 1) begin : g_route
        assign route_now[ch] = cal_route_en[(c*3+ch)*NC];
        assign route_slot[ch*3+:3] = cal_route_entry[((c*3+ch)*NC)*3+:3];
        assign route_param[(c*3+ch)*15+:15] = param_mem[route_slot[ch*3+:3]];
      end

      always @(posedge clk) begin
        if (route_now[0]) mask_mem[route_slot[2:0]] <= route_data[(c*3)*128+:32];
        if (route_now[1]) x1_mem[route_slot[5:3]] <= route_data[(c*3+1)*128+:128];
        if (route_now[2]) x2_mem[route_slot[8:6]] <= route_data[(c*3+2)*128+:128];
        // A payload may be pushed into the slot whose payload starts next; the push wins
        if (accept[c]) begin
          field_mem[push_slot[c]] <= p_fu_field[c];
          rob_mem[push_slot[c]]   <= stage_gop[c*`BV_GOP_W+32+:5];
          param_mem[push_slot[c]] <= p_route_param[c];
          post_mem[push_slot[c]]  <= p_post[c];
          mask_mem[push_slot[c]]  <= 32'd0;
          x1_mem[push_slot[c]]    <= 128'd0;
          x2_mem[push_slot[c]]    <= 128'd0;
        end
      end

      // Operands routed in the pop cycle bypass their slot
      wire [31:0] mask_head = (route_now[0] && route_slot[2:0] == pop_slot) ?
          route_data[(c*3)*128+:32] : mask_mem[pop_slot];
      wire [127:0] x1_head = (route_now[1] && route_slot[5:3] == pop_slot) ?
          route_data[(c*3+1)*128+:128] : x1_mem[pop_slot];
      wire [127:0] x2_head = (route_now[2] && route_slot[8:6] == pop_slot) ?
          route_data[(c*3+2)*128+:128] : x2_mem[pop_slot];

      assign pop[c] = cal_fu[c*NC+1];
      assign head_field[c*FU_W+:FU_W] = field_mem[pop_slot];
      assign head_rob[c*5+:5] = rob_mem[pop_slot];
      assign head_post[c*24+:24] = post_mem[pop_slot];
      for (ln = 0; ln < 4; ln = ln + 1) begin : g_xop
        assign xop_next[(ln*NCLS+c)*`BV_LXOP_W+:`BV_LXOP_W] = pop[c] ? {
          x2_head[ln*32+:32], x1_head[ln*32+:32], mask_head[ln*8+:8]
        } : {`BV_LXOP_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) slot_reg <= 3'd0;
    else slot_reg <= slot_reg + 3'd1;
    for (fp_cls = 0; fp_cls < NCLS; fp_cls = fp_cls + 1) begin
      if (rst) begin
        lastf_reg[fp_cls]  <= 5'd0;
        wmax_reg[fp_cls]   <= 5'd0;
        fu_now_reg[fp_cls] <= {FU_W{1'b0}};
      end else begin
        if (accept[fp_cls] && p_wmax[fp_cls] > wmax_reg[fp_cls])
          wmax_reg[fp_cls] <= p_wmax[fp_cls] - 5'd1;
        else if (wmax_reg[fp_cls] != 5'd0) wmax_reg[fp_cls] <= wmax_reg[fp_cls] - 5'd1;
        if (accept[fp_cls] && p_fu_off[fp_cls] > lastf_reg[fp_cls])
          lastf_reg[fp_cls] <= p_fu_off[fp_cls] - 5'd1;
        else if (lastf_reg[fp_cls] != 5'd0) lastf_reg[fp_cls] <= lastf_reg[fp_cls] - 5'd1;
        fu_now_reg[fp_cls] <= pop[fp_cls] ? head_field[fp_cls*FU_W+:FU_W] : {FU_W{1'b0}};
      end
    end
  end

  // RESULT TRACKING
  // Each start is followed to the cycle its four lane results are aligned.
  localparam PD = `BV_LAT_FMA + 4;
  reg [PD-1:0] post_valid_reg[0:NCLS-1];
  reg [4:0] post_rob_reg[0:NCLS-1][0:PD-1];
  reg [23:0] post_reg[0:NCLS-1][0:PD-1];
  reg [NCLS-1:0] post_now_valid;
  reg [NCLS*24-1:0] post_now;
  reg [4:0] post_now_rob[0:NCLS-1];

  always @(*) begin
    for (pn_cls = 0; pn_cls < NCLS; pn_cls = pn_cls + 1) begin
      pn_st = ((pn_cls == `BV_LCLS_INT) ? 4'd`BV_LAT_ALU : (pn_cls == `BV_LCLS_MUL) ? 4'd`BV_LAT_MUL : 4'd`BV_LAT_FMA) + 4'd3;
      post_now_valid[pn_cls] = post_valid_reg[pn_cls][pn_st];
      post_now[pn_cls*24+:24] = post_reg[pn_cls][pn_st];
      post_now_rob[pn_cls] = post_rob_reg[pn_cls][pn_st];
    end
  end

  always @(posedge clk) begin
    for (ps_cls = 0; ps_cls < NCLS; ps_cls = ps_cls + 1) begin
      if (rst) begin
        post_valid_reg[ps_cls] <= {PD{1'b0}};
      end else begin
        post_valid_reg[ps_cls][0] <= pop[ps_cls] & ~kill_vec[head_rob[ps_cls*5+:5]];
        for (ps_st = 1; ps_st < PD; ps_st = ps_st + 1) begin
          post_valid_reg[ps_cls][ps_st] <= post_valid_reg[ps_cls][ps_st-1] & ~kill_vec[post_rob_reg[ps_cls][ps_st-1]];
        end
      end
      post_rob_reg[ps_cls][0] <= head_rob[ps_cls*5+:5];
      post_reg[ps_cls][0] <= head_post[ps_cls*24+:24];
      for (ps_st = 1; ps_st < PD; ps_st = ps_st + 1) begin
        post_rob_reg[ps_cls][ps_st] <= post_rob_reg[ps_cls][ps_st-1];
        post_reg[ps_cls][ps_st] <= post_reg[ps_cls][ps_st-1];
      end
    end
  end

  // LANE-CROSS STAGE
  reg [2:0] crd_valid_reg[0:CR_LAT-1];
  reg [2:0] crd_zero_reg[0:CR_LAT-1];
  reg [5:0] crd_bank_reg[0:CR_LAT-1];
  wire [2:0] crd_valid;
  wire [3*256-1:0] crd_data;
  wire [NCLS*4*`BV_LXW_W-1:0] xwr;
  wire [NCLS-1:0] res_vxsat;
  wire [4:0] res_fflags;

  always @(posedge clk) begin
    if (rst) begin
      for (cr_st = 0; cr_st < CR_LAT; cr_st = cr_st + 1) crd_valid_reg[cr_st] <= 3'd0;
    end else begin
      crd_valid_reg[0] <= {pm_rd_go, st_rd_go, ld_rd_go};
      for (cr_st = 1; cr_st < CR_LAT; cr_st = cr_st + 1)
      crd_valid_reg[cr_st] <= crd_valid_reg[cr_st-1];
    end
    crd_zero_reg[0] <= {s_pm_rd_zero, s_st_rd_zero, s_ld_rd_zero};
    crd_bank_reg[0] <= {pm_rd_bank, st_rd_bank, ld_rd_bank};
    for (cr_st = 1; cr_st < CR_LAT; cr_st = cr_st + 1) begin
      crd_zero_reg[cr_st] <= crd_zero_reg[cr_st-1];
      crd_bank_reg[cr_st] <= crd_bank_reg[cr_st-1];
    end
  end

  bv_seq_xlane u_xlane (
      .clk(clk),
      .rst(rst),
      .s_lane_ret(s_lane_ret),
      .s_route_en({
        cal_route_en[8*NC],
        cal_route_en[7*NC],
        cal_route_en[6*NC],
        cal_route_en[5*NC],
        cal_route_en[4*NC],
        cal_route_en[3*NC],
        cal_route_en[2*NC],
        cal_route_en[1*NC],
        cal_route_en[0]
      }),
      .s_route_bank({
        cal_route_bank[8*NC*2+:2],
        cal_route_bank[7*NC*2+:2],
        cal_route_bank[6*NC*2+:2],
        cal_route_bank[5*NC*2+:2],
        cal_route_bank[4*NC*2+:2],
        cal_route_bank[3*NC*2+:2],
        cal_route_bank[2*NC*2+:2],
        cal_route_bank[1*NC*2+:2],
        cal_route_bank[1:0]
      }),
      .s_route_param(route_param),
      .m_route_data(route_data),
      .s_crd_en(crd_valid_reg[CR_LAT-1]),
      .s_crd_zero(crd_zero_reg[CR_LAT-1]),
      .s_crd_bank(crd_bank_reg[CR_LAT-1]),
      .m_crd_valid(crd_valid),
      .m_crd_data(crd_data),
      .s_post_valid(post_now_valid),
      .s_post(post_now),
      .m_xwr(xwr),
      .m_vxsat(res_vxsat),
      .m_fflags(res_fflags)
  );

  assign m_ld_rd_valid = crd_valid[0];
  assign m_st_rd_valid = crd_valid[1];
  assign m_pm_rd_valid = crd_valid[2];
  assign m_ld_rd_data  = crd_data[0+:256];
  assign m_st_rd_data  = crd_data[256+:256];
  assign m_pm_rd_data  = crd_data[512+:256];

  // CENTRAL WRITE DATA
  reg [287:0] ld_wr_reg[0:CW_LAT-2];
  reg [287:0] pm_wr_reg[0:CW_LAT-2];

  always @(posedge clk) begin
    ld_wr_reg[0] <= {s_ld_wr_strb, s_ld_wr_data};
    pm_wr_reg[0] <= {s_pm_wr_strb, s_pm_wr_data};
    for (cw_st = 1; cw_st < CW_LAT - 1; cw_st = cw_st + 1) begin
      ld_wr_reg[cw_st] <= ld_wr_reg[cw_st-1];
      pm_wr_reg[cw_st] <= pm_wr_reg[cw_st-1];
    end
  end

  // SKEW CHAIN
  // Lane l runs every command l cycles after lane 0; killed writes are dropped between stages.
  reg [COMMON_W-1:0] common_reg[1:3];
  reg [19:0] chain_rob_reg[1:3];
  reg [3:0] chain_gop_reg[1:3];
  wire [COMMON_W-1:0] common[0:3];
  wire [19:0] chain_rob[0:3];
  wire [3:0] chain_gop[0:3];
  reg [COMMON_W-1:0] common_next[1:3];
  reg [SPEC_W-1:0] spec_next[0:3];

  genvar bk;
  generate
    for (bk = 0; bk < 4; bk = bk + 1) begin : g_common
      assign common[0][`BV_LCMD_RD_LSB+bk*`BV_LRD_W+:`BV_LRD_W] = {
        cal_rd_addr[bk*6+:6], cal_rd_en[bk]
      };
      assign common[0][`BV_LCMD_WR_LSB+bk*`BV_LWR_W+:`BV_LWR_W] = {
        cal_wr_age[bk*2+:2],
        cal_wr_old_bank[bk*2+:2],
        cal_wr_old_en[bk],
        cal_wr_src[bk*4+:4],
        cal_wr_addr[bk*6+:6],
        cal_wr_en[bk]
      };
      assign chain_rob[0][bk*5+:5] = cal_wr_rob[bk*5+:5];
      assign chain_gop[0][bk] = cal_wr_gop[bk];
    end
    for (c = 0; c < NCLS; c = c + 1) begin : g_fu_now
      assign common[0][`BV_LCMD_FU_LSB+c*FU_W+:FU_W] = fu_now_reg[c];
    end
    for (c = 1; c < 4; c = c + 1) begin : g_chain
      assign common[c]    = common_reg[c];
      assign chain_rob[c] = chain_rob_reg[c];
      assign chain_gop[c] = chain_gop_reg[c];
    end
  endgenerate


  always @(*) begin
    for (cn_lane = 1; cn_lane < 4; cn_lane = cn_lane + 1) begin
      common_next[cn_lane] = common[cn_lane-1];
      for (cn_b = 0; cn_b < 4; cn_b = cn_b + 1) begin
        if (chain_gop[cn_lane-1][cn_b] && kill_vec[chain_rob[cn_lane-1][cn_b*5+:5]]) begin
          common_next[cn_lane][`BV_LCMD_WR_LSB+cn_b*`BV_LWR_W] = 1'b0;
        end
      end
    end
    for (cn_lane = 0; cn_lane < 4; cn_lane = cn_lane + 1) begin
      spec_next[cn_lane] = {SPEC_W{1'b0}};
      for (cn_cls = 0; cn_cls < NCLS; cn_cls = cn_cls + 1) begin
        spec_next[cn_lane][cn_cls*`BV_LXOP_W+:`BV_LXOP_W] = xop_next[(cn_lane*NCLS+cn_cls)*`BV_LXOP_W+:`BV_LXOP_W];
        spec_next[cn_lane][`BV_LCMD_XWR_LSB-COMMON_W+cn_cls*`BV_LXW_W+:`BV_LXW_W] =
            xwr[(cn_cls*4+cn_lane)*`BV_LXW_W+:`BV_LXW_W];
      end
      spec_next[cn_lane][`BV_LCMD_LDW_LSB-COMMON_W+:`BV_LCW_W] = {
        ld_wr_reg[CW_LAT-2][256+cn_lane*8+:8], ld_wr_reg[CW_LAT-2][cn_lane*64+:64]
      };
      spec_next[cn_lane][`BV_LCMD_PMW_LSB-COMMON_W+:`BV_LCW_W] = {
        pm_wr_reg[CW_LAT-2][256+cn_lane*8+:8], pm_wr_reg[CW_LAT-2][cn_lane*64+:64]
      };
    end
  end

  always @(posedge clk) begin
    for (cs_lane = 1; cs_lane < 4; cs_lane = cs_lane + 1) begin
      if (rst) begin
        common_reg[cs_lane] <= {COMMON_W{1'b0}};
      end else begin
        common_reg[cs_lane] <= common_next[cs_lane];
      end
      chain_rob_reg[cs_lane] <= chain_rob[cs_lane-1];
      chain_gop_reg[cs_lane] <= chain_gop[cs_lane-1];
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

  // WAKEUPS
  generate
    for (bk = 0; bk < 4; bk = bk + 1) begin : g_wake
      wire [5:0] preg = cal_wr_addr[(2*4+bk)*6+:6];
      assign m_wake_valid[bk] = cal_wr_en[2*4+bk] & cal_wr_wake[2*4+bk] &
                                ~(cal_wr_gop[2*4+bk] & kill_vec[cal_wr_rob[(2*4+bk)*5+:5]]);
      assign m_wake_preg[bk*6+:6] = preg;
      localparam [1:0] BANK = bk;
      assign m_wake_group[bk*2+:2] = BANK - preg[1:0];
    end
  endgenerate

  // COMPLETION EVENTS
  reg [31:0] vxsat_reg[0:NCLS-1];
  reg [4:0] fflags_reg[0:31];

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_event
      wire [4:0] rdone_rob = cal_evr_rob[(c*NC)*5+:5];
      wire [4:0] done_rob = cal_evd_rob[(c*NC)*5+:5];
      assign m_rdone_valid[c] = cal_evr[c*NC] & ~kill_vec[rdone_rob];
      assign m_rdone_rob[c*5+:5] = rdone_rob;
      assign m_done_valid[c] = cal_evd[c*NC] & ~kill_vec[done_rob];
      assign m_done_rob[c*5+:5] = done_rob;
      assign m_done_vxsat[c] = vxsat_reg[c][done_rob];
      assign m_done_fflags[c*5+:5] = (c == `BV_LCLS_FP) ? fflags_reg[done_rob] : 5'd0;
    end
  endgenerate


  always @(posedge clk) begin
    for (ev_cls = 0; ev_cls < NCLS; ev_cls = ev_cls + 1) begin
      for (ev_r = 0; ev_r < 32; ev_r = ev_r + 1) begin
        if (rst || kill_vec[ev_r] || (cal_evd[ev_cls*NC] && cal_evd_rob[(ev_cls*NC)*5+:5] == ev_r[4:0])) begin
          vxsat_reg[ev_cls][ev_r] <= 1'b0;
        end else if (post_now_valid[ev_cls] && post_now_rob[ev_cls] == ev_r[4:0] && res_vxsat[ev_cls]) begin
          vxsat_reg[ev_cls][ev_r] <= 1'b1;
        end
      end
    end
    for (ev_r = 0; ev_r < 32; ev_r = ev_r + 1) begin
      if (rst || kill_vec[ev_r] ||
          (cal_evd[`BV_LCLS_FP*NC] && cal_evd_rob[(`BV_LCLS_FP*NC)*5+:5] == ev_r[4:0])) begin
        fflags_reg[ev_r] <= 5'd0;
      end else if (post_now_valid[`BV_LCLS_FP] && post_now_rob[`BV_LCLS_FP] == ev_r[4:0]) begin
        fflags_reg[ev_r] <= fflags_reg[ev_r] | res_fflags;
      end
    end
  end

  // IDLE
  reg busy_any;
  integer i_idle;
  integer c_idle;
  integer l_idle;
  integer b_idle;

  always @(*) begin
    busy_any = (|stage_valid) | (|cal_rd_en) | (|cal_wr_en) | (|cal_fu) | (|cal_route_en) |
               (|cal_evr) | (|cal_evd) | (|crd_valid);
    for (i_idle = 0; i_idle < CR_LAT; i_idle = i_idle + 1) begin
      busy_any = busy_any | (|crd_valid_reg[i_idle]);
    end
    for (c_idle = 0; c_idle < NCLS; c_idle = c_idle + 1) begin
      busy_any = busy_any | (|post_valid_reg[c_idle]) | fu_now_reg[c_idle][`BV_LFU_VALID];
    end
    for (l_idle = 1; l_idle < 4; l_idle = l_idle + 1) begin
      for (b_idle = 0; b_idle < 4; b_idle = b_idle + 1) begin
        busy_any = busy_any | common_reg[l_idle][`BV_LCMD_RD_LSB+b_idle*`BV_LRD_W] |
                   common_reg[l_idle][`BV_LCMD_WR_LSB+b_idle*`BV_LWR_W];
      end
      for (c_idle = 0; c_idle < NCLS; c_idle = c_idle + 1) begin
        busy_any = busy_any | common_reg[l_idle][`BV_LCMD_FU_LSB+c_idle*FU_W];
      end
    end
  end

  assign m_idle = ~busy_any;

endmodule
