const
  NLBA: 2;
  NSB: 4;
  NDS: 2;
  NREC: 3;
  NPPA: NSB * NDS;
  MAXSEQ: 3;
  GC_START: 2;
  MAXVER: 2;
  NHANDLE: 3;
  NGHOST: 2;
  NHOLD: 2;
  NREJ: 2;
  NOSB: NSB;
  HOST_OPS: 2;
  FAILS: 1;

type
  lba_t: scalarset(NLBA);
  handle_t: scalarset(NHANDLE);
  sb_t: 0..NSB - 1;
  sbx_t: 0..NSB;
  pos_t: 0..NDS - 1;
  walk_t: 0..NDS;
  ppa_t: 0..NPPA - 1;
  entry_t: 0..NPPA;
  seq_t: 0..MAXSEQ;
  ver_t: 0..MAXVER;
  tag_t: -1..MAXVER;
  rec_idx_t: 0..NREC - 1;
  rec_cnt_t: 0..NREC;
  ghost_idx_t: 0..NGHOST - 1;
  hold_idx_t: 0..NHOLD - 1;
  rej_idx_t: 0..NREJ - 1;
  rej_cnt_t: 0..NREJ;

  stream_t: enum { HOST, GCS };
  life_t: enum { FREE, OPEN, CLOSED, VICTIM };
  media_t: enum { ERASED, ASSEMBLING, ISSUED, DONE, FAILED, TORN };
  cmd_t: enum { IDLE, WR_SLOT, TRIM };
  gc_t: enum { GC_IDLE, GC_WALK, GC_CAS };
  hold_t: enum { H_FREE, H_NEED_SLOT, H_CAS, H_WAIT_PROG };
  cut_t: enum { CUT_PROGRAMMED, CUT_TORN };

  slot_rec_t: record
    used: boolean;
    lba: lba_t;
    tag: tag_t;
    handle: handle_t;
    busy: boolean;
    valid: boolean;
  end;

  map_rec_t: record
    seq: seq_t;
    lba: lba_t;
    old: entry_t;
    new: entry_t;
  end;

  sb_rec_t: record
    life: life_t;
    media: media_t;
    slot: array [pos_t] of slot_rec_t;
    nslot: walk_t;
    nrec: rec_cnt_t;
    rec: array [rec_idx_t] of map_rec_t;
    count: walk_t;
    pad: boolean;
  end;

  ghost_t: record
    used: boolean;
    seq: seq_t;
    lba: lba_t;
    old: entry_t;
  end;

  hold_rec_t: record
    state: hold_t;
    ppa: ppa_t;
    handle: handle_t;
    dest: ppa_t;
  end;

var
  -- dram state
  map: array [lba_t] of entry_t;
  sbs: array [sb_t] of sb_rec_t;
  seq: seq_t;

  -- streams
  cur: array [stream_t] of sbx_t;
  inflight: array [stream_t] of sbx_t;

  -- front end
  cmd: array [lba_t] of cmd_t;
  cmd_handle: array [lba_t] of handle_t;
  flush_pending: boolean;
  flush_mark: seq_t;
  flush_cover: array [lba_t] of ver_t;

  -- gc
  gc_state: gc_t;
  gc_victim: sbx_t;
  gc_pos: walk_t;
  gc_dest: ppa_t;
  gc_lba: lba_t;

  -- health and journal
  hold: array [hold_idx_t] of hold_rec_t;
  ghost: array [ghost_idx_t] of ghost_t;
  rej: array [rej_idx_t] of map_rec_t;
  nrej: rej_cnt_t;

  -- checkpoint at S0
  ckpt_map: array [lba_t] of entry_t;
  ckpt_valid: array [ppa_t] of boolean;

  -- buffer manager
  hfree: array [handle_t] of boolean;

  -- host view, versions relative to the oldest that must survive a cut
  ver: array [lba_t] of ver_t;
  acked: array [lba_t] of ver_t;
  is_trim: array [lba_t] of array [ver_t] of boolean;

  host_ops: 0..HOST_OPS;
  fails: 0..FAILS;

-- addressing

function sb_of(p: ppa_t): sb_t;
begin
  return p / NDS;
end;

function pos_of(p: ppa_t): pos_t;
begin
  return p % NDS;
end;

