Design review
=============

Before the RTL was written, concrete cases were worked through the design.
Each failing case is listed below with its severity, the fix now in the
specification or the design, and the test or run that exercises the case. A
second pass added six cases. A covering test that does not pass is listed
under Known issues in the README.

Severity is high for a case that corrupts data, loses a request or hangs the
engine, and medium for one that misses a stated target.

.. list-table:: Findings of the first review
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A PUT stages its new object in its region, then reads line 0 of the
       candidate. The completion lands on region line 0, so the PUT writes the
       host's old header and key next to new bytes. A 4-byte version re-read
       also rewrites a whole buffer word, because the macros have no write
       mask.
     - High
     - Read commands carry a destination. Bucket reads, version re-reads and
       PUT first-line reads go to the validator only and never write the
       request data buffer.
     - Read engine unit test ``test_validator_only_reads``. Top-level
       ``test_put_then_get`` (stored object byte for byte) and
       ``test_dr1_staged_image_and_version_reread``
   * - DR-2
     - A conflict chain is woken only by a release. A PUT owner that answers
       NOT_FOUND or TOO_LARGE, or a locked GET that ends BUSY or ERROR, never
       releases, so its waiters hang and contexts leak.
     - High
     - Ownership ends on every final exit from the locked path, with or
       without a release, and passes to the next waiting writer. A release
       followed by a restart does not end it.
     - Context unit test ``test_owner_exits``, with a restart that must not
       wake waiters. Top-level ``test_dr2_exits_with_waiters``, which checks
       the exact rise of ``CONFLICT_WAIT`` at each exit, and
       ``test_conflict_wait_one_key``
   * - DR-3
     - The lease expires while a CAS is in flight. The CAS succeeds at the
       host, but its completion is dropped as stale, so the object stays odd.
       A late lock completion can also be taken for a reissued lock tag.
     - High
     - At lease expiry no new CAS is sent, and the slot waits for the CAS in
       flight. A successful one is released before BUSY. Lock tags carry a
       generation. A CAS timeout never writes a release and is logged.
     - Top-level ``test_dr3_lease_expiry_with_cas_in_flight``,
       ``test_busy_after_lease``, ``test_cas_timeout`` and
       ``test_case_lease_release``. Lock unit tests ``cas_timeout_from_send``
       and ``cas_discarded_in_queue``. Protocol model runs ``protocol`` and
       ``planted_lease_release`` of ``make model``.
       ``test_lease_expired_once`` checks that no CAS leaves after the lease
       has expired
   * - DR-4
     - A reset with reads outstanding clears the tag table, and a pre-reset
       completion ends the first new read with wrong data. Credits announced
       as increments are lost, so the first TLP never becomes eligible.
     - High
     - The reset is a transaction-layer reset. The link core drops
       completions of requests sent before it, and both sides announce their
       full initial credits after it.
     - Top-level ``test_dr4_reset_mid_traffic``, which resets with at
       least 40 reads pending, and ``test_reset_with_get_reads`` and
       ``test_reset_with_host_read_waiting``, which put a request in the
       first cycle after reset, and ``test_dr4_reset_host_read_first_cycle``,
       which resets with GET reads pending and a host read taken, and sends
       a GET in the first cycle after reset. Read engine unit test
       ``test_reset_mid_traffic``
   * - DR-5
     - Completion-error recovery re-reads only the failed chunk of an 8-line
       object. The retried chunk records a newer first version than the older
       chunk, and a torn object is accepted.
     - High
     - Recovery restarts the whole attempt at the object read. A request
       answers ERROR once its error budget is spent.
     - Top-level ``test_error_mid_object``, in which every request hit by a
       failed chunk must recover with a restart at the object's first read,
       and ``test_persistent_error_budget`` for the ERROR answer
   * - DR-6
     - Keys A and B share a bucket and a signature, and B is hot. GET(A)
       fails on B's object four times, locks B, fails the key check and loops
       until BUSY, while bumping B's version.
     - High
     - A key mismatch in line 0 is final. The engine moves to the next
       candidate without counting a failure, and locks only a candidate whose
       key matched.
     - Top-level ``test_dr6_signature_collision``, and
       ``test_dr6_locked_matched_key``, in which GET(A) takes the locked path
       with B ahead of it in the bucket and locks only A
   * - DR-7
     - In the context pipeline a wake-up reads a conflict entry, and a new
       request reads the same stale entry a cycle later and appends itself
       behind a waiter that is leaving. It is never woken.
     - High
     - Events on the same context or conflict entry are interlocked. The
       younger event is held until the older one has written back.
     - Context unit test ``test_same_key_race``. The pipeline model runs of
       ``make model``, with the planted run ``planted_wake_race``
   * - DR-8
     - A locked GET on the hottest key keeps the version odd for about 820
       cycles and fails every optimistic GET in flight on that key, so about
       10% of GETs reach the locked path against a 3% target.
     - Medium
     - A locked GET records the object and the version it took, and the
       validator treats versions v, v+1 and v+2 of that object as unchanged.
     - Top-level ``test_target_contention_dr8``, which also fails when the
       PCIe ports show no failed attempt and no locked session
   * - DR-9
     - A 104-byte object at offset 192 is split into two reads, and the
       second waits for the first's first completion. One GET in four takes
       four round trips, and the 99th-percentile latency misses by about 370
       cycles.
     - Medium
     - Layout rule: an object of up to 256 bytes never crosses a 256-byte
       boundary, and a larger one starts on one.
     - Top-level ``test_target_latency_dr9``, with objects placed across the
       table
   * - DR-10
     - Tag values with bits 9 and 8 both zero are reserved by PCIe when 10-bit
       tags are enabled, so half the planned read tags were illegal.
     - High
     - Bits 9:8 are 01 or 10 for the two read generations and 11 for lock
       tags.
     - The stream checker of every top-level test, which requires 01 or 10
       for reads and 11 for locks. The transmit queue checker rejects 00 on
       every non-posted request. Top-level ``test_dr10_tag_values``, and
       ``test_dr10_both_generations``, which sees both read generations

