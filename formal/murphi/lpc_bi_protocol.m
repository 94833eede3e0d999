-- Lena-PMC back-invalidate message model

const
  NUM_HOSTS   : 3;
  NUM_LINES   : 2;
  REQ_ENTRIES : 3;
  NUM_ENTRIES : 4;
  MAX_WRITES  : 2;

  -- Rule switches, the values below select the rules the specification adopts
  FIX_DIRTY_READ_RELEASE : true;
  VICTIM_RULE            : 3;

  -- Victim rules: any way that is not busy, the same with waiting entries
  -- held behind the eviction, a way whose line has no unreleased entry, or
  -- any way not already a victim with the eviction at the tail of its chain
  VICTIM_NOT_BUSY : 0;
  VICTIM_HEADS    : 1;
  VICTIM_IDLE     : 2;
  VICTIM_TAIL     : 3;

  -- Other entries that may take their turn while one entry waits for a way:
  -- those ahead of the eviction on the victim line, the eviction, and those
  -- woken together with the waiting entry
  PARK_BOUND : 2 * REQ_ENTRIES - 1;

type
  host_t  : scalarset(NUM_HOSTS);
  line_t  : scalarset(NUM_LINES);
  entry_t : scalarset(NUM_ENTRIES);
  value_t : 0..MAX_WRITES+1;

  cache_t : enum { H_I, H_S, H_E, H_M };
  req_t   : enum { Q_NONE, Q_RD_S, Q_RD_E, Q_RD_NC, Q_WR, Q_WRP, Q_WB };
  rsp_t   : enum { R_NONE, R_DRS };
  kind_t  : enum { K_RD, K_WR, K_WRP, K_WB, K_SAN, K_EVICT };
  meta_t  : enum { M_S, M_E, M_NC };
  state_t : enum { T_FREE, T_WAIT, T_PARK, T_BI, T_RDM, T_WRM, T_HOLD, T_REL };
  mop_t   : enum { A_NONE, A_RD, A_WR, A_WRP };

  host_line_t : record
    cache   : cache_t;
    val     : value_t;
    req     : req_t;
    sent    : boolean;
    wbval   : value_t;
    bi_seen : boolean;
    rsp     : rsp_t;
    rspval  : value_t;
    bireq   : boolean;
  end;

  entry_rec_t : record
    st       : state_t;
    kind     : kind_t;
    meta     : meta_t;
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
    base : value_t;
    wait : boolean;
  end;

var
  hosts   : array [host_t] of array [line_t] of host_line_t;
  entries : array [entry_t] of entry_rec_t;
  mops    : array [entry_t] of media_op_t;
  tail    : array [line_t] of entry_t;
  media   : array [line_t] of value_t;
  latest  : array [line_t] of value_t;
  issued  : 0..MAX_WRITES;

  -- snoop filter, one set of one way
  sf_valid   : boolean;
  sf_line    : line_t;
  sf_sharers : array [host_t] of boolean;
  sf_excl    : boolean;
  sf_victim  : boolean;

  -- sanitize engine, one zero write at a time
  san_busy : boolean;
  san_line : line_t;

-- Functions

function corrupt() : value_t;
begin
  return MAX_WRITES + 1;
end;

function entry_free(e : entry_t) : boolean;
begin
  return entries[e].st = T_FREE & mops[e].kind = A_NONE;
end;

function used_by_requests() : 0..NUM_ENTRIES;
var n : 0..NUM_ENTRIES;
begin
  n := 0;
  for e : entry_t do
    if !entry_free(e) & !(entries[e].st != T_FREE & entries[e].kind = K_EVICT) then
      n := n + 1;
    end;
  endfor;
  return n;
end;

function eviction_running() : boolean;
begin
  return exists e : entry_t do entries[e].st != T_FREE & entries[e].kind = K_EVICT endexists;
end;

function free_request_entry_exists() : boolean;
begin
  return used_by_requests() < REQ_ENTRIES &
         exists e : entry_t do entry_free(e) endexists;
end;

function tracked(l : line_t) : boolean;
begin
  return sf_valid & sf_line = l;
end;

