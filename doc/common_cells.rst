Common cells
============

The cells in ``rtl/common`` are the only place where the design crosses a clock or reset
domain, gates a clock or instantiates a memory. Each has a bound checker
(``dv/assert/idl_<cell>_chk.sv``, bound by module name in ``dv/assert/bind_common.sv``, so every
instance is checked in every simulation that compiles the checkers; ``dv/common/common_chk.f``
lists them). ``dv/common/tb_common_smoke.sv`` runs every cell with its checker. File list:
``rtl/common/common.f`` (it does not contain the package). Every parameter is checked at
elaboration.

Every synchronous cell uses a synchronous, active-low ``rst_ni``; ``idl_rst_sync`` is the only
cell with asynchronous-reset flops. Crossing cells assume their two resets come from one
``rst_ni`` through a per-domain ``idl_rst_sync``: the resets assert together (asynchronously;
each domain's flops see it at its next clock edge, so ``rst_ni`` must be held low for at least
three cycles of the slowest running clock) and may deassert in any order. Resetting one side of
a crossing alone, while the other side is active, is not supported.

SDC summary for an integrator (names are instance-relative; ``T_dst`` is the destination clock
period, ``T_src`` the source clock period):

- The input of the first flop of every ``idl_sync_2ff`` (``*u_sync*/meta_q*``) is an
  asynchronous crossing: ``set_max_delay -datapath_only`` of at most ``min(T_src, T_dst)`` from
  the launching register, never a plain false path on a multi-bit Gray bus.
- Gray buses (``idl_sync_gray``, the ``idl_fifo_async`` pointers): in addition, bit-to-bit
  skew below one ``T_src`` (``set_bus_skew`` or the max-delay above), so the destination never
  samples two Gray changes mixed.
- Payloads held stable by a handshake (``idl_cdc_req_ack`` request and response data, the
  ``idl_fifo_async`` storage to its read data register): ``set_max_delay -datapath_only`` of at most one
  destination period (they are stable for at least two destination cycles before sampling).
- ``idl_rst_sync``: ``rst_ni`` is a false path to the asynchronous reset pins of its flops;
  recovery/removal is checked on those flops; ``rst_no`` is an ordinary synchronous signal.
