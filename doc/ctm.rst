Cross-trigger matrix and run control
====================================

The cross-trigger matrix routes debug events between the units and the cores: comparator
hits, the trigger, core halts, monitor events and software pulses go onto four channels, and
the channels drive per-core halt and resume requests, the trigger unit's cross-trigger inputs
and an interrupt. It has two parts:

* ``idl_ctm``, the **hub**, in the system domain (``sys_clk``, 400 MHz): the registers of
  frame 6, the channel matrix, the halt and resume groups, the per-core command queue and
  the single arbiter between a halt and a quiesce of each core;
* ``idl_runctl``, one per core, in core domain i (``core_clk[i]``, 450 MHz): the four-phase
  halt handshake, the resume handshake and single step on the core's run-control pins, and
  every crossing between core i and the hub.

.. contents::
   :local:

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/ctm/idl_ctm_pkg.sv``
     - event input numbers, output bits, command and state encodings, register offsets and
       fields, the per-core status record
   * - ``rtl/ctm/idl_ctm.sv``
     - hub: event vector, channels, output routing, halt and resume groups, command queue,
       quiesce arbitration (system domain)
   * - ``rtl/ctm/idl_ctm_regs.sv``
     - frame 6 registers (system domain)
   * - ``rtl/ctm/idl_runctl.sv``
     - per-core run control and its crossings (core domain i and system domain)
   * - ``dv/assert/idl_ctm_chk.sv``, ``dv/assert/idl_runctl_chk.sv``, ``bind_ctm.sv``
     - bound checkers

Block diagram
-------------

::

   core i domain (idl_runctl i)                       | system domain (idl_ctm)
                                                      |
   cmp_hit_core[i][k] --pend--> idl_sync_pulse x8 ----+--> hit[i][k] --+
   rc_halted_i rise   --+                             |                |  event vector (32)
   rc_running_i rise  --+-order-> idl_sync_pulse x3 --+--> halted/step/resumed events
                        |                             |                |  IN_CH masks, OR
   status register -----+-------> idl_sync_2ff -------+--> RC_STATUS   v
                                                      |        channel ch (4) & GATE[ch]
   FSM: rc_halt_req_o, rc_resume_req_o, rc_step_o     |                |  OUT_CH masks
     ^                                                |                v
     +-- command decode <-- idl_cdc_req_ack <---------+-- queue <-- halt / resume per core,
                                                      |   (halt,     halt group, resume group,
                                                      |   resume,    software commands
                                                      |   step)  <-- quiesce arbiter
                                                      |   ext_trig_o[ch], irq_o (registered)

Every crossing goes through a common cell: the comparator hits and the run-control events
through ``idl_sync_pulse``, the status levels through ``idl_sync_2ff``, the commands through
``idl_cdc_req_ack``. Nothing else crosses.

Ports
-----

``idl_ctm`` (system domain; parameters ``NUM_CORES`` 1 to 4, ``NUM_TAPS`` 1 to 4, checked at
elaboration):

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
     - frame 6
   * - ``cmp_hit_core_i[NC][8]``
     - in
     - one-cycle pulse: comparator k hit in core i (from ``idl_runctl`` i, already crossed)
   * - ``cmp_hit_sys_i[8]``
     - in
     - one-cycle pulse: comparator k's system slice hit (``idl_trig``)
   * - ``trig_i``
     - in
     - one-cycle pulse: the trigger fired (``idl_trig``)
   * - ``mon_ovf_i[NT]``
     - in
     - one-cycle pulse: a counter of monitor j overflowed (``idl_pmu`` of tap j)
   * - ``cmd_valid_o[NC]``, ``cmd_o[NC]``, ``cmd_busy_i[NC]``
     - out, out, in
     - command to ``idl_runctl`` i: a one-cycle request with the command, only while
       ``cmd_busy_i[i]`` is low
   * - ``evt_halted_i[NC]``, ``evt_step_i[NC]``, ``evt_resumed_i[NC]``
     - in
     - one-cycle pulses from ``idl_runctl`` i: core halted (not at the end of a step), core
       halted at the end of a step, core resumed
   * - ``status_i[NC]``
     - in
     - synchronized status levels of ``idl_runctl`` i (``rc_status_t``)
   * - ``halted_evt_o[NC]``, ``resumed_evt_o[NC]``
     - out
     - one-cycle pulses to the system message source (``rc_halted_i``, ``rc_resumed_i``):
       every halt (end of a step included) and every resume
   * - ``ext_trig_o[4]``
     - out
     - one-cycle pulse per channel to the trigger unit's ``ext_trig_i`` (registered)
   * - ``irq_o``
     - out
     - one-cycle pulse: a channel event routed to the interrupt (registered); sets frame 0
       ``IRQ_STATUS[0]``
   * - ``pwr_q_req_i[NC]``, ``pwr_q_active_i[NC]``
     - in
     - from the power controller: quiesce of core i wanted (level); core i quiesced
   * - ``q_grant_o[NC]``, ``q_deny_o[NC]``, ``wake_o[NC]``, ``busy_o``
     - out
     - to the power controller: ``ctm_q_grant``, ``ctm_q_deny``, ``ctm_wake``, ``ctm_busy``
       (Halt against quiesce, below)

