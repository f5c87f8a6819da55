const
  DIE_COUNT: 2;
  CORE_COUNT: 2;
  HOME: 0;
  VERSIONS: 3;          -- store versions, counted modulo this
  REJECT_LIMIT: 8;
  DEPTH: 4;             -- messages per channel
  FETCH_LIMIT: 0;       -- core fetches in one run, 0 for no limit
  STORE_LIMIT: 0;
  VICTIM_LIMIT: 0;

  -- PARTIAL RESPONSE RANKS
  IM_HIT_XI: 1;
  IM_HIT: 2;
  IM_REJECT: 3;
  MM_REJECT: 4;
  RO_HIT_XI: 5;
  RO_HIT: 6;
  LOCAL_IM_HIT: 7;
  MISS: 8;

type
  DieId: 0..DIE_COUNT-1;
  CoreId: scalarset(CORE_COUNT);
  Version: 0..VERSIONS-1;
  Rank: 1..8;
  Region: 1..2;
  SlotId: 0..DEPTH-1;
  Kind: enum {K_RO, K_EX};
  Source: enum {SRC_IM, SRC_REQ, SRC_MEM};

  -- DIRECTORY
  DirState: enum {D_INV, D_MC, D_IM};
  DirEntry: record
    st: DirState;
    mc: boolean;                      -- IM only, other dies may hold MC_RO
    ch: boolean;
    cx: boolean;                      -- the one core in cv owns the line
    cv: array [CoreId] of boolean;
    data: Version;
  end;

  -- PRIVATE CACHES
  CacheState: enum {C_I, C_RO, C_EX};
  Fetch: enum {Q_NONE, Q_RO, Q_EX};
  Cache: record
    st: CacheState;
    data: Version;
    fetch: Fetch;                     -- fetch waiting for or held by the tracker
    store: boolean;                   -- store sent, not yet answered
    xi: boolean;                      -- invalidate accepted, not yet acknowledged
  end;

  -- LFC TRACKER AND FABRIC REQUESTER
  TrackerState: enum {T_IDLE, T_XI, T_PART, T_OK, T_REJ, T_RETRY};
  Tracker: record
    st: TrackerState;
    core: CoreId;
    kind: Kind;
    xiset: array [CoreId] of boolean;
    own: Rank;
    part: array [DieId] of Rank;
    owed: array [DieId] of boolean;   -- final response still owed
    xifinal: array [DieId] of boolean;
    blockers: array [DieId] of boolean;   -- dies whose answers rejected the attempt
    lost: boolean;
    fv: boolean;
    fvcast: boolean;                  -- has broadcast with FV
    rejects: 0..REJECT_LIMIT;
    src: Source;
    srcdie: DieId;
    hasdata: boolean;
    data: Version;
    ch: boolean;
    mc: boolean;                      -- another die keeps an MC_RO copy
    filled: boolean;
  end;

  -- SNOOP TRACKERS
  SnoopState: enum {S_FREE, S_ACT, S_GONE};
  Snoop: record
    st: SnoopState;
    kind: Kind;
    rank: Rank;
    xiset: array [CoreId] of boolean;
    mem: boolean;                     -- home, may owe memory data
    sent: boolean;                    -- IM data sent
    cr: boolean;
    ok: boolean;
    memsrc: boolean;
  end;

  Incoming: record
    active: boolean;
    data: Version;
    mc: boolean;
  end;

  -- LINKS
  MsgType: enum {M_SNOOP, M_PARTIAL, M_CR, M_FINAL, M_DATA, M_CASTOUT, M_CORESP, M_FVCLEAR};
  Msg: record
    mtype: MsgType;
    kind: Kind;
    fv: boolean;
    rank: Rank;
    act: boolean;
    ok: boolean;
    src: Source;
    data: Version;
    ch: boolean;
    mc: boolean;
  end;
  Channel: record
    count: 0..DEPTH;
    slot: array [SlotId] of Msg;
  end;

var
  dir: array [DieId] of DirEntry;
  cache: array [DieId] of array [CoreId] of Cache;
  trk: array [DieId] of Tracker;
  snp: array [DieId] of array [DieId] of Snoop;     -- snooper, requester
  fvt: array [DieId] of array [DieId] of boolean;   -- holder, requester
  castout: array [DieId] of boolean;
  incoming: array [DieId] of Incoming;              -- at the home, by sender
  victim: array [DieId] of boolean;
  victim_xi: array [DieId] of array [CoreId] of boolean;
  chan: array [DieId] of array [DieId] of array [Region] of Channel;
  mem: Version;
  latest: Version;                                  -- newest completed store
  fetches: 0..FETCH_LIMIT;
  stores: 0..STORE_LIMIT;
  victims: 0..VICTIM_LIMIT;

