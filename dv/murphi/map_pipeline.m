-- one firing of "clock" is one access slot, an even and an odd cycle

const
  WAYS: 2;
  ENTRIES: 2;
  LINES: 3;
  MSHRS: 3;
  SLOTS: 3;
  WRITE_BACKS: 1;
  CLIENTS: 2;
  MAX_OPS: 3;
  MAX_ERRORS: 1;
  WARM: MAX_OPS + 1;
  POISON: MAX_OPS + 2;
  LBAS: LINES * ENTRIES;

type
  way_t: 0..WAYS-1;
  entry_t: 0..ENTRIES-1;
  beat_count_t: 0..ENTRIES;
  line_t: 0..LINES-1;
  lba_t: 0..LBAS-1;
  mshr_t: 0..MSHRS-1;
  write_back_t: 0..WRITE_BACKS-1;
  client_t: 0..CLIENTS-1;
  value_t: 0..POISON;
  count_t: 0..MAX_OPS;
  error_count_t: 0..MAX_ERRORS;
  slot_index_t: 0..SLOTS-1;
  slot_count_t: 0..SLOTS;
  queue_count_t: 0..MSHRS;

  kind_t: enum { LOOKUP, UPDATE, CAS, TRIM };
  ecc_t: enum { ECC_OK, ECC_SINGLE, ECC_DOUBLE };
  path_t: enum { HIT, REPLAY, ALLOCATE, REFETCH };
  mshr_state_t: enum { WAIT_WRITE_BACK, ISSUE, FILL, READY };
  write_back_state_t: enum { WB_FREE, WB_READ, WB_SEND, WB_WAIT, WB_FAILED };

  op_t: record
    kind: kind_t;
    client: client_t;
    lba: lba_t;
    new_value: value_t;
    expected: value_t;
    ticket: count_t;
  end;

  tag_t: record
    line: line_t;
    valid: boolean;
    dirty: boolean;
  end;

  tag_word_t: array [way_t] of tag_t;

  cell_t: record
    value: value_t;
    ecc: ecc_t;
  end;

  front_t: record
    valid: boolean;
    replay: boolean;
    way: way_t;
    dirty_fill: boolean;
    op: op_t;
  end;

  stage_t: record
    valid: boolean;
    path: path_t;
    op: op_t;
    way: way_t;
    tags: tag_word_t;
    write_tag: boolean;
    was_dirty: boolean;
    victim_read: boolean;
    write_back: write_back_t;
    old_value: value_t;
    new_value: value_t;
    change: boolean;
    write_data: boolean;
  end;

  mshr_rec_t: record
    valid: boolean;
    line: line_t;
    way: way_t;
    state: mshr_state_t;
    write_back: write_back_t;
    beats: beat_count_t;
    dirty_fill: boolean;
    count: slot_count_t;
    list: array [slot_index_t] of op_t;
  end;

  write_back_rec_t: record
    state: write_back_state_t;
    line: line_t;
    retried: boolean;
    data: array [entry_t] of value_t;
  end;

  burst_t: record
    valid: boolean;
    mshr: mshr_t;
    value: array [entry_t] of value_t;
    failed: array [entry_t] of boolean;
  end;

  client_rec_t: record
    valid: boolean;
    in_front: boolean;
    op: op_t;
    last: entry_t;
  end;

var
  tags: tag_word_t;
  cache: array [way_t] of array [entry_t] of cell_t;
  dram: array [line_t] of array [entry_t] of value_t;
  victim_pointer: way_t;
  grant_pointer: client_t;

  front: front_t;
  data_stage: stage_t;
  commit_stage: stage_t;

  mshr: array [mshr_t] of mshr_rec_t;
  replay_queue: array [mshr_t] of mshr_t;
  replay_count: queue_count_t;
  write_back: array [write_back_t] of write_back_rec_t;
  read_burst: burst_t;
  client: array [client_t] of client_rec_t;
  sequence: count_t;

  -- reference
  ref_map: array [lba_t] of value_t;
  last_value: array [lba_t] of value_t;
  ticket_next: array [lba_t] of count_t;
  ticket_done: array [lba_t] of count_t;
  touched: array [lba_t] of boolean;
  issued: count_t;
  errors: error_count_t;
  ref_changes: count_t;

function line_of(lba: lba_t): line_t;
begin
  return lba / ENTRIES;
end;

function entry_of(lba: lba_t): entry_t;
begin
  return lba % ENTRIES;
end;

