Formal proofs
=============

``make formal`` proves properties of seven small control blocks and of the lock machine of
the debug authentication unit with SymbiYosys. Each block has
a property module ``dv/formal/<block>/idl_<block>_fv.sv`` and one ``.sby`` file of the same
name. Every property but one (the funnel's credit bound) is also a concurrent assertion,
in the block's bound checker in ``dv/assert`` or, for the funnel's wait bound, in the funnel
testbench. The Verilator testbenches run these (`Concurrent twins`_).

.. contents::
   :local:

How a proof runs
----------------

``make formal`` runs ``make formal-<block>`` for ``fifo_sync``, ``skid``, ``reg_arb``,
``sink_mem_axi``, ``funnel_arb``, ``sync_pulse``, ``cdc_req_ack`` and ``auth_lock``. Each one
runs every task of ``dv/formal/<block>/<block>.sby`` (``sby -f``, ``JOBS`` tasks in parallel, work folders and
a log under ``FORMAL_BUILD``, default ``build/formal``). The target fails unless every task's
status file says ``PASS``. ``FAIL``, ``UNKNOWN``, ``TIMEOUT``, ``ERROR``, no status at all or a
``.sby`` with no tasks all fail the target.

* **Prove tasks** use ``abc pdr``. PDR either finds an inductive invariant (an unbounded proof,
  so no depth has to be chosen) or returns a counterexample. A bounded check (``bmc``) or a
  k-induction that does not close is never counted as a proof.
* **Cover tasks** (``smtbmc yices``, to the depth given in the ``.sby``) must reach every cover
  statement. These show that the environment's assumptions allow the behaviour the
  properties are about (a full FIFO, a held grant, four bursts outstanding, a long wait), so a
  proof cannot pass because the assumptions are too tight.

**Form of the properties.** The properties are immediate assertions, or clocked
``assert property`` statements whose body is a single Boolean expression. This Yosys's
``read_slang`` rejects an implication (``|->``: "unsupported SVA feature") and the system
function ``$onehot0``. So each property is written as ``!rst_ni || <expression>``, which is
evaluated on sampled values as in SVA, and ``(x & (x - 1)) == 0`` replaces ``$onehot0``.
``$past`` elaborates, but its meaning in this flow was not checked. So where a property
needs an earlier cycle, the property module keeps that value in a register of its own.

**Harness.** The property module is the top level. It instantiates the block (through
interface instances where the block has interface ports, since ``read_slang`` refuses a top
with interface ports), leaves every input free and states the environment as assumptions.
Reset is assumed low in the first cycle. In the single-clock proofs it is free after that, so
every property also holds across resets under traffic. Only the harness's own registers rely
on initial values; the RTL does not. A few properties read internal state of the block
through hierarchical names (the funnel's credits, the memory sink's queue readies, the
register arbiter's owner). The block's page names that state.

**Where the properties come from.** They come from the unit pages (:doc:`common_cells`,
:doc:`regs_uarch`, :doc:`sink_mem`, :doc:`funnel`) and from the interface rules in ``rtl/if``,
not from the RTL. The RTL was not changed.

Results
-------

Each proof below was run with ``make formal`` on this tree, and every task returned ``PASS``.
The whole target took 1 min 45 s of CPU time (``time make formal JOBS=1``, user plus system).
The machine was shared with other builds, so the wall-clock times mean little: 4 min 2 s for
the whole target, and PDR's own (wall-clock) times in the same run were ``fifo_sync`` 0.9 s
and 2.0 s, ``skid`` 0.1 s, ``reg_arb`` 0.8 s, ``sink_mem_axi`` 39.8 s, ``funnel_arb`` prove
0.8 s, credit 35.2 s and starve 67.4 s, ``sync_pulse`` 5.2 s and ``cdc_req_ack`` 25.0 s.
``auth_lock`` came later and was run on its own, ``time make formal-auth_lock JOBS=2``:
every task ``PASS``, 2 min 7 s of CPU time (user plus system), 1 min 47 s wall-clock, with
the tasks' own wall-clock times prove_level 58 s, prove_nonce 105 s, prove_accept 5 s,
prove_rng 5 s and cover 61 s.

.. list-table::
   :header-rows: 1

   * - Block and tasks
     - Parameters and environment
     - Engines
   * - ``fifo_sync`` prove_d3, prove_d4, cover_d3
     - ``W`` 4, ``DEPTH`` 3 (the index wraps at a non-power of two) and 4 (the memory
       sink's queues)
     - abc pdr; smtbmc yices, depth 12
   * - ``skid`` prove, cover
     - ``W`` 4
     - abc pdr; smtbmc yices, depth 10
   * - ``reg_arb`` prove, cover
     - full widths (the block has no parameters): 17-bit address, 32-bit data
     - abc pdr; smtbmc yices, depth 12
   * - ``sink_mem_axi`` prove, cover
     - the unit's constants: ``MAX_OUTSTANDING`` 4, 40-bit address, 64-bit data
     - abc pdr; smtbmc yices, depth 16
   * - ``funnel_arb`` prove, cover
     - ``NUM_CORES`` 2, ``NUM_TAPS`` 1 (two members at the instruction input level, three
       groups), ``W`` 32, packets of 1 to 3 words; configuration free in every cycle
     - abc pdr; smtbmc yices, depth 14
   * - ``funnel_arb`` credit
     - as prove; constant configuration, no flush, weights 0 to 2
     - abc pdr
   * - ``funnel_arb`` starve, cover_starve
     - as prove, packets of 1 or 2 words; constant configuration, no flush, weights 0 or 1
       (input 0 and its group 1); bound 108
     - abc pdr; smtbmc yices, depth 14
   * - ``sync_pulse`` prove, cover
     - two free clocks (``multiclock on``)
     - abc pdr; smtbmc yices, depth 40
   * - ``cdc_req_ack`` prove, cover
     - two free clocks (``multiclock on``), ``REQ_W`` 1, ``RSP_W`` 1
     - abc pdr; smtbmc yices, depth 40
   * - ``auth_lock`` prove_level, prove_accept, prove_nonce, prove_rng, cover
     - ``idl_auth`` with ``idl_auth_regs`` at full widths (64-bit nonce and response,
       128-bit key), ``DEVICE_ID`` 0x11D75001; ``idl_siphash`` replaced by a timing model with
       a free tag (below); every SoC input free in every cycle
     - abc pdr; smtbmc yices, depth 48

Blocks and properties
---------------------

idl_fifo_sync
^^^^^^^^^^^^^

Environment: none beyond reset. ``in_valid_i``, ``in_data_i`` and ``out_ready_i`` are free in
every cycle, so the input rule (a word held until taken) is not assumed.

* ``a_count_range``, ``a_count_moved``: the words held (pushes minus pops, counted in the
  harness) stay within ``DEPTH`` and equal ``count_o``.
* ``a_no_overflow``, ``a_no_underflow``: ``in_ready_o`` is low exactly when ``DEPTH`` words are
  held (also while a word leaves in that cycle), and ``out_valid_o`` is high exactly when a word
  is held.
* ``a_out_held``: an offered output word stays offered, with the same data, until it is taken.
* ``a_track_inside``, ``a_track_order``: data order. The free input ``track_i`` picks any one
  pushed word; the harness records its value and the number of words ahead of it. That word
  stays inside until the words ahead of it have left, and is then the output word, with its
  value. Since the word is arbitrary, this covers every word: none is lost, duplicated or
  reordered.

idl_skid
^^^^^^^^

Environment: none beyond reset.

* ``a_held_bound``, ``a_valid_held``, ``a_ready_full``: at most two words are held;
  ``out_valid_o`` is high exactly when a word is held; ``in_ready_o`` is low exactly when two
  words are held.
* ``a_ready_drain``: after a cycle with ``out_ready_i`` high, ``in_ready_o`` is high (full
  throughput).
* ``a_latency``: a word taken while the buffer is empty is the output word in the next cycle.
* ``a_out_held``, ``a_track_inside``, ``a_track_order``: as for the FIFO.

idl_reg_arb
^^^^^^^^^^^

Environment: the ``idl_reg_if`` rules (``rtl/if/idl_reg_if.sv``), assumed for both hosts and
for the fabric. A host holds ``req`` with a stable command until ``ack`` and drops ``req`` in
the cycle after ``ack``. The fabric acks only while ``req`` is high, at the earliest in the
cycle after ``req`` rises, for one cycle. ``rdata`` and ``err`` are free. In simulation
``idl_reg_arb_chk`` asserts the hosts' ``req`` rules and ``ack`` only with ``req``; the
hosts' command stability and the fabric's ``ack`` timing are assumed here and not checked by
that checker.

* ``a_bus_held``, ``a_bus_drop``: towards the fabric the arbiter keeps the same rules
  (``bus.req`` is held with a stable command and owner until ``ack``, and is low in the cycle
  after ``ack``).
* ``a_bus_cmd``: the command on ``bus`` is the granted host's, and that host is requesting.
* ``a_one_ack``, ``a_ack_forward``, ``a_ack_owner``, ``a_rsp_pass``: a fabric ack goes to
  exactly one host, the granted one, in the same cycle, with ``rdata`` and ``err`` passed
  through.
* ``a_idle_grant``: an idle arbiter with a request raises ``bus.req`` in the next cycle.
* ``a_round_robin``: with both hosts requesting at an idle arbiter, the host that was not
  granted last wins.
* ``a_wait_bound``: during one request a host sees at most one access of the other host
  completed before its own ack (no starvation; the wait is at most one access of the other
  host).

idl_sink_mem_axi
^^^^^^^^^^^^^^^^

The memory sink's AXI write master, with its outstanding-burst credit counter. Environment:
every input is free (descriptor queue head, beats, ring space check, start, configuration,
and the slave's ``AWREADY``, ``WREADY``, ``BVALID``, ``BRESP``, ``BID`` and read channels),
with three exceptions. The slave keeps AXI4's write-response dependency (AMBA AXI protocol
specification, write response dependencies): while a burst is outstanding, ``BVALID`` comes
only in a cycle after that burst's AW and ``WLAST`` handshakes. With no burst outstanding,
``BVALID`` is free (a stray response). A descriptor has 1 to 16 beats. The buffer's head beat
stays offered, with its data, until it is popped.

* ``a_outst_limit``, ``a_outst_count``: at most ``MAX_OUTSTANDING`` (4) bursts are
  outstanding, and ``outstanding_o`` equals bursts issued minus responses taken. A response
  with no burst outstanding is not counted.
* ``a_issue_credit``: a burst is issued only with fewer than four outstanding.
* ``a_issue_room``: an issued burst finds room in the write-data queue and the response queue
  (``u_wq``, ``u_bq`` ``in_ready_o``).
* ``a_no_issue_err``, ``a_halt_held``: nothing is issued while a bus error of the capture is
  logged, nor in a failing response's cycle. The halt holds until the next start.
* ``a_aw_held``: ``AWVALID`` stays high with a stable AW payload until ``AWREADY``.
* ``a_busy``: ``busy_o`` is high while a burst is outstanding.
* ``a_w_issued``, ``a_w_last``, ``a_w_strb``: ``WVALID`` comes only for an issued burst whose
  ``WLAST`` has not been sent. ``WLAST`` is on exactly its beat ``AWLEN``, in issue order,
  and ``WSTRB`` is full except on the last beat of a burst whose last beat holds only its low
  half (``STRB_HALF``). The harness checks this against a reference queue of the issued
  descriptors.
* ``a_w_beat``, ``a_w_held``: every W beat is the buffer's head beat, popped exactly when it
  is sent, and ``WVALID`` stays high with a stable beat until ``WREADY``.

The first run, without the write-response assumption, failed ``a_issue_room``. The trace has
a slave that answers two bursts before their write data was sent. The response queue frees
places, further bursts are issued, and the write-data queue, which holds bursts until their
``WLAST``, gets a fifth entry and refuses it. Such a slave breaks AXI4, so the property was
missing an assumption; the RTL is not wrong. It does mean that the master is not robust
against such a slave: :doc:`known_issues` has a line on this.

idl_funnel_arb
^^^^^^^^^^^^^^

The funnel's input arbiter, with its group level and its three input levels of
``idl_funnel_drr``. Environment: each input is a FIFO read side keeping the
``rtl/if/idl_word_if.sv`` rules. A word is held (valid and every field) until taken; every word
of a packet but the last is full; the last has 1 to ``W/8`` bytes and ``eop``; a flush marker
has ``eop``, no bytes, and comes only between packets. Packets are at most ``PKT_MAX`` words
(3 in prove and credit, 2 in starve; the page's packets are up to 10 words at ``W`` 32). The
skid buffer's ready is free.

Task prove, with the enables, weights and flush flags free in every cycle:

* ``a_ready_valid``, ``a_push_room``: a word is taken only when offered, and a pair is pushed
  only into a skid buffer with room.
* ``a_take_slots``: the words taken are exactly the inputs named by the pushed slots. Every
  word taken is in a slot, and there are at most two words a cycle.
* ``a_slot0``: slot 0 carries its input's word with the bytes above ``nbytes`` cleared, its
  byte count and marker flag, and ``sop`` exactly when the word starts a packet.
* ``a_slot1``: slot 1 comes only behind a partial last word (not a marker) in slot 0. It is
  from another input, starts a packet, is never a marker, and carries its masked word and
  byte count.
* ``a_one_start``: at most one packet starts per cycle.
* ``a_packet_held``, ``a_locked``: while a packet is open, only its input is taken in slot 0
  (slot 1 aside), and ``locked_o`` is high exactly then.
* ``a_start_ok``: a packet starts only from an input that is enabled or in flush.
* ``a_flush_first``: a packet start passes over an input in flush offering a packet start
  only for a lower input in flush (Flush priority, lowest index first).

Task credit, with a constant configuration after reset, no flush and weights of 0 to 2:

* ``a_credit``: at both levels every member of nonzero weight ``w`` keeps ``used < w`` and a
  credit ``(w - used) - debt * w`` of at least ``-PKT_MAX`` (Arbitration, Credit: the debt
  reaches ``ceil((P - 1) / w)`` rounds plus one word). The page's fairness argument rests on
  this bound (Fairness argument), and so does its no-starvation argument. The property reads
  ``used_q`` and ``debt_q`` of each ``idl_funnel_drr``.

Task starve, with a constant configuration after reset, no flush, weights of 0 or 1 (input 0
and its group 1) and packets of 1 or 2 words (``P`` = 2), in the prove task's input count:
input 0 shares the instruction group with input 1, and the bus and system groups have one
input each.

* ``a_wait_bound``: while input 0 offers a packet start it may send, the other inputs start
  at most ``WAIT_MAX`` = 108 packets before it is taken. The bound is the page's
  no-starvation argument (Fairness argument) in the form ``funnel_starve_chk`` uses, with
  every weight 1. Input 0's debt comes from at most ``P + 1`` = 3 words charged since its
  last grant was decided, so its level adds at most ``3 + 1`` rounds. In each round input 1
  takes at most ``w + P`` = 3 words: ``in <= 12``. The group's debt comes from at most
  ``P + 1 + in`` = 15 words, so at most ``15 + 1`` group rounds. In each round each of the
  other two groups takes at most ``gw + P`` = 3 words: ``out <= 96``. Every packet start is
  at least one word, so there are at most 108 starts.
* Probing shows how far the page's bound is above the arbiter's real worst case. In the
  smallest input count (three groups of one input, same packets and weights) the page's
  bound is 24. Runs with bounds of 24 and 8 passed, and one with 6 failed (a trace with 7
  starts). These runs are not part of ``make formal``, which asserts only the page's
  bound.

idl_sync_pulse
^^^^^^^^^^^^^^

Two clocks that toggle freely and independently (``multiclock on``): any frequency ratio and
phase, and either clock may stop. ``src_pulse_i`` is free, including pulses while busy, which
the cell ignores. Both resets are low at the start. Each rises, in either order, only after
both clocks have had three rising edges, and then stays high. Synchronizer flops are plain
flops (no metastability model). The assertions are immediate assertions over harness
registers clocked by each domain, checked at every step of the formal time base.

* ``a_in_flight``: events delivered (``dst_pulse_o``) never exceed events accepted (a pulse
  while not busy), and at most one is in flight.
* ``a_idle_delivered``: while ``src_busy_o`` is low, every accepted event has been delivered.
* ``a_busy_after_pulse``: ``src_busy_o`` is high after an accepted pulse.
* ``a_pulse_one_cycle``: ``dst_pulse_o`` lasts one destination cycle.
* ``a_dst_latency``: an accepted event is delivered within 3 destination edges out of reset.
* ``a_busy_latency``: ``src_busy_o`` falls within 2 source edges after the delivery.

idl_cdc_req_ack
^^^^^^^^^^^^^^^

The clocks and resets are as for ``idl_sync_pulse``. ``src_req_i`` and both payloads are
free; a request while busy is ignored by the cell, so it is allowed. The destination answers
with ``dst_rsp_i`` only for a delivered request, once, in the cycle of ``dst_req_o`` or later
(the cell's handshake rule). ``idl_cdc_req_ack_chk`` ``a_dst_rsp_answers`` asserts this rule
in simulation.

* ``a_in_flight``, ``a_rsp_count``, ``a_ans_count``: requests delivered never exceed
  requests accepted, and at most one is in flight. Every delivered request gets one answer and
  every answer one ``src_rsp_o``.
* ``a_idle_done``: while ``src_busy_o`` is low, every accepted request has had its response.
* ``a_req_data``: while a request is open, ``dst_req_data_o`` is the payload accepted with
  it (stable from ``dst_req_o`` to the end of the handshake).
* ``a_rsp_data``, ``a_rsp_held``: ``src_rsp_o`` carries the payload given with ``dst_rsp_i``,
  and ``src_rsp_data_o`` holds it until the next response.
* ``a_busy_after_req``: ``src_busy_o`` is high after an accepted request.
* ``a_dst_latency``, ``a_rsp_latency``: ``dst_req_o`` comes within 2 destination edges of the
  request (out of reset), and ``src_rsp_o`` within 3 source edges of the answer.

idl_auth (lock machine)
^^^^^^^^^^^^^^^^^^^^^^^

``dv/formal/auth_lock``: the unit top ``idl_auth`` with its frame ``idl_auth_regs``, the
properties written from :doc:`auth` (Challenge and response, Refused commands, Relock,
Reset, Computation and constant time, Registers). **The SipHash datapath is abstracted:**
``idl_siphash_abs.sv`` replaces ``rtl/auth/idl_siphash.sv`` with a model of the same ports
and the page's schedule (start in the accept cycle A, busy A+1 to A+17, done and tag in A+17,
clear abandons). Its tag is the low key word captured at the start; ``auth_key_i`` is free
in every cycle, so each computation's tag is a free 64-bit value and the match bit of the
lock machine ranges over both outcomes whatever the nonce and response. That the real
``idl_siphash`` computes SipHash-2-4 is checked in simulation only (``idl_auth_chk`` against a
behavioural function, and the tb_dts tests against ``siphash_ref_pkg``).

Environment: the harness is the host of frame 11 (``idl_reg_if`` rules: ``req`` held with a
stable command until ``ack``, low after ``ack``); the frame answers one cycle after ``req``
(the page's register rule, assumed). ``required_i``, ``dbgen_i``, ``niden_i``, ``auth_key_i``,
``rng_valid_i`` (not held), ``rng_data_i`` and ``dap_locked_i`` are free. Reset is low in the
first cycle and free afterwards.

Reference: a level that is locked at reset and at an accepted ``RELOCK`` (an ``AUTH_CMD``
write of ``RELOCK`` alone) and takes the requested level at A+18 of a computation whose tag
equals the response registers as written before A (byte strobes honoured), unless a
``RELOCK`` or a reset came between. The accept is the model's start input.

* prove_level: ``ap_level``, ``dap_level_o`` is the registered effective level of the
  reference (the level while ``required_i`` was 1 in the cycle before, invasive while it was
  0; locked in the cycle after reset): no unlock without a matching response, the level
  changes only at an outcome, a relock or a reset, and no access level past the lock;
  ``ap_status_level``, ``AUTH_STATUS.LEVEL`` reads the reference of the request cycle;
  ``ap_policy``, ``dap_policy_ro_o`` equals ``required_i``.
* prove_accept: ``ap_start_cmd``, a computation starts only in the acknowledge cycle of an
  ``AUTH_CMD`` write of ``SUBMIT`` alone with ``LEVEL`` 1 or 2; ``ap_start_idle``, never while
  one runs; ``ap_start_msg``, with ``m1 = 0x0D << 56 | level << 32 | DEVICE_ID`` and the key
  of ``auth_key_i``.
* prove_nonce: ``ap_start_fresh``, a start only with a fresh nonce (a value taken after the
  last start, relock, reset or accepted challenge that differs from the value taken before
  it), handed over as ``m0``: a nonce serves one submission, and no challenge is answered
  without a fresh value.
* prove_rng: ``ap_rng_rise``, ``rng_ready_o`` rises only in the cycle after an ``AUTH_CMD``
  write with ``CHALLENGE``; ``ap_rng_relock``, it is low in the cycle after a ``RELOCK``.
* Proof aids ``lm_*`` (proved with the properties): the unit's level, response, response
  under check, requested level, mismatch bit, last value taken and nonce registers equal the
  reference's. Without them PDR had not converged on prove_level and prove_nonce after
  several minutes; they read the unit's registers by name (``level_q``, ``resp``, ``resp_q``,
  ``req_level_q``, ``mism_q``, ``prev_q``, ``prev_vld_q``, ``nonce_q``), the separate
  registers of the page's Structure section.
* cover: an unlock at each level, a failure, a relock during a computation and a repeated
  random value are reached.

Found: the first run of prove_nonce failed. A value handed over in the cycle of a relock is
discarded, and the unit does not count it as the last value taken; offered again after the
next challenge it becomes the nonce. The page says a value equal to the last value taken
since reset is discarded. The harness now follows the unit's reading and
:doc:`known_issues` has the line. The timings of ``dap_level_o`` and of a status read are not
given by the page; the properties state them as found (first runs: counterexamples at step
2 and 28).

Not proved here: the lock-out (no accept during a lock-out, its delay formula, the units
left), the failure counts and ``AUTH_DENIED``, ``CMD_ERR``, and the port's use of
``dap_level_o`` (the debug-access port is outside the proof). These are checked in simulation
(``idl_auth_chk``, ``idl_dap_lock_chk``, the ``auth_*`` tests).

Concurrent twins
----------------

Each formal property and the concurrent assertion in the bound checker that states it for
Verilator (``dv/assert``, bound by module name). The cross-domain twins of ``idl_sync_pulse``
and ``idl_cdc_req_ack`` compare counters of the two domains, which is sound in simulation
only. After one side is reset alone while the other runs, they are off until both sides are in
reset together again. The cell does not support such a reset, but ``tb_reg`` does it on
purpose to test the register bridge's recovery. Some environment assumptions of the proofs
are assertions in the checkers as well (``idl_reg_arb_chk`` ``a_*_req_held``,
``a_*_req_drop``, ``a_bus_ack_with_req``; ``idl_funnel_arb_chk`` ``a_in_hold``). In every
simulation that binds the checkers, the design's neighbours are checked against those
assumptions.

.. list-table::
   :header-rows: 1

   * - Formal property
     - Checker assertion
   * - ``idl_fifo_sync_fv`` ``a_count_range``, ``a_count_moved``
     - ``idl_fifo_sync_chk`` ``a_count_range``, ``a_count_shadow``
   * - ``idl_fifo_sync_fv`` ``a_no_overflow``, ``a_no_underflow``
     - ``idl_fifo_sync_chk`` ``a_ready_full``, ``a_valid_empty``
   * - ``idl_fifo_sync_fv`` ``a_out_held``
     - ``idl_fifo_sync_chk`` ``a_out_held``
   * - ``idl_fifo_sync_fv`` ``a_track_inside``, ``a_track_order``
     - ``idl_fifo_sync_chk`` ``a_out_order`` (a reference queue of every word, which
       simulation can afford instead of one tracked word), with ``a_count_shadow``
   * - ``idl_skid_fv`` ``a_held_bound``, ``a_valid_held``
     - ``idl_skid_chk`` ``a_held_bound``, ``a_valid_means_held``
   * - ``idl_skid_fv`` ``a_ready_full``
     - ``idl_skid_chk`` ``a_ready_exact`` (and ``a_not_ready_means_full``)
   * - ``idl_skid_fv`` ``a_ready_drain``, ``a_latency``
     - ``idl_skid_chk`` ``a_ready_drain``, ``a_latency``
   * - ``idl_skid_fv`` ``a_out_held``, ``a_track_inside``, ``a_track_order``
     - ``idl_skid_chk`` ``a_out_held``, ``a_out_order``
   * - ``idl_reg_arb_fv`` ``a_bus_held``, ``a_bus_drop``
     - ``idl_reg_arb_chk`` ``a_bus_req_held``, ``a_bus_cmd_held``, ``a_bus_req_drop``
   * - ``idl_reg_arb_fv`` ``a_bus_cmd``, ``a_one_ack``
     - ``idl_reg_arb_chk`` ``a_bus_cmd``, ``a_one_ack``
   * - ``idl_reg_arb_fv`` ``a_ack_forward``, ``a_ack_owner``, ``a_rsp_pass``
     - ``idl_reg_arb_chk`` ``a_ack_forwarded``, ``a_apb_ack_granted``, ``a_dap_ack_granted``,
       ``a_rsp_pass``
   * - ``idl_reg_arb_fv`` ``a_idle_grant``, ``a_round_robin``, ``a_wait_bound``
     - ``idl_reg_arb_chk`` ``a_idle_grant``, ``a_rr_alternate``, ``a_wait_bound`` (and
       ``a_no_starve_apb``, ``a_no_starve_dap``)
   * - ``idl_sink_mem_axi_fv`` ``a_outst_limit``, ``a_outst_count``
     - ``idl_sink_mem_chk`` ``a_outstanding``
   * - ``idl_sink_mem_axi_fv`` ``a_issue_credit``, ``a_issue_room``
     - ``idl_sink_mem_chk`` ``a_issue_credit``
   * - ``idl_sink_mem_axi_fv`` ``a_no_issue_err``, ``a_halt_held``
     - ``idl_sink_mem_chk`` ``a_no_issue_halted``, ``a_halt_held``
   * - ``idl_sink_mem_axi_fv`` ``a_aw_held``, ``a_busy``
     - ``idl_sink_mem_chk`` ``a_aw_held``, ``a_busy_outstanding``
   * - ``idl_sink_mem_axi_fv`` ``a_w_issued``, ``a_w_last``, ``a_w_strb``
     - ``idl_sink_mem_chk`` ``a_w_burst`` (and ``a_wlast_order``)
   * - ``idl_sink_mem_axi_fv`` ``a_w_beat``, ``a_w_held``
     - ``idl_sink_mem_chk`` ``a_w_beat``, ``a_w_held``
   * - ``idl_funnel_arb_fv`` ``a_ready_valid``, ``a_push_room``
     - ``idl_funnel_arb_chk`` ``a_ready_valid``, ``a_out_room``
   * - ``idl_funnel_arb_fv`` ``a_take_slots``, ``a_slot0``, ``a_slot1``
     - ``idl_funnel_arb_chk`` ``a_take_slots``, ``a_slot0_word``, ``a_slot1_word``,
       ``a_slot1_after_partial``
   * - ``idl_funnel_arb_fv`` ``a_one_start``, ``a_packet_held``, ``a_locked``
     - ``idl_funnel_arb_chk`` ``a_one_start``, ``a_held_packet``, ``a_two_words``,
       ``a_locked``
   * - ``idl_funnel_arb_fv`` ``a_start_ok``, ``a_flush_first``
     - ``idl_funnel_arb_chk`` ``a_start_allowed``, ``a_flush_lowest`` (and ``a_flush_first``)
   * - ``idl_funnel_arb_fv`` ``a_credit``
     - none in the checker (credits depend on weight writes, which the proof holds constant);
       the funnel testbench's ``funnel_wrr_model`` checks the shares that follow from it
   * - ``idl_funnel_arb_fv`` ``a_wait_bound``
     - ``funnel_starve_chk`` in ``tb_funnel`` (the same argument, with its bound computed from
       the weights and packet lengths of each run)
   * - ``idl_sync_pulse_fv`` ``a_in_flight``
     - ``idl_sync_pulse_chk`` ``a_no_extra_event``, ``a_one_in_flight``
   * - ``idl_sync_pulse_fv`` ``a_idle_delivered``, ``a_busy_after_pulse``
     - ``idl_sync_pulse_chk`` ``a_idle_delivered``, ``a_busy_after_pulse``
   * - ``idl_sync_pulse_fv`` ``a_pulse_one_cycle``
     - ``idl_sync_pulse_chk`` ``a_dst_single_cycle``
   * - ``idl_sync_pulse_fv`` ``a_dst_latency``, ``a_busy_latency``
     - ``idl_sync_pulse_chk`` ``a_dst_latency``, ``a_busy_latency``
   * - ``idl_cdc_req_ack_fv`` ``a_in_flight``, ``a_rsp_count``, ``a_ans_count``,
       ``a_idle_done``
     - ``idl_cdc_req_ack_chk`` ``a_in_flight``, ``a_rsp_count`` (and ``a_dst_req_once``,
       ``a_src_rsp_single``)
   * - ``idl_cdc_req_ack_fv`` ``a_req_data``, ``a_rsp_data``, ``a_rsp_held``
     - ``idl_cdc_req_ack_chk`` ``a_req_data``, ``a_dst_data_stable``, ``a_rsp_data``,
       ``a_src_rsp_data_held``
   * - ``idl_cdc_req_ack_fv`` ``a_busy_after_req``
     - ``idl_cdc_req_ack_chk`` ``a_src_busy_after_req``
   * - ``idl_cdc_req_ack_fv`` ``a_dst_latency``, ``a_rsp_latency``
     - ``idl_cdc_req_ack_chk`` ``a_dst_latency``, ``a_rsp_latency``
   * - ``idl_auth_lock_fv`` ``ap_level``, ``ap_status_level``, ``ap_policy``,
       ``ap_start_cmd``, ``ap_start_idle``, ``ap_start_msg``, ``ap_start_fresh``,
       ``ap_rng_rise``, ``ap_rng_relock``
     - ``idl_auth_lock_chk`` (``dv/assert``, bound in ``bind_auth_lock.sv``), the same names
       and the same reference; in simulation the tag is the real SipHash-2-4. The
       ``idl_auth_chk`` states related properties on the unit's internal signals

Not proved
----------

* The proofs hold for the parameters in `Results`_. The FIFO and skid proofs use a 4-bit
  word. Their properties do not depend on the data values beyond equality, so the width
  should not matter, but that is an argument, not a proof. The funnel proofs use ``W`` 32
  and at most four inputs, not the main configuration's nine inputs at ``W`` 64.
* Funnel: the credit and wait bounds are proved only with a constant configuration and no
  flush. Weight writes during traffic and flush words, which the page counts apart, are not
  covered. The wait bound is proved only at four inputs, with packets of 1 or 2 words and
  weights of 0 or 1. A run with weights up to 2 (smallest input count, packets of up to 2
  words, the page's bound 32) had not converged when it was stopped after 7 minutes. It is
  not part of ``make formal``. The formatter, the flush controller and the registers of the
  funnel are not proved.
* The memory sink: only the write master is proved. Its properties rely on the slave
  keeping AXI4's write-response dependency. That a burst's beats follow without a bubble once
  its address is issued depends on the buffer and is not proved. Nor are the packer, the
  burst buffer, the descriptor queue and the ring pointers.
* ``idl_sync_pulse`` and ``idl_cdc_req_ack``: one reset at power-up only (no reset of the
  crossing under traffic), and no metastability model, so the latencies are those of ideal
  flops. ``idl_cdc_req_ack`` is proved with 1-bit payloads. ``idl_fifo_async`` and
  ``idl_sync_gray`` are not proved.
* Liveness in the strict sense (an eventual grant without a counted bound) is not proved. The
  wait bounds are safety properties over counted events: accesses of the other host for the
  register arbiter, packet starts of other inputs for the funnel. A fabric that never acks,
  or a funnel output that stays backpressured, stalls the wait without bound, as the pages
  state.

What was run
------------

* ``make formal`` (``JOBS`` 1): every task ``PASS``. ``make lint`` passed too, and with it
  the Verible format check of the new property modules and checkers.
* The Verilator runs with the checkers as committed all passed. They were
  ``common_smoke_s1`` and ``common_smoke_s2`` (FIFO, skid buffer, both crossings) and
  ``reg_main_s1``, ``reg_main_s2``, ``reg_smallest_s1`` and ``reg_smallest_s2`` (register
  arbiter, request crossing). The funnel ran ``funnel_random_s1``, ``funnel_flush``,
  ``funnel_overlap``, ``funnel_reset_s1``, ``funnel_small_random_s1``, ``funnel_small_flush``
  and ``funnel_small_reset_s1``. ``tb_dts`` ran ``top_msink_kernel_m``,
  ``top_msink_slverr_s``, ``top_msink_util_m`` (``FIGURE msink_wdata_util`` 99.80),
  ``top_discovery_m``, ``top_discovery_s``, ``top_random_s1_m``, ``top_random_s1_s``,
  ``top_flush_m`` and ``top_reset_s``. Other runs passed with earlier states of the checkers
  (the memory-sink checker before its W-channel twin, or the crossing checkers before their
  additions) and were not rerun: ``top_msink_both``, ``_full``, ``_stop``, ``_trig`` and
  ``_decerr`` in both configurations, ``top_msink_kernel_s``, ``top_msink_slverr_m``,
  ``top_msink_reset_m``, ``top_msink_reset_s`` and ``top_kernels_s``. The rest of
  ``make test`` was not rerun.
* Faults. Eight one-line faults were each put into a copy of a block's RTL, and each made
  that block's prove task fail:

  * the FIFO's read index wrapping to 1;
  * the skid buffer's output loaded from the input over a held skid word;
  * the register arbiter always picking the APB host;
  * the outstanding limit compared with ``<=``;
  * a funnel member in debt eligible while another member has credit (caught by
    ``a_credit``);
  * the pulse synchronizer's busy computed as ``tgl & ~ack``;
  * the write master's ``WLAST`` also at beat 14 (caught by ``a_w_last``);
  * the request crossing delivering again while its acknowledge is high (caught by
    ``a_in_flight``).

  Two of the faults were also run in Verilator. The FIFO fault in ``tb_common_smoke``, with
  the bench's own check made non-fatal in a copy, was reported by ``a_out_order``. The
  arbiter fault in ``tb_reg`` was reported by ``a_rr_alternate``.
