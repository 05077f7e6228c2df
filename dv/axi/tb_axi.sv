// Random traffic test of the memory port against the L2 model.
module tb_axi;

  import bv_mem_pkg::*;

  localparam int PA_W = 48;
  localparam longint unsigned BASE = 64'h8000_0000;
  localparam longint unsigned READ_BASE = BASE;
  localparam int READ_LINES = 32;
  localparam int WRITE_LINES = 4;
  localparam int PHASE_CYCLES = 4000;
  localparam int DRAIN_LIMIT = 5000;
  localparam longint unsigned BAD_BASE = 64'h1_0000_0000;  // outside the L2, answered DECERR

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer                     errors = 0;
  integer                     seed = 1;
  longint unsigned            cycle = 0;

  // LOAD AND STORE SIDE
  reg                         kill;
  reg              [    31:0] kill_mask;
  reg                         rd_valid;
  wire                        rd_ready;
  reg              [PA_W-1:0] rd_addr;
  reg                         rd_two;
  reg              [     4:0] rd_rob;
  wire                        rd_resp_valid;
  reg                         rd_resp_ready;
  wire             [   255:0] rd_resp_data;
  reg                         wr_valid;
  wire                        wr_ready;
  reg              [PA_W-1:0] wr_addr;
  reg              [   255:0] wr_data;
  reg              [    31:0] wr_strb;
  reg              [     4:0] wr_tag;
  reg                         wr_two;
  reg                         wr_ordered;
  wire                        wr_done_valid;
  wire             [     4:0] wr_done_tag;
  wire                        wr_done_two;
  wire                        idle;
  wire                        error_valid;
  wire                        error_write;
  wire             [PA_W-1:0] error_addr;
  wire             [     7:0] error_count;
  reg                         error_clear;

  // AXI
  wire                        m_axi_arvalid;
  wire                        m_axi_arready;
  wire             [     5:0] m_axi_arid;
  wire             [PA_W-1:0] m_axi_araddr;
  wire             [     7:0] m_axi_arlen;
  wire             [     2:0] m_axi_arsize;
  wire             [     1:0] m_axi_arburst;
  wire                        m_axi_arlock;
  wire             [     3:0] m_axi_arcache;
  wire             [     2:0] m_axi_arprot;
  wire             [     3:0] m_axi_arqos;
  wire                        m_axi_rvalid;
  wire                        m_axi_rready;
  wire             [     5:0] m_axi_rid;
  wire             [   255:0] m_axi_rdata;
  wire             [     1:0] m_axi_rresp;
  wire                        m_axi_rlast;
  wire                        m_axi_awvalid;
  wire                        m_axi_awready;
  wire             [     3:0] m_axi_awid;
  wire             [PA_W-1:0] m_axi_awaddr;
  wire             [     7:0] m_axi_awlen;
  wire             [     2:0] m_axi_awsize;
  wire             [     1:0] m_axi_awburst;
  wire                        m_axi_awlock;
  wire             [     3:0] m_axi_awcache;
  wire             [     2:0] m_axi_awprot;
  wire             [     3:0] m_axi_awqos;
  wire                        m_axi_wvalid;
  wire                        m_axi_wready;
  wire             [   255:0] m_axi_wdata;
  wire             [    31:0] m_axi_wstrb;
  wire                        m_axi_wlast;
  wire                        m_axi_bvalid;
  wire                        m_axi_bready;
  wire             [     3:0] m_axi_bid;
  wire             [     1:0] m_axi_bresp;

  bv_axi #(
      .PA_W(PA_W)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .s_kill         (kill),
      .s_kill_mask    (kill_mask),
      .s_rd_valid     (rd_valid),
      .s_rd_ready     (rd_ready),
      .s_rd_addr      (rd_addr),
      .s_rd_two       (rd_two),
      .s_rd_rob       (rd_rob),
      .m_rd_valid     (rd_resp_valid),
      .m_rd_ready     (rd_resp_ready),
      .m_rd_data      (rd_resp_data),
      .s_wr_valid     (wr_valid),
      .s_wr_ready     (wr_ready),
      .s_wr_addr      (wr_addr),
      .s_wr_data      (wr_data),
      .s_wr_strb      (wr_strb),
      .s_wr_tag       (wr_tag),
      .s_wr_two       (wr_two),
      .s_wr_ordered   (wr_ordered),
      .m_wr_done_valid(wr_done_valid),
      .m_wr_done_tag  (wr_done_tag),
      .m_wr_done_two  (wr_done_two),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arqos    (m_axi_arqos),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_error_valid  (error_valid),
      .m_error_write  (error_write),
      .m_error_addr   (error_addr),
      .m_error_count  (error_count),
      .s_error_clear  (error_clear),
      .m_idle         (idle)
  );

  bv_l2_model #(
      .PA_W(PA_W)
  ) l2 (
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

  bv_axi_chk #(.PA_W(PA_W)) chk (.*);

  // REFERENCE
  typedef struct {
    bit [4:0]        rob;
    longint unsigned addr;
    bit              two;
    int              beat;
  } read_t;

  read_t       reads              [ $];
  bit    [7:0] ref_image          [longint unsigned];
  int          tag_pending        [32];
  int          writes_pending = 0;

  int          phase = 0;
  bit          traffic = 1'b0;
  reg          rst_last = 1'b1;

  bit          verbose = 1'b0;
  bit          no_kill = 1'b0;
  int          stat_reads = 0;
  int          stat_beats = 0;
  int          stat_killed = 0;
  int          stat_writes = 0;
  int          stat_done = 0;
  int          stat_held = 0;
  int          stat_pair = 0;  // accepted beside the other beat of its line
  int          stat_lines = 0;  // two-beat line writes
  bit          second_due = 1'b0;  // the next write is the second beat of a line
  reg [PA_W-1:0] line_first;
  int          stat_line_gaps = 0;  // second beat of a line offered late
  int          stat_line_held = 0;  // held by an overlap with a line write
  int          stat_late_beats = 0;
  int          stat_beat_at_kill = 0;
  int          stat_beat_before_apply = 0;  // beats of killed reads handed out before the kill applied
  bit          kill_d1 = 0;
  bit [31:0]   kill_d1_mask = 0;
  int          stat_reuse = 0;
  int          stat_head_killed = 0;

  // AXI-side view of each read ID, for the kill corner counts
  typedef struct {
    bit [4:0] rob;
    bit       killed;
  } tracked_t;
  tracked_t ar_waiting[$];
  tracked_t id_state[64];
  bit       id_was_killed[64];

  function automatic bit [7:0] pattern(longint unsigned addr);
    return 8'(addr * 7 + (addr >> 8) * 13 + 8'h5a);
  endfunction

  function automatic bit [255:0] pattern_beat(longint unsigned addr);
    bit [255:0] data;
    for (int i = 0; i < 32; i++) data[8*i+:8] = pattern(addr + i);
    return data;
  endfunction

  function automatic longint unsigned write_base(int which);
    return BASE + 64'h10000 * (which + 1);
  endfunction

  // WRITES AWAITING B, AS SEEN ON THE AXI PORT
  typedef struct {
    bit [3:0]        id;
    longint unsigned beat;
    bit              two;
    bit              ordered;
    bit [4:0]        tag;
    bit [15:0]       allowed;  // IDs the rule allowed at accept
    bit [63:0]       bytes;  // bytes of the line it changes
    bit              current;  // written by the store now being accepted
  } pending_t;

  pending_t pending[$];  // in AW order
  pending_t aw_due[$];  // accepted, AW not yet taken

  // The port tells stores apart only by their writes, so a store is a run of accepted writes
  // with one tag and one ordering. A later store may reuse the tag once the ROB has wrapped.
  bit       last_valid = 1'b0;
  bit [4:0] last_tag;
  bit       last_ordered;

  // Writes overlap when they change a common byte. Until its second beat arrives, a line
  // write counts as changing every byte of its second half.
  function automatic bit [63:0] line_bytes(longint unsigned beat, bit two, bit [31:0] strobes);
    if (two) return {32'hffff_ffff, strobes};
    return beat[0] ? {strobes, 32'd0} : {32'd0, strobes};
  endfunction

  function automatic bit overlaps(pending_t p, longint unsigned beat, bit [63:0] bytes);
    return (p.beat >> 1) == (beat >> 1) && (p.bytes & bytes) != 0;
  endfunction

  // IDs of the pending writes that a write overlaps
  function automatic bit [15:0] overlap_ids(longint unsigned beat, bit [63:0] bytes);
    bit [15:0] ids = 0;
    foreach (pending[i]) if (overlaps(pending[i], beat, bytes)) ids[pending[i].id] = 1'b1;
    return ids;
  endfunction

  function automatic bit [15:0] busy_ids();
    bit [15:0] ids = 0;
    foreach (pending[i]) ids[pending[i].id] = 1'b1;
    return ids;
  endfunction

  // IDs of the pending writes of the store now being accepted
  function automatic bit [15:0] current_ids();
    bit [15:0] ids = 0;
    foreach (pending[i]) if (pending[i].current) ids[pending[i].id] = 1'b1;
    return ids;
  endfunction

  // expected bus errors, by read ID and in AW order
  longint unsigned ar_addr_of[64];
  bit              ar_error_of[64];
  bit              error_due_read = 1'b0;
  bit              error_due_write = 1'b0;
  longint unsigned error_due_read_addr;
  longint unsigned error_due_write_addr;
  int              count_model = 0;
  int              stat_rd_errors = 0;
  int              stat_wr_errors = 0;
  int              stat_both_errors = 0;
  int              stat_saturated = 0;
  int              stat_clear_hits = 0;
  int              stat_same_id = 0;  // sent behind an overlapping write on its ID
  int              stat_chain = 0;  // ordered writes kept on their store's ID
  int              stat_disjoint = 0;  // on a free ID beside a pending write to other bytes of its beat

  function automatic bit is_bad(longint unsigned addr);
    return addr >= BAD_BASE;
  endfunction

  task automatic fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // CHECKS AND REFERENCE UPDATE
  always @(posedge clk) begin
    cycle++;
    rst_last <= rst;
    if ((rst || rst_last) && (rd_ready || wr_ready))
      fail("request accepted during or right after reset");

    if (!rst && idle && (reads.size() != 0 || writes_pending != 0))
      fail("idle with requests in flight");

    if (rst) begin
      reads.delete();
      ar_waiting.delete();
      for (int t = 0; t < 32; t++) tag_pending[t] = 0;
      writes_pending = 0;
      pending.delete();
      aw_due.delete();
      last_valid = 1'b0;
      kill_d1 = 1'b0;
      error_due_read = 1'b0;
      error_due_write = 1'b0;
      count_model = 0;
      if (error_valid || error_count != 0) fail("bus error reported or counted during reset");
    end else begin
      if (verbose) begin
        if (rd_valid && rd_ready)
          $display("%0d: request rob %0d addr %h two %0d", cycle, rd_rob, rd_addr, rd_two);
        if (rd_resp_valid && rd_resp_ready) $display("%0d: beat %h", cycle, rd_resp_data[31:0]);
        if (kill) $display("%0d: kill %h", cycle, kill_mask);
      end

      // beat handed to the load unit
      if (rd_resp_valid && rd_resp_ready) begin
        if (reads.size() == 0) begin
          fail("beat with no request waiting");
        end else begin
          longint unsigned addr;
          addr = reads[0].addr + 32 * reads[0].beat;
          if ((kill && kill_mask[reads[0].rob]) || (kill_d1 && kill_d1_mask[reads[0].rob]))
            stat_beat_before_apply++;
          if (!is_bad(addr) && rd_resp_data !== pattern_beat(addr))
            fail($sformatf(
                 "read %h beat %0d: data %h expected %h",
                 reads[0].addr,
                 reads[0].beat,
                 rd_resp_data,
                 pattern_beat(
                     addr
                 )
                 ));
          reads[0].beat++;
          stat_beats++;
          if (reads[0].beat == (reads[0].two ? 2 : 1)) void'(reads.pop_front());
        end
      end

      // request accepted
      if (rd_valid && rd_ready) begin
        read_t read;
        read.rob  = rd_rob;
        read.two  = rd_two;
        read.addr = rd_two ? {rd_addr[PA_W-1:6], 6'd0} : {rd_addr[PA_W-1:5], 5'd0};
        read.beat = 0;
        reads.push_back(read);
        stat_reads++;
      end

      // corner counts on the AXI side
      if (m_axi_rvalid && m_axi_rready) begin
        if (id_state[m_axi_rid].killed) stat_late_beats++;
        else if (kill && kill_mask[id_state[m_axi_rid].rob]) stat_beat_at_kill++;
      end
      if (m_axi_arvalid && m_axi_arready && ar_waiting.size() > 0) begin
        if (id_was_killed[m_axi_arid]) stat_reuse++;
        id_state[m_axi_arid] = ar_waiting.pop_front();
        id_was_killed[m_axi_arid] = id_state[m_axi_arid].killed;
      end
      if (rd_valid && rd_ready) begin
        automatic tracked_t t;
        t.rob = rd_rob;
        t.killed = 1'b0;
        ar_waiting.push_back(t);
      end
      if (kill) begin
        if (reads.size() > 0 && kill_mask[reads[0].rob]) stat_head_killed++;
        foreach (ar_waiting[i]) if (kill_mask[ar_waiting[i].rob]) ar_waiting[i].killed = 1'b1;
        for (int id = 0; id < 64; id++)
          if (kill_mask[id_state[id].rob]) begin
            id_state[id].killed = 1'b1;
            id_was_killed[id] = 1'b1;
          end
      end

      // The unit registers the kill and drops the requests it hits, and one accepted then, a
      // cycle later. Their beats can still be handed out until then.
      if (kill_d1) begin
        automatic read_t kept[$];
        foreach (reads[i]) begin
          if (kill_d1_mask[reads[i].rob]) stat_killed++;
          else kept.push_back(reads[i]);
        end
        reads = kept;
      end
      kill_d1 = kill;
      kill_d1_mask = kill_mask;

      // bus errors: the pulse of last cycle's responses, then the count a cycle later
      if (error_valid !== (error_due_read || error_due_write))
        fail($sformatf("m_error_valid %0b, expected %0b", error_valid,
                       error_due_read || error_due_write));
      else if (error_valid) begin
        if (error_write !== !error_due_read)
          fail($sformatf("m_error_write %0b with read %0b and write %0b due", error_write,
                         error_due_read, error_due_write));
        if (64'(error_addr) != (error_due_read ? error_due_read_addr : error_due_write_addr))
          fail($sformatf("m_error_addr %h, expected %h", error_addr,
                         error_due_read ? error_due_read_addr : error_due_write_addr));
      end
      if (error_count != count_model)
        fail($sformatf("m_error_count %0d, expected %0d", error_count, count_model));
      if (error_clear && (error_due_read || error_due_write)) stat_clear_hits++;
      if (count_model == 255) stat_saturated++;
      count_model = error_clear ? 0 : count_model;
      count_model += int'(error_due_read) + int'(error_due_write);
      if (count_model > 255) count_model = 255;
      if (error_due_read && error_due_write) stat_both_errors++;
      error_due_read  = 1'b0;
      error_due_write = 1'b0;
      if (m_axi_arvalid && m_axi_arready) begin
        ar_addr_of[m_axi_arid]  = 64'(m_axi_araddr);
        ar_error_of[m_axi_arid] = 1'b0;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rresp[1]) ar_error_of[m_axi_rid] = 1'b1;
        if (m_axi_rlast && ar_error_of[m_axi_rid]) begin
          error_due_read = 1'b1;
          error_due_read_addr = ar_addr_of[m_axi_rid];
          stat_rd_errors++;
        end
      end

      // AW on the port, checked against the ID rule as it stood when the write was accepted
      if (m_axi_awvalid && m_axi_awready) begin
        if (aw_due.size() == 0) fail("AW with no write accepted");
        else begin
          automatic pending_t p = aw_due.pop_front();
          if (!p.allowed[m_axi_awid])
            fail($sformatf("write %h on ID %0d, the ID rule allowed %b", 32 * p.beat, m_axi_awid,
                           p.allowed));
          p.id = m_axi_awid;
          pending.push_back(p);
        end
      end

      // write accepted
      if (wr_valid && !wr_ready && !second_due && aw_due.size() == 0 && !dut.aw_valid_reg &&
          !dut.w_valid_reg &&
          $countones(overlap_ids(wr_addr >> 5, line_bytes(wr_addr >> 5, wr_two, wr_strb))) > 1)
        stat_held++;
      if (wr_valid && !wr_ready && !second_due && wr_two &&
          overlap_ids(wr_addr >> 5, line_bytes(wr_addr >> 5, 1'b1, wr_strb)) != 0)
        stat_line_held++;
      if (wr_valid && wr_ready) begin
        longint unsigned addr;
        addr = {wr_addr[PA_W-1:5], 5'd0};
        if (second_due) begin
          if (wr_addr[5] != 1'b1 || wr_addr[PA_W-1:6] != line_first[PA_W-1:6])
            fail($sformatf("second beat %h does not follow line %h", addr, line_first));
          // the line write is the last one accepted, before or behind its AW
          if (aw_due.size() != 0) aw_due[$].bytes[63:32] = wr_strb;
          else if (pending.size() != 0) pending[$].bytes[63:32] = wr_strb;
        end else begin
          pending_t p;
          bit [15:0] ids;
          bit [15:0] chain;
          if (!(last_valid && last_tag == wr_tag && last_ordered == wr_ordered)) begin
            foreach (pending[i]) pending[i].current = 1'b0;
            foreach (aw_due[i]) aw_due[i].current = 1'b0;
          end
          last_valid = 1'b1;
          last_tag = wr_tag;
          last_ordered = wr_ordered;
          p.current = 1'b1;
          p.beat = wr_addr >> 5;
          p.two = wr_two;
          p.ordered = wr_ordered;
          p.tag = wr_tag;
          p.id = 0;
          if (wr_two) p.beat = p.beat & ~64'd1;
          p.bytes = line_bytes(p.beat, p.two, wr_strb);
          ids = overlap_ids(p.beat, p.bytes);
          chain = p.ordered ? current_ids() : 16'd0;
          if (chain != 0) begin
            p.allowed = chain;
            if ($countones(chain) != 1)
              fail($sformatf("ordered store has writes pending on IDs %b", chain));
            if (ids & ~p.allowed)
              fail($sformatf("ordered write %h accepted over pending writes on IDs %b", addr, ids));
            stat_chain++;
          end else if (ids != 0) begin
            p.allowed = ids;
            if ($countones(ids) != 1)
              fail($sformatf("write %h accepted over pending writes on IDs %b", addr, ids));
            stat_same_id++;
          end else begin
            p.allowed = ~busy_ids();
            foreach (pending[i])
            if (pending[i].beat == p.beat && !pending[i].two && !p.two) begin
              stat_disjoint++;
              break;
            end
          end
          aw_due.push_back(p);
          if (wr_two) stat_lines++;
          foreach (pending[i])
          if (!pending[i].two && pending[i].beat == ((wr_addr >> 5) ^ 1)) begin
            stat_pair++;
            break;
          end
        end
        if (!is_bad(addr)) for (int i = 0; i < 32; i++) if (wr_strb[i]) ref_image[addr+i] = wr_data[8*i+:8];
        tag_pending[wr_tag]++;
        writes_pending++;
        stat_writes++;
      end

      // B on the port, after the accept since the unit counts the write as pending
      if (m_axi_bvalid && m_axi_bready) begin
        automatic int index = -1;
        foreach (pending[i]) if (index < 0 && pending[i].id == m_axi_bid) index = i;
        if (index < 0) fail($sformatf("B on ID %0d with no write pending", m_axi_bid));
        else begin
          if (m_axi_bresp[1]) begin
            error_due_write = 1'b1;
            error_due_write_addr = 32 * pending[index].beat;
            stat_wr_errors++;
          end
          pending.delete(index);
        end
      end

      // B accounting
      if (wr_done_valid) begin
        if (tag_pending[wr_done_tag] < (wr_done_two ? 2 : 1))
          fail($sformatf("done for tag %0d with no write", wr_done_tag));
        else begin
          tag_pending[wr_done_tag] -= wr_done_two ? 2 : 1;
          writes_pending -= wr_done_two ? 2 : 1;
          stat_done++;
        end
      end
    end
  end

  // DRIVERS
  // Half of the writes change only one half of their beat, so writes to one beat can miss
  // each other's bytes.
  function automatic bit [31:0] random_strobes();
    case ($urandom_range(3))
      0: return $urandom() & 32'h0000_ffff | 32'h1;
      1: return $urandom() & 32'hffff_0000 | 32'h1_0000;
      default: return $urandom() | 32'h1;
    endcase
  endfunction

  bit [4:0] store_tag = 0;
  bit       store_ordered = 1'b0;
  bit       directed = 1'b0;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      rd_valid      <= 1'b0;
      wr_valid      <= 1'b0;
      wr_two        <= 1'b0;
      second_due    <= 1'b0;
      kill          <= 1'b0;
      rd_resp_ready <= 1'b0;
      wr_ordered    <= 1'b0;
      error_clear   <= 1'b0;
    end else begin
      error_clear   <= traffic && phase == 0 && chance(3);
      kill          <= traffic && !no_kill && chance(1);
      kill_mask     <= $urandom();
      rd_resp_ready <= chance(70);

      if (!rd_valid || rd_ready) begin
        rd_valid <= traffic && chance(60);
        rd_two   <= chance(50);
        rd_rob   <= $urandom_range(31);
        rd_addr  <= (chance(phase == 2 ? 20 : 10) ? BAD_BASE : READ_BASE) + 32 * $urandom_range(2 * READ_LINES - 1) +
            $urandom_range(31);
      end

      // The directed cases drive the write port themselves.
      if (!directed) begin
        // The second beat of a line write follows its first, now and then a few cycles late.
        if (wr_valid && wr_ready && !second_due && wr_two) begin
          second_due <= 1'b1;
          line_first <= wr_addr;
          wr_valid <= !chance(20);
          wr_two <= 1'b0;
          wr_addr <= {wr_addr[PA_W-1:6], 6'd32} + $urandom_range(31);
          wr_data <= {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                      $urandom(), $urandom()};
          wr_strb <= random_strobes();
        end else if (second_due && !wr_valid) begin
          wr_valid <= chance(50);
          if (!wr_valid) stat_line_gaps++;
        end else if (!wr_valid || wr_ready) begin
          // a store keeps its tag for several writes, and some stores are ordered scatters
          automatic bit [4:0] tag = store_tag;
          automatic bit ordered = store_ordered;
          automatic bit two;
          automatic longint unsigned addr = (chance(phase == 2 ? 20 : 10) ? BAD_BASE : write_base(phase)) +
              32 * $urandom_range(2 * WRITE_LINES - 1) + $urandom_range(31);
          if (chance(15)) begin
            tag = 5'($urandom_range(31));
            ordered = chance(40);
          end
          two = !ordered && chance(40);
          if (two) addr[5] = 1'b0;
          second_due <= 1'b0;
          wr_valid <= traffic && chance(40);
          wr_two <= two;
          wr_addr <= addr[PA_W-1:0];
          wr_data <= {
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom()
          };
          wr_strb <= random_strobes();
          store_tag <= tag;
          store_ordered <= ordered;
          wr_tag <= tag;
          wr_ordered <= ordered;
        end
      end
    end
  end

  // SEQUENCE
  task automatic drain();
    int waited = 0;
    traffic = 1'b0;
    while ((reads.size() != 0 || writes_pending != 0 || !idle || rd_valid || wr_valid) && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DRAIN_LIMIT)
      fail($sformatf(
           "no drain: %0d reads, %0d writes left, idle %0b", reads.size(), writes_pending, idle));
  endtask

  task automatic check_image(int which);
    int bad = 0;
    for (
        longint unsigned a = write_base(which); a < write_base(which) + 64 * WRITE_LINES; a++
    ) begin
      bit [7:0] expect_byte;
      expect_byte = ref_image.exists(a) ? ref_image[a] : 8'h00;
      if (mem_read_byte(a) !== expect_byte) bad++;
    end
    if (bad != 0) fail($sformatf("phase %0d: %0d bytes differ from the write order", which, bad));
  endtask

  task automatic clear_region(int which);
    for (longint unsigned a = write_base(which); a < write_base(which) + 64 * WRITE_LINES; a++)
      ref_image.delete(a);
  endtask

  // DIRECTED WRITES
  task automatic put_write(longint unsigned addr, bit [31:0] strobes, bit [4:0] tag, bit ordered);
    wr_valid   <= 1'b1;
    wr_addr    <= addr[PA_W-1:0];
    wr_data    <= {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                   $urandom(), $urandom()};
    wr_strb    <= strobes;
    wr_tag     <= tag;
    wr_two     <= 1'b0;
    wr_ordered <= ordered;
    @(posedge clk);
    while (!wr_ready) @(posedge clk);
    wr_valid <= 1'b0;
  endtask

  // ID of the next AW, once the L2 holds the whole write
  task automatic next_aw(output bit [3:0] id);
    longint unsigned taken = l2.stat_writes;
    @(posedge clk);
    while (!(m_axi_awvalid && m_axi_awready)) @(posedge clk);
    id = m_axi_awid;
    while (l2.stat_writes == taken) @(posedge clk);
  endtask

  task automatic wait_answered(bit [4:0] tag);
    int waited = 0;
    while (tag_pending[tag] != 0 && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (tag_pending[tag] != 0) fail($sformatf("writes of tag %0d never answered", tag));
  endtask

  // An ordered store's ID ends with its last B response. A later store with the same tag
  // must not follow it onto that ID while a write of another store keeps the ID busy, whether
  // that write came after the store's B responses or joined the store's ID behind them.
  task automatic tag_reuse(int which, bit joined);
    bit [4:0] tag = 5'd5;
    bit [4:0] other = 5'd9;
    longint unsigned base = write_base(which);
    longint unsigned busy_addr = joined ? base + 'h40 : base + 'h80;
    bit [3:0] chain_id;
    bit [3:0] id;
    bit [3:0] busy_id;

    put_write(base, '1, tag, 1'b1);
    next_aw(chain_id);
    put_write(base + 'h40, '1, tag, 1'b1);
    next_aw(id);
    if (id != chain_id) fail($sformatf("ordered store moved from ID %0d to %0d", chain_id, id));
    if (!joined) wait_answered(tag);

    // the other store's write is held at the L2 for hundreds of cycles
    l2.hold_write(busy_addr);
    put_write(busy_addr, 32'h0000_00ff, other, 1'b0);
    next_aw(busy_id);
    wait_answered(tag);
    if (busy_id != chain_id || tag_pending[other] == 0)
      fail($sformatf("case not reached: write of tag %0d on ID %0d, store was on ID %0d", other,
                     busy_id, chain_id));

    put_write(base + 'he0, 32'h0000_ffff, tag, 1'b1);
    next_aw(id);
    if (id == busy_id)
      fail($sformatf("new ordered store with tag %0d took ID %0d, busy with the write to %h", tag,
                     id, busy_addr));
    drain();
    check_image(which);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    verbose = $test$plusargs("verbose");
    no_kill = $test$plusargs("no_kill");
    void'($urandom(seed));
    for (longint unsigned a = READ_BASE; a < READ_BASE + 64 * READ_LINES; a++)
    mem_write_byte(a, pattern(a));

    repeat (4) @(posedge clk);
    rst <= 1'b0;

    if ($test$plusargs("tag_reuse")) begin
      directed = 1'b1;
      l2.set_fixed(20);
      @(posedge clk);
      tag_reuse(0, 1'b0);
      tag_reuse(1, 1'b1);
      if (errors == 0) $display("PASS tb_axi tag_reuse");
      else begin
        $display("FAIL tb_axi tag_reuse: %0d errors", errors);
        $fatal(1);
      end
      $finish;
    end

    // plain traffic
    traffic = 1'b1;
    repeat (PHASE_CYCLES) @(posedge clk);
    drain();
    check_image(0);

    // reset in mid-traffic, with requests offered in the first cycle after it
    phase   = 1;
    traffic = 1'b1;
    repeat (PHASE_CYCLES / 2 + $urandom_range(PHASE_CYCLES / 4)) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    phase = 2;
    clear_region(2);
    rst <= 1'b0;
    @(posedge clk);
    traffic = 1'b1;
    repeat (PHASE_CYCLES) @(posedge clk);
    drain();
    check_image(2);

    $display("reads %0d, beats %0d, killed %0d, writes %0d, done %0d, held by two IDs %0d cycles, sent beside the other beat of the line %0d",
             stat_reads, stat_beats, stat_killed, stat_writes, stat_done, stat_held, stat_pair);
    $display("beats of killed reads %0d (%0d in the kill cycle), IDs reused after a kill %0d, head killed %0d, handed out before the kill applied %0d",
             stat_late_beats, stat_beat_at_kill, stat_reuse, stat_head_killed, stat_beat_before_apply);
    l2.report();
    $display("line writes %0d, second beats offered late %0d, held by an overlap with a line %0d cycles",
             stat_lines, stat_line_gaps, stat_line_held);
    $display("sent behind an overlapping write on its ID %0d, ordered writes kept on their ID %0d, beside other bytes of a pending beat on a free ID %0d",
             stat_same_id, stat_chain, stat_disjoint);
    $display("bus errors: reads %0d, writes %0d, both in one cycle %0d, clears beside an error %0d, cycles at 255 %0d",
             stat_rd_errors, stat_wr_errors, stat_both_errors, stat_clear_hits, stat_saturated);
    if (errors == 0 && stat_beats > 1000 && stat_killed > 10 && stat_held > 10 && stat_pair > 10 &&
        stat_same_id > 50 && stat_chain > 50 && stat_disjoint > 10 && stat_rd_errors > 50 && stat_wr_errors > 50 &&
        stat_both_errors > 0 && stat_clear_hits > 0 && stat_saturated > 0 &&
        stat_lines > 100 && stat_line_gaps > 10 && stat_line_held > 10 && stat_beat_before_apply > 0)
      $display("PASS tb_axi seed %0d", seed);
    else begin
      $display("FAIL tb_axi seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_axi: timeout");
    $fatal(1);
  end

endmodule