function line_busy(l : line_t) : boolean;
begin
  return exists e : entry_t do
    entries[e].st = T_BI & entries[e].line = l
  endexists;
end;

function line_live(l : line_t) : boolean;
begin
  return exists e : entry_t do
    entries[e].st != T_FREE & entries[e].line = l & !entries[e].released
  endexists;
end;

function victim_ok() : boolean;
begin
  if !sf_valid then return false; end;
  if VICTIM_RULE = VICTIM_TAIL then
    if sf_victim then return false; end;
  else
    if line_busy(sf_line) then return false; end;
    if VICTIM_RULE = VICTIM_IDLE & line_live(sf_line) then return false; end;
  end;
  return !eviction_running() & exists e : entry_t do entry_free(e) endexists;
end;

function no_sharers() : boolean;
begin
  return forall h : host_t do !sf_sharers[h] endforall;
end;

procedure clear_way();
begin
  sf_valid := false;
  undefine sf_line;
  for h : host_t do sf_sharers[h] := false; endfor;
  sf_excl := false;
  sf_victim := false;
end;

-- A way promised to an eviction stays valid when its last holder goes
procedure drop_way();
begin
  if sf_victim then
    for h : host_t do sf_sharers[h] := false; endfor;
    sf_excl := false;
  else
    clear_way();
  end;
end;

procedure free_entry(e : entry_t);
begin
  undefine entries[e];
  entries[e].st := T_FREE;
  entries[e].waiting := false;
end;

procedure send_rsp(h : host_t; l : line_t; r : rsp_t; v : value_t; x : value_t);
begin
  if hosts[h][l].rsp != R_NONE then
    error "second response for one request";
  end;
  if v != x then
    error "read returned data that is not the latest in serial order";
  end;
  hosts[h][l].rsp := r;
  if hosts[h][l].req != Q_RD_NC then
    hosts[h][l].rspval := v;
  end;
end;

-- NDR delivery is folded into its send
procedure send_ndr(h : host_t; l : line_t);
begin
  if !(hosts[h][l].req = Q_WR | hosts[h][l].req = Q_WRP | hosts[h][l].req = Q_WB) |
     hosts[h][l].sent | hosts[h][l].rsp != R_NONE then
    error "NDR without an outstanding write";
  end;
  hosts[h][l].req := Q_NONE;
  undefine hosts[h][l].wbval;
end;

procedure start_media(e : entry_t; k : mop_t; l : line_t; v : value_t; b : value_t; w : boolean);
begin
  if mops[e].kind != A_NONE then
    error "media op issued from a busy slot";
  end;
  mops[e].kind := k;
  mops[e].line := l;
  if k != A_RD then
    mops[e].val := v;
    mops[e].wait := w;
  else
    mops[e].wait := true;
  end;
  if k = A_WRP then
    mops[e].base := b;
  end;
end;

-- A forwarded read may free its source only after it copied the data
function source_held(e : entry_t) : boolean;
begin
  return exists r : entry_t do
    entries[r].st != T_FREE & entries[r].fwd & entries[r].st != T_HOLD &
    entries[r].src = e
  endexists;
end;

procedure release(e : entry_t);
var l : line_t;
begin
  l := entries[e].line;
  entries[e].released := true;
  if !isundefined(tail[l]) & tail[l] = e then
    undefine tail[l];
  end;

  -- wake successors and release forwarded reads that wait on this one
  for s : entry_t do
    if entries[s].st != T_FREE & !isundefined(entries[s].pred) & entries[s].pred = e then
      if entries[s].st = T_HOLD then
        undefine entries[s].pred;
        release(s);
        free_entry(s);
      else
        undefine entries[s].pred;
      end;
    end;
  endfor;
end;

procedure try_free(e : entry_t);
begin
  if entries[e].released & !source_held(e) then
    free_entry(e);
  end;
end;

procedure send_bis(e : entry_t; l : line_t; others : boolean);
begin
  for g : host_t do
    entries[e].bipend[g] := false;
    if sf_sharers[g] & (!others | g != entries[e].host) then
      if hosts[g][l].bireq then
        error "second BI to one host and line";
      end;
      entries[e].bipend[g] := true;
      hosts[g][l].bireq := true;
    end;
  endfor;
end;

