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
     - weighted growth in half-edge steps on four lanes, boundary FIFO,
       fusion store, banked support table
   * - ``cq_peel``
     - 2
     - spanning trees, peeling, correction routing, round release
   * - ``cq_frame``
     - 1
     - ping-pong record images, frame toggles, logical flips, release
   * - ``cq_egress``
     - 1
     - record header, AXI4-Stream output, retirement

``cq_ingress`` is built from three modules, listed below. The first holds
the packet context, and the other two follow its accept decision.

.. list-table:: Modules of cq_ingress
   :header-rows: 1

   * - Module
     - Role
   * - ``cq_ingress``
     - beat count, sequence classification, arm check, accept or drop,
       pool allocation, new descriptor, status pulses
   * - ``cq_ingress_events``
     - events of each beat against the reference round, event pool
   * - ``cq_ingress_queue``
     - run merging, descriptor RAM, queue head, TREADY from the occupancy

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
     - all layers

A window is dispatched as soon as its last slice is allocated and the
window is formed, whether or not the pool copy of that slice has landed.
The stream reads the layers in order and holds each read until the loaded
count of the ring covers the slice. Carries are applied to layer 0 as it is
read, so a carry into a slice can never land ahead of its copy. This
matters for an epoch closure formed on the allocation of the first slice
of the new epoch, whose carries flip that slice.

The engine unit pulses ``done`` once when it has finished with the
decode, after every request it made has completed. The next decode of a
graph starts only after its peel is done, because peeling reads the
support table and the root table of the decode it peels. ``cq_grow``
clears both tables for the next decode as soon as that peel is done, so the
first defect of the next decode is taken in the cycle after its geometry
arrives (section 6.2.5). Vertex layers are relative to the window.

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
       no anchor, and the layer of ``a`` as lowest layer and lowest defect
     - ``active_delta`` +1
   * - ``UF_FIND a``
     - path halving only
     - membership and defect bit of ``a``, root state of its cluster
   * - ``UF_UNION a b``
     - ``a`` is a member. A non-member ``b`` joins the cluster of ``a``
       (``joined`` set). Two clusters link by size, the lower root staying
       on equal sizes. Parity XOR, boundary OR, anchor minimum, lowest layer
       and lowest defect minimum, sizes add. A joining ``b`` leaves the
       lowest defect unchanged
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
valid. The table holds 32 requests at ``MAX_DISTANCE`` 17 and 16 in the
reduced build. The requests of one cycle take consecutive entries. The
operands of each entry, ``a`` always and ``b`` for a union, are walked to
their roots with path halving by walkers of a pool apart from the table, and
the entries commit in table order. Defect, union and boundary requests
commit one per cycle at the head of the table, as the commit stage is the
only writer of roots and new members. A find at the head commits together
with the finds behind it, up to one per port, as long as each of them has
reached its root, because a group of finds writes nothing. ``cq_grow`` sends
defects while loading and mixes the finds of a pass with the unions and
boundary requests of its step (section 6.2.1), while the peel port sends
finds only. Up to five finds are accepted in one cycle and unions commit one
per cycle, and a union at the head holds the finds behind it until it
commits. On an idle table a find answers 7 cycles after it
is accepted when it names a root, and 4 cycles more for every link it
follows. A request that has to wait for a walker answers later by the
cycles it waits after its first offer.

The conflicts between requests in flight are resolved as listed below.

.. list-table:: Root table serialization
   :header-rows: 1
   :widths: 34 66

   * - Conflict
     - Resolution
   * - walks on one bank in one cycle
     - The bank reads for the oldest walk, and the others wait. A walk is
       older when its entry is nearer the head, side ``a`` before side ``b``.
   * - walks waiting on one word
     - A walk that has waited a full cycle for a word takes the data of
       another walk's read of that word, so finds that meet at one root
       share its reads.
   * - sides waiting for a walker
     - Free walkers are given in table order, and no younger side takes a
       walker while an older one waits.
   * - walks ending on one hand-off port in one cycle
     - The older end goes to its side, and the younger walker holds its end
       for a later cycle.
   * - finds that end at one root
     - They commit in one group and report the same root state.
   * - unions on one root
     - They commit in consecutive cycles in acceptance order. Each one
       takes the root words written by the commit before it from the two
       write slots, ahead of the RAM.
   * - a root linked under another root after a walk found it
     - The root is locked out of the commit. A finished side moves to the
       new parent in the next cycle and takes its root word from the other
       write slot, without a read. A walk in progress follows the new parent
       with a read. A union commits only on roots that are current.
   * - two commit writes in one bank
     - The second write waits one cycle, and nothing commits in that
       cycle.
   * - path halving writes in one bank
     - One per cycle goes to a two-entry buffer of the bank, and the rest
       are dropped, as halving only shortens paths.

The table has eight banks of ``VERTEX_MAX/8`` words, where
``VERTEX_MAX = 2*MAX_DISTANCE*STAB_MAX`` is the number of vertices of a
window of the largest size. Vertex ``a`` sits at
word ``a >> 3`` of bank ``(a + S*(a >> 3)) mod 8``, where ``S`` is the
smallest odd constant, chosen at elaboration, for which the two ends of
every spatial and time edge fall in different banks (5 at
``MAX_DISTANCE`` 17). Per-decode validity comes from 6-bit generation tags,
and a background scrubber clears stale tags in idle bank cycles.

Each entry holds a state for each of its two operand sides, listed below.
Side ``a`` is walked for every request but a defect, and side ``b`` for a
union only.

.. list-table:: Side states of a request entry
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning
   * - ``SIDE_NONE``
     - The operand is not walked, or the entry is free.
   * - ``SIDE_WAIT``
     - The operand needs a walker and has none.
   * - ``SIDE_WALK``
     - A walker of the pool walks the operand.
   * - ``SIDE_DONE``
     - The walk has ended. The side holds the end vertex, its word, the
       defect bit of the operand, whether the end vertex is still the
       operand itself and whether the word carries the pass of the request.

An assignment cursor marks the first entry that may still have a waiting
side. It is kept as an offset from the head, from 0 to ``UF_ENTRIES``, so
that an empty and a fully assigned table differ and the cursor never falls
behind the head. In every cycle the ``UF_PORTS`` (``GROW_LANES + 1``)
entries from the cursor that were in the table at the start of the cycle
are offered the free walkers in table order, side ``a`` before side ``b``,
and the free walkers are taken lowest index first. The first side that gets
no walker stops every younger one. A walked side is loaded in ``SIDE_WAIT``,
so a request is first offered walkers in the cycle after its acceptance,
which keeps the port ready and the count of accepted requests out of the
assignment logic. The walk of a side starts in the cycle in which it takes a
walker. The assignment gives a walker its start vertex and side only. The
walker reads the pass of its request from the entry of that side, which is
not loaded again until the request has committed. The cursor then advances over the offered entries whose sides all
have a walker, never past the entries of the table at the start of the
cycle, and drops by the number of entries that commit in the cycle.

The timing of a lone find on a root of an idle table, accepted in cycle
``A``, is listed below. Every link adds 4 cycles between the first read and
the end of the walk.

.. list-table:: Lone find on an idle table
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Step
   * - ``A``
     - The request is accepted, written to its entry and side ``a`` is
       loaded in ``SIDE_WAIT``.
   * - ``A+1``
     - Side ``a`` takes the lowest free walker, which requests its first
       read.
   * - ``A+5``
     - The word returns, it is a live root, and the end is handed to the
       side.
   * - ``A+6``
     - The side is ``SIDE_DONE`` and the find commits at the head.
   * - ``A+7``
     - The response is valid on the port.

A walker reads the word of its cursor, halves the path, and takes a commit
write to its cursor in place of a read still in flight. Its walk ends on the
return of its last read, when the word is a live root or the operand is not
a member. A growth find also ends on a child tagged with its pass, and the
pass tag rules of section 6.2.1 apply to every walker and finished side.
The end is handed to the side in that cycle, merged with the write slots of
the same cycle, and the side is ``SIDE_DONE`` from the next cycle.
The walker is free from the next cycle as well, after the last read of its
walk has returned, so no read of a finished walk can reach a new owner. A
walker never waits for the commit of its request.

Ends reach the sides through ``UF_HANDOFFS`` (4) hand-off ports. Side ``s``
of entry ``e`` listens to port ``(e + 2*s) mod 4``, so consecutive finds and
the two sides of a union use different ports. A walker whose port is taken
by an older walk in the same cycle holds its end and follows the write slots
until the port is free.

A finished side compares its vertex with the two write slots in every
cycle. A root word written to the vertex replaces the word of the side. A
child word moves the side to the new parent, and the commit that wrote it
wrote the root word of that parent in the other slot, which the side takes.
While the end vertex is still the operand, the side also takes the defect
bit of the written word, so an operand that joined a cluster after its walk
keeps its own defect bit. A compare is used rather than a new walk at the
head because a new walk would add a read of at least 4 cycles to every
union that follows another union on the same root, the case that the
forwarding at the head exists for. The compare costs two vertex compares per
side.

The two write slots hold the logical pair of one commit. When both words
fall in one bank, the bank writes slot 0 in the cycle after the commit, and
the second word moves to slot 0 in the cycle after that, with no commit in
between. Both words are in the slots in the first of these cycles, so a
child word is never seen without the root word of its parent. Sides, group
members and the head take words from the slots, never from the RAM port.

The sizes and bounds of the pool are listed below.

.. list-table:: Root table sizes and walk bounds
   :header-rows: 1
   :widths: 40 30 30

   * - Parameter
     - ``MAX_DISTANCE`` 17
     - ``MAX_DISTANCE`` 5
   * - ``UF_ENTRIES``, requests
     - 32
     - 16
   * - ``UF_POOL``, walkers
     - 24
     - 8
   * - ``UF_HANDOFFS``, hand-off ports
     - 4
     - 4
   * - ``UF_WAIT_BOUND``, cycles
     - 53
     - 29
   * - ``UF_WALK_BOUND``, cycles
     - 65
     - 35

The bounds follow from the height of the trees. Union by size at least
doubles the cluster below the cursor with every link, so a walk follows at
most ``UF_HEIGHT = floor(log2 VERTEX_MAX)`` links (12 at ``MAX_DISTANCE`` 17, 6 at
5). The oldest walk is never held by a bank or a hand-off port, so it
returns its first word 4 cycles after its start and takes 4 cycles per
link. The oldest waiting side therefore gets a walker within
``UF_WAIT_BOUND = 4*(UF_HEIGHT+1) + 1`` cycles of becoming the oldest
waiting side, one cycle after the oldest walk ends. The count starts in a
cycle in which the side is in ``SIDE_WAIT``, so the cycle of acceptance is
not part of it. Side ``b`` of the head can wait one cycle per read behind
side ``a``, so a walk at the head ends within
``UF_WALK_BOUND = 5*(UF_HEIGHT+1)`` cycles of its start, or of the cycle its
request reached the head when that is later. The checker asserts both
bounds.

