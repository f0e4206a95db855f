Sign-off
========

Release 1.3
-----------

Release 1.3 adds the object cache. Its release steps have been run once,
with the layout of the whole engine (``make pnr-top``) rather than unit by
unit. The unit layouts of ``make signoff-units``, on which releases 1.0 to
1.2 were signed off, have not been run on the release 1.3 RTL. The release
is not signed off, because the seed regression of the cache scenario fails
and one gate-level test had not finished (see below).

The RTL of release 1.3 was last changed in commit ``b3ce688``, in which every
unit resets its registers from a registered copy of ``rst_n`` (see Reset in
the microarchitecture guide). Every run below was made on that RTL. Commit
``b904d4e`` changed only a checker of ``ukv_ctx``, which is not synthesized,
and the runs of the simulator targets that read the module list of the
top-level tests were made with the list of the commit after it. The figures
of release 1.2 are given in brackets.

.. list-table:: Synthesis of the four builds of release 1.3 (``make synth``, RTL ``b3ce688``)
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - Worst slack, ideal clocks
     - Layout estimate
   * - default (``BUILD=full``)
     - 487,816 [434,238]
     - 127,181 [112,156]
     - 122,724 [101,614]
     - +7.1 ps [+251.0 ps]
     - met, 29 ps to spare [42 ps]
   * - without PUT (``BUILD=noput``)
     - 428,894 [369,281]
     - 111,378 [96,356]
     - 114,146 [92,645]
     - −52.2 ps [+245.6 ps]
     - met, 4 ps to spare [3 ps]
   * - without IDO (``BUILD=noido``)
     - 485,130 [430,522]
     - 126,879 [111,848]
     - 122,553 [101,273]
     - +92.1 ps [+241.8 ps]
     - met, 5 ps to spare [5 ps]
   * - one table (``BUILD=onetable``)
     - 476,862 [427,730]
     - 124,642 [109,870]
     - 121,175 [100,212]
     - −3.0 ps [+215.0 ps]
     - met, 17 ps to spare [1 ps]

Every build meets the layout estimate. Its latest path in every build runs
from the ``rst_n`` port to an output gate (``pcie_rx_cred_npd`` in the
default build, ``mac_tx_tlast`` without PUT, ``pcie_rx_ready`` without IDO and
``mac_rx_tready`` with one table). In the build without PUT the port drives
78 pins (73 gates and the 5 registers that synthesis keeps of the reset
copies) through 14 buffers and inverters, where it drove the reset of the
control registers of five units before.

With ideal clocks the build without PUT misses the clock by 52.2 ps and the
one-table build by 3.0 ps, and the default build keeps 7.1 ps. In all three
the worst path is the age of a cache entry, the stamp of ``ukv_lock`` less
the entry's stamp, into ``c_age`` of ``ukv_cache_copy``, which synthesis
builds as a ripple chain of 32 full adders. The slack with ideal clocks is
taken before any repair, and the layout estimate and the layout of the whole
engine below meet the clock on this path.

Whole-engine layout
~~~~~~~~~~~~~~~~~~~

``make pnr-top NUM_CORES=4`` laid out the netlist of the default build of
``make synth`` with the constraints, timing modes and hooks of the earlier
releases (see Whole-engine layout below), beside the CI run and the
gate-level runs on the same 8-core machine, and passed its check at the
first run. The route repair hook found no net left in violation.

.. list-table:: Layout of the whole engine (``make pnr-top``, RTL ``b3ce688``)
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - Standard cells, without fill and tap cells
     - 556,161 [490,394]
   * - RAM macros
     - 82 [71]
   * - Die and core
     - 358,109 um\ :sup:`2`, core 353,028 um\ :sup:`2`
       [296,787 and 292,271 um\ :sup:`2`]
   * - Cells and macros over the core area
     - 37.0% [37.0%]
   * - Setup slack at WC / BC
     - +61.0 / +1451.8 ps [+116.8 / +1343.2 ps]
   * - Hold slack at WC / BC
     - +23.4 / +7.1 ps [+16.4 / +10.9 ps]
   * - Total power at WC
     - 296.4 mW [264.8 mW]
   * - Router violations and wiring faults
     - 0 and 0
   * - Flow time and peak memory
     - 29 minutes with 4 threads, at most 10.6 GB in one stage

