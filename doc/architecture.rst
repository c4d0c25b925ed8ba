..
   ============================================================================
   architecture.rst  Units, internal boundaries, memories and budgets
   ============================================================================

Chandalar-QEC Architecture
==========================

1 Block Diagram
---------------

Rounds enter through ``cq_ingress``, wait as events in its pool, and move in
order into the slice ring of ``cq_window``. The window forms decode windows
and streams the defects of each graph into that graph's engine, which grows
clusters (``cq_grow`` with ``cq_uf`` and ``cq_graph``) and peels them
(``cq_peel``). Corrections are accumulated per round in ``cq_frame``, and
``cq_egress`` sends the records. ``cq_cfg`` holds the banks and the register
file, and ``cq_status`` the errors, counters and interrupt.

.. code-block:: text

                  +-----------+      +-----------+
   APB ---------->|  cq_cfg   |----->| cq_status |----> irq
                  +-----------+      +-----------+
                     | banks, arm
                     v
   AXIS in  +------------+  desc  +-----------+  defects  +------------------+
   -------->| cq_ingress |------->| cq_window |---------->| engine X         |
            |  pool      |<-------|  ring     |<----------| grow uf graph    |
            +------------+  free  |           |  carries  | peel             |
                                  |           |---------->+------------------+
                                  |           |<----------| engine Z         |
                                  +-----------+           +------------------+
                                        | commit               | toggles
                                        v                      v
                                  +-----------+  records +-----------+
                                  | cq_frame  |--------->| cq_egress |----> AXIS out
                                  +-----------+          +-----------+

2 Units
-------

The units and their instance counts are listed below. Every boundary
between units is a SystemVerilog interface with modports, and ``cq_top``
has flat ports.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Count
     - Role
   * - ``cq_ingress``
     - 1
     - packet reassembly, sequence checks, events, event pool, descriptors
   * - ``cq_cfg``
     - 1
     - APB register file, two banks, validation, arming, bank locks
   * - ``cq_status``
     - 1
     - sticky errors, counters, latency and backlog, interrupt
   * - ``cq_window``
     - 1
     - slice ring, window formation, defect streams, carries, commit
   * - ``cq_graph``
     - 2
     - arithmetic decoding graph with one query port per lane and one for
       peel
   * - ``cq_uf``
     - 2
     - banked root table, union by size, path halving, cluster state
   * - ``cq_grow``
     - 2
     - weighted growth in half-edge steps, boundary FIFO, support table
   * - ``cq_peel``
     - 2
     - spanning trees, peeling, correction routing, round release
   * - ``cq_frame``
     - 1
     - ping-pong record images, frame toggles, logical flips, release
   * - ``cq_egress``
     - 1
     - record header, AXI4-Stream output, retirement

3 Internal Boundaries
---------------------

3.1 Banks and arming
~~~~~~~~~~~~~~~~~~~~

``cq_bank_if`` carries both banks, the active bank index and the epoch
number from ``cq_cfg``. A bank never changes while a round of its epoch is
in flight, because it stays locked until the last record of that epoch is
sent. Every unit selects the bank by the index carried with the round or
decode it works on.

``cq_arm_if`` joins ``cq_cfg``, ``cq_ingress`` and ``cq_egress``. The
pending flag, pending bank and activation round come from flops in
``cq_cfg``. ``claim`` is high from the cycle in which a qualifying first
beat is taken (combinationally in that cycle) until the packet is accepted
or discarded. ``activate`` pulses in the cycle the claiming packet is
accepted, and ``cq_cfg`` switches the active bank and the epoch on that
clock edge. ``reject_late`` pulses when the late check fails. ``accept``
pulses once per accepted round and ``retire`` once per record sent, each
with the bank of the round, and ``cq_cfg`` keeps one outstanding count per
bank from them.

3.2 Descriptors and pool
~~~~~~~~~~~~~~~~~~~~~~~~

``cq_desc_if`` presents the head of the descriptor queue (``cq_desc_t``)
with valid and ready. A stored round names its pool slot. A dropped run
names its first round and its length, and carries the flags of its first
round. Dropped rounds that follow each other with no flag, in one epoch,
may share one run descriptor. A run is pushed as soon as it is the only
entry left, so the window never waits on an open run, and a dropped
final-readout round is always a run of its own. The window reads a slot one 64-bit
word at a time (word ``m`` is packet beat ``m``, already turned into
masked events), with the data ``SRAM_LATENCY`` cycles after the request,
and pulses ``free`` once per stored round when it no longer needs the slot.
Slots are freed in allocation order.

