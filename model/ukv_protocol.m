-- Updraft-KVS lock-elision protocol

const
  -- size
  VBITS: 3;
  NGET: 2;
  NPUT: 1;
  RETRY_BUDGET: 1;
  HOST_WRITES: 2;

  -- release 1.1: engine DELETEs, and writers unconditional (0), conditional
  -- (1) or either (2), with expected versions 0, 2 .. 2 * (NE - 1)
  NDEL: 0;
  COND: 0;
  NE: 2;

  -- host operations besides writes (0 or 1)
  HOST_MOVE: 0;
  HOST_REUSE: 0;

  -- release 1.1 host operations on the key, and objects kept for them
  HOST_DELETES: 0;
  HOST_MOVES: 0;
  HOST_INSERTS: 0;
  SPARE: 0;

  -- GETs check the live bit of line 0 and the version they report (1)
  GET_VERSION: 0;

  -- a host move keeps the version (0) or gives the copy any even version (1)
  MOVE_NEW_VERSION: 0;

  -- release 1.3: hot-object cache entry of the key, filled at start (1)
  CACHE: 0;

  -- the host reuses the deleted object for another key (1) or the key (0)
  REUSE_OTHER_KEY: 0;

  -- cache flushes of the table, and LIFETIME writes that may raise it
  CACHE_FLUSHES: 0;
  LIFETIME_WRITES: 0;

  -- a cached attempt decided after a flush since its admission is stale (1)
  STALE_AFTER_FLUSH: 0;

  -- rules under test (1 is the specified behaviour)
  MOVE_LOCK_RULE: 1;
  RECORD_SAMPLED_BEFORE_RELEASE: 1;
  RELEASE_RO_CLEAR: 1;
  LEASE_KEEPS_CONFIRMED_LOCK: 1;
  REUSE_WAITS_FOR_WRITES: 1;

  NVER: 1 << VBITS;
  NCTX: NGET + NPUT + NDEL;
  NOBJ: 1 + HOST_MOVE + SPARE;
  EXT: NDEL + COND + HOST_DELETES + HOST_MOVES + HOST_INSERTS;
  EMPTY: NOBJ;
  NONE: NCTX;
  HOST: NCTX;
  FREE: NCTX + 1;
  QMAX: 2 * NCTX + 2;

  -- value ids
  ABSENT: 0;
  V_INIT: 1;
  V_REUSE: 2;
  V_HOST: 3;
  V_PUT: V_HOST + HOST_WRITES;
  V_INS: V_PUT + NPUT;
  V_OTHER: V_INS + HOST_INSERTS;
  NVAL: V_OTHER + REUSE_OTHER_KEY;

type
  Ver: 0..NVER-1;
  Ctx: 0..NCTX-1;
  CtxOrNone: 0..NCTX;
  Holder: 0..NCTX+1;
  Obj: 0..NOBJ-1;
  Slot: 0..NOBJ;
  Val: 0..NVAL-1;
  QIdx: 0..QMAX-1;
  QLen: 0..QMAX;

  Kind: enum { RD_BUCKET, RD_OBJ, RD_LINE0, RD_VER, CAS, WR_LINE0, WR_LINE1,
               WR_CLEAR, WR_FLAGS, WR_REL };

  Tlp: record
    kind: Kind;
    ctx: Ctx;
    obj: Obj;
    ro: boolean;
    ver: Ver;
    val: Val;
  end;

  Phase: enum {
    C_IDLE,     -- not admitted yet
    C_WAIT,     -- in the conflict chain
    C_BKT,      -- bucket read in flight
    C_OBJ,      -- object read in flight, line 0 not sampled
    C_OBJ1,     -- line 0 arrived, line 1 not sampled
    C_VER,      -- version re-read in flight
    C_BACKOFF,  -- optimistic retry pending
    C_PL0,      -- first-line read before the lock
    C_CAS,      -- CAS in flight
    C_CASWAIT,  -- CAS retry after backoff
    C_LOBJ,     -- read under the lock, line 0 not sampled
    C_LOBJ1,    -- read under the lock, line 1 not sampled
    C_PW0,      -- PUT issues line 0 write
    C_PW1,      -- PUT issues line 1 write
    C_PREL,     -- PUT issues release
    C_DBKT,     -- DELETE bucket read under the lock
    C_COPY,     -- copy of the cache entry requested
    C_DONE
  };

  Lease: enum { L_NONE, L_RUN, L_EXPIRED };

  Context: record
    ph: Phase;
    locked: boolean;          -- on the locked path
    obj: Obj;
    ver0: Ver;
    val0: Val;
    val1: Val;
    v: Ver;                   -- CAS compare value, then version locked
    fails: 0..RETRY_BUDGET;
    lease: Lease;
    elig: boolean;            -- line 0 arrived before the record's release
    bumps: 0..NVER;           -- ghost: version steps since line 0 was sampled
    seen: array [Val] of boolean;  -- ghost: values the key held in the lifetime
    answered: boolean;
    cond: boolean;            -- conditional writer
    e: Ver;                   -- expected version
    applied: boolean;         -- DELETE took effect
    vseen: array [Ver] of boolean;  -- ghost: versions the live key held
    live0: boolean;           -- line 0 had the live bit
    quiet: boolean;           -- ghost: no writer but a read-only lock since line 0
    held: array [Ver] of boolean;  -- ghost: versions the linked key held with val0 since line 0
    cached: boolean;          -- attempt answers from a copy of the cache entry
    flushed: boolean;         -- the table was flushed since admission
  end;

  -- cache entry, or a fill on its way from an answer to the entry
  Entry: record
    obj: Obj;                 -- line address
    ver: Ver;
    val: Val;
    bumps: 0..NVER;           -- ghost: version steps since the filler's line 0
    flushed: boolean;         -- fill only: table flushed since the filler's admission
  end;

  Object: record
    ver: Ver;
    live: boolean;
    val0: Val;
    val1: Val;
  end;

  HostPhase: enum {
    H_IDLE, H_W0, H_W1, H_WREL,
    H_MCOPY, H_MLINK, H_MLOCK, H_MMARK, H_MREL,
    H_DUNLINK, H_DMARK, H_DREL, H_RLINK,
    H_KUNLINK, H_KLINK, H_KMARK, H_KREL
  };

