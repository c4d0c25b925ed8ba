..
   ============================================================================
   design_review.rst  Faults found in the architecture and their cover
   ============================================================================

Design Review
=============

The architecture was reviewed before design by working concrete cases
through it: operations that meet on one state, full queues, errors and
resets in mid-operation, and the budgets recomputed. Every fault below was
shown with a failing case and changed the architecture as stated. The last
column names the test or run that covers it. Tests named ``name_dN`` run in
``make test``; engine cases run in the cq_grow, cq_uf and cq_peel testbench
(``dv/unit/engine``), also in ``make test``. The status of each cover is
kept in ``doc/known_issues.rst``.

1 First Review
--------------

The table below lists the faults of the first review.

.. list-table:: First review
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Cover
   * - 1
     - At d = 17 with a backlogged pool, committed ring slices are refilled
       at once while egress still reads their round descriptors, so
       records carry the headers of later rounds.
     - critical
     - The round descriptors of the commit layers move to ``cq_frame``
       when the decode is dispatched.
     - ``backpressure_pool_d5``, every header compared with the model
   * - 2
     - Records of the old epoch wait behind a stalled egress, the old bank
       unlocks after its last decode, the host rewrites it with another
       distance, and egress packs the waiting records at the new size.
     - critical
     - A bank stays locked until every accepted round of its epoch has its
       record sent, and egress takes the distance from the round.
     - ``locked_bank_d5``
   * - 3
     - A change from d = 5 to 7 shifts the dense stabilizer index, so the
       transition reference and the closure carries land on the wrong
       stabilizers without a flag.
     - major
     - One fixed stabilizer layout keyed by plaquette position for packet,
       masks, reference, carries and ring.
     - ``reconfig_distance_d5`` (5 to 3 and back), ``reconfig_distance_d17``
       (5 to 7 and back)
   * - 4
     - An arm for round R+1 validates while the first beat of R+1 arrives,
       the check passes against R, and the switch lands one round late
       without notice.
     - major
     - Ingress makes the final check in the cycle that takes a first beat
       and rejects a late arm with its reason.
     - ``arm_race_d5``, sweeping the arm write across the first beat
   * - 5
     - After a closure at d = w = 17 a new epoch with w = 1 waits behind 33
       records and cannot meet a stall bound of its own window, and a
       steady w = 1 at d = 17 overruns.
     - major
     - The stall bound of the first window after a closure uses the closed
       epoch's window. A window below the sustained range of its distance is
       rejected with SUSTAIN.
     - ``reconfig_random_d5``, and ``make reconfig`` (200 activations with
       the stall bound checked per record, and a sweep of window sizes)
   * - 6
     - One corrupted round number (bit 20 flipped) is accepted as a gap, and
       every genuine round after it is discarded as stale. It can also
       switch a pending epoch.
     - major
     - A forward jump of more than 64 is discarded unless the next packet
       confirms it. Only accepted rounds switch the epoch.
     - ``corrupt_round_d5``, ``corrupt_round_pending_d5``
   * - 7
     - At d = 17 and 0.1 % the 99.9th-percentile window needs about 890
       cycles against a limit of 600, because unions onto one root
       serialize.
     - critical
     - Budget set for 55 defects and four growth steps, records released
       behind peeling, and root state forwarded between unions on one root.
     - ``make latency``
   * - 8
     - In a cosmic-ray burst step one fills 14,722 edges per graph, a short
       fusion queue fills while the union phase waits for the pass, and
       growth hangs.
     - major
     - A bounded fusion queue overflows into fresh-full marks in the
       support table, which the union phase recovers. Growth never waits
       on the queue.
     - engine all-events window at d = 17 under the cycle watchdog,
       ``burst_overrun_d5``
   * - 9
     - A root table of four banks of 1,224 words exceeds the 1,024-word
       macros, both ends of every time edge share a bank, and at d = 3
       every X vertex falls in bank 0.
     - major
     - Eight banks of 612 words, with a bank hash that separates the ends
       of every edge and spreads X vertices at every distance.
     - ``dv/unit/uf`` requests per cycle at d = 3, 5 and 17, ``make synth``
       macro list
   * - 10
     - A cluster without a boundary rooted at its lowest vertex puts a data
       flip into another round than one rooted at its lowest defect, and
       no unit gives peel the defect list.
     - major
     - Such clusters are rooted at their lowest defect, and the window
       restreams the defects to peel.
     - engine case with two defects four edges apart at d = 9
   * - 11
     - At w = 1 a lone defect reaches the open top of a normal window, and
       peel carries the time-boundary edge, cancelling the true carry.
     - major
     - Time-boundary edges are carried only in an epoch closure.
     - engine case of a lone defect at w = 1, cancellation check in the
       model on every window
   * - 12
     - Lanes cannot take vertices in ascending index once new members enter
       the FIFO in fusion order.
     - minor
     - The FIFO order is specified, vertices popped together go to lanes in
       ascending address, and no record depends on lane order.
     - ``engine_lane_order`` (a high pair popped ahead of two lower joined
       vertices, d = 5 and 17), decodes compared with the model. No record
       depends on lane order, so this cannot show a wrong order, and the
       engine testbench does not check which lane takes each vertex.
   * - 13
     - The visit list of peel does not fit the 15-bit FIFO of grow, and
       overlapping tree build and peeling needs two reads and two writes
       a cycle.
     - minor
     - Peel has its own visit list and parity memories.
     - engine random windows with many clusters per decode

2 Second Review
---------------

A second review of the architecture and the requirements found the faults
below. Each is fixed in the specification and the design.

