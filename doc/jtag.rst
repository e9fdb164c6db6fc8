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
              power-up acknowledge <--idl_sync_2ff----------------------- (request as seen)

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
* **ERROR**: the last operation failed (PSLVERR, or refused because ``DAP_CTRL.EN`` is 0), and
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
     - ``PWRUPACK``: the request as seen in the system domain and returned to TCK (through
       ``idl_sync_2ff`` each way); low while the system domain is in reset or its clock is
       stopped
   * - [3]
     - ignored
     - ``BUSY``: an operation is in progress (as the ``DPACC`` BUSY status)
   * - [5:4]
     - ignored
     - ``ERRCAUSE`` of the sticky error: 0 none, 1 bus error (PSLVERR: unmapped frame or
       offset, bridge time-out), 2 refused (``DAP_CTRL.EN`` was 0)
   * - [7:6]
     - ignored
     - 0

The power-up request is the debugger's demand that the subsystem stays awake (the power
controller, when built, takes it as a wake and keep-awake source; today it is visible in frame
9 only). ``idl_dap`` also drives ``jtag_active``, a registered TCK-domain level that is high
while an operation is pending or the power-up request is set: the intended wake source for the
power controller (Q-Channel ``QACTIVE`` needs no clock), not yet consumed.

Crossing to the system domain
-----------------------------

An issued operation is held in TCK registers (``we``, ``addr``, ``wdata``) until its response
returns. The TCK side hands it to ``idl_cdc_req_ack`` (request payload: ``we``, ``addr``,
``wdata``; response payload: cause [1:0] and read data) when the cell is not busy. In the system
domain the port registers the command at the cell's request pulse and then either raises
``req`` on its ``idl_reg_if`` host port (``AW = APB_ADDR_W``) and holds it until ``ack``, or,
with ``DAP_CTRL.EN`` low, answers "refused" one cycle later without an access. The response
(cause 0 OK, 1 PSLVERR, 2 refused; read data forced to 0 unless a read completed OK) returns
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
     - No effect on the TCK side; ``PWRUPACK`` falls and rises again after the reset.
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
     - [0] PWRUPREQ: the debugger's power-up request, synchronized into the system domain;
       [1] ACCESS: a debug-access operation has raised its request on the register bus and
       not yet been answered, whether it is being served or waits for the arbiter's grant
       behind an APB access (so an APB read of this register can see 1 while the debugger
       also accesses; a debugger reading this register always sees 1)
   * - 0x008
     - ``DAP_ERR``
     - W1C
     - [0] BUSERR: a debug-access operation ended with PSLVERR; [1] REFUSED: an operation was
       refused because EN was 0. Set by the event, cleared by writing 1.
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
clocks): 1651 cells, 263.6 um^2. Worst setup slack at the slow corner: +1409.4 ps on the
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
  page by someone other than the designer; :doc:`testplan`): every ``pass`` run passes in both
  configurations; ``jtag_busy_data_m`` passes since the port returns data 0 in a BUSY capture;
  ``jtag_concurrent_access_m`` fails, as it expects ``DAP_STATUS.ACCESS`` to be 0 in an APB
  read while a debug access waits behind it, which the page now says can read 1.
* Not run: formal proofs of the TAP or the port, gate-level simulation, test-mode (scan)
  timing of the falling-edge TDO registers.
