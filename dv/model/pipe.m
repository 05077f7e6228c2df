const
  INSNS: 4;
  LINES: 2;
  RIDS: 2;
  WIDS: 2;
  LISTEN_AT_ACCEPT: true;  -- requester counts walk_done from the cycle its lookup is accepted

type
  insn_t: 0..INSNS-1;
  line_t: 0..LINES-1;
  rid_t: 0..RIDS-1;
  wid_t: 0..WIDS-1;
  rid_opt: 0..RIDS;
  wid_opt: 0..WIDS;
  value_t: 0..INSNS;
  count_t: 0..RIDS;

  kind_t: enum { LOAD, STORE };
  loc_t: enum { SCHED, UNIT, FIN, GONE };
  phase_t: enum { LOOKUP, ANSWER, WALKWAIT, TRANSLATED, SENT };

  insn_rec: record
    kind: kind_t;
    line: line_t;
    loc: loc_t;
    phase: phase_t;
    retired: boolean;
    hit: boolean;        -- registered lookup answer
    walk_seen: boolean;
    rid: rid_t;
    wid: wid_t;
  end;

  rid_rec: record
    busy: boolean;
    owner: insn_t;
    killed: boolean;
    arrived: boolean;
    queued: boolean;
    value: value_t;
  end;

  wid_rec: record
    busy: boolean;
    owner: insn_t;
    line: line_t;
    performed: boolean;
  end;

var
  insn: array [insn_t] of insn_rec;
  rid: array [rid_t] of rid_rec;
  wid: array [wid_t] of wid_rec;
  order: array [rid_t] of rid_t;   -- read IDs in request order
  order_count: count_t;
  mem: array [line_t] of value_t;
  last_writer: array [line_t] of value_t;
  tlb: array [line_t] of boolean;
  walk_busy: boolean;
  kill_left: boolean;  -- one interrupt at most, and none in runs that check progress
  walk_page: line_t;

-- VIEWS THE UNITS SEE IN ONE CYCLE

function live(i: insn_t): boolean;
begin
  return insn[i].loc = SCHED | insn[i].loc = UNIT;
end;

function hull_unknown(j: insn_t): boolean;
begin
  return insn[j].loc = UNIT
    & (insn[j].phase = LOOKUP | insn[j].phase = ANSWER | insn[j].phase = WALKWAIT);
end;

-- oldest store still in the scheduler queue (stq_valid, stq_rob)
function stq_older(i: insn_t): boolean;
begin
  for j: insn_t do
    if insn[j].kind = STORE & insn[j].loc = SCHED then
      return j < i;
    end;
  end;
  return false;
end;

function ldchk_block(i: insn_t): boolean;
begin
  if stq_older(i) then
    return true;
  end;
  for j: insn_t do
    if j < i & insn[j].kind = STORE & insn[j].loc = UNIT
       & (hull_unknown(j) | insn[j].line = insn[i].line) then
      return true;
    end;
  end;
  return false;
end;

function stchk_block(i: insn_t): boolean;
begin
  for j: insn_t do
    if j < i & insn[j].kind = LOAD & insn[j].loc = UNIT
       & (hull_unknown(j) | insn[j].line = insn[i].line) then
      return true;
    end;
  end;
  return false;
end;

function write_held(l: line_t): boolean;
begin
  return exists w: wid_t do wid[w].busy & wid[w].line = l end;
end;

function store_in_front(): boolean;
begin
  return exists j: insn_t do
    insn[j].kind = STORE & insn[j].loc = UNIT & insn[j].phase != SENT end;
end;

function expected(i: insn_t): value_t;
var v: value_t;
begin
  v := 0;
  for j: insn_t do
    if j < i & insn[j].kind = STORE & insn[j].line = insn[i].line then
      v := j + 1;
    end;
  end;
  return v;
end;

function free_rid(): rid_opt;
begin
  for r: rid_t do
    if !rid[r].busy then return r; end;
  end;
  return RIDS;
