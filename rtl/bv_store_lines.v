// Line translation of the store front: lookups by line and the page of every line.
`include "bv_defs.vh"

module bv_store_lines #(
    parameter PA_W = 48,
    parameter REQS = 17
) (
    input wire clk,
    input wire rst,
    input wire s_enter,
    input wire [4:0] s_enter_req,
    input wire s_step,  // translating by line
    input wire s_open,  // translating by line and not killed
    input wire [63:0] s_base,
    input wire s_machine,
    input wire [4:0] s_last_req,
    input wire s_answer_pending,
    input wire s_tlb_ready,
    input wire s_answer_hit,
    input wire s_answer_miss,
    input wire s_answer_fault,
    input wire s_walk_seen,
    input wire s_walk_done,
    input wire [PA_W-13:0] s_ppn,
    input wire s_resume,
    input wire [4:0] s_resume_req,
    output wire m_lookup,
    output wire [PA_W-13:0] m_vpn,
    output wire m_outside,
    output wire [4:0] m_fault_req,
    output wire m_last,
    output reg [REQS*(PA_W-12)-1:0] m_ppn
);

  localparam PPN_W = PA_W - 12;

  integer i;

  reg [4:0] req_ptr_reg;
  reg [4:0] answer_req_reg;
  reg walk_wait_reg;
  reg [PPN_W-1:0] ppn_reg[0:REQS-1];

  // LINE ADDRESS
  wire [24:0] base_high = s_base[63:39];
  wire [33:0] req_line_sum = {1'b0, s_base[38:6]} + {29'd0, req_ptr_reg};
  wire [32:0] req_line = req_line_sum[32:0];

  // An M-mode address is physical and must lie below 2^PA_W, else it takes an access fault.
  wire [PA_W-6:0] phys_line_sum = {1'b0, s_base[PA_W-1:6]} + {{(PA_W - 10) {1'b0}}, req_ptr_reg};
  wire phys_canonical = ~phys_line_sum[PA_W-6] & (s_base[63:PA_W] == {(64 - PA_W) {1'b0}});

  // Sv39 range of the line, from the carry into VA bit 39 and the upper bits as they are
  wire high_zero = (base_high == 25'd0);
  wire high_ones = (base_high == {25{1'b1}});
  wire high_below_ones = (base_high == {{24{1'b1}}, 1'b0});
  wire sv39_canonical = req_line_sum[33] ?
      ((~req_line[32] & high_ones) | (req_line[32] & high_below_ones)) :
      ((~req_line[32] & high_zero) | (req_line[32] & high_ones));
  wire req_canonical = s_machine ? phys_canonical : sv39_canonical;

  // LOOKUPS
  wire req_open = s_open & (req_ptr_reg <= s_last_req) & ~walk_wait_reg;

  // A line outside the Sv39 range faults without a lookup, once every older line has its answer.
  assign m_lookup = req_open & req_canonical;
  assign m_outside = req_open & ~req_canonical & ~s_answer_pending;
  assign m_vpn = s_machine ? phys_line_sum[PA_W-7:6] : {{(PA_W - 39) {req_line[32]}}, req_line[32:6]};
  assign m_fault_req = m_outside ? req_ptr_reg : answer_req_reg;
  assign m_last = (answer_req_reg == s_last_req);

  // LINE POINTER
  always @(posedge clk) begin
    if (rst) begin
      walk_wait_reg <= 1'b0;
    end else begin
      if (s_enter) begin
        req_ptr_reg   <= s_enter_req;
        walk_wait_reg <= 1'b0;
      end
      if (s_step) begin
        if (m_lookup && s_tlb_ready) begin
          req_ptr_reg <= req_ptr_reg + 5'd1;
          answer_req_reg <= req_ptr_reg;
        end
        if (walk_wait_reg && s_walk_done) begin
          walk_wait_reg <= 1'b0;
        end
        if (s_answer_miss) begin
          req_ptr_reg   <= answer_req_reg;
          walk_wait_reg <= ~s_walk_seen;
        end
      end
      if (s_resume) begin
        req_ptr_reg <= s_resume_req + 5'd1;
      end
    end
  end

  // PAGE OF EVERY LINE
  always @(posedge clk) begin
    if (s_step && s_answer_hit) begin
      ppn_reg[answer_req_reg] <= s_ppn;
    end
    if ((s_step && s_answer_fault) || m_outside) begin
      ppn_reg[m_fault_req] <= {PPN_W{1'b0}};
    end
  end

  always @(*) begin
    for (i = 0; i < REQS; i = i + 1) begin
      m_ppn[i*PPN_W+:PPN_W] = ppn_reg[i];
    end
  end

  wire unused_line = ^{req_line[5:0], s_base[5:0]};

endmodule
