Verification
============

Updraft-KVS is tested in simulation at two levels. The unit testbenches
(``dv/unit``) of ``ukv_ctx``, ``ukv_rd``, ``ukv_txq``, ``ukv_rxq``,
``ukv_val``, ``ukv_lock``, ``ukv_wr``, ``ukv_tx`` and ``ukv_csr`` drive one unit through
its interfaces, and those of ``ukv_ctx``, ``ukv_rd`` and ``ukv_txq`` compare
it with a Python model of that unit. The top-level testbench (``dv/top``)
drives ``ukv_top`` through its flat ports with a host, a fabric and a
reference model, as described in the Top-level testbench document. The unit
testbenches are plain cocotb and the top-level testbench is cocotb with
pyuvm. All run on Verilator with assertions on and from random initial
state, which every test draws from a fixed seed. Every unit has a bound
checker module (``*_chk.sv``) with its handshake, ordering and invariant
assertions, and the checkers run in every unit and top-level test that builds
their unit. A checker's default disable (``disable iff (!rst_n)``) would turn
off every attempt that starts in reset, so the assertions about reset itself
carry ``disable iff (1'b0)``. The checkers also hold the cover points listed
at the end of this guide.

Outside simulation, ``make formal`` proves or checks to a bounded depth the
ordering, delivery and progress of ``ukv_txq``, the ownership of lock slots
and conflict entries, the return of read tags and contexts, and the follower
bookkeeping of multi-GET batches (see Formal proofs below), ``make model``
checks the lock-elision protocol and the event pipeline of ``ukv_ctx`` (see
the Protocol models document), and ``make mutants`` measures whether the tests see deliberate
one-line faults.

Running the tests
-----------------

You run the unit and top-level tests with ``make test`` and one unit with
pytest from the repository root, for example::

    PYTHONPATH=dv python3 -m pytest -p no:cacheprovider -q dv/unit/txq

A unit test takes the seed of its initial state from its pytest ID and
prints it, so a failing test starts from the same state when you run it
again. A top-level test uses its own seed for this.

``make targets`` runs the per-GET contention tests of 5,000 GETs on seeds
61, 62 and 63 (``test_target_contention_per_get_seed1`` to ``_seed3``), the
contention load of ``test_target_contention_dr8`` on five seeds of 2,000 GETs
each, with the per-GET retry bound, the intake measurement
``ContentionIntake`` and the batch latency ``TargetBatchLatency``. The runner
of the five seeds, the intake and the batch latency is
``dv/top/test_targets.py``, which builds its own copy of the default
configuration in ``build/top/sim_targets``, so you can run it beside the
suite. It stays outside ``make ci`` because of its run time.

``make coverage`` copies the tree to ``build/coverage/tree``, builds every
test there with line, branch and user coverage, runs the tests of
``make test`` in parallel and merges the data of the passing runs. In CI this
run is the test run as well. It prints three reports and fails when
any of them is short:

.. list-table:: Reports of ``make coverage``
   :header-rows: 1
   :widths: 24 76

   * - Report
     - Fails when
   * - Lines and branches per unit
     - A unit (or the shared files) is below 90% of its lines or of its
       branches, has no coverage data, or has no branch points
   * - Ordering cells
     - A cell that may pass never passed, a cell that must wait never
       blocked or passed, or a relaxed cell is missing its RO pass, its IDO
       pass or its blocked count. IDO passes are needed only when a build
       with IDO ran
   * - Other cover points
     - A cover point of another checker was never hit

The run also fails when a test fails, when a passing run wrote no coverage
file, when a line of the coverage data cannot be parsed, or when a coverage
exclusion cannot be applied. ``make coverage-report`` prints the reports of
the last run again, with the first missed lines of each unit below target.

Coverage exclusions
~~~~~~~~~~~~~~~~~~~

A statement that no test can reach is left out of the line and branch
figures by an entry in ``dv/coverage_exclusions.txt``. The entry names the
statement by its text, not by line numbers, so it follows the statement when
lines above it are added or removed. An entry starts with a ``file:`` line,
entries are separated by blank lines, and each field is a line of its own:

.. list-table:: Fields of an exclusion
   :header-rows: 1
   :widths: 14 16 70

   * - Field
     - Lines
     - Content
   * - ``file``
     - 1
     - Source file, from the repository root
   * - ``within``
     - 0 or more
     - First line of an enclosing statement. Each one narrows the search to
       the lines of the statement it names, outermost first
   * - ``at``
     - 1 or more
     - First lines of the excluded statement, in source order
   * - ``reason``
     - 1
     - Why no test reaches the statement. Indented lines continue it

For example, FINISH for a held lock slot is excluded by::

    file: rtl/lock/ukv_lock_slot.sv
    within: SLOT_HELD: begin
    at: LK_FINISH: begin
    reason: FINISH for a slot whose lock is held: ukv_ctx never sends it ...

Text is compared with comments removed and runs of spaces taken as one, so a
layout change by the formatter keeps the anchor, while any other edit of the
line breaks it. Blank and comment-only lines between the ``at`` lines are
skipped. The excluded lines run from the first ``at`` line to the end of the
statement, which is the matching ``end``, ``endcase`` or ``endfunction`` of
its block, or its first semicolon when it has no block. When code follows the
closing word on the last line (``end else begin``), that line is not
excluded, because its points belong to the next branch.

The coverage step fails in each of these cases, and in the first three it
stops before any test runs:

- An entry is malformed or names a file that does not exist
- A ``within`` or ``at`` anchor matches no line in its search range
- An anchor matches more than one place in its search range, where it must
  be unique
- An excluded statement holds no point of the merged coverage data

When you change an anchored line, you update its entry in the same commit.
``make coverage-check`` places every entry on the current
sources and prints its lines without running a test, and the tests in
``dv/unit/scripts`` check the placement rules. Note that a coverage run of
part of the tests (``scripts/coverage.py dv/unit/lock``) also fails on the
exclusions of files that those tests do not build.

Ordering cells
~~~~~~~~~~~~~~

The checker of ``ukv_txq`` keeps a reference of every waiting entry and
counts two events per cell of the ordering table, with rows the later class
and columns the earlier class. A pass is a pick of an entry while an older
entry is still waiting, split into passes with RO and passes with IDO of
another ordering ID. A blocked cycle is one in which an entry has the credits
it needs and still waits for an older entry that the table makes it wait for.
Each count is a cover property of its own (``c_pass_np_cpl``,
``c_pass_ro_p_p``, ``c_pass_ido_cpl_p``, ``c_blocked_np_p`` and so on), so the
report reads every cell from the coverage data. The rule of each cell is read
from ``ORDER_TABLE`` in the package, so a cell that is moved between its
free choices is judged by its new rule.

.. list-table:: What each cell needs in the report
   :header-rows: 1
   :widths: 20 80

   * - Rule
     - Needed
   * - Passes
     - At least one pass
   * - Waits
     - At least one blocked cycle and no pass
   * - Relaxed
     - At least one RO pass, one IDO pass and one blocked cycle

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``formal/``. Each harness
instantiates the module under proof, constrains its inputs to what the
neighbouring units send, and states the properties as immediate assertions,
because Yosys reads no other form. The same properties are written as
concurrent assertions in the bound checker of the unit, so the unit and
top-level tests check them too. Every run prints its engine result, and the
target fails when a proof finds a counterexample, does not finish or reports
an error.

.. list-table:: Proofs of ``make formal``
   :header-rows: 1
   :widths: 26 16 18 22 18

   * - Property
     - Module
     - Size
     - Method
     - Checker assertion
   * - A context is free, offered or handed out, never two of these, so it
       is never handed out twice or lost
     - ``ukv_ctx_free``
     - 128 contexts, one watched
     - k-induction, depth 6
     - ``a_no_lost_context``, ``a_offer_not_busy``, ``a_free_once``
   * - A decision never gives an owned conflict entry to a second context,
       and the owner flag of a context moves with the entry
     - ``ukv_ctx_decide``
     - Full
     - k-induction, one step (combinational)
     - ``a_decide_no_takeover``, ``a_decide_owner_flag``,
       ``a_decide_owner_ends``
   * - A leader never sends a bucket read and is never freed while a
       follower of it waits, each follower takes exactly one replay or one
       release, a due replay is sent within six ready cycles, and a
       leader's count equals its followers not yet served
     - ``ukv_ctx_share``
     - 4 contexts, all followed
     - PDR (unbounded)
     - ``a_share_lookup``, ``a_share_count``, ``a_share_waiting``,
       ``a_share_replay_due``, ``a_share_replay_wait``, ``a_share_event``
   * - A copy never sends lines of two fills, no fill commits into a pinned
       entry or across a flush since its first line, no pin leaks, and an
       entry clears in the cycle after its expiry
     - ``ukv_cache`` entry control (entries, register file, copy stages,
       without the data RAM)
     - 4 entries in two banks, a copy queue of 2
     - Bounded, depth 16. k-induction fails on unreachable states of the
       copy stages, whose invariants are not written
     - The copy, pin, commit, flush and expiry assertions of the
       ``ukv_cache`` checker
   * - A read tag slot is allocated only while free, and the table agrees
       with the slots handed out and those in quarantine after a timeout or
       a malformed completion
     - ``ukv_rd_tags``
     - 256 slots, one watched
     - k-induction, depth 8
     - ``a_alloc_free``, ``a_end_pending``, ``a_release_quarantined``
   * - A context owns at most one lock slot, and no two slots hold or wait
       for one object
     - ``ukv_lock``
     - 16 slots, three contexts, four line addresses in two tables
     - Bounded, depth 14
     - ``a_one_slot_per_ctx``, ``a_one_slot_per_object``, ``a_cmd_one_slot``
   * - A marked TLP is committed once, starts on the link once, and has left
       when the queue drains
     - ``ukv_txq`` ingress, scheduler and sequencer
     - 2 posted, 1 non-posted, 1 completion entry
     - Bounded, depth 14
     - The TLP accounting checks of the ``ukv_txq`` checker
   * - The oldest waiting TLP, with its credits and a ready link, starts
       within 16 cycles
     - Same as above
     - Same as above
     - Bounded, depth 26
     - Start bound of 24 cycles at full size
   * - Ordering table
     - ``ukv_txq`` ingress and scheduler
     - 2 posted, 1 non-posted, 1 completion entry
     - Bounded, depth 20
     - Departure order checks

The lock is checked at its full size, because its slot count is a package
constant, and a slot kept after a restart counts as holding no object. The
restart and lease paths take more than 14 cycles to reach, so the bounded
check of the lock does not cover them. The context harnesses assume the
invariants that ``ukv_ctx`` keeps between events: an owner is the recorded
owner of its entry, owned and handoff exclude each other, only the head of a
chain on an unowned entry is woken, and only a context that is out comes back
to the free list. Because these depend on the event pipeline of ``ukv_ctx``,
the property that no two contexts own one entry is checked only by
``a_one_owner_per_entry`` in simulation.

The follower bookkeeping harness drives ``ukv_ctx_share`` from its own copy
of stages S1 to S3, one event a cycle, with the events of one context
serialized as the conflict entry interlock does. It assumes what the
decisions of ``ukv_ctx`` keep: a follower names a held leader of the batch
being admitted, a first read decision comes to a started leader or to a
leader that was never held (the last key of its batch, which has no
follower), a replayed verdict comes only after its replay was taken, and a
leader step follows its first read decision. A leader step that does not
park stands for the leader's next bucket read or its free, and the harness
asserts at S3 that no follower of that leader is still waiting or deciding.
The checker ``ukv_ctx_share_chk`` asserts the same properties from the ports
and asserts the assumptions as well. It cannot see a free, which ``ukv_ctx``
decides from the count lookup, so in simulation the exact lookup
(``a_share_lookup``) stands for the free check, and its replay bound is the
number of contexts plus two ready cycles. The cover task reaches a leader
parked behind two followers, two released followers, a stalled replay with
two due and a leader freed after its resume, all within 21 cycles, and runs
to depth 26.

``make formal-faults`` plants each fault of ``formal/faults.csv`` in a copy of
``rtl/`` and ``formal/`` and runs the proof that guards against it. It passes
only when every proof reports a counterexample. It stays outside ``make ci``
because the lock rows take several minutes.

Reference model and checkers
----------------------------

The top-level testbench judges every answer with the reference model of
``dv/model/kvs.py`` and watches the ports with the stream checker and the
error model, as the Top-level testbench document describes. For MULTI_GET
the model keeps one record per key, and a batch checker watches the answers
and bucket reads of every batch.

MULTI_GET in the model
~~~~~~~~~~~~~~~~~~~~~~

The model classifies a MULTI_GET frame as dropped by the length and key length
rules of the interface specification, and answers a batch to a table that is
not built or is disabled with BAD_TABLE for each key. A batch that passes the
frame checks becomes one record per key, in index order, with each key cut to
its length. An answer is matched to its record by request ID and key index,
and an index at or above the batch's key count or a second answer to a key is
a problem.

Each key is judged as a GET of that key, on its own. Its window starts at the
last beat of the batch, because no key can be looked up before the whole
frame has been checked, and ends at the last beat of the key's answer. An OK
answer must return a state that an object of the key held in the window, and
NOT_FOUND needs a cycle of the window at which no slot of the bucket linked
a live object of the key. Every key is judged at an instant of its own, so two keys of one batch,
or two copies of one key, may be answered from different instants and the
check never needs the batch to be atomic.

The model groups the keys of a batch as the engine does. The group of key i
is the smallest index whose key falls in the same bucket. From the frames it
was given, ``KvsModel.predicted_counters`` predicts these counters:

.. list-table:: Counters predicted for MULTI_GET
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Prediction
   * - ``RX_FRAMES``
     - One per batch frame
   * - ``DROP_*``
     - One per dropped batch frame, under its reason
   * - ``MGET_FRAMES``
     - One per batch frame that passed the frame checks
   * - ``GET_REQUESTS``, ``MGET_KEYS``
     - One per key of a batch that passed the frame checks
   * - ``TX_FRAMES``
     - One per answer
   * - ``BUCKET_SHARED``
     - The keys of each served batch less its groups

The ``BUCKET_SHARED`` figure holds only when no key waits in a conflict chain
and no leader's first bucket read fails, so a test asks for it only when it
makes sure of both.

Batch checker
~~~~~~~~~~~~~

The batch checker (``BatchChecker`` in ``dv/top/env.py``) sees every answer
at the MAC transmit port and every 64-byte read at the PCIe port. By the end
of the test each key of a batch that passed the frame checks must have one
answer, with opcode 0x84 and an index below the batch's key count. An
answer with opcode 0x84 to a request that is no batch also fails the test.
Keys in flight at a reset are left out.

At the end of the test the checker counts the bucket reads of each group of
every batch whose keys were all served, at the bucket of the group's first
key. By default it counts the first-attempt reads, which are the reads of
the group's bucket sent from the batch's last beat until a completion or
failure of a read of that bucket reaches the engine or a key of the group
answers. No key can fail an attempt before then, so these reads
must not outnumber the group's keys. A group whose bucket another open
request also reads cannot be counted and is left out. The log gives the
number of groups counted and left out.

A test that sets ``tb.batch_checker.exact`` promises that no key waits in a
conflict chain and no bucket read fails. Each group must then read its bucket
once between the batch's last beat and its last answer, no group may be left
out, and the log also gives the bucket reads saved. Every test of
``dv/top/tb_multiget.py`` sets it except ``test_batch_lifetime_limit``,
``test_batch_leader_timeout`` and ``test_batch_reset_mid_batch``, and so
does the batch latency run of ``make targets``.

``MixedBatches`` sets ``tb.batch_checker.sharing`` instead, because its keys
can wait in chains. A counted group of two or more keys must then show
exactly one first-attempt read, unless a failed read of its bucket or a
BAD_TABLE answer of its batch released the followers. A follower that takes
its leader's line sends no read of its own before that line is decided, so
an engine that shares nothing fails here. The unit tests of the checker in
``dv/top/tests_py/test_multiget_model.py`` give it a group read once per key
and expect this failure. The checker also bounds ``BUCKET_SHARED`` as below.

.. list-table:: Bounds of ``BUCKET_SHARED`` in sharing mode
   :header-rows: 1
   :widths: 20 80

   * - Bound
     - Sum over the groups of every batch whose keys were all served
   * - Lower
     - The keys that cannot wait in a chain, less one, for each group of a
       batch answered other than BAD_TABLE whose bucket saw no failed read.
       A key can wait only if another request with its full hash was
       accepted by the batch's first answer and not answered before the
       batch's last beat
   * - Upper
     - The keys less one for each group

Limits of the batch checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The checks above leave these gaps, which the directed tests close where the
list says so:

* The model and the checker take groups and buckets from the geometry that
  the testbench holds for the table, not from the engine's descriptor
  snapshot. The checker looks the buckets up at the end of the test, so for
  a batch whose table was moved while it was open it counts the reads of the
  new bucket. ``test_dr18_reconfigure_waiting`` checks the reads of its
  waiting batch itself for this reason.
* ``BUCKET_SHARED`` is predicted exactly only in the directed tests. Whether
  a key waited in a conflict chain cannot be seen at the ports, so the seed
  regression checks it between the bounds of the sharing mode. On seed 9 of
  ``MixedBatchesShort`` the counter read 193 within bounds of 78 and 252,
  and 170 of the 272 groups held a key that may have waited.
* The default first-attempt bound allows one bucket read per key, which an
  engine that shares no read also meets. Only the exact and sharing modes
  find missing sharing.
* The default and sharing modes skip the groups whose bucket another open
  request reads. The sharing mode requires at least one counted group that
  shared its read, and the default mode requires no minimum.
* ``MixedBatches`` runs without completion faults, error bursts or table
  changes, so followers released by a failed or refused leader read are
  exercised only by ``test_batch_leader_timeout``,
  ``test_batch_lifetime_limit``, ``test_dr17_refused_leader`` and
  ``test_dr20_leader_read_fails``.

Seed regression
---------------

Every top-level test of ``make test`` runs on a fixed seed. ``make regress``
runs three more scenarios of ``dv/top/tb_regress.py`` on as many seeds as
you ask for (``MixedTraffic``, ``MixedConditional`` and ``MixedBatches``),
and stays outside ``make ci`` because each seed runs for minutes. The seed
drives every random choice of a run, so a seed replays its run exactly.

A run of ``MixedTraffic`` places all eight tables, each with its own base,
geometry (8 to 1,024 buckets), requester ID, IDO and PUT enables and 16
objects with keys of 1 to 32 bytes and values of 0 to 472 bytes. It then
offers 4,000 frames at random gaps of 0 to 40 cycles, which keeps the engine
near its throughput limit with about 60 requests open on average and over 100
at times. The rest of the traffic runs beside the frames:

.. list-table:: Contents of a run
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Content
   * - Requests
     - GETs and PUTs on every table (a fifth are PUTs, and 15% of those are
       too large for the slot or the frame), GETs of absent keys, and bad
       frames of every drop reason, an unsupported opcode and a zero UDP
       checksum. 40% of the requests go to the four hot keys of a table
   * - Host writers
     - Three writers update two objects of every table under the seqlock
   * - Fabric
     - Every freedom of the fabric, with 8% of the credit returns withheld
       and random ready and gaps on all four streams
   * - Completion faults
     - 0.8% of the reads get an error status (UR or CA), a malformed
       completion of a random kind, no completion, or a late one, and 3% of
       the CAS an error status, a malformed completion or none. Two bursts
       of 1,500 to 4,000 cycles fail every read of one object, so that its
       requests run out of error restarts
   * - Host registers
     - Every 150 to 600 cycles the host writes ``RETRY_BUDGET``,
       ``QUARANTINE_MAX`` or ``LIFETIME`` and reads it back among writes to
       another register, or reads ``INFLIGHT``, a counter, a descriptor field
       or ``ID``
   * - Tables
     - Twice a table is disabled under traffic and enabled again. Its
       descriptor is written again with its own values either at once, with
       requests in flight, or once ``INFLIGHT`` has reached zero

The engine runs with a completion timeout of 3,000 cycles, a lease of 16,384,
a backoff base of 64, a retry budget of 3 and MSI enabled. All checks of the
top-level testbench are on: linearizability, one response per request, the
ordering checks of the transmit stream, the error model with its restart
points, formats and attributes, credits and tags, and the liveness watchdog,
with the bound checkers of every unit in the build. While the run goes on,
every register read must return the last value written, a counter must never
go back and ``INFLIGHT`` must stay within the requests that may be in flight.
At the end the run checks:

* every response counter, ``RX_FRAMES``, ``TX_FRAMES``, every drop counter
  and ``CAS_ISSUED`` against the frames and TLPs of the run,
* ``READ_REFUSED``, ``LIFETIME_EXPIRED`` and ``MMIO_UNSUPP`` at zero,
* the completion counters, the error log and the MSI writes against the error
  model (``ERR_RECOVERED`` and ``ERR_FAILED`` only when every failed read had
  one owner),
* ``INFLIGHT`` of every table at zero, and
* that every ERROR had more failed reads that could be its own than
  ``ERROR_BUDGET``, or a failed read under the lock or a failed CAS.

Requests in flight when their table is disabled may answer NOT_FOUND, ERROR
or BAD_TABLE, as the specification allows for a table that is reconfigured in
use, and the restart checks skip them. A request that arrives while its table
is disabled must answer BAD_TABLE. The run stops at the first problem that a
checker reports. A cycle watchdog fails the run when it passes 100 cycles per
frame plus 100,000 cycles. A run that takes more than 1,200 s of wall time is
killed and counts as a failure.

``MixedConditional`` offers GET, PUT, DELETE and conditional PUT and DELETE
on the eight tables, over a pool of 24 keys per table of which 16 are present
at the start, while three host threads update, insert, delete and move
objects. It runs 3,000 frames without completion faults, error bursts or
table changes, and ends with the checks above.

``MixedBatches`` is the conditional traffic with MULTI_GET batches. Three
frames in ten are a batch of 1 to 8 keys of one table, two in ten a GET, and
the rest PUT, DELETE and conditional requests. The first key of a batch is
drawn as for any request. Each further key is taken, half of the time, from
the pool keys whose bucket the batch already reads, so groups of several keys
and repeated keys are common. Otherwise it is a hot key or any key of the
pool. Because the host threads insert, delete and move keys while batches
are open, a group can hold present, absent and moving keys at once. Its
settings are ``BATCH_SETTINGS`` in ``dv/top/regress.py``.

Beside the checks above, a run of ``MixedBatches`` checks every key of every
batch with the model and the batch checker (see Reference model and
checkers). At the end ``MGET_FRAMES`` and ``MGET_KEYS`` must equal
the model's figures. The batch checker runs in its sharing mode, so each
counted group of two or more keys must read its bucket once and
``BUCKET_SHARED`` must lie within its bounds. ``make test`` runs
``MixedBatchesShort``, 400 frames of this traffic on seed 9.

The wall time of the regression of release 1.1, which ran ``MixedTraffic``
and ``MixedConditional``, is given in the Sign-off chapter.

Running the regression
~~~~~~~~~~~~~~~~~~~~~~

You start it from the repository root, for example::

    make regress SEEDS=40 SEED_START=1

The runner (``dv/top/regress.py``) builds the default configuration once in
``build/regress/sim`` and runs every scenario on every seed, in parallel,
each run in its own simulator process. The log of a run is
``build/regress/sim/seed_<n>.log`` for ``MixedTraffic`` and
``<scenario>_seed_<n>.log`` for the other two.

.. list-table:: Variables of ``make regress``
   :header-rows: 1
   :widths: 18 22 60

   * - Variable
     - Default
     - Meaning
   * - ``SEEDS``
     - 10
     - Number of seeds, each run once per scenario
   * - ``SEED_START``
     - 1
     - First seed. Seeds start at 1, because the simulator takes 0 as a
       request for a random seed
   * - ``REGRESS_JOBS``
     - A third of ``nproc``
     - Runs at a time
   * - ``REGRESS_BUILD``
     - ``yes``
     - ``no`` runs on the build already in ``build/regress/sim``
   * - ``CASES``
     - Empty
     - Case names, separated by commas, or ``all``, replayed instead of the
       seeds
   * - ``SET``
     - Empty
     - Changes to the settings of the scenarios that have them, as
       ``name=value`` in JSON, separated by spaces, for example
       ``SET='requests=1000 cas_faults=["status","malformed"]'``

The runner prints one line per run as it ends, with the seed, PASS or FAIL,
the cycles, the frames offered, the wall time and, for a failure, the first
problem and the log. It then prints the faults injected over all runs and a
closing line such as ``38 passed, 2 failed``, and exits with a non-zero status
when any run failed. An assertion of a bound checker that stops the simulator
is reported as the failure of its run.

A failing seed is kept as a case in ``dv/tests/cases``, which records the
seed, the full settings and the first failure. The case is named
``regress_seed_<n>``, ``regress_conditional_seed_<n>``,
``regress_batches_seed_<n>`` or ``regress_cache_seed_<n>`` after its
scenario, and you replay it with
``make regress CASES=<name>``. A case replays its run exactly while the
scenario's code is unchanged, and after a change it is run again under its
name. A case stays in the tree while it fails and is listed under Known
issues in the README.

Recorded seeds
~~~~~~~~~~~~~~

The first runs of the regression, on seeds 1 to 40 with the default settings
and on seeds 101 to 160 without lost CAS completions
(``SET='cas_faults=["status","malformed"]'``), stopped on two checker faults.
The first run of ``MixedBatches`` stopped on a fault of the reference model.
These cases are kept in ``dv/tests/cases`` and replay by name.

.. list-table:: Recorded cases
   :header-rows: 1
   :widths: 24 76

   * - Cases
     - First failure and its cause
   * - ``regress_seed_1`` to ``regress_seed_40``
     - A CAS gets no completion while another lock slot sends a CAS, and
       ``a_timeout_after_send`` of the ``ukv_lock`` checker fails at the
       slot's timeout. The RTL times out where the specification says. The
       simulator handed ``$past`` of one slot's counter to another slot's
       assertion inside the generate loop, so the checker now keeps the
       previous values in registers of each slot. The lock unit test
       ``cas_timeout_beside_other_slot`` plays the shortest sequence
   * - ``regress_seed_139``
     - The host writes ``RETRY_BUDGET`` on five consecutive cycles, and
       ``a_retry_budget`` of the ``ukv_ctx`` checker fails. The validator
       decides an attempt with the budget of its own cycle, which the checker
       did not sample, so the checker now takes the largest budget of every
       cycle since admission
   * - ``regress_batches_seed_8``
     - A NOT_FOUND answer at cycle 1,544 stops the model's absence check
       with an ``IndexError`` before the answer is judged. A bucket is
       watched only from the first link of one of its slots, and the
       request's window began before that link. The model now takes a
       bucket's earlier states from the write log of host memory. The unit
       test ``test_get_not_found_before_the_bucket_is_watched`` answers a
       GET NOT_FOUND whose window begins before its bucket's first link, and
       also a key linked before its bucket was watched, whose NOT_FOUND must
       still be flagged

After both checker fixes ``regress_seed_1`` and ``regress_seed_139`` pass,
and so do seeds 41 to 46. The other recorded cases were not replayed as
cases. Seeds 2 to 40 passed in a regression of seeds 1 to 72 on the release
1.0 RTL (commit ``d12dd90``), with the default settings of that run, which
were not compared with the settings that the cases record.

Two later cases are kept as well. ``regress_conditional_seed_5`` failed on
a fault of the stream checker, which was fixed (see Seed regression in the
Sign-off chapter). ``regress_batches_seed_8`` stopped in the absence check of
the reference model, which was fixed, and it now passes with every answer
judged.

Test plan
---------

The tables below map each requirement to the test or check that covers it.
A unit test is named by its file and cocotb test, and a top-level test by its
pytest name in ``dv/top/test_top.py``.

Ordering and credits
~~~~~~~~~~~~~~~~~~~~

The directed cases follow the wait cycles of the reference article, "PCIe TLP
排序规则验证:posted/non-posted/completion 三类流量、Relaxed Ordering
与死锁场景构造实战" (PCIe TLP ordering verification), section 四
(constructing deadlock scenarios), and its section 三 on the RO and IDO
windows. Each case states the outcome that the ordering table requires and
fails on any other.

.. list-table:: Ordering cases
   :header-rows: 1
   :widths: 34 36 30

   * - Case
     - Outcome checked
     - Test
   * - Every cell, with the earlier TLP held by its credits and the later
       one plain, with RO, with IDO of the same ID and with IDO of another ID
     - A later TLP that the table makes wait does not leave, and across
       classes an allowed pass happens. Within one class an allowed pass is
       not required, because credits go to the oldest order-ready entry. In
       the build without IDO, IDO never excuses a wait
     - ``tb_txq.class_boundaries``, in both builds
   * - Two plain posted writes and a third with RO or IDO, all released
       together
     - The third passes the second exactly when the table allows it
     - ``tb_txq.class_boundaries``
   * - Posted credits at zero under a PUT flood, with GET reads and a host
       MMIO read waiting
     - Reads of later GETs and the MMIO completion do not leave before the
       stuck writes
     - ``test_posted_starvation_and_ido``
   * - A completion behind posted writes that lack credits, while the host
       read needs it
     - A plain completion waits and leaves after the writes, an RO one and
       an IDO one of another ID leave at once
     - ``test_completion_behind_posted_writes``
   * - Non-posted credits at zero with a PUT release write pending
     - The image writes and the release leave while GET reads queued
       before them wait for credits, and those reads leave only after the
       release
     - ``test_release_passes_stuck_reads``
   * - An IDO completion and an MSI that carries the completer ID
     - The completion does not pass the MSI
     - ``test_posted_starvation_and_ido``
   * - Random mix of the four writers with withheld credits
     - Every departure against the table, exact credits, and every cell of
       the table seen
     - ``tb_txq.random_mix``, in both builds
   * - Exact header and data credits, full partitions
     - No TLP without its credits, one class full does not stop another
     - ``tb_txq.credit_accounting``, ``tb_txq.full_partitions``
   * - Host writes queued ahead of host reads while the register block holds
       its ready low, then takes about one request in four
     - No read is offered before every earlier write has been taken, the
       requests reach the register block in arrival order, and each read
       returns the value of the last write received before it
     - ``tb_rxq.reads_wait_for_writes``
   * - A host read held at the head by the register block or behind a held
       write, and host completions held by the transmit side
     - Engine completions with no unapplied write ahead of them are
       delivered while the read waits, and a completion behind a write is
       delivered only after the write has been applied
     - ``tb_rxq.completions_pass_waiting_reads``
   * - An unsupported request at the head behind a held write, with a
       supported read and a later write behind it
     - The later write is not taken before the read, and the read returns
       the value of the write before it
     - ``tb_rxq.read_behind_unsupported_head``
   * - A UR completion held by the transmit side while the data of a later
       read returns
     - The held completion, data included, stays unchanged until it is
       taken
     - ``tb_rxq.ur_completion_held_by_transmit``
   * - Random mix of host writes, reads, unsupported requests and engine
       completions, with random ready on the register and transmit sides
     - Arrival order at the register block, read values, completion fields,
       delivery of every completion beat after the writes ahead of it,
       credits and counted events
     - ``tb_rxq.random_mix``, with and without unsupported requests

The unit testbench of ``ukv_rxq`` (``dv/unit/rxq``) plays the link core, the
register block and the transmit queue. In the engine ``ukv_csr`` takes a
request in every cycle, so a host read never waits for it. The testbench
holds the register block's ready low or drops it at random, which makes reads
wait behind writes. Because ``mmio_bus`` carries no acknowledgement of an
applied write, a write counts as applied two cycles after it was taken, as in
``ukv_csr``. Read data returns three to six cycles after the read is taken.
The 4-entry hold FIFO is sized for a register block that never stalls, so
the testbench sends an engine completion only while no host write waits to
be taken, or at most one while the register block takes every cycle. The
random mix runs ``RXQ_COUNT`` TLPs (3,000 by default) on seed ``RXQ_SEED`` (1,
and 2 for the run without unsupported requests) and prints both.

Corner cases and targets
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Corner cases of the requirements
   :header-rows: 1
   :widths: 60 40

   * - Corner case
     - Test
   * - A host writer holds the lock through the retry budget and past the
       lease, which must end in BUSY and not in a hang
     - ``test_busy_after_lease``
   * - The version wraps through zero during a GET
     - ``test_version_wrap``
   * - Posted credits sit at zero under a PUT flood while GET reads and a
       host MMIO read wait
     - ``test_posted_starvation_and_ido``,
       ``test_completion_behind_posted_writes``
   * - All 256 tags are pending when one times out, and a late completion
       arrives for the reclaimed tag
     - ``test_all_tags_pending_timeout``
   * - An error-status completion arrives in the middle of an object read
     - ``test_error_mid_object``
   * - Transmit credits are withheld past the lifetime limit of a PUT and of
       a locked GET, each with GETs and PUTs queued behind it on its key
     - ``test_lifetime_credits_withheld``
   * - A PUT holds its lock at its lifetime limit while the write engine
       waits on posted credits, before its image has started, and PUTs whose
       images started release after their limits
     - ``test_lifetime_lock_held_before_image``
   * - Every completion of one table is malformed with an error budget of 7
       while the other tables serve GETs
     - ``test_quarantine_bound``
   * - Host software moves or deletes a key while a PUT reads its object, or
       leaves the object linked but not live
     - ``test_put_moved_key``, ``test_put_deleted_key``
   * - Locked GETs queue behind a locked owner on one key, with and without
       a host writer taking the lock between a release and the next CAS
     - ``test_locked_get_handoff``, ``test_locked_get_handoff_writer``
   * - A bucket or first-line read fails between a restart release and the
       next CAS of the locked path
     - ``test_locked_restart_bucket_error``,
       ``test_locked_restart_line_error``
   * - A GET's first version is odd, for an object of one read and one of
       two reads
     - ``test_odd_first_version_no_reread``
   * - Slots of the key's signature with a size of 0 or over 8 are skipped
       and never read
     - ``test_slot_size_skip``
   * - Object headers that are not sane: a key length of 0 or over 32 is a
       key mismatch, and a value length over 472 or beyond the slot fails
       every attempt and every check under the lock until BUSY
     - ``test_key_length_mismatch``, ``test_insane_value_length``
   * - Tables at the top of the 64-bit space and across a carry from bit 32,
       objects above 2\ :sup:`40`, exact TLP addresses
     - ``test_high_address_tables``
   * - GEOMETRY written 0, 24 and over 24
     - ``test_geometry_limits``
   * - A GET's two version reads straddle a wrap through zero made by a PUT,
       and a locked GET takes a lock across the wrap
     - ``test_version_wrap_straddle``
   * - The host moves a key twice in one slot around the restart of a locked
       GET, and the restart's first-line read returns the old copy not live
     - ``test_locked_get_key_moved_twice``,
       ``test_noput_locked_get_key_moved_twice``
   * - A host thread takes the lock between a GET's object read and its
       version re-read, and the first CAS compares the re-read version plus
       one
     - ``test_locked_first_cas_after_reread``

.. list-table:: Counters and backoff
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Test
   * - A PUT's CAS fails on a host lock and on an even version, and
       ``CAS_FAILED`` equals the CAS that the host did not grant
     - ``test_cas_failed_count``
   * - PUTs and a GET of one key, and a PUT of another key on its conflict
       entry, wait behind a PUT owner. ``CONFLICT_WAIT`` is exact, and each
       waiter starts only after its owner's release
     - ``test_conflict_wait_one_key``
   * - One lease expires, with exact ``LEASE_EXPIRED``, attempt and CAS
       counters
     - ``test_lease_expired_once``
   * - Keys that share a bucket and a signature give exact
       ``KEY_MISMATCH``, ``GET_REQUESTS`` and ``PUT_REQUESTS``
     - ``test_request_counts_directed``
   * - CAS retries reach the backoff cap of ``BACKOFF_MAX`` 1
     - ``test_cas_backoff_cap``
   * - More than sixteen odd CAS results keep the backoff at its cap of
       ``BACKOFF_MAX`` 4
     - ``test_locked_backoff_past_sixteen``
   * - The count of odd CAS results starts again on a new candidate after a
       failed check under the lock
     - ``test_locked_backoff_new_candidate``

.. list-table:: Targets of the requirements (figures in the README)
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Test
   * - GET throughput
     - ``test_target_throughput``
   * - GET throughput with batches of eight keys
     - ``test_target_batch_throughput``, which offers 120 batches of eight
       keys drawn uniformly from 2,048 keys back to back, and takes the
       slower of the accept and answer rates per key after the first 20
       batches against the GET throughput target
   * - Latency of an uncontended GET at half load
     - ``test_target_latency_dr9``
   * - Locked-path share and retry bound under host writes
     - ``test_target_contention_dr8``, which checks the retry bound on
       average only, because the counters it reads do not attribute
       attempts to single GETs,
       ``test_target_contention_per_get_short`` (1,500 GETs
       on seed 63), and ``make targets``, which checks the share and the
       bound of every GET on seeds 61 to 63 of 5,000 GETs
       (``test_target_contention_per_get_seed1`` to ``_seed3``) and on five
       seeds of 2,000 GETs. Each of these GETs is checked on the context
       checker's record and at the PCIe ports, as the Top-level testbench
       document describes
   * - Hit latency of the cache, at most 120 cycles beyond one round trip
       at the median and the 99th percentile
     - ``test_target_cache_hit_latency_short`` (400 GETs) and
       ``test_target_cache_hit_latency`` of ``make targets`` (2,000 GETs),
       which offer one GET per 26 cycles over 64 filled hot keys. The n-th
       version read of a key is given to its n-th GET in order of
       acceptance, every GET must have exactly one, within its own time,
       no bucket or object read may be sent, and ``CACHE_HITS`` must rise
       by one per GET
   * - Hit rate of the cache, one GET every 8 cycles on the same hot set
     - ``test_target_cache_hit_rate``, which offers 1,200 GETs at that rate
       and takes the slower of the accept and answer rates after the first
       150, with every GET answered from the cache
   * - Contention with the cache enabled, at most one cached attempt per
       GET beside the retry and locked-path bounds, and at most 3% of GETs
       on the locked path
     - ``test_target_cache_contention_short`` (1,500 GETs) and
       ``test_target_cache_contention_seed1`` and ``_seed2`` of ``make
       targets`` (5,000 GETs each)
   * - GET throughput, throughput with batches of eight keys, and latency
       with the cache bit set on the table
     - ``test_target_throughput_cache`` and
       ``test_target_batch_throughput_cache``, which must also see fills and
       hits, and ``test_target_latency_cache``, whose keys are each read
       once, so it must count one fill per GET and no cached attempt
   * - Latency of a key of a batch of eight at half load, which has no
       target
     - ``test_batch_latency`` of ``make targets``, which offers 50 batches
       of eight keys, each key in a bucket of its own, at one key per 26
       cycles. It prints the median and 99th percentile of each key's time
       from the batch's first beat to its first answer beat, in total and
       less the round trips of its group's bucket read and its own object
       and version reads. It fails when a key is not answered OK, is not
       matched to exactly those three reads, or its group reads the bucket
       more than once

Deposited state
~~~~~~~~~~~~~~~

Three rules of the interface specification take more cycles than a
simulation can run. Their unit tests deposit a value in a register of the
unit and then drive the unit through its ports, so they jump over the cycles
in between. They run only at unit level.

.. list-table:: Rules checked from deposited state
   :header-rows: 1
   :widths: 50 25 25

   * - Rule
     - Test
     - Deposited register
   * - Counters wrap to zero at 2\ :sup:`48` and count on, also with
       pulses of all seven sources in the cycle of the wrap
     - ``tb_csr.counter_wrap``
     - Low and high parts of four counters in ``ukv_csr_stats``
   * - A read of +4 returns bits 47:32 as the last read of +0 of the same
       counter took them, also after the counter has carried into bit 32.
       Read +0 then +4 gives a value that the counter held during the read
       of +0, with that read swept across the carry while the counter counts
       on every cycle
     - ``tb_csr.counter_snapshot``
     - Low and high parts of the counter
   * - A released read-only lock record stays valid for less than
       2\ :sup:`30` cycles after its release command and is gone after
       2\ :sup:`31`, for releases on either side of a quarter of the stamp
       range and across the stamp wrap
     - ``tb_lock.record_dropped_after_release``
     - Stamp counter of ``ukv_lock``

The lock test reads the record at the record port of ``ukv_lock`` and takes
its age from the cycle in which the release command leaves the unit. It does
not check that ``ukv_val`` stops excusing versions once the record is gone.

Frame rules
~~~~~~~~~~~

.. list-table:: Frame rules of the interface specification
   :header-rows: 1
   :widths: 60 40

   * - Rule
     - Test
   * - Each drop reason is counted under its own counter
     - ``test_frame_checks``
   * - A frame with several faults counts only the first failing check, in
       the order of the frame checks, on GET and PUT frames, and gets no
       response
     - ``test_frame_precedence``
   * - A frame longer than 14 bytes plus its IPv4 total length is dropped
       for its length, one of 90 bytes or more but shorter is a runt, and a
       PUT's UDP length must be 56 plus its value length
     - ``test_frame_lengths``
   * - Every response header field, value length 0 for a PUT answered OK,
       and a computed UDP checksum of zero sent as 0xFFFF
     - The response check of every test, ``test_response_header_fields``
   * - The value length field of a GET, the flags and the reserved bytes
       are ignored
     - ``test_ignored_request_fields``
   * - The order of the requests answered at once, a PUT value over 472
       bytes, and table numbers 8 to 255
     - ``test_frame_checks``, ``test_oversize_put_and_table_numbers``
   * - The length, key length and runt rules on MULTI_GET frames and a
       checksum error in the fifth beat, each counted once under its reason
       with no answer, and the key index in header byte 11 of every answer
     - ``test_batch_frame_checks``, and the batch checker in every test
       that sends a batch

Link core, host access errors and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cases take the freedoms the interface specification leaves to the link
core and check the host access errors and the reset of minimum length.

.. list-table:: Link core, host access and reset cases
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Test
   * - Random header fields on every receive beat after ``sop`` under GET
       and PUT traffic
     - ``test_header_noise_get_put``
   * - A read of 256 bytes answered in each split at 64-byte boundaries
     - ``test_split_completions_allowed``
   * - A piece that ends inside a line, and pieces out of address order,
       are malformed and recovered
     - ``test_split_completions_forbidden``
   * - A read completion with status CRS
     - ``test_completion_status_crs``
   * - ``pcie_rx_ready`` stays high outside reset while host writes arrive
       on every cycle among completions (and in every other top-level test)
     - ``test_rx_ready_under_host_writes``
   * - Unsupported and ignored host accesses with MSI enabled: completion,
       error log fields, ``MMIO_UNSUPP``, overflow and one MSI per captured
       error
     - ``test_mmio_error_log``
   * - A reset of two cycles under traffic returns every register, including
       the MSI and error log registers, and every counter to its reset value
     - ``test_minimum_reset_values``
   * - A reset with a host read taken and not answered, GET reads pending,
       and a GET in the first cycle after it
     - ``test_dr4_reset_host_read_first_cycle``
   * - A reset right after a posted or a non-posted credit release is
       registered, with a beat offered in every reset cycle: ``pcie_rx_ready``
       low and every ``pcie_rx_cred_*`` zero in each cycle of reset and the
       first cycle after, then exactly one announcement of the credits
     - ``tb_rxq.reset_with_posted_release``,
       ``tb_rxq.reset_with_nonposted_release``
   * - A reset with a host read held on ``mmio_bus``, the completion of an
       earlier read held on ``txreq`` and an engine completion due in the
       first cycle of reset, once for each engine port: every valid toward
       the other units low in each cycle of reset and the first cycle after
     - ``tb_rxq.reset_with_outputs_busy``
   * - A reset in each cycle of a register read, with an MSI held and a
       write offered: request ready, response valid and MSI request low in
       each cycle of reset and the first cycle after
     - ``tb_csr.reset_with_read_and_msi_pending``
   * - A reset of two cycles from the cycle a CAS completion arrives, with
       four lock slots waiting for their completions: every valid, statistic
       pulse and cancel bit of ``ukv_lock`` low in the reset and the first
       cycle after it, no slot owned, and a lock taken and released after it
     - ``tb_lock.reset_with_cas_waiting``
   * - ``rst_n`` falls while the link core offers a read completion, the
       first beat of a host request, or the second beat of a two-beat host
       write, under GETs and host register writes and reads.
       ``pcie_rx_ready``, every receive credit release and every other ready
       and valid are low in every cycle of reset and in the first cycle
       after it, and a request frame and every credit in that first cycle
       are served
     - ``test_reset_edge_beats``
   * - ``rst_n`` falls in the cycle in which the release of a posted
       credit, and in another reset of a non-posted credit, is due, as
       measured on earlier host requests. No credit is released in any
       cycle of reset or the first cycle after it
     - ``test_reset_edge_credits``
   * - ``rst_n`` low for exactly two cycles under GETs, PUTs, a MULTI_GET
       and host register traffic with completions in flight. Every ready,
       valid and receive credit output is low in both cycles and the first
       cycle after, a request offered in that cycle is answered, nothing from
       before the reset is answered or continued, and the receive credits are
       announced in full again
     - ``test_short_reset_mid_traffic``
   * - Two such resets one, two and three cycles apart, then traffic, with
       the same checks after each
     - ``test_short_resets_gap1``, ``test_short_resets_gap2``,
       ``test_short_resets_gap3``
   * - Such a reset in the cycle after the engine takes a MAC receive beat,
       a read completion beat or a host request, with the same checks
     - ``test_short_reset_after_receive_beat``,
       ``test_short_reset_after_completion_beat``,
       ``test_short_reset_after_host_request``

Conditional PUT and DELETE
~~~~~~~~~~~~~~~~~~~~~~~~~~

These directed tests of release 1.1 live in ``dv/top/tb_conditional.py`` and
``dv/top/tb_conditional_races.py``. Each derives its expected answers, host
memory contents and TLPs from the specification. Host threads race the
engine deterministically, from fabric hooks that act when the engine's CAS
or read leaves or is served. While the reference model predates release 1.1,
the answers to DELETE and conditional requests, and the versions reported by
GETs after the engine's own read-only lock, are checked only against these
expectations. Each test logs which of the two applies.

.. list-table:: Conditional PUT and DELETE cases
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Test
   * - Conditional PUT and DELETE with e equal to the object's version:
       OK with e+2, the image written, the slot cleared and the flags byte
       0x02
     - ``test_conditional_match``
   * - Even first-line version other than e: VERSION_MISMATCH with it, no
       CAS, memory unchanged
     - ``test_conditional_mismatch``
   * - Odd first line behind a host lock: the CAS and its retry compare e and
       apply after the host releases to e; a host release to another even
       version sends the request back to the bucket read and to
       VERSION_MISMATCH with that version
     - ``test_conditional_odd_first_line``
   * - Odd e answered at once with version 0 and no host access, its place
       among the answered-at-once checks, and a GET that ignores the flag
     - ``test_conditional_odd_expected``
   * - DELETE of a present and of a missing key, with a value length field,
       to a table without DELETE enable (UNSUPPORTED), and a DELETE frame
       whose UDP length is not 56 (``DROP_LENGTH``)
     - ``test_delete_outcomes``
   * - DELETE and conditional requests in the build without PUT
     - ``test_noput_delete``
   * - Host lock held past the lease of a conditional PUT and DELETE: every
       CAS compares e, then BUSY
     - ``test_conditional_lease_expiry``
   * - CAS of a DELETE completing with CA: ERROR, no write, error log
     - ``test_delete_cas_error``
   * - Bucket read under a DELETE's lock completing with CA: the same read
       again under the lock, then OK
     - ``test_delete_locked_bucket_error``
   * - Lifetime limit passed before a DELETE's writes: the release alone,
       ERROR and the ``LIFETIME`` log entry
     - ``test_delete_lifetime_before_writes``
   * - e = 0xFFFFFFFE released through zero, and conditional DELETEs at 0
       and 0xFFFFFFFE
     - ``test_conditional_version_wrap``
   * - DR-11: a locked GET and a GET excused by its record report v+2, and a
       conditional PUT with that version applies
     - ``test_dr11_locked_get_version``
   * - DR-12: host delete during a conditional CAS answers NOT_FOUND, with the
       CAS retried on e after an odd result
     - ``test_dr12_host_delete_during_cas``
   * - DR-12: host move at the same version during a conditional CAS applies
       on the new object
     - ``test_dr12_host_move_during_cas``
   * - DR-13: X's slot refilled with W before the DELETE's CAS takes X's lock:
       release, restart, NOT_FOUND and W's slot untouched. DR-14: a
       conditional DELETE that locks an unlinked object restarts after its
       own release and answers NOT_FOUND, not VERSION_MISMATCH
     - ``test_dr13_delete_slot_refilled``
   * - DR-15: a plain GET, a locked GET and a PUT chained behind a DELETE
       answer NOT_FOUND, and no TLP reaches the deleted object after its
       release
     - ``test_dr15_chained_behind_delete``
   * - DR-16: reset after a DELETE's slot clear and during its bucket read
       under the lock, then the host repair: the key is absent
     - ``test_dr16_reset_mid_delete``
   * - Latency of uncontended DELETEs and conditional PUTs beyond their four
       round trips each, logged with ``LATENCY``. No target applies, and
       every request must answer OK
     - ``test_delete_conditional_latency``
   * - Case ``model_cas_even_mismatch``: the host deletes the key while a
       conditional DELETE's CAS of e = 0 is in flight, so the CAS returns 2.
       After the backoff the bucket is read again and the DELETE answers
       NOT_FOUND with version 0, with no second CAS and no write
     - ``test_case_cas_even_mismatch``
   * - Case ``model_search_stored_line``: the host moves the key from A into
       B in the same slot while a DELETE's CAS on A is in flight. The DELETE
       locks A, finds no slot linking it, releases A with 4, then locks B,
       clears the slot, writes B's flags as 0x02 and answers OK with version 2
     - ``test_case_search_stored_line``

MULTI_GET
~~~~~~~~~

The directed tests of release 1.2 live in ``dv/top/tb_multiget.py`` and
``dv/top/tb_multiget_share.py``. Each derives its expected statuses, bucket
reads and counter figures from the interface specification, and every key is
also judged by the reference model and the batch checker.

.. list-table:: MULTI_GET cases
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Test
   * - A batch of one present key, then eight present keys in eight
       buckets. Each key is answered with its index, each bucket is read
       once, ``BUCKET_SHARED`` stays 0, and ``RX_FRAMES``, ``GET_REQUESTS``,
       ``MGET_FRAMES``, ``MGET_KEYS`` and ``TX_FRAMES`` count 2, 9, 2, 9 and 9
     - ``test_batch_one_and_eight``
   * - Eight present keys of one bucket: one bucket read at the port, eight
       answers and ``BUCKET_SHARED`` 7
     - ``test_batch_one_bucket``
   * - Three present keys and an absent one repeated in one batch, in groups
       0, 1, 4 and 6: every copy answered, each bucket read once and
       ``BUCKET_SHARED`` 4
     - ``test_batch_duplicate_keys``
   * - An absent key leads a group of three present keys, a present key
       leads two absent ones, and an absent key is alone in its bucket: the
       status of each key, one read per bucket, ``BUCKET_SHARED`` 5 and four
       OK and four NOT_FOUND answers
     - ``test_batch_found_and_missing``
   * - Extra payload bytes and nine key fields (``DROP_LENGTH``), a present
       key of length 0 or 33 and an absent key of length 4
       (``DROP_KEY_LEN``), an eight-key frame cut to 300 bytes and a one-key
       frame cut to 80 (``DROP_RUNT``), and the last byte of an eight-key
       frame changed (``DROP_UDP_CSUM``). No frame is answered, each is
       counted once under its reason, no other drop counter moves, and a
       good batch behind them is answered
     - ``test_batch_frame_checks``
   * - Batches to a disabled table and to a table never enabled: BAD_TABLE
       with its index and table byte for every key, and no read of the
       disabled table
     - ``test_batch_bad_table``
   * - Batches with groups of 4, 3 and 1 keys and of 3 and 2 keys, a GET, a
       batch dropped for a key length and a BAD_TABLE batch. Every counter of
       release 1.2 and the OK, NOT_FOUND and BAD_TABLE answers are exact,
       ``INFLIGHT`` reads 8 while the first batch's bucket reads are held and
       0 after, and the identity register reads 0x554B0102
     - ``test_batch_counters``
   * - 124 GETs whose bucket reads are held leave four contexts free when a
       batch of eight arrives. The MAC stream is held, the batch's first
       bucket read leaves only after the fourth GET has answered, and the
       batch and four GETs behind it are answered
     - ``test_batch_contexts_busy``
   * - Eight keys of one bucket whose bucket line returns 4,000 cycles after
       its read left, with ``LIFETIME`` 2,000. The bucket is read once,
       every key answers ERROR within twice ``BACKOFF_BASE`` plus 200 cycles
       of the line's arrival, and ``LIFETIME_EXPIRED`` and ``RESP_ERROR``
       count 8
     - ``test_batch_lifetime_limit``
   * - The leader's bucket read of eight keys of one bucket times out, with
       ``RETRY_BUDGET`` 1. After the timeout each key reads the bucket once
       (nine reads in all), every key answers OK within the bound of a
       single request, LEASE + 2T + (R + E)(4T + B), and ``ERR_RECOVERED``
       counts 8, ``CPL_TIMEOUT`` 1 and ``BUCKET_SHARED`` 0
     - ``test_batch_leader_timeout``
   * - A reset while batches are partly answered, then a batch in the first
       cycle after it. No key in flight at the reset is answered after it,
       and every key of the new batch and of a later one is answered
     - ``test_batch_reset_mid_batch``
   * - Batches with shared buckets and repeated keys in each build, with
       exact batch counters. In the build with one table a batch to each of
       tables 1 to 7 answers BAD_TABLE for every key
     - ``test_batch_in_build``, ``test_noput_batch``, ``test_noido_batch``,
       ``test_onetable_batch``
   * - Key 0 of a group of four waits in a conflict chain behind a PUT, a
       DELETE and a locked GET of its key, one owner per round. Key 1 leads
       with one bucket read and keys 1 to 3 answer while the owner waits.
       Key 0 answers after its owner and reads the bucket itself, and
       ``BUCKET_SHARED`` rises by 2 and ``CONFLICT_WAIT`` by 1
     - ``test_multiget_leader_chained``
   * - A follower reads its object under a host lock after taking the
       leader's line. Its failed attempt reads its own bucket after that
       object read, it returns the writer's value, and ``ATTEMPT_FAIL`` rises
       by 1
     - ``test_multiget_follower_failed_attempt``
   * - A follower reaches the locked path with ``RETRY_BUDGET`` 1 and 2. The
       bucket is read once per optimistic attempt, the first time by the
       leader for the group, the only CAS are on the follower's own object,
       it answers the version of its own release, and ``LOCKED_PATH`` rises
       by 1
     - ``test_multiget_follower_locked_path``
   * - DR-17: a batch of 8 keys of one bucket arrives among the wake-ups of
       40 GETs chained on their conflict entry behind a PUT of another key,
       at six offsets. Each batch reads its bucket once and shares seven
       lines, and the test fails when fewer than half of the rounds land the
       batch among the wake-ups. It ends by filling all 128 contexts at once
     - ``test_dr17_admission_wakeups``
   * - DR-17: with ``QUARANTINE_MAX`` 1 and ``ERROR_BUDGET`` 0 and one slot
       quarantined, the leader's read of a batch of 8 is refused. All 8 keys
       answer ERROR with no bucket read sent and ``READ_REFUSED`` 1. After
       the quarantine the same batch shares one read, then all 128 contexts
       fill
     - ``test_dr17_refused_leader``
   * - DR-18: a batch of 4 keys of one bucket under geometry 4 waits for
       contexts beside 125 held GETs of another table. ``INFLIGHT`` reads 4
       while it waits, and after a disable it reaches zero only once every
       key is answered. The batch answers OK from its snapshot with one read
       of its old bucket. The table is then moved to geometry 10, where a
       second batch reads its four new buckets
     - ``test_dr18_reconfigure_waiting``
   * - DR-18: a disable written at 18 offsets, from 12 cycles before to 39
       cycles after a batch may start. Each batch answers all OK or all
       BAD_TABLE, never NOT_FOUND, and both outcomes occur
     - ``test_dr18_enable_during_admission``
   * - DR-19: in 16 rounds an absent key leads three present followers on
       other conflict entries, with 0 to 24 GETs sent right behind the
       batch. The leader answers NOT_FOUND before every follower, the bucket
       is read once per round, ``INFLIGHT`` ends at zero and all 128 contexts
       then fill. The load varies the timing of the follower's line and the
       leader's exit, but the test cannot force the two into adjacent cycles
     - ``test_dr19_leader_not_found_quick``
   * - DR-20: the leader's first bucket read of 4 keys fails with an error
       status, and in a second batch times out, with ``LIFETIME`` set to the
       bound of a single request. Each key reads the bucket once after the
       failure, between ``BACKOFF_BASE`` and twice that plus a margin, every
       key answers OK within the bound, ``ERR_RECOVERED`` counts 4 and the
       error log counts one error per failed read. With ``ERROR_BUDGET`` 0
       every key answers ERROR with no further read. With ``ERROR_BUDGET`` 1
       and a second failed read, the key that sent it answers ERROR and the
       other three OK
     - ``test_dr20_leader_read_fails``
   * - A batch of eight present keys of table 6 under geometry 4 is checked
       and waits for contexts beside 124 GETs of table 1 whose bucket reads
       are held at the host. GEOMETRY of table 6 is written to 6 and read
       back before the held reads are released. Every bucket read of the
       batch goes to a bucket of geometry 4, one per group of the snapshot,
       every key answers OK, and ``BUCKET_SHARED`` rises by the followers
       of those groups
     - ``test_batch_geometry_snapshot``

Object cache
~~~~~~~~~~~~

The cache of release 1.3 is checked at two levels. The unit tests in
``dv/unit/cache/tb_cache_unit.py`` drive ``ukv_cache`` alone through its ports,
with a Python model of the entries that predicts every hint, copy message,
region write and counter event. The top-level tests in ``dv/top/tb_cache.py``
and ``dv/top/tb_cache_targets.py`` run the whole engine, where every answer
is also judged by the reference model, and they read the reads at the PCIe
port and the four cache counters. You can find a unit test by its cocotb
name and a top-level test by its pytest name.

.. list-table:: Unit tests of the cache
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Test
   * - A hint in the cycle after an admission of a valid entry's table and
       hash, none for another table, another hash, an empty entry, a
       dropped admission or a table whose cache bit is clear, and exactly
       the hits among 16 admissions back to back
     - ``test_hint``
   * - Copies of 1 to 4 lines in slots of 1 to 4 lines under region and
       validator backpressure, a copy held 60 cycles by the region, and
       eight copies of one entry queued together
     - ``test_copy_lines``
   * - A copy after a hint is refused at once, with no region write, when
       the entry was replaced, flushed or expired, its cache bit is clear
       or it is older than ``LIFETIME``
     - ``test_recheck_fails``
   * - The age check of a copy, stamp less fill stamp against ``LIFETIME``
       as unsigned 32-bit values, across a wrap of the stamp
     - ``test_lifetime_age``
   * - A committed fill counts ``CACHE_FILLS`` and is hinted and copied,
       and of four fills of one index back to back the last one holds it
     - ``test_fill_then_hit``
   * - A fill whose first line meets a pinned entry is dropped whole and
       the entry keeps its lines
     - ``test_fill_pinned``
   * - A fill of another entry whose lines meet a copy's data reads is
       dropped whole or commits intact
     - ``test_fill_port_busy``
   * - A fill commits only with its table's cache bit set and its flush
       generation current at its last line
     - ``test_fill_flush_and_cache_bit``
   * - A ``LIFETIME`` write flushes every table and drops the fill in
       flight, and a flush of one table clears its entries in one cycle and
       leaves the others
     - ``test_flush_lifetime_write``, ``test_flush_one_table``
   * - An entry expires when the top two bits of the stamp reach those of
       its fill stamp plus 2, tried around every boundary
     - ``test_expiry``
   * - A 2-line fill over an entry that held 4 lines, whose copy moves
       exactly 2
     - ``test_short_refill``
   * - Reset in a copy and in a fill, a fill and a copy right after the
       reset, and no entry left from before it
     - ``test_reset_cases``
   * - ``CACHE_FILLS`` and ``CACHE_FILL_DROPS`` count each fill once, and
       the cache raises no other event. A fill whose table has its cache bit
       clear at the first line is accepted whether it starts nothing or is
       dropped and counted, although the specification allows only the
       first. ``test_cache_hit`` checks that case exactly at the top level
     - ``test_counters``
   * - One 4-line copy every 8 cycles without backpressure, and a copy
       from each of the 128 contexts queued back to back
     - ``test_copy_throughput``
   * - Admissions, copies, fills, flushes and backpressure mixed for 30,000
       cycles, with two resets in the second run, every output against the
       model
     - ``test_random_seed1``, ``test_random_seed2``

.. list-table:: Top-level tests of the cache
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Test
   * - A clean miss fills with bucket, object and version reads, and the
       next GET sends one 4-byte version read and is answered from the copy
       for values of 1, 24, 64 and 216 bytes. An empty value, a 217-byte
       value, a 5-line slot and a table without its cache bit never fill
       or hit. ``CACHE_CAP``, the cache bit, the version read's format and
       ``GET_REQUESTS`` and ``RESP_OK`` of the hits are checked
     - ``test_cache_hit``
   * - After a host write, a host move and a host unlink, the next GET
       sends its version read (at the cached address), turns stale and goes
       on to its bucket read at once, and answers what the bucket leads to
     - ``test_cache_stale_host``
   * - DR-24: a cached object is deleted and its memory reused after
       ``LIFETIME`` for another key at the same version. The GET of the
       deleted key finds the entry too old, sends no version read and
       answers NOT_FOUND, and the new key fills and hits
     - ``test_cache_dr24_deleted_reused``
   * - Two keys with one CRC-32C share an entry, and each turns the other's
       copy stale by the key check without a version read, even while every
       version read of the other's object would fail
     - ``test_cache_hash_collision``
   * - DR-23: the version read of a cached attempt fails by status and by
       timeout. The attempt is stale, is charged one error restart and
       reads its bucket within 600 cycles. With ``ERROR_BUDGET`` 0 it
       answers ERROR with no other read, and with 1 a failed bucket read
       after it answers ERROR. Counters, error log and MSI against the error
       model
     - ``test_cache_dr23_read_fails``
   * - Each flush (cache bit, ENABLE, ``BASE_LO``, ``BASE_HI``,
       ``GEOMETRY``, ``REQ_ID``, ``LIFETIME``) written while a fill is in
       flight drops that fill, clears the table's entries and leaves an
       entry of another table, except for ``LIFETIME``
     - ``test_cache_flush_causes``
   * - DR-25: a ``LIFETIME`` write after a GET's version re-read has left
       drops its fill, the next GET misses and the one after it hits
     - ``test_cache_dr25_lifetime_during_fill``
   * - DR-22: a hit whose version read is excused by a read-only lock
       record answers the record's version plus 2, reads no bucket, and a
       conditional PUT with that version is answered OK
     - ``test_cache_dr22_read_only_lock``
   * - DR-26 with ``LIFETIME`` 8,000: a version read completing 8,000
       cycles or more after the fill's admission is stale and the GET
       answers from its own reads, one completing past the GET's own limit
       answers ERROR with ``LIFETIME_EXPIRED``, and one within both hits.
       Only the cached attempt's version read is delayed
     - ``test_cache_dr26_cached_attempt_lifetime``
   * - An engine PUT and DELETE turn the next GET stale, a GET waiting
       behind a PUT reads its bucket when served and makes no cached
       attempt, and a conditional PUT with the version of a hit is answered
       OK
     - ``test_cache_engine_writers``
   * - MULTI_GET keys with hints: a hinted key takes no part in sharing,
       the group reads its bucket once and ``BUCKET_SHARED`` counts only
       the followers, a stale hinted key reads its own bucket, and a group
       of hinted keys alone reads no bucket
     - ``test_cache_batch_hints``
   * - A GET of A admitted at 76 offsets around the answer of a GET of B
       that refills A's entry. A hinted GET (seen on the hint interface)
       must hit or turn stale and an unhinted one must miss, no GET admitted
       more than a cycle after the first line of B's fill may be hinted,
       every GET answers A's value, and the sweep must show hits, stale
       copies and misses
     - ``test_cache_replacement_race``
   * - A fill of B meets a copy of A in the same entry at 24 offsets. A
       fill that meets the pin or the busy data port is dropped whole, and
       the GET after a committed fill of B does not hit A
     - ``test_cache_fill_meets_copy``
   * - Reset a few cycles into a copy and in the first beat of a filling
       answer. After each, the first GET misses and fills and the next
       hits with the right value
     - ``test_cache_resets``
   * - The cache bit cleared and set again under traffic over 24 keys. No
       more hits follow the clear than GETs were open at it, and the hits
       return after the set
     - ``test_cache_bit_under_traffic``
   * - DR-21: a cached key replaced by an empty value with the cached
       version turns stale and answers the empty value without a fill, and
       a 2-line value in a 4-line slot fills over a 4-line entry and hits
     - ``test_cache_dr21_empty_value``
   * - Fill, hit, a stale copy after a host write and a flush in the
       default build and each leave-out build
     - ``test_cache_in_build``, ``test_minimal_cache``,
       ``test_noput_cache``, ``test_noido_cache``, ``test_onetable_cache``
   * - Batch traffic with the cache on four tables, memory reuse under a
       small ``LIFETIME``, and cache bits and ``LIFETIME`` rewritten under
       traffic, on 800 requests. It fails when no GET hit, no attempt
       turned stale or no fill committed
     - ``test_mixed_cache_short``, and ``MixedCache`` of ``make regress``
   * - With the read latency fixed at 30 cycles, a conditional DELETE or PUT
       whose object holds another even version has its first-line read
       held while GETs or a MULTI_GET of one to three cached keys are
       admitted. The line is delivered at each cycle from 5 to 5n + 6 after
       the first hinted admission of n keys, so that copies reach the
       validator one to four input cycles after it with no read message
       between, which each kind of round must show. The run completes with
       the checkers on, the
       conditional request answers VERSION_MISMATCH with the object's
       version, every GET answers OK from the cache with one version read,
       and nothing is written
     - ``test_copy_after_conditional_line``

Invariants
~~~~~~~~~~

.. list-table:: Invariants of the requirements
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Check
   * - Every GET returns the value its key held at one instant within its
       lifetime, never a mix
     - Linearizability check of the top-level reference model in every
       top-level test, and the message model of ``make model``
   * - Each key of a MULTI_GET returns a value its key held, or its
       absence, at one instant between the batch's last beat and its own
       answer
     - Linearizability check of the reference model, with a window of the
       key's own, in every top-level test that sends a batch
   * - No TLP leaves in an order the table forbids, and no release is
       visible before its data
     - Ordering assertions of the ``ukv_txq`` checker in every test, the
       bounded check of ``make formal``, the stream checker of the top-level
       testbench, and ``test_case_release_ro``
   * - Every request gets exactly one response, and every tag and credit
       returns exactly once
     - One-response check of the reference model, the credit and tag checks
       of the top-level link core and fabric, the credit model of the
       ``ukv_txq`` checker, and the free-list check at the end of every
       ``ukv_ctx`` unit test
   * - Every key of a MULTI_GET gets exactly one answer with its index,
       and a batch leaves no context behind
     - The batch checker in every top-level test that sends a batch, and
       the tests of DR-17 and DR-19, which end by filling all 128 contexts
       at once

Design review findings
~~~~~~~~~~~~~~~~~~~~~~

The design review lists each finding with the test that covers it. The
simulation tests named there are part of ``make test``, except the runs of
``make targets``.

.. list-table:: Findings and tests
   :header-rows: 1
   :widths: 12 88

   * - Finding
     - Test
   * - DR-1
     - ``tb_rd.test_validator_only_reads``,
       ``test_dr1_staged_image_and_version_reread``, ``test_put_then_get``
   * - DR-2
     - ``tb_ctx.test_owner_exits``, ``test_dr2_exits_with_waiters`` (with
       the exact ``CONFLICT_WAIT`` of each exit), ``test_conflict_wait_one_key``
   * - DR-3
     - ``test_dr3_lease_expiry_with_cas_in_flight``,
       ``test_busy_after_lease``
   * - DR-4
     - ``test_dr4_reset_mid_traffic``,
       ``test_dr4_reset_host_read_first_cycle`` and the reset test of
       ``ukv_rd``
   * - DR-5
     - ``test_error_mid_object``, in which every request hit by a failed
       chunk must recover and the error model checks that its restart reads
       the object again from its first read, and
       ``test_persistent_error_budget``
   * - DR-6
     - ``test_dr6_signature_collision``, ``test_dr6_locked_matched_key``
   * - DR-7
     - ``tb_ctx.test_same_key_race`` and the pipeline model replays below
   * - DR-8
     - ``test_target_contention_dr8``
   * - DR-9
     - ``test_target_latency_dr9``
   * - DR-10
     - Tag assertion of the ``ukv_txq`` checker, ``test_dr10_tag_values``,
       ``test_dr10_both_generations``
   * - DR-17
     - ``test_dr17_admission_wakeups``, ``test_dr17_refused_leader``
   * - DR-18
     - ``test_dr18_reconfigure_waiting``,
       ``test_dr18_enable_during_admission``
   * - DR-19
     - ``test_dr19_leader_not_found_quick``
   * - DR-20
     - ``test_dr20_leader_read_fails``, and the released followers of
       ``test_batch_leader_timeout``
   * - SR-1
     - Protocol model runs only, because the rule binds host software
   * - SR-2
     - ``test_lease_expiry_during_put_writes``, ``test_case_lease_release``
   * - SR-3
     - ``test_version_wrap``, ``test_target_contention_dr8``,
       ``test_case_record_reuse``, ``test_case_record_wrap`` and the
       protocol model runs
   * - SR-4
     - ``test_mac_reset_mid_frame``
   * - SR-5
     - ``tb_txq.class_boundaries``, ``test_posted_starvation_and_ido``
   * - SR-6
     - ``test_host_read_after_write_burst``
   * - KI-1
     - ``test_lifetime_credits_withheld``,
       ``test_lifetime_lock_held_before_image``
   * - KI-2
     - ``test_quarantine_bound``
   * - KI-3
     - ``test_put_moved_key``, ``test_put_deleted_key``,
       ``test_put_then_get``
   * - KI-4
     - ``test_locked_get_handoff``, ``test_locked_get_handoff_writer``, and
       ``ContentionIntake`` of ``make targets``
   * - KI-5
     - ``test_locked_restart_bucket_error``,
       ``test_locked_restart_line_error``,
       ``test_odd_first_version_no_reread``

DR-17 to DR-20 are also covered by the batch tests of the ``ukv_ctx`` unit
testbench (``test_ctx_batch``), which the design review table names, and
DR-17 and DR-19 by the runs of the cycle-level model of the ``ukv_ctx``
pipeline with the leader's hold and the interlock planted out (see the
model guide).

