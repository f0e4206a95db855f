Protocol models
===============

The lock-elision protocol and the ``ukv_ctx`` event pipeline are checked with
two Murphi models before their RTL is written. The message model
(``model/ukv_protocol.m``) contains GETs, locked GETs, PUTs and, since release
1.1, conditional PUTs and DELETEs of the engine, a host thread that writes,
moves, deletes, inserts and reuses objects, and a fabric that reorders
transactions as far as the ordering rules allow. Since release 1.3 it also
holds an entry of the hot-object cache, with the GETs that fill it and the
GETs that answer from it after one version read. The pipeline model
(``model/ukv_ctx_pipe.m``) runs the event pipeline of ``ukv_ctx`` cycle by
cycle with its context table, its conflict table and its interlock, and since
release 1.2 the follower bookkeeping of multi-GET batches. Both are checked by
rumur at the smallest sizes at which requests collide.

Running the models
------------------

You run both models with ``make model``, which is not part of CI because its
runs take about 48 minutes at two threads. The target is defined in
``model/model.mk`` and also works on its own as
``make -f model/model.mk model`` from the repository root. It installs the
Debian package ``rumur`` when the tool is missing, writes each configuration
into ``build/model/``, compiles the generated C with ``-O2 -mcx16`` and runs
the verifier with all hardware threads (one for a planted run). You can set
``MODEL_THREADS=2`` to share the machine, and ``MODEL_ONLY`` to a list of run
names to make only those runs. Each run either must pass or, for a planted
fault, must fail with a named check. The target fails if any run does not end
as expected, and it prints the states explored and the wall time of each run.

A configuration sets the constants at the top of a model. The planted runs
of release 1.0 turn one rule of the protocol off with a constant, which shows
that the checks can see the fault that the rule prevents. The release 1.1
faults are kept as patches in ``model/planted/`` instead. The target applies
each patch to its copy of the model in ``build/model/``, so the model itself
holds no switch for them. These patches are deliberate test faults:

.. list-table:: Test faults of release 1.1
   :header-rows: 1
   :widths: 28 72

   * - Patch
     - Deliberate fault
   * - ``cas_even_mismatch``
     - A conditional CAS that returns an even old value other than e answers
       VERSION_MISMATCH with that value instead of restarting at the bucket
       read
   * - ``search_stored_line``
     - The slot search of a DELETE under the lock compares the slot with the
       stored candidate, which its own bucket read has overwritten, so the
       candidate slot matches whatever it links now
   * - ``get_report_locked_v``
     - A locked GET answers with the version v its CAS took, as release 1.0
       did, instead of v+2
   * - ``get_report_first_version``
     - A GET attempt that a lock record excused answers with its first
       version instead of the record's v+2
   * - ``mismatch_compare_value``
     - A conditional request that restarted after an even CAS result answers
       VERSION_MISMATCH with its CAS compare value e instead of the version
       its new first-line sample found

The release 1.2 faults of the pipeline model are patches as well, and are
also deliberate test faults:

.. list-table:: Test faults of release 1.2
   :header-rows: 1
   :widths: 28 72

   * - Patch
     - Deliberate fault
   * - ``share_no_interlock``
     - Follower and leader events are not interlocked by the leader's
       context, neither at admission nor at the replay verdict
   * - ``share_replay_race``
     - A follower's replay verdict is not interlocked with its leader's
       events, and nothing is forwarded in its place
   * - ``share_no_hold``
     - A leader sends its first bucket read at its own admission instead of
       waiting for the last admission of its batch

.. list-table:: Test faults of release 1.3
   :header-rows: 1
   :widths: 28 72

   * - Patch
     - Deliberate fault
   * - ``cache_hit_no_compare``
     - A cached attempt is a hit on any even version that its re-read
       returns, without comparing it with the cached version
   * - ``cache_hit_no_lifetime``
     - The verdict on a cached attempt's re-read leaves out the LIFETIME
       check of the copy's fill stamp (the copy's re-check keeps it)
   * - ``cache_hit_cached_version``
     - A hit that a read-only lock record excused reports the cached version
       instead of the record's v+2
   * - ``cache_stale_object_read``
     - A stale cached attempt goes on to an object read at the cached line
       address instead of its bucket read
   * - ``cache_fill_across_flush``
     - A fill commits even though its table was flushed after the filling
       GET was admitted

