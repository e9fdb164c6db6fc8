Cross-die timestamp link
========================

Two or more dies, each with its own Idyll-DTS, share one time base through a two-wire link:
one timestamp generator is the *leader* and drives the link, every other one is a *follower*
that receives it and keeps its own count aligned to the leader's. Packets of every die then
carry timestamps of one time base, so a debugger orders trace of several dies the way it
orders trace of several cores of one die. The link is present when the parameter ``TS_LINK``
is 1 (both shipped configurations). With the link registers at their reset values the
generator behaves as in :doc:`timestamp`, except that a ``TS_CTRL.LOAD`` takes effect
``TSL_JUMP_LEAD - 1`` = 3 cycles after the edge that raises ``ack`` (see Forward steps and the
receivers); with ``TS_LINK`` = 0 it behaves exactly as in :doc:`timestamp`.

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
reference edge), counted from the cycle in which the link is enabled; ``TSL_PERIOD`` acts as at
least 1,024 (smaller values act as 1,024 and read back as written) so a frame and its gap always
fit.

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
in progress ends at the next reference edge the follower sees, in the cycle in which it latches
``F`` (so ``F`` includes the pause so far, and that frame's correction, when the frame turns out
good, replaces the rest of the pause; a bad frame leaves the rest to the next good one).

**Forward steps and the receivers.** A forward step changes many bits of the Gray code at
once, which a receiver (``idl_ts_sync``) could sample mixed (:doc:`timestamp`, Stop and load).
So every step is announced: the generator toggles a *jump* flag four trace cycles
(``TSL_JUMP_LEAD``) before the step reaches its Gray register; the flag travels beside the Gray
code (one more bit of the same synchronizer, then a register beside the receiver's first
conversion stage) into every receiver, and a receiver that sees the flag change holds its
output for 16 of its own cycles (``TS_JUMP_HOLD``), then takes samples again. A receiver therefore shows the old value, then the new one, never a mix; the hold
covers destination clocks up to 1 GHz (16 destination cycles span the lead, the Gray
transition and the synchronizer at any clock up to that). The lead covers destination clocks
whose period is at most ``2 x`` the trace period less half the bit-to-bit skew of the crossing
(at least about 210 MHz against a 400 MHz trace clock: the core and system domains): the flag
is then sampled at two destination edges before the first edge that can sample the Gray
transition, so it is seen, even after a late metastability resolution, no later than any mixed
sample. ``TS_CTRL.LOAD`` uses the same announcement, so a load no longer risks one wrong
timestamp: the flag toggles at the edge that raises ``ack`` and the count takes ``TS_LOAD``
``TSL_JUMP_LEAD - 1`` = 3 cycles later (the Gray register one cycle after that). A second step is not started until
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

A frame is *missing* when no frame that turns out good has its reference edge within
``P + P / 4`` follower trace cycles, ``P`` the effective period (``TSL_PERIOD``, at least
1,024; the divide is a shift) of the
previous good frame's reference edge (or of the last missing frame): a frame is checked only
at its end, 576 trace cycles after its reference edge, later than that limit at the smallest
period, so the follower declares a missing frame once the limit has passed and no frame is
being received; each missing frame increments ``TSL_LOST`` (saturating) once. Missing frames
are counted in ``ACQUIRE`` and ``LOCKED`` (``SEARCH`` has no previous good frame); only
``LOCKED`` loses the lock by them. So a follower whose clock is within ``PPM_MAX`` locks with
its second good frame from any start at which it is behind the leader, or ahead by at most
about ``TSL_PERIOD - 576`` cycles (the pause starts 576 cycles after the reference edge,
Microarchitecture): the first corrects the count to within the quantization, the
second finds ``|D| <= 2``. A pause takes as many cycles as it holds and ends at the next
reference edge, so a follower further ahead gains ``TSL_PERIOD - 576`` cycles per frame and
locks that many frames later.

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
     - [23:0] leader frame period in trace cycles (reset 8,192; values below 1,024 act as 1,024
       and read back as written)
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

Without the link
----------------

With ``TS_LINK`` = 0 the generator is that of :doc:`timestamp` alone: the offsets 0x020 to
0x040 of frame 1 answer ``err`` like any unmapped offset (writes change nothing, reads return
0 with ``err``); ``ts_link_strobe_o`` and ``ts_link_data_o`` are constant 0 and
``ts_link_*_i`` are ignored; the jump flag is constant 0, so no receiver ever holds; a
``TS_CTRL.LOAD`` takes effect at the edge that raises ``ack``; ``ERR_STATUS[5]`` is never set.

Microarchitecture
-----------------

Units: ``idl_ts_link_pkg`` (constants, register map, states, the serial CRC step);
``idl_ts_link`` (the link registers, the lock state machine, the counts and the missing-frame
timer) with ``idl_ts_link_tx`` (leader), ``idl_ts_link_rx`` (follower) and
``idl_ts_link_ofs`` (offset), instantiated in ``idl_ts_gen`` when ``TS_LINK`` = 1; the jump
announcement, the forward step and the pause are in ``idl_ts_gen``; the hold in
``idl_ts_sync``; the wake in ``idl_trace_dom``. Cycles below are trace cycles of the die
concerned, each named by the clock edge that starts it; "edge E" is the register update at
the end of the cycle before.

