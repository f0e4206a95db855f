-- ukv_ctx event pipeline and conflict table

const
  NCTX: 3;
  NENT: 1;
  NHASH: 2;

  -- rule under test: 1 is the specified behaviour, 0 drops the entry
  -- interlock, 2 drops it only against WAKE events
  ENTRY_INTERLOCK: 1;

  -- checks (a planted run turns one off to reach the next failure)
  CHECK_OWNERS: 1;
  CHECK_CHAIN: 1;
  CHECK_IDLE: 1;

  NONE: NCTX;
  HOLD_MAX: 3;

type
  Ctx: 0..NCTX-1;
  CtxOrNone: 0..NCTX;
  Ent: 0..NENT-1;
  Hash: 0..NHASH-1;
  Outcome: 0..5;

  CtxState: enum {
    S_FREE,     -- no request
    S_OPT,      -- optimistic GET attempt in the other units
    S_BACKOFF,  -- waiting on the timing wheel
    S_WAIT,     -- in a conflict chain
    S_LOCKED,   -- owner on the locked path
    S_RESP      -- answered, response being sent
  };

  -- the event each context has outstanding with the other units
  Expect: enum { X_NONE, X_ADMIT, X_VERDICT, X_BACKOFF, X_LOCK, X_DONE };

  EvKind: enum { E_ADMIT, E_VERDICT, E_BACKOFF, E_LOCK, E_DONE, E_WAKE };

  Context: record
    st: CtxState;
    is_put: boolean;   -- PUT, else GET
    locked: boolean;   -- a GET that took the locked path
    hash: Hash;
    next: Ctx;         -- chain link
  end;

  Entry: record
    valid: boolean;
    walk: boolean;     -- owner gone, chain being served
    owner: Ctx;
    ohash: Hash;
    hasq: boolean;
    head: Ctx;
    tail: Ctx;
  end;

  Stage: record
    valid: boolean;
    kind: EvKind;
    ctx: Ctx;          -- for a WAKE, the context popped (found in S1)
    ent: Ent;
    outcome: Outcome;
    -- writes carried to S3
    wr_ctx: boolean;
    wctx: Ctx;
    new_ctx: Context;
    wr_ent: boolean;
    new_ent: Entry;
    wr_next: boolean;
    next_at: Ctx;
    next_val: Ctx;
    new_expect: Expect;
    wake_again: boolean;
  end;

var
  ctx: array [Ctx] of Context;
  expect: array [Ctx] of Expect;
  ent: array [Ent] of Entry;
  wake_pending: array [Ent] of boolean;
  s0: Stage;
  s1: Stage;
  s2: Stage;
  s3: Stage;
  hold_cycles: 0..HOLD_MAX + 1;

function entry_of(h: Hash): Ent;
begin
  return h % NENT;
end;

function same_slot(a: Stage; b: Stage): boolean;
begin
  if !a.valid | !b.valid then return false; endif;
  if a.kind != E_WAKE & b.kind != E_WAKE & a.ctx = b.ctx then return true; endif;
  if ENTRY_INTERLOCK = 1 & a.ent = b.ent then return true; endif;
  if ENTRY_INTERLOCK = 2 & a.ent = b.ent & a.kind != E_WAKE & b.kind != E_WAKE then
    return true;
  endif;
  return false;
end;

procedure clear_stage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