function ppa_at(b: sb_t; k: pos_t): ppa_t;
begin
  return b * NDS + k;
end;

function in_sb(e: entry_t; b: sb_t): boolean;
begin
  if e = 0 then
    return false;
  endif;
  return sb_of(e - 1) = b;
end;

function sets_slot_of(r: map_rec_t; b: sb_t): boolean;
begin
  return in_sb(r.new, b);
end;

-- journal queries

function undurable(m: media_t): boolean;
begin
  return m = ASSEMBLING | m = ISSUED;
end;

function slotless_records(b: sb_t): rec_cnt_t;
var n: rec_cnt_t;
begin
  n := 0;
  for i: rec_idx_t do
    if i < sbs[b].nrec then
      if !sets_slot_of(sbs[b].rec[i], b) then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function slotless_room(b: sb_t): boolean;
begin
  return sbs[b].nrec < NREC & slotless_records(b) < NREC - NDS;
end;

function clear_pending(b: sb_t): boolean;
begin
  for x: sb_t do
    if undurable(sbs[x].media) then
      for i: rec_idx_t do
        if i < sbs[x].nrec then
          if in_sb(sbs[x].rec[i].old, b) then
            return true;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  for g: ghost_idx_t do
    if ghost[g].used then
      if in_sb(ghost[g].old, b) then
        return true;
      endif;
    endif;
  endfor;
  for j: rej_idx_t do
    if j < nrej then
      if in_sb(rej[j].old, b) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function older_undurable(mark: seq_t): boolean;
begin
  for x: sb_t do
    if undurable(sbs[x].media) then
      for i: rec_idx_t do
        if i < sbs[x].nrec then
          if sbs[x].rec[i].seq <= mark then
            return true;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  for g: ghost_idx_t do
    if ghost[g].used then
      if ghost[g].seq <= mark then
        return true;
      endif;
    endif;
  endfor;
  for j: rej_idx_t do
    if j < nrej then
      if rej[j].seq <= mark then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function any_undurable(): boolean;
begin
  return older_undurable(MAXSEQ);
end;

function superseded(r: map_rec_t): boolean;
begin
  return exists x: sb_t do
    sbs[x].media = DONE &
    exists i: rec_idx_t do
      i < sbs[x].nrec & sbs[x].rec[i].lba = r.lba & sbs[x].rec[i].seq > r.seq
    endexists
  endexists;
end;

function protected(b: sb_t): boolean;
begin
  return sbs[b].media = DONE & sbs[b].nrec > 0;
end;

function holds_failed(b: sb_t): boolean;
begin
  for i: hold_idx_t do
    if hold[i].state != H_FREE then
      if sb_of(hold[i].ppa) = b then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function free_sbs(): sbx_t;
var n: sbx_t;
begin
  n := 0;
  for b: sb_t do
    if sbs[b].life = FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function lowest_free(): sbx_t;
begin
  for b: sb_t do
    if sbs[b].life = FREE then
      return b;
    endif;
  endfor;
  return NOSB;
end;

function free_ghosts(): 0..NGHOST;
var n: 0..NGHOST;
begin
  n := 0;
  for g: ghost_idx_t do
    if !ghost[g].used then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_holds(): 0..NHOLD;
var n: 0..NHOLD;
begin
  n := 0;
  for i: hold_idx_t do
    if hold[i].state = H_FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function outstanding(): 0..NLBA + 2 + NHOLD;
var n: 0..NLBA + 2 + NHOLD;
begin
  n := 0;
  for l: lba_t do
    if cmd[l] != IDLE then
      n := n + 1;
    endif;
  endfor;
  if gc_state = GC_CAS then
    n := n + 1;
  endif;
  for i: hold_idx_t do
    if hold[i].state = H_NEED_SLOT | hold[i].state = H_CAS then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function admit(): boolean;
begin
  return seq + outstanding() < MAXSEQ;
end;

function live_slots(b: sb_t): walk_t;
var n: walk_t;
begin
  n := 0;
  for k: pos_t do
    if sbs[b].slot[k].used then
      if map[sbs[b].slot[k].lba] = ppa_at(b, k) + 1 then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

-- canonical clearing

procedure clear_slot(var s: slot_rec_t);
begin
  s.used := false;
  undefine s.lba;
  undefine s.tag;
  undefine s.handle;
  s.busy := false;
