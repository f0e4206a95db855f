-- ukv_ctx event pipeline and conflict table

const
  NCTX: 3;
  NENT: 1;
  NHASH: 2;

  -- multi-GET batches of two keys (0: single requests only). Only group 0
  -- can have a follower at this size, so the model keeps one group register.
  BATCH: 0;
  NKEYS: 2;
  -- 0 admits single requests as PUTs only, to keep the batch runs small
  SINGLE_GETS: 1;
  -- batches in a run, 0 for no limit
  BATCH_LIMIT: 0;
  -- rule under test for a follower's replay verdict against its leader's
  -- events: 0 holds the younger at S0, 1 lets both pass, takes the
  -- decrements in S2 and S3 off the leader's count when it decides to park,
  -- and resumes a parked leader in any cycle its count is zero
  SHARE_FORWARD: 0;

  -- rule under test: 1 is the specified behaviour, 0 drops the entry
  -- interlock, 2 drops it only against WAKE events
  ENTRY_INTERLOCK: 1;

  -- checks (a planted run turns one off to reach the next failure)
  CHECK_OWNERS: 1;
  CHECK_CHAIN: 1;
  CHECK_IDLE: 1;
  CHECK_SHARE: 1;

  NONE: NCTX;
  HOLD_MAX: 3;

type
  Ctx: 0..NCTX-1;
  CtxOrNone: 0..NCTX;
  Ent: 0..NENT-1;
  Hash: 0..NHASH-1;
  -- NHASH must be 2 or more, so that the leader's verdict outcomes fit
  Outcome: 0..4*NHASH-1;
  Key: 0..NKEYS;
  Count: -NKEYS..NKEYS;

  CtxState: enum {
    S_FREE,     -- no request
    S_OPT,      -- optimistic GET attempt in the other units
    S_BACKOFF,  -- waiting on the timing wheel
    S_WAIT,     -- in a conflict chain
    S_LOCKED,   -- owner on the locked path
    S_RESP,     -- answered, response being sent
    S_FOLLOW    -- follower waiting for its leader's line
  };

  Share: enum {
    SH_NONE,    -- reads its own bucket
    SH_HELD,    -- leader, first bucket read held until the last admission
    SH_FIRST,   -- leader, first bucket read outstanding
    SH_LINE,    -- leader whose good first line was shared
    SH_WAIT,    -- follower waiting for the line or a release
    SH_TAKE     -- follower whose replay is outstanding
  };

  -- the event each context has outstanding with the other units
  Expect: enum { X_NONE, X_ADMIT, X_VERDICT, X_BACKOFF, X_LOCK, X_DONE, X_REPLAY };

  EvKind: enum { E_ADMIT, E_VERDICT, E_BACKOFF, E_LOCK, E_DONE, E_WAKE, E_REPLAY };

  Context: record
    st: CtxState;
    is_put: boolean;   -- PUT, else GET
    locked: boolean;   -- a GET that took the locked path
    hash: Hash;
    next: Ctx;         -- chain link
    share: Share;
    leader: Ctx;       -- a follower's leader
    follower: boolean; -- admitted as a follower
    taken: 0..2;       -- lines and releases a follower has taken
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
    lead: Ctx;         -- leader whose follower bookkeeping the event touches
    key: Key;          -- batch key index of an admission, NKEYS for a single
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
    -- follower bookkeeping carried to S3
    wr_count: boolean;
    count_at: Ctx;
    count_val: Count;
    resume: boolean;
    resume_expect: Expect;
    wr_park: boolean;
    park_expect: Expect;
    serve: array [Ctx] of boolean;
    serve_line: boolean;
    serve_error: boolean;
    release_hold: boolean;
    hold_at: Ctx;
    wr_group: boolean;
    group_val: CtxOrNone;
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
  -- leader's follower count and the event parked until it reaches zero
  count: array [Ctx] of Count;
  parked: array [Ctx] of Expect;
  -- batch being admitted: next key, context of key 0, leader of group 0
  batch_open: boolean;
  batch_next: Key;
  batch_first: Ctx;
  group_lead: CtxOrNone;
  batches: 0..BATCH_LIMIT;

