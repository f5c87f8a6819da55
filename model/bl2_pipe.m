const
  CORE_COUNT: 2;
  LINE_COUNT: 3;        -- every line maps to set 0
  WAY_COUNT: 2;
  VERSIONS: 3;          -- store versions, counted modulo this
  STAGES: 6;
  FILL_TAIL: 2;         -- bank cycles of a fill after P6, writing the new line
  FETCH_LIMIT: 4;       -- requests in one run
  STORE_LIMIT: 2;
  OTHER_LIMIT: 2;

type
  CoreId: scalarset(CORE_COUNT);
  LineId: scalarset(LINE_COUNT);
  WayId: 0..WAY_COUNT-1;
  Version: 0..VERSIONS-1;
  SetId: 0..1;          -- set 1 shares the directory and data bank of set 0
  StageId: 1..STAGES;
  WriteCount: 0..3;

  Kind: enum {K_RO, K_EX};
  PassClass: enum {PC_NEW, PC_STORE, PC_TRACKER, PC_OTHER};
  Action: enum {A_HIT, A_LINK, A_XI, A_MISS, A_WAIT, A_GRANT, A_FILL, A_MERGE, A_OTHER};

  -- DIRECTORY, SET 0
  Way: record
    valid: boolean;
    line: LineId;
    ch: boolean;
    cx: boolean;
    cv: array [CoreId] of boolean;
    data: Version;
  end;

  -- PRIVATE CACHES
  CacheState: enum {C_I, C_RO, C_EX};
  CacheLine: record
    st: CacheState;
    data: Version;
    xi: boolean;                      -- invalidate accepted, not yet acknowledged
  end;
  CoreRec: record
    line: array [LineId] of CacheLine;
    fetch: boolean;                   -- fetch queued, not yet admitted
    fetch_line: LineId;
    fetch_kind: Kind;
    store: boolean;                   -- store queued or in its pass
    store_line: LineId;
    store_busy: boolean;              -- store pass in the pipeline
  end;

  -- LFC TRACKERS, ONE PER CORE
  TrackerState: enum {TR_FREE, TR_WAIT, TR_READY, TR_RETRY, TR_PIPE, TR_XI, TR_MEM};
  Phase: enum {PH_FIRST, PH_GRANT, PH_FILL};
  Tracker: record
    st: TrackerState;
    line: LineId;
    kind: Kind;
    phase: Phase;
    head: boolean;                    -- has made its first pass as list head
    ahead: CoreId;                    -- tracker it is linked behind
    xiset: array [CoreId] of boolean;
    way: WayId;                       -- way of its line or of its victim
    pinned: boolean;
    victim: boolean;
    victim_line: LineId;
    memory: boolean;                  -- fill data returned
    fill: Version;
  end;

  -- PASSES
  Pass: record
    valid: boolean;
    class: PassClass;
    who: CoreId;
    line: LineId;
    set: SetId;
    kind: Kind;
    seen: WriteCount;                 -- directory writes of its set at P1
    match: boolean;                   -- P1 compare found a tracker on the line
    match_trk: CoreId;
    pinned: array [WayId] of boolean;
    act: Action;
    way: WayId;
    writes: boolean;                  -- directory write at P4
    victim_ch: boolean;
    data: Version;
  end;

var
  way: array [WayId] of Way;
  plru: WayId;                        -- way to replace next
  writes: array [SetId] of WriteCount;
  cpu: array [CoreId] of CoreRec;
  trk: array [CoreId] of Tracker;
  pipe: array [StageId] of Pass;
  fill_tail: 0..FILL_TAIL;
  mem: array [LineId] of Version;
  latest: array [LineId] of Version;
  fetches: 0..FETCH_LIMIT;
  stores: 0..STORE_LIMIT;
  others: 0..OTHER_LIMIT;
  finished: boolean;

-- HELPERS