-- S1 reads the context and the entry; the decision of S2 is made here from
-- that snapshot and carried to S3, which is equivalent because S2 reads no
-- state of its own
procedure read_and_decide(var s: Stage);
var e: Entry;
var c: Context;
var w: Ctx;
var own: boolean;
begin
  e := ent[s.ent];
  s.wr_ctx := false;
  s.wr_ent := false;
  s.wr_next := false;
  s.wake_again := false;
  undefine s.new_expect;

  if s.kind = E_WAKE then
    if !e.hasq then
      -- empty chain frees the entry
      undefine s.new_ent;
      s.new_ent.valid := false;
      s.new_ent.walk := false;
      s.new_ent.hasq := false;
      s.wr_ent := true;
      undefine s.ctx;
    else
      w := e.head;
      s.ctx := w;
      c := ctx[w];
      s.new_ent := e;
      if e.head = e.tail then
        s.new_ent.hasq := false;
        undefine s.new_ent.head;
        undefine s.new_ent.tail;
      else
        s.new_ent.head := c.next;
      endif;
      undefine c.next;
      if c.is_put | c.locked then
        s.new_ent.walk := false;
        s.new_ent.owner := w;
        s.new_ent.ohash := c.hash;
        c.st := S_LOCKED;
        s.new_expect := X_LOCK;
      else
        c.st := S_OPT;
        s.new_expect := X_VERDICT;
        s.wake_again := true;
      endif;
      s.wr_ent := true;
      s.wr_ctx := true;
      s.wctx := w;
      s.new_ctx := c;
    endif;
    return;
  endif;

  c := ctx[s.ctx];
  s.wctx := s.ctx;
  s.wr_ctx := true;

  switch s.kind
  case E_ADMIT:
    -- outcome: bit 0 PUT, bit 1 hash choice
    assert c.st = S_FREE "admit to a busy context";
    c.is_put := s.outcome % 2 = 1;
    c.locked := false;
    c.hash := s.outcome / 2;
    own := c.is_put;
  case E_VERDICT:
    -- outcome: 0 hit or not found, 1 retry, 2 locked path
    assert c.st = S_OPT "verdict for a context not in an attempt";
    own := false;
    if s.outcome = 0 then
      c.st := S_RESP;
      s.new_expect := X_DONE;
    elsif s.outcome = 1 then
      c.st := S_BACKOFF;
      s.new_expect := X_BACKOFF;
    else
      c.locked := true;
      own := true;
    endif;
  case E_BACKOFF:
    assert c.st = S_BACKOFF "backoff expiry for a context not backing off";
    own := false;
    c.st := S_OPT;
    s.new_expect := X_VERDICT;
  case E_LOCK:
    -- outcome: 0 release and restart, 1 final exit with or without a release
    assert c.st = S_LOCKED "lock event for a context that is not an owner";
    assert e.valid & !e.walk & e.owner = s.ctx "lock event from a non-owner";
    own := false;
    if s.outcome = 0 then
      s.new_expect := X_LOCK;
    else
      c.st := S_RESP;
      s.new_expect := X_DONE;
      s.new_ent := e;
      s.new_ent.walk := true;
      undefine s.new_ent.owner;
      s.wr_ent := true;
      s.wake_again := true;
    endif;
  case E_DONE:
    assert c.st = S_RESP "response done for a context not responding";
    own := false;
    undefine c;
    c.st := S_FREE;
    s.new_expect := X_ADMIT;
  endswitch;

  -- conflict check on admission and on the move to the locked path
  if s.kind = E_ADMIT | (s.kind = E_VERDICT & s.outcome = 2) then
    if e.valid & (own | e.ohash = c.hash) then
      -- append at the tail
      s.new_ent := e;
      if e.hasq then
        s.wr_next := true;
        s.next_at := e.tail;
        s.next_val := s.ctx;
      else
        s.new_ent.hasq := true;
        s.new_ent.head := s.ctx;
      endif;
      s.new_ent.tail := s.ctx;
      s.wr_ent := true;
      c.st := S_WAIT;
      s.new_expect := X_NONE;
    elsif own then
      -- take the entry
      undefine s.new_ent;
      s.new_ent.valid := true;
      s.new_ent.walk := false;
      s.new_ent.owner := s.ctx;
      s.new_ent.ohash := c.hash;
      s.new_ent.hasq := false;
      s.wr_ent := true;
      c.st := S_LOCKED;
      s.new_expect := X_LOCK;
    else
      c.st := S_OPT;
      s.new_expect := X_VERDICT;
    endif;
  endif;

  s.new_ctx := c;
end;

-- S3 writes the context, the link and the entry, and emits the command
procedure write_back(s: Stage);
begin
  if s.wr_ctx then
    if s.kind = E_WAKE then
      assert ctx[s.wctx].st = S_WAIT "woken context was not waiting";
    endif;
    ctx[s.wctx] := s.new_ctx;
    if s.wr_next then
      ctx[s.next_at].next := s.next_val;
    endif;
    expect[s.wctx] := s.new_expect;
  endif;
  if s.wr_next & !s.wr_ctx then
    ctx[s.next_at].next := s.next_val;
  endif;
  if s.wr_ent then
    ent[s.ent] := s.new_ent;
    if !s.new_ent.valid then
      undefine ent[s.ent];
      ent[s.ent].valid := false;
    endif;
  endif;
  if s.wake_again then
    wake_pending[s.ent] := true;
  endif;
end;

startstate
begin
  for c: Ctx do
    undefine ctx[c];
    ctx[c].st := S_FREE;
    expect[c] := X_ADMIT;
  endfor;
  for e: Ent do
    undefine ent[e];
    ent[e].valid := false;
    wake_pending[e] := false;
  endfor;
  clear_stage(s0);
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  hold_cycles := 0;
end;

function held(): boolean;
begin
  return s0.valid & (same_slot(s0, s1) | same_slot(s0, s2) | same_slot(s0, s3));
end;

function wake_waiting(): boolean;
begin
  return exists e: Ent do wake_pending[e] endexists;
end;

