-- Fault horizon and kill pipeline, cycle by cycle

const
  NUM_ENTRIES: 2;
  EVL: 3;
  GROUP_ELEMS: 2;
  NUM_GROUPS: 2;
  XLATE_PORTS: 2;
  KILL_DRAIN: 2;
  EVENT_BOUND: 4;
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
  port_t: 0..XLATE_PORTS-1;
  drain_t: 0..KILL_DRAIN;
  timer_t: 0..EVENT_BOUND;
  stag_t: 0..STAG_COUNT-1;
  op_t: enum { OP_ARITH, OP_LOAD, OP_STORE };
  answer_t: enum { ANS_NONE, ANS_SAFE, ANS_TRAP };
  outcome_t: enum { RET_COMPLETE, RET_TRAPPED };
  xlate_t: enum { XL_NONE, XL_OPEN, XL_CLEAR, XL_FAULT };
  fu_t: enum { FU_OFF, FU_WANT, FU_PENDING, FU_DONE };

  report_t: record
    valid: boolean;
    tag: tag_t;
    fault: boolean;
    elem: elem_t;
  end;

  complete_t: record
    valid: boolean;
    tag: tag_t;
    group: group_t;
    flag: boolean;
  end;

  input_t: record
    disp: boolean;
    op: op_t;
    resolve: boolean;
    flush: boolean;
    first: tag_t;
    xlate: array[port_t] of report_t;
    req: boolean;
    req_tag: tag_t;
    req_group: group_t;
    req_flag: boolean;
  end;

  entry_t: record
    stag: stag_t;
    op: op_t;
    resolved: boolean;
    bitmap: array[elem_t] of boolean;
    has_fault: boolean;
    fault: elem_t;
    settled: boolean;
    frontier: limit_t;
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
  -- table, translation tracker and fault horizon registers
  valid: array[tag_t] of boolean;
  entry: array[tag_t] of entry_t;
  head: tag_t;
  count: count_t;
  reserved: boolean;
  reserved_tag: tag_t;
  drain: drain_t;
  resolve_seen: boolean;
  resolve_stag: stag_t;
  rep: array[port_t] of report_t;
  cpl: complete_t;
  written: complete_t;
  event_valid: boolean;
  event_tag: tag_t;

  -- scalar core
  core: array[tag_t] of instr_t;
  core_count: count_t;
  next_stag: stag_t;
  resolve_ahead: boolean;
  quiet: boolean;
  accrued: boolean;
  accrued_truth: boolean;

  -- FUs and LSU
  stale: array[tag_t] of boolean;
  fu: array[tag_t] of array[group_t] of fu_t;
  fu_flag: array[tag_t] of array[group_t] of boolean;
  lsu: array[tag_t] of array[elem_t] of xlate_t;
  timer: array[tag_t] of timer_t;  -- cycles since the settling report, 0 when idle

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

-- Registered translation state

function cleared(t: tag_t): boolean;
begin
  if !is_mem(entry[t].op) then
    return true;
  end;
  return forall e: elem_t do entry[t].bitmap[e] end;
end;

function frontier_of(t: tag_t): limit_t;
var
  f: limit_t;
begin
  f := EVL;
  for e: elem_t do
    if !entry[t].bitmap[e] & e < f then
      f := e;
    end;
  end;
  return f;
end;

function settled_of(t: tag_t): boolean;
begin
  return is_mem(entry[t].op) & entry[t].has_fault
    & forall e: elem_t do e >= entry[t].fault | entry[t].bitmap[e] end;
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

-- Load groups are tested against the frontier capped at the stop
function load_ready(t: tag_t; g: group_t): boolean;
var
  limit: limit_t;
begin
  limit := group_end(g);
  if stop(t) < limit then
    limit := stop(t);
  end;
  return limit <= entry[t].frontier;
end;

function grantable(t: tag_t; g: group_t): boolean;
begin
  if entry[t].granted[g] then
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
  return group_start(g) < stop(t) | entry[t].granted[g];
end;

