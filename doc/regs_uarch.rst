Register access microarchitecture
=================================

This page describes how an access reaches a register: the APB4 slave, the arbiter, the frame
fabric, the register bridge into the trace and core domains, and frame 0. The register map
itself is in :doc:`registers`; the clock domains and crossings are in :doc:`architecture`.

.. contents::
   :local:

Structure
---------

::

  APB4 --> idl_apb_slave --+
                           +--> idl_reg_arb --> idl_reg_fabric --+--> frame 0: idl_id_regs
  debug-access port -------+     (round robin)    (decode, 32     +--> system-domain frames
  (idl_dap)                                        one-hot reqs)  +--> idl_reg_bridge --> frame
                                                                          (trace, core i)

All five modules are in ``rtl/reg`` (file list ``rtl/reg/reg.f``; the package, the
``idl_reg_if`` interface and the common cells come from the top-level list). Every link between
them is an ``idl_reg_if``: the host raises ``req`` with the command and holds both until the
one-cycle ``ack``; ``req`` is low in the cycle after ``ack``. Every module answers at the
earliest one cycle after ``req`` rises and registers its response, so each link adds at least
one cycle and no combinational path runs from one link's ``req`` to its ``ack``.

Modules
-------

``idl_apb_slave``
   The setup phase (``PSEL`` high, ``PENABLE`` low) registers ``PWRITE``, ``PADDR`` (with
   ``PADDR[1:0]`` cleared: registers are word aligned), ``PWDATA`` and ``PSTRB`` (forced to
   zero on a read), and raises ``req`` for the first access-phase cycle. ``PREADY`` is the
   ``ack`` of the arbiter in the same cycle, ``PSLVERR`` its ``err`` and ``PRDATA`` its
   ``rdata``; outside the ack cycle ``PRDATA`` and ``PSLVERR`` are zero. ``PPROT`` is not
   checked. ``PRDATA`` is not defined by this block when ``PSLVERR`` is high.

``idl_reg_arb``
   One access at a time between the APB slave and the debug-access port. An idle arbiter grants
   a request in the next cycle (``bus.req`` is a register); with both hosts requesting, the host
   that was not granted last wins. A host that waits through the other's access is granted at
   the next grant, so neither host can be starved; the wait is at most one access of the other
   host. The command is multiplexed by the registered owner; ``ack``, ``rdata`` and ``err``
   pass back in the same cycle, ``ack`` only to the owner.

``idl_reg_fabric``
   ``PADDR[16:12]`` selects one of 32 frames. The first cycle of ``req`` registers the one-hot
   frame select and the command (offset, write data, strobes), so the path from the APB
   address registers to a frame request is one 5-to-32 decode between registers (the
   400 MHz system clock). ``frm_req_o`` is one-hot and held until that frame's ``frm_ack_i``;
   the frame's ``rdata`` and ``err`` are taken through an AND-OR multiplexer on the one-hot
   select into the response register. A frame whose bit in ``FRAME_PRESENT`` is clear is
   never requested: the fabric answers ``err`` itself one cycle after ``req`` rises. The
   top level sets ``FRAME_PRESENT`` from the configuration (frames of cores beyond
   ``NUM_CORES`` and of taps beyond ``NUM_TAPS``, frame 11 with ``AUTH = 0`` and the reserved
   frames are absent). An ack from a frame that was not requested is ignored.

``idl_reg_bridge``
   One per frame in another clock domain. Request ``{we, offset, wdata, wstrb}`` (49 bits)
   and response ``{err, rdata}`` (33 bits) cross in one four-phase ``idl_cdc_req_ack``. The
   system side has three states: idle, pending (accepted, waiting for the previous four-phase
   cycle to close) and waiting (issued). The destination side drives ``down`` from the
   crossing's held request payload and feeds ``down.ack`` with its ``rdata`` and ``err``
   straight back into the crossing, which captures them. A 16-bit system-cycle timer bounds
   the wait (see `Time-out behaviour`_).

``idl_id_regs``
   Frame 0 exactly as in :doc:`registers`. The configuration words are constants computed from
   the parameters. Events and errors set their status bits in every cycle they are high; a set
   wins over a write-one-to-clear in the same cycle. ``IRQ_STATUS[2]`` is set in every cycle in
   which any ``ERR_STATUS`` bit is set, so software clears ``ERR_STATUS`` first, then
   ``IRQ_STATUS[2]``. Each interrupt output is a register equal to status AND enable in every
   cycle. ``bridge_timeout_o`` is ``BRIDGE_TIMEOUT`` raised to 16 when it holds less; a read
   returns the value written. Writes to read-only registers are ignored without error.

Access flow and latency
-----------------------

Cycles of the system clock, ``T0`` being the APB setup phase; an access to frame 0:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - T0
     - setup phase; the APB slave registers the command
   * - T1
     - APB slave ``req`` high (first access-phase cycle); the arbiter grants
   * - T2
     - fabric ``req`` high; the fabric decodes and registers the frame select
   * - T3
     - ``frm_req_o[0]`` high; frame 0 registers its response
   * - T4
     - frame 0 ``ack``; the fabric registers the response
   * - T5
     - fabric ``ack``: ``PREADY`` high with ``PRDATA`` and ``PSLVERR``

A system-domain frame takes a write at the edge that raises its own ``ack`` (the end of T3 for
frame 0), two system edges before the edge at which the master samples ``PREADY`` high; "ack
edge" and "acknowledge cycle" in the unit pages mean that frame ``ack``.

