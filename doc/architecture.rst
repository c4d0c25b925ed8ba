..
   ============================================================================
   architecture.rst  Units, internal boundaries, memories and engine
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
file, and ``cq_status`` the errors, counters and interrupt. The whole block
runs in one clock domain.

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

Every size of the design is derived in ``cq_pkg`` from the macro
``CQ_MAX_DISTANCE``, which the file lists ``rtl/cq_d17.f`` and
``rtl/cq_d5.f`` define. The parameter ``MAX_DISTANCE`` of ``cq_top`` sets
no size. It only stops elaboration when it differs from the macro, so a
build at another size needs a file list of its own.

The modules inside the units are listed below. Each of them is used inside
its own unit only.

.. list-table:: Modules of the units
   :header-rows: 1
   :widths: 26 16 58

   * - Module
     - Unit
     - Role
   * - ``cq_ingress_events``
     - ``cq_ingress``
     - events of each beat against the reference round, event pool
   * - ``cq_ingress_queue``
     - ``cq_ingress``
     - run merging, descriptor RAM, queue head, TREADY from the counts
   * - ``cq_cfg_bank``
     - ``cq_cfg``
     - two configuration banks behind the APB windows
   * - ``cq_cfg_validate``
     - ``cq_cfg``
     - four-stage content checks of an armed bank
   * - ``cq_window_load``
     - ``cq_window``
     - descriptor intake, slice copy from the pool, expansion of dropped runs
   * - ``cq_window_stream``
     - ``cq_window``
     - ascending defect stream of one graph
   * - ``cq_window_queue``
     - ``cq_window``
     - window queue of three entries, dispatch per graph, commit order and
       release
   * - ``cq_graph_query``
     - ``cq_graph``
     - one query pipeline of the decoding graph
   * - ``cq_uf_assign``
     - ``cq_uf``
     - walker assignment in table order
   * - ``cq_uf_walker``
     - ``cq_uf``
     - find with path halving for one request operand
   * - ``cq_uf_side``
     - ``cq_uf``
     - walk state of one request operand
   * - ``cq_uf_schedule``
     - ``cq_uf``
     - bank reads and hand-off ports of the walker pool
   * - ``cq_uf_commit``
     - ``cq_uf``
     - in-order commit of root table requests
   * - ``cq_uf_bank``
     - ``cq_uf``
     - one root table bank with its sweep, scrubber and halving buffer
   * - ``cq_grow_datapath``
     - ``cq_grow``
     - vertex and event dispatch, lanes, support table, collectors, boundary
       FIFO, fusion store
   * - ``cq_grow_lane``
     - ``cq_grow``
     - root table requests, graph queries and edge tokens of one lane
   * - ``cq_grow_support``
     - ``cq_grow``
     - banked support table, its update pipelines, sweep and scrub
   * - ``cq_grow_collapse``
     - ``cq_grow``
     - steps applied by each pass (section 6.6)
   * - ``cq_grow_reach``
     - ``cq_grow``
     - largest defect reach of the growing clusters (section 8.2)
   * - ``cq_grow_collect``
     - ``cq_grow``
     - return of one lane group to its original order
   * - ``cq_grow_wide_queue``
     - ``cq_grow``
     - boundary FIFO and fusion store, four interleaved RAM queues each
   * - ``cq_grow_queue``
     - ``cq_grow``
     - one RAM queue with its prefetch buffer
   * - ``cq_peel_schedule``
     - ``cq_peel``
     - handled check, tree slots, cluster starts
   * - ``cq_peel_tree``
     - ``cq_peel``
     - tree slots, expansion, appends and defect-bit finds of every tree
   * - ``cq_peel_lookup``
     - ``cq_peel``
     - support table lookups and edge tokens of the expanded vertices
   * - ``cq_peel_marks``
     - ``cq_peel``
     - visited marks with their generation and scrub, visit list
   * - ``cq_peel_reverse``
     - ``cq_peel``
     - reverse pass, toggle words and correction routing
   * - ``cq_peel_release``
     - ``cq_peel``
     - release count and markers, correction and carry queues
   * - ``cq_frame_store``
     - ``cq_frame``
     - record buffer RAM with bit toggle and read-and-clear
   * - ``cq_frame_release``
     - ``cq_frame``
     - peel pointers, release counts and buffer life cycle

The shared blocks are ``cq_sram_2p`` (two-port RAM wrapper), ``cq_fifo``
(FIFO in flops) and the packages ``cq_pkg``, ``cq_sram_pkg``,
``cq_uf_pkg``, ``cq_grow_pkg`` and ``cq_peel_pkg``. Assertions sit in
checker modules bound to the units (``rtl/check``), one per unit, plus
``cq_fifo_check``, ``cq_uf_pool_check``, ``cq_uf_assign_check``,
``cq_uf_walker_check``, ``cq_grow_collapse_check``, ``cq_grow_reach_check``,
``cq_bank_use_check``, ``cq_formal_props`` and the cover points of
``cq_cover_points``.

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
round and the stamp of its newest round. Dropped rounds that follow each
other with no flag, in one epoch, may share one run descriptor. A run is
pushed as soon as it is the only entry left, so the window never waits on
an open run, and a dropped final-readout round is always a run of its own.

A run also ends at the last round of every normal window (section 5.2).
The dropped round after it, which would have joined the run, starts a
piece of the same run. A piece is a run descriptor of its own and reaches
the window like any other, but inside the queue it counts as part of the
run. The queue therefore keeps two counts. Descriptors are counted
against ``DESC_DEPTH`` (80) and the words of its RAM against
``DESC_WORDS`` (256), and a piece takes a word but no descriptor.
``s_axis_tready`` is low in reset, in the first cycle after reset and
while either count is full (section 11).

The window reads a slot one 64-bit word at a time (word ``m`` is packet
beat ``m``, already turned into masked events), with the data
``SRAM_LATENCY`` cycles after the request, and pulses ``free`` once per
stored round when it no longer needs the slot. Slots are freed in
allocation order.

``cq_ingress`` decides at the first beat of a packet whether its round will
be stored or dropped (Interface Specification section 4.3), and holds the
decision in ``packet_drop`` until the last beat. The round is dropped when
``pool_count`` equals ``POOL_DEPTH``, or when ``shed`` is set, the round is
not a final-readout round and ``pool_count`` is above 32
(``POOL_DEPTH - POOL_RESUME``). ``stored_since_drop`` counts the rounds
stored since the last dropped round and saturates at ``POOL_DEPTH``, the
value it takes in reset. An accepted dropped round clears the count and
sets ``shed`` when ``shed`` was set or the count was below ``POOL_DEPTH``. An accepted
stored round clears ``shed``. ``cq_ingress_check`` asserts the decision in
both directions and the update of both registers.

3.3 Defect streams
~~~~~~~~~~~~~~~~~~

For each decode, ``cq_window`` sends each graph's defects twice through
``cq_defect_if``: first to ``cq_grow``, then, after growth has finished,
to ``cq_peel``. Defects come in ascending address, one per beat, with the
window geometry (``cq_geometry_t``) on every beat and ``last`` on the final
one. A graph without defects gets one beat with ``empty`` and ``last``
set. Vertex layers are relative to the window. The geometry of each kind of
window is listed below.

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

``cq_grow`` pulses ``done`` once, in the cycle after growth ends. Finds of
the pass that will not run may then still be in the root table, and their
answers are dropped (section 6.1). ``cq_peel`` pulses ``done`` once every
request it made has completed. The next decode of a graph starts only after
its peel is done and the growth datapath is empty, because peeling reads
the support table and the root table of the decode it peels (section 6.9).

3.4 Graph queries
~~~~~~~~~~~~~~~~~

``cq_graph_if`` has one query port per grow lane and one for peel. A query
names a live vertex, and its six local edges (``cq_edge_list_t``, local
order) come back exactly ``GRAPH_LATENCY`` (2) cycles later. There is no
backpressure. ``cq_grow`` drives the geometry of the current decode, which
stays stable until the next decode begins. Every field of an absent edge is
zero, ``pos`` is zero on spatial edges, and the qubit fields and ``dead``
are zero on time edges.

3.5 Root table requests
~~~~~~~~~~~~~~~~~~~~~~~

``cq_uf_if`` has ``GROW_LANES`` (4) request ports for growth and one find
port for peel, ``UF_PORTS`` (5) in all. ``decode_start`` pulses once before
the first request of a decode, with no request in flight, and makes every
vertex a non-member without touching the RAM. ``init_done`` rises after the
sweep that follows reset and stays high. Every request carries the pass it
belongs to (``pass`` in ``cq_uf_req_t``, section 6.5). The operations are
listed below.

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
     - membership and defect bit of ``a``, root state of its cluster, and
       ``grow_active`` for a growth find (section 6.5)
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
waiting for ready is held stable, its hint included. The peel port takes
finds only and drives no hint. A union or boundary request whose ``a`` is
not a member answers ``member`` low and changes nothing, and a defect
request must name a non-member. ``defect`` in a response is the defect bit
of ``a``.

A lane request may carry a root hint (``hint_valid`` and ``hint`` in
``cq_uf_req_t``). For a find, union or boundary request with ``hint_valid``
set, the walk of side ``a`` starts at ``hint`` instead of at ``a``, and
side ``b`` of a union never takes a hint. A hint must be a vertex that is
or was in the same tree as ``a`` in the current decode. ``cq_grow`` takes
it from ``root.root`` of a find response, or of the union that joined the
vertex, and sends ``hint_valid`` 0 while it knows none. Because trees only
merge within a decode, the walk from the hint ends at the root of ``a``,
and the response of a hinted request follows the rules of this section
except that ``member`` is 1 and ``defect`` is 0 and must not be used. A
hinted walk shortens only the path above the hint. For every growth find,
``root.root`` names the end vertex of the walk.

Requests take effect in the order they are accepted. Requests accepted in
one cycle take effect in ascending port order, lane 0 first and the peel
port last. Each response reports the state right after its own request took
effect, as if the requests had been applied one at a time in that order.
Requests on one port complete in order with a response each, and a port
gets at most one response per cycle.