-- Store release
-- An older store must have released up to its stop before a younger one
-- starts. Every older memory entry being cleared is not enough, because
-- the older store's frontier register lags its cleared bit by a cycle.
function release_ready(t: tag_t): boolean;
begin
  return entry[t].op = OP_STORE & entry[t].resolved
    & entry[t].frontier > entry[t].release
    & forall u: tag_t do
        (valid[u] & is_older(u, t))
          -> (cleared(u) & (entry[u].op != OP_STORE | entry[u].release >= stop(u)))
      end;
end;

-- Completions registered in the previous cycle count as done
function owes(t: tag_t): boolean;
begin
  if exists g: group_t do
      owed(t, g) & !entry[t].done[g] & !(cpl.valid & cpl.tag = t & cpl.group = g)
    end then
    return true;
  end;
  return entry[t].op = OP_STORE & entry[t].release < stop(t);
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

function truly_resolved(t: tag_t): boolean;
var
  i: count_t;
begin
  i := core_index(t);
  return i < core_count & core[i].resolved;
end;

function lsu_clear_below(t: tag_t; limit: limit_t): boolean;
begin
  return forall e: elem_t do e >= limit | lsu[t][e] = XL_CLEAR end;
end;

function lsu_all_clear(t: tag_t): boolean;
begin
  return lsu_clear_below(t, EVL);
end;

function lsu_settled(t: tag_t): boolean;
begin
  return exists e: elem_t do lsu[t][e] = XL_FAULT & lsu_clear_below(t, e) end;
end;

function wrote_nothing(t: tag_t): boolean;
begin
  if entry[t].op = OP_STORE then
    return entry[t].release = 0;
  end;
  return forall g: group_t do !entry[t].granted[g] end;
end;

-- Shift and swap tags into a canonical state
-- Scalar tags are shifted so that the next tag is always NEXT_STAG, and VCU
-- tags are swapped so that the head is always tag 0. Both are symmetries of
-- the block, because the tag compare only sees distances below STAG_HALF.
-- The swap is written for NUM_ENTRIES = 2.
procedure normalize();
var
  shift: stag_t;
  e: entry_t;
  b: boolean;
  w: array[group_t] of fu_t;
  p: array[group_t] of boolean;
  x: array[elem_t] of xlate_t;
  k: timer_t;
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
    b := stale[0]; stale[0] := stale[1]; stale[1] := b;
    w := fu[0]; fu[0] := fu[1]; fu[1] := w;
    p := fu_flag[0]; fu_flag[0] := fu_flag[1]; fu_flag[1] := p;
    x := lsu[0]; lsu[0] := lsu[1]; lsu[1] := x;
    k := timer[0]; timer[0] := timer[1]; timer[1] := k;
    for i: tag_t do
      if i < core_count then
        core[i].tag := 1 - core[i].tag;
      end;
    end;
    for q: port_t do
      if rep[q].valid then
        rep[q].tag := 1 - rep[q].tag;
      end;
    end;
    if cpl.valid then
      cpl.tag := 1 - cpl.tag;
    end;
    if written.valid then
      written.tag := 1 - written.tag;
    end;
    if event_valid then
      event_tag := 1 - event_tag;
    end;
    if reserved then
      reserved_tag := 1 - reserved_tag;
    end;
    head := 0;
  end;
end;

-- Scalar core bookkeeping

procedure core_squash(first: count_t; mask: array[tag_t] of boolean);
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

procedure core_answer(t: tag_t; kind: answer_t; f: limit_t);
var
  i: count_t;
begin
  i := core_index(t);
  assert i < core_count & core[i].stag = entry[t].stag "answer for an unknown instruction";
  assert core[i].answer = ANS_NONE "instruction answered twice";
  assert forall j: tag_t do j < i -> core[j].answer != ANS_NONE end "answer out of order";
  if kind = ANS_SAFE then
    assert !is_mem(entry[t].op) | lsu_all_clear(t) "cannot-trap answer before translation";
  else
    assert lsu[t][f] = XL_FAULT & lsu_clear_below(t, f) "event before its fault settled";
    core[i].stop := f;
  end;
  core[i].answer := kind;
end;

procedure core_retire(t: tag_t);
var
  outcome: outcome_t;
  ret_vstart: limit_t;
  ret_vl: limit_t;
  flags: boolean;
  flags_truth: boolean;
