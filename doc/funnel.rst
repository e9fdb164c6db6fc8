Funnel
======

``idl_funnel`` (trace domain) merges the ``NUM_SOURCES = NUM_CORES + NUM_TAPS + 1`` packet
streams that arrive through the sources' dual-clock FIFOs into one stream of full
``FUNNEL_W``-bit words (:doc:`stream`, Funnel stream) for the sinks. Its registers are
frame 2 (:doc:`registers`).

.. contents::
   :local:

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - trace clock, synchronous reset
   * - ``in`` (``idl_word_if.rx``, ``NUM_LINKS = NUM_SOURCES``)
     - in/out
     - FIFO read sides (first word fall through), up to two inputs read per cycle
       (Intake); input ``k`` is core ``k`` for ``k < NUM_CORES``, then the taps, then the
       system source
   * - ``out`` (``idl_word_if.tx``, one link)
     - out/in
     - full words only: ``nbytes = W/8``, ``eop = 0``, ``marker = 0``
   * - ``regs`` (``idl_reg_if.dev``, ``AW = 12``)
     - in/out
     - frame 2
   * - ``src_flush_req_o[NUM_SOURCES-1:0]``
     - out
     - one-cycle flush pulse per input, synchronized by the top into the source domain
   * - ``src_flush_sync_o[NUM_SOURCES-1:0]``
     - out
     - SYNC flag per input: set with the pulse, stable until the marker returns
   * - ``sink_flush_req_i``, ``sink_flush_done_o``
     - in, out
     - pulses: flush every usable input with SYNC (sink stop), and its completion
   * - ``pwr_flush_req_i``, ``pwr_flush_done_o`` (``[NUM_SOURCES-1:0]``)
     - in, out
     - pulses per input from the power controller (with SYNC), and their completions
   * - ``empty_o``
     - out
     - no word held in the funnel and no input word valid (``FUN_STATUS[0]``)
   * - ``pwr_empty_o``
     - out
     - to the power controller: no word held and no input word that a grant will take
       (Power-controller status)
   * - ``pwr_tail_o[NUM_SOURCES-1:0]``
     - out
     - from registers, to the power controller: input *k* needs a flush to pad what was
       taken after its last marker (Power-controller status)
   * - ``pwr_usable_o[NUM_SOURCES-1:0]``
     - out
     - to the power controller: a flush of input *k* returns a marker (Power-controller
       status)
   * - ``pwr_core_off_i[NUM_CORES-1:0]``
     - in
     - from the power controller (a trace-domain register): core *i*'s channel is quiesced
       (``QACCEPTn`` low), its clock gated, so a flush of its input cannot complete

Parameters ``NUM_CORES`` and ``NUM_TAPS`` (1 to 4) and ``W`` (32 or 64) are checked at
elaboration. ``SRC_PRESENT[NUM_SOURCES-1:0]`` (default all ones) names the inputs whose source
is built (the top sets every bit); a flush of an input whose bit is clear, its link tied off,
completes at once (a sink stop flushes every usable input) instead of waiting for a marker
that never comes. The ID byte of input ``k`` is
``idl_pkg::src_id_byte(k, NUM_CORES, NUM_TAPS)``:
``0xF0 + k`` for a core, ``0xF4 + j`` for tap ``j``, ``0xF8`` for the system source, in every
configuration.

Structure
---------

::

   in[0..N-1] --> idl_funnel_arb ----------> idl_skid --> idl_funnel_fmt -----------------> out
                  (2-level WRR,               (cuts the    pack stage     accumulator
                   grant per packet,           ready        (ID bytes,     (append, word
                   flush priority,             path)        compaction,    out, marker
                   up to two words a cycle)                 sync frames,   points)
                                                            pads)               | marker_done
   regs <--> idl_funnel_regs                                                    v
   flush requests ---------------------------------------------------------> idl_funnel_flush
                                                                    --> src_flush_req/sync, dones

* ``idl_funnel_arb`` picks inputs at packet boundaries (``idl_funnel_drr`` for each group and
  one across the groups), holds a grant to the packet's ``eop`` and moves a word pair per
  cycle into the skid buffer: slot 0 and, behind a partial last word, slot 1 (Intake). Its
  path is arbitration plus two ``NUM_SOURCES``-way word multiplexers; no byte shifting.