function bi_pending(e : entry_t) : boolean;
begin
  return exists g : host_t do entries[e].bipend[g] endexists;
end;

-- Serve a read once its BI phase is over
procedure finish_read(e : entry_t);
var h : host_t; l : line_t;
begin
  h := entries[e].host;
  l := entries[e].line;

  -- update the snoop filter
  if tracked(l) then
    for g : host_t do
      if entries[e].bipend[g] then error "BI still pending"; end;
    endfor;
    if entries[e].meta = M_E then
      for g : host_t do sf_sharers[g] := (g = h); endfor;
      sf_excl := true;
    elsif entries[e].meta = M_S then
      sf_sharers[h] := true;
      sf_excl := false;
    end;
  end;

  if entries[e].fwd then
    -- forwarded from the full write ahead of it
    if entries[e].dirty then
      error "dirty BI data under a forwarded read";
    end;
    send_rsp(h, l, R_DRS, entries[entries[e].src].val, latest[l]);
    entries[e].st := T_HOLD;
    if entries[entries[e].src].st = T_REL then
      try_free(entries[e].src);
    end;
    if isundefined(entries[e].pred) then
      release(e);
      free_entry(e);
    end;
  elsif entries[e].dirty then
    send_rsp(h, l, R_DRS, entries[e].dval, latest[l]);
    if FIX_DIRTY_READ_RELEASE then
      start_media(e, A_WR, l, entries[e].dval, 0, true);
      entries[e].st := T_WRM;
    else
      -- plan: the read buffer holds the data, so the entry goes at once
      start_media(e, A_WR, l, entries[e].dval, 0, false);
      release(e);
      free_entry(e);
    end;
  else
    entries[e].val := latest[l];
    start_media(e, A_RD, l, 0, 0, true);
    entries[e].st := T_RDM;
  end;
end;

-- Serve a write, writeback, zero write or eviction once its BI phase is over
procedure finish_write(e : entry_t);
var l : line_t; k : kind_t; old : value_t;
begin
  l := entries[e].line;
  k := entries[e].kind;

  if k = K_EVICT then
    if VICTIM_RULE = VICTIM_TAIL then
      -- hand the way to the entry that waits for it
      sf_line := entries[entries[e].hand].line;
      for g : host_t do sf_sharers[g] := false; endfor;
      sf_excl := false;
      sf_victim := false;
    else
      clear_way();
    end;
    if entries[e].dirty then
      start_media(e, A_WR, l, entries[e].dval, 0, true);
      entries[e].st := T_WRM;
    else
      release(e);
      free_entry(e);
    end;
    return;
  end;

  -- drop every holder except the writer
  if tracked(l) then
    for g : host_t do
      if k = K_SAN then
        sf_sharers[g] := false;
      elsif g != entries[e].host then
        sf_sharers[g] := false;
      end;
    endfor;
    sf_excl := false;
    if no_sharers() then drop_way(); end;
  end;

  -- serialize the new value
  old := latest[l];
  latest[l] := latest[l] + 1;
  entries[e].val := latest[l];
  entries[e].bi_done := true;
  if k = K_WRP & !entries[e].dirty then
    start_media(e, A_WRP, l, latest[l], old, true);
  else
    if k = K_WRP & entries[e].dval != old then
      error "dirty data under a partial write is not the latest";
    end;
    start_media(e, A_WR, l, latest[l], 0, true);
  end;
  entries[e].st := T_WRM;
end;

-- Home takes a BI response
procedure take_birsp(h : host_t; l : line_t; dirty : boolean; v : value_t);
var e : entry_t;
begin
  for r : entry_t do
    if entries[r].st = T_BI & entries[r].line = l & entries[r].bipend[h] then
      if !isundefined(e) then error "two entries own one BI"; end;
      e := r;
    end;
  endfor;
  if isundefined(e) then
    error "BI response that no entry expects";
  end;
  entries[e].bipend[h] := false;
  if tracked(l) then
    sf_sharers[h] := false;
    if no_sharers() then sf_excl := false; end;
  end;
  if dirty then
    if entries[e].dirty then error "two dirty BI responses"; end;
    entries[e].dirty := true;
    entries[e].dval := v;
  end;
  if !bi_pending(e) then
    if entries[e].kind = K_RD then
      finish_read(e);
    else
      finish_write(e);
    end;
  end;
