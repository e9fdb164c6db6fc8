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
* Latencies (counted, :doc:`pwr`): a core quiesce is accepted about 27 to 38 trace cycles
  after ``QREQn`` falls when the sinks drain; a request is denied at the latest
  ``PWR_TIMEOUT`` trace cycles (reset 1024) after it starts.

Reset and clocks
----------------

Assert ``rst_ni`` for at least four cycles of the slowest running clock. All clocks must run
while reset is released. Each domain leaves reset two cycles of its own clock after
``rst_ni`` rises.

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
