// Records of the transaction-level reference model.
package bv_tlm_pkg;

  typedef enum int {
    KIND_OTHER,
    KIND_LOAD,
    KIND_STORE
  } kind_t;

  typedef enum int {
    MODE_UNIT,
    MODE_WHOLE,
    MODE_MASK,
    MODE_STRIDED,
    MODE_INDEXED_UNORDERED,
    MODE_INDEXED_ORDERED,
    MODE_SEGMENT,
    MODE_FAULT_FIRST
  } mode_t;

  class insn_record;
    longint unsigned seq;
    bit [31:0] tag;
    bit [31:0] bits;
    bit [63:0] rs1;
    bit [63:0] rs2;
    int vstart;
    bit [1:0] priv;
    bit sum;
    bit mxr;
    int vl;
    bit [63:0] vtype;
    int vl_after;
    bit [63:0] vtype_after;

    kind_t kind = KIND_OTHER;
    mode_t mode = MODE_UNIT;
    bit legal = 1'b1;
    int eew_bytes;
    int fields = 1;  // segment accesses count one element per field
    int evl;  // elements the instruction spans
    int limit;  // elements below this may be accessed
    int read_limit;  // loads: elements below this may be read
    bit masked;
    bit mask_known;
    bit [1023:0] mask;
    longint unsigned indices[];  // byte offsets of indexed forms

    bit reported;
    bit trapped;
    bit retired;
    bit done;
    bit killed;
    bit frozen;  // element addresses fixed at the status report
    int run_low;  // stores: first elements the next write may start at
    int run_high;
    longint unsigned accepted_at;
    longint unsigned last_beat;  // loads: cycle of the latest R beat
    longint unsigned passed_at[$];  // loads: cycles of younger writes before its last beat

    longint signed pa[];  // per element, -1 while untranslated
    byte issued[];  // loads: reads covering the element
    bit answered[];
    byte written[];  // stores: per byte
    bit completed[];  // stores: B received, per byte

    function new(int elements, int bytes_per_element);
      pa        = new[elements];
      issued    = new[elements];
      answered  = new[elements];
      written   = new[elements * bytes_per_element];
      completed = new[elements * bytes_per_element];
      foreach (pa[i]) pa[i] = -1;
    endfunction

    // Active for certain, or possibly active under an unknown mask.
    function bit sure(int element);
      return element >= vstart && element < limit &&
          (!masked || mask_known && mask[element/fields]);
    endfunction

    function bit maybe(int element);
      return element >= vstart && element < limit &&
          (!masked || !mask_known || mask[element/fields]);
    endfunction

    function bit may_read(int element);
      return element >= vstart && element < read_limit &&
          (!masked || !mask_known || mask[element/fields]);
    endfunction

    // Field f of segment i is element i x fields + f.
    function longint unsigned vaddr(int element);
      int segment = element / fields;
      longint unsigned field = longint'(element % fields) * eew_bytes;
      case (mode)
        MODE_STRIDED: return rs1 + longint'(segment) * rs2 + field;
        MODE_INDEXED_UNORDERED, MODE_INDEXED_ORDERED:
        return (segment < indices.size() ? rs1 + indices[segment] : rs1) + field;
        default: return rs1 + longint'(element) * eew_bytes;
      endcase
    endfunction
  endclass

  class read_record;
    insn_record insn;
    bit         ghost;  // issued for a load that was already killed
    int         elements                                            [$];
    int         beats;
    int         got;
  endclass

  class write_record;
    bit              [3:0] id;
    longint unsigned       addr;
    bit                    second;  // second beat of a line write
    insn_record            insn;
    longint unsigned       bytes[$];
    int                    claims[$];  // offsets into the store's written bytes
    bit              [31:0] strobes;
    bit                    answered;
  endclass

endpackage

// Transaction-level reference model of the memory side of the unit. Port
// names follow bv_vpu, so the model can be bound to the top with (.*).
module bv_tlm
  import bv_tlm_pkg::*;
#(
    parameter PA_W  = 48,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst,

    input wire             s_insn_valid,
    input wire             s_insn_ready,
    input wire [     31:0] s_insn_bits,
    input wire [TAG_W-1:0] s_insn_tag,
    input wire [     63:0] s_insn_rs1,
    input wire [     63:0] s_insn_rs2,
    input wire [     10:0] s_insn_vstart,
    input wire [      1:0] s_insn_priv,
    input wire             s_insn_sum,
    input wire             s_insn_mxr,

    input wire             m_status_valid,
    input wire             m_status_ready,
    input wire [TAG_W-1:0] m_status_tag,
    input wire             m_status_trap,
    input wire [      4:0] m_status_cause,
    input wire [     63:0] m_status_tval,
    input wire [     10:0] m_status_vstart,
    input wire             m_status_vl_valid,
    input wire [     10:0] m_status_vl,

    input wire             m_result_valid,
    input wire [TAG_W-1:0] m_result_tag,
    input wire             m_result_vcfg,
    input wire [     10:0] m_result_vl,
    input wire [     63:0] m_result_vtype,

    input wire s_retire_valid,
    input wire s_kill,

    input wire             m_done_valid,
    input wire [TAG_W-1:0] m_done_tag,
    input wire             idle,

    input wire             m_ptw_valid,
    input wire             m_ptw_ready,
    input wire [      1:0] m_ptw_id,
    input wire [     26:0] m_ptw_vpn,
    input wire             m_ptw_store,
    input wire             s_ptw_valid,
    input wire [      1:0] s_ptw_id,
    input wire [PA_W-13:0] s_ptw_ppn,
    input wire             s_ptw_mega,
    input wire [      5:0] s_ptw_perm,
    input wire [      1:0] s_ptw_fault,

    input wire s_flush_valid,
    input wire s_flush_ready,

    input wire            m_axi_arvalid,
    input wire            m_axi_arready,
    input wire [     5:0] m_axi_arid,
    input wire [PA_W-1:0] m_axi_araddr,
    input wire [     7:0] m_axi_arlen,
    input wire            m_axi_rvalid,
    input wire            m_axi_rready,
    input wire [     5:0] m_axi_rid,
    input wire            m_axi_rlast,
    input wire            m_axi_awvalid,
    input wire            m_axi_awready,
    input wire [     3:0] m_axi_awid,
    input wire [PA_W-1:0] m_axi_awaddr,
    input wire [     7:0] m_axi_awlen,
    input wire            m_axi_wvalid,
    input wire            m_axi_wready,
    input wire [    31:0] m_axi_wstrb,
    input wire            m_axi_wlast,
    input wire            m_axi_bvalid,
    input wire            m_axi_bready,
    input wire [     3:0] m_axi_bid
);

  `include "bv_defs.vh"

  localparam int VLEN_BYTES = `BV_VLEN / 8;
  localparam int MAX_ELEMENTS = `BV_VLEN;

  // The memory modes built in this release. Instructions of other modes must
  // be reported illegal until their address generation is added below.
  localparam bit BUILT_STRIDED = 1'b1;
  localparam bit BUILT_INDEXED = 1'b1;
  localparam bit BUILT_SEGMENT = 1'b1;
  localparam bit BUILT_FAULT_FIRST = 1'b1;

  // Writes share an ID while earlier ones await B, and an ordered scatter
  // keeps to one ID. Without this the unit waits for B responses instead,
  // and only the overlap rule is checked.
`ifdef BV_SAME_ID_WRITES
  localparam bit SAME_ID_WRITES = 1'b1;