end;

-- Choose a way for a line that needs one, or park
procedure need_way(e : entry_t; var ok : boolean);
var v : entry_t;
begin
  ok := true;
  if tracked(entries[e].line) then return; end;
  if !sf_valid then
    sf_valid := true;
    sf_line := entries[e].line;
    for g : host_t do sf_sharers[g] := false; endfor;
    sf_excl := false;
    return;
  end;

  ok := false;
  entries[e].st := T_PARK;
  if !entries[e].waiting then
    entries[e].waiting := true;
    entries[e].passed := 0;
  end;
  if !victim_ok() then return; end;

  -- allocate the eviction entry from the reserve
  for r : entry_t do
    if entry_free(r) & isundefined(v) then v := r; end;
  endfor;
  entries[v].st := T_BI;
  entries[v].kind := K_EVICT;
  entries[v].line := sf_line;
  entries[v].fwd := false;
  entries[v].dirty := false;
  entries[v].bi_done := false;
  entries[v].released := false;
  entries[v].waiting := false;
  entries[v].hand := e;
  if VICTIM_RULE = VICTIM_TAIL then
    -- the eviction runs after every older entry of the victim line
    sf_victim := true;
    entries[v].st := T_WAIT;
    if !isundefined(tail[sf_line]) then
      entries[v].pred := tail[sf_line];
    end;
    tail[sf_line] := v;
    return;
  end;
  -- entries on the victim line that have not started go behind the eviction
  for s : entry_t do
    if entries[s].st = T_WAIT & entries[s].line = sf_line & isundefined(entries[s].pred) then
      entries[s].pred := v;
    end;
  endfor;
  tail[sf_line] := v;
  send_bis(v, sf_line, false);
  if !bi_pending(v) then
    finish_write(v);
  end;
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

-- An entry's turn on its line
procedure start_entry(e : entry_t);
var h : host_t; l : line_t; k : kind_t; ok : boolean; owner : boolean;
begin
  if entries[e].kind != K_SAN & entries[e].kind != K_EVICT then
    h := entries[e].host;
  end;
  l := entries[e].line;
  k := entries[e].kind;
  entries[e].dirty := false;
  for g : host_t do entries[e].bipend[g] := false; endfor;
  count_turn(e);

  switch k
  case K_RD:
    if entries[e].meta != M_NC then
      need_way(e, ok);
      if !ok then return; end;
    end;
    entries[e].waiting := false;
    undefine entries[e].passed;
    if tracked(l) then
      if entries[e].meta = M_E then
        send_bis(e, l, true);
      elsif sf_excl & !sf_sharers[h] then
        send_bis(e, l, true);
      end;
    end;
    if bi_pending(e) then
      entries[e].st := T_BI;
    else
      finish_read(e);
    end;

  case K_WR, K_WRP, K_SAN:
    if tracked(l) then
      send_bis(e, l, k != K_SAN);
    end;
    if bi_pending(e) then
      entries[e].st := T_BI;
    else
      finish_write(e);
    end;

  case K_WB:
    owner := tracked(l) & sf_excl & sf_sharers[h];
    if owner then
      if entries[e].val != latest[l] then
        error "writeback from the owner is not the latest";
      end;
      drop_way();
      start_media(e, A_WR, l, entries[e].val, 0, true);
      entries[e].st := T_WRM;
    else
      -- stale, its data came back in a dirty BI response
      send_ndr(h, l);
      release(e);
      free_entry(e);
    end;

  case K_EVICT:
    if !tracked(l) | !sf_victim then
      error "eviction finds its way changed";
    end;
    send_bis(e, l, false);
    if bi_pending(e) then
      entries[e].st := T_BI;
    else
      finish_write(e);
    end;

  else
    error "unexpected entry kind at its turn";
  endswitch;
end;

function eviction_on(l : line_t) : boolean;
begin
  return exists r : entry_t do
    entries[r].st != T_FREE & entries[r].kind = K_EVICT & entries[r].line = l &
    !entries[r].released
  endexists;
end;