.. list-table:: Second review
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Cover
   * - 14
     - With w = 5 and an activation at round 10, an idle engine decodes
       rounds 0 to 9 as a normal window, but a busy engine sees round 10
       first and closes rounds 0 to 9 in one closure, so records depend on
       timing.
     - major
     - 2w slices of one epoch always form a normal window, even when the
       next epoch has begun, and the closure takes what remains.
     - ``activation_stalled_d5``, with the model deciding windows from the
       rounds alone
   * - 15
     - One reference-valid mask serves both the activation and every later
       preparation, so after a re-preparation in the same epoch a valid
       stabilizer stays masked and a physical error is missed.
     - major
     - Each bank holds a preparation mask, used after reset and after a
       final readout, and an activation mask, used after an epoch switch.
     - ``prep_mask_d5``
   * - 16
     - A final-readout round dropped in an overrun still closes its window
       with a closed top, so a lone defect in the round before is matched
       across the patch.
     - major
     - A closure ending in a dropped final-readout round has an open top,
       and its time-boundary corrections are discarded.
     - ``burst_overrun_d5``
   * - 17
     - A disarm that arrives after the first beat of the activation round
       has claimed the pending bank unlocks it, the host rewrites it, and
       the packet then activates the half-written bank.
     - major
     - A claim holds a disarm until the packet is accepted (the bank
       activates) or discarded (the disarm completes).
     - ``disarm_claim_d5``
   * - 18
     - Round descriptors reach the frame only after both graphs finish, so
       no record can stream behind peeling, and the latency budget grows to
       about 739 cycles.
     - major
     - Descriptors go to the frame at dispatch, and each record leaves once
       both graphs report its round final.
     - ``make latency``, release schedule checked in the engine testbench

3 Root Table Pool
-----------------

The change of ``cq_uf`` from two walkers per request-table entry to a pool
of walkers apart from the table was reviewed against the specification and
the architecture before its RTL was written. The faults below were shown
with a failing case. Each is resolved in the architecture (section 7) and
in the design, and the checker assertions named in the last column are
bound into every ``cq_uf``.

.. list-table:: Root table pool review
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Cover
   * - 19
     - A union links root 0 under root 11, whose words share bank 0, so
       the two writes reach the RAM in two cycles. A find whose walk has
       ended at 0 sees the link of 0 in a cycle that does not carry the
       root word of 11, and it keeps a stale root or moves without a word.
     - critical
     - Both words of a commit stay in the two write slots in the cycle
       after the commit, also under a split, and finished sides follow the
       slots, never the RAM port.
     - ``slot_pair_linked``, ``child_beside_parent``;
       ``uf_union_storm``, ``uf_pool_unions``
   * - 20
     - A walk ends on a commit write without waiting for its read, its
       walker is given to another request, and the stale read returns to
       the new owner with the same id.
     - critical
     - A walk ends only on the return of its own read, so a walker is free
       with no read in flight.
     - ``free_without_reads``; ``uf_pool_finds``
   * - 21
     - A walk ends on a non-member in the cycle in which an older union
       makes that vertex join, and the side starts to follow the write
       slots only in the next cycle, so the join is missed.
     - critical
     - The end of a walk is handed to its side already merged with the
       write slots of that cycle.
     - ``handoff_to_side``; ``uf_joins_in_flight``
   * - 22
     - A find just behind the head is committed in the group of the head
       in the cycle after a union linked its root, and it reports the old
       root.
     - major
     - Every member of a find group takes the writes of the previous
       commit ahead of its side, as the head does.
     - ``forwarding_used``; ``uf_mixed_kinds``
   * - 23
     - A pool sized on finds alone holds back the union phase, in which a
       union needs two walks, and at ``MAX_DISTANCE`` 5 four unions take
       eight walkers in one cycle.
     - major
     - The pool size is checked against the walks in progress in every
       growth state and in peeling, and against the decode cycles of the
       table with two walkers per entry.
     - ``make profile`` (walks in progress, sides waiting), engine
       testbench cycles at two pool sizes
   * - 24
     - A bound on the wait of the head for a walker checks nothing,
       because walkers are given oldest first and free before their
       request commits, and the height of a tree is 12 links at full size,
       not 13.
     - minor
     - The checker bounds the wait of the oldest waiting side and the walk
       of a head side instead.
     - ``wait_bounded``, ``head_walk_bounded``
   * - 25
     - An assignment cursor kept as an entry index cannot tell an empty
       window from a full one once the head reaches it.
     - minor
     - The cursor is an offset from the head, from 0 to the table size.
     - ``cursor_in_table``, ``cursor_before_waiting``

4 Root Table Assignment Stage
-----------------------------

Walkers were first offered to the requests of the table only, from the cycle
after their acceptance, to take the port ready and the accepted count out
of the assignment logic of ``cq_uf``. This change was made in the RTL as a
fix of a failing timing path and reviewed against the specification and the
architecture afterwards. The review found no fault in the design. The
findings below are faults and gaps of the architecture text, each resolved
in architecture section 7.3 or in the test plan and covered by the test in
the last column.

