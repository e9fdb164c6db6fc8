# Idyll-DTS

A debug and trace subsystem IP in SystemVerilog for SoCs with up to four cores: compressed
instruction trace at up to two retirements per core per cycle, multi-resolution trace of up to
four passive AXI4 taps with outstanding trackers and performance monitors, a trigger unit, a
nine-source funnel, an on-chip SRAM sink and an AXI4 memory sink, a cross-trigger matrix with
per-core run control, and a power and clock controller with Q-Channel quiesce handshakes, with
APB4 and JTAG register access. `doc/known_issues.rst` lists the known gaps and missed targets.

```
 core i : retire slots -> idl_ite (filter, dictionary + slicing compressor, repeat folding)
                       -> idl_pktz -> idl_fifo_async ---------------------------------+
 system : AXI tap j -> idl_axi_capture -> idl_axi_tracker -> idl_bte (FC/FT/BC/BT/MT)  |
                                              |         -> idl_pktz -> idl_fifo_async -+
                                              +-> idl_pmu (windows, histograms) --+    |
          idl_trig (comparator slices in every core domain and the system domain) |    |
             <- monitor events --------------------------------------------------+    |
             -> idl_sys_src (TRIGGER, SEQ, SWSTIM, SYNC) -> idl_pktz -> idl_fifo_async-+
 trace  : idl_ts_gen --Gray--> idl_ts_sync (every source domain)                       |
          idl_funnel (ID bytes, two-level weighted round robin, sync frames, flush) <--+
             -> idl_repl -+-> idl_sink_sram (circular SRAM buffer, trigger, APB readout)
                (source   +-> idl_fifo_async -> idl_sink_mem (system: AXI4 write master ring)
                 filters) +-> idl_tport (FIFO into tp_clk, framing, DDR pins, pattern generator)
 system : APB4 -> idl_apb_slave -+-> idl_reg_arb -> idl_reg_fabric -> frames
 TCK    : JTAG -> idl_jtag_tap -> idl_dap -+          (idl_reg_bridge into trace and core domains)
 system : idl_ctm (channels, halt and resume groups) <-> idl_runctl per core (halt, resume, step)
 always-on : idl_pwr (Q-Channel per core and subsystem, root and idle clock gates, flush, wake)
```

## What works today

- `idl_dts`, the top level with its flat ports for the whole first release
  (`doc/integration.rst`).
- Instruction trace encoder `idl_ite`, one per core: two-wide (or one-wide) retirement
  ingress, branch/target filter, `DICT_ENTRIES`-entry target dictionary with pipelined match,
  FIFO replacement and forwarding, four-slice address compression, trap, privilege-change,
  periodic SYNC and OVERFLOW messages, folding of repeated sequences of up to four dictionary
  hits, idle close, flush with SYNC, overflow without ever stalling the core, clock gating
  (`doc/ite.rst`).
- Bus trace per AXI tap: capture register, outstanding tracker `idl_axi_tracker`
  (`MAX_OUTSTANDING` reads and writes, parallel ID compare with age order, write data ahead of
  its address, byte counts of narrow, WRAP and FIXED bursts, untracked and orphan marks,
  `doc/axi_tracker.rst`), and bus trace encoder `idl_bte` with the five resolution modes
  (full signal, bus state, master operation; cycle or transaction timing), differential
  coding of addresses and data, a control-tuple dictionary, mode change at a burst boundary
  with a MODE marker (forced after a programmed bound), OVERFLOW and SYNC (`doc/bte.rst`).
- Performance monitor `idl_pmu` per tap: three address windows with transfer and byte
  counts, read and write latency histograms with `HIST_BINS` programmable bounds, peak
  occupancy, cycle counter, start, stop, clear and an atomic snapshot; window-hit and latency
  events into the trigger unit (`doc/pmu.rst`).
- Trigger unit `idl_trig`: eight comparators (a core's retired pc, a tap's read or write
  address or data; mask, range and inequality modes) whose match logic sits in the source's
  clock domain, four counters, a four-state sequencer, the trigger to both sinks, the
  trigger interrupt and a TRIGGER packet (`doc/trig.rst`). System message source
  `idl_sys_src`: TRIGGER, sequencer-state, software stimulus and periodic SYNC packets
  (`doc/sys_src.rst`).