* ``idl_skid`` (common cell) registers the pair and has a registered ready, so the
  formatter's ready never reaches the FIFOs combinationally and the arbiter and the byte
  shifters sit in different cycles (400 MHz).
* ``idl_funnel_fmt`` has two registered stages. The pack stage turns a pair into one byte
  vector (ID bytes, compaction of slot 1 behind slot 0, sync frames, pads) and decides the
  sync frames; the accumulator stage appends vectors at its byte count and drives the
  output word.
* ``idl_funnel_flush`` runs the flush handshakes; ``idl_funnel_regs`` is frame 2.

Intake
------

Each input's FIFO shows one word (first word fall through). The arbiter reads words in the
order in which they leave the funnel, up to two a cycle:

* **Slot 0** carries the next word of the open packet, or, when no packet is open, the first
  word of the packet granted in this cycle.
* **Slot 1.** When slot 0 is the open packet's last word and holds fewer than ``W/8`` bytes,
  the next packet is granted in the same cycle. If the winner is another input, its first
  word is read in the same cycle into slot 1, so a partial word does not cost an input cycle.
  If the winner is the same input, its next packet is still behind the word being read: the
  grant is held for it, and its next packet starts in slot 0 at the next grant (normally the
  next cycle). The held grant was decided at the slot-1 pick: it adds the rounds that pick
  needed (Refill) and makes that input the last winner when it is taken, and a pick that
  flush priority won stays a flush grant (no rounds) even if the input's flush has
  completed by then. At the next grant a requesting input in flush still wins over the
  held grant (Flush priority), and if the held input offers no word then (or is no longer
  enabled and not in flush), the grant is decided afresh. The arbitration avoids the
  same-input case while another input is eligible (Arbitration, Order). A marker is never
  put into slot 1; it waits for slot 0.
* One packet is granted per cycle. At most two inputs are read per cycle, and two only as
  the open packet's last word and the first word of another input's packet.
* Bytes above ``nbytes`` are cleared before the skid buffer.

A pair is pushed only while the skid buffer has room (its ready is a register), so the
formatter's backpressure reaches the arbiter one cycle later and no word is lost.
``in.ready`` depends combinationally on ``in.valid`` (requests, picks, winner); inside
``idl_dts`` that path runs from the FIFO's registered ``rd_valid_o`` to its read pointer.

Arbitration
-----------

Two levels of deficit round robin counted in words, in ``idl_funnel_drr``.

* **Candidates.** Input ``k`` requests when its FIFO offers a word and it is enabled
  (``FUN_CTRL.EN`` and ``FUN_SRC_EN[k]``), or when it is being flushed; while a power
  flush holds the intake (Flush priority) only inputs in flush request. Inside a packet, the
  open packet's input also requests (its next packet is behind the word being read): if it
  wins, no slot 1 is read and the grant is held for its next packet (Intake). A group
  requests when one of its inputs does. Inputs without a word are not candidates, so they
  cost nothing.
* **Credit.** Each input and each group (instruction inputs, bus inputs, system input) of
  weight ``w`` keeps ``used`` (words taken in its current round, 0 to ``w - 1``) and ``debt``
  (whole rounds owed); its credit is ``(w - used) - debt * w``, positive exactly when the debt
  is zero. Every word taken costs one word of the input and one of its group, markers
  included: ``used`` counts up, and the word that fills the round ends it (``used := 0``,
  ``debt + 1``). A packet is granted with positive credit or, when every candidate of the
  level is in debt, with the least debt (below), and is then carried to its end, so the debt
  reaches ``ceil((P - 1) / w)`` rounds at most (``P`` the longest packet in words, 5 at
  ``W = 64``, 10 at ``W = 32``) plus one word, since a grant decided in the cycle of the
  previous packet's last word sees the credit before that word is counted (another input's
  last word in slot 0, or, for a held grant, the input's own). The debt is carried into the
  following rounds.
* **Refill, any weight.** When every candidate of a level (with nonzero weight) is in debt,
  the candidates with the least debt ``n`` are eligible: they are the first to reach
  positive credit when rounds are added. When such a grant is made, ``n`` rounds are added to
  every member of the level at once: ``debt := max(debt - n, 0)``, and a member whose debt
  was below ``n`` starts a fresh round (``used := 0``), so a member keeps at most one round
  of credit. No grant is lost waiting for refills, and a group whose only input is in debt
  still takes its group share: the long-run shares equal the weights for any weight of 1 or
  more and any packet length.