.. list-table:: Root table assignment stage review
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Cover
   * - 26
     - Five requests accepted in one cycle on an empty table. The text
       offered walkers to the requests accepted in that cycle, and two
       sentences later said that a request is first offered walkers in the
       next cycle.
     - major
     - The window holds the entries of the table at the start of the cycle,
       and a walked side is loaded in ``SIDE_WAIT``.
     - ``uf_cursor_at_tail``, ``uf_find_latency``
   * - 27
     - A lone find on a root of an idle table. The start of a walk was not
       defined, so the 7-cycle figure and an older wording of the growth
       profile described the same cycle, and no test checked the figure.
     - minor
     - The start is the cycle in which a side takes its walker, and the
       timing of a lone find is given cycle by cycle.
     - ``uf_find_latency``, exactly ``7 + 4*L`` cycles for ``L`` = 0 to 4
   * - 28
     - The cursor at the tail while requests are accepted, with and
       without a commit at the head in the same cycle. The rule that keeps
       the new entries under the cursor was implied only.
     - minor
     - The cursor stops at the entries of the table at the start of the
       cycle and drops by the entries that commit.
     - ``uf_cursor_at_tail``
   * - 29
     - Four unions take all 8 walkers of the reduced build in the cycle
       after their acceptance, and a find accepted with them waits for the
       deepest walk. Counted from acceptance, its wait is one cycle over
       ``UF_WAIT_BOUND``.
     - minor
     - The bound counts from the first cycle in which the side is the
       oldest one in ``SIDE_WAIT``, as the checker does.
     - ``wait_bounded`` in every reduced-build test. No directed case on
       the reduced table was built.
   * - 30
     - The row of ``uf_walk_at_acceptance`` kept a base of 6 cycles with a
       start one cycle after acceptance.
     - minor
     - The bound is written ``7 + 4*L + (L + 1)``, the same number as
       before.
     - ``uf_walk_at_acceptance``
   * - 31
     - A find accepted in the cycle in which a union commits issues its
       first read in the cycle in which the bank writes the first root
       word, a timing that was rare before the change.
     - minor
     - None needed in the architecture, because a walker takes a commit
       write to its cursor in place of a read in flight.
     - ``uf_find_beside_commit``
   * - 32
     - The height of the walk bounds was named ``H``, which the algorithm
       uses for ``(MAX_DISTANCE - 1)/2``, and ``VERTEX_MAX`` and
       ``UF_PORTS`` were not defined.
     - minor
     - The height is ``UF_HEIGHT``, and both constants are defined in
       architecture sections 3.5 and 4.3.
     - none needed

The review also pointed out that the walker pool figures of the growth
profile and of the measured results were taken with offers in the acceptance
cycle. They were measured again by ``make profile`` on this design.

5 Planned Growth Schedule
-------------------------

The planned growth and release schedule was reviewed against the
specification and the architecture before any of its RTL was written. The
faults and gaps below were shown with a failing case, and each fix is made in
architecture sections 6 to 8. The root table and engine testbench cases in the
last column are built and pass, ``uf_serial_passes`` standing for
``uf_serial`` with pass tags. The assertions of rows 36, 39, 40, 42 and 43
are built: row 36 (pops per pass, ``pass_takes_its_vertices`` in
``cq_grow_check``) with the overlapped step, row 43 (no bank read after its
unlock) with the shorter dispatch, as is ``reconfig_closure_carry_d5``.
``make sustain`` was not run on the pass tags, the collapsed steps and the
release.

