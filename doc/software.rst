Software
========

This page is for the software that drives Idyll-DTS: a self-hosted program on one of the
traced cores, a debugger reaching the register space through the debug-access port, or a
testbench. ``sw/`` holds a register header and a small driver for the on-chip sink capture
path (timestamp, funnel, on-chip sink, instruction trace encoders). The register space is
defined in :doc:`registers`, the trace format in :doc:`stream`.

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``sw/include/idl_dts_regs.h``
     - Frame indexes and bases, register offsets, field masks (in place) and shifts with the
       names of :doc:`registers` (``IDL_SINK_CTRL``, ``IDL_SINK_CTRL_MODE_MASK``,
       ``IDL_SINK_CTRL_MODE_SHIFT``, ...), frame helpers ``IDL_FRAME_ITE(i)``,
       ``IDL_FRAME_BTE(j)``, ``IDL_FRAME_PMU(j)`` and ``IDL_REG_ADDR(frame, offset)``, field
       helpers ``IDL_GET`` and ``IDL_PREP``, and the stream constants of :doc:`stream` with the
       names of ``rtl/pkg/idl_pkg.sv`` and an ``IDL_`` prefix (packet types ``IDL_PKT_*``,
       ``IDL_FUN_PAD``, ``IDL_FUN_ID_BASE``, ``IDL_FUN_SYNC_BYTE``, ``IDL_SYNC_FRAME_BYTES``,
       source numbers ``IDL_SRC_*``, record prefixes ``IDL_IREC_*_PFX``, SYNC kinds). No
       includes, C99.
   * - ``sw/idl_dts.h``, ``sw/idl_dts.c``
     - The driver: discovery, capture start, software trigger, stop with flush, readout,
       timestamp read, and the debug unlock sequence (frame 11). C99, freestanding; it includes only ``<stdint.h>`` and ``<stddef.h>``,
       allocates nothing, keeps no global state and calls no library function.

To use it, compile ``sw/idl_dts.c`` into the program and include ``sw/idl_dts.h`` (it includes
the register header by its path relative to ``sw/``). ``make sw-check`` compiles the driver
for RV64 (``-march=rv64im_zicsr -mabi=lp64``), for RV32
(``-march=rv32im_zicsr -mabi=ilp32``) and with the host ``gcc``, with
``-std=c99 -Wall -Wextra -Werror -pedantic -Wconversion -Wsign-conversion -ffreestanding``,
into ``build/swdrv/``, and fails on any
warning or when an object has an undefined symbol (``nm -u``). Nothing is linked or run by
that target; the driver has not yet been run against the RTL.

Register access
---------------

One ``idl_dev_t`` describes one block instance. Addresses inside the driver are byte
addresses in the 128 KiB register space (``PADDR[16:0]``).

* ``idl_init_mmio(&dev, base)``: ``base`` is a ``volatile uint32_t *`` to the block's APB
  window; every access is one 32-bit volatile load or store, in program order. Where the SoC
  maps the block into a region with weaker ordering, use the next form and add fences there.
* ``idl_init_ops(&dev, read, write, ctx)``: the driver calls ``read(ctx, addr, &value)`` and
  ``write(ctx, addr, value)``; a nonzero return means an error response and the driver returns
  ``IDL_ERR_BUS``. A debugger or a testbench supplies these. Only this form can report
  ``PSLVERR`` (an absent frame or register, a write the unit refuses, or a clock domain that did
  not answer within ``BRIDGE_TIMEOUT``); through plain MMIO a ``PSLVERR`` is whatever bus error the
  processor takes.

``idl_reg_read`` and ``idl_reg_write`` give raw access, for example
``idl_reg_read(&dev, IDL_REG_ADDR(IDL_FRAME_ITE(1), IDL_ITE_DROP_COUNT), &v)``.
``dev.poll_limit`` (default ``IDL_POLL_LIMIT_DEFAULT``, 100000 reads) bounds every poll that
is not given its own bound.

Debug unlock sequence
---------------------

With authentication required (:doc:`auth`), a debugger whose path is locked reaches frames 0
and 11 only. The unlock functions need no ``idl_probe`` and never see the device key: the
caller's ``idl_auth_resp_fn`` gets the 13 message bytes and returns the SipHash-2-4 value
computed where the key is kept (a key server or a secure element).

