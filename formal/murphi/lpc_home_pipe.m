-- Lena-PMC home pipeline model

const
  NUM_HOSTS   : 3;
  NUM_LINES   : 2;
  REQ_ENTRIES : 2;
  NUM_ENTRIES : 3;
  MAX_WRITES  : 1;

  -- Rule switches, the values below select the rules the specification adopts
  P2_SEES_EVENTS         : true;
  FIX_EVICTION_HAZARD    : true;
  FIX_DIRTY_READ_RELEASE : true;
  VICTIM_TAIL            : true;

  -- Other entries that may take their turn at P3 while one entry waits for
  -- a way: those ahead of the eviction on the victim line, the eviction, and
  -- those woken together with the waiting entry
  PARK_BOUND : 2 * REQ_ENTRIES - 1;

type
  host_t  : scalarset(NUM_HOSTS);
  line_t  : scalarset(NUM_LINES);
  entry_t : scalarset(NUM_ENTRIES);
  value_t : 0..MAX_WRITES;
  stage_t : 0..4;

  cache_t : enum { H_I, H_S, H_E, H_M };
  req_t   : enum { Q_NONE, Q_RD_S, Q_RD_E, Q_WR };
  kind_t  : enum { K_RD, K_WR, K_EVICT };
  src_t   : enum { S_BIRSP, S_REPLAY, S_HOST };
  state_t : enum { T_FREE, T_WAIT, T_READY, T_PIPE, T_PARK, T_BI, T_RDM, T_WRM, T_HOLD, T_REL };
  mop_t   : enum { A_NONE, A_RD, A_WR };

  host_line_t : record
    cache   : cache_t;
    val     : value_t;
    bi_seen : boolean;
    bireq   : boolean;
  end;

  host_rec_t : record
    req     : req_t;
    line    : line_t;
    queued  : boolean;
    drs     : boolean;
    drsval  : value_t;
    birsp   : boolean;
    biline  : line_t;
    bidirty : boolean;
    bival   : value_t;
  end;

  sf_t : record
    valid   : boolean;
    line    : line_t;
    sharers : array [host_t] of boolean;
    excl    : boolean;
    busy    : boolean;
    victim  : boolean;
  end;

  op_t : record
    valid     : boolean;
    src       : src_t;
    host      : host_t;
    entry     : entry_t;
    tail_seen : entry_t;
    tail_gone : boolean;
    biline    : line_t;
    bidirty   : boolean;
    bival     : value_t;
    sf_write  : boolean;
    sf_stale  : boolean;
  end;

  entry_rec_t : record
    st       : state_t;
    kind     : kind_t;
    meta     : req_t;
    host     : host_t;
    line     : line_t;
    pred     : entry_t;
    src      : entry_t;
    fwd      : boolean;
    bipend   : array [host_t] of boolean;
    dirty    : boolean;
    dval     : value_t;
    val      : value_t;
    bi_done  : boolean;
    released : boolean;
    hand     : entry_t;
    waiting  : boolean;
    passed   : 0..PARK_BOUND;
  end;

  media_op_t : record
    kind : mop_t;
    line : line_t;
    val  : value_t;
    wait : boolean;
    done : boolean;
  end;

var
  lines   : array [host_t] of array [line_t] of host_line_t;
  hosts   : array [host_t] of host_rec_t;
  entries : array [entry_t] of entry_rec_t;
  mops    : array [entry_t] of media_op_t;
  tail    : array [line_t] of entry_t;
  pipe    : array [stage_t] of op_t;
  sf      : sf_t;
  sf_next : sf_t;
  media   : array [line_t] of value_t;
  latest  : array [line_t] of value_t;
  issued  : 0..MAX_WRITES;

-- Functions

procedure clear_op(var o : op_t);
begin
  undefine o;
  o.valid := false;
end;

procedure clear_sf(var s : sf_t);
begin
  undefine s;
  s.valid := false;
  s.excl := false;
  s.busy := false;
  s.victim := false;
  for h : host_t do s.sharers[h] := false; endfor;
end;

function entry_free(e : entry_t) : boolean;
begin
  return entries[e].st = T_FREE & mops[e].kind = A_NONE;
end;

function eviction_running() : boolean;
begin
  return exists e : entry_t do entries[e].st != T_FREE & entries[e].kind = K_EVICT endexists;
end;

