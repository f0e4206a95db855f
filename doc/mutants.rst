Mutant testing
==============

A mutant is a deliberate one-line fault placed in a copy of the RTL. If the
test named for the line still passes with the fault in place, the tests do not
check what that line does. The table ``dv/mutants.csv`` holds 118 such faults
over the eleven units. Most come from a first draw of three lines per unit and
four later draws from the lines added since, and fourteen were planted by hand (see
`Results`_). Each row is applied
only to a copy of the tree under ``build/mutants/``, and the RTL has no
switch or define that selects a mutant.

The table has one row per mutant:

.. list-table:: Columns of the mutant table
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Content
   * - ``id``
     - Row name (``M01`` upwards, in draw order, never reused)
   * - ``unit``
     - Unit whose RTL holds the line
   * - ``file``, ``line``
     - Source file and line number at the time of the draw
   * - ``kind``
     - ``control`` or ``data``, as defined below
   * - ``operator``
     - Name of the fault operator that produced the new text
   * - ``old``, ``new``
     - The whole line before and after the fault, without indentation
   * - ``test``
     - Pytest node ID of the test that must catch the fault, or an equivalence
       proof of the form ``eqy:<module>[:NAME=value,...]`` or
       ``eqy-ports:<module>[:NAME=value,...]``
   * - ``waiver``
     - Empty, or the reason a survivor is accepted

A table is committed before any of its rows is run. The first draw was run
once on the rows of ctx, rd and txq before its commit. No row was changed
after that run.

Drawing the rows
----------------

The lines are drawn once by ``scripts/mutants.py draw`` (``make mutants-draw``)
from the RTL files of each unit in ``rtl/<unit>/``. The bound checkers
(``*_chk.sv``) are not drawn from, and neither are the shared FIFO and adder
in ``rtl/common/``, the interfaces, the RAM wrappers and the top level, which
belong to no unit.

A candidate line is a logic statement of a unit: an assignment, a condition, a
case item or a port connection. Declarations, module headers, parameter
overrides, generate loop headers and lines holding only ``begin``, ``end`` or
``else`` are not candidates. The reset condition ``if (!rst_n)`` is also left
out, because it is the same line in every register block and any fault in it
is caught by the first reset.

Each candidate is either control or data. A line is control if it is an
``if`` or ``case`` condition, if it contains a comparison, ``&&``, ``||`` or
``?:``, or if it assigns a signal whose name marks state, a valid, a ready, a
select, an enable or a counter (the name patterns are listed in the script).
Every other line is data. To draw 15 control and 15 data lines, the units in
the order rx, ctx, val, lock, wr, rd, txq, rxq, tx, csr alternately take two
control lines and one data line, then one control line and two data lines.
The object cache (cache), whose RTL came with release 1.3, takes two lines of
each kind.

For each unit and kind, the candidates are listed as ``file:line`` in file and
line order and shuffled with ``shuf --random-source``. The random source is
SHA-256 run in counter mode over the seed string, the unit and the kind, so
the draw can be repeated on the same RTL. The seed string is::

    updraft-kvs mutants, first draw

The script walks the shuffled list and gives each line the first operator in
the list below that applies to it. A line to which no operator applies is
skipped and the next line is drawn, and the script prints each such redraw.
Because the shuffle depends on every line of a unit, a draw repeated after the
RTL has changed gives different lines. The committed table, not a new draw, is
therefore the record.

A later draw only adds rows. A unit whose RTL lands after the first draw gets
its rows on the next ``make mutants-draw``, and rows already in the table are
never changed. A row leaves the table only if its mutant does not build or its
line is gone. It is then turned into a comment line of the form
``# retired: <reason>: <row>``. Two rows broke this rule. M02 and M58 were changed in
place when a timing change of the receive and transmit units rewrote their
statements, and the results table gives their current text. When this leaves its unit with fewer rows of
that kind than the first draw gave it, the next draw adds a new line of the
same unit and kind. The draw never picks a line that is in the table or
retired.

``scripts/mutants.py draw --since REV`` draws a further share of every unit,
on top of the rows it has, from the lines that were added or changed after the
revision REV. Its random stream is named after the unit, the kind and REV. A
unit whose added lines of one kind run short takes the rest from the other
kind, and a unit with fewer such lines than its share gets a row for every
added line to which an operator applies.

Planted rows
------------

A row can also be planted by hand, to find out whether a testbench catches a
fault in the logic that it was written for. A planted row has the same columns
as a drawn one. Its operator is one of the list below, but not necessarily the
first that applies to the line, and its test is the quickest test of that
testbench that should fail under the fault. Like a drawn row, it is committed
before it is run, and the draw never picks its line again.

Fault operators
---------------

An operator is applied to the expression part of the line, after the target
of an assignment, and outside bracketed indices and ranges. Where the text
matched by an operator occurs more than once, the first occurrence is
changed.

.. list-table:: Fault operators in the order they are tried
   :header-rows: 1
   :widths: 8 30 62

   * - Order
     - Operator
     - Change
   * - 1
     - ``eq-to-ne``
     - ``==`` becomes ``!=``
   * - 2
     - ``ne-to-eq``
     - ``!=`` becomes ``==``
   * - 3
     - ``and-to-or``
     - ``&&`` becomes ``||``
   * - 4
     - ``or-to-and``
     - ``||`` becomes ``&&``
   * - 5
     - ``lt-to-le``
     - ``<`` becomes ``<=``
   * - 6
     - ``le-to-lt``
     - ``<=`` as a comparison becomes ``<``
   * - 7
     - ``gt-to-ge``
     - ``>`` becomes ``>=``
   * - 8
     - ``ge-to-gt``
     - ``>=`` becomes ``>``
   * - 9
     - ``plus-one-to-minus-one``
     - ``+ 1`` (also ``+ 1'b1`` or ``+ W'(1)``) becomes ``- 1``
   * - 10
     - ``minus-one-to-plus-one``
     - ``- 1`` becomes ``+ 1``
   * - 11
     - ``one-to-zero``
     - ``1'b1`` becomes ``1'b0``
   * - 12
     - ``zero-to-one``
     - ``1'b0`` becomes ``1'b1``
   * - 13
     - ``drop-not``
     - a logical ``!`` is removed
   * - 14
     - ``drop-invert``
     - a ``~`` is removed
   * - 15
     - ``swap-ternary``
     - the two branches of a ``?:`` that fills the whole right-hand side are
       swapped
   * - 16
     - ``negate-if``
     - ``if (c)`` becomes ``if (!(c))``

Running the mutants
-------------------

Run the rows of the units in the run list with::

    make -f mk/verify.mk mutants

For each row the script copies the files that git tracks, and the untracked
files that git does not ignore, into ``build/mutants/<id>/``. It checks that
the old text stands at the recorded line, replaces exactly that line with the
new text and runs the row's test in the copy with pytest. If the old text has
moved, it is used where it now stands, provided it occurs exactly once in the
file, and the report says so. The comparison ignores spacing, because the
formatter realigns neighbouring assignments. Every test named by the rows
to be run is also run once without a fault, as its baseline. A row whose
test fails without the fault is not run and counts as a failure.
``--baselines-only`` runs and reports the baselines alone.

The baselines of one test file share a copy under ``build/mutants/base/``.
The first test of the file runs alone and builds the simulation models in
the copy. The other tests of the file then run side by side, each in a separate
pytest run, and the simulator finds the models up to date, so the engine is
built once for all the top-level baselines. Each baseline still has a separate
outcome. Two runs in one copy share its build folders, where one
run deletes the results file that the other is about to read, so two tests
of which one contains the other (a whole file and one of its tests), or that
run a case of the same name, never run at the same time. A mutant is always
applied to a fresh copy, never to a shared one.

Rows run ``MUTANT_JOBS`` at a time, and the C++ compile jobs of their builds
are the cores shared out between them. A row starts as soon as its
baseline has passed, so rows overlap the last baselines, and the rows whose
test took longest without the fault start first. Proof rows need no baseline and start when a job is free. The
simulator is given the sources by their path from the top of the tree, so
every copy generates the same C++ except where the fault changes it, and the
compiler cache (``ccache``, in ``build/ccache``) compiles only those files
again.

