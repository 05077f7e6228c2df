// Checks the bus error port against the error responses the L2 model gave.
//
// The L2 model's error_log is read through the upward name l2, so the checker
// must sit beside an instance of bv_l2_model named l2. It drives s_error_clear
// itself, on +error_clear_permille=P of the cycles.
module bv_error_chk #(
    parameter PA_W = 48
) (
    input wire clk,
    input wire rst,

    input  wire            m_error_valid,
    input  wire            m_error_write,
    input  wire [PA_W-1:0] m_error_addr,
    input  wire [     7:0] m_error_count,
    output reg             s_error_clear
);

  localparam int COUNT_MAX = 255;

  // A testbench that provokes mismatches on purpose clears report_as_error.
  bit          report_as_error = 1'b1;
  int unsigned clear_permille = 0;
  int          expected_count = 0;
  bit          rst_before = 1'b0;

  // STATISTICS
  int unsigned errors = 0;
  int unsigned reports = 0;
  int unsigned double_reports = 0;  // a read and a write error in one cycle
  int unsigned clears = 0;
  int unsigned clears_with_error = 0;
  int unsigned saturated_cycles = 0;

  initial begin
    s_error_clear = 1'b0;
    void'($value$plusargs("error_clear_permille=%d", clear_permille));
  end

  function automatic void fail(string message);
    errors++;
    if (report_as_error) $error("error port: %s", message);
  endfunction

  // ERRORS DUE THIS CYCLE
  // An entry stamped at an earlier clock edge was handed over in the cycle
  // before this edge, so its report must be on the port now.
  always @(posedge clk) begin
    begin
      int              due_reads;
      int              due_writes;
      longint unsigned read_addr;
      longint unsigned write_addr;
      bit              clear_now;

      due_reads  = 0;
      due_writes = 0;
      read_addr  = 0;
      write_addr = 0;
      clear_now  = s_error_clear;
      while (l2.error_log.size() != 0 && l2.error_log[0].stamp < $time) begin
        if (l2.error_log[0].write) begin
          if (due_writes == 0) write_addr = l2.error_log[0].addr;
          due_writes++;
        end else begin
          if (due_reads == 0) read_addr = l2.error_log[0].addr;
          due_reads++;
        end
        void'(l2.error_log.pop_front());
      end

      if (rst) begin
        // the first cycle of reset still shows the state from before it
        if (rst_before && (m_error_valid !== 1'b0 || m_error_count !== 8'd0))
          fail($sformatf("valid %b, count %0d during reset", m_error_valid, m_error_count));
        expected_count = 0;
      end else begin
        if (due_reads > 1 || due_writes > 1)
          fail($sformatf("%0d read and %0d write errors handed over in one cycle", due_reads,
                         due_writes));
        if (due_reads + due_writes == 0) begin
          if (m_error_valid !== 1'b0)
            fail($sformatf("valid %b with no error response before it", m_error_valid));
        end else if (m_error_valid !== 1'b1) begin
          fail($sformatf("no report of the %s error at %h", due_reads != 0 ? "read" : "write",
                         due_reads != 0 ? read_addr : write_addr));
        end else begin
          reports++;
          if (due_reads != 0 && due_writes != 0) double_reports++;
          if (m_error_write !== (due_reads == 0))
            fail($sformatf("write %b, expected %b", m_error_write, due_reads == 0));
          if (64'(m_error_addr) !== (due_reads != 0 ? read_addr : write_addr))
            fail($sformatf("address %h, expected %h", m_error_addr,
                           due_reads != 0 ? read_addr : write_addr));
        end
        if (m_error_count !== 8'(expected_count))
          fail($sformatf("count %0d, expected %0d", m_error_count, expected_count));
        if (clear_now) begin
          clears++;
          if (due_reads + due_writes != 0) clears_with_error++;
          expected_count = due_reads + due_writes;
        end else begin
          expected_count += due_reads + due_writes;
          if (expected_count > COUNT_MAX) expected_count = COUNT_MAX;
        end
        if (expected_count == COUNT_MAX) saturated_cycles++;
      end
      rst_before <= rst;
      s_error_clear <= !rst && clear_permille != 0 && $urandom_range(999) < clear_permille;
    end
  end

  // Returns the number of mismatches, counting errors the L2 gave that
  // were never due before the end.
  function automatic int report();
    $display("error port: %0d reports checked (%0d with a read and a write), %0d clears (%0d beside a report), %0d cycles at %0d, %0d mismatches",
             reports, double_reports, clears, clears_with_error, saturated_cycles, COUNT_MAX,
             errors);
    return errors;
  endfunction

endmodule
