Registers
=========

One register space of 32 frames of 4 KiB (``PADDR[16:0]``), reached from the APB4 slave and
from the debug-access port through one arbiter in the system domain. ``PADDR[16:12]`` selects
the frame and ``PADDR[11:0]`` the byte offset; registers are 32 bits, word aligned, and honour
``PSTRB`` on writes. Reads of write-only fields return zero.

**Errors.** An access returns ``PSLVERR`` when its frame is not present in the configuration
(an encoder of a core or tap beyond ``NUM_CORES`` or ``NUM_TAPS``, a reserved frame, a unit not
yet built), when its offset is not a register of the frame, or when the frame sits in another
clock domain that does not answer within ``BRIDGE_TIMEOUT`` system cycles (its clock stopped or
held in reset). A write that fails for an unmapped frame or offset changes nothing. A bridged
access that times out cannot be withdrawn once the destination has sampled it: if the
destination's clock stops after that point, the write takes effect when the clock returns,
although the access returned ``PSLVERR``. Software that sees a time-out reads the register
back once the domain is running again.

**Domains.** Frames of the trace domain (timestamp, funnel, on-chip sink) and of each core
domain (instruction encoders) sit in those domains behind a request/acknowledge register
bridge. An access to them takes a few cycles of both clocks; ``PREADY`` stays low meanwhile.

Frame map
---------

.. list-table::
   :header-rows: 1

   * - Frame
     - Base
     - Unit
     - Domain
     - State
   * - 0
     - 0x00000
     - ID, configuration discovery, interrupts
     - system
     - built
   * - 1
     - 0x01000
     - timestamp generator
     - trace
     - built
   * - 2
     - 0x02000
     - funnel
     - trace
     - built
   * - 3
     - 0x03000
     - on-chip sink
     - trace
     - built
   * - 4
     - 0x04000
     - memory sink
     - system
     - built
   * - 5
     - 0x05000
     - trigger unit
     - system
     - built
   * - 6
     - 0x06000
     - cross-trigger matrix and run control (:doc:`ctm`, Registers)
     - system
     - built
   * - 7
     - 0x07000
     - power and clock controller (:doc:`pwr`, Registers)
     - system
     - built
   * - 8
     - 0x08000
     - system message source
     - system
     - built
   * - 9
     - 0x09000
     - debug access port status (:doc:`jtag`, Register frame 9)
     - system
     - built
   * - 10
     - 0x0A000
     - trace port and replicator filters (:doc:`tport`, Registers)
     - trace
     - built
   * - 11
     - 0x0B000
     - debug authentication (:doc:`auth`, Registers; present with ``AUTH = 1``)
     - system
     - built
   * - 12-15
     - 0x0C000
     - reserved
     - 
     - PSLVERR
   * - 16 + i
     - 0x10000 + 0x1000 i
     - instruction trace encoder of core i (i < NUM_CORES)
     - core i
     - built
   * - 20 + j
     - 0x14000 + 0x1000 j
     - bus trace encoder of tap j (j < NUM_TAPS)
     - system
     - built
   * - 24 + j
     - 0x18000 + 0x1000 j
     - performance monitor of tap j (j < NUM_TAPS)
     - system
     - built
   * - 28-31
     - 0x1C000
     - reserved
     - 
     - PSLVERR

