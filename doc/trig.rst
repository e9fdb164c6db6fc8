Trigger unit
============

``idl_trig`` is the trigger unit: eight address/data comparators, four event counters, a
four-state sequencer and the trigger output. Its registers (frame 5, this page) and its
counters and sequencer are in the system domain (``sys_clk_i``, 400 MHz). Each comparator's
match logic sits in the clock domain of the source it observes: a comparator slice
``idl_trig_cmp`` per comparator in every core domain (retired pc) and one per comparator in
the system domain (AXI taps). The trigger drives the on-chip sink's trigger input, the
memory sink's trigger input (``trig_o``), the trigger interrupt (frame 0 ``IRQ_STATUS[0]``),
a ``PKT_TRIGGER`` packet from the system message source (:doc:`sys_src`) and the
cross-trigger matrix.

.. contents::
   :local:

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/trig/idl_trig_pkg.sv``
     - event numbers, comparator modes and sources, register offsets and field positions
   * - ``rtl/trig/idl_trig.sv``
     - unit top: the slices and input registers of every domain, their enable and status
       crossings, the hit count receivers, the system-domain tap lane select
   * - ``rtl/trig/idl_trig_in_reg.sv``
     - input register of the lane values shared by the slices of one source, with its gate
   * - ``rtl/trig/idl_trig_cmp.sv``
     - one comparator slice: lane valid register, compare, hit register, hit counts, clock
       gate
   * - ``rtl/trig/idl_trig_regs.sv``
     - frame 5 registers, configuration lock, hit totals
   * - ``rtl/trig/idl_trig_seq.sv``
     - event vector, counters, sequencer, trigger and its outputs
   * - ``dv/assert/idl_trig_chk.sv``, ``bind_trig.sv``
     - bound checker

Ports of ``idl_trig``
---------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Domain
     - Meaning
   * - ``sys_clk_i``, ``sys_rst_ni``, ``scan_en_i``
     - system
     - system clock, synchronous reset, DFT clock-gate override
   * - ``regs`` (``idl_reg_if.dev``)
     - system
     - frame 5
   * - ``core_clk_i[NC]``, ``core_rst_ni[NC]``
     - core i
     - clock and synchronous reset of core domain i
   * - ``rt_valid_i``, ``rt_pc_i``, ``rt_itype_i`` ``[NC][RW]``
     - core i
     - the retirement pins of ``idl_dts`` (the same nets the instruction encoder sees)
   * - ``tap_{ar,aw}{valid,ready,addr}_i``, ``tap_{r,w}{valid,ready,data}_i`` ``[NT]``
     - system
     - the tap pins of ``idl_dts``
   * - ``ext_trig_i[NUM_CTI_CH]``
     - system
     - cross-trigger channel pulses from the cross-trigger matrix (one-cycle pulse = one
       event), from the channels of :doc:`ctm`
   * - ``mon_evt_i[4 NT]``
     - system
     - performance-monitor event pulses: bit ``4j + w`` (w = 0, 1, 2) is a transfer that hit
       address window w of tap j, bit ``4j + 3`` a latency above the threshold of tap j; a
       one-cycle pulse is one event
   * - ``cmp_hit_core_o[NC][NUM_CMP]``
     - core i
     - one-cycle pulse: comparator k's slice in core i matched at least one slot
   * - ``cmp_hit_sys_o[NUM_CMP]``
     - system
     - one-cycle pulse: comparator k's system slice matched
   * - ``trig_o``
     - system
     - one-cycle pulse: the trigger fired
   * - ``trig_cause_o[7:0]``
     - system
     - valid with ``trig_o``: the ``PKT_TRIGGER`` payload byte (:doc:`stream`)
   * - ``seq_chg_o``, ``seq_byte_o[7:0]``
     - system
     - one-cycle pulse: the sequencer changed state or was armed; the ``PKT_SEQ`` byte
   * - ``state_o[3:0]``
     - system
     - ``{triggered, armed, state[1:0]}``: the system ``PKT_SYNC`` byte
   * - ``trace_clk_i``, ``trace_rst_ni``
     - trace
     - trace clock and synchronous reset (the sink-trigger crossing)
   * - ``sink_trig_o``
     - trace
     - one-cycle pulse: the trigger, for the on-chip sink's ``trig_i``