begin
  outcome := RET_COMPLETE;
  ret_vstart := 0;
  ret_vl := EVL;
  if entry[t].decided then
    outcome := RET_TRAPPED;
    ret_vstart := entry[t].fault;
  end;

  -- Merge flags below the stop, counting last cycle's completion
  flags := false;
  flags_truth := false;
  for g: group_t do
    if group_start(g) < stop(t) then
      if cpl.valid & cpl.tag = t & cpl.group = g then
        flags := flags | cpl.flag;
      else
        flags := flags | entry[t].flag[g];
      end;
      flags_truth := flags_truth | fu_flag[t][g];
    end;
  end;

  assert core_count > 0 & core[0].tag = t & core[0].stag = entry[t].stag "retire out of order";
  assert core[0].resolved "retire of an instruction the scalar core can still flush";
  switch core[0].answer
  case ANS_SAFE:
    assert outcome = RET_COMPLETE & ret_vstart = 0 & ret_vl = EVL "wrong complete record";
  case ANS_TRAP:
    assert outcome = RET_TRAPPED & ret_vstart = core[0].stop & ret_vl = EVL "wrong trap record";
  else
    error "retire of an unanswered instruction";
  end;
  assert flags = flags_truth "retired flags differ from the completed groups below the stop";
  assert forall g: group_t do fu[t][g] != FU_PENDING end "retire with a granted group outstanding";
  accrued := accrued | flags;
  accrued_truth := accrued_truth | flags_truth;

  for i: tag_t do
    if i + 1 < core_count then
      core[i] := core[i + 1];
    end;
  end;
  core_count := core_count - 1;
  undefine core[core_count];
end;

-- One clock cycle
procedure cycle(input: input_t);
var
  slot: tag_t;
  retire: boolean;
  retire_tag: tag_t;
  ready: boolean;
  flush_stag: stag_t;
  flush_kill: array[tag_t] of boolean;
  prefix: boolean;
  position: tag_t;
  answer_now: array[tag_t] of boolean;
  decide: boolean;
  decide_tag: tag_t;
  kill: array[tag_t] of boolean;
  kill_disp: boolean;
  any_kill: boolean;
  grant: boolean;
  release: boolean;
  release_tag: tag_t;
  move: boolean;
  horizon: stag_t;
  found: boolean;
  accept: array[port_t] of boolean;
  settled_nxt: array[tag_t] of boolean;
  frontier_nxt: array[tag_t] of limit_t;
  event_seen: boolean;
  seen_tag: tag_t;
  seen_stop: limit_t;
  squash_from: count_t;
  squash_stag: stag_t;
