..
   ============================================================================
   results.rst  Measured results of the decoder
   ============================================================================

Chandalar-QEC Measured Results
==============================

Every figure below was measured by the make target named beside it, at the
distances and noise levels given in its row. Known issues are cited by
their number in ``doc/known_issues.rst``, and a figure that misses its
target is listed there as well.

1 Revisions
-----------

Each figure is of the commit listed below. Where the commit checked out
for a run is not recorded, the commit given is the first with the RTL that
the run used, or the commit that entered the figure, as the last column
says. Commit f691ffc gave the growth lanes rings and collectors of 16
entries and the event pool its shedding. Figures of an earlier commit are
of the RTL before it.

.. list-table:: Revision of each figure
   :header-rows: 1
   :widths: 44 14 42

   * - Figures
     - Revision
     - Basis
   * - ``make throughput``, ``make latency``, ``make reconfig``, ``make
       sustain-top``, ``make sustain-sweep`` and ``make sustain-long``
       (section 2), ``make sta FLOW_VARIANT=units`` at full size
       (section 5), ``make gate`` and the layout of ``cq_ingress``
       (section 6)
     - f691ffc
     - clean clone of that commit
   * - ``make accuracy`` (section 2)
     - 1816de0
     - clean clone of that commit
   * - Tests, mutants, proofs, coverage and the wall time of the
       eight-core ``.ci/run`` (section 3)
     - 6fd378d
     - clean clone with an empty HOME, RTL of f691ffc. Task times of
       the root table proofs are those of the shared run of adaf4ab
   * - ``make profile`` and ``make sustain`` (section 4)
     - a4baa59
     - RTL of the run, commit checked out not recorded. Known issue 2
       gives the random-class profile with the deeper lanes of f691ffc
   * - ``make accuracy-long`` (section 2)
     - 64d151f
     - entered there, model alone. The model has changed since in its
       window plan, its status registers and its self-tests
   * - Table of the revision with root hints (section 3)
     - 97a9a5e
     - RTL of a4baa59 with the benches, harnesses and mutant rows of
       97a9a5e. The first formal run preceded the harness of 832f50f
   * - Task times of the root table proofs and the earlier ``.ci/run``
       times (section 3)
     - c10188e
     - RTL, model and testbench of release 1.0
   * - Runs from the start seeds 1001, 2002 and 3003, and the shape and
       cycle counts of the RAM wrapper bench (section 3)
     - 64d151f
     - entered there
   * - Engine cycles per decode at d = 17, support-table updates and the
       first decode after reset (section 4)
     - 7ab4ce8
     - entered there
   * - Hinted root table rates (section 4)
     - 601105a
     - entered there, with the hinted ``cq_uf``
   * - Root table rates without hints (section 4)
     - 5fc29b8
     - entered there, with the walker pool
   * - Cycles of the memory sweeps after reset (section 4)
     - 4ab88f2
     - entered there
   * - Timing and port check at ``MAX_DISTANCE`` 5 (section 5)
     - f0863f9
     - entered there, with the round table in a RAM
   * - Generic cells and flops of ``cq_uf`` and ``cq_grow`` alone
       (section 5)
     - ba8a4e8
     - entered there, RTL of a4baa59
   * - Layout (section 6)
     - per unit
     - ``syn/README.rst`` section 4.2

2 Requirement Targets
---------------------

The figures measured against the throughput, latency, accuracy and
reconfiguration targets are listed below.