3.6 Support table lookups
~~~~~~~~~~~~~~~~~~~~~~~~~

``cq_edge_if`` lets ``cq_peel`` read the full bits of the local edges of one
vertex from the support table of ``cq_grow`` after growth. It also carries
``G``, the number of growth steps of the decode. Its signals are listed
below.

.. list-table:: Support table lookup signals
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``req_valid``, ``req_ready``
     - peel to grow, grow to peel
     - request handshake
   * - ``req_present[e]``, ``req_addr[e]``
     - peel to grow
     - present bit and edge address of local edge ``e`` of one vertex, as
       ``cq_graph`` returns them
   * - ``rsp_valid``, ``rsp_full[e]``
     - grow to peel
     - one response per accepted request, in request order, with the full
       bit of slot ``e`` at the end of growth (0 for an absent slot)
   * - ``steps``
     - grow to peel
     - ``G``
   * - ``done``
     - peel to grow
     - pulses with the ``done`` of ``cq_peel``, after which the peel reads
       neither table of the decode

Lookups are made only after the growth ``done`` of the decode being peeled
and before the peel ``done``. ``cq_grow`` holds ``req_ready`` high from its
own ``done`` until the support generation advances and low at every other
time. The generation advances once the peel ``done`` has been seen and the
root table and the scrub allow it, which is usually a few cycles later and
well before the next decode is dispatched. The checker asserts that no
lookup is accepted after the peel ``done``.
Responses cannot be stalled. ``cq_grow`` answers every lookup exactly
``EDGE_LOOKUP_LATENCY`` (3) cycles after acceptance and takes one vertex
per cycle. ``cq_peel`` must not rely on the fixed latency. It keeps at most
``EDGE_LOOKUP_DEPTH`` requests outstanding and accepts every response.
``EDGE_LOOKUP_DEPTH`` equals ``EDGE_LOOKUP_LATENCY``, the smallest number
that keeps one lookup per cycle. A response frees its credit for a request
in the same cycle, so ``req_valid`` depends combinationally on ``rsp_valid``.
At a longer latency the credits stall the requests.

3.7 Growth lanes
~~~~~~~~~~~~~~~~

``cq_grow`` runs ``GROW_LANES`` (4) lanes. Each lane has its own root table
port and graph query port and sends at most one edge token per cycle to the
support table. The boundary FIFO hands out up to four vertices per cycle.
Every popped group is sorted, so lane 0 takes the lowest address, and a
group is handed over only when every lane it needs can take its vertex.
The defect load deals defects to the lanes in turn, and fusion events leave
the store while their pass runs, up to four per cycle in store order. A lane
takes a fusion event before a popped vertex. Collectors put
the survivors of each group and the joined members of each event group back
into that order before they re-enter the boundary FIFO. A collector pairs
each group with the next result of every lane the group names, so a group
is handed over only while its collector has room for one more group as well
as credit in each of its lanes. Groups of one lane each can otherwise fill
the group FIFO of eight while every lane still has credit. The fusion store
takes the events of one cycle together, in lane order, or drops them
together and flags the pass for the recovery scan.

``cq_grow`` itself holds the step control. Its state machine, the step and
pass numbers, the active count, the take limits, the tail flags and the
overflow flag decide what the lanes do in each phase. ``cq_grow_datapath`` contains the
lanes, the dispatch of vertex and event groups, the support table, the
collectors, the boundary FIFO and the fusion store, and reports counts and
idle flags back to the step control. The modules of ``cq_grow`` are listed
below.

.. list-table:: Modules of cq_grow
   :header-rows: 1

   * - Module
     - Role
   * - ``cq_grow``
     - phase state machine, step, counts, defect load, scrub and scan credit
   * - ``cq_grow_datapath``
     - vertex and event dispatch, lanes, support table, collectors, boundary
       FIFO, fusion store
   * - ``cq_grow_lane``
     - root table requests, graph queries and edge tokens of one lane
   * - ``cq_grow_support``
     - banked support table, its update pipelines, sweep and scrub
   * - ``cq_grow_collapse``
     - steps applied by each pass (section 6.2.2)
   * - ``cq_grow_collect``
     - return of one lane group to its original order
   * - ``cq_grow_wide_queue``
     - boundary FIFO and fusion store, four interleaved RAM queues each
   * - ``cq_grow_queue``
     - one RAM queue with its prefetch buffer

The support table has 16 banks with one read and one write port each.
Spatial edges use banks 0 to 7 and time edges banks 8 to 15. Within its
group an edge has the index ``x`` (the edge address, less
``SPATIAL_EDGES`` for a time edge) and sits at word ``x >> 3`` of bank
``(x + S*(x >> 3)) mod 8``. The stride ``S`` is the smallest odd value,
chosen at elaboration, for which the four spatial edges of a plaquette
(index offsets 0, 1, ``MAX_DISTANCE`` and ``MAX_DISTANCE + 1``) and the two
time edges of a vertex (``STAB_MAX`` apart) never share a bank. Both strides
are 1 at ``MAX_DISTANCE`` 17 and 5. The present local edges of every
vertex therefore fall in distinct banks, and a lookup reads all six in one
cycle.

Lanes that meet on one bank are served in the order given by the internal
ordering rules of Decoding Algorithm (section 3.4), and a held token
stays unchanged until it is granted. Every bank is a read-modify-write
pipeline that forwards its last three writes to a read of the same word,
so one grant per bank and cycle is safe.

3.8 Corrections, carries and release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cq_correction_if`` carries the spatial frame toggles of commit layers
from one ``cq_peel`` to ``cq_frame``, with valid and ready. Its
``final_layers`` count rises from 0 while trees are still being peeled, as
commit layers become final by the rule of section 6.2.4, reaches the number
of commit layers before ``done``, and returns to 0 after ``done``. Every
rise travels as a marker in the toggle queue, so ``final_layers`` passes
layer ``j`` only after every toggle of layer ``j`` has been taken. The defect
reach ``R'`` that the count needs comes from ``cq_grow`` on ``cq_edge_if``
(``reach``) and is stable from the end of growth until the next decode
starts. ``cq_carry_if`` carries carried positions to ``cq_window``, all of
them before ``done``.

3.9 Commit and records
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

3.10 Status and registers
~~~~~~~~~~~~~~~~~~~~~~~~~

``cq_status_if`` carries one-cycle event pulses from ``cq_ingress``,
``cq_cfg`` and ``cq_egress`` and the free-running cycle count from
``cq_status``. ``cq_reg_if`` forwards APB accesses in the status address
range from ``cq_cfg`` to ``cq_status``, which answers in the same cycle.
``cq_cfg`` registers the answer and returns it one cycle later with
``pready``, so that no top-level input reaches an output without a flop.

4 Memories
----------

Every RAM sits behind the two-port wrapper ``cq_sram_2p``. Reads return data
``SRAM_LATENCY`` (2) cycles after the request, one cycle in the macro and
one in a register after it. For synthesis the wrappers tile IHP SG13G2
macros of at most 1,024 words and build arrays of at most 4,096 bits from
flops. The macro table and the selection of the smallest macro area are
held once in ``cq_sram_pkg``.

Macro inputs are driven from flops. The caller drives the wrapper inputs
from flops, the wrapper decodes the write row into one flop per row, and
every row of a deep RAM reads, with the addressed row picked behind the
output registers.

Simulation uses the behavioural array of the wrapper. Defining
``CQ_SRAM_MACROS`` selects the macro branch instead, which then needs the
macro models of ``dv/sram``. The synthesized logic is the same with or
without the define.

Per-decode state is made valid by generation tags, never by sweeping a RAM,
and every RAM whose contents steer control is swept once after reset.

In ``cq_window`` and ``cq_frame`` every address, enable and data input of a
wrapper is driven straight from a flop, and so is the pool read that
``cq_window`` requests from ``cq_ingress``. The ring and record store
requests are registered one cycle ahead of the RAM, so ring layers reach the
defect stream and record beats reach the prefetch FIFO ``SRAM_LATENCY + 1``
cycles after the request is decided. The sweep of the record store shares
the write register with the toggles.

The round descriptor of every record slot of ``cq_frame`` is held in the
round table, where slot ``s`` of buffer ``b`` is word ``b*LAYER_MAX + s``.
A commit round is written from a register in the cycle after its handshake.
A fetch cursor reads the committed rounds in header order, one per cycle,
and its reads reach a four-entry round queue ``SRAM_LATENCY + 1`` cycles
after the request is decided. The head register is loaded from the queue
when the round is released, so a release normally finds its round already
queued. The distance, bank, record length and logical flips of each slot
stay in flops, because the toggle pipeline reads them at any slot.

The memories of ``cq_frame`` at ``MAX_DISTANCE`` 17 are listed below.

.. list-table:: Memories of cq_frame at MAX_DISTANCE 17
   :header-rows: 1

   * - Memory
     - Words x bits
     - Macros
     - Contents
   * - record store, one per buffer
     - 340 x 64
     - 2 of 512 x 32
     - record images of 34 slots, read and cleared beat by beat
   * - round table
     - 68 x 86
     - 3 of 256 x 32
     - one ``cq_round_t`` per slot of both buffers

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

The memories of one ``cq_grow`` are listed below for ``MAX_DISTANCE`` 17.
The FIFOs and the fusion store are split into four parts that are filled
and emptied in turn, so that four entries can move per cycle.

.. list-table:: Memories of cq_grow at MAX_DISTANCE 17
   :header-rows: 1

   * - Memory
     - Organization
     - Word
   * - support table, spatial edges
     - 8 banks of 1,229 words
     - 22 bits: tag 9, full step 8, full 1, support 4
   * - support table, time edges
     - 8 banks of 612 words
     - 22 bits
   * - boundary FIFO
     - 4 parts of 1,224 words
     - one vertex (``cq_vertex_t``, 28 bits)
   * - fusion store
     - 4 parts of ``EVENT_DEPTH/4`` (128) words
     - one event, 60 bits

