Debug access: JTAG TAP and debug-access port
============================================

A debugger reaches the register space (:doc:`registers`) through five JTAG pins. The TAP
controller ``idl_jtag_tap`` (TCK domain) implements the IEEE 1149.1 state machine, a 5-bit
instruction register and four data registers. The debug-access port ``idl_dap`` turns a
``DPACC`` scan into one register access, carries it into the system domain through
``idl_cdc_req_ack`` and issues it as the debug-access host of ``idl_reg_arb``, which shares the
register space with the APB4 slave (round robin). ``idl_dap_regs`` is register frame 9, the
port's status in the system domain.

.. contents::
   :local:

Structure
---------

::

  TCK domain (jtag_tck_i)                         |  system domain (sys_clk_i)
                                                  |
  TMS, TDI -> idl_jtag_tap --DPACC/DPCSR scans--> idl_dap TCK side
              (TAP states, IR, IDCODE, BYPASS,    |   command, status, DPCSR
               DR shift registers, TDO on the     |      |
               falling edge)                      |   idl_cdc_req_ack ----> idl_dap system side
                                                  |                          -> idl_reg_arb (dap)
              power-up request ---idl_sync_2ff--------------------------> idl_dap_regs (frame 9)
                               |
                               +---idl_sync_2ff (trace_clk_i)---> idl_pwr (trace always-on)
              power-up acknowledge <--idl_sync_2ff (TCK)------------- idl_pwr: subsystem awake

All modules are in ``rtl/jtag`` (file list ``rtl/jtag/jtag.f``); ``idl_jtag_pkg`` holds the
instruction codes, the TAP state encoding and the register fields below. ``idl_dap``
instantiates ``idl_jtag_tap``; ``idl_dts`` instantiates ``idl_dap`` and ``idl_dap_regs``.

Resets of the TCK domain
------------------------

``jtag_trst_ni`` is the asynchronous TRST* of the standard. Here it passes through an
``idl_rst_sync`` clocked by TCK (asynchronous assertion, deassertion synchronized to two TCK
rising edges), and every TCK register uses that synchronized reset synchronously, as in every
other domain. Consequences:

* The TAP registers are reset on the TCK rising edges that occur while TRST* is low and on the
  first two edges after it rises; the TAP leaves reset in Test-Logic-Reset whatever TMS is on
  those two edges (the standard would follow TMS on them). Debuggers hold TMS high for at
  least five edges after TRST*, so this is not visible to them.
