..
   ============================================================================
   test_plan.rst  Tests, cover points, targets and coverage
   ============================================================================

Test Plan
=========

Chandalar-QEC is verified against a transaction-level reference model that
was written from the interface and algorithm specifications. Every expected
value comes from that model or from the ground truth of the noise generator,
never from the design. The model decodes every window that the block
decodes, and the scoreboard compares every record bit for bit, checks round
order, uniqueness and epochs, and checks the cancellation rule of the
algorithm on every decode. Logical failure is judged only from the true
error after each final readout.

1 Testbenches
-------------

The testbenches are listed below. All of them are C++ Verilator benches
except the model self-test, which is plain C++, and those for the shared
blocks, the support table and the gate-level reset check.

.. list-table:: Testbenches
   :header-rows: 1
   :widths: 16 34 14 36

   * - Bench
     - Design under test
     - MAX_DISTANCE
     - Stimulus and checks
   * - ``dv/tb``
     - ``cq_top``
     - 5 and 17
     - AXI4-Stream and APB4 drivers with random backpressure, noise
       generator with ground truth, reference model and scoreboard
   * - ``dv/unit/engine``
     - ``cq_graph``, ``cq_uf``, ``cq_grow`` and ``cq_peel`` of both graphs
     - 17
     - defect streams of random and directed windows, corrections, carries
       and round release compared with the model's engine
   * - ``dv/unit/uf``
     - ``cq_uf``
     - 17
     - random request mixes on the lane and peel ports, compared with a
       root table model, and request rates
   * - ``dv/unit/support``
     - ``cq_grow_support``
     - 17
     - SystemVerilog bench, random edge tokens on four lanes within a small
       edge window and six-slot lookups, compared with a reference array
   * - ``dv/unit/common``
     - ``cq_fifo``, ``cq_sram_2p``
     - 5 and 17
     - SystemVerilog bench, random reads and writes on every wrapper shape
       of both builds, behavioural and macro views, compared with an array
   * - ``dv/model``
     - reference model (``cq_geometry``, ``cq_engine``, ``cq_model``)
     - 5 and 17
     - self-test of the model against the specifications: geometry counts,
       default banks and the sustained range, hand-worked decodes at
       ``d = 3``, cancellation on 3,000 random windows, registers and arm
       timing, and noisy streams and epoch plans whose residual error after
       each final readout must have no syndrome. ``make test`` runs it as
       ``model_test`` and counts each case as one result.
   * - ``dv/gate``
     - synthesized ``cq_top`` netlist
     - 5
     - Icarus bench from X through reset with an APB access, checking that
       every control output is known (section 2.7)

Every run uses a fixed seed and starts from random initial state
(``+verilator+rand+reset+2`` on a build with ``--x-initial unique
--x-assign unique``), with assertions on. Random reset gives every word of
one unpacked array the same value, so in every Verilator build each word of
a RAM starts from a value of its own. The behavioural array of
``cq_sram_2p``, the storage of ``cq_fifo`` and the unreset entry arrays of
``cq_grow_lane``, ``cq_peel`` and ``cq_peel_tree`` are filled at time zero
from ``cq_sim_pkg``, with values that depend only on the start seed and
the instance name. The start seed is taken from ``+cq_start_seed=N``, or
else from the Verilator seed of the run (``+verilator+seed+N``), or is 0,
and every run prints it as ``RAM start seed``. The fills are compiled only
under ``VERILATOR``, so synthesis and the formal proofs, which read the
wrappers without ``SYNTHESIS``, do not see them. The bound checkers in
``rtl/check`` are part of every build. A failing test stays in the
regression and is reported. In every top-level test the harness checks the
APB wait state and the port levels after a reset edge given in the
interface specification.

``make test`` runs its benches, builds and tests side by side in ``JOBS``
slots (4 by default), and every build compiles with two jobs of its own.
The MAX_DISTANCE 5 build and the engine and root table testbenches are
built with coverage, so the regression is also the coverage run (section
5.1). The engine testbench is built once, and its tests run in six parts
(``+part=``: random, directed, noise, schedule, classes and events), each a
process of its own in one of the slots. Every unit bench, engine part and
top-level build prints its wall time in seconds on its result line, and
every top-level test prints its own. ``make mutants`` builds and runs
``MUTANT_JOBS`` copies at once (4 by default). ``JOBS`` and ``MUTANT_JOBS``
can be set on the make command line or in the environment, and ``.ci/run``
sets both from the number of cores (section 8).

The generated C++ of the top-level builds and of the engine and root table
testbenches is compiled at ``-O1``, with its constructor and initial code
at ``-O0`` and the Verilator runtime at ``-O2``. The sources of the
top-level testbench keep ``-O2``, while those of the two unit benches, and
the model compiled into the engine testbench, take ``-O1`` with the
generated code. The second engine build, whose reduced fusion store the
events part needs, compiles its generated code, bench and model at
``-O0``, because that part is short enough that its slower run costs less
CPU time than an optimized compile.

The compiler spends much of its time on the largest generated files in
alias queries, so these builds lower two of GCC's limits for all code but
the top-level testbench sources (``--param
sccvn-max-alias-queries-per-access=100`` and ``--param
dse-max-alias-queries-per-store=32``). The limits bound the effort of two
optimization passes and do not change what is simulated.

The testbench builds and the model library compile through ccache when it
is on the path (``dv/ccache.mk``), and otherwise with the plain compiler.
The cache is kept in ``/tmp/cq-ccache`` unless ``CCACHE_DIR`` is set, so it
needs no home folder, and the regression, the mutant copies and later runs
on the same machine share it. ``.ci/run`` keeps a cache of its own in
``build/ccache`` and empties it first, so every CI run starts cold and only
its own builds share the objects. Verilator reads the RTL by paths
relative to the repository and writes one C++ file per module part
(``--output-groups 0``), so a mutant copy compiles only the files whose
generated code or headers its fault changes and takes every other object
from the cache. ``dv/mutants/mutants.py`` starts the eqy proofs and the
rows expected to survive first, because they run their whole test or
proof, and prints the results in table order. When a row ends, its copy
and builds are removed and only its logs are kept in
``build/mutants/<id>``, because a copy with its builds takes up to about
0.9 GB and the whole table would need tens of GB of disk. A whole run of the
reduced top-level build and ``make mutants-pick`` leave out the top-level
tests listed in ``dv/tests/known_failures.txt``, because they fail on the
clean design and would count as a kill of every mutant.

Most engine rows of the mutant table run on a third build of the engine
testbench at MAX_DISTANCE 5 (``unit_engine_d5`` in the test column), because
a mutant copy of that build compiles in roughly half the CPU time of the
d = 17 build. The reduced build runs only the tests whose every decode fits
d = 5: ``engine_random_d3``, ``engine_random_d5``, ``engine_tops_d5``,
``engine_boundary_d3``, ``engine_dead_next_to_boundary``,
``engine_random_classes_d3``, ``engine_random_classes_d5`` and
``engine_generation_wait``. It leaves out the first decode at d = 17 and the
draws of larger windows, so the tests after such a draw see other windows
than in the regression, and a test that needs d = 17 fails there when it is
named. The test of each row on that build is the cheapest one that kills it,
named by ``make mutants-pick PICK_ARGS="--bench unit_engine_d5 --ids ..."``.
A row keeps its d = 17 test only where no test of the reduced build kills
it, which its note says. The reduced build is no part of the regression,
and every test that a row names on it must pass on the clean copy of the
same mutant run.

2 Tests
-------

2.1 Top-level tests
~~~~~~~~~~~~~~~~~~~