- Packetizer `idl_pktz` with the changed-bytes timestamp field, one per source; 48-bit
  timestamp generator `idl_ts_gen` with Gray-coded receivers `idl_ts_sync` in every source
  domain (`doc/pktz.rst`, `doc/timestamp.rst`); the cross-die timestamp link (leader or
  follower, `TS_LINK`, `doc/ts_link.rst`): periodic frames with a CRC on two wires, forward
  steps announced to every receiver and pauses, never a step back; tested by a two-die bench
  (`dv/tslink/tests.list`).
- Funnel `idl_funnel`: nine inputs in main (three in smallest), two-level weighted round robin
  with deficit, source-ID chunks, alignment sync frames, padding, backpressure, flush per
  source or all (`doc/funnel.rst`).
- On-chip sink `idl_sink_sram` (circular buffer, stop a count past the trigger, start on
  trigger, exact trigger position also on the wrap cycle, APB readout during capture) and,
  through the replicator `idl_repl`, the memory sink `idl_sink_mem`: AXI4 64-bit write master
  into a ring, INCR bursts of 16 beats never across 4 KiB, four outstanding, circular and
  stop-on-full modes, threshold interrupt, a short final burst with exact strobes at stop,
  SLVERR/DECERR stopping capture with the failing burst logged (`doc/sink_sram.rst`,
  `doc/sink_mem.rst`).
- Register access: APB4 slave with `PSTRB` and `PSLVERR` and the IEEE 1149.1 TAP with
  IDCODE, BYPASS and a debug-access data register, arbitrated into one register space;
  register bridges with a time-out into the trace and core domains; frame 0 ID, discovery,
  interrupts and error status (`doc/registers.rst`, `doc/jtag.rst`).
- Cross-trigger matrix `idl_ctm` (system domain) and run control `idl_runctl` (one per core,
  in its core domain): four gated channels fed by the comparators' direct hits, the trigger,
  each core's halted state, the monitors' events and software pulses, routed to per-core halt
  and resume requests, the trigger unit's inputs and an interrupt; halt and resume groups;
  four-phase halt and resume handshakes and single step counted from the retirement view; the
  single arbiter between a halt and a quiesce of the same core (`doc/ctm.rst`).
- Parallel trace port `idl_tport` (release 2, digital side): the funnel stream on 1 to
  `TP_MAX_W` pins with data on both edges of its own clock, continuous framing with unique
  sync, idle and trigger patterns or control-pin framing, stop after the trigger or with a
  flush and exact drain, bring-up patterns; the replicator's per-output source filters
  (`doc/tport.rst`), tested through a capture agent on the pins (`dv/tport/tests.list`).
- Power and clock controller `idl_pwr`: root clock gates of every domain, idle gates of the two
  sinks, a gating policy over the encoders' own gates, Q-Channel device state machines per
  core and for the subsystem on always-on clocks; a core quiesce flushes the core's encoder
  with its partial packet and a SYNC and accepts after the funnel has passed the last word,
  denies while a halt handshake is open or on a time-out, and isolates the core's inputs; the
  subsystem quiesce stops every internal clock but TCK, the timestamp included, and QACTIVE
  wakes it on TAP activity, a core's halted input, a core Q-Channel change or an APB select
  (`doc/pwr.rst`).
- Common cells and technology wrappers (`doc/common_cells.rst`), each with a bound checker;
  the clock-gate wrapper has a synthesis body with the library's integrated clock-gate cell.
- Debug authentication `idl_auth` (release 2, parameter `AUTH`): SoC invasive and
  non-invasive debug enables (no halt, resume or step with the first low; only a PROHIBITED
  packet from every source, monitors and comparators stopped with the second), and, with the
  authentication strap, a locked debug-access path (frames 0 and 11 only) opened by a
  challenge over a fresh RNG nonce and a SipHash-2-4 response under the device key, compared
  in constant time, with counted failures and a doubling lock-out (`doc/auth.rst`; tests in
  `dv/auth/tests.list` against an independent SipHash-2-4 reference, and a proof of the lock
  machine with the SipHash datapath abstracted: `doc/testplan.rst`, Debug authentication).
