Sign-off
========

Release 1.1 of Updraft-KVS is signed off with the unit layouts of
``make signoff-units``, as release 1.0 was. Every unit is laid out alone from
the one configuration (``syn/config.mk``) and the one set of constraints
(``syn/ukv_top.sdc``), because the engine is past 40,000 cells. The layout of
the whole engine (``make pnr-top``) is a separate run, which also passed. This
chapter gives each run with the make target that measured it and the commit
it ran on.

The RTL of release 1.1 was last changed in commit ``56231ea``, and every run
below was made on that RTL. Where a run was made at a later commit, that
commit changed only tests, documents or layout settings, which the text
names. Release 1.0 was signed off on the RTL of commit ``d12dd90``, and its
figures are given here only where they are compared.

Release 1.2
-----------

The RTL of release 1.2 adds MULTI_GET batching. It has been synthesized in
its four builds, but it has not yet been laid out, proven equal to its
netlists or simulated at gate level, so release 1.2 is not signed off. The
rest of this chapter gives the sign-off of release 1.1, whose RTL is that of
commit ``56231ea``.

``make synth BUILD=...`` was run twice on the release 1.2 RTL. The first
run, on the RTL of commit ``c03f15e``, is the RTL of the release, and the
synthesized RTL has not changed since. The second run tried keeping the
pending flags of the share events of ``ukv_ctx`` apart from the other event
sources (commit ``512cea1``). It cleared the one-table path named below, but
moved the limit of the build without IDO onto the event pick into S0, which
then missed the clock by 59.2 ps with ideal clocks, so the change was taken
back (commit ``348921d``). Release 1.1 figures are in brackets.

.. list-table:: Synthesis of the four builds of release 1.2 (``make synth``, RTL ``c03f15e``)
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - Worst slack
     - Layout estimate
   * - default (``BUILD=full``)
     - 433,649 [403,098]
     - 112,156 [104,312]
     - 101,484 [96,920]
     - +255.8 ps [+73.5 ps]
     - met, 1 ps to spare [0 ps]
   * - without PUT (``BUILD=noput``)
     - 374,502 [345,501]
     - 96,356 [87,970]
     - 92,800 [88,022]
     - +211.5 ps [+280.6 ps]
     - met, 3 ps to spare [0 ps]
   * - without IDO (``BUILD=noido``)
     - 436,573 [402,087]
     - 111,848 [104,008]
     - 101,391 [96,747]
     - +245.3 ps [+305.9 ps]
     - met, 5 ps to spare [27 ps]
   * - one table (``BUILD=onetable``)
     - 427,682 [393,785]
     - 109,870 [102,035]
     - 100,235 [95,564]
     - +19.8 ps [+106.3 ps]
     - met, 7 ps to spare [3 ps]

Every build meets the clock with ideal clocks and in the layout estimate.
Three builds keep less margin than in release 1.1 with ideal clocks, and the
build without IDO keeps less in the layout estimate. The one-table build is
limited by the same path as in release 1.1, an admission taken straight into
the event pick of ``ukv_ctx`` (``admit_valid_q`` to ``group_other_q``),
which now also gathers the pending share events. The build without PUT is
limited by the bucket address of ``ukv_ctx`` after its info RAM
(``u_info_ram`` to ``s2_base_high_inc``), and the build without IDO by the
UDP sum of ``ukv_rx`` (``u_udp``), a path whose logic did not change. The
figures of paths that did not change moved by up to 100 ps between the two
runs, because the synthesizer restructures the whole engine.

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
fan-out.

The four builds were synthesized on the RTL of commit ``a4c95ff``. The only
later change to the synthesized RTL split ``ukv_val`` into three modules
(commit ``56231ea``), and ``make synth-unit UNIT=val`` gives the same cells,
area and slack before and after it, with only the names of the slot search
registers changed. ``make synth`` of the default build at commit ``4e28a2f``,
on the RTL of ``56231ea``, gave the same cells, registers, area and slack as
the table. Release 1.0 figures are in brackets.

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

Unit layouts
------------

