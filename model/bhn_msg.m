-- ============================================================================
-- bhn_msg.m : message model of the home node protocol
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
const
  MODE       : 1;
  POLICIES   : 3;
  TICKS      : 1;
  NUM_CORES  : 2;
  NUM_LINES  : 1;
  NUM_VALUES : 3;
  MAX_PEND   : 2;
  SELF_ABORT_ON : 1;
  SPEC_PTRS  : 1;
  STAMP_MOD  : 4;
  STAMP_HALF : 2;
  NUM_EPOCHS : 4;
  NOW        : 0;
  ATOMIC_ON  : 0;
  DMA_ON     : 0;

type
  Core      : 0..NUM_CORES-1;
  Line      : scalarset(NUM_LINES);
  Value     : 0..NUM_VALUES-1;
  Stamp     : 0..STAMP_MOD-1;
  Epoch     : 0..NUM_EPOCHS-1;
  PtrIndex  : 0..SPEC_PTRS-1;

  Policy     : enum { REQUESTER_WINS, OLDER_WINS };
  CacheState : enum { C_I, C_S, C_E, C_M };
  DirState   : enum { D_I, D_S, D_E };
  ReqOp      : enum { READ_SHARED, READ_UNIQUE, UPGRADE, WRITE_BACK,
                      WRITE_CLEAN, EVICT, TX_READ_SHARED, TX_READ_UNIQUE,
                      TX_REG_READ, TX_REG_WRITE, ATOMIC, DMA_READ,
                      DMA_WRITE_FULL, DMA_WRITE_PART };
  CtlOp      : enum { TX_BEGIN, COMMIT, SELF_ABORT };
  SnpOp      : enum { SNP_INV, SNP_FWD_SHARED, SNP_FWD_UNIQUE };
  Outcome    : enum { OUT_COMMITTED, OUT_ABORTED };
  CoreTx     : enum { TX_IDLE, TX_BEGIN_WAIT, TX_ACTIVE, TX_COMMIT_WAIT,
                      TX_ABORT_WAIT };
  HomeTx     : enum { H_IDLE, H_ACTIVE, H_ABORTING };
  SnpWait    : enum { SW_NONE, SW_RESP, SW_DATA, SW_DATA_FIRST };
  AbortRx    : enum { AR_NONE, AR_ATOMIC, AR_OTHER };

  -- --------------------------------------------------------------------------
  -- Messages, one slot per core and line (or per core for transaction control)
  -- --------------------------------------------------------------------------
  ReqMsg : record
    op    : ReqOp;
    epoch : Epoch;
  end;

  CtlMsg : record
    op    : CtlOp;
    epoch : Epoch;
    stamp : Stamp;
  end;

  CtlRsp : record
    ok    : boolean;
    epoch : Epoch;
  end;

  RspMsg : record
    dbid : boolean;
    ok   : boolean;
  end;

  SnpMsg : record
    op : SnpOp;
    rq : Core;
  end;

  SnpRsp : record
    st    : CacheState;
    fwd   : boolean;
    dirty : boolean;
  end;

  DatMsg : record
    val   : Value;
    grant : CacheState;
  end;

  -- DMA requests and answers, one slot per line: the written value of a
  -- full write, the read data of a read
  DmaMsg : record
    op  : ReqOp;
    val : Value;
  end;

  Channels : record
    req     : array [Core] of array [Line] of ReqMsg;
    rsp     : array [Core] of array [Line] of RspMsg;
    dat     : array [Core] of array [Line] of DatMsg;
    snp     : array [Core] of array [Line] of SnpMsg;
    snprsp  : array [Core] of array [Line] of SnpRsp;
    ack     : array [Core] of array [Line] of boolean;
    wdata   : array [Core] of array [Line] of Value;
    sdata   : array [Core] of array [Line] of Value;
    ctl     : array [Core] of CtlMsg;
    ctlrsp  : array [Core] of CtlRsp;
    abort   : array [Core] of Epoch;
    abort_atomic : array [Core] of boolean;
    abtack  : array [Core] of boolean;
    dmareq  : array [Line] of DmaMsg;
    dmarsp  : array [Line] of DmaMsg;
  end;

  -- --------------------------------------------------------------------------
  -- Home node
  -- --------------------------------------------------------------------------
  SpecPtr : record
    valid : boolean;
    core  : Core;
    rd    : boolean;
    epoch : Epoch;
  end;

  DirEntry : record
    st      : DirState;
    holder  : array [Core] of boolean;
    ptr     : array [PtrIndex] of SpecPtr;
    spec_wr : boolean;
    ovf     : boolean;
  end;

  Tracker : record
    busy      : boolean;
    rq        : Core;
    op        : ReqOp;
    wait      : array [Core] of SnpWait;
    fwd_done  : boolean;
    need_data : boolean;
    grant     : CacheState;
    send_comp : boolean;
    wait_wr   : boolean;
    need_ack  : boolean;
    ack_seen  : boolean;
    dma       : boolean;
    dma_val   : Value;
    dbid_sent : boolean;
    opnd_in   : boolean;
  end;

  AckEntry : record
    valid : boolean;
    core  : Core;
  end;

  TxRecord : record
    st    : HomeTx;
    stamp : Stamp;
  end;

  -- --------------------------------------------------------------------------
  -- Cores
  -- --------------------------------------------------------------------------
  CacheLine : record
    st       : CacheState;
    val      : Value;
    pend     : ReqOp;
    spec_rd  : boolean;
    spec_wr  : boolean;
    read_val : Value;
    base_val : Value;
  end;

  CoreTxState : record
    st        : CoreTx;
    epoch     : Epoch;
    stamp     : Stamp;
    home_ans  : Outcome;
    other_ans : Outcome;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  policy  : Policy;
  net     : Channels;
  dir     : array [Line] of DirEntry;
  mem     : array [Line] of Value;
  trk     : array [Line] of Tracker;
  acktab  : array [Line] of AckEntry;
  htx     : array [Core] of TxRecord;
  hepoch  : array [Core] of Epoch;
  outcome : array [Core] of array [Epoch] of Outcome;
  cache   : array [Core] of array [Line] of CacheLine;
  ctx     : array [Core] of CoreTxState;
  golden  : array [Line] of Value;
  older   : array [Core] of array [Core] of boolean;
  dmapend : array [Line] of ReqOp;
  -- What a core has seen of its current or last transaction's end: the cause
  -- of the home's Abort, and whether an atomic was answered Comp FAIL
  abort_rx   : array [Core] of AbortRx;
  atomic_failed : array [Core] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================
function next_value(v : Value) : Value;
begin
  return (v + 1) % NUM_VALUES;
end;

function live(c : Core; e : Epoch) : boolean;
begin
  return htx[c].st = H_ACTIVE & hepoch[c] = e;
end;

function tx_op(op : ReqOp) : boolean;
begin
  return op = TX_READ_SHARED | op = TX_READ_UNIQUE | op = TX_REG_READ |
         op = TX_REG_WRITE;
end;

function write_op(op : ReqOp) : boolean;
begin
  return op = READ_UNIQUE | op = UPGRADE | op = TX_READ_UNIQUE |
         op = TX_REG_WRITE | op = ATOMIC;
end;

-- Timestamp a is older than b when b - a, taken modulo the stamp range, lies
-- in the lower half; equal stamps are ordered by core number.
function stamp_older(a : Core; b : Core) : boolean;
var
  diff : 0..STAMP_MOD-1;