The top-level tests are listed below with what each one covers. The name
ends in the distance of the traffic. The MAX_DISTANCE 5 build of the
regression is built with coverage (section 5.1). The MAX_DISTANCE 17 build
of the regression, ``build/tb_d17_macro``, selects the macro branch of every
RAM wrapper and runs on the macro models of ``dv/sram``, so its results are
named ``d17_macro_<test>``. The plain MAX_DISTANCE 17 build with the
behavioural RAM branch (``make -C dv build-d17``) is not run by the
regression. That branch runs at full size in the measurement builds.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 28 8 64

   * - Test
     - Build
     - Covers
   * - ``registers_d5``
     - 5
     - Write strobes, read-only, unaligned and unmapped addresses, writes to
       the active window, ``ARM`` and ``DISARM`` together, write one to
       clear, a random walk over both bank windows, and the arm of a bank
       with random contents.
   * - ``noisy_d5``
     - 5
     - Forty patches at 2% data and measurement noise with junk in absent
       positions and random output stalls. Overrun is allowed and declared
       by the records.
   * - ``noisy_d3``
     - 5
     - Distance 3 with window 3, then the smallest accepted window with
       random weight classes from an activation inside a patch.
   * - ``boundary_d3``
     - 5
     - One data error on every boundary qubit and measurement errors on
       boundary stabilizers in the first and last layers, with no logical
       failure allowed.
   * - ``dead_stabilizer_d5``
     - 5
     - One dead X and one dead Z stabilizer under noise.
   * - ``missing_round_d5``
     - 5
     - Gaps of 1, 3 and 64 missing rounds and a jump of 65 confirmed by the
       next round, across the sign change of the round number.
   * - ``repeat_round_d5``
     - 5
     - An exact repeat, a repeat with other data, a stale number and a
       repeated final readout.
   * - ``corrupt_round_d5``
     - 5
     - A round number with bit 20 flipped, then one with bit 31 flipped.
   * - ``corrupt_round_pending_d5``
     - 5
     - A corrupted number that claims the pending bank and is discarded, so
       that the next genuine round activates it.
   * - ``malformed_d5``
     - 5
     - Short, long and one-beat packets, two malformed packets in a row,
       and the MALFORMED interrupt with its clearing write.
   * - ``reconfig_distance_d5``
     - 5
     - Distance 5 to 3 and back with new windows and measurement errors in
       the last round of each old epoch.
   * - ``backpressure_pool_d5``
     - 5
     - Input bursts during long output stalls overrun the pool, so that
       holes end inside a patch and at a final readout.
   * - ``reconfig_random_d5``
     - 5
     - Forty random banks armed under traffic, with windows from the
       accepted range, random weight classes, dead stabilizers and qubits,
       and some invalid banks.
   * - ``reconfig_closure_carry_d5``
     - 5
     - Twelve activations, each arriving with the engines idle, so that the
       epoch closure is formed and dispatched as the first slice of the new
       epoch is allocated and its carries flip that slice while its pool
       copy is still landing. Measurement errors on interior plaquettes in
       the last old round make the closures carry, and the test fails if
       none does. Every other activation round is a final readout, whose
       window of one layer takes the carries.
   * - ``locked_bank_d5``
     - 5
     - Refused writes to the pending bank, the active window and
       ``ACT_ROUND``, and the rewrite of the old bank in the first transfer
       after its last record leaves.
   * - ``reset_mid_traffic_d5``
     - 5
     - Reset with a record half sent, reset inside a packet, an APB read
       that acts in the first cycle after each reset and a first beat in
       the second.
   * - ``arm_race_d5``
     - 5
     - The acting cycle of ``CTRL.ARM`` swept across the first beat of the
       named round, then that of ``CTRL.DISARM``.
   * - ``activation_stalled_d5``
     - 5
     - Activation rounds that arrive while earlier windows wait to be
       decoded and the output is stalled.
   * - ``prep_mask_d5``
     - 5
     - A bank that masks some references at activation and others at
       preparation, with data errors in the first round after each readout.
   * - ``burst_overrun_d5``
     - 5
     - Every detector fires for several rounds while the output is held, the
       pool overruns with a final readout among the dropped rounds, and
       decoding recovers.
   * - ``desc_words_full_d3``
     - 5
     - The output is held at d = 3 until the pool overruns and the pieces
       of the dropped run, one per window top, fill the words of the
       descriptor queue while its descriptors have room. TREADY must fall
       (BACKPRESSURE in ``ERR_STATUS``), and the records stay bit-exact.
       The residual syndrome of final readouts is not judged, because the
       dropped rounds leave errors undecoded.
   * - ``disarm_claim_d5``
     - 5
     - ``CTRL.DISARM`` while the activation round holds its claim, with the
       packet then accepted or discarded as too long.
   * - ``reject_reasons_d5``
     - 5
     - Arms rejected for an even distance, a window of zero, a mask bit and
       a cut bit outside the code and a bank that still owes records, and
       clearing writes swept across the setting of MALFORMED.
   * - ``noisy_d17``
     - 17
     - Distance 17 at 0.3% noise, traffic started after the memories are
       initialized.
   * - ``backlog_d17``
     - 17
     - Traffic from the first cycles after reset, backing up in the pool
       while the memories are initialized.
   * - ``reconfig_distance_d17``
     - 17
     - Distance 5 to 7 and back with measurement errors on plaquettes that
       keep, change or lose their reference.
   * - ``reject_sustain_d5``
     - 5
     - Banks below the sustained range at distances 5 and 3 armed under
       traffic. Each is rejected with SUSTAIN, the reason and REJECT stay
       set and the epoch does not change. Then the order of the distance,
       window, sustained range and mask checks, and the activation of the
       smallest accepted window.
   * - ``reject_sustain_d17``
     - 17
     - The ``SUSTAIN_WINDOW_MIN`` table of the Interface Specification,
       section 5.6, compared with ``cq_sustain_window_min`` and the model.
       At every odd distance a bank of random weight classes one below the
       smallest window is rejected with SUSTAIN, and one at the smallest
       window becomes PENDING and is disarmed. The epoch does not change.
   * - ``stall_smallest_window_d3``
     - 5
     - Reconfiguration into the smallest accepted window at distance 3, then
       at 5 and at 3 again, with every record held to the stall bound.
   * - ``arm_status_claim_d5``
     - 5
     - ``ARM_STATUS`` read with its access phase one cycle before, in and one
       cycle after the first beat that claims the pending bank. The read
       returns the value from before or from after the claim, and the bank
       activates.
   * - ``stall_smallest_window_d17``
     - 17
     - Reconfiguration from the reset bank into the smallest accepted window
       at distance 17, with every record held to the stall bound.
   * - ``start_after_reset_d17``
     - 17
     - Distance 17 at 0.3% noise with the first beat in the first cycle
       after reset and one round per 96 cycles. No round may be dropped and
       OVERRUN must stay clear.
   * - ``status_timing_d5``
     - 5
     - ``BACKLOG``, ``WORST_BACKLOG`` and ``WORST_LATENCY`` read two to five
       cycles after acceptances and records under paced traffic, random
       output stalls and held stretches, over three runs each ended by a
       reset with a record half sent. The test fails when no read of a
       register acts exactly four cycles, or exactly three cycles, after a
       change of its value.
   * - ``reset_source_held_d5``
     - 5
     - Resets of one to three cycles with TVALID held high through them,
       on the last beat of a packet or on a first beat that rises in the
       first reset cycle. No beat may be taken in reset, the next packet
       offered in the first cycle after reset is taken in the second, and
       BACKPRESSURE is set by that stall.
   * - ``reset_apb_held_d5``
     - 5
     - APB transfers with the setup cycle from one cycle before reset to the
       last reset cycle, in resets of one and three cycles. pready stays low
       in reset, and every transfer acts in the first cycle after reset and
       completes in the second.
   * - ``reset_apb_cut_d5``
     - 5
     - As ``reset_apb_held_d5``, with the setup two cycles before reset, so
       that the second access cycle is the first reset cycle.
   * - ``reset_record_held_d5``
     - 5
     - Resets with a record half sent, its next beat waiting or TREADY
       kept high through reset. m_axis_tvalid stays low in reset and in the
       first cycle after it, the counters and status registers read zero
       after reset, and the first record after reset is of the first round
       sent after it.
   * - ``worst_latency_drop_run_d5``
     - 5
     - A run of dropped rounds across several window tops, made by holding
       TREADY while rounds arrive. The first record of a window whose last
       round is inside the run must set ``WORST_LATENCY``, read exactly.
   * - ``lopsided_load_d5``
     - 5
     - Ten stretches of 50 to 90 rounds, each with noise that only one graph
       detects (2 to 4% data errors of one type and measurement errors of
       the matching stabilizers), the loaded graph swapped after each.
       Every other stretch starts with up to 12 rounds back to back. TREADY
       is low at random and in bursts of 200 to 1,500 cycles. The test fails
       unless the backlog of rounds awaiting records passes ``4w`` (both
       record buffers full) and some windows load one graph only.
   * - ``lopsided_reconfig_d5``
     - 5
     - Fourteen activations under the same load, with TREADY bursts of 300
       to 2,000 cycles. The banks go from distance 5 to 3 and back with
       windows from the sustained range, random weight classes and about
       15% of the activation reference-valid bits cleared. The loaded graph
       is swapped at each activation. After four to six rounds without
       noise, the last old round flips one interior plaquette of the loaded
       graph, to which the bank gives time class 0 and spatial classes of 1
       or more on its qubits, so its epoch closure carries. A final
       readout falls in the last old round, in the activation round or
       three rounds after it, in turn. The test fails unless every bank
       activates and at least half of the closures after a flip carry. The
       others can lose the carry to an event that the window before carried
       onto the same plaquette.
   * - ``lopsided_holes_d5``
     - 5
     - Ten bursts of rounds at 4 or 5% noise on one graph while TREADY is
       held for 1,500 to 4,000 cycles at a time, so the pool overruns.
       ``OVERRUN`` is checked, cleared and must be set again by later
       drops, ``CNT_DROPPED`` must equal the records with HOLE, and some
       record must carry SPAN.
   * - ``lopsided_load_d17``
     - 17
     - Five stretches of 50 to 80 rounds at d = w = 17 with 0.4 or 0.6%
       noise on one graph at a time and TREADY bursts of 200 to 1,000
       cycles.
   * - ``window_closure_ring_full_d5``
     - 5
     - Twenty-four segments of 15 rounds at d = w = 5 from round 0, each
       with its final readout on the last round, so that a normal window is
       followed by a final-readout closure of 2w layers and the window after
       it needs 2w slices of its own. Rounds come back to back whenever
       fewer than 40 await records, with 3 to 6% noise on Z and 0.4% on X.
       Sixty backed-up rounds and a paced final segment of ten follow the
       last of these readouts. Every round must get its record and every
       final readout its FINAL flag. The test fails unless half of the
       normal windows before a closure were overtaken (below).
   * - ``window_release_offset_d5``
     - 5
     - Rounds back to back as above, X at 0.3% noise and Z loaded by a level
       that ramps from 0 to 16 and back, one step every five rounds, giving
       the number of forced Z measurement flips and a Z noise rate of 0.3% a
       step. The test fails unless half of the windows were overtaken, the
       normal Z windows show at least 30 different defect counts, from 4 or
       fewer to 40 or more, and the spacing of the last records of
       successive windows falls in at least 30 bins of 16 cycles.
   * - ``window_reset_lead_two_d5``
     - 5
     - Forty resets of one to three cycles under a backed-up load that only
       one graph detects, the loaded graph swapped at each, with TREADY held
       from the start of the load in two of three runs. The reset falls 40
       to 247 cycles into the load in steps of 9, then 300 to 3,015 cycles
       in steps of 181. Each stream after a reset takes round numbers of its
       own, and a record of a lower number fails the test. The stream of 30
       rounds after each reset must be complete and bit-exact, and half of
       the resets must find a window overtaken.
   * - ``window_lead_two_epochs_d5``
     - 5
     - Three epochs (d = w = 5, then d = 3 with w = 3 or 4, then d = w = 5)
       with random weight classes under a backed-up load, X at 0.4% noise
       and Z at 4%. Right after each activation TREADY is held and the bank
       of the epoch before is armed again, which must be rejected with BUSY,
       with the bank locked and REJECT set. Records stay bit-exact across
       both switches.
   * - ``random_start_d17``
     - 17
     - Three power-ons of the block, each from its own random register and
       RAM contents. The first runs on the seeds of the run, the other two
       on seeds drawn from the test seed and printed in the log. Each
       streams 80 rounds at 0.3% noise from the first cycle after reset,
       one round per 96 cycles, and every record must match the model with
       none dropped.
   * - ``sustain_classes_d5``
     - 5
     - Bank 0 of the sustained runs of the reduced build (section 3): d = w
       = 5 with random spatial and time classes (seed 5403), 1,000 rounds
       one per 96 cycles at 0.3% noise, TREADY high. No round may be
       dropped and no record may exceed the stall bound of 960 cycles.
       The bank misses the bound on the current design and is listed in
       ``dv/tests/known_failures.txt`` under known issue 2.

Both stall tests keep TREADY low in a fifth of the cycles, and in half of
them from the round before each switch to twelve rounds after it. TREADY is
never held low for long, because a decode backlog that builds up behind a
long hold is worked off with TREADY high and would exceed the bound on any
design.

The four lopsided tests load one graph at a time, so that the decode times
of the two graphs differ widely and the lightly loaded graph can run up
to two windows ahead in a design whose graphs decode on their own. In a lock-step
design they stress the same paths with one engine idle.

The four window tests keep the input backed up, so that the rounds of
several windows wait for the ring while the faster graph runs ahead. The
ports do not show the window queue, so these tests judge the lead from the
model's windows and the records. A window counts as overtaken when the
window two after it was complete before its last record was sent, and the
spacing of a window is the time between the last records of the window
before it and its own. Their checks do not depend on the depth of the
window queue or the size of the ring.

2.2 Engine tests
~~~~~~~~~~~~~~~~

The engine tests are listed below. Each decode is compared with the
model's engine for its frame toggles, carries and number of growth steps.
With ``+fail_fast``, as in the mutant runs, the bench stops at the first
failure of any kind and names it: a watchdog, a port check, a scoreboard
mismatch, a model or stimulus error, a missed cycle bound or a failed test.

The round release is checked in every cycle of every decode. Within a
decode ``final_layers`` must never fall, and no toggle of a layer below it
may follow. When the count passes a layer, the toggles of that layer
delivered so far must equal those of the model. While the peel stream is
still running, the count must stay at or below the layer of the last
defect taken less ``R'``, which the bench takes from the model as the
largest number of layers by which a peeled cluster reaches below its
lowest defect. This bound holds for the release of Decoding Algorithm
section 4.6 and for the release during peeling of architecture section
8.2.

