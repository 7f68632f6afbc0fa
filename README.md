# Flint-DDRC

A DDR4 memory controller IP in Verilog-2005 for camera and video SoCs: AXI4 slave ports on
their own clocks, one DDR4 channel with SECDED ECC on an 8-bit ECC lane, one or two ranks, a
1:4 DFI-style PHY interface, APB4 registers, AMBA Q-channel quiesce, power-down and
self-refresh. The block ends at the DFI interface; the PHY and the DRAM devices are testbench
models.

```
 port clocks (500 MHz)      core clock (400 MHz, = DFI clock)                        DFI
+-------------------+   +--------------------------------------------------------+
| AXI4 s_axi[p]     |   |                        +--------+   +-------+          |
| AW W AR -> async  |-->| fl_axi_port[p] --req-->| fl_arb |-->|addr   |-+        |
| B R     <- FIFOs  |<--|   ^  burst split       |  QoS   |   |map x2 | |        |
+-------------------+   |   |  line assembly     +--------+   +-------+ v        |
                        |   |  R beat build           |          +---------+      |
                        |   |                         | ROB alloc| fl_wbuf |      |
                        |   |                         v          | CAM,data|      |
                        |   |   +--------+     +-----------+     +---------+      |
                        |   +---| fl_rob |<----| fl_dfi    |<--+   |    |  fill   |
                        |  line |64 lines|     | cmd, wdata|   |   v    v         |
                        |       +--------+     | rdata,ECC |  +-------+ +------+  |
                        |            ^fwd      +-----------+  |fl_rdq | |fl_wrq|  |  dfi_*
                        |            |            ^   ^       +-------+ +------+  |<------>
                        |            +-- wbuf     |   | cmd       \      /        |
                        |                         |   +------- fl_sched <-- fl_refresh
                        |                         |              ^  |             |
                        |                     fl_init            |  v             |
                        |                                     fl_bank (timing)    |
                        |  fl_power (Q-channels, CKE, LP)     fl_regs <- APB CDC  |
                        +--------------------------------------------------------+
                                                               APB clock (100 MHz)
```

## Set-up and the two commands

The machine needs Verilator 5.036 or later, slang, Yosys with `read_slang`, Verible and
Python 3.11 with venv; the Makefile installs the pinned Python packages (`dv/requirements.txt`)
into `build/venv`.

```
make test     # the test suite, both configurations (self-checking, assertions on)
make bench    # the performance measurements at camera-soc
```

