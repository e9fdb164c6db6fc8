Debug authentication and the SoC debug enables
==============================================

The SoC controls what the subsystem may do to its cores and what it may observe with three
level inputs, as commercial debug systems have: an invasive debug enable, a non-invasive
debug enable and an authentication-required strap. With authentication required, the
debugger's path (JTAG, through the debug-access port) starts locked and is opened by a
challenge and response over SipHash-2-4 keyed by a 128-bit device key. The unit ``idl_auth``
(system domain, register frame 11) holds the lock; the gating sits in the units it acts on:
the debug-access port, the cross-trigger hub and run control, and the source link of every
trace source.

The page is the specification of ``rtl/auth`` and of the changes it makes to other units; the
register fields are in Registers below, the packet in :doc:`stream` (``PKT_PROHIBITED``).

.. contents::
   :local:

Parameter and configurations
----------------------------

``AUTH`` (parameter of ``idl_dts``, 0 or 1, checked at elaboration) builds the unit. Both
shipped configurations set ``AUTH = 1``. With ``AUTH = 0`` frame 11 is absent (``PSLVERR``),
the debug-access path is never locked, the three enable inputs are ignored (taken as enabled,
not required), ``rng_ready_o`` is 0 and ``auth_key_i`` is unused: the block is that of the
first release.

With ``AUTH = 1``, ``auth_required_i = 0`` and both enables at 1, the streams, registers and
timing of every first-release function are unchanged; only frame 11 is added and
``DPCSR.ERRCAUSE`` gains a code that then never occurs.

Ports
-----

All inputs are levels from the SoC, asynchronous to every clock of the block unless stated.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``auth_dbgen_i``
     - in
     - invasive debug enable: halt, resume, step and cross-trigger actions on cores allowed
   * - ``auth_niden_i``
     - in
     - non-invasive debug enable: trace, performance monitoring, trigger comparators
   * - ``auth_required_i``
     - in
     - strap: the debug-access path must be unlocked by authentication
   * - ``auth_key_i[127:0]``
     - in
     - device key, byte ``i`` in ``[8i+7:8i]``. Static: from fuses or a key store, stable
       from before ``rst_ni`` is released (it is read in the system domain without a
       synchronizer, the one quasi-static input of the unit; the SDC times it as a system
       input). It is read only in the first cycle of a computation.
   * - ``rng_valid_i``, ``rng_ready_o``, ``rng_data_i[63:0]``
     - in, out, in
     - random-number input, system domain: a 64-bit value is taken in a cycle with both
       ``rng_valid_i`` and ``rng_ready_o`` high. ``rng_ready_o`` is a register.

The device ID of the message is the JTAG ``IDCODE`` (parameter ``JTAG_IDCODE`` of
``idl_dts``, :doc:`jtag`), which the debugger reads with the ``IDCODE`` instruction and in
``AUTH_DEVID``.

Synchronization of the enables
------------------------------

Every domain that uses an enable has its own ``idl_sync_2ff``: ``auth_dbgen_i`` in the
system domain (the cross-trigger hub) and in each core domain (run control of that core);
``auth_niden_i`` in the system domain (bus encoders, system source, monitors, system-domain
comparator slices) and in each core domain (instruction encoder and comparator slices of that
core); ``auth_required_i`` in the system domain only. A change reaches a domain 2 to 3 of its
clock edges after the pin; the domains see it at different times, each applying it from the
cycle its own synchronized level changes, and nothing in the block assumes that they agree.

The synchronizers reset to enabled (``RESET_VAL`` 1) for the two enables and to required
for the strap. For the two cycles after a domain leaves reset a pin held low therefore reads
as high: in those cycles no encoder is enabled (every enable register resets to 0) and no
command can reach a core (no register access completes in fewer than 6 system cycles), so
nothing is traced or done that the pin forbids. A pin held low from reset gives the same
sequence as a pin that falls (``PKT_PROHIBITED``, below).

Invasive debug disabled
-----------------------

While the synchronized ``auth_dbgen_i`` is 0 no halt, resume or step reaches a core:

* **Hub** (``idl_ctm``, system domain): halt and resume requests from the channels, from the
  halt and resume groups and from ``RC_CMD_i`` writes are dropped, not queued; the per-core
  pending halt, resume and step flags are cleared, so nothing requested while the enable was
  low is sent when it returns. ``RC_CMD_i`` writes are acknowledged (OKAY) and do nothing. The
  channels still carry events to the trigger unit's cross-trigger inputs and to the interrupt
  (they act on no core), and the halted events of cores still enter the event vector.