Proofs and gate-level runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Proofs and gate-level runs of the whole engine (RTL ``b3ce688``)
   :header-rows: 1
   :widths: 30 25 45

   * - Run
     - Make target
     - Result
   * - Synthesized netlist against the RTL
     - ``make equiv-syn-top``
     - Equivalent, with the 82 macros compared at their pins, in about 5
       minutes with 2 threads
   * - Routed netlist against the RTL
     - ``make equiv-pnr-top``
     - Equivalent, with the 82 macros compared at their pins, in about 10
       minutes with 2 threads
   * - Reset of the synthesized netlist from unknown state
     - ``make gates-reset``
     - Passed, every control output known within 256 cycles of reset
   * - Reset of the routed netlist from unknown state
     - ``make gates-reset GATES_FROM=pnr``
     - Passed, every control output known within 256 cycles of reset
   * - ``PutThenGet``, ``BatchOneBucket`` and ``CacheHit`` on the
       synthesized netlist
     - ``make gates-top``
     - ``PutThenGet`` and ``BatchOneBucket`` passed, in 29 and 5 minutes.
       ``CacheHit``, about 28,000 cycles long, had not finished when this
       chapter was written (it had passed cycle 15,000 after 54 minutes)
   * - The same on the routed netlist
     - ``make gates-top GATES_FROM=pnr``
     - ``PutThenGet`` and ``BatchOneBucket`` passed, in 36 and 9 minutes.
       ``CacheHit`` had not finished when this chapter was written
       (it had passed cycle 5,000 after 31 minutes)
   * - ``GetBasic``, ``PutThenGet``, ``BatchOneBucket`` and ``CacheHit``
       with the checkers' assertions
     - ``make sva-top``
     - Passed, in 44, 49, 37 and 61 seconds

Seed regression and target measurements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At commit ``b904d4e``, ``make regress SEEDS=10 REGRESS_JOBS=3`` ran seeds 1
to 10 of the four scenarios in 15.1 minutes of wall time, beside the
gate-level runs. Every run of ``MixedTraffic``, ``MixedConditional`` and
``MixedBatches`` passed, with 85,274 to 93,844, 64,084 to 67,551 and 65,561
to 81,270 cycles. ``MixedCache``, whose first run this was, failed seeds 1,
2, 3, 4, 6, 7, 9 and 10 and passed seeds 5 and 8. Seeds 1 to 4 of the
same scenario on the RTL before the reset change (commit ``84a0785``) failed
seeds 1, 2 and 3. The failures of seeds 1, 2, 3, 7 and 10 were traced, and
in each the engine followed the interface specification and the testbench
judged it wrongly. The checker of the PCIe transmit stream matches an
address to a retired object of host memory that covers it, and the host
memory model drops the history of an address when an object of another size
is placed there, once the scenario's host lifetime lets host software reuse
the memory of a deleted object. The error model expects ``ERR_ADDR`` of a
request past its limit to be zero or the key's object at the end of the run,
where the request's candidate was an object that the host had since moved
the key away from. With memory reuse turned off
(``SET='host_lifetime=16777216'``), seeds 1 to 10 pass except seed 7,
which passes once host moves are turned off as well. Seeds 4, 6 and 9 were not traced.
The failing seeds are kept as the cases ``regress_cache_seed_<n>``, and the
failure is listed under Known issues in the README. Over the 40 runs the
scenarios injected 1,532 bad frames, 1,160 read faults (371 status, 268
malformed, 182 late, 165 lost and 124 in error bursts), 198 CAS faults and 20
table disables.

At the same commit ``make targets JOBS=4`` passed its 13 tests in 7.3
minutes of test time. The per-GET contention runs of 5,000 GETs on seeds 61, 62 and 63
put 0.76%, 1.24% and 0.90% of their GETs on the locked path, and the same
runs with the cache on seeds 65 and 66 put 1.44% and 0.94% there, with
3,174 and 3,564 cache hits. The five contention seeds of 2,000 GETs gave
0.50% to 2.20%, and no GET in any of these runs went past four failed
attempts or one locked-path entry, against limits of 3%, 4 and 1. The
cache hit latency over 2,000 hits was a median and 99th percentile of 84
cycles beyond one round trip, against 120. The intake measurement took 48.4
GETs per 1,000 cycles from the MAC against 76.9 offered, and the batch
latency of 50 batches of eight keys, which has no target, was a median of
167 and a 99th percentile of 181 cycles beyond three round trips.