.. list-table:: Cases of the second review
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - Host software copies object A to a larger object B, stores the slot to
       point at B, then locks A and marks it not live. An engine PUT that took
       A's lock between the slot store and the host's lock writes into A and
       answers OK, and the next GET returns the old value from B.
     - High
     - A sixth host software rule. When an object is replaced or moved, its
       lock is held from before its value is copied until it has been
       unlinked and marked not live.
     - Protocol model runs ``protocol_move`` and ``planted_move_unlocked`` of
       ``make model``. No simulation test, because the rule binds host
       software
   * - SR-2
     - A PUT holds the lock and its writes wait for posted credits when the
       lease expires. Answering BUSY at once frees the context under a
       pending write, or releases after half an image.
     - High
     - Once the lock is held within the lease, the operation runs to its
       release and answers its real result. The lease then only stops a
       further CAS or restart.
     - Top-level ``test_lease_expiry_during_put_writes``. Protocol model run
       ``planted_lease_release``
   * - SR-3
     - The record that excuses read-only locks had no end. After the object
       is reused, or the version wraps, an old record accepts a torn GET whose
       versions happen to equal v and v+2.
     - High
     - The record excuses only attempts whose line 0 arrived before the
       lock's release was sent, by a wrapping time stamp compare.
     - Protocol model runs ``planted_record_reuse`` and
       ``planted_record_wrap``. Top-level ``test_case_record_reuse`` and
       ``test_case_record_wrap`` replay both cases, and
       ``dv/top/tests_py/test_record_wrap.py`` replays the wrap on the
       reference model at 3-bit versions. ``test_version_wrap`` and
       ``test_target_contention_dr8`` exercise the record
   * - SR-4
     - Reset in the middle of a frame. The MAC appends the first response
       after reset to a cut frame, and the receive side takes the middle of a
       PUT value as a header.
     - High
     - The reset contract extends to the MAC. It drops a cut transmit frame
       and the rest of a cut receive frame, so both streams restart at a frame
       boundary.
     - Top-level ``test_mac_reset_mid_frame``
   * - SR-5
     - An MMIO read completion with IDO set passes a release write of the
       engine's own function, because the table compared the completion's
       requester ID, which is the host's.
     - High
     - The ordering ID of a completion is its completer ID, in the single
       ordering table and every copy generated from it.
     - Transmit queue unit tests and bounded check. Top-level
       ``test_posted_starvation_and_ido``
   * - SR-6
     - Host reads and completions pass earlier host writes in the receive
       queue, so a read after a burst of register writes returns an old value.
     - High
     - A host read, and a completion to the engine, is delivered only after
       every host write received before it has been applied.
     - Top-level ``test_host_read_after_write_burst``