function request_entries_used() : 0..NUM_ENTRIES;
var n : 0..NUM_ENTRIES;
begin
  n := 0;
  for e : entry_t do
    if !entry_free(e) then
      if entries[e].st = T_FREE | entries[e].kind != K_EVICT then n := n + 1; end;
    end;
  endfor;
  return n;
end;

-- The arbiter takes a host op only when its entry can be allocated at P2
function unlinked(s : stage_t) : boolean;
begin
  return pipe[s].valid & pipe[s].src = S_HOST & isundefined(pipe[s].entry);
end;

function host_op_in_flight() : 0..5;
var n : 0..5;
begin
  n := 0;
  for s : stage_t do
    if unlinked(s) then n := n + 1; end;
  endfor;
  return n;
end;

function tracked(s : sf_t; l : line_t) : boolean;
begin
  return s.valid & s.line = l;
end;

function line_live(l : line_t) : boolean;
begin
  return exists e : entry_t do
    entries[e].st != T_FREE & entries[e].line = l & !entries[e].released
  endexists;
end;

function victim_ok(s : sf_t) : boolean;
begin
  if VICTIM_TAIL then
    if !s.valid | s.victim then return false; end;
  else
    if !s.valid | s.busy | line_live(s.line) then return false; end;
  end;
  return !eviction_running() & exists e : entry_t do entry_free(e) endexists;
end;

function holds_eviction(e : entry_t) : boolean;
begin
  return exists v : entry_t do
    entries[v].st != T_FREE & entries[v].kind = K_EVICT & !isundefined(entries[v].hand) &
    entries[v].hand = e & !entries[v].released
  endexists;
end;

function no_sharers(s : sf_t) : boolean;
begin
  return forall h : host_t do !s.sharers[h] endforall;
end;

procedure free_entry(e : entry_t);
begin
  undefine entries[e];
  entries[e].st := T_FREE;
  entries[e].waiting := false;
end;

procedure send_drs(h : host_t; v : value_t; x : value_t);
begin
  if hosts[h].drs | hosts[h].req = Q_NONE | hosts[h].req = Q_WR | hosts[h].queued then
    error "DRS without an outstanding read";
  end;
  if v != x then
    error "read returned data that is not the latest in serial order";
  end;
  hosts[h].drs := true;
  hosts[h].drsval := v;
end;

procedure send_ndr(h : host_t);
begin
  if hosts[h].req != Q_WR | hosts[h].queued then
    error "NDR without an outstanding write";
  end;
  hosts[h].req := Q_NONE;
  undefine hosts[h].line;
end;

procedure start_media(e : entry_t; k : mop_t; l : line_t; v : value_t; w : boolean);
begin
  if mops[e].kind != A_NONE then
    error "media op issued from a busy slot";
  end;
  mops[e].kind := k;
  mops[e].line := l;
  mops[e].wait := w;
  mops[e].done := false;
  if k = A_WR then mops[e].val := v; end;
end;

function source_held(e : entry_t) : boolean;
begin
  return exists r : entry_t do
    entries[r].st != T_FREE & entries[r].fwd & entries[r].st != T_HOLD & entries[r].src = e
  endexists;
end;

-- Ops in P0 to P2 hear of every release and free of the tail they compared
procedure tail_event(e : entry_t);
begin
  for s : stage_t do
    if unlinked(s) then
      if !isundefined(pipe[s].tail_seen) & pipe[s].tail_seen = e & P2_SEES_EVENTS then
        pipe[s].tail_gone := true;
      end;
    end;
  endfor;
end;

procedure release(e : entry_t);
var l : line_t;
begin
  l := entries[e].line;
  entries[e].released := true;
  tail_event(e);
  if !isundefined(tail[l]) & tail[l] = e then
    undefine tail[l];
  end;
  for s : entry_t do
    if entries[s].st != T_FREE & !isundefined(entries[s].pred) & entries[s].pred = e then
      undefine entries[s].pred;
      if entries[s].st = T_HOLD then
        release(s);
        free_entry(s);
        tail_event(s);
      elsif entries[s].st = T_WAIT then
        entries[s].st := T_READY;
      end;
    end;
  endfor;
end;

procedure try_free(e : entry_t);
begin
  if entries[e].released & !source_held(e) then
    free_entry(e);
    tail_event(e);
  end;
end;