Every port is ready while the request table has room for a request on
every port and no generation change is pending, so ready never depends on
valid. On an idle table a find answers 7 cycles after it is accepted when
it names a root, and 4 cycles more for every link it follows. A request
that has to wait for a walker answers later by the cycles it waits. The
table behind the ports is described in section 7.

3.6 Support table lookups
~~~~~~~~~~~~~~~~~~~~~~~~~

``cq_edge_if`` lets ``cq_peel`` read the full bits of the local edges of one
vertex from the support table of ``cq_grow`` after growth. It also carries
``G``, the number of growth steps of the decode, and the defect reach
``R'`` (section 8.2). Its signals are listed below.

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
   * - ``reach``
     - grow to peel
     - ``R'``, stable from the end of growth until the next decode starts
   * - ``done``
     - peel to grow
     - pulses with the ``done`` of ``cq_peel``, after which the peel reads
       neither table of the decode

Lookups are made only after the growth ``done`` of the decode being peeled
and before the peel ``done``. ``cq_grow`` holds ``req_ready`` high from its
own ``done`` until the support generation advances (section 6.9) and low at
every other time. The checker asserts that no lookup is accepted after the
peel ``done`` (``lookup_before_peel_done``).

Responses cannot be stalled. ``cq_grow`` answers every lookup exactly
``EDGE_LOOKUP_LATENCY`` (3) cycles after acceptance and takes one vertex
per cycle. ``cq_peel`` must not rely on the fixed latency. It keeps at most
``EDGE_LOOKUP_DEPTH`` requests outstanding and accepts every response.
``EDGE_LOOKUP_DEPTH`` equals ``EDGE_LOOKUP_LATENCY``, the smallest number
that keeps one lookup per cycle. A response frees its credit for a request
in the same cycle, so ``req_valid`` depends combinationally on ``rsp_valid``.
At a longer latency the credits stall the requests.

3.7 Corrections, carries and release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cq_correction_if`` carries the spatial frame toggles of commit layers
from one ``cq_peel`` to ``cq_frame``, with valid and ready. Its
``final_layers`` count rises from 0 while trees are still being peeled, as
commit layers become final by the rule of section 8.2, reaches the number
of commit layers before ``done``, and returns to 0 after ``done``. Every
rise travels as a marker in the toggle queue, so ``final_layers`` passes
layer ``j`` only after every toggle of layer ``j`` has been taken.
``cq_carry_if`` carries carried positions to ``cq_window``, all of them
before ``done``.

3.8 Commit and records
~~~~~~~~~~~~~~~~~~~~~~

When the first graph dispatches a window, ``cq_window`` sends the round
descriptors (``cq_round_t``) of its commit layers to ``cq_frame`` through
``cq_commit_if``, in round order, with the closure flag added and the stamp
set to the acceptance time of the window's last round (section 10). Growth
may start while the commit rounds are still being sent, and the peel stream
of each graph waits until every commit round of its window was accepted, so
the frame always holds a buffer before the first toggle. ``cq_frame`` holds
ready low while no record buffer is free. Each peel works on its own
window, which is the oldest buffer that its ``done`` has not yet closed.
``cq_frame`` releases round ``j`` of a buffer to ``cq_egress`` once the
count of both graphs for that buffer exceeds ``j``, after every record of
the older buffer. ``cq_record_if`` presents the header of each released record
and then its record image, beat by beat, with the header bits zero.
``cq_egress`` merges the header into beat 0.

3.9 Status and registers
~~~~~~~~~~~~~~~~~~~~~~~~

``cq_status_if`` carries one-cycle event pulses from ``cq_ingress``,
``cq_cfg`` and ``cq_egress`` and the free-running cycle count from
``cq_status``. The pulses of ``cq_ingress`` leave flops one cycle after
their event. Those of ``cq_cfg`` (``reject`` with its reason, and
``activation``) are decoded in the cycle of the event, from the APB access
and the arm handshake, and ``record_sent`` comes in the cycle of the last
beat's transfer, with the latency of that record. ``cq_reg_if`` forwards
APB accesses in the status address range from ``cq_cfg`` to ``cq_status``,
which answers in the same cycle.
``cq_cfg`` registers the answer and returns it one cycle later with
``pready``, so that no top-level input other than ``rst_n`` reaches an
output without a flop.

4 Memories
----------

4.1 RAM wrappers
~~~~~~~~~~~~~~~~

Every RAM sits behind the two-port wrapper ``cq_sram_2p``. Reads return data
``SRAM_LATENCY`` (2) cycles after the request, one cycle in the macro and
one in a register after it. For synthesis the wrappers tile IHP SG13G2
two-port macros of at most 1,024 words and build arrays of at most 4,096
bits (``FLOP_LIMIT_BITS``) from flops. The macro table and the selection,
which picks the smallest total macro area, are held once in
``cq_sram_pkg``.

The ports of ``cq_sram_2p`` are listed below. The caller drives every input
from a flop, except ``next_read_enable`` and ``next_read_address``.

.. list-table:: Ports and parameters of cq_sram_2p
   :header-rows: 1
   :widths: 26 10 64

   * - Name
     - Kind
     - Function
   * - ``WORDS``, ``WIDTH``
     - parameter
     - words and bits of the RAM
   * - ``NEXT_READ``
     - parameter
     - 1 when the caller presents each read a cycle ahead as well, which
       a RAM of more than one macro row requires
   * - ``next_read_enable``, ``next_read_address``
     - input
     - the read of the next cycle, tied to zero without ``NEXT_READ``
   * - ``read_enable``, ``read_address``
     - input
     - the read of this cycle
   * - ``read_data``
     - output
     - the word read ``SRAM_LATENCY`` cycles earlier
   * - ``write_enable``, ``write_address``, ``write_data``
     - input
     - the write of this cycle

Every macro input is driven straight from a flop. The wrapper decodes the
write row into one flop per row and holds each write for a cycle, with a
bypass for a read of the held address. In a RAM of more than one macro row
only the addressed row reads. The wrapper decodes the row of
``next_read_address`` into one read enable flop per row, which drives
``B_MEN`` of the macros of that row, while the macro addresses come from
``read_address``. A row that does not read holds its output, and the row
multiplexer behind the output registers never picks it. The read latency
is the same with and without ``NEXT_READ``. In simulation an assertion
checks that each read on the read ports is the one presented a cycle
ahead.

The wrappers rely on a macro write completing beside a read of another
address of the same macro (known issue 10).

Simulation uses the behavioural array of the wrapper. Defining
``CQ_SRAM_MACROS`` selects the macro branch instead, which then needs the
macro models of ``dv/sram``. The synthesized logic is the same with or
without the define.

Per-decode state is made valid by generation tags, never by sweeping a RAM,
and every RAM whose contents steer control is swept once after reset
(section 11).

4.2 RAMs
~~~~~~~~

Every RAM of both builds is listed below. The shapes are those of
``dv/unit/common/sram_shapes.svh``, which ``dv/sram/list_shapes.py``
writes from the elaborated design, and the macros are those that the
selection of ``cq_sram_pkg`` picks. Instances count both graphs.

.. list-table:: RAMs of the full-size and reduced builds
   :header-rows: 1
   :widths: 22 14 8 14 18 14 10

   * - RAM
     - Owner
     - Inst.
     - Words x bits at 17
     - Macros per instance at 17
     - Words x bits at 5
     - At 5
   * - event pool
     - ``cq_ingress_events``
     - 1
     - 512 x 64
     - 2 of 512 x 32
     - 128 x 64
     - 2 of 256 x 32
   * - descriptor queue
     - ``cq_ingress_queue``
     - 1
     - 256 x 110
     - 4 of 256 x 32
     - 256 x 108
     - 4 of 256 x 32
   * - slice ring, one per graph
     - ``cq_window``
     - 2
     - 68 x 144
     - 5 of 256 x 32
     - 20 x 12
     - flops
   * - root table bank
     - ``cq_uf_bank``
     - 16
     - 612 x 78
     - 5 of 1,024 x 16
     - 15 x 56
     - flops
   * - support bank, spatial edges
     - ``cq_grow_support``
     - 16
     - 1,229 x 22
     - 3 of 512 x 32
     - 32 x 22
     - flops
   * - support bank, time edges
     - ``cq_grow_support``
     - 16
     - 612 x 22
     - 1 of 1,024 x 32
     - 15 x 22
     - flops
   * - boundary FIFO part
     - ``cq_grow_queue``
     - 8
     - 1,224 x 42
     - 9 of 512 x 16
     - 30 x 24
     - flops
   * - fusion store part
     - ``cq_grow_queue``
     - 8
     - 128 x 60
     - 2 of 256 x 32
     - 128 x 36
     - 4 of 64 x 22
   * - visited mark bank
     - ``cq_peel_marks``
     - 8
     - 1,224 x 8
     - 3 of 512 x 8
     - 30 x 8
     - flops
   * - visit list
     - ``cq_peel_marks``
     - 2
     - 4,896 x 46
     - 15 of 1,024 x 16
     - 120 x 28
     - flops
   * - toggle words
     - ``cq_peel_reverse``
     - 2
     - 612 x 8
     - 3 of 256 x 8
     - 15 x 8
     - flops
   * - record store, one per buffer
     - ``cq_frame_store``
     - 2
     - 340 x 64
     - 2 of 512 x 32
     - 20 x 64
     - flops
   * - round table
     - ``cq_frame``
     - 1
     - 68 x 86
     - 3 of 256 x 32
     - 20 x 84
     - flops

The words of the engine RAMs are listed below at ``MAX_DISTANCE`` 17.

.. list-table:: Word contents of the engine RAMs
   :header-rows: 1
   :widths: 28 72

   * - RAM
     - Word
   * - root table bank
     - member 1, generation tag 6, defect 1, root 1, ``pass_tag`` 8,
       ``start_active`` 1, and 60 bits of payload, which holds the cluster
       state of a root (size, parity, boundary, anchor, lowest layer,
       lowest defect) or the parent of a child
   * - support bank
     - generation tag 9, ``full_step`` 8, full 1, support 4
   * - boundary FIFO part
     - one vertex with its root hint (``cq_grow_vertex_t``)
   * - fusion store part
     - one fusion event
   * - visited mark bank
     - generation tag 8 of one vertex
   * - visit list
     - vertex, parent, tree edge and defect bit of one visit index
   * - toggle words
     - parity pushed up to a parent, for eight visit indices

