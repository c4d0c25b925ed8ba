..
   ============================================================================
   interface.rst  Ports, registers, packets, records and rules
   ============================================================================

Chandalar-QEC Interface Specification
=====================================

Chandalar-QEC decodes one rotated surface-code patch from a stream of
stabilizer rounds and returns one commit record per round. It has one clock,
one synchronous active-low reset, an AXI4-Stream input for rounds, an
AXI4-Stream output for records, an APB4 slave for configuration and status,
and a level interrupt. The decoding algorithm is specified in the Decoding
Algorithm section, which this section relies on for geometry and terms.

1 Parameters
------------

The build parameter ``MAX_DISTANCE`` (odd, 5 to 17) sets every size. It is
given to the RTL by the macro ``CQ_MAX_DISTANCE`` and to the top level as
the parameter ``MAX_DISTANCE``, which must match. The derived sizes below
are used throughout.

.. list-table:: Derived sizes
   :header-rows: 1

   * - Name
     - Value
     - At 17
   * - ``H`` (``HALF_MAX``)
     - ``(MAX_DISTANCE-1)/2``
     - 8
   * - ``STAB_MAX``
     - ``(MAX_DISTANCE**2-1)/2``, positions per stabilizer type
     - 144
   * - ``QUBIT_MAX``
     - ``MAX_DISTANCE**2``
     - 289
   * - ``STAB_BEATS``
     - ``ceil(STAB_MAX/64)``
     - 3
   * - ``PACKET_BEATS``
     - ``2*STAB_BEATS``
     - 6
   * - ``POOL_DEPTH``
     - rounds of events held by ingress
     - 64
   * - ``POOL_RESUME``
     - ``POOL_DEPTH/2``, free pool slots that end shedding
     - 32
   * - ``DESC_DEPTH``
     - descriptors in the queue, stored rounds and runs of dropped rounds
     - 80
   * - ``DESC_WORDS``
     - words of the descriptor queue, descriptors and pieces of runs
     - 256

2 Ports
-------

All ports are synchronous to ``clk``. The top level has the ports below.

.. list-table:: Ports of cq_top
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 96 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low, from a flop clocked by ``clk``
   * - ``s_axis_tvalid``
     - in
     - 1
     - round stream valid
   * - ``s_axis_tready``
     - out
     - 1
     - round stream ready
   * - ``s_axis_tdata``
     - in
     - 64
     - round stream data
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a round
   * - ``s_axis_tuser``
     - in
     - 34
     - round number, final-readout flag, erasure-free marker
   * - ``m_axis_tvalid``
     - out
     - 1
     - record stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - record stream ready
   * - ``m_axis_tdata``
     - out
     - 64
     - record stream data
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a record
   * - ``psel``
     - in
     - 1
     - APB select
   * - ``penable``
     - in
     - 1
     - APB enable
   * - ``pwrite``
     - in
     - 1
     - APB write
   * - ``paddr``
     - in
     - 12
     - APB byte address
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - APB write strobes
   * - ``pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error
   * - ``irq``
     - out
     - 1
     - level interrupt, active high

Both streams follow AXI4-Stream. A transfer takes place in a cycle in which
valid and ready are both high. The block never drops ``m_axis_tvalid`` or
changes ``m_axis_tdata`` or ``m_axis_tlast`` while a beat waits for
``m_axis_tready``, except in reset.