begin
  diff := (htx[b].stamp + STAMP_MOD - htx[a].stamp) % STAMP_MOD;
  if diff = 0 then
    return a < b;
  end;
  return diff < STAMP_HALF;
end;

function holder_count(l : Line) : 0..NUM_CORES;
var
  n : 0..NUM_CORES;
begin
  n := 0;
  for c : Core do
    if dir[l].holder[c] then
      n := n + 1;
    end;
  end;
  return n;
end;

function names_other(l : Line; r : Core) : boolean;
begin
  return exists c : Core do c != r & dir[l].holder[c] end;
end;

function owner(l : Line) : Core;
begin
  for c : Core do
    if dir[l].holder[c] then
      return c;
    end;
  end;
  error "owner of an empty entry";
  return 0;
end;

function stamp_live(c : Core) : boolean;
begin
  return ctx[c].st != TX_IDLE;
end;

-- POLICIES: 1 requester-wins, 2 older-wins, 3 both. TICKS: 1 lets the
-- timestamp clock run.
-- Modes: 0 plain coherence, 1 both cores transactional, 2 core 0 plain and
-- core 1 transactional.
function plain_core(c : Core) : boolean;
begin
  return MODE = 0 | (MODE = 2 & c = 0);
end;

function tx_core(c : Core) : boolean;
begin
  return MODE = 1 | (MODE = 2 & c = 1);
end;

function core_pending(c : Core) : boolean;
begin
  return exists l : Line do !isundefined(cache[c][l].pend) end;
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

-- ============================================================================
-- Message sends
-- ============================================================================
procedure send_rsp(c : Core; l : Line; dbid : boolean; ok : boolean);
begin
  assert isundefined(net.rsp[c][l].ok) "second completion to one request";
  net.rsp[c][l].dbid := dbid;
  net.rsp[c][l].ok := ok;
end;

procedure send_dat(c : Core; l : Line; v : Value; g : CacheState);
begin
  assert isundefined(net.dat[c][l].val) "second CompData to one request";
  net.dat[c][l].val := v;
  net.dat[c][l].grant := g;
end;

procedure send_snp(c : Core; l : Line; op : SnpOp; rq : Core);
begin
  assert isundefined(net.snp[c][l].op) "second snoop to one core and line";
  net.snp[c][l].op := op;
  net.snp[c][l].rq := rq;
end;

procedure send_snprsp(c : Core; l : Line; st : CacheState; fwd : boolean;
                      dirty : boolean);
begin
  assert isundefined(net.snprsp[c][l].st) "second SnpResp";
  net.snprsp[c][l].st := st;
  net.snprsp[c][l].fwd := fwd;
  net.snprsp[c][l].dirty := dirty;
end;

procedure send_ack(c : Core; l : Line);
begin
  assert !net.ack[c][l] "second CompAck in flight";
  net.ack[c][l] := true;
end;

procedure send_abort(c : Core; e : Epoch; atomic : boolean);
begin
  assert isundefined(net.abort[c]) "second Abort in flight";
  net.abort[c] := e;
  net.abort_atomic[c] := atomic;
end;

procedure send_ctlrsp(c : Core; ok : boolean; e : Epoch);
begin
  assert isundefined(net.ctlrsp[c].ok) "second control answer";
  net.ctlrsp[c].ok := ok;
  net.ctlrsp[c].epoch := e;
end;

-- ============================================================================
-- Epoch advance
-- ============================================================================

-- The home epoch of every core is kept at zero and every stored epoch of that
-- core moves back by one instead. Only equality between epochs is used, so
-- aliasing behaves exactly as with a free-running 2-bit counter.
function prev_epoch(e : Epoch) : Epoch;
begin
  return (e + NUM_EPOCHS - 1) % NUM_EPOCHS;
end;

procedure advance_epoch(c : Core);
var
  saved : array [Epoch] of Outcome;
begin
  saved := outcome[c];
  undefine outcome[c];
  for e : Epoch do
    if !isundefined(saved[e]) then
      outcome[c][prev_epoch(e)] := saved[e];
    end;
  end;
  for l : Line do
    for p : PtrIndex do
      if dir[l].ptr[p].valid & dir[l].ptr[p].core = c then
        dir[l].ptr[p].epoch := prev_epoch(dir[l].ptr[p].epoch);
      end;
    end;
    if !isundefined(net.req[c][l].epoch) then
      net.req[c][l].epoch := prev_epoch(net.req[c][l].epoch);
    end;
  end;
  if !isundefined(ctx[c].epoch) then
    ctx[c].epoch := prev_epoch(ctx[c].epoch);
  end;
  if !isundefined(net.ctl[c].epoch) then
    net.ctl[c].epoch := prev_epoch(net.ctl[c].epoch);
  end;
  if !isundefined(net.ctlrsp[c].epoch) then
    net.ctlrsp[c].epoch := prev_epoch(net.ctlrsp[c].epoch);
  end;
  if !isundefined(net.abort[c]) then
    net.abort[c] := prev_epoch(net.abort[c]);
  end;
end;

-- ============================================================================
-- Home: transaction table
-- ============================================================================
procedure clear_order(c : Core);
begin
  for d : Core do
    older[c][d] := false;
    older[d][c] := false;
  end;
end;

-- The abort is decided here: the epoch advances, the dead epoch records its
-- outcome and the core waits for AbortAck. A later lookup already finds the
-- transaction ended, before the Abort reaches the core.
procedure home_abort(c : Core; atomic : boolean);
begin
  outcome[c][hepoch[c]] := OUT_ABORTED;
  send_abort(c, hepoch[c], atomic);
  advance_epoch(c);
  htx[c].st := H_ABORTING;
  undefine htx[c].stamp;
end;

-- An epoch outcome is kept only while a writer flag of that epoch is stored.
procedure forget_outcomes();
begin
  for c : Core do
    for e : Epoch do
      if !(exists l : Line do
             dir[l].spec_wr & dir[l].ptr[0].valid & dir[l].ptr[0].core = c &
             dir[l].ptr[0].epoch = e
           end) then
        undefine outcome[c][e];
      end;
    end;
  end;
end;

-- ============================================================================
-- Home: entry cleaning
-- ============================================================================
procedure set_single_owner(l : Line; c : Core);
begin
  for d : Core do
    dir[l].holder[d] := (d = c);
  end;
  dir[l].st := D_E;
  dir[l].ovf := false;
end;

procedure drop_holder(l : Line; c : Core);
begin
  dir[l].holder[c] := false;
  if holder_count(l) = 0 then
    dir[l].st := D_I;
    dir[l].ovf := false;
    dir[l].spec_wr := false;
    undefine dir[l].ptr;
    for p : PtrIndex do
      dir[l].ptr[p].valid := false;
    end;
  end;
end;

procedure clear_ptr(l : Line; p : PtrIndex);
begin
  undefine dir[l].ptr[p];
  dir[l].ptr[p].valid := false;
end;

-- Every entry is written with its stale bits cleared. A stale writer flag
-- follows the outcome of its epoch: committed keeps the owner, aborted drops
-- the owner's copy without a snoop.
procedure clean_entry(l : Line);
var
  c : Core;
begin
  for p : PtrIndex do
    if dir[l].ptr[p].valid then
      c := dir[l].ptr[p].core;
      if !live(c, dir[l].ptr[p].epoch) then
        if p = 0 & dir[l].spec_wr then
          dir[l].spec_wr := false;
          if outcome[c][dir[l].ptr[p].epoch] = OUT_ABORTED then
            clear_ptr(l, p);
            drop_holder(l, c);
          else
            clear_ptr(l, p);
          end;
        else
          clear_ptr(l, p);
        end;
      end;
    end;
  end;