end;

procedure clear_records(b: sb_t);
begin
  for i: rec_idx_t do
    undefine sbs[b].rec[i];
  endfor;
  sbs[b].nrec := 0;
end;

procedure erase_sb(b: sb_t);
begin
  for k: pos_t do
    clear_slot(sbs[b].slot[k]);
    sbs[b].slot[k].valid := false;
  endfor;
  clear_records(b);
  sbs[b].life := FREE;
  sbs[b].media := ERASED;
  sbs[b].nslot := 0;
  sbs[b].count := 0;
  sbs[b].pad := false;
end;

-- no replay can map a clear programmed slot again once its records are behind S0
procedure forget_dead(b: sb_t);
begin
  if sbs[b].media = DONE then
    for k: pos_t do
      if !sbs[b].slot[k].valid then
        undefine sbs[b].slot[k].lba;
        undefine sbs[b].slot[k].tag;
      endif;
    endfor;
  endif;
end;

procedure compact_ghosts();
var n: 0..NGHOST;
    tmp: array [ghost_idx_t] of ghost_t;
begin
  n := 0;
  for g: ghost_idx_t do
    undefine tmp[g];
    tmp[g].used := false;
  endfor;
  for g: ghost_idx_t do
    if ghost[g].used then
      tmp[n] := ghost[g];
      n := n + 1;
    endif;
  endfor;
  ghost := tmp;
end;

procedure compact_holds();
var n: 0..NHOLD;
    tmp: array [hold_idx_t] of hold_rec_t;
begin
  n := 0;
  for i: hold_idx_t do
    undefine tmp[i];
    tmp[i].state := H_FREE;
  endfor;
  for i: hold_idx_t do
    if hold[i].state != H_FREE then
      tmp[n] := hold[i];
      n := n + 1;
    endif;
  endfor;
  hold := tmp;
end;

procedure drop_hold(i: hold_idx_t);
begin
  undefine hold[i];
  hold[i].state := H_FREE;
end;

-- buffer manager

procedure release(h: handle_t);
begin
  assert !hfree[h] "handle released twice";
  hfree[h] := true;
end;

-- valid tracker bit operations

procedure vt_set(p: ppa_t);
begin
  alias x: sbs[sb_of(p)].slot[pos_of(p)] do
    assert !x.valid "set of a slot already set";
    x.valid := true;
    sbs[sb_of(p)].count := sbs[sb_of(p)].count + 1;
  endalias;
end;

procedure vt_clear(e: entry_t);
begin
  if e != 0 then
    alias x: sbs[sb_of(e - 1)].slot[pos_of(e - 1)] do
      if x.valid then
        x.valid := false;
        sbs[sb_of(e - 1)].count := sbs[sb_of(e - 1)].count - 1;
      endif;
    endalias;
  endif;
end;

-- journal append

procedure append(b: sb_t; r: map_rec_t);
begin
  assert sbs[b].nrec < NREC "summary overflow";
  sbs[b].rec[sbs[b].nrec] := r;
  sbs[b].nrec := sbs[b].nrec + 1;
end;

procedure commit(l: lba_t; e: entry_t; b: sb_t);
var r: map_rec_t;
begin
  assert seq < MAXSEQ "sequence span past the sort area";
  seq := seq + 1;
  r.seq := seq;
  r.lba := l;
  r.old := map[l];
  r.new := e;
  append(b, r);
  vt_clear(map[l]);
  if e != 0 then
    vt_set(e - 1);
  endif;
  map[l] := e;
end;

-- versions of the host view

procedure rebase(l: lba_t; base: ver_t);
var t: array [ver_t] of boolean;
begin
  for v: ver_t do
    t[v] := false;
  endfor;
  for v: ver_t do
    if v >= base then
      t[v - base] := is_trim[l][v];
    endif;
  endfor;
  is_trim[l] := t;
  ver[l] := ver[l] - base;
  acked[l] := acked[l] - base;
  if flush_pending then
    if flush_cover[l] >= base then
      flush_cover[l] := flush_cover[l] - base;
    else
      flush_cover[l] := 0;
    endif;
  endif;
  for b: sb_t do
    for k: pos_t do
      alias s: sbs[b].slot[k] do
        if !isundefined(s.lba) then
          if s.lba = l then
            if s.tag < base then
              s.tag := -1;
            else
              s.tag := s.tag - base;
            endif;
          endif;
        endif;
      endalias;
    endfor;
  endfor;