- ``idl_clk_gate``: the enable is timed as a clock-gating check against the rising edge of
  ``clk_i``; generated clock on ``clk_o`` (or the library ICG's own definition).

idl_sync_2ff
------------

Two-flop level synchronizer, ``W`` bits (default 1), each bit independent, reset value
``RESET_VAL``. Ports: ``clk_i``, ``rst_ni`` (destination domain), ``d_i[W-1:0]``, ``q_o[W-1:0]``.
Latency: 2 destination edges after ``d_i`` is sampled (2 to 3 cycles in real time). Hazards: a
multi-bit value is safe only if it changes in at most one bit between samples (Gray code) or is
held stable while sampled; otherwise bits may be seen from different values. It is the
technology wrapper for a library synchronizer cell. Checker: ``q_o`` equals ``d_i`` of two
edges earlier.

idl_sync_pulse
--------------

Toggle pulse synchronizer. Ports: ``src_clk_i``, ``src_rst_ni``, ``src_pulse_i``,
``src_busy_o``; ``dst_clk_i``, ``dst_rst_ni``, ``dst_pulse_o``. A pulse flips a source toggle;
the toggle crosses through ``idl_sync_2ff``, its change gives one registered ``dst_pulse_o``;
the destination copy crosses back, and ``src_busy_o`` is high from the cycle after the pulse
until that copy equals the source toggle. Latency: ``dst_pulse_o`` 3 destination edges after the
source toggle register changes; ``src_busy_o`` falls 2 source edges after that. The minimum
event spacing is therefore about 3 destination plus 3 source cycles. A pulse while
``src_busy_o`` is high is a protocol error: the cell ignores it (no toggle) and the checker
flags it. A pulse taken while the destination is still in reset is delivered after the
destination leaves reset.

idl_cdc_req_ack
---------------

Four-phase request/acknowledge crossing with request payload ``REQ_W`` and response payload
``RSP_W`` bits. Source ports: ``src_clk_i``, ``src_rst_ni``, ``src_req_i`` (pulse, only while
``src_busy_o`` is low), ``src_req_data_i`` (captured at ``src_req_i``), ``src_busy_o`` (from the
cycle after ``src_req_i`` until the acknowledge has returned low), ``src_rsp_o`` (pulse),
``src_rsp_data_o`` (valid at ``src_rsp_o``, held until the next response). Destination ports:
``dst_clk_i``, ``dst_rst_ni``, ``dst_req_o`` (pulse), ``dst_req_data_o`` (stable from
``dst_req_o`` until the handshake completes), ``dst_rsp_i`` (pulse, once per ``dst_req_o``, in
the same cycle or later), ``dst_rsp_data_i`` (sampled at ``dst_rsp_i``).

Sequence: request level rises; ``dst_req_o`` 2 destination edges later; ``dst_rsp_i`` raises the
acknowledge level; ``src_rsp_o`` 3 source edges later and the request level falls; the
acknowledge falls 2 destination edges after that; ``src_busy_o`` falls 2 source edges later.
Total without answer latency: about 4 destination plus 6 source cycles.

Payloads: the request payload register (source domain) is loaded only when a new transfer
starts, which needs the previous acknowledge to have returned low, and drives
``dst_req_data_o`` directly; the response payload register (destination domain) is loaded at
``dst_rsp_i`` and sampled by the source when it sees the acknowledge. Each is therefore stable
for at least two cycles of the sampling clock before it is sampled and until the other side is
done with it, so neither needs a synchronizer. SDC: ``set_max_delay -datapath_only`` of one
sampling-clock period on ``src_req_data_q`` to the destination logic and on
``dst_rsp_data_q`` to ``src_rsp_data_q``.

Destination clock stopped mid-handshake: nothing times out inside the cell; ``src_busy_o`` stays
high and ``src_rsp_o`` does not come; when the clock returns the handshake completes normally.
A timeout belongs to the user (``idl_reg_bridge``), which must not start another transfer while
``src_busy_o`` is high. Checker: request only while not busy, response only while busy, request
drops only after the acknowledge, acknowledge drops only after the request, ``dst_rsp_i`` only
for a delivered request, ``dst_req_data_o`` stable while pending, ``src_rsp_data_o`` changes
only at ``src_rsp_o``.

idl_sync_gray
-------------

Gray-code synchronizer for a counter, ``W`` bits (default 8). Ports: ``src_clk_i``,
``src_rst_ni``, ``src_bin_i``; ``dst_clk_i``, ``dst_rst_ni``, ``dst_bin_o``. Binary to Gray in a
source register, ``idl_sync_2ff``, then Gray to binary (XOR prefix, each bit its own reduction
so synthesis builds balanced trees) into a destination register, in one stage at every width
(2 to 64). ``idl_ts_sync`` converts the 48-bit timestamp in two register stages instead, so it
takes 4 destination edges where this cell takes 3 (:doc:`timestamp`, Receiver): in the whole
main configuration its conversion in one stage missed the 2.22 ns core clock. ``make
synth-unit UNIT="ts_sync sync_gray"`` (ASAP7, slow corner, destination on the 2220 ps core
clock, before placement), run while ``idl_ts_sync`` still converted in one stage, put the
48-bit conversion of each at about 550 ps: register to register +1672.7 ps in ``idl_ts_sync``
(413 cells) and +1689.8 ps in ``idl_sync_gray`` at ``W`` 48 (575 cells). This cell has not been
synthesized at 48 bits inside the whole design; its instances there are narrower (trigger hit
counts, 4 bits; power-controller accept and deny counts, 8 bits).
Latency: 1 source cycle, then 3 destination edges. Constraint: ``src_bin_i`` changes by at most one (up or down, with wrap)
per source cycle, and is 0 when the source leaves reset while the destination is running
(otherwise the first Gray change is multi-bit). The destination value is always one the counter
held, lagging by the latency. SDC: max-delay and bus skew on the Gray bus as above.

idl_fifo_async
--------------

Dual-clock FIFO, ``W`` bits (default 8), ``DEPTH`` words (default 16; a power of two, at least
4). Write ports: ``wr_clk_i``, ``wr_rst_ni``, ``wr_valid_i``, ``wr_ready_o``, ``wr_data_i``,
``wr_count_o[$clog2(DEPTH):0]``. Read ports: ``rd_clk_i``, ``rd_rst_ni``, ``rd_valid_o``,
``rd_ready_i``, ``rd_data_o`` (first word fall through, registered), ``rd_count_o[$clog2(DEPTH):0]``.
Storage is flops written in the write domain. Each side keeps a binary pointer of
``$clog2(DEPTH)+1`` bits and a registered Gray copy; each Gray copy crosses through
``idl_sync_2ff`` and is converted back to binary on the other side. ``wr_ready_o``,
``wr_count_o``, ``rd_valid_o`` and ``rd_count_o`` are registers computed from the local pointer
and the synchronized remote pointer, so there is no combinational path between the domains.
``rd_data_o`` is a register too: in every cycle in which a word is known written at the next
read pointer it loads that word, taken from two storage multiplexers selected by registered
pointers (the word at the read pointer and the one after it) through a 2:1 select on the pop,
so the read side's consumer sees a flop and ``rd_ready_i`` meets only that 2:1 select. The
latency is unchanged and a word can be taken every cycle.
``wr_count_o`` is never below the true fill (the read pointer it sees is old); ``rd_count_o`` is
never above it. Latency: a word written at a write edge is offered 3 read edges later (plus the
phase); a freed place is seen by the writer 3 write edges after the read. Full throughput needs
``DEPTH`` above the round trip (about 8 cycles at equal clocks; the default 16 keeps up).

Reset: all pointers, synchronizers, ``wr_ready_o`` and ``rd_valid_o`` reset to 0. A side's
pointers reset only at edges of its own clock, so a side whose clock has not run since power-up
holds power-up values in its pointers, also while its reset is asserted. Each side's reset
(the ``idl_rst_sync`` register of its domain) therefore crosses to the other side through an
``idl_sync_2ff`` (reset value 0, "in reset"), and a side takes the other's pointer as 0 until it
sees the other out of reset (2 to 3 of its own edges after the release). The released side's
pointer is 0 from its first edge in reset, at least one of its cycles before the release, so
when the release has crossed the pointer's synchronizer already holds its true value. So a side
that leaves reset first, or whose other side's clock never runs (a trace port whose
``tp_clk_i`` is tied low), sees an empty FIFO: a writer may fill it before the reader leaves
reset (the reader then finds the words; with a reader that never runs, the count reaches
``DEPTH`` only with ``DEPTH`` words written), and a reader that leaves first just sees it
empty. A side in reset never moves a word. Resetting one side alone is not supported. SDC:
Gray pointer max-delay and skew; storage to the read data register max-delay of one read
period (a word is written at least two read cycles before its pointer is seen). Checker: ready and counts in
range, valid held with stable data, each Gray pointer changes in at most one bit per cycle, and,
from words counted on each side (a simulation-only comparison across the domains; a side in
reset counts as having moved no word, since its counter may not have reset), never more than
``DEPTH`` words held, no word read that was not written, ``wr_count_o`` never below and
``rd_count_o`` never above the words held.