Parameters ``NUM_CORES`` (1 to 4), ``RETIRE_WIDTH`` (1 or 2) and ``NUM_TAPS`` (1 to 4) are
checked at elaboration.

Comparators
-----------

Comparator ``k`` (0 to 7) is configured by ``CMP_CTRL``, the 64-bit value ``A`` and the 64-bit
value ``B`` (registers below).

**Source** (``CMP_CTRL.SRC``, ``CMP_CTRL.IDX``):

.. list-table::
   :header-rows: 1

   * - SRC
     - Name
     - Lane(s) observed; x is the value compared
   * - 0
     - ``CSRC_PC``
     - core ``IDX``: every retirement slot with ``valid`` set and ``itype`` not a trap slot
       (``ITYPE_EXC``, ``ITYPE_INT``); x = the slot's pc. Both slots of a cycle are compared.
   * - 1
     - ``CSRC_AR``
     - tap ``IDX``: a read-address handshake (``arvalid && arready``); x = ``araddr``
       zero-extended to 64 bits
   * - 2
     - ``CSRC_AW``
     - tap ``IDX``: a write-address handshake; x = ``awaddr`` zero-extended
   * - 3
     - ``CSRC_R``
     - tap ``IDX``: a read-data handshake (``rvalid && rready``); x = ``rdata``
   * - 4
     - ``CSRC_W``
     - tap ``IDX``: a write-data handshake; x = ``wdata``
   * - 5-7
     - reserved
     - nothing: the comparator never matches

A core index at or above ``NUM_CORES`` or a tap index at or above ``NUM_TAPS`` selects
nothing: the comparator never matches and no slice is enabled.

**Match mode** (``CMP_CTRL.MODE``), unsigned:

.. list-table::
   :header-rows: 1

   * - MODE
     - Name
     - x matches when
   * - 0
     - ``CMODE_MASK``
     - ``(x & B) == (A & B)`` (B is the mask: a 0 bit is ignored)
   * - 1
     - ``CMODE_IN``
     - ``A <= x <= B`` (empty when A > B)
   * - 2
     - ``CMODE_OUT``
     - ``x < A || x > B``
   * - 3
     - ``CMODE_GT``
     - ``x > A``
   * - 4
     - ``CMODE_LT``
     - ``x < A``
   * - 5-7
     - reserved
     - never

**Hits.** A *hit* of comparator k is one matching lane in one cycle of its source clock: a
core cycle with both slots matching gives two hits; a tap channel gives at most one hit per
system cycle. Every hit reaches the system domain (no loss while the core clock is less than
15 times the system clock, see Hit count crossing) and is counted: ``CMP_HITS`` adds it, and it is an event of the event vector (below) that counts
once per hit. ``cmp_hit_core_o[i][k]`` and ``cmp_hit_sys_o[k]`` pulse once per source cycle
with at least one hit, two core cycles after the slots are at the pins (see Latency); they
are meant for the cross-trigger matrix's halt path, which does not pass through the
sequencer.

Comparator slice (``idl_trig_cmp``)
-----------------------------------

One slice per comparator in each core domain (``NUM_CORES x 8`` slices, ``RETIRE_WIDTH``
lanes each) and one per comparator in the system domain (one lane, fed by a multiplexer of
the ``4 NUM_TAPS`` tap channels that ``SRC``/``IDX`` select). The lane values are registered
outside the slices, once per source (Input registers, below); a slice registers only its
lanes' valid bits. A slice's pipeline::

   lane valid pins ----------> [valid reg] --+
   lane value pins --> [input register] -----+--compare A/B, mode--> [hit reg, hit counts]
     (shared by the slices of one source;           |                 |
      its own gate, open while one of them runs)  hit pulse     Gray count per lane
                                                                (idl_sync_gray, core)

