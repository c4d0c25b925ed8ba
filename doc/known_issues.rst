..
   ============================================================================
   known_issues.rst  Missed targets and known weaknesses
   ============================================================================

Chandalar-QEC Known Issues
==========================

Every missed target, unbuilt feature and known weakness of this revision is
listed here under a fixed number, by which the other documents cite it.
In RTL simulation and on the netlist of the reduced build the records stay
bit-exact with the model, and records of dropped rounds are flagged. Issues
5, 8, 10, 11, 13, 18 and 24 are weaknesses that could give a wrong record or
a hang in cases that no test has shown. Numbers of closed issues are not
reused. A test that fails because of an issue is named in
``dv/tests/known_failures.txt`` and is reported by ``make test`` without
failing it.

The issues are summarized in the table below.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 6 44 22 28

   * - No.
     - Issue
     - Kind
     - Effect on records
   * - 2
     - Stall bound missed with random weight classes at d = 15 and 17
       and in one bank each at d = 5 and 7 (``make sustain-long``, ``make
       sustain-top``, ``make sustain-sweep``, ``make reconfig``, ``make
       throughput``)
     - missed target
     - late records
   * - 3
     - Sustained window range limited to ``w >= d``
     - feature limited
     - none
   * - 4
     - Root table below 3.6 hinted finds per cycle and above 100,000 cells
     - missed target and aim
     - none
   * - 5
     - Root table acyclicity bounded, or unbounded under a simulated
       condition
     - proof incomplete
     - possible hang
   * - 7
     - ``cq_grow`` and ``cq_uf`` not laid out, ``cq_ingress`` with
       negative hold slack
     - sign-off missed
     - none
   * - 8
     - A slang fault in the typing of selects, guarded by a check of
       ``make lint`` and by ``make gate``
     - tool fault
     - wrong corrections on the netlist if the construct returns
   * - 10
     - SRAM macro models written from datasheets, write beside a read
       assumed
     - assumption
     - possible wrong record
   * - 11
     - Peel tree ranges rely on the reported cluster size
     - weakness
     - possible wrong record, after another fault
   * - 13
     - Two mutants waived, one on a partial proof and one on reasoning
     - proof incomplete
     - none
   * - 14
     - One start seed in the regression
     - verification scope
     - none
   * - 15
     - Four RAM wrappers under half of their macros
     - area
     - none
   * - 16
     - Possible wait of a record for its round
     - weakness
     - a bounded wait
   * - 17
     - Split of ``cq_grow`` not proved equivalent
     - proof incomplete
     - none
   * - 18
     - Forward-referenced port connections unchecked
     - tool fault
     - possible wrong netlist
   * - 19
     - Engine bench parts draw other bank and ready streams
     - testbench
     - none
   * - 20
     - Fusion events followed by count only
     - checker strength
     - none
   * - 24
     - Walker offer of the root table checked in simulation only
     - proof incomplete
     - possible hang
   * - 29
     - RAM wrapper lines outside the mutant table
     - verification scope
     - none
   * - 30
     - Three files below 90 % coverage, macro branch of the RAM wrappers
       not counted
     - verification scope
     - none
   * - 32
     - ``make sta`` fails on hold at SRAM macro inputs before layout
     - sign-off check
     - none
   * - 33
     - Logical failure rate with a shedding pool not measured, and no
       test with a final-readout round in a shed run
     - verification scope
     - none known

2 Output stall with random weight classes
-----------------------------------------

With random weight classes at one round per 96 cycles and 0.3 %
phenomenological noise the decoder drops no round in the runs below, and an
instance driven into overrun comes back out, but records can still wait
longer than one window at d = 5, 15 and 17. Every record of every run was
bit-exact with the model. ``make sustain-long`` runs each bank below for
10,000 rounds at full size, or 1,000 rounds on the reduced build at d = 5.
Its figures, on the RTL with deeper growth lanes and pool shedding (commit
f691ffc), are listed below.