function uses_data_bank(p: Pass; k: 1..STAGES+FILL_TAIL): boolean;
begin
  if !p.valid then return false; endif;
  switch p.class
  case PC_NEW, PC_TRACKER:
    if isundefined(p.act) then
      return k = 5 | k = 6;
    endif;
    switch p.act
    case A_HIT, A_GRANT:
      return k = 5 | k = 6;
    case A_FILL:
      return k >= 5;
    else
      return false;
    endswitch;
  case PC_STORE, PC_OTHER:
    return k = 5 | k = 6;
  endswitch;
  return false;
end;

-- A pass not yet decided is taken to use the bank in P5 and P6. A fill is known from
-- P0, and its last two bank cycles after P6 are counted by fill_tail.
function bank_meets(x: Pass): boolean;
begin
  for j: StageId do
    for n: 1..STAGES do
      if j + n <= STAGES + FILL_TAIL then
        if uses_data_bank(pipe[j], j + n) & uses_data_bank(x, n) then return true; endif;
      endif;
    endfor;
  endfor;
  for n: 1..FILL_TAIL do
    if n <= fill_tail & uses_data_bank(x, n) then return true; endif;
  endfor;
  return false;
end;

-- CORRECTED RULES

-- A pass is held while one of its data bank cycles would meet one of an older
-- pass, because a line's two beats take two cycles of one single-port bank.
function data_bank_hold(x: Pass): boolean;
begin
  return bank_meets(x);
end;

-- A request whose list tail completes between its P1 compare and its P4 becomes
-- head and passes again, because that completion can no longer wake it.
function tail_gone(p: Pass): boolean;
begin
  return trk[p.match_trk].st = TR_FREE;
end;

function set_hold(x: Pass): boolean;
begin
  for j: StageId do
    if pipe[j].valid & pipe[j].set = x.set then
      if j <= 4 then return true; endif;
      if pipe[j].class = PC_STORE then return true; endif;
    endif;
  endfor;
  return false;
end;

function dir_bank_hold(x: Pass): boolean;
begin
  return pipe[3].valid & pipe[3].set != x.set & pipe[3].writes;
end;

function held(x: Pass): boolean;
begin
  return set_hold(x) | dir_bank_hold(x) | data_bank_hold(x);
end;

function find_way(l: LineId): 0..WAY_COUNT;
begin
  for w: WayId do
    if way[w].valid & way[w].line = l then return w; endif;
  endfor;
  return WAY_COUNT;
end;

function active(t: CoreId): boolean;
begin
  return trk[t].st != TR_FREE & trk[t].st != TR_WAIT & trk[t].head;
end;

function way_pinned(w: WayId): boolean;
begin
  for t: CoreId do
    if active(t) & trk[t].pinned & trk[t].way = w then return true; endif;
  endfor;
  return false;
end;

function xi_done(var set: array [CoreId] of boolean; l: LineId): boolean;
begin
  for c: CoreId do
    if set[c] & cpu[c].line[l].xi then return false; endif;
  endfor;
  return true;
end;

procedure bump(s: SetId);
begin
  writes[s] := (writes[s] + 1) % 4;
end;

procedure deliver(c: CoreId; l: LineId; k: Kind; v: Version);
begin
  if v != latest[l] then error "core receives stale data"; endif;
  if k = K_EX then cpu[c].line[l].st := C_EX; else cpu[c].line[l].st := C_RO; endif;
  cpu[c].line[l].data := v;
end;

procedure complete(t: CoreId);
begin
  undefine trk[t];
  trk[t].st := TR_FREE;
  for o: CoreId do
    if trk[o].st = TR_WAIT & trk[o].ahead = t then
      trk[o].st := TR_READY;
      trk[o].phase := PH_FIRST;
      trk[o].head := false;
      undefine trk[o].ahead;
    endif;
  endfor;
end;

-- STAGE ACTIONS

procedure p1_read(var p: Pass);
begin
  p.seen := writes[p.set];
  if p.class = PC_NEW | (p.class = PC_TRACKER & trk[p.who].phase = PH_FIRST) then
    p.match := false;
    -- A new request links behind the list tail, a head only behind an active tracker.
    for t: CoreId do
      if t != p.who & trk[t].st != TR_FREE & (p.class = PC_NEW | active(t)) then
        if trk[t].line = p.line | (active(t) & trk[t].victim & trk[t].victim_line = p.line) then
          p.match := true;
          p.match_trk := t;
        endif;
      endif;
    endfor;
    for w: WayId do p.pinned[w] := way_pinned(w); endfor;
  endif;