``engine_overflow_overlap``, ``engine_overflow_next_pass`` and
``engine_overflow_load`` run on a second build of the bench whose fusion
store holds 64 events (``EVENT_DEPTH``) instead of 512. They form the part
``events``, which ``make test`` and the regression run on that build.

.. list-table:: Engine tests
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Covers
   * - ``engine_first_decode_d17``
     - The first decode after reset, a window at d = 17, w = 17 with three
       defects offered when ``init_done`` rises. It must be done within
       1,230 cycles of reset (the support table sweep) plus the cycles of
       the same window decoded again.
   * - ``engine_reverse_held``
     - Closed windows of 17 layers at d = 17 with 30 lone defects two edges
       in from a boundary, far more clusters than peel slots, and the
       correction port ready in 5 % to 30 % of the cycles. The reverse pass
       of a tree then issues with gaps in which later trees are expanded,
       and a parity that waits for its parent must survive the visit list
       reads of those expansions.
   * - ``engine_random_d3``, ``_d5``, ``_d9``, ``_d17``
     - Random windows at each distance.
   * - ``engine_dead``
     - Dead stabilizers and dead qubits.
   * - ``engine_tops_d5``
     - Every top and window kind at distance 5.
   * - ``engine_all_events_d17``
     - Every event set in a normal window and in a closure, which overflows
       the fusion queue into the recovery scan.
   * - ``engine_boundary_d3``
     - Single defects and pairs on boundary vertices.
   * - ``engine_dead_next_to_boundary``
     - A dead stabilizer next to a boundary with defects beside it.
   * - ``engine_rooting_d9``
     - Two defects four edges apart, split between time and space.
   * - ``engine_open_top_w1``
     - A lone defect that reaches the open top of a normal window of one
       round.
   * - ``engine_lanes_one_bank``
     - Four defects whose root table words lie in one bank, spaced apart
       where the bank allows, form the whole stream of a closed window of
       6 layers, so the first pass, and every pass while they keep an open
       edge, pops them as one group and their four lane requests reach that
       bank in one cycle. Every bank, both graphs, d = 5 and 17, every edge
       of class 0 or of class 2.
   * - ``engine_lanes_one_root``
     - Five defects in a column over class-0 time edges with class-1
       spatial edges, or in a diagonal chain over class-0 spatial edges
       with class-1 time edges, form one odd cluster at the boundary in the
       first step. The next pass pops four members of it together, and the
       four lane finds walk to one root. Three boundary vertices, both
       graphs, d = 9 and 17, closed windows of 8 layers.
   * - ``engine_edge_both_ends``
     - The two ends of one edge are the only defects, so two lanes add
       support to that edge in the same cycle. Every spatial direction and
       the time edge, at class 1 and class 3 (four passes until full), and
       at class 2 with a dead qubit on the edge, which fills from both
       lanes at once. Both graphs, d = 5 and 17.
   * - ``engine_neighbor_same_group``
     - Defects ``v`` and ``w`` pair over a class-0 edge in the first step,
       and defect ``u`` is a neighbor of ``v`` over a class-1 edge. The
       three are popped as one group, so the lane of ``u`` grows the
       ``u``-``v`` edge while the lane of ``v`` reads its inactive cluster,
       until the edge fills in the third pass and joins the clusters. Every
       spatial direction and the time edge, two boundary vertices, both
       graphs, d = 9 and 17.
   * - ``engine_lane_order``
     - Defect ``a`` at the boundary in layer 1 has class-0 edges, and a
       high pair in layers 4 and 5 or in layer 4 across a spatial edge has
       class-3 edges. ``a`` leaves the FIFO in the second pass, and its
       neighbors join behind the high pair, so the third pass pops the
       pair ahead of two lower vertices, which the lanes must take in
       ascending address. Both graphs, d = 5 and 17, ``G`` = 4.
   * - ``engine_fusion_overflow``
     - Every vertex of the window is a defect, so fusions arrive from four
       lanes faster than the union phase takes them and the fusion store
       overflows. Five windows are run: normal windows of 6 layers at
       d = 17 with random classes, of 34 layers at d = 5 with class 0 and
       of 10 layers at d = 5 with random classes, and closures at d = 3 of
       34 layers with a closed top and of 6 layers with an open top and
       carries, both with class 0. The class-0 windows must end in one
       growth step.
   * - ``engine_noise_d17_0p1``, ``_0p3``
     - 200 normal windows each at d = 17, w = 17, with every weight class
       0 and defects from data and measurement errors at 0.1 % or 0.3 %,
       in both graphs. The bench prints the mean and worst cycles of
       growth, peeling and the whole decode and the root table requests
       per cycle, and these figures do not decide the result.
   * - ``engine_sustained_range``
     - Normal windows of 2w layers at 0.3 % for every odd d from 3 to 17
       and w of 3, 5 and d (up to d), 20 to 100 windows per point, with
       the 0.3 % windows of ``engine_noise_d17_0p3`` reused for d = 17,
       w = 17. The bench prints the mean and worst decode against 96 w
       cycles, and these figures do not decide the result.
   * - ``engine_fence_union_tail``
     - Defect ``x``, the lowest of the window, is joined in the first step
       to the highest defect over a class-0 time edge, behind three or
       five pairs over class-0 edges in its layer, at d = 9 and 17. The
       union of ``x`` is the last of four or more unions of the step, and
       ``x`` is the first vertex popped in the second pass, where it must
       not grow. A lone defect at the boundary keeps growth going.
   * - ``engine_late_pop_link``
     - Vertex ``x`` joins defect ``a`` over a dead qubit in the first
       step, and the class-1 edge from ``a`` to defect ``b`` fills at the
       token of ``b`` in a later pass, while ``x`` is popped after every
       survivor of that pass. The cluster of ``x`` is active (link in the
       second pass) or inactive (link in the third), and dead qubits at
       ``b`` set the link direction both ways. Zero to six lone defects
       move the pop of ``x`` back by one vertex each, so that it falls on
       other lanes and cycles than the union.
   * - ``engine_pass_count_d17``
     - One central defect in a closed window of 17 or 34 layers at d = 17
       with every edge of class 3. ``G`` of the model must not exceed
       ``G_MAX = 4*(d-1)`` (64), and ``G`` of the engine must equal it.
   * - ``engine_release_reach``
     - A chain of six defects in layer 2 and a pair in layer 3 give a long
       tree with lowest layer 2 and a short tree with lowest layer 3. A
       lone boundary defect in layer 4 grows down its class-0 time edges
       and reaches layer 1 in the step in which its boundary edge fills,
       so its cluster has ``R'`` = 3. The bench checks this shape on the
       model. Windows are at d = 9 and 17, with the correction port always
       ready or ready in 30 % of the cycles.
   * - ``engine_collapse_classes``
     - A boundary defect whose boundary edges take each class from 0 to 3,
       a defect holding a chain of zero to two dead qubits, and a chain
       ``v``, ``w``, ``q`` in which ``w`` joins ``q`` over a dead qubit so
       that the class-3 edge ``v-w``, grown from both ends, has 5
       half-steps left for a pass of ``k = 3``. Every combination is run in
       both graphs at d = 9.
   * - ``engine_collapse_no_active``
     - The windows of ``engine_collapse_classes`` with no dead qubit and
       no chain ``v``, ``w``, ``q``. ``u`` fills its class-``c`` boundary
       edges in the second pass, and every response of that step reports a
       root on the boundary. The steps added by each pass must be 1,
       ``2c+1`` and ``6-2c`` (1 and 7 for class 3), and ``G`` is 8. Both
       graphs at d = 9.
   * - ``engine_random_classes_d3``, ``_d5``, ``_d9``, ``_d17``
     - Random windows as in ``engine_random_d3`` to ``_d17``, with a
       random weight class on every edge, from a seed of their own.
   * - ``engine_overflow_overlap``
     - Every vertex of the even layers of a closed window of 8 layers is a
       defect, at d = 5 and 9, so each vertex of an odd layer is joined
       from below and from above in the same step and the fusion store
       overflows. With class-0 time edges this happens in a plain second
       step. With class-1 time edges and class-3 spatial edges the second
       pass applies ``k = 3`` steps and fills every edge at once.
   * - ``engine_overflow_next_pass``
     - The defects of ``engine_overflow_overlap`` with class-3 spatial
       edges and class-1 or class-2 time edges, so that the store overflows
       in the second or a later pass while the vertices of the next pass
       wait in the boundary FIFO. Both graphs at d = 5 and 9.
   * - ``engine_overflow_load``
     - Every vertex of a closed window of 4 or 8 layers is a defect and
       every edge is of class 0, at d = 5 and 9. Pass 1 runs beside the
       load, and its time-edge events wait in the store until the load has
       passed their upper vertex, so the store overflows during the load
       with the lane rings full.
   * - ``engine_growth_end_flush``
     - Twelve noisy windows at d = 17, w = 17 (0.3 % and 0.6 %, every third
       with random weight classes) end growth with groups, finds and graph
       queries of the pass that will not run in flight. Each is followed at
       once by a window at d = 17, 5, 9 or 3, in the same or the other
       graph, so any state left by the flush reaches a decode of another
       distance.
   * - ``engine_release_floor``
     - Defect ``a`` fills its dead-qubit edge to ``b``, one row on and so
       at a higher address, with its first token of pass 1, while the
       defect stream idles in 98 % of the cycles (gaps drawn from a seed of
       their own). The union of ``a`` and ``b`` must wait in the fusion
       store until the load has passed ``b``, which
       ``link_after_its_defects`` checks. ``b`` is a plain vertex or a
       defect loaded after the edge is full, the edge leads south-west or
       south-east, and a lone boundary defect ends the stream. Both graphs
       at d = 9 and 17.
   * - ``engine_generation_wait``
     - 140 windows at d = 3, w = 1 with two neighboring defects are offered
       back to back in each graph, so that the root table reaches its
       generation limit before its scrub has passed the banks once. The
       defects on graph X are (0,1,0) and (0,2,0). Every decode must start
       only when its generation can advance, which
       ``start_advances_generation`` checks, and no decode may stall.

2.3 Root table tests
~~~~~~~~~~~~~~~~~~~~

The root table tests are listed below.