.. list-table:: Requirement targets
   :header-rows: 1
   :widths: 30 22 26 22

   * - Figure
     - Target
     - Measured
     - Make target
   * - Throughput at d = 17, 0.3 %, 20,000 rounds, reset default bank
       (every weight class 0)
     - no overrun
     - 0 rounds dropped, 20,000 records bit-exact, largest backlog 40
       rounds
     - ``make throughput`` (``throughput_d17``)
   * - Bank 0 of ``sustain_classes_d17``, d = w = 17, 0.3 %, random
       spatial and time classes, 2,400 rounds
     - no overrun, no record over one window
     - 0 rounds dropped, 2,400 records bit-exact, none over the bound of
       3,264 cycles, worst 3,028, largest backlog 61 rounds
     - ``make throughput`` (second run)
   * - Four banks each at d = w = 17 and d = w = 15 with random spatial
       and time classes, and four at d = w = 15 with random spatial
       classes and time class 0, 0.3 %, 2,400 rounds
     - no overrun, no record over one window
     - 0 rounds dropped in every bank and every record bit-exact. Banks
       passing: 3 of 4 at d = 17 (28 records over in one, worst 3,827
       against 3,264), 4 of 4 at d = 15 (worst 2,509 against 2,880), 1 of
       4 at d = 15 with time class 0 (15 to 223 over, worst 4,508 against
       2,880). Largest backlog 75 rounds (known issue 2)
     - ``make sustain-top``
   * - Six banks at d = w = 17 with random spatial and time classes and
       four at d = w = 15 with random spatial classes and time class 0,
       0.3 %, 10,000 rounds, and four at d = w = 5 on the reduced build,
       1,000 rounds
     - no overrun, no record over one window
     - no round dropped and every record bit-exact. Banks passing: 1 of 6
       at d = 17 (16 to 218 records over in the others, worst 4,875
       against 3,264), 0 of 4 at d = 15 (211 to 309 over, worst 5,878
       against 2,880), 3 of 4 at d = 5 (7 over in one, worst 1,040
       against 960). Largest backlog 89 rounds (known issue 2)
     - ``make sustain-long``
   * - Overrun at d = w = 17, random classes, on a bank that drops
       nothing with TREADY high: TREADY low for 256 rounds, then high,
       10,000 rounds
     - an instance driven into overrun comes back out
     - 133 rounds dropped in the hold and 215 after it, the last at round
       1,221, none in the last third, backlog 46 rounds at the end. The
       same bank with TREADY high drops nothing (``recovery_steady_d17``)
     - ``make sustain-long`` (``overrun_recovery_d17``)
   * - Four banks at ``w = d`` for every odd d from 3 to 17, random
       spatial and time classes, 0.3 %, 2,000 rounds
     - no overrun, no record over one window
     - 0 rounds dropped and every record bit-exact. Banks passing: 4 of
       4 at d = 3, 5, 9, 11 and 13, 3 of 4 at 7 (7 records over, worst
       1,482 against 1,344) and at 15 (43 over, worst 3,422 against
       2,880), 2 of 4 at 17 (58 and 112 over, worst 3,927 against 3,264).
       ``w = d - 1`` is rejected with SUSTAIN and not run
     - ``make sustain-sweep``
   * - Commit latency at d = 17, 0.1 %, 99.9th percentile, reset default
       bank (every weight class 0)
     - 600 cycles
     - 576 cycles over 10,196 windows (mean 397.8, max 646). Median and
       99.9th percentile of the parts: until dispatch 22 and 30, growth
       118 and 253, peeling 120 and 214, record output after the last
       peel 136 and 181
     - ``make latency``
   * - Logical failure rate per round at 0.3 %, reference model
     - falls from d = 5 to 9 to 13
     - d = 5: 1.34e-4 (134 failures in 1.0e6 rounds, 95 % interval
       1.12e-4 to 1.59e-4), d = 9: 5.24e-7 (22 in 4.2e7, 3.28e-7 to
       7.93e-7), d = 13: 3.21e-8 (1 in 3.12e7, 8.1e-10 to 1.79e-7). Falls
       from 5 to 9 and from 9 to 13 at 95 % confidence
     - ``make accuracy-long``
   * - RTL against the model at d = 9, 13 and 17, 0.3 %
     - bit-exact
     - 540, 780 and 2,040 records bit-exact, none dropped, no logical
       failure in 15, 15 and 30 readouts. The short model run of the same
       target shows the fall from d = 5 to 9 (1.07e-4 and 1.33e-6 per
       round) but not from 9 to 13 (no failure in 4.0e6 rounds), which
       needs the longer run of ``make accuracy-long``
     - ``make accuracy``
   * - 200 random reconfigurations at d = 3 and 5
     - no lost, duplicated or misordered record, stall at most one window
     - none lost in 3,211 records, none over the stall bound, worst 457
       cycles against 576
     - ``reconfig_d5`` of ``make reconfig``
   * - 200 random reconfigurations at ``MAX_DISTANCE`` 17, every odd d
     - the same
     - none lost in 3,795 records, every reason code drawn, 9 records
       over the stall bound, all in epochs of d = 15 (known issue 2),
       worst 3,196 cycles against 2,880, so ``make reconfig`` fails
     - ``reconfig_d17`` of ``make reconfig``