end;

-- First pass of a request, as head of its list
procedure decide_first(var p: Pass);
var w: 0..WAY_COUNT;
    any: boolean;
begin
  if p.match then
    p.act := A_LINK;
    return;
  endif;
  w := find_way(p.line);
  if w < WAY_COUNT then
    p.way := w;
    any := false;
    for c: CoreId do
      if c != p.who & way[w].cv[c] & (p.kind = K_EX | way[w].cx) then any := true; endif;
    endfor;
    if any then
      p.act := A_XI;
      p.writes := false;
    else
      p.act := A_HIT;
      p.writes := !way[w].cv[p.who] | (p.kind = K_EX & !way[w].cx) | (p.kind = K_RO & way[w].cx);
    endif;
  else
    p.writes := false;
    p.act := A_WAIT;
    -- Victim by PLRU, skipping pinned ways, invalid ways first
    for v: WayId do
      if !p.pinned[v] & !way[v].valid & p.act = A_WAIT then
        p.act := A_MISS;
        p.way := v;
      endif;
    endfor;
    if p.act = A_WAIT then
      if !p.pinned[plru] then
        p.act := A_MISS;
        p.way := plru;
      else
        for v: WayId do
          if !p.pinned[v] & p.act = A_WAIT then
            p.act := A_MISS;
            p.way := v;
          endif;
        endfor;
      endif;
    endif;
  endif;
end;

procedure p3_decide(var p: Pass);
var w: 0..WAY_COUNT;
begin
  switch p.class
  case PC_NEW:
    decide_first(p);
  case PC_TRACKER:
    switch trk[p.who].phase
    case PH_FIRST:
      decide_first(p);
    case PH_GRANT:
      p.act := A_GRANT;
      p.way := trk[p.who].way;
      p.writes := true;
      if !way[p.way].valid | way[p.way].line != p.line then
        error "protected line left its way before the grant";
      endif;
    case PH_FILL:
      p.act := A_FILL;
      p.way := trk[p.who].way;
      p.writes := true;
      if trk[p.who].victim then
        if !way[p.way].valid | way[p.way].line != trk[p.who].victim_line then
          error "victim left its way before the fill";
        endif;
      endif;
    endswitch;
  case PC_STORE:
    w := find_way(p.line);
    if w = WAY_COUNT then error "store to a line the L2 does not hold"; endif;
    if !(way[w].cx & way[w].cv[p.who]) then error "store from a core that is not the exclusive owner"; endif;
    p.act := A_MERGE;
    p.way := w;
    p.writes := !way[w].ch;
  case PC_OTHER:
    p.act := A_OTHER;
    p.writes := true;
  endswitch;
end;

