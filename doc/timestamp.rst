Timestamp
=========

One 48-bit time base serves every source. ``idl_ts_gen`` counts trace-clock cycles in the trace
domain; ``idl_ts_sync``, one in each source domain, receives its Gray code. Every packet's
timestamp is a count of this generator, so packets of different sources can be ordered by
timestamp to within the skew bound below.

.. contents::
   :local:

Generator: ``idl_ts_gen``
--------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - trace clock, synchronous reset
   * - ``regs`` (``idl_reg_if.dev``, ``AW = 12``)
     - in/out
     - register frame 1 (:doc:`registers`), reached through a register bridge
   * - ``stop_i``
     - in
     - subsystem idle: hold the count
   * - ``wake_i``
     - in
     - one cycle at the subsystem's wake (from ``idl_trace_dom``); restarts the link
   * - ``ts_o[47:0]``
     - out
     - binary count (the count register)
   * - ``ts_gray_o[47:0]``
     - out
     - register holding the Gray code of the count; with ``ts_jump_o`` the only signals that
       leave the domain
   * - ``ts_jump_o``
     - out
     - jump flag register: toggles four cycles before a load or forward step reaches
       ``ts_gray_o`` (``TS_LINK`` = 1, :doc:`ts_link`); constant 0 with ``TS_LINK`` = 0
   * - ``link_*``, ``lock_loss_o``
     - in/out
     - the cross-die link pins and the lock-loss toggle to frame 0 (:doc:`ts_link`)

Parameter ``TS_LINK`` (0 or 1, default 0; ``idl_dts`` passes its own, 1 in both shipped
configurations) adds the link, its registers and the jump announcement.

The count advances by one per trace cycle while ``TS_CTRL.EN`` is set (reset value 1) and
``stop_i`` is low, and holds otherwise. It is built as two 24-bit halves: the high half
increments on a registered flag that says the low half is all ones, so no 48-bit carry
chain sits in one cycle. Writing ``TS_CTRL`` with ``LOAD`` set loads ``TS_LOAD`` at the edge that
raises ``ack`` (``LOAD`` reads 0; ``EN`` is written by the same access). A read of
``TS_VALUE_LO`` returns value [31:0] and captures value [47:32] into ``TS_VALUE_HI``, so the
pair read low then high is one coherent 48-bit value. Byte strobes are honoured, writes to the
read-only registers are ignored, and an unmapped offset answers ``err``. The register bus
answers one cycle after ``req`` rises.

``ts_gray_o`` is ``count ^ (count >> 1)`` of the count register, registered: it trails
``ts_o`` by one trace cycle and, while the counter runs, changes exactly one bit per trace
cycle.

Receiver: ``idl_ts_sync``
-------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - destination (source-domain) clock, synchronous reset
   * - ``ts_gray_i[47:0]``
     - in
     - ``ts_gray_o`` of the generator, asynchronous to ``clk_i``
   * - ``ts_jump_i``
     - in
     - ``ts_jump_o`` of the generator, asynchronous to ``clk_i``
   * - ``ts_o[47:0]``
     - out
     - binary timestamp, registered

The Gray code and the jump flag pass through ``idl_sync_2ff`` (49 bits, two flops), then a
Gray-to-binary conversion in two register stages (bit ``i`` is the XOR of Gray bits ``i`` and
above). The first stage (``part_q``) holds, for each of the six 8-bit groups of the code, the
XOR of each bit with the bits above it inside its group; the jump flag is registered beside
it. The second (``ts_q``) XORs each bit of ``part_q`` with the lowest bit of every group
above its own (each that group's parity). Each stage is at most eight XOR inputs deep,
whatever structure synthesis gives the XORs; a conversion in one stage, 48 inputs deep when
synthesis shares the XORs as a chain from the top bit, missed the 2.22 ns core clock in the
whole main configuration. In the cycle in which the registered flag changes and the 15 after
it the second stage holds (``TS_JUMP_HOLD`` = 16, :doc:`ts_link`); flag and code take the same
path, so the hold stands where it stood relative to the Gray change.

Why every sample is valid
^^^^^^^^^^^^^^^^^^^^^^^^^

While the counter runs, consecutive Gray values differ in one bit, and the Gray register
changes once per trace cycle. A destination flop that samples during a change can resolve
either way only in the one bit that changes, so the sampled word is the value before or
after the change: always a value the counter held. This holds whatever the ratio of the
clocks: a destination slower than the trace clock skips values but never sees a mixed one.
Successive samples in one domain never decrease (except across a load or the wrap of the
48-bit count).

Lag and skew bound
^^^^^^^^^^^^^^^^^^

Let ``Tt`` be the trace-clock period and ``Td`` the destination period. The count takes a new
value at a trace edge; the Gray register follows one trace cycle later. The first synchronizer
flop samples it at the next destination edge, 0 to 1 ``Td`` later, or one ``Td`` later still
if that flop goes metastable and resolves to the old value; the second flop and the two
conversion registers add one ``Td`` each. So the value shown by ``ts_o`` lags the generator's
count by

   at least ``3 Td + Tt`` and at most ``5 Td + Tt``.

Two source domains that stamp the same instant therefore differ by less than ``5 Td + Tt``
of the slower of them: 5 x 2.22 + 2.5 = 13.6 ns between core domains at 450 MHz, and
5 x 2.5 + 2.5 = 15.0 ns when the system domain (400 MHz) is one of them (:doc:`architecture`,
Timestamp). The resolution of a timestamp is one trace cycle
(2.5 ns).

The bound holds for a receiver whose clock has passed four edges since it last stopped, or
20 if the jump flag changed while it was stopped. A receiver behind a gate holds the value it
showed when its clock stopped, and shows a fresh count only once its two synchronizer flops
and its two conversion registers have been clocked again; a flag change that it sees only
after the gate reopened starts its 16-cycle hold then, so the fresh count comes 16 cycles
later. So no source may stamp through a receiver whose clock was closed while the count ran
before those edges have passed. There are two receivers: one per core on
``core_gclk[i]`` and one on ``sys_gclk`` for every system-domain source (bus encoders, system
source); no receiver sits behind a unit's own gate or an idle gate (the encoders' own gates
are downstream of their receivers). The core root gate closes during the core's quiesce while the count
runs; the core domain returns its gate request low only after the reopened gate has passed
20 core edges, and the core retires only after ``QACCEPTn`` rises, which waits for that
(:doc:`pwr`, Core quiesce, Exit): its first retirement after a quiesce is stamped within the
bound at any ratio of the core and trace clocks. The system root gate and the core root gates
close only for the subsystem stop, during which the count holds, so the value held is the
count itself, except in the short span of the wake in which the count runs again and the
system gate is still closed: the count resumes at the exit edge, and the system gate reopens
when the stop request has crossed into the system domain, 3 to 4 system edges later. Counted
from the RTL (not measured), a record that a bus encoder or the system source samples in the
first four system cycles after the gate reopens can carry a value up to about 8 trace cycles
behind the count at 400 MHz, where the bound allows 6 (:doc:`known_issues`). The cores are not
affected: they retire only after the subsystem's ``QACCEPTn`` rises, which waits for each
core's gate request to be returned low as above.

