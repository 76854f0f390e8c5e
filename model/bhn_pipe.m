-- ============================================================================
-- bhn_pipe.m : cycle model of the directory pipeline and its tables
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
const
  NUM_CORES   : 2;
  NUM_LINES   : 3;
  NUM_SETS    : 1;
  NUM_BANKS   : 1;
  NUM_WAYS    : 2;
  TRACKERS    : 2;
  EVB_ENTRIES : 1;
  ACK_ENTRIES : 1;
  NUM_VERS    : 2;
  WB_DEPTH    : 2;
  TX_CORE     : 1;
  TX_ON       : 1;
  MAX_PEND    : 1;
  STORE_CORE  : 0;
  PLAIN_RU    : 0;
  WRITE_QUEUE : 0;
  REQ_BUDGET  : 3;
  REQ_BUDGET1 : 2;

type
  Core    : 0..NUM_CORES-1;
  Line    : scalarset(NUM_LINES);
  SetId   : 0..NUM_SETS-1;
  BankId  : 0..NUM_BANKS-1;
  Way     : 0..NUM_WAYS-1;
  Trk     : 0..TRACKERS-1;
  EvbId   : 0..EVB_ENTRIES-1;
  AckId   : 0..ACK_ENTRIES-1;
  Version : 0..NUM_VERS-1;
  WbSlot  : 0..WB_DEPTH-1;
  WbCount : 0..WB_DEPTH;
  StageId : 1..3;
  Pick    : 0..TRACKERS+2;

  CacheState : enum { C_I, C_S, C_E, C_M };
  Op         : enum { OP_RS, OP_RU, OP_TRU, OP_WB, OP_EVICT };
  TrkState   : enum { T_FREE, T_PARKED, T_READY, T_PIPE, T_SNOOP, T_WAIT_WD,
                      T_WAIT_ACK_SLOT };
  ReadState  : enum { R_NONE, R_QUEUED, R_ISSUED, R_DONE };
  SnpWait    : enum { SW_NONE, SW_RESP };
  SnpOp      : enum { SNP_INV, SNP_FWD_SHARED, SNP_FWD_UNIQUE };
  Kind       : enum { K_TRK, K_EVQ, K_SCRUB };
  EngState   : enum { E_IDLE, E_ACTIVE, E_COMMITTING, E_ABORTING };
  CoreTx     : enum { X_IDLE, X_ACTIVE, X_COMMIT_WAIT };

  -- --------------------------------------------------------------------------
  -- Home tables
  -- --------------------------------------------------------------------------
  DirEntry : record
    valid   : boolean;
    line    : Line;
    excl    : boolean;
    holder  : array [Core] of boolean;
    spec_wr : boolean;
  end;

  Tracker : record
    st       : TrkState;
    core     : Core;
    line     : Line;
    op       : Op;
    way      : Way;
    wait     : array [Core] of SnpWait;
    fwd      : boolean;
    grant    : CacheState;
    rd       : ReadState;
    rd_ver   : Version;
    stale    : boolean;
    need_dat : boolean;
    need_ack : boolean;
    ack_seen : boolean;
  end;

  EvbEntry : record
    valid : boolean;
    line  : Line;
    wait  : array [Core] of SnpWait;
  end;

  AckEntry : record
    valid : boolean;
    core  : Core;
    line  : Line;
    way   : Way;
  end;

  EvqEntry : record
    valid : boolean;
    core  : Core;
    line  : Line;
  end;

  Stage : record
    valid  : boolean;
    kind   : Kind;
    trk    : Trk;
    core   : Core;
    line   : Line;
    set    : SetId;
    gen    : boolean;
    live   : boolean;
    dead   : boolean;
    window : boolean;
  end;

  -- --------------------------------------------------------------------------
  -- Messages, one slot per core and line
  -- --------------------------------------------------------------------------
  SnpMsg : record
    op   : SnpOp;
    rq   : Core;
    evb  : boolean;
    id   : Trk;
  end;

  DatMsg : record
    ver   : Version;
    grant : CacheState;
  end;

  RspMsg : record
    dbid : boolean;
    ok   : boolean;
  end;

  CacheLine : record
    st   : CacheState;
    ver  : Version;
    pend : Op;
    spec : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  dir      : array [SetId] of array [Way] of DirEntry;
  gen      : array [SetId] of boolean;
  trk      : array [Trk] of Tracker;
  older    : array [Trk] of array [Trk] of boolean;
  evb      : array [EvbId] of EvbEntry;
  acktab   : array [AckId] of AckEntry;
  evq      : EvqEntry;
  pipe     : array [StageId] of Stage;
  mem      : array [Line] of Version;
  wbq      : array [Line] of array [WbSlot] of Version;
  wbn      : array [Line] of WbCount;
  eng      : EngState;
  last_ok  : boolean;

  req      : array [Core] of array [Line] of Op;
  snp      : array [Core] of array [Line] of SnpMsg;
  ack      : array [Core] of array [Line] of boolean;
  commit   : boolean;
  commit_ans : boolean;
  abort    : boolean;
  abtack   : boolean;

  cache    : array [Core] of array [Line] of CacheLine;
  ctx      : CoreTx;
  golden   : array [Line] of Version;
  budget   : array [Core] of 0..REQ_BUDGET + REQ_BUDGET1;