function entry_of(h: Hash): Ent;
begin
  return h % NENT;
end;

function forwarded(a: Stage; b: Stage): boolean;
begin
  return SHARE_FORWARD = 1 & (a.kind = E_REPLAY | b.kind = E_REPLAY);
end;

function same_slot(a: Stage; b: Stage): boolean;
begin
  if !a.valid | !b.valid then return false; endif;
  if a.kind != E_WAKE & b.kind != E_WAKE & a.ctx = b.ctx then return true; endif;
  if ENTRY_INTERLOCK = 1 & a.ent = b.ent then return true; endif;
  if ENTRY_INTERLOCK = 2 & a.ent = b.ent & a.kind != E_WAKE & b.kind != E_WAKE then
    return true;
  endif;
  if a.kind != E_WAKE & b.kind != E_WAKE & a.lead = b.lead & !forwarded(a, b) then
    return true;
  endif;
  return false;
end;

procedure clear_stage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

function is_leader(c: Ctx): boolean;
begin
  return ctx[c].share = SH_HELD | ctx[c].share = SH_FIRST | ctx[c].share = SH_LINE;
end;

function free_count(): 0..NCTX;
var n: 0..NCTX;
begin
  n := 0;
  for c: Ctx do
    if expect[c] = X_ADMIT then n := n + 1; endif;
  endfor;
  return n;
end;

procedure clear_share(var c: Context);
begin
  c.share := SH_NONE;
  undefine c.leader;
  c.follower := false;
  c.taken := 0;
end;