* **Stage 1, lane valid and input register.** Each lane's valid bit, ANDed with the slice's
  run enable, in the slice; the lane's value in the input register of its source, loaded when
  the lane is valid (a datapath register with an enable) at the same edge. A slice that sees a
  valid lane after edge 0 therefore compares the value the lane had at edge 0.
* **Stage 2, compare and register.** Per lane: ``x < A``, ``x == A``, ``x > B`` and the masked
  equality, the mode selects one; the lane hit is that result and the registered valid. The
  hit register is the OR over lanes (the pulse output); per lane a 4-bit hit count
  (modulo 16) adds the lane's hit.
* **Enable.** The slice of core i for comparator k is *selected* while ``CMP_CTRL.EN`` is
  set, ``SRC = CSRC_PC`` and ``IDX = i``; the system slice while ``EN`` is set and ``SRC`` is
  1 to 4 with ``IDX < NUM_TAPS``. The select level is computed in the system domain and
  crosses into the core domain through ``idl_sync_2ff`` (2 to 3 core cycles): the
  synchronized level is the slice's *run enable*. The slice takes valid lanes only while
  the run enable is set, so it starts comparing only after the synchronized enable, and
  stops taking lanes 2 to 3 core cycles after ``EN`` falls. (The system slice uses the select
  level directly, registered once.)
* **Clock gate.** The slice's stage 1 valid register and stage 2 run on a clock from
  ``idl_clk_gate``, open while the slice is in reset, while the run enable is set, and while a
  valid lane or a hit is still in the pipeline (so the pipeline drains to invalid lanes and a
  low hit register before the gate closes). A slice that is not selected therefore has a
  stopped clock and holds constant outputs: ``hit`` low, counts unchanged. Only the enable
  synchronizer, the status flag and the Gray register of the hit counts run on the free clock,
  and none of them changes while the slice is idle.