function outcome_ok(p: Ctx; o: Outcome): boolean;
begin
  switch expect[p]
  case X_NONE:    return false;
  case X_ADMIT:   return o / 2 < NHASH;
  case X_VERDICT: return o <= 2;
  case X_LOCK:    return o <= 1;
  else            return o = 0;
  endswitch;
end;

-- One clock cycle. p picks the event the arbiter takes into S0 (NONE for no
-- new event) and o its outcome. A pending WAKE always wins, and nothing is
-- taken while S0 is held.
ruleset p: CtxOrNone; o: Outcome do
  rule "cycle"
    (p = NONE & o = 0) |
    (p != NONE & !held() & !wake_waiting() & outcome_ok(p, o))
  ==>
  var hold: boolean;
  var nxt: Stage;
  var found: boolean;
  begin
    hold := held();

    -- S1 reads before S3 writes in the same cycle
    if s1.valid then
      read_and_decide(s1);
    endif;

    if s3.valid then
      write_back(s3);
    endif;

    -- arbitrate: WAKE first, then the picked event
    clear_stage(nxt);
    found := false;
    if !hold then
      for e: Ent do
        if !found & wake_pending[e] then
          found := true;
          nxt.valid := true;
          nxt.kind := E_WAKE;
          nxt.ent := e;
          nxt.outcome := 0;
          wake_pending[e] := false;
        endif;
      endfor;
      if !found & p != NONE then
        nxt.valid := true;
        nxt.ctx := p;
        nxt.outcome := o;
        switch expect[p]
        case X_ADMIT:
          nxt.kind := E_ADMIT;
          nxt.ent := entry_of(o / 2);
        case X_VERDICT:
          nxt.kind := E_VERDICT;
          nxt.ent := entry_of(ctx[p].hash);
        case X_BACKOFF:
          nxt.kind := E_BACKOFF;
          nxt.ent := entry_of(ctx[p].hash);
        case X_LOCK:
          nxt.kind := E_LOCK;
          nxt.ent := entry_of(ctx[p].hash);
        case X_DONE:
          nxt.kind := E_DONE;
          nxt.ent := entry_of(ctx[p].hash);
        endswitch;
        expect[p] := X_NONE;
      endif;
    endif;

    -- advance
    s3 := s2;
    s2 := s1;
    if hold then
      clear_stage(s1);
      hold_cycles := hold_cycles + 1;
      assert hold_cycles <= HOLD_MAX "event held at S0 beyond the pipeline depth";
    else
      s1 := s0;
      s0 := nxt;
      hold_cycles := 0;
    endif;
  endrule;
endruleset;

-- helpers for the chain invariants
function chain_len(e: Ent): 0..NCTX+1;
var n: 0..NCTX+1;
var x: Ctx;
var stop: boolean;
begin
  if !ent[e].valid then return 0; endif;
  if !ent[e].hasq then return 0; endif;
  n := 1;
  x := ent[e].head;
  stop := false;
  while !stop do
    if x = ent[e].tail | n > NCTX then
      stop := true;
    else
      if isundefined(ctx[x].next) then return NCTX + 1; endif;
      x := ctx[x].next;
      n := n + 1;
    endif;
  endwhile;
  return n;
end;

function waiters(e: Ent): 0..NCTX;
var n: 0..NCTX;
begin
  n := 0;
  for c: Ctx do
    if ctx[c].st = S_WAIT then
      if entry_of(ctx[c].hash) = e then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function busy(e: Ent): boolean;
begin
  return wake_pending[e] |
    (s0.valid & s0.ent = e) | (s1.valid & s1.ent = e) |
    (s2.valid & s2.ent = e) | (s3.valid & s3.ent = e);
end;

invariant "chain holds exactly the waiters of its entry"
  CHECK_CHAIN = 0 |
  forall e: Ent do
    busy(e) | chain_len(e) = waiters(e)
  endforall;

invariant "at most one owner per entry, and it is the entry's owner"
  CHECK_OWNERS = 0 |
  forall c: Ctx do
    ctx[c].st != S_LOCKED |
    (ent[entry_of(ctx[c].hash)].valid & !ent[entry_of(ctx[c].hash)].walk &
     ent[entry_of(ctx[c].hash)].owner = c)
  endforall;

invariant "no waiter is left when everything else is idle"
  CHECK_IDLE = 0 |
  (s0.valid | s1.valid | s2.valid | s3.valid |
   exists e: Ent do wake_pending[e] endexists |
   exists c: Ctx do ctx[c].st != S_FREE & ctx[c].st != S_WAIT endexists) |
  ((forall c: Ctx do ctx[c].st = S_FREE endforall) &
   (forall e: Ent do !ent[e].valid endforall));