.. list-table:: Outcome of a row
   :header-rows: 1
   :widths: 18 82

   * - Outcome
     - Meaning
   * - killed
     - The test failed: a check in the testbench, a bound assertion or the
       testbench's cycle watchdog
   * - survived
     - The test passed with the fault in place, or the proof did not succeed
   * - equivalent
     - eqy proved the faulted module equivalent to the original
   * - build-error
     - The simulator build of the copy failed. This is not a kill, and the row
       leaves the table.
   * - timeout
     - The run passed ``MUTANT_TIMEOUT`` of wall-clock time. This is not a kill.
   * - line-gone
     - The old text is no longer in the file, or is in it more than once
   * - not-run
     - The test does not pass without the fault

The target fails unless every row that was run is killed, proved equivalent
or carries a waiver, and it fails if more than two rows carry a waiver. Logs
are kept in ``build/mutants/logs/``. The copies of killed and surviving rows are removed
unless ``--keep`` is given to the script.

.. list-table:: Make variables
   :header-rows: 1
   :widths: 20 20 60

   * - Variable
     - Default
     - Use
   * - ``MUTANT_UNITS``
     - all eleven units
     - Units whose rows are run
   * - ``MUTANT_JOBS``
     - ``JOBS``, the number of cores
     - Rows run at the same time
   * - ``MUTANT_TIMEOUT``
     - ``1200``
     - Wall-clock limit of one test run, in seconds
   * - ``MUTANT_ONLY``
     - empty
     - Row IDs to run, for example ``"M19 M20"``

Proving a row equivalent
------------------------

A row whose fault cannot be observed is settled by a proof instead of a test.
Its ``test`` column names the module to compare and, after a second colon, the
parameter overrides of the build in which the fault stands, separated by
commas. For example, ``eqy:ukv_val:PUT_EN=0`` compares the validator of the
build without PUT.

The script applies the fault in the row's copy as for a test, and then runs eqy
in ``build/eqy/`` of that copy. The original RTL (gold) and the faulted copy
(gate) are read with the same front end as the formal proofs, yosys with
``read_slang``, together with the RAM macro models of ``rtl/ukv_models.f``. The
module is the top, and its interface ports become plain ports. Each side is
flattened, its memories are mapped to flops and its cells are split into
single-bit gates. Every gate outside the fan-in cone of the outputs is then
deleted, and the bits this leaves undriven are tied to zero. This removes dead
loops as well, such as a memory column that is only written back into itself,
which the usual clean-up keeps.

The front end gives every flop of both sides a zero initial value. Nets are
matched by name, and every matched net is placed in one
partition, because the mapped memories would otherwise give thousands of
partitions. The partition is proved by induction with eqy's ``sby`` strategy
at depth 2. Because the registers are matched, the induction step holds
wherever the two sides agree on every register.

A row is equivalent only if eqy reports that the designs were proved
equivalent. A difference, an unproved partition, an error and a time-out after
``MUTANT_TIMEOUT`` all leave the row survived, and the eqy output is kept as
``build/mutants/logs/<id>.log``.

A fault in a reset value is found as a difference by ``eqy:`` even where the
value is overwritten before it is read, because the faulted register no longer
agrees with its match after reset. Such a row is proved with ``eqy-ports:``
instead. It uses the same front end, and then hides every net name except
those of the ports, so that only the ports are matched. The one partition then
holds the whole state of the module on each side, starting from zero with the
reset as a free input, and eqy's ``sby`` strategy proves it with ``abc pdr``.
PDR finds the invariant that ties the faulted register to the state that
guards its reader, which the induction over matched registers cannot. The
proof suits a module of a few hundred flops. ``ukv_lock_slot`` takes under a
minute.

To check that a proof can fail, copy the header and a killed row into a table
of your own, put a proof in its ``test`` column and run it with ``--table``.
The row must be reported as survived::

    python3 scripts/mutants.py run --only M53 --jobs 1 --table build/proof-check.csv

``make -f mk/verify.mk mutants-check`` confirms that every row's old text is
still in its file, without running anything.

Rows in CI
----------

``make ci`` runs every row of the table. The drawn rows of the context table
(ctx), the read engine (rd), the transmit queue (txq) and the object cache
(cache) name their unit test module or one of its tests, except M66, which names a top-level test. The rows
of the other seven units and the planted rows name the unit test or the
top-level test of ``dv/top/test_top.py`` that catches them.

Results
-------

The table below gives the outcome of one run of every row with
``make mutants``, in a clean copy of the tree run by ``.ci/run``. Rows M34 to M61 were drawn by ``scripts/mutants.py draw --since
1e0b673`` from the lines added since the first draw (completion-error
recovery, malformed completions, send-time timeouts, the error budget, the
order of host requests, the leave-out builds, the lifetime limit and the
quarantine bound), three per unit, after their RTL was complete and before
any of them was run. ``ukv_tx`` had one added line with an operator, so it
has one row. Each row names the test that drives its logic. Rows M35 and
M42 were later retired, because their lines were removed, and so was M41,
whose line the timing work of release 1.1 replaced. Of the 56 rows
left, the run of ``.ci/run`` on commit ``a377d6a`` (the release 1.0 RTL)
killed 54, and M44 and M54 survived with their waivers. On the release 1.1
RTL, the run of ``.ci/run`` on commit ``5375743`` ran all 74 rows: 70 were
killed, M73 was proved equivalent, M44 and M54 survived with their waivers,
and M38 survived on a wrong line number, as described below. With its line
set right, the run of ``.ci/run`` on commit ``7cf4ff3`` killed 71 rows, M73
was proved equivalent, and M44 and M54 survived with their waivers. With the
six planted rows added, the run of ``.ci/run`` on commit ``79bcb9b`` ran all
80 rows: 77 were killed, M73 was proved equivalent, and M44 and M54 survived
with their waivers.

Rows M62 to M80 were drawn by ``scripts/mutants.py draw --since e8830c5``
from the lines added since release 1.0 (conditional PUT and DELETE), and the
table was committed before any of them was run. The draw gives three rows to
each of ``ukv_rx``, ``ukv_ctx``, ``ukv_val``, ``ukv_lock`` and ``ukv_wr``, and
two to ``ukv_tx`` and ``ukv_csr``, which had only two added lines with an
operator each. The units that release 1.1 left alone (rd, txq and rxq) have no
added lines and got no row. Each row names the unit test or the top-level
test of the feature that drives its line, chosen before the first run. The
rows were run with ``--only`` and three jobs on the RTL of commit
``9df664d``. M65 survived ``test_ctx[test_delete_flow]``, because its fault
changes the lock state only at the lifetime limit. It now names the lifetime
test of LE_CHANGED, which kills it. M73 changes a reset value and is proved
equivalent by ``eqy-ports:``. M66 sets a field that the build without PUT
never reads, and is killed by an assertion of the context checker (see
`Survivors and waivers`_).

Rows M81 to M84 were planted by hand, one in the logic of each of the
top-level testbenches of the frame rules, the host table layout, the counters
and the link core (``tb_frames.py``, ``tb_table.py``, ``tb_counters.py`` and
``tb_link.py``), which had not been run against a fault before. The table was
committed before any of them was run.

.. list-table:: Planted rows
   :header-rows: 1
   :widths: 8 52 40

   * - Row
     - Fault
     - What the test sees
   * - M81
     - The pick of the first failing frame check loses its inversion. A frame
       that fails several checks is then counted under several reasons, and a
       runt that also fails LENGTH under LENGTH alone
     - The two PUTs cut short of their IPv4 total length are counted under
       DROP_LENGTH, not DROP_RUNT
   * - M82
     - When the bucket index added to the base carries into address bit 30,
       the base bits from bit 30 up are decremented instead of incremented
     - A GET of table 1 whose bucket lies past the carry into bit 48 reads
       0xffff800b1d00 instead of 0x10000000b1d00
   * - M83
     - The statistics decode no longer takes offset 0x400, so the low word of
       RX_FRAMES reads as an unmapped register
     - RX_FRAMES reads 0 after ten frames
   * - M84
     - A completion piece that ends short of its byte count is malformed when
       it ends at a 64-byte boundary, and accepted when it ends inside a line
     - GETs whose object reads are split at 64-byte boundaries answer ERROR
       instead of OK
   * - M85, M86
     - A new request keeps the attempt count of the context's earlier
       requests, in the validator (M85) or because ``ukv_ctx`` no longer
       marks the first bucket read (M86)
     - GETs whose records show the locked path after one to three failed
       attempts of their own

