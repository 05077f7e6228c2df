module bv_core_model #(
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst,

    // INSTRUCTION PORT
    output reg              m_insn_valid,
    input  wire             m_insn_ready,
    output reg  [     31:0] m_insn_bits,
    output reg  [TAG_W-1:0] m_insn_tag,
    output reg  [     63:0] m_insn_rs1,
    output reg  [     63:0] m_insn_rs2,
    output reg  [     63:0] m_insn_frs1,
    output reg  [      2:0] m_insn_frm,
    output reg  [      1:0] m_insn_vxrm,
    output reg  [     10:0] m_insn_vstart,
    output reg  [      1:0] m_insn_priv,
    output reg              m_insn_sum,
    output reg              m_insn_mxr,

    // STATUS, RESULT, RETIRE, KILL, DONE
    input  wire             s_status_valid,
    output reg              s_status_ready,
    input  wire [TAG_W-1:0] s_status_tag,
    input  wire             s_status_trap,
    input  wire [      4:0] s_status_cause,
    input  wire [     63:0] s_status_tval,
    input  wire [     10:0] s_status_vstart,
    input  wire             s_status_vl_valid,
    input  wire [     10:0] s_status_vl,

    input wire             s_result_valid,
    input wire [TAG_W-1:0] s_result_tag,
    input wire             s_result_fp,
    input wire [     63:0] s_result_data,
    input wire             s_result_vcfg,
    input wire [     10:0] s_result_vl,
    input wire [     63:0] s_result_vtype,

    output reg m_retire_valid,
    output reg m_kill,

    input wire             s_done_valid,
    input wire [TAG_W-1:0] s_done_tag,
    input wire [      4:0] s_done_fflags,
    input wire             s_done_vxsat,

    input wire idle,

    // FLUSH
    output reg  m_flush_valid,
    input  wire m_flush_ready,

    // TESTBENCH
    output reg     [  63:0] satp,
    output reg     [1023:0] insn_mask,  // v0 before the offered instruction
    output reg     [8191:0] insn_index,  // vs2 to vs2 + 7 before an offered indexed access
    output reg              finished,
    output int              errors,
    output longint          cycle
);

  // TRACE RECORDS
  typedef struct {
    int          seq;
    bit [63:0]   pc;
    bit [31:0]   bits;
    bit [63:0]   rs1;
    bit [63:0]   rs2;
    bit [63:0]   frs1;
    bit [2:0]    frm;
    bit [1:0]    vxrm;
    bit [10:0]   vstart;
    bit [1:0]    priv;
    bit          sum;
    bit          mxr;
    bit [1:0]    mem;
    bit          trap;
    bit [4:0]    cause;
    bit [63:0]   tval;
    bit [10:0]   trap_vstart;
    bit          vl_valid;
    bit [10:0]   new_vl;
    bit [1:0]    result;
    bit          result_known;
    bit [63:0]   result_data;
    bit [10:0]   result_vl;
    bit [63:0]   result_vtype;
    bit [4:0]    fflags_before;
    bit [4:0]    fflags_after;
    bit          vxsat_before;
    bit          vxsat_after;
    bit [1023:0] mask;
    int          write_first;
    int          write_count;
    bit [63:0]   vtype;       // in force when the instruction was sent
    bit [10:0]   vl;
    bit          vd_written;  // Spike wrote vd before this instruction
  } insn_t;

  // Vector register written by an instruction, as Spike logged it
  typedef struct {
    int          vreg;
    bit [1023:0] value;
  } vreg_write_t;

  // Retirement in the order the unit took it, for the register write check
  typedef struct {
    int     insn;
    bit     trapped;
    longint sent_cycle;
  } retire_event_t;

  typedef enum {
    REC_INSN,
    REC_STORE,
    REC_LOAD,
    REC_FLUSH
  } record_kind_t;

  typedef struct {
    record_kind_t kind;
    int           index;
    bit [63:0]    addr;
    int           bytes;
    bit [63:0]    data;
  } record_t;

  // Instructions sent and not yet done
  typedef struct {
    int             record;
    int             insn;
    bit [TAG_W-1:0] tag;
    longint         sent_cycle;
    longint         status_cycle;
    bit             reported;
    bit             trapped;
    bit             result_seen;
    bit             wrong_path;    // sent behind a trap, always killed
    bit             alone;         // accepted by an idle unit with nothing in flight
  } flight_t;

  localparam int RESULT_F = 2;
  localparam int RESULT_VCFG = 3;
  localparam int IN_FLIGHT_MAX = 64;
  localparam int BATCH_QUIET = 32;  // cycles without a status that close a batch

  insn_t insns[$];
  vreg_write_t vreg_writes[$];
  record_t records[$];
  retire_event_t retire_events[$];
  int done_events;
  bit [1023:0] final_vreg[32];
  bit [255:0] ambiguous_bytes[longint unsigned];  // values an unordered scatter may leave
  int final_count;

  flight_t unretired[$];
  flight_t retired[$];

  // PLUSARGS
  string program_path;
  int seed = 1;
  int kill_permille = 0;
  int status_stall = 20;
  int retire_stall = 20;
  int send_gap = 10;
  int watchdog_limit = 20000;
  bit verbose = 1'b0;
  bit serial = 1'b0;
  int wrong_path_max = 0;
  bit fall_through = 1'b0;  // the wrong path leaves out the resumed copy of a trap
  int retire_batch = 0;
  bit early_stores = 1'b0;
  bit idle_after_store = 1'b0;
  int trap_hold = 0;

  // STATE
  int next_record;
  bit [TAG_W-1:0] next_tag;
  bit trap_retired;
  bit flushing;
  bit flush_killed;
  longint last_progress;
  longint kill_cycle;
  bit kill_watch;
  int kill_to_ready_max;
  int kill_count;
  int retire_count;
  int retire_at_kill;  // random kills wait for a retire, so the program advances
  int result_count;
  int done_count;
  int trap_count;
  int scalar_then_load;  // vector loads sent right after a scalar store to their line
  int scalar_loads;
  int ambiguous_taken;
  int load_after_store;  // scalar loads that waited for a vector store's done report
  bit load_blocked;
  int wrong_record;  // next record to send down the wrong path
  int wrong_sent;
  int wrong_offer_record;
  bit offer_wrong;  // the instruction on offer is on the wrong path
  int wrong_path_count;
  int unsigned rng_state;
  bit batch_retiring;  // retiring a held batch, one a cycle
  longint last_status;
  int batch_kills;  // kills that ended a batch behind unfinished retired work
  int batch_retired_max;  // retired instructions awaiting done at such a kill
  int stores_before_drain;  // scalar stores performed while a vector store drained
  bit kill_requested;  // a directed kill from the testbench

  // Worst latency per measured class
  int measure_max[string];

  // Done latency of each old-destination class, first instance and later ones
  bit old_dest_check = 1'b0;
  int old_dest_first[string];
  int old_dest_first_insn[string];
  int old_dest_later_max[string];
  int old_dest_later_count[string];

  // vmv.x.s right behind the writer of its source, timed from the writer
  bit read_back_check = 1'b0;
  flight_t read_back_writer;  // last writer of part of its old destination
  bit read_back_writer_valid;
  longint read_back_start[int];  // by vmv.x.s instruction
  string read_back_name[int];
  int read_back_max[string];

  // RANDOM
  function automatic int unsigned random_below(int unsigned bound);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return bound == 0 ? 0 : rng_state % bound;
  endfunction

  function automatic bit chance_percent(int percent);
    return random_below(100) < percent;
  endfunction

  // ERRORS
  function automatic void fail(string message);
    errors++;
    $error("core: cycle %0d: %s", cycle, message);
  endfunction

  function automatic string describe(int insn);
    return $sformatf("seq %0d pc %h insn %h", insns[insn].seq, insns[insn].pc, insns[insn].bits);
  endfunction

  function automatic void fail_insn(int insn, string message);
    fail($sformatf("%s (%s)", message, describe(insn)));
  endfunction

  // TRACE LOADING
  // Index registers of indexed accesses, as Spike held them before each one
  bit [8191:0] index_groups[int];

  task automatic load_trace(string path);
    int    fd;
    string kind;
    int    count;
    insn_t insn;
    int    writes;
    bit [1023:0] value;
    int    vreg;
    bit [1023:0] v0 = '0;
    bit [1023:0] shadow[32] = '{default: '0};
    bit [63:0] vtype = 64'd1 << 63;
    bit [10:0] vl = '0;
    bit written[32] = '{default: 1'b0};

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open trace %s", path));
      return;
    end
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      case (kind)
        "V": begin
          count = $fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              insn.seq,
              insn.pc,
              insn.bits,
              insn.rs1,
              insn.rs2,
              insn.frs1,
              insn.frm,
              insn.vxrm,
              insn.vstart,
              insn.priv,
              insn.sum,
              insn.mxr,
              insn.mem,
              insn.trap,
              insn.cause,
              insn.tval,
              insn.trap_vstart,
              insn.vl_valid,
              insn.new_vl,
              insn.result,
              insn.result_known,
              insn.result_data,
              insn.result_vl,
              insn.result_vtype,
              insn.fflags_before,
              insn.fflags_after,
              insn.vxsat_before,
              insn.vxsat_after,
              writes
          );
          if (count != 29) fail($sformatf("malformed V record after seq %0d", insns.size()));
          insn.mask = v0;
          insn.vtype = vtype;
          insn.vl = vl;
          insn.vd_written = written[insn.bits[11:7]];
          if (insn.result == RESULT_VCFG && !insn.trap) begin
            vtype = insn.result_vtype;
            vl = insn.result_vl;
          end
          if (insn.vl_valid) vl = insn.new_vl;
          if ((insn.bits[6:0] == 7'h07 || insn.bits[6:0] == 7'h27) && insn.bits[26])
            for (int r = 0; r < 8; r++)
              if (insn.bits[24:20] + r < 32)
                index_groups[insns.size()][r*1024+:1024] = shadow[insn.bits[24:20]+r];
          insn.write_first = vreg_writes.size();
          insn.write_count = writes;
          records.push_back('{kind: REC_INSN, index: insns.size(), addr: 0, bytes: 0, data: 0
                            });
          insns.push_back(insn);
        end
        "W": begin
          void'($fscanf(fd, "%h %h", vreg, value));
          if (vreg == 0) v0 = value;
          if (vreg >= 0 && vreg < 32) begin
            shadow[vreg]  = value;
            written[vreg] = 1'b1;
          end
          vreg_writes.push_back('{vreg: vreg, value: value});
        end
        "S": begin
          record_t store;
          store.kind  = REC_STORE;
          store.index = 0;
          void'($fscanf(fd, "%h %h %h", store.addr, store.bytes, store.data));
          records.push_back(store);
        end
        "L": begin
          record_t load;
          load.kind  = REC_LOAD;
          load.index = 0;
          void'($fscanf(fd, "%h %h %h", load.addr, load.bytes, load.data));
          records.push_back(load);
        end
        "F": begin
          record_t flush;
          flush.kind  = REC_FLUSH;
          flush.index = 0;
          flush.bytes = 0;
          void'($fscanf(fd, "%h", flush.data));
          records.push_back(flush);
        end
        "R": begin
          void'($fscanf(fd, "%h %h", vreg, value));
          final_vreg[vreg] = value;
          final_count++;
        end
        "A": begin
          longint unsigned addr;
          bit [255:0] values;
          void'($fscanf(fd, "%h %h", addr, values));
          ambiguous_bytes[addr] = values;
        end
        "E": ;
        default: fail($sformatf("unknown trace record %s", kind));
      endcase
    end
    $fclose(fd);
    if (final_count != 32) fail($sformatf("trace %s holds %0d final registers", path, final_count));
    $display("core: %0d instructions, %0d records from %s", insns.size(), records.size(), path);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("kill_permille=%d", kill_permille));
    void'($value$plusargs("status_stall=%d", status_stall));
    void'($value$plusargs("retire_stall=%d", retire_stall));
    void'($value$plusargs("send_gap=%d", send_gap));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    verbose = $test$plusargs("core_verbose");
    serial  = $test$plusargs("serial");
    void'($value$plusargs("wrong_path=%d", wrong_path_max));
    fall_through = $test$plusargs("wrong_path_fall_through");
    void'($value$plusargs("retire_batch=%d", retire_batch));
    early_stores = $test$plusargs("early_scalar_stores");
    idle_after_store = $test$plusargs("idle_after_store");
    void'($value$plusargs("trap_hold=%d", trap_hold));
    old_dest_check = $test$plusargs("measure_old_dest");
    read_back_check = $test$plusargs("measure_read_back");
    rng_state = 32'h1234_5678 ^ (seed * 32'h9e37_79b9);
    if (rng_state == 0) rng_state = 1;
    if ($value$plusargs("program=%s", program_path)) load_trace({program_path, ".trace"});
    else fail("no +program=PATH given");
  end

  // MEASUREMENTS
  // Latency runs from acceptance on s_insn to m_result. vredsum has no scalar
  // result, so its latency runs to m_done, which also waits for the retire.
  // The second measure of each class starts at the status transfer instead,
  // which for these instructions follows decode. Issue from the queue is not
  // visible at the ports.
  function automatic string measure_class(bit [31:0] bits);
    bit [5:0] funct6 = bits[31:26];
    bit [2:0] funct3 = bits[14:12];
    bit [4:0] vs1 = bits[19:15];
    if (bits[6:0] != 7'b1010111) return "";
    if (funct3 == 3'b010 && funct6 == 6'b010000 && vs1 == 5'b00000) return "vmv_x_s";
    if (funct3 == 3'b010 && funct6 == 6'b010000 && vs1 == 5'b10000) return "vcpop_m";
    if (funct3 == 3'b010 && funct6 == 6'b010000 && vs1 == 5'b10001) return "vfirst_m";
    if (funct3 == 3'b010 && funct6 == 6'b000000) return "vredsum_vs";
    return "";
  endfunction

  // Permute operations that write part of the destination and keep the rest
  function automatic string old_dest_class(bit [31:0] bits);
    bit [5:0] funct6 = bits[31:26];
    bit [4:0] vs2 = bits[24:20];
    if (bits[6:0] != 7'b1010111) return "";
    case (bits[14:12])
      3'b010:
      case (funct6)
        6'b000000: return "vredsum_vs";
        6'b000001: return "vredand_vs";
        6'b000010: return "vredor_vs";
        6'b000011: return "vredxor_vs";
        6'b000100: return "vredminu_vs";
        6'b000101: return "vredmin_vs";
        6'b000110: return "vredmaxu_vs";
        6'b000111: return "vredmax_vs";
        6'b010100:
        case (bits[19:15])
          5'b00001: return "vmsbf_m";
          5'b00010: return "vmsof_m";
          5'b00011: return "vmsif_m";
          default:  return "";
        endcase
        default:   return "";
      endcase
      3'b000:
      case (funct6)
        6'b110000: return "vwredsumu_vs";
        6'b110001: return "vwredsum_vs";
        default:   return "";
      endcase
      3'b001:
      case (funct6)
        6'b000001: return "vfredusum_vs";
        6'b000011: return "vfredosum_vs";
        6'b000101: return "vfredmin_vs";
        6'b000111: return "vfredmax_vs";
        6'b110001: return "vfwredusum_vs";
        6'b110011: return "vfwredosum_vs";
        default:   return "";
      endcase
      3'b110:  return funct6 == 6'b010000 && vs2 == 0 ? "vmv_s_x" : "";
      3'b101:  return funct6 == 6'b010000 && vs2 == 0 ? "vfmv_s_f" : "";
      default: return "";
    endcase
  endfunction

  function automatic string vtype_name(bit [63:0] vtype);
    string lmul[8] = '{"m1", "m2", "m4", "m8", "", "mf8", "mf4", "mf2"};
    return $sformatf("e%0d_%s", 8 << vtype[5:3], lmul[vtype[2:0]]);
  endfunction

  // With +measure_old_dest the first instance of each class and vtype must
  // have a destination that reads as zero and every later one a written
  // destination. A later instance writes the same groups as the first and
  // done waits only for the writes, so it may not report done any later.
  function automatic void measure_old_dest(flight_t entry, longint latency);
    insn_t insn = insns[entry.insn];
    string name = old_dest_class(insn.bits);
    if (!old_dest_check || name == "" || insn.trap) return;
    name = {name, "_", vtype_name(insn.vtype)};
    if (!entry.alone) begin
      fail_insn(entry.insn, $sformatf("%s timed with other work in flight", name));
      return;
    end
    if (!old_dest_first.exists(name)) begin
      if (insn.vd_written)
        fail_insn(entry.insn, $sformatf("first %s is over a written destination", name));
      old_dest_first[name] = int'(latency);
      old_dest_first_insn[name] = entry.insn;
      old_dest_later_max[name] = 0;
      old_dest_later_count[name] = 0;
      return;
    end
    if (insn.bits != insns[old_dest_first_insn[name]].bits ||
        insn.vl != insns[old_dest_first_insn[name]].vl)
      fail_insn(entry.insn, $sformatf("%s differs from its first instance", name));
    if (!insn.vd_written)
      fail_insn(entry.insn, $sformatf("later %s is over a destination that reads as zero", name));
    old_dest_later_count[name]++;
    if (latency > old_dest_later_max[name]) old_dest_later_max[name] = int'(latency);
    if (latency > old_dest_first[name])
      fail_insn(entry.insn, $sformatf(
                "%s over a written destination done %0d cycles after acceptance, %0d over one that read as zero",
                name,
                latency,
                old_dest_first[name]
                ));
  endfunction

  // The writer must start alone over a written destination, and the vmv.x.s
  // must be the next record and read the writer's destination.
  function automatic void note_read_back(flight_t entry);
    insn_t insn = insns[entry.insn];
    insn_t writer;
    string name;
    if (!read_back_check || insn.trap) return;
    if (old_dest_class(insn.bits) != "") begin
      read_back_writer = entry;
      read_back_writer_valid = 1'b1;
      return;
    end
    if (measure_class(insn.bits) != "vmv_x_s" || !read_back_writer_valid ||
        entry.record != read_back_writer.record + 1)
      return;
    writer = insns[read_back_writer.insn];
    if (insn.bits[24:20] != writer.bits[11:7]) return;
    name = {old_dest_class(writer.bits), "_", vtype_name(writer.vtype)};
    if (!read_back_writer.alone)
      fail_insn(read_back_writer.insn, $sformatf("%s accepted with other work in flight", name));
    if (!writer.vd_written)
      fail_insn(read_back_writer.insn, $sformatf("%s over a destination that reads as zero", name));
    read_back_start[entry.insn] = read_back_writer.sent_cycle;
    read_back_name[entry.insn] = name;
  endfunction

  function automatic void time_read_back(flight_t entry);
    string name;
    int latency;
    if (!read_back_start.exists(entry.insn)) return;
    name = read_back_name[entry.insn];
    latency = int'(cycle - read_back_start[entry.insn]);
    read_back_start.delete(entry.insn);
    $display("core: cycle %0d vmv.x.s behind %s, %0d cycles from the writer's acceptance", cycle,
             name, latency);
    if (!read_back_max.exists(name) || latency > read_back_max[name]) read_back_max[name] = latency;
  endfunction

  function automatic void request_kill();
    kill_requested = 1'b1;
  endfunction

  function automatic void measure(string name, longint value);
    if (name == "") return;
    if (!measure_max.exists(name) || value > measure_max[name]) measure_max[name] = int'(value);
  endfunction

  // FLIGHT LOOKUP
  function automatic int find_unretired(bit [TAG_W-1:0] tag);
    foreach (unretired[i]) if (unretired[i].tag == tag) return i;
    return -1;
  endfunction

  function automatic int find_retired(bit [TAG_W-1:0] tag);
    foreach (retired[i]) if (retired[i].tag == tag) return i;
    return -1;
  endfunction

  function automatic int reported_run();
    foreach (unretired[i]) if (!unretired[i].reported || unretired[i].wrong_path) return i;
    return unretired.size();
  endfunction

  function automatic int oldest_unreported();
    foreach (unretired[i]) if (!unretired[i].reported) return i;
    return -1;
  endfunction

  // With +trap_hold the status of a trapping instruction waits until the
  // first instruction behind it that does not trap has been accepted for
  // trap_hold cycles. It is released when no such instruction can come.
  function automatic bit hold_trap_status();
    int slot = oldest_unreported();
    if (trap_hold == 0 || slot < 0 || !insns[unretired[slot].insn].trap) return 1'b0;
    for (int i = slot + 1; i < unretired.size(); i++)
      if (!insns[unretired[i].insn].trap) return cycle - unretired[i].sent_cycle < trap_hold;
    if (unretired.size() + retired.size() >= IN_FLIGHT_MAX) return 1'b0;
    return next_wrong_record() >= 0 ||
        (next_record < records.size() && records[next_record].kind == REC_INSN);
  endfunction

  function automatic bit memory_not_done();
    foreach (retired[i]) if (insns[retired[i].insn].mem != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit load_not_done();
    foreach (retired[i]) if (insns[retired[i].insn].mem == 1) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit store_not_done();
    foreach (retired[i]) if (insns[retired[i].insn].mem == 2) return 1'b1;
    foreach (unretired[i]) if (insns[unretired[i].insn].mem == 2) return 1'b1;
    return 1'b0;
  endfunction

  // STATUS CHECK
  task automatic take_status(bit in_kill_cycle);
    int    slot;
    int    insn;
    insn_t expected;
    string seen;

    if (!(s_status_valid && s_status_ready)) return;
    last_progress = cycle;
    last_status = cycle;
    if (in_kill_cycle) return;
    slot = oldest_unreported();
    if (slot < 0) begin
      fail($sformatf("status for tag %h with no instruction awaiting one", s_status_tag));
      return;
    end
    insn = unretired[slot].insn;
    expected = insns[insn];
    if (unretired[slot].wrong_path) begin
      unretired[slot].reported = 1'b1;
      unretired[slot].trapped  = s_status_trap;
      return;
    end
    if (s_status_tag != unretired[slot].tag)
      fail_insn(insn, $sformatf("status tag %h, expected %h", s_status_tag, unretired[slot].tag));
    unretired[slot].reported = 1'b1;
    unretired[slot].trapped = s_status_trap;
    unretired[slot].status_cycle = cycle;
    seen = $sformatf(
        "trap %0d cause %0d tval %h vstart %0d",
        s_status_trap,
        s_status_cause,
        s_status_tval,
        s_status_vstart
    );
    if (s_status_trap != expected.trap) begin
      fail_insn(insn, $sformatf("status %s, expected trap %0d", seen, expected.trap));
    end else if (expected.trap) begin
      if (s_status_cause != expected.cause || s_status_tval != expected.tval ||
          s_status_vstart != expected.trap_vstart)
        fail_insn(insn, $sformatf(
                  "status %s, expected cause %0d tval %h vstart %0d",
                  seen,
                  expected.cause,
                  expected.tval,
                  expected.trap_vstart
                  ));
      trap_count++;
    end
    if (s_status_vl_valid != expected.vl_valid ||
        (expected.vl_valid && s_status_vl != expected.new_vl))
      fail_insn(insn, $sformatf(
                "status vl_valid %0d vl %0d, expected %0d %0d",
                s_status_vl_valid,
                s_status_vl,
                expected.vl_valid,
                expected.new_vl
                ));
  endtask

  // RESULT CHECK
  function automatic void check_result(flight_t entry);
    insn_t expected = insns[entry.insn];
    result_count++;
    if (entry.result_seen) fail_insn(entry.insn, "second result");
    if (expected.result == 0) begin
      fail_insn(entry.insn, $sformatf("result %h for an instruction without one", s_result_data));
      return;
    end
    if (s_result_fp != (expected.result == RESULT_F) ||
        s_result_vcfg != (expected.result == RESULT_VCFG))
      fail_insn(entry.insn, $sformatf(
                "result kind fp %0d vcfg %0d, expected kind %0d",
                s_result_fp,
                s_result_vcfg,
                expected.result
                ));
    if (expected.result_known && s_result_data != expected.result_data)
      fail_insn(entry.insn, $sformatf("result %h, expected %h", s_result_data, expected.result_data
                ));
    if (expected.result == RESULT_VCFG &&
        (s_result_vl != expected.result_vl || s_result_vtype != expected.result_vtype))
      fail_insn(entry.insn, $sformatf(
                "vl %0d vtype %h, expected %0d %h",
                s_result_vl,
                s_result_vtype,
                expected.result_vl,
                expected.result_vtype
                ));
    if (measure_class(expected.bits) != "vredsum_vs") begin
      measure(measure_class(expected.bits), cycle - entry.sent_cycle);
      if (entry.reported && measure_class(expected.bits) != "")
        measure({measure_class(expected.bits), "_from_status"}, cycle - entry.status_cycle);
    end
    time_read_back(entry);
  endfunction

  task automatic take_result(bit in_kill_cycle);
    int slot;
    if (!s_result_valid) return;
    last_progress = cycle;
    slot = find_retired(s_result_tag);
    if (slot >= 0) begin
      check_result(retired[slot]);
      retired[slot].result_seen = 1'b1;
      return;
    end
    slot = find_unretired(s_result_tag);

    // a retire in the kill cycle takes effect first, so its result still counts
    if (in_kill_cycle && !(slot == 0 && m_retire_valid)) return;
    if (slot >= 0 && unretired[slot].wrong_path) return;
    if (slot >= 0) begin
      check_result(unretired[slot]);
      unretired[slot].result_seen = 1'b1;
    end else fail($sformatf("result for tag %h, which is not in flight", s_result_tag));
  endtask

  // DONE CHECK
  task automatic take_done();
    insn_t   expected;
    flight_t entry;
    if (!s_done_valid) return;
    last_progress = cycle;
    if (retired.size() == 0) begin
      fail($sformatf("done for tag %h with no retired instruction outstanding", s_done_tag));
      return;
    end
    entry = retired.pop_front();
    expected = insns[entry.insn];
    done_count++;
    done_events++;
    if (s_done_tag != entry.tag)
      fail_insn(entry.insn, $sformatf("done tag %h, expected %h", s_done_tag, entry.tag));
    if ((s_done_fflags & ~expected.fflags_after) != 0 ||
        (expected.fflags_before | s_done_fflags) != expected.fflags_after)
      fail_insn(entry.insn, $sformatf(
                "fflags %b, Spike went from %b to %b",
                s_done_fflags,
                expected.fflags_before,
                expected.fflags_after
                ));
    if ((s_done_vxsat && !expected.vxsat_after) ||
        (expected.vxsat_before | s_done_vxsat) != expected.vxsat_after)
      fail_insn(entry.insn, $sformatf(
                "vxsat %b, Spike went from %b to %b",
                s_done_vxsat,
                expected.vxsat_before,
                expected.vxsat_after
                ));
    if (expected.result != 0 && !expected.trap && !entry.result_seen)
      fail_insn(entry.insn, "done before the result");
    if (measure_class(expected.bits) == "vredsum_vs") begin
      measure("vredsum_vs", cycle - entry.sent_cycle);
      measure("vredsum_vs_from_status", cycle - entry.status_cycle);
    end
    measure_old_dest(entry, cycle - entry.sent_cycle);
  endtask

  // RETIRE AND KILL
  task automatic apply_retire();
    flight_t entry;
    if (!m_retire_valid) return;
    entry = unretired.pop_front();
    retire_count++;
    if (entry.trapped) trap_retired = 1'b1;
    retired.push_back(entry);
    retire_events.push_back('{insn: entry.insn, trapped: entry.trapped, sent_cycle: entry.sent_cycle});
  endtask

  task automatic apply_kill();
    if (!m_kill) return;
    if (verbose) $display("core: cycle %0d kill with %0d unretired", cycle, unretired.size());
    kill_count++;
    retire_at_kill = retire_count;
    kill_cycle = cycle;
    kill_watch = 1'b1;
    batch_retiring = 1'b0;
    if (unretired.size() > 0) next_record = unretired[0].record;
    unretired.delete();
    trap_retired = 1'b0;
    if (flushing) flush_killed = 1'b1;
  endtask

  // SENDING
  // In serial mode an instruction waits for an idle unit unless it directly
  // follows a vector memory access, which then stays in flight ahead of it.
  function automatic bit follows_memory(int record);
    if (record == 0 || records[record-1].kind != REC_INSN) return 1'b0;
    return insns[records[record-1].index].mem != 0;
  endfunction

  function automatic bit take_send();
    flight_t entry;
    if (!(m_insn_valid && m_insn_ready)) return 1'b0;
    last_progress      = cycle;
    entry.record       = next_record;
    entry.insn         = records[offer_wrong?wrong_offer_record : next_record].index;
    entry.wrong_path   = offer_wrong;
    entry.tag          = m_insn_tag;
    entry.sent_cycle   = cycle;
    entry.status_cycle = 0;
    entry.reported     = 1'b0;
    entry.trapped      = 1'b0;
    entry.result_seen  = 1'b0;
    entry.alone        = unretired.size() == 0 && retired.size() == 0 && idle;
    unretired.push_back(entry);
    next_tag++;
    if (verbose)
      $display(
          "core: cycle %0d sent tag %h %s%s",
          cycle,
          entry.tag,
          describe(
              entry.insn
          ),
          offer_wrong ? " on the wrong path" : ""
      );
    if (offer_wrong) begin
      wrong_record = wrong_offer_record + 1;
      wrong_sent++;
      wrong_path_count++;
      return 1'b1;
    end
    if (insns[entry.insn].mem == 1 && next_record > 0 && records[next_record-1].kind == REC_STORE &&
        records[next_record-1].addr >> 6 == insns[entry.insn].rs1 >> 6)
      scalar_then_load++;
    note_read_back(entry);
    next_record++;
    if (insns[entry.insn].trap) begin
      wrong_record = next_record;
      wrong_sent   = 0;

      // A core that has not yet seen the trap runs on to the next instruction, so the copy
      // that the handler resumes goes only down the real path after the kill.
      if (fall_through) begin
        int record = next_record;
        while (record < records.size() && records[record].kind != REC_INSN) record++;
        if (record < records.size() && insns[records[record].index].pc == insns[entry.insn].pc)
          wrong_record = record + 1;
      end
    end
    return 1'b1;
  endfunction

  function automatic void perform_load(int record);
    bit [63:0] seen = bv_mem_pkg::mem_read64(records[record].addr);
    if (records[record].bytes < 8) seen &= (64'd1 << (8 * records[record].bytes)) - 1;
    scalar_loads++;
    if (seen != records[record].data)
      fail($sformatf(
           "scalar load of %0d bytes at %h reads %h, Spike read %h",
           records[record].bytes,
           records[record].addr,
           seen,
           records[record].data
           ));
  endfunction

  // Scalar stores and fences wait until every older vector instruction has
  // retired, and stores also for the done of older vector memory accesses, so
  // nothing killed later can be older than them. A scalar load goes as early
  // as the interface allows, right after the done of every older vector
  // store, and must read what Spike read. A kill can send it again.
  // With +early_scalar_stores a scalar store passes vector stores that are
  // still draining. The program must keep such stores off their bytes.
  task automatic apply_scalar_records();
    bit [63:0] seen;
    while (next_record < records.size()) begin
      if (records[next_record].kind == REC_STORE && unretired.size() == 0 &&
          !(early_stores ? load_not_done() : memory_not_done())) begin
        if (store_not_done()) stores_before_drain++;
        bv_mem_pkg::mem_write64(records[next_record].addr, records[next_record].data,
                                records[next_record].bytes);
      end else if (records[next_record].kind == REC_LOAD && !store_not_done()) begin
        if (load_blocked) load_after_store++;
        load_blocked = 1'b0;
        perform_load(next_record);
      end else begin
        if (records[next_record].kind == REC_LOAD) load_blocked = 1'b1;
        break;
      end
      next_record++;
      last_progress = cycle;
    end
  endtask

  // A real core runs on past a trapping instruction until it retires. The
  // wrong path is played with later records of the trace, which the trap
  // then kills.
  function automatic int next_wrong_record();
    if (unretired.size() == 0 || wrong_sent >= wrong_path_max) return -1;
    if (!unretired[$].wrong_path && !insns[unretired[$].insn].trap) return -1;
    for (int record = wrong_record; record < records.size(); record++)
    if (records[record].kind == REC_INSN) return record;
    return -1;
  endfunction

  task automatic drive_outputs(bit held);
    bit    offer;
    bit    retire_now;
    bit    kill_now;
    insn_t insn;

    // retire the oldest reported, and never past a trap
    retire_now = 1'b0;
    kill_now   = 1'b0;
    if (!trap_retired && unretired.size() > 0 && unretired[0].reported &&
        !unretired[0].wrong_path && !chance_percent(
            retire_stall
        ))
      retire_now = 1'b1;

    // a trap is killed once it has retired, random kills anywhere
    if (trap_retired) kill_now = 1'b1;
    else if (unretired.size() > 0 && retire_count > retire_at_kill && random_below(
            1000
        ) < kill_permille)
      kill_now = 1'b1;

    // Batches hold every retire until retire_batch instructions are reported or the
    // reports stop, then retire them one a cycle and kill what is left.
    if (retire_batch > 0 && !trap_retired) begin
      if (batch_retiring) begin
        retire_now = reported_run() > 0;
        if (!retire_now) begin
          batch_retiring = 1'b0;
          if (unretired.size() > 0) begin
            kill_now = 1'b1;
            if (retired.size() > 0) begin
              batch_kills++;
              if (retired.size() > batch_retired_max) batch_retired_max = retired.size();
            end
          end
        end
      end else if (retire_now) begin
        batch_retiring = reported_run() >= retire_batch || cycle - last_status > BATCH_QUIET;
        retire_now = batch_retiring;
      end
    end

    if (retire_now && unretired[0].trapped && (trap_hold > 0 || chance_percent(50)))
      kill_now = 1'b1;

    // directed kill
    if (kill_requested && unretired.size() > 0 && !trap_retired) begin
      kill_now = 1'b1;
      retire_now = 1'b0;
      kill_requested = 1'b0;
    end

    // fence: retire all, kill, then flush
    if (!kill_now && !flushing && next_record < records.size() &&
        records[next_record].kind == REC_FLUSH && unretired.size() == 0) begin
      satp         = records[next_record].data;
      flushing     = 1'b1;
      flush_killed = 1'b0;
      kill_now     = 1'b1;
    end

    offer = 1'b0;
    if (!kill_now && !flushing && next_record < records.size() &&
        records[next_record].kind == REC_INSN &&
        unretired.size() + retired.size() < IN_FLIGHT_MAX) begin
      if (held) offer = 1'b1;
      else offer = !chance_percent(send_gap);
      if (!held && serial && !follows_memory(
              next_record
          ) && (unretired.size() > 0 || retired.size() > 0 || !idle))
        offer = 1'b0;

      // +idle_after_store starts each group of instructions behind a scalar store in an idle unit
      if (!held && idle_after_store && next_record > 0 &&
          records[next_record-1].kind == REC_STORE &&
          (unretired.size() > 0 || retired.size() > 0 || !idle))
        offer = 1'b0;
      offer_wrong = 1'b0;
    end else if (!kill_now && !flushing && unretired.size() + retired.size() < IN_FLIGHT_MAX) begin
      if (held && offer_wrong) begin
        offer = 1'b1;
      end else if (next_wrong_record() >= 0 && !chance_percent(send_gap)) begin
        offer = 1'b1;
        offer_wrong = 1'b1;
        wrong_offer_record = next_wrong_record();
      end
    end

    m_retire_valid <= retire_now;
    m_kill         <= kill_now;
    m_flush_valid  <= flushing && flush_killed;
    s_status_ready <= !chance_percent(status_stall) && !hold_trap_status();
    m_insn_valid   <= offer;
    if (offer) begin
      insn = insns[records[offer_wrong?wrong_offer_record : next_record].index];
      m_insn_bits   <= insn.bits;
      m_insn_tag    <= next_tag;
      m_insn_rs1    <= insn.rs1;
      m_insn_rs2    <= insn.rs2;
      m_insn_frs1   <= insn.frs1;
      m_insn_frm    <= insn.frm;
      m_insn_vxrm   <= insn.vxrm;
      m_insn_vstart <= insn.vstart;
      m_insn_priv   <= insn.priv;
      m_insn_sum    <= insn.sum;
      m_insn_mxr    <= insn.mxr;
      insn_mask     <= insn.mask;
      insn_index    <= index_groups.exists(
          records[offer_wrong?wrong_offer_record : next_record].index) ?
          index_groups[records[offer_wrong?wrong_offer_record : next_record].index] : '0;
    end
  endtask

  task automatic reset_state();
    unretired.delete();
    retired.delete();
    retire_events.delete();
    done_events   = 0;
    next_record   = 0;
    next_tag      = '0;
    wrong_sent    = wrong_path_max;
    offer_wrong   = 1'b0;
    trap_retired  = 1'b0;
    flushing      = 1'b0;
    flush_killed  = 1'b0;
    kill_watch    = 1'b0;
    kill_requested = 1'b0;
    last_progress = cycle;
    last_status   = cycle;
    batch_retiring = 1'b0;
    satp          = 64'd0;
    finished      = 1'b0;
    m_retire_valid <= 1'b0;
    m_kill         <= 1'b0;
    m_flush_valid  <= 1'b0;
    s_status_ready <= 1'b0;

    // Scalar loads of the start-up code go at once, and the first instruction
    // is offered so that it meets the first cycle after reset.
    while (next_record < records.size() && records[next_record].kind == REC_LOAD) begin
      perform_load(next_record);
      next_record++;
    end
    m_insn_valid <= first_offer_due();
    if (first_offer_due()) begin
      m_insn_bits   <= insns[records[next_record].index].bits;
      m_insn_tag    <= '0;
      m_insn_rs1    <= insns[records[next_record].index].rs1;
      m_insn_rs2    <= insns[records[next_record].index].rs2;
      m_insn_frs1   <= insns[records[next_record].index].frs1;
      m_insn_frm    <= insns[records[next_record].index].frm;
      m_insn_vxrm   <= insns[records[next_record].index].vxrm;
      m_insn_vstart <= insns[records[next_record].index].vstart;
      m_insn_priv   <= insns[records[next_record].index].priv;
      m_insn_sum    <= insns[records[next_record].index].sum;
      m_insn_mxr    <= insns[records[next_record].index].mxr;
      insn_mask     <= insns[records[next_record].index].mask;
      insn_index    <= index_groups.exists(records[next_record].index) ?
          index_groups[records[next_record].index] : '0;
    end
  endtask

  function automatic bit first_offer_due();
    int record = 0;
    while (record < records.size() && records[record].kind == REC_LOAD) record++;
    return record < records.size() && records[record].kind == REC_INSN;
  endfunction

  // CYCLE
  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      reset_state();
    end else begin
      bit in_kill_cycle;
      bit sent;
      in_kill_cycle = m_kill;
      sent = 1'b0;

      // sample this cycle's transfers
      take_result(in_kill_cycle);
      take_done();
      take_status(in_kill_cycle);
      apply_retire();
      if (in_kill_cycle && m_insn_valid && m_insn_ready)
        fail("an instruction was accepted in the kill cycle");
      else sent = take_send();
      apply_kill();

      // kill to ready
      if (kill_watch && !in_kill_cycle && m_insn_ready) begin
        kill_watch = 1'b0;
        if (cycle - kill_cycle > kill_to_ready_max) kill_to_ready_max = int'(cycle - kill_cycle);
        if (cycle - kill_cycle > 6)
          fail($sformatf("s_insn_ready rose %0d cycles after the kill", cycle - kill_cycle));
      end

      // flush handshake
      if (m_flush_valid && m_flush_ready) begin
        flushing = 1'b0;
        next_record++;
        last_progress = cycle;
      end

      apply_scalar_records();

      // end of program
      if (!finished && next_record >= records.size() && unretired.size() == 0 &&
          retired.size() == 0 && !flushing && idle)
        finished = 1'b1;

      if (cycle - last_progress > watchdog_limit) begin
        fail($sformatf(
             "no progress for %0d cycles at record %0d of %0d",
             watchdog_limit,
             next_record,
             records.size()
             ));
        if (retired.size() > 0)
          fail_insn(retired[0].insn, $sformatf("oldest of %0d awaiting done", retired.size()));
        if (unretired.size() > 0)
          fail_insn(unretired[0].insn, $sformatf(
                    "oldest of %0d unretired, reported %0d", unretired.size(), unretired[0].reported
                    ));
        last_progress = cycle;
        finished = 1'b1;
      end

      drive_outputs(m_insn_valid && !sent && !in_kill_cycle);
    end
  end

  // FINAL CHECKS
  function automatic longint unsigned parse_hex(string text);
    longint unsigned value = 0;
    for (int i = 0; i < text.len(); i++) begin
      int digit = bv_mem_pkg::hex_digit(text.getc(i));
      if (digit >= 0) value = (value << 4) | longint'(digit);
    end
    return value;
  endfunction

  function automatic int check_memory();
    int                    fd;
    string                 token;
    longint unsigned       addr;
    int                    mismatches;
    bit              [7:0] expect_byte;
    bit              [7:0] seen;
    bit                    expected_addr[longint unsigned];

    fd = $fopen({program_path, ".final.hex"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s.final.hex", program_path));
      return 1;
    end
    addr = 0;
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token.getc(0) == "@") begin
        addr = parse_hex(token.substr(1, token.len() - 1));
      end else begin
        expect_byte = 8'(parse_hex(token));
        seen = bv_mem_pkg::mem_read_byte(addr);
        expected_addr[addr] = 1'b1;
        if (seen != expect_byte && ambiguous_bytes.exists(addr) && ambiguous_bytes[addr][seen])
          ambiguous_taken++;
        else if (seen != expect_byte) begin
          if (mismatches < 16)
            fail($sformatf("memory %h is %h, Spike has %h", addr, seen, expect_byte));
          mismatches++;
        end
        addr++;
      end
    end
    $fclose(fd);
    if (bv_mem_pkg::mem_image.first(addr))
      do
      if (!expected_addr.exists(addr) && bv_mem_pkg::mem_image[addr] != 0) begin
        if (mismatches < 16)
          fail($sformatf("memory %h is %h, Spike never wrote it", addr, bv_mem_pkg::mem_image[addr]
               ));
        mismatches++;
      end
      while (bv_mem_pkg::mem_image.next(
          addr
      ));
    if (mismatches > 0) fail($sformatf("%0d memory bytes differ from Spike", mismatches));
    if (ambiguous_bytes.size() > 0)
      $display("core: %0d bytes written twice by unordered scatters, %0d hold another element's value",
               ambiguous_bytes.size(), ambiguous_taken);
    return mismatches;
  endfunction

  task automatic report_measures(string prefix);
    foreach (measure_max[name])
      if (name.len() > 12 && name.substr(name.len() - 12, name.len() - 1) == "_from_status")
        $display("MEASURE %s_%s %0d", prefix, name, measure_max[name]);
      else $display("MEASURE %s_%s %0d 12", prefix, name, measure_max[name]);
    if (kill_count > 0) $display("MEASURE %s_kill_to_ready %0d 6", prefix, kill_to_ready_max);
    if (batch_kills > 0) $display("MEASURE %s_batch_kill_retired %0d", prefix, batch_retired_max);
  endtask

  // The first instance of a class is the limit of its later ones.
  task automatic report_old_dest();
    if (!old_dest_check) return;
    if (old_dest_first.size() == 0) fail("no instruction that writes over its old destination was timed");
    foreach (old_dest_first[name]) begin
      $display("MEASURE old_dest_%s_zero %0d", name, old_dest_first[name]);
      if (old_dest_later_count[name] == 0)
        fail($sformatf("%s never ran over a written destination", name));
      else
        $display("MEASURE old_dest_%s_written %0d %0d", name, old_dest_later_max[name],
                 old_dest_first[name]);
    end
  endtask

  task automatic report_read_back();
    if (!read_back_check) return;
    if (read_back_max.size() == 0) fail("no vmv.x.s was timed behind the writer of its source");
    foreach (read_back_max[name]) $display("MEASURE read_back_%s %0d", name, read_back_max[name]);
  endtask

  task automatic report();
    $display("core: %0d sent records, %0d retired, %0d traps, %0d kills, %0d results, %0d done",
             next_record, retire_count, trap_count, kill_count, result_count, done_count);
    $display("core: %0d scalar loads checked", scalar_loads);
    $display("core: %0d cycles", cycle);
    if (wrong_path_max > 0)
      $display("core: %0d instructions sent on the wrong path", wrong_path_count);
  endtask

endmodule