end;

procedure add_reader(l : Line; c : Core);
var
  done : boolean;
begin
  done := false;
  for p : PtrIndex do
    if !done & dir[l].ptr[p].valid & dir[l].ptr[p].core = c then
      dir[l].ptr[p].rd := true;
      done := true;
    end;
  end;
  for p : PtrIndex do
    if !done & !dir[l].ptr[p].valid then
      dir[l].ptr[p].valid := true;
      dir[l].ptr[p].core := c;
      dir[l].ptr[p].rd := true;
      dir[l].ptr[p].epoch := hepoch[c];
      done := true;
    end;
  end;
  if !done then
    dir[l].ovf := true;
  end;
end;

-- The new single owner keeps its own live reader bit and takes pointer 0.
procedure make_owner(l : Line; c : Core; writer : boolean);
var
  was_reader : boolean;
begin
  -- under overflow an active sharer counts as a reader
  was_reader := (exists p : PtrIndex do
                   dir[l].ptr[p].valid & dir[l].ptr[p].core = c &
                   dir[l].ptr[p].rd & live(c, dir[l].ptr[p].epoch)
                 end) |
                (dir[l].ovf & dir[l].holder[c] & htx[c].st = H_ACTIVE);
  set_single_owner(l, c);
  for p : PtrIndex do
    clear_ptr(l, p);
  end;
  dir[l].spec_wr := writer;
  if writer | was_reader then
    dir[l].ptr[0].valid := true;
    dir[l].ptr[0].core := c;
    dir[l].ptr[0].rd := was_reader;
    dir[l].ptr[0].epoch := hepoch[c];
  end;
end;

-- Far atomics and DMA writes leave the line I in every cache.
procedure clear_entry(l : Line);
begin
  for d : Core do
    dir[l].holder[d] := false;
  end;
  dir[l].st := D_I;
  dir[l].ovf := false;
  dir[l].spec_wr := false;
  for p : PtrIndex do
    clear_ptr(l, p);
  end;
end;

-- ============================================================================
-- Home: conflict detection
-- ============================================================================
function spec_reader(l : Line; d : Core) : boolean;
begin
  return (exists p : PtrIndex do
            dir[l].ptr[p].valid & dir[l].ptr[p].core = d & dir[l].ptr[p].rd &
            live(d, dir[l].ptr[p].epoch)
          end) |
         (dir[l].ovf & dir[l].holder[d] & htx[d].st = H_ACTIVE);
end;

function spec_writer(l : Line; d : Core) : boolean;
begin
  return dir[l].spec_wr & dir[l].ptr[0].valid & dir[l].ptr[0].core = d &
         live(d, dir[l].ptr[0].epoch);
end;

function conflicts(l : Line; r : Core; op : ReqOp; d : Core) : boolean;
begin
  if d = r then
    return false;
  end;
  if write_op(op) then
    return spec_reader(l, d) | spec_writer(l, d);
  end;
  return spec_writer(l, d);
end;

-- A DMA read invalidates an owner, so it also conflicts with an owner that
-- is a live speculative reader.
function dma_conflicts(l : Line; op : ReqOp; d : Core) : boolean;
begin
  if op = DMA_READ then
    return spec_writer(l, d) |
           (dir[l].st = D_E & dir[l].holder[d] & spec_reader(l, d));
  end;
  return spec_reader(l, d) | spec_writer(l, d);
end;

-- ============================================================================
-- Home: request lookup, decision and entry write
-- ============================================================================
procedure lookup(r : Core; l : Line; op : ReqOp; e : Epoch);
var
  any_conflict : boolean;
  requester_wins : boolean;
  o : Core;
begin
  -- transactional request from a dead transaction
  if tx_op(op) & !live(r, e) then
    send_rsp(r, l, false, false);
    return;
  end;

  -- a far atomic whose lookup finds its core's transaction ACTIVE aborts it
  -- (cause ATOMIC) and has no effect. After an abort by an earlier lookup it
  -- is performed below.
  if op = ATOMIC & htx[r].st = H_ACTIVE then
    home_abort(r, true);
    send_rsp(r, l, false, false);
    return;
  end;

  -- conflict decision on the live map
  any_conflict := exists d : Core do conflicts(l, r, op, d) end;
  if any_conflict then
    requester_wins := true;
    if tx_op(op) & policy = OLDER_WINS then
      requester_wins := forall d : Core do
                          !conflicts(l, r, op, d) | stamp_older(r, d)
                        end;
    end;
    if tx_op(op) & policy = OLDER_WINS then
      for d : Core do
        if conflicts(l, r, op, d) then
          if requester_wins then
            assert older[r][d] "older-wins: a younger requester won";
          end;
        end;
      end;
      if !requester_wins then
        assert exists d : Core do conflicts(l, r, op, d) & older[d][r] end
               "older-wins: requester lost to no older transaction";
      end;
    end;
    if requester_wins then
      for d : Core do
        if conflicts(l, r, op, d) then
          home_abort(d, false);
        end;
      end;
    else
      home_abort(r, false);
      send_rsp(r, l, false, false);
      return;
    end;
  end;

  -- stale bits die before the entry is used
  clean_entry(l);

  trk[l].rq := r;
  trk[l].op := op;
  trk[l].fwd_done := false;
  trk[l].need_data := false;
  trk[l].send_comp := false;
  trk[l].wait_wr := false;
  trk[l].need_ack := false;
  trk[l].ack_seen := false;
  trk[l].dma := false;
  trk[l].dbid_sent := false;
  trk[l].opnd_in := false;
  for d : Core do
    trk[l].wait[d] := SW_NONE;
  end;

  -- reads
  if op = READ_SHARED | op = TX_READ_SHARED then
    trk[l].busy := true;
    trk[l].need_data := true;
    trk[l].need_ack := true;
    if dir[l].st = D_I | !names_other(l, r) then
      make_owner(l, r, false);
      trk[l].grant := C_E;
    elsif dir[l].st = D_S then
      dir[l].holder[r] := true;
      trk[l].grant := C_S;
    else
      o := owner(l);
      send_snp(o, l, SNP_FWD_SHARED, r);
      trk[l].wait[o] := SW_RESP;
      dir[l].st := D_S;
      dir[l].holder[r] := true;
      if dir[l].ptr[0].valid & dir[l].ptr[0].core = o & !dir[l].ptr[0].rd then
        clear_ptr(l, 0);
      end;
      trk[l].grant := C_S;
    end;
    if op = TX_READ_SHARED then
      add_reader(l, r);
    end;

  elsif op = READ_UNIQUE | op = TX_READ_UNIQUE then
    trk[l].busy := true;
    trk[l].need_data := true;
    trk[l].need_ack := true;
    trk[l].grant := C_E;
    if dir[l].st = D_E & names_other(l, r) then
      o := owner(l);
      send_snp(o, l, SNP_FWD_UNIQUE, r);
      trk[l].wait[o] := SW_RESP;
    elsif dir[l].st = D_S then
      for d : Core do
        if d != r & dir[l].holder[d] then
          send_snp(d, l, SNP_INV, r);
          trk[l].wait[d] := SW_RESP;
        end;
      end;
    end;
    make_owner(l, r, op = TX_READ_UNIQUE);

  -- upgrades and registrations
  elsif op = UPGRADE | op = TX_REG_WRITE | op = TX_REG_READ then
    if dir[l].st = D_I | !dir[l].holder[r] then
      send_rsp(r, l, false, false);
      undefine trk[l];
      trk[l].busy := false;
      return;
    end;
    trk[l].busy := true;
    trk[l].send_comp := true;
    trk[l].need_ack := true;
    if op = TX_REG_READ then
      add_reader(l, r);
    else
      for d : Core do
        if d != r & dir[l].holder[d] then
          send_snp(d, l, SNP_INV, r);
          trk[l].wait[d] := SW_RESP;
        end;
      end;
      make_owner(l, r, op = TX_REG_WRITE);
    end;

  -- write-backs
  elsif op = WRITE_BACK | op = WRITE_CLEAN then
    if dir[l].st = D_E & dir[l].holder[r] then
      trk[l].busy := true;
      trk[l].wait_wr := true;
      send_rsp(r, l, true, true);
      if op = WRITE_BACK then
        drop_holder(l, r);
      end;
    else
      if op = WRITE_BACK & dir[l].holder[r] then
        drop_holder(l, r);
      end;
      send_rsp(r, l, false, true);
      undefine trk[l];
      trk[l].busy := false;
    end;

  -- far atomics: every holder is invalidated, the requester included
  elsif op = ATOMIC then
    trk[l].busy := true;
    for d : Core do
      if dir[l].holder[d] then
        send_snp(d, l, SNP_INV, r);
        trk[l].wait[d] := SW_RESP;
      end;
    end;
    clear_entry(l);

  else
    error "unexpected request class at lookup";
  end;