end;

-- stream slots

function has_slot(s: stream_t): boolean;
begin
  if cur[s] = NOSB then
    return false;
  endif;
  return sbs[cur[s]].nslot < NDS & !sbs[cur[s]].pad;
end;

procedure take_slot(s: stream_t; l: lba_t; t: tag_t; h: handle_t; var p: ppa_t);
begin
  alias b: sbs[cur[s]] do
    p := ppa_at(cur[s], b.nslot);
    alias x: b.slot[b.nslot] do
      x.used := true;
      x.lba := l;
      x.tag := t;
      x.handle := h;
      x.busy := true;
    endalias;
    b.nslot := b.nslot + 1;
  endalias;
end;

function demand(s: stream_t): boolean;
begin
  if s = HOST then
    return nrej > 0 |
           exists l: lba_t do
             cmd[l] = WR_SLOT | (cmd[l] = TRIM & map[l] != 0)
           endexists;
  else
    return (gc_state = GC_WALK & gc_pos < NDS) |
           (cur[HOST] = NOSB & demand(HOST) &
            !exists l: lba_t do cmd[l] = WR_SLOT endexists) |
           exists i: hold_idx_t do hold[i].state = H_NEED_SLOT endexists;
  endif;
end;

function record_sb(): sbx_t;
begin
  if cur[HOST] != NOSB then
    return cur[HOST];
  endif;
  return cur[GCS];
end;

procedure init_drive();
begin
  for l: lba_t do
    map[l] := 0;
    ckpt_map[l] := 0;
    cmd[l] := IDLE;
    undefine cmd_handle[l];
    flush_cover[l] := 0;
    ver[l] := 0;
    acked[l] := 0;
    for v: ver_t do
      is_trim[l][v] := (v = 0);
    endfor;
  endfor;
  for b: sb_t do
    undefine sbs[b];
    erase_sb(b);
  endfor;
  for p: ppa_t do
    ckpt_valid[p] := false;
  endfor;
  seq := 0;
  for s: stream_t do
    cur[s] := NOSB;
    inflight[s] := NOSB;
  endfor;
  flush_pending := false;
  flush_mark := 0;
  gc_state := GC_IDLE;
  gc_victim := NOSB;
  gc_pos := 0;
  undefine gc_dest;
  undefine gc_lba;
  for i: hold_idx_t do
    undefine hold[i];
    hold[i].state := H_FREE;
  endfor;
  for g: ghost_idx_t do
    undefine ghost[g];
    ghost[g].used := false;
  endfor;
  for j: rej_idx_t do
    undefine rej[j];
  endfor;
  nrej := 0;
  for h: handle_t do
    hfree[h] := true;
  endfor;
  host_ops := 0;
  fails := 0;
end;

startstate "erased drive"
begin
  init_drive();
endstartstate;

-- host commands

ruleset l: lba_t; h: handle_t do
  rule "host write"
    cmd[l] = IDLE & ver[l] < MAXVER & hfree[h] & admit() & host_ops < HOST_OPS
  ==>
  begin
    host_ops := host_ops + 1;
    ver[l] := ver[l] + 1;
    is_trim[l][ver[l]] := false;
    hfree[h] := false;
    cmd_handle[l] := h;
    cmd[l] := WR_SLOT;
  endrule;
endruleset;

ruleset l: lba_t do
  rule "host trim"
    cmd[l] = IDLE & ver[l] < MAXVER & admit() & host_ops < HOST_OPS
  ==>
  begin
    host_ops := host_ops + 1;
    ver[l] := ver[l] + 1;
    is_trim[l][ver[l]] := true;
    cmd[l] := TRIM;
  endrule;
endruleset;

rule "host flush"
  !flush_pending
==>
begin
  flush_pending := true;
  flush_mark := seq;
  for l: lba_t do
    flush_cover[l] := acked[l];
  endfor;
endrule;

rule "flush done"
  flush_pending & !older_undurable(flush_mark)
==>
begin
  for l: lba_t do
    rebase(l, flush_cover[l]);
  endfor;
  flush_pending := false;
  flush_mark := 0;
  for l: lba_t do
    flush_cover[l] := 0;
  endfor;
