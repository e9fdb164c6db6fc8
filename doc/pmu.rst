Bus performance monitor
=======================

``idl_pmu`` (system domain, one per tap) counts the transactions of its tap from the outstanding
tracker's events (:doc:`axi_tracker`, ``idl_axi_evt_if.sink``, unchanged): three address
windows with read and write transfer and byte counts, read and write latency histograms with
``HIST_BINS`` programmable bins, the peak outstanding occupancy per direction, untracked
transactions and a global cycle counter. Software starts, stops and clears it, and takes an
atomic snapshot of every counter, which it reads at leisure. Three kinds of one-cycle event
pulses go to the trigger unit and the cross-trigger matrix. The structure follows the bus
monitor of the reference document on a performance monitor unit for an AXI-based multi-core
SoC (section 4.2: three address ranges, transfer counts and sizes, read and write latency
distributions, global clock count). Its registers are frame 24 + j (:doc:`registers`).

.. contents::
   :local:

Ports and parameters
--------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - system clock, synchronous reset
   * - ``evt`` (``idl_axi_evt_if.sink``)
     - in
     - transaction events of the tap's tracker
   * - ``regs`` (``idl_reg_if.dev``, ``AW = FRAME_OFS_W``)
     - in/out
     - frame 24 + j
   * - ``win_hit_o[NUM_WIN-1:0]``
     - out
     - pulse: an address handshake in window ``w``
   * - ``lat_over_o``
     - out
     - pulse: a transaction completed with its latency above the threshold
   * - ``cnt_ovf_o``
     - out
     - pulse: a counter overflowed
   * - ``idle_o``
     - out
     - the monitor is neither enabled nor running: it needs no events and may be clock-gated

``HIST_BINS`` (2 to 16) is checked at elaboration. ``NUM_WIN = 3`` and the tracker's widths are
in ``idl_pkg``; the monitor's widths and offsets in ``idl_pmu_pkg``.

**Integration.** The tracker produces events only while the tap capture register is enabled.
The capture enable of the tap is the OR of the bus encoder's need and ``!idle_o`` of the
monitor. ``PMU_CTRL.EN`` is there so that software can enable the capture ahead of ``START``:
transactions already in flight when the capture starts are not tracked, and their responses
are orphans or, with ``BTE_SETTLE.PREEN`` set, pre-enable responses (:doc:`axi_tracker`, Enable
during traffic; the monitor counts neither). Software sets ``EN``, lets the port settle, then
writes ``START``.

Counting rules
--------------

An event is **counted** when the monitor is running in the cycle in which the event is at
``evt`` (see Command timing). With ``a`` the transaction's start address (``rd_done_txn.addr``
or ``wr_done_txn.addr``) and window ``w`` defined by ``WIN_BASE[w] <= a <= WIN_LIMIT[w]``
(40-bit, inclusive, unsigned) and ``PMU_CTRL.WIN_EN[w]``:

.. list-table::
   :header-rows: 1

   * - Counter
     - Width
     - Adds
   * - ``RD_COUNT[w]``, ``WR_COUNT[w]``
     - 32
     - 1 per ``rd_done`` / ``wr_done`` event whose address is in window ``w``
   * - ``RD_BYTES[w]``, ``WR_BYTES[w]``
     - 48
     - ``rd_done_bytes`` / ``wr_done_bytes`` of those events
   * - ``RD_HIST[k]``, ``WR_HIST[k]``, ``k < HIST_BINS``
     - 32
     - 1 per ``rd_done`` / ``wr_done`` event (every window, none) whose latency ``L`` falls
       in bin ``k``: ``k`` is the number of bounds ``RD_BOUND[i]`` / ``WR_BOUND[i]``,
       ``i < HIST_BINS - 1``, with ``BOUND[i] <= L``
   * - ``RD_UNTRK``, ``WR_UNTRK``
     - 32
     - 1 per ``rd_start`` / ``wr_start`` event with ``tracked`` low
   * - ``RD_PEAK``, ``WR_PEAK``
     - 5
     - the largest ``rd_occ`` / ``wr_occ`` seen in a running cycle
   * - ``CYCLE``
     - 48
     - 1 per running cycle

