`include "bv_defs.vh"

module bv_ahead_chk (
    input wire                                  clk,
    input wire                                  rst,
    input wire                                  s_kill,
    input wire [          `BV_LANE_CLASSES-1:0] m_ahead_valid,
    input wire [`BV_LANE_CLASSES*`BV_AHD_W-1:0] m_ahead
);

  // A read-ahead descriptor may show an operand ready only once every group
  // of it has been written, so lane 0 must not write that register again
  // while the descriptor still shows it. Each operand that becomes ready is
  // also filed by the cycles since its last lane 0 write, which shows how
  // close the programs came to the edge. A killed group-op can still write a
  // few cycles after the kill, so the check rests for KILL_QUIET cycles.
  localparam int CLASSES = `BV_LANE_CLASSES;
  localparam int OPERANDS = 3;
  localparam int DISTANCES = 8;  // the last bucket holds every longer distance
  localparam int KILL_QUIET = 8;

  longint       cycle;
  longint       last_kill = -100;
  longint       last_write[64];
  bit           shown[CLASSES][OPERANDS];  // ready in the previous cycle's descriptor
  bit     [5:0] shown_preg[CLASSES][OPERANDS];
  bit     [7:0] shown_uop[CLASSES];  // {ROB, IDX} of the previous descriptor
  bit           shown_valid[CLASSES];
  int           descriptors[CLASSES];
  int           on_arrival[CLASSES][DISTANCES];
  int           while_shown[CLASSES][DISTANCES];
  int           never_written[CLASSES];
  int           violations;

  function automatic bit [5:0] operand_preg(bit [`BV_AHD_W-1:0] desc, int operand);
    case (operand)
      0: return desc[`BV_AHD_P1];
      1: return desc[`BV_AHD_P2];
      default: return desc[`BV_AHD_POLD];
    endcase
  endfunction

  function automatic bit operand_ready(bit [`BV_AHD_W-1:0] desc, int operand);
    case (operand)
      0: return desc[`BV_AHD_R1];
      1: return desc[`BV_AHD_R2];
      default: return desc[`BV_AHD_ROLD];
    endcase
  endfunction

  function automatic bit operand_zero(bit [`BV_AHD_W-1:0] desc, int operand);
    case (operand)
      0: return desc[`BV_AHD_Z1];
      1: return desc[`BV_AHD_Z2];
      default: return desc[`BV_AHD_ZOLD];
    endcase
  endfunction

  function automatic string class_name(int index);
    case (index)
      `BV_LCLS_INT: return "integer";
      `BV_LCLS_MUL: return "multiply";
      default: return "FP";
    endcase
  endfunction

  always @(negedge clk) begin
    if (rst) begin
      cycle = 0;
      foreach (last_write[preg]) last_write[preg] = -1;
      foreach (shown[index, operand]) shown[index][operand] = 1'b0;
      foreach (shown_valid[index]) shown_valid[index] = 1'b0;
    end else begin
      automatic bit [63:0] written = '0;
      cycle++;
      if (s_kill) last_kill = cycle;

      // LANE 0 WRITES
      for (int bank = 0; bank < 4; bank++) begin
        automatic bit [6:0] write = tb_top.probe.lane0_write(bank);
        if (write[6]) written[write[5:0]] = 1'b1;
      end

      // registers shown ready in the last cycle and written again now
      if (cycle - last_kill > KILL_QUIET)
        for (int index = 0; index < CLASSES; index++)
        for (int operand = 0; operand < OPERANDS; operand++)
        if (shown[index][operand] && written[shown_preg[index][operand]] &&
            m_ahead_valid[index] &&
            m_ahead[index*`BV_AHD_W+:8] == shown_uop[index]) begin
          violations++;
          if (violations <= 10)
            $error("ahead: cycle %0d: %s descriptor of ROB %0d micro-op %0d showed p%0d ready, and lane 0 wrote it after that",
                   cycle, class_name(index), shown_uop[index][4:0], shown_uop[index][7:5],
                   shown_preg[index][operand]);
        end
      for (int preg = 0; preg < 64; preg++) if (written[preg]) last_write[preg] = cycle;

      // READY EDGES
      for (int index = 0; index < CLASSES; index++) begin
        automatic bit [`BV_AHD_W-1:0] desc = m_ahead[index*`BV_AHD_W+:`BV_AHD_W];
        automatic bit same = shown_valid[index] && desc[7:0] == shown_uop[index];
        if (!m_ahead_valid[index]) begin
          shown_valid[index] = 1'b0;
          for (int operand = 0; operand < OPERANDS; operand++) shown[index][operand] = 1'b0;
          continue;
        end
        if (!same) descriptors[index]++;
        for (int operand = 0; operand < OPERANDS; operand++) begin
          automatic bit [5:0] preg = operand_preg(desc, operand);
          automatic bit ready = operand_ready(desc, operand);
          if (ready && !(same && shown[index][operand] && shown_preg[index][operand] == preg)) begin
            if (operand_zero(desc, operand) || last_write[preg] < 0) never_written[index]++;
            else if (same)
              while_shown[index][cycle-last_write[preg] < DISTANCES-1 ?
                  int'(cycle - last_write[preg]) : DISTANCES-1]++;
            else
              on_arrival[index][cycle-last_write[preg] < DISTANCES-1 ?
                  int'(cycle - last_write[preg]) : DISTANCES-1]++;
          end
          shown[index][operand] = ready;
          shown_preg[index][operand] = preg;
        end
        shown_valid[index] = 1'b1;
        shown_uop[index] = desc[7:0];
      end
    end
  end

  // COUNTS
  final begin
    for (int index = 0; index < CLASSES; index++) begin
      string arrival;
      string later;
      arrival = "";
      later   = "";
      for (int distance = 0; distance < DISTANCES; distance++) begin
        arrival = {arrival, $sformatf(" %0d", on_arrival[index][distance])};
        later   = {later, $sformatf(" %0d", while_shown[index][distance])};
      end
      $display("ahead: %s: %0d descriptors, operands ready on arrival by cycles since the last write (0 to %0d+):%s, turned ready while shown:%s, never written %0d",
               class_name(index), descriptors[index], DISTANCES - 1, arrival, later,
               never_written[index]);
    end
    if (violations > 0)
      $display("ahead: %0d writes to registers that a descriptor already showed ready", violations);
  end

endmodule

bind bv_sched bv_ahead_chk u_bv_ahead_chk (
    .clk          (clk),
    .rst          (rst),
    .s_kill       (s_kill),
    .m_ahead_valid(m_ahead_valid),
    .m_ahead      (m_ahead)
);