function can_start(e : entry_t) : boolean;
var p : entry_t;
begin
  if entries[e].st != T_WAIT then return false; end;
  if VICTIM_RULE = VICTIM_HEADS & eviction_on(entries[e].line) then return false; end;
  if isundefined(entries[e].pred) then return true; end;
  p := entries[e].pred;
  return entries[e].kind = K_RD & entries[p].kind = K_WR &
         entries[p].bi_done & !entries[p].released;
end;

function host_quiet(h : host_t; l : line_t) : boolean;
begin
  return hosts[h][l].req = Q_NONE & hosts[h][l].rsp = R_NONE &
         !hosts[h][l].bireq;
end;

function line_quiet(l : line_t) : boolean;
begin
  return (forall h : host_t do host_quiet(h, l) & hosts[h][l].cache != H_M endforall) &
         (forall e : entry_t do
            (entries[e].st = T_FREE | entries[e].line != l) &
            (mops[e].kind = A_NONE | mops[e].line != l)
          endforall);
end;

function all_quiet() : boolean;
begin
  return !san_busy &
         (forall h : host_t do forall l : line_t do host_quiet(h, l) endforall endforall) &
         (forall e : entry_t do entries[e].st = T_FREE & mops[e].kind = A_NONE endforall);
end;

-- Allocate an entry and link it behind the line's tail
procedure enqueue(h : host_t; l : line_t);
var e : entry_t;
begin
  for r : entry_t do
    if entry_free(r) & isundefined(e) then e := r; end;
  endfor;
  entries[e].st := T_WAIT;
  entries[e].host := h;
  entries[e].line := l;
  entries[e].fwd := false;
  entries[e].bi_done := false;
  entries[e].released := false;
  entries[e].waiting := false;
  switch hosts[h][l].req
  case Q_RD_S:  entries[e].kind := K_RD; entries[e].meta := M_S;
  case Q_RD_E:  entries[e].kind := K_RD; entries[e].meta := M_E;
  case Q_RD_NC: entries[e].kind := K_RD; entries[e].meta := M_NC;
  case Q_WR:    entries[e].kind := K_WR;
  case Q_WRP:   entries[e].kind := K_WRP;
  case Q_WB:    entries[e].kind := K_WB; entries[e].val := hosts[h][l].wbval;
  else error "request channel holds no request";
  endswitch;
  if !isundefined(tail[l]) then
    entries[e].pred := tail[l];
  end;
  tail[l] := e;
end;

-- Host requests to a released extent are denied before the snoop filter
function sanitizing(l : line_t) : boolean;
begin
  return san_busy & san_line = l;
end;

-- An eviction that has not handed its way over yet
function holds_eviction(e : entry_t) : boolean;
begin
  return exists v : entry_t do
    entries[v].st != T_FREE & entries[v].kind = K_EVICT & !isundefined(entries[v].hand) &
    entries[v].hand = e & !entries[v].released
  endexists;
end;

-- A woken parked entry replays ahead of every new request
function parked_woken() : boolean;
begin
  return exists e : entry_t do
    entries[e].st = T_PARK & (!sf_valid | tracked(entries[e].line) | victim_ok()) &
    (VICTIM_RULE != VICTIM_TAIL | !holds_eviction(e) | tracked(entries[e].line))
  endexists;
end;

function host_idle(h : host_t) : boolean;
begin
  return forall l : line_t do hosts[h][l].req = Q_NONE endforall;
end;

-- Wait-for check: an entry progresses when it can fire a rule itself or
-- waits only on an entry that progresses
function entry_moves(e : entry_t; var ok : array [entry_t] of boolean) : boolean;
var l : line_t; p : entry_t;
begin
  if entries[e].st = T_FREE then return true; end;
  l := entries[e].line;
  switch entries[e].st
  case T_WAIT:
    if can_start(e) then return true; end;
    if !isundefined(entries[e].pred) then
      p := entries[e].pred;
      if !ok[p] then return false; end;
    end;
    return VICTIM_RULE != VICTIM_HEADS | forall r : entry_t do
      r = e | entries[r].st = T_FREE | entries[r].kind != K_EVICT | entries[r].line != l | ok[r]
    endforall;
  case T_PARK:
    if !sf_valid | tracked(l) | victim_ok() then return true; end;
    return exists r : entry_t do
      r != e & ok[r] & entries[r].st != T_FREE & entries[r].st != T_PARK &
      (entries[r].line = sf_line | entries[r].kind = K_EVICT)
    endexists;
  case T_BI:
    return forall g : host_t do !entries[e].bipend[g] | hosts[g][l].bireq endforall;
  case T_RDM, T_WRM:
    return mops[e].kind != A_NONE & mops[e].wait;
  case T_HOLD:
    if isundefined(entries[e].pred) then return false; end;
    p := entries[e].pred;
    return ok[p];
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