function lba_of(line: line_t; entry: entry_t): lba_t;
begin
  return line * ENTRIES + entry;
end;

function free_mshrs(): queue_count_t;
var n: queue_count_t;
begin
  n := 0;
  for m: mshr_t do
    if !mshr[m].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function free_slots(): slot_count_t;
var n: 0..SLOTS*MSHRS;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].valid then n := n + mshr[m].count; endif;
  endfor;
  assert n <= SLOTS "op buffer overflow";
  return SLOTS - n;
end;

-- an mshr allocated at E this slot is not yet in the cam that T1 uses
var fresh: array [mshr_t] of boolean;

function seen(m: mshr_t): boolean;
begin
  return mshr[m].valid & !fresh[m];
end;

function reserved(way: way_t): boolean;
begin
  return exists m: mshr_t do seen(m) & mshr[m].way = way endexists;
end;

function write_back_busy(line: line_t): boolean;
begin
  return exists b: write_back_t do
    write_back[b].state != WB_FREE & write_back[b].line = line
  endexists;
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_front();
begin
  undefine front;
  front.valid := false;
end;

procedure clear_mshr(m: mshr_t);
begin
  undefine mshr[m];
  mshr[m].valid := false;
  mshr[m].count := 0;
end;

procedure clear_write_back(b: write_back_t);
begin
  undefine write_back[b];
  write_back[b].state := WB_FREE;
end;

procedure clear_burst();
begin
  undefine read_burst;
  read_burst.valid := false;
end;

procedure evaluate(op: op_t; old: value_t; var change: boolean; var new: value_t);
begin
  change := false;
  new := old;
  switch op.kind
  case UPDATE:
    change := true;
    new := op.new_value;
  case CAS:
    if old = op.expected then
      change := true;
      new := op.new_value;
    endif;
  case TRIM:
    if old != 0 then
      change := true;
      new := 0;
    endif;
  else
  endswitch;
end;

procedure poison_event(lba: lba_t);
begin
  last_value[lba] := POISON;
  touched[lba] := true;
end;

procedure push_list(m: mshr_t; op: op_t);
begin
  assert mshr[m].count < SLOTS "list overflow";
  mshr[m].list[mshr[m].count] := op;
  mshr[m].count := mshr[m].count + 1;
end;

procedure allocate_mshr(var m: mshr_t; line: line_t; way: way_t; op: op_t);
var found: boolean;
begin
  found := false;
  for i: mshr_t do
    if !found & !mshr[i].valid then
      found := true;
      m := i;
    endif;
  endfor;
  assert found "no free mshr";
  clear_mshr(m);
  mshr[m].valid := true;
  mshr[m].line := line;
  mshr[m].way := way;
  mshr[m].beats := 0;
  mshr[m].dirty_fill := false;
  mshr[m].state := ISSUE;
  for b: write_back_t do
    if write_back[b].state != WB_FREE & write_back[b].line = line then
      mshr[m].state := WAIT_WRITE_BACK;
      mshr[m].write_back := b;
    endif;
  endfor;
  push_list(m, op);
end;

-- acceptance order is the reference order
procedure accept(var op: op_t);
var change: boolean;
var new: value_t;
var c: client_t;
begin
  op.ticket := ticket_next[op.lba];
  ticket_next[op.lba] := ticket_next[op.lba] + 1;
  evaluate(op, ref_map[op.lba], change, new);
  if change then
    ref_map[op.lba] := new;
    ref_changes := ref_changes + 1;
  endif;

  c := op.client;
  if client[c].op.kind = TRIM & entry_of(client[c].op.lba) < client[c].last then
    client[c].op.lba := client[c].op.lba + 1;
  else
    undefine client[c].op;
    undefine client[c].last;
    client[c].valid := false;
  endif;
end;

-- commit checks and sequence numbers
procedure commit_checks();
var lba: lba_t;
begin
  if commit_stage.valid & (commit_stage.path = HIT | commit_stage.path = REPLAY) then
    lba := commit_stage.op.lba;
    assert commit_stage.op.ticket = ticket_done[lba] "per-lba order broken";
    ticket_done[lba] := ticket_done[lba] + 1;
    assert commit_stage.old_value = last_value[lba] "result is not the previous value";
    if commit_stage.change then
      assert sequence < MAX_OPS "sequence overrun";
      sequence := sequence + 1;
      last_value[lba] := commit_stage.new_value;
    endif;
  endif;
end;

