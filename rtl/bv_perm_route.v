// Route and byte crossbar stages of the shuffle engine, one destination group a cycle.
`include "bv_defs.vh"

module bv_perm_route (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire [1:0] s_owner,
    input wire s_fresh,  // first group step of its micro-op
    input wire [5:0] s_preg,
    input wire [1:0] s_group,
    input wire [2:0] s_pass,
    input wire s_first,
    input wire s_last,
    input wire [1:0] s_source_slot,
    input wire [31:0] s_active,
    input wire [31:0] s_iota_bits,
    input wire [31:0] s_zero,
    input wire [351:0] s_source_element,
    input wire [255:0] s_old,
    input wire [2:0] s_sew,
    input wire s_iota,
    input wire [4095:0] s_sources,
    output wire m_route_valid,
    output wire m_valid,
    output wire [1:0] m_owner,
    output wire [5:0] m_preg,
    output wire [1:0] m_group,
    output wire m_final,
    output wire [31:0] m_strobe,
    output wire [255:0] m_data
);

  // byte choices of the crossbar
  localparam [1:0] PICK_OLD = 2'd0;
  localparam [1:0] PICK_SOURCE = 2'd1;
  localparam [1:0] PICK_COUNT = 2'd2;
  localparam [1:0] PICK_ZERO = 2'd3;

  reg s1_valid_reg;
  reg s2_valid_reg;
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_valid;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  // STAGE 1 REGISTERS
  // The micro-op's fields travel with the step, so that the next micro-op can start behind it.
  reg [1:0] s1_owner_reg;
  reg s1_fresh_reg;
  reg [5:0] s1_preg_reg;
  reg [1:0] s1_group_reg;
  reg [2:0] s1_pass_reg;
  reg s1_first_reg;
  reg s1_last_reg;
  reg [1:0] s1_source_reg;
  reg [31:0] s1_active_reg;
  reg [31:0] s1_iota_reg;
  reg [31:0] s1_zero_reg;
  reg [351:0] s1_source_element_reg;
  reg [255:0] s1_old_reg;
  reg [2:0] s1_sew_reg;
  reg s1_iota_op_reg;
  always @(posedge clk) begin
    s1_owner_reg <= s_owner;
    s1_fresh_reg <= s_fresh;
    s1_preg_reg <= s_preg;
    s1_group_reg <= s_group;
    s1_pass_reg <= s_pass;
    s1_first_reg <= s_first;
    s1_last_reg <= s_last;
    s1_source_reg <= s_source_slot;
    s1_active_reg <= s_active;
    s1_iota_reg <= s_iota_bits;
    s1_zero_reg <= s_zero;
    s1_source_element_reg <= s_source_element;
    s1_old_reg <= s_old;
    s1_sew_reg <= s_sew;
    s1_iota_op_reg <= s_iota;
  end

  // STAGE 2: BYTE ROUTES
  // Each destination byte takes a source byte, an iota count, a zero or its old value. The first
  // pass writes every byte, later passes only the bytes whose source lies in their register.
  // A group is final in the last pass, or earlier once none of its bytes waits for a later one.

  // iota counts: a parallel prefix over the group's bits on top of the count carried in
  reg [10:0] iota_base_reg;
  wire [10:0] iota_base = s1_fresh_reg ? 11'd0 : iota_base_reg;
  reg [255:0] iota_sums;  // inclusive count of each element slot, 8 bits a slot
  integer level;
  integer j;
  always @(*) begin
    for (j = 0; j < 32; j = j + 1) iota_sums[8*j+:8] = {7'd0, s1_iota_reg[j]};
    for (level = 0; level < 5; level = level + 1) begin
      for (j = 31; j >= 0; j = j - 1) begin
        if (j >= (1 << level)) begin
          iota_sums[8*j+:8] = iota_sums[8*j+:8] + iota_sums[8*(j-(1<<level))+:8];
        end
      end
    end
  end

  reg [11:0] source_element;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [14:0] source_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [10:0] iota_value;
  reg [4:0] local_element;
  reg [4:0] slot;
  reg [2:0] byte_lane;
  reg zero;
  reg hit;
  reg [31:0] pending;
  reg [63:0] route_pick;
  reg [223:0] route_address;
  reg [31:0] route_strobe;
  reg [255:0] route_count;
  integer b;
  always @(*) begin
    for (b = 0; b < 32; b = b + 1) begin
      local_element = b[4:0] >> s1_sew_reg;
      byte_lane = b[2:0] & ~(3'b111 << s1_sew_reg);
      zero = s1_zero_reg[local_element];
      source_element = {1'b0, s1_source_element_reg[11*local_element+:11]};
      source_byte = {source_element, 3'd0} >> (3'd3 - s1_sew_reg);
      hit = ~zero & ~s1_iota_op_reg & (source_byte[9:7] == s1_pass_reg);
      pending[b] = s1_active_reg[local_element] & ~zero & ~s1_iota_op_reg &
                   (source_byte[9:7] > s1_pass_reg);
      route_address[7*b+:7] = source_byte[6:0] | {4'd0, byte_lane};
      route_pick[2*b+:2] = PICK_OLD;
      if (s1_active_reg[local_element]) begin
        if (s1_iota_op_reg) route_pick[2*b+:2] = PICK_COUNT;
        else if (zero) route_pick[2*b+:2] = PICK_ZERO;
        else if (hit) route_pick[2*b+:2] = PICK_SOURCE;
      end
      route_strobe[b] = s1_first_reg | (s1_active_reg[local_element] & hit);
      slot = b[4:0] >> s1_sew_reg;
      iota_value = iota_base + ((slot == 5'd0) ? 11'd0 : {3'd0, iota_sums[8*(slot-5'd1)+:8]});
      route_count[8*b+:8] = (byte_lane == 3'd0) ? iota_value[7:0] :
                            (byte_lane == 3'd1) ? {5'd0, iota_value[10:8]} : 8'd0;
    end
  end

  reg [1:0] s2_owner_reg;
  reg [5:0] s2_preg_reg;
  reg [1:0] s2_group_reg;
  reg [1:0] s2_source_reg;
  reg s2_last_reg;
  reg [31:0] s2_pending_reg;
  reg [63:0] s2_pick_reg;
  reg [223:0] s2_address_reg;
  reg [31:0] s2_strobe_reg;
  reg [255:0] s2_count_reg;
  reg [255:0] s2_old_reg;
  always @(posedge clk) begin
    s2_owner_reg <= s1_owner_reg;
    s2_preg_reg <= s1_preg_reg;
    s2_group_reg <= s1_group_reg;
    s2_source_reg <= s1_source_reg;
    s2_last_reg <= s1_last_reg;
    s2_pending_reg <= pending;
    s2_pick_reg <= route_pick;
    s2_address_reg <= route_address;
    s2_strobe_reg <= route_strobe;
    s2_count_reg <= route_count;
    s2_old_reg <= s1_old_reg;
  end

  // STAGE 3: BYTE CROSSBAR
  wire [1023:0] crossbar_source = s_sources[1024*s2_source_reg+:1024];
  reg [255:0] crossed;
  integer c;
  always @(*) begin
    for (c = 0; c < 32; c = c + 1) begin
      case (s2_pick_reg[2*c+:2])
        PICK_SOURCE: crossed[8*c+:8] = crossbar_source[8*s2_address_reg[7*c+:7]+:8];
        PICK_COUNT: crossed[8*c+:8] = s2_count_reg[8*c+:8];
        PICK_ZERO: crossed[8*c+:8] = 8'd0;
        default: crossed[8*c+:8] = s2_old_reg[8*c+:8];
      endcase
    end
  end


  always @(posedge clk) begin
    if (s1_valid_reg & s1_iota_op_reg) iota_base_reg <= iota_base + {3'd0, iota_sums[8*31+:8]};
  end

  assign m_route_valid = s1_valid_reg;
  assign m_valid = s2_valid_reg;
  assign m_owner = s2_owner_reg;
  assign m_preg = s2_preg_reg;
  assign m_group = s2_group_reg;
  assign m_final = s2_last_reg | ~|s2_pending_reg;
  assign m_strobe = s2_strobe_reg;
  assign m_data = crossed;

endmodule