.. list-table:: Runs of ``make model``
   :header-rows: 1
   :widths: 22 38 16 12 12

   * - Run
     - Configuration
     - Expected
     - States
     - Time (s)
   * - protocol
     - 2 GETs, 1 PUT, 3 host writes, retry budget 2
     - pass
     - 4,925,294
     - 80.8
   * - protocol_two_puts
     - 2 GETs, 2 PUTs, 2 host writes, retry budget 1
     - pass
     - 8,811,067
     - 165.2
   * - protocol_move
     - 2 GETs, 1 PUT, 2 host writes, one move
     - pass
     - 7,037,766
     - 110.7
   * - protocol_reuse
     - 2 GETs, 1 PUT, 2 host writes, one delete and reuse
     - pass
     - 6,580,445
     - 100.3
   * - protocol_delete
     - 1 GET, 1 DELETE of either kind, 1 host write, delete, move and
       insert, 2 objects, retry budget 2
     - pass
     - 993,264
     - 12.0
   * - protocol_cond_put
     - 1 GET, 1 conditional PUT, host as above
     - pass
     - 783,043
     - 9.2
   * - protocol_put_delete
     - 1 GET, 1 PUT, 1 DELETE, 1 host write, move and insert, 2 objects
     - pass
     - 863,138
     - 12.3
   * - protocol_get_version
     - sizes of protocol, with the GET version check
     - pass
     - 5,027,202
     - 153.1
   * - protocol_get_version_reuse
     - sizes of protocol_reuse, with the GET version check
     - pass
     - 6,777,470
     - 178.8
   * - protocol_move_version_delete
     - sizes of protocol_delete, with a move to any even version and the GET
       version check
     - pass
     - 4,109,975
     - 127.0
   * - protocol_move_version_put
     - sizes of protocol_cond_put, with a move to any even version and the
       GET version check
     - pass
     - 3,210,840
     - 96.7
   * - protocol_get_version_cond
     - 2 GETs, 1 conditional PUT, 1 host write, one move to any even
       version, 2 objects, retry budget 1, GET version check
     - pass
     - 9,604,472
     - 204.6
   * - pipe
     - 3 contexts, 1 conflict entry, 2 full hashes
     - pass
     - 635,921
     - 15.9
   * - pipe_two_entries
     - 3 contexts, 2 conflict entries, 3 full hashes
     - pass
     - 3,301,591
     - 78.8
   * - pipe_share
     - 2 contexts, 2 conflict entries, 2 full hashes, batches of 2 keys
     - pass
     - 88,245
     - 2.5
   * - pipe_share_single
     - 3 contexts, 2 conflict entries, one batch of 2 keys, single PUTs
     - pass
     - 4,041,475
     - 143.7
   * - pipe_share_forward
     - sizes of pipe_share, replay verdicts forwarded instead of held
     - pass
     - 88,005
     - 2.6
   * - planted_move_unlocked
     - move without the move rule
     - GET value check fails
     - 545,163
     - 13.1
   * - planted_record_wrap
     - record used by any attempt, 4 host writes
     - mixed value
     - 3,732,151
     - 97.7
   * - planted_record_reuse
     - record used by any attempt, delete and reuse
     - mixed value
     - 1,410,196
     - 29.9
   * - planted_release_ro
     - release written with RO set
     - release before data
     - 3,117
     - 0.1
   * - planted_lease_release
     - lease expiry releases a confirmed PUT lock
     - mixed value
     - 31,356
     - 0.6
   * - planted_reuse_early
     - reuse before the last write has landed
     - lock check fails
     - 11,785
     - 0.2
   * - planted_no_interlock
     - no interlock on the conflict entry
     - two owners
     - 5,715
     - 0.1
   * - planted_wake_race
     - no entry interlock against WAKE events
     - waiter lost
     - 60,470
     - 2.3
   * - planted_wake_race_owner
     - as above, chain, owner, idle and sharing checks off
     - lock event from a non-owner
     - 231,311
     - 6.3
   * - planted_share_no_interlock
     - test fault ``share_no_interlock``, sizes of pipe_share
     - context leaked
     - 15,498
     - 0.6
   * - planted_share_replay_race
     - test fault ``share_replay_race``, sizes of pipe_share
     - context leaked
     - 46,800
     - 1.8
   * - planted_share_no_hold
     - test fault ``share_no_hold``, sizes of pipe_share
     - leader freed while a follower waits
     - 13,935
     - 0.7
   * - planted_cas_even_mismatch
     - test fault ``cas_even_mismatch``, sizes of protocol_delete
     - mismatch on a version the key never held
     - 4,372
     - 0.1
   * - planted_search_stored_line
     - test fault ``search_stored_line``, sizes of protocol_delete
     - engine cleared another object's slot
     - 13,169
     - 0.2
   * - planted_get_report_locked_v
     - test fault ``get_report_locked_v``, sizes of protocol_get_version
     - GET version does not go with its value
     - 119,270
     - 4.0
   * - planted_get_report_first_version
     - test fault ``get_report_first_version``, sizes of
       protocol_get_version
     - GET version does not go with its value
     - 353,513
     - 12.6
   * - planted_mismatch_compare_value
     - test fault ``mismatch_compare_value``, sizes of
       protocol_move_version_delete without host writes, deletes and inserts
     - VERSION_MISMATCH other than the linked object's version
     - 16,543
     - 0.4
   * - cache
     - 2 GETs, 1 PUT, 2 host writes, retry budget 1, flushes, cache entry
     - pass
     - 2,762,578
     - 58.5
   * - cache_three_gets
     - 3 GETs, 1 host write, retry budget 1, flushes, cache entry
     - pass
     - 754,102
     - 20.1
   * - cache_reuse
     - sizes of cache with 1 host write, one delete and reuse for another
       key
     - pass
     - 2,067,761
     - 55.5
   * - cache_lifetime_write
     - sizes of cache_reuse, LIFETIME writes
     - pass
     - 2,404,450
     - 64.8
   * - cache_lifetime_write_no_rule
     - cache_lifetime_write without the rule that a hit after a flush is
       stale
     - GET version does not go with its value
     - 36,211
     - 1.0
   * - planted_cache_hit_no_compare
     - test fault ``cache_hit_no_compare``, sizes of cache with 1 host
       write
     - GET version does not go with its value
     - 3,072
     - 0.1
   * - planted_cache_hit_no_lifetime
     - test fault ``cache_hit_no_lifetime``, sizes of cache_reuse
     - GET version does not go with its value
     - 17,637
     - 0.4
   * - planted_cache_hit_cached_version
     - test fault ``cache_hit_cached_version``, sizes of cache_three_gets
     - GET version does not go with its value
     - 601,018
     - 30.4
   * - planted_cache_stale_object_read
     - test fault ``cache_stale_object_read``, sizes of cache_reuse
     - GET version does not go with its value
     - 94,602
     - 2.7
   * - planted_cache_fill_across_flush
     - test fault ``cache_fill_across_flush``, sizes of
       cache_lifetime_write
     - GET version does not go with its value
     - 476,373
     - 18.9

Times were measured by ``make model MODEL_THREADS=2`` on an 8-core machine
that was shared with other jobs at the time, so a quiet machine runs faster.
The whole target took 17 minutes 47 seconds of wall time in that run, compilation
included, before the eight runs of the GET version and the move to a new
version were added. Those eight were measured one at a time with
``make model MODEL_THREADS=2 MODEL_ONLY=...`` on the same shared machine.
Their runs took 778 s, and the generation and compilation of each took about
36 s, so the whole target is now estimated at 36 minutes. The whole target
has not been timed since. The six release 1.2 runs were measured together
with ``make model MODEL_THREADS=2 MODEL_ONLY=...`` on the same shared
machine. Their runs took 152 s, and 4 minutes 23 seconds with generation and
compilation, which brings the estimate of the whole target to about 40
minutes. The ten release 1.3 runs were measured together in the same way, with
protocol_reuse after them. Their runs took about 255 s, and the whole
command took 10 minutes 24 seconds, of which protocol_reuse took 110 s and
its generation and compilation about 36 s. This brings the estimate of the
whole target to about 48 minutes. The state count
of cache_lifetime_write is that of its first counterexample at two threads.
To check that the cache constants leave the earlier runs as they were,
protocol_get_version_reuse, planted_reuse_early and protocol_reuse were run
again on the new model and explored the same 6,777,470, 11,785 and
6,580,445 states as before. A planted
run uses one
thread and stops at its first error, which is the shortest counterexample, so
its state count is the number explored up to that error.

Message model
-------------

The model holds one key K in one bucket slot. Its object has two 64-byte
lines, a version of 3 bits (so that versions wrap within a run), a live bit,
and a value identifier in each line. The key never changes, so the key field
is not modelled. When a move is configured, a second object receives the copy.