.. list-table:: Planned growth schedule review
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Cover
   * - 33
     - A port read issued at the acceptance of a find has no walker, so a
       commit that lands on its word before the hand-off is lost. At a fence
       the find of root ``x`` in pass ``s+1`` samples its word before the
       union of step ``s`` that links it commits, reports the cluster active
       although it became even, and ``x`` grows in step ``s+1``.
     - critical
     - The port read is dropped. Every find is walked by a walker, which
       takes commit writes in place of its reads, and a tag is always
       compared with the pass carried by the request.
     - ``uf_union_behind_find`` (a union committing 1 to 3 cycles after a
       find of its root was accepted, a second union on that root behind
       it), ``engine_fence_union_tail``, ``uf_serial`` with pass tags
   * - 34
     - A growth find that has ended at root ``r`` sees a union of its own
       step link ``r`` under ``R`` and moves to ``R``, as finished sides do.
       It reports the start activity of the cluster of ``R``, so an active
       cluster does not grow, or an inactive one grows.
     - critical
     - A finished growth-find side that sees its end written as a child
       tagged with its pass stays there and takes ``start_active``. Growth
       finds join a commit group once they reach their end, and their root
       state fields are undefined at a tagged child.
     - ``uf_find_after_link`` (both link directions, both activity orders),
       ``engine_late_pop_link`` with the union and the late pop on
       different lanes
   * - 35
     - A side with a port read in flight is in no side state. Four cycles
       later it waits behind the assignment cursor, which moves only forward,
       an end that loses its hand-off port has no walker to hold it, and the
       walk bounds assume walks start after acceptance.
     - major
     - Settled by dropping the port read. Walker assignment, hand-off and
       ``UF_WAIT_BOUND`` and ``UF_WALK_BOUND`` stay as in architecture
       sections 7.3 and 7.5.
     - ``wait_bounded`` and ``head_walk_bounded`` on every root table and
       engine test, ``uf_walk_at_acceptance``
   * - 36
     - On an overflow the recovery scan re-pushes the vertices of step
       ``s``, which counted as pushes of step ``s`` would let pass ``s+1``
       take about twice its vertices. When the last response comes before
       the scan events, the step count rises first and the scan misses
       every dropped fill.
     - major
     - The last response of a step counts only once the overflow flag is
       clear and the scan requests have answered. The take limit restarts
       with the scan, pre-popping waits for its last vertex, and the scan
       credit still applies.
     - ``engine_overflow_overlap`` in a reduced ``EVENT_DEPTH`` build, in a
       plain and a k = 3 step, with pops per pass asserted equal to the
       vertices queued for it
   * - 37
     - The random-class estimate was compared with the 1,632 cycles of the
       average target only. Interface section 5.6 also needs a mean of at
       most 816 and a longest decode of at most 1,632 cycles at w = 17, and
       the estimated p99.9 of 3,501 exceeds the stall bound of 3,264.
     - major
     - Both limits are compared, and ``SUSTAIN_WINDOW_MIN`` stays at ``d``.
       ``stall_smallest_window_d17`` was expected to stay a known failure.
       It passed on the shorter growth pass, with the worst record at 2,900
       cycles against 3,264 (known issue 2). It also passed in the ``make
       test`` run of ``doc/results.rst`` section 3 and is not listed in
       ``dv/tests/known_failures.txt``.
     - ``make sustain``, ``stall_smallest_window_d17`` in ``make test``
   * - 38
     - The median row was a sum of part medians, per-graph savings were
       taken off two-graph latency figures, and the first release was put
       at 97.4 - 51.6 + 4.2 cycles, although ``final_layers`` completes
       before ``done``. The release headroom came from means.
     - minor
     - Savings are labelled upper bounds and estimates best cases, the
       median row is removed, the first release is put at about 46 cycles
       or earlier, and the headroom comes from part percentiles.
     - ``make latency`` and ``make profile`` on the built RTL
   * - 39
     - Nothing bounded the passes of a decode. At 256 passes or more a stale
       child tagged ``s - 256`` would stop a find with old activity, and the
       number of the first pass was not given.
     - minor
     - ``G_MAX = 4*(d-1)`` (64 at d = 17) with its argument, the first pass
       is 1, and the checker asserts ``passes <= G <= G_MAX``.
     - ``engine_pass_count_d17`` (one central defect, every class 3, closed
       top)
   * - 40
     - The schedule breaks rules of algorithm section 3.4 (push order,
       half-steps per token, halving on every find, scan range) and the
       release count of section 4.6.
     - minor
     - The amendments are made in Decoding Algorithm sections 3.4 and
       4.6. Release is checked as no toggle of layer ``j`` after the count has
       passed ``j``.
     - release assertion in the engine testbench on every engine test
   * - 41
     - The stream floor did not cover a defect held for a tree slot, the
       table operations did not say how ``low_defect`` is set or merged,
       and trees retired in start order contradicted architecture section
       8.1. A review case gave a count of 1 where at most 1 holds.
     - minor
     - The floor is the layer of the last defect whose check is complete,
       ``low_defect`` rules are tabled, peeling order stays as in section
       8.1, and the case is corrected.
     - ``engine_release_reach`` (review case of a tree beside a tree in
       flight) with the release assertion
   * - 42
     - ``m`` was called the minimum over the edges, which fails for an edge
       filled by its second token, the reset value of ``m`` was not given,
       and a review case tagged only one word of a linking union.
     - minor
     - ``m`` is at most the minimum over the open edges and starts each
       pass at 8, and both words of a link are tagged.
     - ``engine_collapse_classes`` (review case of classes 0 to 3) with an
       assertion of no fill in the first ``k-1`` steps
   * - 43
     - A closure formed on allocation can carry into the first slice of the
       new epoch while its pool copy is still landing, safe only by timing.
       The lookup window of architecture section 3.6 ends earlier with the
       early generation advance.
     - minor
     - A carry write waits for the loaded count of its slice (architecture
       section 5.3), and section 3.6 gives the lookup window.
     - ``reconfig_closure_carry_d5`` with a delayed pool copy, checker
       assertion that no unit reads a bank after it unlocks
   * - 44
     - A vertex that two clusters grow into in one step is recorded twice by
       the scan, not once, and the union order differs when an overflow
       falls in one schedule and not the other.
     - minor
     - The text states both. The repeated unions change nothing, and no
       record depends on the union order.
     - ``engine_overflow_overlap`` with a vertex joined twice

6 Engine Closure Review
-----------------------

Three changes to the engine were reviewed against the requirements, the
specification and the architecture before their RTL was written: a release
count that skips layers no cluster reaches and serves trees in release
order, a root table with one request ring per port and finds that start
from the root of the previous pass, and growth that runs its first pass on
the defect load and ends without a drain state. The faults below were shown
with a failing case. Of the three, only the growth change is built
(architecture sections 6.1 to 6.5). The root table change was not built,
because rows 45 to 47 showed that the lanes and the token grant cap its gain
near the present find rate. The release change was built and measured
outside this design and gave no shorter latency (``make latency`` over
1,596 windows, 672 cycles at the 99.9th percentile against 670), because a
lone low tree holds the count, so it was not taken in. Rows of changes that
are not built keep their case for a later design.