* **Active flag.** A slice is *active* while its run enable is set, while its pipeline holds
  a valid lane or a hit, and for two further core cycles after that (the tail that covers the
  last hit count's crossing). The flag crosses back into the system domain through
  ``idl_sync_2ff``; ``CMP_STATUS.ACTIVE`` of comparator k is the OR of its slices' flags.

Input registers
---------------

The values the slices compare are registered once per source, in ``idl_trig_in_reg``: a
datapath register per lane, loaded when the lane is valid, on a clock from its own
``idl_clk_gate`` that is open while at least one slice fed by it has its run enable set (the
OR of those run enables, each a register on the same clock). A slice marks a lane valid only
at an edge at which its own run enable was set, so at that edge the gate was open and the
register took the lane's value: the compare sees the same value as with a register of its own,
at the same edge, and the latency is unchanged. While no slice of a source runs, its input
register's clock is stopped.

* **Core domain i**: one register of the ``RETIRE_WIDTH`` slots' pcs, feeding the eight
  slices of core i; its gate is open while any comparator selects core i (as seen through the
  slices' synchronized run enables).
* **System domain**: each of the eight slices compares one of the ``4 NUM_TAPS`` tap fields
  (``araddr``, ``awaddr``, ``rdata``, ``wdata`` of each tap). Registering every tap's four fields
  (``2 x 40 + 2 x 64 = 208`` bits per tap) takes fewer flip-flops than one 64-bit register per
  slice (512 bits) only up to two taps. So with ``NUM_TAPS`` 1 or 2 (the smallest configuration)
  each tap field has its own input register, open while a slice comparing that field runs,
  and each slice selects its field behind the registers; with 3 or 4 taps (the main
  configuration, 832 bits against 512) each slice keeps one input register of the field it
  selects, open while that slice runs, and selects in front of it. In both cases the slice's
  lane valid is the selected channel's handshake at the pins, registered in the slice.

The slices' own gates are unchanged: stage 1's valid bits and stage 2 of a slice run only
while that slice runs or drains.

Configuration crossing (quasi-static)
-------------------------------------

``CMP_CTRL.MODE``, ``CMP_A`` and ``CMP_B`` are registers of the system domain that every slice
of comparator k reads directly, in its own domain, without a synchronizer. This is the one
quasi-static configuration that crosses a domain in the block, and it is safe by this rule,
which the hardware enforces:

* the configuration of comparator k (``MODE``, ``SRC``, ``IDX``, ``A``, ``B``) can be written only
  while the comparator is *unlocked*: ``CMP_CTRL.EN`` is 0 **and** ``CMP_STATUS.ACTIVE`` is 0
  (no slice of k is running or draining). A write to ``CMP_A_*`` or ``CMP_B_*`` of a locked
  comparator, and a ``CMP_CTRL`` write that would change ``MODE``, ``SRC`` or ``IDX`` of a locked
  comparator, answers ``PSLVERR`` and changes nothing;
* the enable crosses through ``idl_sync_2ff`` and a slice starts comparing only after the
  synchronized enable, at least two of its clock cycles after the configuration last
  changed;
* so every value a slice compares against is stable for at least two destination cycles
  before the first compare and for as long as the slice runs. A write that sets ``EN``
  together with a new configuration is allowed (the fields change at the same system edge;
  the enable arrives at least two core cycles later). The timing constraint is a max-delay
  of one core period on these nets (SDC, as for the other crossings).

Software therefore changes a comparator as: clear ``EN``, poll ``CMP_STATUS.ACTIVE`` until 0,
write the configuration, set ``EN``. While a core domain's clock is stopped or held in reset
with a slice active, that comparator stays locked.

Hit count crossing
------------------

Each lane of a core slice has a 4-bit hit count, modulo 16, that changes by at most one per
core cycle. It crosses to the system domain through ``idl_sync_gray`` (W = 4; Gray register on
the free core clock, two-flop synchronizer and binary register on the system clock), so every
sample is a value the count held. The system side keeps the previous sample of each lane and
adds ``(sample - previous) mod 16`` to comparator k's hits of that cycle. No hit is lost as
long as fewer than 16 hits of one lane arrive between two system samples: at most
``ceil(f_core / f_sys)`` per system cycle, so any core clock below 15 times the system clock.
The per-cycle hit total of comparator k, ``h_k``, is the sum of the deltas of all its core
lanes (of every core: a previous source's last counts still count) plus its system slice's
hit; it is at most 121 and is carried in 7 bits.

The system slice is in the system domain and needs no crossing: its hit register is its
contribution.

Events
------

The counters, the sequencer and the trigger event select one of 32 events by a 5-bit number.
In each system cycle event e has a count ``n(e)`` (how often it happened in that cycle) and is
*present* when ``n(e) > 0``.

.. list-table::
   :header-rows: 1

   * - Event
     - Name
     - n(e)
   * - 0-7
     - ``EVT_CMP0`` + k
     - ``h_k``, the hits of comparator k that arrived this cycle
   * - 8-11
     - ``EVT_TC0`` + c
     - 1 in the cycle after counter c reached its terminal count
   * - 12-15
     - ``EVT_EXT0`` + ch
     - 1 while ``ext_trig_i[ch]`` is high (one per cycle)
   * - 16-31
     - ``EVT_MON0`` + 4j + w
     - 1 while ``mon_evt_i[4j + w]`` is high; events of taps at or above ``NUM_TAPS`` never
       occur

The event vector is registered once (the event stage) before counters and sequencer use it.

Counters
--------

Four 32-bit down-counters. Counter c counts event ``CNT_CTRL.EVT`` while ``CNT_CTRL.EN`` is
set and the unit is armed. State: ``CNT_VALUE`` (V below) and a done flag. R is ``CNT_RELOAD``;
V' is V with 0 acting as 1 (``V' = max(V, 1)``).

* Arming (below) loads ``V := R`` and clears done.
* In a cycle where the counter counts, is not done and its event count is ``n > 0``:

  * ``n < V'``: ``V := V - n``.
  * ``n >= V'``: the counter reaches its **terminal count** (TC): ``EVT_TC0 + c`` is present in
    the next cycle's event vector. V' of the cycle's n events complete the period; the other
    ``x = n - V'`` events of that cycle are **carried** into the next period:

    * ``CNT_CTRL.RELOAD`` set: ``V := R - x`` if ``x < R``, otherwise ``V := R``. The second case
      needs ``R <= x``, a period no longer than the events that one cycle brings after a TC
      (R = 1 or 0 with two hits, for example): a counter signals at most one TC per cycle, so
      the further terminal counts those events complete in the same cycle are not signalled,
      and those events are not carried.
    * ``CNT_CTRL.RELOAD`` clear: ``V := 0`` and done is set; the counter stops until the next
      arm and the x events are not counted.

* So ``CNT_RELOAD = N`` gives a TC at the N-th event (N = 0 acts as 1), and with ``RELOAD`` set
  again at events 2N, 3N, ...: the TC of period p is signalled after the cycle that brings the
  event p N, also when that cycle brings more events (two retirements matching in one core
  cycle, or several core cycles' hits in one system cycle). This is exact in every cycle whose
  events after a TC are fewer than N, so always when N is larger than the most events one
  system cycle can bring. Example: N = 3 and two hits per cycle: V goes 3, 1, then TC with
  ``V := 2`` (one hit carried), then TC with ``V := 3``: TCs after events 3 and 6.
* An arm in the same cycle takes precedence: the counter is loaded with R and the cycle's
  events are not counted.
* ``CNT_VALUE`` reads V. After reset: V 0, done set.

Sequencer
---------

Four states, 0 to 3. While the unit is armed, in each cycle in state s the two transitions of
``SEQ_TRANS_s`` are evaluated on the event vector: transition 0 (``EN0``, ``EVT0``, ``NEXT0``)
fires when ``EN0`` is set and ``EVT0`` is present; transition 1 likewise; if both fire,
transition 0 wins. The state becomes ``NEXT`` of the winning transition. A transition to the
same state changes nothing and is not reported. A change of state is reported to the system
source (``PKT_SEQ``, :doc:`stream`). Arming sets the state to 0 and is also reported, with
the arm flag set (also when the state was already 0).

Trigger
-------

The trigger fires at most once per arm, in the cycle in which, while armed:

* ``TRIG_CTRL.SEQ_EN`` is set and the sequencer enters state ``TRIG_CTRL.FINAL`` (a change of
  state into it, not staying in it), or
* ``TRIG_CTRL.EVT_EN`` is set and event ``TRIG_CTRL.EVT`` is present.

When it fires, armed clears and triggered sets: counters and sequencer stop (they hold their
values) until the next arm. The state transition of the firing cycle and the counters' updates
of that cycle take effect. ``trig_o`` pulses one cycle with ``trig_cause_o``; ``TRIG_STATUS``
records the cause and ``TRIG_COUNT`` adds one.

**Arm.** Writing ``TRIG_CTRL`` with ``ARM`` set (and ``EN`` set, in that write or before) arms
the unit: state 0, counters reloaded, triggered cleared, the trigger cause fields cleared.
Clearing ``EN`` disarms (armed clears, nothing else changes). ``ARM`` while armed re-arms. An
arm takes effect at the write's edge, so an event in the vector in the next cycle can already
fire the trigger.

**Outputs of the trigger.** ``trig_o`` (system domain, registered) goes to:

* frame 0 ``evt_trigger``: ``IRQ_STATUS[0]`` sets, ``irq_trigger_o`` rises if enabled;
* the system message source: a ``PKT_TRIGGER`` packet (when the source is enabled);
* the memory sink's trigger input (the integrator connects it) and the cross-trigger matrix;
* the on-chip sink through an ``idl_sync_pulse`` into the trace domain (3 to 4 trace
  cycles). A trigger that fires while that synchronizer is still busy with the previous one
  waits in a pending flag and is sent as soon as it is free; a third trigger while one is
  pending merges with it. The on-chip sink acts on the first trigger after it is enabled
  only, as for ``SINK_TRIGGER``.

Latency
-------

Counted from the cycle in which a value is at the unit's input pins (it is registered at the
next edge, edge 0):

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - core slots to ``cmp_hit_core_o``
     - 2 core cycles (high in the cycle after edge 1)
   * - tap handshake to ``cmp_hit_sys_o``
     - 2 system cycles
   * - core hit count to the system hit total
     - 1 core cycle (Gray register) + 3 to 4 system cycles (``idl_sync_gray``)
   * - hit total or system hit to the event stage
     - 1 system cycle
   * - event stage to ``trig_o``, counter update, sequencer state
     - 1 system cycle
   * - counter TC to a sequencer or trigger decision on it
     - 2 system cycles
   * - system slice hit (tap handshake) to ``trig_o``
     - 4 system cycles from the pins
   * - core slot to ``trig_o``
     - 3 core + 5 to 6 system cycles
   * - ``trig_o`` to the on-chip sink's ``trig_i``
     - 3 to 4 trace cycles (``idl_sync_pulse``)

SoC non-invasive debug enable
-----------------------------

``auth_niden_i``, synchronized in each slice's domain (one ``idl_sync_2ff`` per core domain
and one in the system domain), masks every slice's lanes: with it low no comparator matches,
so neither the hit counts, the counters and the sequencer nor the cross-trigger hub's direct
inputs see a hit (:doc:`auth`, Non-invasive debug disabled). The trigger unit's
cross-trigger and monitor inputs are not masked here (the monitors stop themselves).

Registers (frame 5, system domain)
----------------------------------

All registers are 32 bits and honour ``PSTRB``; an offset not listed answers ``PSLVERR``.
Comparator k's registers sit at ``0x100 + 0x20 k``; counter c's at ``0x040 + 0x10 c``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``TRIG_CTRL``
     - RW
     - [0] ``EN`` (reset 0): counters and sequencer may be armed; clearing it disarms.
       [1] ``ARM``: write 1 arms (reads 0). [2] ``EVT_EN``: trigger on event ``EVT``.
       [3] ``SEQ_EN``: trigger on entering state ``FINAL``. [5:4] ``FINAL`` (reset 3).
       [12:8] ``EVT``: trigger event number. Other bits read 0.
   * - 0x004
     - ``TRIG_STATUS``
     - RO
     - [0] armed, [1] triggered, [3:2] sequencer state, [4] the last trigger fired on the
       final state, [5] the last trigger fired on ``EVT`` (both when both held)
   * - 0x008
     - ``TRIG_COUNT``
     - RO
     - triggers fired since reset, saturating at 0xFFFFFFFF
   * - 0x010 + 4 s
     - ``SEQ_TRANS_s`` (s = 0..3)
     - RW
     - [4:0] ``EVT0``, [6:5] ``NEXT0``, [7] ``EN0``, [12:8] ``EVT1``, [14:13] ``NEXT1``,
       [15] ``EN1`` (reset 0)
   * - 0x040 + 0x10 c
     - ``CNT_CTRL_c`` (c = 0..3)
     - RW
     - [4:0] ``EVT``, [8] ``EN``, [9] ``RELOAD``: reload at TC (else stop) (reset 0)
   * - 0x044 + 0x10 c
     - ``CNT_RELOAD_c``
     - RW
     - reload value (reset 0)
   * - 0x048 + 0x10 c
     - ``CNT_VALUE_c``
     - RO
     - current value
   * - 0x100 + 0x20 k
     - ``CMP_CTRL_k`` (k = 0..7)
     - RW
     - [0] ``EN`` (reset 0), [3:1] ``MODE``, [6:4] ``SRC``, [9:8] ``IDX``. While locked, a write
       that would change [9:1] answers ``PSLVERR`` and changes nothing. A write that sets
       ``EN`` from 0 clears ``CMP_HITS``.
   * - 0x104 + 0x20 k
     - ``CMP_A_LO_k``
     - RW
     - A[31:0] (reset 0); ``PSLVERR`` while locked
   * - 0x108 + 0x20 k
     - ``CMP_A_HI_k``
     - RW
     - A[63:32]
   * - 0x10C + 0x20 k
     - ``CMP_B_LO_k``
     - RW
     - B[31:0]
   * - 0x110 + 0x20 k
     - ``CMP_B_HI_k``
     - RW
     - B[63:32]
   * - 0x114 + 0x20 k
     - ``CMP_STATUS_k``
     - RO
     - [0] ``ACTIVE``: a slice of k runs or drains (synchronized); [1] locked (``EN`` or
       ``ACTIVE``)
   * - 0x118 + 0x20 k
     - ``CMP_HITS_k``
     - RO
     - hits of k since ``EN`` last rose, saturating at 0xFFFFFFFF

The register slice answers in the cycle after ``req`` (as every system-domain frame); a
write takes effect at that edge.

Crossings
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - What
     - Cell
   * - system
     - core i
     - slice select (level) per comparator
     - ``idl_sync_2ff``
   * - system
     - core i
     - ``MODE``, ``A``, ``B`` (quasi-static, rule above)
     - none: locked while used
   * - core i
     - system
     - hit count per lane (4-bit Gray)
     - ``idl_sync_gray``
   * - core i
     - system
     - slice active flag (level)
     - ``idl_sync_2ff``
   * - system
     - trace
     - trigger pulse to the on-chip sink
     - ``idl_sync_pulse``

The active flag covers the last hit count: it stays high two core cycles past the pipeline's
last hit, the Gray register takes the last count one core cycle after the hit, and the count
takes one more system register than the flag after the two-flop stage. With the core clock at
most twice the system clock the last count is summed no later than the cycle in which
``ACTIVE`` reads 0.

What was run
------------

* ``make lint`` (Verilator ``-Wall``, slang, Verible format) and ``make elab`` (Yosys: no
  latch other than the 40 clock-gate latches, no loop, undriven or multiply driven net) in
  both configurations: clean.
* The existing top-level tests ``top_random_*``, ``top_trig_*``, ``top_reset_*``,
  ``top_flush*``, ``top_stop_flush_*``, ``top_overflow_*``, ``top_readout_*``, ``top_slices_*``
  pass in both configurations with the unit wired (the sink's ``trig_i`` from ``sink_trig_o``,
  ``SINK_TRIGGER`` still triggering). ``top_discovery_*`` fails: it still expects frames 5 and
  8 to answer ``PSLVERR`` (:doc:`known_issues`). The kernel tests were not run with this
  change (they need ``make cases``).
* The unit's own tests (``dv/trig/tests.list``, written from this page and
  :doc:`sys_src` by another author, expected values from ``dv/model/sys_model.sv``):
  ``trig_pc``, ``trig_tap``, ``trig_modes``, ``trig_seq``, ``trig_irq``, ``trig_stim``,
  ``trig_sync``, ``trig_reset``, ``trig_wrap`` in both configurations and ``trig_rearm`` in
  main pass on this RTL with the bound checkers on. They found one fault, fixed: a lane's
  hit-count delta was widened before its modulo-16 subtraction, so a count that wrapped
  added a wrong delta.