procedure commit_writes();
begin
  if commit_stage.valid then
    if commit_stage.write_data then
      cache[commit_stage.way][entry_of(commit_stage.op.lba)].value := commit_stage.new_value;
      cache[commit_stage.way][entry_of(commit_stage.op.lba)].ecc := ECC_OK;
    endif;
    if commit_stage.write_tag then
      tags := commit_stage.tags;
    endif;
  endif;
end;

function commit_writes_entry(way: way_t; entry: entry_t): boolean;
begin
  return commit_stage.valid & commit_stage.write_data & commit_stage.way = way
       & entry_of(commit_stage.op.lba) = entry;
end;

function commit_uses_macro(entry: entry_t): boolean;
begin
  return commit_stage.valid & commit_stage.write_data
       & entry_of(commit_stage.op.lba) = entry;
end;

-- data read and evaluate
procedure run_data_stage(var next: stage_t; var hold: boolean);
var s: stage_t;
var cell: cell_t;
var entry: entry_t;
var old: value_t;
var fix: boolean;
var change: boolean;
var new: value_t;
var m: mshr_t;
begin
  clear_stage(next);
  if !data_stage.valid then return; endif;
  s := data_stage;

  -- victim line read
  if s.path = ALLOCATE then
    if s.victim_read then
      for e: entry_t do
        cell := cache[s.way][e];
        if commit_writes_entry(s.way, e) then
          cell.value := commit_stage.new_value;
          cell.ecc := ECC_OK;
        endif;
        if cell.ecc = ECC_DOUBLE then
          cell.value := POISON;
          poison_event(lba_of(write_back[s.write_back].line, e));
        endif;
        write_back[s.write_back].data[e] := cell.value;
      endfor;
      write_back[s.write_back].state := WB_SEND;
    endif;
    next := s;
    return;
  endif;

  -- single entry, bypass from commit
  entry := entry_of(s.op.lba);
  cell := cache[s.way][entry];
  if commit_writes_entry(s.way, entry) then
    cell.value := commit_stage.new_value;
    cell.ecc := ECC_OK;
  endif;
  old := cell.value;
  fix := cell.ecc = ECC_SINGLE;

  if cell.ecc = ECC_DOUBLE then
    if s.path = REPLAY | s.was_dirty then
      old := POISON;
      poison_event(s.op.lba);
      fix := true;
    else
      -- clean line: drop it and fetch it again under a spare mshr
      assert free_mshrs() >= 1 & free_slots() >= 1 "no spare for refetch";
      assert !write_back_busy(line_of(s.op.lba)) "refetch behind write-back";
      allocate_mshr(m, line_of(s.op.lba), s.way, s.op);
      fresh[m] := true;
      s.tags[s.way].valid := false;
      s.tags[s.way].dirty := false;
      next := s;
      next.path := REFETCH;
      next.write_tag := true;
      undefine next.op;
      next.write_data := false;
      hold := true;
      return;
    endif;
  endif;

  evaluate(s.op, old, change, new);
  next := s;
  next.old_value := old;
  next.new_value := new;
  next.change := change;
  next.write_data := change | fix;
end;