-- ============================================================================
-- Helpers
-- ============================================================================
-- Every line maps to set 0, so the lines stay symmetric.
function set_of(l : Line) : SetId;
begin
  return 0;
end;

function bank_of(s : SetId) : BankId;
begin
  return s % NUM_BANKS;
end;

function next_ver(v : Version) : Version;
begin
  return (v + 1) % NUM_VERS;
end;

function find_way(l : Line) : Way;
begin
  for w : Way do
    if dir[set_of(l)][w].valid & dir[set_of(l)][w].line = l then
      return w;
    end;
  end;
  error "find_way on a miss";
  return 0;
end;

function hit(l : Line) : boolean;
begin
  return exists w : Way do
           dir[set_of(l)][w].valid & dir[set_of(l)][w].line = l
         end;
end;

function named(c : Core; l : Line) : boolean;
begin
  return exists w : Way do
           dir[set_of(l)][w].valid & dir[set_of(l)][w].line = l &
           dir[set_of(l)][w].holder[c]
         end;
end;

function in_evb(l : Line) : boolean;
begin
  return exists e : EvbId do evb[e].valid & evb[e].line = l end;
end;

function in_ack(l : Line) : boolean;
begin
  return exists a : AckId do acktab[a].valid & acktab[a].line = l end;
end;

function evb_free() : boolean;
begin
  return exists e : EvbId do !evb[e].valid end;
end;

function ack_free() : boolean;
begin
  return exists a : AckId do !acktab[a].valid end;
end;

-- trackers past D3 and ack-table entries lock their way
function locked(s : SetId; w : Way) : boolean;
begin
  return (exists t : Trk do
            (trk[t].st = T_SNOOP | trk[t].st = T_WAIT_WD |
             trk[t].st = T_WAIT_ACK_SLOT) &
            set_of(trk[t].line) = s & trk[t].way = w
          end) |
         (exists a : AckId do
            acktab[a].valid & set_of(acktab[a].line) = s & acktab[a].way = w
          end);
end;

function tx_current() : boolean;
begin
  return eng = E_ACTIVE | eng = E_COMMITTING;
end;

function active_trk(t : Trk) : boolean;
begin
  return trk[t].st != T_FREE & trk[t].st != T_PARKED;
end;

-- hazard CAM: trackers, eviction buffer and ack table
function line_busy(l : Line; self : Trk) : boolean;
begin
  return in_evb(l) | in_ack(l) |
         exists u : Trk do
           u != self & trk[u].st != T_FREE & trk[u].line = l &
           (active_trk(u) | older[u][self])
         end;
end;

function pend_count(c : Core) : 0..NUM_LINES;
var
  n : 0..NUM_LINES;
begin
  n := 0;
  for l : Line do
    if !isundefined(cache[c][l].pend) then
      n := n + 1;
    end;
  end;
  return n;
end;

function needs_memory(op : Op) : boolean;
begin
  return op = OP_RS | op = OP_RU | op = OP_TRU;
end;

-- ============================================================================
-- Message sends
-- ============================================================================
procedure send_snp(c : Core; l : Line; op : SnpOp; rq : Core; from_evb : boolean;
                   id : Trk);
begin
  assert isundefined(snp[c][l].op) "second snoop to one core and line";
  snp[c][l].op := op;
  snp[c][l].rq := rq;
  snp[c][l].evb := from_evb;
  if !from_evb then
    snp[c][l].id := id;
  end;
end;

procedure push_write(l : Line; v : Version);
begin
  if WRITE_QUEUE = 0 then
    mem[l] := v;
    return;
  end;
  assert wbn[l] < WB_DEPTH "write-back queue overflow";
  wbq[l][wbn[l]] := v;
  wbn[l] := wbn[l] + 1;
end;

-- ============================================================================
-- Trackers
-- ============================================================================
procedure launch_read(t : Trk);
begin
  if needs_memory(trk[t].op) then
    trk[t].rd := R_QUEUED;
    undefine trk[t].rd_ver;
  end;
end;

-- A dropped read whose AR has gone still returns under the same ARID, so the
-- tracker must swallow that return before it can read again.
procedure drop_read(t : Trk);
begin
  if trk[t].rd = R_ISSUED then
    assert !trk[t].stale "two dropped reads outstanding";
    trk[t].stale := true;
  end;
  trk[t].rd := R_NONE;
  undefine trk[t].rd_ver;
end;

procedure free_trk(t : Trk);
var
  keep_stale : boolean;
begin
  keep_stale := trk[t].stale;
  undefine trk[t];
  trk[t].st := T_FREE;
  trk[t].rd := R_NONE;
  trk[t].stale := keep_stale;
  for u : Trk do
    older[t][u] := false;
    older[u][t] := false;
  end;
end;

function owner_of(s : SetId; w : Way) : Core;
begin
  for c : Core do
    if dir[s][w].holder[c] then
      return c;
    end;
  end;
  error "owner of an empty entry";
  return 0;