.. code-block:: c

   static int key_server(void *ctx, const uint8_t msg[IDL_AUTH_MSG_BYTES], uint64_t *resp)
   {
     /* send msg to the key holder, receive the 8 output bytes, little-endian into *resp */
   }

   rc = idl_auth_unlock(&dev, IDL_AUTH_LEVEL_INV, key_server, NULL, 0u);

``idl_auth_unlock`` reads ``AUTH_DEVID``, calls ``idl_auth_challenge`` (writes
``AUTH_CMD.CHALLENGE``, polls ``NONCE_VALID`` within the poll bound, reads the nonce),
builds the message with ``idl_auth_message``, calls the function, and ``idl_auth_submit``
(writes ``AUTH_RESP_LO``, ``AUTH_RESP_HI`` and ``AUTH_CMD.SUBMIT`` with the level, polls
``BUSY`` to 0 and checks ``RESULT`` and ``LEVEL``). It returns ``IDL_OK`` once the level is
held, ``IDL_ERR_AUTH`` on a failed response, ``IDL_ERR_REFUSED`` for a refused command
(``CMD_ERR``), ``IDL_ERR_LOCKOUT`` during a lock-out and ``IDL_ERR_TIMEOUT`` when no fresh
random value came within the poll bound. ``idl_auth_relock`` writes ``AUTH_CMD.RELOCK``.
These functions are compile-checked by ``make sw-check`` only; they have not been run
against the RTL.

Capture sequence
----------------

.. code-block:: c

   #include "idl_dts.h"

   static uint32_t trace_buf[8192];   /* 32 KiB sink, 64-bit funnel: 4096 words x 2 */

   int capture(volatile uint32_t *dts_base)
   {
     idl_dev_t dev;
     idl_capture_cfg_t cfg;
     size_t n32;
     idl_status_t rc;

     if ((rc = idl_init_mmio(&dev, dts_base)) != IDL_OK) return rc;
     if ((rc = idl_probe(&dev)) != IDL_OK) return rc;          /* ID, VERSION, CFG0..2 */
     if ((rc = idl_capture_cfg_default(&dev, &cfg)) != IDL_OK) return rc;
     cfg.sink_mode  = IDL_SINK_MODE_POST_TRIGGER;                /* keep words around it */
     cfg.post_count = dev.info.sink_depth / 4u;
     if ((rc = idl_capture_start(&dev, &cfg)) != IDL_OK) return rc;

     /* ... run the code to trace ... */
     if ((rc = idl_sw_trigger(&dev)) != IDL_OK) return rc;
     /* ... */

     if ((rc = idl_capture_stop(&dev, 0u)) != IDL_OK) return rc;   /* flush, wait stopped */
     if ((rc = idl_sink_read(&dev, trace_buf, 8192u, &n32)) != IDL_OK) return rc;
     /* trace_buf[0 .. n32-1]: the stream, oldest first; decode as in doc/stream.rst */
     return idl_capture_disable(&dev, 0u);
   }

**Discovery.** ``idl_probe`` reads ``ID``, ``VERSION``, ``CFG0``, ``CFG1``, ``CFG2`` and
``SINK_BYTES`` of frame 0 and ``SINK_DEPTH`` of the sink frame into ``dev.info``, with every
field decoded (``num_cores``, ``num_taps``, ``num_sources``, ``funnel_w``, ``sink_depth``, ...).
It fails with ``IDL_ERR_ID`` when ``ID`` is not 0x49445453, ``IDL_ERR_VERSION`` when the major
version is not 1, and ``IDL_ERR_CONFIG`` when a field is outside the ranges of
:doc:`architecture` ("Configurations"), ``NUM_SOURCES`` is not ``NUM_CORES + NUM_TAPS + 1``,
``SINK_BYTES`` is not ``2^CFG1[20:16]`` or ``SINK_DEPTH`` is not ``SINK_BYTES / (FUNNEL_W/8)``.
The ``SINK_DEPTH`` read is the first access to the trace domain. Every other function returns
``IDL_ERR_NOT_PROBED`` until a probe has succeeded.

