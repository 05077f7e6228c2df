`include "bv_defs.vh"

module bv_probe;

  // INTERNAL PATHS
  // No other testbench file names a path inside the unit. The banks exist as
  // arrays only in the behavioural RAM model.
  localparam bit CONNECTED = 1'b1;
  localparam bit NETLIST = 1'b0;

  function automatic bit [5:0] committed_preg(int areg);
    return tb_top.dut.u_dispatch.u_rename.commit_reg[areg];
  endfunction

  function automatic bit preg_written(int preg);
    return tb_top.dut.u_dispatch.u_rename.written_reg[preg];
  endfunction

  function automatic bit [63:0] bank_word(int lane, int bank, int word);
    case (lane * 4 + bank)
      0: return tb_top.dut.g_lane[0].u_lane.g_bank[0].u_ram.mem_reg[word];
      1: return tb_top.dut.g_lane[0].u_lane.g_bank[1].u_ram.mem_reg[word];
      2: return tb_top.dut.g_lane[0].u_lane.g_bank[2].u_ram.mem_reg[word];
      3: return tb_top.dut.g_lane[0].u_lane.g_bank[3].u_ram.mem_reg[word];
      4: return tb_top.dut.g_lane[1].u_lane.g_bank[0].u_ram.mem_reg[word];
      5: return tb_top.dut.g_lane[1].u_lane.g_bank[1].u_ram.mem_reg[word];
      6: return tb_top.dut.g_lane[1].u_lane.g_bank[2].u_ram.mem_reg[word];
      7: return tb_top.dut.g_lane[1].u_lane.g_bank[3].u_ram.mem_reg[word];
      8: return tb_top.dut.g_lane[2].u_lane.g_bank[0].u_ram.mem_reg[word];
      9: return tb_top.dut.g_lane[2].u_lane.g_bank[1].u_ram.mem_reg[word];
      10: return tb_top.dut.g_lane[2].u_lane.g_bank[2].u_ram.mem_reg[word];
      11: return tb_top.dut.g_lane[2].u_lane.g_bank[3].u_ram.mem_reg[word];
      12: return tb_top.dut.g_lane[3].u_lane.g_bank[0].u_ram.mem_reg[word];
      13: return tb_top.dut.g_lane[3].u_lane.g_bank[1].u_ram.mem_reg[word];
      14: return tb_top.dut.g_lane[3].u_lane.g_bank[2].u_ram.mem_reg[word];
      default: return tb_top.dut.g_lane[3].u_lane.g_bank[3].u_ram.mem_reg[word];
    endcase
  endfunction

  // PERMUTE ISSUE AND LANE 0 WRITES
  function automatic bit perm_issue();
    return tb_top.dut.pmq_valid && tb_top.dut.pmq_ready;
  endfunction

  function automatic bit [31:0] perm_issue_insn();
    return tb_top.dut.pmq_uop[31:0];
  endfunction

  function automatic bit [5:0] perm_issue_dest();
    return tb_top.dut.pmq_uop[`BV_UOP_PD] & 6'h3f;
  endfunction

  function automatic bit [`BV_UOP_W-1:0] perm_issue_uop();
    return tb_top.dut.pmq_uop;
  endfunction

  // the permute unit's granted register write in this cycle, as {enable, group, preg}
  function automatic bit [8:0] perm_write();
    return {tb_top.dut.pm_rf_wr_valid && tb_top.dut.pm_rf_wr_ready, tb_top.dut.pm_rf_wr_group,
            tb_top.dut.pm_rf_wr_preg};
  endfunction

  // lane 0's bank write in this cycle, as {enable, word}
  function automatic bit [6:0] lane0_write(int bank);
    bit [23:0] addr = tb_top.dut.g_lane[0].u_lane.wr_addr;
    case (bank)
      0: return {tb_top.dut.g_lane[0].u_lane.wr_go[0], addr[5:0]};
      1: return {tb_top.dut.g_lane[0].u_lane.wr_go[1], addr[11:6]};
      2: return {tb_top.dut.g_lane[0].u_lane.wr_go[2], addr[17:12]};
      default: return {tb_top.dut.g_lane[0].u_lane.wr_go[3], addr[23:18]};
    endcase
  endfunction

  // REGISTER IMAGE
  // Group g of physical register p sits in bank (p + g) mod 4 at word p, and
  // lane l holds bytes 8l to 8l+7 of every group.
  function automatic bit [1023:0] physical_register(int preg);
    bit [1023:0] value = '0;
    if (!preg_written(preg)) return value;
    for (int group = 0; group < 4; group++)
    for (int lane = 0; lane < 4; lane++)
    value[256*group+64*lane+:64] = bank_word(lane, (preg + group) % 4, preg);
    return value;
  endfunction

  function automatic bit [1023:0] arch_register(int areg);
    return physical_register(committed_preg(areg));
  endfunction

  // ISSUE EVENTS
  function automatic bit permute_issued();
    return tb_top.dut.pmq_valid && tb_top.dut.pmq_ready;
  endfunction

  // micro-op handed from dispatch to the scheduler this cycle
  function automatic bit uop_transfer();
    return tb_top.dut.uop_valid && tb_top.dut.uop_ready;
  endfunction

  // group-ops handed to the lane sequencer this cycle, one bit a class
  function automatic bit [31:0] groups_issued();
    return 32'(tb_top.dut.gop_valid & tb_top.dut.gop_ready);
  endfunction

endmodule
