// Lane integer and fixed-point ALU for one 64-bit word of an element group.
`include "bv_defs.vh"

module bv_alu (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_valid,
    input  wire [31:0] s_insn,
    input  wire [ 2:0] s_sew,
    input  wire [ 1:0] s_vxrm,
    input  wire [63:0] s_scalar,
    input  wire [63:0] s_vs1,
    input  wire [63:0] s_vs2,
    input  wire [ 7:0] s_mask,
    input  wire [ 7:0] s_active,
    input  wire [10:0] s_elem_base,
    output wire        m_valid,
    output wire [63:0] m_data,
    output wire [ 7:0] m_bits,
    output wire        m_vxsat
);

  // result select bits
  localparam integer RESULT_SUM = 0;
  localparam integer RESULT_AND = 1;
  localparam integer RESULT_OR = 2;
  localparam integer RESULT_XOR = 3;
  localparam integer RESULT_SLL = 4;
  localparam integer RESULT_MINMAX = 5;
  localparam integer RESULT_MERGE = 6;
  localparam integer RESULT_EXT = 7;
  localparam integer RESULT_ID = 8;
  localparam integer RESULT_NARROW = 9;
  localparam integer RESULT_VS2 = 10;
  localparam integer RESULT_SRL = 11;

  localparam [1:0] VXRM_RNU = 2'd0;
  localparam [1:0] VXRM_RNE = 2'd1;
  localparam [1:0] VXRM_RDN = 2'd2;

  // HELPERS

  // scalar in every element
  function [63:0] replicate;
    input [63:0] value;
    input [1:0] size;
    begin
      case (size)
        2'd0: replicate = {8{value[7:0]}};
        2'd1: replicate = {4{value[15:0]}};
        2'd2: replicate = {2{value[31:0]}};
        default: replicate = value;
      endcase
    end
  endfunction

  // packed narrow elements widened
  function [63:0] unpack;
    input [63:0] source;
    input [1:0] from_width;
    input [1:0] to_width;
    input sign;
    integer n;
    begin
      unpack = 64'd0;
      case ({
        from_width, to_width
      })
        4'b00_01: begin
          for (n = 0; n < 4; n = n + 1) begin
            unpack[n*16+:16] = {{8{sign & source[n*8+7]}}, source[n*8+:8]};
          end
        end
        4'b00_10: begin
          for (n = 0; n < 2; n = n + 1) begin
            unpack[n*32+:32] = {{24{sign & source[n*8+7]}}, source[n*8+:8]};
          end
        end
        4'b00_11: unpack = {{56{sign & source[7]}}, source[7:0]};
        4'b01_10: begin
          for (n = 0; n < 2; n = n + 1) begin
            unpack[n*32+:32] = {{16{sign & source[n*16+15]}}, source[n*16+:16]};
          end
        end
        4'b01_11: unpack = {{48{sign & source[15]}}, source[15:0]};
        4'b10_11: unpack = {{32{sign & source[31]}}, source[31:0]};
        default:  unpack = source;
      endcase
    end
  endfunction

  // The element width reaches the helpers below one-hot, so that each output
  // bit is a single AND-OR level behind the decode.

  // element bit to its bytes
  function [7:0] from_element;
    input [7:0] bits;
    input [3:0] size_is;
    integer n;
    integer s;
    begin
      from_element = 8'd0;
      for (n = 0; n < 8; n = n + 1) begin
        for (s = 0; s < 4; s = s + 1) begin
          from_element[n] = from_element[n] | (size_is[s] & bits[n>>s]);
        end
      end
    end
  endfunction

  // top-byte flag to its bytes
  function [7:0] from_top;
    input [7:0] flags;
    input [3:0] size_is;
    integer n;
    integer s;
    begin
      from_top = 8'd0;
      for (n = 0; n < 8; n = n + 1) begin
        for (s = 0; s < 4; s = s + 1) begin
          from_top[n] = from_top[n] | (size_is[s] & flags[n|((1<<s)-1)]);
        end
      end
    end
  endfunction

  // top-byte flags by element
  function [7:0] to_element;
    input [7:0] flags;
    input [3:0] size_is;
    integer n;
    integer s;
    begin
      to_element = 8'd0;
      for (n = 0; n < 8; n = n + 1) begin
        for (s = 0; s < 4; s = s + 1) begin
          if ((n << s) < 8) begin
            to_element[n] = to_element[n] | (size_is[s] & flags[(n<<s)+(1<<s)-1]);
          end
        end
      end
    end
  endfunction

  // DECODE
  wire [5:0] funct6 = s_insn[`BV_FUNCT6];
  wire [2:0] funct3 = s_insn[`BV_FUNCT3];
  wire [4:0] vs1_field = s_insn[`BV_VS1];
  wire vm = s_insn[`BV_VM];

  wire opi = (funct3 == `BV_OPIVV) | (funct3 == `BV_OPIVX) | (funct3 == `BV_OPIVI);
  wire opm = (funct3 == `BV_OPMVV) | (funct3 == `BV_OPMVX);
  wire use_scalar = (funct3 == `BV_OPIVX) | (funct3 == `BV_OPIVI) | (funct3 == `BV_OPMVX);
  wire signed_op = funct6[0];
  wire unused_fields = ^{s_insn[`BV_VS2], s_insn[`BV_VD], s_insn[`BV_OPCODE], s_sew[2]};

  wire op_sub = opi & (funct6 == `BV_F6_VSUB);
  wire op_rsub = opi & (funct6 == `BV_F6_VRSUB);
  wire op_minmax = opi & (funct6[5:2] == 4'b0001);
  wire op_max = funct6[1];
  wire op_and = opi & (funct6 == `BV_F6_VAND);
  wire op_or = opi & (funct6 == `BV_F6_VOR);
  wire op_xor = opi & (funct6 == `BV_F6_VXOR);
  wire op_carry = opi & (funct6[5:2] == 4'b0100);  // vadc, vmadc, vsbc, vmsbc
  wire op_borrow = op_carry & funct6[1];
  wire carry_from_mask = op_carry & !vm;
  wire op_merge = opi & (funct6 == `BV_F6_VMERGE);
  wire op_compare = opi & (funct6[5:3] == 3'b011);
  wire op_saturate = opi & (funct6[5:2] == 4'b1000);  // vsaddu, vsadd, vssubu, vssub
  wire op_sll = opi & (funct6 == `BV_F6_VSLL);
  wire op_move_whole = (funct3 == `BV_OPIVI) & (funct6 == `BV_F6_VMVR);
  wire op_shift_right = opi & (funct6[5:3] == 3'b101);  // vsrl to vnclip
  wire op_round_shift = op_shift_right & funct6[1];  // vssrl, vssra, vnclipu, vnclip
  wire op_narrow = op_shift_right & funct6[2];
  wire op_clip = op_narrow & funct6[1];
  wire op_average = opm & (funct6[5:2] == 4'b0010);
  wire op_widen = opm & (funct6[5:3] == 3'b110);
  wire op_widen_w = funct6[2];
  wire op_ext = opm & (funct6 == `BV_F6_VXUNARY0) & (vs1_field[4:3] == 2'b00);
  wire op_id = opm & (funct6 == `BV_F6_VMUNARY0) & (vs1_field == `BV_VMUNARY0_VID);

  wire invert = op_sub | op_rsub | op_minmax | op_compare | op_borrow |
      (op_saturate & funct6[1]) | (op_average & funct6[1]) | (op_widen & funct6[1]);

  // The operations are mutually exclusive, so the result is one AND-OR level.
  wire op_shift_sew = op_shift_right & !op_narrow;
  wire [11:0] result_select = {
    op_shift_sew,
    op_move_whole,
    op_narrow,
    op_id,
    op_ext,
    op_merge,
    op_minmax,
    op_sll,
    op_xor,
    op_or,
    op_and,
    !(op_and | op_or | op_xor | op_sll | op_minmax | op_merge | op_ext | op_id | op_narrow |
      op_move_whole | op_shift_sew)
  };

  // ELEMENT GEOMETRY
  // Widening and narrowing are decoded straight from the instruction into a
  // one-hot element width, rather than through sew + 1.
  wire double_width = (opm & (funct6[5:3] == 3'b110)) | (opi & (funct6[5:2] == 4'b1011));
  wire [1:0] sew = s_sew[1:0];
  wire [3:0] sew_is = 4'b0001 << sew;
  wire [3:0] width_is = double_width ? {sew_is[2:0], sew_is[3]} : sew_is;

  reg [7:0] byte_start;
  always @* begin : p_byte_start
    integer k;
    integer n;
    byte_start = 8'd0;
    for (k = 0; k < 8; k = k + 1) begin
      for (n = 0; n < 4; n = n + 1) begin
        if (k % (1 << n) == 0) begin
          byte_start[k] = byte_start[k] | width_is[n];
        end
      end
    end
  end

  wire [7:0] byte_top = {1'b1, byte_start[7:1]};
  wire [7:0] mask_byte = from_element(s_mask, width_is);

  // OPERANDS
  // Only widening and narrowing unpack, always from SEW to twice SEW.
  wire [63:0] operand = use_scalar ? replicate(s_scalar, sew) : s_vs1;
  wire [63:0] vs2_unpacked = unpack(s_vs2, sew, sew + 2'd1, signed_op);
  wire [63:0] operand_unpacked = unpack(operand, sew, sew + 2'd1, signed_op);

  wire [63:0] x = (op_widen & !op_widen_w) ? vs2_unpacked : op_rsub ? operand : s_vs2;
  wire [63:0] y = double_width ? operand_unpacked : op_rsub ? s_vs2 : operand;
  wire [63:0] y_inverted = y ^ {64{invert}};

  // SHIFTERS
  // Each element width has its own shifter and rounding incrementer, so a
  // right shift never passes through the main adder.
  // The shift amount is taken from the operand itself, at the narrow element
  // stride for a narrowing shift, to keep the unpacking out of the shifter.
  wire arith = signed_op;
  wire [255:0] right_flat;
  wire [255:0] left_flat;
  wire [31:0] clip_flat;
  wire [31:0] clip_negative_flat;

  genvar w;
  genvar j;
  genvar b;
  generate
    for (w = 0; w < 4; w = w + 1) begin : g_width
      localparam integer BITS = 8 << w;
      localparam integer COUNT = 8 >> w;
      localparam integer AMOUNT_W = 3 + w;
      localparam integer HALF = BITS / 2;

      wire [COUNT-1:0] rounding;
      wire [COUNT-1:0] clip;
      wire [COUNT-1:0] clip_negative;

      for (j = 0; j < COUNT; j = j + 1) begin : g_element
        wire [BITS-1:0] value = s_vs2[j*BITS+:BITS];
        wire [AMOUNT_W-1:0] amount;
        wire [BITS-1:0] fill = ~({BITS{1'b1}} >> amount) & {BITS{arith & value[BITS-1]}};
        wire [BITS-1:0] shifted = (value >> amount) | fill;
        wire [BITS-1:0] below = ~({BITS{1'b1}} << amount);  // bits shifted out
        wire [BITS-1:0] round_position = below ^ (below >> 1);
        wire round_bit = |(value & round_position);
        wire sticky = |(value & (below >> 1));
        wire odd = shifted[0];
        reg increment;

        always @* begin
          case (s_vxrm)
            VXRM_RNU: increment = round_bit;
            VXRM_RNE: increment = round_bit & (sticky | odd);
            VXRM_RDN: increment = 1'b0;
            default:  increment = !odd & (round_bit | sticky);
          endcase
        end

        if (w == 0) begin : g_amount
          assign amount = operand[j*BITS+:AMOUNT_W];
        end else begin : g_amount_narrow
          assign amount = op_narrow ? operand[j*HALF+:AMOUNT_W] : operand[j*BITS+:AMOUNT_W];
        end

        assign right_flat[w*64+j*BITS+:BITS] = shifted + {{(BITS - 1) {1'b0}}, rounding[j]};
        assign left_flat[w*64+j*BITS+:BITS] = value << amount;
        assign rounding[j] = op_round_shift & increment;

        if (w == 0) begin : g_no_clip
          assign clip[j] = 1'b0;
          assign clip_negative[j] = 1'b0;
        end else begin : g_clip
          // Saturation is found from the shifted value and the increment in
          // parallel with the incrementer, which never carries out of the wide
          // element.
          wire [HALF:0] high = shifted[BITS-1:HALF-1];
          wire low_ones = &shifted[HALF-2:0];
          wire carry = low_ones & increment;
          wire unsigned_over = (|shifted[BITS-1:HALF]) | (low_ones & shifted[HALF-1] & increment);
          wire signed_fits = ((high == {(HALF + 1) {1'b0}}) & !carry) | (&high) |
              ((high == {{HALF{1'b1}}, 1'b0}) & carry);
          assign clip[j] = op_clip & (arith ? !signed_fits : unsigned_over);
          assign clip_negative[j] = shifted[BITS-1];
        end
      end

      for (b = 0; b < 8; b = b + 1) begin : g_byte
        if (b < COUNT) begin : g_clip_bit
          assign clip_flat[w*8+b] = clip[b];
          assign clip_negative_flat[w*8+b] = clip_negative[b];
        end else begin : g_clip_none
          assign clip_flat[w*8+b] = 1'b0;
          assign clip_negative_flat[w*8+b] = 1'b0;
        end
      end
    end
  endgenerate

  reg [63:0] shift_right;
  reg [ 7:0] clip_element;
  always @* begin : p_shift_select
    integer n;
    shift_right  = 64'd0;
    clip_element = 8'd0;
    for (n = 0; n < 4; n = n + 1) begin
      shift_right  = shift_right | ({64{width_is[n]}} & right_flat[n*64+:64]);
      clip_element = clip_element | ({8{width_is[n]}} & clip_flat[n*8+:8]);
    end
  end

  wire [63:0] shift_left = left_flat[sew*64+:64];

  // AVERAGING OPERANDS
  // (x + y + c) >> 1 is formed as (x & y) + ((x ^ y) >> 1) plus a carry-in,
  // so the rounded average needs no second add.
  wire [63:0] propagate = x ^ y_inverted;
  wire [63:0] generate_bits = x & y_inverted;
  wire [71:0] propagate_wide = {8'd0, propagate};
  reg  [63:0] half_sum;
  reg  [ 7:0] average_carry;
  always @* begin : p_average
    integer k;
    reg v0;
    reg v1;
    reg average_round;
    for (k = 0; k < 8; k = k + 1) begin
      half_sum[k*8+:7] = propagate[k*8+1+:7];
      if (byte_top[k]) begin
        half_sum[k*8+7] = signed_op ? propagate[k*8+7] : invert;
      end else begin
        half_sum[k*8+7] = propagate_wide[k*8+8];
      end

      v0 = propagate[k*8] ^ invert;
      v1 = propagate[k*8+1] ^ (generate_bits[k*8] | (invert & propagate[k*8]));
      case (s_vxrm)
        VXRM_RNU: average_round = v0;
        VXRM_RNE: average_round = v0 & v1;
        VXRM_RDN: average_round = 1'b0;
        default:  average_round = v0 & !v1;
      endcase
      average_carry[k] = average_round | (propagate[k*8] & invert);
    end
  end

  // ADDER
  // One 73-bit add covers every element width. A spacer bit below each byte
  // propagates the carry inside an element and injects the element carry-in
  // at its first byte.
  reg [63:0] add_a;
  reg [63:0] add_b;
  reg [ 7:0] carry_in;
  always @* begin
    if (op_average) begin
      add_a = generate_bits;
      add_b = half_sum;
      carry_in = average_carry;
    end else begin
      add_a = x;
      add_b = y_inverted;
      carry_in = carry_from_mask ? (mask_byte ^ {8{invert}}) : {8{invert}};
    end
  end

  reg [72:0] spaced_a;
  reg [72:0] spaced_b;
  always @* begin : p_spaced
    integer k;
    for (k = 0; k < 8; k = k + 1) begin
      spaced_a[k*9] = byte_start[k] ? carry_in[k] : 1'b1;
      spaced_b[k*9] = byte_start[k] & carry_in[k];
      spaced_a[k*9+1+:8] = add_a[k*8+:8];
      spaced_b[k*9+1+:8] = add_b[k*8+:8];
    end
    spaced_a[72] = 1'b0;
    spaced_b[72] = 1'b0;
  end

  wire [72:0] spaced_sum = spaced_a + spaced_b;

  reg  [63:0] sum;
  reg  [ 7:0] carry_out;
  always @* begin : p_sum
    integer k;
    for (k = 0; k < 8; k = k + 1) begin
      sum[k*8+:8]  = spaced_sum[k*9+1+:8];
      carry_out[k] = spaced_sum[k*9+9] ^ spaced_a[k*9+9] ^ spaced_b[k*9+9];
    end
  end

  // ELEMENT FLAGS
  // held at the top byte of each element
  reg [7:0] overflow;
  reg [7:0] less;
  reg [7:0] byte_equal;
  reg [7:0] equal;
  reg [7:0] saturate;
  always @* begin : p_flags
    integer k;
    integer n;
    integer m;
    reg run;
    for (k = 0; k < 8; k = k + 1) begin
      overflow[k] = (add_a[k*8+7] == add_b[k*8+7]) & (sum[k*8+7] != add_a[k*8+7]);
      less[k] = signed_op ? (sum[k*8+7] ^ overflow[k]) : !carry_out[k];
      byte_equal[k] = s_vs2[k*8+:8] == operand[k*8+:8];
      saturate[k] = op_saturate & (signed_op ? overflow[k] : (carry_out[k] ^ invert));
    end

    // each byte ANDs its element's lower bytes in parallel, one term per width
    equal = 8'd0;
    for (k = 0; k < 8; k = k + 1) begin
      for (n = 0; n < 4; n = n + 1) begin
        run = 1'b1;
        for (m = k - (k % (1 << n)); m <= k; m = m + 1) begin
          run = run & byte_equal[m];
        end
        equal[k] = equal[k] | (width_is[n] & run);
      end
    end
  end

  reg [7:0] bit_flags;
  always @* begin : p_bit_flags
    integer k;
    for (k = 0; k < 8; k = k + 1) begin
      case (funct6[2:1])
        2'b00:   bit_flags[k] = equal[k] ^ funct6[0];
        2'b01:   bit_flags[k] = less[k];
        2'b10:   bit_flags[k] = less[k] | equal[k];
        default: bit_flags[k] = !(less[k] | equal[k]);
      endcase
      if (op_carry) begin
        bit_flags[k] = carry_out[k] ^ invert;
      end
    end
  end

  // SATURATED SUM
  wire [7:0] saturate_byte = from_top(saturate, width_is);
  wire [7:0] negative_byte = from_top(
      {
        add_a[63], add_a[55], add_a[47], add_a[39], add_a[31], add_a[23], add_a[15], add_a[7]
      },
      width_is
  );
  reg [63:0] sum_saturated;
  always @* begin : p_saturated
    integer k;
    for (k = 0; k < 8; k = k + 1) begin
      if (!saturate_byte[k]) begin
        sum_saturated[k*8+:8] = sum[k*8+:8];
      end else if (!signed_op) begin
        sum_saturated[k*8+:8] = {8{!invert}};
      end else if (byte_top[k]) begin
        sum_saturated[k*8+:8] = {negative_byte[k], {7{!negative_byte[k]}}};
      end else begin
        sum_saturated[k*8+:8] = {8{!negative_byte[k]}};
      end
    end
  end

  // MIN, MAX AND MERGE
  wire [ 7:0] pick_vs2 = from_top(less, width_is) ^ {8{op_max}};
  wire [ 7:0] pick_operand = vm ? 8'hff : mask_byte;
  reg  [63:0] minmax;
  reg  [63:0] merge;
  always @* begin : p_select
    integer k;
    for (k = 0; k < 8; k = k + 1) begin
      minmax[k*8+:8] = pick_vs2[k] ? s_vs2[k*8+:8] : operand[k*8+:8];
      merge[k*8+:8]  = pick_operand[k] ? operand[k*8+:8] : s_vs2[k*8+:8];
    end
  end

  // EXTENSION
  wire [ 1:0] ext_shift = 2'd0 - vs1_field[2:1];  // log2 of the factor
  wire [63:0] extended = unpack(s_vs2, sew - ext_shift, sew, vs1_field[0]);

  // ELEMENT INDEX
  reg  [63:0] element_id;
  always @* begin : p_element_id
    integer k;
    reg [10:0] id_value;
    element_id = 64'd0;
    for (k = 0; k < 8; k = k + 1) begin
      id_value = s_elem_base + k[10:0];
      case (sew)
        2'd0: element_id[k*8+:8] = id_value[7:0];
        2'd1: if (k < 4) element_id[k*16+:16] = {5'd0, id_value};
        2'd2: if (k < 2) element_id[k*32+:32] = {21'd0, id_value};
        default: if (k < 1) element_id = {53'd0, id_value};
      endcase
    end
  end

  // NARROWING
  reg [127:0] narrow_flat;
  always @* begin : p_narrow
    integer k;
    narrow_flat = 128'd0;
    for (k = 0; k < 4; k = k + 1) begin
      narrow_flat[k*8+:8] = !clip_flat[8+k] ? right_flat[64+k*16+:8] :
          !arith ? 8'hff : {clip_negative_flat[8+k], {7{!clip_negative_flat[8+k]}}};
    end
    for (k = 0; k < 2; k = k + 1) begin
      narrow_flat[32+k*16+:16] = !clip_flat[16+k] ? right_flat[128+k*32+:16] :
          !arith ? 16'hffff : {clip_negative_flat[16+k], {15{!clip_negative_flat[16+k]}}};
    end
    narrow_flat[64+:32] = !clip_flat[24] ? right_flat[192+:32] :
        !arith ? 32'hffff_ffff : {clip_negative_flat[24], {31{!clip_negative_flat[24]}}};
  end

  wire [63:0] narrow = {32'd0, narrow_flat[sew*32+:32]};

  // RESULT
  wire [63:0] result = ({64{result_select[RESULT_SUM]}} & sum_saturated) |
      ({64{result_select[RESULT_AND]}} & (s_vs2 & operand)) |
      ({64{result_select[RESULT_OR]}} & (s_vs2 | operand)) |
      ({64{result_select[RESULT_XOR]}} & (s_vs2 ^ operand)) |
      ({64{result_select[RESULT_SLL]}} & shift_left) |
      ({64{result_select[RESULT_MINMAX]}} & minmax) |
      ({64{result_select[RESULT_MERGE]}} & merge) |
      ({64{result_select[RESULT_EXT]}} & extended) |
      ({64{result_select[RESULT_ID]}} & element_id) |
      ({64{result_select[RESULT_NARROW]}} & narrow) |
      ({64{result_select[RESULT_VS2]}} & s_vs2) |
      ({64{result_select[RESULT_SRL]}} & shift_right);

  wire [7:0] saturated_elements = op_clip ? clip_element : to_element(saturate, width_is);
  wire vxsat_next = s_valid & |(saturated_elements & s_active);

  // OUTPUT REGISTERS
  reg valid_reg;
  reg vxsat_reg;
  reg [63:0] data_reg;
  reg [7:0] bits_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      vxsat_reg <= 1'b0;
    end else begin
      valid_reg <= s_valid;
      vxsat_reg <= vxsat_next;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      data_reg <= result;
      bits_reg <= to_element(bit_flags, width_is);
    end
  end

  assign m_valid = valid_reg;
  assign m_data  = data_reg;
  assign m_bits  = bits_reg;
  assign m_vxsat = vxsat_reg;

endmodule
