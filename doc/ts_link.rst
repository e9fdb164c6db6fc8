Cross-die timestamp link
========================

Two or more dies, each with its own Idyll-DTS, share one time base through a two-wire link:
one timestamp generator is the *leader* and drives the link, every other one is a *follower*
that receives it and keeps its own count aligned to the leader's. Packets of every die then
carry timestamps of one time base, so a debugger orders trace of several dies the way it
orders trace of several cores of one die. The link is present when the parameter ``TS_LINK``
is 1 (both shipped configurations). With the link registers at their reset values the
generator behaves exactly as in :doc:`timestamp`.

.. contents::
   :local:

Assumptions
-----------

* The trace clocks of the dies have the same nominal frequency and differ by at most
  ``PPM_MAX`` = 1,000 ppm. They are asynchronous to each other.
* The two link wires are point to point, leader outputs to follower inputs, each routed with
  a delay that is constant in operation and differs from the other wire's by at most one
  trace-clock period (2.5 ns at 400 MHz). The delay itself may be many cycles; the follower
  compensates it by a register (``TSL_LATENCY``).
* One die is leader. Several followers may share the leader's outputs (fan-out is the SoC's).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port of ``idl_dts``
     - Dir
     - Function
   * - ``ts_link_strobe_o``, ``ts_link_data_o``
     - out
     - leader: bit strobe and data, registered outputs of the trace domain; 0 when the die is
       not leader or the link is disabled
   * - ``ts_link_strobe_i``, ``ts_link_data_i``
     - in
     - follower: the leader's strobe and data, asynchronous; each passes through
       ``idl_sync_2ff`` into the trace domain

Bit timing
----------

The link moves one bit every ``TSL_BIT_CYCLES`` = 8 trace cycles of the leader. For each bit,
in leader trace cycles 0 to 7 of the bit:

* ``ts_link_data_o`` takes the bit's value in cycle 0 and holds it through cycle 7;
* ``ts_link_strobe_o`` is 0 in cycles 0 to 3 and 1 in cycles 4 to 7.

So data is stable for four trace cycles before and after every rising strobe edge, and the
follower takes the bit at the rising edge of its synchronized strobe. The follower samples
both wires through identical two-flop synchronizers, so their relative timing is kept to one
trace cycle plus the wire skew: with at most one period of skew and one cycle of metastability
resolution on each wire, the data sampled is the bit's value (two cycles of margin). Between
frames the strobe stays 0 and the data 0.

At 400 MHz a bit takes 20 ns and a frame (72 bits) 1.44 us.

Frame
-----

A frame is 72 bits, sent most significant bit first within each field:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - 8
     - ``MARK``
     - start marker ``1010_0101`` (0xA5)
   * - 48
     - ``COUNT``
     - the leader's count at the frame's reference edge
   * - 16
     - ``CRC``
     - CRC-16 over the six ``COUNT`` bytes, polynomial 0x1021, initial value 0xFFFF, no
       reflection, no final XOR (CRC-16/CCITT-FALSE); bytes taken most significant first

**Reference edge.** The rising strobe edge of the first bit of ``MARK``. ``COUNT`` is the value
of the leader's count register (``ts_o`` of :doc:`timestamp`) in the trace cycle in which
``ts_link_strobe_o`` is first 1 for that bit.

**Framing.** A follower starts a frame at a rising strobe edge seen after at least
``2 x TSL_BIT_CYCLES`` follower trace cycles without one (the gap between frames). It takes 72
bits; a frame whose ``MARK`` is not 0xA5 or whose ``CRC`` does not match is *bad*: it is counted
in ``TSL_CRC_ERR`` and not used. A gap inside a frame (no strobe edge for
``2 x TSL_BIT_CYCLES`` cycles before 72 bits are in) ends it as bad.

**Period.** The leader starts a frame every ``TSL_PERIOD`` trace cycles (reference edge to
reference edge), counted from the cycle in which the link is enabled; ``TSL_PERIOD`` is at least
1,024 (smaller values are raised to 1,024) so a frame and its gap always fit.

Follower correction
-------------------

At the reference edge of every frame the follower latches its own count ``F`` in the cycle in
which its synchronized strobe is first seen 1. When the frame turns out good it computes the
offset

   ``D = COUNT + TSL_RX_LAT + TSL_LATENCY - F``

where ``TSL_RX_LAT`` is the design constant of the follower's receive path (the two
synchronizer flops and the edge register: 3 trace cycles; the leader's output register is
counted in ``COUNT``'s definition) and ``TSL_LATENCY`` is the programmed wire delay in trace
cycles. ``D > 0``: the follower is behind; ``D < 0``: it is ahead. The offset is clamped to
``-2^31 .. 2^31 - 1`` and written to ``TSL_OFFSET``. The follower then corrects:

* ``D > 0``: its count steps forward by ``D`` in one cycle (it counts ``count + 1 + D`` in that
  cycle, then on as usual);
* ``D < 0``: its count holds for ``-D`` counting cycles (it pauses), then counts on;
* ``D = 0``: nothing.

It never steps backward, so every timestamp the follower's sources stamp is monotonic. A pause
in progress when the next good frame arrives is replaced by that frame's correction (its ``F``
already includes the pause so far).