-- replay verdicts in S2 and S3 that will take one off the leader's count
function due(l: Ctx): 0..2;
var n: 0..2;
begin
  n := 0;
  if SHARE_FORWARD = 1 then
    if s2.valid & s2.kind = E_REPLAY & s2.lead = l then n := n + 1; endif;
    if s3.valid & s3.kind = E_REPLAY & s3.lead = l then n := n + 1; endif;
  endif;
  return n;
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
  s.wr_count := false;
  s.resume := false;
  s.wr_park := false;
  s.release_hold := false;
  s.wr_group := false;
  for f: Ctx do
    s.serve[f] := false;
  endfor;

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

  -- park a leader's next bucket read and its free while followers wait
  if c.share = SH_LINE & count[s.ctx] - due(s.ctx) > 0 &
     (s.kind = E_BACKOFF | s.kind = E_DONE | (s.kind = E_LOCK & s.outcome = 0)) then
    s.wr_park := true;
    switch s.kind
    case E_BACKOFF: s.park_expect := X_BACKOFF;
    case E_DONE:    s.park_expect := X_DONE;
    else            s.park_expect := X_LOCK;
    endswitch;
    s.new_expect := X_NONE;
    s.new_ctx := c;
    return;
  endif;

  switch s.kind
  case E_ADMIT:
    assert c.st = S_FREE "admit to a busy context";
    c.locked := false;
    if s.key = NKEYS then
      -- outcome: bit 0 PUT, bit 1 hash choice
      c.is_put := s.outcome % 2 = 1;
      c.hash := s.outcome / 2;
    else
      -- outcome past the single requests: hash, then group 0 or its own
      c.is_put := false;
      c.hash := (s.outcome - 2 * NHASH) % NHASH;
    endif;
    own := c.is_put;
  case E_VERDICT, E_REPLAY:
    -- outcome: 0 hit or not found, 1 retry, 2 locked path. A leader's first
    -- read also has 3 failed (error restart), 4 answered without a line,
    -- 5 as 4 with no error restart left to its followers.
    assert c.st = S_OPT "verdict for a context not in an attempt";
    own := false;

    -- serve or release the followers on the leader's first read
    if s.kind = E_VERDICT & c.share = SH_FIRST then
      for f: Ctx do
        if ctx[f].st = S_FOLLOW then
          s.serve[f] := ctx[f].leader = s.ctx;
        endif;
      endfor;
      s.serve_line := s.outcome <= 2;
      s.serve_error := s.outcome = 5;
      if s.outcome <= 2 then
        c.share := SH_LINE;
      else
        c.share := SH_NONE;
        s.wr_count := true;
        s.count_at := s.ctx;
        s.count_val := 0;
      endif;
    endif;

    -- take the line: count down and resume a parked leader at zero
    if s.kind = E_REPLAY then
      assert c.share = SH_TAKE "replay verdict for a context that takes no line";
      s.wr_count := true;
      s.count_at := c.leader;
      s.count_val := count[c.leader] - 1;
      if SHARE_FORWARD = 0 & s.count_val = 0 & parked[c.leader] != X_NONE then
        s.resume := true;
        s.resume_expect := parked[c.leader];
      endif;
      c.share := SH_NONE;
      undefine c.leader;
      if c.taken < 2 then c.taken := c.taken + 1; endif;
    endif;

    if s.outcome = 0 then
      c.st := S_RESP;
      s.new_expect := X_DONE;
    elsif s.outcome = 1 then
      c.st := S_BACKOFF;
      s.new_expect := X_BACKOFF;
    elsif s.outcome = 2 then
      c.locked := true;
      own := true;
    elsif s.outcome = 3 then
      c.st := S_BACKOFF;
      s.new_expect := X_BACKOFF;
    else
      c.st := S_RESP;
      s.new_expect := X_DONE;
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
    clear_share(c);
    s.new_expect := X_ADMIT;
  endswitch;

  -- conflict check on admission and on the move to the locked path
  if s.kind = E_ADMIT | ((s.kind = E_VERDICT | s.kind = E_REPLAY) & s.outcome = 2) then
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

  -- batch key not in a chain: follow the leader of group 0, or lead it
  if s.kind = E_ADMIT & s.key < NKEYS & c.st = S_OPT then
    if s.key > 0 & s.outcome < 3 * NHASH & group_lead != NONE then
      c.st := S_FOLLOW;
      c.share := SH_WAIT;
      c.leader := group_lead;
      c.follower := true;
      s.new_expect := X_NONE;
      s.wr_count := true;
      s.count_at := group_lead;
      s.count_val := count[group_lead] + 1;
    elsif s.key < NKEYS - 1 then
      c.share := SH_HELD;
      s.new_expect := X_NONE;
      s.wr_group := true;
      s.group_val := s.ctx;
    endif;
  endif;

  -- last key of the batch releases the held leader
  if s.kind = E_ADMIT & s.key = NKEYS - 1 then
    if group_lead != NONE then
      if ctx[group_lead].share = SH_HELD then
        s.release_hold := true;
        s.hold_at := group_lead;
      endif;
    endif;
    s.wr_group := true;
    s.group_val := NONE;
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

  -- follower bookkeeping
  if s.wr_count then
    count[s.count_at] := s.count_val;
  endif;
  if s.resume then
    parked[s.count_at] := X_NONE;
    expect[s.count_at] := s.resume_expect;
  endif;
  if s.wr_park then
    parked[s.wctx] := s.park_expect;
  endif;
  for f: Ctx do
    if s.serve[f] then
      assert ctx[f].st = S_FOLLOW "line or release for a context that does not wait for one";
      if s.serve_line then
        ctx[f].st := S_OPT;
        ctx[f].share := SH_TAKE;
        expect[f] := X_REPLAY;
      else
        ctx[f].share := SH_NONE;
        undefine ctx[f].leader;
        if ctx[f].taken < 2 then ctx[f].taken := ctx[f].taken + 1; endif;
        if s.serve_error then
          ctx[f].st := S_RESP;
          expect[f] := X_DONE;
        else
          ctx[f].st := S_BACKOFF;
          expect[f] := X_BACKOFF;
        endif;
      endif;
    endif;
  endfor;
  if s.release_hold then
    ctx[s.hold_at].share := SH_FIRST;
    expect[s.hold_at] := X_VERDICT;
  endif;
  if s.wr_group then
    group_lead := s.group_val;
  endif;