.. list-table:: Long runs with random weight classes (``make sustain-long``)
   :header-rows: 1
   :widths: 26 12 20 22 20

   * - Bank
     - Dropped rounds
     - Records over the bound
     - Worst stall against the bound
     - Largest backlog in rounds
   * - d = 17, bank 0
     - 0
     - 218
     - 4,743 against 3,264
     - 79
   * - d = 17, bank 1
     - 0
     - 194
     - 4,875 against 3,264
     - 79
   * - d = 17, bank 2
     - 0
     - 179
     - 4,293 against 3,264
     - 75
   * - d = 17, bank 3
     - 0
     - 24
     - 3,910 against 3,264
     - 72
   * - d = 17, bank 4
     - 0
     - 0
     - 3,016 against 3,264
     - 61
   * - d = 17, bank 5
     - 0
     - 16
     - 3,342 against 3,264
     - 64
   * - d = 15, time class 0, bank 0
     - 0
     - 211
     - 4,131 against 2,880
     - 71
   * - d = 15, time class 0, bank 1
     - 0
     - 239
     - 4,872 against 2,880
     - 79
   * - d = 15, time class 0, bank 2
     - 0
     - 225
     - 5,025 against 2,880
     - 78
   * - d = 15, time class 0, bank 3
     - 0
     - 309
     - 5,878 against 2,880
     - 89
   * - d = 5, reduced build, bank 0
     - 0
     - 7 of 1,000
     - 1,040 against 960
     - 20
   * - d = 5, reduced build, banks 1 to 3
     - 0
     - 0
     - 799 against 960
     - 18

``overrun_recovery_d17`` holds TREADY low for 256 rounds at d = w = 17 with
random classes, on a bank that drops nothing with TREADY high
(``recovery_steady_d17``, largest backlog 58 rounds). It drops 133 rounds
in the hold and 215 after it, in 6 runs, the last at round 1,221, and none
in the last third, so it passes. Its largest backlog is 300 rounds and its
backlog at the end 46 against the limit of 68.

The shorter runs on the same RTL are listed below. None of them drops a
round, and every record is bit-exact.

.. list-table:: Shorter runs with random weight classes
   :header-rows: 1
   :widths: 34 16 50

   * - Run
     - Banks passing
     - Records over the bound, worst stall
   * - ``make sustain-top``, d = w = 17, spatial and time classes
       random, 2,400 rounds
     - 3 of 4
     - bank 1: 28 of 2,400, worst 3,827 against 3,264
   * - ``make sustain-top``, d = w = 15, spatial and time classes
       random
     - 4 of 4
     - none, worst 2,509 against 2,880
   * - ``make sustain-top``, d = w = 15, spatial classes random, time
       classes 0
     - 1 of 4
     - 15 to 223 of 2,400 in three banks, worst 4,508 against 2,880
   * - ``make sustain-sweep``, four banks at ``w = d`` for every odd
       d, 2,000 rounds
     - 28 of 32
     - every bank passes at d = 3, 5, 9, 11 and 13. d = 7 bank 1: 7,
       worst 1,482 against 1,344. d = 15 bank 2: 43, worst 3,422 against
       2,880. d = 17 banks 1 and 2: 112 and 58, worst 3,927 against
       3,264
   * - ``reconfig_d17`` of ``make reconfig``, 200 activations
     - fails
     - 9 of 3,795 records, all in an epoch of d = 15, worst 3,196
       against 2,880. ``reconfig_d5`` and ``window_sweep_d5`` pass

The second run of ``make throughput`` (bank 0 of ``sustain_classes_d17``)
passes, with a worst stall of 3,028 against 3,264 cycles.

The engine sets these figures. In the random-class run of ``make profile``
(500 windows at d = w = 17) a graph decodes a window in 1,264.2 cycles on
average against the 1,632 cycles of 17 rounds, but the 99.9th percentile
is 2,691 cycles, and the records behind a slow decode wait for it. An
instrumented copy of the engine bench showed what makes a decode slow. The
slowest 1 % run 10.8 growth steps against 6.3 on average, and about 80 %
of their boundary FIFO pops are vertices of clusters that no longer grow,
which every pass pops again and pushes back. Popping runs at about 1.4
vertices per cycle, bound by the latency of each vertex rather than by the
edge tokens, and each pass costs about 24 cycles at its fence. The fusion
store did not overflow in 1,000 decodes at d = 17 or 6,000 at d = 5, so
the recovery scan plays no part. A copy with 16 peel tree slots decoded in
1,406.4 cycles on average with the lane buffers of eight, no faster. Growth
that keeps the vertices of inactive clusters out of the passes until a
union joins their cluster to an active one would save, by a fit over the
passes of that copy, up to about 380 cycles in the mean and 1,060 in the
slowest 1 %. It changes the take limit, the scan range and the checks of
the pass, and it is not built.