* ``jtag_tdo_oe_o`` is forced low as soon as TRST* falls (the synchronizer's output gates it),
  also with TCK stopped.
* TRST* must be low at power-up: the integrator combines the board's TRST* with the
  power-on reset (:doc:`integration`). A TAP reset only by TMS would start with unknown DAP
  state.

The Test-Logic-Reset state (entered by TRST* or by five TCK edges with TMS high) resets the
instruction register to ``IDCODE`` and all of the port's TCK-side state: the pending
operation, the captured status, address and data, the sticky error and the power-up request.

``rst_ni`` (the system reset) does not reset the TAP or the port's TCK-side state. It resets
both sides of the crossing cell ``idl_cdc_req_ack``: its TCK side through a second
``idl_rst_sync`` on TCK, its system side through the system reset. The system side of the
port is held in reset until its synchronizer sees the TCK side of the crossing out of reset,
so nothing a TCK register held before its first reset edge (power-up, TCK never run) can reach
the register bus.

TAP controller: ``idl_jtag_tap``
--------------------------------

State machine
^^^^^^^^^^^^^

The sixteen states and their transitions are those of IEEE 1149.1, evaluated on the rising
edge of TCK with TMS. States are an enum (``tap_state_e`` in ``idl_jtag_pkg``) with the
4-bit encoding of the standard's example implementation:

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Next with TMS = 0
     - Next with TMS = 1
   * - Test-Logic-Reset
     - 0xF
     - Run-Test/Idle
     - Test-Logic-Reset
   * - Run-Test/Idle
     - 0xC
     - Run-Test/Idle
     - Select-DR-Scan
   * - Select-DR-Scan
     - 0x7
     - Capture-DR
     - Select-IR-Scan
   * - Capture-DR
     - 0x6
     - Shift-DR
     - Exit1-DR
   * - Shift-DR
     - 0x2
     - Shift-DR
     - Exit1-DR
   * - Exit1-DR
     - 0x1
     - Pause-DR
     - Update-DR
   * - Pause-DR
     - 0x3
     - Pause-DR
     - Exit2-DR
   * - Exit2-DR
     - 0x0
     - Shift-DR
     - Update-DR
   * - Update-DR
     - 0x5
     - Run-Test/Idle
     - Select-DR-Scan
   * - Select-IR-Scan
     - 0x4
     - Capture-IR
     - Test-Logic-Reset
   * - Capture-IR
     - 0xE
     - Shift-IR
     - Exit1-IR
   * - Shift-IR
     - 0xA
     - Shift-IR
     - Exit1-IR
   * - Exit1-IR
     - 0x9
     - Pause-IR
     - Update-IR
   * - Pause-IR
     - 0xB
     - Pause-IR
     - Exit2-IR
   * - Exit2-IR
     - 0x8
     - Shift-IR
     - Update-IR
   * - Update-IR
     - 0xD
     - Run-Test/Idle
     - Select-DR-Scan

Edges and pins
^^^^^^^^^^^^^^

* TMS and TDI are sampled on the rising edge of TCK.
* Capture: on the rising edge that leaves Capture-xR the selected register loads its capture
  value. Shift: on every rising edge in Shift-xR (including the one that leaves it) the
  selected register shifts one place towards bit 0, TDI entering at its top bit.
* Update: the instruction register, and the port's action on a data register, take effect on
  the rising edge that leaves Update-xR, half a TCK period after the falling edge the
  standard names. No pin shows the difference: the updated registers are internal.
* TDO is a register clocked on the falling edge of TCK: bit 0 of the selected shift register
  in Shift-DR, bit 0 of the instruction shift register in Shift-IR, and 0 otherwise.
  ``jtag_tdo_oe_o`` is a register on the same falling edge, high exactly while the state is
  Shift-DR or Shift-IR, so TDO is enabled from the falling edge after entering a shift state
  until the falling edge after leaving it.

Instruction register
^^^^^^^^^^^^^^^^^^^^

Five bits. Capture-IR loads ``5'b00001`` (the two low bits ``01`` as the standard requires).
Test-Logic-Reset (and TRST*) loads ``IDCODE``.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Code
     - Data register selected
   * - ``IDCODE``
     - ``5'b00001``
     - 32-bit identification register; selected at reset and in Test-Logic-Reset
   * - ``DPCSR``
     - ``5'b10000``
     - 8-bit debug-access control and status register
   * - ``DPACC``
     - ``5'b10001``
     - 50-bit debug-access register
   * - ``BYPASS``
     - ``5'b11111`` and every other code
     - 1-bit bypass register (captures 0)

The TAP serves debug access only: it has no boundary-scan register, so the standard's
mandatory ``EXTEST`` (``5'b00000``) and ``SAMPLE/PRELOAD`` select BYPASS here. On a chip
whose pins need boundary scan, this TAP sits behind the chip-level TAP or a JTAG router
(:doc:`known_issues`).

IDCODE
^^^^^^

``IDCODE`` is a parameter of ``idl_dts`` (``JTAG_IDCODE``), passed to ``idl_jtag_tap``, in the
JEDEC layout of the standard:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Default
   * - [31:28]
     - version
     - ``4'h1``
   * - [27:12]
     - part number
     - ``16'h1D75``
   * - [11:1]
     - manufacturer identity (JEDEC continuation count [11:8], identity [7:1])
     - ``11'h000``: a placeholder; the integrator sets the company's JEDEC code
   * - [0]
     - always 1
     - 1

The default is ``32'h11D7_5001``. ``idl_jtag_tap`` checks at elaboration that bit 0 is 1 and
that the manufacturer field is not ``11'h07F`` (reserved by the standard).

Debug-access register ``DPACC`` (50 bits)
-----------------------------------------

Bit 0 is shifted first. The value shifted in is the next operation; the value captured is the
result of the previous one.

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in (operation, taken at Update-DR)
     - Captured (at Capture-DR)
   * - [2:0]
     - ``op``: ``3'b000`` NOP, ``3'b101`` READ, ``3'b110`` WRITE; other codes act as NOP
     - ``status``: ``3'b001`` OK, ``3'b010`` BUSY, ``3'b100`` ERROR (one-hot, so a TDO stuck
       at 0 or 1 never reads as a valid status)
   * - [17:3]
     - ``addr``: word address, register-space byte address [16:2]
     - address of the last operation issued (0 after reset)
   * - [49:18]
     - ``data``: write data (ignored for READ and NOP)
     - read data of the last operation if it was a READ that completed OK, else 0 (also 0 in
       a BUSY capture: the operation in flight has no result yet)

Status of the captured scan:

* **BUSY**: an operation is still in progress (issued but its response has not come back, or
  waiting for the system domain to leave reset or to run its clock). The operation shifted in
  by this scan is discarded at its Update-DR: the debugger repeats it.
* **ERROR**: the last operation failed (PSLVERR, refused because ``DAP_CTRL.EN`` is 0, or
  refused by the authentication lock, :doc:`auth`), and
  the sticky error is set (``DPCSR``). While the sticky error is set, every operation shifted
  in is discarded; ``DPCSR.ERRCLR`` clears the error and returns the status to OK.
* **OK**: no operation is in progress and the last one, if any, succeeded. Only a scan that
  captured OK issues its operation at Update-DR.

So the status a scan captures also tells the debugger whether that scan's own operation was
taken: taken exactly when the capture was OK. No operation code equals a status code: a scan
that reaches Update-DR without shifting all 50 bits leaves a status code in [2:0] (or a
partly shifted one) and, unless those bits happen to read ``3'b101`` or ``3'b110``, starts
nothing; in particular a scan that shifted no bit at all never starts an operation. Operations are pipelined one deep: a scan
issues operation n and returns the result of operation n - 1; a NOP scan reads the result of
the last operation without starting another.

An issued READ or WRITE is one 32-bit access at byte address ``{addr, 2'b00}``; a WRITE has all
four byte strobes set. It reaches any frame APB reaches, with the same error rules
(:doc:`registers`, Errors).

Debug-access control and status register ``DPCSR`` (8 bits)
-----------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Bit
     - Shifted in (taken at every Update-DR of ``DPCSR``)
     - Captured
   * - [0]
     - ``ERRCLR``: 1 clears the sticky error, the error cause, and returns the ``DPACC``
       status to OK (address and data are kept)
     - ``STICKYERR``: an operation failed since the last ``ERRCLR``
   * - [1]
     - ``PWRUPREQ``: power-up request level, held until the next ``DPCSR`` update or
       Test-Logic-Reset
     - ``PWRUPREQ`` as held
   * - [2]
     - ignored
     - ``PWRUPACK``: the power controller's acknowledge of the request (Power-up handshake,
       below): 1 means the subsystem is out of stop with its system and trace clocks running
       and both domains out of reset, so the register space is reachable, and it stays so
       while ``PWRUPREQ`` is held
   * - [3]
     - ignored
     - ``BUSY``: an operation is in progress (as the ``DPACC`` BUSY status)
   * - [5:4]
     - ignored
     - ``ERRCAUSE`` of the sticky error: 0 none, 1 bus error (PSLVERR: unmapped frame or
       offset, bridge time-out), 2 refused (``DAP_CTRL.EN`` was 0), 3 locked (not allowed
       at the authentication level, :doc:`auth`)
   * - [7:6]
     - ignored
     - 0

Power-up handshake
^^^^^^^^^^^^^^^^^^

``PWRUPREQ`` is the debugger's demand that the subsystem wakes and stays awake; ``PWRUPACK`` is
the answer of the power and clock controller ``idl_pwr`` (:doc:`pwr`, Debug power-up
request), not an echo of the request. The request is the TCK register ``pwrup_req_q``
(``DPCSR.PWRUPREQ`` as held), which leaves ``idl_dap`` as ``pwrup_tck_o``, forced low while
the synchronized TRST* is asserted (``jtag_active`` likewise), so a TCK register that has not
seen a TCK edge since power-up never reaches the power controller. It crosses into the
trace always-on part of ``idl_pwr`` through an ``idl_sync_2ff`` on ``trace_clk_i``; the
acknowledge is a register there (``pwrup_ack_q``) and crosses back into TCK through an
``idl_sync_2ff`` inside ``idl_dap`` (reset by the synchronized TRST*), whose output is
captured as ``PWRUPACK``. A third ``idl_sync_2ff`` carries the request into the system domain
for frame 9 (``DAP_STATUS.PWRUPREQ``) only.

What the debugger may rely on:

* The acknowledge register is 1 exactly while the synchronized request is 1 and the subsystem
  is awake: its Q-Channel is not in ``Q_STOPPED`` or ``Q_EXIT`` (``sys_qaccept_no`` high), no
  stop is decided (the trace root gate is open and the system stop request is low), the system
  always-on part has returned the stop acknowledge low (the system root gate is open), and
  the system and trace domains are out of reset.
* While the synchronized request is 1 the subsystem cannot stop: a subsystem quiesce request is
  denied (``sys_qdeny_o``) and no stop is decided, so from the cycle the acknowledge register
  rises until the request falls every frame of the system and trace domains answers, and a
  ``DPACC`` operation completes with the latencies of Timing. A frame of a core domain answers
  while its core is not quiesced (a core's own quiesce is not affected by the request; a frame
  of a quiesced core answers ``PSLVERR`` at the bridge time-out, :doc:`registers`, Errors).
* ``PWRUPACK`` follows the request in both directions. After the debugger clears
  ``PWRUPREQ`` it may still read ``PWRUPACK`` 1 for the crossing delay below, while the
  subsystem may already stop: it relies on the acknowledge only while its request is held.

Timing, with ``U`` the TCK rising edge that leaves Update-DR of the ``DPCSR`` scan that changes
``PWRUPREQ``, and the subsystem awake: the trace register changes 3 to 4 ``trace_clk_i`` edges
after ``U`` (synchronizer, then the register), and the TCK copy at the second TCK rising edge
after that change; a capture at a later edge reads it. At 50 MHz TCK and a 400 MHz trace clock
the trace part takes at most 10 ns, less than a TCK period, so the TCK copy changes at the
second TCK rising edge after ``U`` and every ``DPCSR`` capture at the third TCK rising edge
after ``U`` or later reads the new value (simulation; on silicon each synchronizer may take
one edge more, so a debugger allows the fifth). From a stop, the request raises ``sys_qactive_o`` at
once (no clock needed, whatever ``PWR_WAKE_EN``); the acknowledge register rises one
``trace_clk_i`` edge after ``sys_qaccept_no`` rises at the end of the SoC's exit, then crosses
into TCK as above.

``idl_dap`` also drives ``jtag_active``, a registered TCK-domain level that is high while an
operation is pending or the power-up request is set. The power controller takes it as the
wake source ``PWR_WAKE_EN[0]`` and keeps the subsystem from stopping while it is high
(:doc:`pwr`).

Crossing to the system domain
-----------------------------

An issued operation is held in TCK registers (``we``, ``addr``, ``wdata``) until its response
returns. The TCK side hands it to ``idl_cdc_req_ack`` (request payload: ``we``, ``addr``,
``wdata``; response payload: cause [1:0] and read data) when the cell is not busy. In the system
domain the port registers the command at the cell's request pulse and then either raises
``req`` on its ``idl_reg_if`` host port (``AW = APB_ADDR_W``) and holds it until ``ack``, or,
with ``DAP_CTRL.EN`` low, answers "refused" one cycle later without an access, or, with the
operation not allowed at the authentication level (:doc:`auth`, checked against
``dap_level_i`` and ``dap_policy_ro_i`` in the cycle the command is registered), answers
"locked" one cycle later without an access and pulses ``err_locked_o``. The response
(cause 0 OK, 1 PSLVERR, 2 refused, 3 locked; read data forced to 0 unless a read completed
OK) returns
through the cell; the TCK side records it on the edge after the cell's response pulse. The
operation stays BUSY until then.

No TCK logic depends on the system clock: IDCODE, BYPASS and ``DPCSR`` work with the system
clock stopped or in reset; an operation then stays BUSY, and completes when the system domain
runs again.

Reset behaviour
---------------

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - TRST* low, or Test-Logic-Reset
     - TAP and port TCK-side state reset (above). An operation already handed to the crossing
       is still performed by the system domain; its response is discarded. A new operation
       waits (BUSY) until the crossing is free.
   * - ``rst_ni`` low during an operation
     - The crossing is reset on both sides; the TCK side keeps the operation pending (BUSY),
       hands it to the crossing again once both sides are out of reset, and it completes after
       the reset. An access the system domain had already performed when the reset came is thus
       performed again after it; the reset has cleared its first effect (every register of the
       block is reset by ``rst_ni``). The response recorded is that of the access after reset.
   * - ``rst_ni`` low with no operation pending
     - No effect on the TCK side (``PWRUPREQ`` is kept); ``PWRUPACK`` falls within the reset
       (the acknowledge register is reset with the trace domain and needs the system domain
       out of reset) and rises again after it while the request is held.
   * - System clock stopped
     - A pending operation stays BUSY until the clock returns.

Register frame 9: ``idl_dap_regs`` (system domain)
--------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``DAP_CTRL``
     - RW
     - [0] EN (reset 1): debug-access operations reach the register space; with EN 0 each
       operation ends with ERROR, cause refused, without an access (also to this frame).
       [1] LOCK (reset 0): writing 1 sets it, writing 0 has no effect; while LOCK is set,
       writes to ``DAP_CTRL`` change nothing. Only ``rst_ni`` clears LOCK.
   * - 0x004
     - ``DAP_STATUS``
     - RO
     - [0] PWRUPREQ: the debugger's power-up request, synchronized into the system domain
       (``idl_sync_2ff``; the acknowledge is in ``DPCSR`` only);
       [1] ACCESS: a debug-access operation has raised its request on the register bus and
       not yet been answered, whether it is being served or waits for the arbiter's grant
       behind an APB access (so an APB read of this register can see 1 while the debugger
       also accesses; a debugger reading this register always sees 1)
   * - 0x008
     - ``DAP_ERR``
     - W1C
     - [0] BUSERR: a debug-access operation ended with PSLVERR; [1] REFUSED: an operation was
       refused because EN was 0; [2] LOCKED: an operation was refused by the authentication
       lock (:doc:`auth`). Set by the event, cleared by writing 1. Each such event also sets
       frame 0 ``ERR_STATUS[3]`` and so the error interrupt (:doc:`registers`, Frame 0):
       ``err_bus_o``, ``err_refused_o`` and ``err_locked_o`` of ``idl_dap`` are one-cycle pulses
       in the cycle the operation's answer reaches the crossing; their OR is frame 0's input, so
       ``ERR_STATUS[3]`` is set at the same edge as the ``DAP_ERR`` bit.
   * - 0x00C
     - ``DAP_ERR_ADDR``
     - RO
     - [16:0] byte address of the last debug-access operation that failed or was refused,
       [31] it was a write; reset 0

Byte strobes are honoured; other offsets answer PSLVERR; writes to read-only registers are
ignored. The frame answers one cycle after ``req`` rises.

Timing
------

The TAP and the port's TCK side run at TCK up to 50 MHz; their logic is a few gate levels
between registers. TDO leaves a falling-edge register, so the debugger has half a TCK period
(10 ns at 50 MHz) less the pad delays to sample it on the next rising edge. The system side
runs at 400 MHz: the command register, the ``req`` register and the response path are single
levels of logic into registers; the crossing payloads are held by the handshake, and the SDC
bounds their delay (``syn/idl_dts.sdc``, ``make synth-unit UNIT=jtag``).

Latency of one operation, counted in TCK rising edges from the edge that leaves Update-DR:
the request reaches the system domain in 2 to 3 system cycles; the access takes the register
path's latency (about 5 system cycles for frames 0 and 9, plus the bridge crossing for
trace-domain and core-domain frames, :doc:`regs_uarch`); the response level is seen by TCK after
2 to 3 TCK edges, registered in the cell on the next and recorded by the port on the one after.
At 50 MHz TCK and 400 MHz system clock a frame-0 or frame-9 access is recorded within about 6
TCK edges. Counting the TCK cycles spent in Run-Test/Idle after the cycle that enters it from
Update-DR (TMS 0 on each), a debugger that waits 3 such cycles before the next Select-DR-Scan
reads OK for frame 0, and 5 for a trace-domain frame (measured by ``jtag_busy``: figures
``jtag_min_rti_frame0`` 3 and ``jtag_min_rti_trace_frame`` 5); with fewer it may read BUSY and
retries. With a much slower TCK the system side is a fraction of one TCK period, and 3 such
cycles suffice for every frame (``jtag_regs_tck1mhz_s`` at 1 MHz). Any TCK frequency and any
ratio to the system clock is correct (BUSY covers the difference).