``make signoff-units`` synthesizes each unit, lays it out at the WC and BC
corners and proves the synthesized and routed netlists equal to its RTL. The
constraints give every port separate minimum and maximum delays, and each
corner is timed in a timing mode of its own. One hook
(``syn/macro_pins.tcl``) gives the RAM macros pin access in the unit layouts
and in the layout of the whole engine alike, and a second
(``syn/route_repair.tcl``) routes the nets of any violation that the detailed
router leaves again (see Macro pin access and Layout in the Flow tools
document). A unit passes when the routed wiring has no open or dead end, the
router leaves no violation, setup and hold slack are 0 ps or more at both
corners, and both proofs pass.

``make signoff-units NUM_CORES=2`` was started at commit ``4e28a2f`` on a
machine shared with the layout of the whole engine and the gate-level runs.
It passed nine units in 69 minutes. The layout of ``ukv_val`` left 3
violations on M5 between two nets of adjacent pins of one RAM macro, a pair
of the kind that Layout of the whole engine in the Flow tools document
describes, and its proofs were skipped. The route repair hook was then added (commit ``488f7fc``), and the
layouts of ``ukv_wr`` and every later unit ran with it. ``make signoff-units
SIGNOFF_UNITS=val`` laid out ``ukv_val`` again. The router left the same 3
violations, one round of the hook routed the two nets again with none left,
and both proofs passed. The hook found no violation in any other unit.

.. list-table:: Unit layouts, slack in ps (``make signoff-units``, RTL ``56231ea``)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup WC / BC
     - Hold WC / BC
     - Router violations
     - Proofs
   * - ``ukv_rx``
     - 55,965
     - 0
     - +294.2 / +1708.2
     - +19.9 / +11.0
     - 0
     - pass, pass
   * - ``ukv_ctx``
     - 88,341
     - 21
     - +268.8 / +1449.6
     - +26.1 / +11.1
     - 0
     - pass, pass
   * - ``ukv_val``
     - 34,984
     - 10
     - +225.2 / +1745.2
     - +6.9 / +13.5
     - 0
     - pass, pass
   * - ``ukv_lock``
     - 40,682
     - 3
     - +390.9 / +1663.1
     - +19.4 / +14.9
     - 0
     - pass, pass
   * - ``ukv_wr``
     - 33,871
     - 0
     - +384.1 / +1688.1
     - +19.1 / +19.3
     - 0
     - pass, pass
   * - ``ukv_rd``
     - 99,314
     - 16
     - +249.0 / +1670.2
     - +35.0 / +16.1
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
     - 22,694
     - 0
     - +443.3 / +1891.1
     - +19.8 / +16.2
     - 0
     - pass, pass
   * - ``ukv_tx``
     - 53,538
     - 9
     - +303.6 / +1657.7
     - +28.0 / +17.0
     - 0
     - pass, pass
   * - ``ukv_csr``
     - 25,371
     - 0
     - +439.5 / +1793.7
     - +17.0 / +17.1
     - 0
     - pass, pass

The smallest margins are the hold slacks of ``ukv_val`` (+6.9 ps at WC) and
``ukv_rx`` (+11.0 ps at BC). The table printed by ``make signoff-units`` at the
end of its run gave every unit as passed, with the second layout of
``ukv_val`` read from its own run.

Whole-engine layout
-------------------

``make pnr-top`` lays out the whole engine as one block from the netlist of
``make synth``, with the constraints, timing modes and macro pin hook of the
unit layouts and the settings of ``syn/top.mk`` (a lower utilization and a
wider halo around each macro). The final check is that of a unit layout, so
the run passes only with no router violation, no open and setup and hold met
at both corners.

The first run on the release 1.1 RTL, at commit ``4e28a2f``, stopped after
the macro placer. The placer had packed rows of macros 5.1 um apart at its
5 um halo, and the pin hook found no shift of the macro that release 1.1 added
to the key RAM of ``ukv_ctx`` that cleared its pin column of the M5 straps
within that room. Commit ``3e5bc9b`` gives the placer a 6 um halo across the
rows and has the hook keep 5 um between macros, and the second run, below,
passed its check. It ran before the route repair hook was added, and its
router left no violation, so the hook would not have acted.