- Trace filtering (release 2, `doc/filter.rst`): per core four instruction address ranges
  (include or exclude), a privilege mask, start and stop points and a set of trigger
  sequencer states, in a compare stage of its own ahead of the encoder's stage 1 (the
  sequencer state crosses into each core domain through a request/acknowledge cell), with
  `TRACE_OFF` and a `SYNC_END` at an off point and a `SYNC_START` at an on point; per tap two
  address ranges on AW and AR and an `AxPROT` filter that remove a transaction with all its
  beats and its response. Reference model, checker, covergroups and tests in
  `dv/filter/tests.list`, `dv/ite/tests.list` and `dv/bte/tests.list`; the runs still failing
  are listed in `doc/known_issues.rst`.
- Not built yet (release 2): data-address trace, specified in `doc/dtrace.rst`; its ports and
  parameter are in place (`doc/known_issues.rst`).
- C register header and a small driver in `sw/` (`doc/software.rst`), compile-checked by
  `make sw-check` (not yet run against the RTL).

## Configurations

| parameter | main | smallest |
|---|---|---|
| NUM_CORES | 4 | 1 |
| RETIRE_WIDTH | 2 | 1 |
| NUM_TAPS | 4 | 1 |
| MAX_OUTSTANDING | 16 | 4 |
| DICT_ENTRIES | 16 | 4 |
| FUNNEL_W | 64 | 32 |
| SINK_BYTES | 32768 | 4096 |
| HIST_BINS | 16 | 4 |

Each set lives in `cfg/<name>.mk`; every make target takes `CONFIG=main` or `CONFIG=smallest`
(without it, lint and elab run on both).

## Build and test

The test command is:

```
make lint elab formal test coverage mutants
```

- `make lint`: Verilator `--lint-only -Wall` and slang on each configuration (waivers with
  reasons in `lint/verilator.vlt`), and Verible's format check (`lint/verible.flags`).
- `make elab`: Yosys with `read_slang` reads the whole design per configuration and fails on
  any latch outside the clock-gate wrapper, combinational loop, undriven or multiply driven net.
- `make test`: builds the RISC-V test programs and their commit logs (`make cases`), then every
  testbench in `dv/*/tests.list` with Verilator line coverage, and runs them with assertions
  on, from random initial state, on fixed seeds; each run writes its coverage data file.
  Tests listed as known issues (`xfail`) run but do not count as failures. It ends with
  `N passed, N failed`.
- `make sw-check`: compiles `sw/` with warnings as errors.
- `make formal`: SymbiYosys proofs (abc pdr, unbounded) of eight small control blocks: the
  FIFO, the skid buffer, the register arbiter, the memory sink's write master and its
  outstanding-burst count, the funnel arbiter, the pulse synchronizer and the request and
  acknowledge crossing, and of the debug authentication's lock machine (SipHash datapath
  abstracted); each property also as concurrent SVA in the bound checkers
  (`doc/formal.rst`).
- `make coverage`: line and branch coverage of the RTL per unit from the data files of
  `make test`'s runs (the suite runs once), with reasoned exclusions
  (`dv/coverage/exclusions.txt`, `dv/coverage/bin_exclusions.txt`), the covergroups' bins and
  the test plan's cover points (`doc/coverage.rst`); fails below 90 % or on a missing data
  file or report section. Figures: see Measured results.
- `make mutants`: the 30 one-line RTL faults of `dv/mutants/mutants.tsv` (deliberate test
  bugs), compiled as schemata into copies of `rtl/` under `build/mutants` and each run against
  its killing test, also unselected (`doc/testplan.rst`, Mutants).
- `make info`: information-only runs (`dv/bus/info.list`), which print figures and are not
  part of the test command.
