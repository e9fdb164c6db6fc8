# Idyll-DTS

A debug and trace subsystem IP in SystemVerilog for SoCs with up to four cores: compressed
instruction trace at up to two retirements per core per cycle, a funnel, and an on-chip SRAM
trace sink, with APB4 register access. Bus trace, performance monitors, triggers,
cross-triggering and run control, the memory sink, power control and JTAG are specified and
have their ports on the top level, but are not built yet (`doc/known_issues.rst` lists each).

```
 core i : retire slots -> idl_ite (filter, dictionary + slicing compressor, encoder)
                       -> idl_pktz -> idl_fifo_async ---------------------------+
 trace  : idl_ts_gen --Gray--> idl_ts_sync (every source domain)                |
          idl_funnel (ID bytes, weighted round robin, sync frames, flush) <-----+
             -> idl_sink_sram (circular SRAM buffer, trigger, APB readout)
 system : APB4 -> idl_apb_slave -> idl_reg_arb -> idl_reg_fabric -> frames
                                                  (idl_reg_bridge into trace and core domains)
```

## What works today

- `idl_dts`, the top level with its final flat ports for the whole first release (per-core
  clocks, system, trace and JTAG clocks, reset, DFT scan-enable and test-mode, APB4, JTAG,
  retirement slots, run control, Q-channels, four AXI4 taps, the AXI4 write master, three
  interrupts). Ports of units not built yet drive constant safe values
  (`doc/integration.rst`, `doc/known_issues.rst`).
- Instruction trace encoder `idl_ite`, one per core in its core's clock domain: two-wide (or
  one-wide) retirement ingress, branch/target filter, `DICT_ENTRIES`-entry target dictionary
  with pipelined match, FIFO replacement and forwarding, four-slice address compression,
  trap, privilege-change, periodic SYNC and OVERFLOW messages, repeat folding, idle close,
  flush with SYNC, overflow without ever stalling the core, clock gating when disabled or
  idle (`doc/ite.rst`).
- Packetizer `idl_pktz` with the changed-bytes timestamp field, one per source; 48-bit
  timestamp generator `idl_ts_gen` with Gray-coded receivers `idl_ts_sync` in every core
  domain (`doc/pktz.rst`, `doc/timestamp.rst`).
- Funnel `idl_funnel`: nine inputs in main (three in smallest), two-level weighted round robin
  with deficit, source-ID chunks, alignment sync frames, padding, backpressure, flush per
  source or all (`doc/funnel.rst`). Only the instruction inputs carry data today: the bus and
  system sources are not built, and their funnel inputs are marked absent and carry nothing.
- On-chip sink `idl_sink_sram`: circular buffer in the single-port SRAM wrapper, modes
  circular-until-stopped, stop after a count past the trigger, start on trigger; exact trigger
  position (also on the wrap cycle); APB readout during capture through a write buffer;
  fill-level threshold (`doc/sink_sram.rst`). Its trigger comes from the software trigger
  register today.
- Register access: APB4 slave with `PSTRB` and `PSLVERR`, arbiter (debug-access host tied
  idle), frame decoder, request/acknowledge register bridge with a time-out into the trace and
  core domains, frame 0 ID and configuration discovery (`doc/registers.rst`).
- Common cells and technology wrappers (`doc/common_cells.rst`), each with a bound checker.
- C register header and a small driver in `sw/` (`doc/software.rst`), compile-checked by
  `make sw-check`.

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
make lint elab test
```

- `make lint`: Verilator `--lint-only -Wall` and slang on each configuration (waivers with
  reasons in `lint/verilator.vlt`), and Verible's format check (`lint/verible.flags`).
- `make elab`: Yosys with `read_slang` reads the whole design per configuration and fails on
  any latch outside the clock-gate wrapper, combinational loop, undriven or multiply driven net.
- `make test`: builds the RISC-V test programs and their commit logs (`make cases`), then every
  testbench in `dv/*/tests.list`, and runs them with assertions on, from random initial state,
  on fixed seeds. Tests listed as known issues (`xfail`) run but do not count as failures. It
  ends with `N passed, N failed`.
- `make sw-check`: compiles `sw/` with warnings as errors.

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, gcc-riscv64-unknown-elf,
QEMU (qemu-system-misc), Python 3. `.ci/run` installs the Debian packages and runs the above.

The commit logs are produced by QEMU 10 (`qemu-system-riscv64`, virt machine, one
instruction per translation block, exec and interrupt logging, instruction-count timer) and
converted by `dv/scripts/qemu2commit.py`. Spike (`--log-commits`) is not packaged in Debian
here nor served by the other registries this build uses; QEMU is the nearest packaged
simulator that logs every executed instruction and every trap. The logs are generated at
test time under `build/cases` and never committed.

## Measured results

Every figure below is printed as a `FIGURE` line by the named test of `make test`, main
configuration unless said otherwise; `doc/known_issues.rst` lists what is not measured yet.

| figure | value | test |
|---|---|---|
| bits per retired instruction, all sink bytes counted (ID bytes, sync frames, SYNC packets, padding), four cores running each kernel at once | crc32 0.272, fir 0.253, matmul 0.289, sort 0.254, fsm 0.928, memcpy 0.068, loop20k 2.327; **average 0.627** (target: under 2) | `top_kernels_m` |
| same, smallest configuration, one core | average 0.840 | `top_kernels_s` |
| OVERFLOW packets, four cores at two retirements per cycle, 20,000-instruction loop kernel (instruction trace only: the bus encoders are not built) | **0** (target: 0) | `top_kernels_m` |
| funnel output, full load, random packet lengths | 1.0000 words per cycle at `FUNNEL_W` 64, 0.9994 at 32 (requirement: one word per cycle) | `funnel_tput_rand`, `funnel_small_tput_rand` |
| packetizer output | 1.000 words per cycle, 2 cycles from message to first word | `pktz_tput_*`, `pktz_latency_*` |
| dual-clock FIFO | 1.000 words per cycle, 3 read cycles from write to read valid | `fifo_async_s*` |
| timestamp skew between a 450 MHz core domain and the 400 MHz trace domain | at most 5 ns | `ts_all_s5` |

Per-unit synthesis on ASAP7 before placement (`make synth-unit`, worst-case corner, 30 % of the
period as port delay; `doc/synthesis.rst`): `idl_ite` meets 450 MHz (42,982 cells; its worst
path, into the clock-gate latch, meets by borrowing 12 ps), `idl_funnel` meets 400 MHz
(+168.8 ps), and so do the packetizer, the dual-clock FIFO, the on-chip sink and the nine
FIFOs read by the funnel. Placement, routing and the whole top level were not run.

## Layout

`rtl/` (a folder per unit, `rtl/pkg` shared package, `rtl/if` interfaces, `rtl/common` common
cells and technology wrappers, `rtl/idl_dts.f` file list), `dv/` (agents, model, testbenches,
bound checkers in `dv/assert`, tests, test programs in `dv/tests/cases`), `doc/`
(reStructuredText specification, starting at `doc/index.rst`), `syn/` (SDC), `lint/`, `cfg/`,
`sw/`.