``idl_runctl`` (parameter ``RETIRE_WIDTH`` 1 or 2):

.. list-table::
   :header-rows: 1

   * - Port
     - Domain
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - core i
     - core clock (``core_gclk[i]``), synchronous reset
   * - ``rt_valid_i[RW]``, ``rt_itype_i[RW]``
     - core i
     - the retirement pins of core i (step counting)
   * - ``cmp_hit_i[8]``
     - core i
     - ``cmp_hit_core_o[i]`` of the trigger unit
   * - ``rc_halt_req_o``, ``rc_halted_i``, ``rc_resume_req_o``, ``rc_running_i``, ``rc_step_o``
     - core i
     - the run-control pins of core i (all outputs are registers)
   * - ``sys_clk_i``, ``sys_rst_ni``
     - system
     - system clock (``sys_gclk``), synchronous reset
   * - ``cmd_valid_i``, ``cmd_i``, ``cmd_busy_o``
     - system
     - command from the hub (source side of ``idl_cdc_req_ack``)
   * - ``hit_o[8]``, ``evt_halted_o``, ``evt_step_o``, ``evt_resumed_o``, ``status_o``
     - system
     - crossed comparator hits, run-control events and status levels

SoC invasive debug enable
-------------------------

``auth_dbgen_i``, synchronized in the system domain for the hub and in each core domain for
``idl_runctl``, blocks every halt, resume and step while it is low; a handshake already open
completes. The rules are in :doc:`auth` (Invasive debug disabled). With the input high the
hub and run control behave as this page describes.

Event inputs
------------

In each system cycle the hub builds a 32-bit **event vector**; bit e is set when input e has
an event (a one-cycle pulse) in that cycle. The numbers are the same in every configuration;
inputs of cores at or above ``NUM_CORES`` and taps at or above ``NUM_TAPS`` never occur.

.. list-table::
   :header-rows: 1

   * - Bits
     - Input
     - Source
   * - 0-7
     - comparator k direct hit (``CTM_EVT_CMP0 + k``)
     - ``cmp_hit_core_o[i][k]`` of every core i, each crossed through its own
       ``idl_sync_pulse``, ORed with ``cmp_hit_sys_o[k]``. This is the comparator's match, not
       the sequencer or the trigger: it bypasses them for halt latency.
   * - 8
     - trigger (``CTM_EVT_TRIG``)
     - ``trig_o`` of the trigger unit
   * - 9-11
     - reserved
     - never
   * - 12-15
     - core i halted (``CTM_EVT_HALT0 + i``)
     - rising edge of ``rc_halted_i[i]`` that does not end a single step
   * - 16-19
     - monitor j counter overflow (``CTM_EVT_MON0 + j``)
     - ``mon_cnt_ovf`` of tap j's performance monitor
   * - 20-31
     - reserved
     - never

**Crossing of the comparator hits.** Comparator k's hit in core i crosses through one
``idl_sync_pulse`` (3 to 4 system cycles). A hit that comes while that synchronizer is busy
(about 3 system plus 3 core cycles after the previous one) sets a pending flag in the core
domain and is sent as soon as the synchronizer is free; further hits while the flag is set
merge with it. So hits of one comparator closer together than the synchronizer's busy time
arrive as fewer events; the first hit after an idle synchronizer is never delayed. (The trigger
unit counts every hit exactly; the matrix only needs the event.)

**Software pulses.** Writing 1 to bit ch of ``CTM_SWPULSE`` puts one event on channel ch in the
write's acknowledge cycle (through the gate, like every other source). Commands written to
``RC_CMD_i`` enter the hub in the same cycle.

Channels and outputs
--------------------