CI time
~~~~~~~

``.ci/run`` passed every step at commit ``b904d4e`` in a clean clone with an
empty ``HOME`` in 37.5 minutes on 8 cores, against the limit of 30. The
machine was not idle: the layout of the whole engine, the proofs, the
gate-level runs and the seed regression ran beside it. 633 tests passed and
7 were skipped, and of the 118 mutant rows 115 were killed, M73 is
equivalent and M44 and M54 are waived. It has not been run on 2 cores.

Release 1.2
-----------

Release 1.2 of Updraft-KVS is signed off with the unit layouts of
``make signoff-units``, as releases 1.0 and 1.1 were. Every unit is laid out
alone from the one configuration (``syn/config.mk``) and the one set of
constraints (``syn/ukv_top.sdc``), because the engine is past 40,000 cells.
The layout of the whole engine (``make pnr-top``) is a separate run, which
also passed. This chapter gives each run with the make target that measured
it and the commit it ran on.

The RTL of release 1.2 was last changed in commit ``fa6ff1b``, and every run
below was made on that RTL. The synthesis, layout and gate-level runs were
started from a tree that held the change of ``fa6ff1b`` just before it was
committed, and the layout of ``ukv_rx`` from commit ``2b074e2``, whose
``ukv_rx`` is the same. Where a run was made at a later commit, that commit
changed only tests, scripts or documents. Release 1.1 was signed off on
the RTL of commit ``56231ea``, and its figures are given in brackets where
they are compared.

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
     - ``PutThenGet``, ``BatchOneBucket`` and ``CacheHit`` of the top-level
       testbench on the netlist of ``make synth``, or with ``GATES_FROM=pnr``
       on that of ``make pnr-top``
   * - ``make gates-reset``
     - Reset of the same netlist from unknown state, checking that every
       control output is known afterwards
   * - ``make sva-top``
     - ``GetBasic``, ``PutThenGet``, ``BatchOneBucket`` and ``CacheHit`` on
       the RTL in the flow's simulator, with the concurrent assertions of the
       bound checkers

Synthesis
---------

``make synth BUILD=...`` synthesizes one shipped build at the slow corner of
ASAP7 with RVT cells and a clock period of 2.604 ns. The slack to close is the
synthesizer's estimate of the layout, with wires, the clock tree and port
buffers. The slack in the table is taken with ideal clocks and wires sized by
fan-out alone, before any repair, so it is pessimistic on nets of high
fan-out.

.. list-table:: Synthesis of the four builds of release 1.2 (``make synth``, RTL ``fa6ff1b``)
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - Worst slack
     - Layout estimate
   * - default (``BUILD=full``)
     - 434,238 [403,098]
     - 112,156 [104,312]
     - 101,614 [96,920]
     - +251.0 ps [+73.5 ps]
     - met, 42 ps to spare [0 ps]
   * - without PUT (``BUILD=noput``)
     - 369,281 [345,501]
     - 96,356 [87,970]
     - 92,645 [88,022]
     - +245.6 ps [+280.6 ps]
     - met, 3 ps to spare [0 ps]
   * - without IDO (``BUILD=noido``)
     - 430,522 [402,087]
     - 111,848 [104,008]
     - 101,273 [96,747]
     - +241.8 ps [+305.9 ps]
     - met, 5 ps to spare [27 ps]
   * - one table (``BUILD=onetable``)
     - 427,730 [393,785]
     - 109,870 [102,035]
     - 100,212 [95,564]
     - +215.0 ps [+106.3 ps]
     - met, 1 ps to spare [3 ps]

Every build meets the clock with ideal clocks and in the layout estimate.
The builds without PUT and without IDO keep less slack than in release 1.1
with ideal clocks, and the builds without IDO and with one table keep less
in the layout estimate. The default and without-IDO builds are limited by the
UDP sum of ``ukv_rx`` (``u_udp``), the build without PUT by the reset port
into the buffer pool of ``ukv_txq``, and the one-table build by the line sum
of ``ukv_tx``. None of these paths changed in release 1.2. The layout
estimate of every build is limited by the paths from the reset port to the
port outputs, which the reset contract requires to be combinational.