end;

-- ============================================================================
-- Cores: completions
-- ============================================================================
-- WriteData reaches the home in the step that the core sends it.
procedure home_write_data(c : Core; l : Line; v : Version);
var
  found : boolean;
begin
  found := false;
  for t : Trk do
    if trk[t].st = T_WAIT_WD & trk[t].core = c & trk[t].line = l then
      push_write(l, v);
      free_trk(t);
      found := true;
    end;
  end;
  assert found "WriteData not expected";
end;

procedure core_data(c : Core; l : Line; m : DatMsg);
begin
  alias cl : cache[c][l] do
  assert !isundefined(cl.pend) &
         (cl.pend = OP_RS | cl.pend = OP_RU | cl.pend = OP_TRU)
         "CompData to no read";
  assert m.ver = golden[l] "stale data returned";
  cl.st := m.grant;
  cl.ver := m.ver;
  if cl.pend = OP_TRU then
    if ctx = X_ACTIVE then
      cl.spec := true;
      cl.ver := next_ver(m.ver);
    else
      cl.st := C_I;
      undefine cl.ver;
    end;
  end;
  undefine cl.pend;
  assert !ack[c][l] "second CompAck";
  ack[c][l] := true;
  end;
end;

procedure core_comp(c : Core; l : Line; m : RspMsg);
begin
  alias cl : cache[c][l] do
  assert !isundefined(cl.pend) "Comp to no request";
  if cl.pend = OP_WB then
    if m.dbid then
      assert cl.st = C_M "CompDBID without dirty data";
      home_write_data(c, l, cl.ver);
    end;
    cl.st := C_I;
    undefine cl.ver;
  elsif cl.pend = OP_EVICT then
    assert m.ok "Evict refused";
  elsif cl.pend = OP_TRU then
    assert !m.ok "Comp OK to a read";
  else
    error "Comp to a read";
  end;
  undefine cl.pend;
  end;
end;

-- CompData and Comp are taken by the core in the step they are sent; the
-- message model covers their reordering.
procedure send_dat(c : Core; l : Line; v : Version; g : CacheState);
var
  m : DatMsg;
begin
  m.ver := v;
  m.grant := g;
  core_data(c, l, m);
end;

procedure send_rsp(c : Core; l : Line; dbid : boolean; ok : boolean);
var
  m : RspMsg;
begin
  m.dbid := dbid;
  m.ok := ok;
  core_comp(c, l, m);
end;

-- ============================================================================
-- Pipeline: D3 write
-- ============================================================================

-- D3 acts on the live map as D1 read it. An abort of a transaction whose
-- Commit has already taken effect would be dropped, and the Commit window
-- exists to make that impossible.
procedure abort_tx_core();
begin
  assert eng = E_ACTIVE | eng = E_COMMITTING
         "abort decided after the Commit took effect";
  if eng = E_COMMITTING then
    assert isundefined(commit_ans) "second Commit answer";
    commit_ans := false;
  end;
  eng := E_ABORTING;
  last_ok := false;
  assert !abort "second Abort in flight";
  abort := true;
end;

procedure evict_victim(s : SetId; w : Way; live : boolean);
var
  e : EvbId;
  found : boolean;
  l : Line;
  any : boolean;
begin
  l := dir[s][w].line;
  found := false;
  for i : EvbId do
    if !found & !evb[i].valid then
      e := i;
      found := true;
    end;
  end;
  assert found "eviction with no free entry";

  -- a live speculative writer dies with the capacity cause and is not snooped
  if dir[s][w].spec_wr & live then
    abort_tx_core();
    dir[s][w].holder[TX_CORE] := false;
  end;

  any := false;
  for c : Core do
    if dir[s][w].holder[c] then
      any := true;
    end;
  end;
  if any then
    evb[e].valid := true;
    evb[e].line := l;
    for c : Core do
      if dir[s][w].holder[c] then
        send_snp(c, l, SNP_INV, c, true, 0);
        evb[e].wait[c] := SW_RESP;
      else
        evb[e].wait[c] := SW_NONE;
      end;
    end;
  end;

  -- every tracker on the line not yet past D3 drops its early data and parks
  for t : Trk do
    if trk[t].st != T_FREE & trk[t].line = l then
      assert trk[t].st = T_PARKED | trk[t].st = T_READY
             "victim line has a tracker past D0";
      drop_read(t);
      trk[t].st := T_PARKED;
    end;
  end;
  undefine dir[s][w];
  dir[s][w].valid := false;
end;

-- Stale writer flags follow the outcome of their transaction as D1 saw it.
-- A Commit seen in progress counts as committed.
procedure clean_row(s : SetId; live : boolean; dead : boolean);
begin
  for w : Way do
    if dir[s][w].valid & dir[s][w].spec_wr & !live then
      dir[s][w].spec_wr := false;
      if dead then
        dir[s][w].holder[TX_CORE] := false;
        dir[s][w].valid := exists c : Core do dir[s][w].holder[c] end;
        if !dir[s][w].valid then
          undefine dir[s][w];
          dir[s][w].valid := false;
        end;
      end;
    end;
  end;