Four channels, ch = 0 to 3, evaluated in parallel in one system cycle (no register between the
event vector and the outputs of the halt and resume paths):

* ``raw[ch] = |(event_vector & CTM_IN_CH[ch]) | swpulse[ch]``
* ``chan[ch] = raw[ch] & CTM_GATE[ch]`` (a closed gate blocks the channel for every source,
  software pulses included)

Each channel has an output mask ``CTM_OUT_CH[ch]``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Output
     - Effect of ``chan[ch]``
   * - 0-3
     - halt core i
     - a halt event for core i (then its halt group, below)
   * - 4-7
     - resume core i
     - a resume event for core i (then its resume group)
   * - 8
     - trigger unit
     - ``ext_trig_o[ch]`` pulses one cycle later (trigger events 12 + ch, :doc:`trig`)
   * - 9
     - interrupt
     - ``CTM_INT_STATUS[ch]`` sets and ``irq_o`` pulses one cycle later

``CTM_CH_STATUS[ch]`` sets in every cycle with ``chan[ch]``. ``ext_trig_o`` and ``irq_o`` are
registered (one system cycle after ``chan``); the halt and resume events are used in the same
cycle. The matrix has no path from a channel back to the event vector inside one cycle: every
loop (trigger to channel to ``ext_trig`` to trigger, halt to halted event to halt) passes
through registers and crossings.

Halt and resume groups
----------------------

Each core has a halt group and a resume group in ``RC_CTRL_i``: a 2-bit group number and an
enable bit each. Cores i and m are in the same halt group when both have ``HGRP_EN`` set and
equal ``HGRP``; a core whose ``HGRP_EN`` is 0 is in no halt group. Resume groups likewise with
``RGRP_EN``, ``RGRP``. Groups are a partition: each core is in at most one halt group and at
most one resume group.

In each system cycle, with ``same_h(i, m)`` (i = m, or i and m in one halt group) and
``same_r(i, m)`` likewise:

* **halt event of core i**: ``OR over m of same_h(i, m) & (chan_halt[m] | sw_halt[m])``, OR
  ``OR over m != i of same_h(i, m) & halted[m]``. ``chan_halt[m]`` is any channel routed to
  halt core m, ``sw_halt[m]`` a write of ``RC_CMD_m.HALT``, ``halted[m]`` the *core m halted*
  event (a halt that does not end a step). So a halt requested for any member is a halt
  request for every member in the same cycle (this is the latency path), and a member that
  halts by itself (a breakpoint of the core, or a halt requested by another agent) halts the
  others one crossing later.
* **resume event of core i**: ``OR over m of same_r(i, m) & (chan_res[m] | sw_res[m])``.
* **step event of core i**: ``sw_step[i]`` (a write of ``RC_CMD_i.STEP``); a step is never
  extended to a group.

The expansion is one level, in one cycle: the group of a core is applied once to the halt
and resume requests of that cycle, and a *core m halted* event makes halt events for the
other members of m's group only, never for m itself (a halted event is not a request to be
expanded again). So in the cycle of core m's halted event, m has a halt event only if a
channel or software asks to halt m or a member of its group in that same cycle; a resume
event for m in that cycle (for example through a channel whose input is *core m halted*) is
then not dropped, and m is resumed again.

The halt that ends a single step is not a group event and not the matrix's *core halted*
input, so stepping one member of a halt group leaves the others running.

Command queue (hub, per core)
-----------------------------

Per core the hub keeps three pending flags, ``halt_pend``, ``res_pend`` and ``step_pend``:

* a halt event sets ``halt_pend`` and clears ``res_pend`` and ``step_pend`` (a halt cancels a
  resume or step that has not been sent yet); a resume event in the same cycle as a halt
  event is dropped;
* a resume event sets ``res_pend`` and clears ``step_pend``; a step event sets ``step_pend``
  and clears ``res_pend`` (a later resume or step replaces an earlier unsent one); a pending
  halt stays, and is sent first;
* in a cycle in which the command crossing of core i is free (``cmd_busy_i[i]`` low) and the
  core's quiesce is not granted (below), the hub sends one command, the first of: halt (if
  ``halt_pend`` or a halt event this cycle), resume, step; the flag of the command sent
  clears. The halt is taken from the event of the same cycle, so a halt event reaches the
  crossing's request register at the next edge (the hub's one cycle).

