Bus trace encoder
=================

``idl_bte`` is the bus trace encoder of one AXI tap (system domain, 400 MHz, 2.5 ns). It
observes the five AXI4 channels through the tap capture register, takes the outstanding
tracker's transaction events, and hands ``PKT_SYNC``, ``PKT_BUS``, ``PKT_OVERFLOW`` and
``PKT_MODE`` messages to the tap's packetizer. Every byte it emits is defined in :doc:`stream`
(sections Bus records and Bus messages); its registers are frame 20 + j (table below). This
page describes how the RTL implements that specification and which choices it makes where the
specification leaves room; the reference model makes the same choices.
The address and ``AxPROT`` filter of release 2 (:doc:`filter`, Bus encoder) is built: this
page says where it sits (Address filter below); with every filter register at reset the
encoder writes release 1's stream.

.. contents::
   :local:

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/bte/idl_bte_pkg.sv``
     - stage records (tap cycle, coded cycle, record slots, buffer entry), record layouts
   * - ``rtl/bte/idl_bte.sv``
     - unit top: interfaces, clock gate and its control, ``idle_o``
   * - ``rtl/bte/idl_bte_front.sv``
     - delay stages D1 to D3, decode stage E0 (filters, codes, items, marks), mode control,
       flush requests, the ``TIME`` count
   * - ``rtl/bte/idl_bte_fcmp.sv``
     - address filter: range and ``AxPROT`` compare of one address channel (in D1)
   * - ``rtl/bte/idl_bte_filt.sv``
     - address filter: E0 state (pass bits, write-data order) and the channels it keeps
   * - ``rtl/bte/idl_bte_dict.sv``
     - control dictionary of one address channel: compare (C1) and resolve (C2)
   * - ``rtl/bte/idl_bte_diff.sv``
     - differential coder of one field: subtract (C1) and size-of (C2)
   * - ``rtl/bte/idl_bte_coder.sv``
     - stages C1 and C2: the two dictionaries, the four differential coders, the rest of the
       cycle carried alongside
   * - ``rtl/bte/idl_bte_pack.sv``
     - stage C3 (record bytes of each slot) and stage C4 (the two record groups)
   * - ``rtl/bte/idl_bte_buf.sv``
     - buffer writer (drop, overflow, restart request) and the entry buffer
   * - ``rtl/bte/idl_bte_msg.sv``
     - message builder: aggregation, control messages, flush, idle close
   * - ``rtl/bte/idl_bte_regs.sv``
     - register slice (frame 20 + j)
   * - ``rtl/top/idl_tap_trace.sv``
     - one tap's trace path: capture, tracker, encoder, monitor, and the source link
       ``idl_src_link`` (packetizer, dual-clock FIFO, flush crossings) shared by every source
   * - ``dv/assert/idl_bte_chk.sv``, ``dv/assert/bind_bte.sv``
     - bound checker

Pipeline
--------

::

  tap --> [capture] --cap--> [D1] [D2] [D3] --E0 decode--> [C1] --> [C2] --> [C3] --> [C4]
          (clk_i)             | tracker (clk_i): evt, TRK_LAT after cap  |
                              +------------- gated clock ------------------------------->
      --> buffer writer --> entry buffer (8) --> message builder --> [msg queue (2)] --> msg

Capture (``idl_axi_capture``, outside the unit, ungated ``clk_i``)
  Registers every tap signal while ``cap_en`` is high; its output ``cap`` is one cycle old.
  The encoder asks for the capture with ``cap_en_o`` (requested or current mode not
  ``BMODE_OFF``); the tap wrapper ORs in the performance monitor's request and returns the
  actual enable on ``cap_en_i``. A shift register of ``cap_en_i`` (ungated, four flops) says
  which stage holds a capture taken while the capture was enabled (*fresh*).

D1 to D3 (gated)
  ``TRK_LAT`` (3) delay stages of the whole capture (valid, ready and payload of the five
  channels, about 330 bits each), so that the stage-E0 input holds the tap cycle whose
  tracker events arrive on ``evt`` in the same clock cycle. A tap cycle at the capture output
  in cycle ``c`` is decoded at E0 in cycle ``c + 3``.