begin
  slot := tail();

  -- Check the latency bound on last cycle's event register
  event_seen := event_valid;
  if event_valid then
    assert valid[event_tag] "event for a free entry";
    seen_tag := event_tag;
    seen_stop := entry[event_tag].fault;
  end;
  for t: tag_t do
    if timer[t] > 0 then
      if event_valid & event_tag = t then
        timer[t] := 0;
      else
        assert timer[t] < EVENT_BOUND "trap event later than the bound after the settling report";
      end;
    end;
  end;

  -- Find the retiring entry
  retire := false;
  if reserved then
    retire := !owes(reserved_tag);
    retire_tag := reserved_tag;
  elsif count > 0 then
    retire := entry[head].resolved & entry[head].answered & !owes(head);
    retire_tag := head;
  end;
  ready := drain = 0 & (!valid[slot] | (retire & retire_tag = slot));
  assert !input.disp | ready "dispatch while not ready";

  -- Flush from the scalar core
  for t: tag_t do
    flush_kill[t] := false;
  end;
  if input.flush then
    flush_stag := (core[input.first].stag + STAG_COUNT - 1) % STAG_COUNT;
    for t: tag_t do
      flush_kill[t] := valid[t] & older(flush_stag, entry[t].stag);
      assert !(flush_kill[t] & entry[t].resolved) "flush names a resolved entry";
    end;
  end;

  -- Extend the answered prefix
  -- A flush in this cycle stops the prefix at its oldest killed entry.
  prefix := true;
  decide := false;
  for t: tag_t do
    answer_now[t] := false;
  end;
  if reserved then
    prefix := entry[reserved_tag].answered;
  end;
  for a: tag_t do
    position := (head + a) % NUM_ENTRIES;
    if a < count & prefix then
      if !flush_kill[position] & (entry[position].answered | cleared(position)) then
        answer_now[position] := !entry[position].answered;
      else
        prefix := false;
        if !flush_kill[position] & is_mem(entry[position].op) & entry[position].settled then
          decide := true;
          decide_tag := position;
        end;
      end;
    end;
  end;

  -- Merge the kills
  any_kill := false;
  for t: tag_t do
    kill[t] := flush_kill[t] | (decide & in_table(t) & is_older(decide_tag, t));
    any_kill := any_kill | kill[t];
  end;
  kill_disp := input.disp & decide;
  any_kill := any_kill | kill_disp;

  -- Write grant
  grant := false;
  if input.req then
    if valid[input.req_tag] then
      grant := grantable(input.req_tag, input.req_group);
    else
      assert drain > 0 "write request for a free entry outside a drain window";
    end;
  end;
  if grant then
    alias t: input.req_tag; g: input.req_group do
      if entry[t].op != OP_STORE then
        assert truly_resolved(t) "write granted to an entry the scalar core can still flush";
        assert forall u: tag_t do
            (valid[u] & is_older(u, t) & is_mem(entry[u].op)) -> lsu_all_clear(u)
          end "write granted behind an older memory entry that can still trap";
      end;
      if entry[t].op = OP_LOAD then
        assert lsu_clear_below(t, group_end(g) < stop(t) ? group_end(g) : stop(t))
          "load group written before its elements cleared";
      end;
    end;
  end;

  -- Store release, oldest store first
  release := false;
  for a: age_t do
    for t: tag_t do
      if !release & valid[t] & age(t) = a & release_ready(t) then
        release := true;
        release_tag := t;
      end;
    end;
  end;
  if release then
    alias t: release_tag do
      assert truly_resolved(t) "store released while the scalar core can still flush it";
      assert forall u: tag_t do
          (valid[u] & is_older(u, t) & is_mem(entry[u].op)) -> lsu_all_clear(u)
        end "store released behind an older memory entry that can still trap";
      assert forall u: tag_t do
          (valid[u] & is_older(u, t) & entry[u].op = OP_STORE) -> entry[u].release >= stop(u)
        end "store released ahead of an older store";
      assert lsu_clear_below(t, entry[t].frontier) "store element released before it cleared";
    end;
  end;

  -- Move a decided head that still owes work
  move := !reserved & count > 0 & entry[head].decided & entry[head].resolved & owes(head);

  -- Check the reports at the ports
  for q: port_t do
    accept[q] := false;
    if input.xlate[q].valid then
      if valid[input.xlate[q].tag] then
        assert is_mem(entry[input.xlate[q].tag].op) "translation report for an arithmetic entry";
        accept[q] := true;
      else
        assert drain > 0 "translation report for a free entry outside a drain window";
      end;
    end;
  end;
  if written.valid & !valid[written.tag] then
    assert drain > 0 "completion for a free entry outside a drain window";
  end;

  -- Compute the settle and frontier stage from last cycle's bitmap
  for t: tag_t do
    if valid[t] & is_mem(entry[t].op) then
      settled_nxt[t] := settled_of(t);
      frontier_nxt[t] := frontier_of(t);
    end;
  end;

  -- Scalar core answers, events and kills
  for t: tag_t do
    if answer_now[t] then
      core_answer(t, ANS_SAFE, 0);
    end;
  end;
  if decide then
    core_answer(decide_tag, ANS_TRAP, entry[decide_tag].fault);
  end;
  for t: tag_t do
    if kill[t] then
      assert !(reserved & reserved_tag = t) "kill of the reserved entry";
      assert wrote_nothing(t) "killed entry had written or released";
      assert !(grant & input.req_tag = t & entry[t].op != OP_STORE)
        "write granted to an entry killed in the same cycle";
    end;
  end;
  if input.flush | decide then
    if decide then
      squash_from := core_index(decide_tag) + 1;
      squash_stag := (entry[decide_tag].stag + 1) % STAG_COUNT;
    else
      squash_from := input.first;
      squash_stag := core[input.first].stag;
    end;
    core_squash(squash_from, kill);
    next_stag := squash_stag;
  end;
  if retire then
    core_retire(retire_tag);
  end;

  -- Clock edge

  -- Resolution horizon
  if input.resolve then
    found := false;
    for i: tag_t do
      if !found & i < core_count & !core[i].resolved then
        core[i].resolved := true;
        horizon := core[i].stag;
        found := true;
      end;
    end;
    if !found then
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

  -- Registered reports update the bitmap and the lowest fault
  for q: port_t do
    if rep[q].valid & valid[rep[q].tag] & !kill[rep[q].tag] then
      alias t: rep[q].tag; e: rep[q].elem do
        if rep[q].fault then
          assert entry[t].op != OP_STORE | entry[t].release <= e
            "store element at or past a fault released";
          if !entry[t].has_fault | e < entry[t].fault then
            assert !entry[t].decided "fault below a decided stop";
            entry[t].has_fault := true;
            entry[t].fault := e;
          end;
        else
          entry[t].bitmap[e] := true;
        end;
      end;
    end;
  end;
  for t: tag_t do
    if valid[t] & is_mem(entry[t].op) then
      entry[t].settled := settled_nxt[t];
      entry[t].frontier := frontier_nxt[t];
    end;
  end;

  -- Completions registered last cycle
  if cpl.valid & valid[cpl.tag] & !kill[cpl.tag] then
    assert !entry[cpl.tag].done[cpl.group] "duplicate completion";
    entry[cpl.tag].done[cpl.group] := true;
    entry[cpl.tag].flag[cpl.group] := cpl.flag;
  end;
  cpl := written;
  if written.valid then
    fu[written.tag][written.group] := FU_DONE;
    fu_flag[written.tag][written.group] := written.flag;
    if !valid[written.tag] then
      undefine cpl;
      cpl.valid := false;
    end;
  end;
  undefine written;
  written.valid := false;

  -- Grant, release, answers and decision
  if grant then
    entry[input.req_tag].granted[input.req_group] := true;
    fu[input.req_tag][input.req_group] := FU_PENDING;
    written.valid := true;
    written.tag := input.req_tag;
    written.group := input.req_group;
    written.flag := input.req_flag;
  end;
  if release then
    entry[release_tag].release := entry[release_tag].frontier;
  end;
  for t: tag_t do
    if answer_now[t] then
      entry[t].answered := true;
    end;
  end;
  event_valid := decide;
  undefine event_tag;
  if decide then
    event_tag := decide_tag;
    entry[decide_tag].answered := true;
    entry[decide_tag].decided := true;

    -- Cap the stored horizon at the trapping entry
    if resolve_seen & older(entry[decide_tag].stag, resolve_stag) then
      resolve_stag := entry[decide_tag].stag;
    end;
  end;

  -- Register the reports at the ports
  for q: port_t do
    rep[q] := input.xlate[q];
    if !accept[q] then
      undefine rep[q];
      rep[q].valid := false;
    end;
  end;

  -- Kill the suffix and roll the tail back
  for t: tag_t do
    if kill[t] then
      valid[t] := false;
      undefine entry[t];
      count := count - 1;
      stale[t] := true;
      timer[t] := 0;
      for g: group_t do
        fu[t][g] := FU_OFF;
      end;
      undefine fu_flag[t];
      for e: elem_t do
        lsu[t][e] := XL_NONE;
      end;
    end;
  end;
  if any_kill then
    drain := KILL_DRAIN;
  elsif drain > 0 then
    drain := drain - 1;
  end;

  -- Retire and free the entry
  if retire then
    valid[retire_tag] := false;
    undefine entry[retire_tag];
    timer[retire_tag] := 0;
    if reserved then
      reserved := false;
      undefine reserved_tag;
    else
      head := (head + 1) % NUM_ENTRIES;
      count := count - 1;
    end;

    -- Forget what the FUs and the LSU have finished
    -- Requests and reports they still hold stay, because only the event, not
    -- the retirement, tells them to stop.
    for g: group_t do
      if fu[retire_tag][g] = FU_DONE then
        fu[retire_tag][g] := FU_OFF;
      end;
    end;
    undefine fu_flag[retire_tag];
    for e: elem_t do
      if lsu[retire_tag][e] != XL_OPEN then
        lsu[retire_tag][e] := XL_NONE;
      end;
    end;
  elsif move then
    reserved := true;
    reserved_tag := head;
    head := (head + 1) % NUM_ENTRIES;
    count := count - 1;
  end;

  -- Dispatch into the tail slot
  if kill_disp then
    stale[slot] := true;
  end;
  if input.disp & !kill_disp then
    alias t: slot do
      valid[t] := true;
      undefine entry[t];
      entry[t].stag := next_stag;
      entry[t].op := input.op;
      entry[t].resolved := resolve_seen & at_or_older(next_stag, resolve_stag);
      entry[t].has_fault := false;
      entry[t].answered := false;
      entry[t].decided := false;
      -- Hand store data over at dispatch
      -- Store data grants read none of the pipeline state, and the message
      -- model covers them, so the store FU here has nothing left to do.
      for g: group_t do
        entry[t].granted[g] := input.op = OP_STORE;
        entry[t].done[g] := input.op = OP_STORE;
        if input.op = OP_STORE then
          entry[t].flag[g] := false;
        end;
      end;
      if is_mem(input.op) then
        for e: elem_t do
          entry[t].bitmap[e] := false;
        end;
        entry[t].settled := false;
        entry[t].frontier := 0;
      end;
      if input.op = OP_STORE then
        entry[t].release := 0;
      end;
      count := count + 1;

      core[core_count].stag := next_stag;
      core[core_count].tag := t;
      core[core_count].resolved := resolve_ahead;
      core[core_count].answer := ANS_NONE;
      core_count := core_count + 1;
      resolve_ahead := false;

      stale[t] := false;
      undefine fu_flag[t];
      for g: group_t do
        fu[t][g] := (input.op = OP_STORE) ? FU_DONE : FU_WANT;
        if input.op = OP_STORE then
          fu_flag[t][g] := false;
        end;
      end;
      for e: elem_t do
        lsu[t][e] := is_mem(input.op) ? XL_OPEN : XL_NONE;
      end;
    end;
  end;
  if input.disp & !kill_disp then
    next_stag := (next_stag + 1) % STAG_COUNT;
  end;

  -- FUs and LSU react to the event port and the closing window
  if event_seen then
    for e: elem_t do
      if lsu[seen_tag][e] = XL_OPEN then
        lsu[seen_tag][e] := XL_NONE;
      end;
    end;
    for g: group_t do
      if fu[seen_tag][g] = FU_WANT & group_start(g) >= seen_stop then
        fu[seen_tag][g] := FU_OFF;
      end;
    end;
  end;
  if drain = 0 then
    for t: tag_t do
      stale[t] := false;
    end;
  end;

  -- Start the latency timer on the report that settles the oldest fault
  for t: tag_t do
    if timer[t] > 0 then
      timer[t] := timer[t] + 1;
    elsif valid[t] & !entry[t].decided & lsu_settled(t)
          & forall u: tag_t do
              (valid[u] & is_older(u, t))
                -> (!is_mem(entry[u].op) | lsu_all_clear(u) | entry[u].decided)
            end then
      timer[t] := 1;
    end;
  end;

  normalize();