Protocol model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample of the protocol models is kept as a case in
``dv/tests/cases``. A replay drives the case's stimulus and checks its
expected outcome. The pipeline cases name model cycles, and the RTL pipeline
takes other cycles for the same steps, so each ``ukv_ctx`` replay sweeps the
late event over a range of offsets around the racing event. On the RTL a
PUT owner that ends with an empty chain frees its entry at once and sends no
WAKE, so ``model_pipe_wake_lost`` replays as an admit racing the final
release.

``model_record_wrap`` is replayed twice. The lock record model of
``dv/model/lockrec.py`` plays its steps at the case's 3-bit versions
(``dv/top/tests_py/test_record_wrap.py``), and the same file shows that the
record used by any attempt returns the case's mixed value, and that at 32-bit
versions the three host writes do not bring the record back. On the RTL,
``test_case_record_wrap`` runs the case at 32-bit versions. The host stores
the version word of its second write as 0, the value after 2\ :sup:`31` - 3
writes from 6, which the engine cannot tell from those writes, so its third
write leaves version 2 again. The test logs the record's grant and release,
the versions and lines that the second GET sampled and when its line 0
arrived, and it fails when that GET did not sample line 0 of V5 at version 3
with line 1 of V4 after the release. The second GET must answer V4 or V5
whole. Its attempt must also end at the odd first version without a version
re-read, as the record model predicts, and take the locked path.