A copy of the window queue whose offset past the older windows drops one
cycle before the loaded count, at the release of the oldest window, passes
every top-level test, ``window_release_offset_d5`` included. Only the
assertions ``ring_read_loaded`` and ``ring_read_live`` would catch a read
of a slice still in flight (design review finding 86).

3 Sustained window range
------------------------

Validation admits only windows of at least the distance
(``SUSTAIN_WINDOW_MIN``, interface section 5.6). A window below the
distance cannot be armed through the ports, so no top-level figure exists
for it. ``make sustain``, which times one graph alone in the engine
testbench, left no room below the distance at d = 15 and 17, and a sample
of one graph does not bound the top level, which decodes both. With random
weight classes even ``w = d`` misses the stall bound at d = 15 and 17, as
given in section 2.

4 Root table rate and size
--------------------------

The root table accepts a request on every port in a cycle, but each link a
find follows costs four cycles, and defects, unions and boundary requests
commit one per cycle. With every lane port offering hinted growth finds in
every cycle on a forest of random clusters, 15 % of them with a stale hint,
the table runs at 2.73 finds per cycle at d = 17 against 3.6
(``uf_hint_rate_d17`` of the uf bench, listed in
``dv/tests/known_failures.txt``). With half of the hints stale it runs at
2.44, with unions and boundary requests mixed in at U/F 0.115 at 1.61
finds per cycle, and beside peel finds at 1.96. Without hints, finds run at
1.81 per cycle.

The rate is set by the entries in flight. A hinted find on a live root
holds its entry for 6 cycles from acceptance to commit, the ports close
above 27 of the 32 entries, and in-order commit lets a late find hold every
entry behind it. A copy with 64 entries reached 3.56 finds per cycle, and
one with eight hand-off ports instead of four stayed at 2.73. Neither is
built, because the rate of the table does not set the decode time at
d = 17 with random weight classes. On copies with 64 entries or with 32
walkers, the random-class run of ``make profile`` (500 windows) gave the
same decodes as the revision with lane rings and collectors of eight,
1,402.9 cycles in the mean and 3,190 at most, for 42 % and 20 % more cells
in the root table. In that run the
table holds 9.1 entries on average and is above 27 entries in 0.9 % of the
growth cycles. In the cycles in which a pass still pops, the vertex
dispatch of a lane is held in 41.5 % by a full result collector or group
buffer and in 14.1 % by the credit of its lane ring, while its finds are
answered in 8.8 cycles on average from acceptance to commit. The table is
left as built, and the offer of walkers in the acceptance cycle was not
taken because it puts acceptance on the assignment and bank path.

One root table counts 226,058 generic cells at full size (``make
unit-size TOP=cq_uf``), 221,835 before the hint fields were stored in the
request table, against 100,000 aimed for. The pool stays at 24 walkers,
because no smaller pool has been shown by ``make profile`` to keep the
decode length. The only sizing counted below 100,000 cells, 12 walkers and
16 entries (91,170 cells on an older revision), decoded longer in every
condition of ``make profile``, 1,905.8 against 1,809.5 cycles in the mean
with random weight classes and 4,588 against 4,211 at the 99.9th
percentile. A pool of 16 walkers raised every mean as well. In the
full-size synthesis of the revision before the hints, one root table maps
to 271,082 cells without synthesis buffers, its SRAM macros included (graph
X, ``make sta FLOW_VARIANT=units``, ``syn/README.rst`` section 3.1).

5 Bounded root table proofs
---------------------------