The rows were run with ``--only`` and two jobs at commit ``328bdce``, whose
RTL is that of commit ``4e28a2f``, and all four were killed. A run of a row,
with the simulator build of its copy, took 88 to 107 seconds with the
compiler cache cold for the faulted files, and 44 to 53 seconds in a second
run with ``--keep``. The baselines of the four tests took 78 to 102 seconds
and 41 to 61 seconds. The tests alone take 11 to 21 seconds.

Rows M85 and M86 were planted by hand to put the per-GET check of the
contention test against a fault. Both leave the attempt count of a context's
earlier requests in place when a new request starts. In M85 the validator no
longer clears the count at the first bucket read of a request, and in M86
``ukv_ctx`` no longer marks that read as the first. A GET then takes the
locked path after fewer than ``RETRY_BUDGET`` failed attempts of its own,
which no assertion checks. A fault in the other direction is stopped
earlier, because the context checker asserts the upper limits
(``a_retry_budget`` and ``a_locked_path_once``) on the same counts that it
writes into the records. A probe outside the table that let a GET fail a
fifth attempt (``>=`` to ``>`` in ``p7_fallback`` of ``ukv_val_decide.sv``)
stopped the test at ``a_retry_budget`` after 97 s, so it was not added.

The two rows were committed before they were run, as M81 and M82 on a
branch of their own, and took their numbers here when the branch was merged
beside the other planted rows. Each was run with
``--only`` and two jobs on the RTL of commit ``4e28a2f``, and
``test_target_contention_per_get_short`` killed both at its check of each
GET, after the totals, the counters, the CAS retries and the locked sessions
had passed. Both rows gave the same counts, as the two faults act the same
way, and the check reported 35 disagreements. It counts entries, not GETs,
and one GET can appear twice. The first six it lists belong to five GETs
whose records show the locked path after one to three failed attempts, and
for one of them the odd versions of its object allowed at most two failed
attempts. The rows took 221 s and 212 s after a baseline of 202 s, and 157 s
and 163 s in a second run with the compiler cache filled.

The faults are not caught by this check alone. On the same seed they raise
the locked-path share to 3.07%, which the test checks last, and
``test_target_contention_dr8``, run once on M85 outside the table, fails it
by a share of 3.42%.

Release 1.1 added lines with the same text as those of M15, M38, M44 and
M48 to their files, so their old text no longer pointed to one line. Their
``line`` column now gives the line that holds the drawn statement, and no
other field was changed. M38 was found this way late: a run of ``.ci/run``
on commit ``5375743`` applied its fault to the BUSY arm that had moved onto
its old line number, and the row survived. With its line set back to the
default arm of the verdict case, which it was drawn from, the row is killed
by ``test_undefined_verdict`` again. The formatter had also realigned the
line of M47, which the comparison without spacing finds again. These rows
were run again on this RTL with the results given in the table.

Rows M88 to M99 were drawn by ``scripts/mutants.py draw --since d5f52c6``
from the lines added since release 1.1 (MULTI_GET batching), and the table
was committed before any of them was run. The draw gives three rows to each
of the four units that release 1.2 changed: ``ukv_rx``, ``ukv_ctx``,
``ukv_val`` and ``ukv_tx``. ``ukv_csr`` needed no change for release 1.2,
because it sizes its counters and forms the identity value from the package.
It has no added lines and got no row, and neither did lock, wr, rd, txq and
rxq. A line that release 1.2 moved, reflowed or realigned counts as added,
so M91 lies on the restart of a failed read, M95 on the key compare, and M97
and M99 on the status test of a value. Each row names the test that drives
its line, chosen before the first run: a test of the unit testbench of
``ukv_ctx``, ``ukv_val`` or ``ukv_tx``, a top-level MULTI_GET test, or for
M95 ``test_request_counts_directed``, whose keys share a bucket and a
signature at equal length.

The rows were first run with ``make mutants MUTANT_ONLY="M88 ... M99"``
and ``MUTANT_JOBS=3`` at commit ``8302c94``, whose RTL is that of commit
``1a65e43``. The nine rows of ``ukv_ctx``, ``ukv_val`` and ``ukv_tx`` were
killed. The baselines of ``test_multiget_drops`` and
``test_multiget_admission`` failed on that RTL, so M88, M89 and M90 were not
run. ``test_multiget_drops`` read INFLIGHT as 255 after its dropped
batches, and ``test_multiget_admission`` stopped at ``a_inflight_apart`` of
the receive checker. In a clone of the tree at commit ``93a20a8``, the commit
before, with this table, ``scripts/mutants.py run --only`` with three jobs
found both tests passing and killed the three rows.

Commit ``c03f15e`` then changed the in-flight count of the receive unit, and
both tests pass on its RTL. It also moved the reset statement of M90 beside
a second statement of the same text, so the ``line`` column of M90 now gives
the line of the reset statement, and no other field was changed. At commit
``2c7cf81``, whose RTL is that of commit ``c03f15e``, the same command
killed all twelve rows, six of them at a bound assertion. The logs of the
top-level rows M88, M89, M90 and M95 name only the failed test, so these
four were run once more with ``--keep`` to read the first failing check from
the simulator log. The table of results gives that check for every row.

.. list-table:: Runs of rows M88 to M99
   :header-rows: 1
   :widths: 22 16 26 12 12 12

   * - Commit (RTL)
     - Rows
     - Outcome
     - Baselines
     - One row
     - Whole run
   * - ``8302c94`` (``1a65e43``)
     - M88 to M99
     - 9 killed, 3 not run
     - 8 to 120 s
     - 7 to 37 s
     - 3.6 min
   * - ``93a20a8``, in a clone
     - M88 to M90
     - 3 killed
     - 74 and 79 s
     - 36 to 44 s
     - 2.1 min
   * - ``2c7cf81`` (``c03f15e``)
     - M88 to M99
     - 12 killed
     - 5 to 98 s
     - 5 to 46 s
     - 3.4 min
   * - ``2c7cf81``, with ``--keep``
     - M88, M89, M90, M95
     - 4 killed
     - 25 to 38 s
     - 21 to 24 s
     - 1.4 min

The first run started with the compiler cache empty, and each later run
with the files of the runs before it in the cache.

Row M87, which took the place of M03 when the in-flight count of the
receive unit moved to a register, is retired, because commit ``1a65e43``
replaced its line. The chapter records no run of it.

Rows M91, M92 and M93 of ``ukv_ctx`` were also run with
``test_mixed_batches_short`` as their test, on the testbench of commit
``958e3f5``, which requires the shared bucket read in that scenario. The
runs used ``scripts/mutants.py run --only`` with ``--table`` naming a copy of
the table that differs only in the test column, and the table itself keeps
the unit tests of the three rows.

.. list-table:: Sharing rows on ``MixedBatchesShort``
   :header-rows: 1
   :widths: 10 14 10 66

   * - Row
     - Result
     - Time
     - First failure or end state
   * - M91
     - survived
     - 118 s
     - The scenario injects no completion fault, so the restart of a failed
       read that the row changes is never reached
   * - M92
     - killed
     - 69 s
     - ``a_share_park_leader`` of the follower bookkeeping checker at
       cycle 878, before any check at the end of the run
   * - M93
     - survived
     - 116 s
     - ``BUCKET_SHARED`` read 197 within the bounds 75 to 252, every counted
       group read its bucket once, and no assertion fired

None of the three rows removes sharing while the engine keeps answering, so
none of them shows the new sharing check failing. The unit tests of the
batch checker show it failing on a group that reads its bucket once per key.

Rows M100 to M118 were drawn by ``scripts/mutants.py draw --since ba82cd8``
from the lines added since release 1.2 (the hot-object cache), and the table
was committed before any of them was run. The draw gives four rows to
``ukv_cache``, two of them on control lines, and three to each of the five
units that release 1.3 changed: ``ukv_ctx``, ``ukv_val``, ``ukv_rd``,
``ukv_tx`` and ``ukv_csr``. No added data line of ``ukv_tx`` takes an
operator, so its three rows are control lines. The units that release 1.3
left alone (rx, lock, wr, txq and rxq) have no added lines and got no row.
Each row names one test of its unit testbench that drives the line, chosen
before the first run.

The rows were first run with ``scripts/mutants.py run --only`` and three jobs
at commit ``5e9865c``. The baselines took 2 to 59 seconds, each row 7 to 34
seconds, and the whole run 3.2 minutes. Seventeen rows were killed, twelve of
them at a bound assertion. M103 and M115 survived (see `Survivors and
waivers`_). Each of them now names a new unit test, written from the
documented behaviour of its unit, and the table was changed at commit
``4574b45`` to point to it. The same command then ran the two rows at that
commit, and both were killed.
At commit ``02b2c13``, ``make mutants`` with ``MUTANT_ONLY`` naming the
nineteen rows and ``MUTANT_JOBS=3`` killed all of them, with the compiler
cache filled by the runs before. The baselines took 2 to 8 seconds, each row 3
to 9 seconds, and the whole run 71 seconds.