E0 decode (``idl_bte_front``, combinational, into C1)
  Applies the mode control of the cycle (below), the channel and ID filters, forms the five
  channel codes, decides whether the cycle is recorded, which items it has and its marks, and
  attaches the ``TIME`` count and the control flags (OVERFLOW, SYNC, MODE marker, flush). The
  mode, the mode-change bound counter, the pending flush requests, the ``TIME`` count and
  ``prev`` of the codes live here; all of them except ``prev`` are on the ungated clock.

C1 (``idl_bte_coder``)
  Dictionary compare of the AW and AR tuples (parallel, all entries, with the correction for
  the C2 write of the same edge, as in ``idl_addr_comp``); differential subtract of the four
  fields (``x - r`` and ``r - x`` in parallel, and the borrow), reference update. A SYNC on the
  cycle clears the references before its own subtraction (reference 0) and forces an empty
  hit vector.

C2 (``idl_bte_coder``)
  Dictionary resolve: hit and index from the one-hot vector; a miss writes the tuple at the
  write index and advances it; a SYNC first clears every valid bit and the write index.
  Differences: sign, magnitude (one of the two C1 results) and size-of (highest nonzero byte
  plus one).

C3 (``idl_bte_pack``)
  Builds each record slot at fixed positions: ``TIME`` (0, 1 or 4 bytes), ``CYC`` (2), AW (up
  to 12), W (up to 10), B (2), AR (up to 12), R (up to 10), RC (2), ``XMARK`` (0 or 1), with
  its length.

C4 (``idl_bte_pack``)
  The C4 registers hold the slots; C4 concatenates them into two groups, registered in the
  group registers that the buffer writer reads: group A = ``TIME``, ``CYC``, AW, W, B (at most 30
  bytes) and group B = AR, R, RC, ``XMARK`` (at most 25 bytes), each with its byte count, and
  forms the
  control entry of the cycle (OVERFLOW, SYNC with its mode byte, MODE marker, flush flags).