end;

function free_wid(): wid_opt;
begin
  for w: wid_t do
    if !wid[w].busy then return w; end;
  end;
  return WIDS;
end;

-- START

ruleset k0: kind_t; k1: kind_t; k2: kind_t; k3: kind_t; l1: line_t; l2: line_t; l3: line_t;
        may_kill: boolean do
startstate "program"
begin
  undefine insn;
  kill_left := may_kill;
  insn[0].kind := k0; insn[1].kind := k1; insn[2].kind := k2; insn[3].kind := k3;
  insn[0].line := 0; insn[1].line := l1; insn[2].line := l2; insn[3].line := l3;
  for i: insn_t do
    insn[i].loc := SCHED;
    insn[i].retired := false;
  end;
  for r: rid_t do
    rid[r].busy := false;
    undefine rid[r].owner;
    undefine rid[r].killed;
    undefine rid[r].arrived;
    undefine rid[r].queued;
    undefine rid[r].value;
  end;
  undefine order;
  order_count := 0;
  for w: wid_t do
    wid[w].busy := false;
    undefine wid[w].owner;
    undefine wid[w].line;
    undefine wid[w].performed;
  end;
  for l: line_t do
    mem[l] := 0;
    last_writer[l] := 0;
    tlb[l] := false;
  end;
  walk_busy := false;
  undefine walk_page;
end;
end;

-- CLOCK EDGE
-- Inputs of the cycle: walker finishes, one R beat, one write performed by
-- the slave, one B, kill, and whether the core retires the oldest entry.

ruleset walk_done: boolean; beat: rid_opt; perform: wid_opt; bresp: wid_opt;
        kill: boolean; retire: boolean do
rule "cycle"
  (walk_done -> walk_busy)
  & (beat < RIDS -> (rid[beat].busy & !rid[beat].arrived))
  & (perform < WIDS -> (wid[perform].busy & !wid[perform].performed))
  & (bresp < WIDS -> (wid[bresp].busy & wid[bresp].performed))
  & (kill -> (kill_left & exists i: insn_t do live(i) & !insn[i].retired end))
==>
var
  nx: array [insn_t] of insn_rec;
  nrid: array [rid_t] of rid_rec;
  nwid: array [wid_t] of wid_rec;
  norder: array [rid_t] of rid_t;
  ncount: count_t;
  nmem: array [line_t] of value_t;
  ntlb: array [line_t] of boolean;
  nwalk_busy: boolean;
  nwalk_page: line_t;
  ld_port: boolean;
  st_port: boolean;
  ar_done: boolean;
  aw_done: boolean;
  handed_load: boolean;
  handed_store: boolean;
  retired_one: boolean;
  r: rid_opt;
  w: wid_opt;
  head: rid_t;
  pop: boolean;
  v: value_t;