The wrappers of ``cq_window`` and ``cq_frame`` have every address, enable
and data input driven straight from a flop, and so has the pool read that
``cq_window`` requests from ``cq_ingress``. The ring and record store
requests are registered one cycle ahead of the RAM, so ring layers reach
the defect stream and record beats reach the prefetch FIFO
``SRAM_LATENCY + 1`` cycles after the request is decided.

The support banks, the boundary FIFO and fusion store parts, the visited
mark banks, the visit list and the toggle words set ``NEXT_READ``. Their
owners keep the registered read as before and pass the input of its
flops, with the reset applied, as the next read. Every other RAM is at
most one macro row deep in both builds. At ``MAX_DISTANCE`` 17 a read
therefore enables 3 of the 15 macros of the visit list, 3 of the 9 of a
boundary FIFO part and 1 of the 3 of every other deep RAM.

The descriptor queue holds ``DESC_WORDS`` (256) words, each a
``cq_desc_t`` with one bit that marks a piece of a run (section 3.2). The
80 descriptors alone would take the same four macros, which hold 256
words.

4.3 Banks and strides
~~~~~~~~~~~~~~~~~~~~~

The root table has eight banks of ``VERTEX_MAX/8`` words, where
``VERTEX_MAX = 2*MAX_DISTANCE*STAB_MAX`` is the number of vertices of a
window of the largest size. Vertex ``a`` sits at word ``a >> 3`` of bank
``(a + S*(a >> 3)) mod 8``, where ``S`` is the smallest odd constant,
chosen at elaboration, for which the two ends of every spatial and time
edge fall in different banks (5 at ``MAX_DISTANCE`` 17).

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

The visited marks of ``cq_peel`` are interleaved over four banks by the two
low bits of the vertex index. The boundary FIFO and the fusion store are
each split into four parts that are filled and emptied in turn, so that
four entries can move per cycle.

5 Window and Commit
-------------------

5.1 Slice ring
~~~~~~~~~~~~~~

The ring holds ``RING_SLICES`` (``4*MAX_DISTANCE``) slices per graph, one
RAM word of ``STAB_MAX`` event bits per slice. A window of ``2w`` layers
takes at most ``2*MAX_DISTANCE`` of them. While the oldest of three normal
windows is decoded, the ring holds its ``2w`` slices and the ``w`` new
slices of each newer window, so the window after next is allocated, copied
from the pool and formed before the oldest is released. At
``MAX_DISTANCE`` 17 the copy of 17 rounds takes about 100 cycles, which
would otherwise lie between two decodes.

A closure commits every layer it holds, so the window after it shares no
slice with it and needs up to ``2w`` new slices. When one of the two older
windows is a closure of more than ``w`` layers, the three windows span more
than ``4w`` slices, up to ``6w`` when both are closures of ``2w`` layers.
At ``w = MAX_DISTANCE`` the window after next then waits for the release
of the oldest. The loader allocates a slice only while the ring has room,
so no live slice is overwritten, and the release of the oldest window
never depends on a newer one.

At ``MAX_DISTANCE`` 17 the ring of each graph takes five 256 x 32 macros
in one row, so it does not set ``NEXT_READ``.

``cq_window_load`` takes a descriptor from the queue head when the ring has
room, allocates the slice at the tail, and copies the events of a stored
round from the pool into the ring of each graph. A dropped run is expanded
into one empty slice per round, carrying the hole flag, and keeps its flags
on its first round and FINAL on its last. A run starts only once every copy
has landed, so slices become loaded in ring order. The ring keeps two
counts, allocated and loaded, and both drop by the commit layers when a
window is released. The round descriptor of every slice is kept in flops,
68 of them at ``MAX_DISTANCE`` 17.

5.2 Window formation and dispatch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A scanner walks one slice per cycle from the first uncommitted slice and
runs ahead of the decode, so the next window is usually formed by the time
the current one is released. It forms a window by the rules of Decoding
Algorithm section 5.2, in the order below.

1. A slice of another epoch ends the window as an epoch closure of the
   slices before it.
2. A final-readout slice ends the window as a closure that includes it.
3. ``2w`` slices of one epoch form a normal window with ``w`` commit layers,
   even when the next epoch has begun.
4. A descriptor of a later epoch at the queue head also ends the epoch, once
   the rounds of a dropped run that is still expanding are in the ring.

The last round of every window is the newest round of its descriptor, so
the stamp of the window is exact (section 10). For closures this follows
from the run rules of section 3.2, because a final-readout round never
joins a run and a run never spans two epochs. For normal windows
``cq_ingress`` ends every dropped run at the window tops. It counts the
accepted rounds of each segment, which starts after reset, at an
activation and after a final-readout round, and ends a run at rounds
``2w-1``, ``3w-1`` and so on of the segment, counted from 0, with ``w`` of
the bank of the segment. ``cq_window_check`` asserts that every window
ends at a slice that holds the newest round of its descriptor
(``window_top_newest``).

Formed windows enter a window queue of ``WINDOW_ENTRIES`` (3) entries, in
order. Each entry holds the kind, layers, commit layers, top, stamp, bank,
distance and first slice of its window. The scanner forms the next window
only while an entry is free, and starts from the slice after the commit
layers of the newest entry.

The queue counts its entries from the oldest. It keeps the number of live
entries, for each graph the number of live entries that the graph has
dispatched and finished, and the number of live entries whose commit
rounds were all sent. A release lowers every count by one in the cycle it
frees the oldest slot, so a slot that is filled again can never be skipped
or dispatched with the state of its last window.

Each graph decodes the entries in order and on its own. A graph that is
idle dispatches the oldest entry that it has not yet decoded, so a graph
can run up to two windows ahead of the other. The geometry, the masks and
the carries of a dispatch are those of the graph and the entry. The first
dispatch of an entry starts its commit rounds once those of every older
entry have been sent, so the rounds of only one entry are in flight at a
time. The oldest entry is released, advancing the ring head by its commit
layers and freeing its entry, when both graphs have finished peeling it
and its commit rounds were sent. Dead stabilizers and positions absent at
the distance are masked out of the stream.

A graph two windows ahead grows its window at once. Its commit rounds wait
for a free buffer of ``cq_frame``, which holds the records of the two older
windows, and its peel waits for those rounds (``PASS_GROW_WAIT``). The
buffer of the oldest window is freed once the slower graph has peeled it
and its records have been sent, so every wait is on an older window and no
cycle of waits can form.

The entries are kept in ``cq_window_queue``, where the kind of a window is
held as the closure flag and top of its geometry. ``cq_window_check``
numbers the windows in the order they are formed and keeps its own count
of allocated slices, its own ring head and tail, and a loaded bit per
slice and graph. Its checks on the queue and the ring are listed below.

.. list-table:: Window queue and ring checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - ``two_windows_ahead``
     - each graph dispatches the windows in order, from the slot and with
       the fields they were pushed with, and at most two past the windows
       that the other graph has finished
   * - ``commit_start_once``
     - the commit rounds of a window start once, after those of every
       older window have been sent
   * - ``commit_single_open``
     - at most one window has commit rounds started and not all sent
   * - ``release_after_both``
     - a window is released only once both graphs have finished it and all
       its commit rounds were sent
   * - ``ring_not_overfull``
     - the allocated count follows allocations and releases and never
       exceeds ``RING_SLICES``
   * - ``entry_slices_fit``
     - the allocated count is at least the span of the live windows
   * - ``ring_read_loaded``
     - a graph reads a slice only once its copy has been written to the
       ring of that graph, or once it was allocated as a dropped round
   * - ``ring_read_live``
     - every ring read lies in the window that the graph decodes, which is
       live, and inside the allocated part of the ring

A window holds its records until both graphs have peeled it, so a record
still waits for the slower graph of its own window. The faster graph
starts the next window at once, so the time per window averages the decode
of each graph rather than the slower of the two.

A window is dispatched as soon as its last slice is allocated and the
window is formed, whether or not the pool copy of that slice has landed.
The stream reads the layers in order, at most one per cycle, and holds each
read until the loaded count of the ring covers the slice. For a newer entry
the count is compared past the commit layers of every older entry. The
loaded count and that offset both drop on the clock edge of a release, so a
release while a graph streams a newer entry never lets a read pass a slice
whose copy has not landed. A window of ``2w`` layers therefore reaches its
last layer well after the copy has landed, and only short closures wait.

Each graph runs the pass states below. Growth of a graph starts on its
dispatch, while the commit rounds of the entry may still be being sent, and
peeling starts once growth is done and every commit round of the entry has
been accepted.

.. list-table:: Pass states of cq_window, per graph
   :header-rows: 1
   :widths: 22 78

   * - State
     - Work
   * - ``PASS_IDLE``
     - no decode
   * - ``PASS_GROW``
     - the defect stream goes to ``cq_grow``
   * - ``PASS_GROW_WAIT``
     - the stream has ended. Waits for the growth ``done`` and the last
       commit round.
   * - ``PASS_PEEL``
     - the defect stream goes again to ``cq_peel``
   * - ``PASS_PEEL_WAIT``
     - the stream has ended. Waits for the peel ``done``.
   * - ``PASS_FINISHED``
     - marks the entry finished for the graph. The entry is released when
       both graphs have marked it, and the graph returns to ``PASS_IDLE``
       in the next cycle

5.3 Carries
~~~~~~~~~~~

Carries returned by ``cq_peel`` during a decode toggle bits of a carry
register per graph. When the graph finishes the window, the carries of a
normal window are held for its next window, those of an epoch closure are
held and marked for masking, and a final-readout closure clears them. At
the next dispatch of the graph the held carries are masked with the
activation reference-valid mask of the new bank when they come from an
epoch closure, because only then is the bank of the new epoch's first slice
known.

The carries are not written into the ring. They are applied to layer 0 of
the next window as that layer is read, and that read waits for the loaded
count like any other. A carry into a slice can therefore never land ahead
of its copy. This matters for an epoch closure formed on the allocation of
the first slice of the new epoch, whose carries flip that slice
(``reconfig_closure_carry_d5`` runs the case with the copy of that slice in
flight).