After reset the support table clears word ``k`` of all 16 banks in cycle
``k``, so its sweep takes 1,229 cycles at ``MAX_DISTANCE`` 17 and 32 at
``MAX_DISTANCE`` 5. ``cq_grow`` is ready for its first decode 1,230 cycles
after reset, which is less than 13 rounds of 96 cycles, so a stream started
in the first cycle after reset finds the 64-round event pool far from full.
Between decodes the scrub rewrites stale words with the same parallel walk,
one lap per 1,229 idle cycles.

The memories of one ``cq_peel`` at ``MAX_DISTANCE`` 17 are listed below,
with the macros the wrapper picks for them.

.. list-table:: Memories of cq_peel
   :header-rows: 1

   * - Memory
     - Words x bits
     - Macros
     - Contents
   * - visited marks
     - 4 banks of 1,224 x 8
     - 12 of 512 x 8
     - generation tag per vertex, scrubbed between decodes
   * - visit list
     - 4,896 x 46
     - 15 of 1,024 x 16
     - vertex, parent, tree edge and defect bit per visit index
   * - toggle words
     - 612 x 8
     - 3 of 256 x 8
     - parity pushed up to a parent, eight visit indices per word

The visited marks are interleaved over four banks by the two low bits of
the vertex index, and the scrub writes one word of every bank per cycle. Its
first lap after reset takes 1,224 cycles at ``MAX_DISTANCE`` 17 and ends
before the support table sweep, so the first decode waits for no sweep but
that one. A tag of 8 bits fits the 512 x 8 macros and leaves 127 decodes
for each lap.

5 Peeling
---------

``cq_peel`` builds the trees of up to ``PEEL_TREES`` (8) clusters at once
in one shared pipeline, and peels finished trees one at a time in the
order their building ended. Each tree holds a slot from its start until its
last correction is queued. The visit list is divided among the trees of a
decode by cluster size, which the root table reports, so every tree owns a
contiguous range of visit indices. Trees of different clusters never share
a vertex, so they share the visited marks. A tree is complete when its
breadth-first search has ended. Every vertex in its visit list has been
expanded, no lookup or token of its vertices is still in flight, and every
defect-bit find has been written back. The cluster size does not end a
tree. It reserves the visit range only, and the checker compares it with
the vertex count of the finished tree.

A defect starts a tree when its cluster is peeled, has no tree in flight
and was not visited. Defects are checked one per cycle in stream order. A
tree that starts marks every defect of its cluster that is still being
checked, so a cluster is started once. The toggle words are written from a
combining register as the reverse pass moves down the visit list, and a
valid bit per word, cleared in one cycle at the end of each tree, stands in
for clearing the words. The units of peeling are listed below.

.. list-table:: Peeling units
   :header-rows: 1

   * - Unit
     - Role
   * - ``cq_peel``
     - defect intake, find port, decode control
   * - ``cq_peel_schedule``
     - handled check, tree slots, cluster starts
   * - ``cq_peel_release``
     - release count and markers, correction and carry queues
   * - ``cq_peel_tree``
     - tree slots, expansion, appends and defect-bit finds of every tree
   * - ``cq_peel_lookup``
     - support-table lookups and edge tokens of the expanded vertices
   * - ``cq_peel_marks``
     - visited marks with their generation and scrub, visit list
   * - ``cq_peel_reverse``
     - reverse pass, toggle words and correction routing

6 Engine Schedule
-----------------

A decode of one graph runs through the states of ``cq_grow`` listed below.
A growth step is one pass, and the unions of the step commit behind the
fills of its pass. The next pass starts at the step fence of section 6.2.1.
A pass applies one growth step, or several when they are collapsed (section
6.2.2). Growth ends at the last response of a step that leaves no active
cluster or has pushed back no vertex.

.. list-table:: Growth states
   :header-rows: 1
   :widths: 18 82

   * - State
     - Work
   * - ``ST_LOAD``
     - defects enter the boundary FIFO and the root table, one per cycle
   * - ``ST_PASS``
     - the boundary FIFO is popped, up to four vertices per cycle. Each
       lane finds the cluster of its vertex and sends the edge tokens of the
       vertex to the support table. Fusion events leave the store as union
       and boundary requests as soon as their fills are known.
   * - ``ST_FENCE``
     - the pass has taken its last vertex. Its tokens, results and links
       drain, and the first groups of the next pass wait in the dispatch
       buffers. The first fence follows the load.
   * - ``ST_SCAN``
     - recovery scan after a fusion store overflow, unions running beside it
   * - ``ST_DRAIN``
     - no pass follows. The last responses return, then ``done``.

6.1 Growth schedule profile
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures in this section describe the schedule before its rework. They were
measured by ``make profile`` (``dv/unit/engine``) on the revision before the
rework, except for the comparisons with earlier root tables, on normal windows
at d = 17 and w = 17 (34 layers, 17 commit layers) with phenomenological
noise, and every decode was checked against the model. A probe bound into the
testbench records the states of ``cq_grow``, ``cq_uf`` and ``cq_peel`` in
every cycle. The three conditions are 0.1 % with every weight class 0 (2,000
windows), 0.3 % with class 0 (500 windows) and 0.3 % with random weight
classes (500 windows, of which the first 50 are those of ``make sustain``).
Cycles are counted from the first defect offered, defects are offered in every
cycle and corrections are always taken.

The cycles per decode are listed below as the mean and the 99.9th
percentile (p99.9) over the windows of each condition. The union and check
states are split by what the root table does in each of their cycles. A
commit cycle commits at least one request, the head waits while the walk
of the oldest request has not reached its root, and the table is empty
while the lanes and collectors still work.

.. list-table:: Cycles per decode at d = 17, w = 17 (make profile)
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Figure
     - 0.1 % mean
     - 0.1 % p99.9
     - 0.3 % mean
     - 0.3 % p99.9
     - random mean
     - random p99.9
   * - decode
     - 279.2
     - 502
     - 679.4
     - 1,097
     - 1,809.5
     - 4,211
   * - growth
     - 178.8
     - 355
     - 440.5
     - 777
     - 1,431.0
     - 3,678
   * - peeling, to peel done
     - 100.4
     - 193
     - 238.9
     - 412
     - 378.5
     - 730
   * - growth steps ``G``
     - 1.7
     - 4
     - 2.0
     - 4
     - 6.3
     - 14
   * - defect load
     - 27.9
     - 53
     - 82.8
     - 129
     - 83.1
     - 120
   * - pass, popping
     - 13.5
     - 70
     - 145.0
     - 305
     - 769.3
     - 2,246
   * - pass, after the last pop
     - 85.8
     - 180
     - 103.7
     - 204
     - 307.5
     - 700
   * - union state
     - 11.5
     - 31
     - 42.2
     - 124
     - 135.5
     - 334
   * - check state
     - 34.2
     - 72
     - 60.9
     - 106
     - 130.5
     - 293
   * - union and check, commit
     - 22.1
     - 60
     - 73.8
     - 165
     - 182.2
     - 437
   * - union and check, head walking
     - 9.0
     - 21
     - 12.6
     - 34
     - 40.1
     - 101
   * - union and check, table empty
     - 10.5
     - 20
     - 12.2
     - 24
     - 35.7
     - 76
   * - peel defect intake
     - 81.8
     - 150
     - 232.4
     - 407
     - 336.2
     - 611
   * - last tree end to last release
     - 4.3
     - 5
     - 4.9
     - 5
     - 4.3
     - 5
   * - first release to last release
     - 52.9
     - 166
     - 133.3
     - 288
     - 196.0
     - 540

The recovery scan never ran, and a commit was held by a bank conflict in
at most 4.0 cycles per decode on average. Growth also holds 5 to 6 cycles of
start and one done cycle per decode. On average 11.2, 13.6 and 8.9 of the
17 commit layers are released when the last tree of a decode ends.

The cycles per growth step are listed below. The lanes take up to eight
vertices each ahead of their work, so the pops end early and most of the
work of a small pass falls after the last pop. Every edge that fills
gives exactly one union or boundary request, and these commit one per
cycle, so the commit cycles of a step equal its fills.

.. list-table:: Cycles per growth step (make profile)
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Figure
     - 0.1 % mean
     - 0.1 % worst
     - 0.3 % mean
     - 0.3 % worst
     - random mean
     - random worst
   * - pass, popping
     - 7.7
     - 46
     - 71.1
     - 169
     - 121.3
     - 293
   * - pass, after the last pop
     - 49.2
     - 91
     - 50.8
     - 79
     - 48.5
     - 83
   * - union state
     - 6.6
     - 29
     - 20.7
     - 81
     - 21.4
     - 115
   * - check state
     - 17.3
     - 35
     - 27.9
     - 38
     - 19.9
     - 42
   * - union and check, commit
     - 12.7
     - 48
     - 36.2
     - 93
     - 28.7
     - 129
   * - union and check, head walking
     - 5.2
     - 12
     - 6.2
     - 13
     - 6.3
     - 17

A step in which no edge fills repeats the step before it, so a run of
such steps is what a collapsed k-step pass would remove. They are rare.
With class 0 every edge fills in one step from each active end, and even
with random classes some edge fills in almost every step of a window this
busy. The steps without a fill are listed below.

.. list-table:: Steps in which no edge fills (make profile)
   :header-rows: 1
   :widths: 52 16 16 16

   * - Figure
     - 0.1 %
     - 0.3 %
     - random
   * - steps without a fill, mean per decode
     - 0.0
     - 0.0
     - 0.6
   * - steps without a fill, worst decode
     - 1
     - 1
     - 3
   * - pass cycles in such steps, share of all pass cycles
     - 0.1 %
     - 0.7 %
     - 9.0 %

The root table occupancy in the cycles of growth (load to the last check)
is listed below. Every lane holds at most eight requests, so growth never
has more than 32 in the table. The table opens its ports while it holds at
most ``UF_ENTRIES - 5`` requests, so a lane was held by a full table in
20, 220 and 2,364 cycles.

.. list-table:: Root table entries per cycle of growth (make profile)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Entries in use
     - 0.1 %
     - 0.3 %
     - random
   * - 0
     - 47.4 %
     - 23.4 %
     - 18.5 %
   * - 1 to 4
     - 26.0 %
     - 42.2 %
     - 23.6 %
   * - 5 to 8
     - 8.0 %
     - 6.6 %
     - 14.3 %
   * - 9 to 16
     - 11.2 %
     - 10.7 %
     - 21.2 %
   * - 17 to 24
     - 5.5 %
     - 8.7 %
     - 12.0 %
   * - 25 to 32
     - 1.8 %
     - 8.6 %
     - 10.3 %
   * - 33 to 64
     - 0
     - 0
     - 0
   * - mean
     - 4.03
     - 6.99
     - 9.71
   * - p99.9
     - 31
     - 31
     - 31
   * - maximum
     - 31
     - 31
     - 31
   * - finds per pass cycle
     - 0.50
     - 0.68
     - 0.87
   * - cycles from acceptance to commit of a find in a pass
     - 8.3
     - 8.6
     - 10.5
   * - commits per union or check cycle
     - 0.53
     - 0.74
     - 0.69