end;

-- Input helpers

procedure no_input(var input: input_t);
begin
  undefine input;
  input.disp := false;
  input.resolve := false;
  input.flush := false;
  input.req := false;
  for q: port_t do
    input.xlate[q].valid := false;
  end;
end;

function can_dispatch(): boolean;
var
  slot: tag_t;
  retire: boolean;
begin
  if quiet then
    return false;
  end;
  if resolve_seen & stag_distance(resolve_stag, next_stag) = STAG_HALF then
    return false;
  end;
  if core_count > 0 & stag_distance(core[0].stag, next_stag) >= STAG_HALF then
    return false;
  end;
  slot := tail();
  retire := false;
  if reserved then
    retire := !owes(reserved_tag) & reserved_tag = slot;
  elsif count > 0 then
    retire := entry[head].resolved & entry[head].answered & !owes(head) & head = slot;
  end;
  return drain = 0 & (!valid[slot] | retire);
end;

function can_resolve(): boolean;
begin
  return (core_count > 0 & !core[core_count - 1].resolved) | !resolve_ahead;
end;

function lsu_can_send(t: tag_t; e: elem_t): boolean;
begin
  return lsu[t][e] = XL_OPEN;
end;

-- Scalar core

rule "idle cycle"
  true
==>
var
  input: input_t;