idl_fifo_sync
-------------

Single-clock FIFO, ``W`` bits (default 8), ``DEPTH`` words (default 4, at least 2, any value).
Ports: ``clk_i``, ``rst_ni``, ``in_valid_i``, ``in_ready_o``, ``in_data_i``, ``out_valid_o``,
``out_ready_i``, ``out_data_o``, ``count_o[$clog2(DEPTH+1)-1:0]``. First word fall through,
indices wrap by compare. ``in_ready_o`` and ``out_valid_o`` are decoded from the count register,
so neither side sees the other combinationally; when full, ``in_ready_o`` is low even if a word
leaves in the same cycle (full throughput needs ``DEPTH`` of at least 2 in a pipeline). Latency
1 cycle. Checker: count equals words moved and stays within ``DEPTH``, ready/valid match the
count, input and output valid held with stable data until taken.

idl_skid
--------

Two-entry skid buffer, ``W`` bits (default 8). Ports: ``clk_i``, ``rst_ni``, ``in_valid_i``,
``in_ready_o`` (a register: not skid-full), ``in_data_i``, ``out_valid_o``, ``out_ready_i``,
``out_data_o`` (registers). Full throughput with ``out_ready_i`` high; latency 1 cycle. A word
taken while the output is held goes to the skid register and ``in_ready_o`` falls next cycle.
Checker: valid held with stable data on both sides, at most two words held, ``in_ready_o`` low
only with two words held.

idl_rst_sync
------------