var
  mem_slot: Slot;
  mem: array [Obj] of Object;
  holder: array [Obj] of Holder;   -- ghost lock holder

  q: array [QIdx] of Tlp;
  qlen: QLen;

  ctx: array [Ctx] of Context;

  -- conflict entry of the one key
  owner: CtxOrNone;
  chain: array [QIdx] of Ctx;
  clen: QLen;

  -- record of the last locked GET
  rec_valid: boolean;
  rec_obj: Obj;
  rec_ver: Ver;
  rec_released: boolean;

  cur: Val;                        -- ghost: the key's value now

  host_ph: HostPhase;
  host_obj: Obj;
  host_writes: 0..HOST_WRITES;
  host_moved: boolean;
  host_deleted: boolean;
  host_reused: boolean;
  host_unlinked: boolean;
  host_old: array [Ctx] of boolean;  -- requests alive at the delete

  -- release 1.1 host state
  host_dest: Obj;
  host_dels: 0..HOST_DELETES;
  host_moves: 0..HOST_MOVES;
  host_ins: 0..HOST_INSERTS;
  spare: array [Obj] of boolean;     -- unlinked and given up by the key
  old: array [Obj] of array [Ctx] of boolean;  -- requests alive at the unlink

  -- release 1.3 cache state
  ent_valid: boolean;
  ent: Entry;
  fill_valid: array [Ctx] of boolean;
  fill: array [Ctx] of Entry;
  reuse_obj: Obj;                  -- object reused for another key
  revived: boolean;                -- LIFETIME raised since its unlink

-- helpers

function is_get(c: Ctx): boolean;
begin
  return c < NGET;
end;

function is_del(c: Ctx): boolean;
begin
  return c >= NGET + NPUT;
end;

-- every request keeps the values of the key in release 1.1 runs
function tracked(c: Ctx): boolean;
begin
  return is_get(c) | EXT > 0;
end;

function active(c: Ctx): boolean;
begin
  return ctx[c].ph != C_IDLE & ctx[c].ph != C_DONE;
end;

function is_cached(c: Ctx): boolean;
begin
  if CACHE = 0 then return false; endif;
  return !isundefined(ctx[c].cached);
end;

-- A copy or entry passes the LIFETIME check while its fill stamp is young.
-- Host software reuses an object at least LIFETIME cycles after its unlink,
-- and every fill stamp of it is older than the unlink, so from the reuse on
-- every copy, fill and entry of the object is past LIFETIME. A LIFETIME write
-- after the unlink may raise the limit over the age of every fill stamp
-- taken before it. Under the wrap assumption, 2^VBITS - 2 version steps since
-- the filler's line 0 also put it past LIFETIME.
function young(o: Obj; b: 0..NVER): boolean;
begin
  if b >= NVER - 2 then return false; endif;
  if REUSE_OTHER_KEY = 1 & host_reused then
    return o != reuse_obj | revived;
  endif;
  return true;
end;

function inc(v: Ver): Ver;
begin
  return (v + 1) % NVER;
end;

function even(v: Ver): boolean;
begin
  return v % 2 = 0;
end;

function evenize(v: Ver): Ver;
begin
  if even(v) then return v; else return inc(v); endif;
end;

function posted(k: Kind): boolean;
begin
  return k = WR_LINE0 | k = WR_LINE1 | k = WR_CLEAR | k = WR_FLAGS | k = WR_REL;
end;

-- the version range a record excuses
function in_record(v: Ver): boolean;
begin
  return v = rec_ver | v = inc(rec_ver) | v = inc(inc(rec_ver));
end;

procedure linearize(nv: Val);
begin
  cur := nv;
  for c: Ctx do
    if tracked(c) & active(c) then
      ctx[c].seen[nv] := true;
    endif;
  endfor;
end;

-- ghost: record the version of the linked live object for conditional writers
procedure note_key();
begin
  if EXT > 0 & mem_slot != EMPTY then
    if mem[mem_slot].live then
      for c: Ctx do
        if !is_get(c) & active(c) then
          if ctx[c].cond then
            ctx[c].vseen[mem[mem_slot].ver] := true;
          endif;
        endif;
      endfor;
    endif;
  endif;
end;

-- ghost count of version steps seen by attempts on object o
procedure bump(o: Obj);
begin
  for c: Ctx do
    if active(c) & !isundefined(ctx[c].bumps) then
      if ctx[c].obj = o & ctx[c].bumps < NVER then
        if !is_cached(c) | ctx[c].bumps < NVER - 2 then
          ctx[c].bumps := ctx[c].bumps + 1;
        endif;
      endif;
    endif;
  endfor;
  if CACHE = 1 then
    if ent_valid then
      if ent.obj = o & ent.bumps < NVER - 2 then
        ent.bumps := ent.bumps + 1;
      endif;
    endif;
    for c: Ctx do
      if fill_valid[c] then
        if fill[c].obj = o & fill[c].bumps < NVER - 2 then
          fill[c].bumps := fill[c].bumps + 1;
        endif;
      endif;
    endfor;
  endif;
end;

-- ghost: versions at which a GET's object held its value, and whether a
-- writer other than an engine read-only lock touched the object
procedure note_held(o: Obj);
begin
  if GET_VERSION = 1 then
    for c: Ctx do
      if is_get(c) & active(c) & !isundefined(ctx[c].quiet) then
        if ctx[c].obj = o then
          if holder[o] != FREE & holder[o] >= NGET then
            ctx[c].quiet := false;
          endif;
          if mem_slot = o & mem[o].live & even(mem[o].ver) &
             mem[o].val0 = ctx[c].val0 & mem[o].val1 = ctx[c].val0 then
            ctx[c].held[mem[o].ver] := true;
          endif;
        endif;
      endif;
    endfor;
  endif;
end;

procedure set_ver(o: Obj; v: Ver);
begin
  if mem[o].ver != v then
    mem[o].ver := v;
    bump(o);
    note_key();
    note_held(o);
  endif;
end;

-- an unlinked object waits for the requests alive now before reuse
procedure retire(o: Obj);
begin
  spare[o] := true;
  for c: Ctx do
    old[o][c] := active(c);
  endfor;
end;