begin
  no_input(input);
  cycle(input);
end;

ruleset op: op_t; with_resolve: boolean do
  rule "dispatch"
    can_dispatch() & (!with_resolve | can_resolve())
  ==>
  var
    input: input_t;
  begin
    no_input(input);
    input.disp := true;
    input.op := op;
    input.resolve := with_resolve;
    cycle(input);
  end;
end;

rule "resolve"
  can_resolve()
==>
var
  input: input_t;
begin
  no_input(input);
  input.resolve := true;
  cycle(input);
end;

ruleset first: tag_t do
  rule "flush"
    !quiet & first < core_count
    & forall i: tag_t do (i >= first & i < core_count) -> !core[i].resolved end
  ==>
  var
    input: input_t;
  begin
    no_input(input);
    input.flush := true;
    input.first := first;
    cycle(input);
  end;
end;

-- Stop new work so that a stuck state shows as a deadlock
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

ruleset t: tag_t; e: elem_t; fault: boolean do
  rule "translation report"
    lsu_can_send(t, e)
  ==>
  var
    input: input_t;
  begin
    no_input(input);
    input.xlate[0].valid := true;
    input.xlate[0].tag := t;
    input.xlate[0].elem := e;
    input.xlate[0].fault := fault;
    lsu[t][e] := fault ? XL_FAULT : XL_CLEAR;
    cycle(input);
  end;