begin
  nx := insn;
  nrid := rid;
  nwid := wid;
  norder := order;
  ncount := order_count;
  nmem := mem;
  ntlb := tlb;
  nwalk_busy := walk_busy;
  if walk_busy then
    nwalk_page := walk_page;
  else
    undefine nwalk_page;
  end;

  -- walker answer is installed at this edge
  if walk_done then
    ntlb[walk_page] := true;
    nwalk_busy := false;
    undefine nwalk_page;
  end;

  -- requesters: answers, walk waits and one lookup per port
  ld_port := false;
  st_port := false;
  for i: insn_t do
    if insn[i].loc = UNIT then
      if insn[i].phase = ANSWER then
        if insn[i].hit then
          nx[i].phase := TRANSLATED;
          nx[i].walk_seen := false;
        elsif insn[i].walk_seen | walk_done then
          nx[i].phase := LOOKUP;
          nx[i].walk_seen := false;
        else
          nx[i].phase := WALKWAIT;
        end;
        undefine nx[i].hit;
      elsif insn[i].phase = WALKWAIT then
        if walk_done then
          nx[i].phase := LOOKUP;
          nx[i].walk_seen := false;
        end;
      elsif insn[i].phase = LOOKUP
            & ((insn[i].kind = LOAD & !ld_port) | (insn[i].kind = STORE & !st_port)) then
        if insn[i].kind = LOAD then ld_port := true; else st_port := true; end;
        nx[i].phase := ANSWER;
        nx[i].hit := tlb[insn[i].line];
        nx[i].walk_seen := LISTEN_AT_ACCEPT & walk_done;
        if !tlb[insn[i].line] & !walk_busy & !nwalk_busy then
          nwalk_busy := true;
          nwalk_page := insn[i].line;
        end;
      end;
    end;
  end;

  -- load reads: the oldest translated load that passes the store check
  ar_done := false;
  for i: insn_t do
    if !ar_done & insn[i].kind = LOAD & insn[i].loc = UNIT & insn[i].phase = TRANSLATED
       & !ldchk_block(i) then
      r := free_rid();
      if r < RIDS then
        ar_done := true;
        nx[i].phase := SENT;
        nx[i].rid := r;
        nrid[r].busy := true;
        nrid[r].owner := i;
        nrid[r].killed := false;
        nrid[r].arrived := false;
        nrid[r].queued := true;
        norder[ncount] := r;
        ncount := ncount + 1;
      end;
    end;
  end;

  -- R beat into the buffer, dropped if its requester was killed
  if beat < RIDS then
    nrid[beat].arrived := true;
    if rid[beat].killed | (kill & !insn[rid[beat].owner].retired) then
      nrid[beat].killed := true;
    else
      nrid[beat].value := mem[insn[rid[beat].owner].line];
    end;
  end;

  -- hand the head of the buffer to the load unit in request order
  if order_count > 0 then
    head := order[0];
    if rid[head].killed then
      -- A killed request is skipped at once. Its ID is freed once its beat has arrived too.
      pop := true;
    elsif rid[head].arrived & !(kill & !insn[rid[head].owner].retired) then
      assert live(rid[head].owner) "beat handed to a killed load";
      assert rid[head].value = expected(rid[head].owner) "load sees a value other than the latest older store";
      nx[rid[head].owner].loc := FIN;
      undefine nx[rid[head].owner].phase;
      undefine nx[rid[head].owner].rid;
      pop := true;
    else
      pop := false;
    end;
    if pop then
      nrid[head].queued := false;
      for k: rid_t do
        if k + 1 < ncount then norder[k] := norder[k + 1]; end;
      end;
      undefine norder[ncount - 1];
      ncount := ncount - 1;
    end;
  end;

  -- store writes: the front store, after retirement, past both checks
  aw_done := false;
  for i: insn_t do
    if !aw_done & insn[i].kind = STORE & insn[i].loc = UNIT & insn[i].phase = TRANSLATED
       & insn[i].retired & !stchk_block(i) & !write_held(insn[i].line) then
      w := free_wid();
      if w < WIDS then
        aw_done := true;
        nx[i].phase := SENT;
        nx[i].wid := w;
        nwid[w].busy := true;
        nwid[w].owner := i;
        nwid[w].line := insn[i].line;
        nwid[w].performed := false;
      end;
    end;
  end;

  -- slave performs a write, then answers B
  if perform < WIDS then
    v := wid[perform].owner + 1;
    assert last_writer[wid[perform].line] < v "overlapping stores reach memory out of order";
    nmem[wid[perform].line] := v;
    last_writer[wid[perform].line] := v;
    nwid[perform].performed := true;
  end;
  if bresp < WIDS then
    nx[wid[bresp].owner].loc := FIN;
    undefine nx[wid[bresp].owner].phase;
    undefine nx[wid[bresp].owner].wid;
    nwid[bresp].busy := false;
    undefine nwid[bresp].owner;
    undefine nwid[bresp].line;
    undefine nwid[bresp].performed;
  end;

  -- retirement of the oldest reported entry
  retired_one := false;
  if retire & !kill then
    for i: insn_t do
      if !retired_one & live(i) & !insn[i].retired then
        retired_one := true;
        if insn[i].loc = UNIT & (insn[i].phase = TRANSLATED | insn[i].phase = SENT) then
          nx[i].retired := true;
        end;
      end;
    end;
  end;

  -- scheduler hands over the oldest load and the oldest store
  handed_load := false;
  handed_store := false;
  for i: insn_t do
    if insn[i].loc = SCHED then
      if insn[i].kind = LOAD & !handed_load then
        handed_load := true;
        nx[i].loc := UNIT;
        nx[i].phase := LOOKUP;
        nx[i].walk_seen := false;
      elsif insn[i].kind = STORE & !handed_store then
        handed_store := true;
        if !store_in_front() then
          nx[i].loc := UNIT;
          nx[i].phase := LOOKUP;
          nx[i].walk_seen := false;
        end;
      end;
    end;
  end;

  -- kill drops every unretired entry, whatever it was doing this cycle
  if kill then
    kill_left := false;
    for i: insn_t do
      if live(i) & !insn[i].retired then
        if nx[i].loc = UNIT & nx[i].phase = SENT & insn[i].kind = LOAD then
          nrid[nx[i].rid].killed := true;
        end;
        nx[i].loc := GONE;
        undefine nx[i].phase;
        undefine nx[i].hit;
        undefine nx[i].walk_seen;
        undefine nx[i].rid;
        undefine nx[i].wid;
        undefine nx[i].line;
      end;
    end;
  end;

  -- an ID is free once its beat has arrived and the order has passed it
  for q: rid_t do
    if nrid[q].busy & nrid[q].arrived & !nrid[q].queued then
      nrid[q].busy := false;
      undefine nrid[q].owner;
      undefine nrid[q].killed;
      undefine nrid[q].arrived;
      undefine nrid[q].queued;
      undefine nrid[q].value;
    end;
  end;

  insn := nx;
  rid := nrid;
  wid := nwid;
  order := norder;
  order_count := ncount;
  mem := nmem;
  tlb := ntlb;
  walk_busy := nwalk_busy;
  if nwalk_busy then
    walk_page := nwalk_page;
  else
    undefine walk_page;
  end;