function reclaimable(o: Obj): boolean;
begin
  return spare[o] & holder[o] = FREE &
    (forall c: Ctx do !old[o][c] | ctx[c].ph = C_DONE endforall) &
    (forall j: QIdx do j >= qlen | !old[o][q[j].ctx] endforall);
end;

procedure claim(o: Obj);
begin
  spare[o] := false;
  for c: Ctx do
    undefine old[o][c];
  endfor;
end;

procedure send(k: Kind; c: Ctx; o: Obj; ro: boolean; v: Ver; x: Val);
begin
  assert qlen < QMAX "outbound queue overflow";
  undefine q[qlen];
  q[qlen].kind := k;
  q[qlen].ctx := c;
  q[qlen].obj := o;
  q[qlen].ro := ro;
  if k = CAS | k = WR_REL then q[qlen].ver := v; endif;
  if k = WR_LINE0 | k = WR_LINE1 then q[qlen].val := x; endif;
  qlen := qlen + 1;
end;

procedure qremove(i: QIdx);
begin
  for j: QIdx do
    if j >= i & j + 1 < qlen then
      q[j] := q[j + 1];
    endif;
  endfor;
  qlen := qlen - 1;
  undefine q[qlen];
end;

-- fabric freedom: a TLP may leave ahead of every earlier TLP except a posted
-- write, which only a later write with RO set may pass
function deliverable(i: QIdx): boolean;
begin
  for j: QIdx do
    if j < i & posted(q[j].kind) then
      if !posted(q[i].kind) | !q[i].ro then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

procedure clear_attempt(c: Ctx);
begin
  undefine ctx[c].ver0;
  undefine ctx[c].val0;
  undefine ctx[c].val1;
  undefine ctx[c].elig;
  undefine ctx[c].bumps;
  undefine ctx[c].live0;
  undefine ctx[c].quiet;
  undefine ctx[c].held;
  undefine ctx[c].cached;
end;

procedure start_bucket(c: Ctx);
begin
  clear_attempt(c);
  undefine ctx[c].obj;
  ctx[c].ph := C_BKT;
  send(RD_BUCKET, c, 0, false, 0, 0);
end;

procedure issue_cas(c: Ctx);
begin
  if ctx[c].lease = L_NONE then
    ctx[c].lease := L_RUN;
  endif;
  ctx[c].ph := C_CAS;
  send(CAS, c, ctx[c].obj, false, ctx[c].v, 0);
end;

-- hand the conflict entry to the chain in arrival order
procedure end_ownership(c: Ctx);
var w: Ctx;
var stop: boolean;
var deleted: boolean;
begin
  assert owner = c "ownership ended by a non-owner";
  deleted := false;
  if EXT > 0 & is_del(c) then
    deleted := ctx[c].applied;
  endif;
  owner := NONE;
  stop := false;
  while !stop & clen > 0 do
    w := chain[0];
    for j: QIdx do
      if j + 1 < clen then chain[j] := chain[j + 1]; endif;
    endfor;
    clen := clen - 1;
    undefine chain[clen];
    assert ctx[w].ph = C_WAIT "woken context was not waiting";
    if ctx[w].locked then
      owner := w;
      stop := true;
      if is_get(w) & !deleted then
        issue_cas(w);
      else
        start_bucket(w);
      endif;
    else
      start_bucket(w);
    endif;
  endwhile;
end;

procedure answer(c: Ctx; x: Val; hit: boolean);
begin
  assert !ctx[c].answered "second response to one request";
  if is_get(c) then
    if hit then
      assert ctx[c].val0 = ctx[c].val1 "GET returned a mix of two values";
      assert ctx[c].seen[x] "GET returned a value the key did not hold in its lifetime";
    endif;
  endif;
  if owner = c then
    end_ownership(c);
  endif;
  ctx[c].answered := true;
  ctx[c].ph := C_DONE;
  clear_attempt(c);
  undefine ctx[c].obj;
  undefine ctx[c].v;
  undefine ctx[c].fails;
  ctx[c].lease := L_NONE;
  undefine ctx[c].locked;
  undefine ctx[c].seen;
  undefine ctx[c].cond;
  undefine ctx[c].e;
  undefine ctx[c].applied;
  undefine ctx[c].vseen;
  undefine ctx[c].flushed;
end;

-- The version of a GET answered OK goes with its value. When no writer but an
-- engine read-only lock has touched the object since line 0, it is the version
-- the object holds once that lock is released.
procedure check_report(c: Ctx; r: Ver);
var o: Obj;
var x: Val;
var pending: boolean;
begin
  if GET_VERSION = 1 then
    o := ctx[c].obj;
    x := ctx[c].val0;
    pending := mem_slot = o & mem[o].live & holder[o] < NGET &
               inc(mem[o].ver) = r & mem[o].val0 = x & mem[o].val1 = x;
    assert (ctx[c].held[r] | pending) & (!ctx[c].quiet | r = evenize(mem[o].ver))
      "GET reported a version that does not go with its value";
  endif;
end;

-- a failed attempt of a writer: backoff, or BUSY once the budget is spent
procedure writer_fail(c: Ctx);
begin
  if ctx[c].fails + 1 >= RETRY_BUDGET then
    answer(c, ABSENT, false);
  else
    ctx[c].fails := ctx[c].fails + 1;
    clear_attempt(c);
    undefine ctx[c].obj;
    ctx[c].ph := C_BACKOFF;
  endif;
end;

procedure mismatch(c: Ctx; s: Ver);
begin
  assert ctx[c].cond & even(s) "VERSION_MISMATCH from an unconditional request";
  assert ctx[c].vseen[s] "VERSION_MISMATCH on a version the live key never held";
  assert mem_slot = ctx[c].obj & mem[ctx[c].obj].ver = s
    "VERSION_MISMATCH other than the version of the linked object";
  answer(c, ABSENT, false);
end;

procedure take_or_wait(c: Ctx);
begin
  if owner = NONE then
    owner := c;
  else
    chain[clen] := c;
    clen := clen + 1;
    ctx[c].ph := C_WAIT;
  endif;
end;