* **Run control** (``idl_runctl``, core domain, its own synchronized copy): a handshake
  starts only while the enable is 1. With it 0, every command that arrives from the hub (sent
  before the hub saw the enable fall) is consumed and dropped in every state; ``RUN`` does not
  go to ``HALT`` (neither for a command nor at the end of a step) and ``HALTED`` does not go to
  ``RESUME``. In ``RUN`` with the step flag set, the step is abandoned: the flag clears (no
  *step done* event), so ``busy`` and the quiesce arbitration do not wait for a halt that will
  not be requested.
* **A handshake in progress when the enable falls completes.** An open halt handshake
  (``rc_halt_req_o`` high) keeps its request until the core raises ``rc_halted_i`` and then
  releases it as usual; an open resume handshake likewise. The core protocol (:doc:`ctm`, Run
  control of one core) has no withdrawal: a request dropped before its answer would leave a
  core halfway into debug state. A core that has halted, by that handshake or by itself,
  stays halted until the enable returns and a resume is sent (or the core leaves the halt by
  itself, for example by its reset). This is the behaviour commercial debug systems give a
  core that is in debug state when halting becomes prohibited.

The comparators, the trigger and the system source's run-control events are not affected by
this enable (they are non-invasive).

Non-invasive debug disabled
---------------------------

While the synchronized ``auth_niden_i`` of a domain is 0, nothing observed in that domain
leaves the block, and nothing observed is counted.

**Encoders.** Each trace source (the instruction encoder of core i, the bus encoder of tap j,
the system source) writes one ``PKT_PROHIBITED`` packet per interval with the enable low (an
interval that begins before the link passes messages again after the one before, step 4, adds
none: the source stays absent until its next ``PKT_SYNC``) and nothing else until it returns; then it restarts with a ``PKT_SYNC`` (full timestamp;
an instruction source with its full pc). The gate of each source (``idl_prohib``, on the
link from the encoder to its packetizer) synchronizes the enable and drives the encoder's
*allow* level, a register that follows the synchronized enable one cycle later. In detail,
with *fall* the first cycle with allow at 0 (the cycle after the first cycle in which the
synchronized enable reads 0, 3 to 4 source-clock edges after the pin):

1. From the fall on, the encoder behaves as if disabled by its register (``ITE_CTRL.EN`` 0,
   ``BTE_CTRL.MODE`` ``BMODE_OFF``, ``SYS_CTRL.EN`` 0), whatever its enable register holds:
   nothing retired, transferred or signalled at or after the fall is traced. Events before the
   fall are still written, followed by what the encoder writes at a disable (an instruction
   source: its ``SYNC_END`` flush; a bus source: ``SYNC`` with mode ``BMODE_OFF``, flagged
   flush; the system source: nothing), so the traced part ends cleanly.
2. When the encoder has written all of that (nothing buffered, no message offered), the
   source link writes ``PKT_PROHIBITED`` with the timestamp of the fall, or with the
   timestamp of the last message the link passed if that is later (a bus encoder's disable
   ``OVERFLOW`` and ``SYNC`` when an overflow was open at the fall), so the source's
   timestamps never decrease (:doc:`stream`, Prohibited intervals).
3. From then until the enable returns the source writes no packet. A funnel flush of the
   source still completes: its flush message passes as a flush marker only (no packet); any
   other message of the encoder is discarded by the link (the encoders write none while
   disabled; the link enforces it).
4. From the cycle after the first cycle in which the synchronized enable reads 1 *after*
   ``PKT_PROHIBITED`` was accepted, the link passes messages again and allow is 1, so the
   encoder's effective enable follows its register: an enabled encoder starts as at an enable (instruction
   source: ``SYNC_START`` before the next retired instruction; bus source: ``SYNC`` with its
   mode; system source: its starting ``SYNC``). An encoder whose register is off stays silent.

The packet is written at every fall, also when the encoder is disabled by its register (a
decoder then learns why the source is silent); an enable that returns before step 2 still
gets its ``PKT_PROHIBITED`` first. The decoder rule is in :doc:`stream` (``PKT_PROHIBITED``).