-- CORRECTED RULES

-- A partial response set that holds any reject combines as reject, even beside an
-- IM Hit, because that reject may protect a competing request that already won.
function combine_rejects(any_reject: boolean; rank: Rank): boolean;
begin
  return any_reject;
end;

-- The home holds an incoming cast-out while a snoop it answered, or its own
-- broadcast, is not yet combined, because that request may still read memory.
function castout_may_install(): boolean;
begin
  for r: DieId do
    if snp[HOME][r].st = S_ACT & !snp[HOME][r].cr then return false; endif;
  endfor;
  return trk[HOME].st != T_PART;
end;

-- A snooper that gives up on its combined response first finishes its XIs and
-- drops its copy, because the requester may already hold the line exclusive.
function timeout_allowed(s: DieId; r: DieId): boolean;
begin
  for c: CoreId do
    if snp[s][r].xiset[c] & cache[s][c].xi then return false; endif;
  endfor;
  return true;
end;

-- A request that has broadcast with FV and completes on a local pass sends an FV
-- clear to every die, because no combined response will clear its entries.
function clears_fv_locally(): boolean;
begin
  return true;
end;

procedure timeout_release(s: DieId; r: DieId);
begin
  for c: CoreId do dir[s].cv[c] := false; endfor;
  dir[s].st := D_INV;
  dir[s].mc := false;
  dir[s].ch := false;
  dir[s].cx := false;
  undefine dir[s].data;
end;

-- HELPERS

function higher(a: DieId; afv: boolean; b: DieId; bfv: boolean): boolean;
begin
  if afv != bfv then return afv; endif;
  return a < b;
end;

function tracker_active(d: DieId): boolean;
begin
  return trk[d].st = T_XI | trk[d].st = T_PART | trk[d].st = T_OK;
end;

function xi_done(d: DieId; var set: array [CoreId] of boolean): boolean;
begin
  for c: CoreId do
    if set[c] & cache[d][c].xi then return false; endif;
  endfor;
  return true;
end;

-- Trackers other than the LFC head that make local requests wait
function line_busy(d: DieId): boolean;
begin
  if castout[d] | victim[d] then return true; endif;
  for r: DieId do
    if snp[d][r].st = S_ACT then return true; endif;
    if d = HOME & incoming[r].active then return true; endif;
  endfor;
  return false;
end;

function holds_im(d: DieId): boolean;
begin
  if castout[d] then return true; endif;
  if dir[d].st = D_IM & (victim[d] | tracker_active(d)) then return true; endif;
  for r: DieId do
    if snp[d][r].st = S_ACT & snp[d][r].rank <= IM_HIT then return true; endif;
  endfor;
  return false;
end;

function memory_busy(d: DieId): boolean;
begin
  if d != HOME then return false; endif;
  for r: DieId do
    if snp[d][r].st = S_ACT & snp[d][r].mem then return true; endif;
    if incoming[r].active then return true; endif;
  endfor;
  return false;
end;

function fv_blocked(d: DieId; own_fv: boolean): boolean;
begin
  for e: DieId do
    if e != d & fvt[d][e] then
      if !(own_fv & higher(d, own_fv, e, true)) then return true; endif;
    endif;
  endfor;
  return false;
end;

function busy(d: DieId): boolean;
begin
  return tracker_active(d) | line_busy(d);
end;

function invalidating(d: DieId): boolean;
begin
  return exists r: DieId do snp[d][r].st = S_ACT & snp[d][r].kind = K_EX endexists;
end;

function master(d: DieId): boolean;
begin
  if dir[d].st != D_IM then return false; endif;
  return !(exists r: DieId do snp[d][r].st = S_ACT & snp[d][r].rank <= IM_HIT & snp[d][r].sent endexists);
end;