- `make synth-unit UNIT=...` and `make synth`: OpenROAD flow synthesis on ASAP7 and timing
  before placement, per unit or of the whole design (`doc/synthesis.rst`); not part of the
  test command. One constraint file, `syn/idl_dts.sdc`, serves every flow.
- `make pnr [PNR_UNIT=...]`: the OpenROAD flow from RTL to a routed, extracted layout on
  units of the smallest configuration (by default its per-domain blocks), each checked by
  `syn/pnr_check.py`: every net routed, no router DRC violation, no negative setup or hold
  slack at the slow and fast corners (`doc/synthesis.rst`).
- `make netlist-sim`: the smallest configuration's synthesized netlist: outputs known after
  reset from X in Icarus on the ASAP7 cell models, a check of each cell type's Liberty model
  against its platform model, and the kernel test of `tb_dts` with commit-log reconstruction
  in Verilator on a flat netlist of generic gates that Yosys builds from the cells' Liberty
  functions; all three pass (`doc/synthesis.rst`, Netlist simulation).

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, gcc-riscv64-unknown-elf,
QEMU (qemu-system-misc), Python 3, and ccache (optional: the test runner compiles the
Verilator run-time library once with it). `.ci/run` installs the Debian packages and runs the
above.

CI time: `.ci/run` runs the suite once, built with line coverage, and makes the coverage
report from that run; then the mutants. On a clean clone of commit `9f67251` with an empty HOME
on the 8-core machine, loaded by layout runs, it took 80 min; its test run alone took 15,043
CPU seconds, about 125 minutes on 2 cores (`doc/known_issues.rst`, CI time: the half-hour aim
is missed). The runner prints its CPU figures on every run.

The commit logs are produced by QEMU 10 (`qemu-system-riscv64`, virt machine, one
instruction per translation block, exec and interrupt logging, instruction-count timer) and
converted by `dv/scripts/qemu2commit.py`. Spike (`--log-commits`) is not packaged in Debian
here nor served by the other registries this build uses; QEMU is the nearest packaged
simulator that logs every executed instruction and every trap. The logs are generated at
test time under `build/cases` and never committed.

## Measured results

Every figure below is printed as a `FIGURE` line by the named test of `make test`, main
configuration unless said otherwise; `doc/known_issues.rst` lists what is not measured yet
and the targets missed.

