-- Commit protocol, message level

const
  NUM_ENTRIES: 2;
  EVL: 3;
  GROUP_ELEMS: 2;
  NUM_GROUPS: 2;
  STAG_COUNT: 8;
  STAG_HALF: 4;
  NEXT_STAG: 4;

type
  tag_t: 0..NUM_ENTRIES-1;
  count_t: 0..NUM_ENTRIES;
  age_t: 0..NUM_ENTRIES;
  elem_t: 0..EVL-1;
  limit_t: 0..EVL;
  group_t: 0..NUM_GROUPS-1;
  stag_t: 0..STAG_COUNT-1;
  op_t: enum { OP_ARITH, OP_LOAD, OP_LOAD_FF, OP_STORE };
  answer_t: enum { ANS_NONE, ANS_SAFE, ANS_TRAP, ANS_TRIM };
  outcome_t: enum { RET_COMPLETE, RET_TRAPPED, RET_TRIMMED };
  xlate_t: enum { XL_NONE, XL_OPEN, XL_CLEAR, XL_FAULT };

  entry_t: record
    stag: stag_t;
    op: op_t;
    vstart: limit_t;
    resolved: boolean;
    cleared: array[elem_t] of boolean;
    has_fault: boolean;
    fault: elem_t;
    answered: boolean;
    decided: boolean;
    granted: array[group_t] of boolean;
    done: array[group_t] of boolean;
    flag: array[group_t] of boolean;
    release: limit_t;
  end;

  instr_t: record
    stag: stag_t;
    tag: tag_t;
    resolved: boolean;
    answer: answer_t;
    stop: limit_t;
  end;

var
  -- block state
  valid: array[tag_t] of boolean;
  entry: array[tag_t] of entry_t;
  head: tag_t;
  count: count_t;
  reserved: boolean;
  reserved_tag: tag_t;
  drain: boolean;
  resolve_seen: boolean;
  resolve_stag: stag_t;

  -- scalar core
  core: array[tag_t] of instr_t;
  core_count: count_t;
  next_stag: stag_t;
  resolve_ahead: boolean;
  quiet: boolean;
  accrued: boolean;
  accrued_truth: boolean;

  -- FUs and LSU
  broadcast: array[tag_t] of boolean;
  fu_live: array[tag_t] of boolean;
  fu_pending: array[tag_t] of array[group_t] of boolean;
  fu_flag: array[tag_t] of array[group_t] of boolean;
  lsu: array[tag_t] of array[elem_t] of xlate_t;

-- Scalar tags

function older(a: stag_t; b: stag_t): boolean;
begin
  if a / STAG_HALF = b / STAG_HALF then
    return a % STAG_HALF < b % STAG_HALF;
  end;
  return a % STAG_HALF > b % STAG_HALF;
end;

function at_or_older(a: stag_t; b: stag_t): boolean;
begin
  return a = b | older(a, b);
end;

function stag_distance(a: stag_t; b: stag_t): stag_t;
begin
  return (b + STAG_COUNT - a) % STAG_COUNT;
end;

-- Entry shape

-- Instruction shapes
-- Fault-only-first loads start at element 0 or mid-group (vstart 1), and the
-- other classes start at element 0 or come with no elements (vstart = evl).
function shape_ok(op: op_t; vstart: limit_t): boolean;
begin
  switch op
  case OP_ARITH, OP_STORE:
    return vstart = 0 | vstart = EVL;
  case OP_LOAD:
    return vstart = 0 | vstart = EVL;
  else
    return vstart = 0 | vstart = 1;
  end;
end;

function is_mem(op: op_t): boolean;
begin
  return op != OP_ARITH;
end;

function group_start(g: group_t): limit_t;
begin
  return g * GROUP_ELEMS;
end;

function group_end(g: group_t): limit_t;
begin
  if (g + 1) * GROUP_ELEMS < EVL then
    return (g + 1) * GROUP_ELEMS;
  end;
  return EVL;
end;

function has_group(vstart: limit_t; g: group_t): boolean;
begin
  return vstart < EVL & g >= vstart / GROUP_ELEMS;
end;

-- Age order

function in_table(t: tag_t): boolean;
begin
  return valid[t] & !(reserved & reserved_tag = t);
end;

function age(t: tag_t): age_t;
begin
  if reserved & reserved_tag = t then
    return 0;
  end;
  return 1 + (t + NUM_ENTRIES - head) % NUM_ENTRIES;