function quiescent(): boolean;
begin
  for d: DieId do
    if trk[d].st != T_IDLE | castout[d] | victim[d] | incoming[d].active then return false; endif;
    for c: CoreId do
      if cache[d][c].fetch != Q_NONE | cache[d][c].store | cache[d][c].xi then return false; endif;
    endfor;
    for e: DieId do
      if snp[d][e].st != S_FREE then return false; endif;
      for g: Region do
        if chan[d][e][g].count > 0 then return false; endif;
      endfor;
    endfor;
  endfor;
  return true;
end;

procedure send(s: DieId; d: DieId; g: Region; m: Msg);
begin
  if chan[s][d][g].count = DEPTH then error "channel overflow"; endif;
  chan[s][d][g].slot[chan[s][d][g].count] := m;
  chan[s][d][g].count := chan[s][d][g].count + 1;
end;

procedure send_simple(s: DieId; d: DieId; t: MsgType);
var m: Msg;
begin
  undefine m;
  m.mtype := t;
  send(s, d, 2, m);
end;

procedure send_data(s: DieId; d: DieId; v: Version; ch: boolean);
var m: Msg;
begin
  undefine m;
  m.mtype := M_DATA;
  m.data := v;
  m.ch := ch;
  send(s, d, 2, m);
end;

procedure send_xi(d: DieId; c: CoreId);
begin
  cache[d][c].xi := true;
end;

procedure clear_bits(d: DieId; var set: array [CoreId] of boolean);
begin
  for c: CoreId do
    if set[c] then
      dir[d].cv[c] := false;
      if dir[d].cx then dir[d].cx := false; endif;
      set[c] := false;
    endif;
  endfor;
end;

procedure set_invalid(d: DieId);
begin
  dir[d].st := D_INV;
  dir[d].mc := false;
  dir[d].ch := false;
  dir[d].cx := false;
  for c: CoreId do dir[d].cv[c] := false; endfor;
  undefine dir[d].data;
end;

procedure grant(d: DieId; c: CoreId; k: Kind);
begin
  if k = K_EX then
    for o: CoreId do
      if o != c & dir[d].cv[o] then error "exclusive grant beside another core bit"; endif;
    endfor;
    dir[d].cv[c] := true;
    dir[d].cx := true;
    cache[d][c].st := C_EX;
  else
    dir[d].cv[c] := true;
    dir[d].cx := false;
    cache[d][c].st := C_RO;
  endif;
  cache[d][c].data := dir[d].data;
  cache[d][c].fetch := Q_NONE;
end;

procedure free_tracker(d: DieId);
begin
  undefine trk[d];
  trk[d].st := T_IDLE;
end;

procedure complete_locally(d: DieId);
var m: Msg;
begin
  if trk[d].fvcast & clears_fv_locally() then
    undefine m;
    m.mtype := M_FVCLEAR;
    for e: DieId do
      if e != d then send(d, e, 2, m); endif;
    endfor;
  endif;
  free_tracker(d);
end;

procedure free_snoop(s: DieId; r: DieId);
begin
  undefine snp[s][r];
  snp[s][r].st := S_FREE;
end;

-- LFC PASS

procedure broadcast(d: DieId);
var m: Msg;
begin
  alias t: trk[d] do
    if t.kind = K_EX then
      for c: CoreId do
        if c != t.core & dir[d].cv[c] then
          t.xiset[c] := true;
          send_xi(d, c);
        endif;
      endfor;
    endif;
    if dir[d].st = D_IM then t.own := LOCAL_IM_HIT; else t.own := MISS; endif;
    undefine t.part;
    undefine t.src;
    undefine t.srcdie;
    undefine t.data;
    undefine t.ch;
    for e: DieId do
      t.owed[e] := false;
      t.xifinal[e] := false;
      t.blockers[e] := false;
    endfor;
    t.lost := false;
    t.hasdata := false;
    t.mc := false;
    t.filled := false;
    t.st := T_PART;
    undefine m;
    m.mtype := M_SNOOP;
    m.kind := t.kind;
    m.fv := t.fv;
    if t.fv then t.fvcast := true; endif;
    for e: DieId do
      if e != d then send(d, e, 1, m); endif;
    endfor;
  endalias;
end;