procedure p4_write(var p: Pass);
var t: CoreId;
begin
  if p.seen != writes[p.set] then error "pass decided on a stale directory read"; endif;
  if p.class != PC_OTHER then t := p.who; endif;
  switch p.act
  case A_LINK:
    if p.class = PC_NEW then
      trk[t].line := p.line;
      trk[t].kind := p.kind;
      for c: CoreId do trk[t].xiset[c] := false; endfor;
      trk[t].pinned := false;
      trk[t].victim := false;
      trk[t].memory := false;
      trk[t].head := false;
      cpu[t].fetch := false;
    endif;
    if tail_gone(p) then
      trk[t].st := TR_READY;
      trk[t].phase := PH_FIRST;
      trk[t].head := false;
    else
      if trk[p.match_trk].st = TR_FREE then error "request linked behind a tracker that has completed"; endif;
      trk[t].st := TR_WAIT;
      trk[t].ahead := p.match_trk;
    endif;

  case A_HIT, A_XI, A_MISS, A_WAIT:
    if p.class = PC_NEW then
      trk[t].line := p.line;
      trk[t].kind := p.kind;
      for c: CoreId do trk[t].xiset[c] := false; endfor;
      trk[t].pinned := false;
      trk[t].victim := false;
      trk[t].memory := false;
      trk[t].head := false;
      cpu[t].fetch := false;
    endif;
    trk[t].head := true;
    if p.act = A_HIT then
      trk[t].st := TR_PIPE;
      trk[t].phase := PH_GRANT;
      trk[t].way := p.way;
      trk[t].pinned := true;
      way[p.way].cv[t] := true;
      way[p.way].cx := (p.kind = K_EX);
    elsif p.act = A_XI then
      trk[t].st := TR_XI;
      trk[t].way := p.way;
      trk[t].pinned := true;
      for c: CoreId do
        if c != t & way[p.way].cv[c] & (p.kind = K_EX | way[p.way].cx) then
          trk[t].xiset[c] := true;
          cpu[c].line[p.line].xi := true;
        endif;
      endfor;
    elsif p.act = A_MISS then
      if way_pinned(p.way) then error "victim chosen from a pinned way"; endif;
      trk[t].st := TR_MEM;
      trk[t].way := p.way;
      trk[t].pinned := true;
      plru := (p.way + 1) % WAY_COUNT;
      if way[p.way].valid then
        trk[t].victim := true;
        trk[t].victim_line := way[p.way].line;
        for c: CoreId do
          if way[p.way].cv[c] then
            trk[t].xiset[c] := true;
            cpu[c].line[way[p.way].line].xi := true;
          endif;
        endfor;
      endif;
    else
      trk[t].st := TR_RETRY;
      trk[t].phase := PH_FIRST;
    endif;

  case A_GRANT:
    for c: CoreId do
      if trk[t].xiset[c] then way[p.way].cv[c] := false; endif;
      trk[t].xiset[c] := false;
    endfor;
    way[p.way].cv[t] := true;
    way[p.way].cx := (p.kind = K_EX);

  case A_FILL:
    for c: CoreId do trk[t].xiset[c] := false; endfor;
    p.victim_ch := trk[t].victim & way[p.way].ch;
    way[p.way].valid := true;
    way[p.way].line := p.line;
    way[p.way].ch := false;
    way[p.way].cx := (p.kind = K_EX);
    for c: CoreId do way[p.way].cv[c] := (c = t); endfor;

  case A_MERGE:
    way[p.way].ch := true;

  case A_OTHER:
  endswitch;
  if p.writes then bump(p.set); endif;
  undefine p.seen;
  undefine p.match;
  undefine p.match_trk;
  undefine p.pinned;
end;

procedure p5_data(var p: Pass);
var t: CoreId;
begin
  if p.class != PC_OTHER then t := p.who; endif;
  switch p.act
  case A_HIT, A_GRANT, A_MERGE:
    p.data := way[p.way].data;
  case A_FILL:
    -- Victim beats are read first and a changed victim goes to the write buffer.
    if p.victim_ch then
      mem[trk[t].victim_line] := way[p.way].data;
    endif;
    way[p.way].data := trk[t].fill;
    undefine p.victim_ch;
  else
  endswitch;
  undefine p.writes;
end;

procedure p6_finish(var p: Pass);
var t: CoreId;
begin
  if p.class != PC_OTHER then t := p.who; endif;
  switch p.act
  case A_HIT, A_GRANT:
    deliver(t, p.line, p.kind, p.data);
    complete(t);
  case A_FILL:
    deliver(t, p.line, p.kind, trk[t].fill);
    complete(t);
  case A_MERGE:
    if p.data != latest[p.line] then error "store merged into stale data"; endif;
    latest[p.line] := (latest[p.line] + 1) % VERSIONS;
    way[p.way].data := latest[p.line];
    cpu[t].line[p.line].data := latest[p.line];
    cpu[t].store := false;
    cpu[t].store_busy := false;
  else
  endswitch;
end;

procedure clock(x: Pass);
var reads: boolean;
    bank: 0..STAGES+1;