3 Verification
--------------

The regression, coverage, mutant and proof figures and the wall time of
``.ci/run`` are listed below, with the runs from random start state and on
the SRAM macro models.

.. list-table:: Verification
   :header-rows: 1
   :widths: 30 22 26 22

   * - Figure
     - Target
     - Measured
     - Make target
   * - Unit and top-level tests
     - all pass
     - 163 passed, 0 failed, ``d5_sustain_classes_d5`` listed as a known
       failure (known issue 2) and ``uf_hint_rate_d17`` within the root
       table bench (known issue 4), in 27 minutes with four slots in the
       eight-core ``.ci/run``, on a machine shared with other runs
     - ``make test``
   * - Line and branch coverage of the shipped files
     - 90 %, every cover point hit
     - 96.4 % of lines and 97.6 % of branches in total, 69 of 69 cover
       points hit, one of them a bench point of the root table bench
       (test plan section 4). Three files are below 90 %:
       ``cq_ingress_events`` (39.3 % of lines, 64.2 % of branches),
       ``cq_cfg_bank`` (82.1 % of lines) and ``cq_peel_tree`` (85.0 % of
       branches). The macro branch of the RAM wrappers is not counted,
       because the d17 macro build wrote no point of ``rtl/common``.
     - ``make coverage``
   * - Mutants killed
     - every row killed, at most two waived
     - 108 enabled rows in the eight-core ``.ci/run``: 92 killed, 14
       proved equivalent (eqy or a miter from reset), m93 and m115 waived
       (known issue 13). m15 is killed by ``toggle_fair`` in
       ``noisy_d5`` since the deeper growth lanes changed the timing. m25
       and m29 retired with their lines. 113 core-minutes with four
       copies
     - ``make mutants``
   * - Formal proofs (record order, epoch switch, root table, graph)
     - all pass
     - 22 of 22 tasks pass in the eight-core ``.ci/run`` (10 minutes, 12
       core-minutes, on a machine shared with other runs). The root table check from reset takes
       236 s and its cover 108 s of their 600 s limit, the forest check
       252 s and its cover 30 s of 1,200 s, on a machine shared with
       the full-size synthesis. The proofs of the root table
       are bounded or rest on a condition checked in simulation (known
       issues 5 and 24)
     - ``make formal``
   * - CPU time and wall time of ``.ci/run``
     - 180 core-minutes, two cores within 120 minutes, 30 minutes as the
       aim on eight cores
     - This revision on eight cores, shared with the full-size ``make
       sta``, ``make latency`` and ``make sustain-sweep``: 47 minutes and
       175 core-minutes (mutants 114, regression 47, formal 11.6, lint and
       elaboration 3.0). The RTL before the deeper lanes on eight cores
       with no other long job: 19 minutes and 149 core-minutes. An earlier run of the same RTL and tests
       (commit adaf4ab), shared with the full-size ``make sta``, ``make
       gate`` and ``make latency``, took 28 minutes and 154
       core-minutes. Release revision on eight cores
       with no other job: 14 minutes and 109 core-minutes (mutants 70 with four copies, regression 32 with
       four slots, formal 6.5, lint and elaboration 1.3). Earlier, on the
       same RTL and testbench: 19 minutes and 146 core-minutes on eight
       cores, and pinned to two cores while a layout ran on three others
       64 minutes and 126 core-minutes (mutants 81, regression 37, formal
       7, lint and elaboration 1.5), with ``make formal`` run alone first.
       Every run on a clean clone with an empty HOME, all six targets
       passed
     - ``bash .ci/run``, ``taskset -c 0,1 bash .ci/run``
   * - Random start state at full size
     - records bit-exact from the first round after reset
     - ``random_start_d17`` passes, three power-ons from random RAM and
       register contents, 80 records each. ``make test`` runs every
       top-level test from the start seed 7 (``+verilator+seed+7`` in
       ``RUN_FLAGS`` of ``dv/Makefile``). Runs of the top-level tests
       from the start seeds 1001, 2002 and 3003, made outside any make
       target on the revision before the units were split, also passed.
       Such a run from start seed 1001 is made by ``make test
       RUN_FLAGS="+verilator+rand+reset+2 +verilator+seed+1001"``, and
       the other two alike
     - ``make test``
   * - RAM wrappers on the SRAM macro models
     - every shape of both builds matches a plain array
     - 26 shapes of the two builds and 2 more, 20,000 cycles on three
       seeds each, no error; every full-size test of the regression runs
       with every wrapper built from macro models
     - ``make test`` (``dv/unit/common``)