Reset synchronizer. Ports: ``clk_i``, ``rst_ni`` (asynchronous), ``test_mode_i``, ``rst_no``.
Asynchronous assertion, deassertion after ``STAGES`` (default 2) clock edges with ``rst_ni``
high; ``test_mode_i`` passes ``rst_ni`` through so a tester controls reset directly. The only
asynchronous-reset flops of the design: reset must reach a domain whose clock is stopped or not
yet running. Checker (outside test mode): ``rst_no`` low at every edge where ``rst_ni`` is low,
rises only after two edges with ``rst_ni`` high; in test mode equal to ``rst_ni``.

idl_clk_gate
------------

Clock gate and technology wrapper (the one place to put the library ICG cell). Ports:
``clk_i``, ``en_i``, ``scan_en_i``, ``clk_o``. A latch transparent while ``clk_i`` is low holds
``en_i | scan_en_i``; ``clk_o = clk_i & latch``. The one intended latch of the design. No reset
(no state beyond the latch). ``en_i`` must meet setup to the rising edge of ``clk_i``.
Checker: the latch equals the enable at each rising edge; ``clk_o`` is never high while
``clk_i`` is low.

idl_sram_sp
-----------

Single-port synchronous SRAM, ``W`` bits (default 32), ``DEPTH`` words (default 1024), no write
mask (the ASAP7 macros have none). Ports: ``clk_i``, ``req_i``, ``we_i``,
``addr_i[$clog2(DEPTH)-1:0]``, ``wdata_i``, ``rdata_o``. ``rdata_o`` is valid the cycle after a
read request and held until the next read; writes do not change it. Behavioural model; a read
of a never-written word is X in four-state simulation and random in Verilator, and the design
must not depend on it. Synthesis maps arrays over 4,096 bits to the PDK macro. No reset
(datapath). Checker: ``rdata_o`` changes only after a read; address in range.

idl_rf_1r1w
-----------

Register file with one write port (``wr_clk_i``, ``wr_en_i``, ``wr_addr_i``, ``wr_data_i``) and
one read port (``rd_clk_i``, ``rd_en_i``, ``rd_addr_i``, ``rd_data_o``, registered, valid one
read cycle after ``rd_en_i``), ``W`` bits (default 8), ``DEPTH`` words (default 16). The clocks
may be asynchronous: the user must not read a word while it is being written (a FIFO's pointers
guarantee that). Behavioural model for the PDK's 1R1W macro. No reset (datapath). Checker:
``rd_data_o`` changes only after a read; addresses in range.

What was run
------------

``verilator --lint-only -Wall`` and ``slang`` on each cell (defaults and the corner parameter values
``idl_sync_gray`` W 2/17/48 (then with a two-stage conversion above 16 bits), ``idl_fifo_sync`` DEPTH 2/3, ``idl_fifo_async`` DEPTH 4, and
``idl_fifo_async`` DEPTH 6 to see the elaboration check fire); Yosys ``read_slang``, ``proc``,
``check -assert`` on each cell, with the latch only in ``idl_clk_gate``; the smoke test
``tb_common_smoke`` with its checkers on seeds 1 to 30, and seven one-line faults in copies of the
cells, six of which the smoke test or a checker caught (the seventh, letting ``idl_sync_pulse``
toggle on a pulse while busy, only differs under illegal input, which the checker flags). The smoke
test is not a thorough unit test: ``idl_fifo_async`` gets its own testbench in ``dv/fifo``.
``idl_fifo_sync``, ``idl_skid``, ``idl_sync_pulse`` and ``idl_cdc_req_ack`` are proved by
``make formal`` (:doc:`formal`); ``idl_fifo_async`` and ``idl_sync_gray`` are not.

``idl_fifo_async`` was synthesized on ASAP7 by ``make synth-unit`` (``UNIT="fifo_async
fifo_funnel"``; :doc:`synthesis`, per-unit synthesis and timing) with the word width and depth of
the packetizer FIFO (70 bits and 16 words in the main configuration), write side at 2220 ps,
read side at 2500 ps, and a datapath-only bound of 2220 ps on the crossings. Alone it meets
with more than 1 ns of slack on every path before placement; the storage multiplexer to
``rd_data_o`` takes 530 ps at the slow corner. The ``fifo_funnel`` run times the read side as
assembled, one FIFO per funnel input with ``rd_data_o`` and ``rd_ready_i`` on the funnel
(:doc:`synthesis` gives the figures).