Before the walker pool the table held 64 requests at ``MAX_DISTANCE`` 17.
Growth used at most 32 of them, so the upper half of the table was never
needed, and the present table holds 32. With 64 entries, growth held more
than 27 requests in 0.55 %, 2.6 % and 3.5 % of its cycles, in which a
table of 32 entries holds the lanes. A copy of that design with 32 entries
was run with the bench of ``make profile`` on the same windows, and the
results are listed below.

.. list-table:: Root table of 32 entries against 64 (make profile bench)
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Windows
     - 64 mean
     - 64 p99.9
     - 32 mean
     - 32 p99.9
   * - 0.3 %, class 0, 500 windows
     - 659.7
     - 1,062
     - 659.7
     - 1,062
   * - 0.3 %, random classes, first 200 windows
     - 1,746.2
     - 2,961
     - 1,746.3
     - 2,961

With 32 entries the lanes were held in 148 and 717 cycles of these runs,
and a decode took 0.1 cycle more on average with random classes. The
throughput of the present engine therefore needs 32 entries. A table of 16
would hold the lanes above 11 requests, in 14.9 %, 24.9 % and 37.8 % of the
growth cycles, and its decode cycles are given with the smaller pools
below. The table size must be a power of two, because the head and tail
of the table wrap at ``UF_ENTRIES``.

The table does not limit the find rate of a pass. It commits 1.55, 1.04
and 1.10 finds per pass cycle in which it holds a request, and the lanes
offer fewer because each of them sends the edge tokens of its vertex to the
support table one per cycle.

The walkers of the root table with two walkers per entry are counted below
in every cycle of growth (load to the last check) and of peeling (growth
done to peel done), pooled over the decodes of each condition of the
``make profile`` runs on that table (2,000, 500 and 500 windows). A walk
is in progress
in ``WALK_READ`` or ``WALK_WAIT`` and finished in ``WALK_DONE`` until its
request commits.

.. list-table:: Walks in progress, two walkers per entry (make profile)
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Figure
     - 0.1 % growth
     - 0.1 % peeling
     - 0.3 % growth
     - 0.3 % peeling
     - random growth
     - random peeling
   * - cycles counted
     - 338,154
     - 196,758
     - 214,280
     - 113,098
     - 698,623
     - 187,348
   * - no walk in progress
     - 75.8 %
     - 26.0 %
     - 59.2 %
     - 7.9 %
     - 33.5 %
     - 13.5 %
   * - 1 to 4 walks
     - 6.7 %
     - 50.8 %
     - 19.7 %
     - 58.2 %
     - 21.3 %
     - 53.6 %
   * - 5 to 8 walks
     - 4.6 %
     - 23.2 %
     - 6.7 %
     - 33.9 %
     - 17.0 %
     - 32.9 %
   * - 9 to 16 walks
     - 7.5 %
     - 0
     - 7.8 %
     - 0
     - 19.8 %
     - 0
   * - 17 to 32 walks
     - 5.3 %
     - 0
     - 5.3 %
     - 0
     - 7.8 %
     - 0
   * - 33 to 128 walks
     - 0.1 %
     - 0
     - 1.3 %
     - 0
     - 0.7 %
     - 0
   * - walks in progress, mean
     - 2.65
     - 2.78
     - 3.74
     - 3.75
     - 6.13
     - 3.48
   * - walks in progress, p99.9
     - 32
     - 8
     - 40
     - 8
     - 39
     - 8
   * - walks in progress, maximum
     - 46
     - 8
     - 49
     - 8
     - 54
     - 8
   * - finished walks not committed, mean
     - 2.14
     - 1.11
     - 5.65
     - 1.47
     - 5.59
     - 1.08
   * - finished walks not committed, p99.9
     - 35
     - 4
     - 49
     - 5
     - 48
     - 5
   * - finished walks not committed, maximum
     - 45
     - 7
     - 55
     - 8
     - 56
     - 7
   * - in progress and sides accepted in the cycle, mean
     - 3.18
     - 3.24
     - 4.46
     - 4.35
     - 7.06
     - 3.99
   * - in progress and sides accepted in the cycle, p99.9
     - 38
     - 8
     - 46
     - 8
     - 45
     - 8
   * - in progress and sides accepted in the cycle, maximum
     - 50
     - 8
     - 53
     - 8
     - 56
     - 8
   * - in progress and finished (walkers held to the commit), mean
     - 4.79
     - 3.89
     - 9.38
     - 5.22
     - 11.72
     - 4.56
   * - in progress and finished, p99.9
     - 44
     - 8
     - 58
     - 8
     - 58
     - 8
   * - in progress and finished, maximum
     - 56
     - 8
     - 62
     - 8
     - 64
     - 8
   * - most walks started in one cycle
     - 8
     - 1
     - 8
     - 1
     - 8
     - 1

With two walkers per entry no side waits for a walker, because every side
takes its walker in its acceptance cycle. The sides
accepted in a cycle therefore stand for the sides that would wait. No
finished walk was sent on again by a commit in any decode. Growth keeps up
to 54 walks in progress in its busiest cycles, most of them in the union
phase, and peeling never more than 8, the depth of the find queue of
``cq_peel``. A pool of 64 walkers would cover every cycle measured, and 48
would cover the p99.9 of every condition.

The present pool has 24 walkers, so the sides of the busiest union phases
wait for one. ``make profile`` runs on the pool, made while a request was
still offered walkers in its acceptance cycle, are compared below with the
table of two walkers per entry.

.. list-table:: Walker pool of 24 against two walkers per entry (make profile)
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Figure
     - 0.1 % before
     - 0.1 % pool
     - 0.3 % before
     - 0.3 % pool
     - random before
     - random pool
   * - decode cycles, mean
     - 272.5
     - 272.5
     - 659.7
     - 659.7
     - 1,775.9
     - 1,776.0
   * - decode cycles, p99.9
     - 493
     - 493
     - 1,062
     - 1,062
     - 4,103
     - 4,104
   * - walks in progress in growth, mean
     - 2.65
     - 2.62
     - 3.74
     - 3.60
     - 6.13
     - 6.07
   * - walks in progress in growth, maximum
     - 46
     - 24
     - 49
     - 24
     - 54
     - 24
   * - sides waiting in growth, mean
     - 0
     - 0.12
     - 0
     - 0.70
     - 0
     - 0.34
   * - sides waiting in growth, p99.9
     - 0
     - 16
     - 0
     - 28
     - 0
     - 26
   * - sides waiting in growth, maximum
     - 0
     - 25
     - 0
     - 31
     - 0
     - 31

The decode cycles change by at most 0.1 cycle in the mean and one cycle at
the 99.9th percentile. No side waited during peeling.

The present table offers walkers from the cycle after acceptance. This
raises the mean decode by 6.7, 19.7 and 33.5 cycles over the pool column
above, to the figures of the table of cycles per decode. A side now waits
in its acceptance cycle, and one side waits in 44 % to 57 % of the
peeling cycles. In growth 0.64, 1.37 and 1.22 sides wait on average, and
at most 28, 35 and 34.

Smaller sizes were tried to reduce the logic of the root table, and the
runs of ``make profile`` on them are compared below with the present
sizes. The cells per variant are listed in the synthesis notes
(``syn/README.rst``, section 3.6).

.. list-table:: Smaller pools and tables (make profile)
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Walkers and entries
     - 0.1 % mean
     - 0.1 % p99.9
     - 0.3 % mean
     - 0.3 % p99.9
     - random mean
     - random p99.9
   * - 24 and 32, present
     - 279.2
     - 502
     - 679.4
     - 1,097
     - 1,809.5
     - 4,211
   * - 16 and 32
     - 279.5
     - 501
     - 679.7
     - 1,101
     - 1,814.2
     - 4,237
   * - 24 and 16
     - 282.5
     - 512
     - 689.4
     - 1,151
     - 1,898.2
     - 4,531
   * - 12 and 16
     - 282.7
     - 512
     - 690.0
     - 1,163
     - 1,905.8
     - 4,588

Fewer walkers make more sides wait in the union phases. With 16 walkers
the sides waiting for a walker in growth rise from 0.64, 1.37 and 1.22 to
1.13, 2.48 and 2.15 in the mean of the three conditions, and every mean of
the decode cycles rises, so the pool keeps 24 walkers and the table 32
entries. A table of 16 entries holds the lanes above 11 requests and adds
far more, 88.7 cycles to the mean with random classes.

The cycles that each planned change could save are estimated below from
the same decodes, per decode, as a bound. A collapsed pass removes every
step without a fill when k is known ahead, or every such step but the
first of a run when a normal pass has to find k. Overlapping the phases
hides the union, scan and check cycles of a step behind its pass, never
more than the pass. Two commits per cycle halve the commit cycles, and
finds that reach the head with their root remove the head-walking cycles.
A release with the last tree removes the cycles from the last tree end to
the last release. The savings overlap, so they do not add up.

.. list-table:: Estimated saving per decode (make profile)
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Change
     - 0.1 % mean
     - 0.1 % p99.9
     - 0.3 % mean
     - 0.3 % p99.9
     - random mean
     - random p99.9
   * - none (decode cycles)
     - 279.2
     - 502
     - 679.4
     - 1,097
     - 1,809.5
     - 4,211
   * - collapsed pass, k known ahead
     - 0.1
     - 25
     - 1.8
     - 0
     - 98.2
     - 0
   * - collapsed pass, k found by a pass
     - 0.0
     - 0
     - 0.0
     - 0
     - 2.7
     - 0
   * - union, scan and check behind the pass
     - 41.6
     - 93
     - 99.1
     - 186
     - 262.0
     - 623
   * - two commits per cycle
     - 10.8
     - 32
     - 36.6
     - 63
     - 89.6
     - 215
   * - finds ready at the head
     - 9.0
     - 21
     - 12.6
     - 30
     - 40.1
     - 95
   * - release with the last tree
     - 4.3
     - 4
     - 4.9
     - 4
     - 4.3
     - 4

The p99.9 column gives the fall of the 99.9th percentile of the decode
cycles. The pass is the largest part of every decode, 36 % at 0.1 % and 60 %
with random classes, and the cycles after the last pop (about 49 per step
at every noise level) are its pipeline drain. Apart from the collapsed
pass, no planned change shortens the popping part of a pass. ``make
profile`` now prints only the estimates for two commits per cycle and for
finds ready at the head (section 6.2.6).