-- A write that ended its BI phase wakes the read behind it for forwarding
procedure wake_forward(e : entry_t);
begin
  for s : entry_t do
    if entries[s].st = T_WAIT & !isundefined(entries[s].pred) & entries[s].pred = e &
       entries[s].kind = K_RD then
      entries[s].st := T_READY;
      entries[s].fwd := true;
      entries[s].src := e;
    end;
  endfor;
end;

-- Snoop-filter decision at P3 on the set read at P1, written back at P4

procedure finish_read(e : entry_t; var s : sf_t);
var h : host_t; l : line_t;
begin
  h := entries[e].host;
  l := entries[e].line;
  if tracked(s, l) then
    if entries[e].meta = Q_RD_E then
      for g : host_t do s.sharers[g] := (g = h); endfor;
      s.excl := true;
    else
      s.sharers[h] := true;
      s.excl := false;
    end;
  end;

  if entries[e].fwd then
    if entries[e].dirty then error "dirty BI data under a forwarded read"; end;
    send_drs(h, entries[entries[e].src].val, latest[l]);
    entries[e].st := T_HOLD;
    if entries[entries[e].src].st = T_REL then try_free(entries[e].src); end;
    if isundefined(entries[e].pred) then
      release(e);
      free_entry(e);
      tail_event(e);
    end;
  elsif entries[e].dirty then
    send_drs(h, entries[e].dval, latest[l]);
    if FIX_DIRTY_READ_RELEASE then
      start_media(e, A_WR, l, entries[e].dval, true);
      entries[e].st := T_WRM;
    else
      start_media(e, A_WR, l, entries[e].dval, false);
      release(e);
      free_entry(e);
      tail_event(e);
    end;
  else
    entries[e].val := latest[l];
    start_media(e, A_RD, l, 0, true);
    entries[e].st := T_RDM;
  end;
end;

procedure finish_write(e : entry_t; var s : sf_t);
var l : line_t;
begin
  l := entries[e].line;
  if entries[e].kind = K_EVICT then
    if VICTIM_TAIL then
      -- hand the way to the entry that waits for it
      clear_sf(s);
      s.valid := true;
      s.line := entries[entries[e].hand].line;
      entries[entries[e].hand].st := T_READY;
    else
      clear_sf(s);
    end;
    if entries[e].dirty then
      start_media(e, A_WR, l, entries[e].dval, true);
      entries[e].st := T_WRM;
    else
      release(e);
      free_entry(e);
      tail_event(e);
    end;
    return;
  end;

  if tracked(s, l) then
    for g : host_t do
      if g != entries[e].host then s.sharers[g] := false; end;
    endfor;
    s.excl := false;
    if no_sharers(s) & !s.victim then clear_sf(s); end;
  end;
  latest[l] := latest[l] + 1;
  entries[e].val := latest[l];
  entries[e].bi_done := true;
  start_media(e, A_WR, l, latest[l], true);
  entries[e].st := T_WRM;
  wake_forward(e);
end;

procedure send_bis(e : entry_t; var s : sf_t; others : boolean);
begin
  for g : host_t do
    entries[e].bipend[g] := false;
    if s.sharers[g] & (!others | g != entries[e].host) then
      if lines[g][s.line].bireq | (hosts[g].birsp & hosts[g].biline = s.line) then
        error "second BI to one host and line";
      end;
      entries[e].bipend[g] := true;
      lines[g][s.line].bireq := true;
      s.busy := true;
    end;
  endfor;
end;

function bi_pending(e : entry_t) : boolean;
begin
  return exists g : host_t do entries[e].bipend[g] endexists;
end;

-- Count the turns other entries take while an entry waits for a way
procedure count_turn(e : entry_t);
begin
  for r : entry_t do
    if r != e & entries[r].st != T_FREE & entries[r].waiting then
      if entries[r].passed = PARK_BOUND then
        error "parked entry waited past its bound";
      end;
      entries[r].passed := entries[r].passed + 1;
    end;
  endfor;
end;