The release 1.3 RTL added lines with the same text as those of M29, M38 and
M91 above them in their files, so ``make mutants-check`` reported the three
rows gone. Their ``line`` column now gives the line that holds the drawn
statement (the ``REG_ID`` arm of the global register decode for M29, the
default arm of the verdict case for M38 and the held-lock branch of the
restart of a failed read for M91), and no other field was changed. At commit
``4574b45`` the same command killed M38 (``test_undefined_verdict`` failed)
and M91 (``a_retry_held`` failed). M29 was not run, because its test
``test_mmio_registers`` fails on this RTL without any fault. It reads
ERR_COUNT as 8 where it expects 7. Its accesses include a write to the
read-only CACHE_CAP, which the unit test of ``ukv_csr`` expects to be logged
as an MMIO error, so the expected count looks one short.

Rows M119 to M126 were planted by hand in the reset gates of ``ukv_rxq``
and ``ukv_csr``, to keep the reset assertions of both checkers under a
fault. Six of them remove the ``rst_n`` term from the gate of an output
(operator ``drop-reset-gate``, which the draw does not use), and the other
two leave the ready register set in its reset branch. Each names the reset
unit test of its unit. The faults were first run by hand in copies of the
tree, and the rows were committed before the run below.

At commit ``8d34114``, ``make mutants`` with ``MUTANT_ONLY`` naming the
eight rows and ``MUTANT_JOBS=2`` killed all of them at a reset assertion,
each row in 8 to 10 seconds. A ready register left set is seen in the first
cycle after reset (``a_idle_after_reset``, ``a_ready_after_reset``), and a
missing gate in the first cycle of a reset under traffic
(``a_idle_in_reset``, ``a_ready_in_reset``).