**Settings.** ``idl_capture_cfg_default`` fills an ``idl_capture_cfg_t`` with the reset values
of :doc:`registers`, every funnel input and every present encoder enabled, and the sink
threshold at the depth. The fields are the sink mode, post-trigger count and threshold;
the funnel input enables (bit ``k`` is funnel input ``k``: core ``k``, then the taps, then the
system source, see ``IDL_FUN_INPUT_CORE``, ``IDL_FUN_INPUT_TAP``, ``IDL_FUN_INPUT_SYS``),
the weight of each input, the three group weights and the sync-frame period; and per core
the encoder enable, SYNC period and idle-close time. ``idl_capture_start`` returns
``IDL_ERR_PARAM`` for a mode above 2, a threshold above the depth, an enable bit beyond
``NUM_SOURCES`` or an encoder enabled beyond ``NUM_CORES``. Weights and periods are written
as given (a funnel sync period below 64 acts as 64, an encoder SYNC period of 0 disables
periodic SYNC).

**Start.** ``idl_capture_start`` writes, in this order:

#. ``ITE_CTRL = 0`` for every core, then one ``ITE_STATUS`` read per core, so that each
   disable has reached its core domain through the register bridge;
#. ``SINK_CTRL = 0``; ``FUN_SRC_EN`` all ones and ``FUN_CTRL.EN = 1``, then polls
   ``FUN_STATUS.empty``: the funnel drains what an earlier session left in the source FIFOs
   into the disabled sink, which discards it; then ``FUN_CTRL = 0``;
#. ``SINK_WPTR = 0`` (clears the wrapped flag; EN is 0), ``SINK_RPTR = 0``,
   ``SINK_POST_COUNT``, ``SINK_THRESHOLD``, then ``SINK_CTRL = EN | MODE``;
#. ``FUN_SRC_EN``, ``FUN_WEIGHT0..2``, ``FUN_GROUP_WEIGHT``, ``FUN_SYNC_PERIOD``, then
   ``FUN_CTRL.EN = 1``: the stream starts with a sync frame, which the enabled sink stores
   first;
#. for each enabled encoder: ``ITE_SYNC_PERIOD``, ``ITE_IDLE_CLOSE``, ``ITE_STATUS`` overflow
   bit cleared (W1C), ``ITE_CTRL.EN = 1``. Each encoder starts with ``SYNC_START``.

The sink comes before the funnel so that the opening sync frame is stored; the funnel comes
before the encoders so that no encoder fills its FIFO and overflows while the funnel is off.
The timestamp generator and the interrupt registers are left as they are.

**Trigger.** ``idl_sw_trigger`` writes ``SINK_TRIGGER = 1``. The sink records the trigger
position; in mode 1 it stops ``POST_COUNT`` words later, in mode 2 it starts storing there.

**Stop.** ``idl_capture_stop(&dev, max_polls)`` returns at once when ``SINK_STATUS.stopped``
is already set (modes 1 and 2 after ``POST_COUNT``). Otherwise it returns ``IDL_ERR_STATE``
when ``SINK_CTRL.EN`` is 0, else it writes ``SINK_CTRL`` with ``STOP`` set (EN and MODE kept),
which flushes every source with SYNC (each encoder closes its message and writes
``SYNC_END``; the funnel pads and writes the last word) and then stops capture. It polls
``SINK_STATUS.stopped`` at most ``max_polls`` times (0: ``dev.poll_limit``) and returns
``IDL_ERR_TIMEOUT`` when the bit does not set. ``idl_capture_wait_stopped`` only polls, for a
mode 1 or 2 capture that stops by itself.

**Readout.** ``idl_sink_read(&dev, buf, len32, &n32)`` reads the whole valid part of the
buffer, oldest word first. It returns ``IDL_ERR_BUSY`` while ``SINK_STATUS.capturing`` is set
and ``IDL_ERR_NOSPACE`` when ``len32`` is too small, with the needed size in ``n32``. The
layout comes from ``SINK_STATUS.wrapped`` and ``SINK_WPTR``: not wrapped, the valid words are
0 to ``WPTR - 1``; wrapped, all ``DEPTH`` words from ``WPTR`` on. The driver writes
``SINK_RPTR`` to the oldest word and reads ``SINK_RDATA`` once per word with a 32-bit funnel
and twice with a 64-bit funnel (``CFG1`` gives ``FUNNEL_W``), bits [31:0] first, so
``buf[]`` holds the stream in order: stream byte ``k`` is
``(buf[k / 4] >> (8 * (k % 4))) & 0xFF``. ``idl_sink_layout`` and ``idl_sink_read_range``
read the same in pieces (``first_word`` counted from the oldest), for a caller with a small
buffer. The layout also gives ``trig_index``, the number of words before the trigger point,
with ``trig_valid`` set when that point is still in the buffer: exact while the buffer had
not wrapped at the trigger; when it had, the pointers cannot show how often it wrapped
afterwards, and the driver assumes fewer than ``DEPTH`` words followed the trigger, which
holds in modes 1 and 2 with ``POST_COUNT`` below ``DEPTH``.