No input reaches an output without passing a register, except ``rst_n``,
which gates ``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` (section
9). These three paths are timed as single-cycle paths, so ``rst_n`` must
come from a flop on ``clk``, such as the last flop of a reset
synchronizer.

3 Input Packets
---------------

3.1 Packet layout
~~~~~~~~~~~~~~~~~

One packet carries the raw measurements of one round, in exactly
``PACKET_BEATS`` beats, the last with ``s_axis_tlast`` high. Beats 0 to
``STAB_BEATS-1`` hold the X stabilizers and the following ``STAB_BEATS``
beats the Z stabilizers. Bit ``b`` of beat ``m`` of a group is the
stabilizer at position ``64*m + b`` of that type. The layout does not depend
on the distance. Bits of positions absent at the distance of the round and
bits at or above ``STAB_MAX`` are ignored.

3.2 TUSER
~~~~~~~~~

TUSER is sampled on the first beat of a packet and ignored on the others.

.. list-table:: TUSER fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0
     - ``round``
     - round number
   * - 32
     - ``final``
     - final-readout round, measured from the data-qubit readout
   * - 33
     - ``erasure_free``
     - reserved, ignored

3.3 Flow control
~~~~~~~~~~~~~~~~

``s_axis_tready`` is low in reset, in the first cycle after reset and while
the descriptor queue is full, and high otherwise. The queue is full when it
holds ``DESC_DEPTH`` descriptors or ``DESC_WORDS`` words (section 4.3).
Every cycle in which a beat waits for ``s_axis_tready`` sets the sticky
BACKPRESSURE error (section 8). No count of these cycles is kept.

4 Sequence Rules
----------------

4.1 Acceptance
~~~~~~~~~~~~~~

Every packet is accepted or discarded when its last beat is taken. Round
numbers are compared with serial-number arithmetic: with
``D = (R - L) mod 2**32`` for a round number ``R`` and the last accepted
number ``L``, ``R`` is ahead of ``L`` when ``1 <= D < 2**31`` and at or
behind it otherwise. The rules below are applied in order to each packet.

.. list-table:: Packet outcomes
   :header-rows: 1

   * - Condition
     - Outcome
     - Error bit
   * - length other than ``PACKET_BEATS``
     - discarded
     - MALFORMED
   * - first well-formed packet, while no round has been accepted since
       reset
     - accepted
     - none
   * - ``D`` is 0 or ``D >= 2**31``
     - discarded (repeat or stale)
     - DISCARD
   * - ``D = 1``
     - accepted
     - none
   * - ``2 <= D <= 65`` (up to 64 missing rounds)
     - accepted with the gap flag
     - GAP
   * - ``D > 65`` and ``R`` is one more than the held jump candidate
     - accepted with the gap flag
     - GAP
   * - ``D > 65`` otherwise
     - discarded, ``R`` becomes the jump candidate
     - MALFORMED

The jump candidate is cleared by every packet that does not set it, so only
the packet that immediately follows a discarded jump can confirm it. A
packet discarded for any reason sets the discard flag of the next accepted
round. Only accepted rounds change the sequence state, form events, count
towards the window, or switch the epoch.

4.2 Detection events
~~~~~~~~~~~~~~~~~~~~

The events of a stored round are its raw bits XOR the reference. The
reference is the raw bits of the previous stored round, with the positions
absent at that round's distance cleared. Events at positions absent at the
distance of the current round are zero. It is cleared by
reset and by every final-readout round, stored or dropped.

The first stored round after reset, after a final-readout round, or of a new
epoch is a transition round. Its events are ANDed with a reference-valid
mask of its bank: the preparation mask ``VALID_PREP`` when the reference was
cleared before it, and the activation mask ``VALID_ACT`` otherwise. Its
record carries the transition flag.

4.3 Event pool and holes
~~~~~~~~~~~~~~~~~~~~~~~~

Events of stored rounds wait in a pool of ``POOL_DEPTH`` rounds until the
window takes them. An accepted round is stored unless it is dropped. A
round is dropped when the pool is full, or when ingress is shedding, the
round is not a final-readout round and fewer than ``POOL_RESUME`` slots are
free. A dropped round still gets a slice and a record, with the hole flag
and the OVERRUN error, but no events, and it leaves the reference
unchanged. The next stored round therefore holds every syndrome change
across the hole. A stored round carries the span flag when the accepted
round before it was dropped and was not a final-readout round, so a
final-readout round followed by dropped rounds also gives the span flag to
the next stored round. Whether a round is dropped is decided when its first
beat is taken, so a slot freed during the packet does not save it.

Ingress starts shedding at a dropped round that follows the previous
dropped round by fewer than ``POOL_DEPTH`` stored rounds. It goes on
shedding through the dropped rounds after it and stops at the next stored
round. Reset ends shedding and counts as ``POOL_DEPTH`` stored rounds, so
the first dropped round after reset does not start it. Only accepted
rounds change this state. A persistent overrun therefore drops one long
run while the window frees half of the pool, because windows with many
short holes decode slower than windows with one long hole.

Every accepted round takes a place in the descriptor queue until the window
takes it. A stored round takes a descriptor and a word. Dropped rounds that
follow each other in one epoch, without a flag of their own and without a
final-readout round, may share a run, which takes one descriptor. A run ends
at the last round of every normal window, rounds ``2w-1``, ``3w-1`` and so
on (counted from 0) of a segment that starts after reset, at an activation
and after a final-readout round. The run then goes on in a new piece, and
each piece takes a word but no descriptor. During a long output stall the
dropped rounds therefore fill the ``DESC_WORDS`` words after about
``DESC_WORDS`` windows of ``w`` rounds, and the input then waits (section
3.3).

5 Configuration and Epochs
--------------------------

5.1 Banks
~~~~~~~~~

The block holds two configuration banks. The bank of the current epoch is
the active bank, and the other is the shadow bank. The host writes the
shadow bank through the shadow window and reads the active bank through the
active window. Each bank holds the fields below, where ``X`` and ``Z`` name
the stabilizer graph and ``XFRAME`` and ``ZFRAME`` the frame.

.. list-table:: Bank fields
   :header-rows: 1

   * - Field
     - Entries
     - Bits each
     - Meaning
   * - ``distance``
     - 1
     - 5
     - code distance ``d``
   * - ``window``
     - 1
     - 5
     - window size ``w``, commit and buffer regions of ``w`` rounds
   * - ``spatial_class[X, Z]``
     - ``QUBIT_MAX``
     - 2
     - weight class of the spatial edges of fixed qubit index ``n``
   * - ``time_class[X, Z]``
     - ``STAB_MAX``
     - 2
     - weight class of the time edges of a position
   * - ``dead_stab[X, Z]``
     - ``STAB_MAX``
     - 1
     - dead stabilizers
   * - ``dead_qubit``
     - ``QUBIT_MAX``
     - 1
     - dead data qubits, both graphs
   * - ``cut[XFRAME, ZFRAME]``
     - ``QUBIT_MAX``
     - 1
     - logical cut of each frame
   * - ``valid_act[X, Z]``
     - ``STAB_MAX``
     - 1
     - reference valid in the first stored round of an epoch
   * - ``valid_prep[X, Z]``
     - ``STAB_MAX``
     - 1
     - reference valid in the first stored round after reset or final readout

Reset loads both banks with the default: ``d = w = MAX_DISTANCE``, every
class 0, nothing dead, ``cut[XFRAME]`` on row 0, ``cut[ZFRAME]`` on column 0,
and both reference-valid masks set for every position present at
``MAX_DISTANCE``. Bank 0 is active and the epoch number is 0. Note that a
host that lowers the distance must also clear the mask and cut bits that
fall outside the smaller code, or the bank is rejected with MASK or CUT.

5.2 Arming
~~~~~~~~~~

The host writes the shadow bank and ``ACT_ROUND`` and then sets
``CTRL.ARM``. When that write acts in cycle ``T``, the arm state is
VALIDATING in cycles ``T+1`` to ``T+4`` and, from cycle ``T+5``, PENDING if
the bank is valid or IDLE with a rejection. Validation checks the distance,
the window, the sustained range (section 5.6), the masks and the cuts, in
that order, and the first failure sets the reason code. The reason codes are
listed below.

.. list-table:: Rejection reason codes
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - NONE
     - no rejection since reset
   * - 1
     - DISTANCE
     - distance even, below 3 or above ``MAX_DISTANCE``
   * - 2
     - WINDOW
     - window 0 or above ``MAX_DISTANCE``
   * - 3
     - MASK
     - a dead or reference-valid bit set for a position or qubit absent at
       the distance
   * - 4
     - CUT
     - a cut bit set for a qubit absent at the distance
   * - 5
     - PENDING
     - ``CTRL.ARM`` written while the arm state is not IDLE
   * - 6
     - LATE
     - the last accepted round is at or after ``ACT_ROUND`` (serial
       arithmetic as in section 4.1), never while no round has been
       accepted since reset
   * - 7
     - BUSY
     - the shadow bank still has rounds of an earlier epoch awaiting records
   * - 8
     - SUSTAIN
     - window below ``SUSTAIN_WINDOW_MIN`` of the distance

PENDING and BUSY are decided when ``CTRL.ARM`` is written, and a PENDING
rejection leaves the armed bank as it was. LATE is decided by ingress as
described below. Every rejection sets the REJECT error and the reason in
``ARM_STATUS``. A rejected bank changes nothing else.

5.3 Activation
~~~~~~~~~~~~~~

Ingress compares every first beat with the arm state as it stands in that
cycle. A bank that becomes PENDING on the same clock edge that takes a first
beat is compared from the next first beat on. While PENDING, at each first
beat:

1. If the last accepted round is at or after ``ACT_ROUND`` (serial
   arithmetic as in section 4.1), the arm is rejected as LATE and the
   state returns to IDLE. This never happens while no round has been
   accepted since reset.
2. Otherwise, if the round number of the packet is at or after
   ``ACT_ROUND``, the packet claims the pending bank. If the packet is
   accepted, the epoch switches with it: it becomes the first round of the
   new epoch, the epoch number increments modulo 256, the pending bank
   becomes active, and the ACTIVATION event is set. If the packet is
   discarded, the claim ends and the bank stays PENDING.

The epoch therefore switches only on an accepted round and only between two
rounds. ``EPOCH``, ``ARM_STATUS`` and the active window show an activation
from the cycle after the accepting last beat.

5.4 Disarming
~~~~~~~~~~~~~

``CTRL.DISARM`` returns a VALIDATING or PENDING arm state to IDLE from
the cycle after the write acts. While a
packet holds a claim, a disarm is held (``ARM_STATUS.DISARM_HELD``) until the
packet is accepted, which activates the bank and drops the disarm, or
discarded, which then completes the disarm. In IDLE a disarm does nothing.
Writing ``ARM`` and ``DISARM`` together is an error.

5.5 Bank locks
~~~~~~~~~~~~~~

A bank is locked while it is active, VALIDATING or PENDING, or while any
accepted round of an epoch that used it still awaits its record. A write to
the shadow window while the shadow bank is locked returns PSLVERR and
changes nothing. ``ACT_ROUND`` is locked while the arm state is not IDLE.
Every downstream unit reads configuration through the bank index of the
round it is processing, so a record is decoded entirely under the epoch it
carries.

5.6 Sustained windows
~~~~~~~~~~~~~~~~~~~~~

Validation accepts a window ``w`` at distance ``d`` when
``SUSTAIN_WINDOW_MIN[d] <= w <= MAX_DISTANCE`` and rejects a smaller window
with SUSTAIN. The table ``SUSTAIN_WINDOW_MIN`` in ``cq_pkg``
(``cq_sustain_window_min`` in ``sw/include/cq_regs.h``) holds the values
below.

.. list-table:: Smallest sustained window
   :header-rows: 1

   * - Distance
     - 3
     - 5
     - 7
     - 9
     - 11
     - 13
     - 15
     - 17
   * - ``SUSTAIN_WINDOW_MIN``
     - 3
     - 5
     - 7
     - 9
     - 11
     - 13
     - 15
     - 17

The range is meant to hold the windows at which the whole block, at one
round per 96 cycles and 0.3 % phenomenological noise with random weight
classes, drops no round and keeps every record within one window. The stall
of a record is counted from the acceptance of the last round of its window
(for an epoch closure, of the first round of the next epoch) to its last
beat, less the cycles with ``m_axis_tready`` low. Its bound is ``2w``
rounds of 96 cycles of its epoch, or of the closed epoch for the first
window after a closure when that is longer. The range is measured at the
ports by ``make sustain-sweep``, which runs four banks with random spatial
and time classes for 2,000 rounds at ``w = d`` for every odd ``d`` from 3
to 17, by ``make sustain-top``, which runs four such banks at d = 15 and 17
and four at d = 15 with random spatial classes and every time class 0 for
2,400 rounds, and by ``make sustain-long``, which runs such banks for
10,000 rounds at d = 15 and 17 and for 1,000 rounds at d = 5 on the
reduced build. A window below the distance cannot be armed, so the range
starts at ``w = d``. The window ``w = d`` drops no round in any of these
runs, but with random classes it misses the stall bound in some banks at
d = 5, 7, 15 and 17 (Known Issues section 2). The figures are given in
Measured Results section 2.

6 Register Map
--------------

6.1 Access
~~~~~~~~~~

Registers are 32 bits wide at word-aligned byte addresses. Every transfer,
read or write, takes exactly one wait state. It acts in its first access
cycle, where a write changes the register and a read samples it, and it
completes in the second access cycle with ``pready`` high. ``prdata`` and
``pslverr`` are driven only in that cycle and are zero otherwise, apart from
the first cycle of reset (below), so ``pslverr`` always comes with
``pready``. The cycles of one transfer are listed below.

.. list-table:: APB transfer
   :header-rows: 1

   * - Cycle
     - ``psel``
     - ``penable``
     - ``pready``
     - Action
   * - setup
     - 1
     - 0
     - 0
     - address decoded
   * - first access
     - 1
     - 1
     - 0
     - transfer acts
   * - second access
     - 1
     - 1
     - 1
     - transfer completes with ``prdata`` and ``pslverr``

A transfer held in reset waits with ``pready`` low, acts in the first cycle
after reset and completes in the second. This also holds for a transfer
whose second access cycle falls in the first cycle of reset, because
``pready`` is gated with ``rst_n`` (section 9). In that cycle ``prdata`` and
``pslverr`` can still show its answer, which is valid only with ``pready``.
``pslverr`` is returned, and nothing changes, for an unaligned or unmapped
address, a write to a read-only register or to the active window, a write to
a locked bank or locked ``ACT_ROUND``, and a ``CTRL`` write with both
commands set. Write strobes select the bytes written, also for ``CTRL``,
whose commands are decoded after the strobes are applied, so a ``CTRL``
write without ``pstrb[0]`` does nothing. Reads of write-only bits return
zero, and ``prdata`` is zero for writes and for transfers that return
PSLVERR.

6.2 Registers
~~~~~~~~~~~~~

The registers are listed below. Access types are RO (read only), RW, WO
(write only, reads zero) and W1C (write one to clear).

.. list-table:: Registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43514543
     - block identifier
   * - 0x004
     - ``PARAM``
     - RO
     - see fields
     - [4:0] ``MAX_DISTANCE``, [15:8] ``POOL_DEPTH``, [23:16]
       ``DESC_DEPTH``, [26:24] grow lanes
   * - 0x008
     - ``CTRL``
     - WO
     - 0
     - [0] ``ARM``, [1] ``DISARM``
   * - 0x00C
     - ``ACT_ROUND``
     - RW
     - 0
     - activation round number
   * - 0x010
     - ``ARM_STATUS``
     - RO
     - 0x00000200
     - [1:0] state (0 IDLE, 1 VALIDATING, 2 PENDING), [2] ``DISARM_HELD``,
       [3] claim in progress, from the cycle of the claiming first beat
       through the cycle of an accepting last beat, and clear from the
       cycle of a discarding last beat, [7:4] last rejection reason,
       [8] active bank, [9] bank 0 locked, [10] bank 1 locked
   * - 0x014
     - ``EPOCH``
     - RO
     - 0
     - [7:0] epoch number, [8] active bank
   * - 0x020
     - ``ERR_STATUS``
     - W1C
     - 0
     - [0] OVERRUN, [1] GAP, [2] DISCARD, [3] MALFORMED, [4] REJECT,
       [5] BACKPRESSURE, [6] ACTIVATION
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [6:0] enable per ``ERR_STATUS`` bit
   * - 0x030
     - ``CNT_ACCEPTED``
     - RO
     - 0
     - accepted rounds, dropped rounds included
   * - 0x034
     - ``CNT_RECORDS``
     - RO
     - 0
     - records sent
   * - 0x038
     - ``CNT_DROPPED``
     - RO
     - 0
     - dropped rounds
   * - 0x03C
     - ``CNT_DISCARDED``
     - RO
     - 0
     - discarded packets
   * - 0x040
     - ``WORST_BACKLOG``
     - RO
     - 0
     - largest number of accepted rounds awaiting records
   * - 0x044
     - ``WORST_LATENCY``
     - RO
     - 0
     - largest commit latency in cycles
   * - 0x048
     - ``BACKLOG``
     - RO
     - 0
     - accepted rounds awaiting records now
   * - 0x400
     - shadow window
     - RW
     - default
     - shadow bank, layout below
   * - 0x800
     - active window
     - RO
     - default
     - active bank, layout below

``ARM_STATUS`` reads 0x00000200 after reset, because bank 0 is active and
therefore locked. Counters wrap at ``2**32``. Bits that no field names, in
a register or in the geometry word of a bank, read zero and ignore writes.
Backlog and commit latency are defined in section 6.4.

6.3 Bank layout
~~~~~~~~~~~~~~~

Offsets are relative to the window base. Arrays are packed from bit 0 of
the first word up, 16 entries a word for 2-bit fields and 32 for 1-bit
fields. Entry ``e`` of a 1-bit array is bit ``e mod 32`` of word
``e / 32``. Words past the end of an array and offsets between the arrays are
unmapped. Bits past the last entry in the last word read zero and ignore
writes.

.. list-table:: Bank window layout
   :header-rows: 1

   * - Offset
     - Field
     - Words at 17
   * - 0x000
     - [4:0] ``distance``, [12:8] ``window``
     - 1
   * - 0x040
     - ``spatial_class[X]``
     - 19
   * - 0x0C0
     - ``spatial_class[Z]``
     - 19
   * - 0x140
     - ``time_class[X]``
     - 9
   * - 0x180
     - ``time_class[Z]``
     - 9
   * - 0x1C0
     - ``dead_stab[X]``
     - 5
   * - 0x1E0
     - ``dead_stab[Z]``
     - 5
   * - 0x200
     - ``dead_qubit``
     - 10
   * - 0x240
     - ``cut[XFRAME]``
     - 10
   * - 0x280
     - ``cut[ZFRAME]``
     - 10
   * - 0x2C0
     - ``valid_act[X]``
     - 5
   * - 0x2E0
     - ``valid_act[Z]``
     - 5
   * - 0x300
     - ``valid_prep[X]``
     - 5
   * - 0x320
     - ``valid_prep[Z]``
     - 5

The C header ``sw/include/cq_regs.h`` gives these addresses and fields.

6.4 Backlog and latency
~~~~~~~~~~~~~~~~~~~~~~~

``BACKLOG``, ``WORST_BACKLOG`` and ``WORST_LATENCY`` are defined on the
cycles of stream transfers. A round is accepted in the cycle in which the
last beat of its packet is transferred (``s_axis_tvalid``,
``s_axis_tready`` and ``s_axis_tlast`` high), when the rules of section 4.1
accept the packet. Dropped rounds are accepted rounds, and discarded
packets are not. A record is sent in the cycle in which its last beat is
transferred (``m_axis_tvalid``, ``m_axis_tready`` and ``m_axis_tlast``
high).

The backlog after a cycle is the number of rounds accepted up to and
including that cycle less the number of records sent up to and including
it, both counted from the end of the last reset. A round accepted and a
record sent in the same cycle therefore leave the backlog unchanged, with
no peak between them.

The window of a record is the window that commits its round (Decoding
Algorithm, section 5.2), and the last round of that window is its top
layer. This is the last of the ``2w`` rounds of a normal window, the
final-readout round of a final-readout closure and the last round of the
old epoch in an epoch closure. The commit latency of a record is the number
of the cycle in which it is sent less the number of the cycle in which the
last round of its window was accepted, and no constant is added. A record
sent in cycle 1,300 whose window ended with a round accepted in cycle 1,000
has a latency of 300. A dropped last round counts from the transfer of its
last beat like any other round.

A read acts in its first access cycle (section 6.1). The value returned by
a read that acts in cycle ``R`` is listed below.

.. list-table:: Backlog and latency registers
   :header-rows: 1

   * - Register
     - Value read in cycle ``R``
   * - ``BACKLOG``
     - the backlog after cycle ``R-4``
   * - ``WORST_BACKLOG``
     - the largest backlog after any cycle from the end of the last reset
       to cycle ``R-4``
   * - ``WORST_LATENCY``
     - the largest commit latency of the records sent from the end of the
       last reset to cycle ``R-4``

A transfer in cycle ``T`` is therefore seen by every read that acts in
cycle ``T+4`` or later and by none that acts earlier. Reset clears the
three registers, and each reads zero until a transfer reaches it. Four
cycles is the bound of section 8, so every event can be brought to the
three registers with the same delay. Note that the records of an epoch
closure count the wait for the first round of the next epoch, because the
closure is formed only when that round is accepted.

7 Records
---------

7.1 Format
~~~~~~~~~~

Every accepted round yields exactly one record, in round order. A record is
a little-endian bit string of ``ceil((50 + 2*d*d)/64)`` beats (10 at
``d = 17``), bit ``x`` in bit ``x mod 64`` of beat ``x / 64``, where ``d`` is
the distance of the round. TLAST marks the last beat. The fields are listed
below.

.. list-table:: Record fields
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - round number
   * - 39:32
     - epoch number
   * - 47:40
     - status byte
   * - 48
     - logical X flip, parity of the X frame over ``cut[XFRAME]``
   * - 49
     - logical Z flip, parity of the Z frame over ``cut[ZFRAME]``
   * - ``50 + q``
     - X frame, qubit of dense index ``q = r*d + c``
   * - ``50 + d*d + q``
     - Z frame, qubit of dense index ``q``
   * - above
     - zero up to the end of the last beat

7.2 Status byte
~~~~~~~~~~~~~~~

The status byte flags the conditions below.

.. list-table:: Status byte
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - GAP
     - the round was accepted with the gap flag
   * - 1
     - DISCARD
     - a packet was discarded since the previous accepted round
   * - 2
     - HOLE
     - the round was dropped and has no events of its own
   * - 3
     - SPAN
     - the round is stored, and the accepted round before it was dropped
       and was not a final-readout round
   * - 4
     - TRANSITION
     - the round is a transition round
   * - 5
     - CLOSURE
     - the round was committed by a closure
   * - 6
     - FINAL
     - the round is a final-readout round
   * - 7
     - reserved
     - zero

8 Errors and Interrupt
----------------------

Each ``ERR_STATUS`` bit is sticky and is cleared by writing one to it. When
the setting of a bit by an event and a clearing write of it fall in the
same cycle inside the block, the bit stays set. An event shows in
``ERR_STATUS`` and the counters at most four cycles after the transfer that
causes it, except REJECT for a failed validation, which shows from cycle
``T+5`` of section 5.2, with ``ARM_STATUS``. ``BACKLOG``, ``WORST_BACKLOG``
and ``WORST_LATENCY`` show a transfer exactly four cycles after it, as
defined in section 6.4. Latency and backlog are reported, never used to
decide anything. ``irq`` is a register: it is high in the cycle after any
cycle in which a bit of ``ERR_STATUS`` and its ``IRQ_ENABLE`` bit are both
set, so it rises one cycle after the bit is set and falls one cycle after
the bit is cleared.

.. list-table:: Error sources
   :header-rows: 1

   * - Bit
     - Set by
   * - OVERRUN
     - a round dropped because the event pool was full or while shedding
       (section 4.3)
   * - GAP
     - a round accepted with the gap flag
   * - DISCARD
     - a repeated or stale round discarded
   * - MALFORMED
     - a packet of the wrong length, or an unconfirmed jump, discarded
   * - REJECT
     - a rejected arm
   * - BACKPRESSURE
     - a cycle with ``s_axis_tvalid`` high and ``s_axis_tready`` low while
       ``rst_n`` is high, the first cycle after reset included
   * - ACTIVATION
     - an epoch switch

9 Reset
-------

Reset is synchronous and active low, and the whole block is in one clock
domain. A reset of one cycle is enough. No transfer completes in a cycle
with ``rst_n`` low, the first cycle of reset included. The outputs are low
in reset as listed below.

.. list-table:: Outputs in reset
   :header-rows: 1

   * - Output
     - Low
   * - ``s_axis_tready``
     - in every cycle with ``rst_n`` low and in the first cycle after reset
   * - ``m_axis_tvalid``, ``pready``
     - in every cycle with ``rst_n`` low
   * - ``m_axis_tlast``, ``prdata``, ``pslverr``, ``irq``
     - in every cycle that follows a clock edge at which ``rst_n`` is low

``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` are gated with
``rst_n`` (section 2). The other outputs leave flops, so in the first cycle
with ``rst_n`` low they can still show the state from before reset. Reset
empties every queue, loses every round in flight without a record, clears
the reference, the sequence state, the counters and the errors, and reloads
both banks with the default. A record that was partly sent is cut off. The
APB acts on transfers from the first cycle after reset, and the input takes
beats from the second. The decoder starts its first window once its
internal memories are initialized, while rounds collect in the pool. At
``MAX_DISTANCE`` 17 this takes 1,230 cycles, less than 13 rounds of 96
cycles, so a stream started at once after reset loses no round (test
``start_after_reset_d17`` of ``make test``).