5.4 Commit rounds
~~~~~~~~~~~~~~~~~

After the first dispatch of an entry, and once the commit rounds of every
older entry are sent, ``cq_window`` sends one ``cq_round_t`` per commit
layer of the entry to ``cq_frame``, in ring order, with ``last`` on the
final one. The stamp of
every commit round is the stamp of the window (section 3.8). In a closure
the closure flag is set in every round. ``cq_bank_use_check`` asserts that
the window, the graph queries of both engines and the frame toggles read a
bank only while ``cq_cfg`` holds it locked. This checker and
``ring_read_loaded`` are bound in the top-level builds only, while the
checkers of ``cq_grow`` are bound in the engine testbench as well.

6 Growth Engine
---------------

6.1 Growth states
~~~~~~~~~~~~~~~~~

A decode of one graph runs through the states of ``cq_grow`` listed below.
The defect load is step 0, and pass 1 runs beside it. Each pass applies one
growth step, or several when they are collapsed (section 6.6), and the
unions of a step commit behind the fills of its own pass. Every pass after
the first starts at the growth fence (section 6.4). Growth ends at the last
response of a step that leaves no active cluster or has pushed back no
vertex, and ``done`` follows in the next cycle.

.. list-table:: Growth states
   :header-rows: 1
   :widths: 18 82

   * - State
     - Work
   * - ``ST_SWEEP``
     - after reset, the support table sweep. Goes to ``ST_START``.
   * - ``ST_IDLE``
     - lookups of the peel are taken and the scrub runs. Goes to
       ``ST_START`` on the peel ``done`` (section 6.9).
   * - ``ST_START``
     - ``decode_start`` and the generation advance of the next decode
   * - ``ST_READY``
     - waits for the first defect beat, which carries the geometry
   * - ``ST_LOAD``
     - defects enter the root table, one per cycle, dealt to the lanes in
       turn. Each goes into the ring of its lane as an active vertex of pass
       1, and the tokens of pass 1 run. Fusion events leave the store once
       the load has passed both ends of their edge (section 6.3).
   * - ``ST_PASS``
     - the boundary FIFO is popped, up to four vertices per cycle. Each
       lane finds the cluster of its vertex and sends the edge tokens of
       the vertex to the support table. Fusion events leave the store as
       union and boundary requests as soon as their fills are known.
   * - ``ST_FENCE``
     - the pass has taken its last vertex. Its tokens, results and links
       drain, and the first groups of the next pass wait in the dispatch
       buffers. The first fence follows the load, at the end of pass 1.
   * - ``ST_SCAN``
     - recovery scan after a fusion store overflow, unions running beside
       it (section 6.7)
   * - ``ST_DONE``
     - ``done`` pulses, then ``ST_IDLE``. The flush of section 6.2 runs
       from here until the growth datapath is empty.

6.2 Step control
~~~~~~~~~~~~~~~~

``cq_grow`` holds the step control, and ``cq_grow_datapath`` the lanes,
the dispatch of vertex and event groups, the support table, the collectors,
the boundary FIFO and the fusion store, which report counts and idle flags
back. The registers of the step control are listed below.

.. list-table:: Step control registers of cq_grow
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Content
   * - ``step``
     - step count ``G``, raised by ``k`` (section 6.6) at the last response
       of a step that growth continues after
   * - ``pass``
     - number of the pass that runs, set to 1 by the first defect and
       raised at every fence. Finds carry ``pass`` and, in the cycle the
       fence opens, ``pass + 1``. Unions and boundary requests carry
       ``pass``.
   * - ``active_count``
     - active clusters, kept from the ``active_delta`` of the responses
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
   * - ``flushing``
     - set when growth ends, cleared once the lanes, the dispatch buffers,
       the collectors and the lane requests are empty

In this document ``s`` numbers the passes, and step ``s`` is the step or
steps that pass ``s`` applies. Defect requests carry pass 0 and the first
pass is pass 1. The last response of step ``s`` is the response to its last
union or boundary request, and it counts only once the overflow flag is
clear and every request of a recovery scan of step ``s`` has answered.
The first defect raises the step count to 1 and the pass to 1, and a
window without a defect keeps ``G`` at 0. Pass 1 takes no vertex from the
boundary FIFO, so its survivors enter the FIFO while the load runs. The
first fence follows the load and needs every defect request accepted.

In the cycle of the last response of step ``s`` the active count and the
``k`` of the next pass are known. When the active count is zero or no
vertex was pushed back in step ``s``, growth ends, ``G`` keeps its value
and ``done`` pulses in the next cycle. Otherwise the step count rises by
``k`` in that cycle. Because the end is known only at that response, a
decode runs one pass more than it has steps, and the last pass grows
nothing. No token of that pass has been granted, because the union tail
holds them, so every token of growth has been applied at ``done``.

From the growth end the flush drops the work of the pass that will not run.
Pops, graph queries, tokens and group hand-overs stop, the rings, the
dispatch buffers and the vertex collector are cleared, the pend FIFOs drop
the edge lists still returning from the graph, and the lanes take the
answers of the finds already accepted and drop them. The flush ends once
every lane request is answered and no graph response is out, and
``decode_start`` of the next decode waits for it. The checker asserts
``done_tokens_idle``, ``flush_holds_tokens`` and ``start_datapath_empty``.

The step count is bounded. A cluster that is active in a step contains, at
the start of every earlier step, a cluster that was active in that step,
because a merged cluster is odd only when one of its parts is odd and has
no boundary only when none of its parts has one. Following these clusters
back to a defect ``x``, every edge at their border grows in every step, so
an edge of class 3 or less fills within 8 steps and the chain reaches a
boundary edge within ``8*B`` steps of the first. ``B`` is the largest number
of edges, the boundary edge included, from a vertex to a boundary of its
graph. An X vertex in column ``j`` is at most ``min(j, d-j)`` edges from a
side boundary within its layer, and a Z vertex in row ``i`` at most
``min(i, d-i)``, so ``B = (d-1)/2``. Dead qubits and dead stabilizers only
shorten the chain. Hence ``G <= G_MAX = 4*(d-1)``, which is 64 at
``MAX_DISTANCE`` 17. A pass applies at least one step, so the passes that
grow are at most ``G``. The checker asserts ``passes <= G <= G_MAX``
(``step_within_bound``, ``passes_within_steps``), well below the 256 values
of the pass tag.

6.3 Growth lanes
~~~~~~~~~~~~~~~~

``cq_grow`` runs ``GROW_LANES`` (4) lanes. Each lane has its own root table
port and graph query port and sends at most one edge token per cycle to the
support table. The boundary FIFO hands out up to four vertices per cycle.
Every popped group is sorted, so lane 0 takes the lowest address, and a
group is handed over only when every lane it needs can take its vertex.

The buffers of a lane and of the two collectors are listed below with the
credit that keeps each of them from overflowing. The depths are set in
``cq_grow_pkg``.

.. list-table:: Lane and collector buffers
   :header-rows: 1
   :widths: 30 8 62

   * - Buffer
     - Depth
     - Room reserved by
   * - vertex ring (``GROW_RING_DEPTH``)
     - 16
     - A pop or a defect needs the ring count plus the finds in flight to be
       below 16, so every find answer has a slot. A scan pop needs a ring
       count below 16, and no find is out during the scan.
   * - request FIFO (``GROW_REQUEST_DEPTH``)
     - 8
     - Its own room, at a defect, a pop or a link. Growth therefore never has
       more than 32 requests in the root table.
   * - graph response FIFO
     - 4
     - A query needs the queries in flight plus the entries to be below 4.
   * - collector group FIFO (``GROW_COLLECT_DEPTH``)
     - 16
     - Room for one more group, at every hand-over
   * - collector result FIFO, one per lane (``GROW_COLLECT_DEPTH``)
     - 16
     - Fewer than 16 groups that name the lane and have not left, at every
       hand-over that names it

The defect load deals defects to the lanes in turn. A lane takes a defect
when its request register is free or empties in that cycle, its request
FIFO has room, its ring credit allows one more vertex, and the vertex
collector has room for a group and credit in that lane. The defect then
enters the ring and the request register in the same cycle. The defects of
one round of the lanes form one collector group, closed at lane 3 or in the
first cycle without a defect. The room of a round is checked at each of its
defects and the group is pushed at the close. No other group can take that
room in between, because only one round is open, no group is dispatched
during the load and the first fence needs the rings empty.

Fusion events leave the fusion store while the pass that made them still
runs, in store order and up to four per cycle. In pass 1 a union may not
name a vertex whose defect request is still to come or to be accepted, so
an event leaves only once both ends of its edge (the vertex alone for a
boundary event) are below the release floor. The floor is the lowest
address that may still be loaded: the lowest defect held in a lane request
register, else the last defect loaded plus one, and no bound once the load
has ended. A defect that has not been accepted is either still on the
defect stream, above the last defect loaded, or in its request register,
because it enters the ring only together with its request. The floor
therefore holds for a ring of any depth. It is registered, which is safe
because it only rises within a decode. The checker asserts
``link_after_its_defects``. An event group that finds the store and the
linking buffer empty goes straight to the linking buffer, under the same
floor. A lane serves a link before a popped vertex, because a held link
lets the store fill while a held vertex only delays a find that the lane
ring covers. The union and boundary requests of a step therefore commit in
store order. The fusion store takes the events of one cycle together, in
lane order, or drops them together and flags the pass for the recovery
scan.

Collectors put the survivors of each group and the joined members of each
event group back into that order before they re-enter the boundary FIFO. A
collector pairs each group with the next result of every lane the group
names, so a group is handed over only while its collector has room for one
more group as well as credit in each of its lanes. Groups of one lane each
could otherwise fill the group FIFO of 16 while every lane still has
credit. Every group that names a lane and has not left is in the group
FIFO, so while both FIFOs have the same depth the room of the group FIFO
alone keeps the result FIFOs from overflowing. Every vertex in a ring or
out as a find belongs to a group of the vertex collector that has not
left, or to the open load round. With a ring as deep as the collector, the
collector credit is the one that binds, and the ring credit guards a ring
that is shallower. The checker asserts
``ring_credit_kept`` and ``ring_within_collector`` (outside the flush,
which clears the collector before the finds it drops have answered).