procedure first_pass(d: DieId);
var any: boolean;
begin
  alias t: trk[d] do
    clear_bits(d, t.xiset);
    any := false;
    if t.kind = K_RO & dir[d].st != D_INV then
      for c: CoreId do
        if dir[d].cx & dir[d].cv[c] & c != t.core then
          t.xiset[c] := true;
          send_xi(d, c);
          any := true;
        endif;
      endfor;
      if any then
        t.st := T_XI;
      else
        grant(d, t.core, t.kind);
        complete_locally(d);
      endif;
    elsif t.kind = K_EX & dir[d].st = D_IM & !dir[d].mc then
      for c: CoreId do
        if dir[d].cv[c] & c != t.core then
          t.xiset[c] := true;
          send_xi(d, c);
          any := true;
        endif;
      endfor;
      if any then
        t.st := T_XI;
      else
        grant(d, t.core, t.kind);
        complete_locally(d);
      endif;
    else
      broadcast(d);
    endif;
  endalias;
end;

-- SNOOPER

procedure answer(s: DieId; r: DieId; k: Kind);
var m: Msg;
    rank: Rank;
    track: boolean;
    any: boolean;
begin
  free_snoop(s, r);
  for c: CoreId do snp[s][r].xiset[c] := false; endfor;
  any := false;
  track := (s = HOME);
  if dir[s].st = D_IM then
    for c: CoreId do
      if dir[s].cv[c] & (k = K_EX | dir[s].cx) then
        snp[s][r].xiset[c] := true;
        send_xi(s, c);
        any := true;
      endif;
    endfor;
    if any then rank := IM_HIT_XI; else rank := IM_HIT; endif;
    track := true;
  elsif dir[s].st = D_MC then
    if k = K_EX then
      for c: CoreId do
        if dir[s].cv[c] then
          snp[s][r].xiset[c] := true;
          send_xi(s, c);
          any := true;
        endif;
      endfor;
      if any then rank := RO_HIT_XI; else rank := RO_HIT; endif;
      track := true;
    else
      rank := RO_HIT;
    endif;
  else
    rank := MISS;
  endif;

  undefine m;
  m.mtype := M_PARTIAL;
  m.rank := rank;
  m.act := track;
  send(s, r, 2, m);

  if track then
    snp[s][r].st := S_ACT;
    snp[s][r].kind := k;
    snp[s][r].rank := rank;
    snp[s][r].mem := (s = HOME & dir[s].st != D_IM);
    snp[s][r].sent := false;
    snp[s][r].cr := false;
    if rank = IM_HIT then
      send_data(s, r, dir[s].data, dir[s].ch);
      snp[s][r].sent := true;
    endif;
  else
    free_snoop(s, r);
  endif;
end;

procedure reject(s: DieId; r: DieId; rank: Rank);
var m: Msg;
begin
  undefine m;
  m.mtype := M_PARTIAL;
  m.rank := rank;
  m.act := false;
  send(s, r, 2, m);
end;

procedure snoop(s: DieId; r: DieId; m: Msg);
begin
  if snp[s][r].st != S_FREE then error "snoop while the slot of its requester is busy"; endif;
  if m.fv then fvt[s][r] := true; endif;

  if holds_im(s) then
    reject(s, r, IM_REJECT);
  elsif trk[s].st = T_OK then
    reject(s, r, IM_REJECT);
  elsif trk[s].st = T_PART then
    if higher(s, trk[s].fv, r, m.fv) then
      reject(s, r, IM_REJECT);
    else
      trk[s].lost := true;
      trk[s].blockers[r] := true;
      answer(s, r, m.kind);
    endif;
  elsif memory_busy(s) then
    reject(s, r, MM_REJECT);
  else
    answer(s, r, m.kind);
  endif;
end;

-- REQUESTER

procedure combine(d: DieId);
var rank: Rank;
    any_reject: boolean;
    masters: 0..DIE_COUNT;
    ok: boolean;
    m: Msg;