-- engine release write, queued behind everything of the locked phase
procedure release(c: Ctx);
begin
  send(WR_REL, c, ctx[c].obj, RELEASE_RO_CLEAR = 0, inc(inc(ctx[c].v)), 0);
  if is_get(c) & rec_valid & rec_obj = ctx[c].obj & !rec_released then
    rec_released := true;
    for d: Ctx do
      if is_get(d) & d != c & active(d) then
        if !ctx[d].locked & (ctx[d].ph = C_OBJ1 | ctx[d].ph = C_VER) then
          ctx[d].elig := true;
        elsif !isundefined(ctx[d].elig) then
          ctx[d].elig := false;
        endif;
      endif;
    endfor;
  endif;
end;

-- DELETE writes once the slot search found the lock's object
procedure delete_writes(c: Ctx);
var o: Obj;
begin
  o := ctx[c].obj;
  assert !ctx[c].cond | ctx[c].v = ctx[c].e "conditional request applied on a version other than e";
  send(WR_CLEAR, c, o, true, 0, 0);
  send(WR_FLAGS, c, o, true, 0, 0);
  release(c);
  ctx[c].applied := true;
  linearize(ABSENT);
  answer(c, ABSENT, false);
end;

-- clean answer of an optimistic GET: hand its lines to the cache
procedure start_fill(c: Ctx);
var o: Obj;
begin
  o := ctx[c].obj;
  if REUSE_OTHER_KEY = 1 & host_reused then
    assert o != reuse_obj "fill from an object reused for another key";
  endif;
  fill_valid[c] := true;
  fill[c].obj := o;
  fill[c].ver := ctx[c].ver0;
  fill[c].val := ctx[c].val0;
  fill[c].bumps := ctx[c].bumps;
  fill[c].flushed := ctx[c].flushed;
end;

procedure drop_fill(c: Ctx);
begin
  fill_valid[c] := false;
  undefine fill[c];
end;

procedure clear_entry();
begin
  ent_valid := false;
  undefine ent;
end;

-- flush of the table: entries cleared, flush generation stepped
procedure flush_cache();
begin
  clear_entry();
  for c: Ctx do
    if fill_valid[c] then
      fill[c].flushed := true;
    endif;
    if is_get(c) & active(c) then
      ctx[c].flushed := true;
    endif;
  endfor;
end;

function flush_changes(): boolean;
begin
  return ent_valid |
    (exists c: Ctx do fill_valid[c] & !fill[c].flushed endexists) |
    (exists c: Ctx do is_get(c) & active(c) & !ctx[c].flushed endexists);
end;

startstate
begin
  mem_slot := 0;
  for o: Obj do
    undefine mem[o];
    holder[o] := FREE;
  endfor;
  mem[0].ver := 0;
  mem[0].live := true;
  mem[0].val0 := V_INIT;
  mem[0].val1 := V_INIT;
  if HOST_MOVE = 1 then
    -- spare object for the move, not yet written
    mem[NOBJ - 1].ver := 0;
    mem[NOBJ - 1].live := false;
    mem[NOBJ - 1].val0 := ABSENT;
    mem[NOBJ - 1].val1 := ABSENT;
  endif;
  undefine spare;
  undefine old;
  if EXT > 0 then
    -- spare objects, unlinked and free for the host
    for o: Obj do
      spare[o] := o != 0;
      for c: Ctx do
        if o != 0 then old[o][c] := false; endif;
      endfor;
      if o != 0 then
        mem[o].ver := 0;
        mem[o].live := false;
        mem[o].val0 := ABSENT;
        mem[o].val1 := ABSENT;
      endif;
    endfor;
  endif;
  undefine q;
  qlen := 0;
  for c: Ctx do
    undefine ctx[c];
    ctx[c].ph := C_IDLE;
    ctx[c].lease := L_NONE;
    ctx[c].answered := false;
  endfor;
  owner := NONE;
  undefine chain;
  clen := 0;
  rec_valid := false;
  undefine rec_obj;
  undefine rec_ver;
  undefine rec_released;
  cur := V_INIT;
  host_ph := H_IDLE;
  undefine host_obj;
  host_writes := 0;
  host_moved := false;
  host_deleted := false;
  host_reused := false;
  host_unlinked := false;
  undefine host_old;
  undefine host_dest;
  host_dels := 0;
  host_moves := 0;
  host_ins := 0;
  -- the entry holds the initial value, filled before the first admission
  assert CACHE = 0 | (EXT = 0 & HOST_MOVE = 0 & GET_VERSION = 1)
    "cache runs take the GET version check and no release 1.1 host operation";
  undefine ent;
  ent_valid := CACHE = 1;
  if CACHE = 1 then
    ent.obj := 0;
    ent.ver := 0;
    ent.val := V_INIT;
    ent.bumps := 0;
  endif;
  undefine fill;
  for c: Ctx do fill_valid[c] := false; endfor;
  undefine reuse_obj;
  revived := false;
end;

-- admission

-- mode 0 is unconditional, mode m expects version 2 * (m - 1)
function mode_allowed(c: Ctx; m: 0..NE): boolean;
begin
  if is_get(c) | COND = 0 then
    return m = 0;
  elsif COND = 1 then
    return m > 0;
  else
    return true;
  endif;
end;

ruleset c: Ctx; m: 0..NE do
  rule "admit"
    ctx[c].ph = C_IDLE & mode_allowed(c, m)
  ==>
  begin
    if EXT > 0 & !is_get(c) then
      ctx[c].fails := 0;
      ctx[c].applied := false;
      ctx[c].cond := m > 0;
      for x: Val do ctx[c].seen[x] := false; endfor;
      ctx[c].seen[cur] := true;
      if m > 0 then
        ctx[c].e := 2 * (m - 1);
        for v: Ver do ctx[c].vseen[v] := false; endfor;
        if mem_slot != EMPTY then
          if mem[mem_slot].live then
            ctx[c].vseen[mem[mem_slot].ver] := true;
          endif;
        endif;
      endif;
    endif;
    if is_get(c) then
      ctx[c].locked := false;
      ctx[c].fails := 0;
      for x: Val do ctx[c].seen[x] := false; endfor;
      ctx[c].seen[cur] := true;
      if CACHE = 1 then
        ctx[c].flushed := false;
      endif;
      if owner = NONE & ent_valid then
        -- the hint: first attempt from a copy of the entry
        ctx[c].cached := true;
        ctx[c].ph := C_COPY;
      elsif owner = NONE then
        start_bucket(c);
      else
        chain[clen] := c;
        clen := clen + 1;
        ctx[c].ph := C_WAIT;
      endif;
    else
      ctx[c].locked := true;
      ctx[c].lease := L_NONE;
      take_or_wait(c);
      if ctx[c].ph != C_WAIT then
        start_bucket(c);
      endif;
    endif;
  endrule;