**Monitors and comparators stop.** The performance monitors (``idl_pmu``) do not count
(transfers, bytes, latencies, histograms, peak occupancy and the cycle counter hold their
values, and no monitor event reaches the trigger unit or the cross-trigger hub), and the
trigger comparators do not match (a slice's hit is forced to 0 in the slice's domain, so
neither the trigger unit's counters and sequencer nor the hub's direct-hit inputs see it).
They resume from their held values when the enable returns. The reason: a comparator match
or a counter value is information about the program or the bus as much as a trace packet is
(a counter of a pc match tells how often a secret-dependent branch went one way), so a
region that may not be traced may not be measured either; commercial systems stop
non-invasive observation as a whole, trace, event counting and event generation alike, when
it is prohibited. The trigger unit's software and cross-trigger inputs, the timestamp and the
sinks are not affected.

Authentication required: the locked debug-access path
-----------------------------------------------------

The debug-access port (``idl_dap``, :doc:`jtag`) checks every operation in the system
domain, in the cycle it registers the command, against the unit's *access level*:

.. list-table::
   :header-rows: 1

   * - Level (``AUTH_STATUS.LEVEL``)
     - Code
     - Debug-access operations that reach the register arbiter
   * - locked
     - 0
     - reads and writes of frame 0 and frame 11, except writes to the policy registers
   * - non-invasive
     - 1
     - every frame, except writes to frame 6 (cross-trigger matrix and run control) and to
       the policy registers
   * - invasive
     - 2
     - every frame, except writes to the policy registers

The *policy registers* are frame 11 offsets 0x040 to 0x07C (``AUTH_MAX_FAIL``,
``AUTH_LOCKOUT_BASE``, ``AUTH_POLICY_LOCK``): the number of failures allowed and the delays
are the SoC's choice, made by its software through APB, never by the debugger being limited.

The check uses the effective level: the level of the lock machine while the synchronized
``auth_required_i`` is 1, invasive (everything but the policy writes, which are then also
allowed) while it is 0. An operation that fails the check makes no access: the port answers
it as it answers an operation refused by ``DAP_CTRL.EN``, one cycle after the command, with
the cause *locked*: ``DPACC`` status ``ERROR``, the sticky error set, ``DPCSR.ERRCAUSE`` = 3,
``DAP_ERR[2]`` (LOCKED) and ``DAP_ERR_ADDR`` set in frame 9, and ``AUTH_DENIED`` counts it.
``DAP_CTRL.EN`` = 0 takes precedence (cause refused, not counted here). The check depends on
the frame and offset bits of the address, the write flag and the level register only.

The APB slave is the SoC's own software path and is never checked. ``IDCODE``, ``BYPASS``
and ``DPCSR`` (TCK domain) are not affected.

Challenge and response
----------------------

Sequence (each step a register access, through either host):

1. Write ``AUTH_CMD.CHALLENGE``. The unit discards any open nonce and raises
   ``rng_ready_o``; ``AUTH_STATUS.RNG_WAIT`` reads 1 and ``AUTH_NONCE_LO``/``HI`` read 0 until
   a fresh value is taken: no challenge is given without one. The first value offered
   (``rng_valid_i`` and ``rng_ready_o`` high in one cycle) is taken; ``rng_ready_o`` falls in
   the next cycle. A value equal to the last value taken since reset is discarded,
   ``AUTH_STATUS.RNG_REPEAT`` sets (sticky until reset), and ``rng_ready_o`` stays high for
   another one. The value taken is the nonce: ``NONCE_VALID`` reads 1 from the cycle after the
   take.
2. Read ``AUTH_NONCE_LO`` (nonce [31:0]) and ``AUTH_NONCE_HI`` (nonce [63:32]).
3. Compute the response (below) and write it to ``AUTH_RESP_LO`` and ``AUTH_RESP_HI``
   (write-only, read 0).
4. Write ``AUTH_CMD.SUBMIT`` with ``AUTH_CMD.LEVEL`` 1 (non-invasive) or 2 (invasive).
5. Poll ``AUTH_STATUS`` until ``BUSY`` is 0; ``RESULT`` reads 1 (success) or 2 (failure) and
   ``LEVEL`` the level now held.

A nonce serves one submission only. It is consumed when a ``SUBMIT`` is accepted, whatever
the outcome, and discarded by a new ``CHALLENGE``, ``RELOCK``, a lock-out or reset; it is never
shown again. At acceptance the unit copies the response registers into the computation and
clears them, so a response is never kept either. A second attempt needs a new challenge.