begin
  alias t: trk[d] do
    rank := t.own;
    any_reject := false;
    masters := 0;
    if t.own = LOCAL_IM_HIT then masters := 1; endif;
    for e: DieId do
      if e != d then
        if t.part[e] < rank then rank := t.part[e]; endif;
        if t.part[e] = IM_REJECT | t.part[e] = MM_REJECT then
          any_reject := true;
          t.blockers[e] := true;
        endif;
        if t.part[e] = MM_REJECT & e != HOME then error "MM Reject from a die that is not the home"; endif;
        if t.part[e] <= IM_HIT then
          masters := masters + 1;
          t.srcdie := e;
        endif;
        if t.part[e] = RO_HIT | t.part[e] = RO_HIT_XI then t.mc := true; endif;
      endif;
    endfor;
    if masters > 1 then error "inconsistent partial set, two masters answered"; endif;

    ok := !t.lost & !combine_rejects(any_reject, rank);

    undefine m;
    m.mtype := M_CR;
    m.ok := ok;
    m.fv := t.fv;
    if ok then
      if rank <= IM_HIT then
        t.src := SRC_IM;
        if t.kind = K_RO then t.mc := true; endif;
      elsif t.own = LOCAL_IM_HIT then
        t.src := SRC_REQ;
        undefine t.srcdie;
      else
        t.src := SRC_MEM;
        undefine t.srcdie;
      endif;
      m.src := t.src;
      t.st := T_OK;
      undefine t.blockers;
    else
      if t.rejects = REJECT_LIMIT then error "request rejected past the limit"; endif;
      t.rejects := t.rejects + 1;
      t.st := T_REJ;
      undefine t.xifinal;
      undefine t.mc;
      t.hasdata := false;
      undefine t.data;
      undefine t.ch;
      undefine t.srcdie;
      undefine t.src;
    endif;
    for e: DieId do
      if e != d & (t.owed[e] | (ok & t.fv)) then send(d, e, 2, m); endif;
    endfor;
    undefine t.part;
    undefine t.own;
    undefine t.lost;
  endalias;
end;

procedure fill(d: DieId);
var v: Version;
    ch: boolean;
begin
  alias t: trk[d] do
    clear_bits(d, t.xiset);
    switch t.src
    case SRC_IM:
      v := t.data;
      ch := t.ch;
    case SRC_MEM:
      if d = HOME then v := mem; else v := t.data; endif;
      ch := false;
    case SRC_REQ:
      v := dir[d].data;
      ch := dir[d].ch;
    endswitch;
    dir[d].st := D_IM;
    dir[d].data := v;
    dir[d].ch := ch;
    dir[d].mc := (t.kind = K_RO & t.mc);
    grant(d, t.core, t.kind);
    t.filled := true;
    undefine t.data;
    undefine t.ch;
    undefine t.mc;
    undefine t.src;
    undefine t.srcdie;
    undefine t.hasdata;
  endalias;
end;

-- DELIVERY

procedure deliver(s: DieId; d: DieId; m: Msg);
begin
  switch m.mtype
  case M_SNOOP:
    snoop(d, s, m);

  case M_PARTIAL:
    if trk[d].st != T_PART | !isundefined(trk[d].part[s]) then error "unexpected partial response"; endif;
    trk[d].part[s] := m.rank;
    trk[d].owed[s] := m.act;
    trk[d].xifinal[s] := (m.rank = RO_HIT_XI & trk[d].kind = K_EX);

  case M_DATA:
    switch trk[d].st
    case T_PART:
      if isundefined(trk[d].part[s]) | trk[d].hasdata then error "unexpected data"; endif;
      if trk[d].part[s] > IM_HIT then error "data from a die that did not answer IM Hit"; endif;
      trk[d].hasdata := true;
      trk[d].data := m.data;
      trk[d].ch := m.ch;
    case T_OK:
      if trk[d].filled | trk[d].hasdata | trk[d].src = SRC_REQ then error "unexpected data"; endif;
      if trk[d].src = SRC_IM & s != trk[d].srcdie then error "data from a die that is not the source"; endif;
      if trk[d].src = SRC_MEM & s != HOME then error "memory data from a die that is not the home"; endif;
      trk[d].hasdata := true;
      trk[d].data := m.data;
      trk[d].ch := m.ch;
    case T_REJ:
      if !trk[d].owed[s] then error "data of a rejected attempt after its final response"; endif;
    else
      error "data with no request outstanding";
    endswitch;

  case M_CR:
    if m.fv & m.ok then fvt[d][s] := false; endif;
    switch snp[d][s].st
    case S_ACT:
      if snp[d][s].cr then error "second combined response"; endif;
      snp[d][s].cr := true;
      snp[d][s].ok := m.ok;
      snp[d][s].memsrc := (m.ok & m.src = SRC_MEM & snp[d][s].mem);
    case S_GONE:
      send_simple(d, s, M_FINAL);
      free_snoop(d, s);
    case S_FREE:
      if !(m.fv & m.ok) then error "combined response for no snoop"; endif;
    endswitch;

  case M_FINAL:
    if trk[d].st = T_IDLE | trk[d].st = T_XI | trk[d].st = T_RETRY | !trk[d].owed[s] then error "unexpected final response"; endif;
    trk[d].owed[s] := false;
    if trk[d].st = T_OK then trk[d].xifinal[s] := false; endif;

  case M_CASTOUT:
    if d != HOME | incoming[s].active then error "unexpected cast-out"; endif;
    incoming[s].active := true;
    incoming[s].data := m.data;
    incoming[s].mc := m.mc;

  case M_CORESP:
    if !castout[d] | s != HOME then error "unexpected cast-out response"; endif;
    castout[d] := false;

  -- The clear matches no snoop, as its old sequence number would in the link.
  case M_FVCLEAR:
    fvt[d][s] := false;
  endswitch;