end;

function is_older(a: tag_t; b: tag_t): boolean;
begin
  return age(a) < age(b);
end;

function tail(): tag_t;
begin
  return (head + count) % NUM_ENTRIES;
end;

-- Translation state

function cleared(t: tag_t): boolean;
begin
  if !is_mem(entry[t].op) then
    return true;
  end;
  return forall e: elem_t do entry[t].cleared[e] end;
end;

function frontier(t: tag_t): limit_t;
var
  f: limit_t;
begin
  f := EVL;
  for e: elem_t do
    if e >= entry[t].vstart & !entry[t].cleared[e] & e < f then
      f := e;
    end;
  end;
  return f;
end;

function settled(t: tag_t): boolean;
begin
  return is_mem(entry[t].op) & entry[t].has_fault
    & forall e: elem_t do e >= entry[t].fault | entry[t].cleared[e] end;
end;

function stop(t: tag_t): limit_t;
begin
  if entry[t].decided then
    return entry[t].fault;
  end;
  return EVL;
end;

function write_enabled(t: tag_t): boolean;
begin
  return entry[t].resolved
    & forall u: tag_t do
        (valid[u] & is_older(u, t)) -> cleared(u)
      end;
end;

-- Cap the load frontier test at the stop
-- The group that holds the fault never passes min((g+1)*E, evl) <= F, so
-- without the cap a trapping load that owes it never retires.
function load_ready(t: tag_t; g: group_t): boolean;
var
  limit: limit_t;
begin
  limit := group_end(g);
  if stop(t) < limit then
    limit := stop(t);
  end;
  return limit <= frontier(t);
end;

function grantable(t: tag_t; g: group_t): boolean;
begin
  if !has_group(entry[t].vstart, g) | entry[t].granted[g] then
    return false;
  end;
  if entry[t].decided & group_start(g) >= entry[t].fault then
    return false;
  end;
  switch entry[t].op
  case OP_STORE:
    return true;
  case OP_ARITH:
    return write_enabled(t);
  else
    return write_enabled(t) & load_ready(t, g);
  end;
end;

function owed(t: tag_t; g: group_t): boolean;
begin
  return has_group(entry[t].vstart, g)
    & (group_start(g) < stop(t) | entry[t].granted[g]);
end;

function owes(t: tag_t): boolean;
begin
  if exists g: group_t do owed(t, g) & !entry[t].done[g] end then
    return true;
  end;
  return entry[t].op = OP_STORE & entry[t].release < stop(t)
    & entry[t].vstart < stop(t);
end;

-- Store release
-- An older store must have released up to its stop before a younger one
-- starts, or the younger store can reach memory first.
function release_ready(t: tag_t): boolean;
begin
  return entry[t].op = OP_STORE & entry[t].resolved
    & frontier(t) > entry[t].release
    & forall u: tag_t do
        (valid[u] & is_older(u, t))
          -> (cleared(u) & (entry[u].op != OP_STORE | entry[u].release >= stop(u)
                            | entry[u].vstart >= stop(u)))
      end;
end;

function oldest_unanswered_is(t: tag_t): boolean;
begin
  return valid[t] & !entry[t].answered
    & forall u: tag_t do
        (valid[u] & is_older(u, t)) -> entry[u].answered
      end;
end;

-- Ghost checks

function core_index(t: tag_t): count_t;
var
  found: count_t;
begin
  found := NUM_ENTRIES;
  for i: tag_t do
    if i < core_count & core[i].tag = t then
      found := i;
    end;
  end;
  return found;
end;

function lsu_all_clear(t: tag_t): boolean;
begin
  return forall e: elem_t do
      e < entry[t].vstart | lsu[t][e] = XL_CLEAR
    end;
end;

function lsu_clear_below(t: tag_t; limit: limit_t): boolean;
begin
  return forall e: elem_t do
      e < entry[t].vstart | e >= limit | lsu[t][e] = XL_CLEAR
    end;
end;

function truly_resolved(t: tag_t): boolean;
var
  i: count_t;
begin
  i := core_index(t);
  return i < core_count & core[i].resolved;
end;

function wrote_nothing(t: tag_t): boolean;
begin
  if entry[t].op = OP_STORE then
    return entry[t].release <= entry[t].vstart | entry[t].vstart >= EVL;
  end;
  return forall g: group_t do !entry[t].granted[g] end;
end;

