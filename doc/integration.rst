Integration
===========

This page is for the SoC integrator: the ports of ``idl_dts``, their clock domains, reset and
DFT behaviour, and what the integrator connects.

Parameters
----------

``NUM_CORES``, ``RETIRE_WIDTH``, ``NUM_TAPS``, ``MAX_OUTSTANDING``, ``DICT_ENTRIES``,
``FUNNEL_W``, ``SINK_BYTES``, ``HIST_BINS`` as in :doc:`architecture` (``cfg/main.mk`` and
``cfg/smallest.mk`` hold the shipped sets). Below, ``NC = NUM_CORES``, ``RW = RETIRE_WIDTH``,
``NT = NUM_TAPS``. Per-core and per-tap ports are packed arrays with the core or tap index
outermost.

Release-2 parameters, checked at elaboration. ``DTRACE`` has no effect on the design
(data-address trace is not built, :doc:`known_issues`):

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - main
     - smallest
     - Function
   * - ``TP_MAX_W``
     - 4, 8, 16
     - 16
     - 4
     - data pins of the parallel trace port
   * - ``DTRACE``
     - 0, 1
     - 1
     - 0
     - data-address trace (``rt_mem_*_i`` ignored when 0)
   * - ``TS_LINK``
     - 0, 1
     - 1
     - 1
     - cross-die timestamp link
   * - ``AUTH``
     - 0, 1
     - 1
     - 1
     - authenticated debug unlock (:doc:`auth`); 0: no unit, the enables taken as 1 and the
       strap as 0, ``rng_ready_o`` 0

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Function
   * - ``core_clk_i``
     - in
     - NC
     - \-
     - core clock of each core (450 MHz)
   * - ``sys_clk_i``
     - in
     - 1
     - \-
     - system bus clock (400 MHz)
   * - ``trace_clk_i``
     - in
     - 1
     - \-
     - trace clock (400 MHz)
   * - ``rst_ni``
     - in
     - 1
     - async
     - reset, active low, asynchronous assertion; synchronized per domain inside
   * - ``dft_scan_en_i``
     - in
     - 1
     - \-
     - forces every clock gate open
   * - ``dft_test_mode_i``
     - in
     - 1
     - \-
     - bypasses the reset synchronizers
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - system
     - APB4 slave control
   * - ``apb_paddr_i``
     - in
     - 17
     - system
     - byte address in the 128 KiB register space
   * - ``apb_pwdata_i``, ``apb_pstrb_i``, ``apb_pprot_i``
     - in
     - 32, 4, 3
     - system
     - write data, byte strobes, protection (PPROT is not checked)
   * - ``apb_prdata_o``, ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 32, 1, 1
     - system
     - read data, ready, error response
   * - ``jtag_tck_i``, ``jtag_tms_i``, ``jtag_tdi_i``, ``jtag_trst_ni``
     - in
     - 1 each
     - JTAG
     - IEEE 1149.1 test access port: TCK (up to 50 MHz), TMS and TDI (sampled on the rising
       edge), TRST* (asynchronous, active low; see JTAG below)
   * - ``jtag_tdo_o``, ``jtag_tdo_oe_o``
     - out
     - 1 each
     - JTAG
     - test data out and its output enable, both registers on the falling edge of TCK;
       enable high only in Shift-DR and Shift-IR
   * - ``rt_valid_i``
     - in
     - NC x RW
     - core i
     - retirement slot valid
   * - ``rt_pc_i``
     - in
     - NC x RW x 64
     - core i
     - retired pc, or epc of a trap slot
   * - ``rt_itype_i``
     - in
     - NC x RW x 3
     - core i
     - instruction type (:doc:`stream`)
   * - ``rt_priv_i``
     - in
     - NC x RW x 2
     - core i
     - privilege level of the slot
   * - ``rt_cause_i``
     - in
     - NC x RW x 8
     - core i
     - trap cause of a trap slot
   * - ``rc_halt_req_o``
     - out
     - NC
     - core i
     - halt request, held until ``rc_halted_i``
   * - ``rc_halted_i``
     - in
     - NC
     - core i
     - core is halted
   * - ``rc_resume_req_o``
     - out
     - NC
     - core i
     - resume request, held until ``rc_running_i``
   * - ``rc_running_i``
     - in
     - NC
     - core i
     - core is running
   * - ``rc_step_o``
     - out
     - NC
     - core i
     - with a resume request: execute one instruction, then halt
   * - ``core_qreq_ni``
     - in
     - NC
     - async
     - Q-Channel quiesce request of core domain i (active low)
   * - ``core_qaccept_no``, ``core_qdeny_o``, ``core_qactive_o``
     - out
     - NC each
     - trace
     - Q-Channel accept (active low) and deny: registers of ``trace_clk_i``; active:
       combinational (Q-Channel and clock control below)
   * - ``sys_qreq_ni``
     - in
     - 1
     - async
     - Q-Channel quiesce request of the whole subsystem
   * - ``sys_qaccept_no``, ``sys_qdeny_o``, ``sys_qactive_o``
     - out
     - 1 each
     - trace
     - subsystem Q-Channel accept and deny (registers of ``trace_clk_i``), active
       (combinational)
   * - ``tap_aw*_i``
     - in
     - NT x
     - system
     - passive AXI4 tap, write address channel: ``valid``, ``ready``, ``id`` (8), ``addr``
       (40), ``len`` (8), ``size`` (3), ``burst`` (2), ``lock``, ``cache`` (4), ``prot`` (3),
       ``qos`` (4)
   * - ``tap_w*_i``
     - in
     - NT x
     - system
     - write data channel: ``valid``, ``ready``, ``data`` (64), ``strb`` (8), ``last``
   * - ``tap_b*_i``
     - in
     - NT x
     - system
     - write response channel: ``valid``, ``ready``, ``id``, ``resp`` (2)
   * - ``tap_ar*_i``
     - in
     - NT x
     - system
     - read address channel, fields as the write address channel
   * - ``tap_r*_i``
     - in
     - NT x
     - system
     - read data channel: ``valid``, ``ready``, ``id``, ``data`` (64), ``resp``, ``last``
   * - ``m_axi_*``
     - in/out
     - 
     - system
     - AXI4 master of the memory sink, all five channels with the tap's fields
       (``m_axi_awvalid_o``, ``m_axi_awready_i``, ...); reads are never issued (see
       Memory-sink AXI master below)
   * - ``irq_trigger_o``, ``irq_sink_o``, ``irq_error_o``
     - out
     - 1 each
     - system
     - level interrupts: trigger, sink threshold, error