Buffer writer and entry buffer (``idl_bte_buf``)
  A buffer of ``BUF_DEPTH`` = 8 flop entries; an entry is a control entry or a group (up to
  30 record bytes and the cycle's timestamp). When group A and group B of a cycle together
  hold at most 30 bytes, the writer appends group B to group A and writes them as one group
  (one entry); otherwise they are two entries. Up to three entries per cycle are written at
  consecutive positions (control, group A or the merged group, group B, the empty ones
  skipped); one is read per cycle. The drop and overflow rules are below.

Message builder (``idl_bte_msg``)
  Holds the open ``PKT_BUS`` message (32 bytes, byte count, timestamp of its first group), an
  idle counter, and a message queue of two registers: the head register drives ``msg``, the
  tail register holds the next message while the head waits for the packetizer. The builder
  loads the queue in any cycle in which it held at most one message after the previous edge
  (a registered condition), so one message per cycle goes through while the packetizer takes
  one per cycle, and ``msg.ready`` only selects the queue registers' inputs (the head takes
  the loaded message or the tail's) and drives no decision of the builder. Per cycle it takes
  the head entry:

  * a group that fits the open message (byte count plus group length at most 32) is appended;
    otherwise the open message moves to the message queue and the group opens the next
    message (both in one cycle); a group opens a message when none is open;
  * a control entry takes one cycle per step: close the open message, the ``PKT_OVERFLOW``
    message, the ``SYNC`` message, a marker-only message, the ``PKT_MODE`` message, each step
    only when it applies; the flush flag goes on the step :doc:`stream` (Flush) names;
  * after ``BTE_IDLE_CLOSE`` cycles with no group appended, an open message closes.

  ``flush.done`` pulses in the cycle after a flush-flagged message of an interface flush was
  accepted; ``BTE_FLUSH[0]`` falls in the cycle after that of a register flush was accepted.

Latency and throughput
----------------------

Counted from the register stages, not measured: a handshake on the tap at edge 0 is at the
capture output after edge 0, in D1, D2, D3 after edges 1 to 3, decoded at E0 in cycle 3 and in
C1 after edge 4, C2 after 5, C3 after 6, C4 after 7, in the group registers after 8, in the
buffer after edge 9, appended to the open message or loaded into the message queue after
edge 10 at the earliest (on ``msg`` from that edge when the queue was empty).

Every stage takes one tap cycle per clock cycle, whatever it holds: all five channels may
handshake in every cycle and nothing is ever stalled (the tap has no ready to give). The
buffer takes up to three entries per cycle; the message builder takes one entry per cycle
(one control step per cycle for a control entry) and hands over up to one message per cycle,
so the record rate out of the encoder is at most one group, up to 30 bytes, per cycle: one tap
cycle per clock whenever its records fit one group. In practice the packetizer and the funnel
share set it. Excess fills the buffer and leads to overflow.

Mode change
-----------

``BTE_CTRL.MODE`` holds the requested mode; the current mode is in E0. A register write is
accepted at edge ``w``; E0 sees the new request from cycle ``w + 1``. Per cycle ``k >= w + 1``
(all of this in E0, ungated):

* current ``BMODE_OFF``, requested not ``BMODE_OFF``: the switch waits until stage D3 is fresh
  (the capture is enabled from cycle ``w + 1`` on, so D3 is fresh at the latest in cycle
  ``w + 5``); at that cycle
  the mode becomes the requested one and the cycle gets a ``SYNC`` with the new mode;
* current not ``BMODE_OFF``, requested ``BMODE_OFF``: in cycle ``w + 1`` the mode becomes
  ``BMODE_OFF``; the cycle gets ``SYNC`` with mode ``BMODE_OFF`` and a flush (the flush of a
  disable, like a register flush without ``BTE_FLUSH[0]``); the cycle itself is not recorded;
* both enabled and different: the change is pending. A bound counter starts at 0 in cycle
  ``w + 1`` and counts cycles. In cycle ``k`` the change takes effect when both
  ``evt.rd_burst_open`` and ``evt.wr_burst_open`` were low in cycle ``k - 1`` (no data burst
  partly delivered after the previous tap cycle), with ``forced = 0``; otherwise, when the
  counter has reached ``BTE_MODE_BOUND``, with ``forced = 1``. The cycle gets the MODE marker
  and is decoded in the new mode. ``BTE_MODE_BOUND`` 0 forces at the first cycle unless it is
  eligible.

A new write while a change is pending replaces it (the counter restarts); writing the current
mode cancels it. ``BTE_STATUS[2]`` reads 1 while a change is pending. The MODE marker, its
cycle and the change of mode do not touch the dictionaries or references. ``BTE_FORCED_COUNT``
counts forced changes.

Filters and data capture (``BTE_CHAN_EN``, ``BTE_ID_FILTER``, ``BTE_CTRL.DCAP``) apply at E0
from cycle ``w + 1`` too, with no marker: the records say what they carry.

Address filter
--------------

The filter of :doc:`filter` (Bus encoder) is implemented as that page's Pipeline and tracker
additions state; ``BTE_FILT_CTRL``, ``BTE_PROT_FILT`` and the four ``BTE_RANGE_*`` registers of
each range are below.

D1 (``idl_bte_fcmp``, two instances)
  The AW and AR payloads of the D1 register are compared with both ranges (four 40-bit
  magnitude compares per channel) and the ``AxPROT`` value and care mask; the two pass
  decisions are registered into D2 and carried through D3 with the payload, so E0 gets them
  with the tap cycle. No stage is added.

E0 (``idl_bte_filt``, on ``gclk``)
  One pass bit per tracker entry and direction, written at every tracked start from the pass
  decision (``rd_start_idx``, ``wr_start_idx``), and the write-data order (256 pass bits in
  flops, read and write pointers, the count of waiting AWs, ``w_ahead``, ``w_prog``,
  ``w_lost``). Per cycle it gives the channels kept: AW and AR by their pass decision, B and R
  by the pass bit of the tracker's owner entry (``wr_own``, ``rd_own``; none: removed), W by
  the pass bit of its owner AW (the head of the order after this cycle's AW; none: removed).
  E0 ANDs the kept vector into the channel ``VALID`` s ahead of the channel and ID filters, so
  codes, ``prev``, the recorded decision, items, marks and ``TIME`` follow from the channels
  after removal. The AW handshake's data-ahead field goes into the ``XMARK`` bits [4:3]; the
  ``SYNC`` byte gets bit 3 (``f``) while the filter is in effect.
  The enable's cycle loads the order from the tracker's ``wr_aw_wait``, ``wr_w_ahead`` and
  ``wr_w_prog`` (the bits themselves are 0, cleared while disabled); the restart cycle of an
  overflow clears every pass bit before its own handshakes; a cycle decoded with the mode off
  clears the whole state.

``BTE_FILT_COUNT`` counts the AW and AR handshakes the filter removes in the cycles the other
event counters count (fresh, current mode not ``BMODE_OFF``), whatever the channel and ID
filters. ``BTE_STATUS[5]`` sets when the order is lost (a push into the full order, or a
burst ending with no AW waiting while ``w_ahead`` is 255) while the filter is in effect.

Flush
-----

A pulse on ``flush.req`` (with ``flush.sync``) or a write of ``BTE_FLUSH`` with [0] set (with
[1]) sets a pending flush; the next cycle decoded at E0 takes it: the flush belongs to that
cycle, ahead of its records (:doc:`stream`, Flush). A ``flush.req`` pulse in cycle ``f`` (or a
``BTE_FLUSH`` write accepted at the edge that ends cycle ``f``) is taken by the tap cycle
decoded at E0 in cycle ``f + 1``, whose timestamp is ``ts_i`` of cycle ``f + 1``. Pending requests from both sources that
meet join in one flush; a SYNC is asked when either asks for one and the mode (after the
cycle's mode control) is not ``BMODE_OFF``. The flush of a disable is one more source of the
same kind. Cycles after the flush cycle are decoded normally behind it. ``BTE_FLUSH[0]`` reads
1 from the write until the flush-flagged message of that flush has been accepted.

Overflow
--------

The buffer writer compares the number of entries of the cycle in C4 (0 to 3) with the free
entries:

* no overflow open: when they fit they are written; otherwise the whole cycle is dropped, an
  overflow opens (``BTE_STATUS[3]`` sets), and its records are counted;
* overflow open: every cycle is dropped and its records counted (16 bits, saturating), until
  the cycle that carries the restart. When at least three entries are free, the writer
  requests a restart from E0 once; E0 gives the next cycle it decodes the OVERFLOW flag and a
  SYNC (the restart), so the coders restart exactly at that cycle. When that cycle reaches the
  writer it is written with the OVERFLOW count in its control entry (the free count can only
  have grown, since nothing was written meanwhile), the overflow closes and the count clears.

A flush of a dropped cycle is kept by the writer and flags the restart cycle's SYNC (and asks
for it, which it has anyway); the coders restart at the flush's cycle, as at any SYNC, so the
dropped cycles after it are counted against the restarted references. A MODE marker of a
dropped cycle is lost; the SYNC of the restart carries the mode. ``BTE_DROP_COUNT`` adds the
dropped records, ``BTE_OVF_COUNT`` counts OVERFLOW messages.

Clock gating
------------

D1 to D3, C1 to C4, ``prev``, the buffer and the message builder run on ``gclk`` from one
``idl_clk_gate``. The capture, the tracker, the register slice, the mode control, the flush
requests, the fresh flags and the ``TIME`` count stay on ``clk_i``. The enable is
``!rst_ni || cg_force_i || !BTE_CLKGATE[31] || !quiet || (enabled && idle_count <
BTE_CLKGATE[15:0])`` (``cg_force_i``: the power controller's policy input, high while
``PWR_CTRL.SRC_CG_EN`` is clear, :doc:`pwr`),
where ``quiet`` means: no fresh capture with a ``VALID`` high or a ``READY`` different from
the previous cycle's (an ungated 5-flop copy of the readies) while the requested or the
current mode is not ``BMODE_OFF``, no such activity in D1 to D3
and no cycle with records or control in C1 to C4, an empty buffer, no open or offered
message, no control step in progress, no pending mode change, flush, restart request or
enable switch, no open overflow, and no ``flush.done`` pending. ``idle_count`` counts
consecutive quiet cycles. The activity term comes from the capture flops, so the gate opens
in time for the edge that loads D1 with the first active cycle: no tap cycle is lost.

While the gate is closed the tap cycles are quiet (no ``VALID``, ``READY`` unchanged), which in
every mode are unrecorded cycles: the ungated ``TIME`` count adds one per cycle in which the
gate is closed, and in an open cycle it follows E0 (reset when E0 records the cycle, else
plus one). ``prev`` is unchanged across a closed period and equals the quiet codes.
``BTE_STATUS[1]`` reads the gate state; ``idle_o`` is ``quiet`` and no flush request pulse
in the cycle. A flush request opens the gate from the next cycle (it is pending then), so the
register decode of a ``BTE_FLUSH`` write does not reach the gate's enable latch.

Registers (frame 20 + j)
------------------------

System domain, ``idl_reg_if`` device side with ``AW = FRAME_OFS_W``; ``ack`` one cycle after
``req``; an offset not in the table answers ``err`` and changes nothing; a write of a reserved
mode (6 or 7) to ``BTE_CTRL`` answers ``err`` and changes nothing; a write of a quasi-static
filter register while ``BTE_STATUS[0]`` is 1 or ``BTE_CTRL.MODE`` is not ``BMODE_OFF``
answers ``err`` and changes nothing (:doc:`registers`, frame 20 + j). Writes honour the byte
strobes; writes to read-only registers are ignored without error. Counters are 32 bits,
saturating, cleared by reset and by ``BTE_CTRL[31]``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset)
   * - 0x000
     - ``BTE_CTRL``
     - RW
     - [2:0] ``MODE``, the requested mode (0, ``BMODE_OFF``); [8] ``DCAP``, data capture (0);
       [31] write 1: clear all counters (reads 0)
   * - 0x004
     - ``BTE_MODE_BOUND``
     - RW
     - [15:0] cycles a mode change may wait for a burst boundary (1024)
   * - 0x008
     - ``BTE_CHAN_EN``
     - RW
     - [0] AW, [1] W, [2] B, [3] AR, [4] R: channel traced (0x1F)
   * - 0x00C
     - ``BTE_ID_FILTER``
     - RW
     - [7:0] ID value, [15:8] ID mask, [31] enable (0): when enabled, AW, AR, B and R pass
       only when ``(ID ^ value) & mask`` is 0
   * - 0x010
     - ``BTE_CLKGATE``
     - RW
     - [15:0] quiet cycles before the pipeline clock is gated (16); [31] gating enabled (1)
   * - 0x014
     - ``BTE_IDLE_CLOSE``
     - RW
     - [15:0] cycles without a group before an open message closes (64)
   * - 0x018
     - ``BTE_FLUSH``
     - RW
     - [0] write 1: flush; reads 1 while a register flush is in progress; [1] with SYNC
   * - 0x01C
     - ``BTE_STATUS``
     - RO, W1C
     - [0] enabled (current mode not 0); [1] pipeline clock gated; [2] mode change pending;
       [3] overflow (W1C); [4] protocol error: an orphan response or an early write response
       was seen (W1C); [5] the address filter's write-data order was lost (W1C); [10:8]
       current mode
   * - 0x020
     - ``BTE_REC_COUNT``
     - RO
     - records written into the buffer (``TIME``, ``CYC``, items and ``XMARK``)
   * - 0x024
     - ``BTE_DROP_COUNT``
     - RO
     - records dropped
   * - 0x028
     - ``BTE_OVF_COUNT``
     - RO
     - ``PKT_OVERFLOW`` messages written
   * - 0x02C
     - ``BTE_UNTRACKED_COUNT``
     - RO
     - AW and AR handshakes the tracker could not track, while enabled
   * - 0x030
     - ``BTE_ORPHAN_COUNT``
     - RO
     - orphan B and R beats, while enabled
   * - 0x034
     - ``BTE_FORCED_COUNT``
     - RO
     - forced mode changes
   * - 0x038
     - ``BTE_SETTLE``
     - RW
     - [15:0] ``CYCLES``: settle window after the capture's enable, in system cycles
       (0x0100); [31] ``PREEN``: classify responses of transactions opened before the enable
       as pre-enable responses (0). Read by the tap's tracker (:doc:`axi_tracker`, Enable
       during traffic); write it while the capture is disabled
   * - 0x03C
     - ``BTE_PREEN_COUNT``
     - RO
     - pre-enable B and R beats, while enabled
   * - 0x040
     - ``BTE_EARLY_B_COUNT``
     - RO
     - write responses before the last beat of their write data (early write responses),
       while enabled
   * - 0x044
     - ``BTE_FILT_CTRL``
     - RW, quasi-static
     - range ``r`` in byte ``r``: [8r] ``AW``, [8r + 1] ``AR``, [8r + 2] ``EXCL`` (0)
   * - 0x048
     - ``BTE_PROT_FILT``
     - RW, quasi-static
     - [2:0] ``VALUE``, [10:8] ``CARE`` (0, 0)
   * - 0x04C
     - ``BTE_FILT_COUNT``
     - RO
     - AW and AR handshakes removed by the address and ``AxPROT`` filter, while enabled
   * - 0x050 + 0x10 r
     - ``BTE_RANGE_LO_L(r)``, then ``_LO_H`` (+4, [7:0]), ``_HI_L`` (+8), ``_HI_H`` (+0xC, [7:0])
     - RW, quasi-static
     - the 40-bit bounds ``LO_r`` and ``HI_r`` of range ``r`` (0), inclusive