10 Ordering of Simultaneous Requests
------------------------------------

Where two requests meet on one state in one cycle, the outcome is listed
below.

.. list-table:: Simultaneous requests
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``CTRL.ARM`` validation completing and a first beat in one cycle
     - the first beat does not see the new bank
   * - ``CTRL.DISARM`` and a first beat that claims the pending bank
     - the claim is taken first and the disarm is held
   * - ``CTRL.DISARM`` while a claim is held
     - held until the packet resolves
   * - ``CTRL.ARM`` while VALIDATING or PENDING
     - rejected with PENDING, the armed bank is kept
   * - ``CTRL.DISARM`` completing in cycle ``T+4`` of a validation
     - the disarm wins and no rejection is reported
   * - a PENDING rejection and a validation or LATE rejection in one cycle
     - one REJECT event, with the reason PENDING kept
   * - a claimed packet discarded and a held disarm
     - the claim ends in the discard cycle and the disarm completes from the
       next cycle, before another first beat can claim the bank
   * - write to the shadow window and the activation of that bank
     - cannot meet, the pending bank is locked
   * - ``ERR_STATUS`` write-one-to-clear and a new event on the same bit
     - the bit stays set
   * - last record of an epoch retiring and a shadow write
     - the write sees the lock as it stood before the retirement
   * - reset and an APB transfer
     - the transfer waits with ``pready`` low, acts in the first cycle
       after reset and completes in the second
   * - reset and a stream beat
     - no beat is taken in reset, and a packet cut by reset is lost
