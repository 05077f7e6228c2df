const
  INSNS: 4;
  LINES: 2;
  RIDS: 2;
  WIDS: 2;

type
  insn_t: 0..INSNS-1;
  line_t: 0..LINES-1;
  rid_t: 0..RIDS-1;
  wid_t: 0..WIDS-1;
  value_t: 0..INSNS;
  beats_t: 0..2;

  kind_t: enum { LOAD, STORE };
  phase_t: enum { QUEUED, WALKING, TRANSLATED, ISSUED, FINISHED, KILLED };

  insn_rec: record
    kind: kind_t;
    line: line_t;
    phase: phase_t;
    retired: boolean;
    fault: boolean;
    rid: rid_t;
    wid: wid_t;
  end;

  rid_rec: record
    busy: boolean;
    owner: insn_t;
    killed: boolean;
    beats: beats_t;
  end;

  wid_rec: record
    busy: boolean;
    owner: insn_t;
    line: line_t;
  end;

  -- the slave's own view of each ID
  l2_read_rec: record
    busy: boolean;
    line: line_t;
    beats: beats_t;
  end;

  l2_write_rec: record
    aw: boolean;
    w: boolean;
    line: line_t;
    value: value_t;
    written: boolean;
  end;

var
  insn: array [insn_t] of insn_rec;
  rid: array [rid_t] of rid_rec;
  wid: array [wid_t] of wid_rec;
  l2_read: array [rid_t] of l2_read_rec;
  l2_write: array [wid_t] of l2_write_rec;
  mem: array [line_t] of value_t;
  last_writer: array [line_t] of value_t;
  tlb: array [line_t] of boolean;
  walk_busy: boolean;
  kill_left: boolean;  -- one interrupt at most, and none in runs that check progress
  walk_page: line_t;
  walk_answer: boolean;
  walk_fault: boolean;
  flush_pending: boolean;

-- HELPERS

function live(i: insn_t): boolean;
begin
  return insn[i].phase != KILLED;
end;

function older_retired(i: insn_t): boolean;
begin
  for j: insn_t do
    if j < i & !insn[j].retired & live(j) then
      return false;
    end;
  end;
  return true;
end;

-- An older store blocks a load when its hull is unknown or holds the line,
-- and it keeps blocking until its write has its B response.
function load_blocked(i: insn_t): boolean;
begin
  for j: insn_t do
    if j < i & live(j) & insn[j].kind = STORE & !insn[j].fault then
      if insn[j].phase = QUEUED | insn[j].phase = WALKING then
        return true;
      end;
      if insn[j].line = insn[i].line & insn[j].phase != FINISHED then
        return true;
      end;
    end;
  end;
  return false;
end;

-- An older load with its read unanswered blocks a store write to its line.
function store_blocked(i: insn_t): boolean;
begin
  for j: insn_t do
    if j < i & live(j) & insn[j].kind = LOAD & !insn[j].fault
       & insn[j].line = insn[i].line & insn[j].phase != FINISHED then
      return true;
    end;
  end;
  return false;
end;

-- Stores send their writes in program order.
function older_store_unsent(i: insn_t): boolean;
begin
  for j: insn_t do
    if j < i & live(j) & insn[j].kind = STORE & !insn[j].fault
       & (insn[j].phase = QUEUED | insn[j].phase = WALKING | insn[j].phase = TRANSLATED) then
      return true;
    end;
  end;
  return false;
end;

-- Memory port hold: an earlier write to the same line still waits for B.
function line_held(l: line_t): boolean;
begin
  for w: wid_t do
    if wid[w].busy & wid[w].line = l then
      return true;
    end;
  end;
  return false;
end;

function expected(i: insn_t): value_t;
var v: value_t;
begin
  v := 0;
  for j: insn_t do
    if j < i & insn[j].kind = STORE & !insn[j].fault & insn[j].line = insn[i].line then
      v := j + 1;
    end;
  end;
  return v;
end;

procedure kill_unretired();
begin
  for i: insn_t do
    if !insn[i].retired & live(i) then
      if insn[i].phase = ISSUED & insn[i].kind = LOAD then
        rid[insn[i].rid].killed := true;
      end;
      insn[i].phase := KILLED;
      undefine insn[i].rid;
      undefine insn[i].wid;
      undefine insn[i].line;
      insn[i].fault := false;
    end;
  end;