3.3 Defect streams
~~~~~~~~~~~~~~~~~~

For each decode, ``cq_window`` sends each graph's defects twice through
``cq_defect_if``: first to ``cq_grow``, then, after growth has finished,
to ``cq_peel``. Defects come in ascending address, one per beat, with the
window geometry (``cq_geometry_t``) on every beat and ``last`` on the final
one. A graph without defects gets one beat with ``empty`` and ``last``
set. The geometry of each kind of window is listed below.

.. list-table:: Window geometry by formation rule
   :header-rows: 1

   * - Window
     - ``closure``
     - ``top``
     - ``commit_layers``
   * - normal
     - 0
     - ``TOP_OPEN_DISCARD``
     - ``w``
   * - closure at a stored final-readout round
     - 1
     - ``TOP_CLOSED``
     - all layers
   * - closure at a dropped final-readout round
     - 1
     - ``TOP_OPEN_DISCARD``
     - all layers
   * - epoch closure
     - 1
     - ``TOP_OPEN_CARRY``
     - all layers The engine unit pulses ``done`` once when it has finished with the
decode, after every request it made has completed. The next decode of a
graph starts only after its peel is done, because peeling reads the
support table and the root table of the decode it peels. Vertex layers are
relative to the window.

3.4 Graph queries
~~~~~~~~~~~~~~~~~

``cq_graph_if`` has one query port per grow lane and one for peel. A query
names a live vertex, and its six local edges (``cq_edge_list_t``, local
order) come back exactly ``GRAPH_LATENCY`` cycles later. There is no
backpressure. ``cq_grow`` drives the geometry of the current decode, which
stays stable until the next decode begins. Every field of an absent edge is
zero, ``pos`` is zero on spatial edges, and the qubit fields and ``dead``
are zero on time edges.

3.5 Root table requests
~~~~~~~~~~~~~~~~~~~~~~~

``cq_uf_if`` has ``GROW_LANES`` (4) request ports for growth and one find
port for peel. ``decode_start`` pulses once before the first request of a
decode, with no request in flight, and makes every vertex a non-member
without touching the RAM. ``init_done`` rises after the sweep that follows
reset and stays high. The operations are listed below.

.. list-table:: Root table operations
   :header-rows: 1

   * - Operation
     - Effect
     - Response
   * - ``UF_DEFECT a``
     - ``a`` becomes a root with size 1, parity 1, defect 1, no boundary,
       no anchor and lowest layer of ``a``
     - ``active_delta`` +1
   * - ``UF_FIND a``
     - path halving only
     - membership and defect bit of ``a``, root state of its cluster
   * - ``UF_UNION a b``
     - ``a`` is a member. A non-member ``b`` joins the cluster of ``a``
       (``joined`` set). Two clusters link by size, the lower root staying
       on equal sizes. Parity XOR, boundary OR, anchor minimum, lowest layer
       minimum, sizes add
     - root state after the union, ``active_delta``
   * - ``UF_BOUNDARY a e``
     - sets the boundary flag of the cluster of ``a`` and takes
       ``(a, e)`` as anchor when it is lower than the current one
     - root state, ``active_delta``

``active_delta`` is the change in the number of active clusters, so
``cq_grow`` keeps the running count without reading roots. A request
waiting for ready is held stable. The peel port takes finds only. A union
or boundary request whose ``a`` is not a member answers ``member`` low and
changes nothing, and a defect request must name a non-member. ``defect`` in
a response is the defect bit of ``a``.

Requests take effect in the order they are accepted. Requests accepted in
one cycle take effect in ascending port order, lane 0 first and the peel
port last. Each response reports the state right after its own request took
effect, as if the requests had been applied one at a time in that order.
Requests on one port complete in order with a response each, and a port
gets at most one response per cycle.

Every port is ready while the request table has room for a request on
every port and no generation change is pending, so ready never depends on
valid. The table holds 64 requests at ``MAX_DISTANCE`` 17 and 16 in the
reduced build. The requests of one cycle take consecutive entries. Each
entry walks its operands to their roots with path halving, ``a`` always and
``b`` for a union, and the entries commit in table order. Defect, union and
boundary requests commit one per cycle at the head of the table, as the
commit stage is the only writer of roots and new members. A find at the
head commits together with the finds behind it, up to one per port, as
long as each of them has reached its root, because a group of finds writes
nothing. ``cq_grow`` keeps the kinds apart (defects while loading, finds in
a pass, unions and boundary requests in the union phase, finds only on the
peel port), so finds run up to five per cycle and unions one per cycle. A
mix of kinds gives the same responses at a lower rate. On an idle table
a find answers 6 cycles after it is accepted when it names a root, and 4
cycles more for every link it follows.