`else
  localparam bit SAME_ID_WRITES = 1'b0;
`endif

  typedef struct {
    bit [PA_W-13:0] ppn;
    bit             mega;
    bit [5:0]       perm;
  } translation_t;

  typedef struct {
    bit [26:0] vpn;
    bit        store;
  } walk_t;

  typedef longint unsigned index_list_t[];

  // STATE
  insn_record insns[$];  // accepted, not killed, not yet done
  insn_record ghosts[$];  // killed loads whose reads may still arrive
  bit ar_matched = 1'b0;  // the request on AR was matched in an earlier cycle
  read_record reads[64];
  bit [63:0] read_busy;
  write_record aw_waiting[$];
  bit [31:0] w_waiting[$];  // strobes taken ahead of their AW
  bit w_last_waiting[$];  // WLAST of each of them
  write_record pending[$];  // writes awaiting B, in issue order
  write_record spare[$];  // writes that carried no new claim of their store
  translation_t pages[bit [26:0]];
  translation_t mega_pages[bit [17:0]];
  bit [1:0] page_faults[bit [26:0]];
  walk_t walks[4];
  bit [3:0] walk_busy;
  bit [1023:0] pending_masks[bit [31:0]];
  index_list_t pending_indices[bit [31:0]];

  longint unsigned seq_next = 0;
  longint unsigned cycle = 0;
  int spec_vl = 0;
  bit [63:0] spec_vtype = 64'h8000_0000_0000_0000;
  int committed_vl = 0;
  bit [63:0] committed_vtype = 64'h8000_0000_0000_0000;

  // SETTINGS
  bit report_as_error = 1'b1;
  int unsigned violations = 0;

  // STATISTICS
  int unsigned stat_insns = 0;
  int unsigned stat_loads = 0;
  int unsigned stat_stores = 0;
  int unsigned stat_traps = 0;
  int unsigned stat_elements_read = 0;
  int unsigned stat_bytes_written = 0;
  int unsigned stat_ghost_reads = 0;
  int unsigned stat_ghost_beats = 0;  // beats of reads whose load was killed earlier
  int unsigned stat_kill_cycle_beats = 0;  // beats of a load killed in that cycle
  int unsigned stat_w_first = 0;  // write data taken ahead of its address
  int unsigned stat_rewrites = 0;  // unordered scatter writes of bytes written already
  int unsigned stat_beat_two_ids = 0;  // writes to a beat pending on another ID
  int unsigned stat_max_pending = 0;
  int unsigned stat_passed_loads = 0;  // gathers passed by a younger store's write
  longint unsigned stat_pass_lead = 0;  // most cycles from such a write to that load's last beat
  bit measures_printed = 1'b0;
  int unsigned stat_long_store_elements = 0;  // the store with the most active elements
  longint unsigned stat_long_store_cycles = 0;  // from its acceptance to its done report

  // REPORTING
  function automatic void violation(string message);
    violations++;
    if (report_as_error) $error("tlm: cycle %0d: %s", cycle, message);
    else $display("tlm: violation (expected by the test) cycle %0d: %s", cycle, message);
  endfunction

  function automatic void flag(insn_record insn, string message);
    violation({describe(insn), ": ", message});
  endfunction

  function automatic string describe(insn_record insn);
    return $sformatf("insn %0d (tag %0h, %h)", insn.seq, insn.tag, insn.bits);
  endfunction

  // The testbench can give the v0 value of a masked access before it is
  // sent. Without it, masked-off elements are neither required nor forbidden.
  task automatic set_mask(bit [31:0] tag, bit [1023:0] mask);
    pending_masks[tag] = mask;
  endtask

  // Index values of an indexed access, in bytes, for the tag about to be sent.
  task automatic set_indices(bit [31:0] tag, longint unsigned values[]);
    pending_indices[tag] = values;
  endtask

  function automatic void report();
    $display("tlm: %0d instructions, %0d loads, %0d stores, %0d traps", stat_insns, stat_loads,
             stat_stores, stat_traps);
    $display("tlm: %0d elements read, %0d bytes written, %0d reads of killed loads, %0d violations",
             stat_elements_read, stat_bytes_written, stat_ghost_reads, violations);
    $display("tlm: %0d beats after their load was killed, %0d in the kill cycle, %0d W before AW",
             stat_ghost_beats, stat_kill_cycle_beats, stat_w_first);
    $display("tlm: %0d scatter rewrites, %0d writes beside a write to their beat on another ID, %0d writes awaiting B at most",
             stat_rewrites, stat_beat_two_ids, stat_max_pending);
    $display("tlm: %0d gathers passed by a younger store's write, by %0d cycles at most",
             stat_passed_loads, stat_pass_lead);
    if ($test$plusargs("measure_mem") && !measures_printed) begin
      measures_printed = 1'b1;
      $display("MEASURE store_write_before_gather_end %0d", stat_pass_lead);
      if (stat_long_store_elements != 0)
        $display("MEASURE longest_store_cycles_per_element %0.2f (%0d elements)",
                 real'(stat_long_store_cycles) / stat_long_store_elements,
                 stat_long_store_elements);
    end
  endfunction

  // VTYPE
  function automatic int sew_bytes(bit [63:0] vtype);
    return 1 << vtype[5:3];
  endfunction

  // LMUL in eighths
  function automatic int lmul_eighths(bit [63:0] vtype);
    case (vtype[2:0])
      3'd0: return 8;
      3'd1: return 16;
      3'd2: return 32;
      3'd3: return 64;
      3'd5: return 1;
      3'd6: return 2;
      3'd7: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic bit vtype_ill(bit [63:0] vtype);
    int lmul = lmul_eighths(vtype);
    if (vtype[63:8] != 0 || lmul == 0 || vtype[5:3] > 3) return 1'b1;
    return sew_bytes(vtype) > (lmul >= 8 ? 8 : lmul);
  endfunction

  function automatic int vlmax(bit [63:0] vtype);
    return VLEN_BYTES / sew_bytes(vtype) * lmul_eighths(vtype) / 8;
  endfunction

  // vsetvl, vsetvli and vsetivli as Spike computes them
  task automatic apply_vsetvl(insn_record insn);
    bit [ 4:0] rd = insn.bits[11:7];
    bit [ 4:0] rs1 = insn.bits[19:15];
    bit [63:0] vtype;
    bit [63:0] avl;
    int        max;

    if (!insn.bits[31]) vtype = 64'(insn.bits[30:20]);
    else if (insn.bits[30]) vtype = 64'(insn.bits[29:20]);
    else vtype = insn.rs2;

    if (vtype_ill(vtype)) begin
      spec_vtype = 64'h8000_0000_0000_0000;
      spec_vl = 0;
    end else begin
      max = vlmax(vtype);
      if (insn.bits[31:30] == 2'b11) avl = 64'(rs1);
      else if (rs1 != 0) avl = insn.rs1;
      else if (rd != 0) avl = 64'(max);
      else avl = 64'(spec_vl);
      spec_vtype = vtype;
      spec_vl = avl > 64'(max) ? max : int'(avl);
    end
  endtask

  // DECODE OF MEMORY INSTRUCTIONS
  function automatic int width_bytes(bit [2:0] width);
    case (width)
      `BV_WIDTH_E8: return 1;
      `BV_WIDTH_E16: return 2;
      `BV_WIDTH_E32: return 4;
      `BV_WIDTH_E64: return 8;
      default: return 0;
    endcase
  endfunction

  function automatic insn_record decode(bit [31:0] bits);
    insn_record insn;
    bit [6:0] opcode = bits[6:0];
    int eew = width_bytes(bits[14:12]);
    kind_t kind = KIND_OTHER;
    mode_t mode = MODE_UNIT;
    int elements = 1;
    int nf = bits[31:29] + 1;

    if ((opcode == `BV_OP_LOAD_FP || opcode == `BV_OP_STORE_FP) && eew != 0) begin
      kind = opcode == `BV_OP_LOAD_FP ? KIND_LOAD : KIND_STORE;
      case (bits[27:26])
        `BV_MOP_UNIT: begin
          if (bits[24:20] == `BV_LUMOP_WHOLE) mode = MODE_WHOLE;
          else if (bits[24:20] == `BV_LUMOP_MASK) mode = MODE_MASK;
          else if (bits[24:20] == `BV_LUMOP_FF && kind == KIND_LOAD) mode = MODE_FAULT_FIRST;
          else mode = MODE_UNIT;
          if (mode == MODE_UNIT && nf > 1) mode = MODE_SEGMENT;
        end
        `BV_MOP_STRIDED: mode = MODE_STRIDED;
        `BV_MOP_IDX_UNORD: mode = MODE_INDEXED_UNORDERED;
        default: mode = MODE_INDEXED_ORDERED;
      endcase
      if (mode == MODE_WHOLE) elements = nf * VLEN_BYTES / eew;
      else if (kind == KIND_STORE && bits[26]) elements = MAX_ELEMENTS * 8 / eew;
      else if (mode == MODE_MASK) elements = VLEN_BYTES;
      else elements = MAX_ELEMENTS;
    end

    insn = new(elements, kind == KIND_OTHER ? 1 : (mode == MODE_MASK ? 1 : eew));
    insn.kind = kind;
    insn.mode = mode;
    insn.eew_bytes = mode == MODE_MASK ? 1 : eew;
    return insn;
  endfunction

  // Legality of the memory forms built in this release, following Spike.
  function automatic bit memory_legal(insn_record insn);
    int nf = insn.bits[31:29] + 1;
    int vd = insn.bits[11:7];
    int emul8;

    case (insn.mode)
      MODE_WHOLE: begin
        if (nf != 1 && nf != 2 && nf != 4 && nf != 8) return 1'b0;
        if (vd % nf != 0 || !insn.bits[25]) return 1'b0;
        if (insn.kind == KIND_STORE && insn.eew_bytes != 1) return 1'b0;
        return 1'b1;
      end
      MODE_MASK: begin
        if (vtype_ill(insn.vtype) || insn.bits[14:12] != `BV_WIDTH_E8 || !insn.bits[25])
          return 1'b0;
        return 1'b1;
      end
      MODE_INDEXED_UNORDERED, MODE_INDEXED_ORDERED: begin
        if (!BUILT_INDEXED || vtype_ill(insn.vtype)) return 1'b0;
        return indexed_legal(insn);
      end
      default: begin
        // reserved lumop and sumop values decode as unit-stride
        if (insn.mode inside {MODE_UNIT, MODE_SEGMENT} && insn.bits[24:20] != 5'b0) return 1'b0;
        if (vtype_ill(insn.vtype)) return 1'b0;
        if (insn.mode == MODE_STRIDED && !BUILT_STRIDED) return 1'b0;
        if (nf > 1 && !BUILT_SEGMENT) return 1'b0;
        if (insn.mode == MODE_FAULT_FIRST && !BUILT_FAULT_FIRST) return 1'b0;
        emul8 = lmul_eighths(insn.vtype) * width_bytes(insn.bits[14:12]) / sew_bytes(insn.vtype);
        if (emul8 < 1 || emul8 > 64) return 1'b0;
        if (emul8 > 8 && vd % (emul8 / 8) != 0) return 1'b0;
        if (!fields_fit(vd, nf, emul8)) return 1'b0;
        if (!insn.bits[25] && vd == 0 && insn.kind == KIND_LOAD) return 1'b0;
        return 1'b1;
      end
    endcase
  endfunction

  // nf groups of EMUL registers (one for a fractional EMUL) within 8 and v31
  function automatic bit fields_fit(int vd, int nf, int emul8);
    int regs = emul8 < 8 ? 1 : emul8 / 8;
    return nf * regs <= 8 && vd + nf * regs <= 32;
  endfunction

  function automatic bit overlap(int a, int a_regs, int b, int b_regs);
    return a < b + b_regs && b < a + a_regs;
  endfunction

  // Indexed loads after the RVV specification: data EEW and EMUL from vtype,
  // index EMUL from the width field, and the source-destination overlap rules
  // of mixed-width operations between the data and index groups.
  function automatic bit indexed_legal(insn_record insn);
    int nf = insn.bits[31:29] + 1;
    int vd = insn.bits[11:7];
    int vs2 = insn.bits[24:20];
    int data8 = lmul_eighths(insn.vtype);
    int index_bytes = width_bytes(insn.bits[14:12]);
    int index8 = data8 * index_bytes / sew_bytes(insn.vtype);
    int data_regs = data8 < 8 ? 1 : data8 / 8;
    int index_regs = index8 < 8 ? 1 : index8 / 8;
    if (index8 < 1 || index8 > 64) return 1'b0;
    if (vd % data_regs != 0 || vs2 % index_regs != 0) return 1'b0;
    if (!fields_fit(vd, nf, data8)) return 1'b0;
    // Store data and index groups are both sources, so only loads have overlap rules.
    if (insn.kind == KIND_STORE) return 1'b1;
    if (!insn.bits[25] && vd == 0) return 1'b0;
    if (!overlap(vd, nf * data_regs, vs2, index_regs)) return 1'b1;
    if (nf > 1) return 1'b0;
    if (index_bytes > sew_bytes(insn.vtype)) return vd == vs2;
    if (index_bytes < sew_bytes(insn.vtype))
      return index8 >= 8 && vd < vs2 && vd + data_regs == vs2 + index_regs;
    return 1'b1;
  endfunction

  // Hooks for the modes not built yet: each must give the element count and
  // the virtual address of every element before its flag above is set.
  function automatic int element_count(insn_record insn);
    case (insn.mode)
      MODE_WHOLE: return (insn.bits[31:29] + 1) * VLEN_BYTES / insn.eew_bytes;
      MODE_MASK: return (insn.vl + 7) / 8;
      default: return insn.vl * insn.fields;
    endcase
  endfunction

  // TRANSLATION
  function automatic bit translated(longint unsigned vaddr, output translation_t page);
    bit [26:0] vpn = vaddr[38:12];
    if (pages.exists(vpn)) begin
      page = pages[vpn];
      return 1'b1;
    end
    if (mega_pages.exists(vpn[26:9])) begin
      page = mega_pages[vpn[26:9]];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit permitted(insn_record insn, translation_t page);
    bit store = insn.kind == KIND_STORE;
    if (insn.priv == `BV_PRIV_M) return 1'b1;
    if (!page.perm[`BV_PERM_A] || store && !page.perm[`BV_PERM_D]) return 1'b0;
    if (page.perm[`BV_PERM_U] ? insn.priv == `BV_PRIV_S && !insn.sum : insn.priv == `BV_PRIV_U)
      return 1'b0;
    if (store) return page.perm[`BV_PERM_R] && page.perm[`BV_PERM_W_BIT];
    return page.perm[`BV_PERM_R] || insn.mxr && page.perm[`BV_PERM_X];
  endfunction

  function automatic longint signed physical(insn_record insn, int element);
    translation_t    page;
    longint unsigned vaddr;
    if (insn.frozen || insn.pa[element] >= 0) return insn.pa[element];
    vaddr = insn.vaddr(element);
    // An M-privilege address at or above 2^PA_W faults, so it must not fold
    // onto a physical byte that a load may read.
    if (insn.priv == `BV_PRIV_M) return vaddr >> PA_W != 0 ? -1 : longint'(vaddr[PA_W-1:0]);
    if (!translated(vaddr, page) || !permitted(insn, page)) return -1;
    if (page.mega) return longint'({page.ppn[PA_W-13:9], vaddr[20:0]});
    return longint'({page.ppn, vaddr[11:0]});
  endfunction

  // ELEMENT PREDICTION AT DISPATCH
  task automatic accept_insn();
    insn_record insn = decode(s_insn_bits);

    insn.seq    = seq_next++;
    insn.accepted_at = cycle;
    insn.tag    = 32'(s_insn_tag);
    insn.bits   = s_insn_bits;
    insn.rs1    = s_insn_rs1;
    insn.rs2    = s_insn_rs2;
    insn.vstart = s_insn_vstart;
    insn.priv   = s_insn_priv;
    insn.sum    = s_insn_sum;
    insn.mxr    = s_insn_mxr;
    insn.vl     = spec_vl;
    insn.vtype  = spec_vtype;

    if (s_insn_bits[6:0] == `BV_OP_V && s_insn_bits[14:12] == `BV_OPCFG) apply_vsetvl(insn);
    insn.vl_after    = spec_vl;
    insn.vtype_after = spec_vtype;

    if (insn.kind != KIND_OTHER) begin
      insn.legal = memory_legal(insn);
      if (insn.legal && insn.mode != MODE_WHOLE) begin
        insn.fields = insn.bits[31:29] + 1;
        insn.vstart = insn.vstart * insn.fields;
        if (insn.mode inside {MODE_INDEXED_UNORDERED, MODE_INDEXED_ORDERED})
          insn.eew_bytes = sew_bytes(insn.vtype);
      end
      insn.evl    = insn.legal ? element_count(insn) : 0;
      insn.limit  = insn.evl;
      insn.read_limit = insn.evl;
      insn.masked = !s_insn_bits[25];
      if (insn.masked && pending_masks.exists(insn.tag)) begin
        insn.mask_known = 1'b1;
        insn.mask = pending_masks[insn.tag];
        pending_masks.delete(insn.tag);
      end
      if (pending_indices.exists(insn.tag)) begin
        insn.indices = pending_indices[insn.tag];
        pending_indices.delete(insn.tag);
      end
      if (insn.kind == KIND_LOAD) stat_loads++;
      else stat_stores++;
    end
    insns.push_back(insn);
    stat_insns++;
  endtask

  // STATUS
  function automatic insn_record next_unretired();
    foreach (insns[i]) if (!insns[i].retired) return insns[i];
    return null;
  endfunction

  function automatic insn_record next_unreported();
    foreach (insns[i]) if (!insns[i].reported) return insns[i];
    return null;
  endfunction

  function automatic bit [4:0] fault_cause(insn_record insn, int element, output bit faults);
    translation_t    page;
    longint unsigned vaddr = insn.vaddr(element);
    bit              store = insn.kind == KIND_STORE;
    faults = 1'b1;
    if (vaddr % insn.eew_bytes != 0) return store ? `BV_CAUSE_ST_MISALIGN : `BV_CAUSE_LD_MISALIGN;
    if (insn.priv == `BV_PRIV_M && vaddr >> PA_W != 0)
      return store ? `BV_CAUSE_ST_ACCESS : `BV_CAUSE_LD_ACCESS;
    if (insn.priv == `BV_PRIV_M || translated(vaddr, page) && permitted(insn, page)) begin
      faults = 1'b0;
      return 0;
    end
    if (page_faults.exists(vaddr[38:12]) && page_faults[vaddr[38:12]] == `BV_PTW_ACCESS)
      return store ? `BV_CAUSE_ST_ACCESS : `BV_CAUSE_LD_ACCESS;
    return store ? `BV_CAUSE_ST_PAGE : `BV_CAUSE_LD_PAGE;
  endfunction

  // Reads of a segment load may reach the fields of the faulting segment below its
  // lowest faulting field, although none of them is written.
  function automatic int segment_read_limit(insn_record insn, int segment);
    bit faults;
    int first = segment * insn.fields;
    if (first >= insn.evl) return insn.evl;
    for (int f = 0; f < insn.fields; f++) begin
      void'(fault_cause(insn, first + f, faults));
      if (faults) return first + f;
    end
    return first;
  endfunction

  task automatic check_status(insn_record insn);
    int index = m_status_vstart;
    bit faults;
    bit [4:0] cause;

    insn.reported = 1'b1;
    if (m_status_tag != insn.tag[TAG_W-1:0])
      flag(insn, $sformatf("status carries tag %0h", m_status_tag));
    if (m_status_vl_valid && !(insn.mode == MODE_FAULT_FIRST && BUILT_FAULT_FIRST && insn.legal))
      flag(insn, "vl trimmed without fault-only-first");

    // illegal instructions
    if (m_status_trap && m_status_cause == `BV_CAUSE_ILLEGAL) begin
      insn.trapped = 1'b1;
      insn.limit   = 0;
      insn.read_limit = 0;
      if (insn.kind != KIND_OTHER && insn.legal)
        flag(insn, "reported illegal, legal as a memory access");
      if (m_status_vstart != insn.vstart)
        flag(insn, $sformatf("illegal with vstart %0d, sent %0d", m_status_vstart, insn.vstart));
      foreach (insn.issued[e]) begin
        if (insn.issued[e] != 0) flag(insn, $sformatf("illegal but element %0d read", e));
      end
      return;
    end
    if (insn.kind != KIND_OTHER && !insn.legal)
      flag(insn, $sformatf(
           "%s, expected an illegal-instruction trap", m_status_trap ? "other trap" : "trap-free"));
    if (insn.kind == KIND_OTHER || !insn.legal) begin
      if (m_status_trap) insn.trapped = 1'b1;
      return;
    end

    // A segment trap names the segment, and the faulting element is its
    // lowest faulting field.
    index = m_status_vstart * insn.fields;
    if (m_status_trap && insn.fields > 1) begin
      for (int f = 0; f < insn.fields; f++) begin
        void'(fault_cause(insn, index + f, faults));
        if (faults) begin
          index = index + f;
          break;
        end
      end
    end

    // fault-only-first trim
    if (m_status_vl_valid && !m_status_trap && insn.mode == MODE_FAULT_FIRST) begin
      if (m_status_vl == 0 || m_status_vl * insn.fields <= insn.vstart ||
          m_status_vl * insn.fields >= insn.evl)
        flag(insn, $sformatf("vl trimmed to %0d from %0d, vstart %0d", m_status_vl,
                             insn.evl / insn.fields, insn.vstart / insn.fields));
      else begin
        insn.limit = m_status_vl * insn.fields;
        insn.read_limit = segment_read_limit(insn, m_status_vl);
      end
      spec_vl = m_status_vl;
      insn.vl_after = m_status_vl;
    end
    if (m_status_trap && insn.mode == MODE_FAULT_FIRST && m_status_vstart != 0)
      flag(insn, $sformatf("fault-only-first trap at element %0d", m_status_vstart));

    // memory traps
    if (m_status_trap) begin
      stat_traps++;
      insn.trapped = 1'b1;
      if (index < insn.vstart || index >= insn.evl || !insn.maybe(index)) begin
        flag(insn, $sformatf(
             "trap at element %0d outside the active body [%0d, %0d)", index, insn.vstart, insn.evl
             ));
      end else begin
        cause = fault_cause(insn, index, faults);
        if (!faults)
          flag(insn, $sformatf("trap at element %0d, whose page is mapped and permitted", index));
        else if (cause != m_status_cause)
          flag(insn, $sformatf(
               "cause %0d at element %0d, expected %0d", m_status_cause, index, cause));
        if (m_status_tval != insn.vaddr(index))
          flag(insn, $sformatf("tval %h, expected %h", m_status_tval, insn.vaddr(index)));
      end
      // A segment store keeps the fields below the faulting one, as Spike does.
      insn.limit = insn.kind == KIND_STORE ? index : m_status_vstart * insn.fields;
      if (insn.limit > insn.evl) insn.limit = insn.evl;
      insn.read_limit = insn.kind == KIND_LOAD ? segment_read_limit(insn, m_status_vstart) :
          insn.limit;
    end

    // every element below the limit must translate
    for (int e = insn.vstart; e < insn.limit; e++) begin
      if (!insn.sure(e)) continue;
      cause = fault_cause(insn, e, faults);
      if (faults) begin
        if (m_status_trap)
          flag(insn, $sformatf("element %0d faults (cause %0d), trap is at %0d", e, cause, index));
        else flag(insn, $sformatf("element %0d faults (cause %0d), reported trap-free", e, cause));
        break;
      end
    end

    // freeze the addresses, and nothing at or above the faulting element may have been read
    for (int e = 0; e < insn.evl; e++) begin
      if (e >= insn.read_limit && insn.issued[e] != 0)
        flag(insn, $sformatf("element %0d read above the trap at %0d", e, insn.read_limit));
      insn.pa[e] = insn.may_read(e) ? physical(insn, e) : -1;
    end
    insn.frozen = 1'b1;
    insn.run_low = insn.vstart;
    insn.run_high = insn.vstart;

    if (insn.kind == KIND_STORE) check_younger_loads(insn);
  endtask

  // A younger load must not have read bytes that this store still has to write.
  task automatic check_younger_loads(insn_record store);
    foreach (insns[i]) begin
      insn_record load = insns[i];
      if (load.seq <= store.seq || load.kind != KIND_LOAD) continue;
      for (int e = 0; e < load.evl; e++) begin
        if (load.issued[e] == 0) continue;
        if (store_covers(store, physical(load, e), load.eew_bytes, 1'b0))
          flag(load, $sformatf("element %0d read before %s wrote it", e, describe(store)));
      end
    end
  endtask

  // STORE BYTES
  // The unit may release younger loads as soon as it finds a fault that
  // needs no lookup, before the status arrives. An unreported store is
  // therefore held to the elements below its first active element that is
  // misaligned or, in M mode, at or above 2^PA_W.
  function automatic int write_limit(insn_record store);
    if (store.reported) return store.limit;
    for (int e = store.vstart; e < store.limit; e++) begin
      longint unsigned vaddr = store.vaddr(e);
      if (!store.sure(e)) continue;
      if (store.mode inside {MODE_INDEXED_UNORDERED, MODE_INDEXED_ORDERED} &&
          e / store.fields >= store.indices.size())
        continue;
      if (vaddr % store.eew_bytes != 0) return e;
      if (store.priv == `BV_PRIV_M && vaddr >> PA_W != 0) return e;
    end
    return store.limit;
  endfunction

  function automatic bit store_covers(insn_record store, longint signed addr, int bytes,
                                      bit pending_only);
    int stop = write_limit(store);
    if (addr < 0) return 1'b0;
    for (int e = store.vstart; e < stop; e++) begin
      longint signed base = store.frozen ? store.pa[e] : physical(store, e);
      if (base < 0 || !store.maybe(e)) continue;
      if (base + store.eew_bytes <= addr || addr + bytes <= base) continue;
      if (!pending_only) return 1'b1;
      for (int b = 0; b < store.eew_bytes; b++) begin
        if (base + b >= addr && base + b < addr + bytes &&
            (!store.completed[e*store.eew_bytes+b] || pending_write_of(store, base + b)))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // READS
  task automatic accept_read();
    longint unsigned low = 64'(m_axi_araddr);
    longint unsigned high = low + 32 * (m_axi_arlen + 1);
    read_record      read = new;

    read.insn  = null;
    read.beats = m_axi_arlen + 1;
    read.got   = 0;

    foreach (insns[i]) begin
      insn_record insn = insns[i];
      // Element-wise modes read one run of consecutive elements per beat, so
      // a beat is read again when elements of other lines come between.
      bit run = insn.mode inside {MODE_STRIDED, MODE_INDEXED_UNORDERED, MODE_INDEXED_ORDERED} ||
          insn.fields > 1;
      if (insn.kind != KIND_LOAD || insn.trapped && insn.read_limit == 0) continue;
      for (int e = insn.vstart; e < insn.read_limit; e++) begin
        longint signed addr;
        bit inside_read;
        if (!insn.may_read(e)) continue;
        addr = physical(insn, e);
        inside_read = addr >= 0 && addr >= low && addr + insn.eew_bytes <= high;
        if (run && read.elements.size() != 0 && (!inside_read || insn.issued[e] != 0)) break;
        if (insn.issued[e] == 0 && inside_read) read.elements.push_back(e);
      end
      if (read.elements.size() != 0) begin
        read.insn = insn;
        break;
      end
    end

    if (read.insn == null) begin
      if (explained_by_ghost(low, high)) begin
        read.ghost = 1'b1;
        stat_ghost_reads++;
      end else if (already_read(low, high))
        violation($sformatf("read of %h (ID %0d) covers only elements read before", low, m_axi_arid
                  ));
      else
        violation($sformatf(
                  "read of %h (%0d beats, ID %0d) matches no element still to read",
                  low,
                  read.beats,
                  m_axi_arid
                  ));
    end else begin
      foreach (read.elements[k]) begin
        read.insn.issued[read.elements[k]]++;
        stat_elements_read++;
      end
      check_older_stores(read.insn, read.elements);
    end
    reads[m_axi_arid] = read;
    read_busy[m_axi_arid] = 1'b1;
  endtask

  function automatic bit explained_by_ghost(longint unsigned low, longint unsigned high);
    foreach (ghosts[i]) begin
      for (int e = ghosts[i].vstart; e < ghosts[i].read_limit; e++) begin
        longint signed addr = physical(ghosts[i], e);
        if (addr >= 0 && addr >= low && addr + ghosts[i].eew_bytes <= high) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit already_read(longint unsigned low, longint unsigned high);
    foreach (insns[i]) begin
      if (insns[i].kind != KIND_LOAD) continue;
      for (int e = insns[i].vstart; e < insns[i].evl; e++) begin
        longint signed addr;
        if (insns[i].issued[e] == 0) continue;
        addr = physical(insns[i], e);
        if (addr >= 0 && addr >= low && addr + insns[i].eew_bytes <= high) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_older_stores(insn_record load, int elements[$]);
    foreach (insns[i]) begin
      insn_record store = insns[i];
      if (store.seq >= load.seq) break;
      if (store.kind != KIND_STORE || store.limit == 0) continue;
      foreach (elements[k]) begin
        longint signed addr = physical(load, elements[k]);
        if (store_covers(store, addr, load.eew_bytes, 1'b1)) begin
          flag(load, $sformatf(
               "element %0d read while older %s has not written it", elements[k], describe(store)));
          break;
        end
      end
    end
  endtask

  task automatic accept_read_beat();
    read_record read;
    if (!read_busy[m_axi_rid]) begin
      violation($sformatf("read data for idle ID %0d", m_axi_rid));
      return;
    end
    read = reads[m_axi_rid];
    read.got++;
    if (read.insn != null) read.insn.last_beat = cycle;
    if (read.ghost || read.insn != null && read.insn.killed) stat_ghost_beats++;
    else if (s_kill && !read.insn.retired && !(s_retire_valid && read.insn == next_unretired()))
      stat_kill_cycle_beats++;
    if (!m_axi_rlast) return;
    if (read.got != read.beats)
      violation($sformatf("RLAST after %0d of %0d beats on ID %0d", read.got, read.beats, m_axi_rid
                ));
    if (read.insn != null) foreach (read.elements[k]) read.insn.answered[read.elements[k]] = 1'b1;
    read_busy[m_axi_rid] = 1'b0;
  endtask

  // WRITES
  // The L2 may take W ahead of its AW. Addresses and data are paired in
  // arrival order, and the write is judged once it has both. A line write is
  // judged beat by beat and answered by one B response. Writes awaiting B are
  // kept in issue order, and a B response answers the oldest on its ID.
  task automatic pair_writes();
    while (aw_waiting.size() != 0 && w_waiting.size() != 0) begin
      void'(w_last_waiting.pop_front());
      accept_write(aw_waiting.pop_front(), w_waiting.pop_front());
    end
  endtask

  // Elements of one store that share a beat may leave as one write, later
  // elements overwriting earlier ones, so a write carries the claims of a run
  // of elements on its bytes. An unordered scatter's write carries the same
  // runs, each from the lowest element still owing one of its bytes, so a
  // repeated index further on keeps its claim for a later write.
  task automatic accept_write(write_record write, bit [31:0] strobes);
    insn_record      store = null;
    longint unsigned strobed               [$];

    for (int b = 0; b < 32; b++) if (strobes[b]) strobed.push_back(write.addr + b);

    // The write goes to the oldest store whose next run fits it (an
    // unordered scatter that owes all of its bytes), then to the oldest
    // unordered scatter owing any of them, then to the oldest store owing
    // any, whose write is then reported, and last to the youngest unordered
    // scatter that has written all of them. Strobes alone cannot tell a
    // store's second write of bytes it may have carried already from a
    // younger store's write of the same bytes, so such a write is kept as a
    // spare that a younger store can take at a done report (see
    // settle_spares).
    write.strobes = strobes;
    for (int pass = 0; pass < 3 && store == null; pass++) begin
      foreach (insns[i]) begin
        int owed = 0;
        bit fits;
        if (insns[i].kind != KIND_STORE || !insns[i].reported) continue;
        foreach (strobed[k]) owed += store_owes(insns[i], strobed[k]);
        if (order_free(insns[i])) fits = owed != 0 && (owed == strobed.size() || pass == 1);
        else if (pass == 2) fits = owed != 0;
        else fits = pass == 0 && strobed.size() != 0 && carry_run(insns[i], write, strobes, 1'b0);
        if (fits) begin
          store = insns[i];
          break;
        end
      end
    end
    if (store == null && strobed.size() != 0) begin
      for (int i = insns.size() - 1; i >= 0 && store == null; i--) begin
        int held = 0;
        if (insns[i].kind != KIND_STORE || !insns[i].reported || !order_free(insns[i])) continue;
        foreach (strobed[k]) held += element_at(insns[i], strobed[k]) >= 0;
        if (held == strobed.size()) begin
          store = insns[i];
          stat_rewrites++;
        end
      end
    end

    if (store == null) begin
      if (strobed.size() != 0)
        violation(
            $sformatf(
            "write to %h (strobes %h) matches no store byte still to write", write.addr, strobes));
    end else begin
      if (!store.retired)
        flag(store, $sformatf("bytes at %h written before it retired", write.addr));

      if (order_free(store)) begin
        // From the lowest element still owing each byte, the run of
        // consecutive elements inside the write. A repeated index further
        // on is written again later and keeps its claim until then.
        int starts[$];
        foreach (strobed[k]) begin
          int e = element_at(store, strobed[k]);
          if (e < 0)
            flag(store, $sformatf("byte %h written, not in any active element", strobed[k]));
          else if (store.written[byte_offset(store, e, strobed[k])] == 0) starts.push_back(e);
          write.bytes.push_back(strobed[k]);
        end
        foreach (starts[k]) begin
          if (element_inside(store, starts[k], strobes, write.addr)) begin
            for (int x = starts[k]; x < store.limit && element_inside(store, x, strobes, write.addr);
                 x++)
              claim_element(store, x, write);
          end else begin
            // part of an element: only its strobed bytes
            foreach (strobed[j]) begin
              int offset = byte_offset(store, starts[k], strobed[j]);
              if (!covers(store, starts[k], strobed[j]) || store.written[offset] != 0) continue;
              store.written[offset]++;
              write.claims.push_back(offset);
              stat_bytes_written++;
            end
          end
        end
      end else begin
        void'(carry_run(store, write, strobes, 1'b1));
        foreach (strobed[k]) write.bytes.push_back(strobed[k]);
        if (write.claims.size() == 0 && !write.second) begin
          spare.push_back(write);
          if (spare.size() > 64) void'(spare.pop_front());
        end
      end

      check_order_against_older(store, write);
      note_passed_loads(store);
    end
    write.insn = store;
    check_write_id(write);
    if (write.second && last_pending(write.id) >= 0) begin
      write_record first_beat = pending[last_pending(write.id)];
      foreach (write.bytes[k]) first_beat.bytes.push_back(write.bytes[k]);
      foreach (write.claims[k]) first_beat.claims.push_back(write.claims[k]);
      if (first_beat.insn == null) first_beat.insn = store;
      else if (store != null && first_beat.insn != store)
        violation($sformatf("line write to %h serves two stores", write.addr));
    end else begin
      pending.push_back(write);
      if (pending.size() > stat_max_pending) stat_max_pending = pending.size();
    end
  endtask

  // Stores other than unordered scatters write runs of consecutive elements
  // in element order. Elements whose bytes a write already holds can ride
  // along or not, so the model keeps the range [run_low, run_high] of
  // elements the next write may start at. A write is legal when some start in
  // that range gives a run whose bytes are exactly its strobes. Inactive
  // elements belong to any run. Every claim such a run could carry is taken,
  // unless the call only asks whether a run fits.
  function automatic bit carry_run(insn_record store, write_record write, bit [31:0] strobes,
                                   bit apply);
    int new_low = -1;
    int new_high = -1;
    int start = store.run_low;
    while (start <= store.run_high && start < store.limit) begin
      bit [31:0] bytes = 0;
      int stop = start;
      int fit = -1;  // first element at which the run holds every strobe
      while (stop < store.limit && element_inside(store, stop, strobes, write.addr)) begin
        bytes |= element_strobes(store, stop, write.addr);
        if (fit < 0 && bytes == strobes) fit = stop;
        stop++;
      end
      if (fit >= 0) begin
        if (new_low < 0) new_low = fit + 1;
        new_high = stop;
        if (apply) for (int e = start; e < stop; e++) claim_element(store, e, write);
      end
      start = stop + 1;
    end
    if (!apply) return new_low >= 0;
    if (new_low < 0) begin
      flag(store, $sformatf(
           "write to %h (strobes %h) is no run of elements starting at %0d to %0d", write.addr,
           strobes, store.run_low, store.run_high));
      return 1'b0;
    end
    store.run_low  = new_low;
    store.run_high = new_high;
    return 1'b1;
  endfunction

  function automatic bit [31:0] element_strobes(insn_record store, int element,
                                                longint unsigned beat);
    longint signed base = store.pa[element];
    bit [31:0] bytes = 0;
    if (!store.maybe(element) || base < 0) return 0;
    for (int b = 0; b < store.eew_bytes; b++) bytes[base-beat+b] = 1'b1;
    return bytes;
  endfunction

  function automatic void claim_element(insn_record store, int element, write_record write);
    if (!store.maybe(element) || store.pa[element] < 0) return;
    for (int b = 0; b < store.eew_bytes; b++) begin
      int offset = element * store.eew_bytes + b;
      if (store.written[offset] != 0) continue;
      store.written[offset]++;
      write.claims.push_back(offset);
      stat_bytes_written++;
    end
  endfunction

  function automatic bit order_free(insn_record store);
    return store.mode == MODE_INDEXED_UNORDERED;
  endfunction

  function automatic bit covers(insn_record store, int element, longint unsigned addr);
    longint signed base = store.pa[element];
    return store.maybe(element) && base >= 0 && addr >= base && addr < base + store.eew_bytes;
  endfunction

  // Every byte of the element is strobed in this beat, or the element is inactive.
  function automatic bit element_inside(insn_record store, int element, bit [31:0] strobes,
                                        longint unsigned beat);
    longint signed base = store.pa[element];
    if (!store.maybe(element)) return 1'b1;
    if (base < 0 || base < beat || base + store.eew_bytes > beat + 32) return 1'b0;
    for (int b = 0; b < store.eew_bytes; b++) if (!strobes[base-beat+b]) return 1'b0;
    return 1'b1;
  endfunction

  // Elements that share a byte (a zero stride, repeated indices) owe it in
  // element order: the lowest that has not written it yet.
  function automatic int element_at(insn_record store, longint unsigned addr);
    int first = -1;
    for (int e = store.vstart; e < store.limit; e++) begin
      if (covers(store, e, addr)) begin
        if (store.written[byte_offset(store, e, addr)] == 0) return e;
        if (first < 0) first = e;
      end
    end
    return first;
  endfunction

  function automatic int byte_offset(insn_record store, int element, longint unsigned addr);
    longint signed base = store.pa[element];
    longint signed delta = longint'(addr) - base;
    return element * store.eew_bytes + int'(delta);
  endfunction

  function automatic bit store_owes(insn_record store, longint unsigned addr);
    int e = element_at(store, addr);
    if (e < 0) return 1'b0;
    return store.written[byte_offset(store, e, addr)] == 0;
  endfunction

  function automatic int last_pending(bit [3:0] id);
    for (int i = pending.size() - 1; i >= 0; i--) if (pending[i].id == id) return i;
    return -1;
  endfunction

  function automatic bit pending_write_of(insn_record store, longint unsigned addr);
    foreach (pending[i]) begin
      if (pending[i].insn != store) continue;
      foreach (pending[i].bytes[k]) if (pending[i].bytes[k] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A write may go out behind writes that await B only on their own ID, so
  // that the L2 performs it after them: every pending write that shares a
  // byte with it, and every pending write of the same ordered scatter. A
  // write that overlaps nothing takes an ID with nothing pending, where a
  // write to the same line counts as overlapping.
  task automatic check_write_id(write_record write);
    bit shares_id = 1'b0;
    bit two_ids = 1'b0;
    foreach (pending[i]) begin
      write_record other = pending[i];
      bit overlaps = 1'b0;
      if (write.second && i == last_pending(write.id)) continue;
      foreach (write.bytes[k])
        foreach (other.bytes[j]) if (write.bytes[k] == other.bytes[j]) overlaps = 1'b1;
      if (other.id == write.id) begin
        if (overlaps || other.addr >> 6 == write.addr >> 6 ||
            write.insn != null && other.insn == write.insn &&
            write.insn.mode == MODE_INDEXED_ORDERED)
          shares_id = 1'b1;
        continue;
      end
      if (other.addr >> 5 == write.addr >> 5) two_ids = 1'b1;
      if (overlaps && !(write.insn != null && other.insn == write.insn && order_free(write.insn)))
        violation($sformatf(
                  "write to %h on ID %0d overlaps a write to %h still awaiting B on ID %0d",
                  write.addr,
                  write.id,
                  other.addr,
                  other.id
                  ));
      else if (SAME_ID_WRITES && write.insn != null && other.insn == write.insn &&
               write.insn.mode == MODE_INDEXED_ORDERED)
        flag(write.insn, $sformatf(
             "ordered scatter writes %h on ID %0d while its write to %h awaits B on ID %0d",
             write.addr,
             write.id,
             other.addr,
             other.id
             ));
    end
    if (SAME_ID_WRITES && !write.second && !shares_id && last_pending(write.id) >= 0)
      violation($sformatf(
                "write to %h takes ID %0d, busy with writes it does not overlap", write.addr, write.id
                ));
    if (two_ids && !write.second) stat_beat_two_ids++;
  endtask

  // Older stores must have written every byte of this write, and older loads
  // must have every read of this line answered. Pending writes of those
  // bytes are checked by ID above.
  task automatic check_order_against_older(insn_record store, write_record write);
    longint unsigned line = write.addr >> 6;
    foreach (insns[i]) begin
      insn_record older = insns[i];
      if (older.seq >= store.seq) break;
      if (older.kind == KIND_STORE) begin
        string who = describe(older);
        foreach (write.bytes[k]) begin
          if (store_owes(older, write.bytes[k])) begin
            flag(store, $sformatf("byte %h written before %s wrote it", write.bytes[k], who));
            break;
          end
        end
      end else if (older.kind == KIND_LOAD) begin
        for (int e = older.vstart; e < older.limit; e++) begin
          longint signed addr = physical(older, e);
          if (addr < 0 || longint'(addr) >> 6 != line) continue;
          if (older.maybe(e) && !older.answered[e] && (older.sure(e) || older.issued[e] != 0)) begin
            string who = describe(older);
            flag(store, $sformatf(
                 "line %h written while %s still reads element %0d", write.addr, who, e));
            break;
          end
        end
      end
    end
  endtask

  // A younger store's write that leaves while an older gather still has
  // reads to issue or answer has passed that gather.
  task automatic note_passed_loads(insn_record store);
    foreach (insns[i]) begin
      insn_record older = insns[i];
      bit open = 1'b0;
      if (older.seq >= store.seq) break;
      if (older.kind != KIND_LOAD ||
          !(older.mode inside {MODE_INDEXED_UNORDERED, MODE_INDEXED_ORDERED}))
        continue;
      for (int e = older.vstart; e < older.read_limit && !open; e++)
        if (older.maybe(e) && !older.answered[e] && (older.sure(e) || older.issued[e] != 0))
          open = 1'b1;
      if (open) begin
        if (older.passed_at.size() == 0) stat_passed_loads++;
        older.passed_at.push_back(cycle);
      end
    end
  endtask

  task automatic accept_write_response();
    write_record write;
    int index = -1;
    foreach (pending[i]) begin
      if (pending[i].id == m_axi_bid) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      violation($sformatf("write response for idle ID %0d", m_axi_bid));
      return;
    end
    write = pending[index];
    write.answered = 1'b1;
    if (write.insn != null) foreach (write.claims[k]) write.insn.completed[write.claims[k]] = 1'b1;
    pending.delete(index);
  endtask
  // DONE
  // At a store's done report, a spare write of its own that still awaits B
  // goes to a younger store whose run fits it, and a store with elements
  // still to carry takes a spare of an older store that fits its run.
  task automatic settle_spares(insn_record store);
    write_record kept[$];
    foreach (spare[i]) begin
      write_record write = spare[i];
      bit moved = 1'b0;
      if (write.insn == store && !write.answered) begin
        foreach (insns[k]) begin
          insn_record younger = insns[k];
          if (younger.seq <= store.seq || younger.kind != KIND_STORE || !younger.reported ||
              order_free(younger))
            continue;
          if (carry_run(younger, write, write.strobes, 1'b0)) begin
            write.insn = younger;
            void'(carry_run(younger, write, write.strobes, 1'b1));
            moved = 1'b1;
            break;
          end
        end
      end else if (write.insn != null && write.insn.seq < store.seq &&
                   store_unfinished(store) && carry_run(store, write, write.strobes, 1'b0)) begin
        write.insn = store;
        void'(carry_run(store, write, write.strobes, 1'b1));
        if (write.answered) foreach (write.claims[k]) store.completed[write.claims[k]] = 1'b1;
        moved = 1'b1;
      end
      if (!moved) kept.push_back(write);
    end
    spare = kept;
  endtask

  function automatic bit store_unfinished(insn_record store);
    int e = store.run_high;
    while (e < store.limit && !store.sure(e)) e++;
    return e < store.limit;
  endfunction

  task automatic check_done(insn_record insn);
    if (m_done_tag != insn.tag[TAG_W-1:0])
      flag(insn, $sformatf("done carries tag %0h", m_done_tag));
    if (insn.kind == KIND_STORE && !order_free(insn)) settle_spares(insn);
    insn.done = 1'b1;
    if (insn.kind == KIND_LOAD && insn.passed_at.size() != 0 &&
        insn.last_beat - insn.passed_at[0] > stat_pass_lead)
      stat_pass_lead = insn.last_beat - insn.passed_at[0];
    if (insn.kind == KIND_LOAD) begin
      for (int e = insn.vstart; e < insn.read_limit; e++) begin
        string problem = "";
        if (insn.issued[e] > 1)
          problem = $sformatf("element %0d read %0d times", e, insn.issued[e]);
        else if (e < insn.limit && insn.sure(e) && insn.issued[e] == 0)
          problem = $sformatf("element %0d never read", e);
        else if (insn.issued[e] != 0 && !insn.answered[e])
          problem = $sformatf("done before element %0d was answered", e);
        if (problem != "") begin
          flag(insn, problem);
          break;
        end
      end
    end else if (insn.kind == KIND_STORE) begin
      string problem = "";
      int active = 0;
      for (int e = insn.vstart; e < insn.limit; e++) active += insn.sure(e);
      if (active > stat_long_store_elements) begin
        stat_long_store_elements = active;
        stat_long_store_cycles   = cycle - insn.accepted_at;
      end
      for (int e = insn.vstart; e < insn.limit && problem == ""; e++) begin
        for (int b = 0; b < insn.eew_bytes; b++) begin
          int offset = e * insn.eew_bytes + b;
          if (insn.sure(e) && insn.written[offset] == 0)
            problem = $sformatf("element %0d never written", e);
          else if (insn.written[offset] != 0 && !insn.completed[offset])
            problem = $sformatf("done before the write of element %0d was answered", e);
        end
      end
      if (problem == "" && !order_free(insn) && store_unfinished(insn))
        problem = $sformatf("no write carried element %0d", insn.run_high);
      foreach (pending[i])
        if (problem == "" && pending[i].insn == insn)
          problem = $sformatf("done before the write to %h was answered", pending[i].addr);
      if (problem != "") flag(insn, problem);
    end
  endtask

  // KILL AND RESET
  task automatic kill_unretired();
    insn_record kept[$];
    foreach (insns[i]) begin
      if (insns[i].retired) kept.push_back(insns[i]);
      else begin
        insns[i].killed = 1'b1;
        if (insns[i].kind == KIND_LOAD) ghosts.push_back(insns[i]);
      end
    end
    insns = kept;
    spec_vl = committed_vl;
    spec_vtype = committed_vtype;
    while (ghosts.size() > 64) void'(ghosts.pop_front());
  endtask

  task automatic reset_model();
    insns.delete();
    ghosts.delete();
    aw_waiting.delete();
    w_waiting.delete();
    w_last_waiting.delete();
    pages.delete();
    mega_pages.delete();
    page_faults.delete();
    read_busy = 0;
    ar_matched = 1'b0;
    walk_busy = 0;
    pending.delete();
    spare.delete();
    spec_vl = 0;
    spec_vtype = 64'h8000_0000_0000_0000;
    committed_vl = 0;
    committed_vtype = 64'h8000_0000_0000_0000;
  endtask

  function automatic bit anything_open();
    foreach (insns[i]) if (!insns[i].done) return 1'b1;
    return read_busy != 0 || pending.size() != 0 || aw_waiting.size() != 0 ||
        w_waiting.size() != 0 || walk_busy != 0;
  endfunction

  // OBSERVATION
  bit rst_last = 1'b1;

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      reset_model();
    end else begin
      insn_record insn;

      // walker answers first, so a read in the same cycle can use them
      if (m_ptw_valid && m_ptw_ready) begin
        walks[m_ptw_id].vpn   = m_ptw_vpn;
        walks[m_ptw_id].store = m_ptw_store;
        walk_busy[m_ptw_id]   = 1'b1;
      end
      if (s_ptw_valid) begin
        translation_t page;
        bit [26:0]    vpn;
        vpn = walks[s_ptw_id].vpn;
        if (!walk_busy[s_ptw_id]) violation($sformatf("walk answer for idle ID %0d", s_ptw_id));
        walk_busy[s_ptw_id] = 1'b0;
        page.ppn = s_ptw_ppn;
        page.mega = s_ptw_mega;
        page.perm = s_ptw_perm;
        if (s_ptw_fault != `BV_PTW_OK) page_faults[vpn] = s_ptw_fault;
        else if (s_ptw_mega) mega_pages[vpn[26:9]] = page;
        else pages[vpn] = page;
      end
      if (s_flush_valid && s_flush_ready) begin
        pages.delete();
        mega_pages.delete();
        page_faults.delete();
      end

      // results of the vsetvl family
      if (m_result_valid && m_result_vcfg) begin
        foreach (insns[i]) begin
          if (insns[i].tag[TAG_W-1:0] != m_result_tag || insns[i].killed) continue;
          if (m_result_vl != insns[i].vl_after || m_result_vtype != insns[i].vtype_after)
            flag(insns[i], $sformatf(
                 "vl %0d vtype %h, expected vl %0d vtype %h",
                 m_result_vl,
                 m_result_vtype,
                 insns[i].vl_after,
                 insns[i].vtype_after
                 ));
          break;
        end
      end

      // AXI
      // A request is matched when ARVALID rises, because the load it belongs to may be killed
      // while the L2 holds ARREADY low.
      if (m_axi_arvalid && !ar_matched) accept_read();
      ar_matched = m_axi_arvalid && !m_axi_arready;
      if (m_axi_rvalid && m_axi_rready) accept_read_beat();
      if (m_axi_awvalid && m_axi_awready) begin
        for (int b = 0; b <= int'(m_axi_awlen); b++) begin
          write_record write;
          write        = new;
          write.id     = m_axi_awid;
          write.addr   = 64'(m_axi_awaddr) + 64'(32 * b);
          write.second = b != 0;
          write.insn   = null;
          aw_waiting.push_back(write);
        end
      end
      // The second beat of a line may be taken while its AW still waits, but no data of a
      // later write.
      if (m_axi_wvalid && m_axi_wready) begin
        foreach (w_last_waiting[k])
          if (w_last_waiting[k])
            violation("write data taken while earlier data still waits for its address");
        if (aw_waiting.size() == 0 && !(m_axi_awvalid && m_axi_awready)) stat_w_first++;
        w_waiting.push_back(m_axi_wstrb);
        w_last_waiting.push_back(m_axi_wlast);
      end
      pair_writes();
      if (m_axi_bvalid && m_axi_bready) accept_write_response();

      // status, in program order; a status in the kill cycle is void
      if (m_status_valid && m_status_ready && !s_kill) begin
        insn = next_unreported();
        if (insn == null) violation("status with no instruction waiting for one");
        else check_status(insn);
      end

      // retire, then kill
      if (s_retire_valid) begin
        insn = null;
        foreach (insns[i]) begin
          if (!insns[i].retired) begin
            insn = insns[i];
            break;
          end
        end
        if (insn == null || !insn.reported) violation("retire of an instruction without status");
        else begin
          insn.retired = 1'b1;
          committed_vl = insn.vl_after;
          committed_vtype = insn.vtype_after;
        end
      end
      if (s_kill) kill_unretired();

      // done, in program order of retired instructions
      if (m_done_valid) begin
        if (insns.size() == 0 || !insns[0].retired)
          violation("done with no retired instruction open");
        else begin
          check_done(insns[0]);
          void'(insns.pop_front());
        end
      end

      // idle is judged before this cycle's new instruction counts
      if (idle && !rst_last && anything_open())
        violation("idle with instructions or transactions open");

      // new instruction
      if (s_insn_valid && s_insn_ready && !s_kill) accept_insn();
    end
    rst_last = rst;
  end

  final begin
    report();
  end

endmodule
