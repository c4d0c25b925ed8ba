..
   ============================================================================
   algorithm.rst  Decoding graph, growth, peeling and windows
   ============================================================================

Decoding Algorithm
==================

This section fixes the decoding algorithm to the bit. The reference model
and the RTL implement it independently, and every record is a function of
the input stream and the configuration alone.

1 Code Geometry
---------------

1.1 Data qubits and plaquettes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A patch of odd distance ``d`` (3 to ``MAX_DISTANCE``) has ``d*d`` data
qubits at ``(r, c)``, ``0 <= r, c < d``. Two indices are used for a data
qubit. The dense index ``q = r*d + c`` orders the frame bits of a record.
The fixed index ``n = r*MAX_DISTANCE + c`` addresses every per-qubit field
of a configuration bank, so a qubit keeps its bank bits across a change of
distance.

Plaquettes sit on a ``(d+1) x (d+1)`` grid at ``(i, j)``. Plaquette
``(i, j)`` touches the data qubits ``(i-1, j-1)``, ``(i-1, j)``, ``(i, j-1)``
and ``(i, j)`` that exist, called its NW, NE, SW and SE qubits. A plaquette
is of X type when ``i + j`` is even and of Z type otherwise. The plaquettes
that exist are listed below.

.. list-table:: Plaquettes of a distance-d patch
   :header-rows: 1

   * - Type
     - Rows ``i``
     - Columns ``j``
     - Condition
   * - X
     - 0 to ``d``
     - 1 to ``d-1``
     - ``i + j`` even
   * - Z
     - 1 to ``d-1``
     - 0 to ``d``
     - ``i + j`` odd

1.2 Stabilizer index and fixed position
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``h = (d-1)/2`` and ``H = (MAX_DISTANCE-1)/2``, every stabilizer is
named by its row ``i`` and its index ``k`` within the row. Its column and its
fixed position ``p`` follow from the table below. The position keys every
stabilizer-indexed item of the block: packet bits, bank masks, reference,
events, carries and RAM addresses. Each type has
``STAB_MAX = (MAX_DISTANCE**2 - 1)/2`` positions, 144 at ``MAX_DISTANCE``
17. Positions of stabilizers absent at the current distance are ignored on
input and must be zero in masks.

.. list-table:: Stabilizer coordinates
   :header-rows: 1

   * - Graph
     - ``i``
     - ``k``
     - Column ``j``
     - Position ``p``
   * - X
     - 0 to ``d``
     - 0 to ``h-1``
     - ``2k + 2 - (i mod 2)``
     - ``i*H + k``
   * - Z
     - 1 to ``d-1``
     - 0 to ``h``
     - ``2k + 1 - (i mod 2)``
     - ``(i-1)*(H+1) + k``

Each graph has ``S = (d*d - 1)/2`` stabilizers at distance ``d``. A
stabilizer keeps its position across a change of distance whenever its
plaquette exists at both distances.

1.3 Vertices
~~~~~~~~~~~~

A decode works on a window of ``n`` layers (1 to ``2*MAX_DISTANCE``), one
per round. A vertex of a graph is ``(t, i, k)`` in layer ``t``. Its address
is ``a = t*STAB_MAX + p``. Vertices are ordered by address, which equals the
order of ``(t, i, k)``. Every tie-break below uses this order, and "lower"
and "lowest" always refer to it.

A stabilizer can be marked dead in the bank. A dead stabilizer is never a
defect, never joins a cluster, and every edge to it acts as a boundary edge.

2 Edges
-------

2.1 Local edge order
~~~~~~~~~~~~~~~~~~~~

Every vertex has at most six edges, always taken in the fixed local order
below. Neighbours, anchors and the peeling tree are all defined in this
order.

.. list-table:: Local edges of vertex (t, i, k) at plaquette (i, j)
   :header-rows: 1

   * - Index
     - Name
     - Present when
     - Other end
   * - 0
     - NW
     - qubit ``(i-1, j-1)`` exists
     - plaquette ``(i-1, j-1)``
   * - 1
     - NE
     - qubit ``(i-1, j)`` exists
     - plaquette ``(i-1, j+1)``
   * - 2
     - SW
     - qubit ``(i, j-1)`` exists
     - plaquette ``(i+1, j-1)``
   * - 3
     - SE
     - qubit ``(i, j)`` exists
     - plaquette ``(i+1, j+1)``
   * - 4
     - DOWN
     - ``t >= 1``
     - vertex ``(t-1, i, k)``
   * - 5
     - UP
     - ``t <= n-2``, or ``t = n-1`` with an open top
     - vertex ``(t+1, i, k)``, or the time boundary

The other end of a spatial edge is the diagonal plaquette that shares the
qubit. When that plaquette does not exist or is dead, the edge is a
boundary edge. A spatial edge is the same edge seen from both of its ends,
and a time edge likewise.