end;

-- DMA accesses always win conflicts (cause DMA). A read snoops only an owner
-- and leaves an S entry as it is; a write invalidates every holder.
procedure dma_lookup(l : Line; op : ReqOp; v : Value);
begin
  for d : Core do
    if dma_conflicts(l, op, d) then
      home_abort(d, false);
    end;
  end;
  clean_entry(l);

  trk[l].busy := true;
  trk[l].rq := 0;
  trk[l].op := op;
  trk[l].fwd_done := false;
  trk[l].need_data := false;
  trk[l].send_comp := false;
  trk[l].wait_wr := false;
  trk[l].need_ack := false;
  trk[l].ack_seen := false;
  trk[l].dma := true;
  trk[l].dbid_sent := false;
  trk[l].opnd_in := false;
  if op = DMA_WRITE_FULL then
    trk[l].dma_val := v;
  end;
  for d : Core do
    trk[l].wait[d] := SW_NONE;
  end;

  if op != DMA_READ | dir[l].st = D_E then
    for d : Core do
      if dir[l].holder[d] then
        send_snp(d, l, SNP_INV, 0);
        trk[l].wait[d] := SW_RESP;
      end;
    end;
    clear_entry(l);
  end;
end;

-- ============================================================================
-- Rules: cores issue requests
-- ============================================================================
ruleset c : Core; l : Line do

  rule "core ReadShared"
    pend_count(c) < MAX_PEND &
    plain_core(c) &
    ctx[c].st = TX_IDLE & isundefined(cache[c][l].pend) &
    cache[c][l].st = C_I
  ==>
  begin
    cache[c][l].pend := READ_SHARED;
    net.req[c][l].op := READ_SHARED;
  end;

  rule "core ReadUnique"
    pend_count(c) < MAX_PEND &
    plain_core(c) &
    ctx[c].st = TX_IDLE & isundefined(cache[c][l].pend) &
    cache[c][l].st = C_I
  ==>
  begin
    cache[c][l].pend := READ_UNIQUE;
    net.req[c][l].op := READ_UNIQUE;
  end;

  rule "core Upgrade"
    pend_count(c) < MAX_PEND &
    plain_core(c) &
    ctx[c].st = TX_IDLE & isundefined(cache[c][l].pend) &
    cache[c][l].st = C_S
  ==>
  begin
    cache[c][l].pend := UPGRADE;
    net.req[c][l].op := UPGRADE;
  end;

  rule "core WriteBack"
    pend_count(c) < MAX_PEND &
    plain_core(c) &
    ctx[c].st = TX_IDLE & isundefined(cache[c][l].pend) &
    cache[c][l].st = C_M
  ==>
  begin
    cache[c][l].pend := WRITE_BACK;
    net.req[c][l].op := WRITE_BACK;
  end;

  -- a dirty line is cleaned before its first speculative write
  rule "core WriteClean"
    pend_count(c) < MAX_PEND &
    (ctx[c].st = TX_IDLE | ctx[c].st = TX_ACTIVE) &
    isundefined(cache[c][l].pend) & cache[c][l].st = C_M &
    !cache[c][l].spec_wr
  ==>
  begin
    cache[c][l].pend := WRITE_CLEAN;
    net.req[c][l].op := WRITE_CLEAN;
  end;

  rule "core Evict"
    pend_count(c) < MAX_PEND &
    plain_core(c) &
    ctx[c].st = TX_IDLE & isundefined(cache[c][l].pend) &
    (cache[c][l].st = C_S | cache[c][l].st = C_E)
  ==>
  begin
    cache[c][l].pend := EVICT;
    undefine cache[c][l].val;
    cache[c][l].st := C_I;
    net.req[c][l].op := EVICT;
  end;

  rule "core store"
    plain_core(c) &
    ctx[c].st = TX_IDLE & isundefined(cache[c][l].pend) &
    (cache[c][l].st = C_E | cache[c][l].st = C_M)
  ==>
  begin
    cache[c][l].val := next_value(cache[c][l].val);
    cache[c][l].st := C_M;
    golden[l] := cache[c][l].val;
  end;

  rule "core TxReadShared"
    ctx[c].st = TX_ACTIVE & isundefined(cache[c][l].pend) &
    cache[c][l].st = C_I & !cache[c][l].spec_rd & !cache[c][l].spec_wr
  ==>
  begin
    cache[c][l].pend := TX_READ_SHARED;
    net.req[c][l].op := TX_READ_SHARED;
    net.req[c][l].epoch := ctx[c].epoch;
  end;

  rule "core TxReadUnique"
    ctx[c].st = TX_ACTIVE & isundefined(cache[c][l].pend) &
    cache[c][l].st = C_I & !cache[c][l].spec_rd & !cache[c][l].spec_wr
  ==>
  begin
    cache[c][l].pend := TX_READ_UNIQUE;
    net.req[c][l].op := TX_READ_UNIQUE;
    net.req[c][l].epoch := ctx[c].epoch;
  end;

  rule "core TxRegRead"
    ctx[c].st = TX_ACTIVE & isundefined(cache[c][l].pend) &
    cache[c][l].st != C_I & !cache[c][l].spec_rd & !cache[c][l].spec_wr
  ==>
  begin
    cache[c][l].pend := TX_REG_READ;
    net.req[c][l].op := TX_REG_READ;
    net.req[c][l].epoch := ctx[c].epoch;
  end;

  rule "core TxRegWrite"
    ctx[c].st = TX_ACTIVE & isundefined(cache[c][l].pend) &
    (cache[c][l].st = C_S | cache[c][l].st = C_E) & !cache[c][l].spec_wr
  ==>
  begin
    cache[c][l].pend := TX_REG_WRITE;
    net.req[c][l].op := TX_REG_WRITE;
    net.req[c][l].epoch := ctx[c].epoch;
  end;

  -- A plain core sends atomics outside transactions, a transactional core
  -- inside one, which the home answers Comp FAIL while it is ACTIVE.
  rule "core Atomic"
    ATOMIC_ON = 1 &
    pend_count(c) < MAX_PEND &
    ((plain_core(c) & ctx[c].st = TX_IDLE) |
     (tx_core(c) & ctx[c].st = TX_ACTIVE)) &
    isundefined(cache[c][l].pend) & !cache[c][l].spec_wr
  ==>
  begin
    cache[c][l].pend := ATOMIC;
    net.req[c][l].op := ATOMIC;
  end;