| figure | value | test |
|---|---|---|
| bits per retired instruction, all sink bytes counted (ID bytes, sync frames, SYNC packets, padding), four cores running each kernel at once | crc32 0.271, fir 0.252, matmul 0.289, sort 0.252, fsm 0.814, memcpy 0.069, loop20k 0.202; **average 0.307** (target: under 2) | `top_kernels_<kernel>_m` (the mean of the seven) |
| same, smallest configuration, one core | average 0.540 | `top_kernels_s` |
| OVERFLOW packets, four cores at two retirements per cycle on the 20,000-instruction loop kernel, two bus encoders in master-operation transaction mode (MT) on the test plan's `dma_half` load | **0** (target: 0) | `top_noovf_mt_m` |
| same with the two bus encoders in bus-state transaction mode (BT) | **0** (target: 0) | `top_noovf_bt_m` |
| memory sink: write-data beats busy under full funnel load, 40-cycle write responses, equal trace and system clocks | **99.91 %** (target: 95 %) | `top_msink_util_m` |
| funnel output, full load, random packet lengths | 0.9999 words per cycle at `FUNNEL_W` 64, 0.9996 at 32 | `funnel_tput_rand`, `funnel_small_tput_rand` |
| packetizer output | 1.000 words per cycle, 1 cycle from message to first word with both stages free | `pktz_tput_*`, `pktz_latency_*` |
| dual-clock FIFO | 1.000 words per cycle, 3 read cycles from write to read valid | `fifo_async_s*` |
| timestamp skew between a 450 MHz core domain and the 400 MHz trace domain | at most 5 ns | `ts_all_s5` |
| halt latency: comparator hit on one core to the halt request at every core of its halt group, cycles of the slower clock, 450 MHz cores and 400 MHz system | **8.92** worst (target: 12); 7.95 with 200 MHz cores, 6.78 with 800 MHz cores | `ctm_latency_450_400_m`, `ctm_latency_200_400_m`, `ctm_latency_800_400_m` |
| quiesce latency: last retirement to the core's QACCEPTn, every other core retiring at full rate, both sinks capturing, trace cycles | **missed**: **78** worst measured, bound **123** from the structure where the flushed core's FIFO does not run dry after the funnel's flush hold, 279 in every case (target: 32), the quiesced core's encoder in a chain of overflow restarts at its last retirement with the funnel saturated by the other cores; 37 in the smallest configuration, a flush that closes a 30-byte INST message with a funnel sync frame among its words | `pwr_latency_bl_m1`, `_bl_m2`, `_bl32_m` (bound: doc/pwr.rst, Targets and measured figures), `pwr_latency_s2` |
| RTL line and branch coverage of the whole tree, both configurations merged (`FIGURE` lines of `make coverage`) | **99.7 %** of lines, **97.8 %** of branches, every unit at 90 % or more (target: 90 %) | `make coverage` (data of `.ci/run` on `5949c10`) |
| trace port: beats carrying trace data while the funnel has words, at `TP_MAX_W` pins | **99.40 %** main, **99.36 %** smallest, 99.93 % control-pin framing (target: 99 %) | `tport_tput_m`, `tport_tput_s`, `tport_tput_ctl_m` |
| cross-die timestamp: follower minus leader after lock, trace cycles | at most **1** (target: 2 + the uncompensated skew, 3.08 on the test plan's link) | `tsl_lock`, `tsl_lock_slow`, `tsl_model_m` |
| mutants: one-line RTL faults drawn with `shuf`, 15 control, 15 datapath | **28 killed**, 2 waived as equivalent (at most 2 allowed), 0 survivors | `make mutants` |

Synthesis on ASAP7 before placement, slow corner (`doc/synthesis.rst`): `make synth` of the
whole main configuration on commit `ef56cbf` (the one SDC with clock uncertainty, input drive
and output load; the timestamp receiver converting in two stages) meets every clock group:
968,122 cells and 16 SRAM macros, worst setup slack +197.3 ps on the core clocks, +486.8 ps
system, +481.1 ps trace, +1,053.3 ps port clock, hold +48.7 ps with ideal clocks; the RTL
changes after it (the funnel's flush of a quiesced core's input, the 20-edge core gate return)
were not synthesized whole in main. `make synth CONFIG=smallest` on `eb56f30` (262,425 cells)
meets every clock group (core +793.1 ps); `make netlist-sim` on that netlist passes the reset check, the cell check and the kernel test
with commit-log reconstruction.
`make pnr` of the smallest configuration is not complete: routed with every check passed are
the debug-access block `idl_dbg_dom`, the trace-domain block `idl_trace_dom` (on `4c997ee`:
26,449 cells and 4 macros, WC setup +124.1 ps on `trace_clk` at worst, hold +11.1 ps BC at
worst), the power controller, cross-trigger hub and authentication units of `idl_ctrl_dom`,
the memory-sink block `idl_msink_dom` (on `eb56f30`: 32,278 cells, WC setup +541.1 ps, hold
+20.0 ps BC), and the timestamp receiver, packetizer, dual-clock FIFO and performance-monitor units; `idl_core_dom`
whole (detailed routing ended by the out-of-memory killer, twice), the trigger unit and the
other units of `idl_tap_dom` are not laid out to the end
(`doc/synthesis.rst`, Placed and routed units; `doc/known_issues.rst`).

## Layout

`rtl/` (a folder per unit, `rtl/pkg` shared package, `rtl/if` interfaces, `rtl/common` common
cells and technology wrappers, `rtl/top` the top level, its per-domain wrappers with flat
ports (doc/integration.rst, Hierarchy) and the per-source trace paths,
`rtl/idl_dts.f` file list), `dv/` (agents, model, testbenches, bound checkers in `dv/assert`,
tests, test programs in `dv/tests/cases`), `doc/` (reStructuredText specification, starting
at `doc/index.rst`), `syn/` (SDC, flow settings), `lint/`, `cfg/`, `sw/`.