begin
  -- Bank cycles of this cycle, before the shift moves the stages on
  if fill_tail > 0 then fill_tail := fill_tail - 1; endif;
  if pipe[STAGES].valid & pipe[STAGES].act = A_FILL then fill_tail := FILL_TAIL; endif;

  for j := STAGES to 2 by -1 do
    pipe[j] := pipe[j-1];
  endfor;
  pipe[1] := x;

  -- STRUCTURAL CHECKS
  reads := pipe[1].valid;
  if reads & pipe[4].valid & pipe[4].writes then error "directory bank read and write in one cycle"; endif;
  bank := 0;
  for j: StageId do
    if uses_data_bank(pipe[j], j) then bank := bank + 1; endif;
  endfor;
  if fill_tail > 0 then bank := bank + 1; endif;
  if bank > 1 then error "two data bank accesses in one cycle"; endif;

  -- STAGE ACTIONS, P1 FIRST SO THAT IT READS BEFORE THIS CYCLE'S WRITE
  if pipe[1].valid then p1_read(pipe[1]); endif;
  if pipe[3].valid then p3_decide(pipe[3]); endif;
  if pipe[4].valid then p4_write(pipe[4]); endif;
  if pipe[5].valid then p5_data(pipe[5]); endif;
  if pipe[6].valid then p6_finish(pipe[6]); endif;
end;

function new_pass(cl: PassClass; s: SetId): Pass;
var p: Pass;
begin
  undefine p;
  p.valid := true;
  p.class := cl;
  p.set := s;
  p.writes := false;
  p.match := false;
  return p;
end;

function idle(): boolean;
begin
  for j: StageId do
    if pipe[j].valid then return false; endif;
  endfor;
  if fill_tail > 0 then return false; endif;
  for c: CoreId do
    if cpu[c].fetch | cpu[c].store | trk[c].st != TR_FREE then return false; endif;
    for l: LineId do
      if cpu[c].line[l].xi then return false; endif;
    endfor;
  endfor;
  return true;
end;

-- START

startstate "empty slice"
begin
  for w: WayId do
    undefine way[w];
    way[w].valid := false;
    way[w].ch := false;
    way[w].cx := false;
    for c: CoreId do way[w].cv[c] := false; endfor;
  endfor;
  plru := 0;
  for s: SetId do writes[s] := 0; endfor;
  for c: CoreId do
    undefine cpu[c];
    for l: LineId do
      cpu[c].line[l].st := C_I;
      cpu[c].line[l].xi := false;
    endfor;
    cpu[c].fetch := false;
    cpu[c].store := false;
    cpu[c].store_busy := false;
    undefine trk[c];
    trk[c].st := TR_FREE;
  endfor;
  for j: StageId do
    undefine pipe[j];
    pipe[j].valid := false;
  endfor;
  fill_tail := 0;
  for l: LineId do
    mem[l] := 0;
    latest[l] := 0;
  endfor;
  fetches := 0;
  stores := 0;
  others := 0;
  finished := false;
end;

-- CORES

ruleset c: CoreId; l: LineId do

  rule "core fetches read-only"
    !cpu[c].fetch & trk[c].st = TR_FREE & cpu[c].line[l].st = C_I & !cpu[c].line[l].xi &
    fetches < FETCH_LIMIT
  ==>
  begin
    fetches := fetches + 1;
    cpu[c].fetch := true;
    cpu[c].fetch_line := l;
    cpu[c].fetch_kind := K_RO;
  end;

  rule "core fetches exclusive"
    !cpu[c].fetch & trk[c].st = TR_FREE & cpu[c].line[l].st != C_EX & !cpu[c].line[l].xi &
    fetches < FETCH_LIMIT
  ==>
  begin
    fetches := fetches + 1;
    cpu[c].fetch := true;
    cpu[c].fetch_line := l;
    cpu[c].fetch_kind := K_EX;
  end;

  rule "core stores"
    !cpu[c].store & cpu[c].line[l].st = C_EX & !cpu[c].line[l].xi &
    stores < STORE_LIMIT
  ==>
  begin
    stores := stores + 1;
    cpu[c].store := true;
    cpu[c].store_line := l;
    cpu[c].store_busy := false;
  end;

  -- The ack waits for the core's stores to the line to be answered.
  rule "core acknowledges XI"
    cpu[c].line[l].xi & !(cpu[c].store & cpu[c].store_line = l)
  ==>
  begin
    cpu[c].line[l].xi := false;
    cpu[c].line[l].st := C_I;
    undefine cpu[c].line[l].data;
  end;