Completion-error recovery, the timeout from the send, malformed completions
and the order of host reads changed the architecture, so cases were worked
through the changed rules in the same way, against the specification as it
then stood.

.. list-table:: Cases of the recovery review
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR-1
     - A CAS waits in the transmit queue for non-posted credits longer than
       the completion timeout. It times out inside the engine, the request
       answers ERROR and the log shows an even version, and then the CAS
       leaves and locks the object with no owner.
     - High
     - The timeout of a CAS, like that of a read, counts from the cycle it is
       taken on the transmit stream.
     - Lock unit tests of a held-back send and of a timeout from the send.
       Top-level ``test_cas_credits_withheld``
   * - RR-2
     - Error restarts reread the same candidate, so a request can send its
       CAS long after the object was unlinked, past the lifetime that host
       rule 5 makes software wait.
     - High
     - The lifetime bound in host rule 5 now counts error restarts, and the
       ``LIFETIME`` register limits the age of every request (see KI-1).
     - Top-level ``test_lifetime_credits_withheld`` and
       ``test_lifetime_lock_held_before_image``
   * - RR-3
     - A PUT's first-line read fails, and the object is moved during the
       backoff. The restart rereads the old object, finds it not live and
       answers NOT_FOUND although the key was live throughout.
     - High
     - A PUT's error restart goes back to the bucket read. A not-live match
       found by a PUT before its lock is a failed attempt (see KI-3).
     - Top-level ``test_transient_error_put_line0`` and
       ``test_put_moved_key``
   * - RR-4
     - A completion that arrives more than two timeouts after its read was
       sent can match a later read of the same slot and generation.
     - High
     - The link core contract states that no completion arrives later than
       twice the completion timeout after its request was sent.
     - A platform assumption. The fabric model keeps it
   * - RR-5
     - A CAS completion without data is read as version 0, so the engine may
       take a lock it does not hold.
     - Medium
     - A malformed CAS completion is a CAS error. The request answers ERROR
       without a release.
     - Lock unit test of each malformed CAS completion. Top-level
       ``test_malformed_cas_completion``
   * - RR-6
     - A read fails between a restart release and the next CAS of the locked
       path, and the outcome was not stated.
     - Medium
     - Such a read restarts at the same candidate's first line, and a restart
       that falls due after the lease answers BUSY at its CAS.
     - Top-level ``test_locked_restart_bucket_error`` and
       ``test_locked_restart_line_error``
   * - RR-7
     - A PUT recovers from a failed read and then its CAS times out. The
       counters could count it as a failed recovery or not at all.
     - Medium
     - ``ERR_FAILED`` counts only requests whose ERROR was caused by a failed
       read. ``CPL_ERROR`` and ``CPL_TIMEOUT`` include CAS completions.
     - Top-level ``test_persistent_error_budget``
   * - RR-8
     - With a large error budget and every completion of one table
       malformed, quarantined slots fill the 256 read tags and stall every
       table.
     - Medium
     - ``QUARANTINE_MAX`` bounds the quarantined slots of one table (see
       KI-2).
     - Top-level ``test_quarantine_bound``
   * - RR-9
     - The answer-time bound of a host read among writes did not say which
       cycles count, so a correct design could fail it while the link core
       held ``pcie_tx_ready`` low.
     - Medium
     - The bound counts from the read's arrival, leaves out cycles with
       ``pcie_tx_ready`` low and holds for each of eight reads back to back.
     - Top-level ``test_host_read_among_writes`` and
       ``test_host_reads_back_to_back``