6.2 Built growth and release schedule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This section gives the growth and release schedule of the engine, which is
built in full: the overlapped step and the pass tags of the root table
(section 6.2.1), the collapsed steps (section 6.2.2), the release during
peeling (section 6.2.4) and the shorter dispatch (section 6.2.5). The rest of
this document describes the built design, and the figures of section 6.1 were
measured before these changes. The figures that this section takes from
section 6.1 and from ``make latency``, and the estimates drawn from them, date
from before the root table offered walkers from the cycle after acceptance and
were not derived again. In this schedule a growth step is one pass whose
unions commit behind its fills. The next pass starts at a step fence about 20
cycles after the last token of the pass before, a pass may apply several steps
at once, and peeling releases commit layers against the exact lowest layer of
every tree in flight. Every record stays bit-exact with the model, because the
engine still executes the steps of Decoding Algorithm section 3.2 on sets.

6.2.1 Overlapped step
^^^^^^^^^^^^^^^^^^^^^

Fusion events leave the fusion store while the pass that made them still runs,
in store order and up to four per cycle. An event group that finds the store
and the linking buffer empty goes straight to the linking buffer. A lane
serves a link before a popped vertex, because a held link lets the store fill
while a held vertex only delays a find that the lane ring covers. The union
and boundary requests of a step therefore commit in store order.

Finds of a pass and unions of its own step now meet in the root table. A
vertex popped late in step ``s`` can walk to a root that a union of step ``s``
has already changed, while its growth must follow the activity of its cluster
at the start of the step. The root table keeps that activity with a tag. In
this section ``s`` numbers the passes, which equals the step count until a
pass applies several steps (section 6.2.2), and step ``s`` is the step or
steps that pass ``s`` applies. The tag is the pass number. Every lane request
carries the pass it belongs to (``pass`` in ``cq_uf_req_t``). Defect requests
carry pass 0, the first pass is pass 1, and a union or boundary request
carries the pass of its step. Wherever a rule below compares a tag with "its
pass", it is the pass carried by the request, and the table holds no pass
count of its own. The root table is built with these tags, and every table
word holds ``pass_tag`` and ``start_active`` outside the root and child
payload.

.. list-table:: Root table word fields added
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Content
   * - ``pass_tag``
     - 8
     - pass of the last commit that changed the word as a root or linked it
   * - ``start_active``
     - 1
     - activity of the cluster of the word at the start of pass ``pass_tag``
   * - ``low_defect``
     - 6
     - roots only, layer of the lowest defect of the cluster (section 6.2.4)

The tag never wraps within a decode. A cluster that is active in a step
contains, at the start of every earlier step, a cluster that was active in
that step, because a merged cluster is odd only when one of its parts is odd
and has no boundary only when none of its parts has one. Following these clusters
back to a defect ``x``, every edge at their border grows in every step, so
an edge of class 3 or less fills within 8 steps and the chain reaches a
boundary edge within ``8*B`` steps of the first. ``B`` is the largest number
of edges, the boundary edge included, from a vertex to a boundary of its
graph. An X vertex in column ``j`` is at most ``min(j, d-j)`` edges from a
side boundary within its layer, and a Z vertex in row ``i`` at most
``min(i, d-i)``, so ``B = (d-1)/2``. Dead qubits and dead stabilizers only
shorten the chain. Hence ``G <= G_MAX = 4*(d-1)``, which is 64 at
``MAX_DISTANCE`` 17. A pass applies at least one step, so a decode has at
most ``G`` passes, and the checker asserts ``passes <= G <= G_MAX``, well
below the 256 values of the tag.

The requests carry their pass as follows. A vertex taken by pass ``s``
is handed to a lane either in pass ``s`` or, when it was popped ahead of
the fence, in the cycle the fence opens, and the find takes ``s`` in both
cases. The fence of step ``s`` opens only when no token, result, event or
link of step ``s`` remains, and the tokens of pass ``s+1`` wait for the
last response of step ``s``. Events of one step only are therefore in
flight at any time, and a union or boundary request takes the pass
register of ``cq_grow`` when a lane loads it. ``cq_grow_check`` follows
every popped group to the finds of its vertices and counts the fusion
events in flight, and asserts both rules (``find_carries_its_pass``,
``link_carries_its_pass``, ``events_of_one_pass``).

The commit stage, the walkers and the finished sides apply the rules below,
and peel finds ignore the tags. A commit needs one compare of ``pass_tag``
with the request pass and a one-bit multiplexer. A walker compares the tag
of every word as it arrives from the bank or the write slots, beside the
generation compare, and a finished side compares the tag of a write slot
that names its vertex. The one-bit result is kept with the end of the walk
(``pass_match``). The commit stage therefore compares tags only on the write
slots it forwards, and the walker assignment compares none.

.. list-table:: Pass tag rules
   :header-rows: 1
   :widths: 32 68

   * - Event
     - Rule
   * - union or boundary request of step ``s`` that changes root ``r``
     - When ``r`` is not yet tagged ``s``, ``start_active`` takes the activity
       of ``r`` before the request and ``pass_tag`` takes ``s``. The request
       then takes effect as today.
   * - union of step ``s`` that links root ``r`` under root ``R``
     - Both words of the commit are tagged ``s``. Each keeps the
       ``start_active`` that the rule above gives it, the activity of its own
       cluster at the start of step ``s``.
   * - non-member ``b`` joining in step ``s``
     - Tagged ``s`` with ``start_active`` 0, as ``b`` is in no pass of step
       ``s``.
   * - defect request
     - Tagged 0 with ``start_active`` 1.
   * - walk of a growth find of pass ``s``
     - Ends at a live root or at the first child word tagged ``s``, whether
       the word comes from its read or from a commit write taken in place of
       a read in flight.
   * - finished side of a growth find of pass ``s``
     - A child word tagged ``s`` written to its end vertex leaves the side at
       that vertex with the ``start_active`` of the word, and does not move
       it to the new parent. A root word written to its end vertex replaces
       its word as today. The same holds for a find in a commit group that
       takes the writes of the previous commit. A growth find is ready for
       its commit group once it has reached its end.
   * - response of a growth find of pass ``s``
     - ``member``, ``defect`` and ``grow_active``, which is ``start_active``
       of the end word when it is tagged ``s`` and the activity of the root
       otherwise. The root state fields are undefined when the end is a
       tagged child, and ``cq_grow`` must not use them.
   * - path halving by a request of pass ``s``
     - A halving write that would skip a word tagged ``s`` is dropped. Every
       other halving write keeps the tag and start bit of the word it
       rewrites.

The result equals that of the algorithm for the following reason. Let ``x`` be
popped in pass ``s`` and ``r`` be its root at the start of step ``s``. Unions
link roots only, and no request of pass ``s`` writes a halving that skips a
word tagged ``s``. A request of an earlier pass has read every word of its
walk before its own commit, which precedes the first commit of step ``s``,
and a request of a later pass walks only after every find of pass ``s`` has
answered. Every link from ``x`` up to ``r`` is therefore older than step
``s``. The
first commit of step ``s`` on ``r`` stores the activity that ``r`` had at the
start of the step, and no later commit of the step overwrites it. A walk or
a finished side that meets ``r`` after that commit stops at ``r``, whether
``r`` is still a root or now a child. The find of ``x`` therefore reports
the activity of its cluster at the start of step ``s``, as every find of
pass ``s`` does today because it commits before the first union of the step.
Cluster membership, parity, boundary flag, anchor and lowest layer after each
step are defined on sets, so they do not depend on the order of the unions.
The vertex that stays root and the shape of the trees can differ from the
present schedule, through the halving writes and, when an overflow falls in
one schedule and not the other, through a different union order. No record
depends on either.

Pass ``s+1`` begins at the fence of step ``s``. The fence opens in the first
cycle in which pass ``s`` has taken its last vertex, no token or result of
pass ``s`` remains in a lane, the support table or a collector, the fusion
store and the linking buffer are empty, no lane holds a link in its request
register and the overflow flag is clear. The fence waits for the acceptance of
the last union of step ``s`` and not for its commit, because the table commits
in acceptance order, so every find of pass ``s+1`` commits after every union
of step ``s``. A find of pass ``s+1`` is walked by a walker, which takes the
commit writes of the union tail in place of its reads, and its side follows
the write slots from its hand-off as section 3.5 gives. Before the fence,
pass ``s+1`` may pop into the popped and sorted buffers (three groups), so
that its first group is handed to the lanes in the cycle the fence opens.

Pass ``s+1`` takes every vertex pushed back in step ``s``. Survivors and
joined vertices of step ``s`` enter the boundary FIFO in the order they leave
their collectors, survivors first within a cycle. A survivor of pass ``s+1``
waits in the vertex collector until the last response of step ``s`` has
returned and its joined vertex has been pushed, so the vertices of step ``s``
stay ahead of those of step ``s+1``. The take limit of pass ``s+1`` counts
the pushes of step ``s`` and is final with the last response of step ``s``.
The last response of step ``s`` is the response to its last union or boundary
request, and it counts only once the overflow flag is clear and every request
of a recovery scan of step ``s`` has answered.

Pass ``s+1`` runs ahead of the last response of step ``s``, and no token of it
is granted before that response. In the cycle of the last response, the active
count and the number of steps ``k`` of the next pass (section 6.2.2) are
known. When the active count is zero or no vertex was pushed back in step
``s``, growth ends. Pops stop, the vertices taken are dropped, ``G`` keeps its
value, and ``done`` follows the responses of the finds already accepted.
Otherwise the step count rises by ``k`` in that cycle. The states of
``cq_grow`` are those of section 6, and the registers of its step control
are listed below.

.. list-table:: Step control registers of ``cq_grow``
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Content
   * - ``step``
     - step count ``G``, raised by ``step_increment`` at the last response
       of a step that growth continues after
   * - ``pass``
     - number of the pass that runs, raised at every fence. Finds carry
       ``pass`` and, in the cycle the fence opens, ``pass + 1``. Unions and
       boundary requests carry ``pass``.
   * - ``pass_remaining``
     - vertices the running pass still has to take
   * - ``next_remaining``
     - vertices pushed for the next pass and not yet pre-popped
   * - ``scan_remaining``
     - vertices the recovery scan still has to take
   * - ``union_tail``
     - set at the fence until the last response of the step before the
       pass
   * - ``join_tail``
     - set from that response until the join collector is empty. Tokens and
       survivors are held while either tail is set, and every push of a
       tail counts for the running pass.
   * - ``overflow``
     - set by a dropped event group, cleared at the end of the scan