end;

-- ============================================================================
-- Rules: cores drive transactions
-- ============================================================================
-- A line with a TxRegWrite outstanding goes too, because the home may already
-- hold its grant as a dead speculative write.
procedure discard_spec(c : Core);
begin
  for l : Line do
    if cache[c][l].spec_wr |
       (!isundefined(cache[c][l].pend) & cache[c][l].pend = TX_REG_WRITE) then
      cache[c][l].st := C_I;
      undefine cache[c][l].val;
    end;
    cache[c][l].spec_rd := false;
    cache[c][l].spec_wr := false;
    undefine cache[c][l].read_val;
    undefine cache[c][l].base_val;
  end;
end;

procedure core_tx_idle(c : Core);
begin
  ctx[c].st := TX_IDLE;
  undefine ctx[c].stamp;
  undefine ctx[c].home_ans;
  undefine ctx[c].other_ans;
  clear_order(c);
end;

ruleset c : Core do

  rule "core TxBegin"
    tx_core(c) &
    ctx[c].st = TX_IDLE & !core_pending(c) & isundefined(net.ctl[c].op)
  ==>
  begin
    for d : Core do
      if d != c & stamp_live(d) then
        if ctx[d].stamp = NOW then
          older[d][c] := d < c;
          older[c][d] := c < d;
        else
          older[d][c] := true;
          older[c][d] := false;
        end;
      end;
    end;
    abort_rx[c] := AR_NONE;
    atomic_failed[c] := false;
    ctx[c].st := TX_BEGIN_WAIT;
    ctx[c].stamp := NOW;
    net.ctl[c].op := TX_BEGIN;
    net.ctl[c].stamp := NOW;
  end;

  rule "core Commit"
    ctx[c].st = TX_ACTIVE & !core_pending(c) & isundefined(net.ctl[c].op)
  ==>
  begin
    ctx[c].st := TX_COMMIT_WAIT;
    net.ctl[c].op := COMMIT;
    net.ctl[c].epoch := ctx[c].epoch;
  end;

  rule "core self-abort"
    SELF_ABORT_ON = 1 & ctx[c].st = TX_ACTIVE & !core_pending(c) & isundefined(net.ctl[c].op)
  ==>
  begin
    discard_spec(c);
    ctx[c].st := TX_ABORT_WAIT;
    net.ctl[c].op := SELF_ABORT;
    net.ctl[c].epoch := ctx[c].epoch;
  end;

  ruleset o : Outcome do
    rule "other slice answers Commit"
      ctx[c].st = TX_COMMIT_WAIT & isundefined(ctx[c].other_ans)
    ==>
    begin
      ctx[c].other_ans := o;
    end;
  end;

  rule "core resolves Commit"
    ctx[c].st = TX_COMMIT_WAIT & !isundefined(ctx[c].home_ans) &
    !isundefined(ctx[c].other_ans)
  ==>
  begin
    if ctx[c].home_ans = OUT_COMMITTED & ctx[c].other_ans = OUT_COMMITTED then
      for l : Line do
        if cache[c][l].spec_wr then
          golden[l] := cache[c][l].val;
          cache[c][l].st := C_M;
        end;
        cache[c][l].spec_rd := false;
        cache[c][l].spec_wr := false;
        undefine cache[c][l].read_val;
        undefine cache[c][l].base_val;
      end;
    else
      discard_spec(c);
    end;
    core_tx_idle(c);
  end;

end;

-- Live transactions start less than half the stamp range apart. The clock
-- is kept at NOW and every stored stamp moves back instead, which leaves
-- every modular difference as it was and keeps the state space small.
rule "clock tick"
  TICKS = 1 &
  forall c : Core do
    !stamp_live(c) |
    (NOW + 1 + STAMP_MOD - ctx[c].stamp) % STAMP_MOD < STAMP_HALF
  end
==>
begin
  for c : Core do
    if !isundefined(ctx[c].stamp) then
      ctx[c].stamp := (ctx[c].stamp + STAMP_MOD - 1) % STAMP_MOD;
    end;
    if !isundefined(htx[c].stamp) then
      htx[c].stamp := (htx[c].stamp + STAMP_MOD - 1) % STAMP_MOD;
    end;
    if !isundefined(net.ctl[c].stamp) then
      net.ctl[c].stamp := (net.ctl[c].stamp + STAMP_MOD - 1) % STAMP_MOD;
    end;
  end;
end;