The cases below stayed in the known issues of the design after the reviews.
Each fix is now in the specification.

.. list-table:: Cases from the known issues
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - KI-1
     - A request waits for transmit credits or behind a conflict owner for
       longer than host rule 5 allows for, because no register bounds either
       wait. Host software reuses the object's memory, and the late CAS or
       image write of the request lands in the object of another key.
     - High
     - The ``LIFETIME`` register limits each request from its admission.
       Past its limit a request starts no CAS or image write, discards a CAS
       that waits for credits, releases a held lock with v+2 and answers
       ERROR. The expiry is logged and counted in ``LIFETIME_EXPIRED``, and
       the waiters of the request are served.
     - Top-level ``test_lifetime_credits_withheld`` and
       ``test_lifetime_lock_held_before_image``
   * - KI-2
     - With a large error budget and every completion of one table
       malformed, quarantined slots fill the 256 read tags and stall the
       other tables for a timeout period (RR-8).
     - Medium
     - ``QUARANTINE_MAX`` bounds the quarantined read slots of one table.
       Further reads of that table are refused, counted in
       ``READ_REFUSED`` and recovered as failed reads. A slot quarantined by
       a malformed completion stays out of use for one timeout from that
       completion.
     - Top-level ``test_quarantine_bound``
   * - KI-3
     - Host software moves a key under host rule 6 while a PUT reads the old
       object. The PUT finds line 0 not live and answers NOT_FOUND, although
       the key was live at its new address throughout.
     - High
     - A matching object that is not live is a failed attempt of the PUT.
       The PUT reads the bucket again after the backoff, answers BUSY after
       ``RETRY_BUDGET`` failed attempts, and answers NOT_FOUND only from a
       bucket read that has no candidate whose key matches.
     - Top-level ``test_put_moved_key``, ``test_put_deleted_key`` and
       ``test_put_then_get``
   * - KI-4
     - Locked GETs on one hot key wait in its conflict chain, and each first
       CAS compares a version seen before the GET queued. That CAS fails
       against the owner's release, so every waiter costs another round
       trip, and fewer GETs are taken from the MAC under contention.
     - Medium
     - A locked GET woken by the final release of its owner on the same
       object sends its first CAS with the version that release wrote.
     - Top-level ``test_locked_get_handoff`` and
       ``test_locked_get_handoff_writer``. ``ContentionIntake`` of
       ``make targets`` measures the intake rate
   * - KI-5
     - A read fails between a restart release and the next CAS of the
       locked path (RR-6), or a GET's first version is odd. Neither case had
       a directed test, and the specification listed a version re-read that
       the engine does not send after an odd first version.
     - Medium
     - The specification leaves out the re-read after an odd first version
       that no read-only lock record excuses. Directed tests cover both
       cases.
     - Top-level ``test_locked_restart_bucket_error``,
       ``test_locked_restart_line_error`` and
       ``test_odd_first_version_no_reread``

Conditional PUT and DELETE
--------------------------

The design of conditional PUT and DELETE by version was worked through in the
same way before its RTL was written, across the whole engine. Three cases
corrupt data or give a wrong answer, and three lesser ones were found beside
them. Every fix is in the interface specification.