.. list-table:: Root table tests
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Covers
   * - ``uf_empty_after_reset``
     - Finds on every word of the table in the first decode after reset,
       which must all miss. It runs before any other decode, on the random
       RAM contents.
   * - ``uf_reset_mid_decode``
     - 300 decodes, each the first after reset, cut by another reset at a
       random cycle. The next decode has the same generation tag and
       defects on a random half of the same vertices, and its finds on all
       of them must see nothing of the cut decode.
   * - ``uf_find_latency``
     - A lone find on an idle table, on a root, on a vertex one link below
       it, and on the deepest vertex of a binomial tree of 2, 3 and 4 links.
       Each must answer exactly ``7 + 4*L`` cycles after its acceptance,
       where ``L`` is the number of links.
   * - ``uf_same_bank``
     - Groups of four finds, unions or boundary requests whose ``a`` lies
       in one bank, offered on the four lanes in one cycle.
   * - ``uf_finds_one_root``
     - Groups of four finds on the members of one cluster.
   * - ``uf_unions_one_root``
     - Groups of four unions of one cluster with new vertices and new
       singletons.
   * - ``uf_root_changes``
     - Lane 0 links the root of ``x`` under a larger cluster while lanes 1
       to 3 send a union, a boundary request and a find that use that root
       in the same cycle.
   * - ``uf_peel_beside_lanes``
     - Peel finds beside unions, boundary requests and finds on the lanes.
   * - ``uf_random_d3``, ``_d5``, ``_d17``
     - Random defect, find, union and boundary requests on the four lanes
       with finds on the peel port, at several defect densities, one lane
       in four idle on average.
   * - ``uf_busy_d5``
     - The same at d = 5 with every lane offering in every cycle.
   * - ``uf_tag_wrap``
     - Small decodes at d = 3 over 65 periods of the generation tag
       (4,160 decodes with the 6-bit tag), as fast as the unit takes them.
       The test fails unless the tag wrapped at least 64 times. It prints
       the wraps and the cycles in which a decode waited for the scrubber.
   * - ``uf_rate_d3``, ``_d5``, ``_d17``
     - Requests per cycle with every port offering in every cycle, defects
       followed by mixed unions, boundary requests and finds in one list,
       then finds on the lanes and the peel port.
   * - ``uf_phases_d3``, ``_d5``, ``_d17``
     - The same in the phases of ``cq_grow`` (defects, unions and boundary
       requests, finds, then finds on the lanes and the peel port), with
       the requests per cycle and the mean latency of each phase.
   * - ``uf_pool_finds``
     - Eight trees of 512 vertices built by unions, then finds on all five
       ports in every cycle, deepest vertices first, with non-members
       mixed in, so that many long walks are in progress at once and
       requests wait for walkers. Every vertex is read back afterwards.
   * - ``uf_pool_unions``
     - Sixteen trees of 256. The lanes send unions of two deep vertices,
       across trees and within one, with boundary requests and finds, and
       the peel port sends deep finds. Read back afterwards.
   * - ``uf_union_storm``
     - One cluster of 512. All four lanes send unions of it with a
       singleton, a new vertex or an existing member, and boundary
       requests, while the peel port finds its members.
   * - ``uf_joins_in_flight``
     - Groups of five requests around a new vertex ``j``: unions naming
       ``j`` in one cycle, finds of ``j`` just before and after its join,
       ``j`` as operand ``a`` right after it joined, and a union of two
       vertices that have just joined.
   * - ``uf_operand_a_non_member``
     - Unions and boundary requests whose operand ``a`` is no member,
       beside normal requests. They must answer ``member`` low and change
       nothing.
   * - ``uf_mixed_kinds``
     - Defect, find, union and boundary requests on different lanes in one
       cycle, rotated over four decodes, with 30 % random valid gaps and
       requests held while not ready.
   * - ``uf_decode_bursts``
     - Six decodes back to back, ``decode_start`` in the cycle after the
       last response and every port offering in the next cycle, finds on
       the vertices of the previous decode included.
   * - ``uf_reset_burst``
     - A reset in the middle of a burst of deep unions, ``decode_start`` in
       the first cycle of ``init_done`` and every port offering in the
       cycle after it. The vertices of the cut decode must read as
       non-members.
   * - ``uf_walk_at_acceptance``
     - Sixteen decodes on two trees of height 8. A find on the deepest vertex
       of one tree is offered on lane 0 beside finds on non-members, and a
       find on the deepest vertex of the other tree follows on lane 1 in the
       next cycle. That find must start its walk in the cycle after its
       acceptance, so the largest latency may not exceed ``7 + 4*L``
       cycles plus one cycle per read (``L + 1``) lost to the older walk on
       a shared bank, where ``L`` is the deeper of the two paths in the
       reference. The commit group of the first find adds nothing, as that
       find was accepted a cycle earlier. In decodes 8 to 15 a step of pass
       2 first adds a defect to the root of the first tree and, in every
       other decode, links the second tree under it. The finds then carry
       pass 2, which ends them at the roots the step started from, or pass
       3, which reads past them, and the same bound applies. These decodes
       draw from a random generator of their own, so the later tests keep
       their requests.
   * - ``uf_cursor_at_tail``
     - Two decodes of 440 cases. A lead of 1 to 5 root finds, 1 to 5
       defects or one union of two roots is accepted in one cycle, and 1 to
       5 root finds on different banks follow 2 to 9 cycles later, when
       every side in the table has a walker. The gaps place the later finds
       beside the walks of the lead, beside its commit at the head and on
       an empty table. Each of the later finds must answer in exactly 7
       cycles. The fifth of five is the exception, because its entry shares
       the hand-off port of the first, and must answer in exactly 8.
   * - ``uf_find_beside_commit``
     - 24 decodes, each from a seed of its own, of 48 unions of the roots of
       two binomial trees of 1 to 8 members that lie wholly in one bank. A
       find on either root or on a member below one is accepted 1 to 12
       cycles after each union, so that its first read falls in the cycles
       in which the bank writes the two words of the union. The find must
       report the cluster after the union.
   * - ``uf_union_behind_find``
     - Six decodes of 48 cases, case ``n`` in step ``n + 2``. A union of
       two small clusters is followed in the next cycle by a union of the
       merged cluster with a third one or by a boundary request on it. A find
       on a root or a member of the first two clusters is accepted 0 to 9
       cycles after the first union, with pass ``s`` or, from 2 cycles on,
       pass ``s+1``. Every offset of 1 to 3 cycles from the acceptance of a
       lane find to the commit of the union (its response less one cycle)
       must occur with both passes.
   * - ``uf_find_after_link``
     - Four decodes of 40 cases, case ``n`` in step ``n + 2``. A union names
       a deep member of a tree ``Q`` (3 to 6 links) and the root ``r`` of a
       tree ``A`` or a member one link below it. Finds of pass ``s`` on ``r``
       or such a member, on the root of ``Q`` and on another member of
       ``A`` follow 1 to 3 cycles later, and their walks end while the union
       still walks. Finds of pass ``s+1`` on ``r`` and on the root of ``Q``
       follow once those have answered. Half of the cases link ``r`` under
       the root of ``Q`` (``A`` of 1 to 5 vertices) and half link the root
       of ``Q`` under ``r`` (``A`` of 64 or 65). ``A`` is active in half of
       each, and inactive by an even defect count or its boundary flag
       otherwise. The test fails
       unless every find walk was estimated to end before the union
       committed, from the idle-table timing.
   * - ``uf_serial_passes``
     - 150 random decodes at d = 3, 5 and 9 in pass order, one lane in four
       idle on average, with up to 24 passes. Each step mixes 1 to 16 finds
       of its pass with up to 9 unions and boundary requests. A pass starts
       once every find of the pass before has answered, while the unions of
       that step may still be in flight, and finds of pass ``P+1`` follow the
       last step ``P``. Finds also name vertices that joined in their own
       step. Peel finds run beside the lanes.
   * - ``uf_passes_full_rate``
     - The same in 30 decodes at d = 17 with every lane offering in every
       cycle, 64 passes in the first decode and 1 to 64 in the others.
   * - ``uf_hint_latency``
     - A lone find on the deepest vertex of a binomial tree of 4 links,
       hinted at the vertex of its path ``j`` links below the root, for
       ``j`` from 0 to 4, each in a decode of its own. It must answer
       exactly ``7 + 4*j`` cycles after its acceptance.
   * - ``uf_hint_rate_d17``
     - Two decodes at d = 17 on 240 random clusters of one to four parts,
       each part grown by unions from a defect and the parts then linked.
       Every lane offers a hinted growth find on a random member of a
       random cluster in every cycle, 2,500 per lane. The hint is the root
       of the cluster, or in 15 % of the finds an older root linked since
       (any member where the cluster has none). The test prints the lane
       finds per cycle from the first offer to the last response and fails
       below 3.6.
   * - ``uf_hint_rate_peel_d17``
     - The same with the peel port offering finds in every cycle. The lane
       and peel finds per cycle are printed, with no floor.
   * - ``uf_hint_rate_unions_d17``
     - The same with hinted unions and boundary requests in 10 % of the
       lane requests. The finds per cycle and the ratio of unions and
       boundary requests to finds are printed, with no floor.
   * - ``uf_hint_rate_stale_d17``
     - The same as ``uf_hint_rate_d17`` with stale hints in half of the
       finds, printed with no floor.
   * - ``uf_hint_passes``
     - The decodes of ``uf_serial_passes`` with hints. Every lane request
       but a defect is hinted in 90 % of the cases, at the vertex the last
       response named for ``a`` or, in 15 % of them, at a vertex of the
       path from ``a`` to its root. A candidate outside the tree that the
       request may use is dropped and the request goes unhinted. The test
       fails unless there were hinted finds, stale hinted finds, hinted
       finds ending at a tagged child and hinted unions or boundary
       requests.
   * - ``uf_hint_passes_full_rate``
     - The decodes of ``uf_passes_full_rate`` with hints as above.
   * - ``uf_hint_after_link``
     - The cases of ``uf_find_after_link`` with the finds on ``r`` and on
       the other member of ``A`` hinted at ``r``, and the find on the root of
       ``Q`` hinted at that root, in both passes. The finds of pass ``s+1``
       then start at a root that the union has linked. The union is not
       hinted, so its walk stays long.

Every root table test checks each response against the model, the order
and count of the responses of each port, that ready does not depend on
valid, and that a response arrives within ``65 * (6 + 4*L)`` cycles of its
acceptance, where ``L`` is the deepest path the test has built. Each test
prints its largest latency and counts the response fields found wrong.

Every test runs against the sequential reference of the bench, which
applies the requests of one cycle in port order. The reference keeps
``low_defect`` per cluster, which is checked in every response that reports
a root. For a find of pass ``s`` on a lane it predicts ``grow_active`` as the
activity of the cluster of the vertex at the start of step ``s``. That start
is the table state just before the first union or boundary request of pass
``s`` accepted ahead of the find, or the state at the find when there is
none. A vertex that was no member at that start reports inactive. The root
fields of the find are checked only while the root of its cluster at that
start is still a root, because the find otherwise ends at a child tagged
with its pass. The prediction is exact when the finds of pass ``s`` mix only
with the unions and boundary requests of step ``s``, and the finds of pass
``s+1`` are accepted after the last of those requests and after every find
of pass ``s`` has answered, as the engine sends them. A request without a
pass of its own carries 0 for a defect, 1 for a union or boundary request
and 2 for a find, so ``grow_active`` then equals the activity of the root. Peel finds ignore passes, and the peel port has no
``grow_active``. The tests ``uf_serial_passes`` and ``uf_passes_full_rate``
fail unless some find reported an activity other than that of its root and
some find ended at a tagged child.

A hint must lie in the tree of ``a`` when the request takes effect. For a
find of pass ``s`` it must lie in the tree of ``a`` at the start of step
``s``, as it does when ``cq_grow`` takes it from a response of an earlier
step. The bench draws hints only under this rule and gives them only to
members. A hinted request is checked as an unhinted one, except that its
``defect`` bit must be 0 (architecture section 3.5). In the tests
``uf_hint_*`` a growth find that ends at a child tagged with its pass must
also report that child in ``root.root``, which is the root of ``a`` at the
start of the step, or ``a`` itself when it joined during the step.

The bench reads ``dv/tests/known_failures.txt``, given to it by its
Makefile. A failed test that is listed there as ``unit_uf/NAME`` is
counted as a known failure and does not fail the bench, and a listed test
that passes is reported.