end;

ruleset t0: tag_t; e0: elem_t; f0: boolean; t1: tag_t; e1: elem_t; f1: boolean do
  rule "two translation reports"
    lsu_can_send(t0, e0) & lsu_can_send(t1, e1) & (t0 < t1 | (t0 = t1 & e0 < e1))
  ==>
  var
    input: input_t;
  begin
    no_input(input);
    input.xlate[0].valid := true;
    input.xlate[0].tag := t0;
    input.xlate[0].elem := e0;
    input.xlate[0].fault := f0;
    input.xlate[1].valid := true;
    input.xlate[1].tag := t1;
    input.xlate[1].elem := e1;
    input.xlate[1].fault := f1;
    lsu[t0][e0] := f0 ? XL_FAULT : XL_CLEAR;
    lsu[t1][e1] := f1 ? XL_FAULT : XL_CLEAR;
    cycle(input);
  end;
end;

-- FUs

-- Reports for a killed tag carry nothing that the block reads
ruleset t: tag_t do
  rule "stale translation report"
    stale[t]
  ==>
  var
    input: input_t;
  begin
    no_input(input);
    input.xlate[0].valid := true;
    input.xlate[0].tag := t;
    input.xlate[0].elem := 0;
    input.xlate[0].fault := false;
    cycle(input);
  end;

  rule "stale write request"
    stale[t]
  ==>
  var
    input: input_t;
  begin
    no_input(input);
    input.req := true;
    input.req_tag := t;
    input.req_group := 0;
    input.req_flag := false;
    cycle(input);
  end;
end;

-- Every FU reports a granted group in the next cycle
ruleset t: tag_t; g: group_t; flag: boolean do
  rule "write request"
    fu[t][g] = FU_WANT & (!flag | (valid[t] & entry[t].op = OP_ARITH))
  ==>
  var
    input: input_t;
  begin
    no_input(input);
    input.req := true;
    input.req_tag := t;
    input.req_group := g;
    input.req_flag := flag;
    cycle(input);
  end;
end;

startstate "reset"
begin
  for t: tag_t do
    valid[t] := false;
    stale[t] := false;
    for g: group_t do
      fu[t][g] := FU_OFF;
    end;
    for e: elem_t do
      lsu[t][e] := XL_NONE;
    end;
  end;
  undefine entry;
  undefine core;
  undefine fu_flag;
  for t: tag_t do
    timer[t] := 0;
  end;
  undefine reserved_tag;
  undefine resolve_stag;
  undefine rep;
  undefine cpl;
  undefine written;
  undefine event_tag;
  for q: port_t do
    rep[q].valid := false;
  end;
  cpl.valid := false;
  written.valid := false;
  event_valid := false;
  head := 0;
  count := 0;
  reserved := false;
  drain := 0;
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
