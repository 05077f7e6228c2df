// Balanced reduction tree over the elements of one register group.
`include "bv_defs.vh"

module bv_perm_fold #(
    parameter WIDTH  = 64,
    parameter LEAVES = 4    // a power of two
) (
    input  wire [             2:0] s_function,
    input  wire [LEAVES*WIDTH-1:0] s_leaves,
    output wire [       WIDTH-1:0] m_value
);

  function [WIDTH-1:0] combine;
    input [2:0] operation;
    input [WIDTH-1:0] left;
    input [WIDTH-1:0] right;
    begin
      case (operation)
        3'd1: combine = left & right;
        3'd2: combine = left | right;
        3'd3: combine = left ^ right;
        3'd4: combine = (left < right) ? left : right;
        3'd5: combine = ($signed(left) < $signed(right)) ? left : right;
        3'd6: combine = (left > right) ? left : right;
        3'd7: combine = ($signed(left) > $signed(right)) ? left : right;
        default: combine = left + right;
      endcase
    end
  endfunction

  // LEVELS
  // Node n of the flattened tree has children 2n+1 and 2n+2, and the leaves are the last nodes.
  wire [WIDTH-1:0] node[0:2*LEAVES-2];
  genvar i;
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
      assign node[LEAVES-1+i] = s_leaves[WIDTH*i+:WIDTH];
    end
    for (i = 0; i < LEAVES - 1; i = i + 1) begin : g_node
      assign node[i] = combine(s_function, node[2*i+1], node[2*i+2]);
    end
  endgenerate

  assign m_value = node[0];

endmodule
