`include "bv_defs.vh"

module bv_rename_formal (
    input wire                     clk,
    input wire                     rst,
    input wire                     s_alloc_valid,
    input wire [   `BV_AREG_W-1:0] s_alloc_areg,
    input wire [    `BV_ROB_W-1:0] s_alloc_rob,
    input wire                     s_retire_valid,
    input wire [   `BV_AREG_W-1:0] s_retire_vd,
    input wire [              7:0] s_retire_mask,
    input wire [  `BV_PLIST_W-1:0] s_retire_new,
    input wire [  `BV_PLIST_W-1:0] s_retire_old,
    input wire [`BV_ROB_DEPTH-1:0] s_rob_done,
    input wire [    `BV_PREGS-1:0] s_reading,
    input wire                     s_kill
);

  // RESET
  // The first cycle is a reset, and later resets are left to the solver.
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire                            unit_rst = rst | ~started_reg;

  // UNIT
  wire                            cand_valid;
  wire [          `BV_PREG_W-1:0] cand;
  wire                            recovering;
  wire [`BV_AREGS*`BV_PREG_W-1:0] map;
  wire [           `BV_AREGS-1:0] map_written;
  wire [                     6:0] awaiting_count;

  bv_rename u_rename (
      .clk               (clk),
      .rst               (unit_rst),
      .s_alloc_valid     (s_alloc_valid),
      .s_alloc_areg      (s_alloc_areg),
      .s_alloc_rob       (s_alloc_rob),
      .m_cand_valid      (cand_valid),
      .m_cand            (cand),
      .s_retire_valid    (s_retire_valid),
      .s_retire_vd       (s_retire_vd),
      .s_retire_mask     (s_retire_mask),
      .s_retire_new      (s_retire_new),
      .s_retire_old      (s_retire_old),
      .s_rob_done        (s_rob_done),
      .s_reading         (s_reading),
      .s_kill            (s_kill),
      .m_recovering      (recovering),
      .m_map             (map),
      .m_map_written     (map_written),
      .m_awaiting_count  (awaiting_count)
  );

  // REACHABILITY
  reg [6:0] awaiting_last_reg;
  reg offered_reg;
  reg recovered_reg;

  always @(posedge clk) begin
    awaiting_last_reg <= unit_rst ? 7'd0 : awaiting_count;
    offered_reg <= !unit_rst && (offered_reg || cand_valid);
    recovered_reg <= recovering;
  end

  c_retire :
  cover property (@(posedge clk) !unit_rst && s_retire_valid && s_retire_mask[1:0] == 2'b11);
  c_release :
  cover property (@(posedge clk) !unit_rst && awaiting_count < awaiting_last_reg);
  c_recovery :
  cover property (@(posedge clk) !unit_rst && recovering && awaiting_count != 7'd0);
  c_retire_in_kill :
  cover property (@(posedge clk) !unit_rst && s_kill && s_retire_valid && s_retire_mask != 8'd0);
  c_release_in_kill :
  cover property (@(posedge clk) !unit_rst && recovering && awaiting_count < awaiting_last_reg);
  c_release_in_recovery :
  cover property (@(posedge clk) !unit_rst && recovered_reg && !recovering &&
                  awaiting_count < awaiting_last_reg);
  c_list_empty :
  cover property (@(posedge clk) !unit_rst && offered_reg && !cand_valid && !recovering &&
                  !recovered_reg);

endmodule
