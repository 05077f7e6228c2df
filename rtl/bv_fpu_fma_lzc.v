// Leading-zero count by a tree of block pairs; an all-zero input counts WIDTH.
module bv_fpu_fma_lzc #(
    parameter WIDTH   = 164,
    parameter COUNT_W = 8
) (
    input  wire [  WIDTH-1:0] s_value,
    output wire [COUNT_W-1:0] m_count
);

  // The padded width is the power of two above WIDTH, so the count always fits.
  localparam integer PADDED = 1 << COUNT_W;
  localparam integer NODES = 2 * PADDED - 1;

  function integer level_offset;
    input integer level;
    integer n;
    begin
      level_offset = 0;
      for (n = 0; n < level; n = n + 1) begin
        level_offset = level_offset + (PADDED >> n);
      end
    end
  endfunction

  wire [PADDED-1:0] padded = {s_value, 1'b1, {(PADDED - WIDTH - 1) {1'b0}}};
  wire [NODES-1:0] zero;
  wire [NODES*COUNT_W-1:0] count;

  genvar k;
  genvar b;
  generate
    for (b = 0; b < PADDED; b = b + 1) begin : g_leaf
      assign zero[b] = !padded[b];
      assign count[b*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
    end

    // The upper block of a pair is the more significant one.
    for (k = 0; k < COUNT_W; k = k + 1) begin : g_level
      localparam integer FROM = level_offset(k);
      localparam integer TO = level_offset(k + 1);
      localparam [COUNT_W-1:0] HALF = 1 << k;
      for (b = 0; b < (PADDED >> (k + 1)); b = b + 1) begin : g_node
        wire               upper_zero = zero[FROM+2*b+1];
        wire [COUNT_W-1:0] upper = count[(FROM+2*b+1)*COUNT_W+:COUNT_W];
        wire [COUNT_W-1:0] lower = count[(FROM+2*b)*COUNT_W+:COUNT_W];
        assign zero[TO+b] = upper_zero & zero[FROM+2*b];
        assign count[(TO+b)*COUNT_W+:COUNT_W] = upper_zero ? (HALF | lower) : upper;
      end
    end
  endgenerate

  assign m_count = count[(NODES-1)*COUNT_W+:COUNT_W];

endmodule