The planted faults of the models were applied to copies of the tree, never
to the RTL, and the replays were run there, outside any make target. These
runs were made on RTL older than the release and have not been repeated on
the release RTL. Each fault is one line:

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 26 74

   * - Fault
     - Change in the copy
   * - No entry interlock
     - ``s0_hold`` of ``ukv_ctx`` tied low, so no event is held at S0
   * - No interlock for WAKE
     - ``s0_hold`` of ``ukv_ctx`` low while the event in S0 is a WAKE
   * - Release with RO
     - ``ukv_wr`` sets RO on the release write
   * - Record for any attempt
     - The record match of ``ukv_val`` drops the condition that line 0
       arrived before the release

The runs were made twice for ``ukv_ctx``, with its checker in the build and
with the checker left out, so that only the testbench judges. For the release
fault the checker of ``ukv_wr`` was left out. The record fault was run once,
with every checker in the build.

.. list-table:: Replays
   :header-rows: 1
   :widths: 26 30 44

   * - Case
     - Replay
     - Result with the planted fault
   * - ``model_pipe_two_owners``
     - ``tb_ctx.test_case_pipe_two_owners``
     - No entry interlock: fails (the second PUT counts no conflict wait)
   * - ``model_pipe_wake_lost``
     - ``tb_ctx.test_case_pipe_wake_lost``
     - No entry interlock: fails (a request is never answered). No
       interlock for WAKE: passes, because no WAKE takes part in this
       case on the RTL
   * - ``model_pipe_wake_owner``
     - ``tb_ctx.test_case_pipe_wake_owner``
     - Both faults: fails (a request is never answered)
   * - ``model_pipe_wake_twice``
     - ``tb_ctx.test_case_pipe_wake_twice``
     - Both faults: fails (a request is never answered)
   * - ``model_release_ro``
     - ``test_case_release_ro``
     - Fails on the RO bit of the release
   * - ``model_lease_release``
     - ``test_case_lease_release``
     - Not run with the fault
   * - ``model_move_unlocked``
     - ``test_case_move_locked``
     - Not run with the fault, which is a host rule
   * - ``model_reuse_early``
     - ``test_case_reuse_early``
     - Not run with the fault, which is a host rule
   * - ``model_record_reuse``
     - ``test_case_record_reuse``
     - Record for any attempt: fails (the second GET returns neither V2 nor
       V3 whole)
   * - ``model_record_wrap``
     - ``test_case_record_wrap``, and the lock record model in
       ``test_record_wrap.py``
     - Record for any attempt: fails (the second GET re-reads version 3 and
       returns line 0 of V5 with line 1 of V4). The model's variant without
       the condition returns the same mix
   * - ``model_cas_even_mismatch``
     - ``test_case_cas_even_mismatch``
     - Not run with the fault, which is a test fault of the model
   * - ``model_search_stored_line``
     - ``test_case_search_stored_line``
     - Not run with the fault, which is a test fault of the model