end;

-- START

ruleset k0: kind_t; k1: kind_t; k2: kind_t; k3: kind_t; l1: line_t; l2: line_t; l3: line_t;
        may_kill: boolean do
startstate "program"
begin
  undefine insn;
  kill_left := may_kill;
  for i: insn_t do
    insn[i].phase := QUEUED;
    insn[i].retired := false;
    insn[i].fault := false;
  end;
  insn[0].kind := k0; insn[1].kind := k1; insn[2].kind := k2; insn[3].kind := k3;
  insn[0].line := 0; insn[1].line := l1; insn[2].line := l2; insn[3].line := l3;
  for r: rid_t do
    rid[r].busy := false;
    undefine rid[r].owner;
    undefine rid[r].killed;
    undefine rid[r].beats;
    l2_read[r].busy := false;
    undefine l2_read[r].line;
    undefine l2_read[r].beats;
  end;
  for w: wid_t do
    wid[w].busy := false;
    undefine wid[w].owner;
    undefine wid[w].line;
    l2_write[w].aw := false;
    l2_write[w].w := false;
    l2_write[w].written := false;
    undefine l2_write[w].line;
    undefine l2_write[w].value;
  end;
  for l: line_t do
    mem[l] := 0;
    last_writer[l] := 0;
    tlb[l] := false;
  end;
  walk_busy := false;
  undefine walk_page;
  walk_answer := false;
  walk_fault := false;
  flush_pending := false;
end;
end;

-- TRANSLATION

ruleset i: insn_t do
rule "lookup hit"
  insn[i].phase = QUEUED & tlb[insn[i].line] & !flush_pending
==>
begin
  insn[i].phase := TRANSLATED;
end;

rule "lookup miss, start or join walk"
  insn[i].phase = QUEUED & !tlb[insn[i].line] & !flush_pending
  & (!walk_busy | walk_page = insn[i].line)
==>
begin
  insn[i].phase := WALKING;
  if !walk_busy then
    walk_busy := true;
    walk_page := insn[i].line;
    walk_answer := false;
  end;
end;
end;

-- WALKER ANSWERS
ruleset f: boolean do
rule "walker answers"
  walk_busy & !walk_answer
==>
begin
  walk_answer := true;
  walk_fault := f;
end;
end;

rule "walk answer taken"
  walk_answer
==>
begin
  assert walk_busy "walker answer with no walk in flight";
  if !walk_fault then
    tlb[walk_page] := true;
  end;
  for i: insn_t do
    if insn[i].phase = WALKING & insn[i].line = walk_page then
      if walk_fault then
        insn[i].phase := TRANSLATED;
        insn[i].fault := true;
      else
        insn[i].phase := QUEUED;
      end;
    end;
  end;
  walk_busy := false;
  undefine walk_page;
  walk_answer := false;
  walk_fault := false;
end;

-- RETIRE, KILL AND FLUSH

ruleset i: insn_t do
rule "retire"
  live(i) & !insn[i].retired & older_retired(i)
  & (insn[i].phase = TRANSLATED | insn[i].phase = ISSUED | insn[i].phase = FINISHED)
==>
begin
  insn[i].retired := true;
  if insn[i].fault then
    -- A trap at element 0 writes nothing, and the core kills every younger entry.
    insn[i].phase := FINISHED;
    kill_unretired();
  end;
end;
end;

ruleset fl: boolean do
rule "kill"
  kill_left & exists i: insn_t do live(i) & !insn[i].retired end
==>
begin
  kill_left := false;
  kill_unretired();
  flush_pending := fl;
end;
end;

rule "flush"
  flush_pending & !walk_busy
==>
begin
  for l: line_t do
    tlb[l] := false;
  end;
  flush_pending := false;
end;

-- READS

ruleset i: insn_t; r: rid_t; two: boolean do
rule "AR"
  insn[i].kind = LOAD & insn[i].phase = TRANSLATED & !insn[i].fault
  & !rid[r].busy & !load_blocked(i)
==>
begin
  assert !l2_read[r].busy "AR on an ID the slave still holds";
  rid[r].busy := true;
  rid[r].owner := i;
  rid[r].killed := false;
  rid[r].beats := two ? 2 : 1;
  insn[i].phase := ISSUED;
  insn[i].rid := r;
  l2_read[r].busy := true;
  l2_read[r].line := insn[i].line;
  l2_read[r].beats := two ? 2 : 1;