The conflicts between requests in flight are resolved as listed below.

.. list-table:: Root table serialization
   :header-rows: 1
   :widths: 34 66

   * - Conflict
     - Resolution
   * - walks on one bank in one cycle
     - The bank reads for the oldest entry, and the others wait.
   * - walks waiting on one word
     - A walk that has waited a full cycle for a word takes the data of
       another entry's read of that word, so finds that meet at one root
       share its reads.
   * - finds that end at one root
     - They commit in one group and report the same root state.
   * - unions on one root
     - They commit in consecutive cycles in acceptance order. Each one
       takes the root words written by the commit before it from the two
       write slots, ahead of the RAM.
   * - a root linked under another root after a walk found it
     - The root is locked out of the commit, and the walk follows the new
       parent from the next cycle (from the write slot, without a read,
       when that commit wrote the parent). A union commits only on roots
       that are current.
   * - two commit writes in one bank
     - The second write waits one cycle, and nothing commits in that
       cycle.
   * - path halving writes in one bank
     - One per cycle goes to a two-entry buffer of the bank, and the rest
       are dropped, as halving only shortens paths.

The table has eight banks of ``VERTEX_MAX/8`` words. Vertex ``a`` sits at
word ``a >> 3`` of bank ``(a + S*(a >> 3)) mod 8``, where ``S`` is the
smallest odd constant, chosen at elaboration, for which the two ends of
every spatial and time edge fall in different banks (5 at
``MAX_DISTANCE`` 17). Per-decode validity comes from 6-bit generation tags,
and a background scrubber clears stale tags in idle bank cycles.

3.6 Support table lookups
~~~~~~~~~~~~~~~~~~~~~~~~~

``cq_edge_if`` lets ``cq_peel`` read the full bit of an edge from the
support table of ``cq_grow`` after growth, with the answer exactly
``EDGE_LOOKUP_LATENCY`` cycles after the request. It also carries ``G``,
the number of growth steps of the decode.

3.7 Corrections, carries and release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cq_correction_if`` carries the spatial frame toggles of commit layers
from one ``cq_peel`` to ``cq_frame``, with valid and ready. Its
``final_layers`` count rises from 0 during peeling, reaches the number of
commit layers before ``done``, and returns to 0 after ``done``.
``cq_carry_if`` carries carried positions to ``cq_window``, all of them
before ``done``.

3.8 Commit and records
~~~~~~~~~~~~~~~~~~~~~~

When ``cq_window`` dispatches a decode, it first sends the round
descriptors (``cq_round_t``) of the commit layers to ``cq_frame`` through
``cq_commit_if``, in round order, the closure flag added and the stamp set
to the acceptance time of the window's last round (for a dropped run, of
its newest round). Growth may start while the commit rounds are still being
sent, and the peel stream waits until every commit round was accepted, so
the frame always holds a buffer before the first toggle. ``cq_frame`` holds ready
low while no record buffer is free. It releases round ``j`` of a buffer to
``cq_egress`` once ``final_layers`` of both graphs exceeds ``j``, after
every record of the older buffer. ``cq_record_if`` presents the header of
each released record and then its record image, beat by beat, with the
header bits zero. ``cq_egress`` merges the header into beat 0.

3.9 Status and registers
~~~~~~~~~~~~~~~~~~~~~~~~

``cq_status_if`` carries one-cycle event pulses from ``cq_ingress``,
``cq_cfg`` and ``cq_egress`` and the free-running cycle count from
``cq_status``. ``cq_reg_if`` forwards APB accesses in the status address
range from ``cq_cfg`` to ``cq_status``, which answers in the same cycle.

4 Memories
----------

Every RAM sits behind ``cq_sram_1p`` or ``cq_sram_2p``. Reads return data
``SRAM_LATENCY`` (2) cycles after the request, one cycle in the macro and
one in a register after it. For synthesis the wrappers tile IHP SG13G2
macros of at most 1,024 words and build arrays of at most 4,096 bits from
flops. Per-decode state is made valid by generation tags, never by sweeping
a RAM, and every RAM whose contents steer control is swept once after
reset.

The reset sweep of the root table writes one word of every bank per cycle.
Its lengths are listed below.

.. list-table:: Root table reset sweep
   :header-rows: 1

   * - ``MAX_DISTANCE``
     - Words per bank
     - Sweep
     - ``init_done`` after reset
   * - 17
     - 612
     - 612 cycles
     - 613 cycles
   * - 5
     - 15
     - 15 cycles
     - 16 cycles