.. list-table:: Latency in system cycles, from the setup phase to the PREADY cycle inclusive
   :header-rows: 1

   * - Access
     - Cycles
   * - frame 0, read or write
     - 6 (setup and 5 access-phase cycles)
   * - absent frame (``PSLVERR``)
     - 4 (the fabric answers at T3)
   * - system-domain frame that acks ``n`` cycles after its request
     - 5 + ``n``
   * - bridged frame
     - 6, plus the crossing: 2 to 3 destination cycles to ``down.req``, the frame's latency
       (at least 1 destination cycle), 1 destination cycle to raise the acknowledge, 3 to 4
       system cycles to the response pulse and 1 to the bridge's ``ack``. With a frame that
       answers in 1 to 3 destination cycles, 15 to 19 system cycles were measured at a
       400 MHz system clock and a 294 MHz destination clock
   * - a host that finds the arbiter busy
     - the rest of the current access, 1 idle cycle, then its own access as above

A bridged access started right after another one to the same bridge waits in the pending state
until the previous four-phase cycle has closed (about 3 cycles of each clock after the
response), so back-to-back accesses to one bridged frame take a few cycles more each.

Time-out behaviour
------------------

The bridge's timer is loaded with ``timeout_i - 1`` (``BRIDGE_TIMEOUT``, at least 16) when it
accepts an access and counts down in the pending and waiting states. An access that has no
response when the timer reaches zero ends with ``err`` in the next cycle, so it waits at most
``timeout_i + 1`` cycles after its request; ``timeout_o`` pulses with that ``ack`` and sets
``ERR_STATUS[0]`` and hence ``IRQ_STATUS[2]``. A response that arrives in the cycle the timer
runs out wins. The APB transfer never waits longer than that plus the fixed cycles above,
whatever the destination clock or reset does.

After a time-out the crossing may still hold the request; the bridge marks it stale:

* While the stale crossing is busy, a new access to that bridge fails with ``err`` one cycle
  after its request, without ``timeout_o``.
* A late response of the timed-out access is discarded.
* The stale level also crosses, through an ``idl_sync_2ff``, into the destination domain. A
  request that reaches the destination with it set is answered ``err`` at once, without
  raising ``down.req``. The request level rose before the stale level and both pass two
  flops, so a destination whose clock was stopped, or which was held in reset, sees the stale
  level no later than the request when it restarts: a write that timed out there changes
  nothing, as :doc:`registers` requires.
* When the four-phase cycle closes, the stale mark clears and the next access is issued one
  cycle later, so the destination sees the stale level fall before the next request rises.

An access that timed out while still pending (the previous four-phase cycle did not close) was
never issued and has no effect.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Response
     - Effect
   * - frame not present in the configuration, or reserved
     - ``PSLVERR``, from the fabric, 4 cycles
     - none
   * - frame 0 offset that is not a register (including any offset with bits [1:0] set,
       which only a host other than the APB slave can produce)
     - ``PSLVERR`` from frame 0
     - none
   * - offset of another frame that is not a register
     - ``PSLVERR`` from that frame (through the bridge if it is in another domain)
     - none, as that frame specifies
   * - bridged frame with a stopped clock or held in reset
     - ``PSLVERR`` after ``BRIDGE_TIMEOUT`` + 1 cycles; ``ERR_STATUS[0]``
     - none (the request is cancelled in the destination)
   * - further accesses to that bridge while its crossing is still busy
     - ``PSLVERR`` after 1 cycle
     - none
   * - bridged frame that answers later than ``BRIDGE_TIMEOUT``, or whose clock stops
       while it handles the access
     - ``PSLVERR``; ``ERR_STATUS[0]``
     - the access may still be carried out (see `Weaknesses`_)
   * - write to a read-only frame-0 register
     - OKAY
     - ignored

Bound checkers
--------------

``dv/assert/idl_apb_slave_chk.sv``, ``idl_reg_arb_chk.sv``, ``idl_reg_fabric_chk.sv``,
``idl_reg_bridge_chk.sv`` and ``idl_id_regs_chk.sv``, bound by module name in
``dv/assert/bind_reg.sv``. They check the ``idl_reg_if`` rules on every link (request held with
a stable command until ``ack``, low in the cycle after it, ``ack`` only with ``req``), the APB4
phases, one-hot frame requests to present frames only, a frame ack only while that frame is
requested, the absent-frame answer in one cycle,
the arbiter's alternation and no-starvation rule, the bridge's bound of ``timeout_i + 1``
cycles, the immediate failure on a stale crossing, that a cancelled request never reaches the
frame, and frame 0's error map, interrupt levels and time-out clamp.

Weaknesses
----------

* A destination that has seen the request before the cancel carries it out, although the
  access was reported ``PSLVERR``: one that runs but answers later than ``BRIDGE_TIMEOUT``
  (with the specified clocks a frame answers within a few cycles, far below the minimum of
  16), and one whose clock stops in the few destination cycles between taking the request and
  answering it. In a build-only stress run with the destination clock stopped and restarted
  at random times, 2 to 5 of about 6,000 accesses per seed were writes that failed and still
  took effect; no other mismatch was seen. The register specification's rule that a failed
  write changes nothing therefore holds for a destination that was stopped or in reset before
  the request reached it, not inside that window.
* The fabric has no time-out of its own: a system-domain frame must always answer. Every
  frame in another domain sits behind a bridge.
* An APB master that drops ``PSEL`` before ``PREADY`` breaks APB4; the started register access
  still completes, and the checker reports the violation.
* Timing of the decode and response paths was reasoned from the logic depth (one 5-to-32
  decode, a 32-input AND-OR multiplexer, a 16-bit decrement); it has not been run through
  synthesis and timing analysis.