**Forward steps and the receivers.** A forward step changes many bits of the Gray code at
once, which a receiver (``idl_ts_sync``) could sample mixed (:doc:`timestamp`, Stop and load).
So every step is announced: the generator toggles a *jump* flag four trace cycles
(``TSL_JUMP_LEAD``) before the step reaches its Gray register; the flag travels beside the Gray
code (one more bit of the same synchronizer) into every receiver, and a receiver that sees the
flag change holds its output for 16 of its own cycles (``TS_JUMP_HOLD``), then takes samples
again. A receiver therefore shows the old value, then the new one, never a mix; the hold
covers destination clocks up to 1 GHz (16 destination cycles span the lead, the Gray
transition and the synchronizer at any clock up to that). ``TS_CTRL.LOAD`` uses the same
announcement, so a load no longer risks one wrong timestamp. A second step is not started until
the first one's hold has ended in the slowest receiver: the generator waits at least 64 trace
cycles between steps (the frames are at least 1,024 apart).

Lock
----

The follower's link state is one of ``OFF``, ``SEARCH``, ``ACQUIRE`` and ``LOCKED``
(``TSL_STATUS.STATE``):

* ``OFF``: the follower mode is not enabled.
* ``SEARCH``: no good frame yet since enable, wake or the loss of lock.
* ``ACQUIRE``: a good frame corrected the count; the next good frame with ``|D| <= TSL_TOL``
  (reset 2) enters ``LOCKED``. A good frame with ``|D| > TSL_TOL`` corrects again and stays.
* ``LOCKED``: every good frame corrects. A good frame with ``|D| > TSL_LOSS_TOL`` (reset 8),
  or ``TSL_LOST_MAX`` (reset 2) consecutive missing frames, loses the lock: the state returns
  to ``SEARCH`` (the correction of that frame is still applied), ``TSL_STATUS.LOSS`` is set with
  its reason, and frame 0's ``ERR_STATUS`` raises the timestamp-lock bit and the error
  interrupt.

A frame is *missing* when no good frame has arrived within ``TSL_PERIOD + TSL_PERIOD / 4``
follower trace cycles (the shift is a constant divide) of the previous good frame's reference
edge; each missing frame increments ``TSL_LOST`` (saturating) once. So from any start a
follower whose clock is within ``PPM_MAX`` locks with its second good frame: the first
corrects the count to within the quantization, the second finds ``|D| <= 2``.

**Stop and wake.** While the subsystem is stopped (:doc:`pwr`) the count holds on every die
and the leader sends no frames. A follower that wakes enters ``SEARCH`` with
``TSL_STATUS.REASON = WAKE`` and no error (a wake is expected to break the lock); it relocks on
the next two good frames. A leader that wakes restarts its period from the wake.

Accuracy
--------

Once ``LOCKED``, follower and leader counts, compared at the same instant, differ by at most
2 trace cycles plus the uncompensated link skew (the part of the wire delay that
``TSL_LATENCY`` does not cover, in trace cycles): one cycle of sampling quantization at the
reference edge, and one cycle shared by the synchronizers' metastability resolution and the
drift between two corrections, ``ppm x TSL_PERIOD / 10^6`` cycles. The bound therefore holds
while that drift stays well under one cycle: the test plan's link runs at ``TSL_PERIOD`` 1,024
and 200 ppm (0.2 cycles). At ``PPM_MAX`` and the smallest period the drift reaches 1.02
cycles, and the bound is 3 cycles plus the skew.

Registers (frame 1)
-------------------

Added to the timestamp generator's frame (trace domain, :doc:`registers`):

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x020
     - ``TSL_CTRL``
     - RW
     - [1:0] MODE: 0 off, 1 leader, 2 follower, 3 reserved (off); reset 0. Changing MODE
       restarts the link state (leader: period restarts; follower: ``SEARCH``)
   * - 0x024
     - ``TSL_PERIOD``
     - RW
     - [23:0] leader frame period in trace cycles (reset 8,192; values below 1,024 act as 1,024)
   * - 0x028
     - ``TSL_LATENCY``
     - RW
     - [15:0] follower: wire delay to compensate, trace cycles (reset 0)
   * - 0x02C
     - ``TSL_LOCK``
     - RW
     - [7:0] TOL (reset 2), [15:8] LOSS_TOL (reset 8), [19:16] LOST_MAX (reset 2, 0 acts as 1)
   * - 0x030
     - ``TSL_STATUS``
     - RO / W1C
     - [1:0] STATE (0 off, 1 search, 2 acquire, 3 locked), RO; [4] LOCKED, RO; [8] LOSS: lock
       was lost, W1C; [11:10] REASON of the last return to ``SEARCH``: 0 none, 1 missing
       frames, 2 offset above LOSS_TOL, 3 wake, RO
   * - 0x034
     - ``TSL_OFFSET``
     - RO
     - last good frame's offset ``D``, two's complement, clamped
   * - 0x038
     - ``TSL_CRC_ERR``
     - RO / W1C
     - [15:0] bad frames, saturating; a write of any value clears
   * - 0x03C
     - ``TSL_LOST``
     - RO / W1C
     - [15:0] missing frames, saturating; a write of any value clears
   * - 0x040
     - ``TSL_GOOD``
     - RO
     - [31:0] good frames since the last MODE change, wrapping

Frame 0 ``ERR_STATUS`` gains a timestamp-lock bit (:doc:`registers`), set when ``TSL_STATUS.LOSS``
is set; it feeds the error interrupt like the other error bits.

Verification
------------

The test plan (:doc:`testplan`) runs two ``idl_dts`` instances of the smallest configuration on
one bench, leader and follower, with trace clocks 200 ppm apart and a link of several cycles of
delay with jitter of under one trace cycle, and a main-configuration follower against a
modelled leader. The scoreboard checks that the timestamps of every source on both dies are
monotonic, that the follower locks within the frames stated above, that injected CRC errors
are counted and do not correct, and the accuracy bound above (a ``FIGURE`` that fails on a
miss).