* **Order.** The input (group) granted last keeps priority while it requests and has positive
  credit, so a source sends several packets in one chunk; otherwise the next eligible member
  in cyclic order after it wins. Behind a partial last word (the grant for slot 1) the last
  winner keeps no priority at either level: the next eligible member in cyclic order wins,
  and the last winner only when it is the only one, so that the next packet comes from
  another input and shares the cycle. This costs an ID byte per packet under contention
  (FIGURE ``funnel_id_bytes_random_pkt_w16`` 0.0368 and ``funnel_id_bytes_random_pkt``
  0.0409 of the stream bytes at ``W`` 64, weights of 16 and the reset weights, ``make test``)
  and changes no share: the
  credits are the same. Weights come from ``FUN_WEIGHT0..2`` (input) and ``FUN_GROUP_WEIGHT``
  (group).
* **Weight 0.** An input or group of weight 0 is served, round robin, only when no member of
  its level with a nonzero weight requests; it is not charged. A grant held for it (Intake)
  was decided so and is taken even if a member with a nonzero weight requests by then.
* **Flush priority.** A requesting input in flush wins over every other input (lowest index
  first), whatever its credit; it is still charged, so it repays the words in later rounds,
  and no rounds are added for that grant. Debts saturate at 63 rounds. A flush that the
  power controller asked for also holds the intake, from its pulse until the arbiter takes
  its marker (or the flush completes), for at most 63 cycles after the last such pulse:
  meanwhile inputs that are not in flush do not request, so no packet of another input
  starts while the flushed input's words are on their way through the source, and its first
  word never waits behind another input's packet (up to ``P - 1`` words otherwise). A packet
  that is open when the hold starts runs to its end; inputs in flush keep their order. The
  other inputs wait for the hold (about 20 cycles per core quiesce at the stated clocks); a
  source that never returns its marker stalls them for 63 cycles once.
* **Grant held.** After the first word of a packet the same input is taken until its
  ``eop``; a word that is late inside a packet (FIFO momentarily empty) stalls the funnel
  input side but never lets another input in.

Fairness argument
^^^^^^^^^^^^^^^^^

Consider one level whose candidates in a set ``S`` request without pause. Rounds are added to
all members together, ``n`` at a time, and only when every member of ``S`` is in debt; so
between two additions every member of ``S`` is granted while its credit is positive and
takes, per round added, ``w_k`` words within its debt bound. Let ``R`` be the rounds added up
to some time: member ``k`` has then taken ``R w_k`` words minus its credit, which stays
between ``-P`` and ``w_k``. Its long-run share of the level is therefore
``w_k / sum(w_j, j in S)``, for any weights of 1 or more and any packet length. The group
level gives group ``g`` the share ``gw_g / sum(gw_h)`` of the requesting groups in the same
way; a group's grant never waits for its inputs' credits, because the input level adds the
rounds it needs in the same cycle. A continuously requesting input thus gets
``(gw_g / sum gw) x (w_k / sum w)`` of the input words (flush-priority words aside).