With the ``ukv_ctx`` checker in the build, its interlock assertion stops every
failing run above first. ``tb_ctx.test_same_key_race`` also fails with either
``ukv_ctx`` fault.

The three cases of the follower bookkeeping are replayed by tests of
``tb_ctx_batch``. Each drives its case's admissions on consecutive cycles,
with two hashes of bucket 0 of the small table on conflict entries 0x00 and
0x10 where the case names two entries. Each checks every line of the case's
expected outcome, and also the reply record read for each answer, which
carries the key's index. The replay race is run in both orders of the
leader's done and the follower's replay verdict. The faults below were
applied to copies of the tree on the release 1.2 RTL, and each copy was run
with and without the ``ukv_ctx`` checkers in the build. Both runs of a copy
failed at the same cycle with the same message, which came from the
testbench's comparison with its model before any check of the case itself.

.. list-table:: Follower bookkeeping replays
   :header-rows: 1
   :widths: 22 26 52

   * - Case
     - Change in the copy
     - Result with the planted fault
   * - ``model_pipe_share_admit_race``
     - ``s2_group_valid`` reads a copy of ``group_valid_q`` delayed by one
       cycle
     - ``test_case_pipe_share_admit_race`` fails, because the follower's
       admission sends its own bucket read. The leader does not leak on the
       RTL, since that admission still starts the held leader.
       ``test_case_pipe_share_replay_race`` fails in the same way
   * - ``model_pipe_share_replay_race``
     - ``ahead_valid`` of ``ukv_ctx_share`` tied low, which removes the S2
       forwarding of a follower's replay verdict to the count lookup
     - ``test_case_pipe_share_replay_race`` fails in the order with the
       replay verdict first. The leader's done parks the free, and a share
       event that the model does not expect resumes the leader 7 cycles
       after its done. The leader does not leak on the RTL, because a
       parked leader is resumed whenever its count is zero
   * - ``model_pipe_share_no_hold``
     - The branch of ``ukv_ctx_decide`` that holds a leader which is not
       the batch's last key removed, so the leader reads at its own
       admission
     - ``test_case_pipe_share_no_hold`` fails at the leader's bucket read,
       sent before the follower's admission was decided. The other two
       replays fail there too. The run stops at that read, so the leak of
       the case was not reached on the RTL