-- ============================================================================
-- Rules: cores receive
-- ============================================================================
ruleset c : Core; l : Line do

  rule "core receives Comp"
    !isundefined(net.rsp[c][l].ok)
  ==>
  var
    m : RspMsg;
    keep : boolean;
  begin
    m := net.rsp[c][l];
    undefine net.rsp[c][l];
    keep := false;
    alias cl : cache[c][l] do
    if isundefined(cl.pend) then
      error "Comp with no request outstanding";
    elsif cl.pend = ATOMIC then
      if m.dbid then
        assert isundefined(net.wdata[c][l]) "second WriteData";
        net.wdata[c][l] := 0;
        keep := true;
      else
        assert !m.ok "Comp OK to an atomic";
        assert tx_core(c) "Comp FAIL to an atomic outside a transaction";
        assert abort_rx[c] != AR_OTHER
               "atomic answered Comp FAIL, transaction aborted with another cause";
        atomic_failed[c] := true;
      end;
    elsif cl.pend = WRITE_BACK then
      if m.dbid then
        assert cl.st = C_M "CompDBID for a WriteBack without dirty data";
        assert isundefined(net.wdata[c][l]) "second WriteData";
        net.wdata[c][l] := cl.val;
      end;
      cl.st := C_I;
      undefine cl.val;
    elsif cl.pend = WRITE_CLEAN then
      if m.dbid then
        assert cl.st = C_M "CompDBID for a WriteClean without dirty data";
        assert isundefined(net.wdata[c][l]) "second WriteData";
        net.wdata[c][l] := cl.val;
        cl.st := C_E;
      else
        assert cl.st != C_M "WriteClean refused while the core is owner";
      end;
    elsif cl.pend = EVICT then
      assert m.ok & !m.dbid "Evict answered with other than Comp OK";
    elsif cl.pend = UPGRADE | cl.pend = TX_REG_WRITE then
      assert !m.dbid "CompDBID to an upgrade";
      if m.ok then
        assert cl.st = C_S | cl.st = C_E "upgrade granted to a core with no copy";
        cl.st := C_E;
        if cl.pend = TX_REG_WRITE then
          if ctx[c].st = TX_ACTIVE then
            cl.spec_wr := true;
            cl.base_val := cl.val;
            cl.val := next_value(cl.val);
          else
            -- late grant to a dead transaction: the home holds it as a
            -- dead speculative write
            cl.st := C_I;
            undefine cl.val;
          end;
        end;
        send_ack(c, l);
      elsif cl.pend = UPGRADE then
        cl.st := C_I;
        undefine cl.val;
      end;
      -- A registration refused because the transaction is already dead at
      -- the home leaves the entry naming the core, so the core keeps any
      -- copy it still holds. An M copy holds the only current data.
    elsif cl.pend = TX_REG_READ then
      assert !m.dbid "CompDBID to a registration";
      if m.ok then
        if ctx[c].st = TX_ACTIVE then
          cl.spec_rd := true;
          cl.read_val := cl.val;
        end;
        send_ack(c, l);
      end;
    elsif cl.pend = TX_READ_SHARED | cl.pend = TX_READ_UNIQUE then
      assert !m.ok & !m.dbid "Comp OK to a transactional read";
    else
      error "Comp to a read";
    end;
    if !keep then
      undefine cl.pend;
    end;
    end;
  end;

  rule "core receives CompData"
    !isundefined(net.dat[c][l].val)
  ==>
  var
    m : DatMsg;
  begin
    m := net.dat[c][l];
    undefine net.dat[c][l];
    alias cl : cache[c][l] do
    if isundefined(cl.pend) then
      error "CompData with no request outstanding";
    elsif cl.pend = READ_SHARED | cl.pend = READ_UNIQUE |
          cl.pend = TX_READ_SHARED | cl.pend = TX_READ_UNIQUE then
      assert cl.st = C_I "CompData to a core that holds the line";
      assert m.val = golden[l] "stale data returned";
      if cl.pend = READ_UNIQUE | cl.pend = TX_READ_UNIQUE then
        assert m.grant = C_E "unique read granted S";
      end;
      cl.st := m.grant;
      cl.val := m.val;
      if cl.pend = TX_READ_SHARED & ctx[c].st = TX_ACTIVE then
        cl.spec_rd := true;
        cl.read_val := m.val;
      elsif cl.pend = TX_READ_UNIQUE then
        if ctx[c].st = TX_ACTIVE then
          cl.spec_wr := true;
          cl.base_val := m.val;
          cl.val := next_value(m.val);
        else
          cl.st := C_I;
          undefine cl.val;
        end;
      end;
      send_ack(c, l);
      undefine cl.pend;
    elsif cl.pend = ATOMIC then
      assert htx[c].st != H_ACTIVE "atomic performed while its transaction is ACTIVE";
      assert cl.st = C_I "atomic requester still holds the line";
      assert m.grant = C_I "atomic CompData with a state other than I";
      undefine cl.pend;
    else
      error "CompData to a request that takes none";
    end;
    end;
  end;

  -- A core that has sent Commit holds snoops on lines it wrote
  -- speculatively until every slice has answered.
  rule "core receives snoop"
    !isundefined(net.snp[c][l].op) &
    !(cache[c][l].spec_wr & ctx[c].st = TX_COMMIT_WAIT)
  ==>
  var
    m : SnpMsg;
  begin
    m := net.snp[c][l];
    undefine net.snp[c][l];
    alias cl : cache[c][l] do
    assert !cl.spec_wr "snoop to a live speculative writer";
    if cl.st = C_I then
      send_snprsp(c, l, C_I, false, false);
    elsif m.op = SNP_INV then
      if cl.st = C_M then
        assert isundefined(net.sdata[c][l]) "second SnpData";
        net.sdata[c][l] := cl.val;
        send_snprsp(c, l, C_I, false, true);
      else
        send_snprsp(c, l, C_I, false, false);
      end;
      cl.st := C_I;
      undefine cl.val;
    elsif cl.st = C_S then
      error "forward snoop to a shared copy";
    else
      if m.op = SNP_FWD_SHARED then
        send_dat(m.rq, l, cl.val, C_S);
      else
        send_dat(m.rq, l, cl.val, C_E);
      end;
      if cl.st = C_M then
        assert isundefined(net.sdata[c][l]) "second SnpData";
        net.sdata[c][l] := cl.val;
      end;
      if m.op = SNP_FWD_SHARED then
        send_snprsp(c, l, C_S, true, cl.st = C_M);
        cl.st := C_S;
      else
        send_snprsp(c, l, C_I, true, cl.st = C_M);
        cl.st := C_I;
        undefine cl.val;
      end;
    end;
    end;
  end;

end;

ruleset c : Core do

  rule "core receives Abort"
    !isundefined(net.abort[c])
  ==>
  var
    e : Epoch;
    atomic : boolean;
  begin
    e := net.abort[c];
    atomic := net.abort_atomic[c];
    undefine net.abort[c];
    undefine net.abort_atomic[c];
    -- Outside TX_BEGIN_WAIT the Abort belongs to the core's latest
    -- transaction, because the home holds a new TxBegin until AbortAck.
    if ATOMIC_ON = 1 & ctx[c].st != TX_BEGIN_WAIT then
      assert atomic | !atomic_failed[c]
             "atomic answered Comp FAIL, transaction aborted with another cause";
      abort_rx[c] := atomic ? AR_ATOMIC : AR_OTHER;
    end;
    if (ctx[c].st = TX_ACTIVE | ctx[c].st = TX_COMMIT_WAIT) &
       ctx[c].epoch = e then
      assert ctx[c].st = TX_ACTIVE | isundefined(ctx[c].home_ans) |
             ctx[c].home_ans = OUT_ABORTED "Abort after the home committed";
      discard_spec(c);
      if ctx[c].st = TX_ACTIVE then
        core_tx_idle(c);
      end;
    end;
    assert !net.abtack[c] "second AbortAck";
    net.abtack[c] := true;
  end;

  rule "core receives control answer"
    !isundefined(net.ctlrsp[c].ok)
  ==>
  var
    m : CtlRsp;
  begin
    m := net.ctlrsp[c];
    undefine net.ctlrsp[c];
    if ctx[c].st = TX_BEGIN_WAIT then
      assert m.ok "TxBegin refused";
      ctx[c].st := TX_ACTIVE;
      ctx[c].epoch := m.epoch;
    elsif ctx[c].st = TX_COMMIT_WAIT then
      if m.ok then
        ctx[c].home_ans := OUT_COMMITTED;
      else
        ctx[c].home_ans := OUT_ABORTED;
      end;
    elsif ctx[c].st = TX_ABORT_WAIT then
      core_tx_idle(c);
    else
      error "control answer with none outstanding";
    end;
  end;

end;