The release 1.2 RTL was synthesized three times. The first run, on the RTL
of commit ``c03f15e``, gave +255.8, +211.5, +245.3 and +19.8 ps in the order
of the table, with 1, 3, 5 and 7 ps to spare in the layout estimate. The
one-table build was then limited by an admission taken straight into the
event pick of ``ukv_ctx`` (``admit_valid_q`` to ``group_other_q``). The
second run tried keeping the pending flags of the share events apart from
the other event sources (commit ``512cea1``). It cleared that path, but
moved the limit of the build without IDO onto the event pick into S0, which
then missed the clock by 59.2 ps with ideal clocks, so the change was taken
back (commit ``348921d``). The third run, in the table, is on the RTL of
commit ``fa6ff1b``, which changed only how ``ukv_ctx_share`` writes three
bit vectors (see Proofs and gate-level runs). The synthesizer restructures
the whole engine, so the figures of paths that did not change move by up to
200 ps between runs.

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

``make signoff-units NUM_CORES=2 EQ_THREADS=2`` ran the ten units on the
RTL of commit ``fa6ff1b``, in four runs side by side with the layout of the
whole engine on one 8-core machine. The first run, of every unit, was
stopped once ``ukv_val`` had passed, and the other three were given the
remaining units with ``SIGNOFF_UNITS``. ``make signoff-table`` then printed the table of all ten,
and every unit passed. The route repair hook found no violation in any unit.

.. list-table:: Unit layouts, slack in ps (``make signoff-units``, RTL ``fa6ff1b``)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup WC / BC
     - Hold WC / BC
     - Router violations
     - Proofs
   * - ``ukv_rx``
     - 65,566
     - 0
     - +334.7 / +1698.9
     - +24.3 / +12.0
     - 0
     - pass, pass
   * - ``ukv_ctx``
     - 109,409
     - 21
     - +251.5 / +1468.5
     - +30.6 / +13.6
     - 0
     - pass, pass
   * - ``ukv_val``
     - 33,729
     - 10
     - +352.6 / +1748.7
     - +24.4 / +12.1
     - 0
     - pass, pass
   * - ``ukv_lock``
     - 41,078
     - 3
     - +308.9 / +1588.5
     - +18.1 / +12.5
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
     - 98,161
     - 16
     - +226.3 / +1617.3
     - +37.1 / +16.4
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
     - 22,774
     - 0
     - +441.5 / +1914.6
     - +18.3 / +18.3
     - 0
     - pass, pass
   * - ``ukv_tx``
     - 52,795
     - 9
     - +267.1 / +1648.1
     - +30.9 / +16.6
     - 0
     - pass, pass
   * - ``ukv_csr``
     - 26,045
     - 0
     - +437.1 / +1790.0
     - +17.3 / +17.0
     - 0
     - pass, pass

The smallest margins are the hold slacks at BC of ``ukv_rx`` (+12.0 ps) and
``ukv_val`` (+12.1 ps), and the setup slack at WC of ``ukv_rd`` (+226.3 ps). Release 1.2 changed the RTL of
``ukv_rx``, ``ukv_ctx``, ``ukv_val`` and ``ukv_tx``, and of the shared
package. ``ukv_wr`` and ``ukv_txq`` give exactly the figures of release 1.1.
``ukv_csr`` has the three new counters. The netlists of ``ukv_lock``,
``ukv_rd`` and ``ukv_rxq`` differ from release 1.1 although only the shared
package changed under them, and the cause was not traced.

Whole-engine layout
-------------------

``make pnr-top`` lays out the whole engine as one block from the netlist of
``make synth``, with the constraints, timing modes and macro pin hook of the
unit layouts and the settings of ``syn/top.mk`` (a lower utilization and a
wider halo around each macro). The final check is that of a unit layout, so
the run passes only with no router violation, no open and setup and hold met
at both corners. ``make pnr-top NUM_CORES=4`` synthesized the default build
first, because the netlist was older than the RTL, and its layout passed the
check at the first run.