The defect load is handled as step 0. Its fence needs every defect request
accepted, and its last response is the answer to the last defect request.

The cycles that stay per pass are listed below, from the grant of the last
token of pass ``s`` in cycle ``T`` to the first token of pass ``s+1``. They
follow from the latencies of the RTL and were not measured.

.. list-table:: Step restart chain, best case
   :header-rows: 1
   :widths: 56 14 30

   * - Stage
     - Cycles
     - Done at
   * - support read-modify-write and result flops, last fill known
     - 4
     - ``T+4``
   * - store bypass, linking buffer, last union accepted
     - 2
     - ``T+6``
   * - fence open, first group in the lanes, first find accepted
     - 2
     - ``T+8``
   * - find on a root
     - 7
     - ``T+15``
   * - lane ring, query register, decoding graph, first token granted
     - 5
     - ``T+20``

About 20 cycles per pass remain in the best case, and 4 more for every link
that the first finds follow. The chain leaves out two waits. The first find
of pass ``s+1`` commits only after the union tail of step ``s``, which
commits one per cycle, and a find behind a union at the head of the table
waits until that union commits. The cycles remain because the activity of a
vertex in pass ``s+1`` depends on the last fill of pass ``s``, which is known
only after its support read, and on a find that commits behind the last union
of step ``s``. By the same latencies the present schedule spends about 22
cycles of this chain inside the pass (6 at its end and 16 at its start) and
adds the union and check states, which the planned schedule removes. The last
step of a decode ends about 8 cycles after its pass, when the response to its
last union returns.

On an overflow the fence stays closed, and the rules below apply.

.. list-table:: Overflow rules of an overlapped step
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Rule
   * - scan start
     - The overflow flag is set by a dropped event group. The scan starts
       once pass ``s`` has taken its last vertex and no token or result of
       pass ``s`` remains in a lane, the support table or a collector, so no
       fill or survivor of step ``s`` is still to come.
   * - scan range
     - Every vertex pushed in step ``s`` before the scan starts, survivors
       and joined vertices, beginning with the vertices already in the
       dispatch buffers, which go to the lanes as scan vertices. Each scan
       token records again its edge when ``full_step`` equals the step
       count, and every vertex that remains is pushed back.
   * - pre-pop
     - Pass ``s+1`` does not pop from the drop until the scan has taken its
       last vertex.
   * - take limit of pass ``s+1``
     - Cleared when the scan starts, then counts the vertices the scan
       pushes back and the joined vertices pushed from then on. Pushes of
       step ``s`` that the scan took are not counted again.
   * - scan credit
     - Still applies while unions drain beside the scan. A scan token is
       granted only while the store count, which includes the events that
       the unions have not yet taken, leaves room for five cycles of tokens
       from every lane.
   * - overflow flag
     - Cleared when the last token of the scan has left the support table.
   * - step count
     - Rises only with the last response of step ``s`` as defined above, so
       every scan token compares ``full_step`` with the count of step ``s``.

A joined vertex in the scan range records again every edge of it that filled
in step ``s``. That is more than the edge that joined it when two clusters
grew into it in the same step. A repeated union finds both operands in one
cluster and changes nothing.

6.2.2 Collapsed steps
^^^^^^^^^^^^^^^^^^^^^

When every non-full edge of every active cluster needs at least ``k`` more
steps to fill, one pass applies ``k`` steps. The step count rises by ``k``
at the start of the pass, and every
token of an active vertex adds ``k`` half-steps to its edge, with support
saturating at full. ``G`` and ``edge_if.steps`` therefore count steps, not
passes. No edge fills in the first ``k-1`` of these steps, so no union and
no change of activity happens in them, and the ``k`` steps grow the same
edges from the same ends as ``k`` single steps. The full edges, fusions and
boundary flags after the pass and ``G`` are those of single steps. The
collapse is a rule of the engine only. The reference model keeps the single
steps of Decoding Algorithm section 3.2, and the records are identical.

``cq_grow_support`` computes the need of every growth update. The support
word holds the step of its last growth (``full_step``), written with the
step count after the rise, so a token that finds ``full_step`` equal to the
step count knows that its edge was grown before in the same pass. After its
update, a token whose edge stays non-full gives the steps the edge still
needs, which are the half-steps remaining when the word was not grown before
in the pass and half of them rounded up when it was. Each bank registers its
need, and ``cq_grow_collapse`` keeps the smallest need of the pass, ``m``.
Scan tokens give no need. A first-end value is never below the value of the
second end of the same edge. An edge that its second token fills keeps the
value of its first token in ``m``, so ``m`` is at most the minimum need over
the edges that stay open, which can only make ``k`` smaller.

A pass starts for ``cq_grow_collapse`` (``pass_begin``) with the step
rise of section 6.2.1, in the cycle of the last union or boundary response
of the step before, and not at the fence. The decision for pass ``s+1`` is
therefore taken only once every fusion of step ``s`` has answered, and no
collapse can span a step whose unions are still leaving the store. The
tokens of pass ``s+1`` are held until the rise, so each of them grows by the
``k`` of its own pass.

``k`` of the first pass of a decode is 1. ``k`` of pass ``s+1`` is ``m`` of
pass ``s`` when no union or boundary response of step ``s`` reported an
active root (``member`` and root parity set, root boundary clear), and 1
otherwise. With no active root reported, every cluster that a fill of step
``s`` changed is inactive in step ``s+1``, so the active clusters of step
``s+1`` are active clusters of step ``s`` that no fill touched. Every vertex
of them grew in pass ``s``, and each of their edges has the same ends in
step ``s+1`` or fewer, where a neighbouring cluster turned inactive. ``m``
can therefore only be too small, and a smaller ``k`` applies fewer steps
than allowed, which is exact.

The registers of ``cq_grow_collapse`` are listed below.

.. list-table:: Collapse registers
   :header-rows: 1
   :widths: 20 10 70

   * - Register
     - Bits
     - Behaviour
   * - ``need_min`` (``m``)
     - 4
     - Set to ``PASS_STEPS_MAX`` (8, the need of a class-3 edge without
       support) at reset and at the start of every pass, then takes the
       smallest need given in the pass.
   * - ``single``
     - 1
     - Set at the start of a decode and by every union or boundary response
       with an active root, cleared at the start of a pass. The response
       in the cycle that starts a pass is the last of the step before, so it
       counts for the decision taken in that cycle.
   * - ``pass_steps`` (``k``)
     - 4
     - Loaded at the start of every pass with ``next_steps``, which is 1
       while ``single`` is set or a response of the cycle reports an active
       root, and ``need_min`` otherwise. ``cq_grow`` adds
       ``next_steps`` to the step count in the same cycle.

The need of a bank leaves a register one cycle after the update, and
``need_min`` takes it one cycle later. ``m`` is therefore complete two cycles
after the last token of a pass is updated. The fence waits for the support
table to be empty and the step rise follows the fence by at least one
cycle, so ``m`` is complete at the rise. The edge cases are listed below.

.. list-table:: Collapsed steps by edge
   :header-rows: 1
   :widths: 30 70

   * - Edge
     - Behaviour
   * - dead qubit
     - Full at its first support, so it never gives a need. Every non-full
       edge of a collapsed pass was grown in the pass before, so a dead edge
       cannot meet a pass with ``k > 1``. The table still fills such an edge
       at its first token.
   * - grown from both ends
     - Each token adds ``k``. With ``2k-1`` or ``2k`` half-steps remaining the
       second token fills it, in step ``k`` as with single steps, and only
       that token records the fusion.
   * - full in the pass
     - ``full_step`` takes the step count after the rise, so the keep rule and
       the recovery scan see every fill of the pass as fresh.

The checker ``cq_grow_collapse_check`` is bound to ``cq_grow`` and reads
the updates of the support banks. Its assertions and the cover point of the
collapse are listed below.

.. list-table:: Collapse checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Condition
   * - ``collapse_no_early_fill``
     - For every growth update of a live edge, the support before the pass
       plus ``k-1`` half-steps from each end grown in the pass (one for a
       first token, two for a second) stays below full.
   * - ``collapse_dead_single``
     - A dead edge that is not yet full is grown only in a pass with
       ``k = 1``.
   * - ``step_within_bound``
     - After every pass start, ``G <= G_MAX`` of section 6.2.1.
   * - ``passes_within_steps``
     - After every pass start, the passes of the decode are at most ``G``.
   * - ``cover_grow_collapsed_step``
     - Cover point, hit when ``edge_if.steps`` rises by more than one.

The profile of section 6.1 was measured again by ``make profile`` on the
revision with the pass tags, the collapsed steps and the release during
peeling, with the same windows. The figures are listed below against those
of section 6.1. Passes equal ``G`` in the mean and at the 99.9th percentile
of every condition, because almost every step that fills an edge reports an
active root, so the collapse saves only about 2 cycles in the mean with
random classes. The pass tags and the release leave the decode cycles as
they were, because growth still runs its phases one after another.

.. list-table:: Cycles per decode at d = 17, w = 17 after the change (make profile)
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Figure
     - 0.1 % mean
     - 0.1 % p99.9
     - 0.3 % mean
     - 0.3 % p99.9
     - random mean
     - random p99.9
   * - decode
     - 279.2
     - 502
     - 679.4
     - 1,097
     - 1,807.6
     - 4,214
   * - decode, section 6.1
     - 279.2
     - 502
     - 679.4
     - 1,097
     - 1,809.5
     - 4,211
   * - growth
     - 178.8
     - 355
     - 440.5
     - 777
     - 1,429.2
     - 3,681
   * - peeling, to peel done
     - 100.4
     - 193
     - 238.9
     - 412
     - 378.4
     - 730
   * - growth steps ``G``
     - 1.7
     - 4
     - 2.0
     - 4
     - 6.3
     - 14
   * - passes
     - 1.7
     - 4
     - 2.0
     - 4
     - 6.3
     - 14

6.2.3 Root table
^^^^^^^^^^^^^^^^

The planned schedule keeps the root table of section 3.5, with one union
commit per cycle and the find latency, walker assignment and walk bounds
unchanged. Once the unions of a step commit behind its pass, their commit
cycles stop adding to the decode. By the profile a step fills 12.7, 36.2 and
28.7 edges on average against passes of 55.8, 119.9 and 166.2 cycles, so one
union commit per cycle uses at most 0.3 of the pass cycles on average, and
the table already commits 1.14 to 1.67 finds per pass cycle in which it holds
a request. Two commits per cycle would only shorten the union tail at a
fence.