Windows may overlap: a transaction counts in every window that contains its address. The bin
rule is a parallel comparison of the latency with every bound and a count of the bounds
passed. With ascending bounds, bin 0 is ``L < BOUND[0]``, bin ``k`` is
``BOUND[k-1] <= L < BOUND[k]`` and the last bin is ``L >= BOUND[HIST_BINS-2]``. With bounds out
of order the rule still names one bin. Transactions counted in windows and histograms are
the tracked ones that completed. Untracked ones appear only in ``RD_UNTRK`` / ``WR_UNTRK``.

**Overflow.** An increment that would take a counter past its largest value sets the
counter's overflow flag (``PMU_OVF``). With ``PMU_CTRL.SAT`` set the counter stays at its
largest value; with it clear the counter wraps (modulo its width). In either case
``cnt_ovf_o`` pulses. Peaks never overflow.

Command timing
--------------

A register access is accepted in cycle ``c`` (``req`` high, no ack pending) and acknowledged in
``c + 1``. A ``PMU_CMD`` write accepted in cycle ``c`` falls between the events at ``evt`` in
cycle ``c`` and those in ``c + 1``:

* ``START``: events from cycle ``c + 1`` are counted and ``CYCLE`` counts from cycle ``c + 1``.
* ``STOP``: events up to cycle ``c`` are counted, none after.
* ``SNAPSHOT``: the snapshot holds exactly the counts of the events up to cycle ``c`` (and the
  running cycles up to ``c``), with the overflow flags at that point. It is taken at once for
  every counter, so a snapshot during traffic is atomic.
* ``CLEAR``: every counter, peak and overflow flag restarts from zero with the events from
  cycle ``c + 1``; events up to ``c`` are in a ``SNAPSHOT`` of the same write.

One write may carry several commands. ``SNAPSHOT`` with ``CLEAR`` samples an interval and
starts the next one with no event lost or counted twice. ``STOP`` wins over ``START``. A write
to ``PMU_CTRL``, a threshold, a window or a bound accepted in cycle ``c`` applies to the events
from cycle ``c + 1``. The snapshot registers change only at a ``SNAPSHOT``; a read returns the
copy. The copy is the same in the cycles after the command: the next access starts at the
earliest two cycles after the ack.

**Event outputs** are registers. ``win_hit_o[w]`` pulses one cycle after an ``rd_start`` or
``wr_start`` event (tracked or not) at ``evt`` that is counted and has its address in window
``w`` (both in one cycle: one pulse). ``lat_over_o`` pulses one cycle after a counted
``rd_done`` with latency above ``RD_LAT_THRESH`` or a counted ``wr_done`` above
``WR_LAT_THRESH``, while ``PMU_CTRL.LAT_EV_EN`` is set. ``cnt_ovf_o`` pulses two cycles after
the event whose increment overflowed (for ``CYCLE``, two cycles after the running cycle that
overflowed it).

Microarchitecture
-----------------

Two pipeline stages behind the tracker's output registers:

1. **Match** (``idl_pmu_match``): the 40-bit window compares of the done addresses (read and
   write, three windows, base and limit: 12 compares) and of the start addresses (12 more),
   the latency compares with the ``HIST_BINS - 1`` bounds of each direction (one-hot bin), the
   threshold compares, the counted qualifiers (running and enables) are registered with the
   byte counts, the occupancies and the command pulses of the cycle. ``win_hit_o`` and
   ``lat_over_o`` leave this stage.
2. **Count** (``idl_pmu_count``): every counter adds its increment from the stage-1 register
   (``idl_pmu_ctr``: one adder, saturation or wrap, overflow flag, clear). A histogram adds
   through one incrementer per direction, fed by the one-hot multiplexer of the bin. The
   snapshot copy loads the counters' next values in the same edge as a ``SNAPSHOT`` that came
   through stage 1, so the copy includes the events of the command's own cycle. A ``CLEAR``
   loads zero instead.

The snapshot copy is in flip-flops, one per counter bit (``HIST_BINS`` 16: about 1,650 bits
of counters and as many of snapshot). A register file (``idl_rf_1r1w``) was not used: its one
write port would take one cycle per word to copy the counters, so the copy would not be
atomic without a second set of counters. The read multiplexer selects one 32-bit word of the
copy or of the configuration and is registered.