**Restart.** A write of ``TSL_CTRL`` whose byte 0 changes ``MODE`` restarts the link at the
edge that raises ``ack`` (a write of the same value does nothing). A wake restarts it at the
first trace edge after the exit (or deny) edge: ``ts_stop`` never reaches a register of the
gated clock high (the root gate closes at the edge at which it rises), so ``idl_trace_dom``
keeps it in a register of the free-running trace clock and gives the generator
``wake = stop_q & !stop``, high for exactly the one cycle after the exit edge, the first cycle
the reopened gate passes. ``idl_pwr`` is unchanged.

**Leader timing.** After a restart at edge R the period counter reads 0 in cycle R and counts
up; in the cycle in which it reads ``P - 1`` (``P = max(TSL_PERIOD, 1024)``, registered one
cycle after a write) the frame's bit counters start, and the output registers show bit *b*'s
data from cycle ``R + P + 1 + 8b`` and its strobe from cycle ``R + P + 5 + 8b``. The reference
edge is therefore cycle ``R + P + 5``, ``COUNT`` is ``ts_o`` in that cycle, and the following
reference edges are ``P`` cycles apart. A restart, or a ``MODE`` other than leader, drops a
frame in progress; both outputs are 0 from the next cycle.

**Reference-edge latch and TSL_RX_LAT.** Each link input passes through its own flop pair of
one ``idl_sync_2ff`` (2 bits); the edge register holds the synchronized strobe's previous
value, and ``rise`` is registered: ``rise`` is 1 in the cycle after the one in which the
synchronized strobe is first 1. The data bit is registered beside it (the synchronized data in
that same cycle). ``F`` is the follower's ``ts_o`` in the cycle in which ``rise`` is 1 for
bit 0. If the leader's strobe register rises at edge L and the follower's clock edges
coincide with the leader's with no wire delay, ``rise`` is 1 in cycle L + 3: ``TSL_RX_LAT`` =
3 exactly, so two dies with equal counts, one clock and no wire delay read
``TSL_OFFSET`` = 0 (``TSL_LATENCY`` 0). A wire delay of *n* whole cycles adds *n* to the
latch cycle (the offset reads ``TSL_LATENCY - n``); a delay that is not a whole number of
cycles, or asynchronous clocks, moves it by the sampling phase (0 or 1 cycle) and, with
metastability, one more.

**Framing.** An idle counter counts the cycles since the last ``rise`` (0 in the cycle after
it, saturating at 16). A ``rise`` with the counter at 16 (at least 16 cycles without ``rise``
before it; after a restart the counter starts at 0) starts a frame; bits 1 to 71 are taken at
the following ``rise`` cycles. A frame in progress ends as bad in the cycle after the idle
counter reads 15 without a ``rise`` (no ``rise`` for 16 cycles). The marker and the CRC are
checked in the cycle after the 72nd ``rise``; the good or bad pulse follows one cycle later
(``TSL_CRC_ERR`` and ``TSL_GOOD`` count at that edge). The CRC is computed serially, one
step per ``COUNT`` bit, on both sides.

**Offset.** Five register stages after the good pulse, each at most one 24-bit add: (1) the
halves of ``COUNT + ~F + 1``, the low one with its carry; (2) the low half plus
``TSL_RX_LAT + TSL_LATENCY``, the high half plus the low carry; (3) the high half plus the
second low carry: the 48-bit ``D``; (4) the clamp (in range when bits 47 to 31 are equal);
(5) the magnitude (a 32-bit negate; ``2^31`` for ``-2^31``). The result is valid in the fifth
cycle after the good pulse (the seventh after the 72nd ``rise``); in that cycle the correction
is handed to the generator, and ``TSL_OFFSET``, ``STATE``, ``REASON`` and ``LOSS`` take their
new values at the edge that ends it.

**Correction.** ``D > 0``: the step is announced: the jump flag toggles at that edge, and
three cycles later the count takes ``count + D + count_en`` (so ``count + 1 + D`` while
counting): the low half is a 24-bit add with carry, the high half is chosen between
``hi + D_hi`` and ``hi + D_hi + 1`` by that carry (two 24-bit adds side by side, no 48-bit
carry chain). ``D < 0``: a pause counter takes ``-D`` and holds the count while it is not 0,
decrementing on every cycle with ``TS_CTRL.EN`` set; it is cleared at the next ``F`` latch
(the start of the next frame, good or bad), at a restart, out of follower mode, and by a
``TS_CTRL.LOAD`` write. A pause that is cut short by a bad frame leaves the remainder to the
next good frame. The pause counter is loaded at the end of the correction cycle, 575 cycles
after the reference-edge cycle, and holds the count from the next cycle through the next
reference-edge cycle, so a follower far ahead of the leader gains ``P - 575`` cycles per
frame (449 at ``P`` = 1,024, give or take the drift of the two clocks).