Frame 0: ID and discovery
-------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x49445453
   * - 0x004
     - ``VERSION``
     - RO
     - [31:16] major, [15:0] minor: 0x00010000
   * - 0x008
     - ``CFG0``
     - RO
     - [3:0] NUM_CORES, [7:4] RETIRE_WIDTH, [11:8] NUM_TAPS, [15:12] NUM_SOURCES,
       [23:16] MAX_OUTSTANDING, [31:24] DICT_ENTRIES
   * - 0x00C
     - ``CFG1``
     - RO
     - [7:0] FUNNEL_W in bytes, [15:8] HIST_BINS, [20:16] log2(SINK_BYTES)
   * - 0x010
     - ``CFG2``
     - RO
     - [3:0] comparators (8), [7:4] counters (4), [11:8] sequencer states (4),
       [15:12] cross-trigger channels (4), [19:16] address windows per tap (3)
   * - 0x014
     - ``SINK_BYTES``
     - RO
     - on-chip sink size in bytes
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - [0] trigger (the trigger fired, or a cross-trigger channel routed to the interrupt:
       ``CTM_INT_STATUS`` in frame 6 says which), [1] sink threshold, [2] error. Set by the
       event, cleared by writing 1.
       [1] is set in every cycle in which either sink's fill is at or above its threshold
       (``SINK_STATUS[4]`` of the on-chip sink, synchronized, or ``MSINK_STATUS[4]``).
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - [2:0] enable per line (reset 0); a line is high while status and enable are both set
   * - 0x028
     - ``ERR_STATUS``
     - W1C
     - [0] register bridge timeout, [1] memory sink bus error (set by the first SLVERR or
       DECERR response of a capture, :doc:`sink_mem`, Errors), [2] tap protocol error (an
       orphan response, or a write response before the last beat of its write data, on any
       tap: :doc:`axi_tracker`, Orphans and protocol errors; a pre-enable response does not
       set it), [3] debug-access error (a debug-access operation ended with PSLVERR or was
       refused: the events that set frame 9 ``DAP_ERR``, :doc:`jtag`), [4] memory sink
       protocol error (the first write response of a capture with no burst outstanding or
       with a ``BID`` other than the sink's ``AWID``, :doc:`sink_mem`, Errors), [5] timestamp
       lock lost (frame 1 ``TSL_STATUS.LOSS`` set by a loss of lock, :doc:`ts_link`, Lock; it
       crosses from the trace domain as a toggle through a two-flop synchronizer and sets one
       system cycle after the synchronized change; never set with ``TS_LINK`` = 0); [31:6] 0.
       Every bit is W1C and is set in the cycle after its event (frame 0 registers the
       event's pulse); ``IRQ_STATUS[2]`` is set in every cycle any bit is set, so software
       clears ``ERR_STATUS`` before ``IRQ_STATUS[2]``
   * - 0x02C
     - ``BRIDGE_TIMEOUT``
     - RW
     - [15:0] system cycles a bridged access may wait (reset 1024, minimum 16)

Frame 1: timestamp generator (trace domain)
-------------------------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``TS_CTRL``
     - RW
     - [0] EN: count trace-clock cycles (reset 1); [1] LOAD: write 1 loads ``TS_LOAD``
       (reads 0); with ``TS_LINK`` = 1 the load is announced to the receivers and takes
       effect 3 cycles after ``ack`` (:doc:`ts_link`, Forward steps and the receivers)
   * - 0x004
     - ``TS_VALUE_LO``
     - RO
     - current value [31:0]; a read captures [47:32] into ``TS_VALUE_HI``
   * - 0x008
     - ``TS_VALUE_HI``
     - RO
     - [15:0] value [47:32] captured by the last ``TS_VALUE_LO`` read
   * - 0x00C
     - ``TS_LOAD_LO``
     - RW
     - load value [31:0]
   * - 0x010
     - ``TS_LOAD_HI``
     - RW
     - [15:0] load value [47:32]
   * - 0x020
     - ``TSL_CTRL``
     - RW
     - [1:0] MODE: 0 off, 1 leader, 2 follower, 3 reserved (off); reset 0; writing a new value
       restarts the link (:doc:`ts_link`)
   * - 0x024
     - ``TSL_PERIOD``
     - RW
     - [23:0] leader frame period in trace cycles (reset 8,192; below 1,024 acts as 1,024 and
       reads back as written); the follower's missing-frame limit is this period plus a quarter
   * - 0x028
     - ``TSL_LATENCY``
     - RW
     - [15:0] follower: wire delay to compensate, trace cycles (reset 0)
   * - 0x02C
     - ``TSL_LOCK``
     - RW
     - [7:0] TOL (reset 2), [15:8] LOSS_TOL (reset 8), [19:16] LOST_MAX (reset 2, 0 acts as
       1)
   * - 0x030
     - ``TSL_STATUS``
     - RO / W1C
     - [1:0] STATE (0 off, 1 search, 2 acquire, 3 locked); [4] LOCKED; [8] LOSS, W1C (sets
       frame 0 ``ERR_STATUS[5]``); [11:10] REASON of the last return to search: 0 none, 1
       missing frames, 2 offset above LOSS_TOL, 3 wake
   * - 0x034
     - ``TSL_OFFSET``
     - RO
     - last good frame's offset ``D``, two's complement, clamped to -2^31 .. 2^31 - 1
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

The ``TSL_*`` registers exist with ``TS_LINK`` = 1; with ``TS_LINK`` = 0 their offsets answer
``err`` like every unmapped offset.

Frame 2: funnel (trace domain)
------------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``FUN_CTRL``
     - RW
     - [0] EN (reset 0). Enabling starts the stream with a sync frame.
   * - 0x004
     - ``FUN_SRC_EN``
     - RW
     - [NUM_SOURCES-1:0] enable per funnel input (reset all ones). A disabled input is not
       granted; its FIFO fills and its encoder overflows.
   * - 0x008
     - ``FUN_SYNC_PERIOD``
     - RW
     - [15:0] bytes between sync frames (reset 1024; values below 64 act as 64)
   * - 0x00C
     - ``FUN_FLUSH``
     - RW
     - write: [NUM_SOURCES-1:0] flush these inputs, [31] with SYNC; read: [NUM_SOURCES-1:0]
       flush in progress
   * - 0x010
     - ``FUN_STATUS``
     - RO
     - [0] empty: no word held in the funnel and no FIFO word pending
   * - 0x020
     - ``FUN_WEIGHT0``
     - RW
     - [8k+7:8k] weight of input k, k = 0..3, in words per round (reset 4 each)
   * - 0x024
     - ``FUN_WEIGHT1``
     - RW
     - weights of inputs 4..7
   * - 0x028
     - ``FUN_WEIGHT2``
     - RW
     - [7:0] weight of input 8
   * - 0x030
     - ``FUN_GROUP_WEIGHT``
     - RW
     - [7:0] instruction group, [15:8] bus group, [23:16] system group (reset 8, 4, 1)

Funnel input k is core k for k < NUM_CORES, tap k - NUM_CORES for the next NUM_TAPS inputs,
and the system source last. Weights of inputs beyond NUM_SOURCES read zero.

Frame 3: on-chip sink (trace domain)
------------------------------------

Pointers count ``FUNNEL_W``-bit words; the buffer holds ``DEPTH = SINK_BYTES / (FUNNEL_W/8)``
words.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``SINK_CTRL``
     - RW
     - [0] EN: capture; [2:1] MODE: 0 circular until stopped, 1 stop after ``POST_COUNT``
       words past the trigger, 2 start on trigger (then as mode 1); [3] STOP: write 1 flushes
       every source with SYNC, then stops capture (reads 0)
   * - 0x004
     - ``SINK_STATUS``
     - RO
     - [0] capturing, [1] wrapped, [2] triggered, [3] stopped, [4] fill at or above
       threshold, [5] trigger came on the wrap cycle
   * - 0x008
     - ``SINK_WPTR``
     - RW
     - [log2(DEPTH)-1:0] next word to write; writable while EN is 0 (clears wrapped)
   * - 0x00C
     - ``SINK_TRIG_PTR``
     - RO
     - write pointer when the trigger arrived; [31] wrapped flag at that moment
   * - 0x010
     - ``SINK_POST_COUNT``
     - RW
     - [31:0] words to capture after the trigger in modes 1 and 2
   * - 0x014
     - ``SINK_RPTR``
     - RW
     - [log2(DEPTH)-1:0] next word to read through ``SINK_RDATA``; writing it restarts at
       the low half
   * - 0x018
     - ``SINK_RDATA``
     - RO
     - word at ``SINK_RPTR``: with FUNNEL_W 64 the first read returns bits [31:0], the
       second [63:32]; the read of the last 32 bits increments ``SINK_RPTR`` (with wrap)
   * - 0x01C
     - ``SINK_THRESHOLD``
     - RW
     - [31:0] fill level in words at which ``SINK_STATUS[4]`` and the sink-threshold interrupt
       set
   * - 0x020
     - ``SINK_FILL``
     - RO
     - words written since EN rose, saturating at DEPTH
   * - 0x024
     - ``SINK_TRIGGER``
     - WO
     - write 1: software trigger
   * - 0x028
     - ``SINK_DEPTH``
     - RO
     - DEPTH

The trigger position is exact: ``SINK_TRIG_PTR`` is the index of the first word written after
the trigger cycle, and its wrapped flag is the state after that cycle's write, so a trigger on
the cycle that wraps the pointer reads back ``0`` with the flag set.

Frame 4: memory sink (system domain)
------------------------------------

The register table of frame 4 (``MSINK_CTRL`` at 0x000 to ``MSINK_ERR_ADDR_HI`` at 0x040),
with reset values and the start codes, is in :doc:`sink_mem` (Registers). The frame sits in
the system domain and answers without a bridge; offsets not listed there answer ``PSLVERR``.

Frame 16 + i: instruction trace encoder (core i domain)
-------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ITE_CTRL``
     - RW
     - [0] EN (reset 0). A write that clears EN while it is set also requests a flush with
       SYNC, as ``ITE_FLUSH`` with [1] set: the last instruction retired while EN was set ends
       the stream with a ``SYNC_END`` (:doc:`stream`), and ``ITE_FLUSH`` [0] reads 1 until that
       flush is done. Instructions retired after the write are not traced. A write that sets
       EN while that flush still waits for room in the record buffer takes effect once the
       flush's entry is written: instructions retired before then are not traced, so the new
       stream never starts ahead of the ``SYNC_END`` that ends the previous one.
   * - 0x004
     - ``ITE_SYNC_PERIOD``
     - RW
     - [15:0] events between periodic SYNCs (reset 1024; 0 disables periodic SYNC)
   * - 0x008
     - ``ITE_IDLE_CLOSE``
     - RW
     - [15:0] core cycles without a record before an open message closes (reset 64)
   * - 0x00C
     - ``ITE_FLUSH``
     - RW
     - write: [0] flush, [1] with SYNC; read: [0] flush in progress
   * - 0x010
     - ``ITE_STATUS``
     - RO/W1C
     - [0] enabled, [1] clock gated (idle), [2] overflow occurred (W1C)
   * - 0x014
     - ``ITE_OVF_COUNT``
     - RO
     - OVERFLOW messages emitted since reset (saturating)
   * - 0x018
     - ``ITE_DROP_COUNT``
     - RO
     - events dropped since reset (saturating)
   * - 0x01C
     - ``ITE_CLKGATE``
     - RW
     - [15:0] idle core cycles, with nothing buffered, before the encoder's pipeline clock
       is gated (reset 16); [31] gating enabled (reset 1)
   * - 0x020
     - ``ITE_FILT_CTRL``
     - RW, live
     - Filter conditions (:doc:`filter`), reset 0x000000F7. [2:0] ``PRIV_MASK``: trace at
       privilege U (bit 0), S (bit 1), M (bit 2; also the reserved level 2) (reset 0b111);
       [7:4] ``SEQ_MASK``: trace while the trigger sequencer is in state ``s`` when bit
       ``4 + s`` is set (reset 0xF); [11:8] ``RANGE_EN``: bit ``8 + r`` enables address range
       ``r`` (reset 0); [15:12] ``RANGE_EXCL``: bit ``12 + r`` makes range ``r`` an exclude
       range, else include (reset 0); [31:16] 0. May be written while tracing: the slots
       sampled at the edge that accepts the write and later are compared with the new value
   * - 0x024
     - ``ITE_SS_CTRL``
     - RW, quasi-static
     - [0] ``START_EN``: start point enabled (reset 0); [1] ``STOP_EN``: stop point enabled
       (reset 0); [31:2] 0. The start/stop state is ``!START_EN`` at every enable
   * - 0x028
     - ``ITE_FILT_STATUS``
     - RO
     - [0] ``ON``: tracing on after the last slot stage 1 took; [1] ``SS``: start/stop state
       (both set at each enable as :doc:`filter` states, held while disabled, 0 after reset);
       [3:2] ``SEQ``: the sequencer state as the core domain holds it (``seq_q``); [5:4]
       ``REASON``: reason of the last ``TRACE_OFF`` written (0 after reset); [31:6] 0
   * - 0x02C
     - ``ITE_OFF_COUNT``
     - RO
     - ``TRACE_OFF`` records written into the record buffer since reset (saturating)
   * - 0x030, 0x034
     - ``ITE_START_L``, ``ITE_START_H``
     - RW, quasi-static
     - start address [31:0] and [63:32] (reset 0)
   * - 0x038, 0x03C
     - ``ITE_STOP_L``, ``ITE_STOP_H``
     - RW, quasi-static
     - stop address [31:0] and [63:32] (reset 0)
   * - 0x040 + 0x10 r (r = 0..3)
     - ``ITE_RANGE_LO_L(r)``
     - RW, quasi-static
     - range ``r`` lower bound ``LO_r`` [31:0] (reset 0)
   * - 0x044 + 0x10 r
     - ``ITE_RANGE_LO_H(r)``
     - RW, quasi-static
     - ``LO_r`` [63:32] (reset 0)
   * - 0x048 + 0x10 r
     - ``ITE_RANGE_HI_L(r)``
     - RW, quasi-static
     - range ``r`` upper bound ``HI_r`` [31:0], inclusive (reset 0)
   * - 0x04C + 0x10 r
     - ``ITE_RANGE_HI_H(r)``
     - RW, quasi-static
     - ``HI_r`` [63:32] (reset 0)

Offsets 0x000 to 0x07C are registers; any other offset answers ``PSLVERR``. A write to a
**quasi-static** register while ``ITE_CTRL.EN`` reads 1 answers ``PSLVERR`` and changes
nothing (a 64-bit bound is two writes, and the start/stop state is defined from an enable
only); write them, then set ``EN``. **Live** fields (``ITE_FILT_CTRL``) may change while
tracing and take effect as stated. With every filter register at reset no slot fails a
condition, no ``TRACE_OFF`` is written and the stream is that of release 1.

Offsets 0x080 to 0x0AC are the data-address trace registers (``DT_CTRL``, ``DT_FILT``, two
counters and two data ranges), specified with their fields, reset values and access rules in
:doc:`dtrace` (Registers), not built: until then they answer ``PSLVERR`` as any other offset.

Frame 5: trigger unit (system domain)
-------------------------------------

Global control and status, sequencer transitions, four counters and eight comparators; the
register table and the configuration-lock rule (a comparator's configuration answers
``PSLVERR`` while it is enabled or a slice still runs) are in :doc:`trig` (Registers).

Frame 6: cross-trigger matrix and run control (system domain)
-------------------------------------------------------------

Channel gates, software pulses, channel and interrupt status, the input and output masks of
the four channels at 0x000 to 0x02C, and per core i at ``0x100 + 0x10 i`` the groups
(``RC_CTRL_i``), the halt, resume and step command (``RC_CMD_i``), the status and the sticky
events; the table with every field and reset value is in :doc:`ctm` (Registers). The frame is
in the system domain and answers without a bridge. A channel routed to the interrupt sets
``IRQ_STATUS[0]`` of frame 0 (the cross-trigger hub's interrupt pulse enters frame 0 beside the
trigger, ``idl_reg_top``).

Frame 7: power and clock controller (system domain)
---------------------------------------------------

``PWR_CTRL`` (core and subsystem channels served, per-source idle gating), ``PWR_WAKE_EN``,
``PWR_TIMEOUT``, ``PWR_SRC_IDLE``, ``PWR_STATUS``, ``PWR_QREQ`` and the accept and deny counters
of every channel at offsets 0x000 to 0x030; the table with every field and reset value is in
:doc:`pwr` (Registers). The frame is in the system domain and answers without a bridge; it is
not reachable while the subsystem is stopped (an access then waits for the wake).

Frame 8: system message source (system domain)
----------------------------------------------

Enable, SYNC period, status, dropped-event count and the four stimulus registers; the table
is in :doc:`sys_src` (Registers).

Frame 11: debug authentication (system domain)
----------------------------------------------

Status, command, nonce, response, failure and refusal counts, lock-out time left, device ID,
and the policy registers (failures before lock-out, lock-out base delay, policy lock) at
offsets 0x000 to 0x048; the table with every field and reset value is in :doc:`auth`
(Registers). The frame is in the system domain and answers without a bridge. With
authentication required, the debug-access port reaches only frames 0 and 11 until unlocked
(:doc:`auth`); APB is never restricted.

Frame 20 + j: bus trace encoder (system domain)
-----------------------------------------------

The bus trace encoder of tap ``j`` (``j < NUM_TAPS``) has registers ``BTE_CTRL`` (requested
mode, data capture, counter clear), ``BTE_MODE_BOUND``, ``BTE_CHAN_EN``, ``BTE_ID_FILTER``,
``BTE_CLKGATE``, ``BTE_IDLE_CLOSE``, ``BTE_FLUSH``, ``BTE_STATUS``, six counters,
``BTE_SETTLE`` (pre-enable classification and settle window) and two more counters (pre-enable
responses, early write responses) at offsets 0x000 to 0x040; the table with every field and reset value is in :doc:`bte` (Registers). The
frame is in the system domain and answers without a bridge. The address and ``AxPROT``
filters (:doc:`filter`, Bus encoder) are at 0x044 to 0x06C, below; ``BTE_STATUS[5]`` is
theirs too.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset)
   * - 0x044
     - ``BTE_FILT_CTRL``
     - RW, quasi-static
     - Range ``r`` (0, 1) in byte ``r``: [8r] ``AW``: the range applies to AW; [8r + 1]
       ``AR``: it applies to AR; [8r + 2] ``EXCL``: exclude range, else include (all 0);
       other bits 0. A range with neither ``AW`` nor ``AR`` is disabled
   * - 0x048
     - ``BTE_PROT_FILT``
     - RW, quasi-static
     - [2:0] ``VALUE``, [10:8] ``CARE`` (0, 0): a transaction passes when
       ``((AxPROT ^ VALUE) & CARE) == 0``; bit 0 privileged, bit 1 non-secure, bit 2
       instruction; other bits 0
   * - 0x04C
     - ``BTE_FILT_COUNT``
     - RO
     - AW and AR handshakes removed by the address and ``AxPROT`` filters in fresh cycles
       while the current mode is not ``BMODE_OFF`` (32 bits, saturating, cleared by reset and
       by ``BTE_CTRL[31]``)
   * - 0x050 + 0x10 r (r = 0, 1)
     - ``BTE_RANGE_LO_L(r)``
     - RW, quasi-static
     - range ``r`` lower bound ``LO_r`` [31:0] (0)
   * - 0x054 + 0x10 r
     - ``BTE_RANGE_LO_H(r)``
     - RW, quasi-static
     - [7:0] ``LO_r`` [39:32] (0); [31:8] 0
   * - 0x058 + 0x10 r
     - ``BTE_RANGE_HI_L(r)``
     - RW, quasi-static
     - range ``r`` upper bound ``HI_r`` [31:0], inclusive (0)
   * - 0x05C + 0x10 r
     - ``BTE_RANGE_HI_H(r)``
     - RW, quasi-static
     - [7:0] ``HI_r`` [39:32] (0); [31:8] 0
   * - 0x01C (added bit)
     - ``BTE_STATUS``
     - RO, W1C
     - [5] write-data order lost (W1C): set when the filter's write-data order overflowed
       (:doc:`filter`, Write data before its address); 0 while the filter is not in effect

The filter is **in effect** when a range has ``AW`` or ``AR`` set or ``CARE`` is not 0; at
reset it is not, and the stream is that of release 1 (the ``SYNC`` flag ``f`` is 0). Every
filter register is **quasi-static**: a write while ``BTE_STATUS[0]`` reads 1 or
``BTE_CTRL.MODE`` is not ``BMODE_OFF`` answers ``PSLVERR`` and changes nothing, since the
``SYNC`` of an enable states whether the filter is in effect for the whole enable and the pass
bits of open transactions were set with the configuration of their address. Offsets 0x000 to
0x06C are registers; any other answers ``PSLVERR``.

Frame 24 + j: performance monitor (system domain)
-------------------------------------------------

The performance monitor of tap ``j`` (``j < NUM_TAPS``) has registers ``PMU_CTRL``, ``PMU_CMD``
(start, stop, clear, snapshot), ``PMU_STATUS``, ``PMU_OVF``, two latency thresholds, three
address windows and the histogram bounds at offsets 0x000 to 0x0FC, and the read-only
snapshot of every counter at 0x100 to 0x1FC; the table with every field and reset value is
in :doc:`pmu` (Registers). The frame is in the system domain and answers without a bridge.