end;

function replay_needed(t : Trk; victim : Way) : boolean;
var
  l : Line;
  s : SetId;
begin
  l := trk[t].line;
  s := set_of(l);
  if trk[t].op = OP_WB | hit(l) then
    return false;
  end;
  if in_evb(l) then
    return true;
  end;
  if locked(s, victim) then
    return true;
  end;
  return dir[s][victim].valid & !evb_free();
end;

procedure d3_tracker(t : Trk; victim : Way; live : boolean; dead : boolean);
var
  l : Line;
  s : SetId;
  w : Way;
  r : Core;
  o : Core;
  found : boolean;
begin
  l := trk[t].line;
  s := set_of(l);
  r := trk[t].core;

  -- transactional request from a dead transaction
  if trk[t].op = OP_TRU & !live then
    drop_read(t);
    send_rsp(r, l, false, false);
    free_trk(t);
    return;
  end;

  if replay_needed(t, victim) then
    drop_read(t);
    trk[t].st := T_PARKED;
    return;
  end;

  -- writer flag of a live transaction against a non-transactional access
  if hit(l) then
    w := find_way(l);
    if dir[s][w].spec_wr & live & r != TX_CORE then
      abort_tx_core();
      dir[s][w].spec_wr := false;
      dir[s][w].holder[TX_CORE] := false;
      if !exists c : Core do dir[s][w].holder[c] end then
        undefine dir[s][w];
        dir[s][w].valid := false;
      end;
    end;
  end;

  -- write-backs
  if trk[t].op = OP_WB then
    if hit(l) then
      w := find_way(l);
      if dir[s][w].excl & dir[s][w].holder[r] then
        undefine dir[s][w];
        dir[s][w].valid := false;
        trk[t].way := w;
        trk[t].st := T_WAIT_WD;
        send_rsp(r, l, true, true);
        return;
      end;
      dir[s][w].holder[r] := false;
      if !exists c : Core do dir[s][w].holder[c] end then
        undefine dir[s][w];
        dir[s][w].valid := false;
      end;
    end;
    send_rsp(r, l, false, true);
    free_trk(t);
    return;
  end;

  -- reads
  for c : Core do
    trk[t].wait[c] := SW_NONE;
  end;
  trk[t].fwd := false;
  trk[t].need_dat := true;
  trk[t].need_ack := true;
  trk[t].ack_seen := false;
  if hit(l) then
    w := find_way(l);
  else
    w := victim;
    if dir[s][w].valid then
      evict_victim(s, w, live);
    end;
    dir[s][w].valid := true;
    dir[s][w].line := l;
    dir[s][w].excl := true;
    for c : Core do
      dir[s][w].holder[c] := false;
    end;
    dir[s][w].spec_wr := false;
  end;
  trk[t].way := w;

  alias e : dir[s][w] do
  if !exists c : Core do c != r & e.holder[c] end then
    for c : Core do
      e.holder[c] := (c = r);
    end;
    e.excl := true;
    trk[t].grant := C_E;
  elsif trk[t].op = OP_RS & !e.excl then
    e.holder[r] := true;
    trk[t].grant := C_S;
  elsif trk[t].op = OP_RS then
    o := owner_of(s, w);
    send_snp(o, l, SNP_FWD_SHARED, r, false, t);
    trk[t].wait[o] := SW_RESP;
    e.holder[r] := true;
    e.excl := false;
    trk[t].grant := C_S;
  else
    for c : Core do
      if c != r & e.holder[c] then
        if e.excl then
          send_snp(c, l, SNP_FWD_UNIQUE, r, false, t);
        else
          send_snp(c, l, SNP_INV, r, false, t);
        end;
        trk[t].wait[c] := SW_RESP;
      end;
    end;
    for c : Core do
      e.holder[c] := (c = r);
    end;
    e.excl := true;
    trk[t].grant := C_E;
  end;
  e.spec_wr := (trk[t].op = OP_TRU);
  end;
  trk[t].st := T_SNOOP;
end;

-- ============================================================================
-- Pipeline: D0 choice
-- ============================================================================
function set_free(s : SetId) : boolean;
begin
  return (forall i : StageId do !pipe[i].valid | pipe[i].set != s end) &
         !(pipe[3].valid & bank_of(pipe[3].set) = bank_of(s));
end;

function stale_set(s : SetId) : boolean;
begin
  return !tx_current() &
         exists w : Way do dir[s][w].valid & dir[s][w].spec_wr end;
end;

function scrub_set() : SetId;
begin
  for s : SetId do
    if stale_set(s) & set_free(s) then
      return s;
    end;
  end;
  return 0;
end;

function pick_ok(p : Pick) : boolean;
begin
  if p < TRACKERS then
    return trk[p].st = T_READY & set_free(set_of(trk[p].line));
  elsif p = TRACKERS then
    return evq.valid & set_free(set_of(evq.line));
  elsif p = TRACKERS + 1 then
    return exists s : SetId do stale_set(s) & set_free(s) end;
  end;
  return true;