end;
end;

ruleset r: rid_t do
rule "R beat"
  l2_read[r].busy
==>
var owner: insn_t;
begin
  assert rid[r].busy "R beat on a free ID";
  owner := rid[r].owner;
  if !rid[r].killed then
    assert live(owner) & insn[owner].phase = ISSUED "R beat for a requester that is gone";
    assert mem[l2_read[r].line] = expected(owner) "load sees a value other than the latest older store";
  end;
  l2_read[r].beats := l2_read[r].beats - 1;
  rid[r].beats := rid[r].beats - 1;
  if l2_read[r].beats = 0 then
    if !rid[r].killed then
      insn[owner].phase := FINISHED;
      undefine insn[owner].rid;
    end;
    l2_read[r].busy := false;
    undefine l2_read[r].line;
    undefine l2_read[r].beats;
    rid[r].busy := false;
    undefine rid[r].owner;
    undefine rid[r].killed;
    undefine rid[r].beats;
  end;
end;
end;

-- WRITES

ruleset i: insn_t; w: wid_t do
rule "AW"
  insn[i].kind = STORE & insn[i].phase = TRANSLATED & insn[i].retired & !insn[i].fault
  & !wid[w].busy & !store_blocked(i) & !line_held(insn[i].line)
  & !older_store_unsent(i)
==>
begin
  assert !l2_write[w].aw & !l2_write[w].w "AW on an ID the slave still holds";
  wid[w].busy := true;
  wid[w].owner := i;
  wid[w].line := insn[i].line;
  insn[i].phase := ISSUED;
  insn[i].wid := w;
  l2_write[w].aw := true;
  l2_write[w].line := insn[i].line;
end;
end;

-- W goes with AW or later, never before
ruleset w: wid_t do
rule "W"
  wid[w].busy & l2_write[w].aw & !l2_write[w].w
==>
begin
  l2_write[w].w := true;
  l2_write[w].value := wid[w].owner + 1;
end;

rule "slave writes"
  l2_write[w].aw & l2_write[w].w & !l2_write[w].written
==>
var l: line_t;
begin
  l := l2_write[w].line;
  assert last_writer[l] < l2_write[w].value "overlapping stores reach memory out of order";
  mem[l] := l2_write[w].value;
  last_writer[l] := l2_write[w].value;
  l2_write[w].written := true;
end;

rule "B"
  l2_write[w].written
==>
var owner: insn_t;
begin
  assert wid[w].busy "B on a free ID";
  owner := wid[w].owner;
  assert insn[owner].phase = ISSUED & insn[owner].retired "B for a store that is not writing";
  insn[owner].phase := FINISHED;
  undefine insn[owner].wid;
  wid[w].busy := false;
  undefine wid[w].owner;
  undefine wid[w].line;
  l2_write[w].aw := false;
  l2_write[w].w := false;
  l2_write[w].written := false;
  undefine l2_write[w].line;
  undefine l2_write[w].value;
end;
end;

-- END STATE

function quiet(): boolean;
begin
  return (forall i: insn_t do insn[i].phase = FINISHED | insn[i].phase = KILLED end)
    & (forall r: rid_t do !rid[r].busy end)
    & (forall w: wid_t do !wid[w].busy end)
    & !walk_busy & !flush_pending;
end;

rule "quiet"
  quiet()
==>
begin
end;

-- PROPERTIES

invariant "read ID has one owner"
  forall r: rid_t do
    rid[r].busy & !rid[r].killed ->
      (insn[rid[r].owner].phase = ISSUED & insn[rid[r].owner].rid = r)
  end;

invariant "write ID has one owner"
  forall w: wid_t do
    wid[w].busy -> (insn[wid[w].owner].phase = ISSUED & insn[wid[w].owner].wid = w)
  end;

invariant "no two requests on one ID"
  forall i: insn_t do forall j: insn_t do
    (i != j & insn[i].phase = ISSUED & insn[j].phase = ISSUED & insn[i].kind = insn[j].kind)
      -> (insn[i].kind = LOAD ? insn[i].rid != insn[j].rid : insn[i].wid != insn[j].wid)
  end end;

invariant "no write before retirement"
  forall w: wid_t do wid[w].busy -> insn[wid[w].owner].retired end;

liveness "everything drains"
  quiet();