.. list-table:: Engine closure review
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Cover
   * - 45
     - Root table rings: a 7-bit count of committed links is compared with
       the barrier of a find. A step with 64 or more unions (about 650 in
       the burst of every event set) wraps the count, the find waits for
       links that never come, and growth hangs.
     - critical
     - A sticky flag per entry set on an exact compare while the distance
       is at most the links in flight.
     - not built, the root table keeps its request table of section 7.2
   * - 46
     - Root table rings: the ready of each port drops the guard of a
       pending generation change, so the first defect of the next decode is
       accepted under the old generation and reads as a member.
     - major
     - Every port stays not ready while a generation change is pending.
     - not built, the present ready keeps the guard (section 7.2)
   * - 47
     - Root table rings: the expected 3.6 finds per cycle ignores the lane
       credit of eight requests and the grant of four tokens per cycle,
       which cap the engine at about 2.0 and 2.56 finds per cycle.
     - major
     - Size the lane credit with the rings and derive the gain together
       with the token path.
     - not built; ``make profile`` attributes the popping cycles
   * - 48
     - Root table rings: an assertion that the start vertex of a find lies
       on the path of its vertex fails on a legal halving.
     - minor
     - State it against the forest of union links.
     - not built
   * - 49
     - Growth: holding every event of pass 1 until the load ends overflows
       the fusion store in the burst of every event set, and a recovery scan
       with entries of the next pass in the lane rings deadlocks or loses a
       fusion.
     - critical
     - A pass-1 event leaves the store once the load has passed both ends of
       its edge, and no vertex of the next pass is handed over while the
       overflow flag is set. The early hand-over of the next pass was not
       built, so no such entry reaches the rings.
     - ``engine_overflow_load`` and ``engine_overflow_next_pass`` on the
       64-event store, ``engine_all_events_d17``, assertion
       ``no_handover_in_overflow``
   * - 50
     - Growth: ``done`` at the last response clears the lane rings only,
       so collector groups, dispatch buffers and graph responses of the
       dropped pass reach the next decode, also after a change of distance.
     - critical
     - At the growth end the rings, dispatch buffers and collector are
       emptied, graph responses and find answers of the dropped pass are
       discarded, and ``ST_START`` waits until all are empty.
     - ``engine_growth_end_flush`` (windows of d = 17, 5, 9 and 3 back to
       back), assertion ``start_datapath_empty``
   * - 51
     - Growth: the expected decode counted a saving that the find gate does
       not give, and the growth and root table changes together still miss
       80 % of the window with random classes.
     - major
     - The figures are corrected, and the aim stays a known issue until
       ``make sustain`` meets it.
     - ``make sustain`` and ``make profile`` (known issue 3)
   * - 52
     - Release: the latency target is not shown. A lone low tree that spans
       most commit layers holds every later layer, and neither the skip of
       unoccupied layers nor the release order shortens it.
     - major
     - Measure per-layer final times first, and count the change as a
       latency fix only with a full ``make latency`` at 600 cycles or less.
     - ``make profile`` per-layer release rows; release change not taken in
   * - 53
     - The replacement texts of all three changes named section numbers of
       an older architecture document.
     - minor
     - Texts placed by section title.
     - architecture sections 6.1 to 6.5 as built
   * - 54
     - The mutant plans picked lines and faults by hand.
     - minor
     - New rows come from the script's draw on the changed lines and are
       added to the table.
     - ``make mutants``

7 Walker Assignment Review
--------------------------

The pipelined walker assignment of the root table was reviewed against the
specification and the architecture before its RTL was written. It keeps
the offer of free walkers, their ranks and their count in registers and
takes walkers that end a walk from registers of the hand-off ports
(architecture section 7.3). The faults below were shown with a case worked
from the proposal's text.

.. list-table:: Walker assignment findings
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - No.
     - Finding
     - Severity
     - Fix
     - Test or run
   * - 55
     - The bound of four joining walkers per cycle was an unwritten premise.
       A walk that ends on a commit write and frees its walker later would
       let a fifth walker join, and a saturating count would then give two
       walkers one rank (double start) or lose one for ever (pool leak).
     - critical
     - Joining walkers are taken from registers of the four hand-off ports,
       so the bound is structural, and section 7.3 states when a walker is
       idle.
     - assertions ``walker_accounted``, ``offer_is_idle_count`` and
       ``offered_ranks_distinct`` in every root table, engine and
       top-level test
   * - 56
     - "Goes idle in a cycle" could be read as the hand-off cycle, which
       would start a walker that is still handing off its end.
     - critical
     - A joining walker is idle and not on offer, which is first true in
       the cycle after its hand-off, and section 7.3 says so.
     - assertion ``not_offered_in_handoff``
   * - 57
     - The replacement text dropped rules of the assignment: the walk starts
       in the cycle the side takes a walker, only the start vertex and side
       are given, the pass is read from the entry, and the cursor offset
       runs from 0 to ``UF_ENTRIES``.
     - major
     - The rules are kept in section 7.3.
     - architecture section 7.3
   * - 58
     - Other text of section 7.3 went stale (the lone find takes the
       "lowest free walker").
     - minor
     - The lone-find table names offer rank 0.
     - architecture section 7.3
   * - 59
     - The timing gain was an estimate at the limit, with the start
       endpoints unmeasured.
     - major
     - Every endpoint group was measured with Yosys: the longest generic
       path falls from 50 to 36 levels at ``MAX_DISTANCE`` 17, and the
       walker start paths stay at 34 to 36. The aim of 31 was not met.
     - ``make sta CQ_UNIT=cq_uf`` at full size (syn/README.rst)
   * - 60
     - Nothing checked that every given side has exactly one started
       walker, or that a walker starts only from the offer.
     - major
     - Assertions added, and the offered mask is part of every start.
     - assertions ``given_has_walker``, ``start_count_equal``,
       ``start_once``, ``start_side_distinct``
   * - 61
     - Two planned mutant rows could not be killed or had no defined
       correct value.
     - minor
     - Mutant rows drawn by the script on the changed lines instead.
     - ``make mutants``
   * - 62
     - The strict clamp of the cursor can never be reached, because the
       cursor always covers the entries that commit.
     - minor
     - The property is asserted instead of covered.
     - assertion ``cursor_covers_commit``
   * - 63
     - At a full table the cursor entry wraps to the head, so an in-table
       test on the entry index would fail.
     - major
     - The in-table test compares the offset, never the entry index.
     - assertion ``cursor_entry_match`` in every simulation with the root
       table
   * - 64
     - The planned stimulus of a test with four walkers joining in one cycle
       could not be predicted from the documented rules.
     - minor
     - Not built. Whether a test reaches four joining walkers in one
       cycle is not measured.
     - not built
   * - 65
     - The pool had no proof, and the cut walkers of ``uf_serial`` make the
       pool invariants false there.
     - major
     - ``uf_serial`` keeps its cut, which reaches no order or link
       property. A proof of the offer with a model of the walkers was not
       decided within its limits and is not run.
     - assertions of ``cq_uf_assign_check`` in simulation (known issue 24)
   * - 66
     - Readers of the walker order other than the assignment were not read,
       and the change adds about 155 flops per graph at ``MAX_DISTANCE`` 17.
     - note
     - The readers in ``cq_cover_points`` were checked, and none assumes
       the lowest free walker is taken.
     - ``make coverage``

