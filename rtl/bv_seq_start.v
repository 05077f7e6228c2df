// Start slots of the three lane classes and the tracking of each start to its aligned results.
`include "bv_defs.vh"

module bv_seq_start (
    input wire clk,
    input wire rst,
    input wire [31:0] s_kill_vec,
    input wire [`BV_LANE_CLASSES-1:0] s_accept,
    input wire [`BV_LANE_CLASSES-1:0] s_killed,  // in the stage
    input wire [`BV_LANE_CLASSES*5-1:0] s_rob,
    // a start slot is the low three bits of the start offset
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BV_LANE_CLASSES*5-1:0] s_start,  // before the delay
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`BV_LANE_CLASSES*3-1:0] s_delay_pick,  // one-hot
    input wire [`BV_LANE_CLASSES*4-1:0] s_form,
    input wire [`BV_LANE_CLASSES*9*15-1:0] s_operands,
    input wire [`BV_LANE_CLASSES*(`BV_LFU_MASKED+1)-1:0] s_fu_field,
    input wire [`BV_LANE_CLASSES*15-1:0] s_route_param,
    input wire [`BV_LANE_CLASSES*24-1:0] s_post_info,
    input wire [`BV_LANE_CLASSES*3*`BV_SEQ_HORIZON-1:0] s_take_route_en,
    input wire [`BV_LANE_CLASSES-1:0] s_fu_next,  // a start is due next cycle
    input wire [8:0] s_route_now,
    input wire [26:0] s_route_slot,
    // mask channels use 32 of their 128 bits
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [9*128-1:0] s_route_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg [`BV_LANE_CLASSES*3*`BV_SEQ_HORIZON*3-1:0] m_take_route_slot,
    output wire [9*15-1:0] m_route_param,
    output wire [`BV_LANE_CLASSES*`BV_LFU_W-1:0] m_fu_now,
    output wire [`BV_LANE_CLASSES*4*`BV_LXOP_W-1:0] m_xop,
    output reg [`BV_LANE_CLASSES-1:0] m_post_valid,
    output reg [`BV_LANE_CLASSES*24-1:0] m_post,
    output reg [`BV_LANE_CLASSES*5-1:0] m_post_rob,
    output reg m_busy
);

  localparam H = `BV_SEQ_HORIZON;
  localparam NCLS = `BV_LANE_CLASSES;
  localparam FU_W = `BV_LFU_W;
  localparam FIELD_W = `BV_LFU_MASKED + 1;
  localparam FORMS = 9;

  genvar c;

  // START SLOT RING
  reg [2:0] slot_reg;
  wire [2:0] pop_slot = slot_reg + 3'd1;
  wire [NCLS*3-1:0] push_slot;

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_push
      // summed for every delay before the delay is known
      wire [2:0] slot_base = slot_reg + s_start[c*5+:3];
      assign push_slot[c*3+:3] = ({3{s_delay_pick[c*3]}} & slot_base) |
                                 ({3{s_delay_pick[c*3+1]}} & (slot_base + 3'd1)) |
                                 ({3{s_delay_pick[c*3+2]}} & (slot_base + 3'd2));
    end
  endgenerate

  // Routed operands land in the start slot of their group-op.
  integer rs;

  always @(*) begin
    m_take_route_slot = {NCLS * 3 * H * 3{1'b0}};
    for (rs = 0; rs < NCLS * 3 * H; rs = rs + 1) begin
      if (s_take_route_en[rs]) m_take_route_slot[rs*3+:3] = push_slot[(rs/(3*H))*3+:3];
    end
  end

  // START SLOTS
  // A class starts at most one group-op a cycle, so its payload waits in the slot of its start
  // cycle. Eight slots suffice while no group-op starts more than nine cycles after placement.
  wire [NCLS-1:0] pop;
  wire [NCLS*FU_W-1:0] head_field;
  wire [NCLS*5-1:0] head_rob;
  wire [NCLS*24-1:0] head_post;
  reg [FU_W-1:0] fu_now_reg[0:NCLS-1];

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
      wire [2:0] slot_in = push_slot[c*3+:3];
      wire [14:0] operands_taken = s_operands[(c*FORMS+s_form[c*4+:4])*15+:15];
      genvar ch;
      genvar ln;

      for (ch = 0; ch < 3; ch = ch + 1) begin : g_route
        assign route_now[ch] = s_route_now[c*3+ch];
        assign route_slot[ch*3+:3] = s_route_slot[(c*3+ch)*3+:3];
        assign m_route_param[(c*3+ch)*15+:15] = param_mem[route_slot[ch*3+:3]];
      end

      // A routed operand is kept with a flag that the push clears, so a push writes three flags
      // and not the operands themselves.
      reg [7:0] routed_reg[0:2];
      integer rf;

      always @(posedge clk) begin
        if (route_now[0]) mask_mem[route_slot[2:0]] <= s_route_data[(c*3)*128+:32];
        if (route_now[1]) x1_mem[route_slot[5:3]] <= s_route_data[(c*3+1)*128+:128];
        if (route_now[2]) x2_mem[route_slot[8:6]] <= s_route_data[(c*3+2)*128+:128];
        if (s_accept[c]) begin
          field_mem[slot_in] <= {operands_taken, s_fu_field[c*FIELD_W+:FIELD_W]};
          rob_mem[slot_in]   <= s_rob[c*5+:5];
          param_mem[slot_in] <= s_route_param[c*15+:15];
          post_mem[slot_in]  <= s_post_info[c*24+:24];
        end
        // A payload may be pushed into the slot whose payload starts next; the push wins
        for (rf = 0; rf < 8; rf = rf + 1) begin
          if (s_accept[c] && slot_in == rf[2:0]) begin
            routed_reg[0][rf] <= 1'b0;
            routed_reg[1][rf] <= 1'b0;
            routed_reg[2][rf] <= 1'b0;
          end else begin
            if (route_now[0] && route_slot[2:0] == rf[2:0]) routed_reg[0][rf] <= 1'b1;
            if (route_now[1] && route_slot[5:3] == rf[2:0]) routed_reg[1][rf] <= 1'b1;
            if (route_now[2] && route_slot[8:6] == rf[2:0]) routed_reg[2][rf] <= 1'b1;
          end
        end
      end

      // Operands routed in the pop cycle bypass their slot
      wire [31:0] mask_head = (route_now[0] && route_slot[2:0] == pop_slot) ?
          s_route_data[(c*3)*128+:32] : ({32{routed_reg[0][pop_slot]}} & mask_mem[pop_slot]);
      wire [127:0] x1_head = (route_now[1] && route_slot[5:3] == pop_slot) ?
          s_route_data[(c*3+1)*128+:128] : ({128{routed_reg[1][pop_slot]}} & x1_mem[pop_slot]);
      wire [127:0] x2_head = (route_now[2] && route_slot[8:6] == pop_slot) ?
          s_route_data[(c*3+2)*128+:128] : ({128{routed_reg[2][pop_slot]}} & x2_mem[pop_slot]);

      // A start whose micro-op is killed while it waits here does not reach the lanes, so a
      // divider freed by the kill cannot be restarted under a newer run.
      reg [7:0] slot_killed_reg;
      integer sk;

      always @(posedge clk) begin
        for (sk = 0; sk < 8; sk = sk + 1) begin
          if (rst) slot_killed_reg[sk] <= 1'b0;
          else if (s_accept[c] && slot_in == sk[2:0]) slot_killed_reg[sk] <= s_killed[c];
          else if (s_kill_vec[rob_mem[sk]]) slot_killed_reg[sk] <= 1'b1;
        end
      end

      assign pop[c] = s_fu_next[c] & ~slot_killed_reg[pop_slot];
      assign head_field[c*FU_W+:FU_W] = field_mem[pop_slot];
      assign head_rob[c*5+:5] = rob_mem[pop_slot];
      assign head_post[c*24+:24] = post_mem[pop_slot];
      for (ln = 0; ln < 4; ln = ln + 1) begin : g_xop
        assign m_xop[(ln*NCLS+c)*`BV_LXOP_W+:`BV_LXOP_W] = pop[c] ? {
          x2_head[ln*32+:32], x1_head[ln*32+:32], mask_head[ln*8+:8]
        } : {`BV_LXOP_W{1'b0}};
      end
    end
  endgenerate

  integer fc;

  always @(posedge clk) begin
    if (rst) slot_reg <= 3'd0;
    else slot_reg <= slot_reg + 3'd1;
    for (fc = 0; fc < NCLS; fc = fc + 1) begin
      if (rst) begin
        fu_now_reg[fc] <= {FU_W{1'b0}};
      end else begin
        fu_now_reg[fc] <= pop[fc] ? head_field[fc*FU_W+:FU_W] : {FU_W{1'b0}};
      end
    end
  end

  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_fu_now
      assign m_fu_now[c*FU_W+:FU_W] = fu_now_reg[c];
    end
  endgenerate

  // RESULT TRACKING
  // Each start is followed to the cycle its four lane results are aligned.
  localparam PD = `BV_LAT_FMA + 4;
  reg [PD-1:0] post_valid_reg[0:NCLS-1];
  reg [4:0] post_rob_reg[0:NCLS-1][0:PD-1];
  reg [23:0] post_reg[0:NCLS-1][0:PD-1];
  integer pn;
  integer ps;
  reg [3:0] pt;

  always @(*) begin
    for (pn = 0; pn < NCLS; pn = pn + 1) begin
      pt = ((pn == `BV_LCLS_INT) ? `BV_LAT_ALU : (pn == `BV_LCLS_MUL) ? `BV_LAT_MUL : `BV_LAT_FMA) + 3;
      m_post_valid[pn] = post_valid_reg[pn][pt];
      m_post[pn*24+:24] = post_reg[pn][pt];
      m_post_rob[pn*5+:5] = post_rob_reg[pn][pt];
    end
  end

  always @(posedge clk) begin
    for (pn = 0; pn < NCLS; pn = pn + 1) begin
      if (rst) begin
        post_valid_reg[pn] <= {PD{1'b0}};
      end else begin
        post_valid_reg[pn][0] <= pop[pn] & ~s_kill_vec[head_rob[pn*5+:5]];
        for (ps = 1; ps < PD; ps = ps + 1) begin
          post_valid_reg[pn][ps] <= post_valid_reg[pn][ps-1] & ~s_kill_vec[post_rob_reg[pn][ps-1]];
        end
      end
      post_rob_reg[pn][0] <= head_rob[pn*5+:5];
      post_reg[pn][0] <= head_post[pn*24+:24];
      for (ps = 1; ps < PD; ps = ps + 1) begin
        post_rob_reg[pn][ps] <= post_rob_reg[pn][ps-1];
        post_reg[pn][ps] <= post_reg[pn][ps-1];
      end
    end
  end

  // BUSY
  integer ic;

  always @(*) begin
    m_busy = 1'b0;
    for (ic = 0; ic < NCLS; ic = ic + 1) begin
      m_busy = m_busy | (|post_valid_reg[ic]) | fu_now_reg[ic][`BV_LFU_VALID];
    end
  end

endmodule