end;

startstate
begin
  for c: Ctx do
    undefine ctx[c];
    ctx[c].st := S_FREE;
    clear_share(ctx[c]);
    expect[c] := X_ADMIT;
    count[c] := 0;
    parked[c] := X_NONE;
  endfor;
  batch_open := false;
  batch_next := 0;
  undefine batch_first;
  group_lead := NONE;
  batches := 0;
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
  case X_ADMIT:
    if o < 2 * NHASH then return !batch_open & (SINGLE_GETS = 1 | o % 2 = 1); endif;
    if BATCH = 0 then return false; endif;
    if !batch_open then
      return o < 3 * NHASH & free_count() >= NKEYS & (BATCH_LIMIT = 0 | batches < BATCH_LIMIT);
    endif;
    return true;
  case X_VERDICT:
    if ctx[p].share = SH_FIRST then return o <= 5; endif;
    return o <= 2;
  case X_REPLAY:  return o <= 2;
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

    -- resume parked leaders whose count is zero
    if SHARE_FORWARD = 1 then
      for c: Ctx do
        if parked[c] != X_NONE & count[c] = 0 then
          expect[c] := parked[c];
          parked[c] := X_NONE;
        endif;
      endfor;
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
        nxt.lead := p;
        nxt.key := NKEYS;
        nxt.outcome := o;
        switch expect[p]
        case X_ADMIT:
          nxt.kind := E_ADMIT;
          if o < 2 * NHASH then
            nxt.ent := entry_of(o / 2);
          else
            -- batch keys arrive in index order, and the later ones are
            -- interlocked by the context of key 0
            nxt.ent := entry_of((o - 2 * NHASH) % NHASH);
            nxt.key := batch_next;
            if !batch_open then
              batch_open := true;
              batch_first := p;
              if BATCH_LIMIT > 0 then batches := batches + 1; endif;
            else
              nxt.lead := batch_first;
            endif;
            if batch_next = NKEYS - 1 then
              batch_open := false;
              batch_next := 0;
              undefine batch_first;
            else
              batch_next := batch_next + 1;
            endif;
          endif;
        case X_REPLAY:
          nxt.kind := E_REPLAY;
          nxt.ent := entry_of(ctx[p].hash);
          nxt.lead := ctx[p].leader;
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


-- follower bookkeeping
invariant "no context is leaked once all events drain"
  CHECK_SHARE = 0 |
  (s0.valid | s1.valid | s2.valid | s3.valid | wake_waiting() | batch_open |
   exists c: Ctx do expect[c] != X_NONE & expect[c] != X_ADMIT endexists) |
  (forall c: Ctx do ctx[c].st = S_FREE endforall);

invariant "a leader is never freed while a follower of it waits"
  CHECK_SHARE = 0 |
  forall c: Ctx do
    (ctx[c].share != SH_WAIT & ctx[c].share != SH_TAKE) |
    (ctx[ctx[c].leader].st != S_FREE & is_leader(ctx[c].leader))
  endforall;

invariant "a follower count never goes negative"
  CHECK_SHARE = 0 |
  forall c: Ctx do count[c] >= 0 endforall;

invariant "every follower takes one line or one release, exactly once"
  CHECK_SHARE = 0 |
  forall c: Ctx do
    ctx[c].taken <= 1 &
    ((ctx[c].share != SH_WAIT & ctx[c].share != SH_TAKE) | ctx[c].taken = 0) &
    (!ctx[c].follower | ctx[c].share = SH_WAIT | ctx[c].share = SH_TAKE | ctx[c].taken = 1)
  endforall;