-- P3 of an entry at its turn
procedure decide(e : entry_t; var s : sf_t);
var h : host_t; l : line_t; v : entry_t;
begin
  l := entries[e].line;
  entries[e].dirty := false;
  for g : host_t do entries[e].bipend[g] := false; endfor;
  count_turn(e);

  -- an eviction at its turn invalidates every holder of its way
  if entries[e].kind = K_EVICT then
    if !tracked(s, l) | !s.victim then
      error "eviction finds its way changed";
    end;
    send_bis(e, s, false);
    if bi_pending(e) then
      entries[e].st := T_BI;
    else
      finish_write(e, s);
    end;
    return;
  end;
  h := entries[e].host;

  if entries[e].kind = K_RD & !tracked(s, l) then
    if !s.valid then
      clear_sf(s);
      s.valid := true;
      s.line := l;
    else
      entries[e].st := T_PARK;
      if !entries[e].waiting then
        entries[e].waiting := true;
        entries[e].passed := 0;
      end;
      if !victim_ok(s) then return; end;
      for r : entry_t do
        if entry_free(r) & isundefined(v) then v := r; end;
      endfor;
      entries[v].st := T_BI;
      entries[v].kind := K_EVICT;
      entries[v].line := s.line;
      entries[v].fwd := false;
      entries[v].dirty := false;
      entries[v].bi_done := false;
      entries[v].released := false;
      entries[v].waiting := false;
      entries[v].hand := e;
      if VICTIM_TAIL then
        s.victim := true;
        if !isundefined(tail[s.line]) then
          entries[v].pred := tail[s.line];
          entries[v].st := T_WAIT;
        end;
      end;
      tail[s.line] := v;

      -- younger ops on the victim line link behind the eviction
      if FIX_EVICTION_HAZARD then
        for st : stage_t do
          if unlinked(st) then
            if hosts[pipe[st].host].line = s.line then
              pipe[st].tail_seen := v;
              pipe[st].tail_gone := false;
            end;
          end;
        endfor;
      end;
      if entries[v].st = T_WAIT then return; end;
      send_bis(v, s, false);
      if !bi_pending(v) then finish_write(v, s); end;
      return;
    end;
  end;
  entries[e].waiting := false;
  undefine entries[e].passed;

  if tracked(s, l) then
    if entries[e].kind = K_WR | entries[e].meta = Q_RD_E then
      send_bis(e, s, true);
    elsif s.excl & !s.sharers[h] then
      send_bis(e, s, true);
    end;
  end;
  if bi_pending(e) then
    entries[e].st := T_BI;
  elsif entries[e].kind = K_RD then
    finish_read(e, s);
  else
    finish_write(e, s);
  end;
end;

-- P2 to P3 of a BI response
procedure take_birsp(o : op_t; var s : sf_t);
var e : entry_t; l : line_t; h : host_t;
begin
  h := o.host;
  l := o.biline;
  for r : entry_t do
    if entries[r].st = T_BI & entries[r].line = l & entries[r].bipend[h] then
      if !isundefined(e) then error "two entries own one BI"; end;
      e := r;
    end;
  endfor;
  if isundefined(e) then error "BI response that no entry expects"; end;
  entries[e].bipend[h] := false;
  if o.bidirty then
    if entries[e].dirty then error "two dirty BI responses"; end;
    entries[e].dirty := true;
    entries[e].dval := o.bival;
  end;
  if tracked(s, l) then s.sharers[h] := false; end;
  if !bi_pending(e) then
    s.busy := false;
    if entries[e].kind = K_RD then
      finish_read(e, s);
    else
      finish_write(e, s);
    end;
  end;
end;

function older_shared_op() : boolean;
begin
  return pipe[2].valid | pipe[3].valid | pipe[4].valid;
end;