endrule;

-- write allocator

ruleset s: stream_t do
  rule "stream opens superblock"
    cur[s] = NOSB & inflight[s] = NOSB & demand(s) &
    (free_sbs() > 1 | (s = GCS & free_sbs() > 0))
  ==>
  var b: sbx_t;
  begin
    b := lowest_free();
    sbs[b].life := OPEN;
    sbs[b].media := ASSEMBLING;
    cur[s] := b;
  endrule;
endruleset;

-- slot assignment and the update commit are one step, since no other unit sees the slot between them
ruleset l: lba_t do
  rule "allocator assigns host slot and map commits update"
    cmd[l] = WR_SLOT & has_slot(HOST)
  ==>
  var p: ppa_t;
  begin
    take_slot(HOST, l, ver[l], cmd_handle[l], p);
    undefine cmd_handle[l];
    commit(l, p + 1, sb_of(p));
    sbs[sb_of(p)].slot[pos_of(p)].busy := false;
    acked[l] := ver[l];
    cmd[l] := IDLE;
  endrule;
endruleset;

ruleset s: stream_t do
  rule "allocator issues word line"
    cur[s] != NOSB & inflight[s] = NOSB &
    sbs[cur[s]].nslot + sbs[cur[s]].nrec > 0 &
    !(exists k: pos_t do sbs[cur[s]].slot[k].busy endexists) &
    (sbs[cur[s]].nslot = NDS | sbs[cur[s]].pad | !slotless_room(cur[s]) |
     (flush_pending & sbs[cur[s]].nrec > 0))
  ==>
  begin
    for k: pos_t do
      alias x: sbs[cur[s]].slot[k] do
        if x.used then
          assert !hfree[x.handle] "program issued from a released handle";
        endif;
      endalias;
    endfor;
    sbs[cur[s]].media := ISSUED;
    sbs[cur[s]].pad := false;
    inflight[s] := cur[s];
    cur[s] := NOSB;
  endrule;
endruleset;

-- die program status

ruleset s: stream_t do
  rule "program succeeds"
    inflight[s] != NOSB
  ==>
  var b: sb_t;
  begin
    b := inflight[s];
    sbs[b].media := DONE;
    sbs[b].life := CLOSED;
    inflight[s] := NOSB;

    for k: pos_t do
      alias x: sbs[b].slot[k] do
        if x.used then
          release(x.handle);
          undefine x.handle;
        endif;
      endalias;
    endfor;

    for i: hold_idx_t do
      if hold[i].state = H_WAIT_PROG then
        if sb_of(hold[i].dest) = b then
          drop_hold(i);
        endif;
      endif;
    endfor;
    compact_holds();

    for i: rec_idx_t do
      if i < sbs[b].nrec then
        for g: ghost_idx_t do
          if ghost[g].used then
            if ghost[g].lba = sbs[b].rec[i].lba & ghost[g].seq < sbs[b].rec[i].seq then
              undefine ghost[g];
              ghost[g].used := false;
            endif;
          endif;
        endfor;
      endif;
    endfor;
    compact_ghosts();
  endrule;
endruleset;

ruleset s: stream_t do
  rule "program fails"
    inflight[s] != NOSB & fails < FAILS &
    free_ghosts() >= NDS & free_holds() >= NDS & nrej = 0 &
    seq + outstanding() + live_slots(inflight[s]) <= MAXSEQ
  ==>
  var b: sb_t;
      g: 0..NGHOST;
      n: 0..NHOLD;
      p: ppa_t;
  begin
    fails := fails + 1;
    b := inflight[s];
    sbs[b].media := FAILED;
    sbs[b].life := CLOSED;
    inflight[s] := NOSB;

    -- records that set a failed slot stay lost, the rest are journaled again
    g := 0;
    for g2: ghost_idx_t do
      if ghost[g2].used then
        g := g + 1;
      endif;
    endfor;
    for i: rec_idx_t do
      if i < sbs[b].nrec then
        if sets_slot_of(sbs[b].rec[i], b) then
          if !superseded(sbs[b].rec[i]) then
            ghost[g].used := true;
            ghost[g].seq := sbs[b].rec[i].seq;
            ghost[g].lba := sbs[b].rec[i].lba;
            ghost[g].old := sbs[b].rec[i].old;
            g := g + 1;
          endif;
        else
          rej[nrej] := sbs[b].rec[i];
          nrej := nrej + 1;
        endif;
      endif;
    endfor;
    clear_records(b);

    -- entries re-driven into this word line are replaced by the new ones
    for i: hold_idx_t do
      if hold[i].state = H_WAIT_PROG then
        if sb_of(hold[i].dest) = b then
          drop_hold(i);
        endif;
      endif;
    endfor;
    compact_holds();

    -- live failed slots go to the holding table, dead ones free the handle
    n := 0;
    for i: hold_idx_t do
      if hold[i].state != H_FREE then
        n := n + 1;
      endif;
    endfor;
    for k: pos_t do
      alias x: sbs[b].slot[k] do
        if x.used then
          p := ppa_at(b, k);
          if map[x.lba] = p + 1 then
            hold[n].state := H_NEED_SLOT;
            hold[n].ppa := p;
            hold[n].handle := x.handle;
            n := n + 1;
          else
            release(x.handle);
          endif;
          undefine x.handle;
        endif;
      endalias;
    endfor;
  endrule;
