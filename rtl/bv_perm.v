// Permute and mask unit: scalar moves, mask operations, permutes and integer reductions.
`include "bv_defs.vh"

module bv_perm (
    input wire clk,
    input wire rst,
    input wire s_uop_valid,
    output wire s_uop_ready,
    input wire [`BV_UOP_W-1:0] s_uop,
    input wire s_kill,
    input wire [31:0] s_kill_mask,
    output wire m_rd_valid,
    input wire m_rd_ready,
    output wire [5:0] m_rd_preg,
    output wire [1:0] m_rd_group,
    output wire m_rd_zero,
    output wire m_rd_whole,
    input wire s_rd_valid,
    input wire [255:0] s_rd_data,
    input wire [767:0] s_rd_upper,  // groups 1 to 3 of a whole read
    output wire m_wr_valid,
    input wire m_wr_ready,
    output wire [5:0] m_wr_preg,
    output wire [1:0] m_wr_group,
    output wire [255:0] m_wr_data,
    output wire [31:0] m_wr_strb,
    output wire m_wr_final,
    output wire m_wr_old,  // keep the old register's bytes outside the strobes
    output wire [5:0] m_wr_old_preg,
    output wire m_wr_late,  // data and strobes follow one cycle after the grant
    output wire m_result_valid,
    input wire m_result_ready,
    output wire [4:0] m_result_rob,
    output wire m_result_fp,
    output wire [63:0] m_result_data,
    output wire m_rdone_valid,
    output wire [4:0] m_rdone_rob,
    output wire m_done_valid,
    output wire [4:0] m_done_rob,
    output wire [4:0] m_done_fflags,
    output wire m_done_vxsat,
    output wire m_idle
);

  // DECODE OF THE INCOMING MICRO-OP
  wire [2:0] in_funct3 = s_uop[`BV_FUNCT3];
  wire [5:0] in_funct6 = s_uop[`BV_FUNCT6];
  wire [4:0] in_vs1 = s_uop[`BV_VS1];
  wire in_opm = (in_funct3 == `BV_OPMVV);

  // KILL COPY
  // The engines see the kill one cycle after the ROB sends it, and only set killed bits from it.
  reg kill_reg;
  reg [31:0] kill_mask_reg;
  always @(posedge clk) begin
    if (rst) begin
      kill_reg <= 1'b0;
      kill_mask_reg <= 32'd0;
    end else begin
      kill_reg <= s_kill;
      kill_mask_reg <= s_kill_mask;
    end
  end

  // ENGINE ROUTING
  // Slides run in their own engine, gathers, vcompress and viota in the shuffle engine, FP
  // reductions and mask logic in engines of their own. Only one engine holds micro-ops at a
  // time, so the ports are shared by a plain mux.
  wire in_opi = (in_funct3 == `BV_OPIVV) | (in_funct3 == `BV_OPIVX) | (in_funct3 == `BV_OPIVI);
  wire in_slide = (in_funct6[5:1] == 5'b00111) &
                  ((in_funct3 == `BV_OPIVX) | (in_funct3 == `BV_OPIVI) |
                   (in_funct3 == `BV_OPMVX) | (in_funct3 == `BV_OPFVF));
  wire in_gather16 = (in_funct6 == `BV_F6_VRGATHEREI16) & (in_funct3 == `BV_OPIVV);
  wire in_gather = (in_funct6 == `BV_F6_VRGATHER) & in_opi;
  wire in_compress = in_opm & (in_funct6 == `BV_F6_VCOMPRESS);
  wire in_iota = in_opm & (in_funct6 == `BV_F6_VMUNARY0) & (in_vs1 == `BV_VMUNARY0_VIOTA);
  wire in_shuffle = in_gather | in_gather16 | in_compress | in_iota;
  wire in_fred = (in_funct3 == `BV_OPFVV) & in_funct6[0] &
                 ((in_funct6[5:3] == 3'b000) | (in_funct6[5:2] == 4'b1100));
  wire in_mask_logic = in_opm & (in_funct6[5:3] == 3'b011);
  wire shuffle_busy;
  wire fred_busy;
  wire mask_busy;
  wire slide_busy;
  wire engine_busy = shuffle_busy | fred_busy | mask_busy | slide_busy;
  wire core_uop_valid = s_uop_valid & ~in_shuffle & ~in_fred & ~in_mask_logic & ~in_slide &
                        ~engine_busy;
  wire core_resp_valid = s_rd_valid & ~engine_busy;

  // CORE ENGINE
  wire core_busy;
  wire core_rd_valid;
  wire [5:0] core_rd_preg;
  wire [1:0] core_rd_group;
  wire core_rd_zero;
  wire core_rd_whole;
  wire core_wr_valid;
  wire [5:0] core_wr_preg;
  wire [1:0] core_wr_group;
  wire [255:0] core_wr_data;
  wire [31:0] core_wr_strb;
  wire core_wr_old;
  wire [5:0] core_wr_old_preg;
  wire core_wr_late;
  wire core_rdone_valid;
  wire core_done_valid;
  wire [4:0] core_rob;
  bv_perm_core u_core (
      .clk           (clk),
      .rst           (rst),
      .s_uop_valid   (core_uop_valid),
      .s_uop         (s_uop),
      .s_kill        (kill_reg),
      .s_kill_mask   (kill_mask_reg),
      .m_rd_valid    (core_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_preg     (core_rd_preg),
      .m_rd_group    (core_rd_group),
      .m_rd_zero     (core_rd_zero),
      .m_rd_whole    (core_rd_whole),
      .s_rd_valid    (core_resp_valid),
      .s_rd_data     (s_rd_data),
      .s_rd_upper    (s_rd_upper),
      .m_wr_valid    (core_wr_valid),
      .m_wr_ready    (m_wr_ready),
      .m_wr_preg     (core_wr_preg),
      .m_wr_group    (core_wr_group),
      .m_wr_data     (core_wr_data),
      .m_wr_strb     (core_wr_strb),
      .m_wr_old      (core_wr_old),
      .m_wr_old_preg (core_wr_old_preg),
      .m_wr_late     (core_wr_late),
      .m_result_valid(m_result_valid),
      .m_result_ready(m_result_ready),
      .m_result_rob  (m_result_rob),
      .m_result_fp   (m_result_fp),
      .m_result_data (m_result_data),
      .m_rdone_valid (core_rdone_valid),
      .m_done_valid  (core_done_valid),
      .m_rob         (core_rob),
      .m_busy        (core_busy)
  );

  // SHUFFLE ENGINE
  wire shuffle_uop_valid = s_uop_valid & in_shuffle & ~core_busy & ~fred_busy & ~mask_busy &
                           ~slide_busy;
  wire shuffle_resp_valid = s_rd_valid & shuffle_busy;
  wire shuffle_ready;
  wire shuffle_rd_valid;
  wire [5:0] shuffle_rd_preg;
  wire [1:0] shuffle_rd_group;
  wire shuffle_rd_zero;
  wire shuffle_rd_whole;
  wire shuffle_wr_valid;
  wire [5:0] shuffle_wr_preg;
  wire [1:0] shuffle_wr_group;
  wire [255:0] shuffle_wr_data;
  wire [31:0] shuffle_wr_strb;
  wire shuffle_wr_final;
  wire shuffle_rdone_valid;
  wire [4:0] shuffle_rdone_rob;
  wire shuffle_done_valid;
  wire [4:0] shuffle_done_rob;
  bv_perm_shuffle u_shuffle (
      .clk          (clk),
      .rst          (rst),
      .s_uop_valid  (shuffle_uop_valid),
      .s_uop_ready  (shuffle_ready),
      .s_uop        (s_uop),
      .s_kill       (kill_reg),
      .s_kill_mask  (kill_mask_reg),
      .m_rd_valid   (shuffle_rd_valid),
      .m_rd_ready   (m_rd_ready),
      .m_rd_preg    (shuffle_rd_preg),
      .m_rd_group   (shuffle_rd_group),
      .m_rd_zero    (shuffle_rd_zero),
      .m_rd_whole   (shuffle_rd_whole),
      .s_rd_valid   (shuffle_resp_valid),
      .s_rd_data    (s_rd_data),
      .s_rd_upper   (s_rd_upper),
      .m_wr_valid   (shuffle_wr_valid),
      .m_wr_ready   (m_wr_ready),
      .m_wr_preg    (shuffle_wr_preg),
      .m_wr_group   (shuffle_wr_group),
      .m_wr_data    (shuffle_wr_data),
      .m_wr_strb    (shuffle_wr_strb),
      .m_wr_final   (shuffle_wr_final),
      .m_rdone_valid(shuffle_rdone_valid),
      .m_rdone_rob  (shuffle_rdone_rob),
      .m_done_valid (shuffle_done_valid),
      .m_done_rob   (shuffle_done_rob),
      .m_busy       (shuffle_busy)
  );

  // FP REDUCTION ENGINE
  wire fred_uop_valid = s_uop_valid & in_fred & ~core_busy & ~shuffle_busy & ~mask_busy &
                        ~slide_busy;
  wire fred_resp_valid = s_rd_valid & fred_busy;
  wire fred_ready;
  wire fred_rd_valid;
  wire [5:0] fred_rd_preg;
  wire [1:0] fred_rd_group;
  wire fred_rd_zero;
  wire fred_wr_valid;
  wire [5:0] fred_wr_preg;
  wire [1:0] fred_wr_group;
  wire [255:0] fred_wr_data;
  wire fred_rdone_valid;
  wire [4:0] fred_rdone_rob;
  wire fred_done_valid;
  wire [4:0] fred_done_rob;
  wire [4:0] fred_done_fflags;
  bv_perm_fred u_fred (
      .clk          (clk),
      .rst          (rst),
      .s_uop_valid  (fred_uop_valid),
      .s_uop_ready  (fred_ready),
      .s_uop        (s_uop),
      .s_kill       (kill_reg),
      .s_kill_mask  (kill_mask_reg),
      .m_rd_valid   (fred_rd_valid),
      .m_rd_ready   (m_rd_ready),
      .m_rd_preg    (fred_rd_preg),
      .m_rd_group   (fred_rd_group),
      .m_rd_zero    (fred_rd_zero),
      .s_rd_valid   (fred_resp_valid),
      .s_rd_data    (s_rd_data),
      .m_wr_valid   (fred_wr_valid),
      .m_wr_ready   (m_wr_ready),
      .m_wr_preg    (fred_wr_preg),
      .m_wr_group   (fred_wr_group),
      .m_wr_data    (fred_wr_data),
      .m_rdone_valid(fred_rdone_valid),
      .m_rdone_rob  (fred_rdone_rob),
      .m_done_valid (fred_done_valid),
      .m_done_rob   (fred_done_rob),
      .m_done_fflags(fred_done_fflags),
      .m_busy       (fred_busy)
  );

  // MASK-LOGIC ENGINE
  wire mask_uop_valid = s_uop_valid & in_mask_logic & ~core_busy & ~shuffle_busy & ~fred_busy &
                        ~slide_busy;
  wire mask_resp_valid = s_rd_valid & mask_busy;
  wire mask_ready;
  wire mask_rd_valid;
  wire [5:0] mask_rd_preg;
  wire [1:0] mask_rd_group;
  wire mask_rd_zero;
  wire mask_rd_whole;
  wire mask_wr_valid;
  wire [5:0] mask_wr_preg;
  wire [1:0] mask_wr_group;
  wire [255:0] mask_wr_data;
  wire mask_rdone_valid;
  wire [4:0] mask_rdone_rob;
  wire mask_done_valid;
  wire [4:0] mask_done_rob;
  bv_perm_mask u_mask (
      .clk          (clk),
      .rst          (rst),
      .s_uop_valid  (mask_uop_valid),
      .s_uop_ready  (mask_ready),
      .s_uop        (s_uop),
      .s_kill       (kill_reg),
      .s_kill_mask  (kill_mask_reg),
      .m_rd_valid   (mask_rd_valid),
      .m_rd_ready   (m_rd_ready),
      .m_rd_preg    (mask_rd_preg),
      .m_rd_group   (mask_rd_group),
      .m_rd_zero    (mask_rd_zero),
      .m_rd_whole   (mask_rd_whole),
      .s_rd_valid   (mask_resp_valid),
      .s_rd_data    (s_rd_data),
      .s_rd_upper   (s_rd_upper),
      .m_wr_valid   (mask_wr_valid),
      .m_wr_ready   (m_wr_ready),
      .m_wr_preg    (mask_wr_preg),
      .m_wr_group   (mask_wr_group),
      .m_wr_data    (mask_wr_data),
      .m_rdone_valid(mask_rdone_valid),
      .m_rdone_rob  (mask_rdone_rob),
      .m_done_valid (mask_done_valid),
      .m_done_rob   (mask_done_rob),
      .m_busy       (mask_busy)
  );

  // SLIDE ENGINE
  // The slide engine takes a new slide while it still finishes earlier ones, but only when no
  // other engine holds a micro-op.
  wire slide_uop_valid = s_uop_valid & in_slide & ~core_busy & ~shuffle_busy & ~fred_busy &
                         ~mask_busy;
  wire slide_resp_valid = s_rd_valid & slide_busy;
  wire slide_ready;
  wire slide_rd_valid;
  wire [5:0] slide_rd_preg;
  wire [1:0] slide_rd_group;
  wire slide_rd_zero;
  wire slide_rd_whole;
  wire slide_wr_valid;
  wire [5:0] slide_wr_preg;
  wire [1:0] slide_wr_group;
  wire [255:0] slide_wr_data;
  wire slide_rdone_valid;
  wire [4:0] slide_rdone_rob;
  wire slide_done_valid;
  wire [4:0] slide_done_rob;
  bv_perm_slide u_slide (
      .clk          (clk),
      .rst          (rst),
      .s_uop_valid  (slide_uop_valid),
      .s_uop_ready  (slide_ready),
      .s_uop        (s_uop),
      .s_kill       (kill_reg),
      .s_kill_mask  (kill_mask_reg),
      .m_rd_valid   (slide_rd_valid),
      .m_rd_ready   (m_rd_ready),
      .m_rd_preg    (slide_rd_preg),
      .m_rd_group   (slide_rd_group),
      .m_rd_zero    (slide_rd_zero),
      .m_rd_whole   (slide_rd_whole),
      .s_rd_valid   (slide_resp_valid),
      .s_rd_data    (s_rd_data),
      .s_rd_upper   (s_rd_upper),
      .m_wr_valid   (slide_wr_valid),
      .m_wr_ready   (m_wr_ready),
      .m_wr_preg    (slide_wr_preg),
      .m_wr_group   (slide_wr_group),
      .m_wr_data    (slide_wr_data),
      .m_rdone_valid(slide_rdone_valid),
      .m_rdone_rob  (slide_rdone_rob),
      .m_done_valid (slide_done_valid),
      .m_done_rob   (slide_done_rob),
      .m_busy       (slide_busy)
  );

  // PORT MUX
  // A shuffle, mask-logic or slide micro-op may follow another one into its engine; any other
  // waits.
  assign s_uop_ready = ~core_busy & fred_ready & (in_shuffle ? shuffle_ready : ~shuffle_busy) &
                       (in_mask_logic ? mask_ready : ~mask_busy) &
                       (in_slide ? slide_ready : ~slide_busy);
  // The sequencer's readies are taken from the register and group of the request, and an idle
  // engine's fields come from slots never written since reset. The fields are cleared while no
  // request is valid, so that no ready goes unknown.
  assign m_rd_valid = slide_busy ? slide_rd_valid : shuffle_busy ? shuffle_rd_valid :
                      fred_busy ? fred_rd_valid : mask_busy ? mask_rd_valid : core_rd_valid;
  wire [5:0] rd_preg = slide_busy ? slide_rd_preg : shuffle_busy ? shuffle_rd_preg :
                       fred_busy ? fred_rd_preg : mask_busy ? mask_rd_preg : core_rd_preg;
  wire [1:0] rd_group = slide_busy ? slide_rd_group : shuffle_busy ? shuffle_rd_group :
                        fred_busy ? fred_rd_group : mask_busy ? mask_rd_group : core_rd_group;
  wire rd_zero = slide_busy ? slide_rd_zero : shuffle_busy ? shuffle_rd_zero :
                 fred_busy ? fred_rd_zero : mask_busy ? mask_rd_zero : core_rd_zero;
  wire rd_whole = slide_busy ? slide_rd_whole : shuffle_busy ? shuffle_rd_whole :
                  mask_busy ? mask_rd_whole : ~fred_busy & core_rd_whole;
  assign m_rd_preg = {6{m_rd_valid}} & rd_preg;
  assign m_rd_group = {2{m_rd_valid}} & rd_group;
  assign m_rd_zero = m_rd_valid & rd_zero;
  assign m_rd_whole = m_rd_valid & rd_whole;
  assign m_wr_valid = slide_busy ? slide_wr_valid : shuffle_busy ? shuffle_wr_valid :
                      fred_busy ? fred_wr_valid : mask_busy ? mask_wr_valid : core_wr_valid;
  wire [5:0] wr_preg = slide_busy ? slide_wr_preg : shuffle_busy ? shuffle_wr_preg :
                       fred_busy ? fred_wr_preg : mask_busy ? mask_wr_preg : core_wr_preg;
  wire [1:0] wr_group = slide_busy ? slide_wr_group : shuffle_busy ? shuffle_wr_group :
                        fred_busy ? fred_wr_group : mask_busy ? mask_wr_group : core_wr_group;
  assign m_wr_preg = {6{m_wr_valid}} & wr_preg;
  assign m_wr_group = {2{m_wr_valid}} & wr_group;
  assign m_wr_data = slide_busy ? slide_wr_data : shuffle_busy ? shuffle_wr_data :
                     fred_busy ? fred_wr_data : mask_busy ? mask_wr_data : core_wr_data;
  assign m_wr_strb = shuffle_busy ? shuffle_wr_strb :
                     (slide_busy | fred_busy | mask_busy) ? {32{1'b1}} : core_wr_strb;
  assign m_wr_old = ~slide_busy & ~shuffle_busy & ~fred_busy & ~mask_busy & core_wr_valid &
                    core_wr_old;
  assign m_wr_old_preg = core_wr_old_preg;
  assign m_wr_late = ~slide_busy & ~shuffle_busy & ~fred_busy & ~mask_busy & core_wr_late;
  assign m_wr_final = ~shuffle_busy | shuffle_wr_final;
  assign m_rdone_valid = slide_busy ? slide_rdone_valid : shuffle_busy ? shuffle_rdone_valid :
                         fred_busy ? fred_rdone_valid : mask_busy ? mask_rdone_valid :
                         core_rdone_valid;
  assign m_rdone_rob = slide_busy ? slide_rdone_rob : shuffle_busy ? shuffle_rdone_rob :
                       fred_busy ? fred_rdone_rob : mask_busy ? mask_rdone_rob : core_rob;
  wire done_any = slide_busy ? slide_done_valid : shuffle_busy ? shuffle_done_valid :
                  fred_busy ? fred_done_valid : mask_busy ? mask_done_valid : core_done_valid;
  wire [4:0] done_any_rob = slide_busy ? slide_done_rob : shuffle_busy ? shuffle_done_rob :
                            fred_busy ? fred_done_rob : mask_busy ? mask_done_rob : core_rob;
  wire [4:0] done_any_fflags = fred_busy ? fred_done_fflags : 5'd0;

  // DONE DELAY
  // Every engine reports done one cycle after the grant of its last write, and the sequencer
  // writes lane 3 six cycles after the grant. The report waits here so that it follows the
  // write in every lane.
  localparam DONE_LAG = 6;
  reg [DONE_LAG-1:0] done_valid_reg;
  reg [4:0] done_rob_reg[0:DONE_LAG-1];
  reg [4:0] done_fflags_reg[0:DONE_LAG-1];
  integer stage;
  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= {DONE_LAG{1'b0}};
    end else begin
      done_valid_reg[0] <= done_any & ~(kill_reg & kill_mask_reg[done_any_rob]);
      for (stage = 1; stage < DONE_LAG; stage = stage + 1) begin
        done_valid_reg[stage] <= done_valid_reg[stage-1] &
                                 ~(kill_reg & kill_mask_reg[done_rob_reg[stage-1]]);
      end
    end
    done_rob_reg[0] <= done_any_rob;
    done_fflags_reg[0] <= done_any_fflags;
    for (stage = 1; stage < DONE_LAG; stage = stage + 1) begin
      done_rob_reg[stage] <= done_rob_reg[stage-1];
      done_fflags_reg[stage] <= done_fflags_reg[stage-1];
    end
  end

  assign m_done_valid = done_valid_reg[DONE_LAG-1];
  assign m_done_rob = done_rob_reg[DONE_LAG-1];
  assign m_done_fflags = done_fflags_reg[DONE_LAG-1];
  assign m_done_vxsat = 1'b0;
  assign m_idle = ~core_busy & ~engine_busy & ~|done_valid_reg;

endmodule