.. list-table:: Layout of the whole engine (``make pnr-top``, RTL ``fa6ff1b``)
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - Standard cells, without fill and tap cells
     - 490,394 [459,300]
   * - RAM macros
     - 71 [71]
   * - Die and core
     - 296,787 um\ :sup:`2`, core 292,271 um\ :sup:`2`
       [283,276 and 278,797 um\ :sup:`2`]
   * - Cells and macros over the core area
     - 37.0% [37.0%]
   * - Setup slack at WC / BC
     - +116.8 / +1343.2 ps [+115.1 / +1393.6 ps]
   * - Hold slack at WC / BC
     - +16.4 / +10.9 ps [+23.0 / +9.5 ps]
   * - Total power at WC
     - 264.8 mW [258.6 mW]
   * - Router violations and wiring faults
     - 0 and 0
   * - Flow time and peak memory
     - 67 minutes with 4 threads on a machine shared with the unit layouts
       and the gate-level runs, at most 8.9 GB in one stage

The routed netlist of this layout was proven equal to the RTL and run at
gate level, as below. The netlist of the whole engine is flat, with no unit
hierarchy left, so it cannot be proven unit by unit. The flat proof is
guided instead by the inner stages of synthesis, which the proof reads once
the RAM macros are defined by their Liberty files. Each unit's own netlists
are proven in the unit layouts above.

Proofs and gate-level runs
--------------------------

``make gates-reset`` holds the synthesized netlist of the default build in
reset from unknown state and passes when every control output is known
afterwards. ``make gates-top`` runs ``PutThenGet`` of the top-level testbench
on the synthesized netlist, or on the routed one with ``GATES_FROM=pnr``, and
passes when the test passes. ``make sva-top`` runs ``GetBasic`` and
``PutThenGet`` on the RTL in the flow's simulator with the concurrent
assertions of the bound checkers, and passes when both tests pass with no
assertion failing. Every run below used the netlists of the layout above and
of the ``make synth`` run that it started, on the RTL of commit ``fa6ff1b``.

The first ``make sva-top`` on the release 1.2 RTL (commit ``2b074e2``)
failed ``GetBasic``. The simulator keeps unknown values, which the
simulator of the tests does not, and ``ukv_ctx_share`` set its held, waiting
and parked bits by shifting a masked one by a context index that is not
reset. With the index unknown, the shift filled every bit with unknown
values although nothing was set, so the bookkeeping never became known and
no request was answered. Silicon and the netlist are not affected, because
a shift of zero gives zero. Commit ``fa6ff1b`` selects the shifted one only
when its valid is set, as the other units do, and the checker of the share
bookkeeping checks the count lookup once S1 has named a context, because
that context is not reset either. Both tests then passed.

.. list-table:: Proofs and gate-level runs of the whole engine (RTL ``fa6ff1b``)
   :header-rows: 1
   :widths: 30 25 45

   * - Run
     - Make target
     - Result
   * - Synthesized netlist against the RTL
     - ``make equiv-syn-top``
     - Equivalent, 12,450 compare points with the 71 macros compared at their
       pins, in 5.4 minutes with 2 threads and 10.8 GB
   * - Routed netlist against the RTL
     - ``make equiv-pnr-top``
     - Equivalent, 12,450 compare points with the 71 macros compared at their
       pins, in 7.3 minutes with 2 threads and 11.0 GB
   * - Reset of the synthesized netlist from unknown state
     - ``make gates-reset``
     - Passed, every control output known within 256 cycles of reset
   * - ``PutThenGet`` on the synthesized netlist
     - ``make gates-top``
     - Passed, in 38 minutes on a shared machine
   * - ``PutThenGet`` on the routed netlist
     - ``make gates-top GATES_FROM=pnr``
     - Passed, in 29 minutes
   * - ``GetBasic`` and ``PutThenGet`` with the checkers' assertions
     - ``make sva-top``
     - Passed at the second run, on the RTL of ``fa6ff1b``, in 55 and 108
       seconds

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
to 8 keys beside the conditional traffic, and the bounds on ``BUCKET_SHARED``
and the check of one bucket read per group that the Verification document
describes. Its first run stopped seed 8 in the reference model's absence
check, which failed on a NOT_FOUND answer before it could judge it. The model
was fixed and the seed is kept as the case ``regress_batches_seed_8``, which
now passes (see Recorded seeds in the Verification document).