**Message and key.** The message is 13 bytes, the key 16 bytes, both byte strings as in the
SipHash paper (section 2), which reads them as little-endian 64-bit words:

.. list-table::
   :header-rows: 1

   * - Message bytes
     - Content
   * - 0 to 7
     - nonce: byte ``i`` = ``nonce[8i+7:8i]``
   * - 8 to 11
     - device ID (``JTAG_IDCODE``): byte ``8 + i`` = ``IDCODE[8i+7:8i]``
   * - 12
     - level requested: ``0x01`` non-invasive, ``0x02`` invasive

So the compression takes ``m0 = nonce`` and the last block
``m1 = 0x0D00_0000_0000_0000 | (level << 32) | IDCODE`` (the message length 13 in its top
byte), and the key words are ``k0 = auth_key_i[63:0]`` (key bytes 0 to 7) and
``k1 = auth_key_i[127:64]`` (key bytes 8 to 15). The response is SipHash-2-4 (two rounds per
block, four finalization rounds) of the message under the key, the 64-bit value
``v0 ^ v1 ^ v2 ^ v3`` of the paper; ``AUTH_RESP_LO`` holds bits [31:0] (output bytes 0 to 3)
and ``AUTH_RESP_HI`` bits [63:32]. A debugger with the reference implementation computes
``siphash(key_bytes, msg_bytes)`` and writes the little-endian 64-bit integer of its 8 output
bytes.

**Outcome.** Success: the level becomes the one requested (a lower one included, so a
debugger can step down), ``RESULT`` = 1, and the consecutive-failure count clears. Failure:
the level is unchanged, ``RESULT`` = 2, both failure counts increase (saturating at 65535),
and the lock-out rule below applies. The level stays until ``AUTH_CMD.RELOCK`` or reset.

**Refused commands.** A command that cannot be carried out changes nothing and sets
``AUTH_STATUS.CMD_ERR`` (cleared by the next accepted command): a write of ``AUTH_CMD`` with
more than one of ``CHALLENGE``, ``SUBMIT``, ``RELOCK``; ``CHALLENGE`` or ``SUBMIT`` while
``BUSY`` or ``LOCKOUT``; ``SUBMIT`` with no valid nonce or with ``LEVEL`` 0 or 3. A
``CHALLENGE`` while ``RNG_WAIT`` is accepted and changes nothing. A refused submission
consumes nothing and is not a failure. ``RELOCK`` is always accepted.

**Relock.** ``AUTH_CMD.RELOCK`` sets the level to locked, discards the nonce and a pending
RNG request (``rng_ready_o`` falls in the next cycle; a value offered in the cycle of the
relock completes its handshake and is discarded), and abandons a computation in progress: its outcome is
never applied or shown (``RESULT`` reads 0), and it is not counted. The failure counts and a
running lock-out are kept.

**Reset.** ``rst_ni`` resets the unit: level locked, no nonce, no request, counts zero, no
lock-out, ``RESULT`` 0. A computation cut by the reset has no outcome, so the path stays
locked. The failure counts do not survive a reset (:doc:`known_issues`).

Lock-out
--------

Let ``F`` be the consecutive-failure count after a failure, ``M`` = ``AUTH_MAX_FAIL`` (0 acts
as 1) and ``B`` = ``AUTH_LOCKOUT_BASE`` (0 acts as 1). When ``F >= M`` the unit enters
lock-out for

   ``D = B x 2^e`` units of 1024 system cycles, with ``e = min(F - M, 15)``,

starting in the cycle the failure is applied: the first lock-out has the base delay and each
further failure doubles it, up to ``B x 2^15`` units (at most 65535 x 32768 x 1024 cycles,
about 5,500 s at 400 MHz); from there every failure gives that saturated delay. ``F``
saturates at 65535 and clears only on a success or reset. During lock-out ``LOCKOUT`` reads
1, ``AUTH_LOCKOUT_LEFT`` the units left (rounded up), and ``CHALLENGE`` and ``SUBMIT`` are
refused. The delay is exactly ``D x 1024`` cycles: the unit's prescaler restarts at the
failure. After it, one submission is possible per challenge, each failure again locks out.
Reset values: ``M`` = 4, ``B`` = 256 (262,144 cycles, 655 us at 400 MHz). The unit runs on
the root-gated system clock: while the subsystem is stopped (:doc:`pwr`) the lock-out, a
computation and an RNG request wait, so a lock-out counts cycles of the running subsystem
and is never shorter in time than ``D x 1024`` system cycles.