-- One clock edge
procedure clock();
var o : op_t; s : sf_t; e : entry_t; stall : boolean; h : host_t;
begin
  -- media completions seen by the tracker
  for m : entry_t do
    if mops[m].kind != A_NONE & mops[m].done then
      if mops[m].wait then
        if mops[m].kind = A_RD then
          if entries[m].st != T_RDM then error "R data that no entry expects"; end;
          send_drs(entries[m].host, mops[m].val, entries[m].val);
          release(m);
          free_entry(m);
          tail_event(m);
        else
          if entries[m].st != T_WRM then error "B response that no entry expects"; end;
          if entries[m].kind = K_WR then send_ndr(entries[m].host); end;
          release(m);
          entries[m].st := T_REL;
          try_free(m);
        end;
      end;
      undefine mops[m];
      mops[m].kind := A_NONE;
    end;
  endfor;

  -- P4 writes the snoop-filter set
  if pipe[4].valid & pipe[4].sf_write then
    sf := sf_next;
    clear_sf(sf_next);
    for st : stage_t do
      if st >= 2 & st <= 3 & pipe[st].valid then pipe[st].sf_stale := true; end;
    endfor;
  end;

  -- P3 decides on the set read at P1
  if pipe[3].valid & pipe[3].sf_write then
    if pipe[3].sf_stale then
      error "snoop-filter set changed between its read at P1 and its use at P3";
    end;
    s := sf;
    if pipe[3].src = S_BIRSP then
      take_birsp(pipe[3], s);
    else
      decide(pipe[3].entry, s);
    end;
    sf_next := s;
  end;

  -- P2 allocates and links host ops
  if pipe[2].valid & pipe[2].src = S_HOST then
    h := pipe[2].host;
    for r : entry_t do
      if entry_free(r) & isundefined(e) then e := r; end;
    endfor;
    if isundefined(e) then error "no tracker entry at P2"; end;
    entries[e].st := T_PIPE;
    entries[e].kind := (hosts[h].req = Q_WR) ? K_WR : K_RD;
    entries[e].meta := hosts[h].req;
    entries[e].host := h;
    entries[e].line := hosts[h].line;
    entries[e].fwd := false;
    entries[e].bi_done := false;
    entries[e].released := false;
    entries[e].waiting := false;
    pipe[2].entry := e;
    if !isundefined(pipe[2].tail_seen) & !pipe[2].tail_gone then
      if entries[pipe[2].tail_seen].st = T_FREE |
         entries[pipe[2].tail_seen].line != entries[e].line then
        error "P2 links behind a freed or reused entry";
      end;
      entries[e].pred := pipe[2].tail_seen;
      if entries[pipe[2].tail_seen].released then
        error "P2 links behind an entry that has already released";
      end;
      if entries[e].kind = K_RD & entries[pipe[2].tail_seen].kind = K_WR &
         entries[pipe[2].tail_seen].bi_done then
        entries[e].fwd := true;
        entries[e].src := pipe[2].tail_seen;
      else
        entries[e].st := T_WAIT;
        pipe[2].sf_write := false;
      end;
    end;
    tail[entries[e].line] := e;

    -- younger ops compare against the entry allocated here
    for st : stage_t do
      if unlinked(st) then
        if hosts[pipe[st].host].line = entries[e].line then
          pipe[st].tail_seen := e;
          pipe[st].tail_gone := false;
        end;
      end;
    endfor;
  end;

  -- advance, with the P1 stall for an older op on the set
  stall := pipe[1].valid & older_shared_op();
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  if stall then
    clear_op(pipe[2]);
  else
    pipe[2] := pipe[1];
    if pipe[2].valid then pipe[2].sf_stale := false; end;
    pipe[1] := pipe[0];
    clear_op(pipe[0]);

  end;

  -- parked entries wake when a way becomes usable, except one that holds
  -- an eviction, which only that eviction's hand-over wakes
  for r : entry_t do
    if entries[r].st = T_PARK & !(VICTIM_TAIL & holds_eviction(r)) then
      if !sf.valid | tracked(sf, entries[r].line) | victim_ok(sf) then
        entries[r].st := T_READY;
      end;
    end;
  endfor;
end;

-- P0 takes the source chosen by the arbiter
procedure p0_birsp(h : host_t);
begin
  pipe[0].valid := true;
  pipe[0].src := S_BIRSP;
  pipe[0].host := h;
  pipe[0].biline := hosts[h].biline;
  pipe[0].bidirty := hosts[h].bidirty;
  if hosts[h].bidirty then pipe[0].bival := hosts[h].bival; end;
  pipe[0].sf_write := true;
  pipe[0].tail_gone := false;
  hosts[h].birsp := false;
  undefine hosts[h].biline;
  undefine hosts[h].bidirty;
  undefine hosts[h].bival;
end;

procedure p0_replay(e : entry_t);
begin
  entries[e].st := T_PIPE;
  pipe[0].valid := true;
  pipe[0].src := S_REPLAY;
  pipe[0].entry := e;
  pipe[0].sf_write := true;
  pipe[0].tail_gone := false;
end;

procedure p0_host(h : host_t);
begin
  hosts[h].queued := false;
  pipe[0].valid := true;
  pipe[0].src := S_HOST;
  pipe[0].host := h;
  pipe[0].sf_write := true;
  pipe[0].tail_gone := false;
  if !isundefined(tail[hosts[h].line]) then
    pipe[0].tail_seen := tail[hosts[h].line];
  end;