**Jump announcement.** One announcement engine serves loads and steps: a lead counter (3, 2,
1: the count changes at the edge that ends the cycle with 1, the Gray register one cycle
later, four cycles after the flag) and a guard counter (63 down to 0); an announcement is
made only when both are 0, so two toggles are at least 64 cycles apart. A ``LOAD`` write is
announced at the edge that raises ``ack`` when the guard is idle, else it waits (a load has
priority over a step); the value loaded is ``TS_LOAD`` as it stood in the write's cycle. A
step waits likewise; a ``LOAD`` write drops a pending step.

**Receiver hold.** ``idl_ts_sync`` synchronizes the flag as bit 48 of its ``idl_sync_2ff``
and registers it beside its first conversion stage, so flag and code reach the second stage
(``ts_o``) on the same path, two synchronizer flops and two conversion registers
(:doc:`timestamp`, Receiver). In the cycle in which that registered flag differs from its
value in the previous cycle, and in the 15 cycles after it, ``ts_o`` keeps its value (16
cycles); then it takes samples again.

**Lock and missing frames.** The state changes at the correction edge: ``SEARCH`` to
``ACQUIRE``; ``ACQUIRE`` to ``LOCKED`` when ``|D| <= TOL``; ``LOCKED`` to ``SEARCH`` with
``REASON`` 2 when ``|D| > LOSS_TOL``. A cycle counter restarts at every ``F`` latch; at a good
pulse the missing-frame timer takes its value (the cycles since that frame's reference edge).
In ``ACQUIRE`` and ``LOCKED`` a missing frame is declared in the first cycle in which the
timer is at least ``P + P/4`` and no frame is in progress or being checked; the timer then
restarts at 1 (so the next one is ``P + P/4`` later), ``TSL_LOST`` counts, and a consecutive
count (cleared by a good pulse) that reaches ``max(LOST_MAX, 1)`` in ``LOCKED`` returns to
``SEARCH`` with ``REASON`` 1. Each loss (not a wake) sets ``LOSS`` and toggles a level that
crosses into the system domain through ``idl_sync_2ff``; frame 0 sets ``ERR_STATUS[5]`` in the
cycle after the synchronized change. A restart into follower mode gives ``SEARCH`` with
``REASON`` 0; a wake ``SEARCH`` with ``REASON`` 3; leaving follower mode ``OFF`` (``REASON``
kept). ``TSL_GOOD`` clears at a ``MODE`` change; a write of any value (any byte strobes) to
``TSL_CRC_ERR`` or ``TSL_LOST`` clears it (an event in that cycle counts 1); ``LOSS`` clears by
writing 1 to bit 8 (byte 1 strobed), a loss in the same cycle wins.

**Timing.** Every adder in the link and the step is at most 24 bits wide (the pause counter
and the magnitude negate 32 bits, about 1.1 ns at the ASAP7 slow corner against the 2.5 ns
trace period); the counter's next-state logic adds one 24-bit add, the carry-select multiplexer
and the all-ones flag of the low half. ``make synth-unit UNIT=ts_gen`` (the generator with
the link and its registers behind ``syn/idl_ts_gen_flat.sv``, main configuration, 400 MHz,
30 % of the period at each port, ASAP7) gives 7,499 cells and 1,043.9 um^2 after synthesis;
worst setup slack at the slow corner 1,005 ps (from the ``stop_i`` input to the counter's
all-ones flag), 1,536 ps from register to register (the magnitude negate of the offset
pipeline), no hold violation; the floorplan step's figures are the same (no repair needed).
Pre-placement timing only: no placement or routing was run.

Verification
------------

The test plan (:doc:`testplan`) runs two ``idl_dts`` instances of the smallest configuration on
one bench, leader and follower, with trace clocks 200 ppm apart and a link of several cycles of
delay with jitter of under one trace cycle, and a main-configuration follower against a
modelled leader. The scoreboard checks that the timestamps of every source on both dies are
monotonic, that the follower locks within the frames stated above, that injected CRC errors
are counted and do not correct, and the accuracy bound above (a ``FIGURE`` that fails on a
miss).

What was run
------------

The smoke bench ``dv/ts/tb_ts_link_smoke.sv`` (not in ``tests.list``; one seed,
no metastability; the tests of record are the test plan's) ran a leader and a follower
generator with an ``idl_ts_sync`` each at 450 MHz and the checkers of
``dv/assert/idl_ts_gen_chk.sv`` and ``dv/assert/idl_ts_link_chk.sv`` bound: on one clock
with no wire delay and equal counts the first ``TSL_OFFSET`` read 0 and the follower was
``LOCKED`` after two frames; with its clock 200 ppm slow, 7.3 ns of wire delay and
``TSL_LATENCY`` 3, loaded far behind, it lost the lock (``REASON`` 2), stepped, relocked and
stayed within 1 cycle of the leader over 20 frames; loaded 300 ahead, it lost the lock, paused
and relocked within 1 cycle; with the leader off it counted missing frames and returned to
``SEARCH`` with ``REASON`` 1. The receivers never decreased except across the loads. It also
checked the CRC check value 0x29B1 of ``123456789``. The ``ts_*`` tests (``tb_ts``, generator
with ``TS_LINK`` = 0) pass.