The crossing (``idl_cdc_req_ack``) delivers commands in order, one at a time; it is busy
from the send until its four phases complete, about 2 to 3 core plus 3 to 4 system cycles
for the request and acknowledge, and the same again for their return to zero (about 12
system cycles in all at 450/400 MHz). ``idl_runctl`` answers every command in the cycle it
arrives.

Run control of one core (idl_runctl)
------------------------------------

Core pins (core domain i). The core must follow this protocol:

* ``rc_halted_i`` and ``rc_running_i`` are never both high. Both may be low (core in reset, or
  changing state).
* **Halt** (four phases): ``rc_halt_req_o`` rises; the core halts and raises ``rc_halted_i``
  (``rc_running_i`` low); ``rc_halt_req_o`` falls in the cycle after the first cycle with
  ``rc_halted_i`` high; ``rc_halted_i`` stays high until a resume.
* **Resume**: ``rc_resume_req_o`` rises only while ``rc_halted_i`` is high; the core leaves the
  halt, lowers ``rc_halted_i`` and raises ``rc_running_i``; ``rc_resume_req_o`` falls in the
  cycle after the first cycle with ``rc_running_i`` high; ``rc_running_i`` stays high until the
  next halt.
* **Step**: a resume with ``rc_step_o`` high. ``rc_step_o`` is high exactly while
  ``rc_resume_req_o`` is high for a step command. The core executes one instruction and halts
  by itself; ``idl_runctl`` also counts the retirement and requests the halt itself (below), so
  the step also ends on a core that treats ``rc_step_o`` as a hint.

**States.** ``RUN`` (no handshake open, core not halted), ``HALT`` (``rc_halt_req_o`` high),
``HALTED`` (core halted, no handshake open), ``RESUME`` (``rc_resume_req_o`` high). A *step flag*
is set from the start of a step's resume until the core halts again (``STEP_OPEN``). The
*command register* holds the last command received and not yet acted on (none, halt, resume,
step); a new command overwrites it.

.. list-table::
   :header-rows: 1

   * - State
     - Condition (first that holds)
     - Next state and action
   * - ``RUN``
     - ``rc_halted_i``
     - ``HALTED`` (the core halted by itself); the command register is kept and acted on in
       ``HALTED``
   * -
     - command halt, or step flag and at least one instruction retired so far (this cycle
       included)
     - ``HALT``: ``rc_halt_req_o`` rises at the edge; command consumed
   * -
     - command resume or step
     - consumed and ignored (the core is not halted)
   * - ``HALT``
     - ``rc_halted_i``
     - ``HALTED``: ``rc_halt_req_o`` falls at the edge; a halt command consumed; a resume or
       step command is kept
   * -
     - otherwise
     - stay; a halt command is consumed (merged); a resume or step command is kept
   * - ``HALTED``
     - ``!rc_halted_i``
     - ``RUN`` (the core left the halt without a resume request, for example a core reset);
       the step flag clears
   * -
     - command resume or step, and no run-control event is waiting to cross (below)
     - ``RESUME``: ``rc_resume_req_o`` rises, ``rc_step_o`` with it for a step; for a step the
       step flag sets and the retired count clears; command consumed
   * -
     - command halt
     - consumed and ignored (already halted)
   * - ``RESUME``
     - ``rc_running_i``
     - ``RUN``: ``rc_resume_req_o`` and ``rc_step_o`` fall at the edge; a halt command is kept
       (acted on in ``RUN`` in the next cycle)
   * -
     - otherwise
     - stay; a halt command is kept; a resume or step command is consumed and ignored

So a halt that arrives while a resume is open waits for the resume to complete (the core
sees a complete resume and then a complete halt), and a resume that arrives while a halt is
open waits for the core to halt; a later command replaces an earlier one that has not been
acted on. A handshake that has started is never withdrawn.

**Step counting.** While the step flag is set, each cycle adds the number of slots with
``rt_valid_i`` set and ``rt_itype_i`` not a trap slot (``ITYPE_EXC``, ``ITYPE_INT``) to a
2-bit saturating count (``STEP_RET``, 0 to 3). In ``RUN`` with the step flag set, the first
cycle in which the count including this cycle's retirements is at least 1 raises
``rc_halt_req_o`` at the edge. A core that halts by itself after its instruction raises
``rc_halted_i`` before or while that request is open; either way the request falls after
``rc_halted_i``. Any halt while the step flag is set ends the step: the step flag clears and
the event is *step done*. ``STEP_RET`` is 1 for a core that retired one instruction; 0 if the
step ended by a halt before any retirement (a trap slot is not a retirement); 2 or 3 if the
core retired more (two slots in one cycle, or a core that does not stop by itself and retires
during its halt latency).