endruleset;

rule "journal again after failure"
  nrej > 0 & record_sb() != NOSB
==>
begin
  if slotless_room(record_sb()) then
    append(record_sb(), rej[0]);
    for j: rej_idx_t do
      if j + 1 < nrej then
        rej[j] := rej[j + 1];
      endif;
    endfor;
    nrej := nrej - 1;
    undefine rej[nrej];
  else
    sbs[record_sb()].pad := true;
  endif;
endrule;

-- map commit

ruleset l: lba_t do
  rule "map commits trim"
    cmd[l] = TRIM &
    (map[l] = 0 | record_sb() != NOSB)
  ==>
  begin
    if map[l] != 0 then
      if slotless_room(record_sb()) then
        commit(l, 0, record_sb());
        acked[l] := ver[l];
        cmd[l] := IDLE;
      else
        sbs[record_sb()].pad := true;
      endif;
    else
      acked[l] := ver[l];
      cmd[l] := IDLE;
    endif;
  endrule;
endruleset;

-- garbage collection

procedure gc_advance();
begin
  while gc_pos < NDS & !sbs[gc_victim].slot[gc_pos].valid do
    gc_pos := gc_pos + 1;
  endwhile;
end;

ruleset b: sb_t do
  rule "gc selects victim"
    gc_state = GC_IDLE & free_sbs() <= GC_START &
    sbs[b].life = CLOSED & sbs[b].media = DONE &
    sbs[b].count > 0 & !holds_failed(b)
  ==>
  begin
    sbs[b].life := VICTIM;
    gc_victim := b;
    gc_pos := 0;
    gc_state := GC_WALK;
    gc_advance();
  endrule;
endruleset;

ruleset h: handle_t do
  rule "gc reads slot and asks for relocation"
    gc_state = GC_WALK & gc_pos < NDS & sbs[gc_victim].slot[gc_pos].valid &
    hfree[h] & has_slot(GCS) & admit()
  ==>
  var p: ppa_t;
  begin
    alias x: sbs[gc_victim].slot[gc_pos] do
      hfree[h] := false;
      take_slot(GCS, x.lba, x.tag, h, p);
      gc_dest := p;
      gc_lba := x.lba;
    endalias;
    gc_state := GC_CAS;
  endrule;
endruleset;

rule "map commits gc compare-and-swap"
  gc_state = GC_CAS
==>
var expected: entry_t;
begin
  expected := ppa_at(gc_victim, gc_pos) + 1;
  if map[gc_lba] = expected then
    assert sbs[sb_of(gc_dest)].slot[pos_of(gc_dest)].tag =
           sbs[gc_victim].slot[gc_pos].tag "relocation carries other data";
    commit(gc_lba, gc_dest + 1, sb_of(gc_dest));
  else
    vt_clear(expected);
  endif;
  sbs[sb_of(gc_dest)].slot[pos_of(gc_dest)].busy := false;
  undefine gc_dest;
  undefine gc_lba;
  gc_pos := gc_pos + 1;
  gc_state := GC_WALK;
  gc_advance();
endrule;

rule "gc skips cleared slot"
  gc_state = GC_WALK & gc_pos < NDS & !sbs[gc_victim].slot[gc_pos].valid