Stop and load
-------------

While ``stop_i`` is high (the subsystem is idle) the count holds; receivers see a constant
value. The power controller raises ``stop_i`` at the edge at which it decides to stop the
subsystem and lowers it at the edge at which the subsystem's exit starts; the trace clock is
gated over the same span (:doc:`pwr`, Subsystem quiesce). So the count resumes from the value
it held at the stop, and stopped time is not counted: timestamps compare packets of different
sources exactly, but the time base does not measure the length of an idle period. The
encoders send a SYNC packet after wake, which carries all six timestamp bytes.

A load changes many bits at once. With ``TS_LINK`` = 1 it is announced by the jump flag
and every receiver holds its output for 16 of its cycles across the change, so it shows the
old value, then the new one (:doc:`ts_link`, Forward steps and the receivers; the load takes
effect 3 cycles after ``ack``). With ``TS_LINK`` = 0 there is no announcement: in the
destination cycles around a load a receiver may sample a mix of the old and new value, so
one packet may carry a wrong timestamp; load that generator only while the encoders are
disabled (or accept that one packet). Later packets are exact: the packetizer encodes any
jump of the timestamp exactly (:doc:`pktz`), so no other action is needed after a load.

Assertions
----------

``dv/assert/idl_ts_gen_chk.sv`` checks that the Gray register changes at most one bit per
cycle except after a load, that it is the Gray code of the previous count, that the count
advances by one on every counting cycle and holds otherwise, and that an access is performed
once per ``req``; with the link, that the count never moves backward except at a load, that
a forward step adds the announced amount, and that the jump flag toggles at most once in 64
cycles. ``dv/assert/idl_ts_link_chk.sv`` checks the link (lock state against the mode, frame
bit counters, quiet outputs between frames, corrections only as follower).
``idl_sync_2ff`` carries its own checker in ``dv/assert``.

What was run
------------

A smoke bench (not in the repository) ran the generator at 400 MHz and the receiver
at 450 MHz for 2 microseconds: every received value was one the generator had held, never
decreasing, with a largest measured lag of 9.17 ns, within the ``4 Td + Tt`` = 11.4 ns of
that receiver, which converted in one stage (the simulation models no metastability, so the
extra cycle of the bound does not appear); the bench ``tb_ts`` (:doc:`testplan`) checks the present bound. It also
read the reset value of ``TS_CTRL``, an unmapped offset (``err``), loaded 0x1234_FFFFFFF0 and read
back through ``TS_VALUE_LO`` and ``TS_VALUE_HI`` before and after the carry across bit 32, and
checked that the count holds under ``stop_i`` and with ``EN`` cleared. Neither unit has been
synthesized.

The core receiver after a core quiesce: a monitor bound into a separate build of ``tb_dts``
(not in the repository) read core 0's receiver output and the generator's Gray register at
the first ``core_clk_i`` edge after each rise of ``QACCEPTn``, the first edge at which the
core may retire, in ``pwr_core`` (smallest configuration, ``+CORE_HALF_PS=2222``, that is a
225 MHz core against the 400 MHz trace clock, ``+ROUNDS=8``, seed 2: eight quiesces, half
with the core clock stopped). Before the core domain waited for three open edges, the value
there was 205 to 709 trace cycles behind the count (the value of the moment the gate closed);
with it, 6 to 7 trace cycles behind, within the ``4 Td + Tt`` (8.1 trace cycles at 225 MHz) of
that receiver, which converted in one stage. ``pwr_tsexit`` checks the present bound.