2.4 Support table tests
~~~~~~~~~~~~~~~~~~~~~~~

The support table test is listed below.

.. list-table:: Support table tests
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Covers
   * - ``support_random``
     - Six decodes of four growth steps. Four lanes offer tokens every
       cycle on a window of 48 edges, so bank conflicts and both ends of one
       edge meet often. Grants, fusion events and keep bits are checked per
       lane, and 300 lookups per decode run beside the scrub.
       ``scrub_idle`` must be low while a scrub issued by the bench is in
       stages 0 to 2 and high once none is in flight. A watchdog ends the
       test as failed after 200,000 cycles (a passing run takes 13,116).

2.5 RAM wrapper tests
~~~~~~~~~~~~~~~~~~~~~

In simulation a wrapper uses its behavioural array unless ``CQ_SRAM_MACROS``
is defined. With the define it builds the macro tiles that synthesis
builds, the held write with its bypass, the write and read row enables, the
tile output registers and the row multiplexer, on the models in
``dv/sram``. The models
run under Verilator and Icarus and follow the macro datasheets. A read
beside a write of the same address on the other port returns X under
Icarus and a fresh random word under Verilator, so a read that the bypass
misses is caught. ``dv/sram/sram_models.f`` lists them, with paths from the
repository root.

A macro port reads at a rising clock edge at which its ``MEN`` and ``REN``
pins are both high, and a port that does not read holds its output. In the
macro branch each macro has a ``cq_sram_2p_row_check`` of ``dv/sram`` on its
``B_MEN`` and ``B_REN`` pins. From the second edge on, it reports an error
when the macro reads while the read on the wrapper ports addresses another
row or none, and when the macro of the addressed row does not read. Each
model counts the reads of each port. In every Verilator build, with either
branch, the wrapper asserts that a read on its read ports equals the read presented on
``next_read_enable`` and ``next_read_address`` a cycle earlier, and that the
next-read ports stay at zero without ``NEXT_READ``.

The wrapper tests of ``dv/unit/common`` are listed below. Each random bench
decides its requests a cycle ahead and runs the wrapper with ``NEXT_READ``.
It fails when it never reads beside a write of the same address, never
reads the word written in the cycle before, or, for a RAM of more than one
macro row, never reads two rows back to back. In the macro branch it also
fails unless the port B reads of its macro models, counted from the second
edge, equal the requests times the macros of one row.

.. list-table:: RAM wrapper tests
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Covers
   * - shape list
     - The shapes in ``dv/unit/common/sram_shapes.svh`` must equal those
       of a fresh Verilator elaboration of both builds
       (``dv/sram/list_shapes.py --check``).
   * - ``sram_model_tb``
     - Directed checks of the 256 x 8 and 64 x 22 models under Verilator,
       under Icarus, and under Icarus with a timescale on the testbench
       only, as a gate-level testbench has. Write and read, held output,
       no read and a held output with only one of ``B_MEN`` and ``B_REN``
       high, one counted read per read, bit mask, write-through, an
       undefined read beside a write of the same address and the write
       that still lands.
   * - ``sram_shapes_tb``
     - Every shape of both builds and two more that tile the 256 x 16 and
       512 x 16 macros, macro branch, 20,000 cycles each on three seeds.
       Stride phases read back to back across macro rows.
   * - ``common_tb``
     - Five wrapper shapes and three FIFOs, behavioural and macro branch,
       on three seeds.

2.6 Root table proofs
~~~~~~~~~~~~~~~~~~~~~

The root table is also checked by the SymbiYosys proofs listed below, on
the 16-entry table of the ``MAX_DISTANCE`` 5 build. Each property also runs
as a concurrent assertion of the root table checker in every simulation.
The Formal Proofs document gives their assumptions, depths and runtimes.

.. list-table:: Root table proofs
   :header-rows: 1
   :widths: 24 16 60

   * - Proof
     - Mode
     - Covers
   * - ``uf_serial``
     - unbounded
     - Every port driven in every cycle, walker pool, operand sides and
       banks abstract.
       Requests take effect once each, in acceptance order and port order
       with the peel port last, each with one response on its own port.
       Links keep the root of the larger cluster and the lower root on
       equal sizes. No sequence of commits forms a cycle, given that the
       sides at the head are current.
   * - ``uf_acyclic_reset``
     - bounded, 29
     - Lane 0 and the peel port from reset. No cycle in the first links of
       a decode.
   * - ``uf_acyclic_forest``
     - bounded, 10
     - Lane 0 from any acyclic forest, with hints in the tree of ``a``.
       No cycle in the first commits.

2.7 Gate-level checks
~~~~~~~~~~~~~~~~~~~~~

``make gate`` runs two checks on the synthesized netlist of the reduced
build (``MAX_DISTANCE`` 5), with the SRAM macros simulated by the models
of ``dv/sram``, and one on the RTL as Yosys reads it. The netlist is
``build/syn/results/ihp-sg13g2/cq_top/d5/1_2_yosys.v``, and the target
synthesizes it again (``make synth CQ_DISTANCE=5 FLOW_VARIANT=d5``) when it
is missing or older than ``rtl/cq_d5.f``, a file that list names,
``syn/config.mk`` or ``syn/constraint.sdc``. Another netlist can be named
with ``GATE_NETLIST`` and is used as it is. The target prints one
PASS or FAIL line per check and fails when any check fails or cannot run.
``.ci/run`` does not run it.

The three checks are listed below.

.. list-table:: Gate-level checks
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Covers
   * - ``gate_elab``
     - The top-level tests ``gate_d3``, ``noisy_d3``, ``boundary_d3``,
       ``stall_smallest_window_d3``, ``noisy_d5``, ``dead_stabilizer_d5``
       and ``malformed_d5`` (``GATE_ELAB_TESTS``) on a Verilator build of
       the design as the slang front end elaborates it, with processes
       lowered, the hierarchy flattened and unused logic removed
       (``dv/gate/rtl_netlist.tcl``), and with the macro models. A front-end
       fault shows here without a synthesis run. Every test must pass
       (``make -C dv gate-elab``).
   * - ``gate_reset``
     - ``dv/gate/cq_gate_reset_tb.sv`` under Icarus with the IHP cell
       models (``-gno-specify``). Every flop and every macro word starts
       as X and ``rst_n`` is low from time 0 for one clock edge, the reset
       that section 9 of the Interface Specification requires. After that
       edge ``s_axis_tready``, ``m_axis_tvalid``, ``pready`` and ``irq``
       must be 0. From the first cycle after reset, ``s_axis_tready``,
       ``m_axis_tvalid``, ``m_axis_tlast``, ``pready``, ``pslverr`` and
       ``irq`` must be 0 or 1 in every cycle, for 3,000 cycles
       (``GATE_RESET_CYCLES``). An APB read of ``ID`` starts in the first
       cycle after reset and must complete without ``pslverr`` and return
       the ID value, and a write then enables every interrupt. The first
       unknown cycle of each output is reported by name.
   * - ``gate_d3``
     - The top-level test ``gate_d3`` on a Verilator build of the netlist,
       with the harness, model and scoreboard of the regression. Yosys
       reads the cell functions from the typical Liberty file, flattens
       the netlist and writes it out for Verilator
       (``dv/gate/gate_flatten.tcl``). The bound checkers are left out,
       because the netlist has no hierarchy to bind them to. The run starts
       from random state (``+verilator+rand+reset+2``).

``gate_d3`` is also in the regression list of the reduced build. It arms
distance 3 with a window of 3 and sends twelve segments of 15 to 35 rounds,
every other one back to back, each closed by a final readout. TREADY is low
in a quarter of the cycles at random and held low for 1,000 of every 3,000
cycles, so the pool overruns, and the test fails unless some records carry
HOLE. Every record is compared with the model. The input is paced with
random gaps between and inside packets but is never stalled by the design,
because only a full descriptor queue lowers ``s_axis_tready``.

``make lint`` ends with ``make select-check``, which looks in the slang
elaboration of both builds for the select fault of known issue 8 without a
simulation. It runs in ``.ci/run`` and takes a few seconds, while
``gate_elab`` stays outside it.

``make -C dv gate-reset-rtl`` runs the reset bench on the RTL as Yosys
elaborates it (``dv/gate/rtl_netlist.tcl``), with the macro models, to
show that the bench runs when no netlist is at hand. It is not a
gate-level result.

3 Measurement Targets
---------------------

The targets below are measured by make targets of their own, outside the
regression. A zero-failure accuracy result is reported as an upper bound.

.. list-table:: Measurement targets
   :header-rows: 1
   :widths: 16 44 26 14

   * - Target
     - Condition
     - Limit
     - Make target
   * - Throughput
     - d = 17, rounds every 96 cycles, 0.3% data and measurement noise,
       20,000 rounds on the reset bank (``throughput_d17``), then bank 0 of
       ``sustain_classes_d17``
     - no overrun
     - ``throughput``
   * - Latency
     - d = 17, 0.1% noise, TREADY high, at least 10,000 windows, from the
       acceptance of a window's last round to the last beat of its records
       (``latency_d17_part1`` and ``latency_d17_part2`` side by side)
     - 99.9th percentile at most 600 cycles
     - ``latency``
   * - Accuracy
     - 0.3% noise at d = 5, 9 and 13 on the model (``accuracy_model``),
       RTL runs at d = 9, 13 and 17 bit-exact with it
     - logical failure rate per round falls with distance, shown at 95%
       confidence
     - ``accuracy``, ``accuracy-long``
   * - Reconfiguration
     - 200 random activations under traffic at d = 3 and 5
       (``reconfig_d5``), and 200 at every odd distance from 3 to 17 with
       invalid banks of every reason code, disarms and final readouts
       (``reconfig_d17``), windows drawn from the accepted range
     - no lost, repeated or misordered record, and no output stall longer
       than one window
     - ``reconfig``
   * - Sustained windows
     - engine testbench, normal windows of 2w layers at 0.3% noise, every
       odd d from 3 to 17 and w from 1 to d, random weight classes and
       class 0
     - the rule of section 5.6 of the Chandalar-QEC Interface
       Specification
     - ``sustain``
   * - Sustained windows, top level
     - d = w = 17 and d = w = 15 with random spatial and time classes, and
       d = w = 15 with random spatial classes and time class 0, four banks
       each, 2,400 rounds every 96 cycles at 0.3% noise, TREADY high
     - no dropped round, no output stall longer than one window, every
       record bit-exact and in order
     - ``sustain-top``
   * - Sustained windows, long runs
     - d = w = 17 with random spatial and time classes, six banks, and
       d = w = 15 with random spatial classes and time class 0, four banks,
       10,000 rounds every 96 cycles at 0.3% noise, TREADY high
     - no dropped round, no output stall longer than one window, every
       record bit-exact and in order
     - ``sustain-long``
   * - Sustained windows, reduced build
     - ``MAX_DISTANCE`` 5, d = w = 5 with random spatial and time classes,
       four banks, 1,000 rounds every 96 cycles at 0.3% noise, TREADY high
     - no dropped round, no output stall longer than one window, every
       record bit-exact and in order
     - ``sustain-long``, bank 0 also ``test``
   * - Overrun recovery
     - d = w = 17 with random spatial and time classes, rounds 0 to 9,999
       every 96 cycles at 0.3% noise, TREADY low for rounds 400 to 655,
       on a bank that drops no round with TREADY high
     - no dropped round in the last third, OVERRUN clear after its clear,
       backlog below 4w at the end, every record bit-exact
     - ``sustain-long``
   * - Coverage
     - the runs of the regression on the builds with coverage
     - 90% of lines and branch arms, every cover point hit
     - ``coverage``