The root table proofs of the whole unit are bounded (depths 29 and 10). They
drive lane 0 and the peel port from reset and lane 0 alone from a forest, on
the 16-entry table and 8-walker pool of the reduced build. Request order,
one response per request and the union-by-size rule are proved unbounded
with all five ports driven and the walker pool, the operand sides and the
banks abstract (``uf_serial``). Acyclicity is proved unbounded for any
request sequence on the condition that the requests at the head of the table
see current table words (``head_side_current``), and that condition is
checked in simulation only, because neither a bounded proof of it with two
lanes nor an unbounded proof with the sides kept finished in time. The
32-entry table and path-halving writes beyond the bounds are checked in
simulation only. An abstract proof of the links does not check the content
of responses, so a stale-root lock removed in a copy of the design still
passes it. Hints on lane 0 are limited to vertices of the tree of ``a``,
as the root table rules allow, so a sender that breaks the rule is caught
only by ``hint_in_tree_of_operand`` in simulation.

The cover tasks of both checks run on btormc. In the ``.ci/run`` of this
revision pinned to two cores (``doc/results.rst`` section 1) they took 45 s
(from reset) and 18 s (from a forest). With smtbmc the cover from reset
reached its cover point in step 27 and then spent minutes writing the trace
files that SymbiYosys always writes for a reached cover, so it ran out of
its 600 s limit in an earlier ``.ci/run`` pinned to two cores. The bmc
tasks stay on smtbmc and took 413 s of 600 s (from reset) and 495 s of
1,200 s (from a forest) in that earlier run, with every target started at
once on a busy machine. ``.ci/run`` now runs the proofs alone first on
fewer than four cores, and in the two-core run of this revision the two
bmc tasks then took 85 s and 100 s. The check from reset still has the
least room of all tasks on a slow or busy machine.

7 Layout of cq_grow and cq_uf
-----------------------------

Layout passes for ``cq_cfg``, ``cq_window`` and ``cq_frame`` on this
revision, for ``cq_egress`` with the ports gated by ``rst_n``, and for
``cq_status``, ``cq_graph`` and ``cq_peel`` of the reduced build on earlier
revisions (``make pnr UNIT=<name>``, ``syn/README.rst`` section 4).
``cq_ingress`` with pool shedding (commit f691ffc) meets setup with
0.242 ns of slack at the slow corner but ends with -0.107 and -0.051 ns of
hold slack at the slow and fast corners, with no router violation (10,893
cells, 24 minutes on three threads). The layout before shedding ended with
-0.131 ns of setup slack, on a path from ``s_axis_tuser`` to the claim
output that runs through the unit from port to port, and -0.148 and
-0.101 ns of hold slack. It skips the timing repair of global routing, as
described below. ``cq_grow`` and ``cq_uf``, each about 167,000 cells at
``MAX_DISTANCE`` 5, are not laid out, so ``make pnr`` fails. Each had two
runs on an earlier revision, and neither layout reached the final report.
``cq_grow`` gained the deeper lane buffers in this revision and was not
run again. The layout check now also reads the SRAM access
slack of each unit, which the reports of the units laid out on earlier
revisions do not hold, so their rows stand until each is laid out again.

The best figures are those of the second runs, on a 30 % core at a
placement density of 0.40 with 15 % of each routing layer kept free in
global routing (``syn/README.rst`` section 4.3). ``cq_uf`` ended global
routing with -0.08 ns of setup slack at the slow corner and 0.20 ns of
hold slack, and left 127,815 and then 80,005 violations after the first two
iterations of detailed routing (59 and 46 minutes on three threads).
``cq_grow``, which skips the timing repair of global routing because it
stops there with GRT-0183, ended global routing with -1.86 ns of setup
slack and -0.49 ns of hold slack. Its detailed routing ended with no
violation after six iterations (106 minutes on two threads), and 10 nets
still had antenna violations when the run was stopped in the second round
of antenna repair. Most routing violations are Metal2 shorts and spacing
violations at low global routing use, so the cell pins are too dense for
the router in the first iterations. ``cq_uf`` would need hours more of
routing, and ``cq_grow`` fails setup and hold after global routing. The
setup paths carry long buffer and delay chains from the timing repair,
including the hold padding of every unit input, whose minimum delay of
0.52 ns lies far below the clock tree delay of about 2.1 ns.