endruleset;

ruleset t: CoreId do
  rule "memory returns fill data"
    trk[t].st = TR_MEM & !trk[t].memory
  ==>
  begin
    trk[t].memory := true;
    trk[t].fill := mem[trk[t].line];
  end;
endruleset;

-- ARBITER AND CLOCK

rule "cycle with no new pass"
  !idle()
==>
var x: Pass;
begin
  undefine x;
  x.valid := false;
  clock(x);
end;

ruleset c: CoreId do

  rule "cycle with a new core request"
    cpu[c].fetch & trk[c].st = TR_FREE &
    !(exists j: StageId do pipe[j].valid & pipe[j].class = PC_NEW & pipe[j].who = c endexists) &
    !held(new_pass(PC_NEW, 0))
  ==>
  var x: Pass;
  begin
    x := new_pass(PC_NEW, 0);
    x.who := c;
    x.line := cpu[c].fetch_line;
    x.kind := cpu[c].fetch_kind;
    clock(x);
  end;

  rule "cycle with a store-class pass"
    cpu[c].store & !cpu[c].store_busy & !held(new_pass(PC_STORE, 0))
  ==>
  var x: Pass;
  begin
    x := new_pass(PC_STORE, 0);
    x.who := c;
    x.line := cpu[c].store_line;
    cpu[c].store_busy := true;
    clock(x);
  end;

  rule "cycle with a tracker pass"
    ((trk[c].st = TR_READY | trk[c].st = TR_RETRY) |
     (trk[c].st = TR_XI & xi_done(trk[c].xiset, trk[c].line)) |
     (trk[c].st = TR_MEM & trk[c].memory &
      (!trk[c].victim | xi_done(trk[c].xiset, trk[c].victim_line)))) &
    !held(new_pass(PC_TRACKER, 0))
  ==>
  var x: Pass;
  begin
    x := new_pass(PC_TRACKER, 0);
    x.who := c;
    x.line := trk[c].line;
    x.kind := trk[c].kind;
    if trk[c].st = TR_XI then trk[c].phase := PH_GRANT; endif;
    if trk[c].st = TR_MEM then
      trk[c].phase := PH_FILL;
      x.act := A_FILL;
    endif;
    trk[c].st := TR_PIPE;
    clock(x);
  end;

endruleset;

-- One pass at a time to the other set is enough to meet every bank hold.
rule "cycle with a pass to the other set"
  !(exists j: StageId do pipe[j].valid & pipe[j].class = PC_OTHER endexists) &
  others < OTHER_LIMIT & !held(new_pass(PC_OTHER, 1))
==>
var x: Pass;
begin
  others := others + 1;
  x := new_pass(PC_OTHER, 1);
  clock(x);
end;

-- Once the limits are spent and the slice is idle, the model alternates between two
-- end states, so the stuttering deadlock check still flags a slice that stops.
rule "every request served"
  fetches = FETCH_LIMIT & idle()
==>
begin
  finished := !finished;
end;

-- INVARIANTS

invariant "one active tracker per line"
  forall a: CoreId do forall b: CoreId do
    (a != b & active(a) & active(b)) ->
      (trk[a].line != trk[b].line &
       !(trk[a].victim & trk[a].victim_line = trk[b].line) &
       !(trk[b].victim & trk[b].victim_line = trk[a].line))
  endforall endforall;

invariant "inclusion"
  forall c: CoreId do forall l: LineId do
    cpu[c].line[l].st != C_I ->
      (find_way(l) < WAY_COUNT & way[find_way(l)].cv[c])
  endforall endforall;

invariant "exclusive core copy is the only copy"
  forall c: CoreId do forall l: LineId do
    cpu[c].line[l].st = C_EX ->
      (forall o: CoreId do o != c -> cpu[o].line[l].st = C_I endforall)
  endforall endforall;

invariant "core copies hold the newest store"
  forall c: CoreId do forall l: LineId do
    cpu[c].line[l].st != C_I -> cpu[c].line[l].data = latest[l]
  endforall endforall;