At commit ``3e370e5``, on the RTL of ``fa6ff1b``, ``make regress SEEDS=10
REGRESS_JOBS=2`` ran seeds 1 to 10 of the three scenarios in 35.6 minutes of
wall time, beside the layouts and gate-level runs on the same 8-core machine,
and all 30 runs passed. An earlier run of the same seeds at commit
``6925fc3``, before the sharing checks and the RTL change of ``fa6ff1b``,
also passed all 30 runs with the same cycle counts. Each run of
``MixedTraffic`` offers 4,000 requests and each run of ``MixedConditional``
3,000. ``MixedBatches`` offers 3,000 frames, and the table gives the answers
that it checked, one for each single request and one for each key of a
batch.

.. list-table:: Seed regression of release 1.2 (``make regress``, commit ``3e370e5``)
   :header-rows: 1
   :widths: 10 28 28 34

   * - Seed
     - ``MixedTraffic``
     - ``MixedConditional``
     - ``MixedBatches``
   * - 1
     - Passed, 88,474 cycles, 160 s
     - Passed, 63,620 cycles, 84 s
     - Passed, 69,068 cycles, 6,106 answers, 112 s
   * - 2
     - Passed, 96,974 cycles, 146 s
     - Passed, 64,896 cycles, 96 s
     - Passed, 71,939 cycles, 6,219 answers, 112 s
   * - 3
     - Passed, 87,299 cycles, 158 s
     - Passed, 64,551 cycles, 77 s
     - Passed, 78,007 cycles, 6,126 answers, 118 s
   * - 4
     - Passed, 86,419 cycles, 121 s
     - Passed, 64,505 cycles, 103 s
     - Passed, 66,258 cycles, 6,326 answers, 112 s
   * - 5
     - Passed, 90,783 cycles, 152 s
     - Passed, 65,842 cycles, 99 s
     - Passed, 65,057 cycles, 6,183 answers, 99 s
   * - 6
     - Passed, 85,626 cycles, 123 s
     - Passed, 64,619 cycles, 94 s
     - Passed, 67,552 cycles, 6,260 answers, 119 s
   * - 7
     - Passed, 85,991 cycles, 155 s
     - Passed, 65,553 cycles, 78 s
     - Passed, 68,457 cycles, 5,993 answers, 120 s
   * - 8
     - Passed, 86,330 cycles, 126 s
     - Passed, 65,195 cycles, 102 s
     - Passed, 67,271 cycles, 6,055 answers, 109 s
   * - 9
     - Passed, 88,173 cycles, 158 s
     - Passed, 65,436 cycles, 91 s
     - Passed, 68,313 cycles, 6,283 answers, 95 s
   * - 10
     - Passed, 87,210 cycles, 150 s
     - Passed, 64,671 cycles, 81 s
     - Passed, 73,690 cycles, 6,155 answers, 103 s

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

.. list-table:: Wall time of ``.ci/run`` (``make ci``), release 1.2
   :header-rows: 1

   * - Cores
     - Commit
     - Time
     - Result
   * - 8
     - ``04674d4``
     - 29.7 minutes
     - every step passed: 482 tests passed and 7 skipped, mutants 88 killed,
       M73 equivalent, M44 and M54 waived
   * - 8
     - ``e0d16cd``
     - 28.5 minutes
     - every step passed: 504 tests passed and 7 skipped, mutants 88 killed,
       M73 equivalent, M44 and M54 waived
   * - 2
     - ``e0d16cd``
     - 81.4 minutes
     - every step passed: 504 tests passed and 7 skipped, mutants 88 killed,
       M73 equivalent, M44 and M54 waived

Commit ``04674d4`` ran lint, the build checks and the proofs beside the
coverage run for the first time. Commit ``e0d16cd`` has the baselines of
the mutant run share one copy of the tree and its builds per test file, and
starts each row as soon as its baseline has passed (see Running the mutants
in the Mutant testing chapter). The commits after it change documents only.
The 7 skipped tests are those of ``dv/top/test_targets.py``, which run only
under ``make targets``.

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

In release 1.1 the 6 skipped tests were those of ``dv/top/test_targets.py``
(the five contention seeds and the intake measurement). Commit ``7cf4ff3``
set the line number of mutant row M38 back to the statement it was drawn
from. Commit ``79bcb9b`` added the unit tests of the counter wrap, the
counter snapshot and the end of a read-only lock record, mutant rows M81 to
M86, and the layout hooks and settings of the release 1.1 sign-off, and the
commits after it up to release 1.1 changed documents only. The waivers of
M44 and M54 and their reasons are given in Survivors and waivers of the
Mutant testing chapter.