-- tag compare, mshr cam, allocation
procedure run_front(var next: stage_t);
var tw: tag_word_t;
var op: op_t;
var line: line_t;
var joined: boolean;
var hit: boolean;
var way: way_t;
var victim: way_t;
var found: boolean;
var needs_write_back: boolean;
var b: write_back_t;
var have_write_back: boolean;
var m: mshr_t;
var was: boolean;
var w: way_t;
var c: client_t;
begin
  clear_stage(next);
  if !front.valid then return; endif;
  op := front.op;
  line := line_of(op.lba);

  -- youngest older tag word wins
  tw := tags;
  if commit_stage.valid then tw := commit_stage.tags; endif;
  if data_stage.valid then tw := data_stage.tags; endif;

  if front.replay then
    way := front.way;
    was := tw[way].dirty | front.dirty_fill;
    tw[way].line := line;
    tw[way].valid := true;
    tw[way].dirty := was | op.kind != LOOKUP;
    next.valid := true;
    next.path := REPLAY;
    next.op := op;
    next.way := way;
    next.tags := tw;
    next.write_tag := true;
    next.was_dirty := was;
    next.victim_read := false;
    next.write_data := false;
    next.change := false;
    return;
  endif;

  c := op.client;
  client[c].in_front := false;

  -- mshr cam
  joined := false;
  for i: mshr_t do
    if seen(i) & mshr[i].line = line then
      joined := true;
      m := i;
    endif;
  endfor;
  if joined then
    if free_slots() >= 2 then
      accept(op);
      push_list(m, op);
    endif;
    return;
  endif;

  -- tag compare
  hit := false;
  for i: way_t do
    if tw[i].valid & tw[i].line = line then
      hit := true;
      way := i;
    endif;
  endfor;
  if hit then
    accept(op);
    was := tw[way].dirty;
    next.valid := true;
    next.path := HIT;
    next.way := way;
    next.was_dirty := was;
    next.victim_read := false;
    next.write_tag := false;
    if op.kind != LOOKUP & !was then
      tw[way].dirty := true;
      next.write_tag := true;
    endif;
    next.tags := tw;
    next.op := op;
    return;
  endif;

  -- miss: invalid way first, then round robin, never a reserved way
  found := false;
  for i: way_t do
    if !found & !tw[i].valid & !reserved(i) then
      found := true;
      victim := i;
    endif;
  endfor;
  if !found then
    for i: way_t do
      w := (victim_pointer + i) % WAYS;
      if !found & !reserved(w) then
        found := true;
        victim := w;
      endif;
    endfor;
  endif;
  if !found then return; endif;

  needs_write_back := tw[victim].valid & tw[victim].dirty;
  have_write_back := false;
  for i: write_back_t do
    if !have_write_back & write_back[i].state = WB_FREE then
      have_write_back := true;
      b := i;
    endif;
  endfor;
  if free_mshrs() < 2 | free_slots() < 2 | (needs_write_back & !have_write_back) then
    return;
  endif;

  accept(op);
  allocate_mshr(m, line, victim, op);
  if tw[victim].valid then
    victim_pointer := (victim + 1) % WAYS;
  endif;
  next.valid := true;
  next.path := ALLOCATE;
  next.way := victim;
  next.write_data := false;
  next.change := false;
  next.write_tag := true;
  next.victim_read := needs_write_back;
  if needs_write_back then
    write_back[b].state := WB_READ;
    write_back[b].line := tw[victim].line;
    write_back[b].retried := false;
    next.write_back := b;
  endif;
  tw[victim].line := line;
  tw[victim].valid := false;
  tw[victim].dirty := false;
  next.tags := tw;
end;

-- fill beats and local fills take a write cycle on a free macro
procedure run_fill();
var m: mshr_t;
var beat: entry_t;
var value: value_t;
var done: boolean;
begin
  done := false;
  if read_burst.valid then
    m := read_burst.mshr;
    beat := mshr[m].beats;
    if !commit_uses_macro(beat) then
      value := read_burst.value[beat];
      if read_burst.failed[beat] then
        value := POISON;
        mshr[m].dirty_fill := true;
        poison_event(lba_of(mshr[m].line, beat));
      endif;
      cache[mshr[m].way][beat].value := value;
      cache[mshr[m].way][beat].ecc := ECC_OK;
      mshr[m].beats := mshr[m].beats + 1;
      if mshr[m].beats = ENTRIES then
        mshr[m].state := READY;
        replay_queue[replay_count] := m;
        replay_count := replay_count + 1;
        clear_burst();
      endif;
      done := true;
    endif;
  endif;

  for i: mshr_t do
    if !done & mshr[i].valid & mshr[i].state = WAIT_WRITE_BACK then
      if write_back[mshr[i].write_back].state = WB_FAILED then
        beat := mshr[i].beats;
        if !commit_uses_macro(beat) then
          cache[mshr[i].way][beat].value := write_back[mshr[i].write_back].data[beat];
          cache[mshr[i].way][beat].ecc := ECC_OK;
          mshr[i].dirty_fill := true;
          mshr[i].beats := mshr[i].beats + 1;
          if mshr[i].beats = ENTRIES then
            clear_write_back(mshr[i].write_back);
            undefine mshr[i].write_back;
            mshr[i].state := READY;
            replay_queue[replay_count] := i;
            replay_count := replay_count + 1;
          endif;
          done := true;
        endif;
      endif;
    endif;
  endfor;
end;

procedure run_axi_requests();
var sent: boolean;
begin
  sent := false;
  for m: mshr_t do
    if !sent & mshr[m].valid & mshr[m].state = ISSUE then
      assert !write_back_busy(mshr[m].line) "fill issued before write-back response";
      mshr[m].state := FILL;
      sent := true;
    endif;
  endfor;

  sent := false;
  for b: write_back_t do
    if !sent & write_back[b].state = WB_SEND then
      write_back[b].state := WB_WAIT;
      sent := true;
    endif;
  endfor;