end;

-- D0 takes any candidate it can, in any order; only a cycle with no
-- candidate issues nothing.
function pick_allowed(p : Pick) : boolean;
begin
  if p = TRACKERS + 2 then
    return forall q : Pick do q = TRACKERS + 2 | !pick_ok(q) end;
  end;
  return pick_ok(p);
end;

function victim_allowed(v : Way) : boolean;
begin
  return v = 0 |
         (pipe[3].valid & pipe[3].kind = K_TRK &
          trk[pipe[3].trk].op != OP_WB & !hit(pipe[3].line));
end;

-- The victim is an invalid way if there is one, else an unlocked way.
function choose_victim(s : SetId; v : Way) : Way;
begin
  for w : Way do
    if !dir[s][w].valid then
      return w;
    end;
  end;
  if !locked(s, v) then
    return v;
  end;
  for w : Way do
    if !locked(s, w) then
      return w;
    end;
  end;
  return v;
end;

-- ============================================================================
-- Rule: one clock cycle of the pipeline
-- ============================================================================
ruleset p : Pick; v : Way do
  rule "clock"
    pick_allowed(p) & victim_allowed(v) &
    (p != TRACKERS + 2 | pipe[1].valid | pipe[2].valid | pipe[3].valid)
  ==>
  var
    s : SetId;
    scrub : SetId;
  begin
    scrub := scrub_set();

    -- D3: write the row read in D1
    if pipe[3].valid then
      s := pipe[3].set;
      assert gen[s] = pipe[3].gen "row written after another lookup wrote it";
      clean_row(s, pipe[3].live, pipe[3].dead);
      if pipe[3].kind = K_TRK then
        d3_tracker(pipe[3].trk, choose_victim(s, v), pipe[3].live,
                   pipe[3].dead);
      elsif pipe[3].kind = K_EVQ then
        for w : Way do
          if dir[s][w].valid & dir[s][w].line = pipe[3].line &
             dir[s][w].holder[pipe[3].core] then
            dir[s][w].holder[pipe[3].core] := false;
            if !exists c : Core do dir[s][w].holder[c] end then
              undefine dir[s][w];
              dir[s][w].valid := false;
            end;
          end;
        end;
        send_rsp(pipe[3].core, pipe[3].line, false, true);
      end;
      gen[s] := !gen[s];
    end;

    -- advance
    pipe[3] := pipe[2];
    pipe[2] := pipe[1];
    undefine pipe[1];
    pipe[1].valid := false;

    -- D0 issue, D1 reads the row and the live map
    if p < TRACKERS then
      trk[p].st := T_PIPE;
      pipe[1].valid := true;
      pipe[1].kind := K_TRK;
      pipe[1].trk := p;
      pipe[1].line := trk[p].line;
      pipe[1].set := set_of(trk[p].line);
    elsif p = TRACKERS then
      pipe[1].valid := true;
      pipe[1].kind := K_EVQ;
      pipe[1].core := evq.core;
      pipe[1].line := evq.line;
      pipe[1].set := set_of(evq.line);
      undefine evq;
      evq.valid := false;
    elsif p = TRACKERS + 1 then
      pipe[1].valid := true;
      pipe[1].kind := K_SCRUB;
      pipe[1].set := scrub;
    end;
    if pipe[1].valid then
      pipe[1].gen := gen[pipe[1].set];
      pipe[1].live := (eng = E_ACTIVE);
      pipe[1].dead := eng = E_ABORTING |
                      (eng = E_IDLE & !isundefined(last_ok) & !last_ok);
      pipe[1].window := false;
    end;
  end;
end;

-- ============================================================================
-- Home: snoop responses
-- ============================================================================

-- SnpResp and its SnpData reach the home in the step that the core answers;
-- the message model covers their reordering.
procedure home_snoop_response(c : Core; l : Line; from_evb : boolean; id : Trk;
                              fwd : boolean; dirty : boolean; v : Version);
begin
  if dirty then
    push_write(l, v);
  end;
  if from_evb then
    assert !fwd "back-invalidation forwarded";
    for e : EvbId do
      if evb[e].valid & evb[e].line = l then
        assert evb[e].wait[c] = SW_RESP "SnpResp not expected";
        evb[e].wait[c] := SW_NONE;
      end;
    end;
  else
    assert trk[id].st = T_SNOOP & trk[id].line = l "SnpResp with no tracker";
    assert trk[id].wait[c] = SW_RESP "SnpResp not expected";
    if fwd then
      trk[id].fwd := true;
    end;
    trk[id].wait[c] := SW_NONE;
  end;
end;