The proofs, the root table bench and the mutant rows of the changes since
release 1.0 (root hints, RAM wrappers, port levels in reset and dropped
runs) were first run on their own, with the figures below. The mutant run was ``make mutants MUTANT_JOBS=2 MUTANT_IDS="m72 m73 m74 m75
m99 m108 m109 m110 m111 m112 m113 m114 m115 m116 m117 m118 m119"``, which
also ran again the rows m72 to m75 and m99 whose neighbouring lines the
hints changed. m97, the other such row, was run alone by ``make mutants
MUTANT_JOBS=2 MUTANT_IDS=m97`` and killed again by
``engine_release_floor`` (229 s, 6.5 core-minutes).

.. list-table:: Revision with root hints
   :header-rows: 1
   :widths: 30 22 26 22

   * - Figure
     - Target
     - Measured
     - Make target
   * - Formal proofs
     - all pass
     - First run: 21 of 22 tasks pass, ``uf_acyclic_forest`` bmc fails at
       step 8 with hints free over the whole table. With hints in the tree
       of ``a``, as the root table rules allow, it passes at depth 10 in
       112 s and its cover reaches step 7 in 24 s. ``uf_acyclic_reset`` bmc
       passes at depth 29 in 280 s. Runtimes in Formal Proofs, section 2
     - ``make formal``, ``make -C formal uf_acyclic_forest``
   * - Root table bench with ``answered_in_time`` and the defect bit of
       hinted responses compared
     - all pass
     - 41 passed, 0 failed, ``uf_hint_rate_d17`` a known failure (known
       issue 4)
     - ``make -C dv/unit/uf test``
   * - Mutant rows m108 to m119 of the changes, m29 retired
     - every row killed or proved, at most two waived in the table
     - m108, m109, m111 to m114 and m116 to m118 killed, m110 and m119
       proved by miters, m115 waived (known issue 13). m72 to m75 and m99
       killed again. 17 rows, 34.4 core-minutes in 707 s with two copies.
       The table holds 83 rows to kill, 14 equivalent and 2 waived, and
       only the rows above ran in this run
     - ``make mutants``
   * - ``desc_words_full_d3``
     - passes
     - passes as the control run of the mutant run, 12 s
     - ``make mutants``


4 Engine
--------

The decode cycles, the growth profile and the request rates of the engine
are listed below.