``cq_ingress`` and ``cq_grow`` skip the timing repair of global routing,
because that repair stops with the router error GRT-0183 (heap underflow
during 3D maze routing) in the installed OpenROAD. Each unit is timed with
the port budgets of the whole block (3.12 ns of input and output delay),
which is pessimistic for a path that runs through a unit from port to
port.

8 Front-end select typing
-------------------------

The slang front end of synthesis gives a bit-select or part-select of a
variable declared with a signed typedef a signed type, where the language
makes it unsigned. Verilator follows the language rule, so no RTL
simulation can show such a fault. In ``cq_graph_query`` the fault
sign-extended the row parity ``other_i[0]``, which gave every spatial
neighbour in an odd row a k index one too low, and read row 4 in
``qubit_r[2:0]`` as -4, which gave the edges of qubit row 4 the index of
another qubit. On that netlist ``gate_d3`` stopped at the first record of
graph X (the model sets the correction bit of qubit (1,1), the netlist
that of qubit (1,0)), and seven short d = 3 and d = 5 tests with syndrome
traffic failed in the same way on the slang elaboration, each with a
correction moved to another edge of the same defect or lost.

The two variables are declared with plain signed types. The ``gate_elab``
check of ``make gate`` runs the seven tests on the design as slang
elaborates it and passes. On the netlist of this revision the three checks
of ``make gate`` pass, ``gate_d3`` with 326 records bit-exact with the
model.

``make lint``, and so ``.ci/run``, ends with the select check (``make
select-check``). It elaborates both shipped builds with the slang 11.0
command-line tool as synthesis reads them (``SYNTHESIS`` defined, the macro
branch of the RAM wrappers, the macros as unknown modules) and fails on
every bit-select, part-select or element select whose signedness in
slang's JSON syntax tree differs from the language rule. On a copy of the
RTL with the two variables of ``cq_graph_query`` declared with the signed
typedef again it reports both selects in both builds. On this revision it
finds none in 11,278 selects of the full-size build and 5,261 of the
reduced build.

The check does not cover the following:

* a wrong width or value of a select whose signedness is right, and wrong
  typing of any other kind of expression
* the lowering of the syntax tree by ``read_slang`` in Yosys, which only
  ``gate_elab`` and the netlist checks of ``make gate`` exercise
* the element of a packed array of a named type when the array type is
  itself named, whose element type is taken from the select, because the
  JSON output gives the array in builtin words
* code outside the synthesized builds (the ``VERILATOR`` branches, the
  checkers and the testbenches)

10 SRAM macro models
--------------------

The SRAM macro models in ``dv/sram`` are written from the macro datasheets,
not taken from the PDK, because the PDK models return the old word beside a
write of the same address where the datasheet leaves it undefined. A
difference between the models and the macros would go unseen, also at gate
level. The wrappers rely on a macro write completing beside a read of
another address of the same macro, as the models do. A write that failed
beside such a read would leave a wrong word in the RAM.

11 Peel tree ranges
-------------------

A cluster tree in ``cq_peel`` ends with its breadth-first search, but the
cluster size that the root table reports still reserves the visit range of
the tree. A size that is too small would let the tree write into the range
of the next one. Only the assertions of the checker catch such a size, and a
size that is too large leaves unused indices.

13 Waived mutant
----------------

Two mutants, m93 and m115, are waived, which is the most that the target
allows. m93 keeps the mark of ``cq_grow`` that a vertex was pushed in the step set
across the last response of the step. The mutant differs from the design
only in a step of active clusters that pushes no vertex, and no decode can
reach that case. From every vertex a path of edges leads to a boundary
edge, so a cluster whose edges are all full has a full boundary edge and is
not active (``graph_boundary``, Formal Proofs, section 3.5). Every active
cluster therefore holds a vertex with an open edge, which is in the
boundary FIFO of the step and is pushed back as a survivor of the pass or
as a joined vertex. This last link rests on the growth checks and the
engine testbench, not on a proof, and ``active_step_pushes`` in
``cq_grow_check`` asserts it in every simulation. No eqy proof of the row
is possible, because ``cq_grow`` with free root table and graph answers
reaches the case, for example with a graph answer that names no edge.