No wait among these buffers is circular. A collector head waits only for
the oldest result of each lane it names, and every result has a reserved
slot. A collector sends its head on with room in the boundary FIFO, which
holds every vertex at most once, and survivors also wait for the end of
the step tail. The tail needs the link responses and the join collector,
which held survivors do not block. Links go to the lanes ahead of popped
vertices, and finds answer into reserved ring slots and so free their
request FIFO entries while tokens are held.

6.4 Growth fence
~~~~~~~~~~~~~~~~

Pass ``s+1`` begins at the fence of step ``s``. Pass 1 has no fence of
its own, because every defect starts as an active singleton and needs no
find, and the fence of step 1 follows the load. The fence opens in the
first cycle in which all of the conditions below hold:

- pass ``s`` has taken its last vertex,
- no token or result of pass ``s`` remains in a lane, the support table or
  a collector,
- the fusion store and the linking buffer are empty,
- no lane holds a link in its request register,
- the overflow flag is clear.

While the overflow flag is set, pass ``s+1`` pops nothing, so the recovery
scan of section 6.7 finds every vertex of its range in the boundary FIFO
or the dispatch buffers (``no_handover_in_overflow``).

The fence waits for the acceptance of the last union of step ``s`` and not
for its commit, because the table commits in acceptance order, so every
find of pass ``s+1`` commits after every union of step ``s``. A find of pass
``s+1`` is walked by a walker, which takes the commit writes of the union
tail in place of its reads, and its side follows the write slots from its
hand-off (section 7.3). Before the fence, pass ``s+1`` may pop into the
popped and sorted buffers (three groups), so that its first group is handed
to the lanes in the cycle the fence opens.

Pass ``s+1`` takes every vertex pushed back in step ``s``. Survivors and
joined vertices of step ``s`` enter the boundary FIFO in the order they
leave their collectors, survivors first within a cycle. A survivor of pass
``s+1`` waits in the vertex collector until the last response of step ``s``
has returned and its joined vertex has been pushed, so the vertices of step
``s`` stay ahead of those of step ``s+1``. The take limit of pass ``s+1``
counts the pushes of step ``s`` and is final with the last response of step
``s``. Pass ``s+1`` runs ahead of the last response of step ``s``, but no
token of it is granted before that response, so each token sees the step
count of its own step.

The requests carry their pass as follows. A vertex taken by pass ``s`` is
handed to a lane either in pass ``s`` or, when it was popped ahead of the
fence, in the cycle the fence opens, and the find takes ``s`` in both cases.
Because the fence of step ``s`` opens only when no token, result, event or
link of step ``s`` remains, events of one step only are in flight at any
time, and a union or boundary request takes the pass register of
``cq_grow`` when a lane loads it. ``cq_grow_check`` follows every popped
group to the finds of its vertices and counts the fusion events in flight,
and asserts ``find_carries_its_pass``, ``link_carries_its_pass``,
``events_of_one_pass`` and ``pass_takes_its_vertices`` (pops per pass equal
to the vertices queued for it). Events are followed by a count only
(known issue 20).

The shortest path from the grant of the last token of pass ``s`` in cycle
``T`` to the first token of pass ``s+1`` follows from the latencies of the
RTL and is listed below.

.. list-table:: Step restart chain, shortest path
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

Every link that the first finds follow adds 4 cycles. The first find of
pass ``s+1`` also commits only after the union tail of step ``s``, which
commits one per cycle, and a find behind a union at the head of the table
waits until that union commits. The last step of a decode ends about 8
cycles after its pass, when the response to its last union returns, and
``done`` follows in the next cycle.

Pass 1 has no restart chain. Its first token comes about six cycles after
the first defect is taken (ring push, query register, decoding graph, edge
list, token), and its tokens run beside the load.

6.5 Pass tags
~~~~~~~~~~~~~

Finds of a pass and unions of its own step meet in the root table. A
vertex popped late in step ``s`` can walk to a root that a union of step
``s`` has already changed, while its growth must follow the activity of its
cluster at the start of the step. Every table word therefore holds the
fields below outside the root and child payload.

.. list-table:: Pass fields of the root table word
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

Wherever a rule below compares a tag with "its pass", it is the pass
carried by the request, and the table holds no pass count of its own. The
commit stage, the walkers and the finished sides apply the rules, and peel
finds ignore the tags. A commit needs one compare of ``pass_tag`` with the
request pass and a one-bit multiplexer. A walker compares the tag of every
word as it arrives from the bank or the write slots, beside the generation
compare, and a finished side compares the tag of a write slot that names
its vertex. The one-bit result is kept with the end of the walk
(``pass_match``). The commit stage therefore compares tags only on the write
slots it forwards, and the walker assignment compares none.

.. list-table:: Pass tag rules
   :header-rows: 1
   :widths: 32 68

   * - Event
     - Rule
   * - union or boundary request of step ``s`` that changes root ``r``
     - When ``r`` is not yet tagged ``s``, ``start_active`` takes the
       activity of ``r`` before the request and ``pass_tag`` takes ``s``.
       The request then takes effect.
   * - union of step ``s`` that links root ``r`` under root ``R``
     - Both words of the commit are tagged ``s``. Each keeps the
       ``start_active`` that the rule above gives it, the activity of its
       own cluster at the start of step ``s``.
   * - non-member ``b`` joining in step ``s``
     - Tagged ``s`` with ``start_active`` 0, as ``b`` is in no pass of step
       ``s``.
   * - defect request
     - Tagged 0 with ``start_active`` 1. Pass 1 sends no find, so no find
       carries pass 1 (``pass_one_no_find``).
   * - walk of a growth find of pass ``s``
     - Ends at a live root or at the first child word tagged ``s``, whether
       the word comes from its read or from a commit write taken in place of
       a read in flight.
   * - finished side of a growth find of pass ``s``
     - A child word tagged ``s`` written to its end vertex leaves the side
       at that vertex with the ``start_active`` of the word, and does not
       move it to the new parent. A root word written to its end vertex
       replaces its word. The same holds for a find in a commit group that
       takes the writes of the previous commit. A growth find is ready for
       its commit group once it has reached its end.
   * - response of a growth find of pass ``s``
     - ``member``, ``defect`` and ``grow_active``, which is ``start_active``
       of the end word when it is tagged ``s`` and the activity of the root
       otherwise. ``root.root`` names the end vertex, also at a tagged
       child. The other root state fields are undefined at a tagged child,
       and ``cq_grow`` must not use them.
   * - path halving by a request of pass ``s``
     - A halving write that would skip a word tagged ``s`` is dropped. Every
       other halving write keeps the tag and start bit of the word it
       rewrites.

The result equals that of the algorithm for the following reason. Let ``x``
be popped in pass ``s`` and ``r`` be its root at the start of step ``s``.
Unions link roots only, and no request of pass ``s`` writes a halving that
skips a word tagged ``s``. A request of an earlier pass has read every word
of its walk before its own commit, which precedes the first commit of step
``s``, and a request of a later pass walks only after every find of pass
``s`` has answered. Every link from ``x`` up to ``r`` is therefore older
than step ``s``. The first commit of step ``s`` on ``r`` stores the
activity that ``r`` had at the start of the step, and no later commit of
the step overwrites it. A walk or a finished side that meets ``r`` after
that commit stops at ``r``, whether ``r`` is still a root or now a child.
The find of ``x`` therefore reports the activity of its cluster at the
start of step ``s``. Cluster membership, parity, boundary flag, anchor and
lowest layer after each step are defined on sets, so they do not depend on
the order of the unions. The vertex that stays root and the shape of the
trees depend on the halving writes and, after an overflow, on the union
order, and no record depends on either.

A union of two odd clusters in pass ``s`` makes the merged cluster even
while some of its vertices are still to be popped. It tags both words of
its commit with ``s``, each with ``start_active`` 1, and answers
``active_delta`` -2. Later finds of pass ``s`` stop at the first of the two
words they meet and report active, so every vertex of the cluster grows in
step ``s``, and the finds of pass ``s+1`` pass the tags and report the
cluster inactive.

The finds of the pass that does not run can still walk when ``done``
pulses, beside the first finds of the peel. They carry the number of that
pass, which no word holds, so they only halve paths to the roots that the
peel reads, and the peel ignores tags. Their answers are dropped.

6.6 Collapsed steps
~~~~~~~~~~~~~~~~~~~

When every non-full edge of every active cluster needs at least ``k`` more
steps to fill, one pass applies ``k`` steps. The step count rises by ``k``
at the start of the pass, and every token of an active vertex adds ``k``
half-steps to its edge, with support saturating at full. ``G`` and
``edge_if.steps`` therefore count steps, not passes. No edge fills in the
first ``k-1`` of these steps, so no union and no change of activity happens
in them, and the ``k`` steps grow the same edges from the same ends as
``k`` single steps. The full edges, fusions and boundary flags after the
pass and ``G`` are those of single steps. The reference model keeps the
single steps of Decoding Algorithm section 3.2, and the records are
identical.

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

A pass starts for ``cq_grow_collapse`` (``pass_begin``) with the step rise,
in the cycle of the last union or boundary response of the step before, and
not at the fence. The decision for pass ``s+1`` is therefore taken only once
every fusion of step ``s`` has answered, and no collapse can span a step
whose unions are still leaving the store. The tokens of pass ``s+1`` are
held until the rise, so each of them grows by the ``k`` of its own pass.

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
       root, and ``need_min`` otherwise. ``cq_grow`` adds ``next_steps`` to
       the step count in the same cycle.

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
     - Each token adds ``k``. With ``2k-1`` or ``2k`` half-steps remaining
       the second token fills it, in step ``k`` as with single steps, and
       only that token records the fusion.
   * - full in the pass
     - ``full_step`` takes the step count after the rise, so the keep rule
       and the recovery scan see every fill of the pass as fresh.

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
     - After every pass start, ``G <= G_MAX`` of section 6.2.
   * - ``passes_within_steps``
     - After every pass start, the passes of the decode are at most ``G``.
   * - ``cover_grow_collapsed_step``
     - Cover point, hit when ``edge_if.steps`` rises by more than one.

