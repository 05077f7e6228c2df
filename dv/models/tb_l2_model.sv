// Self-checking test of the L2 model against a random AXI master.
module tb_l2_model;

  import bv_mem_pkg::*;

  localparam int PA_W = 48;
  localparam longint unsigned BASE = 64'h8000_0000;
  localparam int LINES = 64;
  localparam int TRAFFIC_CYCLES = 12000;
  localparam int RESET_AT = 5000;
  localparam int DRAIN_LIMIT = 4000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer                     errors = 0;
  longint unsigned            cycle = 0;

  // AXI
  reg                         arvalid_q;
  wire                        m_axi_arvalid = arvalid_q && !rst;
  wire                        m_axi_arready;
  reg              [     5:0] m_axi_arid;
  reg              [PA_W-1:0] m_axi_araddr;
  reg              [     7:0] m_axi_arlen;
  wire             [     2:0] m_axi_arsize = 3'd5;
  wire             [     1:0] m_axi_arburst = 2'b01;
  wire                        m_axi_arlock = 1'b0;
  wire             [     3:0] m_axi_arcache = 4'b0011;
  wire             [     2:0] m_axi_arprot = 3'b000;
  wire             [     3:0] m_axi_arqos = 4'd0;
  wire                        m_axi_rvalid;
  reg                         m_axi_rready;
  wire             [     5:0] m_axi_rid;
  wire             [   255:0] m_axi_rdata;
  wire             [     1:0] m_axi_rresp;
  wire                        m_axi_rlast;
  reg                         awvalid_q;
  wire                        m_axi_awvalid = awvalid_q && !rst;
  wire                        m_axi_awready;
  reg              [     3:0] m_axi_awid;
  reg              [PA_W-1:0] m_axi_awaddr;
  reg              [     7:0] m_axi_awlen;
  wire             [     2:0] m_axi_awsize = 3'd5;
  wire             [     1:0] m_axi_awburst = 2'b01;
  wire                        m_axi_awlock = 1'b0;
  wire             [     3:0] m_axi_awcache = 4'b0011;
  wire             [     2:0] m_axi_awprot = 3'b000;
  wire             [     3:0] m_axi_awqos = 4'd0;
  reg                         wvalid_q;
  wire                        m_axi_wvalid = wvalid_q && !rst;
  wire                        m_axi_wready;
  reg              [   255:0] m_axi_wdata;
  reg              [    31:0] m_axi_wstrb;
  reg                         m_axi_wlast;
  wire                        m_axi_bvalid;
  reg                         m_axi_bready;
  wire             [     3:0] m_axi_bid;
  wire             [     1:0] m_axi_bresp;

  bv_l2_model #(
      .PA_W(PA_W)
  ) u_l2 (
      .clk          (clk),
      .rst          (rst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arlock (m_axi_arlock),
      .s_axi_arcache(m_axi_arcache),
      .s_axi_arprot (m_axi_arprot),
      .s_axi_arqos  (m_axi_arqos),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awlock (m_axi_awlock),
      .s_axi_awcache(m_axi_awcache),
      .s_axi_awprot (m_axi_awprot),
      .s_axi_awqos  (m_axi_awqos),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp)
  );

  // Reads may share an ID here, and writes may be two beats, to reach the
  // parts of the model that the unit itself never uses.
  bv_axi_chk #(
      .PA_W           (PA_W),
      .WRITE_BEATS_MAX(2),
      .UNIQUE_READ_IDS(0)
  ) u_chk (
      .*
  );

  // SHADOW IMAGE AND TRACKING
  typedef struct packed {
    bit [63:0]  addr;
    bit [1:0]   beats;
    bit [1:0]   got;
    bit [63:0]  seq;
    bit [63:0]  issued;
    bit [511:0] data;
  } read_t;

  typedef struct packed {
    bit [3:0]   id;
    bit [63:0]  addr;
    bit [1:0]   beats;
    bit [511:0] data;
    bit [63:0]  strobes;
  } write_t;

  bit              [ 7:0] shadow                                   [longint unsigned];
  read_t                  reads_by_id                              [   64]            [$];
  write_t                 writes_by_id                             [   16];
  bit              [15:0] write_busy;
  bit                     aw_open;  // AW offered and not yet taken
  write_t                 w_queue                                  [    $];
  int                     w_beat;
  int                     line_reads                               [LINES];
  bit                     line_written                             [LINES];
  longint unsigned        seq_next;
  longint unsigned        oldest_seqs                              [    $];
  bit                     traffic_on = 1'b0;
  bit                     delay_probe_done = 1'b0;
  longint unsigned        delay_probe_seq = 0;

  // STATISTICS
  int                     reads_done = 0;
  int                     writes_done = 0;
  int                     out_of_order = 0;
  int                     interleaved = 0;
  int                     same_id_reads = 0;
  int                     w_before_aw = 0;
  int                     min_latency = 1 << 30;
  int                     max_latency = 0;
  int                     ready_low_cycles = 0;
  int                     current_burst_id = -1;

  function automatic bit [7:0] shadow_byte(longint unsigned addr);
    return shadow.exists(addr) ? shadow[addr] : 8'h00;
  endfunction

  function automatic longint unsigned line_addr(int line);
    return BASE + 64'h40 * line;
  endfunction

  function automatic int line_of(longint unsigned addr);
    return int'((addr - BASE) >> 6);
  endfunction

  task automatic fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // ISSUE DECISIONS
  function automatic bit read_issue(output read_t read, output bit [5:0] id);
    int line = $urandom_range(LINES - 1);
    if (line_written[line]) return 1'b0;
    read = '0;
    read.beats = $urandom_range(1) ? 2'd2 : 2'd1;
    read.addr = line_addr(line) + (read.beats == 1 ? 32 * $urandom_range(1) : 0);
    id = $urandom_range(63);
    if ($urandom_range(3) == 0) id = id & 6'h3;
    return 1'b1;
  endfunction

  function automatic bit write_issue(output write_t write);
    int line = $urandom_range(LINES - 1);
    int id = $urandom_range(15);
    if (line_written[line] || line_reads[line] != 0 || write_busy[id]) return 1'b0;
    write.id = id;
    write.beats = $urandom_range(3) == 0 ? 2'd2 : 2'd1;
    write.addr = line_addr(line) + (write.beats == 1 ? 32 * $urandom_range(1) : 0);
    for (int i = 0; i < 16; i++) write.data[32*i+:32] = $urandom;
    write.strobes = {$urandom, $urandom};
    if ($urandom_range(7) == 0) write.strobes = '1;
    return 1'b1;
  endfunction

  task automatic apply_write(write_t write);
    for (int i = 0; i < 32 * write.beats; i++)
      if (write.strobes[i]) shadow[write.addr+i] = write.data[8*i+:8];
  endtask

  // Writes abandoned by reset may or may not have reached memory.
  task automatic settle_abandoned_writes();
    foreach (writes_by_id[id]) begin
      write_t write = writes_by_id[id];
      if (!write_busy[id]) continue;
      for (int i = 0; i < 32 * write.beats; i++) begin
        longint unsigned addr = write.addr + i;
        bit [7:0] seen = mem_read_byte(addr);
        if (seen != shadow_byte(addr) && !(write.strobes[i] && seen == write.data[8*i+:8]))
          fail($sformatf(
               "byte %h after reset is %h, neither old %h nor written %h",
               addr,
               seen,
               shadow_byte(
                   addr
               ),
               write.data[8*i+:8]
               ));
        shadow[addr] = seen;
      end
    end
    foreach (w_queue[i]) begin
      write_t write = w_queue[i];
      for (int k = 0; k < 32 * write.beats; k++) begin
        longint unsigned addr = write.addr + k;
        if (mem_read_byte(addr) != shadow_byte(addr))
          fail($sformatf("byte %h written without its W data", addr));
      end
    end
  endtask

  task automatic clear_tracking();
    foreach (reads_by_id[id]) reads_by_id[id].delete();
    write_busy = 0;
    w_queue.delete();
    w_beat  = 0;
    aw_open = 1'b0;
    oldest_seqs.delete();
    current_burst_id = -1;
    for (int line = 0; line < LINES; line++) begin
      line_reads[line]   = 0;
      line_written[line] = 1'b0;
    end
  endtask

  // MASTER
  bit rst_last = 1'b1;

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      if (!rst_last) settle_abandoned_writes();
      clear_tracking();
      arvalid_q <= 1'b0;
      awvalid_q <= 1'b0;
      wvalid_q <= 1'b0;
      m_axi_rready <= 1'b1;
      m_axi_bready <= 1'b1;
    end else if (!rst_last) begin
      read_t    read;
      write_t   write;
      bit [5:0] id;

      if (u_l2.fixed_mode && (!m_axi_arready || !m_axi_awready || !m_axi_wready))
        ready_low_cycles++;

      // read address accepted
      if (m_axi_arvalid && m_axi_arready) begin
        read = '0;
        read.addr = m_axi_araddr;
        read.beats = m_axi_arlen + 1;
        read.seq = seq_next++;
        read.issued = cycle;
        for (int i = 0; i < 32 * read.beats; i++) read.data[8*i+:8] = shadow_byte(read.addr + i);
        if (reads_by_id[m_axi_arid].size() != 0) same_id_reads++;
        reads_by_id[m_axi_arid].push_back(read);
        oldest_seqs.push_back(read.seq);
      end

      // read beat received
      if (m_axi_rvalid && m_axi_rready) begin
        if (reads_by_id[m_axi_rid].size() == 0) begin
          fail($sformatf("R beat for idle ID %0d", m_axi_rid));
        end else begin
          read = reads_by_id[m_axi_rid][0];
          if (read.got == 0) begin
            int latency;
            latency = int'(cycle - read.issued);
            if (read.seq == delay_probe_seq && delay_probe_done) begin
              if (latency < 300) fail($sformatf("delayed line returned after %0d cycles", latency));
            end else begin
              if (latency < min_latency) min_latency = latency;
              if (latency > max_latency) max_latency = latency;
            end
          end
          if (current_burst_id >= 0 && current_burst_id != m_axi_rid) interleaved++;
          if (m_axi_rdata != read.data[256*read.got+:256])
            fail($sformatf(
                 "read data at %h beat %0d: expected %h seen %h",
                 read.addr,
                 read.got,
                 read.data[256*read.got+:256],
                 m_axi_rdata
                 ));
          if (m_axi_rresp != 2'b00) fail($sformatf("read response %0d", m_axi_rresp));
          read.got++;
          if (m_axi_rlast != (read.got == read.beats))
            fail($sformatf("RLAST %0d on beat %0d of %0d", m_axi_rlast, read.got, read.beats));
          current_burst_id = read.got == read.beats ? -1 : m_axi_rid;
          if (read.got == read.beats) begin
            void'(reads_by_id[m_axi_rid].pop_front());
            line_reads[line_of(read.addr)]--;
            reads_done++;
            if (oldest_seqs[0] != read.seq) out_of_order++;
            foreach (oldest_seqs[i])
            if (oldest_seqs[i] == read.seq) begin
              oldest_seqs.delete(i);
              break;
            end
          end else begin
            reads_by_id[m_axi_rid][0] = read;
          end
        end
      end

      // write address accepted
      if (m_axi_awvalid && m_axi_awready) aw_open = 1'b0;

      // write beat accepted
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_beat == 0 && aw_open) w_before_aw++;
        w_beat++;
        if (w_beat == w_queue[0].beats) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end

      // write response received
      if (m_axi_bvalid && m_axi_bready) begin
        if (!write_busy[m_axi_bid]) begin
          fail($sformatf("B for idle write ID %0d", m_axi_bid));
        end else begin
          write = writes_by_id[m_axi_bid];
          if (m_axi_bresp != 2'b00) fail($sformatf("write response %0d", m_axi_bresp));
          apply_write(write);
          write_busy[m_axi_bid] = 1'b0;
          line_written[line_of(write.addr)] = 1'b0;
          writes_done++;
        end
      end

      // new read address
      if (!m_axi_arvalid || m_axi_arready) begin
        arvalid_q <= 1'b0;
        if (traffic_on && $urandom_range(2) == 0 && read_issue(read, id)) begin
          if (!delay_probe_done && cycle > 200) begin
            u_l2.delay_line(read.addr, 300);
            delay_probe_done = 1'b1;
            delay_probe_seq  = seq_next;
          end
          line_reads[line_of(read.addr)]++;
          arvalid_q <= 1'b1;
          m_axi_arid    <= id;
          m_axi_araddr  <= read.addr;
          m_axi_arlen   <= read.beats - 1;
        end
      end

      // second write beat, when the first has been taken
      if (m_axi_awvalid && m_axi_awready) awvalid_q <= 1'b0;
      if (!m_axi_wvalid || m_axi_wready) begin
        wvalid_q <= 1'b0;
        if (w_beat > 0 && (u_l2.fixed_mode || $urandom_range(3) != 0)) begin
          wvalid_q <= 1'b1;
          m_axi_wdata <= w_queue[0].data[256*w_beat+:256];
          m_axi_wstrb <= w_queue[0].strobes[32*w_beat+:32];
          m_axi_wlast <= w_beat + 1 == w_queue[0].beats;
        end
      end

      // new write, AW and its first W beat raised together
      if (!aw_open && w_queue.size() == 0 && traffic_on && $urandom_range(
              2
          ) == 0 && write_issue(
              write
          )) begin
        writes_by_id[write.id] = write;
        write_busy[write.id] = 1'b1;
        line_written[line_of(write.addr)] = 1'b1;
        aw_open = 1'b1;
        w_queue.push_back(write);
        awvalid_q    <= 1'b1;
        m_axi_awid   <= write.id;
        m_axi_awaddr <= write.addr;
        m_axi_awlen  <= write.beats - 1;
        wvalid_q     <= 1'b1;
        m_axi_wdata  <= write.data[255:0];
        m_axi_wstrb  <= write.strobes[31:0];
        m_axi_wlast  <= write.beats == 1;
      end

      m_axi_rready <= u_l2.fixed_mode || $urandom_range(4) != 0;
      m_axi_bready <= u_l2.fixed_mode || $urandom_range(4) != 0;
    end
    rst_last <= rst;
  end

  // IMAGE FILE
  task automatic write_start_image(string path);
    int fd = $fopen(path, "w");
    $fwrite(fd, "// start image\n@%0h\n", BASE);
    for (int i = 0; i < 64 * LINES; i++) begin
      bit [7:0] value = $urandom;
      shadow[BASE+i] = value;
      $fwrite(fd, "%02h%s", value, i % 16 == 15 ? "\n" : " ");
    end
    $fclose(fd);
  endtask

  task automatic compare_image(string when);
    longint unsigned addr;
    int mismatches = 0;
    if (shadow.first(addr))
      do
        if (mem_read_byte(addr) != shadow[addr]) begin
          if (mismatches < 8)
            fail($sformatf(
                 "%s: byte %h is %h, expected %h", when, addr, mem_read_byte(addr), shadow[addr]));
          mismatches++;
        end
      while (shadow.next(
          addr
      ));
    if (mismatches != 0) $display("%s: %0d bytes differ", when, mismatches);
  endtask

  function automatic bit idle();
    foreach (reads_by_id[id]) if (reads_by_id[id].size() != 0) return 1'b0;
    return write_busy == 0 && w_queue.size() == 0 && !m_axi_arvalid && !m_axi_awvalid;
  endfunction

  // SEQUENCE
  initial begin
    arvalid_q = 1'b0;
    awvalid_q = 1'b0;
    wvalid_q = 1'b0;
    m_axi_rready = 1'b1;
    m_axi_bready = 1'b1;
    clear_tracking();

    write_start_image("l2_start.hex");
    u_l2.load_image("l2_start.hex");
    compare_image("loaded image");

    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    traffic_on = 1'b1;

    // reset in mid-traffic, then a read in the first cycle allowed
    repeat (RESET_AT) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    repeat (TRAFFIC_CYCLES - RESET_AT) @(posedge clk);

    traffic_on = 1'b0;
    for (int i = 0; i < DRAIN_LIMIT && !idle(); i++) @(posedge clk);
    if (!idle()) fail("traffic did not drain");
    repeat (4) @(posedge clk);

    compare_image("final image");
    u_l2.dump_image("l2_final.hex");
    mem_clear();
    if (mem_load_hex("l2_final.hex") <= 0) fail("dumped image unreadable");
    compare_image("reloaded image");

    // outcome
    u_l2.report();
    $display(
        "reads %0d, writes %0d, out of order %0d, interleaved %0d, same-ID %0d, latency %0d to %0d",
        reads_done, writes_done, out_of_order, interleaved, same_id_reads, min_latency,
        max_latency);
    $display("writes whose data was taken before the address: %0d", w_before_aw);
    if (reads_done < 1000 || writes_done < 300) fail("too little traffic");
    if (u_l2.fixed_mode) begin
      if (out_of_order != 0) fail("fixed mode returned reads out of order");
      if (min_latency != u_l2.fixed_latency)
        fail($sformatf("fixed latency %0d, shortest read %0d", u_l2.fixed_latency, min_latency));
      if (ready_low_cycles != 0) fail("fixed mode applied backpressure");
    end else begin
      if (out_of_order == 0) fail("random mode never reordered reads");
      if (interleaved == 0 && u_l2.interleave) fail("random mode never interleaved bursts");
      if (interleaved != 0 && !u_l2.interleave) fail("bursts interleaved though switched off");
      if (same_id_reads == 0) fail("no read shared an ID");
      if (w_before_aw == 0) fail("the L2 never took write data ahead of its address");
    end
    if (errors == 0) $display("PASS tb_l2_model");
    else $display("FAIL tb_l2_model: %0d errors", errors);
    $finish;
  end

endmodule