The output stall of a record is counted from its window becoming decodable
to its last beat, without the cycles in which TREADY is low. A window is
decodable when its last round is accepted, and an epoch closure when the
first round of the next epoch is. One window is 2w rounds of 96 cycles of
its epoch, or of the closed epoch for the first window after a closure when
that is longer.

``make latency`` also splits each sample of a normal window into the four
parts below and prints their median and 99.9th percentile. The events are
observed at the defect streams of ``cq_top`` by ``dv/tb/cq_latency_probe.sv``,
which is bound in the measurement builds only.

.. list-table:: Latency parts
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Ends at
   * - dispatch
     - the first defect beat of the window's decode on either graph
   * - growth
     - the later of the two graphs' grow ``done`` pulses
   * - peeling
     - the later of the two graphs' peel ``done`` pulses
   * - record output
     - the last beat of the records, which can come before peeling ends

``make sustain-top`` runs ``sustain_classes_d17``, ``sustain_classes_d15``
and ``sustain_spatial_d15`` on the measurement build of ``MAX_DISTANCE`` 17,
one run per bank (``+bank=0`` to ``+bank=3``), three side by side
(``SUSTAIN_TOP_JOBS``). Each bank draws its weight classes from a fixed seed
(4401 to 4404, 4501 to 4504 and 4601 to 4604). Nothing is dead, and both
reference-valid masks are set at every position present at the distance.
The bank is armed for round 1, and the first beat of round r follows in
cycle 96 r after the arm, with no jitter and no gap between beats. A final
readout comes every 1,000 rounds and at the end. The run length is
``CQ_SUSTAIN_ROUNDS``. Drops are taken from the records, so a run that falls
behind goes on to its end. Each run prints the figures below, and the target
prints them as one table and fails when any run fails.

.. list-table:: Sustained-window run figures
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Source
   * - records bit-exact
     - records compared with the model in the same run
   * - dropped rounds, OVERRUN
     - records with HOLE, checked against ``CNT_DROPPED``, and the sticky
       bit of ``ERR_STATUS``
   * - records over the stall bound, worst stall
     - the stall meter of the reconfiguration runs, with TREADY never low
   * - backlog by quarter
     - rounds accepted less records sent after every cycle, largest in each
       quarter of the rounds accepted, and ``WORST_BACKLOG``
   * - ``WORST_LATENCY``
     - read after the last record
   * - window dispatch
     - mean and longest cycles between the first defect beats of
       consecutive decodes, the earlier graph of each, from
       ``cq_latency_probe``
   * - input stall cycles
     - cycles with ``s_axis_tvalid`` high and ``s_axis_tready`` low

A run passes with no dropped round, OVERRUN clear, no record over the stall
bound, every record bit-exact and none lost, repeated or misordered.

``make sustain-sweep`` runs ``sustain_sweep`` at w = d for every odd d from
3 to 17 with random spatial and time classes, four banks each (``+distance``
and ``+bank``), 2,000 rounds each (``CQ_SUSTAIN_SWEEP_ROUNDS``), three side
by side (``SUSTAIN_SWEEP_JOBS``). It prints the banks passing, the worst
stall against the bound, the dropped rounds and the worst backlog for each
distance. The window d - 1 is not run. Validation rejects it with SUSTAIN at
every distance, and the ports offer no other way to arm it, so the table
lists it as not run.

``make sustain-long`` runs ``sustain_long_d17`` on six banks (``+bank=0``
to ``+bank=5``, seeds 5101 to 5106) and ``sustain_long_spatial_d15`` on four
(seeds 5201 to 5204), set up and judged as the runs of ``make sustain-top``,
for 10,000 rounds each (``CQ_SUSTAIN_LONG_ROUNDS``). On the measurement
build of ``MAX_DISTANCE`` 5 it runs ``sustain_classes_d5`` on four banks at
d = w = 5 with random spatial and time classes (seeds 5403 to 5406), 1,000
rounds each (``CQ_SUSTAIN_D5_ROUNDS``), set up and judged in the same way.
Bank 0 came from a search over seeds for a bank that exceeds the stall
bound at d = 5, and the next three seeds were kept beside it. The four take
under 45 s in all on one core, so bank 0 also runs in the regression. The target
also runs ``overrun_recovery_d17`` and ``recovery_steady_d17``. The runs
share ``SUSTAIN_LONG_JOBS`` slots, four by default, and the target prints a
table for the sustained runs and one for the recovery runs, with the wall
time of every run. It fails when any run fails or ends without its result
line. A run given ``+bank_seed=N`` draws its classes and noise from seed
``N`` in place of its bank's, which is how new banks are sought.

``overrun_recovery_d17`` arms one bank of random spatial and time classes at
d = w = 17 (seed 5301) for round 0. Nothing is dead, and both
reference-valid masks are set at every position. It sends rounds 0 to 9,999
(``CQ_RECOVERY_ROUNDS``, at least 6,656) at 0.3% data and measurement noise,
each a packet of six beats back to back, the first beat of round r in cycle
96 r after the start, with a final readout on the last round only. TREADY
is high for rounds 0 to 399, low from the first beat of round 400 for 256
rounds, four times ``POOL_DEPTH``, and high from round 656 to the end. The
hold outlasts the pool, the ring and both record buffers, and it ends long
before the pieces of the dropped run could fill the words of the descriptor
queue. ``PARAM`` must give a pool of 64 rounds. When TREADY rises,
``CNT_DROPPED`` and OVERRUN must show the drops, and OVERRUN is cleared. It
is cleared again at the first beat of round 6,666, the first of the last
third. ``recovery_steady_d17`` sends the same bank and rounds with TREADY
high throughout and passes only when no round is dropped and every record
is bit-exact, which shows that a drop after the hold comes from the overrun
and not from the bank. The recovery run passes under the conditions below.

Under the overrun rule of section 4.3 of the Chandalar-QEC Interface
Specification, ingress drops a round whose first beat meets a full pool and
then goes on dropping until ``POOL_RESUME`` (``POOL_DEPTH/2``, 32) slots are
free, so an overrun drops one run of rounds. Only stored rounds hold pool
slots, and each of them still owes its record, so the stored rounds owing
records at a first beat bound the pool from above. The two pool conditions
below follow from that. A round dropped after a dropped round needs only
fewer than 32 free slots, so the full pool is required only of the first
round of each run.

.. list-table:: Pass conditions of overrun_recovery_d17
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Source
   * - no dropped round in the last third, rounds 6,666 to 9,999
     - records with HOLE, by round number
   * - OVERRUN stays clear after the second clear
     - ``ERR_STATUS`` read 8 cycles after the clear and after the last
       record
   * - backlog below 4w (68 rounds) at the end
     - rounds accepted less records sent after every cycle while the last
       2w rounds are accepted. A record within its stall bound leaves fewer
       than 4w rounds behind it.
   * - every record bit-exact, none lost, repeated or misordered
     - records compared with the model in the same run
   * - every dropped round flagged
     - ``CNT_DROPPED`` equal to the records with HOLE, SPAN from the model,
       and some record with SPAN
   * - the first dropped round of a run met a full pool
     - at least ``POOL_DEPTH`` (64) stored rounds owing their records at its
       first beat, counted when its record leaves
   * - every later dropped round of a run met fewer than ``POOL_RESUME``
       free slots
     - more than ``POOL_DEPTH - POOL_RESUME`` (32) stored rounds owing
       their records at its first beat

The stall of every record is printed with the hold cycles left out, but it
is not judged, because the backlog of the hold is worked off with TREADY
high and exceeds the bound on any design.

``make reconfig`` first runs ``window_sweep_d5``, which sends 1,000 rounds
(``CQ_SWEEP_ROUNDS``) at 0.3% with TREADY high at every accepted window of
d = 3 and 5, first with every weight class 0 and then with random classes.
Every record is compared with the model, and the worst backlog and the
dropped rounds of each window are printed. A dropped round does not fail
it.

``reconfig_d17`` fails when a record is lost, duplicated or misordered, when
a record exceeds the stall bound, when an arm ends with another reason than
planned, or when a reason code was never drawn. It prints the activations by
distance, the rejections by reason, the disarms, final readouts and records,
and the records over the bound with the worst stall. It takes about four
minutes and runs outside CI. The number of activations can be changed with
``CQ_RECONFIG_D17_CHANGES``. Both reconfiguration runs draw their arms,
banks and rounds from a random stream of their own and not from that of the
harness, which is drawn in every cycle. A revision with other cycle counts
therefore runs the same activations, and its records can be compared one by
one with those of another.

The accuracy runs feed the reference model with the noise generator at 0.3%
on data and measurements, with no design in the loop. Each patch runs 10d
rounds and ends with a final readout, and it fails when the cut parity of
either frame differs from the true error. The rate per round is the failure
count over the rounds. Its 95% interval is the two-sided Clopper-Pearson
interval on the failure probability of a patch, divided by the 10d rounds of
a patch. A fall from one distance to the next is shown when the upper bound
of the larger distance lies below the lower bound of the smaller one.

``make accuracy`` runs the model for 300,000, 3,000,000 and 4,000,000 rounds
at d = 5, 9 and 13 in one process (``CQ_ACCURACY_ROUNDS_D5``, ``_D9`` and
``_D13``). It then runs ``accuracy_d9``, ``accuracy_d13`` and
``accuracy_d17`` on the measurement build of ``MAX_DISTANCE`` 17. These arm
a bank of window d and send 540, 780 and 2,040 rounds in patches of 4d
rounds, with TREADY low in 10% of cycles. Every record is compared bit for
bit with the model in the same run, and the logical failures are judged from
the true error.

``make accuracy-long`` runs the model alone, split into runs with seeds of
their own that share three cores (``ACCURACY_LONG_JOBS``). The plan
``ACCURACY_LONG_PLAN`` gives each distance as distance:runs:rounds, by
default ``5:1:1000000 9:14:3000000 13:16:1950000``. Run i of a distance
has the seed 100000 + 1000 i + d, so a longer plan repeats the runs of a
shorter one and adds runs. With ``ACCURACY_LONG_RESUME=1`` a run whose log
already ends with its pass line for the same seed and length is counted
from that log instead of being run again. The counts of a distance are
summed before its interval is taken. The target fails when a run does not
pass or prints no count. The default plan takes about three hours on three
cores of a shared machine, so it runs outside CI.

The model figures of this revision are listed below, from the default
plan. The runs of the first ten seeds at d = 9 and the first eight at
d = 13 were made twice, the second time through
``ACCURACY_LONG_RESUME=1`` after a shorter plan, and gave the same counts.
The fall from d = 5 to 9 and from 9 to 13 is shown at 95% confidence,
because the upper bound at d = 13 lies below the lower bound at d = 9.