end;

-- START

startstate "all invalid"
begin
  for d: DieId do
    set_invalid(d);
    for c: CoreId do
      undefine cache[d][c];
      cache[d][c].st := C_I;
      cache[d][c].fetch := Q_NONE;
      cache[d][c].store := false;
      cache[d][c].xi := false;
      victim_xi[d][c] := false;
    endfor;
    free_tracker(d);
    for e: DieId do
      free_snoop(d, e);
      fvt[d][e] := false;
      for g: Region do
        undefine chan[d][e][g];
        chan[d][e][g].count := 0;
      endfor;
    endfor;
    castout[d] := false;
    undefine incoming[d];
    incoming[d].active := false;
    victim[d] := false;
  endfor;
  mem := 0;
  latest := 0;
  fetches := 0;
  stores := 0;
  victims := 0;
end;

-- CORES

ruleset d: DieId; c: CoreId do

  rule "core fetches read-only"
    cache[d][c].st = C_I & cache[d][c].fetch = Q_NONE & !cache[d][c].xi &
    (FETCH_LIMIT = 0 | fetches < FETCH_LIMIT)
  ==>
  begin
    cache[d][c].fetch := Q_RO;
    if FETCH_LIMIT > 0 then fetches := fetches + 1; endif;
  end;

  rule "core fetches exclusive"
    cache[d][c].st != C_EX & cache[d][c].fetch = Q_NONE & !cache[d][c].xi &
    (FETCH_LIMIT = 0 | fetches < FETCH_LIMIT)
  ==>
  begin
    cache[d][c].fetch := Q_EX;
    if FETCH_LIMIT > 0 then fetches := fetches + 1; endif;
  end;

  rule "core stores"
    cache[d][c].st = C_EX & !cache[d][c].store & !cache[d][c].xi &
    (STORE_LIMIT = 0 | stores < STORE_LIMIT)
  ==>
  begin
    cache[d][c].store := true;
    if STORE_LIMIT > 0 then stores := stores + 1; endif;
  end;

  -- The ack waits for the core's stores to be answered.
  rule "core acknowledges XI"
    cache[d][c].xi & !cache[d][c].store
  ==>
  begin
    cache[d][c].xi := false;
    cache[d][c].st := C_I;
    undefine cache[d][c].data;
  end;

  rule "store pass"
    cache[d][c].store
  ==>
  begin
    if !(dir[d].st = D_IM & dir[d].cx & dir[d].cv[c]) then
      error "store from a core that is not the exclusive owner";
    endif;
    latest := (latest + 1) % VERSIONS;
    dir[d].data := latest;
    dir[d].ch := true;
    cache[d][c].data := latest;
    cache[d][c].store := false;
  end;

  rule "fetch admitted as list head"
    trk[d].st = T_IDLE & cache[d][c].fetch != Q_NONE & !cache[d][c].xi &
    !line_busy(d) &
    !(exists e: DieId do fvt[d][e] endexists)
  ==>
  begin
    undefine trk[d];
    trk[d].core := c;
    if cache[d][c].fetch = Q_RO then trk[d].kind := K_RO; else trk[d].kind := K_EX; endif;
    for o: CoreId do trk[d].xiset[o] := false; endfor;
    trk[d].fv := false;
    trk[d].fvcast := false;
    trk[d].rejects := 0;
    first_pass(d);
  end;

endruleset;

-- LFC AND REQUESTER