==>
begin
  gc_advance();
endrule;

rule "gc finishes victim"
  gc_state = GC_WALK & gc_pos = NDS
==>
begin
  assert sbs[gc_victim].count = 0 "victim count not zero after its walk";
  sbs[gc_victim].life := CLOSED;
  gc_victim := NOSB;
  gc_pos := 0;
  gc_state := GC_IDLE;
endrule;

-- health re-drive

ruleset i: hold_idx_t do
  rule "health takes re-drive slot"
    hold[i].state = H_NEED_SLOT & has_slot(GCS)
  ==>
  var p: ppa_t;
  begin
    alias f: sbs[sb_of(hold[i].ppa)].slot[pos_of(hold[i].ppa)] do
      take_slot(GCS, f.lba, f.tag, hold[i].handle, p);
    endalias;
    undefine hold[i].handle;
    hold[i].dest := p;
    hold[i].state := H_CAS;
  endrule;
endruleset;

ruleset i: hold_idx_t do
  rule "map commits re-drive compare-and-swap"
    hold[i].state = H_CAS
  ==>
  var l: lba_t;
      d: ppa_t;
  begin
    d := hold[i].dest;
    l := sbs[sb_of(hold[i].ppa)].slot[pos_of(hold[i].ppa)].lba;
    sbs[sb_of(d)].slot[pos_of(d)].busy := false;
    if map[l] = hold[i].ppa + 1 then
      commit(l, d + 1, sb_of(d));
      sbs[sb_of(d)].pad := true;
      hold[i].state := H_WAIT_PROG;
    else
      -- the copy is programmed as a dead slot and frees the handle then
      drop_hold(i);
      compact_holds();
    endif;
  endrule;
endruleset;

-- checkpoint and erase gate

rule "checkpoint commits"
  !any_undurable() &
  (seq + outstanding() + 1 >= MAXSEQ |
   exists b: sb_t do sbs[b].count = 0 & protected(b) endexists)
==>
begin
  -- atomic snapshot at S0
  for l: lba_t do
    ckpt_map[l] := map[l];
  endfor;
  for p: ppa_t do
    ckpt_valid[p] := sbs[sb_of(p)].slot[pos_of(p)].valid;
  endfor;
  for b: sb_t do
    clear_records(b);
    forget_dead(b);
  endfor;
  seq := 0;

  -- every completed write and trim is durable now
  flush_pending := false;
  flush_mark := 0;
  for l: lba_t do
    flush_cover[l] := 0;
    rebase(l, acked[l]);
  endfor;
endrule;

ruleset b: sb_t do
  rule "erase gate opens"
    sbs[b].life = CLOSED & sbs[b].count = 0 &
    !protected(b) & !clear_pending(b) & !holds_failed(b)
  ==>
  begin
    for l: lba_t do
      assert !in_sb(map[l], b) "erase of a slot the map needs";
    endfor;
    for k: pos_t do
      assert isundefined(sbs[b].slot[k].handle) "erase with a handle held";
    endfor;
    erase_sb(b);
  endrule;
endruleset;

-- a run ends when its host operations are spent and every unit is idle
rule "drive quiescent, start over"
  host_ops = HOST_OPS & !flush_pending & !any_undurable() &
  gc_state = GC_IDLE & free_holds() = NHOLD &
  (forall l: lba_t do cmd[l] = IDLE endforall) &
  (forall s: stream_t do inflight[s] = NOSB endforall)
==>
begin
  init_drive();
endrule;

-- power cut and mount

procedure check_mount(var readable: array [sb_t] of boolean;
                      var m: array [lba_t] of entry_t;
                      var v: array [ppa_t] of boolean);
var n: 0..NLBA;
    found: boolean;
begin
  for l: lba_t do
    if m[l] = 0 then
      found := false;
      for x: ver_t do
        if x <= ver[l] then
          if is_trim[l][x] then
            found := true;
          endif;
        endif;
      endfor;
      assert found "mount lost a flushed write";
    else
      alias x: sbs[sb_of(m[l] - 1)].slot[pos_of(m[l] - 1)] do
        assert readable[sb_of(m[l] - 1)] & x.used "mount maps an unreadable slot";
        assert x.lba = l "mount maps a slot of another lba";
        assert x.tag >= 0 "mount returns data older than a flush";
        assert !is_trim[l][x.tag] "mount returns data of a trimmed version";
      endalias;
      assert v[m[l] - 1] "mapped slot not valid after mount";
    endif;
  endfor;
  for p: ppa_t do
    if v[p] then
      n := 0;
      for l: lba_t do
        if m[l] = p + 1 then
          n := n + 1;
        endif;
      endfor;
      assert n = 1 "orphan after mount";
    endif;
  endfor;