6.7 Recovery scan
~~~~~~~~~~~~~~~~~

On a fusion store overflow the fence stays closed, and the rules below
apply.

.. list-table:: Overflow rules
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
       from every lane, because a scan event cannot be dropped and is pushed
       four cycles after its token.
   * - overflow flag
     - Cleared when the last token of the scan has left the support table.
   * - step count
     - Rises only with the last response of step ``s``, so every scan token
       compares ``full_step`` with the count of step ``s``.

A joined vertex in the scan range records again every edge of it that filled
in step ``s``. That is more than the edge that joined it when two clusters
grew into it in the same step. A repeated union finds both operands in one
cluster and changes nothing. In a collapsed pass the scan records the edges
whose ``full_step`` equals the step count after the rise, and the next pass
starts with ``k = 1`` when any response of the step reported an active root.

6.8 Support table
~~~~~~~~~~~~~~~~~

The support table holds, per edge of the window, the support in half-steps,
the full bit, ``full_step`` and a generation tag (section 4.2). Its banks
and strides are given in section 4.3. Every bank is a read-modify-write
pipeline that forwards its last three writes to a read of the same word, so
one grant per bank and cycle is safe. Lanes that meet on one bank are served
in the order given by the internal ordering rules of Decoding Algorithm
section 3.4, and a held token stays unchanged until it is granted.

A word is valid for a decode only when its 9-bit generation tag equals the
generation of the decode. Between decodes the scrub rewrites stale words
with the parallel walk of the sweep, one word of all 16 banks per cycle, one
lap per 1,229 idle cycles at ``MAX_DISTANCE`` 17, and a decode start waits
for the lap when it is due. The scrub pauses while tokens can reach the
table.

6.9 Dispatch and decode start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cq_grow`` clears the root table and advances the support generation as
soon as the peel of the previous decode is done, while no window is yet
dispatched, and then waits for the geometry. The first defect is taken in
the cycle after the geometry arrives. The idle and start states are listed
below.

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
       the generation advances once the root table can advance its
       generation (``start_ready``), the scrub pipeline is empty and the
       flush of the last decode has ended.
       ``req_ready`` is high until that cycle.
     - ``ST_READY``, or ``ST_LOAD`` with the geometry when a defect beat is
       already offered
   * - ``ST_READY``
     - The scrub runs. The geometry is taken from the first defect beat.
     - ``ST_LOAD``

After reset, ``cq_grow`` goes from the support table sweep straight to
``ST_START``, because no decode is owed a peel. The peel ``done`` reaches
``cq_grow`` on ``cq_edge_if`` (section 3.6). The checker asserts that
``decode_start`` comes only after the peel ``done`` of the last decode
(``start_after_peel``).

A decode keeps the bank index and geometry it was dispatched with. An
activation accepted during a decode changes only the rounds from that round
on, and the old epoch ends with an epoch closure. The last record of the old
epoch needs every layer of that closure to be final, which needs every tree
of the closure to have ended, so the bank lock holds while the engine reads
that bank.

7 Root Table
------------

7.1 Banks and generations
~~~~~~~~~~~~~~~~~~~~~~~~~

``cq_uf`` keeps one word per vertex of the window in eight banks (section
4.3). A root word holds the cluster state and a child word its parent
(section 4.2). Per-decode validity comes from 6-bit generation tags, which
``decode_start`` advances, and a background scrubber clears stale tags in
idle bank cycles. The generation may advance only while the last completed
scrub pass started fewer than 63 generations ago. ``start_ready`` is low
while it may not, and ``cq_grow`` holds ``decode_start`` until it rises.
Otherwise the defects of the decode would wait in the growth lanes with the
ports closed until the running scrub pass ends, which happens when short
windows follow each other. The checker asserts ``start_advances_generation``.
The sweep after reset writes one word of every bank per cycle, so
``init_done`` rises 613 cycles after reset at ``MAX_DISTANCE`` 17 (612 words
per bank) and 16 cycles after reset at 5 (15 words).

7.2 Request table and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Accepted requests enter a request table of ``UF_ENTRIES`` entries, 32 at
``MAX_DISTANCE`` 17 and 16 in the reduced build. The requests of one cycle
take consecutive entries. The table size must be a power of two, because
the head and tail wrap at ``UF_ENTRIES``. The operands of each entry, ``a``
always and ``b`` for a union, are walked to their roots with path halving
by walkers of a pool apart from the table (section 7.3), and the entries
commit in table order.

Defect, union and boundary requests commit one per cycle at the head of the
table, as the commit stage is the only writer of roots and new members. A
find at the head commits together with the finds behind it, up to one per
port, as long as each of them has reached its end, because a group of finds
writes nothing. ``cq_grow`` sends defects while loading and mixes the finds
of a pass with the unions and boundary requests of its step (section 6.4),
while the peel port sends finds only. Up to five finds are accepted in one
cycle, and a union at the head holds the finds behind it until it commits,
which the lane rings cover.

The two write slots hold the logical pair of one commit, the root word and,
for a link, the child word. When both words fall in one bank, the bank
writes slot 0 in the cycle after the commit, and the second word moves to
slot 0 in the cycle after that, with no commit in between. Both words are in
the slots in the first of these cycles, so a child word is never seen
without the root word of its parent. Sides, group members and the head take
words from the slots, never from the RAM port.

7.3 Find path and walker assignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
       defect bit of the start vertex, whether the end vertex is still the
       start vertex and whether the word carries the pass of the request.

An assignment cursor marks the first entry that may still have a waiting
side. It is kept as an offset from the head, from 0 to ``UF_ENTRIES``, so
that an empty and a fully assigned table differ and the cursor never falls
behind the head. The entry index of the cursor is kept in a second register
(``assign_entry``), equal to the head plus the offset modulo
``UF_ENTRIES``, so that the window entries are an increment on a register.
Whether a window entry is in the table is decided from the offset and the
request count and never from the entry index, because the index of a full
table wraps back to the head. In every cycle the ``UF_PORTS`` entries from
the cursor that were in the table at the start of the cycle are offered the
free walkers in table order, side ``a`` before side ``b``, and the ``k``-th
side that needs a walker takes the walker of offer rank ``k``. The first
side that gets no walker stops every younger one. A walked side is loaded in
``SIDE_WAIT``, so a request is first offered walkers in the cycle after its
acceptance, which keeps the port ready and the count of accepted requests
out of the assignment logic. The walk of a side starts in the cycle in which
it takes a walker. The assignment gives a walker its start vertex and side
only. The walker reads the pass of its request from the entry of that side,
which is not loaded again until the request has committed. The cursor then
advances over the offered entries whose sides all have a walker, never past
the entries of the table at the start of the cycle, and drops by the number
of entries that commit in the cycle. The next cursor for every advance and
every commit count from 0 to ``UF_PORTS`` is formed from the registers in
parallel, and the commit count and then the advance select one of them.

Entries that commit in a cycle have no waiting side and lie inside the
window, so the cursor passes all of them in the same cycle and never ends
below the new head. The clamp of the offset to zero is kept as a guard, and
the checker asserts that it is never needed.

The free walkers are kept in offer order in the registers listed below,
which hold the pool as the previous cycle left it. No count over the pool
lies on the assignment path.

.. list-table:: Walker offer registers per graph
   :header-rows: 1
   :widths: 20 24 56

   * - Register
     - Width (``MAX_DISTANCE`` 17 / 5)
     - Meaning
   * - ``free_offered``
     - ``UF_POOL`` (24 / 8)
     - Walker offered or joining in the previous cycle and not started
   * - ``free_rank``
     - ``UF_POOL_W`` per walker (5 / 3)
     - Offer rank of an offered walker
   * - ``free_total``
     - ``UF_POOL_W`` + 1 (6 / 4)
     - Number of offered walkers
   * - ``joined_valid``
     - ``UF_HANDOFFS`` (4)
     - An end left the hand-off port in the previous cycle
   * - ``joined_walker``
     - ``UF_POOL_W`` per port (5 / 3)
     - Walker whose end left the port
   * - ``assign_entry``
     - ``UF_ENTRY_W`` (5 / 4)
     - Entry index of the cursor

A walker is idle from exactly the cycle after its end leaves its hand-off
port and becomes idle in no other way. A walker that takes a commit write in
place of a read in flight still ends on the return of that read. Each port
carries at most one end per cycle, so at most ``UF_HANDOFFS`` walkers go
idle in one cycle. The port registers hold the walker of every end, and in
its first idle cycle the walker is a joining walker. Joining walkers are
offered after the offered ones and ranked by port, so a joining walker has
the offer rank ``free_total`` plus the number of valid ports below its own.
A walker is never offered or started in its hand-off cycle. The number of
walkers offered in a cycle equals the number of idle walkers.

The walkers that are not taken keep their order for the next cycle. The
rank of an offered walker drops by the number of window sides that need a
walker, which never exceeds the rank of a walker left on offer. A joining
walker that is not taken enters ``free_offered`` at its offer rank less the
same number, and ``free_total`` becomes the offered total less that number,
or zero. These registers take the reset of the walker states. At reset
``free_offered`` is all ones, ``free_rank`` is the walker index,
``free_total`` is ``UF_POOL`` and no port holds an end.

The timing of a lone find on a root of an idle table, accepted in cycle
``A``, is listed below. Every link adds 4 cycles between the first read and
the end of the walk, so a lone find answers in ``7 + 4*L`` cycles for ``L``
links.

.. list-table:: Lone find on an idle table
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Step
   * - ``A``
     - The request is accepted, written to its entry and side ``a`` is
       loaded in ``SIDE_WAIT``.
   * - ``A+1``
     - Side ``a`` takes the free walker of offer rank 0, which requests its
       first read.
   * - ``A+5``
     - The word returns, it is a live root, and the end is handed to the
       side.
   * - ``A+6``
     - The side is ``SIDE_DONE`` and the find commits at the head.
   * - ``A+7``
     - The response is valid on the port.