-- ============================================================================
-- Rules: cores
-- ============================================================================
ruleset c : Core; l : Line do

  rule "core ReadShared"
    isundefined(cache[c][l].pend) & cache[c][l].st = C_I &
    (c != TX_CORE | ctx = X_IDLE) &
    pend_count(c) < MAX_PEND &
    budget[c] > 0
  ==>
  begin
    budget[c] := budget[c] - 1;
    cache[c][l].pend := OP_RS;
    req[c][l] := OP_RS;
  end;

  rule "core ReadUnique"
    PLAIN_RU = 1 & isundefined(cache[c][l].pend) & cache[c][l].st = C_I &
    (c != TX_CORE | ctx = X_IDLE) &
    pend_count(c) < MAX_PEND &
    budget[c] > 0
  ==>
  begin
    budget[c] := budget[c] - 1;
    cache[c][l].pend := OP_RU;
    req[c][l] := OP_RU;
  end;

  rule "core TxReadUnique"
    c = TX_CORE & ctx = X_ACTIVE & isundefined(cache[c][l].pend) &
    cache[c][l].st = C_I &
    forall m : Line do !cache[c][m].spec & isundefined(cache[c][m].pend) end &
    budget[c] > 0
  ==>
  begin
    budget[c] := budget[c] - 1;
    cache[c][l].pend := OP_TRU;
    req[c][l] := OP_TRU;
  end;

  rule "core WriteBack"
    isundefined(cache[c][l].pend) & cache[c][l].st = C_M & !cache[c][l].spec &
    pend_count(c) < MAX_PEND &
    budget[c] > 0
  ==>
  begin
    budget[c] := budget[c] - 1;
    cache[c][l].pend := OP_WB;
    req[c][l] := OP_WB;
  end;

  rule "core Evict"
    isundefined(cache[c][l].pend) & !cache[c][l].spec &
    (cache[c][l].st = C_S | cache[c][l].st = C_E) &
    pend_count(c) < MAX_PEND &
    budget[c] > 0
  ==>
  begin
    budget[c] := budget[c] - 1;
    cache[c][l].pend := OP_EVICT;
    cache[c][l].st := C_I;
    undefine cache[c][l].ver;
    req[c][l] := OP_EVICT;
  end;

  rule "core store"
    c = STORE_CORE & isundefined(cache[c][l].pend) & !cache[c][l].spec &
    (cache[c][l].st = C_E | cache[c][l].st = C_M) &
    (c != TX_CORE | ctx = X_IDLE)
  ==>
  begin
    cache[c][l].st := C_M;
    cache[c][l].ver := next_ver(cache[c][l].ver);
    golden[l] := cache[c][l].ver;
  end;

  -- A core that has sent Commit holds snoops to its speculative line.
  rule "core receives snoop"
    !isundefined(snp[c][l].op) &
    !(c = TX_CORE & cache[c][l].spec & ctx = X_COMMIT_WAIT)
  ==>
  var
    m : SnpMsg;
    dirty : boolean;
    fwd : boolean;
  begin
    m := snp[c][l];
    undefine snp[c][l];
    alias cl : cache[c][l] do
    assert !cl.spec "snoop to a live speculative writer";
    dirty := (cl.st = C_M);
    fwd := false;
    if cl.st = C_S & m.op != SNP_INV then
      error "forward snoop to a shared copy";
    end;
    if cl.st != C_I & m.op != SNP_INV then
      fwd := true;
      if m.op = SNP_FWD_SHARED then
        send_dat(m.rq, l, cl.ver, C_S);
      else
        send_dat(m.rq, l, cl.ver, C_E);
      end;
    end;
    home_snoop_response(c, l, m.evb, m.id, fwd, dirty, cl.ver);
    if m.op = SNP_FWD_SHARED & cl.st != C_I then
      cl.st := C_S;
    else
      cl.st := C_I;
      undefine cl.ver;
    end;
    end;
  end;

end;

procedure drop_spec();
begin
  for l : Line do
    if cache[TX_CORE][l].spec then
      undefine cache[TX_CORE][l];
      cache[TX_CORE][l].st := C_I;
      cache[TX_CORE][l].spec := false;
    end;
  end;
end;

-- TxBegin is held while a stale writer flag is left in the array.
rule "core TxBegin"
  TX_ON = 1 & ctx = X_IDLE & eng = E_IDLE & !abtack &
  forall s : SetId do !stale_set(s) end
==>
begin
  ctx := X_ACTIVE;
  eng := E_ACTIVE;
  undefine last_ok;
end;

rule "core Commit"
  ctx = X_ACTIVE & !commit &
  forall l : Line do isundefined(cache[TX_CORE][l].pend) end
==>
begin
  ctx := X_COMMIT_WAIT;
  commit := true;
end;

rule "core receives Commit answer"
  !isundefined(commit_ans)
==>
begin
  assert ctx = X_COMMIT_WAIT "Commit answer with no Commit";
  if commit_ans then
    for l : Line do
      if cache[TX_CORE][l].spec then
        cache[TX_CORE][l].spec := false;
        cache[TX_CORE][l].st := C_M;
      end;
    end;
  else
    drop_spec();
  end;
  undefine commit_ans;
  ctx := X_IDLE;
end;

rule "core receives Abort"
  abort
==>
begin
  abort := false;
  if ctx != X_IDLE then
    drop_spec();
  end;
  if ctx = X_ACTIVE then
    ctx := X_IDLE;
  end;
  assert !abtack "second AbortAck";
  abtack := true;
end;