**Disable.** ``idl_capture_disable`` runs steps 1 and 2 of the start sequence: encoders off,
sink off, funnel drained and off. Call it after the readout.

**Timestamp.** ``idl_ts_read`` reads ``TS_VALUE_LO`` then ``TS_VALUE_HI``, which that read
captured, so the 48 bits belong to one value.

Return codes
------------

.. list-table::
   :header-rows: 1

   * - Code
     - Meaning
   * - ``IDL_OK`` (0)
     - done
   * - ``IDL_ERR_PARAM`` (-1)
     - null pointer, unaligned or out-of-range address, setting out of range, read range
       outside the valid words
   * - ``IDL_ERR_BUS`` (-2)
     - the read or write function reported an error response
   * - ``IDL_ERR_ID`` (-3)
     - ``ID`` is not 0x49445453
   * - ``IDL_ERR_VERSION`` (-4)
     - major version is not 1
   * - ``IDL_ERR_CONFIG`` (-5)
     - discovery registers out of range or inconsistent
   * - ``IDL_ERR_NOT_PROBED`` (-6)
     - no successful ``idl_probe`` on this device
   * - ``IDL_ERR_TIMEOUT`` (-7)
     - ``SINK_STATUS.stopped`` or ``FUN_STATUS.empty`` did not set within the poll bound
   * - ``IDL_ERR_BUSY`` (-8)
     - readout while the sink is capturing
   * - ``IDL_ERR_STATE`` (-9)
     - stop requested while the sink is not enabled
   * - ``IDL_ERR_NOSPACE`` (-10)
     - the caller's buffer is too small

Decoding the buffer
-------------------

The stream format is defined in :doc:`stream`: "Funnel stream" for the bytes at chunk
boundaries, sync frames and padding, and the decoder's start from anywhere in a wrapped
buffer; "Packets" for the packet header and the timestamp; "Instruction records" and
"Instruction messages" for the instruction trace payload and the decoding of program flow.
``sw/include/idl_dts_regs.h`` holds the constants a decoder needs. A decoder searches the
words from the oldest for a word-aligned sync frame (eight ``IDL_FUN_SYNC_BYTE``), parses
chunks from there, and ignores each source's packets until that source's first
``IDL_PKT_SYNC``. In modes 0 and 1 a buffer that has not wrapped starts with the funnel's
opening sync frame.

Limits
------

* Besides the debug unlock, the driver covers the on-chip sink path only: discovery (frame 0),
  the timestamp read, the funnel and the on-chip sink (frames 2 and 3), and ``ITE_CTRL``,
  ``ITE_SYNC_PERIOD``, ``ITE_IDLE_CLOSE`` and ``ITE_STATUS`` of the instruction encoders. The
  caller programs the other units through ``idl_reg_read`` and ``idl_reg_write`` with the
  header's offsets and fields: the timestamp link, memory sink, trigger unit, cross-trigger
  matrix, power controller, system source, debug-access status, trace port, bus encoders,
  performance monitors and the trace filters. ``idl_capture_cfg_default`` enables every funnel
  input; the bus encoders and the system source are off at reset, so their inputs stay empty
  until the caller enables them.
* Interrupts are not handled: the header defines ``IRQ_STATUS``, ``IRQ_ENABLE`` and
  ``ERR_STATUS``, and the caller uses them through ``idl_reg_read`` and ``idl_reg_write``.
* The funnel drain at start and disable covers packets already in the source FIFOs. A packet
  an encoder writes after its ``ITE_CTRL.EN`` write has taken effect is not covered by
  :doc:`registers`. A decoder ignores such a packet of an earlier session when it comes
  before that source's first ``PKT_SYNC`` of the new session, which holds unless the late
  packet is itself a ``PKT_SYNC``.
* The encoder clock-gating register ``ITE_CLKGATE`` and the timestamp generator keep their
  values; change them with ``idl_reg_write``.
* An ``idl_dev_t`` is not safe for concurrent use without a lock.