.. list-table:: Cases of the conditional PUT and DELETE review
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-11
     - A locked GET takes object X from 20 to 22 and answers version 20. A
       client's conditional PUT with e = 20 waits behind it in the conflict
       chain, reads 22 and answers VERSION_MISMATCH, so every
       read-modify-write after a locked GET fails. Letting lock records
       excuse later reads would let a record outlive a reuse of X.
     - High
     - The conditional check is plain equality with no lock records. A GET
       answered OK reports v + 2 whenever the engine's own read-only lock
       on v was held during or across its read, because that lock changes
       no data and always ends in the release of v + 2.
     - Top-level ``test_dr11_locked_get_version``. Validator unit test
       ``odd_first_version``
   * - DR-12
     - X holds K at 10. A conditional DELETE with e = 10 sends its CAS, and
       a host thread deletes K first (10 to 11, unlink, not live, 12). The
       CAS sees 11, backs off, sees 12 and answers VERSION_MISMATCH 12,
       although K no longer exists. A host move that keeps the version gives
       a false mismatch the same way.
     - High
     - An even old value of a conditional CAS gives no answer. It is a
       failed attempt, and the request starts again at the bucket read with
       the same e. VERSION_MISMATCH comes only from a first-line sample of a
       live object whose key matched.
     - Top-level ``test_dr12_host_delete_during_cas`` and
       ``test_dr12_host_move_during_cas``. Protocol model runs of
       ``make model``
   * - DR-13
     - A DELETE reads X in slot 2 while a host thread deletes K, and another
       host thread inserts W into the emptied slot 2. The engine's CAS takes
       X's lock, and its bucket read under the lock overwrites the stored
       candidate line, so the slot search matches slot 2 and clears the
       link of W.
     - High
     - The slot search compares the line address that the lock took at
       acquire, never a stored bucket line, by line address alone, and the
       clear goes to the bucket that was read. No match releases and
       restarts, and the restart answers NOT_FOUND.
     - Top-level ``test_dr13_delete_slot_refilled`` (first case).
       Validator unit tests of the slot search. Protocol model invariant
       that the engine never clears a slot that links another object
   * - DR-14
     - A failed check under the lock restarts after the engine's own
       release moved the version to e + 2, so a restarted conditional
       request could mismatch on a version it wrote itself.
     - Medium
     - With the slot search by line address and the key and live check, a
       failed check under the lock means that the object is unlinked and is
       never found again, so e needs no carry-forward.
     - Top-level ``test_dr13_delete_slot_refilled`` (second case, a
       conditional DELETE of an object unlinked and released at e)
   * - DR-15
     - A locked GET woken by a DELETE's release sends its CAS to the deleted
       object, takes its lock, fails the check and releases, so the engine
       writes a deleted object after the DELETE answered OK.
     - Medium
     - The waiters that a DELETE's final release wakes start at the bucket
       read.
     - Top-level ``test_dr15_chained_behind_delete``. Context unit test of a
       locked GET behind a DELETE
   * - DR-16
     - A reset after a DELETE's slot clear leaves X unlinked, live and odd,
       so X leaks. A PUT or DELETE answered before a reset whose writes were
       still queued is lost.
     - Medium
     - The Reset section of the interface specification states what a reset
       does to answered writes, and its repair procedure finishes a
       half-done DELETE.
     - Top-level ``test_dr16_reset_mid_delete``, with the repair run by the
       testbench host

Multi-GET batching
------------------

The design of MULTI_GET, whose keys of one bucket share one bucket read, was
worked through across the whole engine before its RTL was written. Four cases
were found. DR-20 is rated low because the followers still answer, but later
than a single request may.