m115 reads the visited marks of ``cq_peel_marks`` in every cycle outside
reset, where the design reads them only for a check or a token. It presents
each read a cycle ahead as well, so the read checks of the RAM wrapper hold,
and it survives every test of the engine bench built at d = 5. The d = 17
engine bench was not run on it. By reading ``cq_peel_tree`` and
``cq_peel_schedule``, the visited bit is used only in the cycle that answers
a check or a token, whose read the mutant makes as the design does, so the
extra reads cost power only. No proof was made. A miter of
``cq_peel_marks`` alone cannot hold, because ``visited_hit`` differs in
cycles that answer no read, and no miter of ``cq_peel`` was built.

The reset-value rows m24, m48 and m92 and the rows m41, m67, m71 and m110
are proved equivalent by SymbiYosys miters of the original and the mutated
module from reset (k-induction, depths in ``dv/mutants/mutants.tsv``), and
m16, m60, m77, m86 and m87 by eqy. m60 writes one entry past an unpacked
array, which Verilator folds onto entry 0 without a warning, so the engine
bench fails on it and the row is proved instead. Rows whose lines were
removed by rewrites, and m17 and m57, which do not elaborate, are retired
and marked ``removed``.

14 Random start state
---------------------

Every Verilator build starts each word of every RAM, FIFO and unreset entry
array from a value of its own, under the start seed that each run prints as
``RAM start seed``. The regression still runs every top-level test from the
one seed of ``make test``, and ``random_start_d17`` adds two more start
states at full size, fixed by its test seed. The fills exist in Verilator
builds only.

15 Macro fill
-------------

Four RAM wrappers fill less than half of their macros at ``MAX_DISTANCE``
17: the round table of ``cq_frame`` (24 %), the time-edge support banks
(41 %) and the fusion store parts of ``cq_grow`` (47 %), as
``syn/README.rst`` section 3.2 gives them, and the ring of ``cq_window``
(27 %). The ring holds 68 words of 144 bits in five 256 x 32 macros, which
is the smallest area that the selection of ``cq_sram_pkg`` finds for it
(481,335 um2 per graph, against 263,105 for the five 64 x 32 macros of a
ring of 51 words). The synthesis of section 3.2 was not run again on it.

16 Round table read queue
-------------------------

``cq_frame`` reads the round of each record from its round table into a
queue of four entries ahead of the record head. A record released within
about four cycles of its commit waits for that read. No test has shown such
a wait. The latency runs include the round table, and the record output
part takes 136 cycles at the median and 181 at the 99.9th percentile
(``make latency``).

17 Equivalence of the cq_grow split
-----------------------------------

The split of ``cq_grow`` into step control and datapath is checked by
simulation only. Its eqy proof against the unsplit module did not finish,
while those of ``cq_ingress``, ``cq_peel_tree`` and ``cq_peel`` passed at
``MAX_DISTANCE`` 5. The eqy settings of ``dv/mutants/mutants.py`` can
black-box ``cq_sram_2p`` only where every RAM is 64 bits wide, because a
black box takes the default width, and its pdr fallback cannot take unpacked
register arrays.

18 Forward-referenced port connections
--------------------------------------

A port connection inside a generate block that names a signal declared later
in the module was elaborated by slang as a one-bit implicit net, while
Verilator resolved it to the later declaration. An unbounded proof attempt
found such a connection in a revision of the walker pool, which neither
``make lint`` nor the bounded root table proofs had reported. The design
declares every such signal ahead of its use, and no check of the build
enforces that. Neither slang 11.0 nor Verilator 5.052 has a warning or
option that reports it. In small cases with the connection inside a
generate loop or a nested generate block, both tools and Yosys
``read_slang`` resolved the name to the later declaration, so the fault was
not reproduced. Slang reports a use before declaration only outside a
generate block.

19 Engine testbench parts
-------------------------