end;

-- replay has priority over clients
procedure run_arbiter(was_in_front: array [client_t] of boolean);
var m: mshr_t;
var c: client_t;
var granted: boolean;
begin
  clear_front();
  if replay_count > 0 then
    m := replay_queue[0];
    front.valid := true;
    front.replay := true;
    front.way := mshr[m].way;
    front.dirty_fill := mshr[m].dirty_fill;
    front.op := mshr[m].list[0];
    for i: slot_index_t do
      if i < mshr[m].count - 1 then
        mshr[m].list[i] := mshr[m].list[i + 1];
      endif;
    endfor;
    undefine mshr[m].list[mshr[m].count - 1];
    mshr[m].count := mshr[m].count - 1;
    if mshr[m].count = 0 then
      clear_mshr(m);
      for i: mshr_t do
        if i < replay_count - 1 then
          replay_queue[i] := replay_queue[i + 1];
        endif;
      endfor;
      undefine replay_queue[replay_count - 1];
      replay_count := replay_count - 1;
    endif;
    return;
  endif;

  granted := false;
  for i: client_t do
    c := (grant_pointer + i) % CLIENTS;
    if !granted & client[c].valid & !was_in_front[c] then
      granted := true;
      front.valid := true;
      front.replay := false;
      front.op := client[c].op;
      client[c].in_front := true;
      grant_pointer := (c + 1) % CLIENTS;
    endif;
  endfor;
end;

function quiescent(): boolean;
begin
  return !front.valid & !data_stage.valid & !commit_stage.valid & !read_burst.valid
       & (forall c: client_t do !client[c].valid endforall)
       & (forall m: mshr_t do !mshr[m].valid endforall)
       & (forall b: write_back_t do
            write_back[b].state = WB_FREE | write_back[b].state = WB_FAILED
          endforall);
end;

-- cache, failed write-back and dram against the reference
function consistent(lba: lba_t): boolean;
var line: line_t;
var entry: entry_t;
var value: value_t;
begin
  line := line_of(lba);
  entry := entry_of(lba);
  value := dram[line][entry];
  for b: write_back_t do
    if write_back[b].state = WB_FAILED & write_back[b].line = line then
      value := write_back[b].data[entry];
    endif;
  endfor;
  for w: way_t do
    if tags[w].valid & tags[w].line = line then
      if cache[w][entry].ecc = ECC_DOUBLE then
        if tags[w].dirty then return true; endif;
      else
        value := cache[w][entry].value;
      endif;
    endif;
  endfor;
  return value = last_value[lba]
       & (touched[lba] | value = ref_map[lba]);
end;

rule "clock"
  true
==>
var next_commit: stage_t;
var next_data: stage_t;
var hold: boolean;
var was_in_front: array [client_t] of boolean;
begin
  for c: client_t do
    was_in_front[c] := client[c].in_front;
  endfor;
  for m: mshr_t do
    fresh[m] := false;
  endfor;
  hold := false;

  commit_checks();
  run_data_stage(next_commit, hold);
  clear_stage(next_data);
  if !hold then
    run_front(next_data);
  endif;
  commit_writes();
  run_fill();
  run_axi_requests();

  if !hold then
    run_arbiter(was_in_front);
  endif;
  commit_stage := next_commit;
  data_stage := next_data;
  for m: mshr_t do
    fresh[m] := false;
  endfor;
end;

-- clients
ruleset c: client_t; k: kind_t; lba: lba_t do
  rule "request"
    !client[c].valid & issued + errors < MAX_OPS
    & ((c = 0) = (k != CAS))
    & (k != TRIM | issued + errors + ENTRIES - entry_of(lba) <= MAX_OPS)
  ==>
  begin
    client[c].valid := true;
    client[c].in_front := false;
    client[c].op.kind := k;
    client[c].op.client := c;
    client[c].op.lba := lba;
    client[c].op.new_value := 0;
    client[c].op.expected := 0;
    if k = UPDATE | k = CAS then
      client[c].op.new_value := issued + 1;
    endif;
    undefine client[c].op.ticket;
    client[c].last := entry_of(lba);
    if k = TRIM then
      client[c].last := ENTRIES - 1;
    endif;
    issued := issued + client[c].last - entry_of(lba) + 1;
  endrule;
endruleset;