.. list-table:: Layout of the whole engine (``make pnr-top``, commit ``3e5bc9b``, RTL ``56231ea``)
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - Standard cells, without fill and tap cells
     - 459,300 [434,049]
   * - RAM macros
     - 71 [70]
   * - Die and core
     - 283,276 um\ :sup:`2`, core 278,797 um\ :sup:`2`
   * - Cells and macros over the core area
     - 37.0%
   * - Setup slack at WC / BC
     - +115.1 / +1393.6 ps [+127.4 / +1396.1 ps]
   * - Hold slack at WC / BC
     - +23.0 / +9.5 ps [+4.0 / +10.3 ps]
   * - Total power at WC
     - 258.6 mW [251.7 mW]
   * - Router violations and wiring faults
     - 0 and 0
   * - Flow time and peak memory
     - 26 minutes with 4 threads on a shared machine, at most 8.7 GB in one
       stage

Release 1.0 figures are in brackets. The routed netlist of this layout was
proven equal to the RTL and run at gate level, as below. The netlist of the
whole engine is flat, with no unit hierarchy left, so it cannot be proven
unit by unit. The flat proof is guided instead by the inner stages of
synthesis, which the proof reads once the RAM macros are defined by their
Liberty files. Each unit's own netlists are proven in the unit layouts above.

Proofs and gate-level runs
--------------------------

``make gates-reset`` holds the synthesized netlist of the default build in
reset from unknown state and passes when every control output is known
afterwards. ``make gates-top`` runs ``PutThenGet`` of the top-level testbench
on the synthesized netlist, or on the routed one with ``GATES_FROM=pnr``, and
passes when the test passes. ``make sva-top`` runs ``GetBasic`` and
``PutThenGet`` on the RTL in the flow's simulator with the concurrent
assertions of the bound checkers, and passes when both tests pass with no
assertion failing. The runs were made at commit ``4e28a2f``, and the proofs
of the whole engine and the run of the routed netlist at commit ``67ef565``,
on the RTL of commit ``56231ea``.

.. list-table:: Proofs and gate-level runs of the whole engine (RTL ``56231ea``)
   :header-rows: 1
   :widths: 30 25 45

   * - Run
     - Make target
     - Result
   * - Synthesized netlist against the RTL
     - ``make equiv-syn-top``
     - Equivalent, 12,450 compare points with the 71 macros compared at their
       pins, in 5.0 minutes with 2 threads and 9.9 GB
   * - Routed netlist against the RTL
     - ``make equiv-pnr-top``
     - Equivalent, the same compare points, in 4.9 minutes with 2 threads
       and 9.7 GB
   * - Reset of the synthesized netlist from unknown state
     - ``make gates-reset``
     - Passed, every control output known within 256 cycles of reset
   * - ``PutThenGet`` on the synthesized netlist
     - ``make gates-top``
     - Passed, in 38 minutes on a shared machine, at most 5.6 GB
   * - ``PutThenGet`` on the routed netlist
     - ``make gates-top GATES_FROM=pnr``
     - Passed, in 30 minutes, at most 5.7 GB
   * - ``GetBasic`` and ``PutThenGet`` with the checkers' assertions
     - ``make sva-top``
     - Passed, in 31 seconds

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
and seed 5 is kept as the case ``regress_conditional_seed_5``.

Release 1.2 adds the ``MixedBatches`` scenario, with MULTI_GET batches of 1
to 8 keys beside the conditional traffic. Its first run stopped seed 8 in
the reference model's absence check, which failed on a NOT_FOUND answer
before it could judge it. The model was fixed and the seed is kept as the case
``regress_batches_seed_8``, which now passes (see Recorded seeds in the
Verification document).

On the release 1.2 RTL (commit ``6925fc3``), ``make regress SEEDS=10
REGRESS_JOBS=2`` ran seeds 1 to 10 of the three scenarios in 29.5 minutes
of wall time, and all 30 runs passed. The layout of the whole engine and
the unit layouts ran on the same 8-core machine, and a replay of
``regress_batches_seed_8`` ran beside the first 2.3 minutes of the run.
Each run of ``MixedTraffic`` offers 4,000 requests and each run of
``MixedConditional`` 3,000. ``MixedBatches`` offers 3,000 frames, and the
table gives the answers that it checked, one for each single request and one
for each key of a batch.