2.2 Edge identity and weight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A spatial edge is ``(t, r, c)``, named by its layer and its qubit, with
address ``t*QUBIT_MAX + n``. A time edge is ``(t, p)``, joining layer ``t``
to layer ``t+1`` (or to the time boundary when ``t = n-1``), with address
``SPATIAL_EDGES + t*STAB_MAX + p``. ``QUBIT_MAX = MAX_DISTANCE**2`` and
``SPATIAL_EDGES = 2*MAX_DISTANCE*QUBIT_MAX``.

Every edge has a 2-bit weight class ``w`` read from the bank of the decode:
the spatial class of its graph and fixed qubit index for a spatial edge, and
the time class of its graph and position for a time edge. An edge of class
``w`` needs ``2*(w+1)`` half-steps of support to become full.

A spatial edge whose qubit is dead in the bank needs no support. It becomes
full in the first growth step in which it receives any.

2.3 Corrections
~~~~~~~~~~~~~~~

A spatial correction edge ``(t, r, c)`` flips data qubit ``(r, c)`` in round
``t`` of the window. Corrections from the X-stabilizer graph go to the
Z frame, and those from the Z-stabilizer graph go to the X frame. A time
correction edge marks a measurement error and flips no data qubit.

3 Growth
--------

3.1 Clusters
~~~~~~~~~~~~

A defect is a set event bit of a live stabilizer in a layer of the window.
Every defect starts as a cluster of its own. A cluster has a parity (the
number of its defects modulo 2) and a boundary flag. It is active when its
parity is odd and its boundary flag is clear.

3.2 Growth step
~~~~~~~~~~~~~~~

Every edge carries a support count, zero at the start of a decode. One
growth step does the following.

1. Every edge that is not full receives one half-step for each of its
   ends that is a vertex of an active cluster, so an edge grown from both
   ends gains two in one step. Support saturates at full. A dead-qubit edge
   that receives any support becomes full.
2. After all edges of the step have grown, every edge that became full in
   this step is applied. An edge between two vertices joins their clusters,
   and a vertex that belonged to no cluster joins as a member without a
   defect. A boundary edge sets the boundary flag of the cluster of its
   vertex.

Growth repeats the step while any active cluster remains. ``G`` is the
number of steps executed, zero when the window has no defect. Because the
step is defined on sets, cluster membership, full edges and boundary flags
after each step do not depend on the order in which edges or unions are
processed.

3.3 Anchor and lowest layer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The anchor of a cluster that touches a boundary is its lowest vertex that
holds a full boundary edge, together with the first such edge of that vertex
in local edge order. The lowest layer of a cluster is the smallest layer of
any of its vertices. The lowest defect of a cluster is its lowest vertex
that is a defect.

3.4 Internal ordering rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following rules fix the internal schedule of the engine. No record
depends on them, and the reference model need not follow them.

- The boundary FIFO of a graph holds the vertices that still have an edge
  that is not full. It is loaded with the defects in ascending order. A pass
  pops up to four vertices per cycle. The vertices that remain are pushed
  back in pop order, and the vertices that joined a cluster in that step
  follow in the order of their fusion events.
- Vertices popped in the same cycle go to the lanes in ascending address,
  lane 0 taking the lowest, and pop order within that cycle is lane order.
- Support updates that fall on one bank of the support table in the same
  cycle are applied one per cycle, the lowest lane first. A held update is
  retried unchanged in the next cycle.
- A pass may apply ``k`` growth steps at once when no edge can fill in its
  first ``k-1`` steps. Every support update of the pass, one for each edge
  of an active vertex, adds ``k`` half-steps, and support saturates at
  full. An edge grown from both of its ends in one pass receives ``k``
  half-steps from each. Both updates name the one bank that holds the edge,
  so the update of the lower lane, or of the earlier cycle, is applied
  first. The edge becomes full at the update that fills it, and only that
  update records a fusion event. The full edges, fusion events and ``G`` are
  those of ``k`` single steps.
- Fusion events enter the fusion store in the cycle their edge becomes
  full, lanes in ascending order. The events of one cycle are stored
  together or dropped together. After a drop, a recovery scan of the
  remaining vertices records again every edge that became full in the step.
  During the scan, remaining vertices are pushed back ahead of joined
  vertices that wait in the same cycle.
- A union links the root of the smaller cluster under the larger one. On
  equal sizes the lower root stays the root.
- A find halves the path it walks up to its end. A growth find ends at a
  live root or at a child tagged with its pass, a halving write that would
  skip a word tagged with the pass of its request is dropped, and a halving
  write may be dropped on a busy bank.

4 Peeling
---------

4.1 Clusters to peel
~~~~~~~~~~~~~~~~~~~~

A window has ``n`` layers of which the first ``c`` form the commit region
(``c = w`` for a normal window and ``c = n`` for a closure). A cluster is
peeled when its lowest layer is below ``c``. Clusters are started in
ascending order of their lowest defect. Several may be in progress at once
and finish in any order, which changes no record because the corrections
of a cluster depend on that cluster alone.