The start vertex of side ``a`` is the hint of a hinted request and ``a``
otherwise, and the assignment takes it from the entry, so a hinted find on
a live root answers in 7 cycles on an idle table and 4 more for every link
above the hint. A walker reads the word of its cursor, halves the path, and
takes a commit write to its cursor in place of a read still in flight. Its walk ends on the
return of its last read, when the word is a live root or the operand is not
a member. A growth find also ends on a child tagged with its pass, and the
pass tag rules of section 6.5 apply to every walker and finished side. The
end is handed to the side in that cycle, merged with the write slots of the
same cycle, and the side is ``SIDE_DONE`` from the next cycle. The walker is
free from the next cycle as well, after the last read of its walk has
returned, so no read of a finished walk can reach a new owner. A walker
never waits for the commit of its request.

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
union that follows another union on the same root. The compare costs two
vertex compares per side.

Every find is walked by a walker, and no read is issued from the port in
the acceptance cycle. Such a read would have no walker while in flight, so
it would miss a commit that lands on its word before the hand-off, and at a
fence a find of pass ``s+1`` would report a cluster active after the union
of step ``s`` that made it even.

7.4 Serialization
~~~~~~~~~~~~~~~~~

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

7.5 Sizes and walk bounds
~~~~~~~~~~~~~~~~~~~~~~~~~

The sizes and bounds of the table and the pool are listed below.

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
   * - ``UF_HEIGHT``, links
     - 12
     - 6
   * - ``UF_WAIT_BOUND``, cycles
     - 53
     - 29
   * - ``UF_WALK_BOUND``, cycles
     - 65
     - 35

The bounds follow from the height of the trees. Union by size at least
doubles the cluster below the cursor with every link, so a walk follows at
most ``UF_HEIGHT = floor(log2 VERTEX_MAX)`` links. The oldest walk is never
held by a bank or a hand-off port, so it returns its first word 4 cycles
after its start and takes 4 cycles per link. The oldest waiting side
therefore gets a walker within ``UF_WAIT_BOUND = 4*(UF_HEIGHT+1) + 1``
cycles of becoming the oldest waiting side, one cycle after the oldest walk
ends. The count starts in a cycle in which the side is in ``SIDE_WAIT``, so
the cycle of acceptance is not part of it. Side ``b`` of the head can wait
one cycle per read behind side ``a``, so a walk at the head ends within
``UF_WALK_BOUND = 5*(UF_HEIGHT+1)`` cycles of its start, or of the cycle
its request reached the head when that is later. ``cq_uf_pool_check``
asserts both bounds (``wait_bounded``, ``head_walk_bounded``), and
``cq_uf_check`` asserts that the requests at the head see current table
words (``head_side_current``), the condition under which acyclicity is
proved (known issue 5). A port with requests in flight therefore gets its
next response within ``UF_ENTRIES*(UF_WAIT_BOUND + UF_WALK_BOUND + 4)``
cycles, which allows one cycle each for the hand-off, a replay after the
previous commit, a split commit and the response of every head, and
``cq_uf_check`` asserts it (``answered_in_time``).

The table holds 32 entries because each of the four lanes holds at most
eight requests. The pool of 24 walkers and the table of 32 entries were
chosen against smaller sizings, which lengthened the decode in every
condition of ``make profile`` (known issue 4).

8 Peeling
---------

8.1 Trees
~~~~~~~~~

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
the vertex count of the finished tree (``cq_peel_check``, known issue 11).

A defect starts a tree when its cluster is peeled, has no tree in flight
and was not visited. Defects are checked one per cycle in stream order. A
tree that starts marks every defect of its cluster that is still being
checked, so a cluster is started once. The toggle words are written from a
combining register as the reverse pass moves down the visit list, and a
valid bit per word, cleared in one cycle at the end of each tree, stands in
for clearing the words.

The visited marks carry an 8-bit generation tag per vertex. The scrub
writes one word of every mark bank per cycle between decodes, and a tag of
8 bits leaves 127 decodes for each lap. The first lap after reset takes
1,224 cycles at ``MAX_DISTANCE`` 17 and ends before the support table
sweep, so the first decode waits for no sweep but that one.

8.2 Release during peeling
~~~~~~~~~~~~~~~~~~~~~~~~~~

Commit layers are released as they become final. ``cq_peel_release`` takes
the count of final layers as the smaller of the lowest layer of every tree
in flight and the stream floor less ``R'``, capped at the commit layers.
Once the stream has ended, every check is complete and no tree is in
flight, the count is the number of commit layers. The check of a defect is
complete when it leaves the check queue, after its find has returned. The
stream floor is the layer of the last defect whose check is complete, and 0
before the first. A defect that waits at the head of the check queue for a
free tree slot has not completed its check. The lowest layer of a tree is
the ``lowest_layer`` of its root state, which ``cq_peel_schedule`` stores
in the slot when the tree starts, and no reach is taken off it. The minimum
over the slots is registered, so it is one cycle old.

``R'`` is the largest ``low_defect - lowest_layer`` of any cluster whose
lowest layer lies below the commit layers. ``cq_grow_reach`` keeps it as a
running maximum over the root states of the union and boundary responses of
the lanes, clears it when a decode begins, together with ``G``, and drives
it on ``cq_edge_if`` (``reach``). Each lane marks the responses to its union
and boundary requests from its own request FIFO (``link_done``), the same
mark that the collapse of section 6.6 reads. Find responses are left out,
because a find that ends at a child tagged with its pass names the child in
``root.root`` and carries no other root state. Every root state that a find could report was first returned by the
union or defect request that made it, so no bound is lost. ``R'`` never
exceeds ``R = floor(G/2)``, by the argument of Decoding Algorithm section
4.6. ``low_defect`` is kept by the root table operations as listed below and
is returned in the root state.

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

Trees are peeled in the order their building ended (section 8.1). The count
needs no order among the trees, because it takes the minimum over every tree
in flight.

A released layer can no longer change for the following reason. The record
of round ``j`` changes only by a spatial toggle in layer ``j``, which comes
from a cluster with a vertex in that layer. A finished tree has queued every
toggle ahead of the marker. A tree in flight has its lowest layer above
``j``. A cluster not yet started has its lowest defect at or above the
stream floor, because defects are checked in ascending order and a cluster
starts at its lowest defect, and its lowest layer is at most ``R'`` below
that defect. Clusters that are not peeled toggle nothing. The slot minimum,
which is one cycle old, stays safe, because a tree that starts in a cycle
has its lowest layer at or above its own defect layer less ``R'``, and that
defect layer is the new stream floor. The highest layer of a tree does not
enter the count, because rounds leave in order and a tree in flight holds
every round from its lowest layer up.

For example, a tree with lowest layer 3 ends while a tree with lowest layer
2 is still in flight. The count stays at 2 although the first tree toggled
layer 3, and rises past 2 only when the second tree has queued its last
toggle. When the decode also holds a cluster with its lowest defect in
layer 4 and its lowest layer 1, ``R'`` is at least 3, so the count stays at
1 or below until that tree starts and at most 1 until it ends.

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
   * - ``release_within_pending``
     - ``cq_peel_check``
     - while a defect taken from the stream has not completed its check, no
       marker lies above the stream floor less ``R'``
   * - ``reach_bounded``
     - ``cq_grow_reach_check``
     - ``R' <= floor(G/2)`` in every cycle
   * - ``cover_release_before_last_tree``
     - ``cq_cover_points``
     - a record of the decode in flight is released to ``cq_egress`` while a
       tree of either graph is still in flight

9 Frames and Records
--------------------

``cq_frame`` holds two record buffers (``FRAME_BUFFERS``), each with a
record store of ``LAYER_MAX`` slots of ``RECORD_BEATS`` words and one round
per slot in the round table. A decode fills one buffer with its commit
rounds, slot ``s`` taking commit layer ``s``. A new decode is taken as
soon as a buffer is free, while the older decode may still be peeled by one
graph. Each frame keeps a peel pointer to the buffer of its graph's
window, and the toggles and ``final_layers`` of that graph go to that
buffer. The pointer counts decodes, not buffers, and moves on the ``done``
of its graph after the ``ReleaseDelay`` pipe below, so the last toggles of
a decode have landed and its stale ``final_layers`` has passed before it
moves. A frame takes no toggle while its pointer is on a decode whose
commit rounds have not all arrived. A decode is complete when the ``done``
of both graphs has closed its buffer. A
buffer is freed once its decode is complete and every record of it has been
sent to ``cq_egress``. With two buffers a graph that runs two windows ahead
can peel only once the records of the oldest window have been sent and its
buffer is free, and its growth runs meanwhile. The fill is then at most two
decodes past the slower pointer.

The round table holds the ``cq_round_t`` of every slot, slot ``s`` of
buffer ``b`` at word ``b*LAYER_MAX + s``. A commit round is written from a
register in the cycle after its handshake. A fetch cursor reads the
committed rounds in header order, one per cycle, into a four-entry round
queue, which they reach ``SRAM_LATENCY + 1`` cycles after the request is
decided. The head register is loaded from the queue when the round is
released, so a release normally finds its round already queued (known
issue 16). The distance, bank, record length and logical flips of each slot
stay in flops, because the toggle pipeline reads them at any slot.

Toggles of the two graphs are taken one per cycle, alternating when both
are offered, and pass three stages, listed below.

.. list-table:: Toggle pipeline of cq_frame
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - A
     - the accepted toggle, its frame, slot, qubit row and column
   * - B
     - dense index ``q = r*d + c``, ``d*d`` and the fixed index
       ``r*MAX_DISTANCE + c``
   * - C
     - word address and bit offset in the record store, cut bit of the bank
       of the slot

A toggle flips its record bit in the record store and, when the qubit is on
the logical cut of its frame, the logical flip of its slot. The flips of a
slot are cleared when the slot takes its commit round. A toggle reaches the
store and the logical flip three cycles after its handshake, so the
``final_layers`` of both peels are delayed by ``ReleaseDelay`` (6) cycles
before they release a record. Both counts of a buffer are cleared when it
takes its first commit round. The count of a graph for a buffer stays 0
before its peel pointer reaches the buffer, follows the delayed
``final_layers`` and keeps its highest value while the pointer is there,
and takes the whole buffer once the delayed ``done`` of its graph has
closed it. The release limit of a buffer is the smaller of the two
counts.