-- Kill a suffix of the table
procedure kill(mask: array[tag_t] of boolean);
begin
  for t: tag_t do
    if mask[t] then
      assert valid[t] "kill of a free entry";
      assert !(reserved & reserved_tag = t) "kill of the reserved entry";
      assert wrote_nothing(t) "killed entry had written or released";
      valid[t] := false;
      undefine entry[t];
      count := count - 1;
      broadcast[t] := true;
      drain := true;
    end;
  end;
  for t: tag_t do
    assert !(valid[t] & in_table(t) & (exists u: tag_t do mask[u] & is_older(u, t) end))
      "killed tags are not a suffix";
  end;
end;

-- Drop the scalar core's instructions from index first on
procedure squash(first: count_t; mask: array[tag_t] of boolean);
begin
  for t: tag_t do
    assert mask[t] = (exists i: tag_t do i >= first & i < core_count & core[i].tag = t end)
      "block and scalar core disagree on the squashed instructions";
  end;
  for i: tag_t do
    if i >= first then
      undefine core[i];
    end;
  end;
  core_count := first;
  resolve_ahead := false;
end;

procedure receive_xlate(t: tag_t; is_fault: boolean; lo: elem_t; hi: elem_t);
begin
  if !valid[t] then
    assert drain "translation report for a free entry outside a drain window";
    return;
  end;
  assert is_mem(entry[t].op) "translation report for an arithmetic entry";
  assert lo >= entry[t].vstart "translation report below vstart";
  if is_fault then
    assert entry[t].op != OP_STORE | entry[t].release <= lo
      "store element at or past a fault released";
    if !entry[t].has_fault | lo < entry[t].fault then
      assert !entry[t].decided "fault below a decided stop";
      entry[t].has_fault := true;
      entry[t].fault := lo;
    end;
  else
    for e: elem_t do
      if e >= lo & e <= hi then
        entry[t].cleared[e] := true;
      end;
    end;
  end;
end;

-- Shift and swap tags into a canonical state
-- Scalar tags are shifted so that the next tag is always NEXT_STAG, and VCU
-- tags are swapped so that the head is always tag 0. Both are symmetries of
-- the protocol, because the tag compare only sees distances below STAG_HALF.
-- The swap is written for NUM_ENTRIES = 2.
procedure normalize();
var
  shift: stag_t;
  e: entry_t;
  b: boolean;
  p: array[group_t] of boolean;
  x: array[elem_t] of xlate_t;
begin
  shift := (NEXT_STAG + STAG_COUNT - next_stag) % STAG_COUNT;
  for t: tag_t do
    if valid[t] then
      entry[t].stag := (entry[t].stag + shift) % STAG_COUNT;
    end;
    if t < core_count then
      core[t].stag := (core[t].stag + shift) % STAG_COUNT;
    end;
  end;
  if resolve_seen then
    resolve_stag := (resolve_stag + shift) % STAG_COUNT;
  end;
  next_stag := NEXT_STAG;

  if head != 0 then
    b := valid[0]; valid[0] := valid[1]; valid[1] := b;
    e := entry[0]; entry[0] := entry[1]; entry[1] := e;
    b := broadcast[0]; broadcast[0] := broadcast[1]; broadcast[1] := b;
    b := fu_live[0]; fu_live[0] := fu_live[1]; fu_live[1] := b;
    p := fu_pending[0]; fu_pending[0] := fu_pending[1]; fu_pending[1] := p;
    p := fu_flag[0]; fu_flag[0] := fu_flag[1]; fu_flag[1] := p;
    x := lsu[0]; lsu[0] := lsu[1]; lsu[1] := x;
    for i: tag_t do
      if i < core_count then
        core[i].tag := 1 - core[i].tag;
      end;
    end;
    if reserved then
      reserved_tag := 1 - reserved_tag;
    end;
    head := 0;
  end;
end;

-- Scalar core