8 Root Hint Review
------------------

The root hints of the growth finds were reviewed against the specification
and the architecture before their RTL was written. Each vertex of a
boundary list and each union that ``cq_grow`` sends carries the root that
the last response named for it, and the root table starts the walk of side
a at that vertex (architecture sections 3.5 and 7.3). The reviewer worked
the same-tree argument and the pass tags through and found them sound. The
faults below were shown with a case worked from the proposal's text.

.. list-table:: Root hint findings
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - No.
     - Finding
     - Severity
     - Fix
     - Test or run
   * - 67
     - The rate claimed for hinted finds did not follow from the sizes. With
       32 entries and a hinted find holding its entry for 6 cycles from
       acceptance to commit, the in-order commit lets one stale hint or bank
       conflict hold every entry behind it, so four finds per cycle cannot
       be sustained.
     - major
     - None in the hint itself. The rate is measured and printed, and the
       miss is listed (known issue 4).
     - ``uf_hint_rate_d17`` and its mixed, stale and peel variants of the
       root table bench
   * - 68
     - The proposal cut the walker pool because most finds would take one
       read. A walker is held for about 5 cycles per find, so four finds per
       cycle keep about 20 walkers busy, and a smaller pool would throttle
       the rate it aims at.
     - major
     - The pool stays at 24 walkers until ``make profile`` shows a smaller
       one to keep the decode length.
     - ``make profile``, ``make unit-size TOP=cq_uf``
   * - 69
     - Unions and boundary requests of a popped vertex would walk from the
       operand while the find of the same vertex had just named its root,
       so the walks of unions stayed as long as before.
     - major
     - The hint applies to side a of finds, unions and boundary requests
       alike, and ``cq_grow`` carries the hint of the popped vertex with
       its union.
     - assertions ``find_hint_paired`` and ``link_hint_paired`` of
       ``cq_grow_check``
   * - 70
     - The hint widens the lane FIFO and boundary list words of ``cq_grow``
       (a list word from 28 to 42 bits), which the area figures of the
       proposal left out.
     - major
     - The new RAM shapes are listed and the unit size is counted again.
     - ``dv/unit/common/sram_shapes.svh`` check of the RAM wrapper bench,
       ``make unit-size``
   * - 71
     - Offering a walker in the acceptance cycle puts the acceptance on the
       assignment and bank path, which the timing structure of the root
       table does not allow at 96 MHz.
     - major
     - Not built. Walkers are offered from the cycle after acceptance as
       before.
     - not built
   * - 72
     - The response of a hinted walk was not stated. A walk that starts at
       the hint never reads the operand, so its defect bit is unknown, and
       a growth find that stops at a tagged child named no root.
     - minor
     - A hinted response is a member with defect 0, which ``cq_grow`` does
       not use, and a growth find names the end of its walk as the root. A
       hint must lie in the tree of its operand.
     - assertions ``hinted_answer_member``, ``hint_in_tree_of_operand`` and
       ``tagged_find_answer`` of ``cq_uf_check``, tests ``uf_hint_passes``
       and ``uf_hint_after_link``

9 Direct Read Review
--------------------

A second change of the root table find path was reviewed against the
specification and the architecture before any RTL was written: 64
request entries, and a first read of side a of every hinted lane request
from one of four read slots in the cycle after acceptance, with no walker.
The reviewer found the handling of commit writes during a slot read, the
resumption of a stale hint at its parent, tie-breaking, the pass tags and
the per-port response order sound. The change was not built, because its
cost and the findings below outweigh its gain in the engine (finding 77),
so known issue 4 stays open with the rate of the root hints.

.. list-table:: Direct read findings
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - No.
     - Finding
     - Severity
     - Fix
     - Test or run
   * - 73
     - The assignment cursor cannot pass a side whose slot read is in
       flight, so four hinted finds followed by four unions delay three of
       the unions by 3 cycles with free walkers idle.
     - major
     - Let the cursor pass such sides and offer a fallback ahead of the
       window. Not built.
     - not built
   * - 74
     - With the walker reads of the proposal itself, about a third of the
       slot reads lose their bank, not a quarter, which brings the busy
       walkers to the size at which a 12-walker pool already throttled.
     - major
     - Share one read among slots of the same vertex, measure a probe,
       and start the pool at 16. Not built.
     - not built
   * - 75
     - Slot priority by entry index rather than age lets an older request
       lose its bank and hold the requests behind it.
     - minor
     - Rotate the priority by the oldest entry of the batch. Not built.
     - not built
   * - 76
     - The bank grant did not place the scrubber, whose idle bank cycles
       the slots would take.
     - major
     - Grant walkers, then slots, then the scrubber, and assert it. Not
       built.
     - not built
   * - 77
     - Growth lanes hold at most eight requests each, so the engine never
       fills more than 32 entries, and the 64-entry table gains nothing in
       the engine while it adds 76,000 to 210,000 cells across both graphs.
     - major
     - Grow the table only together with the lane rings, after a model of
       direct reads at 32 entries. Not built.
     - ``make profile`` (entries per cycle of growth)
   * - 78
     - The 64-entry build doubles the sides fed by the write slots, on the
       worst path of the unit, and adds a select level on the assignment
       path, none of it timed.
     - major
     - Time the 64-entry copy with ``make sta FLOW_VARIANT=units`` before
       building the slots. Not run.
     - not run
   * - 79
     - The proposed text gave 6 cycles for a hinted union, which answers
       in 7, and left out the growth-find condition of the pass-tag stop.
     - minor
     - To be corrected with the change. Not built.
     - not built

