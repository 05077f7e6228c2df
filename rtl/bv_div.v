// Lane SIMD integer divider: radix-4 restoring division of every element of a word at once.
`include "bv_defs.vh"

module bv_div (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_valid,
    input  wire [ 1:0] s_sew,
    input  wire        s_signed,
    input  wire        s_remainder,
    input  wire [63:0] s_dividend,
    input  wire [63:0] s_divisor,
    input  wire [63:0] s_vd,
    input  wire [ 7:0] s_active,
    output wire [63:0] m_data
);

  // Magnitudes are divided two quotient bits a cycle. The partial remainder is compared with one,
  // two and three times the divisor by three subtractors in a slot layout: byte s of the word sits
  // in bits 11s+1 to 11s+8, bit 11s injects or passes the carry, and bits 11s+9 and 11s+10 hold
  // the two extra bits of an element whose top byte is s, or pass the carry inside a wider element.
  localparam SLOT = 11;
  localparam SUM_W = 8 * SLOT + 1;

  // HELPERS

  // slots that start and end an element
  function [7:0] first_slots;
    input [1:0] sew;
    begin
      case (sew)
        2'd0: first_slots = 8'b1111_1111;
        2'd1: first_slots = 8'b0101_0101;
        2'd2: first_slots = 8'b0001_0001;
        default: first_slots = 8'b0000_0001;
      endcase
    end
  endfunction

  function [7:0] top_slots;
    input [1:0] sew;
    begin
      case (sew)
        2'd0: top_slots = 8'b1111_1111;
        2'd1: top_slots = 8'b1010_1010;
        2'd2: top_slots = 8'b1000_1000;
        default: top_slots = 8'b1000_0000;
      endcase
    end
  endfunction

  // AND of a byte flag over each element
  function [7:0] every;
    input [7:0] flags;
    input [1:0] sew;
    integer n;
    begin
      every = 8'd0;
      for (n = 0; n < 8; n = n + 1) begin
        case (sew)
          2'd0: every[n] = flags[n];
          2'd1: every[n] = &flags[(n&6)+:2];
          2'd2: every[n] = &flags[(n&4)+:4];
          default: every[n] = &flags;
        endcase
      end
    end
  endfunction

  // per-element flag, held at the element's top slot, copied to all its slots
  function [7:0] spread;
    input [7:0] at_top;
    input [1:0] sew;
    integer n;
    begin
      spread = 8'd0;
      for (n = 0; n < 8; n = n + 1) begin
        case (sew)
          2'd0: spread[n] = at_top[n];
          2'd1: spread[n] = at_top[n|1];
          2'd2: spread[n] = at_top[n|3];
          default: spread[n] = at_top[7];
        endcase
      end
    end
  endfunction

  // element flag to the bytes of the element
  function [7:0] element_bytes;
    input [7:0] elements;
    input [1:0] sew;
    integer n;
    begin
      element_bytes = 8'd0;
      for (n = 0; n < 8; n = n + 1) element_bytes[n] = elements[n>>sew];
    end
  endfunction

  // as spread, with the SEW one-hot
  function [7:0] spread_hot;
    input [7:0] at_top;
    input [3:0] hot;
    integer n;
    begin
      spread_hot = 8'd0;
      for (n = 0; n < 8; n = n + 1) begin
        spread_hot[n] = (hot[0] & at_top[n]) | (hot[1] & at_top[n|1]) | (hot[2] & at_top[n|3]) |
            (hot[3] & at_top[7]);
      end
    end
  endfunction

  // byte flag to its eight bits
  function [63:0] bytes;
    input [7:0] flags;
    integer n;
    begin
      bytes = 64'd0;
      for (n = 0; n < 64; n = n + 1) bytes[n] = flags[n>>3];
    end
  endfunction

  // Operands in slot layout: per slot an injector bit, a data byte and two extra bits.
  function [SUM_W-2:0] slots;
    input [7:0] inject;
    input [63:0] data;
    input [15:0] extra;
    integer n;
    begin
      slots = {(SUM_W - 1) {1'b0}};
      for (n = 0; n < 8; n = n + 1) begin
        slots[n*SLOT] = inject[n];
        slots[n*SLOT+1+:8] = data[n*8+:8];
        slots[n*SLOT+9+:2] = extra[n*2+:2];
      end
    end
  endfunction

  function [63:0] slot_data;
    input [SUM_W-1:0] sum;
    integer n;
    begin
      slot_data = 64'd0;
      for (n = 0; n < 8; n = n + 1) slot_data[n*8+:8] = sum[n*SLOT+1+:8];
    end
  endfunction

  function [15:0] slot_extra;
    input [SUM_W-1:0] sum;
    integer n;
    begin
      slot_extra = 16'd0;
      for (n = 0; n < 8; n = n + 1) slot_extra[n*2+:2] = sum[n*SLOT+9+:2];
    end
  endfunction

  // carry out of the top of each slot's extra bits
  function [7:0] slot_carry;
    input [SUM_W-1:0] sum;
    input [SUM_W-2:0] a;
    input [SUM_W-2:0] b;
    integer n;
    begin
      slot_carry = 8'd0;
      for (n = 0; n < 7; n = n + 1) begin
        slot_carry[n] = sum[(n+1)*SLOT] ^ a[(n+1)*SLOT] ^ b[(n+1)*SLOT];
      end
      slot_carry[7] = sum[SUM_W-1];
    end
  endfunction

  // the given low bits of the flagged bytes
  function [63:0] low_bits;
    input [7:0] flags;
    input [1:0] which;
    integer n;
    begin
      low_bits = 64'd0;
      for (n = 0; n < 8; n = n + 1) low_bits[n*8+:2] = which & {2{flags[n]}};
    end
  endfunction

  // top two bits of each byte
  function [15:0] top_pairs;
    input [63:0] data;
    integer n;
    begin
      top_pairs = 16'd0;
      for (n = 0; n < 8; n = n + 1) top_pairs[n*2+:2] = data[n*8+6+:2];
    end
  endfunction

  function [15:0] pairs;
    input [7:0] flags;
    integer n;
    begin
      pairs = 16'd0;
      for (n = 0; n < 8; n = n + 1) pairs[n*2+:2] = {2{flags[n]}};
    end
  endfunction

  // RUN STATE

  reg         busy_reg;
  reg         setup_reg;  // cycle after the start
  reg  [ 5:0] steps_reg;  // steps left after the setup
  reg         signed_reg;
  reg  [ 1:0] sew_reg;
  reg  [63:0] dividend_reg;
  reg  [63:0] divisor_reg;
  reg  [ 7:0] sign_a_reg;
  reg  [ 7:0] negate_quotient_reg;
  reg  [63:0] vd_reg;
  reg  [ 7:0] active_reg;  // active bytes
  reg  [63:0] partial_reg;  // partial remainder
  reg  [63:0] quotient_reg;  // dividend bits still to use above the quotient bits found
  reg  [15:0] pair_reg;  // dividend pair of this step, per slot
  reg  [79:0] minus1_reg;  // complements of |b|, 2|b|, 3|b| as slot data and extra bits
  reg  [79:0] minus2_reg;
  reg  [79:0] minus3_reg;
  reg  [63:0] data_reg;

  // SEW held decoded, to keep each register's fanout small on the step path
  reg  [ 3:0] sew_hot_reg;
  reg  [ 7:0] first_reg_slots;
  reg  [ 7:0] top_reg_slots;
  reg  [ 7:0] remainder_slots_reg;
  wire [ 7:0] first = first_reg_slots;
  wire [ 7:0] top = top_reg_slots;

  function [79:0] pack;
    input [63:0] data;
    input [15:0] extra;
    integer n;
    begin
      pack = 80'd0;
      for (n = 0; n < 8; n = n + 1) pack[n*10+:10] = {extra[n*2+:2], data[n*8+:8]};
    end
  endfunction

  function [SUM_W-2:0] unpack;
    input [7:0] inject;
    input [79:0] packed_slots;
    integer n;
    begin
      unpack = {(SUM_W - 1) {1'b0}};
      for (n = 0; n < 8; n = n + 1) begin
        unpack[n*SLOT] = inject[n];
        unpack[n*SLOT+1+:10] = packed_slots[n*10+:10];
      end
    end
  endfunction

  // pair of bits at the given offset in the top byte of each slot's element
  function [15:0] top_pair;
    input [63:0] word;
    input [3:0] hot;
    input integer offset;
    integer n;
    begin
      top_pair = 16'd0;
      for (n = 0; n < 8; n = n + 1) begin
        top_pair[n*2+:2] = ({2{hot[0]}} & word[n*8+offset+:2]) |
            ({2{hot[1]}} & word[(n|1)*8+offset+:2]) | ({2{hot[2]}} & word[(n|3)*8+offset+:2]) |
            ({2{hot[3]}} & word[56+offset+:2]);
      end
    end
  endfunction

  // SETUP
  // The operands arrive late in the start cycle, which only registers them. The setup cycle
  // after it forms |a|, |b|, 2|b| and 3|b| and takes the first quotient digit.

  reg [7:0] top_bit_a;
  reg [7:0] top_bit_b;
  reg [7:0] byte_zero_b;
  always @(*) begin : p_bytes
    integer n;
    for (n = 0; n < 8; n = n + 1) begin
      top_bit_a[n]   = dividend_reg[n*8+7];
      top_bit_b[n]   = divisor_reg[n*8+7];
      byte_zero_b[n] = divisor_reg[n*8+:8] == 8'h00;
    end
  end

  wire [7:0] sign_a = spread(top_bit_a, sew_reg) & {8{signed_reg}};
  wire [7:0] sign_b = spread(top_bit_b, sew_reg) & {8{signed_reg}};
  wire [7:0] divisor_zero = every(byte_zero_b, sew_reg);

  // Absolute values: (v ^ sign) + sign, the sign entering at each element's first slot.
  wire [63:0] flipped_a = dividend_reg ^ bytes(sign_a);
  wire [63:0] flipped_b = divisor_reg ^ bytes(sign_b);
  wire [SUM_W-1:0] magnitude_a_sum;
  wire [SUM_W-1:0] magnitude_b_sum;

  bv_muldiv_add #(
      .WIDTH(SUM_W)
  ) u_magnitude_a (
      .s_a  ({1'b0, slots((first & sign_a) | ~first, flipped_a, pairs(~top))}),
      .s_b  ({1'b0, slots(first & sign_a, 64'd0, 16'd0)}),
      .m_sum(magnitude_a_sum)
  );

  bv_muldiv_add #(
      .WIDTH(SUM_W)
  ) u_magnitude_b (
      .s_a  ({1'b0, slots((first & sign_b) | ~first, flipped_b, pairs(~top))}),
      .s_b  ({1'b0, slots(first & sign_b, 64'd0, 16'd0)}),
      .m_sum(magnitude_b_sum)
  );

  wire [63:0] magnitude_a = slot_data(magnitude_a_sum);
  wire [63:0] magnitude_b = slot_data(magnitude_b_sum);

  // Twice the divisor, one bit wider
  wire [63:0] double_data = {magnitude_b[62:0], 1'b0} & ~low_bits(first, 2'b01);
  reg [15:0] double_extra;
  always @(*) begin : p_double
    integer n;
    for (n = 0; n < 8; n = n + 1) begin
      double_extra[n*2+:2] = top[n] ? {1'b0, magnitude_b[n*8+7]} : 2'b00;
    end
  end

  // Three times the divisor, from the raw operand: with u = b ^ sign, 3|b| = u + 2u + 3 sign.
  // One carry-save level brings the three rows to two for a single add.
  wire [63:0] double_u = {flipped_b[62:0], 1'b0} & ~low_bits(first, 2'b01);
  wire [63:0] three_sign = low_bits(first & sign_b, 2'b11);
  wire [63:0] triple_sum_bits = flipped_b ^ double_u ^ three_sign;
  wire [63:0] triple_carry_bits = (flipped_b & double_u) | (flipped_b & three_sign) |
      (double_u & three_sign);
  reg [15:0] triple_sum_extra;
  reg [15:0] triple_carry_extra;
  always @(*) begin : p_triple_extra
    integer n;
    for (n = 0; n < 8; n = n + 1) begin
      triple_sum_extra[n*2+:2]   = top[n] ? {1'b0, flipped_b[n*8+7]} : 2'b11;
      triple_carry_extra[n*2+:2] = top[n] ? {1'b0, triple_carry_bits[n*8+7]} : 2'b00;
    end
  end

  wire [SUM_W-1:0] triple_sum;

  bv_muldiv_add #(
      .WIDTH(SUM_W)
  ) u_triple (
      .s_a  ({1'b0, slots(~first, triple_sum_bits, triple_sum_extra)}),
      .s_b  ({1'b0, slots(8'd0, {triple_carry_bits[62:0], 1'b0} & ~low_bits(first, 2'b01),
                          triple_carry_extra)}),
      .m_sum(triple_sum)
  );

  // FIRST STEP
  // The first shifted remainder is the top pair of |a|, below 4, so only a divisor below 4
  // gives a digit other than 0 and the step needs no wide subtraction. A zero divisor takes
  // digit 3 as in every later step.
  reg [7:0] byte_small_b;  // no divisor bit of weight 4 or more in this byte
  always @(*) begin : p_small
    integer n;
    for (n = 0; n < 8; n = n + 1) begin
      byte_small_b[n] = first[n] ? (magnitude_b[n*8+2+:6] == 6'd0) : (magnitude_b[n*8+:8] == 8'h00);
    end
  end

  wire [7:0] small_b = every(byte_small_b, sew_reg);
  wire [15:0] first_pair = top_pair(magnitude_a, sew_hot_reg, 6);
  wire [15:0] second_pair = top_pair(magnitude_a, sew_hot_reg, 4);

  reg [63:0] first_digits;
  reg [63:0] first_partial;
  always @(*) begin : p_first_step
    integer n;
    reg [1:0] low;
    reg [3:0] pair;
    reg [3:0] divisor;
    reg [1:0] digit;
    for (n = 0; n < 8; n = n + 1) begin
      case (sew_reg)
        2'd0: low = magnitude_b[n*8+:2];
        2'd1: low = magnitude_b[(n&6)*8+:2];
        2'd2: low = magnitude_b[(n&4)*8+:2];
        default: low = magnitude_b[1:0];
      endcase
      pair = {2'b00, first_pair[n*2+:2]};
      divisor = {2'b00, low};
      if (!small_b[n]) digit = 2'd0;
      else if (pair >= 4'd3 * divisor) digit = 2'd3;
      else if (pair >= 4'd2 * divisor) digit = 2'd2;
      else if (pair >= divisor) digit = 2'd1;
      else digit = 2'd0;
      first_digits[n*8+:8] = {6'd0, digit};
      first_partial[n*8+:8] = {6'd0, pair[1:0] - digit * low};
    end
  end

  // STEP

  // Shifted remainder: 4r plus the next two dividend bits of each element. The pair of the
  // following step is picked from the element's top byte here, off the adder path.
  reg [63:0] next_bits;
  reg [15:0] pair_next;
  always @(*) begin : p_next
    integer n;
    for (n = 0; n < 8; n = n + 1) begin
      next_bits[n*8+:8] = {6'd0, pair_reg[n*2+:2]};
      pair_next[n*2+:2] = ({2{sew_hot_reg[0]}} & quotient_reg[n*8+4+:2]) |
          ({2{sew_hot_reg[1]}} & quotient_reg[(n|1)*8+4+:2]) |
          ({2{sew_hot_reg[2]}} & quotient_reg[(n|3)*8+4+:2]) |
          ({2{sew_hot_reg[3]}} & quotient_reg[60+:2]);
    end
  end

  wire [63:0] first_low = low_bits(first, 2'b11);
  wire [63:0] shifted_data = ({partial_reg[61:0], 2'b00} & ~first_low) | (next_bits & first_low);
  wire [15:0] shifted_extra = (pairs(top) & top_pairs(partial_reg)) | pairs(~top);

  wire [SUM_W-2:0] trial = slots(8'hff, shifted_data, shifted_extra);
  wire [SUM_W-2:0] minus1 = unpack(first, minus1_reg);
  wire [SUM_W-2:0] minus2 = unpack(first, minus2_reg);
  wire [SUM_W-2:0] minus3 = unpack(first, minus3_reg);
  wire [SUM_W-1:0] less1;

  bv_muldiv_add #(
      .WIDTH(SUM_W)
  ) u_less1 (
      .s_a  ({1'b0, trial}),
      .s_b  ({1'b0, minus1}),
      .m_sum(less1)
  );

  wire [SUM_W-1:0] less2;

  bv_muldiv_add #(
      .WIDTH(SUM_W)
  ) u_less2 (
      .s_a  ({1'b0, trial}),
      .s_b  ({1'b0, minus2}),
      .m_sum(less2)
  );

  wire [SUM_W-1:0] less3;

  bv_muldiv_add #(
      .WIDTH(SUM_W)
  ) u_less3 (
      .s_a  ({1'b0, trial}),
      .s_b  ({1'b0, minus3}),
      .m_sum(less3)
  );


  // no borrow: the shifted remainder reaches that multiple
  wire [ 7:0] reach1 = spread_hot(slot_carry(less1, trial, minus1), sew_hot_reg);
  wire [ 7:0] reach2 = spread_hot(slot_carry(less2, trial, minus2), sew_hot_reg);
  wire [ 7:0] reach3 = spread_hot(slot_carry(less3, trial, minus3), sew_hot_reg);

  // Reaching 3|b| implies reaching 2|b| and |b|, so two levels of choice are enough.
  reg  [63:0] partial_next;
  reg  [63:0] digits;
  always @(*) begin : p_select
    integer n;
    reg [7:0] upper;
    reg [7:0] lower;
    for (n = 0; n < 8; n = n + 1) begin
      upper = reach3[n] ? less3[n*SLOT+1+:8] : less2[n*SLOT+1+:8];
      lower = reach1[n] ? less1[n*SLOT+1+:8] : shifted_data[n*8+:8];
      partial_next[n*8+:8] = reach2[n] ? upper : lower;
      digits[n*8+:8] = {6'd0, reach2[n], reach2[n] ? reach3[n] : reach1[n]};
    end
  end

  wire [63:0] quotient_next = ({quotient_reg[61:0], 2'b00} & ~first_low) | (digits & first_low);

  // FINISH

  // Quotient and remainder each have their own negating adder, so the choice between them is made
  // after the carry chains and its wide fanout stays off them.
  wire [SUM_W-2:0] quotient_a = slots(
      (first & negate_quotient_reg) | ~first, quotient_reg ^ bytes(negate_quotient_reg), pairs(~top)
  );
  wire [SUM_W-2:0] quotient_carry = slots(first & negate_quotient_reg, 64'd0, 16'd0);
  wire [SUM_W-2:0] remainder_a = slots(
      (first & sign_a_reg) | ~first, partial_reg ^ bytes(sign_a_reg), pairs(~top)
  );
  wire [SUM_W-2:0] remainder_carry = slots(first & sign_a_reg, 64'd0, 16'd0);
  wire [SUM_W-1:0] quotient_sum;
  wire [SUM_W-1:0] remainder_sum;

  bv_muldiv_add #(
      .WIDTH(SUM_W)
  ) u_quotient_sum (
      .s_a  ({1'b0, quotient_a}),
      .s_b  ({1'b0, quotient_carry}),
      .m_sum(quotient_sum)
  );

  bv_muldiv_add #(
      .WIDTH(SUM_W)
  ) u_remainder_sum (
      .s_a  ({1'b0, remainder_a}),
      .s_b  ({1'b0, remainder_carry}),
      .m_sum(remainder_sum)
  );

  wire [63:0] remainder_bits = bytes(remainder_slots_reg);
  wire [63:0] result = (slot_data(
      remainder_sum
  ) & remainder_bits) | (slot_data(
      quotient_sum
  ) & ~remainder_bits);
  wire [63:0] keep_new = bytes(active_reg);
  wire [63:0] merged = (result & keep_new) | (vd_reg & ~keep_new);

  // REGISTERS

  wire stepping = busy_reg & ~setup_reg & (steps_reg != 6'd0);
  wire finishing = busy_reg & ~setup_reg & (steps_reg == 6'd0);

  always @(posedge clk) begin
    if (rst) begin
      busy_reg  <= 1'b0;
      setup_reg <= 1'b0;
      steps_reg <= 6'd0;
    end else if (s_valid) begin
      busy_reg  <= 1'b1;
      setup_reg <= 1'b1;
      steps_reg <= (6'd4 << s_sew) - 6'd1;
    end else begin
      setup_reg <= 1'b0;
      if (stepping) begin
        steps_reg <= steps_reg - 6'd1;
      end
      if (finishing) begin
        busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      sew_reg <= s_sew;
      sew_hot_reg <= 4'd1 << s_sew;
      first_reg_slots <= first_slots(s_sew);
      top_reg_slots <= top_slots(s_sew);
      remainder_slots_reg <= {8{s_remainder}};
      signed_reg <= s_signed;
      dividend_reg <= s_dividend;
      divisor_reg <= s_divisor;
      vd_reg <= s_vd;
      active_reg <= element_bytes(s_active, s_sew);
    end
  end

  always @(posedge clk) begin
    if (setup_reg) begin
      sign_a_reg <= sign_a;
      negate_quotient_reg <= (sign_a ^ sign_b) & ~spread(divisor_zero, sew_reg);
      minus1_reg <= ~pack(magnitude_b, 16'd0) & ~pack(64'd0, pairs(~top));
      minus2_reg <= ~pack(double_data, double_extra) & ~pack(64'd0, pairs(~top));
      minus3_reg <= ~pack(slot_data(triple_sum), slot_extra(triple_sum)) & ~pack(64'd0, pairs(~top));
      partial_reg <= first_partial & first_low;
      quotient_reg <= ({magnitude_a[61:0], 2'b00} & ~first_low) | (first_digits & first_low);
      pair_reg <= second_pair;
    end else if (stepping) begin
      partial_reg  <= partial_next;
      quotient_reg <= quotient_next;
      pair_reg     <= pair_next;
    end
  end

  // A start in the last cycle of a run abandons that run like a start in any earlier cycle.
  always @(posedge clk) begin
    if (finishing && !s_valid) begin
      data_reg <= merged;
    end
  end

  assign m_data = data_reg;

endmodule