ruleset op: op_t; vstart: limit_t do
  rule "dispatch"
    !quiet & shape_ok(op, vstart) & !drain & !valid[tail()] & core_count < NUM_ENTRIES
    & (!resolve_seen | stag_distance(resolve_stag, next_stag) != STAG_HALF)
    & (core_count = 0 | stag_distance(core[0].stag, next_stag) < STAG_HALF)
  ==>
  var
    t: tag_t;
  begin
    t := tail();
    valid[t] := true;
    undefine entry[t];
    entry[t].stag := next_stag;
    entry[t].op := op;
    entry[t].vstart := vstart;
    entry[t].resolved := resolve_seen & at_or_older(next_stag, resolve_stag);
    entry[t].has_fault := false;
    entry[t].answered := false;
    entry[t].decided := false;
    for g: group_t do
      entry[t].granted[g] := false;
      entry[t].done[g] := !has_group(vstart, g);
    end;
    if is_mem(op) then
      for e: elem_t do
        entry[t].cleared[e] := e < vstart;
      end;
    end;
    if op = OP_STORE then
      entry[t].release := vstart;
    end;
    count := count + 1;

    core[core_count].stag := next_stag;
    core[core_count].tag := t;
    core[core_count].resolved := resolve_ahead;
    core[core_count].answer := ANS_NONE;
    core_count := core_count + 1;
    resolve_ahead := false;
    next_stag := (next_stag + 1) % STAG_COUNT;

    fu_live[t] := true;
    for g: group_t do
      fu_pending[t][g] := false;
    end;
    undefine fu_flag[t];
    for e: elem_t do
      lsu[t][e] := (is_mem(op) & e >= vstart) ? XL_OPEN : XL_NONE;
    end;
    normalize();
  end;
end;

rule "resolve"
  core_count > 0 & !core[core_count - 1].resolved | !resolve_ahead
==>
var
  horizon: stag_t;
  done: boolean;
begin
  done := false;
  for i: tag_t do
    if !done & i < core_count & !core[i].resolved then
      core[i].resolved := true;
      horizon := core[i].stag;
      done := true;
    end;
  end;
  if !done then
    resolve_ahead := true;
    horizon := next_stag;
  end;

  resolve_seen := true;
  resolve_stag := horizon;
  for t: tag_t do
    if valid[t] & at_or_older(entry[t].stag, horizon) then
      entry[t].resolved := true;
    end;
  end;
end;

ruleset first: tag_t do
  rule "flush"
    !quiet & first < core_count
    & forall i: tag_t do (i >= first & i < core_count) -> !core[i].resolved end
  ==>
  var
    flush_stag: stag_t;
    mask: array[tag_t] of boolean;
  begin
    flush_stag := (core[first].stag + STAG_COUNT - 1) % STAG_COUNT;
    for t: tag_t do
      mask[t] := valid[t] & older(flush_stag, entry[t].stag);
      assert !(mask[t] & entry[t].resolved) "flush names a resolved entry";
    end;
    kill(mask);
    squash(first, mask);
    next_stag := (flush_stag + 1) % STAG_COUNT;
    normalize();
  end;
end;

-- Progress check
-- The scalar core can stop sending new work at any time. From then on every
-- rule makes progress, so a state in which nothing is enabled and an
-- instruction is still in flight is reported as a deadlock. With no such
-- state, every instruction can retire or be squashed from every state.
rule "scalar core goes quiet"
  !quiet & core_count > 0
==>
begin
  quiet := true;
end;

rule "scalar core wakes"
  quiet & core_count = 0
==>
begin
  quiet := false;
end;

-- LSU

ruleset t: tag_t; lo: elem_t; hi: elem_t do
  rule "translation clears a range"
    lo <= hi & forall e: elem_t do (e >= lo & e <= hi) -> lsu[t][e] = XL_OPEN end
  ==>
  begin
    for e: elem_t do
      if e >= lo & e <= hi then
        lsu[t][e] := XL_CLEAR;
      end;
    end;
    receive_xlate(t, false, lo, hi);
  end;
end;

ruleset t: tag_t; e: elem_t do
  rule "translation faults"
    lsu[t][e] = XL_OPEN
  ==>
  begin
    lsu[t][e] := XL_FAULT;
    receive_xlate(t, true, e, e);
  end;
end;

-- FUs

ruleset t: tag_t; g: group_t do
  rule "write grant"
    fu_live[t] & valid[t] & grantable(t, g)
    & (entry[t].op != OP_STORE | g = 0 | entry[t].granted[0] | !has_group(entry[t].vstart, 0))
  ==>
  begin
    if entry[t].op != OP_STORE then
      assert truly_resolved(t) "write granted to an entry the scalar core can still flush";
      assert forall u: tag_t do
          (valid[u] & is_older(u, t) & is_mem(entry[u].op)) -> lsu_all_clear(u)
        end "write granted behind an older memory entry that can still trap";
    end;
    if is_mem(entry[t].op) & entry[t].op != OP_STORE then
      assert lsu_clear_below(t, group_end(g) < stop(t) ? group_end(g) : stop(t))
        "load group written before its elements cleared";
    end;
    entry[t].granted[g] := true;
    fu_pending[t][g] := true;
  end;

  rule "write request for a free entry"
    fu_live[t] & !valid[t]
  ==>
  begin
    assert drain "write request for a free entry outside a drain window";
  end;
