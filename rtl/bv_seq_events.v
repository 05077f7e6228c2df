// Reads-done, done and gathered flags of the lane-class micro-ops.
`include "bv_defs.vh"

module bv_seq_events (
    input  wire                          clk,
    input  wire                          rst,
    input  wire [                  31:0] s_kill_vec,
    input  wire [  `BV_LANE_CLASSES-1:0] s_accept,
    input  wire [  `BV_LANE_CLASSES-1:0] s_killed,       // in the stage
    input  wire [  `BV_LANE_CLASSES-1:0] s_first,
    input  wire [`BV_LANE_CLASSES*5-1:0] s_rob,
    input  wire [`BV_LANE_CLASSES*3-1:0] s_idx,
    input  wire [`BV_LANE_CLASSES*5-1:0] s_start,        // before the delay
    input  wire [`BV_LANE_CLASSES*3-1:0] s_delay_pick,   // one-hot
    // only the two low bits of each delay are ever set
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BV_LANE_CLASSES*4-1:0] s_delay,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BV_LANE_CLASSES*2-1:0] s_late,
    input  wire [  `BV_LANE_CLASSES-1:0] s_last,
    input  wire [  `BV_LANE_CLASSES-1:0] s_divide,
    input  wire [`BV_LANE_CLASSES*5-1:0] s_rd_last,
    input  wire [`BV_LANE_CLASSES*5-1:0] s_wr_last,
    input  wire [                   1:0] s_held_grant,   // integer and FP divider write slots
    input  wire [                   1:0] s_held_last,
    input  wire [                   9:0] s_held_rob,
    input  wire [  `BV_LANE_CLASSES-1:0] s_post_valid,   // aligned lane results
    input  wire [`BV_LANE_CLASSES*5-1:0] s_post_rob,
    input  wire [  `BV_LANE_CLASSES-1:0] s_res_vxsat,
    input  wire [                   4:0] s_res_fflags,
    input  wire [                   4:0] s_fdiv_fflags,
    output wire [`BV_LANE_CLASSES*5-1:0] m_last_start,
    output wire [  `BV_LANE_CLASSES-1:0] m_room,
    output wire [  `BV_LANE_CLASSES-1:0] m_rdone_valid,
    output wire [`BV_LANE_CLASSES*5-1:0] m_rdone_rob,
    output wire [  `BV_LANE_CLASSES-1:0] m_done_valid,
    output wire [`BV_LANE_CLASSES*5-1:0] m_done_rob,
    output wire [`BV_LANE_CLASSES*5-1:0] m_done_fflags,
    output wire [  `BV_LANE_CLASSES-1:0] m_done_vxsat,
    output wire                          m_busy
);

  // Offsets are summed in integer width and cut to their fields.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam NCLS = `BV_LANE_CLASSES;
  localparam FDIV_FLAGS_LAT = 6;  // held write grant to its aligned lane returns

  reg [4:0] last_start_reg[0:NCLS-1];
  genvar c;

  // CLASS HORIZONS
  // The latest start of each class, counted down, orders the mask packer. The last read and
  // write of each placed group-op go to completion tracking a cycle later, from registers, off
  // the placement path.
  reg [NCLS-1:0] placed_reg;
  reg [NCLS-1:0] placed_first_reg;
  reg [NCLS-1:0] placed_last_reg;
  reg [NCLS-1:0] placed_held_reg;
  reg [4:0] placed_rob_reg[0:NCLS-1];
  reg [2:0] placed_idx_reg[0:NCLS-1];
  reg [4:0] placed_rd_base_reg[0:NCLS-1];
  reg [4:0] placed_wr_base_reg[0:NCLS-1];
  reg [1:0] placed_delay_reg[0:NCLS-1];
  reg [1:0] placed_late_reg[0:NCLS-1];
  reg [4:0] placed_rd_last[0:NCLS-1];
  reg [4:0] placed_wr_last[0:NCLS-1];
  reg [NCLS-1:0] start_later;
  reg [NCLS*5-1:0] start_before;
  integer hc;
  integer hd;

  // The last read and write of the group-op placed last cycle are summed from registers.
  always @(*) begin
    for (hc = 0; hc < NCLS; hc = hc + 1) begin
      placed_rd_last[hc] = placed_rd_base_reg[hc] + {3'd0, placed_delay_reg[hc]};
      placed_wr_last[hc] = placed_wr_base_reg[hc] + {3'd0, placed_delay_reg[hc]} +
                           {3'd0, placed_late_reg[hc]};
    end
  end

  // The comparison is made for every delay before the delay is known.
  always @(*) begin
    for (hc = 0; hc < NCLS; hc = hc + 1) begin
      start_later[hc] = 1'b0;
      start_before[hc*5+:5] = 5'd0;
      for (hd = 0; hd < 3; hd = hd + 1) begin
        start_later[hc] = start_later[hc] |
                          (s_delay_pick[hc*3+hd] & (s_start[hc*5+:5] + hd > last_start_reg[hc]));
        start_before[hc*5+:5] = start_before[hc*5+:5] |
                                ({5{s_delay_pick[hc*3+hd]}} & (s_start[hc*5+:5] + hd[4:0] - 5'd1));
      end
    end
  end

  always @(posedge clk) begin
    for (hc = 0; hc < NCLS; hc = hc + 1) begin
      if (rst) begin
        last_start_reg[hc] <= 5'd0;
        placed_reg[hc] <= 1'b0;
      end else begin
        if (s_accept[hc] && start_later[hc]) last_start_reg[hc] <= start_before[hc*5+:5];
        else if (last_start_reg[hc] != 5'd0) last_start_reg[hc] <= last_start_reg[hc] - 5'd1;
        placed_reg[hc] <= s_accept[hc] & ~s_killed[hc];
      end
      placed_first_reg[hc] <= s_first[hc];
      placed_last_reg[hc] <= s_last[hc];
      placed_held_reg[hc] <= s_divide[hc];
      placed_rob_reg[hc] <= s_rob[hc*5+:5];
      placed_idx_reg[hc] <= s_idx[hc*3+:3];
      placed_rd_base_reg[hc] <= s_rd_last[hc*5+:5];
      placed_wr_base_reg[hc] <= s_wr_last[hc*5+:5];
      placed_delay_reg[hc] <= s_delay[hc*4+:2];
      placed_late_reg[hc] <= s_late[hc*2+:2];
    end
  end

  // COMPLETION EVENTS
  wire [NCLS-1:0] track_busy;
  reg [31:0] vxsat_reg[0:NCLS-1];
  reg [4:0] fflags_reg[0:31];

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_track
      // offsets of the group-op placed last cycle, seen from this cycle
      wire [4:0] rdone_wait = placed_rd_last[c] + 5'd3;
      wire [4:0] write_wait = placed_wr_last[c] + 5'd3;
      wire held_valid;
      wire [4:0] held_rob;

      if (c == `BV_LCLS_MUL) begin : g_int_held
        assign held_valid = s_held_grant[0] & s_held_last[0];
        assign held_rob   = s_held_rob[4:0];
      end else if (c == `BV_LCLS_FP) begin : g_fp_held
        assign held_valid = s_held_grant[1] & s_held_last[1];
        assign held_rob   = s_held_rob[9:5];
      end else begin : g_no_held
        assign held_valid = 1'b0;
        assign held_rob   = 5'd0;
      end

      bv_seq_track u_track (
          .clk               (clk),
          .rst               (rst),
          .s_kill_vec        (s_kill_vec),
          .s_place_valid     (placed_reg[c] & ~s_kill_vec[placed_rob_reg[c]]),
          .s_place_rob       (placed_rob_reg[c]),
          .s_place_idx       (placed_idx_reg[c]),
          .s_place_first     (placed_first_reg[c]),
          .s_place_last      (placed_last_reg[c]),
          .s_place_rdone_wait(rdone_wait),
          .s_place_write_wait(write_wait),
          .s_place_held      (placed_held_reg[c]),
          .s_held_valid      (held_valid),
          .s_held_rob        (held_rob),
          .m_room            (m_room[c]),
          .m_rdone_valid     (m_rdone_valid[c]),
          .m_rdone_rob       (m_rdone_rob[c*5+:5]),
          .m_done_valid      (m_done_valid[c]),
          .m_done_rob        (m_done_rob[c*5+:5]),
          .m_busy            (track_busy[c])
      );

      assign m_done_vxsat[c] = vxsat_reg[c][m_done_rob[c*5+:5]];
      assign m_done_fflags[c*5+:5] = (c == `BV_LCLS_FP) ? fflags_reg[m_done_rob[c*5+:5]] : 5'd0;
    end
  endgenerate

  // FP divider flags are taken from the aligned lane returns of the held write.
  reg [FDIV_FLAGS_LAT-1:0] fdiv_valid_reg;
  reg [4:0] fdiv_rob_reg[0:FDIV_FLAGS_LAT-1];
  integer fd;

  always @(posedge clk) begin
    if (rst) begin
      fdiv_valid_reg <= {FDIV_FLAGS_LAT{1'b0}};
    end else begin
      fdiv_valid_reg[0] <= s_held_grant[1] & ~s_kill_vec[s_held_rob[9:5]];
      for (fd = 1; fd < FDIV_FLAGS_LAT; fd = fd + 1) begin
        fdiv_valid_reg[fd] <= fdiv_valid_reg[fd-1] & ~s_kill_vec[fdiv_rob_reg[fd-1]];
      end
    end
    fdiv_rob_reg[0] <= s_held_rob[9:5];
    for (fd = 1; fd < FDIV_FLAGS_LAT; fd = fd + 1) fdiv_rob_reg[fd] <= fdiv_rob_reg[fd-1];
  end

  wire fdiv_now = fdiv_valid_reg[FDIV_FLAGS_LAT-1];
  wire [4:0] fdiv_now_rob = fdiv_rob_reg[FDIV_FLAGS_LAT-1];
  integer ec;
  integer er;

  always @(posedge clk) begin
    for (ec = 0; ec < NCLS; ec = ec + 1) begin
      for (er = 0; er < 32; er = er + 1) begin
        if (rst || s_kill_vec[er]) begin
          vxsat_reg[ec][er] <= 1'b0;
        end else if (s_post_valid[ec] && s_post_rob[ec*5+:5] == er[4:0] && s_res_vxsat[ec]) begin
          vxsat_reg[ec][er] <= 1'b1;
        end else if (m_done_valid[ec] && m_done_rob[ec*5+:5] == er[4:0]) begin
          vxsat_reg[ec][er] <= 1'b0;
        end
      end
    end
    // A done report clears the flags it carries, and flags of a later micro-op of the same
    // instruction that arrive in that cycle are kept for its own report.
    for (er = 0; er < 32; er = er + 1) begin
      if (rst || s_kill_vec[er]) begin
        fflags_reg[er] <= 5'd0;
      end else begin
        fflags_reg[er] <=
            ((m_done_valid[`BV_LCLS_FP] && m_done_rob[`BV_LCLS_FP*5+:5] == er[4:0]) ? 5'd0 : fflags_reg[er]) |
            ((s_post_valid[`BV_LCLS_FP] && s_post_rob[`BV_LCLS_FP*5+:5] == er[4:0]) ? s_res_fflags : 5'd0) |
            ((fdiv_now && fdiv_now_rob == er[4:0]) ? s_fdiv_fflags : 5'd0);
      end
    end
  end

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_last_start
      assign m_last_start[c*5+:5] = last_start_reg[c];
    end
  endgenerate

  assign m_busy = (|track_busy) | (|fdiv_valid_reg);

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
