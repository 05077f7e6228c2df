// Self-checking test of the reference model, fed with scripted port traffic.
module tb_tlm;

  localparam int PA_W = 48;
  localparam int TAG_W = 8;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer             errors = 0;

  // PORTS SEEN BY THE MODEL
  reg                 s_insn_valid = 0;
  reg                 s_insn_ready = 0;
  reg     [     31:0] s_insn_bits = 0;
  reg     [TAG_W-1:0] s_insn_tag = 0;
  reg     [     63:0] s_insn_rs1 = 0;
  reg     [     63:0] s_insn_rs2 = 0;
  reg     [     10:0] s_insn_vstart = 0;
  reg     [      1:0] s_insn_priv = 0;
  reg                 s_insn_sum = 0;
  reg                 s_insn_mxr = 0;
  reg                 m_status_valid = 0;
  reg                 m_status_ready = 0;
  reg     [TAG_W-1:0] m_status_tag = 0;
  reg                 m_status_trap = 0;
  reg     [      4:0] m_status_cause = 0;
  reg     [     63:0] m_status_tval = 0;
  reg     [     10:0] m_status_vstart = 0;
  reg                 m_status_vl_valid = 0;
  reg     [     10:0] m_status_vl = 0;
  reg                 m_result_valid = 0;
  reg     [TAG_W-1:0] m_result_tag = 0;
  reg                 m_result_vcfg = 0;
  reg     [     10:0] m_result_vl = 0;
  reg     [     63:0] m_result_vtype = 0;
  reg                 s_retire_valid = 0;
  reg                 s_kill = 0;
  reg                 m_done_valid = 0;
  reg     [TAG_W-1:0] m_done_tag = 0;
  reg                 idle = 0;
  reg                 m_ptw_valid = 0;
  reg                 m_ptw_ready = 0;
  reg     [      1:0] m_ptw_id = 0;
  reg     [     26:0] m_ptw_vpn = 0;
  reg                 m_ptw_store = 0;
  reg                 s_ptw_valid = 0;
  reg     [      1:0] s_ptw_id = 0;
  reg     [PA_W-13:0] s_ptw_ppn = 0;
  reg                 s_ptw_mega = 0;
  reg     [      5:0] s_ptw_perm = 0;
  reg     [      1:0] s_ptw_fault = 0;
  reg                 s_flush_valid = 0;
  reg                 s_flush_ready = 0;
  reg                 m_axi_arvalid = 0;
  reg                 m_axi_arready = 0;
  reg     [      5:0] m_axi_arid = 0;
  reg     [ PA_W-1:0] m_axi_araddr = 0;
  reg     [      7:0] m_axi_arlen = 0;
  reg                 m_axi_rvalid = 0;
  reg                 m_axi_rready = 0;
  reg     [      5:0] m_axi_rid = 0;
  reg                 m_axi_rlast = 0;
  reg                 m_axi_awvalid = 0;
  reg                 m_axi_awready = 0;
  reg     [      3:0] m_axi_awid = 0;
  reg     [ PA_W-1:0] m_axi_awaddr = 0;
  reg     [      7:0] m_axi_awlen = 0;
  reg                 m_axi_wvalid = 0;
  reg                 m_axi_wready = 0;
  reg     [     31:0] m_axi_wstrb = 0;
  reg                 m_axi_wlast = 1;
  reg                 m_axi_bvalid = 0;
  reg                 m_axi_bready = 0;
  reg     [      3:0] m_axi_bid = 0;

  bv_tlm #(
      .PA_W (PA_W),
      .TAG_W(TAG_W)
  ) u_tlm (
      .*
  );

  // ENCODINGS
  localparam bit [5:0] PERM_USER_RW = 6'b111011;  // D A U - W R

  function automatic bit [31:0] vsetvli(bit [4:0] rd, bit [4:0] rs1, bit [10:0] zimm);
    return {1'b0, zimm, rs1, 3'b111, rd, 7'b1010111};
  endfunction

  function automatic bit [31:0] unit_load(bit [2:0] width, bit [4:0] vd, bit [4:0] rs1, bit vm);
    return {3'd0, 1'b0, 2'b00, vm, 5'b00000, rs1, width, vd, 7'b0000111};
  endfunction

  function automatic bit [31:0] unit_store(bit [2:0] width, bit [4:0] vs3, bit [4:0] rs1, bit vm);
    return {3'd0, 1'b0, 2'b00, vm, 5'b00000, rs1, width, vs3, 7'b0100111};
  endfunction

  function automatic bit [31:0] whole_store(bit [2:0] nf, bit [4:0] vs3, bit [4:0] rs1);
    return {nf, 1'b0, 2'b00, 1'b1, 5'b01000, rs1, 3'b000, vs3, 7'b0100111};
  endfunction

  function automatic bit [31:0] mask_load(bit [4:0] vd, bit [4:0] rs1);
    return {3'd0, 1'b0, 2'b00, 1'b1, 5'b01011, rs1, 3'b000, vd, 7'b0000111};
  endfunction

  function automatic bit [31:0] segment_store(bit [4:0] vs3, bit [4:0] rs1);
    return {3'd1, 1'b0, 2'b00, 1'b1, 5'd0, rs1, 3'b110, vs3, 7'b0100111};
  endfunction

  function automatic bit [31:0] strided_store(bit [2:0] width, bit [4:0] vs3, bit [4:0] rs1,
                                             bit [4:0] rs2);
    return {3'd0, 1'b0, 2'b10, 1'b1, rs2, rs1, width, vs3, 7'b0100111};
  endfunction

  function automatic bit [31:0] ordered_scatter(bit [2:0] width, bit [4:0] vs3, bit [4:0] rs1,
                                               bit [4:0] vs2);
    return {3'd0, 1'b0, 2'b11, 1'b1, vs2, rs1, width, vs3, 7'b0100111};
  endfunction

  // PORT EVENTS, ONE CYCLE EACH
  task automatic step();
    @(posedge clk);
    #0.1;
    s_insn_valid   = 0;
    m_status_valid = 0;
    m_result_valid = 0;
    s_retire_valid = 0;
    s_kill         = 0;
    m_done_valid   = 0;
    m_ptw_valid    = 0;
    s_ptw_valid    = 0;
    s_flush_valid  = 0;
    m_axi_arvalid  = 0;
    m_axi_rvalid   = 0;
    m_axi_awvalid  = 0;
    m_axi_wvalid   = 0;
    m_axi_bvalid   = 0;
  endtask

  task automatic send(bit [7:0] tag, bit [31:0] bits, bit [63:0] rs1 = 0, bit [10:0] vstart = 0,
                      bit [1:0] priv = 0);
    s_insn_valid  = 1;
    s_insn_ready  = 1;
    s_insn_tag    = tag;
    s_insn_bits   = bits;
    s_insn_rs1    = rs1;
    s_insn_vstart = vstart;
    s_insn_priv   = priv;
    step();
  endtask

  task automatic vcfg_result(bit [7:0] tag, int vl, bit [63:0] vtype);
    m_result_valid = 1;
    m_result_tag   = tag;
    m_result_vcfg  = 1;
    m_result_vl    = vl;
    m_result_vtype = vtype;
    step();
  endtask

  task automatic walk(bit [1:0] id, bit [26:0] vpn, bit store, bit [35:0] ppn, bit [5:0] perm,
                      bit [1:0] fault = 0);
    m_ptw_valid = 1;
    m_ptw_ready = 1;
    m_ptw_id    = id;
    m_ptw_vpn   = vpn;
    m_ptw_store = store;
    step();
    s_ptw_valid = 1;
    s_ptw_id    = id;
    s_ptw_ppn   = ppn;
    s_ptw_mega  = 0;
    s_ptw_perm  = perm;
    s_ptw_fault = fault;
    step();
  endtask

  task automatic status(bit [7:0] tag, bit trap = 0, bit [4:0] cause = 0, bit [63:0] tval = 0,
                        bit [10:0] vstart = 0);
    m_status_valid  = 1;
    m_status_ready  = 1;
    m_status_tag    = tag;
    m_status_trap   = trap;
    m_status_cause  = cause;
    m_status_tval   = tval;
    m_status_vstart = vstart;
    step();
  endtask

  task automatic retire();
    s_retire_valid = 1;
    step();
  endtask

  task automatic kill();
    s_kill = 1;
    step();
  endtask

  task automatic done(bit [7:0] tag);
    m_done_valid = 1;
    m_done_tag   = tag;
    step();
  endtask

  task automatic read(bit [5:0] id, bit [47:0] addr, int beats = 1);
    m_axi_arvalid = 1;
    m_axi_arready = 1;
    m_axi_arid    = id;
    m_axi_araddr  = addr;
    m_axi_arlen   = beats - 1;
    step();
  endtask

  task automatic beat(bit [5:0] id, bit last = 1);
    m_axi_rvalid = 1;
    m_axi_rready = 1;
    m_axi_rid    = id;
    m_axi_rlast  = last;
    step();
  endtask

  // AW and W are offered together, and the slave takes them in a random order.
  task automatic write(bit [3:0] id, bit [47:0] addr, bit [31:0] strobes);
    int order = $urandom_range(2);
    m_axi_awvalid = 1;
    m_axi_awready = order != 2;
    m_axi_awid    = id;
    m_axi_awaddr  = addr;
    m_axi_wvalid  = 1;
    m_axi_wready  = order != 1;
    m_axi_wstrb   = strobes;
    step();
    if (order == 0) return;
    m_axi_awvalid = order == 2;
    m_axi_awready = 1;
    m_axi_wvalid  = order == 1;
    m_axi_wready  = 1;
    step();
  endtask

  task automatic response(bit [3:0] id);
    m_axi_bvalid = 1;
    m_axi_bready = 1;
    m_axi_bid    = id;
    step();
  endtask

  // CHECK HELPERS
  int unsigned seen_before;

  task automatic expect_clean(string scenario);
    if (u_tlm.violations != 0) begin
      $error("%s: the model reported %0d violations on legal traffic", scenario, u_tlm.violations);
      errors++;
    end
  endtask

  task automatic expect_violation(string scenario);
    if (u_tlm.violations == seen_before) begin
      $error("%s: the model missed the violation", scenario);
      errors++;
    end
    seen_before = u_tlm.violations;
  endtask

  task automatic restart();
    rst = 1;
    step();
    step();
    rst = 0;
    step();
    step();
  endtask

  // Common start: e32, m1, vl 8, page 0x40000 mapped to 0x80200 for users.
  task automatic set_up(bit [7:0] tag);
    send(tag, vsetvli(5'd1, 5'd2, 11'h010), 64'd8);
    vcfg_result(tag, 8, 64'h10);
    status(tag);
    retire();
    done(tag);
    walk(0, 27'h40000, 1, 36'h80200, PERM_USER_RW);
  endtask

  task automatic set_vl(bit [7:0] tag, int vl);
    send(tag, vsetvli(5'd1, 5'd2, 11'h010), 64'(vl));
    vcfg_result(tag, vl, 64'h10);
    status(tag);
    retire();
    done(tag);
  endtask

  // Ordered scatter of e32 elements at byte offsets {0, 64, 0} from 0x8020_0080
  task automatic send_scatter(bit [7:0] tag);
    longint unsigned offsets[] = '{0, 64, 0};
    u_tlm.set_indices(32'(tag), offsets);
    send(tag, ordered_scatter(3'b110, 5'd4, 5'd10, 5'd8), 64'h4000_0080);
    status(tag);
    retire();
  endtask

  // RANDOM LEGAL TRAFFIC
  // Unit-stride e32 accesses over two user pages followed by a faulting one,
  // played out the way a correct unit may: coalesced beats, reads answered
  // out of order, kills after reads were issued, and stores after retirement.
  task automatic random_traffic(int count);
    restart();
    walk(0, 27'h40000, 1, 36'h80200, PERM_USER_RW);
    walk(1, 27'h40001, 1, 36'h80201, PERM_USER_RW);
    walk(2, 27'h40002, 0, 36'h0, 6'd0, 2'd1);

    for (int n = 0; n < count; n++) begin
      bit              [7:0] tag = 8'(2 * n);
      int                    vl = $urandom_range(32, 1);
      bit                    store = $urandom_range(1);
      bit                    killed = !store && $urandom_range(7) == 0;
      longint unsigned       base = 64'h4000_0000 + 4 * $urandom_range(3 * 1024 - 1);
      int                    fault = vl;
      int                    groups                                                  [$];
      int                    order                                                   [$];

      // vl first, exact because it stays below VLMAX
      send(tag, vsetvli(5'd1, 5'd2, 11'h010), 64'(vl));
      vcfg_result(tag, vl, 64'h10);
      status(tag);
      retire();
      done(tag);
      tag++;

      // elements below the first one on the faulting page, by 32-byte beat
      for (int e = 0; e < vl; e++)
      if (base + 4 * e >= 64'h4000_2000) begin
        fault = e;
        break;
      end
      for (int e = 0; e < fault; e++) begin
        int beat_index = int'((base + 4 * e - 64'h4000_0000) >> 5);
        if (groups.size() == 0 || groups[$] != beat_index) groups.push_back(beat_index);
      end

      if (store) send(tag, unit_store(3'b110, 5'd4, 5'd10, 1), base);
      else send(tag, unit_load(3'b110, 5'd4, 5'd10, 1), base);

      if (!store) begin
        int ids[$];
        for (int g = 0; g < groups.size(); g++) begin
          longint unsigned beat_addr = 64'h8020_0000 + 32 * groups[g];
          if (g + 1 < groups.size() && groups[g] % 2 == 0 && groups[g+1] == groups[g] + 1 &&
              $urandom_range(
                  1
              )) begin
            read(6'(ids.size()), 48'(beat_addr), 2);
            ids.push_back(2 * ids.size() + 1);
            g++;
          end else begin
            read(6'(ids.size()), 48'(beat_addr), 1);
            ids.push_back(2 * ids.size());
          end
        end
        if (killed) begin
          kill();
        end else begin
          if (fault < vl) status(tag, 1, 5'd13, base + 4 * fault, 11'(fault));
          else status(tag);
        end
        ids.shuffle();
        foreach (ids[k]) begin
          bit [5:0] id = 6'(ids[k] / 2);
          if (ids[k] % 2 == 1) beat(id, 0);
          beat(id, 1);
        end
        if (!killed) begin
          retire();
          if (fault < vl) kill();
          done(tag);
        end
      end else begin
        if (fault < vl) status(tag, 1, 5'd15, base + 4 * fault, 11'(fault));
        else status(tag);
        retire();
        if (fault < vl) kill();
        for (int g = 0; g < groups.size(); g++) begin
          bit [31:0] strobes = 0;
          for (int e = 0; e < fault; e++) begin
            longint unsigned offset = base + 4 * e - 64'h4000_0000;
            if (offset >> 5 == groups[g]) strobes[offset[4:0]+:4] = 4'hf;
          end
          write(4'(g % 16), 48'(64'h8020_0000 + 32 * groups[g]), strobes);
          order.push_back(g % 16);
          if (order.size() == 16 || g + 1 == groups.size()) begin
            order.shuffle();
            foreach (order[k]) response(4'(order[k]));
            order.delete();
          end
        end
        done(tag);
      end
    end
  endtask

  // SEQUENCE
  initial begin
    step();
    step();
    rst = 0;
    step();

    // LEGAL TRAFFIC
    set_up(1);

    // unit-stride load, then a store to the same bytes
    send(2, unit_load(3'b110, 5'd4, 5'd10, 1), 64'h4000_0020);
    read(1, 48'h8020_0020);
    status(2);
    beat(1);
    retire();
    done(2);
    send(3, unit_store(3'b110, 5'd4, 5'd10, 1), 64'h4000_0020);
    status(3);
    retire();
    write(2, 48'h8020_0020, 32'hffff_ffff);
    response(2);
    done(3);
    expect_clean("unit-stride load and store");

    // load faulting at element 4 on the next page
    send(4, unit_load(3'b110, 5'd4, 5'd10, 1), 64'h4000_0ff0);
    read(3, 48'h8020_0fe0);
    walk(1, 27'h40001, 0, 36'h0, 6'd0, 2'd1);
    status(4, 1, 5'd13, 64'h4000_1000, 11'd4);
    beat(3);
    retire();
    kill();
    done(4);
    expect_clean("precise load trap");

    // whole-register store in element order, four beats
    send(5, whole_store(3'd0, 5'd8, 5'd11), 64'h4000_0100);
    status(5);
    retire();
    for (int b = 0; b < 4; b++) write(4'(b), 48'h8020_0100 + 32 * b, 32'hffff_ffff);
    for (int b = 0; b < 4; b++) response(4'(b));
    done(5);
    expect_clean("whole-register store");

    // mask load of one byte, and a killed load whose data arrives late
    send(6, mask_load(5'd0, 5'd12), 64'h4000_0200);
    read(5, 48'h8020_0200);
    beat(5);
    status(6);
    retire();
    done(6);
    send(7, unit_load(3'b110, 5'd4, 5'd10, 1), 64'h4000_0400);
    read(6, 48'h8020_0400);
    kill();
    beat(6);
    expect_clean("mask load and killed load");

    // M-mode load and store at their own addresses, with no walk
    send(26, unit_load(3'b110, 5'd4, 5'd10, 1), 64'h8030_0040, 0, 3);
    read(7, 48'h8030_0040);
    status(26);
    beat(7);
    retire();
    done(26);
    send(27, unit_store(3'b110, 5'd4, 5'd10, 1), 64'h8030_0040, 0, 3);
    status(27);
    retire();
    write(3, 48'h8030_0040, 32'hffff_ffff);
    response(3);
    done(27);
    expect_clean("M-mode load and store");

    // masked store with a known mask writes odd elements only
    u_tlm.set_mask(32'd8, 1024'haa);
    send(8, unit_store(3'b110, 5'd4, 5'd10, 0), 64'h4000_0300);
    status(8);
    retire();
    write(7, 48'h8020_0300, 32'hf0f0_f0f0);
    response(7);
    done(8);
    expect_clean("masked store");

    // segment store of two e32 fields at vl 8, two beats in element order
    send(9, segment_store(5'd4, 5'd10), 64'h4000_0000);
    status(9);
    retire();
    write(8, 48'h8020_0000, 32'hffff_ffff);
    write(9, 48'h8020_0020, 32'hffff_ffff);
    response(8);
    response(9);
    done(9);
    idle = 1;
    step();
    idle = 0;
    expect_clean("segment store and idle");
    random_traffic(300);
    expect_clean("random legal traffic");

    // overlapping stores on one ID, the second behind the first's B
    restart();
    set_up(40);
    send(41, unit_store(3'b110, 5'd4, 5'd10, 1), 64'h4000_0000);
    send(42, unit_store(3'b110, 5'd5, 5'd10, 1), 64'h4000_0000);
    status(41);
    status(42);
    retire();
    retire();
    write(1, 48'h8020_0000, 32'hffff_ffff);
    write(1, 48'h8020_0000, 32'hffff_ffff);
    response(1);
    done(41);
    response(1);
    done(42);
    expect_clean("overlapping stores on one ID");

    // zero-stride store merged into one beat, then rewritten
    send(43, strided_store(3'b110, 5'd4, 5'd10, 5'd11), 64'h4000_0040);
    status(43);
    retire();
    write(2, 48'h8020_0040, 32'h0000_000f);
    write(2, 48'h8020_0040, 32'h0000_000f);
    response(2);
    response(2);
    done(43);
    expect_clean("zero-stride store in one beat");

    // zero-stride store written twice, then a younger store of the same bytes
    send(49, strided_store(3'b110, 5'd4, 5'd10, 5'd11), 64'h4000_0060);
    send(39, strided_store(3'b110, 5'd5, 5'd10, 5'd11), 64'h4000_0060);
    status(49);
    status(39);
    retire();
    retire();
    write(6, 48'h8020_0060, 32'h0000_000f);
    write(6, 48'h8020_0060, 32'h0000_000f);
    write(6, 48'h8020_0060, 32'h0000_000f);
    response(6);
    response(6);
    done(49);
    response(6);
    done(39);
    expect_clean("split zero-stride store, then a store of the same bytes");

    // ordered scatter with a repeated index, three writes on one ID
    set_vl(44, 3);
    send_scatter(45);
    write(3, 48'h8020_0080, 32'h0000_000f);
    write(3, 48'h8020_00c0, 32'h0000_000f);
    write(3, 48'h8020_0080, 32'h0000_000f);
    response(3);
    response(3);
    response(3);
    done(45);
    expect_clean("ordered scatter on one ID");

    // ordered scatter with repeats, one element a write, each behind the last B
    set_vl(46, 8);
    begin
      longint unsigned offsets[];
      offsets = '{0, 8, 0, 16, 16, 24, 8, 248};
      u_tlm.set_indices(32'd47, offsets);
      send(47, ordered_scatter(3'b110, 5'd4, 5'd10, 5'd8), 64'h4000_0100);
      status(47);
      retire();
      foreach (offsets[e]) begin
        write(4'(e), 48'h8020_0100 + 48'(offsets[e] & ~64'h1f), 32'hf << (offsets[e] & 31));
        response(4'(e));
      end
      done(47);
    end
    expect_clean("ordered scatter one element a write");

    // VIOLATIONS
    u_tlm.report_as_error = 1'b0;
    seen_before = u_tlm.violations;

    // store bytes before retirement
    send(10, unit_store(3'b110, 5'd4, 5'd10, 1), 64'h4000_0020);
    status(10);
    write(8, 48'h8020_0020, 32'hffff_ffff);
    expect_violation("store before retire");
    restart();
    set_up(11);

    // load reads what an older store still has to write
    send(12, unit_store(3'b110, 5'd4, 5'd10, 1), 64'h4000_0020);
    status(12);
    send(13, unit_load(3'b110, 5'd5, 5'd10, 1), 64'h4000_0020);
    read(9, 48'h8020_0020);
    expect_violation("load passes older overlapping store");
    restart();
    set_up(14);

    // trap reported one element late
    send(15, unit_load(3'b110, 5'd4, 5'd10, 1), 64'h4000_0ff0);
    walk(1, 27'h40001, 0, 36'h0, 6'd0, 2'd1);
    status(15, 1, 5'd13, 64'h4000_1004, 11'd5);
    expect_violation("trap at the wrong element");
    restart();
    set_up(16);

    // element read twice
    send(17, unit_load(3'b110, 5'd4, 5'd10, 1), 64'h4000_0020);
    read(10, 48'h8020_0020);
    read(11, 48'h8020_0020);
    expect_violation("duplicate read");
    restart();
    set_up(18);

    // overlapping stores reach memory out of program order
    u_tlm.set_mask(32'd19, 1024'h0f);
    send(19, unit_store(3'b110, 5'd4, 5'd10, 0), 64'h4000_0020);
    send(20, unit_store(3'b110, 5'd5, 5'd10, 1), 64'h4000_0020);
    status(19);
    status(20);
    retire();
    retire();
    write(1, 48'h8020_0020, 32'hffff_ffff);
    expect_violation("overlapping stores out of order");
    restart();
    set_up(21);

    // whole-register store writing its second beat first
    send(22, whole_store(3'd0, 5'd8, 5'd11), 64'h4000_0100);
    status(22);
    retire();
    write(1, 48'h8020_0120, 32'hffff_ffff);
    expect_violation("store elements out of order");
    restart();
    set_up(23);

    // done before the data came back
    send(24, unit_load(3'b110, 5'd4, 5'd10, 1), 64'h4000_0020);
    read(12, 48'h8020_0020);
    status(24);
    retire();
    done(24);
    expect_violation("done before the read was answered");

    // second write data taken before the first has its address
    restart();
    set_up(28);
    send(29, whole_store(3'd0, 5'd8, 5'd11), 64'h4000_0100);
    status(29);
    retire();
    m_axi_awvalid = 1;
    m_axi_awready = 0;
    m_axi_awid    = 1;
    m_axi_awaddr  = 48'h8020_0100;
    m_axi_wvalid  = 1;
    m_axi_wready  = 1;
    m_axi_wstrb   = '1;
    step();
    m_axi_awvalid = 1;
    m_axi_awready = 0;
    m_axi_awid    = 1;
    m_axi_awaddr  = 48'h8020_0100;
    m_axi_wvalid  = 1;
    m_axi_wready  = 1;
    step();
    expect_violation("two write beats ahead of their address");

    // third store overlapping two others that await B on two IDs
    restart();
    set_up(50);
    set_vl(51, 4);
    send(52, unit_store(3'b110, 5'd4, 5'd10, 1), 64'h4000_0100);
    send(53, unit_store(3'b110, 5'd5, 5'd10, 1), 64'h4000_0110);
    send(54, unit_store(3'b110, 5'd6, 5'd10, 1), 64'h4000_0108);
    status(52);
    status(53);
    status(54);
    retire();
    retire();
    retire();
    write(1, 48'h8020_0100, 32'h0000_ffff);
    write(2, 48'h8020_0100, 32'hffff_0000);
    write(1, 48'h8020_0100, 32'h00ff_ff00);
    expect_violation("overlapping writes pending on two IDs");
    restart();

    // ordered scatter merging elements 0 and 2 around element 1
    set_up(55);
    set_vl(56, 3);
    send_scatter(57);
    write(3, 48'h8020_0080, 32'h0000_000f);
    write(3, 48'h8020_00c0, 32'h0000_000f);
    response(3);
    response(3);
    done(57);
    expect_violation("ordered scatter merging elements that are not consecutive");
    restart();

    // rules of same-ID writes
    if (u_tlm.SAME_ID_WRITES) begin
      set_up(58);
      set_vl(59, 3);
      send_scatter(60);
      write(3, 48'h8020_0080, 32'h0000_000f);
      write(4, 48'h8020_00c0, 32'h0000_000f);
      expect_violation("ordered scatter on two IDs");
      restart();

      set_up(61);
      send(62, unit_store(3'b110, 5'd4, 5'd10, 1), 64'h4000_0000);
      send(63, unit_store(3'b110, 5'd5, 5'd10, 1), 64'h4000_0200);
      status(62);
      status(63);
      retire();
      retire();
      write(5, 48'h8020_0000, 32'hffff_ffff);
      write(5, 48'h8020_0200, 32'hffff_ffff);
      expect_violation("busy ID for a write that overlaps nothing");
      restart();
    end else begin
      $display("same-ID write rules not built in (BV_SAME_ID_WRITES), their cases skipped");
    end
    set_up(64);

    // wrong vl from vsetvli
    send(25, vsetvli(5'd1, 5'd2, 11'h010), 64'd100);
    vcfg_result(25, 100, 64'h10);
    expect_violation("vl above VLMAX");

    u_tlm.report();
    if (errors == 0) $display("PASS tb_tlm");
    else $display("FAIL tb_tlm: %0d errors", errors);
    $finish;
  end

endmodule