startstate "reset"
begin
  for h : host_t do
    for l : line_t do
      undefine hosts[h][l];
      hosts[h][l].cache := H_I;
      hosts[h][l].req := Q_NONE;
      hosts[h][l].sent := false;
      hosts[h][l].bi_seen := false;
      hosts[h][l].rsp := R_NONE;
      hosts[h][l].bireq := false;
    endfor;
  endfor;
  for e : entry_t do
    free_entry(e);
    undefine mops[e];
    mops[e].kind := A_NONE;
  endfor;
  for l : line_t do
    undefine tail[l];
    media[l] := 0;
    latest[l] := 0;
  endfor;
  clear_way();
  issued := 0;
  san_busy := false;
  undefine san_line;
end;

-- Host actions

ruleset h : host_t; l : line_t; q : req_t do

  rule "host issues a read or write"
    q != Q_NONE & q != Q_WB &
    hosts[h][l].cache = H_I & host_idle(h) & free_request_entry_exists() & !sanitizing(l) &
    !parked_woken() &
    (q = Q_RD_S | q = Q_RD_E | q = Q_RD_NC | issued < MAX_WRITES)
  ==> begin
    if q = Q_WR | q = Q_WRP then
      issued := issued + 1;
    end;
    hosts[h][l].req := q;
    enqueue(h, l);
  end;

endruleset;

ruleset h : host_t; l : line_t do

  rule "host stores"
    (hosts[h][l].cache = H_E | hosts[h][l].cache = H_M) & issued < MAX_WRITES
  ==> begin
    issued := issued + 1;
    latest[l] := latest[l] + 1;
    hosts[h][l].cache := H_M;
    hosts[h][l].val := latest[l];
  end;

  rule "host evicts a clean line"
    hosts[h][l].cache = H_S | hosts[h][l].cache = H_E
  ==> begin
    hosts[h][l].cache := H_I;
    undefine hosts[h][l].val;
  end;

  rule "host writes back"
    hosts[h][l].cache = H_M & host_idle(h) & !sanitizing(l)
  ==> begin
    hosts[h][l].req := Q_WB;
    hosts[h][l].sent := true;
    hosts[h][l].wbval := hosts[h][l].val;
    hosts[h][l].cache := H_I;
    undefine hosts[h][l].val;
  end;

  rule "host answers BI"
    hosts[h][l].bireq
  ==> var dirty : boolean; v : value_t;
  begin
    hosts[h][l].bireq := false;
    dirty := false;
    if hosts[h][l].cache = H_M then
      dirty := true;
      v := hosts[h][l].val;
    elsif hosts[h][l].req = Q_WB then
      dirty := true;
      v := hosts[h][l].wbval;
    end;
    if hosts[h][l].req = Q_RD_S | hosts[h][l].req = Q_RD_E | hosts[h][l].req = Q_RD_NC then
      hosts[h][l].bi_seen := true;
    end;
    hosts[h][l].cache := H_I;
    undefine hosts[h][l].val;
    take_birsp(h, l, dirty, v);
  end;

  rule "host takes DRS"
    hosts[h][l].rsp = R_DRS
  ==> begin
    if !(hosts[h][l].req = Q_RD_S | hosts[h][l].req = Q_RD_E | hosts[h][l].req = Q_RD_NC) |
       hosts[h][l].sent then
      error "DRS without an outstanding read";
    end;
    if !hosts[h][l].bi_seen & hosts[h][l].req != Q_RD_NC then
      hosts[h][l].cache := (hosts[h][l].req = Q_RD_E) ? H_E : H_S;
      hosts[h][l].val := hosts[h][l].rspval;
    end;
    hosts[h][l].req := Q_NONE;
    hosts[h][l].bi_seen := false;
    hosts[h][l].rsp := R_NONE;
    undefine hosts[h][l].rspval;
  end;