A port read, which would issue the first read of a find from the lane request
register in its acceptance cycle, is not planned. Such a read has no walker
while it is in flight, so it misses a commit that lands on its word before
the hand-off, and only a walker cursor takes a commit write in place of its
read. Making it exact would need a side state for the read that watches the
write slots, an assignment cursor that can return to such a side, a holding
register per hand-off port and new walk bounds. Its bank arbitration would
also take the acceptance of the same cycle, which section 3.5 keeps out of
the assignment logic for timing. Restricting it to finds with no uncommitted
union ahead would exclude the first finds of a pass, the only finds in the
restart chain. It would save at most one cycle per pass, and nothing
replaces it. A find on a root answers 7 cycles after its acceptance on an
idle table, walkers are offered from the cycle after acceptance, and
``UF_WAIT_BOUND`` and ``UF_WALK_BOUND`` stay as section 3.5 derives them.

Finds and unions now mix in the table, so a union at the head holds the finds
behind it until it commits, which the lane rings cover.

6.2.4 Release during peeling
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Release during peeling is built. Commit layers are released as they become
final. ``cq_peel_release`` takes the count of final layers as the smaller of
the lowest layer of every tree in flight and the stream floor less ``R'``,
capped at the commit layers. When the stream has ended and no tree is in
flight, the count is the number of commit layers. The stream floor is the
layer of the last defect whose check is complete, and 0 before the first. A
defect that waits at the head of the check queue for a free tree slot has
not completed its check. The lowest layer of a tree is the ``lowest_layer``
of its root state, which ``cq_peel_schedule`` stores in the slot when the
tree starts, and no reach is taken off it. The minimum over the slots is
registered, so it is one cycle old.

``R'`` is the largest ``low_defect - lowest_layer`` of any cluster whose
lowest layer lies below the commit layers. ``cq_grow_reach`` keeps it as a
running maximum over the root states of the union and boundary responses of
the lanes, clears it when a decode begins, together with ``G``, and drives it
on ``cq_edge_if`` (``reach``). Each lane marks the responses to its union
and boundary requests from its own request FIFO (``link_done``), the same
mark that the collapse of section 6.2.2 reads. Find responses are left out, because a find that ends at a child tagged with its pass carries no
root state. Every root state that a find could report was first returned by
the union or defect request that made it, so no bound is lost. ``R'`` never
exceeds ``R = floor(G/2)``, by the argument of Decoding Algorithm section 4.6.
``low_defect`` is kept by the root table operations as listed below and is
returned in the root state.

.. list-table:: Lowest defect layer by operation
   :header-rows: 1
   :widths: 32 68

   * - Operation
     - ``low_defect`` of the root after it
   * - ``UF_DEFECT a``
     - layer of ``a``
   * - ``UF_UNION a b``, two clusters
     - the smaller ``low_defect`` of the two roots
   * - ``UF_UNION a b``, ``b`` joins
     - unchanged, as ``b`` is no defect
   * - ``UF_BOUNDARY``, ``UF_FIND``
     - unchanged

Trees are still peeled in the order their building ended (section 5). The
count needs no order among the trees, because it takes the minimum over
every tree in flight.

A released layer can no longer change for the following reason. The record of
round ``j`` changes only by a spatial toggle in layer ``j``, which comes from
a cluster with a vertex in that layer. A finished tree has queued every toggle
ahead of the marker. A tree in flight has its lowest layer above ``j``. A
cluster not yet started has its lowest defect at or above the stream floor,
because defects are checked in ascending order and a cluster starts at its
lowest defect, and its lowest layer is at most ``R'`` below that defect.
Clusters that are not peeled toggle nothing. The slot minimum, which is one
cycle old, stays safe, because a tree that starts in a cycle has its lowest
layer at or above its own defect layer less ``R'``, and that defect layer is
the new stream floor. The highest layer of a tree does not enter the count,
because rounds leave in order and a tree in flight holds every round from its
lowest layer up.

The checks of the release are listed below.

.. list-table:: Release checks
   :header-rows: 1
   :widths: 30 24 46

   * - Check
     - Module
     - Rule
   * - ``toggle_after_release``
     - ``cq_peel_check``
     - no toggle of layer ``j`` enters the output queue of the reverse pass
       after a marker above ``j`` was queued, a marker of the same cycle
       counting as ahead
   * - ``reach_bounded``
     - ``cq_grow_reach_check``
     - ``R' <= floor(G/2)`` in every cycle
   * - ``cover_release_before_last_tree``
     - ``cq_cover_points``
     - a record of the decode in flight is released to ``cq_egress`` while a
       tree of either graph is still in flight

6.2.5 Dispatch
^^^^^^^^^^^^^^

This part of the schedule is built. Before it, the path from the acceptance
of the last round to the first defect taken by growth ran through the
descriptor queue, the copy of the last slice from the pool (six words), the
loaded count of the ring, window formation, dispatch, the start of
``cq_grow`` and the first ring read. Two of these steps are now off that
path.

1. ``cq_window`` dispatches a window once its last slice is allocated and
   the window is formed, while the copy of that slice may still run. Each
   layer read of the defect stream waits until the loaded count of the ring
   covers its slice. The stream reads at most one layer per cycle, so a
   window of 2w layers at w = 17 reaches its last layer well after the copy
   has landed, and only short closures wait.
2. ``cq_grow`` clears the root table and advances the support generation as
   soon as the peel of the previous decode is done, while no window is yet
   dispatched, and then waits for the geometry. The first defect is taken
   in the cycle after the geometry arrives.

The idle and start states of ``cq_grow`` are listed below.

.. list-table:: Idle and start states of cq_grow
   :header-rows: 1
   :widths: 14 56 30

   * - State
     - Action
     - Next state
   * - ``ST_IDLE``
     - Lookups of the peel are taken (``req_ready`` high). The scrub runs.
     - ``ST_START`` on the peel ``done``
   * - ``ST_START``
     - The scrub pauses unless its lap is due. ``decode_start`` pulses and
       the generation advances once the root table is initialized and the
       scrub pipeline is empty. ``req_ready`` is high until that cycle.
     - ``ST_READY``, or ``ST_LOAD`` with the geometry when a defect beat is
       already offered
   * - ``ST_READY``
     - The scrub runs. The geometry is taken from the first defect beat.
     - ``ST_LOAD``

After reset, ``cq_grow`` goes from the support table sweep straight to
``ST_START``, because no decode is owed a peel. The peel ``done`` reaches
``cq_grow`` on ``cq_edge_if`` (section 3.6).

Forming on allocation also lets an epoch closure form when the first slice
of the new epoch is allocated, and the carries of that closure flip that
slice. The carries are not written into the ring. They are held until the
next window is dispatched and applied to its layer 0 as that layer is read,
and that read waits for the loaded count like any other, so a carry cannot
land ahead of the copy of its slice. ``reconfig_closure_carry_d5`` reaches
this case with the closure dispatched while the copy of that slice is in
flight.

The checkers assert the properties below. Those of ``cq_grow`` are bound in
the engine testbench as well, and the others in the top-level builds only.

.. list-table:: Dispatch assertions
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Property
   * - ``ring_read_loaded``
     - No ring layer is read before its slice is loaded.
   * - ``lookup_before_peel_done``
     - No support table lookup is accepted after the peel ``done``.
   * - ``start_after_peel``
     - ``decode_start`` comes only after the peel ``done`` of the last decode.
   * - ``cq_bank_use_check``
     - The window, the graph queries of both engines and the frame toggles
       read a bank only while ``cq_cfg`` holds it locked.

The dispatch cycles run from the acceptance of the last round of a normal
window to the first defect beat taken by growth on either graph. They were
measured with the probe of ``make latency`` (``dv/tb/cq_latency_probe.sv``)
on its first half, ``latency_d17_part1``, shortened with
``CQ_LATENCY_ROUNDS`` to 3,400 rounds, on this design and on the same RTL
without the change. The figures are listed below.

.. list-table:: Dispatch cycles at d = 17, w = 17, 0.1 % noise
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - RTL
     - Windows
     - Median
     - 99.9th percentile
     - Least
   * - without the change
     - 198
     - 33
     - 39
     - 33
   * - with the change
     - 198
     - 21
     - 27
     - 21

The change takes 12 cycles off the median, as estimated, and the mean
commit latency of the same windows falls from 505.1 to 495.2 cycles. The 5
cycles of start are counted in the dispatch part, not in growth, because
the probe marks the first defect beat taken by growth. A run of 998 windows
on an earlier revision without the change gave a median of 33 cycles and
42 at the 99.9th percentile.

6.2.6 Estimated figures
^^^^^^^^^^^^^^^^^^^^^^^

The planned figures below are estimates and were not measured. Each takes
savings off a figure of section 6.1 or of ``make latency``, and every saving
is an upper bound, so every estimate is a best case. For the overlap it takes
off the bound of section 6.1 for the union, scan and check behind the pass,
less 8 cycles for the last step, with the restart chain at its best case. The
collapse lies between the bounds of section 6.1 for ``k`` found by a pass and
``k`` known ahead. Dispatch saves at most 12 cycles, and the release change is
not counted. The savings of section 6.1 are per graph, while ``make latency``
measures both graphs and the record output, so the latency rows assume that
the slower graph of a window saves the whole bound. The falls of the 99.9th
percentile are added as if they came from the same decodes, which they need
not. No median of the commit latency was measured (the 491 of ``make
latency`` is a sum of part medians), so none is estimated. The measured
column gives ``make latency`` and ``make profile`` on the revision on which
the schedule was planned, while the root table still offered walkers in
the acceptance cycle. The later runs of ``make latency`` are given
further below.

.. list-table:: Estimated figures of the planned schedule
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Measured
     - Taken off, at most
     - Estimate, best case
   * - commit latency at 0.1 %, mean
     - 494
     - 31.9 + 12
     - 450
   * - commit latency at 0.1 %, p99.9
     - 736
     - 83 + 12
     - 641
   * - decode with random classes, mean
     - 1,775.9
     - 248.1 + 2.6 to 94.7
     - 1,433 to 1,525
   * - decode with random classes, p99.9
     - 4,103
     - 602
     - 3,501
   * - decode at 0.3 %, class 0, mean
     - 659.7
     - 89.1 + 0.0 to 1.8
     - 569 to 571

