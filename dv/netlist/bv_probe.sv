// Register probe of a netlist run: the netlist keeps no names inside the units.
`include "bv_defs.vh"

module bv_probe;

  // Registers, issue and write events are not visible, so every function
  // answers zero and the testbench checks the ports and the memory image alone.
  localparam bit CONNECTED = 1'b0;
  localparam bit NETLIST = 1'b1;

  function automatic bit [5:0] committed_preg(int areg);
    return 6'd0;
  endfunction

  function automatic bit preg_written(int preg);
    return 1'b0;
  endfunction

  function automatic bit [63:0] bank_word(int lane, int bank, int word);
    return 64'd0;
  endfunction

  function automatic bit perm_issue();
    return 1'b0;
  endfunction

  function automatic bit [31:0] perm_issue_insn();
    return 32'd0;
  endfunction

  function automatic bit [5:0] perm_issue_dest();
    return 6'd0;
  endfunction

  function automatic bit [`BV_UOP_W-1:0] perm_issue_uop();
    return '0;
  endfunction

  function automatic bit [8:0] perm_write();
    return 9'd0;
  endfunction

  function automatic bit [6:0] lane0_write(int bank);
    return 7'd0;
  endfunction

  function automatic bit [1023:0] physical_register(int preg);
    return '0;
  endfunction

  function automatic bit [1023:0] arch_register(int areg);
    return '0;
  endfunction

  function automatic bit store_data_read();
    return 1'b0;
  endfunction

  function automatic bit permute_issued();
    return 1'b0;
  endfunction

  function automatic bit uop_transfer();
    return 1'b0;
  endfunction

  function automatic bit [31:0] groups_issued();
    return 32'd0;
  endfunction

  function automatic bit load_taken();
    return 1'b0;
  endfunction

  function automatic bit [`BV_UOP_W-1:0] load_uop();
    return '0;
  endfunction

  function automatic bit store_taken();
    return 1'b0;
  endfunction

  function automatic bit [`BV_UOP_W-1:0] store_uop();
    return '0;
  endfunction

  // TRANSFERS BETWEEN UNITS
  // The list keeps the length of the RTL probe's, so that the kill sweep
  // builds, but no transfer is visible and a +kill_need run finds none.
  localparam int KILL_TRANSFERS = 35;

  function automatic string kill_transfer_name(int index);
    return "";
  endfunction

  function automatic bit [3:0] kill_transfer_window(int index);
    return 4'd0;
  endfunction

  function automatic bit [KILL_TRANSFERS-1:0] kill_transfers();
    return '0;
  endfunction

endmodule
