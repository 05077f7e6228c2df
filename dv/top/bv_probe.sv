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

  // store data read granted on the store unit's central read port this cycle
  function automatic bit store_data_read();
    return tb_top.dut.st_rf_rd_valid && tb_top.dut.st_rf_rd_ready;
  endfunction

  // LOAD AND STORE QUEUE TRANSFERS
  function automatic bit load_taken();
    return tb_top.dut.ldq_valid && tb_top.dut.ldq_ready;
  endfunction

  function automatic bit [`BV_UOP_W-1:0] load_uop();
    return tb_top.dut.ldq_uop;
  endfunction

  function automatic bit store_taken();
    return tb_top.dut.stq_valid && tb_top.dut.stq_ready;
  endfunction

  function automatic bit [`BV_UOP_W-1:0] store_uop();
    return tb_top.dut.stq_uop;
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

  // TRANSFERS BETWEEN UNITS
  // One bit a transfer, in the order of kill_transfer_name. Every handshake is
  // taken from the wires between the units, so a unit moved under another
  // instance changes only the paths here.
  localparam int KILL_TRANSFERS = 35;

  function automatic string kill_transfer_name(int index);
    case (index)
      0: return "dispatch_to_load_queue";
      1: return "dispatch_to_store_queue";
      2: return "dispatch_to_int_queue";
      3: return "dispatch_to_mul_queue";
      4: return "dispatch_to_fp_queue";
      5: return "dispatch_to_perm_queue";
      6: return "int_queue_to_sequencer";
      7: return "mul_queue_to_sequencer";
      8: return "fp_queue_to_sequencer";
      9: return "load_queue_to_load";
      10: return "store_queue_to_store";
      11: return "perm_queue_to_perm";
      12: return "sequencer_start_to_lanes";
      13: return "sequencer_write_to_lanes";
      14: return "load_write_to_lanes";
      15: return "load_index_read";
      16: return "store_data_read";
      17: return "perm_read";
      18: return "perm_write";
      19: return "load_to_tlb";
      20: return "store_to_tlb";
      21: return "walk_request";
      22: return "walk_in_flight";
      23: return "walk_answer";
      24: return "load_to_memory_port";
      25: return "memory_port_to_load";
      26: return "store_to_memory_port";
      27: return "memory_port_write_done";
      28: return "axi_read_in_flight";
      29: return "axi_write_in_flight";
      30: return "axi_ar";
      31: return "axi_r";
      32: return "axi_aw";
      33: return "axi_w";
      default: return "axi_b";
    endcase
  endfunction

  // The cycles after s_kill in which a transfer must meet a kill, as a mask
  // of cycles 0 to 3. A transfer that moves only micro-ops that the kill
  // removes (every one behind dispatch, the load and store queues, the load
  // unit's index reads, lookups and line reads, and the AR of those reads)
  // stops in the cycle after s_kill, when its sender takes the ROB's kill.
  // It must meet a kill in the s_kill cycle. Every other transfer also moves
  // work of instructions that have retired, and must meet a kill in the two
  // cycles after the ROB's kill reaches the units, where a sender may still
  // move a killed micro-op.
  function automatic bit [3:0] kill_transfer_window(int index);
    case (index)
      0, 1, 2, 3, 4, 5, 9, 10, 15, 19, 20, 24, 30: return 4'b0001;
      default: return 4'b0110;
    endcase
  endfunction

  function automatic bit [KILL_TRANSFERS-1:0] kill_transfers();
    bit [KILL_TRANSFERS-1:0] seen = '0;
    bit [2:0] queue = tb_top.dut.uop[`BV_UOP_CLS];
    bit [`BV_LANE_CLASSES-1:0] gops = tb_top.dut.gop_valid & tb_top.dut.gop_ready;
    bit uop_sent = tb_top.dut.uop_valid && tb_top.dut.uop_ready;
    seen[0] = uop_sent && queue == `BV_CLS_LD;
    seen[1] = uop_sent && queue == `BV_CLS_ST;
    seen[2] = uop_sent && queue == `BV_CLS_INT;
    seen[3] = uop_sent && queue == `BV_CLS_MUL;
    seen[4] = uop_sent && queue == `BV_CLS_FP;
    seen[5] = uop_sent && queue == `BV_CLS_PERM;
    seen[6] = gops[`BV_LCLS_INT];
    seen[7] = gops[`BV_LCLS_MUL];
    seen[8] = gops[`BV_LCLS_FP];
    seen[9] = tb_top.dut.ldq_valid && tb_top.dut.ldq_ready;
    seen[10] = tb_top.dut.stq_valid && tb_top.dut.stq_ready;
    seen[11] = tb_top.dut.pmq_valid && tb_top.dut.pmq_ready;
    for (int lane = 0; lane < `BV_LANES; lane++) begin
      bit [`BV_LCMD_W-1:0] command = tb_top.dut.lane_cmd[lane*`BV_LCMD_W+:`BV_LCMD_W];
      for (int class_index = 0; class_index < `BV_LANE_CLASSES; class_index++)
      if (command[`BV_LCMD_FU_LSB+class_index*`BV_LFU_W+`BV_LFU_VALID]) seen[12] = 1'b1;
      for (int bank = 0; bank < 4; bank++)
      if (command[`BV_LCMD_WR_LSB+bank*`BV_LWR_W+`BV_LWR_EN]) seen[13] = 1'b1;
    end
    seen[14] = tb_top.dut.ld_rf_wr_valid && tb_top.dut.ld_rf_wr_ready;
    seen[15] = tb_top.dut.ld_rf_rd_valid && tb_top.dut.ld_rf_rd_ready;
    seen[16] = tb_top.dut.st_rf_rd_valid && tb_top.dut.st_rf_rd_ready;
    seen[17] = tb_top.dut.pm_rf_rd_valid && tb_top.dut.pm_rf_rd_ready;
    seen[18] = tb_top.dut.pm_rf_wr_valid && tb_top.dut.pm_rf_wr_ready;
    seen[19] = tb_top.dut.u_mem.ld_tlb_valid && tb_top.dut.u_mem.ld_tlb_ready;
    seen[20] = tb_top.dut.u_mem.st_tlb_valid && tb_top.dut.u_mem.st_tlb_ready;
    seen[21] = tb_top.m_ptw_valid && tb_top.m_ptw_ready;
    seen[22] = tb_top.walk_busy != 0;
    seen[23] = tb_top.s_ptw_valid;
    seen[24] = tb_top.dut.u_mem.mem_rd_valid && tb_top.dut.u_mem.mem_rd_ready;
    seen[25] = tb_top.dut.u_mem.mem_rd_resp_valid && tb_top.dut.u_mem.mem_rd_resp_ready;
    seen[26] = tb_top.dut.u_mem.mem_wr_valid && tb_top.dut.u_mem.mem_wr_ready;
    seen[27] = tb_top.dut.u_mem.mem_wr_done_valid;
    seen[28] = tb_top.reads_open != 0;
    seen[29] = tb_top.writes_open != 0;
    seen[30] = tb_top.m_axi_arvalid && tb_top.m_axi_arready;
    seen[31] = tb_top.m_axi_rvalid && tb_top.m_axi_rready;
    seen[32] = tb_top.m_axi_awvalid && tb_top.m_axi_awready;
    seen[33] = tb_top.m_axi_wvalid && tb_top.m_axi_wready;
    seen[34] = tb_top.m_axi_bvalid && tb_top.m_axi_bready;
    return seen;
  endfunction

endmodule