ruleset d: DieId do

  rule "local XIs done"
    trk[d].st = T_XI & xi_done(d, trk[d].xiset) & !cache[d][trk[d].core].xi
  ==>
  begin
    clear_bits(d, trk[d].xiset);
    grant(d, trk[d].core, trk[d].kind);
    complete_locally(d);
  end;

  rule "combine partial responses"
    trk[d].st = T_PART &
    forall e: DieId do e = d | !isundefined(trk[d].part[e]) endforall
  ==>
  begin
    combine(d);
  end;

  rule "rejected request drains its final responses"
    trk[d].st = T_REJ &
    forall e: DieId do !trk[d].owed[e] endforall
  ==>
  begin
    trk[d].st := T_RETRY;
  end;

  -- Every rebroadcast carries FV, because one line leaves one rejected request per slice.
  -- The backoff is taken to outlast the operation that caused the reject, so the
  -- request waits until every die that rejected it has finished that operation.
  rule "rejected request passes again"
    trk[d].st = T_RETRY & !line_busy(d) & !fv_blocked(d, true) &
    forall e: DieId do !trk[d].blockers[e] | !busy(e) endforall &
    xi_done(d, trk[d].xiset) & !cache[d][trk[d].core].xi
  ==>
  begin
    trk[d].fv := true;
    first_pass(d);
  end;

  rule "fill pass"
    trk[d].st = T_OK & !trk[d].filled &
    (trk[d].hasdata | trk[d].src = SRC_REQ | (trk[d].src = SRC_MEM & d = HOME)) &
    forall e: DieId do !trk[d].xifinal[e] endforall &
    xi_done(d, trk[d].xiset) & !cache[d][trk[d].core].xi
  ==>
  begin
    fill(d);
  end;

  rule "request completes"
    trk[d].st = T_OK & trk[d].filled &
    forall e: DieId do !trk[d].owed[e] endforall
  ==>
  begin
    free_tracker(d);
  end;

  -- VICTIM AND CAST-OUT

  -- A miss to another line of the set picks this line as its victim.
  rule "chosen as victim"
    dir[d].st != D_INV & !tracker_active(d) & !line_busy(d) &
    (VICTIM_LIMIT = 0 | victims < VICTIM_LIMIT)
  ==>
  begin
    if VICTIM_LIMIT > 0 then victims := victims + 1; endif;
    victim[d] := true;
    for c: CoreId do
      if dir[d].cv[c] then
        victim_xi[d][c] := true;
        send_xi(d, c);
      endif;
    endfor;
  end;

  rule "victim replaced by the fill"
    victim[d] & xi_done(d, victim_xi[d]) &
    forall r: DieId do snp[d][r].st != S_ACT & !(d = HOME & incoming[r].active) endforall
  ==>
  var m: Msg;
  begin
    clear_bits(d, victim_xi[d]);
    if dir[d].st = D_IM & dir[d].ch then
      if d = HOME then
        mem := dir[d].data;
      else
        undefine m;
        m.mtype := M_CASTOUT;
        m.data := dir[d].data;
        m.mc := dir[d].mc;
        send(d, HOME, 1, m);
        castout[d] := true;
      endif;
    endif;
    set_invalid(d);
    victim[d] := false;
  end;

  -- HOME SIDE OF A CAST-OUT

  rule "cast-out installed at the home"
    incoming[d].active & dir[HOME].st != D_IM & castout_may_install()
  ==>
  var m: Msg;
  begin
    dir[HOME].st := D_IM;
    dir[HOME].ch := true;
    dir[HOME].mc := incoming[d].mc;
    dir[HOME].cx := false;
    dir[HOME].data := incoming[d].data;
    undefine incoming[d];
    incoming[d].active := false;
    undefine m;
    m.mtype := M_CORESP;
    m.ok := true;
    send(HOME, d, 2, m);
  end;

  rule "cast-out written to memory"
    incoming[d].active & dir[HOME].st = D_INV & castout_may_install()
  ==>
  var m: Msg;
  begin
    mem := incoming[d].data;
    undefine incoming[d];
    incoming[d].active := false;
    undefine m;
    m.mtype := M_CORESP;
    m.ok := false;
    send(HOME, d, 2, m);
  end;

endruleset;

-- A run with a fetch limit ends here. The checker runs with stuck deadlock detection,
-- so this rule keeps the end state from counting as a deadlock and every other
-- state without an enabled rule still does.
rule "every request served"
  FETCH_LIMIT > 0 & fetches = FETCH_LIMIT & quiescent()
==>
begin
end;

-- SNOOP TRACKERS