The six cases of the object cache are replayed at the ports by the tests of
``dv/top/tb_cache_cases.py``, one per case. Each replay fills the entry of
key K at object A with a first GET, places the host steps of its case at the
cycles where the case needs them, and holds a read at the fabric where the
case orders a read after a host step. The replays that reuse A run with
``LIFETIME`` 8,000, unlink A 1,500 cycles before the GET of the case is
admitted, and reuse A for another key Q at version 0 exactly 8,020 cycles
after the unlink. Each replay checks the answer of every GET (status, value
and version), the kinds of reads that the case's GET sent, the value that its
version read returned and when, and the rise of the four cache counters. It
also fails when the race of its case was not placed, for example when the
version read did not return after the reuse. Each test simulates 6,000 to
20,000 cycles and takes under 20 seconds of wall time.

.. list-table:: Cache case replays
   :header-rows: 1
   :widths: 30 70

   * - Case and test
     - Expected outcome at the ports
   * - ``model_cache_lifetime_raise``,
       ``test_model_cache_lifetime_raise``
     - The GET's version read is held until after the reuse, and
       ``LIFETIME`` is raised to its reset value while the read is in
       flight. The read returns 0 more than the old ``LIFETIME`` after the
       fill's admission. The GET sends a version read and a bucket read and
       answers NOT_FOUND, with ``CACHE_STALE`` 1 and no hit or fill. A
       copy of Q that is re-read later than the old ``LIFETIME`` after its
       fill, with no flush since its admission, then hits, so that only the
       flush made the first attempt stale
   * - ``model_cache_hit_no_compare``,
       ``test_model_cache_hit_no_compare``
     - A host write (version 2, value Y) is made as the GET's version read
       leaves. The read returns 2, the GET answers Y with version 2 after a
       version, bucket, object and version read, and counts one stale
       attempt and one fill. The next GET hits on Y at version 2
   * - ``model_cache_hit_no_lifetime``,
       ``test_model_cache_hit_no_lifetime``
     - As the first case without the ``LIFETIME`` write. The GET answers
       NOT_FOUND after a version read and a bucket read, within its own
       lifetime, with ``CACHE_STALE`` 1
   * - ``model_cache_hit_locked``,
       ``test_model_cache_hit_locked``
     - Line 1 of the failing GET's object read is held for 6,000 cycles, so
       that it stays optimistic while the filling GET answers Y at version 2
       and the hinted GET is admitted. The hinted GET's version read, held
       for 6,000 cycles, returns 3 after the CAS of 2 to 3, and the release
       follows it. The hinted GET and the locked GET both answer Y with
       version 4, no bucket read is sent before the hit, one hit and one
       fill are counted, and a conditional PUT on 4 answers OK with 6
   * - ``model_cache_stale_object_read``,
       ``test_model_cache_stale_object_read``
     - The version read returns 1 under the host lock. The GET's bucket
       read is held until after the reuse, and the GET answers NOT_FOUND
       after a version read and a bucket read, with no read of A's object
   * - ``model_cache_fill_across_flush``,
       ``test_model_cache_fill_across_flush``
     - ``LIFETIME`` is written as the filling GET's version re-read leaves
       and has taken effect before the re-read is served. The GET answers
       X at version 0, and its fill is dropped (``CACHE_FILL_DROPS`` 1,
       ``CACHE_FILLS`` 0). The next GET, whose bucket read is held until
       after the reuse, sends no version read and answers NOT_FOUND

