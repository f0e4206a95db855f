Sign-off
========

Release 1.0 of Updraft-KVS is signed off with the unit layouts of
``make signoff-units``. Every unit is laid out alone from the one
configuration (``syn/config.mk``) and the one set of constraints
(``syn/ukv_top.sdc``), because the engine is past 40,000 cells. The layout of
the whole engine (``make pnr-top``) is a separate run, which also passed on
the release RTL. This chapter gives each run with the make target that
measured it and the commit of the RTL it ran on.

Release 1.1 adds conditional PUT and DELETE by version. Its RTL has been
synthesized in the four builds (see `Synthesis of release 1.1`_), and its
seed regression has been run. The unit layouts, the layout of the whole
engine, the equivalence proofs and the gate-level runs have not yet been run
on the release 1.1 RTL. The sections after `Synthesis of release 1.1`_ are
therefore the record of release 1.0. Every table there comes from runs on the
RTL of commit ``d12dd90``, the RTL of release 1.0, or on a later commit with
the same RTL, and a figure of an older RTL is named with its commit in the
text and is given only as history.

Commit ``8a1f002`` laid out eight RTL sources as the Verible formatter writes
them and named two expressions in the checkers of ``ukv_ctx`` and
``ukv_txq``. The synthesized sources changed only in white space and one
formatter directive. ``make synth`` on that commit wrote a netlist and an
equivalence reference byte for byte the same as those of ``d12dd90``, so the
layouts and proofs below start from the same netlist. Later commits added a
FIFO checker, changed one assertion of the register block's checker and
added a lint waiver for the FIFO checker. The checkers are not synthesized,
and the CI runs below include them.

Synthesis of release 1.1
------------------------

``make synth BUILD=...`` was run on the RTL of commit ``a4c95ff`` with the
settings of release 1.0. The only later change to the synthesized RTL split
``ukv_val`` into three modules (commit ``56231ea``), and ``make synth-unit
UNIT=val`` gives the same cells, area and slack before and after it, with
only the names of the slot search registers changed. Release 1.0 figures are
in brackets.

.. list-table:: Synthesis of the four builds (``make synth``, RTL ``a4c95ff``)
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - Worst slack
     - Layout estimate
   * - default (``BUILD=full``)
     - 403,098 [386,257]
     - 104,312 [100,445]
     - 96,920 [94,436]
     - +73.5 ps [+239.3 ps]
     - met, 0 ps to spare [1 ps]
   * - without PUT (``BUILD=noput``)
     - 345,501 [342,002]
     - 87,970 [87,387]
     - 88,022 [87,391]
     - +280.6 ps [+184.1 ps]
     - met, 0 ps to spare [9 ps]
   * - without IDO (``BUILD=noido``)
     - 402,087 [388,148]
     - 104,008 [100,141]
     - 96,747 [94,306]
     - +305.9 ps [+171.0 ps]
     - met, 27 ps to spare [0 ps]
   * - one table (``BUILD=onetable``)
     - 393,785 [382,586]
     - 102,035 [98,177]
     - 95,564 [93,174]
     - +106.3 ps [+260.0 ps]
     - met, 3 ps to spare [43 ps]

Every build meets the clock with ideal clocks and in the layout estimate, but
the default and one-table builds keep less margin than in release 1.0. The
default build is limited by the current-slot select of the backoff wheel in
``ukv_ctx`` (``u_wheel.now`` to ``u_wheel.link``), and the one-table build by
an admission taken straight into the event pick of ``ukv_ctx``
(``admit_valid_q`` to ``group_other_q``). Neither path changed in release
1.1. The first synthesis of the release 1.1 RTL (commit ``45810ad``) gave
+87.9 ps in the default build, on the backoff timer of the lock slots, and
+75.3 ps in the one-table build, on the event pick into S0. Two changes of
the RTL (commits ``a39d5bb`` to ``a4c95ff``) moved the backoff add of the
lock ahead of the timer load, split the version windows of the validator
ahead of its merge and selected the wake-up and rotation entries of the
event pick apart. They cleared those paths, and the build without IDO, which
had missed its layout estimate by 4 ps, now meets it. The layout estimate of
every build is limited by the paths from the reset port to the port outputs,
which the reset contract requires to be combinational.

Sign-off targets
----------------

