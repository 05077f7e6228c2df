// Balanced reduction tree, cut at any level.
`include "bv_defs.vh"

module bv_perm_fold #(
    parameter WIDTH   = 64,
    parameter LEAVES  = 4,   // a power of two
    parameter OUTPUTS = 1    // a power of two below LEAVES, the level the tree stops at
) (
    input  wire [              4:0] s_select,  // one-hot: sum, and, or, xor, min or max
    input  wire                     s_signed,  // signed compare, else unsigned
    input  wire                     s_max,
    input  wire [ LEAVES*WIDTH-1:0] s_leaves,
    output wire [OUTPUTS*WIDTH-1:0] m_values
);

  // PREFIX CARRIES
  // The sum and the compare use a Kogge-Stone carry network written out in gates, because
  // synthesis left the plain operators as ripple chains on this path. Bit i of the result is the
  // carry out of bits i to 0 of a + b + carry_in.
  function [WIDTH-1:0] carries;
    input [WIDTH-1:0] a;
    input [WIDTH-1:0] b;
    input carry_in;
    reg [WIDTH-1:0] generate_now;
    reg [WIDTH-1:0] propagate_now;
    reg [WIDTH-1:0] generate_next;
    reg [WIDTH-1:0] propagate_next;
    integer span;
    integer bit_index;
    begin
      generate_now = a & b;
      propagate_now = a ^ b;
      generate_now[0] = generate_now[0] | (propagate_now[0] & carry_in);
      for (span = 1; span < WIDTH; span = span * 2) begin
        generate_next  = generate_now;
        propagate_next = propagate_now;
        for (bit_index = span; bit_index < WIDTH; bit_index = bit_index + 1) begin
          generate_next[bit_index] = generate_now[bit_index] |
                                     (propagate_now[bit_index] & generate_now[bit_index-span]);
          propagate_next[bit_index] = propagate_now[bit_index] & propagate_now[bit_index-span];
        end
        generate_now  = generate_next;
        propagate_now = propagate_next;
      end
      carries = generate_now;
    end
  endfunction

  // The function arrives decoded and registered, because its selects fan out to every node.
  function [WIDTH-1:0] combine;
    input [4:0] select;
    input compare_signed;
    input maximum;
    input [WIDTH-1:0] left;
    input [WIDTH-1:0] right;
    reg [WIDTH-1:0] left_key;
    reg [WIDTH-1:0] right_key;
    reg [WIDTH-1:0] sum_carries;
    reg [WIDTH-1:0] compare_carries;
    reg take_left;
    begin
      left_key = {left[WIDTH-1] ^ compare_signed, left[WIDTH-2:0]};
      right_key = {right[WIDTH-1] ^ compare_signed, right[WIDTH-2:0]};
      // left < right when left + ~right + 1 carries nothing out of the top
      compare_carries = carries(left_key, ~right_key, 1'b1);
      take_left = ~compare_carries[WIDTH-1] ^ maximum;
      sum_carries = carries(left, right, 1'b0);
      combine = ({WIDTH{select[0]}} & (left ^ right ^ {sum_carries[WIDTH-2:0], 1'b0})) |
                ({WIDTH{select[1]}} & (left & right)) | ({WIDTH{select[2]}} & (left | right)) |
                ({WIDTH{select[3]}} & (left ^ right)) |
                ({WIDTH{select[4]}} & (take_left ? left : right));
    end
  endfunction

  // LEVELS
  // Node n of the flattened tree has children 2n+1 and 2n+2, and the leaves are the last nodes.
  wire [WIDTH-1:0] node[OUTPUTS-1:2*LEAVES-2];
  genvar i;
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
      assign node[LEAVES-1+i] = s_leaves[WIDTH*i+:WIDTH];
    end
    for (i = OUTPUTS - 1; i < LEAVES - 1; i = i + 1) begin : g_node
      assign node[i] = combine(s_select, s_signed, s_max, node[2*i+1], node[2*i+2]);
    end
    for (i = 0; i < OUTPUTS; i = i + 1) begin : g_out
      assign m_values[WIDTH*i+:WIDTH] = node[OUTPUTS-1+i];
    end
  endgenerate

endmodule