-- dram read burst, any mshr order, optional error response on one beat
ruleset m: mshr_t; failure: 0..ENTRIES do
  rule "read burst"
    !read_burst.valid & mshr[m].valid & mshr[m].state = FILL & mshr[m].beats = 0
    & (failure = ENTRIES | (errors < MAX_ERRORS & issued + errors < MAX_OPS))
  ==>
  begin
    assert !write_back_busy(mshr[m].line) "fill data returned before write-back response";
    read_burst.valid := true;
    read_burst.mshr := m;
    for e: entry_t do
      read_burst.value[e] := dram[mshr[m].line][e];
      read_burst.failed[e] := e = failure;
      if e = failure then
        read_burst.value[e] := 0;
      endif;
    endfor;
    if failure != ENTRIES then
      errors := errors + 1;
    endif;
  endrule;
endruleset;

-- write response, an error is retried once and a second error leaves the slot failed
ruleset b: write_back_t; failure: 0..2 do
  rule "write response"
    write_back[b].state = WB_WAIT & !(failure = 1 & write_back[b].retried)
    & (failure = 0 | (errors < MAX_ERRORS & issued + errors < MAX_OPS))
  ==>
  begin
    if failure = 1 then
      errors := errors + 1;
      write_back[b].retried := true;
      write_back[b].state := WB_SEND;
    elsif failure = 2 then
      errors := errors + 1;
      write_back[b].retried := true;
      write_back[b].state := WB_FAILED;
    else
      for e: entry_t do
        dram[write_back[b].line][e] := write_back[b].data[e];
      endfor;
      for m: mshr_t do
        if mshr[m].valid & mshr[m].state = WAIT_WRITE_BACK & mshr[m].write_back = b then
          mshr[m].state := ISSUE;
          undefine mshr[m].write_back;
        endif;
      endfor;
      clear_write_back(b);
    endif;
  endrule;
endruleset;

-- double-bit errors in the data macros
ruleset w: way_t; e: entry_t do
  rule "bit error"
    errors < MAX_ERRORS & issued + errors < MAX_OPS
    & tags[w].valid & cache[w][e].ecc = ECC_OK
  ==>
  begin
    errors := errors + 1;
    cache[w][e].ecc := ECC_DOUBLE;
  endrule;
endruleset;

ruleset warm: boolean do
startstate "reset"
begin
  for w: way_t do
    tags[w].line := 0;
    tags[w].valid := false;
    tags[w].dirty := false;
    for e: entry_t do
      cache[w][e].value := 0;
      cache[w][e].ecc := ECC_OK;
    endfor;
  endfor;
  for l: line_t do
    for e: entry_t do
      dram[l][e] := 0;
    endfor;
  endfor;
  victim_pointer := 0;
  grant_pointer := 0;
  clear_front();
  clear_stage(data_stage);
  clear_stage(commit_stage);
  for m: mshr_t do
    clear_mshr(m);
    undefine replay_queue[m];
  endfor;
  replay_count := 0;
  for m: mshr_t do
    fresh[m] := false;
  endfor;
  for b: write_back_t do
    clear_write_back(b);
  endfor;
  clear_burst();
  for c: client_t do
    undefine client[c];
    client[c].valid := false;
    client[c].in_front := false;
  endfor;
  sequence := 0;
  for lba: lba_t do
    ref_map[lba] := 0;
    last_value[lba] := 0;
    ticket_next[lba] := 0;
    ticket_done[lba] := 0;
    touched[lba] := false;
  endfor;
  issued := 0;
  errors := 0;
  ref_changes := 0;

  -- warm start: line 0 dirty in way 0, line 1 clean in way 1
  if warm then
    dram[1][1] := WARM;
    tags[0].line := 0;
    tags[0].valid := true;
    tags[0].dirty := true;
    cache[0][0].value := WARM;
    tags[1].line := 1;
    tags[1].valid := true;
    cache[1][1].value := WARM;
    for lba: lba_t do
      if lba = lba_of(0, 0) | lba = lba_of(1, 1) then
        ref_map[lba] := WARM;
        last_value[lba] := WARM;
      endif;
    endfor;
  endif;
end;
endruleset;

invariant "one mshr per line and per way"
  forall i: mshr_t do forall j: mshr_t do
    (i != j & mshr[i].valid & mshr[j].valid)
      -> (mshr[i].line != mshr[j].line & mshr[i].way != mshr[j].way)
  endforall endforall;

invariant "map matches reference when idle"
  quiescent() -> forall lba: lba_t do consistent(lba) endforall;

invariant "sequence numbers dense"
  (quiescent() & errors = 0) -> sequence = ref_changes;

liveness "drains"
  quiescent();