end;

-- a cut is checked in place: the rule rebuilds what mount would find and leaves the state as it
-- is, so that a stuck protocol still shows as a deadlock
ruleset host_cut: cut_t; gc_cut: cut_t do
  rule "power cut and mount"
    (inflight[HOST] != NOSB | host_cut = CUT_PROGRAMMED) &
    (inflight[GCS] != NOSB | gc_cut = CUT_PROGRAMMED)
  ==>
  var readable: array [sb_t] of boolean;
      m: array [lba_t] of entry_t;
      v: array [ppa_t] of boolean;
      hits: 0..NSB * NREC;
      r: map_rec_t;
  begin
    -- programs in flight end programmed or torn, the tail check drops torn ones
    for b: sb_t do
      readable[b] := sbs[b].media = DONE;
    endfor;
    if inflight[HOST] != NOSB then
      readable[inflight[HOST]] := host_cut = CUT_PROGRAMMED;
    endif;
    if inflight[GCS] != NOSB then
      readable[inflight[GCS]] := gc_cut = CUT_PROGRAMMED;
    endif;

    -- replay in sequence order from the checkpoint
    m := ckpt_map;
    v := ckpt_valid;
    for q := 1 to MAXSEQ do
      hits := 0;
      for b: sb_t do
        if readable[b] then
          for i: rec_idx_t do
            if i < sbs[b].nrec then
              if sbs[b].rec[i].seq = q then
                hits := hits + 1;
                r := sbs[b].rec[i];
              endif;
            endif;
          endfor;
        endif;
      endfor;
      assert hits <= 1 "two durable records with one sequence number";
      if hits = 1 then
        if r.old != 0 then
          v[r.old - 1] := false;
        endif;
        if m[r.lba] != 0 then
          v[m[r.lba] - 1] := false;
        endif;
        if r.new != 0 then
          v[r.new - 1] := true;
        endif;
        m[r.lba] := r.new;
      endif;
    endfor;

    check_mount(readable, m, v);
  endrule;
endruleset;

-- invariants

function handle_owners(h: handle_t): 0..NHANDLE + NHOLD + NPPA;
var n: 0..NHANDLE + NHOLD + NPPA;
begin
  n := 0;
  for l: lba_t do
    if cmd[l] = WR_SLOT then
      if cmd_handle[l] = h then
        n := n + 1;
      endif;
    endif;
  endfor;
  for b: sb_t do
    for k: pos_t do
      if !isundefined(sbs[b].slot[k].handle) then
        if sbs[b].slot[k].handle = h then
          n := n + 1;
        endif;
      endif;
    endfor;
  endfor;
  for i: hold_idx_t do
    if hold[i].state = H_NEED_SLOT then
      if hold[i].handle = h then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

invariant "map and bitmap agree"
  forall p: ppa_t do
    sbs[sb_of(p)].slot[pos_of(p)].valid =
      exists l: lba_t do map[l] = p + 1 endexists
  endforall;

invariant "counts follow bit flips"
  forall b: sb_t do
    sbs[b].count = (sbs[b].slot[0].valid ? 1 : 0) + (sbs[b].slot[1].valid ? 1 : 0)
  endforall;

invariant "every lba unmapped or mapped to its own data"
  forall l: lba_t do
    (map[l] = 0 & is_trim[l][acked[l]]) |
    (map[l] != 0 & !is_trim[l][acked[l]] &
     sbs[sb_of(map[l] - 1)].slot[pos_of(map[l] - 1)].used &
     sbs[sb_of(map[l] - 1)].slot[pos_of(map[l] - 1)].lba = l &
     sbs[sb_of(map[l] - 1)].slot[pos_of(map[l] - 1)].tag = acked[l])
  endforall;

invariant "each held handle has exactly one owner"
  forall h: handle_t do
    handle_owners(h) = (hfree[h] ? 0 : 1)
  endforall;