Computation and constant time
-----------------------------

``idl_siphash`` computes one SipHash-2-4 at a time, iterating one half SipRound per system
cycle: each cycle performs the two 64-bit additions of a half round (``v0 += v1``,
``v2 += v3``, or ``v0 += v3``, ``v2 += v1``), the rotations (wiring) and the exclusive-ors
that follow them, preceded where the schedule says by the block's exclusive-ors
(``v3 ^= m`` before a block's first half round, ``v0 ^= m`` after its last, ``v2 ^= 0xff``
before the finalization). The longest path is one 64-bit adder between two exclusive-or
levels, within the 2.5 ns of the system clock at the slow corner.

Schedule, in system cycles from the cycle ``A`` in which the unit accepts ``SUBMIT``:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - ``A``
     - accept: the nonce, level, device ID and response are captured, the nonce and response
       registers are cleared; the state is loaded with the key and the constants
   * - ``A+1`` to ``A+16``
     - 16 half rounds: 4 for block ``m0``, 4 for ``m1``, 8 for the finalization
   * - ``A+17``
     - ``v0 ^ v1 ^ v2 ^ v3 ^ response``, reduced by OR over all 64 bits: one mismatch bit,
       registered
   * - ``A+18``
     - the outcome is applied (level, ``RESULT``, counts, lock-out), the state registers are
       cleared; ``BUSY`` reads 0 and the outcome is visible from ``A+19``

``BUSY`` is 1 from ``A+1`` to ``A+18``. Every step runs for every submission: there is no early
exit, the comparison takes all 64 bits in the same cycle, and the cycle at which the outcome
appears, the registers it writes and the sequence of states are the same for success and
failure and for every nonce, key and response. Through APB or JTAG the accept cycle is the
cycle in which frame 11 acknowledges the ``AUTH_CMD`` write (the write is registered in the
cycle before).

**The key stays inside.** ``auth_key_i`` enters only the state registers of ``idl_siphash``
in cycle ``A``. Those registers are cleared at ``A+18`` (the state after finalization is a
permutation of the initial state, from which the key could be recomputed) and at a relock;
the expected value is never registered, only the mismatch bit. No register field, packet or
status output carries the key, the state or the expected response. (Scan chains do reach the
state registers: :doc:`known_issues`.)

Registers: frame 11 (system domain)
-----------------------------------

``idl_auth_regs`` answers one cycle after ``req`` (no bridge). Byte strobes are honoured;
other offsets answer ``PSLVERR``; writes to read-only registers are ignored; write-only
registers read 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``AUTH_STATUS``
     - RO
     - [1:0] ``LEVEL`` (0 locked, 1 non-invasive, 2 invasive), [2] ``REQUIRED``
       (``auth_required_i`` synchronized), [3] ``DBGEN``, [4] ``NIDEN`` (the enables as
       synchronized in the system domain), [5] ``NONCE_VALID``, [6] ``RNG_WAIT``, [7]
       ``BUSY``, [8] ``LOCKOUT``, [10:9] ``RESULT`` (0 none since reset or relock, 1 success,
       2 failure), [11] ``CMD_ERR``, [12] ``RNG_REPEAT``
   * - 0x004
     - ``AUTH_CMD``
     - WO
     - [0] ``CHALLENGE``, [1] ``SUBMIT``, [2] ``RELOCK``, [5:4] ``LEVEL`` for ``SUBMIT``;
       a write with [2:0] zero does nothing
   * - 0x008
     - ``AUTH_NONCE_LO``
     - RO
     - nonce [31:0] while ``NONCE_VALID``, else 0
   * - 0x00C
     - ``AUTH_NONCE_HI``
     - RO
     - nonce [63:32] while ``NONCE_VALID``, else 0
   * - 0x010
     - ``AUTH_RESP_LO``
     - WO
     - response [31:0]; cleared when a ``SUBMIT`` is accepted
   * - 0x014
     - ``AUTH_RESP_HI``
     - WO
     - response [63:32]; cleared when a ``SUBMIT`` is accepted
   * - 0x018
     - ``AUTH_FAILS``
     - RO
     - [15:0] consecutive failures ``F``, [31:16] failures since reset (both saturating)
   * - 0x01C
     - ``AUTH_DENIED``
     - RO
     - [15:0] debug-access operations refused by the lock since reset (saturating)
   * - 0x020
     - ``AUTH_LOCKOUT_LEFT``
     - RO
     - [30:0] lock-out units of 1024 cycles left, 0 when not locked out
   * - 0x024
     - ``AUTH_DEVID``
     - RO
     - the device ID of the message (``JTAG_IDCODE``)
   * - 0x040
     - ``AUTH_MAX_FAIL``
     - RW, policy
     - [7:0] ``M`` (reset 4)
   * - 0x044
     - ``AUTH_LOCKOUT_BASE``
     - RW, policy
     - [15:0] ``B`` in units of 1024 system cycles (reset 256)
   * - 0x048
     - ``AUTH_POLICY_LOCK``
     - RW, policy
     - [0] ``LOCK`` (reset 0): writing 1 sets it; while set, writes to the three policy
       registers change nothing. Only ``rst_ni`` clears it.