The sign-off steps stay outside ``make ci``, because the layouts and the
gate-level runs take from half an hour to over an hour each, and the proofs
of the whole engine need about 10 GB of memory. The steps that each flow tool
runs are described in the Flow tools document.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - What it does
   * - ``make synth BUILD=...``
     - Synthesis of one shipped build at the slow corner
   * - ``make signoff-units``
     - Synthesis, layout and both proofs of every unit in turn, then a table
       of cells, slack at both corners, router violations and proofs
   * - ``make pnr-top``
     - Layout of the whole engine as one block at both corners, after
       synthesis when the netlist is out of date, then its figures and the
       final check that a unit layout passes
   * - ``make equiv-syn UNIT=txq``, ``make equiv-pnr UNIT=txq``
     - Proves the unit's synthesized or routed netlist equal to its RTL
   * - ``make equiv-syn-top``, ``make equiv-pnr-top``
     - Proves the synthesized or laid-out netlist of the whole engine equal to
       its RTL
   * - ``make gates-top``
     - ``PutThenGet`` of the top-level testbench on the netlist of
       ``make synth``, or with ``GATES_FROM=pnr`` on that of ``make pnr-top``
   * - ``make gates-reset``
     - Reset of the same netlist from unknown state, checking that every
       control output is known afterwards
   * - ``make sva-top``
     - ``GetBasic`` and ``PutThenGet`` on the RTL in the flow's simulator,
       with the concurrent assertions of the bound checkers

Synthesis
---------

``make synth BUILD=...`` synthesizes one shipped build at the slow corner of
ASAP7 with RVT cells and a clock period of 2.604 ns. The slack to close is the
synthesizer's estimate of the layout, with wires, the clock tree and port
buffers. The slack in the table is taken with ideal clocks and wires sized by
fan-out alone, before any repair, so it is pessimistic on nets of high
fan-out. The four builds were measured on the RTL of commit ``d12dd90``.

.. list-table:: Synthesis of the four builds (``make synth``, RTL ``d12dd90``)
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - Worst slack
     - Layout estimate
   * - default (``BUILD=full``)
     - 386,257
     - 100,445
     - 94,436
     - +239.3 ps
     - met, 1 ps to spare
   * - without PUT (``BUILD=noput``)
     - 342,002
     - 87,387
     - 87,391
     - +184.1 ps
     - met, 9 ps to spare
   * - without IDO (``BUILD=noido``)
     - 388,148
     - 100,141
     - 94,306
     - +171.0 ps
     - met, 0 ps to spare
   * - one table (``BUILD=onetable``)
     - 382,586
     - 98,177
     - 93,174
     - +260.0 ps
     - met, 43 ps to spare

Every build keeps more than 100 ps of margin with ideal clocks, which is about
how far the worst path of a unit moves from one netlist of the engine to the
next. On the RTL of commit ``7f10ae6``, ``make synth`` of the default build
gave +147.1 ps on another path, although the one change to its synthesized RTL since then moved
a register of the validator into a generate block without changing its logic,
and ``ukv_val`` alone synthesizes to the same cells within one. The default
build and the build without IDO are limited by the backoff timer of the lock
slots (``timer``), the build without PUT by the reset port into the transmit
queue's ingress, and the one-table build by the reset port into the lock
slots' lease counter. The layout estimate of synthesis meets the clock in
every build, on the paths from the reset port to the port outputs
(``mac_rx_tready``, or ``pcie_tx_valid`` in the one-table build), which the
reset contract requires to be combinational. The build without IDO meets it
with no picosecond to spare.

Unit layouts
------------

``make signoff-units`` synthesizes each unit, lays it out at the WC and BC
corners and proves the synthesized and routed netlists equal to its RTL. The
constraints give every port separate minimum and maximum delays, and each
corner is timed in a timing mode of its own. One hook
(``syn/macro_pins.tcl``) gives the RAM macros pin access in the unit layouts
and in the layout of the whole engine alike. After the macro placer it moves
each macro so that its pin column lies midway between two M5 tracks and no
M5 supply strap comes near the column, and after the power grid it checks
that no strap covers a pin column and blocks the free M5 tracks just inside
each column (see Macro pin access in the Flow tools document). A unit passes
when the routed wiring has no open or dead end, the router leaves no
violation, setup and hold slack are 0 ps or more at both corners, and both
proofs pass.

One run of ``make signoff-units NUM_CORES=2`` on the RTL of commit
``d12dd90`` passed every unit, in 68 minutes on a shared machine. Its proofs
defined the RAM macros by the proof's box file. The proofs of the whole
engine below define them by their Liberty files, which lets the proof read the
stages of synthesis. With the macros defined by their Liberty files,
``make equiv-syn`` also passed for every unit on netlists of the same RTL.