endruleset;

-- optimistic retry after backoff

ruleset c: Ctx do
  rule "retry after backoff"
    ctx[c].ph = C_BACKOFF
  ==>
  begin
    start_bucket(c);
  endrule;
endruleset;

-- CAS retry after backoff, or BUSY once the lease is over

ruleset c: Ctx do
  rule "CAS retry after backoff"
    ctx[c].ph = C_CASWAIT & ctx[c].lease = L_RUN
  ==>
  begin
    issue_cas(c);
  endrule;

  rule "lease expires"
    ctx[c].lease = L_RUN &
    (ctx[c].ph = C_BKT | ctx[c].ph = C_PL0 | ctx[c].ph = C_CAS | ctx[c].ph = C_CASWAIT |
     ctx[c].ph = C_BACKOFF)
  ==>
  begin
    ctx[c].lease := L_EXPIRED;
    if ctx[c].ph = C_CASWAIT then
      answer(c, ABSENT, false);
    endif;
  endrule;

  -- planted: the lease also ends a confirmed PUT lock with an early release
  rule "lease expires under a confirmed lock"
    LEASE_KEEPS_CONFIRMED_LOCK = 0 & ctx[c].lease = L_RUN &
    (ctx[c].ph = C_PW1 | ctx[c].ph = C_PREL)
  ==>
  begin
    ctx[c].lease := L_EXPIRED;
    release(c);
    answer(c, ABSENT, false);
  endrule;
endruleset;

-- PUT writes and release

ruleset c: Ctx do
  rule "PUT writes line 0"
    ctx[c].ph = C_PW0
  ==>
  begin
    send(WR_LINE0, c, ctx[c].obj, true, 0, V_PUT + c - NGET);
    ctx[c].ph := C_PW1;
  endrule;

  rule "PUT writes line 1"
    ctx[c].ph = C_PW1
  ==>
  begin
    send(WR_LINE1, c, ctx[c].obj, true, 0, V_PUT + c - NGET);
    ctx[c].ph := C_PREL;
  endrule;

  rule "PUT releases and answers OK"
    ctx[c].ph = C_PREL
  ==>
  begin
    release(c);
    linearize(V_PUT + c - NGET);
    answer(c, ABSENT, false);
  endrule;
endruleset;

-- line 1 of an object read is sampled after line 0, at any later time

ruleset c: Ctx do
  rule "line 1 sampled and returned"
    ctx[c].ph = C_OBJ1 | ctx[c].ph = C_LOBJ1
  ==>
  begin
    ctx[c].val1 := mem[ctx[c].obj].val1;
    if ctx[c].ph = C_OBJ1 then
      ctx[c].ph := C_VER;
      send(RD_VER, c, ctx[c].obj, false, 0, 0);
    else
      assert holder[ctx[c].obj] = c "read under a lock the engine does not hold";
      -- under-lock checks passed on line 0, so the GET answers with v+2
      release(c);
      check_report(c, inc(inc(ctx[c].v)));
      answer(c, ctx[c].val0, true);
    endif;
  endrule;
endruleset;

-- host side of the fabric: one TLP is delivered; reads are sampled as their
-- completion is formed and the completion is taken by the engine at once