**Run-control events.** ``idl_runctl`` sees the pins' edges: a rising edge of ``rc_halted_i``
is *halted* (or *step done* when the step flag is set), a rising edge of ``rc_running_i`` is
*resumed*. Each type crosses through its own ``idl_sync_pulse`` with a pending flag. To keep
their order, an event is offered only when none of the three synchronizers is busy, and when
two are pending *resumed* goes first (it is the older: a halt can follow a resume at once, but
a resume does not start while a halted event is waiting, see ``HALTED`` above). With the
core protocol above no event is lost; a core that halts and resumes by itself faster than the
crossings has its events merged.

**Status** (``rc_status_t``, registers of the core domain, through one ``idl_sync_2ff``):
``halted`` and ``running`` (the pins, registered), ``halt_open``, ``resume_open``,
``step_open``, ``busy`` (a handshake open, the step flag set, or a command held in the command
register), ``step_ret[1:0]``. The bits cross independently (each settles within 2 to 3 system
cycles); ``step_ret`` changes only while the step flag is set (a step's resume clears it at
the edge that sets the flag; a plain resume keeps it), so it is stable from the cycle
``STEP_OPEN`` reads 0 until the next step.

Timing diagrams
---------------

Core-domain cycles of ``idl_runctl``; ``cmd`` is the crossing's delivery (``dst_req_o``) in
that cycle; an output changes at the edge that ends the cycle in which its cause is seen.

Halt from ``RUN``::

   cycle          0    1    2    3  ...  n    n+1  n+2
   cmd            halt
   state          RUN  HALT HALT HALT    HALT HALTED
   rc_halt_req_o  0    1    1    1       1    0    0
   rc_halted_i    0    0    0    0       1    1    1     (stays 1 until a resume)
   halted event                          ^ rising edge seen in cycle n

Resume from ``HALTED`` (a step has ``rc_step_o`` equal to ``rc_resume_req_o``)::

   cycle            0      1      2   ...  m      m+1
   cmd              resume
   state            HALTED RESUME RESUME   RESUME RUN
   rc_resume_req_o  0      1      1        1      0
   rc_halted_i      1      1      1        0      0
   rc_running_i     0      0      0        1      1
   resumed event                           ^ rising edge seen in cycle m

Step on a core that does not stop by itself (one slot retires in cycle r)::

   cycle            0      1      ...  m      m+1  ...  r    r+1   ...  h      h+1
   cmd              step
   state            HALTED RESUME      RESUME RUN       RUN  HALT       HALT   HALTED
   rc_resume_req_o  0      1           1      0         0    0          0      0
   rc_step_o        0      1           1      0         0    0          0      0
   rc_running_i     0      0           1      1         1    1          0      0
   retired slot                                         1
   rc_halt_req_o    0      0           0      0         0    1          1      0
   rc_halted_i      1      1           0      0         0    0          1      1
   step flag        0      1           1      1         1    1          1      0

Halt latency
------------