.. list-table:: Unit layouts, slack in ps (``make signoff-units``, RTL ``d12dd90``)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup WC / BC
     - Hold WC / BC
     - Router violations
     - Proofs
   * - ``ukv_rx``
     - 53,103
     - 0
     - +291.6 / +1667.1
     - +16.3 / +12.0
     - 0
     - pass, pass
   * - ``ukv_ctx``
     - 83,891
     - 21
     - +254.6 / +1521.6
     - +41.3 / +11.5
     - 0
     - pass, pass
   * - ``ukv_val``
     - 29,483
     - 10
     - +244.2 / +1654.7
     - +3.7 / +11.5
     - 0
     - pass, pass
   * - ``ukv_lock``
     - 35,859
     - 2
     - +758.1 / +1678.1
     - +20.6 / +15.4
     - 0
     - pass, pass
   * - ``ukv_wr``
     - 30,560
     - 0
     - +377.7 / +1797.1
     - +21.9 / +19.8
     - 0
     - pass, pass
   * - ``ukv_rd``
     - 97,537
     - 16
     - +282.4 / +1686.6
     - +34.3 / +18.6
     - 0
     - pass, pass
   * - ``ukv_txq``
     - 36,999
     - 14
     - +233.5 / +1641.1
     - +24.5 / +15.9
     - 0
     - pass, pass
   * - ``ukv_rxq``
     - 22,717
     - 0
     - +440.2 / +1873.1
     - +16.3 / +14.8
     - 0
     - pass, pass
   * - ``ukv_tx``
     - 52,706
     - 9
     - +305.9 / +1658.7
     - +16.6 / +16.3
     - 0
     - pass, pass
   * - ``ukv_csr``
     - 24,542
     - 0
     - +438.2 / +1785.5
     - +16.3 / +15.6
     - 0
     - pass, pass

The smallest margins are the hold slacks of ``ukv_val`` (+3.7 ps at WC) and
``ukv_ctx`` (+11.5 ps at BC).

Whole-engine layout
-------------------

``make pnr-top`` lays out the whole engine as one block from the netlist of
``make synth``, with the constraints, timing modes and macro pin hook of the
unit layouts and the settings of ``syn/top.mk`` (a lower utilization and a
5 um halo around each macro). The final check is that of a unit layout, so
the run passes only with no router violation, no open and setup and hold met
at both corners.

The run below, on the RTL of commit ``d12dd90`` with 3 threads, passed its
check. It is the third attempt at the whole-engine layout, and the first with
the one macro pin hook (``syn/macro_pins.tcl``) in place of the two earlier
hooks that blocked M5 tracks. The earlier attempts ended with router
violations at the pin columns of RAM macros.

.. list-table:: Layout of the whole engine (``make pnr-top``, RTL ``d12dd90``)
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - Standard cells, without fill and tap cells
     - 434,049
   * - RAM macros
     - 70
   * - Die and core
     - 276,109 um\ :sup:`2`, core 271,686 um\ :sup:`2`
   * - Cells and macros over the core area
     - 36.9%
   * - Setup slack at WC / BC
     - +127.4 / +1396.1 ps
   * - Hold slack at WC / BC
     - +4.0 / +10.3 ps
   * - Total power at WC
     - 251.7 mW
   * - Router violations and wiring faults
     - 0 and 0
   * - Flow time and peak memory
     - 42 minutes with 3 threads on a shared machine, at most 7.7 GB in one
       stage

The routed netlist of this layout was proven equal to the RTL and run at gate
level, as below. The netlist of the whole engine is flat, with no unit
hierarchy left, so it cannot be proven unit by unit. The flat proof is guided
instead by the inner stages of synthesis, which the proof reads once the RAM
macros are defined by their Liberty files. Each unit's own netlists are proven
in the unit layouts above.

.. list-table:: Proofs and gate-level run of the whole engine (RTL ``d12dd90``)
   :header-rows: 1
   :widths: 30 25 45

   * - Run
     - Make target
     - Result
   * - Synthesized netlist against the RTL
     - ``make equiv-syn-top``
     - Equivalent, 12,304 compare points with the 70 macros compared at their
       pins, in 6.4 minutes with 2 threads and 10.2 GB
   * - Routed netlist against the RTL
     - ``make equiv-pnr-top``
     - Equivalent, the same compare points, in 7.2 minutes with 2 threads
       and 10.1 GB
   * - ``PutThenGet`` on the routed netlist
     - ``make gates-top GATES_FROM=pnr``
     - Passed, in 36 minutes on a shared machine

Gate-level and assertion runs
-----------------------------

``make gates-reset`` holds the synthesized netlist of the default build in
reset from unknown state and passes when every control output is known
afterwards. ``make gates-top`` runs ``PutThenGet`` of the top-level testbench
on the same netlist and passes when the test passes. ``make sva-top`` runs
``GetBasic`` and ``PutThenGet`` on the RTL in the flow's simulator with the
concurrent assertions of the bound checkers, and passes when both tests pass
with no assertion failing.

.. list-table:: Gate-level and assertion runs (RTL of commit ``d12dd90``)
   :header-rows: 1
   :widths: 25 25 50

   * - Run
     - Make target
     - Result
   * - Reset of the synthesized netlist from unknown state
     - ``make gates-reset``
     - Passed, every control output known within 256 cycles of reset
   * - ``PutThenGet`` on the synthesized netlist
     - ``make gates-top``
     - Passed, in 46 minutes on a shared machine
   * - ``GetBasic`` and ``PutThenGet`` with the checkers' assertions
     - ``make sva-top``
     - Passed

