// Lane-cross stage: aligns the four lane returns and routes words between lanes.
`include "bv_defs.vh"

module bv_seq_xlane (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire [                `BV_LRET_W*4-1:0] s_lane_ret,
    input  wire [                             8:0] s_route_en,
    input  wire [                            17:0] s_route_bank,
    input  wire [                        9*15-1:0] s_route_param,
    output reg  [                       9*128-1:0] m_route_data,
    input  wire [                             2:0] s_crd_en,
    input  wire [                             2:0] s_crd_zero,
    input  wire [                             5:0] s_crd_bank,
    input  wire                                    s_crd_whole,
    output wire [                             2:0] m_crd_valid,
    output wire [                       3*256-1:0] m_crd_data,
    output wire [                           767:0] m_crd_upper,
    input  wire [            `BV_LANE_CLASSES-1:0] s_post_valid,
    input  wire [         `BV_LANE_CLASSES*24-1:0] s_post,
    output reg  [`BV_LANE_CLASSES*4*`BV_LXW_W-1:0] m_xwr,
    output wire [            `BV_LANE_CLASSES-1:0] m_vxsat,
    output wire [                             4:0] m_fflags,
    output wire [                             4:0] m_fdiv_fflags
);

  // Bit positions are computed in integer width and cut to the field.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam NCLS = `BV_LANE_CLASSES;
  localparam RW = `BV_LRET_W;

  // ALIGNMENT
  // Lane l answers l cycles after lane 0, so its return is held 3 - l cycles.
  reg [RW-1:0] lane0_reg[0:2];
  reg [RW-1:0] lane1_reg[0:1];
  reg [RW-1:0] lane2_reg;
  wire [RW-1:0] aligned[0:3];

  always @(posedge clk) begin
    lane0_reg[0] <= s_lane_ret[0+:RW];
    lane0_reg[1] <= lane0_reg[0];
    lane0_reg[2] <= lane0_reg[1];
    lane1_reg[0] <= s_lane_ret[RW+:RW];
    lane1_reg[1] <= lane1_reg[0];
    lane2_reg    <= s_lane_ret[2*RW+:RW];
  end

  assign aligned[0] = lane0_reg[2];
  assign aligned[1] = lane1_reg[1];
  assign aligned[2] = lane2_reg;
  assign aligned[3] = s_lane_ret[3*RW+:RW];

  function [255:0] bank_group;
    input [1:0] bank;
    input [RW-1:0] a0;
    input [RW-1:0] a1;
    input [RW-1:0] a2;
    input [RW-1:0] a3;
    begin
      bank_group = {a3[bank*64+:64], a2[bank*64+:64], a1[bank*64+:64], a0[bank*64+:64]};
    end
  endfunction

  // OPERAND ROUTES
  // Channel 0 spreads the v0 bits of a group-op, channels 1 and 2 take a slice of a source group.
  integer route;
  integer l;
  reg [255:0] group;
  reg [255:0] slice;
  reg [63:0] word;
  // shifted operands, of which only the low lane part is kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] word_part;
  reg [255:0] slice_part;
  reg [32:0] part_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [14:0] param;
  reg [1:0] ewl;
  reg [1:0] lm;
  reg [5:0] moff;
  reg [1:0] fl;
  reg [2:0] q;

  always @(*) begin
    m_route_data = {9 * 128{1'b0}};
    word = 64'd0;
    word_part = 64'd0;
    slice = 256'd0;
    slice_part = 256'd0;
    part_mask = 33'd0;
    for (route = 0; route < 9; route = route + 1) begin
      param = s_route_param[route*15+:15];
      q = param[2:0];
      fl = param[4:3];
      moff = param[10:5];
      lm = param[12:11];
      ewl = param[14:13];
      group = bank_group(s_route_bank[route*2+:2], aligned[0], aligned[1], aligned[2], aligned[3]);
      if (s_route_en[route]) begin
        if (route % 3 == 0) begin
          word = group[lm*64+:64];
          for (l = 0; l < 4; l = l + 1) begin
            word_part = word >> (moff + (l << (3 - ewl)));
            m_route_data[route*128+l*8+:8] = word_part[7:0] & ((8'd1 << (4'd8 >> ewl)) - 8'd1);
          end
        end else begin
          slice = group >> ({q, 8'd0} >> fl);
          for (l = 0; l < 4; l = l + 1) begin
            slice_part = slice >> (l * (64 >> fl));
            part_mask = (33'd1 << (64 >> fl)) - 33'd1;
            m_route_data[route*128+l*32+:32] = slice_part[31:0] & part_mask[31:0];
          end
        end
      end
    end
  end

  // CENTRAL READ GATHER
  // The load and store ports are registered here. The permute port leaves without a register,
  // one cycle earlier, because the permute unit registers its whole reads itself at the start of
  // its reduction tree.
  reg [1:0] crd_valid_reg;
  reg [511:0] crd_data_reg;
  integer port;

  always @(posedge clk) begin
    if (rst) begin
      crd_valid_reg <= 2'd0;
    end else begin
      crd_valid_reg <= s_crd_en[1:0];
    end
  end

  always @(posedge clk) begin
    for (port = 0; port < 2; port = port + 1) begin
      if (s_crd_en[port]) begin
        crd_data_reg[port*256+:256] <= s_crd_zero[port] ? 256'd0 :
            bank_group(s_crd_bank[port*2+:2], aligned[0], aligned[1], aligned[2], aligned[3]);
      end
    end
  end

  // Groups 1 to 3 of a whole read sit in the three banks after group 0.
  wire [1:0] pm_bank = s_crd_bank[5:4];
  assign m_crd_valid = {s_crd_en[2], crd_valid_reg};
  assign m_crd_data = {
    s_crd_zero[2] ? 256'd0 : bank_group(pm_bank, aligned[0], aligned[1], aligned[2], aligned[3]),
    crd_data_reg
  };
  assign m_crd_upper = (s_crd_zero[2] | ~s_crd_whole) ? 768'd0 : {
    bank_group(pm_bank + 2'd3, aligned[0], aligned[1], aligned[2], aligned[3]),
    bank_group(pm_bank + 2'd2, aligned[0], aligned[1], aligned[2], aligned[3]),
    bank_group(pm_bank + 2'd1, aligned[0], aligned[1], aligned[2], aligned[3])
  };

  // RESULT ROUTES AND MASK PACKER
  genvar c;
  generate
    for (c = 0; c < NCLS; c = c + 1) begin : g_post
      localparam CL = `BV_LRET_CLS_LSB + c * `BV_LRET_CLS_W;
      // the last flag, the upper step bits and the run-aligned base bits are not used here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [23:0] post = s_post[c*24+:24];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [7:2] base = post[7:2];
      wire emit = post[11];
      wire first = post[13];
      wire step0 = post[14];
      wire [1:0] sew = post[20:19];
      wire is_narrow = post[22];
      wire is_maskgen = post[23];

      wire [31:0] narrow_data[0:3];
      wire [7:0] bits[0:3];
      wire [7:0] active[0:3];
      reg [31:0] narrow_keep[0:3];
      reg [255:0] acc_reg;
      reg [255:0] take_reg;
      reg [255:0] acc;
      reg [255:0] take;
      reg [`BV_LXW_W-1:0] out[0:3];
      integer i;
      integer d;
      integer sp;
      integer p;
      reg hit;

      genvar ln;
      for (ln = 0; ln < 4; ln = ln + 1) begin : g_take
        assign narrow_data[ln] = aligned[ln][CL+:32];
        assign bits[ln]        = aligned[ln][CL+32+:8];
        assign active[ln]      = aligned[ln][CL+40+:8];
      end

      always @(*) begin
        sp = 0;
        for (d = 0; d < 4; d = d + 1) begin
          for (i = 0; i < 32; i = i + 1) narrow_keep[d][i] = active[d][(i/8)>>sew];
        end
        acc  = first ? 256'd0 : acc_reg;
        take = first ? 256'd0 : take_reg;
        // A step fills one run of 32 >> sew bits, aligned to its length, with lane d's bits in order.
        hit  = 1'b0;
        for (p = 0; p < 256; p = p + 1) begin
          case (sew)
            2'd0: hit = (base[7:5] == p[7:5]);
            2'd1: hit = (base[7:4] == p[7:4]);
            2'd2: hit = (base[7:3] == p[7:3]);
            default: hit = (base[7:2] == p[7:2]);
          endcase
          if (hit) begin
            case (sew)
              2'd0: begin
                acc[p]  = bits[p[4:3]][p[2:0]];
                take[p] = active[p[4:3]][p[2:0]];
              end
              2'd1: begin
                acc[p]  = bits[p[3:2]][p[1:0]];
                take[p] = active[p[3:2]][p[1:0]];
              end
              2'd2: begin
                acc[p]  = bits[p[2:1]][p[0]];
                take[p] = active[p[2:1]][p[0]];
              end
              default: begin
                acc[p]  = bits[p[1:0]][0];
                take[p] = active[p[1:0]][0];
              end
            endcase
          end
        end
        for (d = 0; d < 4; d = d + 1) begin
          out[d] = {`BV_LXW_W{1'b0}};
          if (s_post_valid[c] && is_narrow && (d / 2 == step0)) begin
            sp = (d - 2 * step0) * 2;
            out[d] = {1'b1, narrow_keep[sp+1], narrow_keep[sp], narrow_data[sp+1], narrow_data[sp]};
          end
          if (s_post_valid[c] && is_maskgen && emit) begin
            out[d] = {1'b1, take[d*64+:64], acc[d*64+:64]};
          end
          m_xwr[(c*4+d)*`BV_LXW_W+:`BV_LXW_W] = out[d];
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          acc_reg  <= 256'd0;
          take_reg <= 256'd0;
        end else if (s_post_valid[c] && is_maskgen) begin
          acc_reg  <= emit ? 256'd0 : acc;
          take_reg <= emit ? 256'd0 : take;
        end
      end

      assign m_vxsat[c] = aligned[0][CL+48] | aligned[1][CL+48] | aligned[2][CL+48] |
                          aligned[3][CL+48];
    end
  endgenerate

  assign m_fflags = aligned[0][`BV_LRET_FFLAGS_LSB+:5] | aligned[1][`BV_LRET_FFLAGS_LSB+:5] |
                    aligned[2][`BV_LRET_FFLAGS_LSB+:5] | aligned[3][`BV_LRET_FFLAGS_LSB+:5];

  // Held divider flags, taken in the cycle their lane writes the held result
  assign m_fdiv_fflags = aligned[0][`BV_LRET_FDIV_FLAGS_LSB+:5] |
                         aligned[1][`BV_LRET_FDIV_FLAGS_LSB+:5] |
                         aligned[2][`BV_LRET_FDIV_FLAGS_LSB+:5] |
                         aligned[3][`BV_LRET_FDIV_FLAGS_LSB+:5];

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