Interface section 5.6 admits a window ``w`` only when, with random classes,
the longest decode of the sample takes at most ``96*w`` cycles and the mean
at most ``48*w``, which are 1,632 and 816 cycles at w = 17. The estimated
mean of 1,433 to 1,525 cycles misses the second limit, and the estimated
99.9th percentile of 3,501 cycles already misses the first, which the
longest decode of a sample misses by more. ``SUSTAIN_WINDOW_MIN`` therefore
stays at the distance, and the table of section 5.6 is derived again by
``make sustain`` once the schedule is built. The estimated mean is below the
1,632 cycles (``96*w``) on average against which ``make sustain`` reports at
d = 17. The estimated
99.9th percentile is above the one-window stall bound of 3,264 cycles by
itself, so ``stall_smallest_window_d17`` is expected to stay a known failure.

The latency target of 600 cycles at the 99.9th percentile is met only when
the release change takes at least 41 more cycles off the tail (641 - 600).
The 17 records of a window take 170 beats from the first release, which
comes no earlier than the start of peeling, so the last record leaves at
least 170 cycles after peeling starts. By ``make latency`` peeling and the
record output after it take 209 and 181 cycles at the 99.9th percentile and
115 and 143 at the median, so the release change can take off at most about
220 cycles at the 99.9th percentile and 88 at the median, as sums of part
percentiles. How much of this it reaches depends on how early ``R'`` and the
slot minimum let the first release come, which only ``make latency`` on the
built RTL shows. In the present design the first release comes at most about
46 cycles after peeling starts on average at 0.1 % (97.4 - 51.6 in section
6.1), as ``final_layers`` reaches the commit layers before ``done`` (section
3.8).

``make latency`` on the built release change gives 737 cycles at the 99.9th
percentile against 749 before it. Peeling takes 120 and 215 cycles at the
median and the 99.9th percentile and the record output after it 135 and 181,
against 120, 215, 140 and 181 before, so the release took only 5 cycles off
the median and nothing off the tail of the record output. With the whole
schedule built, ``make latency`` gives a mean of 459.5 cycles and 666 at the
99.9th percentile, against the best-case estimates of 450 and 641 in the
table above.

With the whole schedule built, the measured decode cycles are those of the
table below. The first two rows come from the noise tests of the engine
testbench (``make -C dv/unit/engine test``, 200 windows each) and the last
from the d = 17 group of ``make sustain`` (50 windows). Each is compared with
the same run before the overlapped step and the shorter dispatch.

.. list-table:: Decode cycles at d = 17, w = 17 with the built schedule
   :header-rows: 1
   :widths: 40 20 20 20

   * - Condition
     - Mean before
     - Mean built
     - Worst built
   * - 0.1 %, class 0
     - 280
     - 253.6
     - 437
   * - 0.3 %, class 0
     - 667
     - 596.9
     - 843
   * - random classes
     - 1,833
     - 1,604.4
     - 2,501

The mean with random classes meets the 1,632 cycles of ``96*w`` on average
with 1.7 % of room, and the longest decode of the sample exceeds it, so
``SUSTAIN_WINDOW_MIN`` stays at the distance. The savings are smaller than
the estimates above (1,433 to 1,525 cycles). The built fence opens only
once the fusion store is empty and the lanes are idle, and the tokens of the
next pass wait for the joined vertices of the step before, while the
estimates took the restart chain at its best case.

``make profile`` on the built schedule gives the figures below, over the
same windows as section 6.1 (2,000 windows at 0.1 % and 500 for each of the
other two conditions). The fence state is the wait between the last pop of a
pass and the opening of the fence, and the drain state follows the last pass
of a decode.

.. list-table:: Growth profile at d = 17, w = 17 with the built schedule
   :header-rows: 1
   :widths: 40 20 20 20

   * - Per decode
     - 0.1 %
     - 0.3 %
     - random classes
   * - mean decode cycles, before the overlap
     - 279.2
     - 679.4
     - 1,807.6
   * - mean decode cycles, built
     - 253.0
     - 607.5
     - 1,585.0
   * - 99.9th percentile, before the overlap
     - 502
     - 1,097
     - 4,214
   * - 99.9th percentile, built
     - 437
     - 949
     - 3,636
   * - steps ``G``
     - 1.7
     - 2.0
     - 6.3
   * - passes
     - 2.7
     - 3.0
     - 7.3
   * - pass, popping
     - 15.9
     - 157.3
     - 803.3
   * - pass, after the last pop
     - 15.4
     - 33.0
     - 88.6
   * - fence state
     - 76.2
     - 78.5
     - 214.2
   * - drain state
     - 16.2
     - 16.1
     - 16.2

The fence state now takes the place of the union and check states of
section 6.1 and is still the largest part after popping. A decode runs one
pass more than it has steps. This matches the end of growth of section 6,
which is known only at the last response of a step, so the last pass finds
no active cluster and grows nothing. By the same profile 11.7, 14.4 and
11.1 commit layers of a decode are released only when the last tree ends,
so the release during peeling moves few records ahead of the end of
peeling.

The estimated savings of section 6.1 for the collapsed pass, the union and
check behind the pass and the release with the last tree are no longer
printed by ``make profile``, because the built schedule has all three. The
two rows that remain estimate root table changes that are not built
(section 6.2.3). Both count only cycles of the fence and drain states,
because commits and head walks during a pass are hidden behind its pops.
Each row is an upper bound, and the two overlap, so they do not add up.
They are listed below with what they assume.

.. list-table:: Estimated savings printed by make profile
   :header-rows: 1
   :widths: 40 30 30

   * - Row
     - Assumes
     - Cycles taken off a decode
   * - two commits per cycle, fence and drain commits halved
     - the root table commits two requests per cycle
     - half of the fence and drain cycles with a commit
   * - finds ready at the head, no fence and drain head walks
     - the request at the head of the table has always reached its root
     - every fence and drain cycle in which the head walks

6.2.7 Amendments to the algorithm
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The planned schedule changes internal rules of Decoding Algorithm section 3.4
and the release count of section 4.6. No record depends on them, and the
reference model keeps single steps and its own order. The amendments listed
below are made in that document when the RTL is built. The halving rule and
the half-steps per token are amended, because the root table applies the pass
tags and growth collapses steps.

.. list-table:: Amendments to Decoding Algorithm
   :header-rows: 1
   :widths: 10 40 50

   * - Section
     - Present rule
     - Amended rule
   * - 3.4
     - The vertices that remain are pushed back in pop order, and joined
       vertices follow in the order of their fusion events.
     - Survivors and joined vertices of a step are pushed in the order they
       leave their collectors, survivors first within a cycle, and the
       vertices of step ``s`` ahead of those of step ``s+1``.
   * - 3.4
     - An edge grown from both ends in one cycle receives two half-steps.
     - In a pass of ``k`` steps every token adds ``k`` half-steps, so an
       edge grown from both ends receives ``k`` from each, and the token
       that fills it records the fusion.
   * - 3.4
     - Every find halves the path it walks.
     - A find halves the path it walks up to its end. A growth find ends at a
       live root or at a child tagged with its pass, a halving write that
       would skip a word tagged with the pass of its request is dropped, and
       a halving write may be dropped on a busy bank.
   * - 3.4
     - After a drop, a recovery scan of the remaining vertices records again
       every edge that became full in the step.
     - The scan takes every vertex pushed in the step before it starts,
       joined vertices included, and records again every edge of them that
       became full in the step.
   * - 4.6
     - Every layer below ``M - R`` is final.
     - The count of final layers is the smaller of the lowest layer of every
       tree in flight and the stream floor less ``R'``, capped at ``c``, with
       ``R' <= R``. No toggle of layer ``j`` follows the count past ``j``.

6.2.8 Review cases
^^^^^^^^^^^^^^^^^^

The cases below must be worked through with the RTL and the checker, and each
one is given with its expected behaviour.

.. list-table:: Review cases of the planned schedule
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Expected behaviour
   * - union in pass ``s`` that makes an active cluster even while its
       vertices are still to be popped
     - A union of two odd clusters tags both words of its commit with ``s``,
       each with ``start_active`` 1, the start-of-step activity of its own
       cluster. Later finds of pass ``s`` stop at the first of them they meet
       and report active, so every vertex of the cluster grows in step
       ``s``. The response gives ``active_delta`` -2, and the finds of pass
       ``s+1`` pass the tags and report the cluster inactive.
   * - growth find of pass ``s`` accepted one cycle after a union that links
       its root
     - The find of ``x`` ends at root ``r`` before the union commits. The
       union writes ``r`` as a child tagged ``s``, and the side stays at
       ``r`` with its ``start_active``, in both link directions and for an
       active or an inactive cluster of ``x``.
   * - union tail at the fence
     - A step ends with four or more unions, the last on a singleton root
       that is popped first in pass ``s+1``. The find of that root is walked
       by a walker, takes the commit of the union, and reports the cluster
       after the step.
   * - collapsed pass with classes 0 to 3, a dead edge and an edge grown from
       both ends
     - After a step without an active root in its responses, ``k`` is the
       smallest need of the pass before, for example 3 when the nearest edge
       is a class-2 edge grown for three steps from one end. A class-0 edge
       cannot be open in a pass of ``k = 3``. A dead edge is full after its
       first token and never sets ``m``. An edge grown from both ends with 5
       half-steps left fills at its second token in a pass of ``k = 3``, and
       only that token records the fusion. ``G`` rises by 3, and the model, in
       single steps, gives the same full edges and records.
   * - fusion store overflow in a collapsed pass
     - The fence stays closed, the store drains beside the scan, and the scan
       reads every vertex pushed in the step and records again the edges
       whose ``full_step`` equals the step count after the rise. Pass
       ``s+1`` pops exactly the vertices the scan pushed back and the joined
       vertices after them. The duplicates change nothing, and the next pass
       starts with ``k = 1`` if any response of the step reported an active
       root.
   * - tree released early beside a tree in flight that reaches the same layer
     - A tree with lowest layer 3 ends while a tree with lowest layer 2 is
       still in flight. The count stays at 2 although the first tree toggled
       layer 3, and rises past 2 only when the second tree has queued its last
       toggle. When the decode also holds a cluster with its lowest defect in
       layer 4 and its lowest layer 1, ``R'`` is at least 3, so the count
       stays at 1 or below until that tree starts and at most 1 until it
       ends.
   * - activation round accepted during such a decode
     - The decode keeps the bank index and geometry it was dispatched with.
       The activation changes only rounds from that round on, and the old
       epoch ends with an epoch closure as today. Records of the old epoch
       leave earlier, but its last record still needs every layer of the
       closure to be final, which needs every tree of that closure to have
       ended, so the bank lock holds while the engine reads that bank. The
       carries of the closure still arrive before ``done`` and are masked with
       the new bank as today.