The policy registers are written through APB; a debug-access write to them is refused
(locked) while authentication is required (Authentication required, above).

Structure
---------

::

  system domain
                            +------------------ idl_auth ----------------------------+
  regs (frame 11) --------->| idl_auth_regs -- commands, response, policy           |
                            |       ^  status, nonce, counts                         |
  rng_valid/rng_data ------>| lock machine: challenge, RNG request, accept,        |
  rng_ready <---------------|   outcome, level, failure counts, lock-out timer     |
  auth_key_i -------------->|       |  start / mismatch                            |
                            |   idl_siphash (one half round per cycle, 64-bit)     |
                            +--------------------------------------------------------+
     dap_level, dap_policy_ro |                    ^ dap_locked pulse
                              v                    |
  idl_dap system side: check at the command register -> idl_reg_arb (dap host)

  idl_sync_2ff per domain: dbgen -> idl_ctm (system), idl_runctl i (core i)
                           niden -> idl_src_link of every source, idl_pmu, idl_trig slices
                           required -> idl_auth

Files: ``rtl/auth/idl_auth_pkg.sv`` (levels, commands, offsets, fields, SipHash constants),
``idl_auth.sv`` (unit top and lock machine), ``idl_siphash.sv``, ``idl_auth_regs.sv``,
``idl_prohib.sv`` (the ``PKT_PROHIBITED`` gate of a source link, one per source), file list
``rtl/auth/auth.f``; checkers ``dv/assert/idl_auth_chk.sv`` (the lock machine) and
``dv/assert/idl_dap_lock_chk.sv`` (the port's check), bound in ``dv/assert/bind_auth.sv``.

``idl_auth`` ports (system domain):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - system clock, synchronous reset
   * - ``regs`` (``idl_reg_if.dev``)
     - \-
     - frame 11
   * - ``required_i``, ``dbgen_i``, ``niden_i``
     - in
     - the inputs, synchronized in the system domain (status; ``required_i`` also selects
       the effective level)
   * - ``auth_key_i[127:0]``
     - in
     - device key
   * - ``rng_valid_i``, ``rng_ready_o``, ``rng_data_i[63:0]``
     - in, out, in
     - random-number input
   * - ``dap_level_o[1:0]``
     - out
     - effective level for the port's check (invasive while ``required_i`` is 0), register
   * - ``dap_policy_ro_o``
     - out
     - debug-access writes to the policy registers are refused (``required_i``)
   * - ``dap_locked_i``
     - in
     - pulse: the port refused an operation by the lock (``AUTH_DENIED``)

Lock machine states: ``IDLE`` (no nonce), ``RNG_WAIT``, ``CHAL`` (nonce valid), ``BUSY``
(computation, 18 cycles); the level, the failure counts and the lock-out timer are separate
registers. Control state is reset; the nonce, response and SipHash state are datapath
registers with enables, cleared where the text above says so.

Assertions
----------

``dv/assert/idl_auth_chk.sv`` (bound to ``idl_auth``) checks: the level rises (to any
nonzero value, or from one to another) only in the cycle an outcome is applied with a zero
mismatch bit for a submission of that level; the level never changes otherwise except to
locked by relock; an outcome is applied exactly 18 cycles after its accept unless a relock
came between; ``BUSY`` lasts exactly 18 cycles; ``rng_ready_o`` stays high until a take or a
relock; no value is taken with ``rng_ready_o`` low; ``NONCE_VALID`` only after a take and
never again for the same take after a submission; no accept during lock-out; the lock-out
delay is ``D x 1024`` cycles; the port's effective level; and, bound to ``idl_dap``, that
an operation not allowed by the effective level never raises the register request and that
an operation answered locked is one the table refuses. The gates carry their own
assertions: with the invasive enable low the hub sends no command and keeps nothing pending
(``idl_ctm_chk``), and run control raises no halt or resume request (``idl_runctl_chk``);
``idl_jtag_chk`` checks that a request failing the check is answered locked without an
access. The formal proof of the lock
machine, the SipHash reference and the random unlock tests are written from this page by
an author other than the RTL's (:doc:`testplan`).

Synthesis
---------

``make synth-unit UNIT=auth`` (``idl_auth`` with ``idl_siphash`` and frame 11 under
``syn/idl_auth_flat.sv``, ``syn/idl_auth.sdc``; ASAP7, system clock 400 MHz, 30 % of the
period taken outside at each port, ideal clocks): 8364 cells, 1084.2 um^2 after the
floorplan step. Worst setup slack at the slow corner +978.6 ps (the port's feed-through from
``required_i`` to ``dap_policy_ro_o``, a wire through the unit); register to register
+1539.8 ps, on the half round (half-round counter to ``v2``: one 64-bit adder with its
exclusive-ors), so the iteration meets 400 MHz with one half round per cycle; input to
register +1161.7 ps (``rng_data_i`` to the nonce). Hold +95.7 ps (slow) and +47.4 ps (fast
corner). At the fast corner the half round has +2040.8 ps.

What was run
------------

* ``make lint elab``: clean in both configurations (``AUTH = 1``); Verilator ``-Wall`` and
  slang also clean with ``AUTH = 0`` in the smallest configuration (not a shipped
  configuration, so not part of ``make lint``).
* ``make synth-unit UNIT=auth``: figures above.
* ``make sw-check``: the unlock functions compile for RV64, RV32 and the host.
* Existing tests of the touched units, after the connection at the top level
  (``python3 dv/run_tests.py`` with filters): every ``jtag_*_s``, ``ctm_*_s`` and
  ``trig_*_s`` run, every ``ite_*_smallest`` and ``bte_*_smallest`` run (``bte_tablefull_smallest``
  fails as listed in :doc:`known_issues`), ``top_kernels_s``, ``top_bus_modes_s``,
  ``top_discovery_s``, ``top_discovery_m``, ``top_reset_s``, ``top_flush_s``, ``top_pmu_*_s``
  (count, trig, hist), the ``pwr_*_s`` runs halt, core, idle, race, cg, reset and bp, and in main
  ``top_kernels_m``, ``ctm_xtrig_m``, ``ctm_groups_m``, ``jtag_regs_m``, ``jtag_error_m``,
  ``top_bus_modes_m``, ``trig_pc_m``, ``top_pmu_count_m``: all pass. With the inputs tied to
  the first-release values they exercise the pass-through of every gate, not the gating.
  ``top_discovery`` now expects frame 11 to answer (its offsets past the registers answer
  ``PSLVERR``).
* A build-only check of ``idl_siphash`` against the SipHash paper's 15-byte example
  (key bytes 0 to 15, message bytes 0 to 14, ``a129ca6149be45e5``) and of the lock machine
  (challenge, success, failure, relock, lock-out of one and two units) with
  ``idl_auth_chk`` bound, outside the suite. It is not the verification of this page: the
  reference model, the random unlock tests and the formal proof of the lock machine are
  written from this page by someone else and are not in the suite yet.
* Build-only checks of the gate, outside the suite: ``idl_prohib`` with a model
  encoder (the disable's messages, then ``PKT_PROHIBITED`` with the timestamp of the first
  cycle not traced, a flush passing as a marker only, other messages discarded, messages
  passing again after the return), and ``idl_core_trace`` with random retirement and
  ``auth_niden_i`` pulsed low for 300 cycles (the open ``PKT_INST``, ``SYNC_END`` flagged
  flush, ``PKT_PROHIBITED``, nothing, then ``SYNC_START`` at the return). Not a check of the
  bus encoder, the system source, the monitors or the comparators with the enable low.
* Not run: any test of the suite with an enable low or authentication required, formal
  proofs, gate-level simulation, power side-channel analysis.
