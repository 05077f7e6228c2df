// Micro-op assembly: physical register lists, the micro-op word and its read record.
`include "bv_defs.vh"

module bv_dispatch_uop (
    input wire clk,
    input wire rst,

    input wire [         31:0] s_insn,
    input wire [         63:0] s_rs1,
    input wire [         63:0] s_frs1,
    input wire [         63:0] s_rs2,
    input wire [          2:0] s_frm,
    input wire [          1:0] s_vxrm,
    input wire [         10:0] s_vstart,
    input wire [          1:0] s_priv,
    input wire                 s_sum,
    input wire                 s_mxr,
    input wire [`BV_ROB_W-1:0] s_rob,
    input wire [          2:0] s_cls,
    input wire [          2:0] s_shape,
    input wire [          2:0] s_sew,
    input wire [          2:0] s_eew,
    input wire [          2:0] s_lmul,
    input wire [         10:0] s_vl,
    input wire                 s_load,
    input wire                 s_store,
    input wire                 s_vd_write,
    input wire [          1:0] s_scalar_sel,
    input wire [          3:0] s_nreg,
    input wire [          2:0] s_cur_k,
    input wire [          3:0] s_p1_count,
    input wire [          1:0] s_p1_shift,
    input wire [          3:0] s_p2_count,
    input wire [          1:0] s_p2_shift,
    input wire                 s_p2_pair,
    input wire [          3:0] s_p3_count,

    // allocation ahead of the micro-op
    input wire                  s_many,
    input wire                  s_alloc_fire,
    input wire [           2:0] s_alloc_j,
    input wire [           4:0] s_alloc_areg,
    input wire [           7:0] s_alloc_done,  // registers already allocated
    input wire [           7:0] s_load_left,
    input wire [           2:0] s_load_j,
    input wire [`BV_PREG_W-1:0] s_cand,

    input wire [`BV_AREGS*`BV_PREG_W-1:0] s_map,
    input wire [           `BV_AREGS-1:0] s_map_written,

    input  wire                  s_fire,
    output wire [ `BV_UOP_W-1:0] m_uop,
    output wire [`BV_PREG_W-1:0] m_alloc_old,
    output wire                  m_read_valid,
    output wire [ `BV_ROB_W-1:0] m_read_rob,
    output wire [ `BV_PREGS-1:0] m_read_set
);

  wire [4:0] vd = s_insn[`BV_VD];
  wire [4:0] vs1 = s_insn[`BV_VS1];
  wire [4:0] vs2 = s_insn[`BV_VS2];

  reg [`BV_PLIST_W-1:0] d_pd_reg;
  reg [`BV_PLIST_W-1:0] d_pold_reg;
  reg [7:0] d_zold_reg;
  reg [`BV_PREG_W-1:0] d_pm_reg;  // v0 as seen before the first load allocation
  reg d_zm_reg;
  reg [`BV_PLIST_W-1:0] d_p2_reg;  // index registers, likewise
  reg [7:0] d_z2_reg;

  // RENAME LOOKUPS
  function [`BV_PREG_W-1:0] lookup;
    input [`BV_AREGS*`BV_PREG_W-1:0] table_bits;
    input [4:0] areg;
    begin
      lookup = table_bits[areg*`BV_PREG_W+:`BV_PREG_W];
    end
  endfunction

  wire [`BV_PREG_W-1:0] alloc_old = lookup(s_map, s_alloc_areg);
  wire alloc_zold = ~s_map_written[s_alloc_areg];

  always @(posedge clk) begin
    if (s_alloc_fire && s_many && s_alloc_done == 8'd0) begin
      d_pm_reg <= lookup(s_map, 5'd0);
      d_zm_reg <= ~s_map_written[0];
    end
    if (s_alloc_fire && s_many) begin
      d_pd_reg[s_alloc_j*`BV_PREG_W+:`BV_PREG_W] <= s_cand;
      d_pold_reg[s_alloc_j*`BV_PREG_W+:`BV_PREG_W] <= alloc_old;
      d_zold_reg[s_alloc_j] <= alloc_zold;
    end
  end

  // MICRO-OP LISTS
  reg [`BV_PLIST_W-1:0] pd_list;
  reg [`BV_PLIST_W-1:0] pold_list;
  reg [7:0] zold_list;
  reg [`BV_PLIST_W-1:0] p1_list;
  reg [7:0] z1_list;
  reg [`BV_PLIST_W-1:0] p2_list;
  reg [7:0] z2_list;
  reg [`BV_PLIST_W-1:0] p3_list;
  reg [7:0] z3_list;
  reg [4:0] p1_base;
  reg [4:0] p2_base;
  integer j;

  always @(*) begin
    pd_list   = {`BV_PLIST_W{1'b0}};
    pold_list = {`BV_PLIST_W{1'b0}};
    zold_list = 8'd0;
    if (s_many) begin
      pd_list   = d_pd_reg;
      pold_list = d_pold_reg;
      zold_list = d_zold_reg;
      for (j = 0; j < 8; j = j + 1) begin
        if (j >= s_nreg) begin
          pd_list[j*`BV_PREG_W+:`BV_PREG_W] = {`BV_PREG_W{1'b0}};
          pold_list[j*`BV_PREG_W+:`BV_PREG_W] = {`BV_PREG_W{1'b0}};
          zold_list[j] = 1'b0;
        end
      end
      if (s_load_left != 8'd0) begin
        pd_list[s_load_j*`BV_PREG_W+:`BV_PREG_W] = s_cand;
        pold_list[s_load_j*`BV_PREG_W+:`BV_PREG_W] = alloc_old;
        zold_list[s_load_j] = alloc_zold;
      end
    end else if (s_vd_write) begin
      pd_list[`BV_PREG_W-1:0] = s_cand;
      pold_list[`BV_PREG_W-1:0] = alloc_old;
      zold_list[0] = alloc_zold;
    end

    p1_base = vs1 + {2'b00, s_cur_k >> s_p1_shift};
    p2_base = s_p2_pair ? (vs2 + {1'b0, s_cur_k, 1'b0}) : (vs2 + {2'b00, s_cur_k >> s_p2_shift});
    p1_list = {`BV_PLIST_W{1'b0}};
    z1_list = 8'd0;
    p2_list = {`BV_PLIST_W{1'b0}};
    z2_list = 8'd0;
    p3_list = {`BV_PLIST_W{1'b0}};
    z3_list = 8'd0;
    for (j = 0; j < 8; j = j + 1) begin
      if (j < s_p1_count) begin
        p1_list[j*`BV_PREG_W+:`BV_PREG_W] = lookup(s_map, p1_base + j[4:0]);
        z1_list[j] = ~s_map_written[p1_base+j[4:0]];
      end
      if (j < s_p2_count) begin
        p2_list[j*`BV_PREG_W+:`BV_PREG_W] = lookup(s_map, p2_base + j[4:0]);
        z2_list[j] = ~s_map_written[p2_base+j[4:0]];
      end
      if (j < s_p3_count) begin
        p3_list[j*`BV_PREG_W+:`BV_PREG_W] = lookup(s_map, vd + j[4:0]);
        z3_list[j] = ~s_map_written[vd+j[4:0]];
      end
    end
  end

  // MICRO-OP
  wire [63:0] scalar = (s_scalar_sel == 2'd0) ? s_rs1 :
                       (s_scalar_sel == 2'd1) ? s_frs1 :
                       (s_scalar_sel == 2'd2) ? {{59{vs1[4]}}, vs1} : {59'd0, vs1};
  // A s_load may have renamed v0 or its index registers during its own allocation cycles, and a
  // vslidedown its source group.
  wire early_mask = s_many & (s_alloc_done != 8'd0);
  wire [`BV_PREG_W-1:0] pm = early_mask ? d_pm_reg : lookup(s_map, 5'd0);
  wire zm = early_mask ? d_zm_reg : ~s_map_written[0];
  always @(posedge clk) begin
    if (s_alloc_fire && s_many && s_alloc_done == 8'd0) begin
      d_p2_reg <= p2_list;
      d_z2_reg <= z2_list;
    end
  end

  wire [`BV_PLIST_W-1:0] p2_sent = early_mask ? d_p2_reg : p2_list;
  wire [7:0] z2_sent = early_mask ? d_z2_reg : z2_list;

  reg [`BV_UOP_W-1:0] uop;
  always @(*) begin
    uop = {`BV_UOP_W{1'b0}};
    uop[`BV_UOP_INSN] = s_insn;
    uop[`BV_UOP_ROB] = s_rob;
    uop[`BV_UOP_CLS] = s_cls;
    uop[`BV_UOP_SHAPE] = s_shape;
    uop[`BV_UOP_SEW] = s_sew;
    uop[`BV_UOP_EEW] = s_eew;
    uop[`BV_UOP_LMUL] = s_lmul;
    uop[`BV_UOP_VL] = s_vl;
    uop[`BV_UOP_VSTART] = s_vstart;
    uop[`BV_UOP_IDX] = s_cur_k;
    uop[`BV_UOP_NREG] = s_nreg;
    uop[`BV_UOP_NIDX] = (s_load | s_store) ? s_p2_count : 4'd0;
    uop[`BV_UOP_NF] = (s_load | s_store) ? s_insn[`BV_NF] : 3'd0;
    uop[`BV_UOP_SCALAR] = scalar;
    uop[`BV_UOP_RS2] = s_rs2;
    uop[`BV_UOP_FRM] = s_frm;
    uop[`BV_UOP_VXRM] = s_vxrm;
    uop[`BV_UOP_PRIV] = s_priv;
    uop[`BV_UOP_SUM] = s_sum;
    uop[`BV_UOP_MXR] = s_mxr;
    uop[`BV_UOP_PD] = pd_list;
    uop[`BV_UOP_POLD] = pold_list;
    uop[`BV_UOP_P1] = p1_list;
    uop[`BV_UOP_P2] = p2_sent;
    uop[`BV_UOP_P3] = p3_list;
    uop[`BV_UOP_PM] = pm;
    uop[`BV_UOP_ZOLD] = zold_list;
    uop[`BV_UOP_Z1] = z1_list;
    uop[`BV_UOP_Z2] = z2_sent;
    uop[`BV_UOP_Z3] = z3_list;
    uop[`BV_UOP_ZM] = zm;
  end

  // READ RECORD
  // The registers a micro-op reads go into its ROB entry's read set one cycle after it leaves
  // the decode stage. Its instruction cannot retire, and so cannot put its own old registers
  // up for release, before then.
  localparam READ_SLOTS = 4 * `BV_MAXREG + 1;
  reg [READ_SLOTS-1:0] read_use;
  always @(*) begin
    for (j = 0; j < `BV_MAXREG; j = j + 1) begin
      read_use[j] = (j < s_p1_count);
      read_use[`BV_MAXREG+j] = (j < s_p2_count);
      read_use[2*`BV_MAXREG+j] = (j < s_p3_count);
      read_use[3*`BV_MAXREG+j] = s_many ? (j < s_nreg) : (s_vd_write & (j == 0));
    end
    read_use[4*`BV_MAXREG] = ~s_insn[`BV_VM];
  end

  reg read_valid_reg;
  reg [`BV_ROB_W-1:0] read_rob_reg;
  reg [READ_SLOTS-1:0] read_use_reg;
  reg [6*READ_SLOTS-1:0] read_regs_reg;
  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= s_fire;
    end
    if (s_fire) begin
      read_rob_reg  <= s_rob;
      read_use_reg  <= read_use;
      read_regs_reg <= {pm, pold_list, p3_list, p2_sent, p1_list};
    end
  end

  reg [`BV_PREGS-1:0] read_set;
  always @(*) begin
    read_set = {`BV_PREGS{1'b0}};
    for (j = 0; j < READ_SLOTS; j = j + 1) begin
      if (read_use_reg[j]) read_set[read_regs_reg[6*j+:6]] = 1'b1;
    end
  end

  assign m_uop = uop;
  assign m_alloc_old = alloc_old;
  assign m_read_valid = read_valid_reg;
  assign m_read_rob = read_rob_reg;
  assign m_read_set = read_set;

endmodule