.. list-table:: Cases of the multi-GET review
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-17
     - Eight keys of one batch share a bucket. Key 0 is admitted and sends
       its bucket read while keys 1 to 7 are still held by same-entry events
       in the context pipeline. The read is refused at the quarantine bound,
       or its line is replayed to the followers admitted so far and key 0 is
       freed. A key admitted afterwards waits for a line that never comes,
       its context leaks, and once enough have leaked no batch of 8 is
       admitted and the MAC stream stalls.
     - High
     - The leader's first bucket read is held until the last key of its
       batch has been admitted, so the set of followers is final before any
       line, refusal or error reaches the leader.
     - Top-level ``test_dr17_admission_wakeups`` (a batch of 8 in one
       bucket admitted among 40 wake-ups of its conflict entry, six offsets)
       and ``test_dr17_refused_leader`` (the leader's read refused with no
       error restart left). Both end by filling all 128 contexts at once.
       ukv_ctx unit tests ``test_batch_held_refused`` and
       ``test_batch_held_shared`` (a batch of 8 in one bucket slowed by
       same-entry events) and ``test_case_pipe_share_no_hold``. The
       cycle-level ukv_ctx model with the leader's hold removed (a planted
       run)
   * - DR-18
     - Keys A and B are grouped under geometry 4 while their batch waits
       for contexts. Software disables the table, sees nothing in flight and
       sets geometry 10. A reads its new bucket and B replays A's line, so B
       answers NOT_FOUND for a key present throughout. An enable write
       between two admissions of a batch splits its answers between
       BAD_TABLE and normal ones.
     - Medium
     - One descriptor snapshot per batch, taken at the frame check. The
       answers at once, every key's bucket and the groups use it, and
       INFLIGHT counts the batch's keys from that snapshot.
     - Top-level ``test_dr18_reconfigure_waiting`` (INFLIGHT while the
       batch waits, the move of the table after INFLIGHT reaches zero) and
       ``test_dr18_enable_during_admission`` (the disable write swept across
       the arrival and admission of a batch), ``test_batch_geometry_snapshot``
       (a GEOMETRY write while the batch waits for contexts) and the context
       unit test ``test_batch_snapshot_geometry`` (every later bucket read of
       a batch key)
   * - DR-19
     - Leader L and follower F share a bucket but not a conflict entry. L
       answers NOT_FOUND while F takes its line. F's line-taken event and
       L's exit read the follower count in adjacent cycles, neither frees
       L, and L's context leaks.
     - Medium
     - Follower and leader events are interlocked by the leader's context,
       and the cycle-level ukv_ctx model holds the follower bookkeeping.
     - ukv_ctx unit tests ``test_batch_follower_then_leader_exit`` and
       ``test_batch_leader_exit_then_follower``, a follower's replay and the
       leader's exit in adjacent cycles in both orders, and
       ``test_case_pipe_share_replay_race`` and
       ``test_case_pipe_share_admit_race``. Top-level
       ``test_dr19_leader_not_found_quick`` (16 batches whose leader answers
       NOT_FOUND while three followers replay, then all 128 contexts filled).
       The cycle-level ukv_ctx model, with the interlock removed in a planted
       run
   * - DR-20
     - The leader's bucket read times out three times under the default
       error budget while its followers wait, and the followers then start
       with full budgets. They can pass the lifetime that the specification
       gives a single request.
     - Low
     - Only a good first line is shared. The leader's first failed read, or
       its exit without a line, releases every follower, charged one error
       restart, to read its own bucket.
     - Top-level ``test_dr20_leader_read_fails``: an error status and a
       timeout of the leader's first read, each followed by one bucket read
       per key after the backoff and every key answered within the bound of
       a single request. With ``ERROR_BUDGET`` 0 every key answers ERROR,
       and with ``ERROR_BUDGET`` 1 a second failed read answers ERROR for
       the key that sent it, leader or follower. ukv_ctx unit tests
       ``test_batch_leader_read_error`` and ``test_batch_leader_read_timeout``

Hot-object cache
----------------

The design of the object cache, whose copies are revalidated by a single
version read, was worked through across the whole engine before its RTL was
written. Six cases were found. DR-25 and DR-26 are rated low because the
first leaves a copy that is still revalidated and the second only a stated
bound that the reset value of ``LIFETIME`` already covered.