The untracked, orphan, pre-enable and early-response counters and ``BTE_STATUS[4]`` count the
tracker's events of fresh cycles while the current mode is not ``BMODE_OFF``, whatever the
filters. ``err_tap_o`` (to frame 0's error interrupt, ``ERR_STATUS[2]``) is the tracker's
``err_o``: it pulses for every orphan and every early write response the tracker reports,
whatever the mode (the capture may run for the monitor alone). Pre-enable responses set no
error bit.

``BTE_SETTLE.PREEN`` resets to 0 so that a capture enabled on an idle port keeps the release-1
protocol check: with ``PREEN`` set, a response of an ID that has had no address since the
enable is never an error, so an orphan of an unused ID goes unreported. Software that enables
the capture (``BTE_CTRL.MODE`` from ``BMODE_OFF``, or the monitor) while the port carries traffic
sets ``PREEN`` and a window covering the slave's longest response time first.

Parameters
----------

``MAX_OUTSTANDING`` (tracker entries per direction, 1 to 16, reaches the tracker and the
filter's pass bits) and
``DICT_ENTRIES`` (2 to 16, a power of two: the address item has a 4-bit index) are checked at
elaboration.

Choices where the specification leaves room
-------------------------------------------

* The control dictionary covers the AW and AR tuples, one dictionary per channel, one lookup
  per cycle each. B and R carry ID and response raw (two bytes): a dictionary index would save
  at most one byte on them.
* ``READY`` without ``VALID`` is a state of its own at the full signal level (code ``01``) and
  IDLE at the bus state level.
* ``BMODE_FT`` and ``BMODE_BT`` compare codes with the previous tap cycle, not payloads:
  payload changes during a wait (an AXI4 protocol error) are seen in ``BMODE_FC`` only.
* A group (the records of a tap cycle when they fit 30 bytes, else either half of them: group
  A or group B) never spans two messages; that is stricter than the record rule of
  :doc:`stream` and keeps the message builder to one append per cycle.
* Overflow drops whole tap cycles; the restart cycle is requested when three entries are free.
* Enabling waits for a fresh capture; disabling takes effect at once and the disable's cycle
  is not recorded.
* The message timestamp is the system-domain timestamp in the cycle the tap cycle is decoded
  at E0, ``TRK_LAT + 1`` cycles after the tap handshake.

Timing
------

``make synth-unit UNIT=bte CONFIG=main SYN_BUILD=build/syn`` on the RTL with the address filter
(commit 6aa3669, ``syn/idl_bte_flat.sv``, ``syn/idl_dts.sdc``: 400 MHz, 30 % of the period as
delay on every port, before placement, ideal clocks): 54,331 cells, 7,875.3 um^2; WC setup
worst slack +319.3 ps (``reg_addr_i`` to ``idle_o``, port to port), register to register
+1,282.8 ps (the mode-change bound counter into a 32-bit counter of the register slice, now
nine), input to register +663.6 ps (``trace_allow_i`` into the ``TIME`` count), register to
output +1,084.6 ps; no violating endpoint at WC or BC; hold +80.1 ps (WC) and +27.6 ps (BC).
Against the run below (49,262 cells, 7,195.3 um^2, WC +488.1 ps, register to register
+1,432.5 ps): 5,069 cells (10 %) and 680 um^2 more for the filter (two pairs of 40-bit
bounds compared in D1 for each address channel, 256 pass bits of the write-data order with its
256-to-1 head select, 32 pass bits of the tracker entries, the filter registers and one more
counter) and for ``BTE_SETTLE``, its two counters and the ``XMARK`` record, which that run did
not have; the slack is lower on every class, but the run below used the earlier per-unit
constraint file without clock uncertainty, input slew and output load (:doc:`synthesis`, up to
80 ps more setup slack), so the two are not directly comparable. The filter's E0 selects are
not on the worst register-to-register path. Placement, routing and the smallest configuration
were not run.

The earlier run, on the RTL with the two-register message
queue and the group merge: 49,262 cells, 7,195.3 um^2; WC setup worst slack +488.1 ps (from
the ``reg_addr_i`` port to the ``idle_o`` port, port to port), register to register
+1,432.5 ps (from the mode-change bound counter into a 32-bit counter of the register slice;
the message builder's and the buffer writer's paths, the merge shifter and the queue's
``msg.ready`` select included, have more), input to register +925.5 ps (``cap_rvalid_i`` into
a register-slice counter), no violating endpoint at WC or BC, hold +95.8 ps at WC and +47.5 ps
at BC with ideal clocks. The run before these changes gave 51,681 cells, 7,127.5 um^2, WC
+74.1 ps (``cap_rvalid_i`` through the activity term to the clock-gate latch) and +1,314.0 ps
register to register. Placement, routing and the smallest configuration were not run.

The stage estimates from logic depth, with the tool notes' 1.1 ns for a 32-bit add at the slow
corner, that the register-to-register figure bounds:

* E0: filters (8-bit ID compares), codes, the 10-bit compare with ``prev``, the mode
  multiplexer, the item and recorded decisions and the control flags; the mode control's
  16-bit bound compare runs in parallel. About 1.2 ns.
* C1: 40- and 64-bit subtractions in both directions (about 1.3 ns for 64 bits) and the
  dictionary compare (33-bit equality against 16 entries plus the forwarding correction,
  about 0.8 ns) in parallel.
* C2: magnitude multiplexer and byte priority (size-of); dictionary index encode and write.
* C3: record bytes at fixed positions, with one 2-way shift (miss tuple) in the address items.
* C4: four dependent 5-bit additions for the slot offsets, then byte shifters of up to 30
  positions into 30 bytes; the longest of the unit's paths by estimate (about 1.8 ns).
* Buffer writer: the merge decision (a 5-bit add and compare of the two group lengths) ahead
  of the 3-bit entry count against the registered free count, three parallel position compares
  per entry; in parallel, the 25-byte shifter that places group B behind group A (0 to 30
  bytes).
* Message builder: a 6-bit add and compare for the fit, a 32-byte shifter of a 30-byte group by
  0 to 31 bytes, the step priority; about 1.6 ns. The queue's load decision is the registered
  full flag; ``msg.ready`` drives only the enables and the head's input select (load or tail).

What was run
------------

On the RTL with the address filter (commit 6aa3669; every filter register at reset unless
said):

* ``make lint-verilator`` and ``make lint-slang`` (both configurations) clean; Verible format
  check of the changed files clean. ``make elab`` (both configurations) clean.
* ``tb_bte`` (``dv/bte/tests.list``, both configurations, the 26 runs with the new
  ``bte_ovfwfirst_*``) with ``--coverage``: all pass (once before, without coverage, the 24
  runs then listed: all pass).
* Top-level runs with ``--coverage``: ``top_bus_(full|ovf|itrace_fsm)_m``, every
  ``top_bus_*_s`` run, ``tap_(b_early|preen)_(m|s)``, ``tport_kernel_s``,
  ``tport_kernel_ctl_s``, ``tport_trig_s``, ``top_msink_(kernel|flush)_s``: all pass;
  ``tport_kernel_filt_m`` fails in this build only, at the trace port's FIFO checker
  (:doc:`known_issues`), before any bus check. Then the 18 main-configuration runs of
  ``dv/bus/tests.list`` (``top_bus_*_m``, ``top_noovf_(mt|bt)_m``): all pass. Not run:
  ``tport_kernel_(m|ctl_m|filt_b_m)`` and the other ``dv/tport`` and ``dv/msink`` lines.
* A probe with the filter set (not a test; :doc:`filter`, What was run).
* ``make synth-unit UNIT=bte CONFIG=main``: figures under Timing.

On the RTL as described here (two-register message queue, groups merged when they fit,
control entry popped with its last step):

* ``make lint`` (Verilator ``-Wall`` and slang on both shipped configurations, Verible format
  check) and ``make elab`` (Yosys, both configurations): clean.
* The unit bench ``tb_bte`` (``dv/bte/tests.list``), both configurations: 17 of 18 runs pass;
  ``bte_tablefull_smallest`` failed on the reference model's copy of the tracker rules
  (exposed once the earlier builder's overflows no longer dropped the cycles in question) and
  passes since that copy was corrected (:doc:`testplan`, Bus trace encoder). The new ``bte_rate_*`` runs check the rate with the message link always ready;
  the earlier builder overflowed 179 times on ``bte_rate_main``.
* The top-level bus runs (``dv/bus/tests.list``, both configurations) and
  ``top_(discovery|reset|random_s1)``: all pass; ``top_noovf_bt_m`` meets the no-overflow
  target (0 OVERFLOW packets, 426 before). Figures in :doc:`known_issues` (Targets and measured
  figures, Bus encoder rate).
* ``make synth-unit UNIT=bte`` (main configuration): figures under Timing.

On the RTL with ``BTE_SETTLE``, the two new counters and the ``XMARK`` record: ``make lint`` and
``make elab`` clean; ``tb_bte`` as before (17 of 18 pass, ``bte_tablefull_smallest`` xfail);
the top-level bus runs listed in :doc:`axi_tracker` (What was run) pass; the ``XMARK`` bytes
were checked only by the smoke bench named there. ``make synth-unit UNIT=bte`` was
not run on it.

Earlier, on the RTL before the rate change: ``top_(discovery|reset|random_s1)`` with the taps
idle passed, and two differences between the RTL and the unit bench were resolved on the way:
a disabled channel keeps its ``READY`` in the codes (the RTL followed the specification), and
the cycle that takes a flush is stated in cycles of ``flush.req`` and of ``ts_i`` above (the RTL
takes a pulse seen in the cycle with timestamp ``t`` in the cycle with timestamp ``t + 1``).