.. list-table:: Model accuracy at 0.3% noise
   :header-rows: 1
   :widths: 12 18 12 20 24 14

   * - Distance
     - Rounds
     - Failures
     - Rate per round
     - 95% interval
     - Make target
   * - 5
     - 1,000,000
     - 134
     - 1.34e-4
     - 1.12e-4 to 1.59e-4
     - ``accuracy-long``
   * - 9
     - 42,000,840
     - 22
     - 5.24e-7
     - 3.28e-7 to 7.93e-7
     - ``accuracy-long``
   * - 13
     - 31,200,000
     - 1
     - 3.21e-8
     - 8.1e-10 to 1.79e-7
     - ``accuracy-long``

The RTL runs measured by ``make accuracy`` on the built growth schedule are
listed below. The figures are the same as on the revision before the pass
tags of the root table.

.. list-table:: RTL accuracy runs at 0.3% noise
   :header-rows: 1
   :widths: 12 16 30 28 14

   * - Distance
     - Rounds
     - Records bit-exact with the model
     - Logical failures
     - Make target
   * - 9
     - 540
     - 540, none dropped
     - 0 in 15 readouts
     - ``accuracy``
   * - 13
     - 780
     - 780, none dropped
     - 0 in 15 readouts
     - ``accuracy``
   * - 17
     - 2,040
     - 2,040, none dropped
     - 0 in 30 readouts
     - ``accuracy``

4 Cover Points
--------------

The cover points are ``cover property`` statements of the checker
``cq_cover_points`` (``rtl/check/cq_cover_points.sv``). In the coverage
builds it is bound to ``cq_top`` and to the engine and root table bench
wrappers, where the ports of the missing units are tied off. It observes
unit boundaries only, apart from the phase register, fusion queue
handshake, edge tokens, popped groups, steps per pass and support bank
updates of ``cq_grow``, the head of the commit stage, walkers and request
entries of ``cq_uf``, the tree slots and stream end of ``cq_peel``, the
queue counts and pass states of ``cq_window``, and the record head and
fill buffer of ``cq_frame``.
The cover points are listed below.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 38 62

   * - Cover point
     - Hit when
   * - ``cover_grow_bank_shared``
     - Two lanes of one graph present reads of different edges on one
       support bank in the same cycle.
   * - ``cover_grow_edge_both_ends``
     - Two lanes present the two ends of one edge in the same cycle.
   * - ``cover_grow_group_neighbors``
     - A group handed to the lanes holds two vertices joined by an edge.
   * - ``cover_grow_group_of_four``
     - A group of four vertices is handed to the lanes.
   * - ``cover_grow_queries_all_lanes``
     - All four lanes query the decoding graph in the same cycle.
   * - ``cover_grow_events_all_lanes``
     - All four lanes push a fusion event in the same cycle.
   * - ``cover_grow_scan_waits_for_room``
     - A recovery scan holds its edge tokens until the fusion store has
       room.
   * - ``cover_grow_overflow_recovered``
     - A recovery scan that followed a fusion store overflow ends and growth
       returns to the fence.
   * - ``cover_grow_collapsed_step``
     - A growth pass applies more than one step (``k > 1``), seen as a rise
       of ``edge_if.steps`` by more than one.
   * - ``cover_grow_overflow_collapsed``
     - The fusion store overflows in a pass with ``k > 1``.
   * - ``cover_grow_collapse_both_ends``
     - The second token of a pass with ``k > 1`` fills an edge grown from
       both ends.
   * - ``cover_window_normal``
     - A normal window is streamed to growth.
   * - ``cover_window_final_closure``
     - A final-readout closure with a closed top is streamed.
   * - ``cover_window_dropped_final_closure``
     - A closure ending on a dropped final-readout round is streamed, with
       its top open and the boundary corrections discarded.
   * - ``cover_window_epoch_closure``
     - An epoch closure with a carrying open top is streamed.
   * - ``cover_window_lead_two``
     - A graph dispatches the newest of three queued windows while the
       other graph has not finished the oldest.
   * - ``cover_window_commit_frame_full``
     - The commit rounds of a graph's window wait for a free buffer of
       ``cq_frame`` while that graph has ended its growth and waits for
       them.
   * - ``cover_window_release_newest_streams``
     - The oldest window is released while a graph streams the newest of
       three queued windows.
   * - ``cover_status_gap`` to ``cover_status_final``
     - A record leaves with the GAP, DISCARD, HOLE, SPAN, TRANSITION,
       CLOSURE or FINAL bit of its status byte set (seven points).
   * - ``cover_reject_distance`` to ``cover_reject_busy``
     - An arm is rejected with reason DISTANCE, WINDOW, MASK, CUT, PENDING,
       LATE or BUSY (seven points).
   * - ``cover_gap_largest``
     - A round is accepted after exactly 64 missing rounds.
   * - ``cover_jump_confirmed``
     - A round more than 65 ahead is accepted because it confirms the jump
       candidate.
   * - ``cover_overrun_recovery``
     - A stored round follows a run of dropped rounds.
   * - ``cover_pool_shed``
     - A first beat is decided as dropped while the pool has a free slot,
       because the pool sheds after a repeated overrun.
   * - ``cover_disarm_during_claim``
     - ``CTRL.DISARM`` is written while a packet holds a claim.
   * - ``cover_locked_bank_write``
     - A write to the shadow bank is refused because the bank is locked.
   * - ``cover_activation_output_stalled``
     - An epoch switches while a decode is in flight and a record beat
       waits for TREADY.
   * - ``cover_activation_distance_change``
     - An epoch switches to a bank of another distance.
   * - ``cover_reset_inside_packet``
     - Reset is asserted between the beats of an input packet that began
       after an earlier reset.
   * - ``cover_reset_inside_record``
     - Reset is asserted between the beats of a record that began after an
       earlier reset.
   * - ``cover_clear_meets_event``
     - A write-one-to-clear of ``ERR_STATUS`` meets an event on the same
       bit.
   * - ``cover_fusion_overflow_scan``
     - The fusion queue of a graph overflows and growth then enters the
       recovery scan.
   * - ``cover_union_equal_sizes``
     - Two active single-vertex clusters are united.
   * - ``cover_anchor_lowered``
     - A root table response gives a cluster a lower anchor than the one it
       held.
   * - ``cover_carry_normal_window``
     - Peeling a normal window carries a time edge into the next window.
   * - ``cover_carry_epoch_closure``
     - Peeling an epoch closure carries a time-boundary edge into the next
       epoch.
   * - ``cover_peel_two_trees``
     - Peeling holds two or more cluster trees at once.
   * - ``cover_peel_all_trees``
     - Every one of the ``PEEL_TREES`` slots of a graph holds a tree.
   * - ``cover_peel_tree_out_of_order``
     - A tree finishes while a tree started before it is still in flight.
   * - ``cover_peel_lookup_depth``
     - ``EDGE_LOOKUP_DEPTH`` support-table lookups are outstanding.
   * - ``cover_release_before_last_tree``
     - A record of the decode in flight is released to ``cq_egress`` while
       a tree of either graph is still in flight.
   * - ``cover_peel_release_in_flight``
     - ``final_layers`` of a graph rises while one of its trees is in flight
       and its peel stream has not ended.
   * - ``cover_uf_two_lanes_one_bank``
     - Two lane requests whose ``a`` lies in one root table bank are
       accepted in one cycle.
   * - ``cover_uf_four_lanes_one_bank``
     - Four lane requests whose ``a`` lies in one bank are accepted in one
       cycle.
   * - ``cover_uf_finds_one_root``
     - Two finds answered in one cycle end at one root.
   * - ``cover_uf_union_replayed``
     - The union at the head of the commit stage waits because a root it
       found was linked under another root since.
   * - ``cover_uf_union_forwarded``
     - A union commits on a root word written by the commit of the cycle
       before.
   * - ``cover_uf_peel_meets_lane``
     - A peel find and a lane request in one bank are accepted in one
       cycle. This is a bench point of the root table testbench. In
       ``cq_top`` and in the engine testbench peeling starts only after
       growth has finished, so no lane request can meet a peel find there.
   * - ``cover_uf_side_waits``
     - A side of a request is offered no walker in a cycle, because the
       pool has none free for it.
   * - ``cover_uf_side_refreshed``
     - A side whose walk has ended follows a commit that writes its end
       vertex.
   * - ``cover_uf_union_repeated``
     - A union of the recovery scan finds both operands in one cluster, so
       both of its sides end at one root. Every union that commits from the
       start of the scan to the next pass counts as a union of the scan.
   * - ``cover_uf_union_in_pass``
     - A union commits while growth is in ``ST_PASS`` with the pass that
       the union carries, so the pass that made its fusion event is still
       popping or running finds. A union of the union tail, which commits
       in the next pass, does not count.
   * - ``cover_uf_find_takes_union``
     - A walker of a growth find of pass ``s+1`` takes the commit of a
       union of step ``s`` in place of its read.
   * - ``cover_uf_side_stays_tagged``
     - A finished growth-find side sees its end written as a child tagged
       with its pass and stays there, on a lane other than that of the
       union.
   * - ``cover_toggle_same_word``
     - One graph toggles the same record word of the same round in two
       consecutive cycles.
   * - ``cover_output_stall_long``
     - A record beat waits for TREADY for more than 100 cycles.

The engine tests of the planned growth and release schedule aim at events
inside the engine that the records cannot show. The cover points that
confirm them are listed below with the engine tests that hit each one.

.. list-table:: Cover points of the planned schedule
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Test
   * - ``cover_grow_collapsed_step``
     - ``engine_collapse_classes``, ``engine_pass_count_d17``
   * - ``cover_grow_collapse_both_ends``
     - ``engine_collapse_classes``
   * - ``cover_grow_overflow_collapsed``
     - ``engine_overflow_overlap``
   * - ``cover_uf_union_repeated``
     - ``engine_overflow_overlap``
   * - ``cover_peel_release_in_flight``
     - ``engine_late_pop_link``, ``engine_first_decode_d17``
   * - ``cover_uf_find_takes_union``
     - ``engine_fence_union_tail``
   * - ``cover_uf_side_stays_tagged``
     - ``engine_late_pop_link``

``engine_release_reach`` does not hit ``cover_peel_release_in_flight``. Its
deep cluster holds the last defect of the stream and reaches three layers
below it, so the count of final layers stays at 0 until the stream has
ended.

``cover_uf_find_takes_union`` and ``cover_uf_side_stays_tagged`` need a
growth find and a union of one step to meet in the root table, which the
growth fence of architecture section 6.4 brings about.

``cover_fusion_overflow_scan`` and ``cover_peel_tree_out_of_order`` also
cover the overflow of ``engine_overflow_overlap`` and the short tree of
``engine_release_reach``.

5 Coverage
----------

5.1 Runs
~~~~~~~~

Coverage is taken from the regression of ``make test``, which builds the
benches below through ``dv/coverage/verilator_cov.sh``. The script adds
``--coverage-line --coverage-user`` and the cover sources to the usual
Verilator options, so every test of these benches runs once, with its
usual seed, and is counted both as a test and for coverage. The plain d17
build and the support table and RAM wrapper testbenches are built without
coverage. The builds with coverage are listed below.