end;

ruleset t: tag_t; g: group_t; flag: boolean do
  rule "completion"
    fu_pending[t][g] & (!flag | !valid[t] | entry[t].op = OP_ARITH)
  ==>
  begin
    fu_pending[t][g] := false;
    fu_flag[t][g] := flag;
    if valid[t] then
      assert !entry[t].done[g] "duplicate completion";
      entry[t].done[g] := true;
      entry[t].flag[g] := flag;
    else
      assert drain "completion for a free entry outside a drain window";
    end;
  end;
end;

-- The window is open until every FU and the LSU has seen the broadcast
rule "drain window closes"
  drain
==>
begin
  drain := false;
  for t: tag_t do
    if broadcast[t] then
      broadcast[t] := false;
      fu_live[t] := false;
      for g: group_t do
        fu_pending[t][g] := false;
      end;
      undefine fu_flag[t];
      for e: elem_t do
        lsu[t][e] := XL_NONE;
      end;
    end;
  end;
end;

ruleset t: tag_t do
  rule "answer cannot-trap"
    oldest_unanswered_is(t) & cleared(t)
  ==>
  var
    i: count_t;
  begin
    entry[t].answered := true;

    i := core_index(t);
    assert i < core_count & core[i].stag = entry[t].stag "answer for an unknown instruction";
    assert core[i].answer = ANS_NONE "instruction answered twice";
    assert forall j: tag_t do j < i -> core[j].answer != ANS_NONE end "answer out of order";
    assert !is_mem(entry[t].op) | lsu_all_clear(t) "cannot-trap answer before translation";
    core[i].answer := ANS_SAFE;
  end;

  rule "trap or trim decided"
    oldest_unanswered_is(t) & settled(t)
  ==>
  var
    i: count_t;
    f: elem_t;
    kind: answer_t;
    mask: array[tag_t] of boolean;
  begin
    f := entry[t].fault;
    kind := (entry[t].op = OP_LOAD_FF & f > 0) ? ANS_TRIM : ANS_TRAP;
    entry[t].answered := true;
    entry[t].decided := true;
    for u: tag_t do
      mask[u] := in_table(u) & is_older(t, u);
    end;
    kill(mask);

    i := core_index(t);
    assert i < core_count & core[i].stag = entry[t].stag "event for an unknown instruction";
    assert core[i].answer = ANS_NONE "instruction answered twice";
    assert forall j: tag_t do j < i -> core[j].answer != ANS_NONE end "event out of order";
    assert lsu[t][f] = XL_FAULT & lsu_clear_below(t, f) "event before its fault settled";
    core[i].answer := kind;
    core[i].stop := f;
    squash(i + 1, mask);
    next_stag := (entry[t].stag + 1) % STAG_COUNT;

    -- Cap the stored horizon at the trapping entry
    -- The scalar core reuses the tags after M, and a horizon left past M
    -- would resolve the new instructions at dispatch.
    if resolve_seen & older(entry[t].stag, resolve_stag) then
      resolve_stag := entry[t].stag;
    end;

    -- Stop reporting above the fault
    for e: elem_t do
      if lsu[t][e] = XL_OPEN then
        lsu[t][e] := XL_NONE;
      end;
    end;
    normalize();
  end;

  rule "store release"
    valid[t] & release_ready(t)
  ==>
  begin
    assert truly_resolved(t) "store released while the scalar core can still flush it";
    assert forall u: tag_t do
        (valid[u] & is_older(u, t) & is_mem(entry[u].op)) -> lsu_all_clear(u)
      end "store released behind an older memory entry that can still trap";
    assert forall u: tag_t do
        (valid[u] & is_older(u, t) & entry[u].op = OP_STORE)
          -> (entry[u].release >= stop(u) | entry[u].vstart >= stop(u))
      end "store released ahead of an older store";
    assert lsu_clear_below(t, frontier(t)) "store element released before it cleared";
    entry[t].release := frontier(t);
  end;
end;

rule "move to reserved slot"
  !reserved & count > 0 & entry[head].decided & entry[head].resolved & owes(head)