Assertions
----------

``dv/assert/idl_jtag_chk.sv`` (bound to ``idl_jtag_tap`` and ``idl_dap`` by
``dv/assert/bind_jtag.sv``) checks: the TAP state is one of the sixteen codes and follows the
transition table with the sampled TMS; ``jtag_tdo_oe_o`` high only while the previous state
was a shift state; the port hands an operation to the crossing only when it is not busy and at
most one operation is open; the system-side ``req`` is held until ``ack`` and drops after it;
the cell's response reaches the register bus only answering a request; an operation refused
only with EN low.

Synthesis
^^^^^^^^^

``make synth-unit UNIT=jtag`` (``idl_dap`` with its TAP and ``idl_dap_regs`` under
``syn/idl_jtag_flat.sv``, ``syn/idl_dts.sdc``; ASAP7, after the floorplan step, ideal
clocks): 1651 cells, 263.6 um^2 before the authentication check; with it (the check on
``dap_level_i`` and ``dap_policy_ro_i``, the locked answer, ``DAP_ERR[2]``) 1739 cells,
274.1 um^2, worst setup slack +1473.6 ps at the slow corner (frame 9 offset input to its read
data register), register to register +2160.8 ps, hold +94.7 ps (slow) and +47.0 ps (fast);
the per-clock figures that follow are those of the run before the check. Worst setup slack at
the slow corner then: +1409.4 ps on the
system clock (frame 9 offset input to its error-status register, with 30 % of the period taken
outside at each port), +3940.0 ps on TCK (``tdo_oe_o``, launched by the falling edge, half a period with 6 ns taken
outside), +2238.6 ps on the crossing paths against their 2500 ps datapath bound; hold +94.7 ps
(slow) and +47.0 ps (fast corner) with ideal clocks. The synthesized TAP state register is
one-hot (the tool's re-encoding of the enum).

What was run
------------

* ``make lint elab``: clean in both configurations.
* ``make synth-unit UNIT=jtag``: figures above.
* ``top_discovery``, ``top_reset``, ``top_random_s1`` (both configurations) pass with the port
  built and frame 9 present.
* The JTAG tests of ``dv/jtag/tests.list`` (``dv/tests/test_jtag_*.sv``, written from this
  page independently of the RTL; :doc:`testplan`): every ``pass`` run passes in both
  configurations; ``jtag_busy_data_m`` passes since the port returns data 0 in a BUSY capture;
  ``jtag_concurrent_access_m`` fails, as it expects ``DAP_STATUS.ACCESS`` to be 0 in an APB
  read while a debug access waits behind it, which the page now says can read 1.
* On the RTL with the power controller's acknowledge (Power-up handshake) and the request
  forced low by TRST*: ``make lint`` and ``make elab`` clean in both configurations; every
  run of ``dv/jtag/tests.list`` passes in both configurations, with ``pwr_regs_*``,
  ``pwr_regs_pwrup_s`` (the deny by the power-up request), ``pwr_(idle|cg|timeout|reset)_*``,
  ``top_discovery_*`` and ``top_reset_*``. These tests check that ``PWRUPACK`` follows the
  request within 20 scans; the capture edge stated under Power-up handshake, the acknowledge
  through a subsystem stop and its fall in a reset are not yet checked by a test.
  ``make synth-unit UNIT=jtag`` was not run on this RTL (figures above predate it).
* After the top level was split into per-domain wrappers (the wiring of this change redone in
  ``idl_dbg_dom``, ``idl_ctrl_dom``, ``idl_msink_dom``, ``idl_sys_dom`` and ``idl_tap_dom``):
  ``make lint`` and ``make elab`` clean in both configurations, and 52 runs pass:
  ``jtag_(regs|reset|busy|error)``, ``pwr_(regs|core|idle|halt|race)`` (``_m`` and ``_s``),
  ``pwr_regs_pwrup_s``, ``top_msink_(kernel|flush|stop|slverr)``, ``top_bus_(modes|full|ovf)``
  (``_m`` and ``_s``), ``top_bus_orphan_m``, ``top_noovf_mt_m``, ``top_(discovery|reset|
  random_s1)``, the ``tb_reg`` runs and seven ``tb_bte`` runs.
* Not run: formal proofs of the TAP or the port, gate-level simulation, test-mode (scan)
  timing of the falling-edge TDO registers.