ruleset i: QIdx do
  rule "deliver"
    i < qlen & deliverable(i)
  ==>
  var t: Tlp;
  var c: Ctx;
  var o: Obj;
  var r: Ver;
  var s: Ver;
  var ok: boolean;
  var clean: boolean;
  begin
    t := q[i];
    qremove(i);
    c := t.ctx;
    o := t.obj;
    switch t.kind

    case RD_BUCKET:
      assert ctx[c].ph = C_BKT | ctx[c].ph = C_DBKT "unexpected bucket completion";
      if ctx[c].ph = C_DBKT then
        -- DELETE under the lock: search by the line address the lock took
        assert holder[ctx[c].obj] = c "read under a lock the engine does not hold";
        if mem_slot = ctx[c].obj then
          delete_writes(c);
        else
          release(c);
          start_bucket(c);
        endif;
      elsif mem_slot = EMPTY then
        if ctx[c].locked & owner != c then
          error "locked path without ownership";
        endif;
        assert !tracked(c) | ctx[c].seen[ABSENT] "NOT_FOUND while the key existed throughout";
        answer(c, ABSENT, false);
      else
        ctx[c].obj := mem_slot;
        if ctx[c].locked then
          ctx[c].ph := C_PL0;
          send(RD_LINE0, c, mem_slot, false, 0, 0);
        else
          ctx[c].ph := C_OBJ;
          send(RD_OBJ, c, mem_slot, false, 0, 0);
        endif;
      endif;

    case RD_OBJ:
      assert ctx[c].ph = C_OBJ | ctx[c].ph = C_LOBJ "unexpected object completion";
      ctx[c].ver0 := mem[o].ver;
      ctx[c].val0 := mem[o].val0;
      if GET_VERSION = 1 then
        ctx[c].live0 := mem[o].live;
        ctx[c].quiet := true;
        for v: Ver do ctx[c].held[v] := false; endfor;
        note_held(o);
      endif;
      if ctx[c].ph = C_OBJ then
        ctx[c].bumps := 0;
        ctx[c].elig := false;
        ctx[c].ph := C_OBJ1;
      else
        assert holder[o] = c "read under a lock the engine does not hold";
        if mem[o].live then
          ctx[c].ph := C_LOBJ1;
        else
          release(c);
          start_bucket(c);
        endif;
      endif;

    case RD_LINE0:
      assert ctx[c].ph = C_PL0 | ctx[c].ph = C_LOBJ "unexpected first-line completion";
      r := mem[o].ver;
      if ctx[c].ph = C_PL0 then
        if EXT > 0 & !is_get(c) & !mem[o].live then
          writer_fail(c);
        elsif is_get(c) & !mem[o].live then
          -- a moved key: a locked GET reads the bucket again, no CAS on the dead object
          if ctx[c].lease = L_EXPIRED then
            answer(c, ABSENT, false);
          else
            start_bucket(c);
          endif;
        elsif EXT > 0 & !is_get(c) & ctx[c].cond & even(r) & r != ctx[c].e then
          mismatch(c, r);
        else
          if EXT > 0 & !is_get(c) & ctx[c].cond then
            ctx[c].v := ctx[c].e;
          else
            ctx[c].v := evenize(r);
          endif;
          if ctx[c].lease = L_EXPIRED then
            answer(c, ABSENT, false);
          else
            issue_cas(c);
          endif;
        endif;
      else
        assert holder[o] = c "read under a lock the engine does not hold";
        if mem[o].live then
          if EXT > 0 then
            assert mem_slot = o "PUT applied to an object the key does not link";
            assert !ctx[c].cond | ctx[c].v = ctx[c].e "conditional request applied on a version other than e";
          endif;
          ctx[c].ph := C_PW0;
        else
          release(c);
          start_bucket(c);
        endif;
      endif;

    case RD_VER:
      assert ctx[c].ph = C_VER "unexpected version completion";
      r := mem[o].ver;
      ok := ctx[c].ver0 = r & even(r);
      clean := ok;
      s := r;
      if rec_valid & rec_obj = o & in_record(ctx[c].ver0) & in_record(r) then
        if RECORD_SAMPLED_BEFORE_RELEASE = 0 | !rec_released | ctx[c].elig then
          -- an excused attempt reports the version of the record's release
          if !ok then
            s := inc(inc(rec_ver));
          endif;
          ok := true;
        endif;
      endif;
      if GET_VERSION = 1 & !ctx[c].live0 then
        ok := false;
      endif;
      if is_cached(c) then
        -- cached attempt: LIFETIME check on the copy's fill stamp
        if !young(o, ctx[c].bumps) then
          ok := false;
        endif;
        if STALE_AFTER_FLUSH = 1 & ctx[c].flushed then
          ok := false;
        endif;
        if ok then
          check_report(c, s);
          answer(c, ctx[c].val0, true);
        else
          -- stale: on to the bucket read, no failure counted
          start_bucket(c);
        endif;
      elsif ok then
        check_report(c, s);
        if CACHE = 1 & clean & !ctx[c].locked then
          start_fill(c);
        endif;
        answer(c, ctx[c].val0, true);
      else
        if ctx[c].fails + 1 < RETRY_BUDGET then
          ctx[c].fails := ctx[c].fails + 1;
          clear_attempt(c);
          ctx[c].ph := C_BACKOFF;
        else
          -- the retry budget is spent: take the locked path on this candidate
          clear_attempt(c);
          ctx[c].locked := true;
          ctx[c].lease := L_NONE;
          ctx[c].v := evenize(r);
          undefine ctx[c].fails;
          take_or_wait(c);
          if ctx[c].ph != C_WAIT then
            issue_cas(c);
          endif;
        endif;
      endif;

    case CAS:
      assert ctx[c].ph = C_CAS "unexpected CAS completion";
      r := mem[o].ver;
      if r = t.ver then
        assert holder[o] = FREE "CAS took a lock that is held";
        holder[o] := c;
        set_ver(o, inc(r));
        ctx[c].v := r;
        if ctx[c].lease = L_EXPIRED then
          -- the lease ran out while the CAS was in flight
          release(c);
          answer(c, ABSENT, false);
        else
          if is_get(c) then
            rec_valid := true;
            rec_obj := o;
            rec_ver := r;
            rec_released := false;
            ctx[c].ph := C_LOBJ;
            send(RD_OBJ, c, o, false, 0, 0);
          elsif is_del(c) then
            ctx[c].ph := C_DBKT;
            send(RD_BUCKET, c, 0, false, 0, 0);
          else
            ctx[c].ph := C_LOBJ;
            send(RD_LINE0, c, o, false, 0, 0);
          endif;
        endif;
      elsif ctx[c].lease = L_EXPIRED then
        answer(c, ABSENT, false);
      elsif EXT > 0 & !is_get(c) & ctx[c].cond then
        -- An even old value is a failed attempt that restarts at the bucket
        -- read with e, because the object may have been deleted or moved.
        if even(r) then
          writer_fail(c);
        else
          ctx[c].ph := C_CASWAIT;
        endif;
      elsif even(r) then
        ctx[c].v := r;
        issue_cas(c);
      else
        ctx[c].v := inc(r);
        ctx[c].ph := C_CASWAIT;
      endif;

    case WR_LINE0:
      assert holder[o] = c "data write without the lock";
      mem[o].val0 := t.val;

    case WR_LINE1:
      assert holder[o] = c "data write without the lock";
      mem[o].val1 := t.val;

    case WR_CLEAR:
      assert holder[o] = c "slot clear without the lock";
      assert mem_slot = o "engine cleared a slot that links another object";
      mem_slot := EMPTY;

    case WR_FLAGS:
      assert holder[o] = c "flags write without the lock";
      mem[o].live := false;

    case WR_REL:
      assert holder[o] = c "release of a lock the engine does not hold";
      for j: QIdx do
        if j < qlen then
          assert !(q[j].ctx = c & (q[j].kind = WR_LINE0 | q[j].kind = WR_LINE1 |
                                   q[j].kind = WR_CLEAR | q[j].kind = WR_FLAGS))
            "release visible before its data";
        endif;
      endfor;
      assert inc(mem[o].ver) = t.ver "release over a version the lock did not set";
      set_ver(o, t.ver);
      holder[o] := FREE;
      -- an object the engine deleted is given up once its release lands
      if EXT > 0 then
        if !mem[o].live & mem_slot != o & !spare[o] then
          retire(o);
        endif;
      endif;

    endswitch;
  endrule;
endruleset;

-- cached attempt: the cache re-checks the entry and copies it, and the
-- validator takes the copy's line 0 as an object's first line

