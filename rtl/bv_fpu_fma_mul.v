// Shared significand multiplier of the FMA: one 53x53, two 24x24 or four 11x11 products.
`include "bv_defs.vh"

module bv_fpu_fma_mul (
    input  wire         clk,
    input  wire [ 52:0] s_a,
    input  wire [ 52:0] s_b,
    input  wire         s_fp32,
    input  wire         s_fp16,
    output wire [105:0] m_product
);

  localparam integer IN_W = 53;
  localparam integer PROD_W = 106;

  // Rows left after each level of 3:2 compression.
  function integer rows_at;
    input integer level;
    integer n;
    integer k;
    begin
      n = IN_W;
      for (k = 0; k < level; k = k + 1) begin
        n = (n / 3) * 2 + (n % 3);
      end
      rows_at = n;
    end
  endfunction

  function integer row_offset;
    input integer level;
    integer k;
    begin
      row_offset = 0;
      for (k = 0; k < level; k = k + 1) begin
        row_offset = row_offset + rows_at(k);
      end
    end
  endfunction

  function integer level_count;
    input integer final_rows;
    integer k;
    integer n;
    begin
      k = 0;
      n = rows_at(0);
      while (n > final_rows) begin
        k = k + 1;
        n = rows_at(k);
      end
      level_count = k;
    end
  endfunction

  // The tree is cut at four rows, and the last two levels run beside the carry-propagate add.
  localparam integer LEVELS = level_count(2);
  localparam integer CUT = level_count(4);
  localparam integer CUT_ROWS = rows_at(CUT);
  localparam integer EARLY_ROWS = row_offset(CUT + 1);
  localparam integer LATE_ROWS = row_offset(LEVELS + 1) - row_offset(CUT);

  // Element blocks: FP32 fields start at bits 0 and 24, FP16 fields at 0, 11, 22 and 33.
  function same_block;
    input integer row_bit;
    input integer column_bit;
    input fp32;
    input fp16;
    begin
      same_block = (!fp32 && !fp16) || (fp32 && (row_bit / 24 == column_bit / 24)) ||
          (fp16 && (row_bit / 11 == column_bit / 11));
    end
  endfunction

  // PARTIAL PRODUCTS
  // Bits from different elements are never summed, so each product lands in its own field.
  wire [EARLY_ROWS*PROD_W-1:0] early;
  wire [ LATE_ROWS*PROD_W-1:0] late;
  reg  [  CUT_ROWS*PROD_W-1:0] rows_reg;
  reg  [           PROD_W-1:0] product_reg;

  genvar i;
  genvar j;
  genvar l;
  genvar g;
  generate
    for (i = 0; i < IN_W; i = i + 1) begin : g_row
      wire [IN_W-1:0] row;
      for (j = 0; j < IN_W; j = j + 1) begin : g_bit
        wire enable_fp64 = same_block(i, j, 1'b0, 1'b0);
        wire enable_fp32 = same_block(i, j, 1'b1, 1'b0);
        wire enable_fp16 = same_block(i, j, 1'b0, 1'b1);
        wire enable = s_fp16 ? enable_fp16 : s_fp32 ? enable_fp32 : enable_fp64;
        assign row[j] = s_a[j] & s_b[i] & enable;
      end
      assign early[i*PROD_W+:PROD_W] = {{(PROD_W - IN_W) {1'b0}}, row} << i;
    end

    // COMPRESSION TREE
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      localparam integer COUNT = rows_at(l);
      localparam integer FROM = row_offset(l) - ((l < CUT) ? 0 : row_offset(CUT));
      localparam integer TO = row_offset(l + 1) - ((l < CUT) ? 0 : row_offset(CUT));
      for (g = 0; g < COUNT / 3; g = g + 1) begin : g_csa
        wire [PROD_W-1:0] x;
        wire [PROD_W-1:0] y;
        wire [PROD_W-1:0] z;
        wire [PROD_W-1:0] sum = x ^ y ^ z;
        wire [PROD_W-2:0] majority = (x[PROD_W-2:0] & y[PROD_W-2:0]) | (x[PROD_W-2:0] & z[PROD_W-2:0]) |
            (y[PROD_W-2:0] & z[PROD_W-2:0]);
        if (l < CUT) begin : g_early
          assign x = early[(FROM+3*g)*PROD_W+:PROD_W];
          assign y = early[(FROM+3*g+1)*PROD_W+:PROD_W];
          assign z = early[(FROM+3*g+2)*PROD_W+:PROD_W];
          assign early[(TO+2*g)*PROD_W+:PROD_W] = sum;
          assign early[(TO+2*g+1)*PROD_W+:PROD_W] = {majority, 1'b0};
        end else begin : g_late
          assign x = late[(FROM+3*g)*PROD_W+:PROD_W];
          assign y = late[(FROM+3*g+1)*PROD_W+:PROD_W];
          assign z = late[(FROM+3*g+2)*PROD_W+:PROD_W];
          assign late[(TO+2*g)*PROD_W+:PROD_W] = sum;
          assign late[(TO+2*g+1)*PROD_W+:PROD_W] = {majority, 1'b0};
        end
      end
      for (g = 0; g < COUNT % 3; g = g + 1) begin : g_pass
        if (l < CUT) begin : g_early
          assign early[(TO+2*(COUNT/3)+g)*PROD_W+:PROD_W] = early[(FROM+3*(COUNT/3)+g)*PROD_W+:PROD_W];
        end else begin : g_late
          assign late[(TO+2*(COUNT/3)+g)*PROD_W+:PROD_W] = late[(FROM+3*(COUNT/3)+g)*PROD_W+:PROD_W];
        end
      end
    end
  endgenerate

  // STAGE REGISTERS
  always @(posedge clk) begin
    rows_reg <= early[row_offset(CUT)*PROD_W+:CUT_ROWS*PROD_W];
  end

  assign late[0+:CUT_ROWS*PROD_W] = rows_reg;

  // CARRY-PROPAGATE ADD
  // The fields are resolved together, because a carry-save pair may carry across a field edge.
  always @(posedge clk) begin
    product_reg <= late[(LATE_ROWS-2)*PROD_W+:PROD_W] + late[(LATE_ROWS-1)*PROD_W+:PROD_W];
  end

  assign m_product = product_reg;

endmodule
