// Balanced reduction tree, cut at any level.
`include "bv_defs.vh"

module bv_perm_fold #(
    parameter WIDTH   = 64,
    parameter LEAVES  = 4,   // a power of two
    parameter OUTPUTS = 1    // a power of two below LEAVES, the level the tree stops at
) (
    input  wire [              4:0] s_select,  // one-hot: sum, and, or, xor, min or max
    input  wire                     s_signed,  // signed compare
    input  wire                     s_max,
    input  wire [ LEAVES*WIDTH-1:0] s_leaves,
    output wire [OUTPUTS*WIDTH-1:0] m_values
);

  // The function arrives decoded and registered, because its selects fan out to every node.
  function [WIDTH-1:0] combine;
    input [WIDTH-1:0] left;
    input [WIDTH-1:0] right;
    reg [WIDTH-1:0] left_key;
    reg [WIDTH-1:0] right_key;
    reg take_left;
    begin
      left_key = {left[WIDTH-1] ^ s_signed, left[WIDTH-2:0]};
      right_key = {right[WIDTH-1] ^ s_signed, right[WIDTH-2:0]};
      take_left = (left_key < right_key) ^ s_max;
      combine = ({WIDTH{s_select[0]}} & (left + right)) | ({WIDTH{s_select[1]}} & (left & right)) |
                ({WIDTH{s_select[2]}} & (left | right)) | ({WIDTH{s_select[3]}} & (left ^ right)) |
                ({WIDTH{s_select[4]}} & (take_left ? left : right));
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
      assign node[i] = combine(node[2*i+1], node[2*i+2]);
    end
    for (i = 0; i < OUTPUTS; i = i + 1) begin : g_out
      assign m_values[WIDTH*i+:WIDTH] = node[OUTPUTS-1+i];
    end
  endgenerate

endmodule