end;

function pipe_idle() : boolean;
begin
  return forall s : stage_t do !pipe[s].valid endforall;
end;

function work_pending() : boolean;
begin
  return !pipe_idle() |
         (exists e : entry_t do entries[e].st != T_FREE | mops[e].kind != A_NONE endexists) |
         (exists h : host_t do hosts[h].queued | hosts[h].birsp endexists);
end;

-- Wait-for check, as in the message model
function entry_moves(e : entry_t; var ok : array [entry_t] of boolean) : boolean;
var l : line_t; p : entry_t;
begin
  if entries[e].st = T_FREE then return true; end;
  l := entries[e].line;
  switch entries[e].st
  case T_READY, T_PIPE:
    return true;
  case T_WAIT, T_HOLD:
    if isundefined(entries[e].pred) then return entries[e].st = T_WAIT; end;
    p := entries[e].pred;
    return ok[p];
  case T_PARK:
    if !pipe_idle() | !sf.valid | tracked(sf, l) | victim_ok(sf) then return true; end;
    return exists r : entry_t do
      r != e & ok[r] & entries[r].st != T_FREE & entries[r].st != T_PARK &
      (entries[r].line != l | entries[r].kind = K_EVICT)
    endexists;
  case T_BI:
    return forall g : host_t do
      !entries[e].bipend[g] | lines[g][l].bireq | (hosts[g].birsp & hosts[g].biline = l) |
      (exists st : stage_t do
         pipe[st].valid & pipe[st].src = S_BIRSP & pipe[st].host = g & pipe[st].biline = l
       endexists)
    endforall;
  case T_RDM, T_WRM:
    return mops[e].kind != A_NONE & mops[e].wait;
  case T_REL:
    return exists r : entry_t do
      entries[r].st != T_FREE & entries[r].st != T_HOLD & entries[r].fwd &
      entries[r].src = e & ok[r]
    endexists;
  endswitch;
  return false;
end;

function no_dead_wait() : boolean;
var ok : array [entry_t] of boolean;
begin
  for e : entry_t do ok[e] := false; endfor;
  for i : entry_t do
    for e : entry_t do
      if !ok[e] then ok[e] := entry_moves(e, ok); end;
    endfor;
  endfor;
  return forall e : entry_t do ok[e] endforall;
end;

function line_quiet(l : line_t) : boolean;
begin
  return (forall h : host_t do
            lines[h][l].cache != H_M & !lines[h][l].bireq &
            (hosts[h].req = Q_NONE | hosts[h].line != l)
          endforall) &
         (forall e : entry_t do
            (entries[e].st = T_FREE | entries[e].line != l) &
            (mops[e].kind = A_NONE | mops[e].line != l)
          endforall);
end;

startstate "reset"
begin
  for h : host_t do
    for l : line_t do
      undefine lines[h][l];
      lines[h][l].cache := H_I;
      lines[h][l].bi_seen := false;
      lines[h][l].bireq := false;
    endfor;
    undefine hosts[h];
    hosts[h].req := Q_NONE;
    hosts[h].queued := false;
    hosts[h].drs := false;
    hosts[h].birsp := false;
  endfor;
  for e : entry_t do
    free_entry(e);
    undefine mops[e];
    mops[e].kind := A_NONE;
  endfor;
  for s : stage_t do clear_op(pipe[s]); endfor;
  for l : line_t do
    undefine tail[l];
    media[l] := 0;
    latest[l] := 0;
  endfor;
  clear_sf(sf);
  clear_sf(sf_next);
  issued := 0;
end;

-- Clock

function p0_free() : boolean;
begin
  return !(pipe[1].valid & (pipe[2].valid | pipe[3].valid | pipe[4].valid));
end;

function birsp_waiting() : boolean;
begin
  return exists g : host_t do hosts[g].birsp endexists;
end;

function replay_waiting() : boolean;
begin
  return exists r : entry_t do entries[r].st = T_READY endexists;
end;

function host_can_enter(h : host_t) : boolean;
begin
  return hosts[h].queued & request_entries_used() + host_op_in_flight() < REQ_ENTRIES;
end;

ruleset h : host_t do
  rule "clock, P0 takes a BI response"
    p0_free() & hosts[h].birsp
  ==> begin
    clock();
    p0_birsp(h);
  end;

  rule "clock, P0 takes a host request"
    p0_free() & !birsp_waiting() & !replay_waiting() & host_can_enter(h)
  ==> begin
    clock();
    p0_host(h);
  end;