Port names of the tap follow the pattern ``tap_<channel><field>_i`` (``tap_awaddr_i``,
``tap_rlast_i``); those of the master ``m_axi_<channel><field>_o`` for outputs and ``_i`` for
inputs.

Release-2 ports
---------------

Added for the second release; no port of the first release changes meaning. The trace port's
outputs are 0 while the port is disabled (its registers at reset, :doc:`tport`); the
authentication ports are built (:doc:`auth`); the ports of units not yet built are constant
0 or ignored (:doc:`known_issues`); the cross-die timestamp link is built (:doc:`ts_link`):
its outputs are 0 unless the die is programmed leader, and its inputs are used only when it
is programmed follower. Tie them as the release-1 behaviour expects:
``tp_clk_i`` running or held, ``rt_mem_*_i`` 0, ``ts_link_*_i`` 0 on a die that is never a follower, ``auth_dbgen_i`` and
``auth_niden_i`` 1, ``auth_required_i`` 0, ``rng_valid_i`` 0 (``tb_dts`` does so).
``auth_key_i`` must be stable from before ``rst_ni`` is released (it is read without a
synchronizer, :doc:`auth`, Ports).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Function
   * - ``tp_clk_i``
     - in
     - 1
     - \-
     - trace port clock (TRACECLKIN, 200 MHz), asynchronous to every other clock
   * - ``tp_data_rise_o``, ``tp_data_fall_o``
     - out
     - TP_MAX_W each
     - tp_clk
     - trace port data for the rising and the falling edge of the pad's DDR cell
   * - ``tp_ctl_rise_o``, ``tp_ctl_fall_o``
     - out
     - 1 each
     - tp_clk
     - trace port control pin, rising and falling edge
   * - ``tp_clk_en_o``
     - out
     - 1
     - tp_clk
     - enable of the pad's forwarded trace clock
   * - ``rt_mem_valid_i``, ``rt_mem_store_i``
     - in
     - NC x RW each
     - core i
     - retirement slot is a load or store; store (1) or load (0)
   * - ``rt_mem_size_i``
     - in
     - NC x RW x 2
     - core i
     - log2 of the access size in bytes
   * - ``rt_mem_addr_i``
     - in
     - NC x RW x 64
     - core i
     - virtual data address of the access
   * - ``ts_link_strobe_o``, ``ts_link_data_o``
     - out
     - 1 each
     - trace
     - cross-die timestamp link, leader side
   * - ``ts_link_strobe_i``, ``ts_link_data_i``
     - in
     - 1 each
     - async
     - cross-die timestamp link, follower side
   * - ``auth_dbgen_i``, ``auth_niden_i``, ``auth_required_i``
     - in
     - 1 each
     - async
     - SoC authentication levels: invasive debug enable, non-invasive debug enable,
       authentication-required strap
   * - ``auth_key_i``
     - in
     - 128
     - async
     - device key of the debug unlock (``AUTH_KEY_W``), static
   * - ``rng_valid_i``, ``rng_ready_o``, ``rng_data_i``
     - in, out, in
     - 1, 1, 64
     - system
     - random-number port (valid/ready, ``AUTH_NONCE_W`` bits)