.. list-table:: Seed regression of release 1.2
   :header-rows: 1
   :widths: 10 28 28 34

   * - Seed
     - ``MixedTraffic``
     - ``MixedConditional``
     - ``MixedBatches``
   * - 1
     - Passed, 88,474 cycles, 151 s
     - Passed, 63,620 cycles, 90 s
     - Passed, 69,068 cycles, 6,106 answers, 128 s
   * - 2
     - Passed, 96,974 cycles, 156 s
     - Passed, 64,896 cycles, 76 s
     - Passed, 71,939 cycles, 6,219 answers, 151 s
   * - 3
     - Passed, 87,299 cycles, 135 s
     - Passed, 64,551 cycles, 100 s
     - Passed, 78,007 cycles, 6,126 answers, 122 s
   * - 4
     - Passed, 86,419 cycles, 143 s
     - Passed, 64,505 cycles, 101 s
     - Passed, 66,258 cycles, 6,326 answers, 108 s
   * - 5
     - Passed, 90,783 cycles, 169 s
     - Passed, 65,842 cycles, 91 s
     - Passed, 65,057 cycles, 6,183 answers, 116 s
   * - 6
     - Passed, 85,626 cycles, 161 s
     - Passed, 64,619 cycles, 74 s
     - Passed, 67,552 cycles, 6,260 answers, 102 s
   * - 7
     - Passed, 85,991 cycles, 141 s
     - Passed, 65,553 cycles, 90 s
     - Passed, 68,457 cycles, 5,993 answers, 122 s
   * - 8
     - Passed, 86,330 cycles, 139 s
     - Passed, 65,195 cycles, 77 s
     - Passed, 67,271 cycles, 6,055 answers, 98 s
   * - 9
     - Passed, 88,173 cycles, 148 s
     - Passed, 65,436 cycles, 70 s
     - Passed, 68,313 cycles, 6,283 answers, 103 s
   * - 10
     - Passed, 87,210 cycles, 144 s
     - Passed, 64,671 cycles, 91 s
     - Passed, 73,690 cycles, 6,155 answers, 117 s

Over the 30 runs the scenarios injected 1,539 bad frames, 1,130 read faults
(377 status, 274 malformed, 179 late, 155 lost and 145 in error bursts),
212 CAS faults and 20 table disables.

CI time
-------

``.ci/run`` installs make, git and the compiler cache from Debian and the
Python packages of ``dv/requirements.txt``, and then runs ``make ci``. It
passes when every step of ``make ci`` passes. Each run below was made in a
clean clone with an empty ``HOME`` on the 8-core machine, with no other job
running, and the 2-core run was limited to two cores with
``taskset -c 0,1``. The commit column gives the commit that the run checked
out. The limits are 30 minutes on 8 cores and 100 minutes on 2.

.. list-table:: Wall time of ``.ci/run`` (``make ci``), release 1.1
   :header-rows: 1

   * - Cores
     - Commit
     - Time
     - Result
   * - 8
     - ``5375743``
     - 22.6 minutes
     - every step passed but ``make mutants``: 394 tests passed and 6
       skipped, mutants 70 killed, M73 equivalent, M44 and M54 waived, and
       M38 survived on a wrong line number of the table
   * - 8
     - ``7cf4ff3``
     - 20.4 minutes
     - every step passed: 394 tests passed and 6 skipped, mutants 71 killed,
       M73 equivalent, M44 and M54 waived
   * - 8
     - ``79bcb9b``
     - 22.0 minutes
     - every step passed: 398 tests passed and 6 skipped, mutants 77 killed,
       M73 equivalent, M44 and M54 waived
   * - 2
     - ``79bcb9b``
     - 56.4 minutes
     - every step passed: 398 tests passed and 6 skipped, mutants 77 killed,
       M73 equivalent, M44 and M54 waived

The 6 skipped tests are those of ``dv/top/test_targets.py`` (the five
contention seeds and the intake measurement), which run only under
``make targets``. The waivers of M44 and M54 and their reasons are given in
Survivors and waivers of the Mutant testing chapter.

Commit ``7cf4ff3`` set the line number of mutant row M38 back to the
statement it was drawn from. Commit ``79bcb9b`` adds the unit tests of the
counter wrap, the counter snapshot and the end of a read-only lock record,
mutant rows M81 to M86, the layout hooks and settings of the sign-off runs
above, and documents. The commits after it change documents only.