Timing: stage 1 is a 40-bit magnitude compare (about the depth of a 40-bit add) between
registers, and the bin count (``HIST_BINS - 1`` 16-bit compares and their sum); stage 2 is a
48-bit add of a 12-bit increment (a 12-bit add and a 36-bit incrementer) with saturation.
``make synth-unit UNIT=pmu`` times the monitor alone before placement (:doc:`synthesis`,
per-unit timing). Measured once in the main configuration (``HIST_BINS`` 16, copy of ``rtl/``
at commit eb109b9): 28,794 cells (4,163 flip-flops), 3,841 um2; WC worst setup slack
+799.8 ps (from the ``wr_done_lat`` port through the bin count into stage 1, with 30 % of the
period as port delay; in the design that port is a tracker output register), +1407.8 ps
register to register (cycle counter into the snapshot copy); BC +1298.0 ps; hold with ideal
clocks +95.8 ps (WC), +47.5 ps (BC). Smallest configuration (``HIST_BINS`` 4, copy at commit
9c05c09): 16,329 cells (2,219 flip-flops), 2,197 um2; WC +1107.9 ps (register address port
into a window limit), +1696.9 ps register to register; BC +1444.3 ps; hold +95.7 ps (WC),
+47.5 ps (BC).

SoC non-invasive debug enable
-----------------------------

With ``auth_niden_i`` low (synchronized in the system domain) the monitor counts nothing and
raises no event, as if stopped; its counters hold and count on when the enable returns
(:doc:`auth`, Non-invasive debug disabled). ``PMU_STATUS`` still shows the running state
that software set.

Registers (frame 24 + j)
------------------------

Offsets not listed, histogram offsets at or above ``HIST_BINS`` and bound offsets at or above
``HIST_BINS - 1`` answer ``err`` (``PSLVERR``) and change nothing. Writes honour the byte strobes
(a command in ``PMU_CMD`` and the fields of ``PMU_CTRL`` need byte 0; the ``_HI`` address fields
byte 0). A write to a read-only register (``PMU_STATUS``, ``PMU_OVF``, the snapshot registers)
answers ``err`` and changes nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``PMU_CTRL``
     - RW
     - [0] ``SAT``: counters saturate (1) or wrap (0), reset 1; [3:1] ``WIN_EN``: window
       enables, reset 0; [4] ``LAT_EV_EN``: latency events, reset 0; [5] ``EN``: monitor
       enabled (requests the tap capture; ``idle_o`` low), reset 0
   * - 0x004
     - ``PMU_CMD``
     - WO
     - write 1: [0] ``START``, [1] ``STOP``, [2] ``CLEAR``, [3] ``SNAPSHOT``; reads 0
   * - 0x008
     - ``PMU_STATUS``
     - RO
     - [0] running, [1] ``EN``, [2] some overflow flag set, [3] a snapshot was taken since
       reset
   * - 0x00C
     - ``PMU_OVF``
     - RO
     - live overflow flags: [2:0] ``RD_COUNT[w]``, [5:3] ``WR_COUNT[w]``, [8:6]
       ``RD_BYTES[w]``, [11:9] ``WR_BYTES[w]``, [12] a ``RD_HIST`` bin, [13] a ``WR_HIST`` bin,
       [14] ``CYCLE``, [15] ``RD_UNTRK``, [16] ``WR_UNTRK``; cleared by ``CLEAR``
   * - 0x010
     - ``PMU_RD_LAT_THRESH``
     - RW
     - [15:0] read latency threshold, cycles (reset 0xFFFF)
   * - 0x014
     - ``PMU_WR_LAT_THRESH``
     - RW
     - [15:0] write latency threshold, cycles (reset 0xFFFF)
   * - 0x020 + 0x10 w
     - ``PMU_WIN_BASE_LO[w]``
     - RW
     - window ``w`` base address [31:0] (reset 0)
   * - 0x024 + 0x10 w
     - ``PMU_WIN_BASE_HI[w]``
     - RW
     - [7:0] base address [39:32] (reset 0)
   * - 0x028 + 0x10 w
     - ``PMU_WIN_LIMIT_LO[w]``
     - RW
     - window ``w`` limit address [31:0], inclusive (reset 0xFFFFFFFF)
   * - 0x02C + 0x10 w
     - ``PMU_WIN_LIMIT_HI[w]``
     - RW
     - [7:0] limit address [39:32] (reset 0xFF)
   * - 0x080 + 4 i
     - ``PMU_RD_BOUND[i]``
     - RW
     - [15:0] read histogram bound ``i``, ``i < HIST_BINS - 1`` (reset ``16 (i + 1)``)
   * - 0x0C0 + 4 i
     - ``PMU_WR_BOUND[i]``
     - RW
     - [15:0] write histogram bound ``i``, ``i < HIST_BINS - 1`` (reset ``16 (i + 1)``)
   * - 0x100
     - ``PMU_SNAP_CYCLE_LO``
     - RO
     - snapshot of ``CYCLE`` [31:0]
   * - 0x104
     - ``PMU_SNAP_CYCLE_HI``
     - RO
     - [15:0] snapshot of ``CYCLE`` [47:32]
   * - 0x108
     - ``PMU_SNAP_PEAK``
     - RO
     - [4:0] ``RD_PEAK``, [20:16] ``WR_PEAK``
   * - 0x10C
     - ``PMU_SNAP_OVF``
     - RO
     - overflow flags at the snapshot, fields as ``PMU_OVF``
   * - 0x110
     - ``PMU_SNAP_RD_UNTRK``
     - RO
     - snapshot of ``RD_UNTRK``
   * - 0x114
     - ``PMU_SNAP_WR_UNTRK``
     - RO
     - snapshot of ``WR_UNTRK``
   * - 0x120 + 0x18 w
     - ``PMU_SNAP_RD_COUNT[w]``
     - RO
     - snapshot of ``RD_COUNT[w]``
   * - 0x124 + 0x18 w
     - ``PMU_SNAP_WR_COUNT[w]``
     - RO
     - snapshot of ``WR_COUNT[w]``
   * - 0x128 + 0x18 w
     - ``PMU_SNAP_RD_BYTES_LO[w]``
     - RO
     - snapshot of ``RD_BYTES[w]`` [31:0]
   * - 0x12C + 0x18 w
     - ``PMU_SNAP_RD_BYTES_HI[w]``
     - RO
     - [15:0] snapshot of ``RD_BYTES[w]`` [47:32]
   * - 0x130 + 0x18 w
     - ``PMU_SNAP_WR_BYTES_LO[w]``
     - RO
     - snapshot of ``WR_BYTES[w]`` [31:0]
   * - 0x134 + 0x18 w
     - ``PMU_SNAP_WR_BYTES_HI[w]``
     - RO
     - [15:0] snapshot of ``WR_BYTES[w]`` [47:32]
   * - 0x180 + 4 k
     - ``PMU_SNAP_RD_HIST[k]``
     - RO
     - snapshot of ``RD_HIST[k]``, ``k < HIST_BINS``
   * - 0x1C0 + 4 k
     - ``PMU_SNAP_WR_HIST[k]``
     - RO
     - snapshot of ``WR_HIST[k]``, ``k < HIST_BINS``