ruleset s: DieId; r: DieId do

  rule "snooper sources data after its XIs"
    snp[s][r].st = S_ACT & snp[s][r].rank = IM_HIT_XI & !snp[s][r].sent &
    xi_done(s, snp[s][r].xiset) & !(snp[s][r].cr & !snp[s][r].ok)
  ==>
  begin
    clear_bits(s, snp[s][r].xiset);
    send_data(s, r, dir[s].data, dir[s].ch);
    snp[s][r].sent := true;
  end;

  rule "snooper applies the combined response"
    snp[s][r].st = S_ACT & snp[s][r].cr & xi_done(s, snp[s][r].xiset) &
    (snp[s][r].rank > IM_HIT | snp[s][r].sent | !snp[s][r].ok)
  ==>
  begin
    clear_bits(s, snp[s][r].xiset);
    if snp[s][r].ok then
      if snp[s][r].rank <= IM_HIT then
        if snp[s][r].kind = K_EX then
          set_invalid(s);
        else
          dir[s].st := D_MC;
          dir[s].ch := false;
          dir[s].mc := false;
          dir[s].cx := false;
        endif;
      elsif snp[s][r].kind = K_EX & (snp[s][r].rank = RO_HIT | snp[s][r].rank = RO_HIT_XI) then
        set_invalid(s);
      endif;
      if snp[s][r].memsrc then send_data(s, r, mem, false); endif;
    endif;
    send_simple(s, r, M_FINAL);
    free_snoop(s, r);
  end;

  rule "snooper times out waiting for the combined response"
    snp[s][r].st = S_ACT & !snp[s][r].cr & !snp[s][r].mem &
    (snp[s][r].rank = RO_HIT | snp[s][r].rank = RO_HIT_XI) &
    timeout_allowed(s, r)
  ==>
  begin
    timeout_release(s, r);
    undefine snp[s][r];
    snp[s][r].st := S_GONE;
  end;

endruleset;

-- LINKS

ruleset s: DieId; d: DieId; g: Region do
  rule "deliver"
    chan[s][d][g].count > 0
  ==>
  var m: Msg;
  begin
    m := chan[s][d][g].slot[0];
    for i: 0..DEPTH-2 do
      chan[s][d][g].slot[i] := chan[s][d][g].slot[i+1];
    endfor;
    undefine chan[s][d][g].slot[DEPTH-1];
    chan[s][d][g].count := chan[s][d][g].count - 1;
    deliver(s, d, m);
  end;
endruleset;

-- INVARIANTS

invariant "at most one intervention master"
  forall a: DieId do forall b: DieId do
    a < b -> !(master(a) & master(b))
  endforall endforall;

invariant "exclusive core copy is the only copy"
  forall d: DieId do forall c: CoreId do
    cache[d][c].st = C_EX ->
      (forall e: DieId do forall o: CoreId do
         (e != d | o != c) -> cache[e][o].st = C_I
       endforall endforall)
  endforall endforall;

invariant "exclusive line has no other usable die copy"
  forall d: DieId do forall c: CoreId do
    cache[d][c].st = C_EX ->
      (dir[d].st = D_IM & dir[d].cx & dir[d].cv[c] & !dir[d].mc &
       forall e: DieId do e != d -> (dir[e].st = D_INV | invalidating(e)) endforall)
  endforall endforall;

invariant "inclusion"
  forall d: DieId do forall c: CoreId do
    cache[d][c].st != C_I -> (dir[d].st != D_INV & dir[d].cv[c])
  endforall endforall;

invariant "core copies hold the newest store"
  forall d: DieId do forall c: CoreId do
    cache[d][c].st != C_I -> cache[d][c].data = latest
  endforall endforall;

invariant "usable die copies hold the newest store"
  forall d: DieId do
    (dir[d].st != D_INV & !invalidating(d)) -> dir[d].data = latest
  endforall;

-- The FV entry timer is not modelled, so an entry must always have a live request
-- or a clearing message on its way.
invariant "no stranded FV entry"
  forall d: DieId do forall e: DieId do
    fvt[d][e] ->
      ((trk[e].st != T_IDLE & trk[e].fv) |
       exists i: SlotId do
         i < chan[e][d][2].count &
         (chan[e][d][2].slot[i].mtype = M_FVCLEAR |
          (chan[e][d][2].slot[i].mtype = M_CR & chan[e][d][2].slot[i].fv & chan[e][d][2].slot[i].ok))
       endexists)
  endforall endforall;