Each engine context serves one request. A GET reads the bucket, then the
object as one read request, then the version. Line 0 is sampled when the read
is delivered and line 1 at any later point, in address order, as each line's
completion is formed. The validator declares a hit when both versions are
equal and even, or when both fall in the versions v, v+1 and v+2 of a valid
read-only lock record whose condition holds (see below). A failed attempt
backs off and restarts at the bucket read, and after the retry budget the GET
takes the locked path. The locked path and the PUT follow the architecture:
CAS from the latest even version seen, retry at once on an even result and
after backoff on an odd one, a lease that starts with the first CAS and can
expire at any point until the lock is confirmed, the read and check of key and
live bit under the lock, release and restart on a failed check, and posted
data writes with RO set followed by a release with RO clear.

The conflict entry of the key is modelled as it behaves, not cycle by cycle
(that is the pipeline model's job). A GET admitted while the entry is owned
waits in the chain, a PUT or a GET that reaches the locked path owns the entry
or waits, and the chain is served in order when ownership ends.

The outbound queue keeps every TLP in issue order. The fabric delivers any
TLP that no earlier queued TLP blocks. Only a posted write blocks, and it
blocks every later read or CAS, and every later posted write without RO. Reads
and CAS may therefore pass each other but never an earlier posted write, and a
data write with RO may pass anything. Each line of a PUT is its own posted write.
Completions return to the engine in any order across requests, and the engine
takes each at once, which costs no generality because a context has only one
request outstanding.

The host thread locks with the same CAS, writes line 0 and then line 1, and
releases. It keeps the driver rules: a slot changes by one store, an object is
written only under its lock, and an unlinked object is marked not live under
its lock and not written again. A move locks the old object, copies it into
the new one, stores the slot, marks the old object not live and releases it.
A delete locks the object, empties the slot, marks the object not live and
releases it. The object is reused for K, with any even version, only after
every request alive at the delete has answered and its last write has reached
memory.

The checks are:

- A GET returns a value whole (both lines carry the same identifier), and the
  value is one that K held at an instant within the request's lifetime. A
  NOT_FOUND is checked in the same way. Each GET keeps the set of values K
  held since its admission. K's value changes when a host write releases,
  when a delete or reuse stores the slot, and when an engine PUT's release
  enters the outbound queue.
- No release reaches memory while a data write of the same request is still
  queued.
- The version is odd exactly while one writer holds the lock, every CAS that
  succeeds finds the lock free, and every read under the lock, data write and
  release is made by the holder.
- Every request is answered once, and every completion arrives in a state that
  expects it (an unexpected completion is an error).
- No state is stuck: a state with no enabled transition is a deadlock unless
  every request has been answered, the queue is empty and the host is idle.

Within one attempt the version is assumed to step fewer than 2^VBITS - 2
times. Without the margin of 2, the record's three versions alias with an
attempt that sampled its first version a full wrap earlier. At 32 bits this
needs about 2^32 version steps during one request lifetime, which the
maximum request lifetime excludes.

The message model leaves out the following. A key mismatch and candidate
lists are not modelled, because there is only one key. TOO_LARGE, error
completions, completion timeouts and CAS timeouts are absent, and so are
reset, MMIO and IDO (there is one requester). Credits are abstracted into the
fabric's freedom to delay any TLP. Backoff, lease and request lifetime are
nondeterministic rather than timed. The host writes its two lines in one fixed
order, which the seqlock makes immaterial. Only safety and deadlock are
checked. A CAS retry loop against a host that keeps the lock is a cycle in the
state graph and is not checked for progress, which the lease covers in the
RTL.

Conditional requests and DELETE
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The release 1.1 runs set ``NDEL``, ``COND`` and the host operation counts,
with one GET. Two runs take one engine writer, a DELETE that may be
unconditional or conditional, or a conditional PUT, with every host
operation and a retry budget of 2. A third run takes an unconditional PUT
and an unconditional DELETE together with a retry budget of 1 and no host
delete, which checks their conflict chain. A conditional writer picks its
expected version e from 0 and 2 at admission (``NE``), so that it may match
at the first sample, never match, or match only after a host write. An odd e
is answered at once by ``ukv_rx`` and is not modelled. Versions have 3 bits.

Before the lock, a writer reads the bucket and the first line of the linked
object. A line that is not live is a failed attempt. A conditional writer
then compares the sampled version s with e. An even s other than e answers
VERSION_MISMATCH at once, and an equal s or an odd one sends the CAS with the
compare value e, which stays fixed for the whole CAS loop. A failed
conditional CAS with an odd old value is retried after a backoff with e. One
with an even old value is a failed attempt, so the writer backs off and
starts again at the bucket read with e while its lease keeps running. After
``RETRY_BUDGET`` failed attempts the writer answers BUSY, and the lease can
expire during the backoff and the reads of a restart as well. An
unconditional writer keeps the release 1.0 loop.

Once a DELETE holds the lock, it reads the bucket again and looks for the
slot that links the object its lock took. When it finds the slot, it queues
the slot clear and the flags write, both with RO set, then the release with
RO clear, and answers OK. When the slot links anything else or nothing, it
releases and restarts at the bucket read on the locked path. The waiters
that its final release wakes start at the bucket read, a locked GET
included.

The host runs at most one operation of each kind, each under the object's
lock and in any order with the engine:

- A write of both value lines.
- A delete, which empties the slot, marks the object not live and releases
  it.
- A move into a free object that keeps the version. The host copies the
  object, stores the slot, marks the old object not live and releases it.
- An insert, which writes the key into a free object at its own even version
  and fills the empty slot.

An object is free after it was unlinked, and host software may take it once
every request alive at the unlink has answered and its last write has
reached memory. For an object that an engine DELETE removed, the wait counts
from the landing of its release, where host software can see the deleted
bit. Two objects and one slot give every case of the design review, the
delete and insert of DR-13 and the move of DR-12 among them. The engine
never sees a slot of another key, because a key mismatch is settled by the
release 1.0 candidate rule.

These runs add the following checks to those above:

- A conditional request applies only when the version its lock took equals
  e. A PUT applies when its check under the lock passes, and it must then
  also find the object linked. A DELETE applies when its slot search finds
  the slot.
- VERSION_MISMATCH reports a version that the linked live object of the key
  held at some instant since the request was admitted. Each conditional
  request keeps that set of versions.
- Every answer, including NOT_FOUND and the value of a GET, is checked
  against the values that the key held since the request was admitted. A
  DELETE sets the key's value to absent when its writes are queued, so a GET
  admitted after the DELETE answered cannot return the old value unless the
  host inserted the key again.
- A slot clear of the engine lands only on a slot that links the object the
  engine holds the lock of.
- The release of a DELETE never lands before its slot clear and flags
  write, and no state is stuck.
- VERSION_MISMATCH reports the version of the object that the slot links at
  the first-line sample, as well as a version the live key held.

GET version and renumbering move
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two constants add the version that a GET reports and a move that gives the
key a new version. With ``GET_VERSION`` set, a GET answered OK reports the
version the interface specification gives. That is the first version of a
plain hit, v+2 of the record for an attempt that a read-only lock record
excused, and v+2 for the locked GET itself, where v is the version its CAS
took. The GET then also checks the live bit in line 0, as the header check of
the specification asks, and an object that is not live fails the attempt.
Without that check the optimistic GET may read an unlinked object, whose
version the key never held, and the value check alone does not need it.

Each GET attempt keeps, from its line 0 sample, the versions at which the
linked live object held the value that line 0 returned, and whether a writer
other than an engine read-only lock has touched the object since. The check
is that the reported version goes with the returned value:

- The linked live object held that version with that value at an instant
  since line 0 was sampled, or an engine read-only lock holds it now with
  that value and its release will write that version.
- When no other writer has touched the object since line 0 was sampled, the
  reported version is the one the object holds once the engine's read-only
  lock is released. This is the rule that lets you use the version as the
  expected version of a conditional request. The release 1.0 report of v
  fails it.

With ``MOVE_NEW_VERSION`` set, the host move of the release 1.1 runs gives
the copy any even version instead of the old one, which the host software
rules of the interface specification allow. The runs with it keep every
check of the release 1.1 runs and add the GET version check. A conditional request on the old version then restarts
after its CAS fails and answers VERSION_MISMATCH with the new version, or
applies when the new version equals e.

The release 1.1 runs leave out the following. There is one slot and one
key, so a second slot and a neighbour key are not modelled. Completion errors
under the lock, the lease under the lock, the request lifetime and reset with
its repair are absent as in release 1.0. The model holds one read-only lock
record, so the choice of the newest of several records that excuse an attempt
is not checked. With a conditional writer, the GET version is checked either
with one GET, or with two GETs and only a host write and a move, and an
engine DELETE runs with one GET only. Conditional writers are not run
together with a second writer. With a PUT, a DELETE, either of them
conditional and every host operation, the run had explored 11.8 million states in 219 s at retry budget
2, and 18.7 million in 298 s at retry budget 1, with states still queued
both times, so both were stopped.

Multi-GET batches
~~~~~~~~~~~~~~~~~

The message model is not extended for release 1.2, because a batch changes no
message of the lock-elision protocol. A follower takes its leader's bucket
line instead of reading the bucket itself, and that line is a bucket sample
like any other. The leader's first bucket read is held until every key of the
batch has been admitted, so the shared sample is taken after the admission of
each key that uses it. The protocol's argument for a bucket read therefore
covers a shared line, as if the follower's own read had been delayed to the
leader's, and each key is linearized on its own by its own later reads. Only
a good first line is shared, so a failed or refused leader read gives the
follower nothing it could not get from its own failed read.


Hot-object cache
~~~~~~~~~~~~~~~~

With ``CACHE`` set, the message model holds one cache entry for the key. The
entry keeps the object's line address, the version and the value that a
clean GET read, and a ghost count of the object's version steps since that
GET sampled line 0. A run starts with the entry holding the initial value at
version 0, as if a GET before the first admission had filled it. The cache
runs also set ``GET_VERSION``, because the copy's header check needs the live
bit and a hit reports a version.

A GET whose optimistic attempt sampled two equal even versions, with no lock
record excusing them and the live bit set, answers OK and hands a fill to the
cache with its answer. The fill carries line 0's version and value, and
whether the table has been flushed since the GET was admitted. At any later
point it commits into the entry, unless the table was flushed since that
admission, or it is dropped, which stands for a pinned entry or a data port
taken by a copy. The valid bit that a fill clears at its first line is
covered by the entry's replacement, which may happen at any time.

A GET admitted while the entry is valid and its conflict entry is free uses
the entry for its first attempt. It requests a copy, and the cache re-checks
the entry when it takes the request, so the entry may have been replaced,
filled again or flushed since the hint. A valid entry whose fill stamp passes
the LIFETIME check and whose version is even gives the validator its line 0,
and the GET sends the version re-read to the entry's line address. A copy
may also be refused, and a re-read judged stale whatever it returns, at any
time for a reason the model leaves open (cache bit clear, or a fill stamp
that has aged without a reuse). The validator decides
the re-read as it decides any GET: equal even versions, or versions that the
read-only lock record excuses under its usual condition, and a fill stamp
that still passes the LIFETIME check. The copy's arrival counts as the
arrival of line 0 for the record's mark. A hit answers the cached value with
the cached version, or with v+2 when the record excused it. Every other
outcome is stale and sends the GET to its bucket read at once, with no
failed attempt counted, and the GET then runs as an ordinary GET. A cached
attempt never fills.

Cycles are not counted, so the LIFETIME check is abstracted. A fill stamp
fails it in two cases:

- The object has been reused for another key. Host software reuses the
  memory at least LIFETIME cycles after the unlink, and every fill stamp of
  the object is the admission of a GET that read the object while it was
  linked, which was before the unlink. From the reuse on, every entry, fill
  and copy of the object is past LIFETIME. No GET admitted after the unlink
  can fill from the object, because the slot is empty, and the model asserts
  this.
- The object's version has stepped 2\ :sup:`VBITS` - 2 times since the
  filler sampled line 0. Under the wrap assumption this takes longer than
  LIFETIME cycles.

Expiry is modelled together with replacement as a clearing of the entry that
may happen at any time. Clearing is always safe, so the time of expiry does
not matter to the checks. What expiry must give is that a fill stamp past
LIFETIME never looks young again, which a 32-bit stamp would do after
2\ :sup:`32` cycles. The model takes that as given, because the entry is
cleared within 2\ :sup:`31` cycles of its fill stamp. Once past LIFETIME, a
stamp stays past it except after a LIFETIME write.

With ``REUSE_OTHER_KEY`` set, the host delete of the release 1.0 reuse runs
is followed by a reuse of the memory for another key. The object is written
with another value, the live bit and any even version, and the key's slot
stays empty. The reuse waits, as before, until every request alive at the
unlink has answered and its last write has reached memory. The host's later
writes to the other key are stood for by the free choice of the version.

``CACHE_FLUSHES`` adds a flush of the table at any time. It clears the
entry and marks every fill in flight and every GET in flight as flushed
since admission. ``LIFETIME_WRITES`` adds a LIFETIME write, which flushes as
well. When it comes after the unlink, it may raise the limit above the age of
every fill stamp of the object, while host software may still reuse the
object once the old limit has passed since the unlink. Every fill, entry and
copy of the object then passes the LIFETIME check again.

``STALE_AFTER_FLUSH`` turns on the engine's rule that a cached attempt whose
table has been flushed since its admission is stale at its verdict.
``ukv_ctx`` decides this from the flush generation it samples at admission
for the fill. Every cache run sets it except cache_lifetime_write_no_rule,
which shows the counterexample that made the rule part of the
specification: a GET copies an entry of an unlinked object, a LIFETIME write
raises the limit, host software reuses the memory once the old limit has
passed, and the version read passes the new limit, so the GET answers the
deleted key's value.

Versions have 3 bits, as in the other runs. The wrap assumption of a GET
attempt is kept for ordinary attempts. A cached attempt is not cut by it,
because its versions reach back to the filler's line 0, and instead fails the
LIFETIME check after 2\ :sup:`VBITS` - 2 steps, as above.

The checks are those of the GET version runs, and they apply to a hit as to
any GET. The value of a hit is one that the key held at an instant within
the hit's lifetime, and the version it reports goes with that value, or is
the version that the engine's own read-only lock will release.

.. list-table:: Cache runs
   :header-rows: 1
   :widths: 30 70

   * - Run
     - What it covers
   * - cache
     - 2 GETs, 1 PUT, 2 host writes, retry budget 1, flushes. Hits, stale
       copies after a host write, an engine PUT or a read-only lock, fills
       and refills, and a locked GET of a GET that failed once.
   * - cache_three_gets
     - 3 GETs, 1 host write, retry budget 1, flushes. One GET fills after a
       host write while another takes the read-only lock, so that a third
       GET's copy meets the lock (DR-22 of the design review).
   * - cache_reuse
     - 2 GETs, 1 PUT, 1 host write, retry budget 1, flushes, one delete and
       reuse of the memory for another key at any even version.
   * - cache_lifetime_write
     - cache_reuse with LIFETIME writes.
   * - cache_lifetime_write_no_rule
     - cache_lifetime_write without ``STALE_AFTER_FLUSH``, which must fail.

The cache runs leave out the following:

- There is one key, so hash collisions, a key mismatch in a copy and the
  next candidate are not modelled (DR-23).
- A value is one identifier in each of two lines, and a copy moves the
  entry's value whole, so the copied line count of DR-21 is not modelled.
- Re-reads do not fail, so ``VD_STALE_ERR`` and its error restart are
  absent.
- Pins, the data port, the hint's timing and the single-cycle flush are
  replaced by free choices of the fill drop, the entry's clearing and the
  copy's refusal. The SymbiYosys proof of ``ukv_cache`` covers them.
- One entry, one table and one object. A move, an insert and the reuse of
  the memory for the same key are not run with the cache, and the model
  refuses the release 1.1 host operations with ``CACHE`` set.
- MULTI_GET keys with hints, reset, and the request lifetime limit.
- Liveness beyond deadlock freedom.

While the runs were built, ``cover`` statements in a temporary copy of the
model (not kept, because rumur fails a run whose cover point is never hit)
showed that the passing runs reach hits on the cached version, stale copies
whose re-read returned the cached version past LIFETIME, fills over a valid
entry and fills dropped after a flush, and that cache_three_gets reaches a
hit excused by a read-only lock (432 times).


Pipeline model
--------------

The model has four stages. The arbiter takes one event a cycle into S0, and a
pending WAKE takes precedence over the other events. S1 reads the context
state and the conflict entry, S2 decides, and S3 writes the context, the chain
link and the entry and emits the command. An event whose context or conflict
entry equals that of an event in S1, S2 or S3 is held at S0, and nothing is
forwarded. A read in S1 sees the table as it was before the S3 write of the
same cycle.

The conflict entry holds an owner valid bit, the owner context, the owner's
full hash, and the chain's head and tail, and each context holds its next
pointer. Entry index is the hash modulo the number of entries, which stands
for hash bits 7 to 0. The other units are replaced by a free choice of the
next event for each context and of its outcome: admission as a GET or PUT on
any hash, a validator verdict (hit or NOT_FOUND, retry, or locked path),
backoff expiry, a lock event (release with restart, or the final exit), and
response done. Each context has at most one event outstanding, and it
becomes eligible for arbitration only after S3 has emitted the command it
answers. The arbiter may take any eligible event or none, so every
arbitration order is covered. Contexts are reused after response done, so runs
are unbounded.

The checks are:

- A WAKE finds its context waiting (no context is woken twice).
- A context on the locked path is the owner recorded in its entry (no two
  owners), and a lock event comes from the owner.
- When no event for an entry is in the pipeline and no WAKE is pending for
  it, the chain from head to tail holds exactly the contexts waiting on that
  entry (no waiter is lost or duplicated).
- When the pipeline is empty, no WAKE is pending and every context is free or
  waiting, no context waits and every entry is free.
- An event is held at S0 for at most three cycles, so the pipeline cannot
  deadlock.

The pipeline model leaves out the free list, the timing wheel, the retry
counter and every field of the context table that the conflict logic does not
read, and it does not check fairness among new events. A run with four
contexts and one entry passed with 21,732,823 states in 240 s, and it is not
part of ``make model`` to keep the target short.

Follower bookkeeping
~~~~~~~~~~~~~~~~~~~~

With ``BATCH`` set, an admission may also be a key of a multi-GET batch of
two keys. A batch starts only when two contexts are free, and no other
admission comes between its keys, which arrive in index order but may be
delayed by any number of cycles. Key 1 either shares the bucket of key 0
(group 0) or has its own. The first key of group 0 that does not join a
conflict chain leads the group, and a later key of the group that does not
join a chain follows it. A chained key, a group of one and a leader that is
the last key run as ordinary GETs.

The model keeps, for each context, its share role, a follower's leader and
the lines and releases it has taken. Each leader has a follower count and a
parked event. The bookkeeping is read in S1 and written in S3, like the
context table:

- A leader that is not the last key is held without a bucket read. The
  decision of the last admission starts it.
- The verdict on a leader's first read serves its waiting followers when the
  read returned a good line. A hit, a NOT_FOUND, a retry and the locked path
  all stand for such a read, because the model's verdict covers the whole
  attempt. Each follower then has a replay verdict outstanding, which runs as
  an ordinary verdict and takes one off the leader's count. A failed first read (error restart) or an answer
  without a line (lifetime limit, or no error restart left) releases them
  instead and sets the count to zero. A released follower is charged an error
  restart and backs off to its own bucket read, or answers ERROR.
- A leader with a non-zero count parks its backoff expiry (the next bucket
  read), a restart of the locked path and its done (the free). The replay
  verdict that takes the count to zero resumes the parked event.
- A follower's admission and replay verdict carry the leader's context, and
  every other event carries its own. An event is held at S0 while an event
  with the same leader context is in S1, S2 or S3. At this size the later key
  of a batch carries the context of key 0, so a batch's admissions are
  interlocked as well.

``SHARE_FORWARD`` = 1 checks the other form of the interlock. A replay verdict
and its leader's events pass each other, a leader decides to park from its
count less the replay verdicts of its followers in S2 and S3, and a parked
leader is resumed in any cycle its count is zero. This is the form that
``ukv_ctx`` uses.

The checks are the four below, together with those of the conflict table:

- No context is leaked. When the pipeline is empty, no WAKE or batch key is
  pending and no context has an event outstanding, every context is free.
- A leader is never freed while a follower of it waits for its line or has a
  replay verdict outstanding.
- A follower count never goes negative.
- Every follower takes exactly one line or one release.

``pipe_share`` and ``pipe_share_forward`` run batches for ever on two
contexts, so a follower event and its leader's event meet on two conflict
entries. ``pipe_share_single`` adds a third context for single PUTs, so that
a batch key can join a conflict chain and the next key leads, but it admits
one batch only. Two runs with unbounded batches on three contexts and single
PUTs passed, with 9,912,756 states in 338 s on one entry and 15,947,280
states in 526 s on two, and they are not part of ``make model`` to keep the
target short. The same on two entries with single GETs as well was stopped
unfinished after 10 minutes and 15.2 million states. The model leaves out the group table of more than two keys, the
lifetime limit of a waiting follower, the replay path and the validator,
whose timing is a free choice, and the quarantine refusal, which acts as a
failed first read.

Decisions for the specification
-------------------------------

The models fix the following points, which the specification states.

- An engine PUT takes effect when its release enters ``ukv_txq``. A host write
  takes effect at its release store, and a delete or reuse at its slot store.
  Later reads cannot pass the release, so the PUT may answer at any time after
  that point.
- A read-only lock record holds the object and the version v that the locked
  GET's CAS took. It is made when that CAS succeeds within the lease. When the
  release is issued, the record marks every context whose current attempt has
  received line 0 of that object. An attempt may treat versions v, v+1 and v+2
  as unchanged only if the record is not yet released or the attempt is
  marked. Starting a new attempt clears the mark. With this condition the
  record needs no expiry, and dropping it early only fails more attempts. The
  model judges the mark by sampling time, which admits more behaviours than
  the arrival time the RTL can observe, so the rule holds for the RTL.
- An optimistic GET consults the conflict entry only at admission. A retry
  after backoff does not, and a woken GET restarts at the bucket read without
  consulting it again.
- A GET that reaches the locked path sends its first CAS with v taken from its
  last version re-read, made even by adding one. A woken locked GET uses the
  same v. A failed check under the lock restarts with a bucket read and a
  first-line read, which supply the next v. A first-line read before the lock
  that finds the key in an object that is not live restarts at the bucket
  read, or answers BUSY when the lease has expired, with no CAS on that
  object.
- When the lease expires during the reads of a restart, the request answers
  BUSY after those reads instead of sending a CAS, because it holds no lock.
- Once a lock is confirmed within the lease, the request runs to its release
  and answers its real result.
- The release of a PUT and of a locked GET has RO clear. The PUT's data writes
  have RO set and may land in any order among themselves.
- Reads and CAS requests that have left ``ukv_txq`` may pass each other. The
  protocol does not depend on their order.
- The optimistic GET does not need to check the live bit. A GET that reads an
  object after it was unlinked returns the value that the key held when the
  slot was stored, which lies within its lifetime.
- The host driver rules gain two statements. When an object is replaced or
  moved, its lock is held from before its value is copied until it has been
  unlinked and marked not live. Memory of an unlinked object is reused only
  after every request alive at the unlink has answered and its last write has
  reached memory, so the maximum request lifetime given to the driver
  includes the drain time of a posted write. Any even starting version is safe
  on reuse. The model's delete also holds the lock across the unlink, and only
  that form was checked.
- In the ``ukv_ctx`` pipeline, a WAKE is interlocked on its conflict entry
  only, because its context is known only after S1 reads the chain head. That
  context is waiting and has no event outstanding.
- After ownership ends the entry stays valid while the chain is served, and
  keeps the former owner's full hash. A PUT, a locked GET and a GET with that
  hash therefore queue behind the chain. A GET with any other hash proceeds,
  and a GET reaching the locked path queues whenever the entry is valid.
- A WAKE that finds the chain empty frees the entry.

The release 1.1 runs fix these points as well.

- VERSION_MISMATCH takes effect at the first-line sample that found the
  other even version. It is answered even when the lease has expired by
  then, because the request holds no lock.
- The lease that starts with the first CAS keeps running through the
  backoff and the reads of a restart after an even CAS result. When it has
  expired by the time the next CAS would be sent, the request answers BUSY.
  A NOT_FOUND or a mismatch found by those reads is answered as found.
- A DELETE takes effect at its lock. The model records it when the slot
  search succeeds, which no other request can tell apart, because the object
  stays locked and linked in between. The answer may follow at any time
  after the writes are queued, because later reads cannot pass them.
- Host software may take the memory of an object that an engine DELETE
  removed only after the release has landed (the deleted bit with an even
  version) and every request alive then has answered and drained its
  writes.
- A version belongs to an object, not to a key. When host software inserts
  the key again into an object whose version equals e, a conditional
  request with e that is still in flight applies to the new object. The
  model allows this, and the specification should state it, or host
  software must give an inserted key a version that no client can hold.
- A move that keeps the version makes a conditional request restart and
  apply to the new object, and a DELETE restarts after its slot search
  fails and deletes the new object.
- A move that gives the copy a new even version is safe as well. A
  conditional request on the old version restarts after its CAS fails, and
  its next first-line sample answers VERSION_MISMATCH with the new version
  unless that equals e.
- A GET excused by a read-only lock record and the locked GET report v+2 of
  the record, and a GET checks the live bit of line 0.

The cache runs fix these points.

- A hit linearizes at the sample of its version re-read. The filler read the
  value with that version while the object was live and linked, and no
  version repeats within LIFETIME cycles, so the object still held the value
  at that sample. Under the engine's own read-only lock the value is the same
  and the hit reports v+2.
- The wrap assumption reads: an object's version steps fewer than
  2\ :sup:`32` - 2 times within LIFETIME cycles. For a hit, the span is from
  the filler's line 0 sample to the hit's verdict, which the LIFETIME check
  bounds by LIFETIME cycles from the filler's admission.
- The arrival of a copy's line 0 at the validator is the arrival of line 0
  for the read-only lock record's mark, so a record released before the copy
  arrived never excuses it.
- A copy whose first version is odd is stale. With that check, a fill from
  an excused GET does not break the invariant in the model either: its line
  0 was sampled at v, which the object held with the same value, or at the
  odd v+1, which is stale at the copy. The rule that only clean answers fill
  is kept as the contract gives it. A temporary copy of the model without it
  passed at the sizes of cache, cache_three_gets and
  cache_lifetime_write.
- A stale cached attempt sends the GET to its bucket read, never to an
  object read, with no failed attempt counted.
- Host rule 5 counts LIFETIME as the value in force at the unlink, and host
  software may reuse the memory once that much has passed, whatever is
  written to LIFETIME afterwards. The model keeps this reading. With it, a
  LIFETIME write that raises the limit needs two rules of the engine: a fill
  whose table was flushed since its GET's admission never commits, and a
  cached attempt whose table was flushed since its admission is stale at its
  verdict. The second rule was added to the specification after
  cache_lifetime_write found the case in the Findings. The other way to
  close the gap would have been a driver rule (raise LIFETIME only after
  every table's cache bit has been clear for the old LIFETIME), which puts
  the burden on host software.
- An entry may be cleared at any time. Its expiry must only make sure that a
  fill stamp past LIFETIME never passes the check again.

Findings
--------

.. list-table:: Findings of the models
   :header-rows: 1
   :widths: 40 20 20 20

   * - Finding
     - Run that shows it
     - Resolution
     - Test case
   * - A host move that copies an object and stores the slot before it locks
       the old object loses a PUT that was answered OK. The PUT locks the old
       object between the copy and the unlink and writes into it, and a later
       GET returns the copied old value.
     - planted_move_unlocked (protocol_move passes with the rule)
     - the move rule above is required
     - ``model_move_unlocked``
   * - A read-only lock record used by an attempt whose line 0 arrived after
       the release accepts a torn value. After the object is reused at the
       record's version, a GET samples line 0 and line 1 across a host write
       and both versions read v+1.
     - planted_record_reuse (protocol_reuse passes with the condition)
     - record condition above
     - ``model_record_reuse``
   * - The same failure follows from a version wrap alone, with no reuse.
     - planted_record_wrap (protocol passes with the condition)
     - record condition above
     - ``model_record_wrap``
   * - A lease that releases a confirmed PUT lock at expiry, with one data
       write sent and one waiting for credit, leaves an even version over a
       mixed value.
     - planted_lease_release
     - a confirmed lock runs to its release
     - ``model_lease_release``
   * - A release with RO set passes the PUT's data writes.
     - planted_release_ro
     - release with RO clear
     - ``model_release_ro``
   * - A locked request whose lease expires with a CAS in flight may take the
       lock on an unlinked object, queue its release and answer BUSY. If the
       host reuses the memory once the request has answered, the late release
       lands on the reused object and can unlock a lock that the host holds.
     - planted_reuse_early (protocol_reuse passes with the wait)
     - reuse waits for the last write of every request alive at the unlink
     - ``model_reuse_early``
   * - Without the entry interlock, two PUTs admitted on consecutive cycles
       both read a free entry and both become owners.
     - planted_no_interlock (pipe passes with the interlock)
     - interlock on context and entry
     - ``model_pipe_two_owners``
   * - Without the entry interlock against WAKE events, a GET admitted
       behind the final lock event reads the entry one cycle before the WAKE
       does and appends itself. The WAKE still sees an empty chain and frees
       the entry over the append, so the GET waits for ever.
     - planted_wake_race
     - interlock on context and entry, WAKE included
     - ``model_pipe_wake_lost``
   * - In the same variant, an admit that reads the entry one cycle after a
       WAKE writes back the old chain with itself appended. When the WAKE
       popped a plain GET, the next WAKE pops that GET a second time. When
       it handed the entry to a writer, the entry lists the new owner as a
       waiter and rejects its lock events.
     - planted_wake_race_owner, and a multi-threaded run of the same variant
       for the second waking
     - interlock on context and entry, WAKE included
     - ``model_pipe_wake_twice``, ``model_pipe_wake_owner``
   * - The read-only lock record shrinks the wrap margin of an attempt from
       2^32 to 2^32 - 2 version steps.
     - found while building the message model
     - bound by the maximum request lifetime
     - none
   * - Test fault. A conditional DELETE with e = 0 sends CAS(0). The host
       deletes the key (0 to 1, slot emptied, not live, release of 2), and
       the CAS returns 2, which the fault answers as VERSION_MISMATCH 2. The
       key never held 2, and NOT_FOUND is the only right answer. The trace
       has 8 steps.
     - planted_cas_even_mismatch (protocol_delete passes with the rule)
     - an even old value restarts at the bucket read with e
     - ``model_cas_even_mismatch``
   * - Test fault. An unconditional DELETE samples object A while the host
       holds it for a move and sends CAS(2). The host copies the key into B
       at version 0, links B, and releases A with 2. The CAS takes A's lock,
       and the bucket read under the lock finds B in the slot, which the
       fault takes as the candidate and clears, so the key is lost. The
       trace has 10 steps.
     - planted_search_stored_line (protocol_delete passes with the rule)
     - slot search by the line address the lock took
     - ``model_search_stored_line``
   * - Test fault. A GET fails twice on a host write, takes the locked path
       and locks at version 2 (CAS of 2 to 3). It reads value 3 under the
       lock and answers with version 2, which the fault reports instead of
       4. The object holds 4 with that value after the release, so a
       conditional request on 2 would answer VERSION_MISMATCH with no other
       writer. The trace has 17 steps.
     - planted_get_report_locked_v (protocol_get_version passes with the
       rule)
     - a locked GET reports v+2
     - none
   * - Test fault. GET A fails twice on a host write and takes the locked
       path. After the host write releases version 2, GET B samples line 0
       at 2. A's CAS takes the lock from 2 to 3, and B's version re-read
       finds 3, which the record excuses. The fault reports B's first
       version 2 instead of 4. The trace has 20 steps.
     - planted_get_report_first_version (protocol_get_version passes with
       the rule)
     - an excused attempt reports v+2 of the record
     - none
   * - Test fault. A conditional DELETE with e = 0 samples object A at 0 and
       sends CAS(0). The host moves the key into B at version 2 and releases
       A with 2. The CAS returns 2, so the DELETE restarts, and its sample of
       B finds 2. The fault answers VERSION_MISMATCH 0, its compare value,
       where 2 is the right answer. The trace has 11 steps.
     - planted_mismatch_compare_value (protocol_move_version_delete passes
       with the rule)
     - VERSION_MISMATCH reports the new first-line sample
     - none

   * - Test fault. Key 0 and key 1 of a batch share a bucket on two conflict
       entries and are admitted on consecutive cycles. Without the interlock,
       the admission of key 1 reads the group register before key 0 has
       written it and runs as a group of one, so nothing starts the held
       leader, which never answers. The trace has 16 steps.
     - planted_share_no_interlock (pipe_share passes with the interlock)
     - follower and leader events interlocked by the leader's context
     - ``model_pipe_share_admit_race``
   * - Test fault. The leader answers NOT_FOUND from its first line. Its
       follower's replay verdict reads the count as 1, and the leader's done
       reads it as 1 a cycle later. The replay verdict writes 0 and finds no
       parked leader, and the done parks the free, so the leader leaks. This
       is the race of DR-19 in the design review. The trace has 24 steps.
     - planted_share_replay_race (pipe_share and pipe_share_forward pass)
     - replay verdicts held behind the leader's events, or forwarded
     - ``model_pipe_share_replay_race``
   * - Test fault. A leader's first read fails before key 1 of its batch has
       been admitted, and the failure finds no follower to release. Key 1
       then names it as leader and waits for a line that never comes. The
       trace has 14 steps.
     - planted_share_no_hold (pipe_share passes with the hold)
     - the leader's first read held until the last admission
     - ``model_pipe_share_no_hold``

   * - A LIFETIME write that raises the limit lets a cached attempt that was
       in flight across the reuse of its object answer the value of a
       deleted key. The entry holds K at A with version 0 and value X. Host
       software locks A (1) and empties K's slot. A GET of K is admitted
       after the unlink, uses the hint and copies the entry while its fill
       stamp is young. LIFETIME is raised, which flushes the entry but not
       the copy in flight. Host software marks A not live, releases it (2)
       and, once the old LIFETIME has passed since the unlink, reuses A for
       another key at version 0. The GET's re-read returns 0, the copy's
       fill stamp is under the new LIFETIME, and the GET answers X with
       version 0 for a key that was deleted before it arrived. The trace has
       9 steps at one thread.
     - cache_lifetime_write_no_rule (cache_lifetime_write passes with the
       rule)
     - the engine rule: a cached hit whose table was flushed since the GET's
       admission is stale
     - ``model_cache_lifetime_raise``, replayed by
       ``test_model_cache_lifetime_raise``
   * - Test fault. The entry holds K at version 0 with value X. A GET is
       admitted and copies it, then a host write makes the version 2 with
       value Y. The re-read returns 2, and the fault answers X with version
       2. The trace has 7 steps.
     - planted_cache_hit_no_compare (cache passes with the compare)
     - a hit needs the re-read version equal to the cached one
     - ``model_cache_hit_no_compare``, replayed by
       ``test_model_cache_hit_no_compare``
   * - Test fault. The entry holds K at A with version 0 and value X. Host
       software locks A, empties the slot, and a GET admitted after the
       unlink copies the entry. Host software marks A not live, releases it
       (2) and reuses A for another key at version 0. The re-read returns 0
       and the fault answers X for a deleted key, which DR-24 of the design
       review prevents with the LIFETIME check. The trace has 8 steps.
     - planted_cache_hit_no_lifetime (cache_reuse passes with the check)
     - the verdict checks the copy's fill stamp against LIFETIME
     - ``model_cache_hit_no_lifetime``, replayed by
       ``test_model_cache_hit_no_lifetime``
   * - Test fault. A GET of K is admitted with a hint, and the entry is
       replaced before its copy. A second GET fails its attempt on a host
       write (0 to 1, value Y, release 2) and takes the locked path with
       CAS(2). A third GET reads Y at 2 twice and answers with a fill of
       (A, 2, Y). The CAS takes the lock (3) and the fill commits. The
       first GET copies (A, 2, Y) and its re-read returns 3, which the
       record excuses, and the fault reports 2 where 4 is the version Y will
       have. This is DR-22 of the design review. The trace has 20 steps.
     - planted_cache_hit_cached_version (cache_three_gets passes)
     - an excused hit reports v+2 of the record
     - ``model_cache_hit_locked``, replayed by
       ``test_model_cache_hit_locked``
   * - Test fault. Host software locks A (1) and empties K's slot. A GET
       admitted after the unlink copies the entry (A, 0, X), and its
       re-read returns 1, so the attempt is stale. The fault sends an object
       read of A instead of the bucket read. Host software marks A not live,
       releases it (2) and reuses it for another key at version 0, which
       need not wait for this GET. The object read and the re-read return
       the other key's value at 0, which the GET answers. The model has no
       key field, so the key compare that the RTL would make on line 0 is
       missing, and the RTL would go on to stale candidates as DR-23 of the
       design review describes. The trace has 11 steps.
     - planted_cache_stale_object_read (cache_reuse passes with the rule)
     - a stale attempt goes to its bucket read
     - ``model_cache_stale_object_read``, replayed by
       ``test_model_cache_stale_object_read``
   * - Test fault. A GET's copy is refused, and it answers X at version 0
       on the ordinary path with a fill. Host software locks A and empties
       the slot, then LIFETIME is raised, which flushes the table while the
       fill is in flight. The fault commits the fill, a second GET copies
       it, host software releases A and reuses it for another key at version
       0, and the second GET answers X for a deleted key. This is DR-25 of
       the design review. The trace has 16 steps.
     - planted_cache_fill_across_flush (cache_lifetime_write passes)
     - a fill commits only with the flush generation of its GET's admission
     - ``model_cache_fill_across_flush``, replayed by
       ``test_model_cache_fill_across_flush``

The release 1.1 runs found no counterexample against the intended protocol,
so every release 1.1 row above is a test fault. The three test faults of the
GET version and the renumbering move have no case in ``dv/tests/cases/`` and
are not replayed at the ports. The release 1.2 runs found no
counterexample against the intended bookkeeping, and their three cases are
replayed by the ``ukv_ctx`` unit tests ``test_case_pipe_share_admit_race``,
``test_case_pipe_share_replay_race`` and ``test_case_pipe_share_no_hold``, as
the Verification guide describes. The test cases are in
``dv/tests/cases/``. Each gives the initial memory, the stimulus in order and
the expected outcome, and adds the outcome without the rule for reference.
The two release 1.1 cases are replayed at the ports by
``test_case_cas_even_mismatch`` and ``test_case_search_stored_line``.

The release 1.3 runs found one counterexample against the cache contract,
the LIFETIME write above, which the engine rule now closes. Its run
cache_lifetime_write_no_rule stays in ``make model`` and must fail. The
other five release 1.3 rows are test faults. Each of the six cases has a
file in ``dv/tests/cases/`` and is replayed at the ports by the test that
the table names, in ``dv/top/tb_cache_cases.py``, as the Verification guide
describes.

The reference model of the top-level testbench holds the read-only lock
record as the specification states it, in ``dv/model/lockrec.py``, with the
version width as a parameter. It decides an attempt from its two versions
and the time its line 0 arrived, which is the time the RTL can observe,
where the message model uses the sampling time. It replays
``model_record_wrap`` at 3-bit versions, as the Verification guide describes
under Protocol model counterexamples.

The message model receives only completions, and the host never writes to the
engine in it, so the order of host writes against host reads and completions
in ``ukv_rxq`` is not exercised here.