-- ============================================================================
-- Rules: home receives
-- ============================================================================
ruleset c : Core; l : Line do

  -- The hazard check parks a request while its line has a tracker or an
  -- ack-table entry. Evict takes no tracker and is never parked.
  rule "home takes request"
    !isundefined(net.req[c][l].op) &
    (net.req[c][l].op = EVICT | (!trk[l].busy & !acktab[l].valid))
  ==>
  var
    m : ReqMsg;
  begin
    m := net.req[c][l];
    undefine net.req[c][l];
    if m.op = EVICT then
      clean_entry(l);
      if dir[l].holder[c] then
        drop_holder(l, c);
      end;
      send_rsp(c, l, false, true);
    else
      lookup(c, l, m.op, m.epoch);
    end;
    forget_outcomes();
  end;

  rule "home receives SnpResp"
    !isundefined(net.snprsp[c][l].st)
  ==>
  var
    m : SnpRsp;
  begin
    m := net.snprsp[c][l];
    undefine net.snprsp[c][l];
    alias t : trk[l] do
    if !t.busy then
      error "SnpResp with no tracker";
    elsif t.wait[c] != SW_RESP & t.wait[c] != SW_DATA_FIRST then
      error "SnpResp not expected";
    else
      if m.fwd then
        t.fwd_done := true;
      end;
      if m.dirty & t.wait[c] = SW_RESP then
        t.wait[c] := SW_DATA;
      elsif m.dirty then
        t.wait[c] := SW_NONE;
      elsif t.wait[c] = SW_DATA_FIRST then
        error "SnpData without a dirty SnpResp";
      else
        t.wait[c] := SW_NONE;
      end;
    end;
    end;
  end;

  rule "home receives SnpData"
    !isundefined(net.sdata[c][l])
  ==>
  begin
    alias t : trk[l] do
    if !t.busy then
      error "SnpData with no tracker";
    elsif t.wait[c] = SW_RESP then
      t.wait[c] := SW_DATA_FIRST;
    elsif t.wait[c] = SW_DATA then
      t.wait[c] := SW_NONE;
    else
      error "SnpData not expected";
    end;
    mem[l] := net.sdata[c][l];
    undefine net.sdata[c][l];
    end;
  end;

  rule "home receives WriteData"
    !isundefined(net.wdata[c][l])
  ==>
  begin
    alias t : trk[l] do
    if t.busy & !t.dma & t.op = ATOMIC then
      if t.rq != c | !t.dbid_sent | t.opnd_in then
        error "operand not expected";
      end;
      t.opnd_in := true;
    else
      if !t.busy | !t.wait_wr | t.rq != c then
        error "WriteData not expected";
      end;
      mem[l] := net.wdata[c][l];
      t.wait_wr := false;
    end;
    undefine net.wdata[c][l];
    end;
  end;

  -- A CompAck can overtake the forwarding owner's SnpResp, so it must also
  -- match a tracker that is still waiting for snoop responses.
  rule "home receives CompAck"
    net.ack[c][l]
  ==>
  begin
    net.ack[c][l] := false;
    if acktab[l].valid & acktab[l].core = c then
      undefine acktab[l];
      acktab[l].valid := false;
    elsif trk[l].busy & trk[l].rq = c & trk[l].need_ack & !trk[l].ack_seen then
      trk[l].ack_seen := true;
    else
      error "CompAck with no matching entry";
    end;
  end;

end;

ruleset l : Line do

  rule "tracker completes"
    trk[l].busy & !trk[l].dma & trk[l].op != ATOMIC & !trk[l].wait_wr &
    forall d : Core do trk[l].wait[d] = SW_NONE end
  ==>
  var
    r : Core;
  begin
    r := trk[l].rq;
    if trk[l].need_data & !trk[l].fwd_done then
      send_dat(r, l, mem[l], trk[l].grant);
    end;
    if trk[l].send_comp then
      send_rsp(r, l, false, true);
    end;
    if trk[l].need_ack & !trk[l].ack_seen then
      acktab[l].valid := true;
      acktab[l].core := r;
    end;
    undefine trk[l];
    trk[l].busy := false;
  end;

  -- The operand is steered and CompDBID sent once every snoop has ended.
  rule "atomic sends CompDBID"
    trk[l].busy & !trk[l].dma & trk[l].op = ATOMIC & !trk[l].dbid_sent &
    forall d : Core do trk[l].wait[d] = SW_NONE end
  ==>
  begin
    send_rsp(trk[l].rq, l, true, true);
    trk[l].dbid_sent := true;
  end;

  -- The line operation reads memory, which holds any dirty data by now,
  -- writes the new value and frees the tracker.
  rule "atomic line operation"
    trk[l].busy & !trk[l].dma & trk[l].op = ATOMIC & trk[l].opnd_in
  ==>
  var
    old : Value;
  begin
    assert mem[l] = golden[l] "atomic read stale data";
    old := mem[l];
    mem[l] := next_value(old);
    golden[l] := mem[l];
    send_dat(trk[l].rq, l, old, C_I);
    undefine trk[l];
    trk[l].busy := false;
  end;

  rule "DMA line operation"
    trk[l].busy & trk[l].dma &
    forall d : Core do trk[l].wait[d] = SW_NONE end
  ==>
  begin
    assert isundefined(net.dmarsp[l].op) "second DMA answer";
    net.dmarsp[l].op := trk[l].op;
    if trk[l].op = DMA_READ then
      assert mem[l] = golden[l] "DMA read returned stale data";
      net.dmarsp[l].val := mem[l];
    elsif trk[l].op = DMA_WRITE_FULL then
      mem[l] := trk[l].dma_val;
      golden[l] := mem[l];
    else
      assert mem[l] = golden[l] "partial DMA write merged with stale data";
      mem[l] := next_value(mem[l]);
      golden[l] := mem[l];
    end;
    undefine trk[l];
    trk[l].busy := false;
  end;

  -- The DMA agent keeps at most one access per line in progress.
  rule "DMA read"
    DMA_ON = 1 & isundefined(dmapend[l])
  ==>
  begin
    dmapend[l] := DMA_READ;
    net.dmareq[l].op := DMA_READ;
  end;

  rule "DMA partial write"
    DMA_ON = 1 & isundefined(dmapend[l])
  ==>
  begin
    dmapend[l] := DMA_WRITE_PART;
    net.dmareq[l].op := DMA_WRITE_PART;
  end;

  rule "home takes DMA request"
    !isundefined(net.dmareq[l].op) & !trk[l].busy & !acktab[l].valid
  ==>
  var
    m : DmaMsg;
  begin
    m := net.dmareq[l];
    undefine net.dmareq[l];
    dma_lookup(l, m.op, m.val);
    forget_outcomes();
  end;

  rule "DMA receives answer"
    !isundefined(net.dmarsp[l].op)
  ==>
  begin
    assert !isundefined(dmapend[l]) & dmapend[l] = net.dmarsp[l].op
           "DMA answer with no access outstanding";
    undefine net.dmarsp[l];
    undefine dmapend[l];
  end;

  -- Scrub visit: rewrite an idle entry with its stale bits cleared. Visits
  -- are modelled only while a TxBegin waits for them, to keep the state
  -- space small; every lookup also clears stale bits.
  rule "scrub visit"
    !trk[l].busy &
    (exists c : Core do
       !isundefined(net.ctl[c].op) & net.ctl[c].op = TX_BEGIN
     end) &
    exists p : PtrIndex do
      dir[l].ptr[p].valid &
      !live(dir[l].ptr[p].core, dir[l].ptr[p].epoch)
    end
  ==>
  begin
    clean_entry(l);
    forget_outcomes();
  end;

end;

ruleset l : Line; v : Value do

  rule "DMA full write"
    DMA_ON = 1 & isundefined(dmapend[l])
  ==>
  begin
    dmapend[l] := DMA_WRITE_FULL;
    net.dmareq[l].op := DMA_WRITE_FULL;
    net.dmareq[l].val := v;
  end;

end;