-- ============================================================================
-- Rules: home
-- ============================================================================
ruleset c : Core; l : Line do

  rule "home takes request"
    !isundefined(req[c][l]) &
    ((req[c][l] = OP_EVICT & !evq.valid) |
     (req[c][l] != OP_EVICT &
      exists t : Trk do trk[t].st = T_FREE & !trk[t].stale end))
  ==>
  var
    t : Trk;
    found : boolean;
  begin
    if req[c][l] = OP_EVICT then
      evq.valid := true;
      evq.core := c;
      evq.line := l;
    else
      found := false;
      for u : Trk do
        if !found & trk[u].st = T_FREE & !trk[u].stale then
          t := u;
          found := true;
        end;
      end;
      trk[t].core := c;
      trk[t].line := l;
      trk[t].op := req[c][l];
      for u : Trk do
        older[u][t] := (trk[u].st != T_FREE);
      end;
      if line_busy(l, t) then
        trk[t].st := T_PARKED;
      else
        trk[t].st := T_READY;
        launch_read(t);
      end;
    end;
    undefine req[c][l];
  end;

  -- A CompAck can overtake the forwarding owner's SnpResp.
  rule "home receives CompAck"
    ack[c][l]
  ==>
  var
    found : boolean;
  begin
    ack[c][l] := false;
    found := false;
    for a : AckId do
      if acktab[a].valid & acktab[a].core = c & acktab[a].line = l then
        undefine acktab[a];
        acktab[a].valid := false;
        found := true;
      end;
    end;
    for t : Trk do
      if !found & (trk[t].st = T_SNOOP | trk[t].st = T_WAIT_ACK_SLOT) &
         trk[t].core = c & trk[t].line = l & trk[t].need_ack &
         !trk[t].ack_seen then
        trk[t].ack_seen := true;
        found := true;
        if trk[t].st = T_WAIT_ACK_SLOT then
          free_trk(t);
        end;
      end;
    end;
    assert found "CompAck with no matching entry";
  end;

end;

ruleset t : Trk do

  rule "tracker wakes"
    trk[t].st = T_PARKED & !line_busy(trk[t].line, t)
  ==>
  begin
    trk[t].st := T_READY;
    launch_read(t);
  end;

  -- The memory port holds a read while a write to its line is queued. A
  -- tracker issues no read while a dropped read of its own is still to
  -- return, so one discard flag per tracker is enough.
  rule "memory accepts read"
    trk[t].rd = R_QUEUED & !trk[t].stale & wbn[trk[t].line] = 0
  ==>
  begin
    trk[t].rd := R_ISSUED;
    trk[t].rd_ver := mem[trk[t].line];
  end;

  -- Returns under one ARID come back in order, so a dropped read is first.
  rule "memory returns read"
    trk[t].stale | trk[t].rd = R_ISSUED
  ==>
  begin
    if trk[t].stale then
      trk[t].stale := false;
    else
      trk[t].rd := R_DONE;
    end;
  end;

  rule "tracker completes"
    trk[t].st = T_SNOOP &
    (forall c : Core do trk[t].wait[c] = SW_NONE end) &
    (trk[t].fwd | trk[t].rd = R_DONE)
  ==>
  begin
    if trk[t].fwd then
      drop_read(t);
    else
      send_dat(trk[t].core, trk[t].line, trk[t].rd_ver, trk[t].grant);
    end;
    if trk[t].ack_seen then
      free_trk(t);
    elsif ack_free() then
      for a : AckId do
        if !acktab[a].valid & trk[t].st = T_SNOOP then
          acktab[a].valid := true;
          acktab[a].core := trk[t].core;
          acktab[a].line := trk[t].line;
          acktab[a].way := trk[t].way;
          free_trk(t);
        end;
      end;
    else
      trk[t].st := T_WAIT_ACK_SLOT;
      undefine trk[t].rd_ver;
      trk[t].rd := R_NONE;
      undefine trk[t].wait;
      undefine trk[t].fwd;
      undefine trk[t].grant;
    end;
  end;

  rule "tracker takes ack slot"
    trk[t].st = T_WAIT_ACK_SLOT & ack_free()
  ==>
  var
    done : boolean;
  begin
    done := false;
    for a : AckId do
      if !done & !acktab[a].valid then
        acktab[a].valid := true;
        acktab[a].core := trk[t].core;
        acktab[a].line := trk[t].line;
        acktab[a].way := trk[t].way;
        done := true;
      end;
    end;
    free_trk(t);
  end;

end;

ruleset e : EvbId do
  rule "eviction entry ends"
    evb[e].valid & forall c : Core do evb[e].wait[c] = SW_NONE end
  ==>
  begin
    undefine evb[e];
    evb[e].valid := false;
  end;
end;

ruleset l : Line do
  rule "memory completes write"
    wbn[l] > 0
  ==>
  begin
    mem[l] := wbq[l][0];
    for i : WbSlot do
      if i + 1 < wbn[l] then
        wbq[l][i] := wbq[l][i + 1];
      end;
    end;
    undefine wbq[l][wbn[l] - 1];
    wbn[l] := wbn[l] - 1;
  end;