`make lint` (Verilator -Wall and slang on both configurations, Verible format), `make elab`
(Yosys: no latch, loop, undriven or multiply driven net) and `make test` are what CI
(`.ci/run`) runs. `make synth` synthesizes camera-soc for ASAP7 and times it with OpenROAD.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/include/fl_defs.vh`, common cells, ASAP7 wrappers, `.f` lists |
| `dv/` | pyuvm/cocotb environment, reference model, DDR4 device and PHY models, tests, bound checkers, formal proofs, the write buffer's unit testbench |
| `doc/` | architecture, DFI subset, registers, integration guide, test plan, one page per unit |
| `syn/` | SDC and OpenROAD flow settings |
| `lint/` | waivers, each with its reason |
| `sw/` | register header and a small driver |

## Configurations

| Parameter | camera-soc | doorbell-cam |
|---|---|---|
| AXI ports | 6 x 128-bit, 8-bit IDs, 16 reads + 16 writes outstanding each | 2 x 64-bit, 4-bit IDs, 4 + 4 |
| DRAM channel | 64-bit + 8-bit ECC, 2 ranks of x8 (4 bank groups) | 32-bit + ECC, 1 rank of x16 (2 bank groups) |
| Read queue / write buffer / ROB | 32 / 32 / 64 | 8 / 8 / 16 |

## Features and status

Every unit of the statement of work is in RTL, instantiated in `rtl/top/fl_ddrc.v` and
exercised by the top-level suite in both configurations (`make test`):

- AXI4 ports: INCR, WRAP and FIXED bursts, narrow and unaligned transfers, byte strobes, per-ID
  ordering across 64-byte pieces, DECERR outside `MAP_LIMIT`, SLVERR on uncorrectable data,
  outstanding limits by back-pressure, asynchronous FIFOs into the core clock.
- Port arbiter: AXI QoS, weighted round robin, urgent display reads (ARURGENT sideband, per-port
  mask or QoS level), aging.
- Address mapper: programmable rank, bank-group, bank, row and column positions with bank-group
  XOR hashing; an illegal map or limit is refused with `map_err`.
- Write data buffer: read-after-write CAM with forwarding, same-line merging, byte-strobe
  read-modify-write under ECC, data in single-ported SRAM with the structural and RAW hazards
  resolved as "FSM and Pipelined Cache Memories", section 3, describes (`doc/units/wbuf.rst`);
  it has its own unit testbench (`dv/units/wbuf`).
- Transaction queues (32 + 32) with per-bank state and same-address ordering.
- Scheduler: row-hit-first with aging, watermark write drain, in-order mode, and the adaptive
  history arbiter after "Adaptive History-Based Memory Schedulers for Modern Processors"
  (three generated priority tables, read/write mix monitor); one column and one row command
  per cycle on separate DFI phases.
- Bank machines and timing checker at DRAM-clock resolution for every programmed timing.
- Refresh and ZQ: per-rank all-bank refresh in idle slots, postponement limit with forced
  catch-up, periodic ZQCS.
- DFI datapath with programmed write and read latencies; 64-entry read reorder buffer in order
  per AXI ID.
- SECDED per word: correction, logging, interrupt, poison, error injection, background scrubber.
- Power: clock gating per port and for the request-side units, automatic power-down and
  self-refresh, the DFI low-power handshake, Q-channel per port and for the controller.
- Init and training: programmable sequence, DFI init, PHY and controller update handshakes,
  pattern read-back per rank; shadowed timing registers applied in self-refresh.
- APB4 register file with interrupts and performance counters; `sw/` driver.

The DDR4 device model behind the PHY model checks every programmed timing, every refresh
deadline and the init sequence in every test; AXI, DFI, Q-channel and APB checkers are bound
in with assertions on. `doc/testplan.rst` lists the tests, cover points and races.

## Measured results

Figures in core cycles (2.5 ns) unless stated, camera-soc unless stated. Each comes from the
test named, run by `make test` and `make bench` (`dv/run.py` prints them in one table and writes
`build/sim/figures.txt`); the values below are from the run of the RTL as landed.

| Statement-of-work target | Figure | Test | Result |
|---|---|---|---|
| Sequential 256-byte reads, four ports, refresh on: DFI read-data utilization >= 85 % | 91.9 % (streams in distinct banks) | `test_perf_seq` | met |
| same, four streams 16 MiB apart in the same four banks | 70.7 % | `test_bandwidth` | missed (known issue) |
| Random 64-byte traffic, 2 reads per write: adaptive >= 1.08 x in-order data-bus utilization | 0.494 vs 0.0715 (6.9 x); row-hit-first without history tables 0.473 | `test_perf_adaptive` | met |
| Idle row-hit read, AR to first R excluding the crossing: <= 14 + read latency (7) = 21 | 19 (24 with both crossings); doorbell-cam 19 | `test_latency` | met |
| Urgent display reads, five ports saturating: worst case <= 160 | 176.8 (ARURGENT sideband), 145.6 (port marked urgent) | `test_perf_urgent` | missed (known issue) |
| Q-channel wake from self-refresh to the first command: <= tXS + 16 = 160 | 160 (doorbell-cam 158) | `test_perf_wake` | met, no margin |
| (write buffer) forward-hit read, AR to first R excluding the crossing | 12, no DRAM read (bound: the row-hit figure's 21) | `test_wbuf_perf` | met |

Verification figures:

| Figure | Value | Make target |
|---|---|---|
| Top-level suite, both configurations | 64 simulations (34 tests) plus the model unit tests: 62 passed, 0 failed, 3 known failures | `make test` |
| Write buffer unit testbench | 10 of 10 pass | `make test` |
| Formal proofs (arbiters, FIFOs, credit counter, ROB free list) | 37 tasks, all complete proofs | `make formal` |
| Mutation check (30 one-line faults in copies) | 28 killed, 1 proved equivalent, 1 waived | `make mutants` |
| `.ci/run` (lint, elab, test, formal) from an empty HOME and no build folder | passed in 9 min 45 s on this 8-core machine | `.ci/run` |
| RTL line / branch coverage, both configurations merged | 99.2 % / 98.7 % (procedural code only), 97 of 104 cover bins; measured on the RTL of 01:30, before the last fixes | `make coverage` |

Synthesis (`make synth`, ASAP7, Yosys with slang, slow corner WC, RVT, 400 MHz core clock,
`syn/fl_ddrc.sdc`): camera-soc maps to 576,655 cells (84,450 flops, 14 RAM macros, 7 clock
gates), 87,554 um2; floorplan timing (after synthesis and the floorplan's timing repair, before
placement, so without wire delay and optimistic): worst setup slack +521.5 ps on core_clk
(scheduler column pick into the row pick), +539 ps on the bounded clock crossings, no
violation. doorbell-cam: 217,512 cells, 30,080 um2, worst setup slack +782.6 ps at the same
stage. The camera-soc run used the RTL of 00:27 UTC of the landing day, the doorbell-cam run
that of 23:20 the day before; the later RTL fixes were not re-synthesized. Per-unit runs with the same SDC on intermediate RTL of the same day (a scratch
flow outside the repository, started between 00:25 and 01:45): `fl_sched` +155 ps, `fl_wbuf`
+493 ps, `fl_rob` +531 ps. Placement, routing and hold (`make pnr`) have not been run.

## Known issues

One list: each line is a test that fails, a target missed, a check not run or a limit found.
Failing tests run in `make test` and are reported as KNOWN FAIL (`dv/run.py`, KNOWN_FAIL).

- `test_bandwidth` (camera-soc): four sequential streams 16 MiB apart share the same four banks
  with different rows; tRC bounds read utilization near 86 % and 70.7 % is reached. With the
  streams in distinct banks the target is met (`test_perf_seq`).
- `test_perf_urgent` (camera-soc): urgent display read worst case 176.8 cycles against 160,
  after two rounds of scheduler changes (297, then 170 to 206, then 176.8). Causes measured:
  urgent pieces wait at the arbiter for a read-queue entry (no entries reserved for urgent
  reads), and an all-bank refresh blocks its rank for tRFC = 140 cycles, a floor close to the
  target for a read arriving as its rank's refresh starts.
- `test_mut_lowpower` (camera-soc): power-down of both ranks not seen within 640 idle cycles;
  passes at doorbell-cam; not analysed.
- Q-channel wake meets 160 cycles with no margin on the second rank: the two ranks' SRX are
  issued three cycles apart.
- Port arbiter: urgent grants move the round-robin pointer, so with urgent requests about every
  other grant an aged requester can be passed over until the urgent pattern pauses (found by a
  formal cover; the proved aging bound holds for cycles without urgent requests).
- Random traffic: each row miss costs an ACT and an explicit PRE in the single row-command slot,
  and auto-precharge is used only where the internal precharge keeps tRAS, which caps random
  data-bus utilization near 50 %. The in-order mode issues strictly in arrival order, hence its
  low figure.
- `make coverage` and `make mutants` are not part of `.ci/run` yet: on this machine they take
  17 to 34 and about 25 minutes, past the half-hour aim together with the suite. `make coverage`
  exits 1 while cover bins are missed: column commands never use phases 1 and 3, and refresh
  postponement counts 4 to 8 are never reached.
- Timing: only floorplan timing (no wire delay) exists, on the RTL of 00:27; `make pnr` not
  run; the synthesized netlist has not been simulated (gate-level test from X in Icarus not
  done).
- Init sequencer: an unknown opcode ends the sequence like END with no error flag (the register
  file has no input for it); a controller update can be requested while every rank is in
  self-refresh; a falling `dfi_init_complete` after start is not handled.
- Read data path: at most 32 reads between RD and data return, enough for trddata_en +
  tphy_rdlat up to about 100 nCK; a timing set beyond that is not refused by the register file.
- Read reorder buffer: among the IDs of one port, lines are released by lowest entry index, not
  age, so under sustained R back-pressure one ID can delay another.
- Performance counters: the register map does not define a row hit or miss; the RTL counts every
  queued entry that saw its row closed as a miss.
- The write buffer's unit tests are plain cocotb tests, not pyuvm.
- The AXI port's designer once saw a hang with full-width bursts under random back-pressure in a
  standalone test that was lost; a new standalone test of thousands of runs did not reproduce it.
- BVALID and RVALID are masked by the raw port reset, a combinational path from
  `s_axi_aresetn` to those outputs.