No starvation: an enabled input of nonzero weight that keeps a word waiting is eligible at the
input level at the latest once the other members' debts exceed its own, that is after at most
its debt in rounds (at most ``ceil((P - 1) / w_k) + 1``) during which each other member takes
at most ``w_j + P`` words per round; its group likewise within a bounded number of group
rounds. Both bounds are finite, so the input is granted within a bounded number of words,
plus the words of flushes (each bounded by the flushed input's FIFO contents), the holds of
power flushes (at most 63 cycles each) and the cycles the output is backpressured.

Held grants (Intake, slot 1) keep both arguments: a held grant is decided at its slot-1 pick
by the same rules (positive credit, or the least debt with its rounds, which are added when
it is taken), and the only word counted between the decision and the grant is the open
packet's own last word, as for any grant decided behind a partial last word; so credits
stay between ``-P`` and ``w``. A held grant that flush priority won is a flush grant, also
when it is taken after the input's flush has completed: its packet (at most ``P`` words) is
flush words, charged and repaid in later rounds like any other. A grant is therefore in
flush or not according to the cycle it was decided in, not the cycle it is taken in.

Measured by ``make test`` (tests ``funnel_wrr``, ``funnel_wrr_s3``, ``funnel_small_wrr``,
``funnel_starve``, ``funnel_small_starve``), with every input saturated by random packets:
the share of every input equals ``funnel_wrr_model`` within a tolerance derived per member
from the credit range ``[-P, w]`` at both levels and the run length, for the reset weights,
random weights of 1 to 8 (with the system group's single input at weight 1) and weights of 1
among weights of 64, in both configurations.

Formatter
---------

**Pack stage.** Its input is the pair in the skid buffer; it writes one byte vector and its
length into the vector register when that is empty or being taken.

* **ID bytes.** A packet start is preceded by its input's ID byte when it opens a chunk: when
  no chunk is open (after a flush marker or a sync frame) or the open chunk belongs to another
  input. A packet of the input whose chunk is open continues that chunk without an ID byte,
  which the stream grammar allows. Slot 1 gets an ID byte when its input differs from slot 0's.
* **Compaction.** The vector is ``[ID] slot 0 bytes [ID] slot 1 bytes``: slot 1 and its ID
  byte are shifted up by the bytes of slot 0 and its ID byte (1 to ``W/8`` positions), at
  most ``2 W/8 + 1`` bytes.
* **Sync frames.** At enable (``FUN_CTRL.EN`` rising) and once ``FUN_SYNC_PERIOD`` bytes (at
  least 64) have been counted since the last sync frame started, the next packet start waits:
  the pack stage first writes a vector of ``FUN_PAD`` up to the next word boundary and eight
  ``FUN_SYNC_BYTE``, and closes the chunk, so the next byte is an ID byte. When the period is
  reached inside slot 0's bytes, the pair is split: slot 0 goes alone, then the sync frame,
  then slot 1 as a packet start. Counted bytes are ID bytes, packet bytes and the sync frame;
  pads are not. The count runs ahead of the output (bytes packed, not bytes written out), so
  a packet whose first word is read after the period has left on ``out`` always gets its
  sync frame first.
* **Flush markers.** A marker appends ``FUN_PAD`` up to the word boundary and closes the
  chunk. Any marker pads, also one that a source wrote on its own (a flush through the
  encoder's ``ITE_FLUSH``).
* The pack stage keeps the stream position modulo ``W/8`` itself, so pads are sized without
  the accumulator's count.

**Accumulator stage.** The accumulator holds ``ACC_B = W/8 - 1 + VEC_B`` bytes (24 at
``W = 64``, 14 at ``W = 32``; ``VEC_B`` is the longest vector, 17 and 11) and its byte count;
bytes above the count are zero. The output word is the accumulator's low ``W`` bits, offered
while the count is at least ``W/8``; when it is taken the accumulator shifts down one word.
``out.ready`` low only stops that shift, so no byte is lost under backpressure. A vector is
appended at the count (after this cycle's shift) when it fits; with less than a word held
every vector fits, so the output never waits for room.

**Marker points.** When a marker's pad is appended, the count is at a word boundary; the
accumulator notes, for the marker's input, the words ahead of that point (at most
``ACC_B / (W/8)``, 3) and counts them down as words leave. ``marker_done`` pulses for the input
in the cycle in which the last of them leaves (or in the cycle after the pad, when none is
ahead). Vectors
behind the marker are appended meanwhile; a second marker of the same input before the
first completed moves the point to its own, later one.

Flush protocol
--------------

Requests come from a ``FUN_FLUSH`` write (named inputs, SYNC if bit 31), from the sink
(``sink_flush_req_i``: every usable input, with SYNC) and from the power controller
(``pwr_flush_req_i[k]``, with SYNC). Per input:

#. Idle input, request: at the edge that takes the request ``src_flush_sync_o[k]`` takes
   the request's SYNC flag and ``src_flush_req_o[k]`` rises, so the pulse is high in the
   next cycle with the flag valid. The source link samples the flag with the pulse in the
   trace domain and sends the pulse through one of two pulse synchronizers, flush with SYNC
   or flush without (:doc:`architecture`, Clock-domain crossings), so the SYNC choice
   reaches the source with the request and needs no lead over the pulse. The flag stays
   stable from the pulse until the marker returns.
#. From the pulse on, the input has arbitration priority; a power flush also holds the
   intake until its marker is taken (Arbitration, Flush priority).
#. The source closes its message (with ``SYNC_END`` when asked), the packetizer writes the
   flush marker; when the marker reaches the formatter, the word is padded, and in the cycle
   in which the last word up to the marker leaves (``out.valid`` and ``out.ready``) the
   flush of ``k`` completes: ``pwr_flush_done_o[k]`` pulses in that cycle if the power
   controller asked (the formatter's marker point registers ANDed with ``out.ready``, so the
   power controller accepts at the edge that takes that word), ``FUN_FLUSH`` reads the bit
   clear from the next cycle, and ``sink_flush_done_o`` pulses in the next cycle once every
   input flushed for the sink has completed. With no word ahead of the marker point (the
   bytes before it had all left) the completion comes in the cycle after the pad.
#. A request for an input already in flush joins it when it needs no SYNC or the flush in
   progress has one; otherwise it is queued and started right after (its pulse in the cycle
   after the marker's completion), so a source never gets a second pulse before its marker
   came back. A request in the cycle in which the marker completes is queued too: the flush
   it would join is already complete, and its SYNC flag is kept with it.
#. A request for an input that is not usable (Power-controller status: disabled by
   ``FUN_CTRL.EN`` or ``FUN_SRC_EN[k]``, absent by ``SRC_PRESENT[k]``, or a core whose channel
   is quiesced, ``pwr_core_off_i[i]``) and not in flush completes at once (power done in the
   next cycle): no marker of it would be read, as a quiesced core's clock is gated until its
   channel leaves ``Q_EXIT``, and that core was flushed with SYNC by its own quiesce. A sink
   flush with no usable input completes at once. So a sink stop or a ``FUN_FLUSH`` write
   while a core is quiesced completes without that core.

Latency from a power request to the pulse: 1 cycle. From the marker taken by the arbiter
(cycle ``t``) to ``pwr_flush_done_o``: skid register, pack stage (the pad) and accumulator put
the padded word on ``out`` in ``t + 3`` and the done pulses in that cycle with ``out.ready``
high; each further word ahead of the marker point (up to 2 more, behind other inputs' bytes)
adds one cycle: 3 to 5 cycles, the done taken at the edge that ends that cycle.

``empty_o`` (and ``FUN_STATUS[0]``) is high when no input offers a word, the arbiter is not
inside a packet, the skid buffer, the pack stage and the vector register are empty, the
accumulator holds no byte and no marker point is pending. A partial word in the accumulator
keeps the funnel non-empty until a flush pads it out.

Power-controller status
-----------------------

The subsystem quiesce (:doc:`pwr`, Subsystem quiesce) waits for the funnel to be empty and
flushes inputs again to pad a partial word; two outputs tell it what it needs.

* Input *k* is **usable** when a flush of it returns a marker: ``FUN_CTRL.EN`` and
  ``FUN_SRC_EN[k]`` set, ``SRC_PRESENT[k]`` set, and, for a core's input, the core's channel
  not quiesced (``pwr_core_off_i[i]`` low: a quiesced core's clock is gated, so its source
  would never answer the flush). ``pwr_usable_o`` gives the usable inputs of the cycle, from
  the enables and ``pwr_core_off_i`` in force then; the power controller waits for the
  sources of usable inputs only (:doc:`pwr`, Subsystem quiesce). The arbiter's grants do not
  depend on ``pwr_core_off_i``.
* ``pwr_empty_o`` is ``empty_o`` without the words of an input that no grant will take:
  high when no input that may start a packet (``FUN_CTRL.EN`` and ``FUN_SRC_EN[k]`` set, or
  its flush in progress: Arbitration) offers a word, the arbiter is not inside a packet, and
  the skid buffer, pack stage, vector register and accumulator hold nothing, as for
  ``empty_o``; when no input is usable, a partial word in the accumulator with no
  marker point pending does not count either, since no flush could pad it. The words of a
  disabled input stay in its FIFO, and such a partial word in the accumulator.
* ``pwr_tail_o[k]`` (from registers) is set in the cycle after the arbiter takes a word of
  input *k* that is not its flush marker, and cleared in the cycle after it takes input *k*'s
  marker; it reads 0 in every cycle in which input *k* is not usable (the enables and
  ``pwr_core_off_i`` in force in that cycle: a flush of it would complete at once without a
  marker, or not at all). When
  the last item the arbiter took was not a marker and no usable input has its own tail set
  (the last bytes came from an input disabled since, or from a core quiesced since), every
  usable input reads 1: a flush of
  any of them pads the word. So after the marker of a flush with nothing taken behind it the
  input reads 0, and a source that writes while its flush is pending reads 1 once those
  bytes are taken, before that flush completes (its marker is ahead of them).

Latency and throughput
----------------------

* An input word taken in cycle ``t`` is in the skid buffer in ``t + 1``, in the vector
  register in ``t + 2`` and in the accumulator in ``t + 3``; if it completes a word, that
  word is offered in ``t + 3``.
* The intake reads up to two words a cycle (Intake), so partial last words, ID bytes, pads
  and sync frames do not cost output cycles while another input is eligible: at full load
  the output carries one word per cycle. An input that is the only one requesting is read at
  one word per cycle (its FIFO shows one word), so the output then runs at that input's
  byte rate.
* Measured by ``make test`` with every input saturated, 20,000 cycles, reset weights (test
  names in brackets, FIGURE lines of the runner):

  .. list-table::
     :header-rows: 1

     * - Traffic
       - ``W = 64`` (main)
       - ``W = 32`` (smallest)
     * - 40-byte packets (``funnel_tput``, ``funnel_small_tput``)
       - 1.0000
       - 1.0000
     * - random packets of 2 to 40 bytes (``funnel_tput_rand``, ``funnel_small_tput_rand``)
       - 0.9999
       - 0.9996
     * - 40-byte packets, all weights 16 (``funnel_tput_w16``, ``funnel_small_tput_w16``)
       - 1.0000
       - 1.0000
     * - random packets, all weights 16 (``funnel_tput_rand_w16``,
         ``funnel_small_tput_rand_w16``)
       - 1.0000
       - 1.0000
* At ``W = 64`` and 400 MHz one word per cycle is 3.2 GB/s, above the 1.4 GB/s the
  architecture's budget needs for the main configuration.

Timing
------

The arbiter's cycle holds: the requests (from ``in.valid``), per level the pairwise 6-bit
debt comparisons, a cyclic pick over at most four members and the group pick (the power
flushes' intake hold, a register, masks the requests first), the flush and held-grant
overrides, the winner's ``NUM_SOURCES``-way word multiplexer with the byte mask
into the skid register, and the readies; the credit update adds a 6-bit subtraction and up
to two 8-bit word counts per member after the pick (the refills of a held grant come from
registers recorded at its slot-1 pick). The pack stage's cycle holds: the slot 0 / slot 1
multiplexer, the ID-byte multiplexer, the 17-bit period comparison, a byte shifter of
``W/8 + 1`` bytes by 1 to ``W/8`` positions and the vector length adds, into the vector
register. The accumulator's cycle holds: the one-word shift, a 5-bit fit comparison, a byte
shifter of ``VEC_B`` bytes by 0 to ``ACC_B - 1`` positions and the OR, into the accumulator.
The output word is a register.

Measured by ``make synth-unit UNIT=funnel`` with ``CONFIG=main`` and ``CONFIG=smallest``
(ASAP7, top ``idl_funnel_flat``, every input built, 30 % of the period as delay on every
port). Main configuration: 12,552 cells, 1,514 um2 after
synthesis; at the slow corner the worst setup slack is +63 ps, on the port-to-port path
``in_valid_i`` to ``in_ready_o`` (which inside ``idl_dts`` has the whole period from the
FIFO's register to its read pointer), +240 ps from an input to a register and +798 ps
register to register (group credit update); the fast corner and hold have positive slack.
In the smallest configuration: 5,352 cells, 678 um2, worst setup slack +216 ps at the slow
corner (the same port-to-port path), +1,281 ps register to register. The same figures hold
after floorplan (sizing repair) in both.

Assertions
----------

In ``dv/assert``, bound by ``bind_trace.sv``:

* ``idl_funnel_arb_chk``: each input's word held stable until taken; a word taken only when
  offered; a packet's first word taken only from an input that is enabled or in flush; at
  most two words a cycle, two only as the open packet's last word and another input's packet
  start; no other input taken while a packet is open except in its ``eop`` cycle; group pick,
  two-level pick and winner one-hot or zero, naming only requesting inputs, and some input
  picked whenever one requests; a requesting input in flush wins the grant; while the intake
  is held only an input in flush starts a packet; pairs pushed only
  into a skid buffer with room; inside a packet slot 0 is the open packet's word; slot 1 only
  behind a partial last word, of another input, never a marker; while a grant is held no
  packet is open, and the next grant goes to the held input when it offers a word and may
  start a packet, unless an input in flush requests.
* ``idl_funnel_fmt_chk``: output word stable until taken and offered exactly when a full
  word is held; accumulator count within capacity, reduced by one word per word out and
  increased by exactly the vector appended; bytes above the count zero in the accumulator
  and in the vector register; appended bytes placed at the count; the pack stage's stream
  position equal to the bytes held and pending modulo a word; slot 1 only behind a partial
  slot 0 that is not a marker; a split pair held; sync frames at a word boundary, taking no
  pair and followed by an ID byte; no packet start packed while a sync frame is due; a marker
  leaves the position at a word boundary; ``marker_done`` for an input exactly when the output
  word count, the word taken in that cycle included, reaches the words that were ahead of its
  marker point (counted in the checker from the output words).
* ``idl_funnel_flush_chk`` (bound to ``idl_funnel``, Flush protocol; it reads the flush
  ports, the ``FUN_FLUSH`` request of the register block and the enables in force), with
  input *k* in flush from its pulse to the cycle in which its marker completes, and usable as
  in Power-controller status in the cycle of the request: flush pulses of one cycle; no
  second pulse to an input before its marker returned; the SYNC level stable from the cycle
  of the pulse until the marker returns; a power done only for an open power request; sink
  done of one cycle. For an input not in flush: a request (a ``FUN_FLUSH`` write naming it, a
  sink flush while it is usable, a power request) pulses it in the next cycle when it is
  usable (``a_idle_pulse``); no pulse follows in the next cycle when it is disabled or absent
  (``a_disabled_no_pulse``) or a core with ``pwr_core_off_i[i]`` high (``a_off_no_pulse``),
  whatever the request; and a power request of an input not usable is done in the next cycle
  (``a_pwr_at_once``).
* ``idl_funnel_pwr_chk`` (bound to ``idl_funnel``, Power-controller status), with input *k*
  usable when ``FUN_CTRL.EN``, ``FUN_SRC_EN[k]`` and ``SRC_PRESENT[k]`` are set and, for a
  core's input, ``pwr_core_off_i[k]`` is low, all in the same cycle: ``pwr_usable_o`` equals
  that in every cycle; ``pwr_tail_o[k]`` reads 0 in a cycle in which input *k* is not usable,
  and for a core whose ``pwr_core_off_i`` bit is high; after a word of input *k* that is not
  its marker was taken it reads 1 while the input is usable, after its marker was taken
  alone it reads 0, and it always equals a model of the rule kept in the checker (a word of
  the input sets its tail, its marker clears it, and every usable input reads 1 when the
  last item taken was not a marker and no usable input has its own tail, as when the last
  bytes came from an input disabled or a core marked off since); ``pwr_empty_o`` only with no
  word offered by an input that is enabled or in flush (whatever ``pwr_core_off_i``), no
  packet open, the skid buffer empty and no full word offered, and with an input usable only
  with the formatter empty; ``pwr_empty_o`` high whenever ``empty_o`` is, and whenever no
  such word is offered, no packet is open and the skid buffer and formatter hold nothing, or,
  with no input usable, at most a partial word with no marker point pending.

No liveness (starvation) property is asserted in the checkers; the funnel testbench checks
the wait of every input against a bound (``funnel_starve_chk``).

What was run
------------

With a quiesced core's input not usable for any flush (the RTL of commit ``4c997ee``), the
bench deciding each flush request's outcome from the enables and ``pwr_core_off_i`` of the
request's cycle, and ``idl_funnel_flush_chk`` bound to ``idl_funnel``: ``python3
dv/run_tests.py --filter '^funnel_'`` ran the 42 runs of ``dv/funnel/tests.list`` (the 40
before and ``funnel_flushoff``, ``funnel_small_flushoff``): all passed. Flush requests for an
enabled core marked off in the request's cycle, each completed at once with no pulse, as the
bench counts them (``FUN_FLUSH``, power, cores left out of a sink flush; of those, with
``pwr_core_off_i`` changed at the request's edge): ``funnel_flushoff`` 56, 16, 40 (8), and 8
sink flushes with no usable input; ``funnel_small_flushoff`` 8, 4, 4 (2), and 2;
``funnel_random_coreoff`` 296, 44, 168 (4); ``funnel_small_random_coreoff`` 77, 22, 43 (2);
the pwrstat runs 8 to 30, 3 or 4, 7 to 15 (none). With the bench before it, which expected a
pulse to every core in such a flush, the seven pwrstat and ``_coreoff`` runs failed on that
RTL (a ``FUN_FLUSH`` or a sink flush done before the core's marker). The top-level runs
``top_flush``, ``top_flush_live``, ``top_flush_s3``, ``top_stop_flush`` and
``top_msink_stop`` (both configurations, 10 runs) passed with the checker bound. Faults
planted in copies of the RTL files, built outside ``rtl/`` (main configuration, not
``dv/mutants``), each run with ``funnel_flushoff``, ``funnel_random_coreoff`` and a third
test: ``pwr_core_off_i`` left out of the usable inputs of the flush unit fails
``a_off_no_pulse`` in all three (``pwrstat`` the third), and with the checker not bound the
bench's own check of the pulse fails; the funnel's ``pwr_core_off_i`` bits connected to the
flush unit's last inputs instead of the cores' fails ``a_off_no_pulse`` in ``funnel_flushoff``
and ``funnel_random_coreoff`` (``funnel_flush`` passes: no core is marked off in it); the
power done of a request that completes at once in the request's own cycle fails the bench's
check of the next cycle in all three (``srcen`` the third).

Before it:
With ``pwr_core_off_i`` in the usable inputs (the RTL of commit ``ef56cbf``), ``python3
dv/run_tests.py --filter '^funnel_'`` ran the 40 runs of ``dv/funnel/tests.list`` (the 37
before and ``funnel_pwrstat_s2``, ``funnel_random_coreoff``, ``funnel_small_random_coreoff``)
with ``idl_funnel_pwr_chk`` checking ``pwr_usable_o`` and the tails of cores marked off, and
``funnel_pwr_model`` counting ``pwr_core_off_i``: all passed. The pwrstat runs reach the rule
for the last bytes with a core marked off among the inputs of the last words taken (94 cycles
in ``funnel_pwrstat``, 128 in ``funnel_pwrstat_s2``, 177 in ``funnel_small_pwrstat``, the
counts the bench prints); the
``_coreoff`` runs of the random test reach it only in the smallest configuration (129 cycles),
since in main another usable input almost always has its own tail. On a copy of the tree with
the funnel's usable inputs not masked by ``pwr_core_off_i``, ``funnel_pwrstat`` failed
``a_tail_core_off`` and ``funnel_random_coreoff`` failed ``a_usable_exact``.

Before it: the runner ``dv/run_tests.py`` (as ``make test`` calls it) ran the funnel's test list
(``dv/funnel/tests.list``, 33 runs in both configurations: throughput, weighted round
robin, starvation, chunk continuation, flush, overlapping flushes, source enable, reset and
strict sync-frame runs) with the checkers of this page bound; all passed, with the
grant-order model checking held grants (Intake, slot 1) in every run (the two
``slot1_same_strict`` runs repeat ``funnel_tput_rand`` and ``funnel_small_tput_rand``). The
same bench with seeds 11 to 25 of the random, overlap, flush, reset, srcen, chunk,
tput_rand, tput_rand_w16, wrr and starve tests (300 runs, both configurations, not in the
list) passed too. So did the top-level runs ``top_kernels``, ``top_multi_a``,
``top_random_s1``, ``top_flush``, ``top_flush_live``, ``top_stop_flush``, ``top_flush_s3``,
``top_wrap`` and ``top_readout`` in the configurations the list gives them. Verilator
``-Wall`` and slang lint, the Verible format check and ``make elab`` are clean for both
configurations. Five one-line faults (slot 1 read from the open packet's own FIFO, no ID
byte before slot 1, no refills, a marker completed at once, slot 1 not held for a sync frame
due within slot 0) were each caught, by a checker of this page or by the funnel testbench;
a sixth (the last granted input never keeping priority), which changes chunk lengths and
not shares, is caught by the bench's grant-order model (``funnel_arb_model``) and by the
ID-byte bound of ``funnel_tput_w16``. Two faults of the held grant were caught the same way:
the refills of the current pick applied instead of those recorded at the slot-1 pick
(``funnel_arb_model`` in every run tried), and the held grant taken over a requesting input
in flush (``idl_funnel_arb_chk`` and the model).

With the flush pulse at the request edge, the done in the cycle of the last word and the power
flushes' intake hold, the list's 33 runs passed again with the checkers and the model updated
to this page, and so did ``make formal-funnel_arb`` (every task, ``a_hold`` included).
