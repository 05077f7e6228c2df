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

  // FIELD HELPERS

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

  // ================================================================
  // START: MAGNITUDES AND DIVISOR MULTIPLES
  // ================================================================

  wire [7:0] start_first = first_slots(s_sew);
  wire [7:0] start_top = top_slots(s_sew);
  wire [7:0] not_top_start = ~start_top;

  reg  [7:0] top_bit_a;
  reg  [7:0] top_bit_b;
  reg  [7:0] byte_zero;
  reg  [7:0] byte_one;
  reg  [7:0] byte_ones;
  always @(*) begin : p_bytes
    integer n;
    for (n = 0; n < 8; n = n + 1) begin
      top_bit_a[n] = s_dividend[n*8+7];
      top_bit_b[n] = s_divisor[n*8+7];
      byte_zero[n] = s_divisor[n*8+:8] == 8'h00;
      byte_one[n]  = s_divisor[n*8+:8] == 8'h01;
      byte_ones[n] = s_divisor[n*8+:8] == 8'hff;
    end
  end

  wire [7:0] sign_a = spread(top_bit_a, s_sew) & {8{s_signed}};
  wire [7:0] sign_b = spread(top_bit_b, s_sew) & {8{s_signed}};

  // divisor zero, or of magnitude one
  wire [7:0] divisor_zero = every(byte_zero, s_sew);
  wire [7:0] divisor_unit = (every(
      byte_zero | start_first, s_sew
  ) & every(
      byte_one | ~start_first, s_sew
  )) | (every(
      byte_ones, s_sew
  ) & {8{s_signed}});

  // Absolute values: (v ^ sign) + sign, the sign entering at each element's first slot.
  wire [SUM_W-2:0] negate_a = slots(
      (start_first & sign_a) | ~start_first, s_dividend ^ bytes(sign_a), pairs(not_top_start)
  );
  wire [SUM_W-2:0] negate_a_carry = slots(start_first & sign_a, 64'd0, 16'd0);
  wire [SUM_W-2:0] negate_b = slots(
      (start_first & sign_b) | ~start_first, s_divisor ^ bytes(sign_b), pairs(not_top_start)
  );
  wire [SUM_W-2:0] negate_b_carry = slots(start_first & sign_b, 64'd0, 16'd0);

  wire [SUM_W-1:0] magnitude_a_sum = {1'b0, negate_a} + {1'b0, negate_a_carry};
  wire [SUM_W-1:0] magnitude_b_sum = {1'b0, negate_b} + {1'b0, negate_b_carry};
  wire [63:0] magnitude_a = slot_data(magnitude_a_sum);
  wire [63:0] magnitude_b = slot_data(magnitude_b_sum);

  // Twice the divisor, one bit wider
  wire [63:0] double_data = {magnitude_b[62:0], 1'b0} & ~low_bits(start_first, 2'b01);
  reg [15:0] double_extra;
  always @(*) begin : p_double
    integer n;
    for (n = 0; n < 8; n = n + 1) begin
      double_extra[n*2+:2] = start_top[n] ? {1'b0, magnitude_b[n*8+7]} : 2'b00;
    end
  end

  // The three-times multiple is not ready for the first step. There the partial remainder is at
  // most 3, so it stands in as 3|b| for |b| <= 1 and as 4, which is never reached, otherwise.
  reg [63:0] triple_first;
  always @(*) begin : p_triple_first
    integer n;
    for (n = 0; n < 8; n = n + 1) begin
      triple_first[n*8+:8] = 8'd0;
      if (start_first[n]) begin
        triple_first[n*8+:8] = divisor_zero[n] ? 8'd0 : divisor_unit[n] ? 8'd3 : 8'd4;
      end
    end
  end

  // ================================================================
  // RUN STATE
  // ================================================================

  reg         busy_reg;
  reg         first_reg;
  reg  [ 5:0] steps_reg;  // steps left
  reg  [ 1:0] sew_reg;
  reg         remainder_reg;
  reg  [ 7:0] sign_a_reg;
  reg  [ 7:0] negate_quotient_reg;
  reg  [63:0] vd_reg;
  reg  [ 7:0] active_reg;
  reg  [63:0] partial_reg;  // partial remainder
  reg  [63:0] quotient_reg;  // dividend bits still to use above the quotient bits found
  reg  [79:0] minus1_reg;  // complements of |b|, 2|b|, 3|b| as slot data and extra bits
  reg  [79:0] minus2_reg;
  reg  [79:0] minus3_reg;
  reg  [63:0] data_reg;

  wire [ 7:0] first = first_slots(sew_reg);
  wire [ 7:0] top = top_slots(sew_reg);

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

  // ================================================================
  // STEP
  // ================================================================

  // Shifted remainder: 4r plus the next two dividend bits of each element.
  reg [63:0] next_bits;
  always @(*) begin : p_next
    integer n;
    for (n = 0; n < 8; n = n + 1) begin
      next_bits[n*8+:8] = 8'd0;
      case (sew_reg)
        2'd0: next_bits[n*8+:2] = quotient_reg[n*8+6+:2];
        2'd1: next_bits[n*8+:2] = quotient_reg[(n|1)*8+6+:2];
        2'd2: next_bits[n*8+:2] = quotient_reg[(n|3)*8+6+:2];
        default: next_bits[n*8+:2] = quotient_reg[62+:2];
      endcase
    end
  end

  wire [63:0] first_low = low_bits(first, 2'b11);
  wire [63:0] shifted_data = ({partial_reg[61:0], 2'b00} & ~first_low) | (next_bits & first_low);
  wire [15:0] shifted_extra = (pairs(top) & top_pairs(partial_reg)) | pairs(~top);

  wire [SUM_W-2:0] trial = slots(8'hff, shifted_data, shifted_extra);
  wire [SUM_W-2:0] minus1 = unpack(first, minus1_reg);
  wire [SUM_W-2:0] minus2 = unpack(first, minus2_reg);
  wire [SUM_W-2:0] minus3 = unpack(first, minus3_reg);
  wire [SUM_W-1:0] less1 = {1'b0, trial} + {1'b0, minus1};
  wire [SUM_W-1:0] less2 = {1'b0, trial} + {1'b0, minus2};
  wire [SUM_W-1:0] less3 = {1'b0, trial} + {1'b0, minus3};

  // no borrow: the shifted remainder reaches that multiple
  wire [7:0] reach1 = spread(slot_carry(less1, trial, minus1), sew_reg);
  wire [7:0] reach2 = spread(slot_carry(less2, trial, minus2), sew_reg);
  wire [7:0] reach3 = spread(slot_carry(less3, trial, minus3), sew_reg);

  reg [63:0] partial_next;
  reg [63:0] digits;
  always @(*) begin : p_select
    integer n;
    for (n = 0; n < 8; n = n + 1) begin
      digits[n*8+:8] = 8'd0;
      if (reach3[n]) begin
        digits[n*8+:2] = 2'd3;
        partial_next[n*8+:8] = less3[n*SLOT+1+:8];
      end else if (reach2[n]) begin
        digits[n*8+:2] = 2'd2;
        partial_next[n*8+:8] = less2[n*SLOT+1+:8];
      end else if (reach1[n]) begin
        digits[n*8+:2] = 2'd1;
        partial_next[n*8+:8] = less1[n*SLOT+1+:8];
      end else begin
        partial_next[n*8+:8] = shifted_data[n*8+:8];
      end
    end
  end

  wire [63:0] quotient_next = ({quotient_reg[61:0], 2'b00} & ~first_low) | (digits & first_low);

  // 3|b| = |b| + 2|b|, formed during the first step
  wire [SUM_W-2:0] triple_a = unpack(~first, ~minus1_reg) & ~slots(8'd0, 64'd0, pairs(top));
  wire [SUM_W-2:0] triple_b = unpack(8'd0, ~minus2_reg) & ~slots(8'd0, 64'd0, pairs(~top));
  wire [SUM_W-1:0] triple_sum = {1'b0, triple_a} + {1'b0, triple_b};
  wire [79:0] triple = pack(slot_data(triple_sum), slot_extra(triple_sum) & pairs(top));

  // ================================================================
  // FINISH: SIGNS, MERGE
  // ================================================================

  wire [63:0] unsigned_result = remainder_reg ? partial_reg : quotient_reg;
  wire [7:0] negate_result = remainder_reg ? sign_a_reg : negate_quotient_reg;
  wire [SUM_W-2:0] finish_a = slots(
      (first & negate_result) | ~first, unsigned_result ^ bytes(negate_result), pairs(~top)
  );
  wire [SUM_W-2:0] finish_carry = slots(first & negate_result, 64'd0, 16'd0);
  wire [SUM_W-1:0] finish_sum = {1'b0, finish_a} + {1'b0, finish_carry};
  wire [63:0] keep_new = bytes(element_bytes(active_reg, sew_reg));
  wire [63:0] merged = (slot_data(finish_sum) & keep_new) | (vd_reg & ~keep_new);

  // ================================================================
  // REGISTERS
  // ================================================================

  wire stepping = busy_reg & (steps_reg != 6'd0);
  wire finishing = busy_reg & (steps_reg == 6'd0);

  always @(posedge clk) begin
    if (rst) begin
      busy_reg  <= 1'b0;
      first_reg <= 1'b0;
      steps_reg <= 6'd0;
    end else if (s_valid) begin
      busy_reg  <= 1'b1;
      first_reg <= 1'b1;
      steps_reg <= 6'd4 << s_sew;
    end else begin
      first_reg <= 1'b0;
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
      remainder_reg <= s_remainder;
      sign_a_reg <= sign_a;
      negate_quotient_reg <= (sign_a ^ sign_b) & ~spread(divisor_zero, s_sew);
      vd_reg <= s_vd;
      active_reg <= s_active;
      partial_reg <= 64'd0;
      quotient_reg <= magnitude_a;
      minus1_reg <= ~pack(magnitude_b, 16'd0) & ~pack(64'd0, pairs(~start_top));
      minus2_reg <= ~pack(double_data, double_extra) & ~pack(64'd0, pairs(~start_top));
      minus3_reg <= ~pack(triple_first, 16'd0) & ~pack(64'd0, pairs(~start_top));
    end else if (stepping) begin
      partial_reg  <= partial_next;
      quotient_reg <= quotient_next;
      if (first_reg) begin
        minus3_reg <= ~triple & ~pack(64'd0, pairs(~top));
      end
    end
  end

  always @(posedge clk) begin
    if (finishing & !s_valid) begin
      data_reg <= merged;
    end
  end

  assign m_data = data_reg;

endmodule
