// Balanced reduction tree, cut at any level, or one level of three- or four-input nodes.
`include "bv_defs.vh"

module bv_perm_fold #(
    parameter WIDTH   = 64,
    parameter LEAVES  = 4,   // a power of two, or a multiple of three for RADIX 3
    parameter OUTPUTS = 1,   // a power of two below LEAVES, the level the tree stops at
    parameter RADIX   = 2    // 3 or 4: one level with LEAVES / RADIX outputs
) (
    input  wire [              4:0] s_select,  // one-hot: sum, and, or, xor, minimum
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
  // Every node takes the unsigned minimum for min and max alike, so the caller turns the values
  // of a maximum or a signed compare into keys at the leaves.
  function [WIDTH-1:0] combine;
    input [4:0] select;
    input [WIDTH-1:0] left;
    input [WIDTH-1:0] right;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [WIDTH-1:0] sum_carries;  // the top carry leaves the word
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      sum_carries = carries(left, right, 1'b0);
      combine = ({WIDTH{select[0]}} & (left ^ right ^ {sum_carries[WIDTH-2:0], 1'b0})) |
                ({WIDTH{select[1]}} & (left & right)) | ({WIDTH{select[2]}} & (left | right)) |
                ({WIDTH{select[3]}} & (left ^ right)) |
                ({WIDTH{select[4]}} & (below(right, left) ? right : left));
    end
  endfunction

  // FOUR-INPUT NODE
  // The sum adds in carry-save form and propagates once. The six compares run side by side, and
  // the first smallest input wins.
  function [WIDTH-1:0] combine4;
    input [4:0] select;
    input [WIDTH-1:0] a;
    input [WIDTH-1:0] b;
    input [WIDTH-1:0] c;
    input [WIDTH-1:0] d;
    reg [WIDTH-1:0] sum1;
    reg [WIDTH-1:0] carry1;
    reg [WIDTH-1:0] sum2;
    reg [WIDTH-1:0] carry2;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [WIDTH-1:0] final_carries;  // the top carry leaves the word
    /* verilator lint_on UNUSEDSIGNAL */
    reg b_a;  // b below a
    reg c_a;
    reg d_a;
    reg c_b;
    reg d_b;
    reg d_c;
    reg [WIDTH-1:0] smallest;
    begin
      sum1 = a ^ b ^ c;
      carry1 = {(a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
                (b[WIDTH-2:0] & c[WIDTH-2:0]), 1'b0};
      sum2 = sum1 ^ carry1 ^ d;
      carry2 = {(sum1[WIDTH-2:0] & carry1[WIDTH-2:0]) | (sum1[WIDTH-2:0] & d[WIDTH-2:0]) |
                (carry1[WIDTH-2:0] & d[WIDTH-2:0]), 1'b0};
      final_carries = carries(sum2, carry2, 1'b0);
      b_a = below(b, a);
      c_a = below(c, a);
      d_a = below(d, a);
      c_b = below(c, b);
      d_b = below(d, b);
      d_c = below(d, c);
      smallest = ({WIDTH{~b_a & ~c_a & ~d_a}} & a) | ({WIDTH{b_a & ~c_b & ~d_b}} & b) |
                 ({WIDTH{c_a & c_b & ~d_c}} & c) | ({WIDTH{d_a & d_b & d_c}} & d);
      combine4 = ({WIDTH{select[0]}} & (sum2 ^ carry2 ^ {final_carries[WIDTH-2:0], 1'b0})) |
                 ({WIDTH{select[1]}} & (a & b & c & d)) | ({WIDTH{select[2]}} & (a | b | c | d)) |
                 ({WIDTH{select[3]}} & (a ^ b ^ c ^ d)) | ({WIDTH{select[4]}} & smallest);
    end
  endfunction

  // THREE-INPUT NODE
  function [WIDTH-1:0] combine3;
    input [4:0] select;
    input [WIDTH-1:0] a;
    input [WIDTH-1:0] b;
    input [WIDTH-1:0] c;
    reg [WIDTH-1:0] sum1;
    reg [WIDTH-1:0] carry1;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [WIDTH-1:0] final_carries;  // the top carry leaves the word
    /* verilator lint_on UNUSEDSIGNAL */
    reg b_a;  // b below a
    reg c_a;
    reg c_b;
    reg [WIDTH-1:0] smallest;
    begin
      sum1 = a ^ b ^ c;
      carry1 = {(a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
                (b[WIDTH-2:0] & c[WIDTH-2:0]), 1'b0};
      final_carries = carries(sum1, carry1, 1'b0);
      b_a = below(b, a);
      c_a = below(c, a);
      c_b = below(c, b);
      smallest = ({WIDTH{~b_a & ~c_a}} & a) | ({WIDTH{b_a & ~c_b}} & b) |
                 ({WIDTH{c_a & c_b}} & c);
      combine3 = ({WIDTH{select[0]}} & (sum1 ^ carry1 ^ {final_carries[WIDTH-2:0], 1'b0})) |
                 ({WIDTH{select[1]}} & (a & b & c)) | ({WIDTH{select[2]}} & (a | b | c)) |
                 ({WIDTH{select[3]}} & (a ^ b ^ c)) | ({WIDTH{select[4]}} & smallest);
    end
  endfunction

  // unsigned left < right, when left + ~right + 1 carries nothing out of the top
  function below;
    input [WIDTH-1:0] left;
    input [WIDTH-1:0] right;
    reg [WIDTH-1:0] compare_carries;
    begin
      compare_carries = carries(left, ~right, 1'b1);
      below = ~compare_carries[WIDTH-1];
    end
  endfunction

  localparam LEVELS = $clog2(LEAVES / OUTPUTS);

  genvar i;
  generate
    if (RADIX == 3) begin : g_radix3
      for (i = 0; i < LEAVES / 3; i = i + 1) begin : g_node3
        assign m_values[WIDTH*i+:WIDTH] = combine3(
            s_select,
            s_leaves[WIDTH*(3*i)+:WIDTH],
            s_leaves[WIDTH*(3*i+1)+:WIDTH],
            s_leaves[WIDTH*(3*i+2)+:WIDTH]
        );
      end
    end else if (RADIX == 4) begin : g_radix4
      for (i = 0; i < LEAVES / 4; i = i + 1) begin : g_node4
        assign m_values[WIDTH*i+:WIDTH] = combine4(
            s_select,
            s_leaves[WIDTH*(4*i)+:WIDTH],
            s_leaves[WIDTH*(4*i+1)+:WIDTH],
            s_leaves[WIDTH*(4*i+2)+:WIDTH],
            s_leaves[WIDTH*(4*i+3)+:WIDTH]
        );
      end
    end else begin : g_radix2
      // Level k holds LEAVES >> k values, each from two neighbours of the level below.
      genvar level;
      for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
        wire [(LEAVES>>level)*WIDTH-1:0] values;
        if (level == 0) begin : g_leaves
          assign values = s_leaves;
        end else begin : g_nodes
          for (i = 0; i < (LEAVES >> level); i = i + 1) begin : g_node
            assign values[WIDTH*i+:WIDTH] = combine(
                s_select,
                g_level[level-1].values[WIDTH*(2*i)+:WIDTH],
                g_level[level-1].values[WIDTH*(2*i+1)+:WIDTH]
            );
          end
        end
      end
      assign m_values = g_level[LEVELS].values;
    end
  endgenerate

endmodule