end;

-- ============================================================================
-- Rules: abort and commit engine
-- ============================================================================

-- The Commit waits until every lookup that read the live map before it
-- arrived has left D3.
rule "engine receives Commit"
  commit
==>
begin
  commit := false;
  if eng = E_ACTIVE then
    eng := E_COMMITTING;
    for i : StageId do
      if pipe[i].valid then
        pipe[i].window := true;
      end;
    end;
  else
    assert isundefined(commit_ans) "second Commit answer";
    commit_ans := false;
  end;
end;

rule "Commit takes effect"
  eng = E_COMMITTING &
  forall i : StageId do !pipe[i].valid | !pipe[i].window end
==>
begin
  for l : Line do
    if cache[TX_CORE][l].spec then
      golden[l] := cache[TX_CORE][l].ver;
    end;
  end;
  eng := E_IDLE;
  last_ok := true;
  assert isundefined(commit_ans) "second Commit answer";
  commit_ans := true;
end;

rule "engine receives AbortAck"
  abtack
==>
begin
  abtack := false;
  assert eng = E_ABORTING "AbortAck with no abort";
  eng := E_IDLE;
end;

-- ============================================================================
-- Quiescence
-- ============================================================================
function drained() : boolean;
begin
  return (forall t : Trk do trk[t].st = T_FREE end) &
         (forall a : AckId do !acktab[a].valid end) &
         (forall e : EvbId do !evb[e].valid end) &
         (forall i : StageId do !pipe[i].valid end) &
         !evq.valid & !abort & !abtack & !commit & isundefined(commit_ans) &
         ctx = X_IDLE & eng = E_IDLE &
         forall c : Core do forall l : Line do
           isundefined(cache[c][l].pend) & isundefined(snp[c][l].op) &
           !ack[c][l]
         end end;
end;

-- Each core has a budget of requests (REQ_BUDGET for core 0, REQ_BUDGET1
-- for core 1), so a drained state is a normal end; this rule keeps it from
-- counting as a deadlock.
rule "all requests done"
  drained()
==>
begin
end;

-- ============================================================================
-- Start state
-- ============================================================================
startstate "reset"
begin
  for s : SetId do
    for w : Way do
      undefine dir[s][w];
      dir[s][w].valid := false;
    end;
    gen[s] := false;
  end;
  for t : Trk do
    undefine trk[t];
    trk[t].st := T_FREE;
    trk[t].rd := R_NONE;
    trk[t].stale := false;
    for u : Trk do
      older[t][u] := false;
    end;
  end;
  for e : EvbId do
    undefine evb[e];
    evb[e].valid := false;
  end;
  for a : AckId do
    undefine acktab[a];
    acktab[a].valid := false;
  end;
  undefine evq;
  evq.valid := false;
  for i : StageId do
    undefine pipe[i];
    pipe[i].valid := false;
  end;
  for l : Line do
    mem[l] := 0;
    golden[l] := 0;
    undefine wbq[l];
    wbn[l] := 0;
  end;
  eng := E_IDLE;
  undefine last_ok;
  undefine req;
  undefine snp;
  for c : Core do
    for l : Line do
      ack[c][l] := false;
      undefine cache[c][l];
      cache[c][l].st := C_I;
      cache[c][l].spec := false;
    end;
  end;
  commit := false;
  undefine commit_ans;
  abort := false;
  abtack := false;
  ctx := X_IDLE;
  budget[0] := REQ_BUDGET;
  budget[1] := REQ_BUDGET1;
end;

-- ============================================================================
-- Invariants
-- ============================================================================
function dead_copy(c : Core; l : Line) : boolean;
begin
  return c = TX_CORE & cache[c][l].spec & !tx_current() &
         !isundefined(last_ok) & !last_ok;
end;

function leaving(c : Core; l : Line) : boolean;
begin
  return !isundefined(cache[c][l].pend) & cache[c][l].pend = OP_WB;
end;

function counted(c : Core; l : Line) : boolean;
begin
  return cache[c][l].st != C_I & !dead_copy(c, l) & !leaving(c, l);
end;

invariant "snoop filter covers every cached copy"
  forall c : Core do forall l : Line do
    counted(c, l) -> (named(c, l) | !isundefined(snp[c][l].op))
  end end;

invariant "single writer or many readers"
  forall c : Core do forall l : Line do
    (counted(c, l) & (cache[c][l].st = C_E | cache[c][l].st = C_M)) ->
    forall d : Core do d = c | !counted(d, l) end
  end end;

invariant "every committed copy holds the newest version"
  forall c : Core do forall l : Line do
    (counted(c, l) & !cache[c][l].spec) -> cache[c][l].ver = golden[l]
  end end;

invariant "one directory entry per line"
  forall s : SetId do forall a : Way do forall b : Way do
    (a != b & dir[s][a].valid & dir[s][b].valid) ->
    dir[s][a].line != dir[s][b].line
  end end end;

invariant "a line is never both in the directory and the eviction buffer"
  forall l : Line do !(hit(l) & in_evb(l)) end;

liveness "the pipeline can always drain"
  drained();