.. list-table:: Builds with coverage
   :header-rows: 1
   :widths: 34 26 40

   * - Build folder
     - Bench
     - Tests
   * - ``build/coverage/tb_d5``
     - ``dv/tb`` at MAX_DISTANCE 5
     - every test of the MAX_DISTANCE 5 build
   * - ``build/coverage/tb_d17_macro``
     - ``dv/tb`` at MAX_DISTANCE 17 with the SRAM macro models, counted in
       ``rtl/common`` only
     - every test of the MAX_DISTANCE 17 build
   * - ``build/coverage/unit_uf``
     - ``dv/unit/uf``
     - every root table test
   * - ``build/coverage/unit_engine``, ``build/coverage/unit_engine_events``
     - ``dv/unit/engine``
     - every engine test, in the six parts

Line coverage is collected only in the files that the figures of section
5.2 count. ``dv/coverage/coverage_scope.vlt`` turns it off in the checkers
other than ``cq_cover_points`` and in the bench wrappers, because their
counters slow the simulation down and add to no figure. The d5 builds
simulate the behavioural branch of the RAM wrappers and the d17 macro build
the macro branch, so the d17 macro build keeps the counters of
``rtl/common`` alone (``coverage_scope_common.vlt``). The counters in the
units would slow its full-size tests and add nothing that the d5 build
misses. On this revision the d17 macro build writes no point of
``rtl/common``, so the macro branch of the RAM wrappers is not counted. A
likely cause, not yet checked, is that the pattern ``rtl/*.sv`` of
``coverage_scope_common.vlt`` also matches the files of ``rtl/common``.

Each run writes its own coverage file,
``build/coverage/data/<result name>.dat``, when the model ends. When the
regression ends, ``build/coverage/runs.tsv`` lists every run of these
benches with its result and its file, and a failed build of one of them as
not built. The list carries the time at which the regression started.

``make coverage`` merges the files of that list into
``build/coverage/report/merged.dat``, with an lcov copy in ``merged.info``
and the printed summary in ``summary.txt``. When the list is missing or
older than a file of the RTL, the cover sources or the covered benches, it
runs ``make test`` first, so a report is never made from the data of other
sources. ``.ci/run`` starts it after ``make test``, so it only merges and
reports.

5.2 Figures
~~~~~~~~~~~

Coverage is counted over every file of the shipped file lists
(``rtl/cq_d17.f`` and ``rtl/cq_d5.f``). A line is a source line named by a
Verilator line point (a statement block or the body of a decision), and it
is covered when a point naming it was hit in any run and any instance. A
branch arm is a Verilator branch point (each arm of an ``if`` and of a
conditional operator) or a case item, and it is covered when it was hit.
The summary gives the line figure and the branch figure of every file, of
every folder and in total.

Verilator gives no point to instances, interface declarations, type
declarations and continuous assignments. A shipped file that holds no
process and no decision inside a function or task, such as ``cq_top.sv``,
``cq_graph.sv`` and the interfaces, is named in the summary as holding
nothing to count. A shipped file that holds either but has no point in the
data fails the run unless it is excluded whole (section 5.4). The checkers
of ``rtl/check`` are bound in simulation only and are not shipped, so their
lines are not counted and only the cover points of ``cq_cover_points`` are
read from them.

The target is met when the total line figure and the total branch figure
each reach 90% and every cover point of section 4 was hit in at least one
run of a bench that drives the units as ``cq_top`` does, that is a
top-level run or the engine testbench. A file below 90% is marked in the
summary. The summary lists the largest uncovered regions (runs of uncovered
lines with the arms missed inside them) so that tests can be asked for.

The summary also names, for every cover point, the benches whose runs hit
it (``top`` for the top-level runs, ``unit_engine`` and ``unit_uf`` for the
unit benches). The root table testbench sends request mixes that the engine
never sends, so a point that only it can reach is a bench point, such as
``cover_uf_peel_meets_lane``. A bench point is listed in
``dv/coverage/bench_points.tsv`` with its bench and the reason, one row per
point separated by tabs, and it counts as hit only when its own bench hit
it. A bench point hit at the top level or in the engine testbench makes the
report fail as a stale row, so the row is removed once such a run reaches
the point. A point hit in the root table testbench alone and not listed is
a miss.

5.3 Result
~~~~~~~~~~

The outcomes of ``make coverage`` are listed below. Every outcome other
than a met target ends the run with a non-zero exit status.

.. list-table:: Outcomes
   :header-rows: 1
   :widths: 22 78

   * - Outcome
     - Printed at the end of the summary
   * - Target met
     - ``coverage: lines NN.N%, branches NN.N% (target 90% of each)``
   * - Miss
     - ``MISS`` for every cover point not hit and for a total line or
       branch figure below 90%, ``FAIL`` for every failed test (its
       coverage up to the failure is still counted), then the figure line
   * - Could not run
     - ``coverage: could not run:`` with the reason, when a tool or file is
       missing, a build failed, ``make test`` listed no run, a listed run
       wrote no coverage file, a coverage line could not be parsed, a file
       list could not be read, a shipped file with a process or decision
       has no point, an exclusion is malformed or matches no point, or a
       bench point row is malformed or stale

5.4 Exclusions
~~~~~~~~~~~~~~

Points are excluded in ``dv/coverage/exclusions.tsv``, one row per line or
line range with the file, the lines and the reason, separated by tabs. A
point is excluded when the line it is reported on falls in a row. Only code
that cannot be reached by any legal stimulus is excluded, for example the
default arm of a case over a complete enum, or an arm that a bound
assertion proves unreachable. The reason names why the code cannot be
reached. Code is never excluded because no test reaches it, because that
is a missing test. A row that matches no coverage point fails the run, so
rows are removed together with the code they cover. A row whose reason has
fewer than three words also fails the run.

A row with ``file`` in place of the lines excludes a whole shipped file of
which the data holds no point although it has decisions. Verilator 5.052
inlines a package function called at run time without a point of its own
and does not write the points of a constant function, so the packages
``cq_pkg``, ``cq_uf_pkg``, ``cq_grow_pkg`` and ``cq_sram_pkg`` are excluded
this way and their decisions are not counted. Such a row fails the run as
stale once the file has a point in the data.

6 Arm Checks
------------

The model and the tests reject a bank whose window lies below the sustained
range of its distance with reason code 8 (SUSTAIN). The smallest accepted
window of each distance is ``SUSTAIN_WINDOW_MIN`` in section 5.6 of the
Chandalar-QEC Interface Specification, and the tests read it from the
model.

The validation checks are applied in the order below, and the first that
fails sets the reason code. PENDING and BUSY are decided when ``CTRL.ARM``
is written and LATE at a first beat, as in section 5.2 of the Chandalar-QEC
Interface Specification, and the other codes keep their values.

.. list-table:: Order of the validation checks
   :header-rows: 1

   * - Order
     - Code
     - Name
     - Cause
   * - 1
     - 1
     - DISTANCE
     - distance even, below 3 or above ``MAX_DISTANCE``
   * - 2
     - 2
     - WINDOW
     - window 0 or above ``MAX_DISTANCE``
   * - 3
     - 8
     - SUSTAIN
     - window below the smallest accepted window of the distance
   * - 4
     - 3
     - MASK
     - a dead or reference-valid bit set for a position or qubit absent at
       the distance
   * - 5
     - 4
     - CUT
     - a cut bit set for a qubit absent at the distance

7 Status Register Checks
------------------------

The harness measures the backlog and the commit latency itself, by the
definitions of section 6.4 of the Chandalar-QEC Interface Specification,
and compares ``BACKLOG``, ``WORST_BACKLOG`` and ``WORST_LATENCY`` exactly
at every APB read of them in every top-level test and measurement run. A
round counts as accepted in the cycle of the handshake of its last beat when
the model accepts the packet, and a record as sent in the cycle of the
handshake of its last beat. The window of each record, and with it the last
round of that window, comes from the window plan of the model, which forms
windows on the accepted rounds alone and so needs no drop status. The
model checks every window it decodes against that plan. The checks are
listed below.

.. list-table:: Status register checks
   :header-rows: 1
   :widths: 20 50 30

   * - Register
     - Expected value for a read acting in cycle ``R``
     - Failure message gives
   * - ``BACKLOG``
     - rounds accepted less records sent up to cycle ``R-4``, from the end
       of the last reset
     - expected, observed, acting cycle
   * - ``WORST_BACKLOG``
     - the largest backlog after any cycle up to ``R-4``, with an
       acceptance and a record in one cycle taken together
     - expected, observed, acting cycle and the cycle of the peak
   * - ``WORST_LATENCY``
     - the largest latency of the records sent up to cycle ``R-4``, each
       its sending cycle less the acceptance cycle of the last round of its
       window
     - expected, observed, acting cycle, the record and the round that set
       the value
   * - any record
     - its window was formed by the rounds accepted before it
     - the round and cycle of the record

The check replaces the masked value of the model for these three registers,
which compared ``BACKLOG`` only away from transfers and never compared the
other two. Every top-level test reads all three at its end, and the
throughput, latency and window sweep runs read the worst values they
print.
``status_timing_d5`` also reads them from two to five cycles after
transfers, so that the delay of four cycles is tested from both sides.
``+trace`` prints every acceptance and record with the backlog and latency
that the harness counts.

8 Continuous Integration
------------------------

``bash .ci/run`` installs the packages it needs, GNU time among them, and
runs six make targets on one machine. ``make formal`` and ``make mutants``
start first and run in the background. ``make lint``, ``make elab``, ``make
test`` and ``make coverage`` then run in turn, so the coverage report is
made from the regression of the same run. The formal proofs have
wall-clock limits, while the simulations stop only at their cycle
watchdogs. ``make formal`` therefore runs at normal priority and every other
target at nice 19, so its two solvers keep their cores on a two-core
machine and the other targets share the time that is left. On a machine
with fewer than four cores ``make formal`` runs alone before any other
target starts, because two runs pinned to two cores with every target
started at once ran a root table proof past its limit.

The regression and the mutants each take half of the cores that ``nproc``
reports, as ``JOBS`` and ``MUTANT_JOBS``. The regression takes at least one
slot and the mutants at least two copies, because they run longer than the
regression and would otherwise leave its core idle on a two-core machine
once it ends. The targets
are listed below in the order in which they start.

.. list-table:: Targets of .ci/run
   :header-rows: 1
   :widths: 22 30 16 32

   * - Target
     - Start
     - Priority
     - Parallel jobs
   * - ``make formal``
     - first, in the background (alone before the others on fewer than
       four cores)
     - normal
     - two solvers
   * - ``make mutants``
     - first, in the background
     - nice 19
     - ``MUTANT_JOBS`` copies
   * - ``make lint``
     - first in turn
     - nice 19
     - one
   * - ``make elab``
     - after ``make lint``
     - nice 19
     - one
   * - ``make test``
     - after ``make elab``
     - nice 19
     - ``JOBS`` slots
   * - ``make coverage``
     - after ``make test``
     - nice 19
     - one

Every target writes its log, its exit status and the times that GNU time
gives for it to ``build/ci``. A target whose status file is missing has
failed. The summary gives each target with PASS or FAIL, its wall time and
its CPU time in seconds, the CPU time being the user and system time of the
target and every process that it waited for. The wall time of the whole
run and the CPU time of all targets follow, and the last line is ``N
passed, N failed`` over the six targets. The run fails when any target
fails.