.. list-table:: Mutant results
   :header-rows: 1
   :widths: 8 8 10 40 34

   * - Row
     - Unit
     - Kind
     - Fault
     - Result
   * - M01
     - rx
     - control
     - ``sum_valid <= 1'b0;`` to ``sum_valid <= 1'b1;`` (``ukv_rx_udp.sv``)
     - killed (``test_frame_checks``)
   * - M02
     - rx
     - control
     - ``assign accept = mac_rx_tvalid && open;`` to ``assign accept = mac_rx_tvalid || open;`` (``ukv_rx.sv``)
     - killed (``test_frame_checks``)
   * - M03
     - rx
     - data
     - ``assign evt.inflight_inc = 1'b0;`` to ``assign evt.inflight_inc = 1'b1;`` (``ukv_rx_check.sv``)
     - killed (``test_busy_after_lease``), then retired when the in-flight
       count of a batch replaced its line
   * - M04
     - ctx
     - control
     - ``if (ctrl.phase == PH_LINE0) begin`` to ``if (ctrl.phase != PH_LINE0) begin`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx.test_owner_exits failed``)
   * - M05
     - ctx
     - data
     - ``ctrl_next.held = 1'b0;`` to ``ctrl_next.held = 1'b1;`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx.test_reset_mid_traffic failed``)
   * - M06
     - ctx
     - data
     - ``exit_now = 1'b0;`` to ``exit_now = 1'b1;`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx.test_admit_full_rate failed``)
   * - M08
     - val
     - control
     - ``p6_valid <= 1'b0;`` to ``p6_valid <= 1'b1;`` (``ukv_val.sv``)
     - killed (``test_version_wrap``)
   * - M09
     - val
     - data
     - ``seen_q[p5_msg.ctx] <= 1'b1;`` to ``seen_q[p5_msg.ctx] <= 1'b0;`` (``ukv_val.sv``)
     - killed (``test_version_wrap``)
   * - M11
     - lock
     - data
     - ``stat_issued_q <= 1'b0;`` to ``stat_issued_q <= 1'b1;`` (``ukv_lock.sv``)
     - killed (``tb_lock.outputs_quiet_in_reset failed``)
   * - M12
     - lock
     - data
     - ``backoff1_attempt - 1'b1 : cfg.cfg.backoff_max;`` to ``backoff1_attempt + 1'b1 : cfg.cfg.backoff_max;`` (``ukv_lock.sv``)
     - killed (``test_cas_backoff_spacing``)
   * - M13
     - wr
     - control
     - ``if (load) begin`` to ``if (!(load)) begin`` (``ukv_wr.sv``)
     - killed (``test_put_then_get``)
   * - M15
     - wr
     - data
     - ``next_hdr.ro = 1'b1;`` to ``next_hdr.ro = 1'b0;`` (``ukv_wr.sv``)
     - killed (``test_put_then_get``)
   * - M16
     - rd
     - control
     - ``assign state_valid = place_valid && place_ok;`` to ``assign state_valid = place_valid || place_ok;`` (``ukv_rd_place.sv``)
     - killed (``tb_rd.test_reads failed``)
   * - M17
     - rd
     - data
     - ``running <= 1'b0;`` to ``running <= 1'b1;`` (``ukv_rd_buf.sv``)
     - killed (``tb_rd.test_reset_mid_traffic failed``)
   * - M18
     - rd
     - data
     - ``follow_req.to_buffer <= 1'b1;`` to ``follow_req.to_buffer <= 1'b0;`` (``ukv_rd_issue.sv``)
     - killed (``tb_rd.test_reads failed``)
   * - M19
     - txq
     - control
     - ``if (commit_valid && commit_idx == IDX_W'(entry)) begin`` to ``if (commit_valid && commit_idx != IDX_W'(entry)) begin`` (``ukv_txq_dep.sv``)
     - killed
   * - M20
     - txq
     - control
     - ``assign ready_vec[entry] = waiting_q[entry] && !leave[entry] && row_clear[entry];`` to ``assign ready_vec[entry] = waiting_q[entry] || !leave[entry] && row_clear[entry];`` (``ukv_txq_sched.sv``)
     - killed
   * - M21
     - txq
     - data
     - ``assign lane_mask = ~((BE_W'(1) << {read_lane_q, 2'b00}) - BE_W'(1));`` to ``assign lane_mask = ~((BE_W'(1) << {read_lane_q, 2'b00}) + BE_W'(1));`` (``ukv_txq_seq.sv``)
     - killed (``tb_txq.random_mix failed``)
   * - M22
     - rxq
     - control
     - ``started_q   <= 1'b1;`` to ``started_q   <= 1'b0;`` (``ukv_rxq.sv``)
     - killed (``test_host_read_after_write_burst``)
   * - M23
     - rxq
     - data
     - ``unsupported_q <= 1'b0;`` to ``unsupported_q <= 1'b1;`` (``ukv_rxq.sv``)
     - killed (``tb_rxq.reads_wait_for_writes failed``)
   * - M24
     - rxq
     - data
     - ``assign evt.inflight_dec = 1'b0;`` to ``assign evt.inflight_dec = 1'b1;`` (``ukv_rxq.sv``)
     - killed (``test_busy_after_lease``)
   * - M25
     - tx
     - control
     - ``tag_rptr <= tag_rptr + 1'b1;`` to ``tag_rptr <= tag_rptr - 1'b1;`` (``ukv_tx_fetch.sv``)
     - killed (``test_get_basic``)
   * - M26
     - tx
     - control
     - ``done_valid <= out_pop && out_head.last;`` to ``done_valid <= out_pop || out_head.last;`` (``ukv_tx_frame.sv``)
     - killed (``test_get_basic``)
   * - M27
     - tx
     - data
     - ``assign evt.inflight_inc = 1'b0;`` to ``assign evt.inflight_inc = 1'b1;`` (``ukv_tx.sv``)
     - killed (``test_get_basic``)
   * - M28
     - csr
     - control
     - ``assign write_en = req_valid_q && req_write_q && mapped && !read_only;`` to ``assign write_en = req_valid_q || req_write_q && mapped && !read_only;`` (``ukv_csr.sv``)
     - killed (``test_mmio_registers``)
   * - M29
     - csr
     - data
     - ``global_read_only = 1'b1;`` to ``global_read_only = 1'b0;`` (``ukv_csr.sv``)
     - killed (``test_mmio_registers``)
   * - M30
     - csr
     - data
     - ``put_q       <= 1'b0;`` to ``put_q       <= 1'b1;`` (``ukv_csr_table.sv``)
     - killed (``test_mmio_registers``)
   * - M31
     - val
     - control
     - ``p3_chunk_eq[chunk] = p3_msg.data[8*OBJ_KEY_OFFSET+32*chunk+:32] == p3_key[32*chunk+:32];`` to ``p3_chunk_eq[chunk] = p3_msg.data[8*OBJ_KEY_OFFSET+32*chunk+:32] != p3_key[32*chunk+:32];`` (``ukv_val.sv``)
     - killed (``test_version_wrap``)
   * - M32
     - wr
     - control
     - ``assign beat_sop = (chunk_left == '0);`` to ``assign beat_sop = (chunk_left != '0);`` (``ukv_wr_image.sv``)
     - killed (``test_put_then_get``)
   * - M33
     - lock
     - control
     - ``if (state == SLOT_FREE) begin`` to ``if (state != SLOT_FREE) begin`` (``ukv_lock_slot.sv``)
     - killed (``tb_lock.put_release_image failed``)
   * - M34
     - rx
     - control
     - ``end else if (is_put && put_too_large) begin`` to ``end else if (is_put || put_too_large) begin`` (``ukv_rx_check.sv``)
     - killed (``test_put_then_get``)
   * - M35
     - rx
     - control
     - ``assign put_value_len = put_too_large ? '0 : value_len[VALUE_LEN_W-1:0];`` to ``assign put_value_len = put_too_large ? value_len[VALUE_LEN_W-1:0] : '0;`` (``ukv_rx_check.sv``)
     - retired when the unused length fields left the admission record, which removed its line
   * - M36
     - rx
     - data
     - ``OBJ_LINES_W'((value_len + 16'(OBJ_VALUE_OFFSET + LINE_BYTES - 1)) >> LINE_SHIFT);`` to ``OBJ_LINES_W'((value_len + 16'(OBJ_VALUE_OFFSET + LINE_BYTES + 1)) >> LINE_SHIFT);`` (``ukv_rx_check.sv``)
     - killed (``test_put_then_get``)
   * - M37
     - ctx
     - control
     - ``.we   (s3_valid && s3_update.wake),`` to ``.we   (s3_valid || s3_update.wake),`` (``ukv_ctx.sv``)
     - killed (``tb_ctx_lifetime.test_release_record_traffic failed``)
   * - M38
     - ctx
     - data
     - ``exit_now = 1'b1;`` to ``exit_now = 1'b0;`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx_recovery.test_undefined_verdict failed``)
   * - M39
     - ctx
     - data
     - ``fresh: 1'b1,`` to ``fresh: 1'b0,`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx.test_admit_full_rate failed``)
   * - M40
     - val
     - control
     - ``(base[VERSION_W-1:2] == window.upper));`` to ``(base[VERSION_W-1:2] != window.upper));`` (``ukv_val.sv``)
     - killed (``tb_val.odd_first_version failed``)
   * - M41
     - val
     - control
     - ``assign p5_vb = p5_is_version ? p5_res.v2 : p5_res.v1;`` to ``assign p5_vb = p5_is_version ? p5_res.v1 : p5_res.v2;`` (``ukv_val.sv``)
     - retired, line gone (the versions of the merged line are now split
       into windows a stage earlier, for timing)
   * - M42
     - val
     - data
     - ``assign p3_fits = 1'b1;`` to ``assign p3_fits = 1'b0;`` (``ukv_val.sv``)
     - retired when the size check left the build without PUT, which removed its line
   * - M43
     - lock
     - control
     - ``assign cpl_failed = cpl_error_q || cpl_malformed;`` to ``assign cpl_failed = cpl_error_q && cpl_malformed;`` (``ukv_lock.sv``)
     - killed
   * - M44
     - lock
     - data
     - ``with_image  <= 1'b0;`` to ``with_image  <= 1'b1;`` (``ukv_lock_slot.sv``)
     - survived, waived (reason in ``dv/mutants.csv``)
   * - M45
     - lock
     - data
     - ``stat_malformed_q <= 1'b0;`` to ``stat_malformed_q <= 1'b1;`` (``ukv_lock.sv``)
     - killed (``tb_lock.outputs_quiet_in_reset failed``)
   * - M46
     - wr
     - control
     - ``if (rd_accept) begin`` to ``if (!(rd_accept)) begin`` (``ukv_wr_image.sv``)
     - killed (``tb_wr.image_then_release failed``)
   * - M47
     - wr
     - control
     - ``assign image_take  = image_valid && tx_free;`` to ``assign image_take  = image_valid || tx_free;`` (``ukv_wr.sv``)
     - killed
   * - M48
     - wr
     - data
     - ``cur_skip <= 1'b0;`` to ``cur_skip <= 1'b1;`` (``ukv_wr.sv``)
     - killed (``tb_wr.image_skipped_late failed``)
   * - M49
     - rd
     - control
     - ``end else if (done_take_hit[index]) begin`` to ``end else if (!(done_take_hit[index])) begin`` (``ukv_rd_cmdstate.sv``)
     - killed (``tb_rd.test_reads failed``)
   * - M50
     - rd
     - data
     - ``generation[end_slot] <= !generation[end_slot];`` to ``generation[end_slot] <= generation[end_slot];`` (``ukv_rd_tags.sv``)
     - killed (``tb_rd.test_malformed_slot_reused failed``)
   * - M51
     - rd
     - data
     - ``new_next_low <= head_cmd.addr[LINE_SHIFT+LINE_IDX_W+:HIGH_LOW_W] + 1'b1;`` to ``new_next_low <= head_cmd.addr[LINE_SHIFT+LINE_IDX_W+:HIGH_LOW_W] - 1'b1;`` (``ukv_rd_issue.sv``)
     - killed (``tb_rd.test_reads failed``)
   * - M52
     - txq
     - control
     - ``assign issue_last = issue && cur_at_last_q;`` to ``assign issue_last = issue || cur_at_last_q;`` (``ukv_txq_seq.sv``)
     - killed
   * - M53
     - txq
     - control
     - ``lock_q[entry] <= commit_tag[TAG_W-1-:2] == TAG_LOCK;`` to ``lock_q[entry] <= commit_tag[TAG_W-1-:2] != TAG_LOCK;`` (``ukv_txq_discard.sv``)
     - killed (``tb_txq.lock_discard failed``)
   * - M54
     - txq
     - data
     - ``lock_q[entry] <= 1'b0;`` to ``lock_q[entry] <= 1'b1;`` (``ukv_txq_discard.sv``)
     - survived, waived (reason in ``dv/mutants.csv``)
   * - M55
     - rxq
     - control
     - ``assign np_ordered = np_valid && (np_head.stamp == issued_q);`` to ``assign np_ordered = np_valid && (np_head.stamp != issued_q);`` (``ukv_rxq_host.sv``)
     - killed (``test_host_read_among_writes``)
   * - M56
     - rxq
     - control
     - ``assign mmio.req_valid = read_candidate || posted_valid;`` to ``assign mmio.req_valid = read_candidate && posted_valid;`` (``ukv_rxq_host.sv``)
     - killed (``test_host_read_among_writes``)
   * - M57
     - rxq
     - control
     - ``assign release_npd = pend_pop ? pend_head.data_credits : '0;`` to ``assign release_npd = pend_pop ? '0 : pend_head.data_credits;`` (``ukv_rxq_host.sv``)
     - killed (``test_host_read_after_write_burst``)
   * - M58
     - tx
     - control
     - ``assign mac_tx_tlast = rst_n && out_valid && out_head.last;`` to ``assign mac_tx_tlast = rst_n && out_valid || out_head.last;`` (``ukv_tx_frame.sv``)
     - killed (``test_get_basic``)
   * - M59
     - csr
     - control
     - ``assign msi_pending = msi_owed_q != '0;`` to ``assign msi_pending = msi_owed_q == '0;`` (``ukv_csr_errlog.sv``)
     - killed (``test_persistent_error_budget``)
   * - M60
     - csr
     - data
     - ``msi_owed_q <= msi_owed_q - 1'b1;`` to ``msi_owed_q <= msi_owed_q + 1'b1;`` (``ukv_csr_errlog.sv``)
     - killed (``test_persistent_error_budget``)
   * - M61
     - csr
     - data
     - ``msi_owed_q <= msi_owed_q + 1'b1;`` to ``msi_owed_q <= msi_owed_q - 1'b1;`` (``ukv_csr_errlog.sv``)
     - killed (``test_persistent_error_budget``)
   * - M62
     - rx
     - control
     - ``end else if (expected_odd) begin`` to ``end else if (!(expected_odd)) begin`` (``ukv_rx_check.sv``)
     - killed (``test_conditional_odd_expected``)
   * - M63
     - rx
     - control
     - ``assign delete_ok = table_present && table_delete_enable;`` to ``assign delete_ok = table_present || table_delete_enable;`` (``ukv_rx_check.sv``)
     - killed (``test_delete_outcomes``)
   * - M64
     - rx
     - data
     - ``assign expected_odd  = 1'b0;`` to ``assign expected_odd  = 1'b1;`` (``ukv_rx_check.sv``)
     - killed (``test_noput_delete``)
   * - M65
     - ctx
     - control
     - ``held_after = lock_evt.evt == LE_GRANTED;`` to ``held_after = lock_evt.evt != LE_GRANTED;`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx_lifetime.test_lifetime_changed failed``)
   * - M66
     - ctx
     - data
     - ``conditional: 1'b0,`` to ``conditional: 1'b1,`` (``ukv_ctx.sv``)
     - killed (``test_noput_delete`` failed, by assertion ``a_no_put_fields``)
   * - M67
     - ctx
     - data
     - ``s1_shift = s1_shift - 1'b1;`` to ``s1_shift = s1_shift + 1'b1;`` (``ukv_ctx.sv``)
     - killed (``tb_ctx.test_backoff_same_slot failed``)
   * - M68
     - val
     - control
     - ``if (p6_hold_match[slot]) begin`` to ``if (!(p6_hold_match[slot])) begin`` (``ukv_val_search.sv``)
     - killed (``tb_val.delete_locked_bucket``, ``a_delete_slot_ok`` failed)
   * - M69
     - val
     - control
     - ``p7_verdict.version = p7_rec_ok ? p7_rec_version : p7_res.v1;`` to ``p7_verdict.version = p7_rec_ok ? p7_res.v1 : p7_rec_version;`` (``ukv_val_decide.sv``)
     - killed (``tb_val.get_version_report failed``)
   * - M70
     - val
     - data
     - ``p7_v1_plus1  <= p6_res.v1 + 1'b1;`` to ``p7_v1_plus1  <= p6_res.v1 - 1'b1;`` (``ukv_val.sv``)
     - killed (``tb_val.get_version_report failed``)
   * - M71
     - lock
     - control
     - ``assign drop_hold = wr_load || ((state == SLOT_HELD) && cmd_valid && (cmd.op == LK_FINISH));`` to ``assign drop_hold = wr_load || ((state != SLOT_HELD) && cmd_valid && (cmd.op == LK_FINISH));`` (``ukv_lock_slot.sv``)
     - killed (``tb_lock.hold_records failed``)
   * - M72
     - lock
     - data
     - ``cpl_value_next_q <= cpl.data[VERSION_W-1:0] + 1'b1;`` to ``cpl_value_next_q <= cpl.data[VERSION_W-1:0] - 1'b1;`` (``ukv_lock.sv``)
     - killed (``tb_lock.conditional_odd_retry failed``)
   * - M73
     - lock
     - data
     - ``conditional <= 1'b0;`` to ``conditional <= 1'b1;`` (``ukv_lock_slot.sv``)
     - equivalent (``eqy-ports:ukv_lock_slot``)
   * - M74
     - wr
     - control
     - ``phase <= cur_delete ? PH_CLEAR : PH_IMAGE;`` to ``phase <= cur_delete ? PH_IMAGE : PH_CLEAR;`` (``ukv_wr.sv``)
     - killed (``tb_wr.delete_writes failed``)
   * - M75
     - wr
     - control
     - ``if (tx_free) begin`` to ``if (!(tx_free)) begin`` (``ukv_wr.sv``)
     - killed (``tb_wr.delete_writes failed``)
   * - M76
     - wr
     - data
     - ``assign cur_delete         = 1'b0;`` to ``assign cur_delete         = 1'b1;`` (``ukv_wr.sv``)
     - killed (``tb_wr.delete_ignored_without_put``, ``a_delete_complete`` failed)
   * - M77
     - tx
     - control
     - ``assign has_version = (head.resp.status == ST_OK) || (head.resp.status == ST_MISMATCH);`` to ``assign has_version = (head.resp.status != ST_OK) || (head.resp.status == ST_MISMATCH);`` (``ukv_tx_frame.sv``)
     - killed (``test_conditional_match``)
   * - M78
     - tx
     - control
     - ``f1.version    <= has_version ? head.resp.version : '0;`` to ``f1.version    <= has_version ? '0 : head.resp.version;`` (``ukv_tx_frame.sv``)
     - killed (``test_conditional_match``)
   * - M79
     - csr
     - control
     - ``delete_q <= PUT_EN && write_data[TBL_CTRL_DELETE];`` to ``delete_q <= PUT_EN || write_data[TBL_CTRL_DELETE];`` (``ukv_csr_table.sv``)
     - killed (``tb_csr.identity_and_table_control failed``)
   * - M80
     - csr
     - data
     - ``delete_q    <= 1'b0;`` to ``delete_q    <= 1'b1;`` (``ukv_csr_table.sv``)
     - killed (``test_minimum_reset_values``)
   * - M81
     - rx
     - data
     - ``first_fail = fail & (~fail + 1'b1);`` to ``first_fail = fail & (fail + 1'b1);`` (``ukv_rx_check.sv``)
     - killed (``test_frame_lengths``)
   * - M82
     - ctx
     - data
     - ``assign s1_base_high_inc = s1_base_high + 1'b1;`` to ``assign s1_base_high_inc = s1_base_high - 1'b1;`` (``ukv_ctx.sv``)
     - killed (``test_high_address_tables``)
   * - M83
     - csr
     - control
     - ``assign stat_hit = (req_addr_q >= REG_STAT_BASE) && ({1'b0, req_addr_q} < STAT_END);`` to ``assign stat_hit = (req_addr_q > REG_STAT_BASE) && ({1'b0, req_addr_q} < STAT_END);`` (``ukv_csr.sv``)
     - killed (``test_request_counts_directed``)
   * - M84
     - rd
     - control
     - ``assign bad_end = short_piece && ((in_lower_addr[LINE_SHIFT-1:0] + len_bytes[LINE_SHIFT-1:0]) != '0);`` to ``assign bad_end = short_piece && ((in_lower_addr[LINE_SHIFT-1:0] + len_bytes[LINE_SHIFT-1:0]) == '0);`` (``ukv_rd_place.sv``)
     - killed (``test_split_completions_allowed``)
   * - M85
     - val
     - control
     - ``assign p7_attempt_base = (p7_msg.kind == RD_BUCKET && p7_msg.meta.fresh && !p7_put_locked) ? '0 :`` to ``assign p7_attempt_base = (p7_msg.kind != RD_BUCKET && p7_msg.meta.fresh && !p7_put_locked) ? '0 :`` (``ukv_val_decide.sv``)
     - killed (``test_target_contention_per_get_short``, GETs on the
       locked path after one to three failed attempts)
   * - M86
     - ctx
     - control
     - ``rd_fresh  = (rd_kind == RD_BUCKET) && ctrl_next.fresh;`` to ``rd_fresh  = (rd_kind != RD_BUCKET) && ctrl_next.fresh;`` (``ukv_ctx_decide.sv``)
     - killed (``test_target_contention_per_get_short``, GETs on the
       locked path after one to three failed attempts)
   * - M87
     - rx
     - control
     - ``evt.inflight_inc <= d8_valid && d8.is_multi && !drop;`` to ``evt.inflight_inc <= d8_valid && d8.is_multi || !drop;`` (``ukv_rx_check.sv``)
     - retired when the descriptor snapshot of a batch replaced its line
   * - M88
     - rx
     - control
     - ``assign snap_count = (snap_batch && batch_length_ok(`` to ``assign snap_count = (snap_batch || batch_length_ok(`` (``ukv_rx_check.sv``)
     - killed (``test_multiget_drops``, no counter moves for a frame of
       nine keys)
   * - M89
     - rx
     - control
     - ``if (in_valid) begin`` to ``if (!(in_valid)) begin`` (``ukv_rx.sv``)
     - killed (``test_multiget_admission``, wrong hash of key 2)
   * - M90
     - rx
     - data
     - ``batch_claim <= 1'b0;`` to ``batch_claim <= 1'b1;`` (``ukv_rx_check.sv``)
     - killed (``test_multiget_admission``, ``a_batch_claim_free``
       failed)
   * - M91
     - ctx
     - control
     - ``if (ctrl.held) begin`` to ``if (!(ctrl.held)) begin`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx_batch.test_batch_leader_read_error``,
       ``a_retry_held`` failed)
   * - M92
     - ctx
     - data
     - ``ctrl_next.lead = 1'b1;`` to ``ctrl_next.lead = 1'b0;`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx_batch.test_batch_one_follower failed``)
   * - M93
     - ctx
     - data
     - ``update.share.park = 1'b1;`` to ``update.share.park = 1'b0;`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx_batch.test_batch_leader_exit_then_follower``,
       ``a_live`` failed)
   * - M94
     - val
     - control
     - ``assign cand_raddr = p4_replay ? p4_leader : p4_msg.ctx;`` to ``assign cand_raddr = p4_replay ? p4_msg.ctx : p4_leader;`` (``ukv_val.sv``)
     - killed (``tb_val.replay_found``, ``a_replay_decide`` failed)
   * - M95
     - val
     - control
     - ``p5_key_match <= (&p4_chunk_eq) && p4_len_eq;`` to ``p5_key_match <= (&p4_chunk_eq) || p4_len_eq;`` (``ukv_val.sv``)
     - killed (``test_request_counts_directed``, ``a_one_slot_per_object``
       failed)
   * - M96
     - val
     - data
     - ``stat_shared_q   <= 1'b0;`` to ``stat_shared_q   <= 1'b1;`` (``ukv_val.sv``)
     - killed (``tb_val.replay_counter``, ``a_shared_count`` failed)
   * - M97
     - tx
     - control
     - ``(head.resp.status == ST_OK) && (head.resp.value_len != '0);`` to ``(head.resp.status != ST_OK) && (head.resp.value_len != '0);`` (``ukv_tx_frame.sv``)
     - killed (``tb_tx.multiget_answers failed``)
   * - M98
     - tx
     - control
     - ``assign has_value = ((reply.opcode == OP_GET) || (reply.opcode == OP_MULTI_GET)) &&`` to ``assign has_value = ((reply.opcode != OP_GET) || (reply.opcode == OP_MULTI_GET)) &&`` (``ukv_tx_fetch.sv``)
     - killed (``tb_tx.answer_fields failed``)
   * - M99
     - tx
     - control
     - ``(reply_resp.status == ST_OK) && (reply_resp.value_len != '0);`` to ``(reply_resp.status != ST_OK) && (reply_resp.value_len != '0);`` (``ukv_tx_fetch.sv``)
     - killed (``tb_tx.multiget_answers failed``)
   * - M100
     - ctx
     - control
     - ``assign cached_phase = ctrl.phase == PH_COPY || ctrl.phase == PH_CACHED;`` to ``assign cached_phase = ctrl.phase != PH_COPY || ctrl.phase == PH_CACHED;`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx_cache.test_cache_stale``, ``a_stale_fresh`` failed)
   * - M101
     - ctx
     - data
     - ``stale_failed = 1'b0;`` to ``stale_failed = 1'b1;`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx_cache.test_cache_stale_err_restart``,
       ``a_copy_admission`` failed)
   * - M102
     - ctx
     - data
     - ``ctrl_next.err_seen = 1'b1;`` to ``ctrl_next.err_seen = 1'b0;`` (``ukv_ctx_decide.sv``)
     - killed (``tb_ctx_cache.test_cache_stale_err_spent``, ``a_stale_err``
       failed)
   * - M103
     - val
     - control
     - ``assign key_req_valid = (rst_n && rdval_valid && rdval_msg.line_valid &&`` to ``assign key_req_valid = (rst_n || rdval_valid && rdval_msg.line_valid &&`` (``ukv_val_input.sv``)
     - survived ``tb_val_cache.copy_arbitration``, killed by the new test
       (``tb_val_cache.key_requests failed``, a key read in a cycle without a
       message)
   * - M104
     - val
     - control
     - ``assign p4_copy_header_ok = (p4_vlen != '0) &&`` to ``assign p4_copy_header_ok = (p4_vlen == '0) &&`` (``ukv_val.sv``)
     - killed (``tb_val_cache.copy_header failed``, a good copy judged
       VD_STALE)
   * - M105
     - val
     - data
     - ``copy_first_q <= 1'b1;`` to ``copy_first_q <= 1'b0;`` (``ukv_val_input.sv``)
     - killed (``tb_val_cache.copy_arbitration``, ``a_spare_turn`` failed)
   * - M106
     - rd
     - control
     - ``copy_grant  = 1'b0;`` to ``copy_grant  = 1'b1;`` (``ukv_rd_buf.sv``)
     - killed (``tb_rd.test_copy_alternation``, ``a_reset_quiet`` failed)
   * - M107
     - rd
     - data
     - ``copy_first <= !copy_first;`` to ``copy_first <= copy_first;`` (``ukv_rd_buf.sv``)
     - killed (``tb_rd.test_copy_alternation failed``, the copies wait
       behind every staging write)
   * - M108
     - rd
     - data
     - ``copy_first <= 1'b0;`` to ``copy_first <= 1'b1;`` (``ukv_rd_buf.sv``)
     - killed (``tb_rd.test_copy_alternation failed``, the second copy goes
       ahead of staging)
   * - M109
     - tx
     - control
     - ``assign fill.valid = value_rd.rsp_valid && rsp_tag.fill;`` to ``assign fill.valid = value_rd.rsp_valid || rsp_tag.fill;`` (``ukv_tx_fetch.sv``)
     - killed (``tb_tx.fill_lines``, ``a_fill_queued`` failed)
   * - M110
     - tx
     - control
     - ``assign fill_pop  = value_rd.rsp_valid && rsp_tag.fill && rsp_tag.last;`` to ``assign fill_pop  = value_rd.rsp_valid || rsp_tag.fill && rsp_tag.last;`` (``ukv_tx_fetch.sv``)
     - killed (``tb_tx.fill_lines``, ``a_fill_queued`` failed)
   * - M111
     - tx
     - control
     - ``assign fill_push = reply_wait && has_value && reply_resp.fill.valid;`` to ``assign fill_push = reply_wait || has_value && reply_resp.fill.valid;`` (``ukv_tx_fetch.sv``)
     - killed (``tb_tx.fill_lines``, ``a_fill_request`` failed)
   * - M112
     - csr
     - control
     - ``flush_q <= flush_all || (write_en && flush_write);`` to ``flush_q <= flush_all || (write_en || flush_write);`` (``ukv_csr_table.sv``)
     - killed (``tb_csr.cache_registers``, ``a_flush_only_with_write``
       failed)
   * - M113
     - csr
     - data
     - ``cache_q     <= 1'b0;`` to ``cache_q     <= 1'b1;`` (``ukv_csr_table.sv``)
     - killed (``tb_csr.cache_registers failed``, cache bit set at reset)
   * - M114
     - csr
     - data
     - ``flush_q     <= 1'b0;`` to ``flush_q     <= 1'b1;`` (``ukv_csr_table.sv``)
     - killed (``tb_csr.cache_registers``, ``a_flush_only_with_write``
       failed)
   * - M115
     - cache
     - control
     - ``if (b_valid) begin`` to ``if (!(b_valid)) begin`` (``ukv_cache_copy.sv``)
     - survived ``tb_cache_unit.test_copy_lines``, killed by the new test
       (``tb_cache_unit.test_copy_age_each_entry failed``, a young entry's copy
       refused)
   * - M116
     - cache
     - control
     - ``assign set_vec[entry] = commit && (commit_idx == IDX_W'(entry));`` to ``assign set_vec[entry] = commit && (commit_idx != IDX_W'(entry));`` (``ukv_cache_entries.sv``)
     - killed (``tb_cache_unit.test_fill_then_hit``, ``a_valid_rise`` failed)
   * - M117
     - cache
     - data
     - ``r_line <= r_line + 1'b1;`` to ``r_line <= r_line - 1'b1;`` (``ukv_cache_copy.sv``)
     - killed (``tb_cache_unit.test_copy_lines``, ``a_copy_lines`` failed)
   * - M118
     - cache
     - data
     - ``fail_held <= 1'b0;`` to ``fail_held <= 1'b1;`` (``ukv_cache_out.sv``)
     - killed (``tb_cache_unit.test_reset_cases failed``, a validator message for
       a context with no copy open)
   * - M119
     - rxq
     - control
     - ``ready_q <= 1'b0;`` to ``ready_q <= 1'b1;`` (``ukv_rxq.sv``)
     - killed (``tb_rxq.reset_with_posted_release``, ``a_idle_after_reset`` failed)
   * - M120
     - rxq
     - control
     - ``assign pcie_rx_ready = rst_n && ready_q;`` to ``assign pcie_rx_ready = ready_q;`` (``ukv_rxq.sv``)
     - killed (``tb_rxq.reset_with_posted_release``, ``a_idle_in_reset`` failed)
   * - M121
     - rxq
     - control
     - ``assign pcie_rx_cred_ph  = rst_n ? cred_ph_q : '0;`` to ``assign pcie_rx_cred_ph  = cred_ph_q;`` (``ukv_rxq.sv``)
     - killed (``tb_rxq.reset_with_posted_release``, ``a_idle_in_reset`` failed)
   * - M122
     - rxq
     - control
     - ``assign pcie_rx_cred_nph = rst_n ? cred_nph_q : '0;`` to ``assign pcie_rx_cred_nph = cred_nph_q;`` (``ukv_rxq.sv``)
     - killed (``tb_rxq.reset_with_nonposted_release``, ``a_idle_in_reset`` failed)
   * - M123
     - csr
     - control
     - ``ready_q <= 1'b0;`` to ``ready_q <= 1'b1;`` (``ukv_csr.sv``)
     - killed (``tb_csr.reset_with_read_and_msi_pending``, ``a_ready_after_reset`` failed)
   * - M124
     - csr
     - control
     - ``assign mmio.req_ready = rst_n && ready_q;`` to ``assign mmio.req_ready = ready_q;`` (``ukv_csr.sv``)
     - killed (``tb_csr.reset_with_read_and_msi_pending``, ``a_ready_in_reset`` failed)
   * - M125
     - csr
     - control
     - ``assign msi.valid = rst_n && unit_rst_n && msi_valid;`` to ``assign msi.valid = unit_rst_n && msi_valid;`` (``ukv_csr.sv``)
     - killed (``tb_csr.reset_with_read_and_msi_pending``, ``a_ready_in_reset`` failed)
   * - M126
     - csr
     - control
     - ``assign mmio.rsp_valid = rst_n && unit_rst_n && rsp_valid_q;`` to ``assign mmio.rsp_valid = unit_rst_n && rsp_valid_q;`` (``ukv_csr.sv``)
     - killed (``tb_csr.reset_with_read_and_msi_pending``, ``a_ready_in_reset`` failed)
   * - M07
     - val
     - control
     - ``p1_valid <= 1'b0`` to ``1'b1`` in ``ukv_val.sv``
     - killed (``test_version_wrap``), then retired when its line was removed
   * - M10
     - lock
     - control
     - ``evt.stat_inc[STAT_CAS_ISSUED] = rst_n && stat_issued_q;`` to ``||`` in ``ukv_lock.sv``
     - retired when the lock outputs were driven straight from their
       registers, before it was run on that RTL
   * - M14
     - wr
     - control
     - ``next_sop = chunk_left == '0;`` to ``next_sop = chunk_left != '0;`` in ``ukv_wr.sv``
     - killed (``test_put_then_get``), then retired when the TLP split moved to
       ``ukv_wr_image.sv``, where M32 takes its place

Survivors and waivers
---------------------

A surviving row gets a new test, or it is shown to be equivalent to the
original RTL by an equivalence check or by reasoning written in its
``waiver`` column. At most two rows may be waived.

Row M17 survived the first run because the read engine's reset test sampled
the readies in the same simulation step in which reset was released, before
the design had settled. The test now samples them after the release has
settled and before the next clock edge. The row is killed by
``test_reset_mid_traffic``.

The nine survivors of the second draw (M35, M37, M38, M42, M44, M45, M48,
M50 and M54) had neither a new test nor a proof when they were first run.
M37, M38, M45, M48 and M50 are now killed by new unit tests, M35 and M42 are
retired with their lines, and M44 and M54 are waived.

Of the rows of the third draw, M65 survived ``test_ctx[test_delete_flow]``.
Its fault inverts the lock state that ``ukv_ctx_decide`` reads only when a
lock event meets the lifetime limit, which that test never reaches. The row
now names ``test_ctx_lifetime[test_lifetime_changed]``, where an LE_CHANGED
past the deadline must be followed by LK_FINISH, and the fault sends
LK_RELEASE instead.

Row M73 sets the reset value of the conditional flag of a lock slot to 1. A
slot leaves SLOT_FREE only through an allocation, which loads the flag, and
the flag is read only in SLOT_CAS_WAIT, so the reset value is never seen.
``eqy-ports:ukv_lock_slot`` proves this in about 40 seconds. The same proof
reports a difference for a killed row of the same module (M71), and for a
fault in the reset value of ``err_pend``, which drives a port.

Row M66 sets the conditional field of the context record to 1 in the build
without PUT, where ``ukv_ctx_decide`` ties its own conditional flag to 0 and
reads the field nowhere. Its first test, the proof
``eqy:ukv_ctx:PUT_EN=0``, had not ended after 1,500 seconds, because the
context RAMs become flops on both sides. The context checker now asserts
(``a_no_put_fields``) that no event of a build without PUT carries the PUT,
DELETE or condition fields, since admission answers every such request there.
The row names ``test_noput_delete``, which the assertion fails under the
fault in 31 seconds.

Row M05 is killed by ``test_reset_mid_traffic`` of the context testbench and
names that test. It carries no waiver.

Row M42 set the PUT size flag to a constant in the build without PUT, where
nothing reads the flag, so no test could kill it and its equivalence proof
(``eqy:ukv_val:PUT_EN=0``) never ended with an answer. That build no longer
forms the flag, carries it through the pipeline or writes it into the line
results, which removed the line, and the row is retired under the rule above.
``scripts/mutants.py draw`` added no row in its place, because the validator
still holds its share of the table.

Rows M44 and M54 change a reset value and keep their waivers. The proof
described above reports a difference for both (``eqy:ukv_lock_slot`` and
``eqy:ukv_txq_discard``), because the faulted register differs from the
original from reset until it is first written. At the ports of
``ukv_txq_discard`` the fault of M54 can be seen, and only the scheduler of
``ukv_txq`` masks it. An induction that proves these rows would need an
invariant that ties the register to the state that guards its reader, which
the proof does not supply.

No row of the release 1.2 draw (M88 to M99) survived, and none of them
carries a waiver.

Two rows of the release 1.3 draw (M100 to M118) survived their first test.
M103 makes the validator read the key record in every cycle after reset. No
stage uses the data of the extra reads, so every verdict of
``copy_arbitration`` stays right. The validator pipeline table of the
microarchitecture document (section ``ukv_val``) gives the rule that the new
test checks. The key record is read for each line message other than
``RD_VERSION`` and for each copy with a line, in the cycle that the message
is taken. ``key_requests`` in ``tb_val_cache.py`` compares the key read port
of the input stage with the messages taken in every cycle, over bucket lines,
an object read and its version re-read, a failed read without a line, copies
with and without a line, replays and idle cycles. Under the fault it finds a
key read in the first cycle that it samples after reset. The checker files
each key response under the context whose record was read, so the extra reads
change none of its entries, and ``test_val[conditional_first_line]`` passes
under the fault.

M115 inverts the load condition of the decision registers of the copy stage.
They then load in every cycle without a re-check and hold in the cycle that
one arrives. The command, the tag compare and the entry fields reach the
decision a cycle late and still right, but the first decision cycle compares
the age of the entry read before with LIFETIME. ``test_copy_lines`` judges
young entries under the reset LIFETIME, so it passed. The new test
``test_copy_age_each_entry`` in ``tb_cache_unit.py`` fills two entries 100 cycles
old and two 6,000 cycles old, sets LIFETIME to 3,000 and asks for copies of a
young and an old entry in consecutive cycles, in both orders. Every young
copy must move its lines and every old one must be refused. Under the fault
the model of the testbench finds the first young copy refused. The whole
unit test file could not serve as the row's test, because
``test_random_seed1`` fails on this RTL without any fault. Its model finds a
fill that raised neither CACHE_FILLS nor CACHE_FILL_DROPS within 24 cycles.

No row of the release 1.3 draw carries a waiver.