10 Window Queue Review
----------------------

A change of the window and frame units was reviewed against the
specification and the architecture before any RTL was written: a ring of
``3*MAX_DISTANCE`` slices, so the next window is copied from the pool while
the current one is decoded, a window queue of two entries that each graph
dispatches and decodes on its own, and a peel pointer per frame in
``cq_frame``. The reviewer found finishes against dispatches, release and
dispatch in one cycle, commit rounds of two windows, carries of one graph
while the other still decodes, full queues, epoch closures, bank locks,
holes, short closures and reset sound, and the ring capacity of ``3w``
enough at every ``MAX_DISTANCE``. The findings below were fixed in the
architecture before the RTL was written.

.. list-table:: Window queue findings
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - No.
     - Finding
     - Severity
     - Fix
     - Test or run
   * - 80
     - A peel pointer that moves on the undelayed ``done`` takes the stale
       ``final_layers`` of the finished decode as the count of the next
       buffer for up to six cycles, so records of the next window are
       released before that graph has peeled it.
     - critical
     - The pointer counts decodes and moves on the delayed ``done``, and
       both counts of a buffer are cleared when it takes its first commit
       round.
     - ``peel_after_commit``, ``toggle_to_pointer`` and
       ``release_within_count`` of ``cq_frame_check``, the ``frame_order``
       proof with independent engines, the ``lopsided_*`` top-level tests
       and ``make sustain-top``
   * - 81
     - An entry that keeps only whether its commit rounds were all sent
       starts them again when the second graph dispatches it while the
       first dispatch is still stalled on a full frame.
     - major
     - The entry keeps a dispatched and a finished bit per graph and a
       commit-started bit, and only the first dispatch starts the rounds.
     - ``commit_start_once``, ``release_after_both`` and
       ``one_window_ahead`` of ``cq_window_check``, and
       ``lopsided_load_d5`` with long TREADY-low bursts
   * - 82
     - Release during peeling counts every commit layer once the stream
       has ended and no tree is in flight, which leaves out a defect whose
       check is still in flight.
     - major
     - Section 8.2 now states what the RTL already did. Every commit
       layer is taken only once the last defect has left the check queue
       (``sequence_done``) and no slot is busy, so the RTL was not changed.
     - ``release_within_pending`` in ``cq_peel_check`` holds in the engine
       bench and the d5 tests, and fires in the d = 5 engine tests when the
       count follows the end of the intake instead.
   * - 83
     - The RAM table still gave the ring as 34 x 144.
     - minor
     - 51 x 144 at ``MAX_DISTANCE`` 17 in the same five macros, and
       15 x 12 in flops at 5.
     - ``make sta FLOW_VARIANT=units``
   * - 84
     - After a closure, which commits every layer it holds, the next window
       needs up to ``2w`` new slices and may still wait for part of its
       copy.
     - minor
     - Stated in the architecture as the cost of a closure.
     - none, performance only

11 Window Queue of Three Entries
--------------------------------

A window queue of three entries and a ring of ``4*MAX_DISTANCE`` slices,
so that the window after next is copied and formed while the oldest is
decoded and a graph can run up to two windows ahead, was reviewed against
the specification and the architecture before any RTL was written. The
reviewer found record order, carries, window formation, bank locks and the
frame pointers sound, and no cycle of waits, because every wait points to
an older window and only one window has commit rounds open. The findings
are listed below.

.. list-table:: Findings on the window queue of three entries
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - No.
     - Finding
     - Severity
     - Fix
     - Test or run
   * - 85
     - The ring of ``4w`` holds three normal windows only. After a closure
       of more than ``w`` layers the window after next needs more slices
       and waits for the release of the oldest.
     - major
     - The loader allocates only while the ring has room, as before, and
       section 5.1 states the closure case, up to ``6w`` slices for two
       closures of ``2w`` layers.
     - ``entry_slices_fit`` and ``ring_not_overfull`` of
       ``cq_window_check``, ``window_closure_ring_full_d5``
   * - 86
     - When the oldest window is released while a graph streams a newer
       one, the loaded count and the offset past the older windows must
       drop together, or a slice still being copied can be read.
     - major
     - Both drop on the clock edge of the registered release.
       ``ring_read_loaded`` is decided from a loaded bit per slice kept in
       the checker, and ``ring_read_live`` checks that a read lies in the
       span of its window.
     - ``ring_read_loaded`` and ``ring_read_live``. A copy in which the
       offset drops one cycle before the count passes
       ``window_release_offset_d5`` and the other window tests, so the
       hazard is guarded by the assertions alone
   * - 87
     - The proposal gave no macro for the ring of 68 x 144.
     - minor
     - Five 256 x 32 macros in one row per graph, no next-read port, and
       68 round descriptors in flops (section 4.2).
     - ``make sta FLOW_VARIANT=units``, ``make pnr UNIT=cq_window``
   * - 88
     - How a graph finds the oldest entry it has not decoded when a slot is
       used again was not defined.
     - major
     - The queue counts entries from the oldest: live, dispatched and
       finished per graph, and sent. A release lowers every count in the
       cycle it frees the slot.
     - ``two_windows_ahead`` and ``commit_single_open``
   * - 89
     - The gain was not shown. A graph two ahead only grows, because its
       peel waits for a record buffer.
     - remark
     - Measured before the merge, known issue 2.
     - ``make sustain-top``, ``make sustain-long``
   * - 90
     - Reset while a graph leads by two windows.
     - remark
     - Every count of the queue is reset.
     - ``window_reset_lead_two_d5``
   * - 91
     - Cover points for the new states were asked for.
     - remark
     - ``cover_window_lead_two``, ``cover_window_commit_frame_full`` and
       ``cover_window_release_newest_streams``.
     - ``make coverage``
   * - 92
     - Three epochs while a graph leads, with BUSY.
     - remark
     - None needed.
     - ``window_lead_two_epochs_d5``