The peel pointers, the release counts and the life cycle of the buffers
are placed in ``cq_frame_release``. A pointer holds a decode number of two
bits, and its buffer is the low bit. From the ``done`` of a graph until
its pointer moves, the frame also holds the toggles of that graph, because
they already belong to the next decode. The checks of ``cq_frame_check``
on the pointers and the release are listed below.

.. list-table:: Peel pointer and release checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - ``pointer_behind_fill``
     - a pointer is at most ``FRAME_BUFFERS`` decodes behind the decode
       being filled and never passes it
   * - ``pointer_moves_on_filled``
     - a delayed ``done`` comes only while the pointer is on a filled decode
   * - ``peel_after_commit``
     - no toggle, ``done`` or nonzero ``final_layers`` while the pointer is
       on a decode whose commit rounds have not all arrived
   * - ``toggle_to_pointer``
     - a toggle is taken only for the filled buffer of its pointer
   * - ``toggle_buffer_carried``
     - the toggle reaches stage C with the buffer of its pointer
   * - ``toggle_to_open_buffer``
     - a toggle at stage C goes to an active, filled and incomplete buffer
   * - ``release_within_count``
     - the release limit of a buffer never exceeds the count of either frame
   * - ``head_within_count``
     - a record head is loaded only below the count of both frames
   * - ``release_rises``
     - the release limit never falls while its buffer stays active

``cq_frame_store`` serves the toggles and the beat reads on one port
pipeline. A toggle takes the port ahead of a read, and a beat read waits for
a free cycle. A read clears the word behind it, so a buffer is empty again
when its records have been read. A word written up to three cycles after a
read was issued is not yet in the RAM data, so the newest such write is
forwarded. The sweep after reset shares the write register with the
toggles. Record beats reach a prefetch FIFO of five entries, and the read
credits keep it from overflowing.

``cq_egress`` keeps two headers in a FIFO, so the next header waits while a
record streams and records follow each other without a bubble. It merges
the header into beat 0 and drives the output from an output register with
a skid entry, so its beat ready comes from a flop and not from
``m_axis_tready``. TLAST leaves reset low even while TVALID is low. A record
retires when its last beat is taken, which pulses ``retire`` on
``cq_arm_if`` and ``record_sent`` on ``cq_status_if``. The latency of the
beat in the output register is loaded as the cycle count less the stamp and
then steps with the cycle count, so the latency of a record leaves a flop in
the cycle of its last transfer and no subtraction lies on the path to
``cq_status``.

10 Status
---------

``cq_status`` keeps the sticky error bits, the interrupt enable, the
counters, the backlog and the worst backlog and latency. The error bits are
set by the event pulses of ``cq_status_if`` and cleared by a write of one,
and an event in the cycle of a clearing write keeps its bit set. ``irq`` is
a flop, set while any enabled error bit is set. The register map is given
in Interface Specification section 6.

Input backpressure is kept only as the sticky BACKPRESSURE bit of
``ERR_STATUS``. ``cq_ingress`` pulses ``backpressure`` one cycle after
every cycle out of reset in which ``s_axis_tvalid`` is high and
``s_axis_tready`` low, the first cycle after reset included, and no count
of these cycles is kept.

``BACKLOG``, ``WORST_BACKLOG`` and ``WORST_LATENCY`` show a transfer
exactly four cycles after it (Interface Specification section 6.4). The
acceptance pulse arrives one cycle after the transfer of the last beat and
the record pulse in the cycle of it. ``cq_status`` registers the record
pulse and its latency once and then delays both pulses by the same two
stages, so they act on the registers at the end of the third cycle after
the transfer. The latency is held in a second register for the last stage.
Two registers are enough because records are at least two beats long and
so at least two cycles apart. The stages for a transfer in cycle ``T`` are
listed below.

.. list-table:: Event alignment in cq_status
   :header-rows: 1
   :widths: 12 44 44

   * - Cycle
     - Acceptance
     - Record
   * - ``T``
     - last beat transferred
     - last beat transferred, ``record_sent`` and latency
   * - ``T+1``
     - ``accepted`` pulse
     - ``record_step``, ``record_latency``
   * - ``T+2``
     - ``accepted_pipe[0]``
     - ``record_pipe[0]``, ``latency_held``
   * - ``T+3``
     - ``accepted_aligned``, registers load
     - ``record_aligned``, registers load
   * - ``T+4``
     - first read that sees the transfer
     - first read that sees the transfer

The backlog steps up on an aligned acceptance and down on an aligned
record, and stays when both come in one cycle. ``WORST_BACKLOG`` takes
every new maximum of the backlog, and ``WORST_LATENCY`` every new maximum
of the held latency. ``CNT_ACCEPTED``, ``CNT_RECORDS`` and ``CNT_DROPPED``
count the aligned pulses, so ``BACKLOG`` always equals ``CNT_ACCEPTED`` less
``CNT_RECORDS`` in the same read. ``CNT_DISCARDED`` and the error bits take
their pulses without the delay.

The latency of a record is its sending cycle less the stamp of its window,
the cycle count in the cycle in which the last round of the window was
accepted (section 3.8). This is the last of the ``2w`` rounds of a normal
window, the final round of a final-readout closure and the last round of
the old epoch in an epoch closure. A run descriptor keeps the stamp of its
newest round only, and every slice of the run takes that stamp. Because
every window ends at the newest round of its descriptor (section 5.2),
the stamp of every window is that of its last round, and the latency
follows Interface Specification section 6.4 exactly, also for a window
whose last round is dropped.

``cq_status_check`` asserts that the backlog moves exactly four cycles
after the acceptances and records, that ``WORST_BACKLOG`` changes only to
a new peak of the backlog, and that ``WORST_LATENCY`` changes only four
cycles after a record, to the larger of its old value and the latency of
that record. It also asserts that records are never sent in consecutive
cycles, which the held latency relies on.

11 Reset
--------

Reset is synchronous and active low. Every control register is reset, and
no design state relies on an initial value. RAM contents, FIFO storage and
data registers are not reset. Every RAM whose contents steer control is
swept once after reset, and the sweeps run in parallel. They are listed
below for ``MAX_DISTANCE`` 17.

.. list-table:: Sweeps after reset at MAX_DISTANCE 17
   :header-rows: 1
   :widths: 34 22 44

   * - RAM
     - Sweep
     - Effect
   * - root table, one word of every bank per cycle
     - 612 cycles
     - ``init_done`` 613 cycles after reset
   * - support table, word ``k`` of all 16 banks in cycle ``k``
     - 1,229 cycles
     - ``cq_grow`` ready for its first decode 1,230 cycles after reset
   * - visited marks, first scrub lap
     - 1,224 cycles
     - ends before the support table sweep
   * - record store of ``cq_frame``, one word per cycle
     - 340 cycles
     - ``cq_frame`` takes commit rounds after the sweep

At ``MAX_DISTANCE`` 5 the support table sweep takes 32 cycles and the root
table sweep 15. The 1,230 cycles at full size are less than 13 rounds of 96
cycles, so a stream started in the first cycle after reset finds the
64-round event pool far from full, and no round is lost.

The ready and valid flops of the three handshake outputs are ANDed with
``rst_n`` at the port, as listed below, so no transfer completes at the
clock edge at which reset starts. These gates are the only paths from an
input port to an output port without a register (section 12). The port
behaviour at reset is given in Interface Specification section 9.

.. list-table:: Ports gated with rst_n
   :header-rows: 1
   :widths: 20 20 60

   * - Port
     - Unit
     - Low
   * - ``s_axis_tready``
     - ``cq_ingress``
     - in every cycle of reset and in the first cycle after it, because
       the ready flop is reset and then set from the next counts of the
       descriptor queue (section 3.2)
   * - ``m_axis_tvalid``
     - ``cq_egress``
     - in every cycle of reset, which cuts off a record in flight
   * - ``pready``
     - ``cq_cfg``
     - in every cycle of reset, so an APB transfer cut off there acts
       again after reset

``m_axis_tlast``, ``prdata``, ``pslverr`` and ``irq`` leave flops and are
cleared one cycle after the first clock edge of reset.

12 Timing Structure
-------------------

The block runs at 96 MHz (10.4 ns), 96 cycles per round, in one clock
domain. The structures that keep the long paths short are listed below. No
input port reaches an output port without a flop, except ``rst_n`` through
the gates of section 11.

.. list-table:: Timing structure
   :header-rows: 1
   :widths: 30 70

   * - Place
     - Structure
   * - RAM access
     - Macro inputs are driven from flops, and the read data is registered
       behind the macro (``SRAM_LATENCY`` 2). A deep RAM reads only the
       addressed row, whose enable flop is decoded from the read presented
       a cycle ahead, and picks that row behind the output registers.
   * - APB
     - The address is classified in the setup phase. Every transfer acts in
       its first access cycle and completes with one wait state, and the
       status answer is registered in ``cq_cfg``.
   * - AXI4-Stream input
     - TREADY is decided from the next counts of the descriptor queue, so
       only the gate with ``rst_n`` lies between its flop and the port.
   * - AXI4-Stream output
     - The output register has a skid entry, so no path runs from
       ``m_axis_tready`` into the record pipeline.
   * - bank validation
     - ``cq_cfg_validate`` runs in four stages (``VALIDATE_CYCLES``).
   * - decoding graph
     - Each query port is a pipeline of ``GRAPH_LATENCY`` (2) cycles.
       Position tables are constants evaluated at elaboration.
   * - support table
     - Each bank is a read-modify-write pipeline with forwarding of its
       last three writes, and lookups answer in ``EDGE_LOOKUP_LATENCY``
       (3) cycles.
   * - root table
     - Walker assignment works on the entries present at the start of the
       cycle, so the accepted count of the cycle does not reach it, and a
       walker reads its pass from the entry rather than from the assignment.
   * - frame toggles
     - Three stages, with the products of the dense index in stage B.
   * - reset
     - ``rst_n`` reaches every control register through one net, and its
       paths into registers and macros are cut before placement. Its three
       paths to the gated ports stay timed, bounded by one clock period,
       because the system drives ``rst_n`` from a reset synchronizer flop
       on the same clock.

The timing constraints and their figures are given in the synthesis notes
(``syn/README.rst``) and in Measured Results section 5.