==>
begin
  reserved := true;
  reserved_tag := head;
  head := (head + 1) % NUM_ENTRIES;
  count := count - 1;
  normalize();
end;

rule "retire"
  (reserved | count > 0)
  & (reserved -> !owes(reserved_tag))
  & (!reserved -> (entry[head].resolved & entry[head].answered & !owes(head)))
==>
var
  t: tag_t;
  outcome: outcome_t;
  ret_vstart: limit_t;
  ret_vl: limit_t;
  flags: boolean;
  flags_truth: boolean;
begin
  t := reserved ? reserved_tag : head;

  -- Build the record
  outcome := RET_COMPLETE;
  ret_vstart := 0;
  ret_vl := EVL;
  if entry[t].decided then
    if entry[t].op = OP_LOAD_FF & entry[t].fault > 0 then
      outcome := RET_TRIMMED;
      ret_vl := entry[t].fault;
    else
      outcome := RET_TRAPPED;
      ret_vstart := entry[t].fault;
    end;
  end;
  flags := false;
  flags_truth := false;
  for g: group_t do
    if has_group(entry[t].vstart, g) & group_start(g) < stop(t) then
      flags := flags | entry[t].flag[g];
      flags_truth := flags_truth | fu_flag[t][g];
    end;
  end;

  -- Check it against the scalar core
  assert core_count > 0 & core[0].tag = t & core[0].stag = entry[t].stag "retire out of order";
  assert core[0].resolved "retire of an instruction the scalar core can still flush";
  switch core[0].answer
  case ANS_SAFE:
    assert outcome = RET_COMPLETE & ret_vstart = 0 & ret_vl = EVL "wrong complete record";
  case ANS_TRAP:
    assert outcome = RET_TRAPPED & ret_vstart = core[0].stop & ret_vl = EVL "wrong trap record";
  case ANS_TRIM:
    assert outcome = RET_TRIMMED & ret_vstart = 0 & ret_vl = core[0].stop "wrong trim record";
  else
    error "retire of an unanswered instruction";
  end;
  assert flags = flags_truth "retired flags differ from the completed groups below the stop";
  assert forall g: group_t do !fu_pending[t][g] end "retire with a granted group outstanding";
  assert forall e: elem_t do lsu[t][e] != XL_OPEN end "retire with translations outstanding";
  accrued := accrued | flags;
  accrued_truth := accrued_truth | flags_truth;

  for i: tag_t do
    if i + 1 < core_count then
      core[i] := core[i + 1];
    end;
  end;
  core_count := core_count - 1;
  undefine core[core_count];

  -- Free the entry
  valid[t] := false;
  undefine entry[t];
  if reserved then
    reserved := false;
    undefine reserved_tag;
  else
    head := (head + 1) % NUM_ENTRIES;
    count := count - 1;
  end;
  fu_live[t] := false;
  undefine fu_flag[t];
  for e: elem_t do
    lsu[t][e] := XL_NONE;
  end;
  normalize();
end;

startstate "reset"
begin
  for t: tag_t do
    valid[t] := false;
    broadcast[t] := false;
    fu_live[t] := false;
    for g: group_t do
      fu_pending[t][g] := false;
    end;
    for e: elem_t do
      lsu[t][e] := XL_NONE;
    end;
  end;
  undefine entry;
  undefine core;
  undefine fu_flag;
  undefine reserved_tag;
  undefine resolve_stag;
  head := 0;
  count := 0;
  reserved := false;
  drain := false;
  resolve_seen := false;
  core_count := 0;
  next_stag := NEXT_STAG;
  resolve_ahead := false;
  quiet := false;
  accrued := false;
  accrued_truth := false;
end;

-- Invariants

invariant "one instruction for every entry"
  core_count = (reserved ? 1 : 0) + count
  & forall i: tag_t do
      i < core_count -> (valid[core[i].tag] & entry[core[i].tag].stag = core[i].stag)
    end;

invariant "reserved slot leaves one entry less"
  reserved -> (count < NUM_ENTRIES & valid[reserved_tag] & entry[reserved_tag].decided);

invariant "no store element at or past a fault released"
  forall t: tag_t do
    (valid[t] & entry[t].op = OP_STORE)
      -> forall e: elem_t do lsu[t][e] = XL_FAULT -> entry[t].release <= e end
  end;

invariant "accrued flags are the OR of retired groups"
  accrued = accrued_truth;