.. list-table:: Engine
   :header-rows: 1
   :widths: 30 22 26 22

   * - Figure
     - Target
     - Measured
     - Make target
   * - Engine cycles per decode at d = 17, w = 17, 200 windows each
     - decode of a window within 1,632 cycles at 0.3 %
     - 0.1 %: mean 203.0, worst 369 (growth 102.7, peeling 100.3 on
       average); 0.3 %: mean 492.6, worst 731 (growth 258.0, peeling
       234.6)
     - ``make test`` (``dv/unit/engine``)
   * - Same with random weight classes, w = d
     - within ``96*d`` cycles on average
     - mean and longest decode: d = 9: 330.7 and 794 over 200 windows,
       d = 11: 437.3 and 827 over 100, d = 13: 685.3 and 1,314 over 100,
       d = 15: 900.9 and 1,660 over 50, d = 17: 1,412.9 and 2,179 over 50
       against 1,632. Every distance in interface section 5.6
     - ``make sustain``
   * - Growth profile at d = 17, w = 17
     - none
     - table below
     - ``make profile``
   * - Root table requests per cycle, four lanes and peel offering in
       every cycle
     - 4
     - hinted growth finds on a forest of random clusters at d = 17, 15 %
       of the hints stale: 2.73 finds per cycle (``uf_hint_rate_d17``,
       known issue 4), 2.44 with half of the hints stale, 1.96 beside
       peel finds, 1.61 with unions and boundary requests mixed in.
       Without hints, on the revision that built the walker pool: finds
       1.81, unions 0.94, defects 0.99
     - ``make test`` (``dv/unit/uf``)
   * - Support-table edge updates in the engine tests
     - none (the four lanes can send 4 per cycle)
     - 3.21 per pass cycle, 2.59 per cycle with a read (every test of the
       full build)
     - ``make -C dv/unit/engine test``, every engine test in one process
   * - Memory sweeps after reset at ``MAX_DISTANCE`` 17
     - a stream started in the first cycle after reset loses no round
     - support table 1,230 cycles, root table 613 cycles;
       ``start_after_reset_d17`` passes
     - ``make test``
   * - First decode after reset at d = 17, w = 17, three defects
     - done within 1,230 cycles of reset plus its decode time when repeated
     - done 1,371 cycles after reset against 1,371, which the bound
       allows (758 cycles from the offer at cycle 613, 141 when
       repeated)
     - ``make test`` (``dv/unit/engine``)

The growth profile of ``make profile`` is listed below, over 2,000 windows
at 0.1 % and 500 windows for each of the other two conditions, every weight
class 0 unless named, with every decode checked against the model. Pass 1
runs beside the defect load, so the load row holds pass 1 up to its last
defect and the passes row counts the passes after it. The first fence row
holds the rest of pass 1 and its fence, and the fence state row the fences
of the later passes. There is no drain state.

.. list-table:: Growth profile per decode at d = 17, w = 17 (make profile)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - 0.1 %
     - 0.3 %
     - 0.3 %, random classes
   * - decode cycles, mean
     - 202.5
     - 501.8
     - 1,402.9
   * - decode cycles, 99.9th percentile
     - 375
     - 835
     - 3,190
   * - growth steps ``G``, mean
     - 1.7
     - 2.0
     - 6.3
   * - passes after pass 1, mean
     - 1.7
     - 2.0
     - 6.3
   * - defect load with pass 1, cycles
     - 27.9
     - 105.5
     - 105.7
   * - first fence after the load, cycles
     - 33.8
     - 47.1
     - 46.9
   * - pass, popping, cycles
     - 10.2
     - 66.5
     - 648.2
   * - pass, after the last pop, cycles
     - 7.0
     - 12.2
     - 62.5
   * - fence state, cycles
     - 22.0
     - 30.6
     - 154.4
   * - cycles in which a lane has a find in the root table, whether
       or not the lane is held by it
     - 25.1
     - 86.9
     - 734.3
   * - commit layers already final when the last tree ends
     - 11.8 of 17
     - 14.3 of 17
     - 11.1 of 17

5 Synthesis and Timing
----------------------

The timing before placement and the cell counts are listed below.
``syn/README.rst`` gives the synthesis settings and the figures of each
unit.