12 Pool Shedding
----------------

The rule that a persistent overrun drops one run of rounds until half of
the event pool is free was reviewed against the specification and the
architecture before any RTL was written. The reviewer found records, epochs,
the late check, bank locks, the reference, the transition and span flags,
the descriptor queue and reset in mid-run sound, and showed that a shed run
always ends, because at least 33 stored rounds lie ahead of it. The findings
are listed below.

.. list-table:: Findings on pool shedding
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - No.
     - Finding
     - Severity
     - Fix
     - Test or run
   * - 93
     - A final-readout round that arrives while the pool sheds is dropped
       although the pool has room, so the shot closes without its
       data-qubit readout.
     - major
     - A final-readout round is dropped only when the pool is full.
     - ``drop_when_decided`` and ``drop_only_when_decided`` of
       ``cq_ingress_check``. No test brings a final-readout round into a
       shed run
   * - 94
     - Shedding after every overrun turns a one-round overrun into a hole
       of 18 to 35 rounds, whose next stored round holds every data error
       of the hole.
     - major
     - Only a drop that follows the previous drop by fewer than
       ``POOL_DEPTH`` stored rounds sets the shed state, so a single
       overrun drops as before. The logical failure rate with overruns is
       not measured (known issue 2).
     - ``shed_set`` of ``cq_ingress_check``, ``overrun_recovery_d17``
   * - 95
     - When the shed state changes was not stated. A discarded packet
       whose first beat was decided as dropped would set it.
     - minor
     - Only an accepted round changes the shed state and the count of
       stored rounds.
     - ``shed_held`` of ``cq_ingress_check``
   * - 96
     - The proposed assertion checked one direction only, so a copy that
       never sets the shed state would pass it.
     - minor
     - The drop decision is asserted in both directions, and the shed
       state and count after every acceptance.
     - ``drop_when_decided``, ``drop_only_when_decided``, ``shed_set``,
       ``shed_clear``, ``shed_count_update``, ``cover_pool_shed``
   * - 97
     - The OVERRUN definition and the opening rule of interface section 4.3
       were left as before, and ``POOL_RESUME`` was missing from the
       register header.
     - minor
     - Interface sections 4.3 and 8 and ``cq_regs.h`` updated.
     - none, text
   * - 98
     - At 1,614 cycles a window against 1,632 cycles of arrivals the backlog
       drains, but only by about 0.19 rounds a window.
     - remark
     - The proposal's reason was restated. Without shedding the drops did
       not end within 10,000 rounds.
     - ``overrun_recovery_d17``

13 Deeper Growth Lanes
----------------------

Vertex rings and result collectors of 16 entries instead of eight, with the
request FIFOs of the lanes kept at eight so that growth holds at most 32
requests in the root table, were reviewed twice against the specification
and the architecture before any RTL was written. The first review found
three points that the change had to settle, and the second reviewed the
settled change. The reviewer of the second found the release floor, the
find slots, the load round, the pass tags, the flush and the root table
bound sound, and no circular wait with every result FIFO full. The findings
are listed below.

.. list-table:: Findings on the deeper growth lanes
   :header-rows: 1
   :widths: 6 40 10 26 18

   * - No.
     - Finding
     - Severity
     - Fix
     - Test or run
   * - 99
     - The release floor must hold for a defect that waits in a deeper lane
       ring without request credit.
     - major
     - Shown not to arise. A defect enters its ring and its request
       register in the same cycle, so a defect not yet accepted is on the
       defect stream or in its request register, and the floor rule stays
       (section 6.3).
     - ``link_after_its_defects``, the engine testbench at d = 17
   * - 100
     - The depth rule of a group FIFO apart from its collector was not
       given.
     - major
     - Section 6.3 lists the credit of every lane and collector buffer.
       The group FIFO keeps its own room check, because groups of one lane
       each can fill it while every lane has credit.
     - ``vertex_group_room`` fires on a d = 17 copy without that room
       check, and ``cq_fifo_check`` on every FIFO
   * - 101
     - The checks of ``cq_grow`` encode the depth of eight and would
       misalign at 16.
     - major
     - Depths and count widths are taken from ``cq_grow_pkg`` in the lanes,
       the datapath and ``cq_grow_check``.
     - ``make -C dv/unit/engine test`` with assertions on
   * - 102
     - With the ring as deep as the collector, a fault copy of the ring
       credit cannot fail, because the collector credit binds first.
     - major
     - The ring credit fault was run on a copy with a ring of eight, where
       ``ring_credit_kept`` fires. ``ring_within_collector`` asserts that a
       lane holds no more vertices than the collector credit allows, and
       cover points mark a used-up collector credit.
     - scratch copies at d = 5, ``cover`` points in every engine part
   * - 103
     - Two sentences of section 6.3 gave the old depths and a wait on a
       full ring, and the load condition was not stated in full.
     - minor
     - Both sentences updated, and the load condition is given once.
     - none, text