In the model the hinted GET of ``model_cache_hit_locked`` is admitted before
the fill and copies after it. On the RTL a copy follows its hint within a
few cycles, so the replay admits it after the fill. The replay of
``model_cache_fill_across_flush`` starts from an empty entry where the
model's trace has a refused copy, because both lead to the same ordinary
attempt and fill. The model's faults were not applied to copies of the RTL,
so no cache replay has been seen to fail on a faulty engine.

Context unit ordering
~~~~~~~~~~~~~~~~~~~~~

The ``ukv_ctx`` model is fed in the order in which the unit decides events,
because the order of unrelated events is free. The testbench therefore also
records when each request that can queue on a conflict entry arrives (the
admit of a GET or PUT, or the verdict that sends a GET to the locked path),
and fails when the unit decides such a request before an earlier one that it
conflicts with: a writer before an earlier writer of its entry, or a GET
before an earlier writer of its full hash. Wake-ups are checked against the
model's chain, which is then in arrival order. The check runs in every
directed ``ukv_ctx`` test and in ``test_random_arrival_order``. The other
random tests and the reset test run without it, so that they keep checking
what they checked before.

Cover points
------------

.. list-table:: Cover points reported by ``make coverage``
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Event
   * - ``c_pass_<later>_<earlier>``
     - A TLP of the later class leaves while an older one of the earlier
       class waits, for every cell
   * - ``c_pass_ro_<later>_<earlier>``
     - As above, the later TLP with RO
   * - ``c_pass_ido_<later>_<earlier>``
     - As above, the later TLP with IDO and another ordering ID, in builds
       with IDO
   * - ``c_blocked_<later>_<earlier>``
     - A TLP with its credits waits for an older TLP that the table makes
       it wait for
   * - ``c_wake``, ``c_append`` (``ukv_ctx`` checker)
     - A WAKE event in S2, and a chain append decided in S2
   * - ``c_hold`` (``ukv_ctx`` checker)
     - An event held at S0 by the entry interlock
   * - ``c_expire_run`` (``ukv_ctx`` checker)
     - Backoff expiries on three cycles in a row
   * - ``c_err_restart``, ``c_err_budget_spent`` (``ukv_ctx`` checker)
     - An error restart, and an ERROR decided by a failed read with no error
       restart left
   * - ``c_lock_retry`` (``ukv_ctx`` checker)
     - A read under the held lock sent again after a failed read
   * - ``c_lifetime``, ``c_release_in_time`` (``ukv_ctx`` checker)
     - A request that reaches its lifetime limit, and a final release
       requested before the limit that ends after it
   * - ``c_refused``, ``c_refused_acquire``, ``c_dropped``, ``c_discarded``,
       ``c_image_skipped`` (``ukv_lock`` slot checker)
     - A CAS not sent at the lifetime limit (in the CAS request state and at
       an acquire after a restart), a CAS dropped from the lock's own
       registers, a CAS discarded in the transmit queue, and a PUT image
       skipped at the limit
   * - ``c_image_skipped`` (``ukv_wr`` checker)
     - A release sent without its image at the lifetime limit
   * - ``c_failed_bucket``, ``c_failed_object``, ``c_failed_version``,
       ``c_failed_line0`` (``ukv_rd`` checker)
     - A failed read of each kind
   * - ``c_malformed_lower_addr``, ``c_malformed_byte_count``,
       ``c_malformed_no_data``, ``c_malformed_beyond_count``,
       ``c_malformed_short`` (``ukv_rd`` checker)
     - Each kind of malformed completion
   * - ``c_timeout_late_completion`` (``ukv_rd`` checker)
     - A completion timeout followed by a late completion of the same slot
   * - ``c_read_refused``, ``c_follow_refused``, ``c_late_stamp``
       (``ukv_rd`` checker)
     - A read refused at the quarantine bound, a refused follow-up, and a
       malformed slot whose stamp is written by the sweep
   * - ``c_error_bucket``, ``c_error_object``, ``c_error_version``,
       ``c_error_line0`` (``ukv_val`` checker)
     - Recovery from a failed read of each kind (``VD_ERROR``)
   * - ``c_put_not_live``, ``c_put_busy`` (``ukv_val`` checker)
     - A PUT that finds its object not live, and a PUT answered BUSY at its
       retry budget
   * - ``c_read_behind_write`` (``ukv_rxq`` checker)
     - A host read at the head of its queue while an earlier host write is
       not yet applied
   * - ``c_mismatch_line0``, ``c_cas_expected``, ``c_charge`` (``ukv_val``
       checker)
     - A conditional request answered VERSION_MISMATCH from its first line,
       a CAS sent with e after an odd first version, and a charged bucket
       read after a conditional CAS found another even version
   * - ``c_delete_slot_found``, ``c_delete_slot_missing`` (``ukv_val``
       checker)
     - A DELETE's bucket read under the lock that finds the held object's
       slot, and one that does not
   * - ``c_mismatch``, ``c_changed_restart``, ``c_changed_busy``,
       ``c_delete_found``, ``c_delete_not_found``, ``c_deleted_wake``
       (``ukv_ctx`` checker)
     - A VERSION_MISMATCH answer, a restart and a BUSY after a conditional
       CAS found another even version, the two outcomes of the slot search
       as decided, and a waiter woken by a DELETE's release
   * - ``c_cond_odd_retry``, ``c_changed``, ``c_delete_release`` (``ukv_lock``
       slot checker)
     - A conditional CAS sent again with its own compare value after an odd
       result, the event of an even result, and a release with the DELETE
       writes
   * - ``c_delete_writes``, ``c_delete_skipped`` (``ukv_wr`` checker)
     - The flags write of a DELETE, and a DELETE's slot clear and flags
       write skipped at the lifetime limit
   * - ``c_read_held_behind_write`` (``ukv_rxq`` checker)
     - A host read waits at the head of its queue, and is not taken, while an
       earlier host write has not yet been taken. Only the unit testbench of
       ``ukv_rxq`` reaches it
   * - ``c_batch_waits`` (``ukv_rx`` checker)
     - A MULTI_GET that waits at D3 for its contexts
   * - ``c_batch_chained`` (``ukv_ctx`` checker)
     - A batch key admitted into a conflict chain
   * - ``c_leader_one``, ``c_leader_seven``, ``c_leader_no_candidate``,
       ``c_release_failed_read`` (``ukv_ctx`` checker)
     - A leader's good first bucket line shared with one follower and with
       seven, a shared line decided ``VD_NOT_FOUND``, and followers released
       by a first read decided ``VD_ERROR``
   * - ``c_replay``, ``c_replay_stall``, ``c_release``, ``c_park``
       (``ukv_ctx`` checker)
     - A replay taken by the validator and one held by it, the share event
       of a released follower, and a leader's bucket read or free parked
       behind its followers
   * - ``c_replay_found``, ``c_replay_not_found``, ``c_replay_waits``
       (``ukv_val`` checker)
     - A replay decided ``VD_CANDIDATE`` and one decided ``VD_NOT_FOUND``,
       and a replay that waits while a message from ``ukv_rd`` is present
   * - ``c_hit_copy``, ``c_recheck_fail``, ``c_region_wait``
       (``ukv_cache`` checker)
     - A copy of a valid entry, a copy refused by its re-check, and a copied
       line held behind completion writes
   * - ``c_drop_pin``, ``c_drop_port``, ``c_commit``, ``c_flush_fill``,
       ``c_last_is_last`` (``ukv_cache`` checker)
     - A fill dropped on a pinned entry and on a busy data port, a committed
       fill, a flush with a fill in flight, and a committed fill of four
       lines
   * - ``c_expiry`` (``ukv_cache`` checker)
     - An entry cleared by expiry
   * - ``c_cache_copy``, ``c_cache_hit``, ``c_cache_stale``,
       ``c_cache_stale_err``, ``c_cache_late`` (``ukv_ctx`` checker)
     - A copy request at admission, a hit answered from a copy, a stale
       attempt sent to its bucket read, a failed version read charged one
       error restart, and a cached attempt ended at its lifetime limit
   * - ``c_cache_hit_flushed`` (``ukv_ctx`` checker)
     - A cached hit made stale by a flush of its table since the GET's
       admission
   * - ``c_hint_in_chain``, ``c_hint_batch`` (``ukv_ctx`` checker)
     - A hinted key that waits in a conflict chain and does not copy, and a
       hinted key of a MULTI_GET group, which is neither leader nor follower
   * - ``c_copy_taken``, ``c_copy_wait_replay`` (``ukv_val`` checker)
     - A copy taken on a spare input cycle, and one delayed by a replay or by
       return-path lines
   * - ``c_copy_stale_nocopy``, ``c_copy_stale_key``,
       ``c_copy_stale_header`` (``ukv_val`` checker)
     - A copy message without a copy, a key mismatch of a copy after a hash
       collision, and a copy with a bad header
   * - ``c_cached_hit``, ``c_cached_hit_excused``,
       ``c_cached_stale_version``, ``c_cached_stale_lifetime``,
       ``c_cached_stale_err`` (``ukv_val`` checker)
     - The verdicts of a cached version read: a hit, a hit excused by a
       read-only lock record, stale on another version, stale past
       ``LIFETIME``, and stale on a failed read
   * - ``c_copy_behind_completion`` (``ukv_rd`` checker)
     - A copied line held behind a completion write to its bank
   * - ``c_fill``, ``c_fill_four_lines``, ``c_fill_gap`` (``ukv_tx``
       checker)
     - Lines of an answer passed to the cache, a four-line fill, and a fill
       whose lines are spread over several cycles