* Input registers shared per source and the counters' carry: ``make lint`` and ``make elab``
  in both configurations (clean); the runs of ``dv/trig/tests.list`` and ``ctm_latency_*``
  (``dv/ctm/tests.list``), ``python3 dv/run_tests.py -j 3``, all pass except ``trig_seq_m``,
  which fails on the carry: ``dv/model/sys_model.sv`` still drops the events past a terminal
  count (round 0: ``CNT_VALUE_0`` 1, model 2). With the model's counter changed to the rule of
  Counters in a working copy (not committed: the model belongs to the tests' author), every
  ``trig_*`` run passes. Halt latency unchanged: 8.92, 7.95, 6.78 and 8.89 cycles of the
  slower clock (``ctm_latency_450_400_m``, ``_200_400_m``, ``_800_400_m``, ``_450_400_s``).
* ``make synth-unit UNIT="trig trig_cmp"`` (``CONFIG=main``, then ``CONFIG=smallest``), before
  placement, ASAP7, WC figures after the floorplan step (the same as after synthesis). Before:
  ``rtl/`` of commit ``e8c9b39`` (each slice with its own input register); after: ``rtl/`` of
  commit ``a075eb4`` (shared input registers, counter carry), no uncommitted change under
  ``rtl/`` (the next change under ``rtl/``, ``5da090b``, is a comment).

  .. list-table::
     :header-rows: 1

     * - Unit, configuration
       - Cells (flip-flops, clock gates), area
       - WC worst slack
       - WC register to register
       - BC worst; hold WC, BC
     * - ``idl_trig`` main, before
       - 77,475 (8,429, 40), 10,496.9 um2
       - +899.9 (``reg_addr_i`` into a comparator configuration register)
       - +1,343.4 (configuration into a core slice's hit count)
       - +1,350.0; +97.2, +48.4
     * - ``idl_trig`` main, after
       - 65,779 (4,845, 52), 8,456.8 um2
       - +848.9 (``reg_addr_i`` into a ``CMP_HITS`` register)
       - +1,339.5 (configuration into a core slice's hit count)
       - +1,317.8; +96.4, +47.8
     * - ``idl_trig`` smallest, before
       - 26,741 (3,201, 16), 3,555.9 um2
       - +1,016.0 (``reg_addr_i`` into a ``CMP_HITS`` register)
       - +1,487.1 (a slice's input register into its hit count)
       - +1,401.7; +97.6, +48.5
     * - ``idl_trig`` smallest, after
       - 25,897 (2,449, 21), 3,273.0 um2
       - +895.0 (``reg_addr_i`` into a counter, through the arm)
       - +1,382.5 (the core's shared input register into a slice's hit count)
       - +1,345.8; +96.2, +47.7
     * - ``idl_trig_cmp`` 2 lanes, before
       - 1,631 (144, 1), 210.3 um2
       - +1,382.5 (``lane_valid_i`` into the value register's enable)
       - +1,573.2 (compare and hit count)
       - +1,472.7; +8.2, +3.8
     * - ``idl_trig_cmp`` 2 lanes, after
       - 1,132 (16, 1), 130.9 um2
       - +958.6 (``in_value_i`` into a hit count)
       - +1,825.2
       - +1,267.3; +8.2, +3.8
     * - ``idl_trig_cmp`` 1 lane, before
       - 823 (75, 1), 105.0 um2
       - +1,386.4 (``lane_valid_i`` into the value register's enable)
       - +1,556.7 (compare and hit count)
       - +1,474.0; +8.2, +3.8
     * - ``idl_trig_cmp`` 1 lane, after
       - 593 (11, 1), 66.5 um2
       - +989.1 (``in_value_i`` into a hit count)
       - +1,930.9
       - +1,290.6; +8.2, +3.8

  Since the slice no longer holds the value register, the compare of ``idl_trig_cmp`` alone
  starts at its ``in_value_i`` port with 30 % of the period as input delay (conservative: in
  the unit it starts at the shared register, timed in the ``idl_trig`` rows). In the
  smallest configuration the shared registers replace 1,024 flip-flops by 272 (the core's 64
  and the tap's four fields, 208) and the unit shrinks by 8 % in area; in main the 32 core
  slices' 4,096 value flip-flops become 512 and the area falls by 19 %, while the system
  slices keep one register each (Input registers). An earlier run of ``idl_trig`` in main
  on the tree before the cross-trigger and power units gave 77,624 cells and +879.7 ps.
  Placement, clock tree and routing were not run.
