`include "bv_defs.vh"

module bv_mem_status (
    input wire    clk,
    input wire    rst,
    input longint cycle
);

  // A unit is an element, or a whole segment for segment forms.

  typedef struct {
    string       name;
    bit          store;
    int          tag;
    bit [31:0]   bits;
    bit [1023:0] mask;
    longint      accepted;
    longint      arrived;
    longint      reported;
    int          body;          // elements or segments from vstart to vl - 1
    int          active;        // the active ones among them
    int          fields;
    int          index_groups;  // 256-bit groups of indices from vstart to vl - 1
    bit          trapped;
  } access_t;

  bit             on;
  string          prefix;
  int             slack = -1;  // cycles allowed over the per-unit terms, none checked below 0
  bit      [63:0] vtype;
  access_t        accesses[$];
  int             errors;

  initial begin
    on = $value$plusargs("measure_status=%s", prefix);
    void'($value$plusargs("status_slack=%d", slack));
  end

  function automatic void fail(string message);
    errors++;
    $error("mem_status: cycle %0d: %s", cycle, message);
  endfunction

  // DECODE
  function automatic bit vector_access(bit [31:0] bits);
    if (bits[6:0] != 7'h07 && bits[6:0] != 7'h27) return 1'b0;
    return bits[14:12] == 3'd0 || bits[14:12] >= 3'd5;
  endfunction

  // Unit-stride, whole-register, mask and fault-only-first accesses move by
  // line. A unit-stride segment access runs as a strided one.
  function automatic bit element_mode(bit [31:0] bits);
    if (bits[27:26] != 2'b00) return 1'b1;
    if (bits[24:20] == 5'b01000 || bits[24:20] == 5'b01011) return 1'b0;
    return bits[31:29] != 3'd0;
  endfunction

  function automatic int width_bits(bit [2:0] width);
    return width == 3'd0 ? 8 : 8 << width[1:0];
  endfunction

  function automatic string lmul_name(bit [2:0] lmul);
    string names[8] = '{"m1", "m2", "m4", "m8", "m_reserved", "mf8", "mf4", "mf2"};
    return names[lmul];
  endfunction

  function automatic string access_name(bit [31:0] bits);
    string modes[4] = '{"unit", "unordered", "strided", "ordered"};
    bit    indexed = bits[26];
    int    eew = indexed ? 8 << vtype[5:3] : width_bits(bits[14:12]);
    string name = {bits[6:0] == 7'h27 ? "store_" : "load_", modes[bits[27:26]]};
    if (bits[31:29] != 3'd0) name = $sformatf("%s_seg%0d", name, bits[31:29] + 1);
    name = $sformatf("%s_e%0d", name, eew);
    if (indexed) name = $sformatf("%s_i%0d", name, width_bits(bits[14:12]));
    name = {name, "_", lmul_name(vtype[2:0])};
    if (!bits[25]) name = {name, "_masked"};
    if (tb_top.s_insn_vstart != 0) name = {name, "_resumed"};
    return name;
  endfunction

  function automatic void take_vsetvl(bit [31:0] bits, bit [63:0] rs2);
    if (bits[6:0] != 7'h57 || bits[14:12] != 3'd7) return;
    if (!bits[31]) vtype = 64'(bits[30:20]);
    else if (bits[30]) vtype = 64'(bits[29:20]);
    else vtype = rs2;
  endfunction

  // SAMPLING
  task automatic take_acceptance();
    access_t   access;
    bit [31:0] bits = tb_top.s_insn_bits;
    if (!(tb_top.s_insn_valid && tb_top.s_insn_ready && !tb_top.s_kill)) return;
    take_vsetvl(bits, tb_top.s_insn_rs2);
    if (!vector_access(bits)) return;
    access.name     = element_mode(bits) ? access_name(bits) : "";
    access.store    = bits[6:0] == 7'h27;
    access.tag      = int'(tb_top.s_insn_tag);
    access.bits     = bits;
    access.mask     = tb_top.insn_mask;
    access.accepted = cycle;
    access.arrived  = -1;
    access.reported = -1;
    access.fields   = bits[31:29] + 1;
    access.trapped  = 1'b0;
    accesses.push_back(access);
  endtask

  // Each queue hands its unit the oldest access of its kind, one micro-op
  // each, so a transfer is matched by order and checked by its bits.
  task automatic take_arrival(bit store, bit [`BV_UOP_W-1:0] uop);
    int vl     = int'(uop[`BV_UOP_VL]);
    int vstart = int'(uop[`BV_UOP_VSTART]);
    foreach (accesses[index])
    if (accesses[index].store == store && accesses[index].arrived < 0) begin
      if (uop[31:0] != accesses[index].bits) begin
        fail($sformatf("%s queue handed %h to its unit, %h (tag %h) was expected",
                       store ? "store" : "load", uop[31:0], accesses[index].bits, accesses[index].tag));
        return;
      end
      accesses[index].arrived = cycle;
      accesses[index].body    = vl > vstart ? vl - vstart : 0;
      accesses[index].active  = 0;
      for (int element = vstart; element < vl; element++)
      if (accesses[index].bits[25] || accesses[index].mask[element]) accesses[index].active++;
      accesses[index].index_groups = 0;
      if (accesses[index].bits[26] && vl > vstart) begin
        int index_bits = width_bits(accesses[index].bits[14:12]);
        accesses[index].index_groups = (vl * index_bits + 255) / 256 - vstart * index_bits / 256;
      end
      return;
    end
    fail($sformatf("%s queue handed %h to its unit with no access waiting", store ? "store" : "load",
                   uop[31:0]));
  endtask

  task automatic take_status();
    if (!(tb_top.m_status_valid && tb_top.m_status_ready)) return;
    foreach (accesses[index])
    if (accesses[index].tag == int'(tb_top.m_status_tag) && accesses[index].reported < 0) begin
      if (accesses[index].arrived < 0)
        fail($sformatf("status of tag %h before its unit took it", accesses[index].tag));
      accesses[index].reported = cycle;
      accesses[index].trapped  = tb_top.m_status_trap;
      return;
    end
  endtask

  always @(negedge clk) begin
    if (!on) begin
    end else if (rst) begin
      accesses.delete();
      vtype = 64'h8000_0000_0000_0000;
    end else begin
      if (tb_top.s_kill) fail("kill seen, the status measure needs a run without kills");
      take_acceptance();
      if (tb_top.probe.load_taken()) take_arrival(1'b0, tb_top.probe.load_uop());
      if (tb_top.probe.store_taken()) take_arrival(1'b1, tb_top.probe.store_uop());
      take_status();
    end
  end

  // REPORT
  function automatic real ratio(longint cycles, int divisor);
    return divisor > 0 ? real'(cycles) / divisor : real'(cycles);
  endfunction

  // A cycle per unit of the body and per further field of an active segment,
  // and 9 per group of indices, as the store unit's cursor spends them.
  function automatic int unit_terms(access_t access);
    return access.body + (access.fields - 1) * access.active + 9 * access.index_groups;
  endfunction

  function automatic int report();
    real   worst_accept[string];
    real   worst_arrival[string];
    real   worst_body[string];
    real   worst_field[string];
    int    count[string];
    int    fields_of[string];
    real   overall = 0.0;
    string overall_name = "";
    int    excess = -1000000;
    string excess_name = "";
    if (!on) return 0;
    foreach (accesses[index]) begin
      access_t access = accesses[index];
      real     from_accept;
      real     from_arrival;
      real     over_body;
      real     per_field;
      if (access.name == "") continue;
      if (access.reported < 0) begin
        fail($sformatf("%s (tag %h) accepted at cycle %0d never reported its status", access.name,
                       access.tag, access.accepted));
        continue;
      end
      if (access.trapped) continue;
      from_accept  = ratio(access.reported - access.accepted, access.active);
      from_arrival = ratio(access.reported - access.arrived, access.active);
      over_body    = ratio(access.reported - access.arrived, access.body);
      per_field    = ratio(access.reported - access.arrived, access.active * access.fields);
      $display(
          "mem_status: %s tag %h body %0d active %0d fields %0d index_groups %0d accepted %0d arrived %0d reported %0d: %0d from acceptance, %0d from arrival",
          access.name, access.tag, access.body, access.active, access.fields, access.index_groups,
          access.accepted, access.arrived, access.reported, access.reported - access.accepted,
          access.reported - access.arrived);
      if (!count.exists(access.name)) begin
        count[access.name] = 0;
        worst_accept[access.name] = 0.0;
        worst_arrival[access.name] = 0.0;
        worst_body[access.name] = 0.0;
        worst_field[access.name] = 0.0;
      end
      count[access.name]++;
      fields_of[access.name] = access.fields;
      if (from_accept > worst_accept[access.name]) worst_accept[access.name] = from_accept;
      if (from_arrival > worst_arrival[access.name]) worst_arrival[access.name] = from_arrival;
      if (over_body > worst_body[access.name]) worst_body[access.name] = over_body;
      if (per_field > worst_field[access.name]) worst_field[access.name] = per_field;
      if (from_arrival > overall) begin
        overall = from_arrival;
        overall_name = access.name;
      end
      if (access.reported - access.arrived - unit_terms(access) > excess) begin
        excess = int'(access.reported - access.arrived) - unit_terms(access);
        excess_name = $sformatf("%s, tag %h", access.name, access.tag);
      end
    end
    if (count.size() == 0) fail("no element-mode load or store reported, the measure did not run");
    foreach (count[name]) begin
      $display("MEASURE %s_%s_accept_to_status_per_unit %0.2f", prefix, name, worst_accept[name]);
      $display("MEASURE %s_%s_arrival_to_status_per_unit %0.2f", prefix, name, worst_arrival[name]);
      if (fields_of[name] > 1)
        $display("MEASURE %s_%s_arrival_to_status_per_active_field %0.2f", prefix, name,
                 worst_field[name]);
      $display("MEASURE %s_%s_arrival_to_status_per_body_unit %0.2f (%0d measured)", prefix, name,
               worst_body[name], count[name]);
    end
    $display("MEASURE %s_worst_arrival_to_status_per_unit %0.2f (%s)", prefix, overall,
             overall_name);
    if (slack >= 0) begin
      $display("MEASURE %s_worst_over_unit_terms %0d %0d (%s)", prefix, excess, slack, excess_name);
      if (excess > slack)
        tb_top.missed({prefix, "_worst_over_unit_terms"}, $sformatf("%0d", excess),
                      $sformatf("%0d", slack));
    end else
      $display("MEASURE %s_worst_over_unit_terms %0d (%s)", prefix, excess, excess_name);
    return errors;
  endfunction

endmodule