4.2 Spanning tree
~~~~~~~~~~~~~~~~~

The tree of a cluster that touches a boundary is rooted at its anchor
vertex. The tree of any other cluster is rooted at its lowest defect. The
tree is built breadth first from the root. Vertices are taken from the
visit queue in order, and the edges of each are examined in local edge
order. An edge that is full, is not a boundary edge and leads to a vertex not
yet visited adds that vertex to the visit list with this edge as its tree
edge. The tree is complete when the visit queue is empty, which happens
once every vertex of the cluster has been visited.

4.3 Peeling the tree
~~~~~~~~~~~~~~~~~~~~

Every vertex starts with its defect bit as parity. The vertices are taken
in reverse visit order, the root last. A vertex other than the root whose
parity is one puts its tree edge into the correction and toggles the parity
of its parent. If the root ends with parity one, its cluster touches a
boundary, and the anchor edge is put into the correction.

4.4 Correction routing
~~~~~~~~~~~~~~~~~~~~~~

Each correction edge is routed as listed below. Nothing else leaves the
decode.

.. list-table:: Routing of correction edges
   :header-rows: 1

   * - Edge
     - Window
     - Routed to
   * - spatial ``(t, r, c)``, ``t < c``
     - any
     - frame toggle of round ``t``
   * - spatial ``(t, r, c)``, ``t >= c``
     - normal
     - discarded
   * - time ``(c-1, p)`` inside the window
     - normal
     - carry of position ``p`` into layer 0 of the next window
   * - other time edges inside the window
     - any
     - none (measurement error)
   * - time boundary ``(n-1, p)``
     - normal, or closure with a discarded top
     - discarded
   * - time boundary ``(n-1, p)``
     - epoch closure
     - carry of position ``p`` into the first round of the next epoch

4.5 Cancellation
~~~~~~~~~~~~~~~~

For every vertex of the commit region, its defect bit, the number of its
committed spatial correction edges, its time correction edges inside the
commit region, its carried edges and its time-boundary correction edge add up
to an even number. A time-boundary correction is discarded only in a
final-readout closure whose round was dropped, where the reference is
cleared anyway. The testbench checks this on every window.

4.6 Round release
~~~~~~~~~~~~~~~~~

After ``G`` steps every vertex of a cluster lies at most ``R = floor(G/2)``
layers below its lowest defect, because each layer below the lowest defect
needs a time edge of at least two half-steps grown from above. ``R'`` is a
bound, no larger than ``R``, on the number of layers between the lowest
defect and the lowest layer of every peeled cluster.

Peeling reports the count of final commit layers. The stream floor is the
layer of the last defect whose turn in the stream has ended, either because
it started its cluster or because its cluster needed no start, and it is 0
before the first. The count is the smaller of the lowest layer of every
cluster in progress and the stream floor less ``R'``, and it never exceeds
``c``. A cluster not yet started has its lowest defect at or above the
stream floor, because clusters start at their lowest defect in ascending
order, so none of its vertices lies below the count. A cluster stays in
progress until its last correction is queued ahead of the count, and no
correction of layer ``j`` is queued after the count has passed ``j``. All
commit layers are final when peeling ends. A record is released once its
round is final in both graphs.

5 Windows
---------

5.1 Slices
~~~~~~~~~~

Every accepted round becomes one slice of the ring, in round order, holding
its events (a dropped round gives a slice without events). Slices belong to
the epoch of their round, and a window never holds slices of two epochs.

5.2 Window formation
~~~~~~~~~~~~~~~~~~~~

Let ``s0, s1, ...`` be the slices not yet committed, in order, ``w`` the
window size of the bank of ``s0``, and ``m`` the number of these slices that
belong to the epoch of ``s0``. The first rule that applies forms the next
window.

1. A final-readout slice among the first ``min(m, 2w)`` slices ends a
   closure that commits every slice up to it. Its top is closed, except
   when the final-readout round was dropped; then the top is open and the
   time-boundary corrections are discarded.
2. If ``m >= 2w``, the first ``2w`` slices form a normal window with an
   open top that commits ``w`` slices.
3. If a slice of a later epoch is present, the ``m`` slices form an epoch
   closure with an open top that commits all of them.
4. Otherwise the window waits for more slices.

Normal windows are formed whenever ``2w`` slices of one epoch are present,
even if the next epoch has already begun, so the split of a stream into
windows depends only on the rounds, never on timing.

5.3 Carries
~~~~~~~~~~~

The carries of a normal window flip the events of its layer ``c``, which is
layer 0 of the next window. The carries of an epoch closure flip the events
of the first slice of the next epoch, masked with the activation
reference-valid mask of that epoch's bank. A final-readout closure carries
nothing. Events of dead stabilizers are removed before a decode, after the
carries are applied.

5.4 Records of a window
~~~~~~~~~~~~~~~~~~~~~~~

The committed slices of a window leave as records in round order, one per
round, dropped rounds included. Records of a closure carry the closure flag.