end;
end;

-- END STATE

function quiet(): boolean;
begin
  return (forall i: insn_t do insn[i].loc = FIN | insn[i].loc = GONE end)
    & (forall r: rid_t do !rid[r].busy end)
    & (forall w: wid_t do !wid[w].busy end)
    & !walk_busy;
end;

-- PROPERTIES

invariant "read ID has one owner"
  forall r: rid_t do
    (rid[r].busy & !rid[r].killed & !rid[r].arrived) ->
      (insn[rid[r].owner].loc = UNIT & insn[rid[r].owner].phase = SENT & insn[rid[r].owner].rid = r)
  end;

invariant "write ID has one owner"
  forall w: wid_t do
    wid[w].busy -> (insn[wid[w].owner].loc = UNIT & insn[wid[w].owner].phase = SENT
                    & insn[wid[w].owner].wid = w & insn[wid[w].owner].retired)
  end;

invariant "request order holds distinct busy IDs"
  forall a: rid_t do
    a < order_count -> (rid[order[a]].busy & rid[order[a]].queued
      & forall b: rid_t do (b < order_count & a != b) -> order[a] != order[b] end)
  end;

invariant "one store in front"
  forall i: insn_t do forall j: insn_t do
    (i != j & insn[i].kind = STORE & insn[j].kind = STORE & insn[i].loc = UNIT & insn[j].loc = UNIT)
      -> (insn[i].phase = SENT | insn[j].phase = SENT)
  end end;

liveness "everything drains"
  quiet();
