// Lane sequencer: issues group-ops in lane-0 time and drives the skew chain to the four lanes.
`include "bv_defs.vh"

module bv_lane_seq (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire [          `BV_LANE_CLASSES-1:0] s_gop_valid,
    output wire [          `BV_LANE_CLASSES-1:0] s_gop_ready,
    input  wire [`BV_LANE_CLASSES*`BV_GOP_W-1:0] s_gop,
    input  wire [          `BV_LANE_CLASSES-1:0] s_ahead_valid,
    input  wire [`BV_LANE_CLASSES*`BV_AHD_W-1:0] s_ahead,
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
    input  wire                                  s_pm_rd_whole,
    output wire                                  m_pm_rd_valid,
    output wire [                         255:0] m_pm_rd_data,
    output wire [                         767:0] m_pm_rd_upper,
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
    input  wire                                  s_pm_wr_old,
    input  wire [                           5:0] s_pm_wr_old_preg,
    input  wire                                  s_pm_wr_late,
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


  // Offsets and bank numbers are summed in integer width and cut to their fields.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam H = `BV_SEQ_HORIZON;
  localparam NCLS = `BV_LANE_CLASSES;
  localparam FU_W = `BV_LFU_W;
  localparam CW_LAT = 3;  // central write grant to lane-0 write

  // KILL
  // The kill is registered here and only sets the killed bit of every stage and entry, in the
  // cycle after it arrives. Every later decision reads those bits.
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

  wire [31:0] kill_vec = kill_reg ? kill_mask_reg : 32'd0;

  // RESERVATIONS
  // Entry o describes the cycle o cycles from now; entry 0 is what lane 0 does this cycle.
  wire [H*4-1:0] rd_busy;
  wire [23:0] rd_addr_now;
  wire [H*4-1:0] wr_busy;
  wire [71:0] wr_addr;  // offsets 0 to 2
  wire [15:0] wr_src_now;
  wire [3:0] wr_old_en_now;
  wire [7:0] wr_old_bank_now;
  wire [3:0] wake_flag;
  wire [7:0] wr_age_now;
  wire [19:0] wr_rob_now;
  wire [3:0] wr_killable_now;
  wire [NCLS*H-1:0] fu_busy;
  wire [NCLS*H-1:0] xw_busy;
  wire [9*H-1:0] route_en;
  wire [17:0] route_bank_now;
  wire [26:0] route_slot_now;
  // only the bound checker reads the new slots
  /* verilator lint_off UNUSEDSIGNAL */
  wire [H*4-1:0] add_rd_en;
  wire [H*4-1:0] add_wr_en;
  /* verilator lint_on UNUSEDSIGNAL */

  // CENTRAL PORTS
  wire [NCLS*4-1:0] stage_rd_banks;
  wire [3:0] stage_wr_banks;
  wire [3:0] central_rd_request;
  wire [3:0] central_wr_request;
  wire [H*4-1:0] rd_blocked;
  wire [H*4-1:0] wr_blocked;
  wire [7:0] central_rd_en;
  wire [47:0] central_rd_addr;
  wire [3:0] central_wr_en;
  wire [23:0] central_wr_addr;
  wire [3:0] central_wr_wake;
  wire [19:0] central_wr_rob;
  wire [3:0] central_wr_killable;
  wire [3:0] central_wr_killed;
  wire [15:0] central_wr_src;
  wire [3:0] central_wr_old_en;
  wire [7:0] central_wr_old_bank;
  wire pm_wr_late;
  wire [2:0] crd_en;
  wire [2:0] crd_zero;
  wire [5:0] crd_bank;
  wire crd_whole;
  wire central_busy;
  // only the bound checker reads the banks taken
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] central_next_banks;
  wire [3:0] central_second_banks;
  wire [3:0] central_write_banks;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] wr_next_en = wr_busy[4+:4];
  wire [23:0] wr_next_addr = wr_addr[4*6+:24];



  // DIVIDER WRITE REQUESTS
  wire [1:0] divider_busy;
  wire [1:0] divider_waiting;
  wire [3:0] divider_request_bank;
  wire [1:0] divider_grant;
  wire [11:0] divider_pd;
  wire [9:0] divider_rob;
  wire [1:0] divider_last;
  // INPUT STAGE
  wire [NCLS*5-1:0] last_start;
  // Group-ops are placed from a register, one cycle after the handshake. The stage has a skid
  // entry, so ready depends on occupancy only and a full-rate stream is never throttled.
  wire [NCLS*`BV_GOP_W-1:0] stage_gop;
  wire [NCLS-1:0] stage_valid;
  wire [NCLS-1:0] stage_killed;
  wire [NCLS-1:0] stage_killed_next;
  wire [NCLS*2-1:0] stage_age;
  wire [NCLS*`BV_GOP_W-1:0] stage_next_gop;
  wire [NCLS*`BV_GOP_W-1:0] stage_next_raw;
  wire [NCLS-1:0] stage_next_valid;
  wire [NCLS*3-1:0] buffered;
  wire [NCLS*8-1:0] stage_next_ahead;
  wire [NCLS-1:0] stage_ahead_chained;
  wire [NCLS-1:0] stage_ahead_take;
  wire [NCLS-1:0] stage_load;
  wire [NCLS-1:0] accept;
  wire [NCLS*3-1:0] ahead_grant;
  wire [NCLS*3*2-1:0] ahead_bank;
  wire [NCLS*3*6-1:0] ahead_addr;
  reg [3:0] stage_rd_next;
  // only the bound checker reads the offers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] collect_offer;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] ahead_blocked = rd_busy[4+:4] | central_rd_request | stage_rd_next;

  bv_seq_stage u_stage (
      .clk            (clk),
      .rst            (rst),
      .s_gop_valid    (s_gop_valid),
      .s_gop_ready    (s_gop_ready),
      .s_gop          (s_gop),
      .s_kill_vec     (kill_vec),
      .s_accept       (accept),
      .s_last_start   (last_start),
      .s_written_en   (wr_next_en),
      .s_written_addr (wr_next_addr),
      .s_ahead_blocked(ahead_blocked),
      .s_buffered     (buffered),
      .m_gop          (stage_gop),
      .m_valid        (stage_valid),
      .m_killed       (stage_killed),
      .m_killed_next  (stage_killed_next),
      .m_age          (stage_age),
      .m_next_gop     (stage_next_gop),
      .m_next_raw     (stage_next_raw),
      .m_next_valid   (stage_next_valid),
      .m_next_ahead   (stage_next_ahead),
      .m_ahead_chained(stage_ahead_chained),
      .m_ahead_take   (stage_ahead_take),
      .m_load         (stage_load),
      .m_rd_banks     (stage_rd_banks),
      .m_wr_banks     (stage_wr_banks),
      .m_ahead_grant  (ahead_grant),
      .m_ahead_bank   (ahead_bank),
      .m_ahead_addr   (ahead_addr)
  );

  genvar c;

  // GROUP-OP PATTERNS
  wire [NCLS*4-1:0] pattern_wr_en;
  wire [NCLS*20-1:0] pattern_wr_off;
  wire [NCLS*8-1:0] pattern_wr_bank;
  wire [NCLS*16-1:0] pattern_wr_src;
  wire [NCLS*4-1:0] pattern_wr_old_en;
  wire [NCLS*8-1:0] pattern_wr_old_bank;
  wire [NCLS-1:0] pattern_unit_write;
  wire [NCLS-1:0] pattern_divide;
  wire [NCLS*5-1:0] pattern_start;
  wire [NCLS*5-1:0] pattern_rd_last;
  wire [NCLS*5-1:0] pattern_wr_last;
  wire [NCLS-1:0] pattern_last;
  wire [NCLS*(`BV_LFU_MASKED+1)-1:0] pattern_fu_field;
  wire [NCLS*9*15-1:0] pattern_operands;
  wire [NCLS*15-1:0] pattern_route_param;
  wire [NCLS*24-1:0] pattern_post_info;
  wire [NCLS*4-1:0] pattern_rd_next;


  integer rn;

  always @(*) begin
    stage_rd_next = 4'd0;
    for (rn = 0; rn < NCLS; rn = rn + 1) begin
      if (stage_valid[rn]) stage_rd_next = stage_rd_next | pattern_rd_next[rn*4+:4];
    end
  end

  // PLACEMENT
  wire [NCLS-1:0] track_room;
  wire [NCLS*4-1:0] form_taken;
  wire [NCLS*4-1:0] delay;
  wire [NCLS*3-1:0] delay_pick;
  wire [NCLS*2-1:0] late;
  // the integer class's start above the slot ring is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NCLS*5-1:0] start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NCLS*H*4-1:0] take_rd_en;
  wire [NCLS*H*24-1:0] take_rd_addr;
  wire [NCLS*H*4-1:0] take_wr_en;
  wire [NCLS*H*24-1:0] take_wr_addr;
  wire [NCLS*H*4-1:0] take_wr_wake;
  wire [NCLS*H*20-1:0] take_wr_rob;
  wire [NCLS*H-1:0] take_fu;
  wire [NCLS*H-1:0] take_xw;
  wire [NCLS*3*H-1:0] take_route_en;
  wire [NCLS*3*H*2-1:0] take_route_bank;
  wire [NCLS*6-1:0] stage_pd;
  wire [NCLS*5-1:0] stage_rob;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_stage_fields
      assign stage_pd[c*6+:6]  = stage_gop[c*`BV_GOP_W+147+:6];
      assign stage_rob[c*5+:5] = stage_gop[c*`BV_GOP_W+32+:5];
    end
  endgenerate

  bv_seq_place u_place (
      .clk                  (clk),
      .s_load               (stage_load),
      .s_next_gop           (stage_next_gop),
      .s_next_ahead         (stage_next_ahead),
      .s_ahead_chained      (stage_ahead_chained),
      .s_ahead_take         (stage_ahead_take),
      .s_age                (stage_age),
      .s_last_start         (last_start),
      .s_valid              (stage_valid),
      .s_killed             (stage_killed),
      .s_pd                 (stage_pd),
      .s_rob                (stage_rob),
      .s_rd_blocked         (rd_blocked),
      .s_wr_blocked         (wr_blocked),
      .s_xw_busy            (xw_busy),
      .s_fu_busy            (fu_busy),
      .s_route_busy         (route_en),
      .s_divider_busy       (divider_busy),
      .s_track_room         (track_room),
      .m_accept             (accept),
      .m_form               (form_taken),
      .m_delay              (delay),
      .m_delay_pick         (delay_pick),
      .m_late               (late),
      .m_start              (start),
      .m_rd_en              (take_rd_en),
      .m_rd_addr            (take_rd_addr),
      .m_wr_en              (take_wr_en),
      .m_wr_addr            (take_wr_addr),
      .m_wr_wake            (take_wr_wake),
      .m_wr_rob             (take_wr_rob),
      .m_fu                 (take_fu),
      .m_xw                 (take_xw),
      .m_route_en           (take_route_en),
      .m_route_bank         (take_route_bank),
      .m_pattern_wr_en      (pattern_wr_en),
      .m_pattern_wr_off     (pattern_wr_off),
      .m_pattern_wr_bank    (pattern_wr_bank),
      .m_pattern_wr_src     (pattern_wr_src),
      .m_pattern_wr_old_en  (pattern_wr_old_en),
      .m_pattern_wr_old_bank(pattern_wr_old_bank),
      .m_pattern_unit_write (pattern_unit_write),
      .m_pattern_divide     (pattern_divide),
      .m_pattern_start      (pattern_start),
      .m_pattern_rd_last    (pattern_rd_last),
      .m_pattern_wr_last    (pattern_wr_last),
      .m_pattern_last       (pattern_last),
      .m_pattern_fu_field   (pattern_fu_field),
      .m_pattern_operands   (pattern_operands),
      .m_pattern_route_param(pattern_route_param),
      .m_pattern_post_info  (pattern_post_info),
      .m_pattern_rd_next    (pattern_rd_next)
  );

  // COLLECTOR BUFFERS
  wire [NCLS*9*15-1:0] start_operands;
  wire [3:0] collect_rd_en;
  wire [23:0] collect_rd_addr;
  wire [3:0] fill_now;
  wire [7:0] fill_cls_now;
  wire [3:0] fill_buf_now;
  wire [7:0] fill_slot_now;

  bv_seq_collect u_collect (
      .clk           (clk),
      .rst           (rst),
      .s_ahead_valid (s_ahead_valid),
      .s_ahead       (s_ahead),
      .s_kill_vec    (kill_vec),
      .s_next_valid  (stage_next_valid),
      .s_next_gop    (stage_next_raw),
      .s_load        (stage_load),
      .s_accept      (accept),
      .s_stage_gop   (stage_gop),
      .s_start       (pattern_start),
      .s_delay_pick  (delay_pick),
      .s_rd_free     (~rd_blocked[4+:4]),
      .s_rd_placed   (take_rd_en[4+:4] | take_rd_en[H*4+4+:4] | take_rd_en[2*H*4+4+:4] |
                      central_rd_en[3:0]),
      .s_operands    (pattern_operands),
      .m_buffered    (buffered),
      .m_operands    (start_operands),
      .m_rd_en       (collect_rd_en),
      .m_rd_offer    (collect_offer),
      .m_rd_addr     (collect_rd_addr),
      .m_fill_now    (fill_now),
      .m_fill_cls_now(fill_cls_now),
      .m_fill_buf_now(fill_buf_now),
      .m_fill_slot_now(fill_slot_now)
  );

  // START SLOTS
  wire [NCLS*3*H*3-1:0] take_route_slot;
  // mask channels use 32 of their 128 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9*128-1:0] route_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9*15-1:0] route_param;
  wire [NCLS*FU_W-1:0] fu_now;
  wire [NCLS*4*`BV_LXOP_W-1:0] xop_next;
  wire [NCLS-1:0] post_now_valid;
  wire [NCLS*24-1:0] post_now;
  wire [NCLS*5-1:0] post_now_rob;
  wire [NCLS-1:0] fu_next;
  wire [8:0] route_now_all;
  wire start_busy;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_fu_next
      assign fu_next[c] = fu_busy[c*H+1];
    end
    for (c = 0; c < 9; c = c + 1) begin : g_route_now
      assign route_now_all[c] = route_en[c*H];
    end
  endgenerate

  bv_seq_start u_start (
      .clk              (clk),
      .rst              (rst),
      .s_kill_vec       (kill_vec),
      .s_accept         (accept),
      .s_killed         (stage_killed_next),
      .s_rob            (stage_rob),
      .s_start          (pattern_start),
      .s_delay_pick     (delay_pick),
      .s_form           (form_taken),
      .s_operands       (start_operands),
      .s_fu_field       (pattern_fu_field),
      .s_route_param    (pattern_route_param),
      .s_post_info      (pattern_post_info),
      .s_take_route_en  (take_route_en),
      .s_fu_next        (fu_next),
      .s_route_now      (route_now_all),
      .s_route_slot     (route_slot_now),
      .s_route_data     (route_data),
      .m_take_route_slot(take_route_slot),
      .m_route_param    (route_param),
      .m_fu_now         (fu_now),
      .m_xop            (xop_next),
      .m_post_valid     (post_now_valid),
      .m_post           (post_now),
      .m_post_rob       (post_now_rob),
      .m_busy           (start_busy)
  );

  // CENTRAL PORT SLOTS
  bv_seq_central u_central (
      .clk              (clk),
      .rst              (rst),
      .s_kill_vec       (kill_vec),
      .s_ld_rd_valid    (s_ld_rd_valid),
      .s_ld_rd_ready    (s_ld_rd_ready),
      .s_ld_rd_preg     (s_ld_rd_preg),
      .s_ld_rd_group    (s_ld_rd_group),
      .s_ld_rd_zero     (s_ld_rd_zero),
      .s_st_rd_valid    (s_st_rd_valid),
      .s_st_rd_ready    (s_st_rd_ready),
      .s_st_rd_preg     (s_st_rd_preg),
      .s_st_rd_group    (s_st_rd_group),
      .s_st_rd_zero     (s_st_rd_zero),
      .s_pm_rd_valid    (s_pm_rd_valid),
      .s_pm_rd_ready    (s_pm_rd_ready),
      .s_pm_rd_preg     (s_pm_rd_preg),
      .s_pm_rd_group    (s_pm_rd_group),
      .s_pm_rd_zero     (s_pm_rd_zero),
      .s_pm_rd_whole    (s_pm_rd_whole),
      .s_ld_wr_valid    (s_ld_wr_valid),
      .s_ld_wr_ready    (s_ld_wr_ready),
      .s_ld_wr_preg     (s_ld_wr_preg),
      .s_ld_wr_group    (s_ld_wr_group),
      .s_ld_wr_final    (s_ld_wr_final),
      .s_pm_wr_valid    (s_pm_wr_valid),
      .s_pm_wr_ready    (s_pm_wr_ready),
      .s_pm_wr_preg     (s_pm_wr_preg),
      .s_pm_wr_group    (s_pm_wr_group),
      .s_pm_wr_final    (s_pm_wr_final),
      .s_pm_wr_old      (s_pm_wr_old),
      .s_pm_wr_old_preg (s_pm_wr_old_preg),
      .s_pm_wr_late     (s_pm_wr_late),
      .s_rd_busy        (rd_busy),
      .s_wr_busy        (wr_busy),
      .s_wr_addr        (wr_addr[24+:48]),
      .s_stage_rd_banks (stage_rd_banks),
      .s_stage_wr_banks (stage_wr_banks),
      .s_ahead_grant    (ahead_grant),
      .s_ahead_bank     (ahead_bank),
      .s_ahead_addr     (ahead_addr),
      .s_divider_waiting(divider_waiting),
      .s_divider_bank   (divider_request_bank),
      .s_divider_grant  (divider_grant),
      .s_divider_pd     (divider_pd),
      .s_divider_rob    (divider_rob),
      .m_rd_request     (central_rd_request),
      .m_wr_request     (central_wr_request),
      .m_rd_blocked     (rd_blocked),
      .m_wr_blocked     (wr_blocked),
      .m_rd_en          (central_rd_en),
      .m_rd_addr        (central_rd_addr),
      .m_wr_en          (central_wr_en),
      .m_wr_addr        (central_wr_addr),
      .m_wr_wake        (central_wr_wake),
      .m_wr_rob         (central_wr_rob),
      .m_wr_killable    (central_wr_killable),
      .m_wr_killed      (central_wr_killed),
      .m_wr_src         (central_wr_src),
      .m_wr_old_en      (central_wr_old_en),
      .m_wr_old_bank    (central_wr_old_bank),
      .m_pm_wr_late     (pm_wr_late),
      .m_crd_en         (crd_en),
      .m_crd_zero       (crd_zero),
      .m_crd_bank       (crd_bank),
      .m_crd_whole      (crd_whole),
      .m_next_banks     (central_next_banks),
      .m_second_banks   (central_second_banks),
      .m_write_banks    (central_write_banks),
      .m_busy           (central_busy)
  );

  // RESERVATION UPDATE
  bv_seq_resv u_resv (
      .clk                  (clk),
      .rst                  (rst),
      .s_kill_vec           (kill_vec),
      .s_class_killed       (stage_killed_next),
      .s_central_rd_en      (central_rd_en | {4'd0, collect_rd_en}),
      .s_central_rd_addr    (central_rd_addr | {24'd0, collect_rd_addr}),
      .s_central_wr_en      (central_wr_en),
      .s_central_wr_addr    (central_wr_addr),
      .s_central_wr_wake    (central_wr_wake),
      .s_central_wr_rob     (central_wr_rob),
      .s_central_wr_killable(central_wr_killable),
      .s_central_wr_killed  (central_wr_killed),
      .s_central_wr_src     (central_wr_src),
      .s_central_wr_old_en  (central_wr_old_en),
      .s_central_wr_old_bank(central_wr_old_bank),
      .s_take_rd_en         (take_rd_en),
      .s_take_rd_addr       (take_rd_addr),
      .s_take_wr_en         (take_wr_en),
      .s_take_wr_addr       (take_wr_addr),
      .s_take_wr_wake       (take_wr_wake),
      .s_take_wr_rob        (take_wr_rob),
      .s_take_fu            (take_fu),
      .s_take_xw            (take_xw),
      .s_take_route_en      (take_route_en),
      .s_take_route_bank    (take_route_bank),
      .s_take_route_slot    (take_route_slot),
      .s_accept             (accept),
      .s_delay_pick         (delay_pick),
      .s_late               (late),
      .s_unit_write         (pattern_unit_write),
      .s_wr_en              (pattern_wr_en),
      .s_wr_off             (pattern_wr_off),
      .s_wr_bank            (pattern_wr_bank),
      .s_wr_src             (pattern_wr_src),
      .s_wr_old_en          (pattern_wr_old_en),
      .s_wr_old_bank        (pattern_wr_old_bank),
      .m_rd_busy            (rd_busy),
      .m_rd_addr_now        (rd_addr_now),
      .m_wr_busy            (wr_busy),
      .m_wr_addr_near       (wr_addr),
      .m_wr_src_now         (wr_src_now),
      .m_wr_old_en_now      (wr_old_en_now),
      .m_wr_old_bank_now    (wr_old_bank_now),
      .m_wr_age_now         (wr_age_now),
      .m_wr_rob_now         (wr_rob_now),
      .m_wr_killable_now    (wr_killable_now),
      .m_wake_flag          (wake_flag),
      .m_fu_busy            (fu_busy),
      .m_xw_busy            (xw_busy),
      .m_route_en           (route_en),
      .m_route_bank_now     (route_bank_now),
      .m_route_slot_now     (route_slot_now),
      .m_add_rd_en          (add_rd_en),
      .m_add_wr_en          (add_wr_en)
  );


  // LANE-CROSS STAGE
  wire [2:0] crd_valid;
  wire [3*256-1:0] crd_data;
  wire [NCLS*4*`BV_LXW_W-1:0] xwr;
  wire [NCLS-1:0] res_vxsat;
  wire [4:0] res_fflags;
  wire [4:0] fdiv_fflags;

  bv_seq_xlane u_xlane (
      .clk          (clk),
      .rst          (rst),
      .s_lane_ret   (s_lane_ret),
      .s_route_en   (route_now_all),
      .s_route_bank (route_bank_now),
      .s_route_param(route_param),
      .m_route_data (route_data),
      .s_crd_en     (crd_en),
      .s_crd_zero   (crd_zero),
      .s_crd_bank   (crd_bank),
      .s_crd_whole  (crd_whole),
      .m_crd_valid  (crd_valid),
      .m_crd_data   (crd_data),
      .m_crd_upper  (m_pm_rd_upper),
      .s_post_valid (post_now_valid),
      .s_post       (post_now),
      .m_xwr        (xwr),
      .m_vxsat      (res_vxsat),
      .m_fflags     (res_fflags),
      .m_fdiv_fflags(fdiv_fflags)
  );

  assign m_ld_rd_valid = crd_valid[0];
  assign m_st_rd_valid = crd_valid[1];
  assign m_pm_rd_valid = crd_valid[2];
  assign m_ld_rd_data  = crd_data[0+:256];
  assign m_st_rd_data  = crd_data[256+:256];
  assign m_pm_rd_data  = crd_data[512+:256];

  // SKEW CHAIN
  wire chain_busy;

  bv_seq_chain u_chain (
      .clk          (clk),
      .rst          (rst),
      .s_kill_vec   (kill_vec),
      .s_rd_busy    (rd_busy[3:0]),
      .s_rd_addr    (rd_addr_now),
      .s_rd_fill    (fill_now),
      .s_rd_fill_cls(fill_cls_now),
      .s_rd_fill_buf(fill_buf_now),
      .s_rd_fill_slot(fill_slot_now),
      .s_wr_busy    (wr_busy[3:0]),
      .s_wr_addr    (wr_addr[23:0]),
      .s_wr_src     (wr_src_now),
      .s_wr_old_en  (wr_old_en_now),
      .s_wr_old_bank(wr_old_bank_now),
      .s_wr_age     (wr_age_now),
      .s_wr_rob     (wr_rob_now),
      .s_wr_killable(wr_killable_now),
      .s_fu_now     (fu_now),
      .s_xop        (xop_next),
      .s_xwr        (xwr),
      .s_ld_wr_data (s_ld_wr_data),
      .s_ld_wr_strb (s_ld_wr_strb),
      .s_pm_wr_data (s_pm_wr_data),
      .s_pm_wr_strb (s_pm_wr_strb),
      .s_pm_wr_late (pm_wr_late),
      .m_lane_cmd   (m_lane_cmd),
      .m_busy       (chain_busy)
  );


  // WAKEUPS
  genvar bk;

  generate
    for (bk = 0; bk < 4; bk = bk + 1) begin : g_wake
      localparam [1:0] BANK = bk;
      localparam WAKE_ENTRY = `BV_WAKE_LEAD * 4 + bk;
      wire [5:0] preg = wr_addr[WAKE_ENTRY*6+:6];
      assign m_wake_valid[bk] = wr_busy[WAKE_ENTRY] & wake_flag[bk];
      assign m_wake_preg[bk*6+:6] = preg;
      assign m_wake_group[bk*2+:2] = BANK - preg[1:0];
    end
  endgenerate

  // DIVIDERS
  bv_seq_dividers u_dividers (
      .clk           (clk),
      .rst           (rst),
      .s_kill_vec    (kill_vec),
      .s_accept      (accept),
      .s_killed      (stage_killed_next),
      .s_divide      (pattern_divide),
      .s_start       (pattern_start),
      .s_delay_pick  (delay_pick),
      .s_stage_gop   (stage_gop),
      .s_bank_busy   (wr_busy[CW_LAT*4+:4] | central_wr_request),
      .m_busy        (divider_busy),
      .m_waiting     (divider_waiting),
      .m_request_bank(divider_request_bank),
      .m_grant       (divider_grant),
      .m_pd          (divider_pd),
      .m_rob         (divider_rob),
      .m_last        (divider_last)
  );

  // COMPLETION EVENTS
  wire [NCLS-1:0] placed_first;
  wire [NCLS*3-1:0] placed_idx;
  wire events_busy;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_event_fields
      assign placed_first[c] = stage_gop[c*`BV_GOP_W+76];
      assign placed_idx[c*3+:3] = stage_gop[c*`BV_GOP_W+68+:3];
    end
  endgenerate

  bv_seq_events u_events (
      .clk          (clk),
      .rst          (rst),
      .s_kill_vec   (kill_vec),
      .s_accept     (accept),
      .s_killed     (stage_killed_next),
      .s_first      (placed_first),
      .s_rob        (stage_rob),
      .s_idx        (placed_idx),
      .s_start      (pattern_start),
      .s_delay_pick (delay_pick),
      .s_delay      (delay),
      .s_late       (late),
      .s_last       (pattern_last),
      .s_divide     (pattern_divide),
      .s_rd_last    (pattern_rd_last),
      .s_wr_last    (pattern_wr_last),
      .s_held_grant (divider_grant),
      .s_held_last  (divider_last),
      .s_held_rob   (divider_rob),
      .s_post_valid (post_now_valid),
      .s_post_rob   (post_now_rob),
      .s_res_vxsat  (res_vxsat),
      .s_res_fflags (res_fflags),
      .s_fdiv_fflags(fdiv_fflags),
      .m_last_start (last_start),
      .m_room       (track_room),
      .m_rdone_valid(m_rdone_valid),
      .m_rdone_rob  (m_rdone_rob),
      .m_done_valid (m_done_valid),
      .m_done_rob   (m_done_rob),
      .m_done_fflags(m_done_fflags),
      .m_done_vxsat (m_done_vxsat),
      .m_busy       (events_busy)
  );


  // IDLE
  reg busy_any;

  always @(*) begin
    busy_any = (|stage_valid) | (|rd_busy) | (|wr_busy) | (|fu_busy) |
               (|route_en) | (|crd_valid) | events_busy | (|divider_busy) | chain_busy |
               start_busy | central_busy;
  end

  assign m_idle = ~busy_any;

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
