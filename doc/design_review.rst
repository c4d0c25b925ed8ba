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
kept in the known-issues list of the README.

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
     - not covered while growth runs one lane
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
with a failing case. Each is resolved in the architecture (section 3.5) and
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
in section 3.5 or in the test plan and covered by the test in the last
column.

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
       defined, so the 7-cycle figure and the older wording of section 6.1
       described the same cycle, and no test checked the figure.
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
       section 3.5.
     - none needed

The review also pointed out that the walker pool figures of section 6.1
and the README were measured with offers in the acceptance cycle. They
were measured again by ``make profile`` on this design.