endruleset;

ruleset e : entry_t do
  rule "clock, P0 takes a replay"
    p0_free() & !birsp_waiting() & entries[e].st = T_READY
  ==> begin
    clock();
    p0_replay(e);
  end;
endruleset;

rule "clock, P0 idle"
  work_pending() &
  !(p0_free() & (birsp_waiting() | replay_waiting() |
                 exists g : host_t do host_can_enter(g) endexists))
==> begin
  clock();
end;

-- Hosts and media between clock edges

ruleset h : host_t; l : line_t; q : req_t do
  rule "host issues a request"
    q != Q_NONE & hosts[h].req = Q_NONE & lines[h][l].cache = H_I &
    (q != Q_WR | issued < MAX_WRITES)
  ==> begin
    if q = Q_WR then issued := issued + 1; end;
    hosts[h].req := q;
    hosts[h].line := l;
    hosts[h].queued := true;
    lines[h][l].bi_seen := false;
  end;
endruleset;

ruleset h : host_t; l : line_t do

  rule "host stores"
    (lines[h][l].cache = H_E | lines[h][l].cache = H_M) & issued < MAX_WRITES
  ==> begin
    issued := issued + 1;
    latest[l] := latest[l] + 1;
    lines[h][l].cache := H_M;
    lines[h][l].val := latest[l];
  end;

  rule "host evicts a clean line"
    lines[h][l].cache = H_S | lines[h][l].cache = H_E
  ==> begin
    lines[h][l].cache := H_I;
    undefine lines[h][l].val;
  end;

  rule "host answers BI"
    lines[h][l].bireq & !hosts[h].birsp
  ==> begin
    lines[h][l].bireq := false;
    hosts[h].birsp := true;
    hosts[h].biline := l;
    hosts[h].bidirty := lines[h][l].cache = H_M;
    if lines[h][l].cache = H_M then hosts[h].bival := lines[h][l].val; end;
    if hosts[h].req != Q_NONE & hosts[h].req != Q_WR & hosts[h].line = l then
      lines[h][l].bi_seen := true;
    end;
    lines[h][l].cache := H_I;
    undefine lines[h][l].val;
  end;

endruleset;

ruleset h : host_t do
  rule "host takes DRS"
    hosts[h].drs
  ==> var l : line_t;
  begin
    l := hosts[h].line;
    if !lines[h][l].bi_seen then
      lines[h][l].cache := (hosts[h].req = Q_RD_E) ? H_E : H_S;
      lines[h][l].val := hosts[h].drsval;
    end;
    lines[h][l].bi_seen := false;
    hosts[h].drs := false;
    undefine hosts[h].drsval;
    hosts[h].req := Q_NONE;
    undefine hosts[h].line;
  end;
endruleset;

ruleset e : entry_t do
  rule "media performs an op"
    mops[e].kind != A_NONE & !mops[e].done
  ==> begin
    if mops[e].kind = A_RD then
      mops[e].val := media[mops[e].line];
    else
      media[mops[e].line] := mops[e].val;
    end;
    mops[e].done := true;
  end;
endruleset;

-- Properties

invariant "single writer"
  forall l : line_t do forall h : host_t do forall g : host_t do
    (h != g & (lines[h][l].cache = H_E | lines[h][l].cache = H_M)) ->
      lines[g][l].cache = H_I
  endforall endforall endforall;

invariant "every cached copy holds the latest value"
  forall l : line_t do forall h : host_t do
    lines[h][l].cache != H_I -> lines[h][l].val = latest[l]
  endforall endforall;

invariant "media holds the latest value of a quiet line"
  forall l : line_t do line_quiet(l) -> media[l] = latest[l] endforall;

-- The set write of the op in P4 lands at the next edge
function next_sf() : sf_t;
begin
  if pipe[4].valid & pipe[4].sf_write then return sf_next; end;
  return sf;
end;

function holder_tracked(h : host_t; l : line_t) : boolean;
var s : sf_t;
begin
  s := next_sf();
  return tracked(s, l) & s.sharers[h];
end;

invariant "snoop filter is inclusive"
  forall l : line_t do forall h : host_t do
    lines[h][l].cache != H_I -> holder_tracked(h, l)
  endforall endforall;

invariant "no transaction waits forever"
  no_dead_wait();