ruleset c : Core do

  rule "home receives control request"
    !isundefined(net.ctl[c].op) &
    !(net.ctl[c].op = TX_BEGIN &
      (htx[c].st = H_ABORTING |
       exists l : Line do
         exists p : PtrIndex do
           dir[l].ptr[p].valid & dir[l].ptr[p].core = c &
           dir[l].ptr[p].epoch = hepoch[c]
         end
       end))
  ==>
  var
    m : CtlMsg;
  begin
    m := net.ctl[c];
    undefine net.ctl[c];
    if m.op = TX_BEGIN then
      assert htx[c].st = H_IDLE "TxBegin from a live core";
      htx[c].st := H_ACTIVE;
      htx[c].stamp := m.stamp;
      undefine outcome[c][hepoch[c]];
      send_ctlrsp(c, true, hepoch[c]);

    elsif m.op = COMMIT then
      if live(c, m.epoch) then
        -- every line read or written must still hold what the transaction saw
        for l : Line do
          if cache[c][l].spec_rd then
            assert cache[c][l].read_val = golden[l]
                   "commit after a missed conflict on a read line";
          end;
          if cache[c][l].spec_wr then
            assert cache[c][l].base_val = golden[l]
                   "commit after a missed conflict on a written line";
          end;
        end;
        outcome[c][hepoch[c]] := OUT_COMMITTED;
        advance_epoch(c);
        htx[c].st := H_IDLE;
        undefine htx[c].stamp;
        send_ctlrsp(c, true, hepoch[c]);
      else
        send_ctlrsp(c, false, hepoch[c]);
      end;
      undefine net.ctlrsp[c].epoch;

    else
      if live(c, m.epoch) then
        outcome[c][hepoch[c]] := OUT_ABORTED;
        advance_epoch(c);
        htx[c].st := H_IDLE;
        undefine htx[c].stamp;
      end;
      send_ctlrsp(c, true, hepoch[c]);
      undefine net.ctlrsp[c].epoch;
    end;
    forget_outcomes();
  end;

  rule "home receives AbortAck"
    net.abtack[c]
  ==>
  begin
    net.abtack[c] := false;
    if htx[c].st = H_ABORTING then
      htx[c].st := H_IDLE;
    else
      error "AbortAck with no abort outstanding";
    end;
  end;

end;

-- ============================================================================
-- Start state
-- ============================================================================
ruleset p : Policy do
  startstate "reset"
  begin
    policy := p;
    undefine net;
    for c : Core do
      for l : Line do
        net.ack[c][l] := false;
      end;
      net.abtack[c] := false;
      abort_rx[c] := AR_NONE;
      atomic_failed[c] := false;
    end;
    for l : Line do
      undefine dir[l];
      dir[l].st := D_I;
      for c : Core do
        dir[l].holder[c] := false;
      end;
      for p2 : PtrIndex do
        dir[l].ptr[p2].valid := false;
      end;
      dir[l].spec_wr := false;
      dir[l].ovf := false;
      mem[l] := 0;
      golden[l] := 0;
      undefine trk[l];
      trk[l].busy := false;
      undefine acktab[l];
      acktab[l].valid := false;
      undefine dmapend[l];
    end;
    for c : Core do
      htx[c].st := H_IDLE;
      undefine htx[c].stamp;
      hepoch[c] := 0;
      undefine outcome[c];
      ctx[c].st := TX_IDLE;
      undefine ctx[c].epoch;
      undefine ctx[c].stamp;
      undefine ctx[c].home_ans;
      undefine ctx[c].other_ans;
      for l : Line do
        undefine cache[c][l];
        cache[c][l].st := C_I;
        cache[c][l].spec_rd := false;
        cache[c][l].spec_wr := false;
      end;
      for d : Core do
        older[c][d] := false;
      end;
    end;
  end;
end;

-- ============================================================================
-- Invariants
-- ============================================================================
assume "policy of this run"
  (policy = REQUESTER_WINS & (POLICIES = 1 | POLICIES = 3)) |
  (policy = OLDER_WINS & (POLICIES = 2 | POLICIES = 3));

-- A copy that the home has already written off: speculative data of an epoch
-- that the home aborted, waiting for its Abort.
function home_committed(c : Core) : boolean;
begin
  return ctx[c].st = TX_COMMIT_WAIT &
         ((!isundefined(ctx[c].home_ans) & ctx[c].home_ans = OUT_COMMITTED) |
          (!isundefined(net.ctlrsp[c].ok) & net.ctlrsp[c].ok));
end;

function dead_copy(c : Core; l : Line) : boolean;
begin
  return (cache[c][l].spec_wr |
          (!isundefined(cache[c][l].pend) &
           cache[c][l].pend = TX_REG_WRITE)) &
         !isundefined(ctx[c].epoch) & !live(c, ctx[c].epoch) &
         !home_committed(c);
end;

-- A line with a WriteBack outstanding serves no load and is dropped when the
-- Comp arrives, so the home may already have removed it.
function leaving(c : Core; l : Line) : boolean;
begin
  return !isundefined(cache[c][l].pend) & cache[c][l].pend = WRITE_BACK;
end;

function counted(c : Core; l : Line) : boolean;
begin
  return cache[c][l].st != C_I & !dead_copy(c, l) & !leaving(c, l);
end;

invariant "snoop filter covers every cached copy"
  forall c : Core do forall l : Line do
    counted(c, l) ->
    (dir[l].holder[c] | !isundefined(net.snp[c][l].op) |
     (trk[l].busy & trk[l].rq = c & trk[l].wait_wr))
  end end;

invariant "single writer or many readers"
  forall c : Core do forall l : Line do
    (counted(c, l) & (cache[c][l].st = C_E | cache[c][l].st = C_M)) ->
    forall d : Core do d = c | !counted(d, l) end
  end end;

invariant "every committed copy holds the golden value"
  forall c : Core do forall l : Line do
    (counted(c, l) & !cache[c][l].spec_wr) -> cache[c][l].val = golden[l]
  end end;

invariant "home-live transaction is live at its core"
  forall c : Core do
    htx[c].st = H_ACTIVE -> stamp_live(c)
  end;

invariant "directory state matches holders"
  forall l : Line do
    (dir[l].st = D_I -> holder_count(l) = 0) &
    (dir[l].st = D_E -> holder_count(l) = 1) &
    (dir[l].st = D_S -> holder_count(l) >= 1)
  end;

invariant "live read set covered by the entry"
  forall c : Core do forall l : Line do
    (cache[c][l].spec_rd & !isundefined(ctx[c].epoch) &
     live(c, ctx[c].epoch)) ->
    ((exists p : PtrIndex do
        dir[l].ptr[p].valid & dir[l].ptr[p].core = c & dir[l].ptr[p].rd &
        dir[l].ptr[p].epoch = ctx[c].epoch
      end) |
     (dir[l].ovf & dir[l].holder[c]))
  end end;

invariant "live write set covered by the entry"
  forall c : Core do forall l : Line do
    (cache[c][l].spec_wr & !isundefined(ctx[c].epoch) &
     live(c, ctx[c].epoch)) ->
    (dir[l].st = D_E & dir[l].holder[c] & dir[l].spec_wr &
     dir[l].ptr[0].valid & dir[l].ptr[0].core = c &
     dir[l].ptr[0].epoch = ctx[c].epoch)
  end end;

-- Comp FAIL to an atomic comes with the Abort of cause ATOMIC and with no
-- other, once the core has seen both answers of its ended transaction
invariant "atomic failure paired with an ATOMIC abort"
  forall c : Core do
    (ctx[c].st = TX_IDLE & !core_pending(c) & isundefined(net.abort[c])) ->
    ((abort_rx[c] = AR_ATOMIC) = atomic_failed[c])
  end;

invariant "no two live transactions in conflict"
  forall l : Line do forall a : Core do forall b : Core do
    (a != b & !isundefined(ctx[a].epoch) & !isundefined(ctx[b].epoch) &
     live(a, ctx[a].epoch) & live(b, ctx[b].epoch) &
     cache[a][l].spec_wr) ->
    (!cache[b][l].spec_rd & !cache[b][l].spec_wr)
  end end end;

liveness "the system can always drain"
  forall l : Line do
    !trk[l].busy & !acktab[l].valid & isundefined(dmapend[l])
  end &
  forall c : Core do
    isundefined(net.abort[c]) & !net.abtack[c] &
    forall l : Line do isundefined(cache[c][l].pend) end
  end;