ruleset c: Ctx do
  rule "copy of the entry"
    ctx[c].ph = C_COPY
  ==>
  var o: Obj;
  begin
    -- the validator takes only an even first version
    if ent_valid & young(ent.obj, ent.bumps) & even(ent.ver) then
      o := ent.obj;
      ctx[c].obj := o;
      ctx[c].ver0 := ent.ver;
      ctx[c].val0 := ent.val;
      ctx[c].val1 := ent.val;
      ctx[c].bumps := ent.bumps;
      ctx[c].elig := false;
      ctx[c].live0 := true;
      ctx[c].quiet := true;
      for v: Ver do ctx[c].held[v] := false; endfor;
      note_held(o);
      ctx[c].ph := C_VER;
      send(RD_VER, c, o, false, 0, 0);
    else
      start_bucket(c);
    endif;
  endrule;

  -- a re-check that fails for a reason the model leaves open
  rule "copy refused"
    ctx[c].ph = C_COPY
  ==>
  begin
    start_bucket(c);
  endrule;
endruleset;

-- a cached attempt's re-read decided once its fill stamp is past LIFETIME
-- for a reason the model leaves open, which is stale whatever it returns

ruleset i: QIdx do
  rule "cached re-read past LIFETIME"
    CACHE = 1 & i < qlen & deliverable(i) & q[i].kind = RD_VER & is_cached(q[i].ctx)
  ==>
  var c: Ctx;
  begin
    c := q[i].ctx;
    qremove(i);
    start_bucket(c);
  endrule;
endruleset;

-- fill from a clean answer, committed unless the table was flushed since the
-- filling GET was admitted, or dropped (entry pinned, data port taken)

ruleset c: Ctx do
  rule "fill commits"
    CACHE = 1 & fill_valid[c]
  ==>
  begin
    if !fill[c].flushed then
      ent_valid := true;
      ent := fill[c];
      undefine ent.flushed;
    endif;
    drop_fill(c);
  endrule;

  rule "fill dropped"
    CACHE = 1 & fill_valid[c]
  ==>
  begin
    drop_fill(c);
  endrule;
endruleset;

-- The entry is replaced by a fill of another key or expires at any time.
-- Expiry keeps a fill stamp from wrapping into looking young, which the
-- model takes as given: an entry past LIFETIME stays past it.
rule "entry replaced or expired"
  CACHE = 1 & ent_valid
==>
begin
  clear_entry();
endrule;

rule "cache flushed"
  CACHE = 1 & CACHE_FLUSHES = 1 & flush_changes()
==>
begin
  flush_cache();
endrule;

-- A LIFETIME write flushes every table. One that raises the limit after the
-- unlink brings every fill stamp of the unlinked object back under it, and
-- host software may still reuse the object once the old limit has passed.
ruleset raise: boolean do
  rule "LIFETIME written"
    CACHE = 1 & LIFETIME_WRITES = 1 &
    (flush_changes() | raise & REUSE_OTHER_KEY = 1 & host_unlinked & !revived)
  ==>
  begin
    flush_cache();
    if raise & REUSE_OTHER_KEY = 1 & host_unlinked then
      revived := true;
    endif;
  endrule;
endruleset;

-- host writer: lock, two value lines, release

rule "host locks for a write"
  host_ph = H_IDLE & host_writes < HOST_WRITES & mem_slot != EMPTY &
  even(mem[mem_slot].ver)
==>
begin
  host_obj := mem_slot;
  assert holder[host_obj] = FREE "host lock over a held lock";
  holder[host_obj] := HOST;
  set_ver(host_obj, inc(mem[host_obj].ver));
  host_ph := H_W0;
endrule;

rule "host writes line 0"
  host_ph = H_W0
==>
begin
  mem[host_obj].val0 := V_HOST + host_writes;
  host_ph := H_W1;
endrule;

rule "host writes line 1"
  host_ph = H_W1
==>
begin
  mem[host_obj].val1 := V_HOST + host_writes;
  host_ph := H_WREL;
endrule;

rule "host releases a write"
  host_ph = H_WREL
==>
begin
  set_ver(host_obj, inc(mem[host_obj].ver));
  holder[host_obj] := FREE;
  linearize(V_HOST + host_writes);
  host_writes := host_writes + 1;
  host_ph := H_IDLE;
  undefine host_obj;
endrule;

-- host move of the key from object 0 to object 1

rule "host starts a move"
  HOST_MOVE = 1 & host_ph = H_IDLE & !host_moved & mem_slot = 0 & even(mem[0].ver)
==>
begin
  host_obj := 0;
  if MOVE_LOCK_RULE = 1 then
    holder[0] := HOST;
    set_ver(0, inc(mem[0].ver));
  endif;
  host_ph := H_MCOPY;
endrule;

rule "host copies the object"
  host_ph = H_MCOPY & (MOVE_LOCK_RULE = 1 | even(mem[0].ver))
==>
begin
  mem[NOBJ - 1].val0 := mem[0].val0;
  mem[NOBJ - 1].val1 := mem[0].val1;
  mem[NOBJ - 1].live := true;
  host_ph := H_MLINK;
endrule;

rule "host links the copy"
  host_ph = H_MLINK
==>
begin
  mem_slot := NOBJ - 1;
  if MOVE_LOCK_RULE = 1 then
    host_ph := H_MMARK;
  else
    host_ph := H_MLOCK;
  endif;
endrule;

rule "host locks the old object"
  host_ph = H_MLOCK & even(mem[0].ver)
==>
begin
  assert holder[0] = FREE "host lock over a held lock";
  holder[0] := HOST;
  set_ver(0, inc(mem[0].ver));
  host_ph := H_MMARK;
endrule;

rule "host marks the old object not live"
  host_ph = H_MMARK
==>
begin
  mem[0].live := false;
  host_ph := H_MREL;
endrule;

rule "host releases the old object"
  host_ph = H_MREL
==>
begin
  set_ver(0, inc(mem[0].ver));
  holder[0] := FREE;
  host_moved := true;
  host_ph := H_IDLE;
  undefine host_obj;
endrule;

-- host delete under the lock, then reuse of the memory for the same key

rule "host locks to delete"
  HOST_REUSE = 1 & host_ph = H_IDLE & !host_deleted & mem_slot != EMPTY &
  even(mem[mem_slot].ver)
==>
begin
  host_obj := mem_slot;
  holder[host_obj] := HOST;
  set_ver(host_obj, inc(mem[host_obj].ver));
  host_ph := H_DUNLINK;
endrule;

rule "host unlinks"
  host_ph = H_DUNLINK