Hierarchy
---------

``idl_dts`` is wiring only: it instantiates one wrapper per clock domain, each with flat ports
(no interface on its boundary), so that each is a unit the layout flow (read_slang front end)
takes as its own top. A register frame that crosses a wrapper boundary is a set of flat
``req``, ``we``, ``addr``, ``wdata``, ``wstrb``, ``ack``, ``rdata``, ``err`` ports (host side
where the register fabric is, device side where the unit is); inside a wrapper it is an
``idl_reg_if`` again. The pins reach the wrapper that uses them unchanged, by implicit named
connection (``.*``, same name); every net between wrappers and every indexed pin is connected
explicitly. Every domain's reset synchronizer sits in the wrapper of that domain and runs on
the domain's input clock; its output goes to the crossing cells in the other wrappers.

.. list-table::
   :header-rows: 1

   * - Instance (below ``idl_dts``)
     - Module
     - Holds
     - Clocks
   * - ``g_core[i].u_core_dom``
     - ``idl_core_dom``
     - reset synchronizer of core *i*; ``idl_core_trace`` (timestamp receiver, instruction
       encoder, source link with its dual-clock FIFO); ``idl_runctl``; the ``rt_mem_*_i``
       inputs (collected)
     - ``core_gclk[i]`` (``core_clk_i[i]`` for the reset synchronizer), ``trace_gclk``
       (FIFO read side), ``sys_gclk`` (run control's system side)
   * - ``u_sys_dom``
     - ``idl_sys_dom``
     - system reset synchronizer and the four wrappers below
     - as below
   * - ``u_sys_dom.g_tap[j].u_tap_dom``
     - ``idl_tap_dom``
     - ``idl_tap_trace`` of tap *j* (capture, tracker, bus encoder, performance monitor,
       source link)
     - ``sys_gclk``, ``trace_gclk`` (FIFO read side)
   * - ``u_sys_dom.u_ctrl_dom``
     - ``idl_ctrl_dom``
     - ``idl_reg_top`` (APB slave, arbiter, fabric, frame 0, the bridges), ``idl_trig``,
       ``idl_ctm``, ``idl_pwr``, ``idl_sys_trace``, ``idl_auth`` (frame 11, with the
       system-domain synchronizer of the authentication levels), the system-domain timestamp
       receiver, the tie-offs of system frames of units not built
     - ``sys_gclk``; the input clocks (``idl_pwr``'s always-on parts); ``core_gclk[i]`` and
       ``trace_gclk`` (bridges' device sides, the trigger's core slices and sink trigger)
   * - ``u_sys_dom.u_msink_dom``
     - ``idl_msink_dom``
     - ``idl_sink_mem`` (frame 4, AXI4 write master)
     - ``msink_gclk`` (idle gate of ``sys_gclk``)
   * - ``u_sys_dom.u_dbg_dom``
     - ``idl_dbg_dom``
     - the two TCK reset synchronizers, ``idl_dap`` (TAP, debug-access port, with the
       authentication check on the level from ``idl_auth``), ``idl_dap_regs`` (frame 9)
     - ``jtag_tck_i``, ``sys_gclk``
   * - ``u_trace_dom``
     - ``idl_trace_dom``
     - trace and ``tp_clk`` reset synchronizers, ``idl_ts_gen``, ``idl_funnel``, ``idl_repl``,
       ``idl_sink_sram``, the memory sink's dual-clock FIFO and the crossings of its capture
       level and stop pulse, the trace port ``idl_tport``, the timestamp link (inside
       ``idl_ts_gen``) and the register that finds the wake
     - ``trace_gclk``, ``sink_gclk``, ``sys_gclk`` (FIFO read side), ``tp_rgclk`` and
       ``tp_gclk`` (port domain), ``trace_clk_i`` (reset synchronizers, wake register) and
       ``tp_clk_i`` (reset synchronizer)

``idl_sys_dom`` groups the system-domain wrappers so that ``idl_dts`` stays a short list of
domains; its four children are the layout units of the system domain.

Units that stay whole across domains, and why:

* ``idl_pwr`` (in ``idl_ctrl_dom``) holds the root clock gate of every domain
  (``core_gclk[i]``, ``sys_gclk``, ``trace_gclk``) and the sinks' idle gates, and its
  always-on parts run on the input clocks: the gates and the Q-Channel state machines decide
  together, so the controller is one unit, and the gated clocks leave ``idl_ctrl_dom`` to
  feed every other wrapper.
* ``idl_trig`` (in ``idl_ctrl_dom``) keeps its comparator slices of every core inside it, on
  that core's ``core_gclk[i]``: every slice compares against ``CMP_CTRL.MODE``, ``CMP_A`` and
  ``CMP_B`` of frame 5, system-domain registers read as a quasi-static crossing under the
  trigger's lock rule, and its enable, status and hits cross through ``idl_sync_2ff`` inside
  the unit (:doc:`trig`, Configuration crossing). Moving the slices into ``idl_core_dom``
  would carry those registers of all eight comparators across a wrapper boundary and split
  the unit whose crossings are checked as one; its behaviour is kept as it is. In layout the
  core slices are placed with the control plane, not with their core's wrapper.
* ``idl_reg_top`` (in ``idl_ctrl_dom``) keeps the register bridges of the trace frames and
  of every core's frame whole (system and destination side of each ``idl_reg_bridge``); the
  device side leaves the wrapper flat.
* The crossing cells of a source (``idl_src_link``: packetizer, dual-clock FIFO, flush
  crossings; ``idl_runctl``) sit in the source's wrapper, with their read or system side on
  the trace or system clock.

Memory-sink AXI master
----------------------

``m_axi_*`` is the AXI4 write master of the memory sink (:doc:`sink_mem`), in the system
domain. What the interconnect and the memory behind it must accept:

* Writes only: ``m_axi_arvalid_o`` is 0 and every AR field 0; ``m_axi_rready_o`` is 1 and the
  read data channel is not observed.
* ``AWID`` is fixed: 0 at the top level (parameter ``AXI_ID`` of ``idl_sink_mem``, not a
  register). The master relies on in-order write responses for that ID, as AXI4 requires.
* Bursts: INCR (``AWBURST`` 01), 8-byte beats (``AWSIZE`` 3), ``AWLEN`` 0 to 15, ``AWLOCK`` 0.
  Every burst lies inside one 128-byte-aligned block of the ring, so it never crosses a 4 KiB
  boundary; all bursts but the last of a capture are 16 beats at a 128-byte-aligned address.
  ``WSTRB`` is 0xFF on every beat, except 0x0F on the last beat of a final burst in a
  configuration with ``FUNNEL_W`` 32.
* ``AWCACHE``, ``AWPROT`` and ``AWQOS`` come from the memory sink's ``MSINK_AXI`` register
  (reset: 0011 normal non-cacheable bufferable, 010 unprivileged non-secure data, QoS 0).
* At most four bursts are outstanding. The address of a burst is issued only when all its data
  is buffered; ``WVALID`` may rise before ``AWREADY`` (write data ahead of its address, as
  AXI4 allows) and the beats of one burst follow on consecutive cycles while ``WREADY`` is
  high. ``m_axi_bready_o`` is always 1.
* The ring (``MSINK_BASE``, ``MSINK_SIZE``) must be a multiple of 128 bytes in base, a power of
  two from 4 KiB to 2 GiB in size, and end at or below address 2^40; a misconfigured ring does
  not start. A SLVERR or DECERR response stops capture after the bursts already issued
  complete and raises ``ERR_STATUS[1]`` in frame 0.
* ``AWVALID`` and ``WVALID`` are low from the first system clock edge of a reset on (the
  registers behind them reset synchronously).

Run control
-----------

``rc_*`` connect each core's debug run-control interface, in that core's clock domain
(``core_clk_i[i]``); the subsystem drives its outputs from registers and samples
``rc_halted_i`` and ``rc_running_i`` at ``core_clk_i[i]`` (input and output delays as for the
retirement ports). What the core must do (:doc:`ctm`, Run control of one core):

* ``rc_halted_i`` and ``rc_running_i`` are never both high; both low is allowed (reset or
  changing state).
* Halt: when ``rc_halt_req_o`` is high, halt and raise ``rc_halted_i``; the request falls in
  the cycle after the first cycle with ``rc_halted_i`` high. Keep ``rc_halted_i`` high until a
  resume request.
* Resume: ``rc_resume_req_o`` rises only while ``rc_halted_i`` is high; leave the halt, lower
  ``rc_halted_i`` and raise ``rc_running_i``; the request falls in the cycle after the first
  cycle with ``rc_running_i`` high.
* Step: ``rc_step_o`` is high exactly while ``rc_resume_req_o`` is high for a single step:
  execute one instruction and halt. The subsystem also requests the halt itself after it sees
  one retirement on ``rt_valid_i``, so a core that ignores ``rc_step_o`` stops within its halt
  latency after one instruction.
* The retirement ports must show every retired instruction of the core (the step count and
  the comparators use them).
* A comparator hit on one core raises ``rc_halt_req_o`` at every core of its halt group within
  10 cycles of the slower of the core and system clocks after the slot is at the retirement
  pins, 12 with late-resolving synchronizers (:doc:`ctm`, Halt latency).

Q-Channel and clock control
---------------------------

The block has one Q-Channel per core domain and one for the whole subsystem (:doc:`pwr`). What
the SoC's power and clock controller must do:

* ``core_qreq_ni`` and ``sys_qreq_ni`` are asynchronous (two flops on ``trace_clk_i`` inside).
  Follow the Q-Channel rules of the low-power interface specification: hold ``QREQn`` low
  until ``QACCEPTn`` falls or ``QDENY`` rises, and high until ``QACCEPTn`` rises or ``QDENY``
  falls. ``QACCEPTn`` and ``QDENY`` are registers of ``trace_clk_i``; synchronize them.
* Keep ``trace_clk_i``, ``sys_clk_i`` and the clock of every core domain that is not quiesced
  running from a ``QREQn`` change until the block has answered (a core channel also needs
  its own core clock). After an accept, any input clock that the channel covers may be
  stopped (a core's clock after its core accept; every input clock after the subsystem
  accept, TCK excepted); restart it before raising ``QREQn``.
* Lower a core's ``QREQn`` only once the core retires nothing more, and let it retire again
  only after its ``QACCEPTn`` has risen: instructions retired in between are not traced (the
  trace closes with ``SYNC_END`` at the quiesce and restarts with ``SYNC_START``, never with a
  wrong record). While its channel is quiesced the core's retirement outputs are isolated
  inside the block and its run-control outputs are sampled by clock-gated logic only, so the
  core may be powered off then.
* ``QACTIVE`` is combinational from wake sources (TAP activity, a core's halted input or
  Q-Channel request changing, ``apb_psel_i``, and per core the run-control hub's halt for a
  quiesced core) and from registered busy hints; it needs no clock. Synchronize it; a short
  pulse while the block runs has no meaning. Raise ``QREQn`` when it rises while the channel
  is quiesced.
* An APB access while the subsystem is stopped waits with ``PREADY`` low until the subsystem
  has left the stop; the APB master must keep its select (as APB4 requires).
* Latencies (:doc:`pwr`, Targets and measured figures): a core quiesce is accepted 24 to 30
  trace cycles after the last retirement in main when the sinks drain and the core's encoder
  holds no backlog (``pwr_latency_m1`` to ``_m4``), and at most 123 when it still drains
  records or overflow restarts (the bound from the structure where its FIFO does not run dry
  after the funnel's flush hold, 279 in every case; 78 measured with the funnel
  saturated, ``pwr_latency_bl_m1``, ``_bl_m2``, ``_bl32_m``); 25 to 37 in the smallest
  configuration (``pwr_latency_s2``); a request is denied at the latest
  ``PWR_TIMEOUT`` trace cycles (reset 1024) after it starts.

Reset and clocks
----------------

Assert ``rst_ni`` for at least four cycles of the slowest running clock. All clocks must run
while reset is released. Each domain leaves reset two cycles of its own clock after
``rst_ni`` rises; ``tp_clk_i`` has its own reset synchronizer (in ``idl_trace_dom``), like
every other clock.

JTAG
----

The TAP (:doc:`jtag`) is a debug-access TAP without boundary scan: on a chip with
boundary-scan pins it sits behind the chip-level TAP or a JTAG router; alone, it can drive
dedicated debug pins.

* ``jtag_trst_ni`` must be low at power-up: connect the AND of the board's TRST* and the
  power-on reset. Its deassertion is synchronized to TCK inside (two rising edges). If the
  board has no TRST*, connect the power-on reset alone.
* TMS and TDI need the pull-ups the standard asks for in the pad ring; the block has none.
* ``jtag_tdo_o`` drives the pad's data and ``jtag_tdo_oe_o`` its output enable (high-Z
  otherwise).
* Timing at the pins (``syn/idl_dts.sdc``): TCK period 20 ns or more; TMS and TDI are
  captured by the rising edge; TDO is launched by the falling edge, leaving the debugger half
  a period, less pad and board delays, to sample it on the next rising edge.
* TCK is asynchronous to every other clock; it may stop at any time (the system side then
  keeps any access it holds until TCK returns) and it may run while the rest of the block is
  idle or in reset.
* ``JTAG_IDCODE`` (parameter of ``idl_dts``): set the manufacturer field [11:1] to the
  company's JEDEC identity and the part number and version as the chip needs; bit 0 must
  stay 1.

Trace port
----------

The parallel trace port (:doc:`tport`) has its own clock ``tp_clk_i`` (TRACECLKIN, 200 MHz
target, asynchronous to every other clock) and drives, per ``tp_clk_i`` cycle,
``tp_data_rise_o[TP_MAX_W-1:0]`` and ``tp_ctl_rise_o`` for the first half of the cycle,
``tp_data_fall_o`` and ``tp_ctl_fall_o`` for the second, and ``tp_clk_en_o`` (the forwarded
clock pulses in this cycle). ``TP_MAX_W`` (parameter of ``idl_dts``: 4, 8 or 16; 16 in the main
configuration, 4 in the smallest) is the number of data pins built.

* Connect each pin pair to a double-data-rate output cell clocked by ``tp_clk_i`` (rise data
  while the clock is high, fall data while it is low) and forward the clock through a DDR
  cell gated by ``tp_clk_en_o``; the cells, their phase shift for the capture device and the
  pads are the SoC's.
* Every output is a register of the port clock, forced to 0 while the port's reset is
  asserted, so the pins are 0 from reset even before ``tp_clk_i`` runs. While the port is
  disabled every output is 0.
* A SoC without a trace port ties ``tp_clk_i`` low and leaves the outputs open; frame 10 then
  still answers (it sits in the trace domain), the port never runs, and nothing else waits for
  it.
* SDC: ``tp_clk_i`` is its own asynchronous clock group; its crossings follow the common-cell
  rules (:doc:`common_cells`, SDC summary). The root gate and the idle gate of the port clock
  are in ``idl_pwr`` (:doc:`pwr`, Clock-gate map).