The engine testbench parts (``+part``) draw the per-cycle bank and ready
stream of the bench from its start, so the directed and noise parts see
other bank selections and ready gaps than the same tests in one process.
``engine_reverse_held`` draws its ready stream from a seed of its own and
sees the same stream in both. Each part decodes the window of the
first-decode test after reset, so that its first test does not wait for the
sweeps after reset, and checks its records but not its cycle bound. The
decodes, toggles, carries and noise figures of every test are the same as in
one process.

20 Fusion event checks
----------------------

The request pass checks of ``cq_grow_check`` (architecture section 6.4)
follow every popped group to the finds of its vertices, but follow fusion
events only by a count of the events in flight. They check that events of
one pass only are in flight and that every union and boundary request
carries that pass, not the pass of each event on its own.

24 Walker offer checked in simulation only
------------------------------------------

The root table keeps the offer of free walkers, their ranks and their
count in registers (architecture section 7.3). That no walker is lost,
offered while busy or started twice, and that every given side gets
exactly one walker, is asserted in ``cq_uf_assign_check`` and checked in
every simulation that contains the root table. A proof on
``cq_uf_assign`` alone with a model of the walkers was not decided: abc pdr
reached a 600 s limit at ``MAX_DISTANCE`` 5, k-induction at depth 4 did not
finish its base case, and bounded checks took over a minute per step. The
bounded proofs of the whole unit (issue 5) include the offer registers from
reset. A lost walker would leave the pool one walker short until reset, and
a double start would be caught by the assertions in simulation only.

29 RAM Wrapper Lines outside the Mutant Table
---------------------------------------------

The mutant script draws lines of ``rtl/units`` only, so the read row
enables and the read-ahead checks that ``cq_sram_2p`` gained with the
macro-row reads have no row. Their callers in ``cq_grow_queue``,
``cq_grow_support``, ``cq_peel_marks`` and ``cq_peel_reverse`` are in the
pool, and m114 and m115 were drawn there. The benches of the mutant runs
use the behavioural branch of the wrapper, so a row on the macro branch
would need the RAM wrapper tests of ``dv/unit/common`` as its bench.

30 Coverage by File
-------------------

``make coverage`` counts every file of the shipped file lists and meets 90
% in total (96.0 % of lines and 97.5 % of branches), but three files stay
below 90 % on their own: ``cq_ingress_events`` (39.3 % of lines, 64.2 % of
branches, mostly the instance of the reduced build that no test fills),
``cq_cfg_bank`` (82.1 % of lines) and ``cq_peel_tree`` (85.0 % of
branches). The report prints them and does not fail on them. The d17
macro build of the coverage run writes no point of ``rtl/common``, so the
macro branch of the RAM wrappers is not counted. The likely cause, a scope
pattern of ``dv/coverage`` that also matches that folder, was not checked.

32 Hold at Macro Inputs before Layout
-------------------------------------

``make sta`` fails on negative hold slack at either corner, and before
layout every build with SRAM macros has it. The address, data and enable
pins of each macro are driven straight from registers, and with ideal
clocks and no hold repair the register delay is shorter than the hold time
of the macro. On the reduced build (``make sta CQ_DISTANCE=5
FLOW_VARIANT=d5``) the worst hold slack is -0.666 ns at the slow corner and
-0.239 ns at the fast corner, with 1,221 failing endpoints at each, all of
them macro inputs. The layout flow repairs hold after clock tree synthesis
and checks it again. Of the units with macros only ``cq_ingress`` has been
laid out, and it still ends with -0.148 and -0.101 ns of hold slack (known
issue 7). The check is kept strict, and ``make sta`` fails until the
netlist carries hold delay at the macro inputs.

33 Pool Shedding
----------------

After a repeated overrun the pool drops one run of rounds until half of it
is free (Interface Specification section 4.3). The stored round after such
a run holds every syndrome change of up to about 35 rounds, so its layer
carries many more defects than a layer without a hole, and a measurement
error just before the run gives a defect pair as far apart in time as the
run is long. The records stay bit-exact with the model and are flagged, but
the logical failure rate of rounds decoded across a shed run was not
measured. The rule that a final-readout round is dropped only when the pool
is full is asserted by ``drop_when_decided`` and
``drop_only_when_decided`` in every run, but no test brings a final-readout
round into a shed run, so that branch is not exercised.