Before the first ``SNAPSHOT`` after reset the snapshot registers read 0. Reset clears
counters, flags and snapshot and stops the monitor. ``RD_PEAK`` and ``WR_PEAK`` start from 0.

Checker
-------

``dv/assert/idl_pmu_chk.sv`` (bound by ``dv/assert/bind_pmu.sv``) checks: the bin select of each
direction is one-hot when its done is counted and zero otherwise; ``regs.ack`` is a one-cycle
pulse only while ``req`` is high; ``win_hit_o[w]`` only with the window enabled and
``lat_over_o`` only with ``LAT_EV_EN``; the snapshot copy changes only at a ``SNAPSHOT`` or
reset; a peak is never below the occupancy counted; ``idle_o`` is low while running.

What was run
------------

Written from this page before the RTL. Verilator ``-Wall`` and slang lint at ``HIST_BINS`` 2, 4
and 16, and a smoke bench (``dv/tap_smoke/tb_pmu_smoke``, not in ``make test``):
random tracker events driven on ``evt``, windows, bounds (one out of order) and thresholds
programmed through the register port, six ``SNAPSHOT`` commands during traffic (every second
one with ``CLEAR``), ``STOP``, and a ``SNAPSHOT`` while stopped; every snapshot register is read
back and compared with counts built from this page, ``win_hit_o`` and ``lat_over_o`` are
compared in every cycle, with the checker bound, at ``HIST_BINS`` 2, 4 and 16, from random
initial state. Overflow was run on ``CYCLE`` only (the bench forces it to four below its
largest value while stopped): with ``SAT`` it stays at the largest value and ``cnt_ovf_o``
pulses in each of the 10 running cycles that overflow; without, it wraps to 9 with one
pulse; both with the flag in ``PMU_OVF`` and ``PMU_SNAP_OVF``. Not exercised: overflow of the
other counters, byte strobes below a full word, the monitor behind a real tracker. The
monitor's tests are listed in :doc:`testplan` when they exist.