.. list-table:: Synthesis and timing
   :header-rows: 1
   :widths: 30 22 26 22

   * - Figure
     - Target
     - Measured
     - Make target
   * - Worst setup slack at 96 MHz before placement, slow and fast
       corners
     - positive, 20 % slack on SRAM paths
     - Full size, RTL of f691ffc: 2.139 ns and 4.111 ns, no failing
       endpoint, SRAM paths 2.790 ns from a macro and 9.188 ns to one at
       the slow corner (7.606 and 9.866 ns fast). The worst path runs in
       ``cq_uf`` of graph Z from the table head into the assignment
       register of an entry, with 44 cells of logic. ``MAX_DISTANCE`` 5, RTL of commit
       c24a17d: 2.665 ns and 4.108 ns, SRAM paths 4.943 ns from a macro
       and 9.246 ns to one
     - ``make sta FLOW_VARIANT=units``, ``make sta CQ_DISTANCE=5
       FLOW_VARIANT=d5``
   * - Worst hold slack before placement, slow and fast corners
     - not negative
     - Full size: -0.666 ns and -0.239 ns, 11,667 and 11,627 failing
       endpoints, every one an SRAM macro input, so ``make sta`` fails
       (known issue 32). ``MAX_DISTANCE`` 5: -0.666 and -0.239 ns, 1,221
       failing endpoints at each corner, all macro inputs
     - ``make sta FLOW_VARIANT=units``, ``make sta CQ_DISTANCE=5
       FLOW_VARIANT=d5``
   * - Paths from an input port to an output port
     - none
     - none at ``MAX_DISTANCE`` 5 and none at full size, in the timing
       runs of the row above
     - ``make sta``
   * - Size at full size
     - none
     - RTL of f691ffc: 1,892,024 cells as synthesized, 1,160,923
       without synthesis buffers, 1,334,058 after fanout buffering, 18.16
       mm2 of standard cells and 40.58 mm2 of SRAM macros, 48 minutes of
       synthesis and 42 of timing on two cores of a shared machine. One
       root table with the walker pool alone, on an earlier RTL: 226,058
       generic cells and 18,201 flops (known issue 4). One growth unit
       with lane buffers of eight, on an earlier RTL: 67,917 generic cells
       and 23,127 flops, not measured with the buffers of 16. ``syn/README.rst`` section 3.1
       gives each unit of the release
     - ``make sta FLOW_VARIANT=units``, ``make unit-size TOP=cq_uf``,
       ``make unit-size TOP=cq_grow``

6 Layout and Gate Level
-----------------------

The layout of the reduced build and the checks of its netlist are listed
below.

.. list-table:: Layout and gate level
   :header-rows: 1
   :widths: 30 22 26 22

   * - Figure
     - Target
     - Measured
     - Make target
   * - Layout at 96 MHz, ``MAX_DISTANCE`` 5, unit by unit
     - every net routed, no router DRC violation, no negative setup or
       hold slack at the slow and fast corners
     - On this revision ``cq_cfg``, ``cq_window`` and ``cq_frame`` pass
       (WNS 1.355, 2.385 and 2.446 ns slow, 3.061, 3.464 and 3.468 ns
       fast, worst hold 0.196, 0.187 and 0.153 ns, no DRC violation). With
       the ports gated by ``rst_n``, ``cq_egress`` passes (WNS 3.461 ns
       slow, 3.903 ns fast, worst hold 0.196 ns), and ``cq_ingress`` fails with -0.131 ns of
       setup slack slow and -0.148 and -0.101 ns of hold slack, no DRC
       violation (known issue 7). On the release, ``cq_status``,
       ``cq_graph`` and ``cq_peel`` passed (WNS 1.058, 2.464 and 1.685 ns
       slow, worst hold 0.193, 0.189 and 0.172 ns). ``cq_grow`` and ``cq_uf`` are not
       laid out. In their second runs on the release detailed routing of
       ``cq_grow`` ended with no violation but setup and hold failed after
       global routing (-1.86 and -0.49 ns), and ``cq_uf`` left 80,005
       violations after two iterations. Revisions and run times are given
       in ``syn/README.rst`` sections 4.2 and 4.3
     - ``make pnr UNIT=<name>``
   * - Gate-level checks of the reduced-build netlist
     - control outputs known after reset, one top-level test passes
     - On the netlist of this revision, which ``make gate`` synthesized
       again from its sources, all three checks pass. ``gate_elab``:
       seven tests pass, compile 202 s. ``gate_reset``: every control
       output known for 3,000 cycles after reset, compile 85 s, run 638 s.
       ``gate_d3``: 326 records bit-exact with the model over 19,587
       cycles with backpressure, compile 1,836 s, run 8 s, on a machine
       shared with other runs. On the release
       netlist the target needed about 8 GB of free memory, with peaks of
       7.3 GB in the flattening, 7.0 GB in the Verilator conversion and
       7.6 GB in the Icarus run of ``gate_reset``. The peaks were not
       measured again (known issue 8 gives the front-end fault that
       ``gate_elab`` guards)
     - ``make gate``
