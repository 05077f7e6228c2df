// Load unit: the line engine for unit-stride accesses and the gather engine for the rest.
`include "bv_defs.vh"

module bv_load #(
    parameter PA_W = 48
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 s_uop_valid,
    output wire                 s_uop_ready,
    input  wire [`BV_UOP_W-1:0] s_uop,
    input  wire                 s_kill,
    input  wire [         31:0] s_kill_mask,
    input  wire [          4:0] s_rob_head,
    output wire                 m_tlb_valid,
    input  wire                 m_tlb_ready,
    output wire [  PA_W-12-1:0] m_tlb_vpn,
    output wire [          1:0] m_tlb_priv,
    output wire                 m_tlb_sum,
    output wire                 m_tlb_mxr,
    input  wire                 s_tlb_valid,
    input  wire [          1:0] s_tlb_result,
    input  wire                 s_tlb_access,
    input  wire [  PA_W-12-1:0] s_tlb_ppn,
    input  wire                 s_tlb_mega,
    input  wire                 s_tlb_walk_done,
    output wire                 m_rd_valid,
    input  wire                 m_rd_ready,
    output wire [     PA_W-1:0] m_rd_addr,
    output wire                 m_rd_two,
    output wire [          4:0] m_rd_rob,
    input  wire                 s_rd_valid,
    output wire                 s_rd_ready,
    input  wire [        255:0] s_rd_data,
    output wire                 m_rf_rd_valid,
    input  wire                 m_rf_rd_ready,
    output wire [          5:0] m_rf_rd_preg,
    output wire [          1:0] m_rf_rd_group,
    output wire                 m_rf_rd_zero,
    input  wire                 s_rf_rd_valid,
    input  wire [        255:0] s_rf_rd_data,
    output wire                 m_rf_wr_valid,
    input  wire                 m_rf_wr_ready,
    output wire [          5:0] m_rf_wr_preg,
    output wire [          1:0] m_rf_wr_group,
    output wire [        255:0] m_rf_wr_data,
    output wire [         31:0] m_rf_wr_strb,
    output wire                 m_rf_wr_final,
    output wire                 m_status_valid,
    output wire [          4:0] m_status_rob,
    output wire                 m_status_trap,
    output wire [          4:0] m_status_cause,
    output wire [         63:0] m_status_tval,
    output wire [         10:0] m_status_vstart,
    output wire                 m_status_vl_valid,
    output wire [         10:0] m_status_vl,
    output wire                 m_rdone_valid,
    output wire [          4:0] m_rdone_rob,
    output wire                 m_done_valid,
    output wire [          4:0] m_done_rob,
    input  wire                 s_stq_valid,
    input  wire [          4:0] s_stq_rob,
    output wire [   PA_W-6-1:0] m_ldchk_line,
    output wire [          4:0] m_ldchk_rob,
    input  wire                 s_ldchk_block,
    input  wire [   PA_W-6-1:0] s_stchk_line,
    input  wire [          4:0] s_stchk_rob,
    output wire                 m_stchk_block,
    output wire                 m_idle
);

  // KILL
  // The kill is registered here and only sets the killed bits of the engines and the done
  // delay, which every squash reads from the cycle after.
  reg kill_reg;
  reg [31:0] kill_mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      kill_reg <= 1'b0;
      kill_mask_reg <= 32'd0;
    end else begin
      kill_reg <= s_kill;
      kill_mask_reg <= s_kill_mask;
    end
  end

  // No read leaves in the apply cycle. A memory port that marks the reads of killed loads
  // by the kill it takes a cycle earlier then never misses one.
  wire rd_open = ~kill_reg;
  wire rd_ready = m_rd_ready & rd_open;

  // ROUTING
  // The two engines never hold a load at the same time, so each port is driven by one of them.
  wire [31:0] insn = s_uop[`BV_UOP_INSN];
  wire [4:0] lumop = insn[`BV_LUMOP];
  wire unit_mop = (insn[`BV_MOP] == `BV_MOP_UNIT);
  wire plain_form = (lumop == `BV_LUMOP_PLAIN) | (lumop == `BV_LUMOP_FF);
  wire to_gather = ~unit_mop | (plain_form & (insn[`BV_NF] != 3'd0));
  wire line_idle;
  wire gather_idle;
  wire line_ready;
  wire gather_ready;
  wire line_uop_valid = s_uop_valid & ~to_gather & gather_idle;
  wire gather_uop_valid = s_uop_valid & to_gather & line_idle;
  wire line_beat_valid = s_rd_valid & gather_idle;
  wire gather_beat_valid = s_rd_valid & ~gather_idle;
  wire unused = &{insn[28], insn[25], insn[19:0], 1'b0};

  // LINE ENGINE
  wire line_tlb_valid;
  wire [PA_W-12-1:0] line_tlb_vpn;
  wire [1:0] line_tlb_priv;
  wire line_tlb_sum;
  wire line_tlb_mxr;
  wire line_rd_valid;
  wire [PA_W-1:0] line_rd_addr;
  wire line_rd_two;
  wire [4:0] line_rd_rob;
  wire line_rd_ready;
  wire line_rf_rd_valid;
  wire [5:0] line_rf_rd_preg;
  wire [1:0] line_rf_rd_group;
  wire line_rf_rd_zero;
  wire line_rf_wr_valid;
  wire [5:0] line_rf_wr_preg;
  wire [1:0] line_rf_wr_group;
  wire [255:0] line_rf_wr_data;
  wire [31:0] line_rf_wr_strb;
  wire line_rf_wr_final;
  wire line_status_valid;
  wire [4:0] line_status_rob;
  wire line_status_trap;
  wire [4:0] line_status_cause;
  wire [63:0] line_status_tval;
  wire [10:0] line_status_vstart;
  wire line_status_vl_valid;
  wire [10:0] line_status_vl;
  wire line_rdone_valid;
  wire [4:0] line_rdone_rob;
  wire line_done_valid;
  wire [4:0] line_done_rob;
  wire [PA_W-6-1:0] line_ldchk_line;
  wire [4:0] line_ldchk_rob;
  wire line_stchk_block;

  // GATHER ENGINE
  wire gather_tlb_valid;
  wire [PA_W-12-1:0] gather_tlb_vpn;
  wire [1:0] gather_tlb_priv;
  wire gather_tlb_sum;
  wire gather_tlb_mxr;
  wire gather_rd_valid;
  wire [PA_W-1:0] gather_rd_addr;
  wire gather_rd_two;
  wire [4:0] gather_rd_rob;
  wire gather_rd_ready;
  wire gather_rf_rd_valid;
  wire [5:0] gather_rf_rd_preg;
  wire [1:0] gather_rf_rd_group;
  wire gather_rf_rd_zero;
  wire gather_rf_wr_valid;
  wire [5:0] gather_rf_wr_preg;
  wire [1:0] gather_rf_wr_group;
  wire [255:0] gather_rf_wr_data;
  wire [31:0] gather_rf_wr_strb;
  wire gather_rf_wr_final;
  wire gather_status_valid;
  wire [4:0] gather_status_rob;
  wire gather_status_trap;
  wire [4:0] gather_status_cause;
  wire [63:0] gather_status_tval;
  wire [10:0] gather_status_vstart;
  wire gather_status_vl_valid;
  wire [10:0] gather_status_vl;
  wire gather_rdone_valid;
  wire [4:0] gather_rdone_rob;
  wire gather_done_valid;
  wire [4:0] gather_done_rob;
  wire [PA_W-6-1:0] gather_ldchk_line;
  wire [4:0] gather_ldchk_rob;
  wire gather_stchk_block;

  bv_load_line #(
      .PA_W(PA_W)
  ) u_line (
      .clk              (clk),
      .rst              (rst),
      .s_uop_valid      (line_uop_valid),
      .s_uop_ready      (line_ready),
      .s_uop            (s_uop),
      .s_kill           (kill_reg),
      .s_kill_mask      (kill_mask_reg),
      .s_rob_head       (s_rob_head),
      .m_tlb_valid      (line_tlb_valid),
      .m_tlb_ready      (m_tlb_ready),
      .m_tlb_vpn        (line_tlb_vpn),
      .m_tlb_priv       (line_tlb_priv),
      .m_tlb_sum        (line_tlb_sum),
      .m_tlb_mxr        (line_tlb_mxr),
      .s_tlb_valid      (s_tlb_valid),
      .s_tlb_result     (s_tlb_result),
      .s_tlb_access     (s_tlb_access),
      .s_tlb_ppn        (s_tlb_ppn),
      .s_tlb_mega       (s_tlb_mega),
      .s_tlb_walk_done  (s_tlb_walk_done),
      .m_rd_valid       (line_rd_valid),
      .m_rd_ready       (rd_ready),
      .m_rd_addr        (line_rd_addr),
      .m_rd_two         (line_rd_two),
      .m_rd_rob         (line_rd_rob),
      .s_rd_valid       (line_beat_valid),
      .s_rd_ready       (line_rd_ready),
      .s_rd_data        (s_rd_data),
      .m_rf_rd_valid    (line_rf_rd_valid),
      .m_rf_rd_ready    (m_rf_rd_ready),
      .m_rf_rd_preg     (line_rf_rd_preg),
      .m_rf_rd_group    (line_rf_rd_group),
      .m_rf_rd_zero     (line_rf_rd_zero),
      .s_rf_rd_valid    (s_rf_rd_valid),
      .s_rf_rd_data     (s_rf_rd_data),
      .m_rf_wr_valid    (line_rf_wr_valid),
      .m_rf_wr_ready    (m_rf_wr_ready),
      .m_rf_wr_preg     (line_rf_wr_preg),
      .m_rf_wr_group    (line_rf_wr_group),
      .m_rf_wr_data     (line_rf_wr_data),
      .m_rf_wr_strb     (line_rf_wr_strb),
      .m_rf_wr_final    (line_rf_wr_final),
      .m_status_valid   (line_status_valid),
      .m_status_rob     (line_status_rob),
      .m_status_trap    (line_status_trap),
      .m_status_cause   (line_status_cause),
      .m_status_tval    (line_status_tval),
      .m_status_vstart  (line_status_vstart),
      .m_status_vl_valid(line_status_vl_valid),
      .m_status_vl      (line_status_vl),
      .m_rdone_valid    (line_rdone_valid),
      .m_rdone_rob      (line_rdone_rob),
      .m_done_valid     (line_done_valid),
      .m_done_rob       (line_done_rob),
      .s_stq_valid      (s_stq_valid),
      .s_stq_rob        (s_stq_rob),
      .m_ldchk_line     (line_ldchk_line),
      .m_ldchk_rob      (line_ldchk_rob),
      .s_ldchk_block    (s_ldchk_block),
      .s_stchk_line     (s_stchk_line),
      .s_stchk_rob      (s_stchk_rob),
      .m_stchk_block    (line_stchk_block),
      .m_idle           (line_idle)
  );

  bv_load_gather #(
      .PA_W(PA_W)
  ) u_gather (
      .clk              (clk),
      .rst              (rst),
      .s_uop_valid      (gather_uop_valid),
      .s_uop_ready      (gather_ready),
      .s_uop            (s_uop),
      .s_kill           (kill_reg),
      .s_kill_mask      (kill_mask_reg),
      .s_rob_head       (s_rob_head),
      .m_tlb_valid      (gather_tlb_valid),
      .m_tlb_ready      (m_tlb_ready),
      .m_tlb_vpn        (gather_tlb_vpn),
      .m_tlb_priv       (gather_tlb_priv),
      .m_tlb_sum        (gather_tlb_sum),
      .m_tlb_mxr        (gather_tlb_mxr),
      .s_tlb_valid      (s_tlb_valid),
      .s_tlb_result     (s_tlb_result),
      .s_tlb_access     (s_tlb_access),
      .s_tlb_ppn        (s_tlb_ppn),
      .s_tlb_mega       (s_tlb_mega),
      .s_tlb_walk_done  (s_tlb_walk_done),
      .m_rd_valid       (gather_rd_valid),
      .m_rd_ready       (rd_ready),
      .m_rd_addr        (gather_rd_addr),
      .m_rd_two         (gather_rd_two),
      .m_rd_rob         (gather_rd_rob),
      .s_rd_valid       (gather_beat_valid),
      .s_rd_ready       (gather_rd_ready),
      .s_rd_data        (s_rd_data),
      .m_rf_rd_valid    (gather_rf_rd_valid),
      .m_rf_rd_ready    (m_rf_rd_ready),
      .m_rf_rd_preg     (gather_rf_rd_preg),
      .m_rf_rd_group    (gather_rf_rd_group),
      .m_rf_rd_zero     (gather_rf_rd_zero),
      .s_rf_rd_valid    (s_rf_rd_valid),
      .s_rf_rd_data     (s_rf_rd_data),
      .m_rf_wr_valid    (gather_rf_wr_valid),
      .m_rf_wr_ready    (m_rf_wr_ready),
      .m_rf_wr_preg     (gather_rf_wr_preg),
      .m_rf_wr_group    (gather_rf_wr_group),
      .m_rf_wr_data     (gather_rf_wr_data),
      .m_rf_wr_strb     (gather_rf_wr_strb),
      .m_rf_wr_final    (gather_rf_wr_final),
      .m_status_valid   (gather_status_valid),
      .m_status_rob     (gather_status_rob),
      .m_status_trap    (gather_status_trap),
      .m_status_cause   (gather_status_cause),
      .m_status_tval    (gather_status_tval),
      .m_status_vstart  (gather_status_vstart),
      .m_status_vl_valid(gather_status_vl_valid),
      .m_status_vl      (gather_status_vl),
      .m_rdone_valid    (gather_rdone_valid),
      .m_rdone_rob      (gather_rdone_rob),
      .m_done_valid     (gather_done_valid),
      .m_done_rob       (gather_done_rob),
      .s_stq_valid      (s_stq_valid),
      .s_stq_rob        (s_stq_rob),
      .m_ldchk_line     (gather_ldchk_line),
      .m_ldchk_rob      (gather_ldchk_rob),
      .s_ldchk_block    (s_ldchk_block),
      .s_stchk_line     (s_stchk_line),
      .s_stchk_rob      (s_stchk_rob),
      .m_stchk_block    (gather_stchk_block),
      .m_idle           (gather_idle)
  );

  // DONE DELAY
  // An engine reports done one cycle after the grant of its last register write, but the
  // sequencer writes lane 0 three cycles after the grant and lane 3 three cycles after that.
  // The report is held back so that it follows the write in every lane, as the sequencer's own
  // done events do.
  localparam DONE_LAG = 6;

  reg  [  DONE_LAG-1:0] done_valid_reg;
  reg  [DONE_LAG*5-1:0] done_rob_reg;
  wire [  DONE_LAG-1:0] killed;
  wire                  done_in = line_done_valid | gather_done_valid;
  wire [           4:0] done_in_rob = gather_done_valid ? gather_done_rob : line_done_rob;

  wire [DONE_LAG*5-1:0] stage_rob = {done_rob_reg[(DONE_LAG-1)*5-1:0], done_in_rob};

  // A report is dropped as it moves on, so a killed one can still leave in the apply cycle.
  genvar stage;
  generate
    for (stage = 0; stage < DONE_LAG; stage = stage + 1) begin : g_done_kill
      assign killed[stage] = kill_reg & kill_mask_reg[stage_rob[stage*5+:5]];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= {DONE_LAG{1'b0}};
    end else begin
      done_valid_reg <= {done_valid_reg[DONE_LAG-2:0], done_in} & ~killed;
    end
    done_rob_reg <= {done_rob_reg[(DONE_LAG-1)*5-1:0], done_in_rob};
  end

  // OUTPUTS
  assign s_uop_ready = to_gather ? gather_ready & line_idle : line_ready & gather_idle;
  assign m_tlb_valid = line_tlb_valid | gather_tlb_valid;
  assign m_tlb_vpn = gather_tlb_valid ? gather_tlb_vpn : line_tlb_vpn;
  assign m_tlb_priv = gather_tlb_valid ? gather_tlb_priv : line_tlb_priv;
  assign m_tlb_sum = gather_tlb_valid ? gather_tlb_sum : line_tlb_sum;
  assign m_tlb_mxr = gather_tlb_valid ? gather_tlb_mxr : line_tlb_mxr;
  assign m_rd_valid = (line_rd_valid | gather_rd_valid) & rd_open;
  assign m_rd_addr = gather_rd_valid ? gather_rd_addr : line_rd_addr;
  assign m_rd_two = gather_rd_valid ? gather_rd_two : line_rd_two;
  assign m_rd_rob = gather_rd_valid ? gather_rd_rob : line_rd_rob;
  assign s_rd_ready = gather_idle ? line_rd_ready : gather_rd_ready;
  assign m_rf_rd_valid = line_rf_rd_valid | gather_rf_rd_valid;
  assign m_rf_rd_preg = gather_rf_rd_valid ? gather_rf_rd_preg : line_rf_rd_preg;
  assign m_rf_rd_group = gather_rf_rd_valid ? gather_rf_rd_group : line_rf_rd_group;
  assign m_rf_rd_zero = gather_rf_rd_valid ? gather_rf_rd_zero : line_rf_rd_zero;
  assign m_rf_wr_valid = line_rf_wr_valid | gather_rf_wr_valid;
  assign m_rf_wr_preg = gather_rf_wr_valid ? gather_rf_wr_preg : line_rf_wr_preg;
  assign m_rf_wr_group = gather_rf_wr_valid ? gather_rf_wr_group : line_rf_wr_group;
  assign m_rf_wr_data = gather_rf_wr_valid ? gather_rf_wr_data : line_rf_wr_data;
  assign m_rf_wr_strb = gather_rf_wr_valid ? gather_rf_wr_strb : line_rf_wr_strb;
  assign m_rf_wr_final = gather_rf_wr_valid ? gather_rf_wr_final : line_rf_wr_final;
  assign m_status_valid = line_status_valid | gather_status_valid;
  assign m_status_rob = gather_status_valid ? gather_status_rob : line_status_rob;
  assign m_status_trap = gather_status_valid ? gather_status_trap : line_status_trap;
  assign m_status_cause = gather_status_valid ? gather_status_cause : line_status_cause;
  assign m_status_tval = gather_status_valid ? gather_status_tval : line_status_tval;
  assign m_status_vstart = gather_status_valid ? gather_status_vstart : line_status_vstart;
  assign m_status_vl_valid = gather_status_valid ? gather_status_vl_valid : line_status_vl_valid;
  assign m_status_vl = gather_status_valid ? gather_status_vl : line_status_vl;
  assign m_rdone_valid = line_rdone_valid | gather_rdone_valid;
  assign m_rdone_rob = gather_rdone_valid ? gather_rdone_rob : line_rdone_rob;
  assign m_done_valid = done_valid_reg[DONE_LAG-1];
  assign m_done_rob = done_rob_reg[(DONE_LAG-1)*5+:5];
  assign m_ldchk_line = ~gather_idle ? gather_ldchk_line : line_ldchk_line;
  assign m_ldchk_rob = ~gather_idle ? gather_ldchk_rob : line_ldchk_rob;
  assign m_stchk_block = line_stchk_block | gather_stchk_block;
  assign m_idle = line_idle & gather_idle & ~|done_valid_reg;

endmodule