endruleset;

-- Home actions

ruleset h : host_t; l : line_t do

  rule "home accepts a writeback"
    hosts[h][l].sent & free_request_entry_exists() & !parked_woken()
  ==> begin
    hosts[h][l].sent := false;
    enqueue(h, l);
  end;

endruleset;

ruleset e : entry_t do

  rule "entry starts"
    can_start(e)
  ==> begin
    if !isundefined(entries[e].pred) then
      entries[e].fwd := true;
      entries[e].src := entries[e].pred;
    end;
    start_entry(e);
  end;

  rule "parked entry chooses a way again"
    entries[e].st = T_PARK &
    (!sf_valid | tracked(entries[e].line) | victim_ok()) &
    (VICTIM_RULE != VICTIM_TAIL | !holds_eviction(e) | tracked(entries[e].line))
  ==> begin
    start_entry(e);
  end;

  rule "media completes an op"
    mops[e].kind != A_NONE
  ==> var l : line_t;
  begin
    l := mops[e].line;
    switch mops[e].kind
    case A_RD:
      if entries[e].st != T_RDM then error "R data that no entry expects"; end;
      send_rsp(entries[e].host, l, R_DRS, media[l], entries[e].val);
      release(e);
      free_entry(e);
    case A_WR, A_WRP:
      if mops[e].kind = A_WR then
        media[l] := mops[e].val;
      elsif media[l] = mops[e].base then
        media[l] := mops[e].val;
      else
        media[l] := corrupt();
      end;
      if mops[e].wait then
        if entries[e].st != T_WRM then error "B response that no entry expects"; end;
        if entries[e].kind = K_WR | entries[e].kind = K_WRP | entries[e].kind = K_WB then
          send_ndr(entries[e].host, l);
        end;
        if entries[e].kind = K_SAN then
          san_busy := false;
          undefine san_line;
        end;
        release(e);
        entries[e].st := T_REL;
        try_free(e);
      end;
    endswitch;
    undefine mops[e];
    mops[e].kind := A_NONE;
  end;

endruleset;

ruleset l : line_t do
  rule "sanitize issues a zero write"
    !san_busy & issued < MAX_WRITES & free_request_entry_exists() & !parked_woken() &
    (forall h : host_t do hosts[h][l].req = Q_NONE endforall) &
    (forall e : entry_t do entries[e].st = T_FREE | entries[e].line != l endforall)
  ==> var e : entry_t;
  begin
    for r : entry_t do
      if entry_free(r) & isundefined(e) then e := r; end;
    endfor;
    issued := issued + 1;
    san_busy := true;
    san_line := l;
    entries[e].st := T_WAIT;
    entries[e].kind := K_SAN;
    entries[e].line := l;
    entries[e].fwd := false;
    entries[e].bi_done := false;
    entries[e].released := false;
    entries[e].waiting := false;
    if !isundefined(tail[l]) then
      entries[e].pred := tail[l];
    end;
    tail[l] := e;
  end;
endruleset;

-- Properties

invariant "single writer"
  forall l : line_t do forall h : host_t do forall g : host_t do
    (h != g & (hosts[h][l].cache = H_E | hosts[h][l].cache = H_M)) ->
      hosts[g][l].cache = H_I
  endforall endforall endforall;

invariant "every cached copy holds the latest value"
  forall l : line_t do forall h : host_t do
    hosts[h][l].cache != H_I -> hosts[h][l].val = latest[l]
  endforall endforall;

invariant "media holds the latest value of a quiet line"
  forall l : line_t do line_quiet(l) -> media[l] = latest[l] endforall;

invariant "snoop filter is inclusive"
  forall l : line_t do forall h : host_t do
    hosts[h][l].cache != H_I -> tracked(l) & sf_sharers[h]
  endforall endforall;

invariant "no transaction waits forever"
  no_dead_wait();