Target (requirements): a comparator hit on one core asserts the halt request at every core of
its halt group within 12 cycles of the slower clock. Measured from the core cycle in which
the matching slot is at core A's retirement pins (cycle 0) to the cycle in which
``rc_halt_req_o`` is high at core B (A itself included when it is in the group; the
comparator's channel routes to halt any member). ``T_A``, ``T_B`` core periods, ``T_s`` the
system period; a synchronizer's first flop samples at the first edge of its clock after the
source register changes (``0 < d <= T``).

.. list-table::
   :header-rows: 1

   * - Step
     - Register (domain)
     - Time after the previous step
   * - comparator input register
     - slice of comparator k (core A)
     - ``T_A`` (end of cycle 0)
   * - compare, hit register: ``cmp_hit_core_o`` high
     - slice (core A)
     - ``T_A``
   * - toggle of the hit synchronizer (no pending flag: sent at once)
     - ``idl_sync_pulse`` source (core A)
     - ``T_A``
   * - first and second synchronizer flop
     - ``idl_sync_pulse`` (system)
     - ``d1 + T_s``
   * - pulse register: ``hit_o`` high
     - ``idl_sync_pulse`` (system)
     - ``T_s``
   * - hub: event vector, channel, gate, output mask, halt group, queue, into the crossing's
       request register
     - ``idl_cdc_req_ack`` source (system)
     - ``T_s``
   * - first and second synchronizer flop: command delivered, decoded
     - ``idl_cdc_req_ack`` (core B)
     - ``d2 + T_B``
   * - ``rc_halt_req_o`` register
     - ``idl_runctl`` (core B)
     - ``T_B``

Sum: ``3 T_A + 3 T_s + d1 + 2 T_B + d2 <= 3 T_A + 4 T_s + 3 T_B``, that is at most 10 periods
of the slower clock at any clock ratio. At 450 MHz cores and 400 MHz system: at most 23.3 ns
= 9.3 system cycles (at least 3 T_A + 3 T_s + 2 T_B = 18.6 ns). With equal clocks in phase
(each first flop samples one full period later): exactly 10 cycles. A synchronizer whose first
flop goes metastable and resolves to the old value adds one cycle of its clock: at most 12
cycles of the slower clock with both crossings late. Simulation has no metastability, so the
measured bound is the 10-cycle one.

The bound holds when the path is free: the hit synchronizer of comparator k in core A is not
busy (no hit of k in the previous 3 system plus 3 core cycles), the command crossing of core B
is free (no command sent to B in about the previous 12 system cycles) and B's quiesce is not
granted. Otherwise the halt waits for the synchronizer or the crossing (at most one busy
period each), or for the quiesce (below). The halt reaches all members of the group in the
same system cycle; each member's crossing then adds its own ``d2``, so members see the request
within one cycle of their own clock of each other at equal core clocks.

The comparator must be enabled with its channel routed to halt (``CTM_IN_CH``, ``CTM_GATE``,
``CTM_OUT_CH``). A halt by software (``RC_CMD_i.HALT``) enters the hub in the acknowledge
cycle of the write and follows the same path from the hub on.

Halt against quiesce
--------------------

The hub is the only place that decides between a halt (or any run-control command) and a
quiesce of core i. Interface with the power controller (system domain, per core i):

* ``pwr_q_req_i[i]``: the power controller wants to quiesce core i (level, held until it has a
  grant or a deny and has finished with it);
* ``q_grant_o[i]`` (``ctm_q_grant``): no run-control handshake is open or pending for core i,
  and none starts while the grant is high;
* ``q_deny_o[i]`` (``ctm_q_deny``): a run-control handshake was open or pending when the request
  was decided (deny the quiesce);
* ``pwr_q_active_i[i]``: core i is quiesced;
* ``wake_o[i]`` (``ctm_wake``): a halt is held for quiesced core i (the power controller raises
  that core's QACTIVE);
* ``busy_o`` (``ctm_busy``): a run-control command is pending, in a crossing or held, or a
  handshake is open, on any core (the subsystem quiesce waits for it). It crosses into the
  power controller's synchronizer, so it is a register: the OR over the cores of ``rc_busy``
  and the cycle's halt, resume and step events, taken at the edge that ends the cycle. It rises
  at the edge at which the pending flag or the crossing's request takes the event and falls
  one cycle after the last busy term.

**Run control busy for core i** (``rc_busy[i]``): ``halt_pend | res_pend | step_pend |
cmd_busy_i[i] | status.busy``. ``cmd_busy_i`` is high from the send until the four phases of
the crossing have completed; ``idl_runctl`` sets ``status.busy`` at the same core edge as the
crossing's acknowledge, and the acknowledge must cross and return before ``cmd_busy_i`` falls,
so ``status.busy`` is seen in the system domain before ``cmd_busy_i`` falls: there is no cycle
in which a command delivered to a core is invisible to the hub.

**Decision.** ``q_grant_o`` and ``q_deny_o`` are registers and never both high. In a system
cycle with ``pwr_q_req_i[i]`` high and neither output high, the hub decides at the edge: deny
if ``rc_busy[i]`` or a halt, resume or step event for core i is present in that cycle,
otherwise grant. A halt event in the deciding cycle therefore wins (it is also sent in that
cycle if the crossing is free); a halt event from the next cycle on finds the grant high and
is held. Both outputs fall at the edge after ``pwr_q_req_i[i]`` falls; a new request is decided
in the first cycle in which it is high and both outputs are low.

**While granted.** The queue of core i keeps collecting events (a halt still cancels a pending
resume) but sends nothing. ``wake_o[i] = q_grant_o[i] & pwr_q_active_i[i] & halt_pend``: high
while the core is quiesced and a halt is held. The held commands are sent, in the queue's
order, from the cycle after ``q_grant_o[i]`` has fallen, that is after the power controller
has dropped ``pwr_q_req_i[i]`` (the quiesce was withdrawn, timed out or ended; after an
accepted quiesce, once the core's ``QACCEPTn`` has risen again, :doc:`pwr`, Core quiesce,
Exit). If
``pwr_q_active_i[i]`` falls while the request stays high, ``wake_o`` falls with it and the halt
stays held until the request falls.

Cycle by cycle (system cycles; h = halt event of core i, q = ``pwr_q_req_i[i]``)::

   case          cycle t-1   cycle t         edge t / t+1         winner
   h at t-1      h           q rises         deny (rc_busy)       halt
   same cycle    -           h, q rises      deny; halt sent      halt
   h at t+1      -           q rises         grant; h held        quiesce
   held, quiesced -          grant, active   wake_o = 1           quiesce, then halt

Exactly one of the two wins in every order, and neither can wait for the other forever: a
deny ends when the power controller drops its request, a held halt is sent when it does, and
``wake_o`` asks it to end a quiesce that holds a halt.

Registers (frame 6, system domain)
----------------------------------

All registers are 32 bits and honour ``PSTRB``; an offset not listed, and a per-core register
of a core at or above ``NUM_CORES``, answers ``PSLVERR`` and changes nothing. The frame answers
in one cycle (ack in the cycle after ``req``, no bridge). Reserved bits read 0 and ignore
writes. Per-core registers of core i sit at ``0x100 + 0x10 i``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ``CTM_GATE``
     - RW
     - [3:0] gate of channel ch: 1 lets channel events through (0x0)
   * - 0x004
     - ``CTM_SWPULSE``
     - WO
     - [3:0] write 1: one event on channel ch (reads 0)
   * - 0x008
     - ``CTM_CH_STATUS``
     - W1C
     - [3:0] channel ch had an event (after its gate) since cleared (0x0)
   * - 0x00C
     - ``CTM_INT_STATUS``
     - W1C
     - [3:0] channel ch had an event routed to the interrupt since cleared (0x0). Frame 0
       ``IRQ_STATUS[0]`` sets with each such event (:doc:`registers`); software clears both.
   * - 0x010 + 4 ch
     - ``CTM_IN_CH[ch]``
     - RW
     - [31:0] bit e maps event input e (Event inputs) to channel ch (0x0); reserved inputs
       read 0
   * - 0x020 + 4 ch
     - ``CTM_OUT_CH[ch]``
     - RW
     - [3:0] halt core i, [7:4] resume core i, [8] trigger unit ``ext_trig_i[ch]``, [9]
       interrupt (0x0)
   * - 0x100 + 0x10 i
     - ``RC_CTRL_i``
     - RW
     - [1:0] ``HGRP`` halt group, [2] ``HGRP_EN``, [5:4] ``RGRP`` resume group, [6]
       ``RGRP_EN`` (0x0)
   * - 0x104 + 0x10 i
     - ``RC_CMD_i``
     - WO
     - [0] ``HALT``, [1] ``RESUME``, [2] ``STEP``: write 1 to issue. A write with more than one
       of these bits set answers ``PSLVERR`` and issues nothing. Reads 0.
   * - 0x108 + 0x10 i
     - ``RC_STATUS_i``
     - RO
     - [0] ``HALTED``, [1] ``RUNNING`` (the pins, synchronized), [2] ``HALT_OPEN``
       (``rc_halt_req_o``), [3] ``RESUME_OPEN`` (``rc_resume_req_o``), [4] ``STEP_OPEN`` (step
       flag), [5] ``BUSY`` (``rc_busy[i]``: a command pending in the hub, in the crossing or
       held in ``idl_runctl``, or a handshake open), [7:6] ``STEP_RET`` (instructions retired
       by the last step, 0 to 3; stable while ``STEP_OPEN`` is 0), [8] ``Q_GRANT``, [9]
       ``Q_DENY``, [10] ``Q_ACTIVE`` (core quiesced), [11] ``WAKE``. Reset: 0x000.
   * - 0x10C + 0x10 i
     - ``RC_EVENT_i``
     - W1C
     - [0] halted, [1] step done, [2] resumed: the event happened since cleared (0x0)

Bits [0] to [7] of ``RC_STATUS_i`` come through the status synchronizer and are 2 to 3
system cycles behind the pins; bits [5], [8] to [11] are the hub's own state.

**Usage.** Halt core 2 on a pc match and every core of its group: comparator 0 on core 2
(:doc:`trig`), ``CTM_IN_CH[0] = 0x1``, ``CTM_OUT_CH[0] = 0x4``, ``RC_CTRL_0 = RC_CTRL_2 =
0x4`` (halt group 0), ``CTM_GATE = 0x1``. Resume both: set ``RGRP_EN`` in both ``RC_CTRL`` and
write ``RC_CMD_2 = 0x2``. Step core 2: ``RC_CMD_2 = 0x4``, poll ``RC_STATUS_2`` until
``STEP_OPEN`` is 0 and ``HALTED`` is 1, read ``STEP_RET``.

Reset
-----

Every register of the hub and of ``idl_runctl`` is reset (synchronous, active low, per domain
through its ``idl_rst_sync``): no pending command, gates closed, masks and groups 0, outputs
``rc_halt_req_o``, ``rc_resume_req_o``, ``rc_step_o`` 0, grant, deny and wake 0, state ``RUN``.
The registered pins reset to 0, so a core that is halted when its domain leaves reset gives a
*halted* event in its first cycle (the matrix does nothing with it at reset, as every mask is
0) and the state becomes ``HALTED``. The crossings' cells reset both sides; the domains'
resets assert together (one ``rst_ni``) and may leave in any order: a command sent before the
core domain leaves reset is delivered after.

Performance and cost
--------------------

* Per core: 11 ``idl_sync_pulse``, one ``idl_cdc_req_ack``, one 8-bit ``idl_sync_2ff``, the
  state machine and a 2-bit count in the core domain.
* Hub: 4 x 32 input masks, 4 x 10 output masks, the groups and the queue; the path from the
  hit synchronizers' pulse registers to the crossings' request registers is one system cycle
  of AND-OR logic (about 12 gate levels).

What was run
------------

On the RTL as first wired at the top (both shipped configurations unless named):

* ``make lint`` (Verilator ``-Wall``, slang, Verible format) and Yosys elaboration
  (``lint/elab.ys``): clean.
* ``top_discovery``, ``top_reset``, ``top_random_s1`` (``_m`` and ``_s``): pass, with the
  checkers ``idl_ctm_chk`` and ``idl_runctl_chk`` bound.
* The run-control tests of ``dv/ctm/tests.list`` as they stood then: ``ctm_regs``,
  ``ctm_step``, ``ctm_xtrig`` (``_m``, ``_s``), ``ctm_reset_m`` and the four ``ctm_latency``
  runs pass; ``ctm_groups_m`` failed in a random round whose configuration resumes a core
  through a channel fed by that core's own halted event (its reference applied the halt group
  twice; the one-level expansion is now stated under Halt and resume groups).
* Halt latency, comparator hit on one core to ``rc_halt_req_o`` at every core of its group,
  worst case over the trials (the tests' ``FIGURE halt_latency_<ratio>`` lines): 8.92 cycles
  of the slower clock at 450/400 MHz (``ctm_latency_450_400_m``), 7.95 with 200 MHz cores
  (``ctm_latency_200_400_m``), 6.78 with 800 MHz cores (``ctm_latency_800_400_m``), 8.89 in
  the smallest configuration (``ctm_latency_450_400_s``); target 12, bound 10 (Halt latency).
* ``make synth-unit UNIT="ctm runctl"`` (main configuration, ASAP7, before placement;
  figures after synthesis and after floorplan are equal; ``ctm`` rerun on the final frame 6
  registers):

  .. list-table::
     :header-rows: 1

     * - Unit
       - Cells
       - Area
       - Worst setup slack, slow corner
       - Worst path
     * - ``ctm`` (``idl_ctm_flat``, 4 cores, 4 taps)
       - 1595
       - 211.0 um^2
       - 424 ps at 400 MHz
       - hit input through the matrix, group and queue to ``cmd_valid_o`` (both ports with
         30 % of the period outside); register to register 1847 ps
     * - ``runctl`` (``idl_runctl``, 2 slots)
       - 434
       - 76.2 um^2
       - 1229 ps at 450 MHz
       - ``rt_itype_i`` to the step count; register to register 1796 ps

  Hold before clock-tree synthesis (ideal clocks) is met at both corners. Placement, routing
  and the whole-design synthesis with this unit were not run.

Not run: a unit testbench of the hub or of ``idl_runctl`` alone, formal proofs of the
arbitration, coverage.