.. list-table:: Cases of the object cache review
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - The entry recorded the object's line count, but the answer reads only
       the lines that hold the value. K's 16-byte value is cached, and host
       software replaces K by an object with an empty value. A clean GET of
       it passes no line, yet its fill commits over the old line 0, so the
       next GET copies the old key and length, re-reads version 0 and answers
       the old value. A 4-line slot with a 2-line value copies lines 2 and 3
       of an older fill, and a fill after reset leaves lines never written.
     - High
     - An empty value never fills. The entry records the lines passed with
       the answer as its copied lines, and a copy moves exactly those. The
       slot size is kept apart for the header check.
     - Top-level ``test_cache_dr21_empty_value`` (replacement by an empty
       value after a fill, a 4-line slot with a 2-line value cached and
       hit, a fill right after reset). ukv_cache unit tests
       ``test_short_refill`` (a 2-line fill over a 4-line entry copies two
       lines) and ``test_reset_cases``. The bounded ukv_cache proof that a
       copy never sends lines of two fills
   * - DR-22
     - Entry (A, 10, X). GET H uses the hint, and GET G of the same key
       enters the locked path. G's CAS from 10 to 11 leaves ahead of H's
       version read, which returns 11 and is excused by G's lock record. The
       plan answered 10, so a conditional PUT with 10 gets
       VERSION_MISMATCH after G's release of 12.
     - Medium
     - A hit answers with the verdict's version: the cached one, or v+2 when
       a record of the engine's own read-only lock excused the version read.
     - Top-level ``test_cache_dr22_read_only_lock``: a hit whose version read
       meets the engine's own read-only lock, then a conditional PUT with the
       reported version answered OK, and ``test_model_cache_hit_locked``.
       The protocol model run ``cache_three_gets``
   * - DR-23
     - K1 and K2 share a CRC-32C and the entry holds K1. GET K2 copies it,
       and its version read completes with an error status. Recovery as for
       any version read restarts at an object read, which finds a key
       mismatch and takes the next candidate from a candidate mask left by
       an earlier request of the context, and answers NOT_FOUND while K2 is
       linked. The restarted read also falls outside the ``LIFETIME`` check.
     - High
     - A failed or refused version read of a cached attempt is stale. It is
       charged one error restart, and the GET goes to its bucket read, never
       to an object read.
     - Top-level ``test_cache_dr23_read_fails``: error-status and timed-out
       version reads of a cached attempt, with and without a hash collision,
       and with ``ERROR_BUDGET`` 0. ``test_cache_hash_collision``
   * - DR-24
     - K at A, version 0, value X, filled at t0. Host software deletes K and,
       after ``LIFETIME``, reuses A for key Q with version 0. The entry of a
       quiet index stays valid, and at t0 + 2\ :sup:`32` cycles its 32-bit
       stamp looks young again, so a GET of K copies X, re-reads 0 at A and
       answers X for a deleted key.
     - High
     - An entry expires between 2\ :sup:`30` and 2\ :sup:`31` cycles after
       its fill stamp, cleared by the top stamp bits kept in flops, as lock
       records are.
     - ukv_cache unit test ``test_expiry``, with the stamp deposited just
       before and after each boundary. Top-level
       ``test_cache_dr24_deleted_reused`` with a small ``LIFETIME``, and the
       protocol model case replayed by ``test_model_cache_hit_no_lifetime``
   * - DR-25
     - A write of ``LIFETIME`` flushed every entry but stepped no flush
       generation, so a fill in flight at the write commits afterwards and is
       aged against the new value.
     - Low
     - A write of ``LIFETIME`` steps every table's flush generation.
     - Top-level ``test_cache_dr25_lifetime_during_fill``: ``LIFETIME``
       written while a fill is in flight, then a GET of that key is not
       answered from the cache, and ``test_model_cache_fill_across_flush``.
       The same model case showed that a copy in flight across a ``LIFETIME``
       write also needs a rule, so a hit after a flush of its table is
       stale (``test_model_cache_lifetime_raise``)
   * - DR-26
     - The lifetime sum of host rule 5 left out the cached attempt, its copy
       and a version read of up to T + 260 cycles, so the stated bound no
       longer held.
     - Low
     - The sum of host rule 5 gains one cached attempt.
     - The interface specification's host rule 5, and top-level
       ``test_cache_dr26_cached_attempt_lifetime``