Measured coverage
-----------------

The table below comes from the coverage run of a timed ``.ci/run`` on 2
cores at commit ``d05c81d``, which is older than release 1.1. Its RTL is not
that of release 1.2, and it had none of the MULTI_GET cover points above.
Every unit met 90% of its lines and of its branches, every ordering cell met
its rule and every other cover point was hit. The per-unit figures of
releases 1.1 and 1.2 were not recorded. The coverage run is the test run of
``.ci/run`` and fails below 90%, so the passing run of release 1.2 at commit
``04674d4`` met the target in every unit (see Synthesis, layout and CI time
in the README), but its figures are not given here. The shared row holds the RTL outside the unit folders (the package,
the interfaces, the RAM wrappers, ``rtl/common`` and ``ukv_top``), without
checkers and macro models.
You can print the reports again with ``make coverage-report`` after a run of
``make coverage``.

.. list-table:: Coverage per unit, ``make coverage`` in ``.ci/run`` at commit ``d05c81d``
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Result
   * - rx
     - 105 of 110 (95.5%)
     - 87 of 88 (98.9%)
     - met
   * - ctx
     - 224 of 224 (100.0%)
     - 276 of 278 (99.3%)
     - met
   * - val
     - 86 of 86 (100.0%)
     - 71 of 72 (98.6%)
     - met
   * - lock
     - 150 of 153 (98.0%)
     - 150 of 153 (98.0%)
     - met
   * - wr
     - 52 of 52 (100.0%)
     - 52 of 52 (100.0%)
     - met
   * - rd
     - 235 of 237 (99.2%)
     - 233 of 235 (99.1%)
     - met
   * - txq
     - 136 of 139 (97.8%)
     - 125 of 128 (97.7%)
     - met
   * - rxq
     - 62 of 62 (100.0%)
     - 64 of 65 (98.5%)
     - met
   * - tx
     - 68 of 68 (100.0%)
     - 74 of 74 (100.0%)
     - met
   * - csr
     - 131 of 132 (99.2%)
     - 123 of 126 (97.6%)
     - met
   * - shared
     - 33 of 34 (97.1%)
     - 28 of 29 (96.6%)
     - met

.. list-table:: Ordering cells, ``make coverage`` in ``.ci/run`` at commit ``d05c81d``
   :header-rows: 1

   * - Later
     - Earlier
     - Rule
     - Passes
     - With RO
     - With IDO
     - Blocked
     - Result
   * - P
     - P
     - relaxed
     - 669
     - 583
     - 86
     - 30,848
     - met
   * - P
     - NP
     - pass
     - 4,973
     - 2,638
     - 918
     - 0
     - met
   * - P
     - CPL
     - pass
     - 2,044
     - 1,151
     - 311
     - 0
     - met
   * - NP
     - P
     - wait
     - 0
     - 0
     - 0
     - 43,786
     - met
   * - NP
     - NP
     - wait
     - 0
     - 0
     - 0
     - 63,915
     - met
   * - NP
     - CPL
     - pass
     - 801
     - 168
     - 204
     - 0
     - met
   * - CPL
     - P
     - relaxed
     - 399
     - 341
     - 58
     - 35,699
     - met
   * - CPL
     - NP
     - pass
     - 1,480
     - 794
     - 290
     - 0
     - met
   * - CPL
     - CPL
     - wait
     - 0
     - 0
     - 0
     - 35,288
     - met