==>
begin
  mem_slot := EMPTY;
  linearize(ABSENT);
  host_unlinked := REUSE_OTHER_KEY = 1;
  for c: Ctx do
    host_old[c] := active(c);
  endfor;
  host_ph := H_DMARK;
endrule;

rule "host marks not live"
  host_ph = H_DMARK
==>
begin
  mem[host_obj].live := false;
  host_ph := H_DREL;
endrule;

rule "host releases the deleted object"
  host_ph = H_DREL
==>
begin
  set_ver(host_obj, inc(mem[host_obj].ver));
  holder[host_obj] := FREE;
  host_deleted := true;
  host_ph := H_IDLE;
endrule;

-- Reuse only after every request alive at the delete has ended and its last
-- write has reached memory, with any even starting version.
ruleset nv: Ver do
  rule "host reuses the object"
    host_ph = H_IDLE & host_deleted & !host_reused & even(nv) &
    (forall c: Ctx do !host_old[c] | ctx[c].ph = C_DONE endforall) &
    (REUSE_WAITS_FOR_WRITES = 0 |
     forall j: QIdx do j >= qlen | !host_old[q[j].ctx] endforall)
  ==>
  begin
    mem[host_obj].ver := nv;
    mem[host_obj].live := true;
    host_reused := true;
    undefine host_old;
    if REUSE_OTHER_KEY = 1 then
      -- another key's object, never linked by this key's slot
      mem[host_obj].val0 := V_OTHER;
      mem[host_obj].val1 := V_OTHER;
      reuse_obj := host_obj;
      host_ph := H_IDLE;
      undefine host_obj;
    else
      mem[host_obj].val0 := V_REUSE;
      mem[host_obj].val1 := V_REUSE;
      host_ph := H_RLINK;
    endif;
  endrule;
endruleset;

rule "host links the reused object"
  host_ph = H_RLINK
==>
begin
  mem_slot := host_obj;
  linearize(V_REUSE);
  host_ph := H_IDLE;
  undefine host_obj;
endrule;

-- host delete of the key

rule "host locks to delete the key"
  host_ph = H_IDLE & host_dels < HOST_DELETES & mem_slot != EMPTY &
  even(mem[mem_slot].ver)
==>
begin
  host_obj := mem_slot;
  assert holder[host_obj] = FREE "host lock over a held lock";
  holder[host_obj] := HOST;
  set_ver(host_obj, inc(mem[host_obj].ver));
  host_dels := host_dels + 1;
  host_ph := H_KUNLINK;
endrule;

rule "host empties the slot"
  host_ph = H_KUNLINK
==>
begin
  mem_slot := EMPTY;
  linearize(ABSENT);
  retire(host_obj);
  host_ph := H_KMARK;
endrule;

-- host move of the key into a free object

-- The copy keeps the old version, so that a conditional request on e can
-- still match after the move, or with MOVE_NEW_VERSION takes any even
-- version, which the host software rules allow.

ruleset y: Obj do
  rule "host locks to move the key"
    host_ph = H_IDLE & host_moves < HOST_MOVES & mem_slot != EMPTY &
    y != mem_slot & even(mem[mem_slot].ver) & reclaimable(y)
  ==>
  begin
    host_obj := mem_slot;
    host_dest := y;
    assert holder[host_obj] = FREE "host lock over a held lock";
    holder[host_obj] := HOST;
    set_ver(host_obj, inc(mem[host_obj].ver));
    host_moves := host_moves + 1;
    host_ph := H_KLINK;
  endrule;
endruleset;

ruleset w: Ver do
  rule "host copies the key and stores the slot"
    host_ph = H_KLINK &
    (MOVE_NEW_VERSION = 0 & w = (mem[host_obj].ver + NVER - 1) % NVER |
     MOVE_NEW_VERSION = 1 & even(w))
  ==>
  begin
    claim(host_dest);
    mem[host_dest].ver := w;
    mem[host_dest].val0 := mem[host_obj].val0;
    mem[host_dest].val1 := mem[host_obj].val1;
    mem[host_dest].live := true;
    mem_slot := host_dest;
    retire(host_obj);
    note_key();
    undefine host_dest;
    host_ph := H_KMARK;
  endrule;
endruleset;

rule "host marks the old object not live"
  host_ph = H_KMARK
==>
begin
  mem[host_obj].live := false;
  host_ph := H_KREL;
endrule;

rule "host releases the old object"
  host_ph = H_KREL
==>
begin
  set_ver(host_obj, inc(mem[host_obj].ver));
  holder[host_obj] := FREE;
  host_ph := H_IDLE;
  undefine host_obj;
endrule;

-- host insert of the key into the empty slot

-- The free object keeps its own even version, which may equal the e of a
-- request still in flight.

ruleset y: Obj do
  rule "host inserts the key"
    host_ph = H_IDLE & host_ins < HOST_INSERTS & mem_slot = EMPTY & reclaimable(y)
  ==>
  begin
    claim(y);
    mem[y].val0 := V_INS + host_ins;
    mem[y].val1 := V_INS + host_ins;
    mem[y].live := true;
    mem_slot := y;
    linearize(V_INS + host_ins);
    note_key();
    host_ins := host_ins + 1;
  endrule;
endruleset;

-- end of a run: every request answered and the fabric drained
rule "quiescent"
  qlen = 0 & host_ph = H_IDLE &
  (forall c: Ctx do ctx[c].ph = C_DONE endforall)
==>
begin
endrule;

-- Limit the version steps within one attempt so that neither its two samples
-- nor a record's three versions can alias by wrapping. At 32 bits this takes
-- about 2^31 writes during one request lifetime.
assume "no wrap within an attempt"
  forall c: Ctx do
    isundefined(ctx[c].bumps) | ctx[c].bumps < NVER - 2 | is_cached(c)
  endforall;

invariant "odd version exactly while a lock is held"
  forall o: Obj do
    even(mem[o].ver) = (holder[o] = FREE)
  endforall;

invariant "at most one engine owner and no owner in its own chain"
  forall j: QIdx do
    j >= clen | chain[j] != owner
  endforall;

invariant "every request answered once and only at the end"
  forall c: Ctx do
    ctx[c].answered = (ctx[c].ph = C_DONE)
  endforall;