Seed regression
---------------

``make regress`` runs the ``MixedTraffic`` scenario of the test plan on as
many seeds as you ask for, each with 4,000 requests on eight tables and every
checker and the cycle watchdog on, and since release 1.1 also the
``MixedConditional`` scenario, with 3,000 GET, PUT, DELETE and conditional
requests and host inserts, deletes and moves. A seed passes when no checker
reports a problem, the end checks of the run hold and the watchdog does not
fire (see Seed regression in the Verification document).

On the release 1.1 RTL (commit ``2f298a6``), ``make regress SEEDS=10
REGRESS_JOBS=6`` ran seeds 1 to 10 of both scenarios in 12 minutes, and all
20 runs passed. An earlier run of the same seeds had failed three seeds of
``MixedConditional`` on a fault of the stream checker, which missed an object
that host software inserted while it retired others. The checker was fixed,
and seed 5 is kept as the case ``regress_conditional_seed_5``. The release 1.0
run below is kept as history.

The regression ran on the RTL of commit ``d12dd90`` for 65 minutes with two
jobs (``make regress SEEDS=72 SEED_START=1 REGRESS_JOBS=2``) on a machine
shared with layouts and proofs. All 72 seeds passed. Over the 72 runs the
testbench injected the faults below.

.. list-table:: Faults injected, seeds 1 to 72 (``make regress``, RTL ``d12dd90``)
   :header-rows: 1

   * - Fault
     - Count
   * - Completion with an error status, malformed, lost or late (reads)
     - 2,447, 1,897, 1,222 and 1,272
   * - CAS completion with an error status, malformed or lost
     - 495, 454 and 473
   * - Error bursts on one object
     - 973 reads
   * - Bad frames
     - 11,472
   * - Host register reads and writes
     - 13,169 and 14,208
   * - Table disabled and enabled again
     - 144

CI time
-------

``.ci/run`` installs make, git and the compiler cache from Debian and the
Python packages of ``dv/requirements.txt``, and then runs ``make ci``. It
passes when every step of ``make ci`` passes. It was timed in a clean clone
with an empty ``HOME`` on the 8-core machine, with no other job running. The
commit column gives the commit of the repository that the run checked out.
The limits are 30 minutes on 8 cores and 100 minutes on 2.

.. list-table:: Wall time of ``.ci/run`` (``make ci``)
   :header-rows: 1

   * - Cores
     - Commit
     - Time
     - Result
   * - 8
     - ``a377d6a``
     - 18.6 minutes
     - every step passed: 279 tests passed and 6 skipped, mutants 54 killed
       and M44 and M54 waived
   * - 2
     - ``6501d03``
     - 39.6 minutes
     - every step passed: 279 tests passed and 6 skipped, mutants 54 killed
       and M44 and M54 waived
   * - 2
     - ``d05c81d``
     - 51.9 minutes
     - every step passed: 312 tests passed and 6 skipped, mutants 54 killed
       and M44 and M54 waived
   * - 8
     - ``d05c81d``
     - 15.9 minutes
     - every step passed: 312 tests passed and 6 skipped, mutants 54 killed
       and M44 and M54 waived
   * - 8
     - ``5375743``
     - 22.6 minutes
     - release 1.1. Every step passed but ``make mutants``: 394 tests passed
       and 6 skipped, mutants 70 killed, M73 equivalent, M44 and M54 waived,
       and M38 survived on a wrong line number of the table
   * - 8
     - ``7cf4ff3``
     - 20.4 minutes
     - release 1.1, every step passed: 394 tests passed and 6 skipped,
       mutants 71 killed, M73 equivalent, M44 and M54 waived

The 6 skipped tests are those of ``dv/top/test_targets.py`` (the five
contention seeds and the intake measurement), which run only under
``make targets``. The waivers of M44 and M54 and their reasons are given in
Survivors and waivers of the Mutant testing chapter.

The 2-core runs were limited to two cores with ``taskset -c 0,1``. Commit
``6501d03`` differs from ``a377d6a`` in documents only. Commit ``d05c81d``
adds to it the formatter layout of the RTL, the FIFO checker, the tests of
the frame rules, the host table layout, the counters and the link core, and
unit tests from random initial state. The commits after it change documents
only.

Commit ``5375743`` has the RTL of release 1.1. Commit ``7cf4ff3`` set the
line number of mutant row M38 back to the statement it was drawn from and
changed documents, and its run passed every step. ``.ci/run`` of release 1.1
has not yet been timed on 2 cores.
