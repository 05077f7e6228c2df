// Usage
//
//   Instantiate once, with bv_mem_pkg.sv compiled ahead of it. The image lives
//   in bv_mem_pkg, so the walker, core and reference models see the same bytes.
//
//   Parameters  PA_W (48), MEM_BASE (0x8000_0000), MEM_BYTES (2 GiB).
//   Ports       clk, rst and the slave side of the top's AXI4 port under the
//               s_axi_ prefix, with the master's signal names and widths.
//
//   Plusargs    +seed=N            random stream
//               +l2_image=FILE     hex image loaded at time 0 (objcopy -O verilog)
//               +l2_dump=FILE      image written at the end of simulation
//               +l2_fixed=N        fixed mode, N cycles from AR to first R
//               +l2_lat_min=N      random mode read and write latency bounds
//               +l2_lat_max=N
//               +l2_stall=P        percent of cycles each channel stalls
//               +l2_no_interleave  no R beat interleaving across IDs
//               +l2_decerr_ok      out-of-range accesses get DECERR quietly
//               +l2_slow_lines=A,B slow lines (hex addresses), every access
//               +l2_slow_read=N    extra cycles before the first R beat
//               +l2_slow_write=N   extra cycles before the B response
//               +l2_hold_write=A,B the first write to the beat of each listed
//                                  address waits +l2_hold_cycles=N more
//                                  cycles (default 400); list an address
//                                  twice to hold two writes to its beat
//               +l2_error_permille=P  SLVERR or DECERR on P per mille of
//               +l2_error_reads=P     reads and writes, or on reads or
//               +l2_error_writes=P    writes only (default none)
//               +l2_range=B,S      a further memory window (hex base, size)
//
//   Tasks       set_fixed(lat), set_random(lat_min, lat_max, stall),
//               delay_line(addr, cycles), slow_line(addr, read, write),
//               write_byte, read_byte, load_image, dump_image, report.
//
//   Errors      Every transaction answered with SLVERR or DECERR, injected or
//               out of range, is logged in error_log when its last R beat or
//               its B response is handed over, stamped with that clock edge.
//               An injected error changes only the response: reads return the
//               memory data, and writes are performed.
//
//   A read samples memory when its AR is accepted. W beats may be taken ahead
//   of their AW and are paired with addresses in the order both arrive. A
//   write reaches memory when its B response is first presented. Reset
//   abandons every transaction. Writes of one AXI ID are performed in issue
//   order, and in random mode writes of different IDs in any order.
module bv_l2_model #(
    parameter PA_W = 48,
    parameter longint unsigned MEM_BASE = 64'h8000_0000,
    parameter longint unsigned MEM_BYTES = 64'h8000_0000
) (
    input wire clk,
    input wire rst,

    // READ ADDRESS
    input  wire            s_axi_arvalid,
    output reg             s_axi_arready,
    input  wire [     5:0] s_axi_arid,
    input  wire [PA_W-1:0] s_axi_araddr,
    input  wire [     7:0] s_axi_arlen,
    input  wire [     2:0] s_axi_arsize,
    input  wire [     1:0] s_axi_arburst,
    input  wire            s_axi_arlock,
    input  wire [     3:0] s_axi_arcache,
    input  wire [     2:0] s_axi_arprot,
    input  wire [     3:0] s_axi_arqos,

    // READ DATA
    output reg          s_axi_rvalid,
    input  wire         s_axi_rready,
    output reg  [  5:0] s_axi_rid,
    output reg  [255:0] s_axi_rdata,
    output reg  [  1:0] s_axi_rresp,
    output reg          s_axi_rlast,

    // WRITE ADDRESS
    input  wire            s_axi_awvalid,
    output reg             s_axi_awready,
    input  wire [     3:0] s_axi_awid,
    input  wire [PA_W-1:0] s_axi_awaddr,
    input  wire [     7:0] s_axi_awlen,
    input  wire [     2:0] s_axi_awsize,
    input  wire [     1:0] s_axi_awburst,
    input  wire            s_axi_awlock,
    input  wire [     3:0] s_axi_awcache,
    input  wire [     2:0] s_axi_awprot,
    input  wire [     3:0] s_axi_awqos,

    // WRITE DATA AND RESPONSE
    input  wire         s_axi_wvalid,
    output reg          s_axi_wready,
    input  wire [255:0] s_axi_wdata,
    input  wire [ 31:0] s_axi_wstrb,
    input  wire         s_axi_wlast,
    output reg          s_axi_bvalid,
    input  wire         s_axi_bready,
    output reg  [  3:0] s_axi_bid,
    output reg  [  1:0] s_axi_bresp
);

  import bv_mem_pkg::*;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam int W_BEATS_AHEAD = 8;  // W beats taken before their AW

  typedef struct packed {
    bit [5:0]   id;
    bit [63:0]  addr;
    bit [1:0]   beats;
    bit [1:0]   sent;
    bit [63:0]  due;
    bit [511:0] data;
    bit [3:0]   resp;  // per beat
  } read_t;

  typedef struct packed {
    bit [3:0]  id;
    bit [63:0] addr;
    bit [1:0]  beats;
  } write_addr_t;

  typedef struct {
    time             stamp;  // clock edge of the last handshake
    bit              write;
    longint unsigned addr;
    bit [1:0]        resp;
  } error_t;

  typedef struct packed {
    bit [255:0] data;
    bit [31:0]  strobes;
    bit         last;
  } write_beat_t;

  typedef struct packed {
    bit [3:0]   id;
    bit [63:0]  addr;
    bit [1:0]   beats;
    bit [63:0]  due;
    bit [511:0] data;
    bit [63:0]  strobes;
    bit [1:0]   resp;
  } write_t;

  // SETTINGS
  bit              fixed_mode = 1'b0;
  int unsigned     fixed_latency = 20;
  int unsigned     latency_min = 1;
  int unsigned     latency_max = 60;
  int unsigned     stall_percent = 25;
  bit              interleave = 1'b1;
  bit              decerr_ok = 1'b0;
  string           dump_path = "";
  longint unsigned rng_state;
  int              line_delay                                                [longint unsigned];
  int              slow_read                                                 [longint unsigned];
  int              slow_write                                                [longint unsigned];
  int              hold_beats                                                [longint unsigned];
  int unsigned     hold_cycles = 400;
  int unsigned     error_read_permille = 0;
  int unsigned     error_write_permille = 0;

  // STATE
  longint unsigned cycle = 0;
  read_t           reads                                                     [$];
  write_addr_t     write_addrs                                               [$];
  write_beat_t     write_beats                                               [$];
  write_t          writes                                                    [$];
  int              read_current = -1;  // burst being returned, no interleave
  int              write_current = -1;  // write whose B is presented
  error_t          error_log                                                 [$];

  // STATISTICS
  longint unsigned stat_reads = 0;
  longint unsigned stat_read_beats = 0;
  longint unsigned stat_writes = 0;
  longint unsigned stat_write_beats = 0;
  longint unsigned stat_errors = 0;
  longint unsigned stat_injected_reads = 0;
  longint unsigned stat_injected_writes = 0;
  longint unsigned stat_held_writes = 0;
  int              stat_max_reads = 0;

  // RANDOM STREAM
  function automatic int unsigned random_below(int unsigned bound);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return bound == 0 ? 0 : int'(rng_state % bound);
  endfunction

  function automatic bit stall_now();
    return !fixed_mode && random_below(100) < stall_percent;
  endfunction

  function automatic int unsigned latency();
    if (fixed_mode) return fixed_latency;
    return latency_min + random_below(latency_max - latency_min + 1);
  endfunction

  // CONTROL TASKS
  task automatic set_fixed(int unsigned lat);
    fixed_mode = 1'b1;
    fixed_latency = lat < 1 ? 1 : lat;
  endtask

  task automatic set_random(int unsigned lat_min, int unsigned lat_max, int unsigned stall);
    fixed_mode = 1'b0;
    latency_min = lat_min < 1 ? 1 : lat_min;
    latency_max = lat_max < latency_min ? latency_min : lat_max;
    stall_percent = stall > 95 ? 95 : stall;
  endtask

  // The next read that touches this line waits the extra cycles.
  task automatic delay_line(longint unsigned addr, int cycles);
    line_delay[addr>>6] = cycles;
  endtask

  // Every later access to this line waits the extra cycles, reset or not.
  task automatic slow_line(longint unsigned addr, int read_cycles, int write_cycles);
    slow_read[addr>>6]  = read_cycles;
    slow_write[addr>>6] = write_cycles;
  endtask

  function automatic int slow_cycles(bit read_side, longint unsigned addr, int beats);
    int extra = 0;
    for (int b = 0; b < beats; b++) begin
      longint unsigned line = (addr + 32 * b) >> 6;
      if (read_side && slow_read.exists(line) && slow_read[line] > extra) extra = slow_read[line];
      if (!read_side && slow_write.exists(line) && slow_write[line] > extra)
        extra = slow_write[line];
    end
    return extra;
  endfunction

  // The next write to the beat of this address waits the extra cycles.
  task automatic hold_write(longint unsigned addr);
    longint unsigned beat = addr >> 5;
    if (hold_beats.exists(beat)) hold_beats[beat]++;
    else hold_beats[beat] = 1;
  endtask

  function automatic int hold_extra(longint unsigned addr, int beats);
    for (int b = 0; b < beats; b++) begin
      longint unsigned beat = (addr >> 5) + b;
      if (hold_beats.exists(beat)) begin
        if (--hold_beats[beat] == 0) hold_beats.delete(beat);
        stat_held_writes++;
        return hold_cycles;
      end
    end
    return 0;
  endfunction

  function automatic bit [1:0] injected(int unsigned permille);
    if (permille == 0 || random_below(1000) >= permille) return RESP_OKAY;
    return random_below(2) == 0 ? RESP_SLVERR : RESP_DECERR;
  endfunction

  task automatic write_byte(longint unsigned addr, bit [7:0] data);
    mem_write_byte(addr, data);
  endtask

  function automatic bit [7:0] read_byte(longint unsigned addr);
    return mem_read_byte(addr);
  endfunction

  task automatic load_image(string path);
    int loaded = mem_load_hex(path);
    if (loaded < 0) $error("l2: cannot read image %s", path);
    else $display("l2: %0d bytes loaded from %s", loaded, path);
  endtask

  task automatic dump_image(string path);
    mem_dump_hex(path);
  endtask

  task automatic report();
    $display("l2: %0d reads (%0d beats), %0d writes (%0d beats)", stat_reads, stat_read_beats,
             stat_writes, stat_write_beats);
    $display("l2: %0d out-of-range accesses, %0d reads in flight at most", stat_errors,
             stat_max_reads);
    $display("l2: %0d read and %0d write error responses injected, %0d writes held",
             stat_injected_reads, stat_injected_writes, stat_held_writes);
  endtask

  // START-UP
  // Hex numbers of a plusarg, split at any other character
  function automatic void parse_hex_list(string list, ref longint unsigned values[$]);
    longint unsigned value = 0;
    bit digits = 1'b0;
    for (int i = 0; i <= list.len(); i++) begin
      int digit = i < list.len() ? hex_digit(list.getc(i)) : -1;
      if (digit >= 0) begin
        value  = (value << 4) | longint'(digit);
        digits = 1'b1;
      end else begin
        if (digits) values.push_back(value);
        value  = 0;
        digits = 1'b0;
      end
    end
  endfunction

  task automatic parse_slow_lines(string list, int read_cycles, int write_cycles);
    longint unsigned addrs[$];
    parse_hex_list(list, addrs);
    foreach (addrs[i]) slow_line(addrs[i], read_cycles, write_cycles);
  endtask

  initial begin
    int    value;
    string path;

    s_axi_arready = 1'b0;
    s_axi_awready = 1'b0;
    s_axi_wready  = 1'b0;
    s_axi_rvalid  = 1'b0;
    s_axi_rlast   = 1'b0;
    s_axi_bvalid  = 1'b0;
    mem_set_range(MEM_BASE, MEM_BYTES);
    rng_state = 64'h9e37_79b9_7f4a_7c15;
    if ($value$plusargs("seed=%d", value)) rng_state = rng_state ^ (64'(value) * 64'h2545_f491);
    if ($value$plusargs("l2_fixed=%d", value)) set_fixed(value);
    if ($value$plusargs("l2_lat_min=%d", value)) latency_min = value < 1 ? 1 : value;
    if ($value$plusargs("l2_lat_max=%d", value)) latency_max = value;
    if (latency_max < latency_min) latency_max = latency_min;
    if ($value$plusargs("l2_stall=%d", value)) stall_percent = value > 95 ? 95 : value;
    if ($test$plusargs("l2_no_interleave")) interleave = 1'b0;
    if ($test$plusargs("l2_decerr_ok")) decerr_ok = 1'b1;
    void'($value$plusargs("l2_dump=%s", dump_path));
    if ($value$plusargs("l2_slow_lines=%s", path)) begin
      int read_cycles;
      int write_cycles;
      if (!$value$plusargs("l2_slow_read=%d", read_cycles)) read_cycles = 0;
      if (!$value$plusargs("l2_slow_write=%d", write_cycles)) write_cycles = 0;
      parse_slow_lines(path, read_cycles, write_cycles);
    end
    if ($value$plusargs("l2_hold_cycles=%d", value)) hold_cycles = value;
    if ($value$plusargs("l2_hold_write=%s", path)) begin
      longint unsigned addrs[$];
      parse_hex_list(path, addrs);
      foreach (addrs[i]) hold_write(addrs[i]);
    end
    if ($value$plusargs("l2_error_permille=%d", value)) begin
      error_read_permille  = value;
      error_write_permille = value;
    end
    if ($value$plusargs("l2_error_reads=%d", value)) error_read_permille = value;
    if ($value$plusargs("l2_error_writes=%d", value)) error_write_permille = value;
    if ($value$plusargs("l2_range=%s", path)) begin
      longint unsigned values[$];
      parse_hex_list(path, values);
      for (int i = 0; i + 1 < values.size(); i += 2) mem_add_range(values[i], values[i+1]);
    end
    if ($value$plusargs("l2_image=%s", path)) load_image(path);
  end

  final begin
    if (dump_path != "") mem_dump_hex(dump_path);
  end

  // CHECKS ON RECEIVED REQUESTS
  function automatic bit legal_request(string channel, bit [63:0] addr, bit [7:0] len,
                                       bit [2:0] size, bit [1:0] burst);
    bit legal = 1'b1;
    if (burst != BURST_INCR) begin
      $error("l2: %s burst type %0d is not INCR", channel, burst);
      legal = 1'b0;
    end
    if (size != 3'd5) begin
      $error("l2: %s size %0d is not 32 bytes", channel, size);
      legal = 1'b0;
    end
    if (len > 1) begin
      $error("l2: %s length %0d beats, at most 2 allowed", channel, len + 1);
      legal = 1'b0;
    end
    if (len == 0 && addr[4:0] != 0 || len == 1 && addr[5:0] != 0) begin
      $error("l2: %s address %h not aligned to its burst", channel, addr);
      legal = 1'b0;
    end
    return legal;
  endfunction

  function automatic bit [1:0] range_response(string channel, bit [63:0] addr, int beats);
    if (mem_in_range(addr, 32 * beats)) return RESP_OKAY;
    stat_errors++;
    if (!decerr_ok) $error("l2: %s address %h outside memory", channel, addr);
    return RESP_DECERR;
  endfunction

  // READ ADDRESS
  task automatic accept_read();
    read_t read;
    longint unsigned line;

    read.id    = s_axi_arid;
    read.addr  = 64'(s_axi_araddr);
    read.beats = s_axi_arlen == 0 ? 2'd1 : 2'd2;
    read.sent  = 0;
    read.due   = cycle + latency();
    read.data  = 0;
    void'(legal_request("AR", read.addr, s_axi_arlen, s_axi_arsize, s_axi_arburst));
    read.resp = 0;
    if (range_response("AR", read.addr, read.beats) != RESP_OKAY) begin
      read.resp = {RESP_DECERR, RESP_DECERR};
    end else begin
      for (int b = 0; b < read.beats; b++) begin
        read.data[256*b+:256] = mem_read_beat(read.addr + 32 * b);
        read.resp[2*b+:2] = injected(error_read_permille);
      end
      if (read.resp != 0) stat_injected_reads++;
    end

    line = read.addr >> 6;
    if (line_delay.exists(line)) begin
      read.due += line_delay[line];
      line_delay.delete(line);
    end
    read.due += slow_cycles(1, read.addr, read.beats);
    reads.push_back(read);
    stat_reads++;
    if (reads.size() > stat_max_reads) stat_max_reads = reads.size();
  endtask

  // READ DATA SELECTION
  function automatic bit read_eligible(int index);
    if (reads[index].due > cycle) return 1'b0;
    for (int i = 0; i < index; i++) if (reads[i].id == reads[index].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int pick_read();
    int candidates[$];
    if (read_current >= 0) return read_current;
    if (fixed_mode) return reads.size() > 0 && read_eligible(0) ? 0 : -1;
    for (int i = 0; i < reads.size(); i++) if (read_eligible(i)) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[random_below(candidates.size())];
  endfunction

  task automatic present_read(int index);
    read_t read = reads[index];
    s_axi_rvalid <= 1'b1;
    s_axi_rid    <= read.id;
    s_axi_rdata  <= read.data[256*read.sent+:256];
    s_axi_rresp  <= read.resp[2*read.sent+:2];
    s_axi_rlast  <= read.sent + 1 == read.beats;
  endtask

  // WRITE MATCHING
  task automatic match_writes();
    while (write_addrs.size() > 0 && write_beats.size() >= write_addrs[0].beats) begin
      write_addr_t request = write_addrs.pop_front();
      write_t write;
      write.id      = request.id;
      write.addr    = request.addr;
      write.beats   = request.beats;
      write.due     = cycle + latency() + slow_cycles(0, request.addr, request.beats) +
          hold_extra(request.addr, request.beats);
      write.data    = 0;
      write.strobes = 0;
      for (int b = 0; b < request.beats; b++) begin
        write_beat_t beat = write_beats.pop_front();
        if (beat.last != (b + 1 == request.beats))
          $error(
              "l2: WLAST %0d on beat %0d of a %0d-beat write (AW id %0d, address %h)",
              beat.last,
              b,
              request.beats,
              request.id,
              request.addr
          );
        write.data[256*b+:256]  = beat.data;
        write.strobes[32*b+:32] = beat.strobes;
      end
      write.resp = range_response("AW", write.addr, write.beats);
      if (write.resp == RESP_OKAY) begin
        write.resp = injected(error_write_permille);
        if (write.resp != RESP_OKAY) stat_injected_writes++;
      end
      writes.push_back(write);
      stat_writes++;
    end
  endtask

  function automatic bit write_eligible(int index);
    if (writes[index].due > cycle) return 1'b0;
    for (int i = 0; i < index; i++) if (writes[i].id == writes[index].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int pick_write();
    int candidates[$];
    if (fixed_mode) return writes.size() > 0 && write_eligible(0) ? 0 : -1;
    for (int i = 0; i < writes.size(); i++) if (write_eligible(i)) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[random_below(candidates.size())];
  endfunction

  task automatic commit_write(int index);
    write_t write = writes[index];
    if (mem_in_range(write.addr, 32 * write.beats))
      for (int b = 0; b < write.beats; b++)
        mem_write_beat(write.addr + 32 * b, write.data[256*b+:256], write.strobes[32*b+:32]);
    s_axi_bvalid <= 1'b1;
    s_axi_bid    <= write.id;
    s_axi_bresp  <= write.resp;
  endtask

  task automatic log_error(bit write, longint unsigned addr, bit [1:0] resp);
    error_t entry;
    entry.stamp = $time;
    entry.write = write;
    entry.addr  = addr;
    entry.resp  = resp;
    error_log.push_back(entry);
  endtask

  // CLOCKED BEHAVIOUR
  always @(posedge clk) begin
    if (rst) begin
      reads.delete();
      error_log.delete();
      write_addrs.delete();
      write_beats.delete();
      writes.delete();
      read_current  = -1;
      write_current = -1;
      s_axi_arready <= 1'b0;
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_rvalid  <= 1'b0;
      s_axi_rid     <= 0;
      s_axi_rdata   <= 0;
      s_axi_rresp   <= 0;
      s_axi_rlast   <= 1'b0;
      s_axi_bvalid  <= 1'b0;
      s_axi_bid     <= 0;
      s_axi_bresp   <= 0;
    end else begin
      int index;

      // requests accepted this cycle
      if (s_axi_arvalid && s_axi_arready) accept_read();
      if (s_axi_awvalid && s_axi_awready) begin
        write_addr_t request;
        request.id    = s_axi_awid;
        request.addr  = 64'(s_axi_awaddr);
        request.beats = s_axi_awlen == 0 ? 2'd1 : 2'd2;
        void'(legal_request("AW", request.addr, s_axi_awlen, s_axi_awsize, s_axi_awburst));
        write_addrs.push_back(request);
      end
      if (s_axi_wvalid && s_axi_wready) begin
        write_beat_t beat;
        beat.data    = s_axi_wdata;
        beat.strobes = s_axi_wstrb;
        beat.last    = s_axi_wlast;
        write_beats.push_back(beat);
        stat_write_beats++;
      end
      match_writes();

      // read beat handed over
      if (s_axi_rvalid && s_axi_rready) begin
        stat_read_beats++;
        index = 0;
        for (int i = 0; i < reads.size(); i++) begin
          if (reads[i].id == s_axi_rid && reads[i].sent < reads[i].beats) begin
            index = i;
            break;
          end
        end
        reads[index].sent++;
        if (reads[index].sent == reads[index].beats) begin
          if (reads[index].resp != 0)
            log_error(1'b0, reads[index].addr,
                      reads[index].resp[1:0] != 0 ? reads[index].resp[1:0] : reads[index].resp[3:2]);
          reads.delete(index);
          read_current = -1;
        end else if (!interleave || fixed_mode) begin
          read_current = index;
        end
      end

      // write response handed over
      if (s_axi_bvalid && s_axi_bready) begin
        if (s_axi_bresp != RESP_OKAY) log_error(1'b1, writes[write_current].addr, s_axi_bresp);
        writes.delete(write_current);
        write_current = -1;
      end

      cycle++;

      // next cycle's outputs
      s_axi_arready <= !stall_now();
      s_axi_awready <= !stall_now();
      s_axi_wready  <= write_beats.size() < W_BEATS_AHEAD && !stall_now();

      if (!s_axi_rvalid || s_axi_rready) begin
        s_axi_rvalid <= 1'b0;
        s_axi_rlast  <= 1'b0;
        index = pick_read();
        if (index >= 0 && !stall_now()) present_read(index);
      end

      if (!s_axi_bvalid || s_axi_bready) begin
        s_axi_bvalid <= 1'b0;
        index = pick_write();
        if (index >= 0 && !stall_now()) begin
          write_current = index;
          commit_write(index);
        end
      end
    end
  end

endmodule
