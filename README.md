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

## Set-up and the commands

The machine needs Verilator 5.036 or later, slang, Yosys with `read_slang`, Verible, SymbiYosys,
lcov and Python 3.11 with venv; the Makefile installs the pinned Python packages
(`dv/requirements.txt`) into `build/venv`. `.ci/run` checks the tools and installs the Debian
packages it needs.

```
make test     # the test suite, both configurations (self-checking, assertions on, coverage)
make bench    # the performance measurements, both configurations
make test-long  # tests too long for make test (not run by .ci/run)
```

`.ci/run` runs `make lint` (Verilator -Wall and slang on both configurations, Verible format,
the C driver, the generated register outputs against `make regs`), `make elab` (Yosys: no
latch, loop, undriven or multiply driven net), `make test`, `make coverage` (line, branch and
cover-point report of that test run), `make formal` (SymbiYosys proofs) and `make mutants` (the
mutation table). The stages share the cores: lint and elab of the two configurations run side
by side (`make -j -k -O lint elab`); then `make test`, `make formal` (two tasks at a time,
`FORMAL_JOBS`; alone it runs one per core) and `make mutants` (three copies at a time,
`MUTANT_JOBS`; alone one per core) start together, and `make coverage` follows `make test`.
The suite starts each configuration's simulations when its build is done, longest first
(`dv/sim_seconds.tsv`), with the model unit tests and the write buffer's testbench beside it.
Verilator's C++ compile goes through ccache when it is installed (`.ci/run` installs it; cache
in `build/ccache`): the mutation table builds its unmutated copy first, and a mutant copy then
compiles only the files its fault changes (1 to 5 of 32 files for 18 of the 30 rows; the other
12 change the model's header, which every file includes).
Outside CI: `make regs`
regenerates the C header, the IP-XACT component and the register tables from the SystemRDL
description; `make synth`, `make pnr` and `make gls` are the sign-off flow (`doc/signoff.rst`).

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/include/fl_defs.vh`, common cells, ASAP7 wrappers, `.f` lists; `rtl/regs/fl_ddrc_regs.rdl` (register description) and its generator |
| `dv/` | pyuvm/cocotb environment, reference model, DDR4 device and PHY models, tests, bound checkers, formal proofs, mutation table, gate-level harness, the write buffer's unit testbench |
| `doc/` | architecture, DFI subset, registers, integration guide, test plan, sign-off flow, one page per unit |
| `syn/` | SDC, flow settings, unit budgets, report script |
| `lint/` | waivers, each with its reason |
| `sw/` | register header (generated) and a small driver |

## Configurations

| Parameter | camera-soc | doorbell-cam |
|---|---|---|
| AXI ports | 6 x 128-bit, 8-bit IDs, 16 reads + 16 writes outstanding each | 2 x 64-bit, 4-bit IDs, 4 + 4 |
| DRAM channel | 64-bit + 8-bit ECC, 2 ranks of x8 (4 bank groups) | 32-bit + ECC, 1 rank of x16 (2 bank groups) |
| Read queue / write buffer / ROB | 32 / 32 / 64 | 8 / 8 / 16 |

## Features and status

Every unit of the statement of work is in RTL, instantiated under `rtl/top/fl_ddrc.v` (in
its port, request, queue and command subsystems) and exercised by the top-level suite in both configurations (`make test`). This is not release 1.0:
the known-issues list below has failing tests, missed targets and sign-off steps not done.

- AXI4 ports: INCR, WRAP and FIXED bursts (FIXED: same address and byte lanes every beat),
  narrow and unaligned transfers, byte strobes, exclusive access (a monitor per port, 4 IDs, one
  line granule, EXOKAY), per-ID ordering across 64-byte pieces, DECERR at and above `MAP_LIMIT`,
  SLVERR on uncorrectable data, outstanding limits by back-pressure, asynchronous FIFOs into the
  core clock. Per-port reset: a port is reset alone while the others run; the work it handed to
  the core completes, no stale response leaves the port, and writes reach DRAM as whole pieces
  (a WRAP burst over several lines can leave its start line with its first visit only;
  `doc/units/axi_port.rst`, "Port reset"). An urgent read burst may overtake a non-urgent
  burst of another ID on its port (`doc/units/axi_port.rst`, "Urgent overtaking").
- Port arbiter: AXI QoS, weighted round robin with a pointer per class (urgent, each AxQOS
  level), urgent display reads (ARURGENT sideband, per-port mask or QoS level), aging (aged
  requesters in the order they aged; a request held by the admission, a credit or a regulator
  keeps its age); read admission with a programmable ROB line cap per requester and
  ROB and read-queue entries reserved for urgent reads (ROB_CAP0/1, URGENT_RSV); per-port
  bandwidth regulators (a token bucket per port and direction, regulation only under contention
  as an option, byte and held-cycle counters; BW_RD/BW_WR) and an urgent read budget per window
  (URGENT_BUDGET), all off at reset (`doc/units/arb.rst`, "Bandwidth regulators").
- Address mapper: programmable rank, bank-group, bank, row and column positions and row and
  column widths, bank-group XOR hashing; the map is a shadow set, checked as a whole and applied
  by CTRL.map_apply while idle; MAP_LIMIT is 4 KiB granular; an illegal map is refused with
  `map_err`.
- Write data buffer: read-after-write CAM with forwarding, same-line merging, byte-strobe
  read-modify-write under ECC, data in single-ported SRAM with the structural and RAW hazards
  resolved as "FSM and Pipelined Cache Memories", section 3, describes (`doc/units/wbuf.rst`);
  it has its own unit testbench on pyuvm (`dv/units/wbuf`).
- Transaction queues (32 + 32) with per-bank state and same-address ordering.
- Scheduler, pipelined in two stages (per command group candidates registered, then ranked with
  the bank flags of the issue cycle, so column commands are placed at DRAM-clock resolution):
  row-hit-first with aging (a row that an entry of either queue hits stays open, for at most
  32 cycles without a column command to it while another entry misses it), watermark write
  drain, a first-come-first-served in-order mode with row commands prepared for the oldest entry
  of each bank, auto-precharge by the JEDEC tRAS-lockout rule (RDA only once an earlier
  write's recovery is covered), AxQOS preference (SCHED.qos_en, off at reset: high-QoS entries
  after urgent and aged ones, aged after 8 instead of 17 steps, high-QoS reads served during
  write drains), a fill RD that a read waits on served with the reads, and the adaptive
  history arbiter after "Adaptive History-Based Memory Schedulers for Modern Processors"
  (generated tables with the pattern and expected-latency orders interleaved, thresholds 1.2
  and 0.8); one column and one row command per cycle on separate DFI phases.
- Bank machines and timing checker for every programmed timing, tXSDLL before RD and WR.
- Refresh and ZQ: per-rank all-bank refresh placed in idle slots (nothing of the rank queued;
  from half the postponement limit owed, no row hit of the rank queued and a row visit between
  two REFs), staggered between
  ranks while a rank has work queued, postponement limit with forced catch-up (one REF),
  the interval timer and owed count frozen in self-refresh (owed refreshes below the limit are
  carried into it), an extra REF and a ZQCS after every self-refresh exit, periodic ZQCS;
  fine-granularity refresh in the fixed 1x, 2x and 4x modes (REF.fgr_mode, tRFC2 and tRFC4
  timing fields, interval tREFI >> mode, postponement limit postpone_max << mode, taken at
  init_start and at each timing-set apply).
- DFI datapath: programmed tphy_wrlat (8 to 24), tphy_wrdata (0 to 7), trddata_en and
  tphy_rdlat (sum up to 121 nCK); ODT driven with the WR for ODTH8 from programmable per-rank
  write and read ODT maps; 64-entry read reorder buffer, in order per AXI ID, lines released in
  age order per requester, a line forwarded from the write buffer released without its RAM
  write when it is next for its ID.
- SECDED per word: correction, separate first-uncorrectable and last-correctable logs with
  overflow flags, interrupt, poison, error injection, background scrubber.
- Power: clock gating per port, for the request-side units and for the scheduler, bank
  machines, refresh, DFI datapath and init while every rank is in self-refresh with nothing to
  do, and inside the register file (APB-written registers, timing sets, counters and logs,
  each gate opened by its own events) and the power manager (saturated idle counters, the idle
  frequency sequencer): 91.8 % of the flop bits of camera-soc and 91.5 % of doorbell-cam behind
  a gate (`make -C syn clock-gating`; a `test_en` input forces every gate open; no scan
  chain), automatic power-down and
  self-refresh (tCKSRE and tCKSRX counted around the DRAM clock stop), the DFI low-power
  handshake, Q-channel per port and for the controller (QACCEPTn and QDENY low from the third
  core clock edge at which `core_rst_n` is low until the core reset ends; the channel leaves
  reset in Q_STOPPED or Q_EXIT by the level of QREQn; an exit from quiesce wakes the ranks; no
  new scrub read or write-back from a controller quiesce request to the end of its wake or
  during a frequency change, whatever CTRL.cg_en, so no DRAM command reaches a rank in
  Q_STOPPED).
- Init and training: programmable sequence with tZQinit and tDLLK, unknown-op and lost
  `dfi_init_complete` flags, DFI init, PHY update, controller updates forced after a programmable
  interval with an acknowledge time-out, pattern read-back per rank, ports closed until init and
  training are over; shadowed timing registers applied in self-refresh and refused outside the
  datapath's limits, with a programmable mode-register list after the exit (APPLY_SEQ).
- Dual timing sets and DRAM frequency change (a next-release feature): set 1 beside set 0,
  each with its mode-register list, switched by FREQ_CTRL through drain, self-refresh, the DFI
  frequency-change handshake (`dfi_frequency`), the new set's MRS and ZQCL; refused sets and a
  PHY time-out are flagged and interrupt (`doc/units/power.rst`, "Frequency change").
- APB4 register file with interrupts and performance counters, described once in SystemRDL
  (`rtl/regs/fl_ddrc_regs.rdl`): the C header, the IP-XACT component and the register tables of
  `doc/registers.rst` are generated from it (`make regs`), and `test_regmap_rdl` checks every
  register's reset value and access type against the RTL; `sw/` driver.

The DDR4 device model behind the PHY model checks every programmed timing and every JEDEC rule
it implements (refresh across self-refresh, tZQinit, tDLLK, tXSDLL, clock stop, ODT windows,
mode registers against the programmed latencies, power-down entry, derived tRTW, auto-precharge)
in every test, written from the JEDEC text independently of the RTL. The reference model checks
every read byte against the last write granted before it (strict grant-order check). AXI, DFI,
Q-channel, APB, queue, write-buffer, ROB and port checkers are bound in with assertions on; the
Q-channel checker watches the Q-channel and AXI pins only (its own outstanding counts).
`doc/testplan.rst` lists the tests, cover points and races.

## Measured results

Figures in core cycles (2.5 ns) unless stated, camera-soc unless stated. Each comes from the
test named, run by `make test` and `make bench` (`dv/run.py` prints them in one table and writes
`build/sim/figures.txt`); the values below are from `make test` in the `.ci/run` named under
the verification figures.

| Statement-of-work target | Figure | Test | Result |
|---|---|---|---|
| Sequential 256-byte reads, four ports, refresh on: DFI read-data utilization >= 85 % | 91.0 % (streams in distinct banks) | `test_perf_seq` | met |
| same, four streams 16 MiB apart in the same four banks | 60.8 % (over the 8,000 cycles after a 1,500-cycle warm-up) | `test_bandwidth` | missed (known issue) |
| Random 64-byte traffic, 2 reads per write: adaptive >= 1.08 x in-order data-bus utilization | 0.704 vs 0.276 (2.55 x); row-hit-first without history tables 0.666 | `test_perf_adaptive` | met |
| Idle row-hit read, AR to first R excluding the crossing: <= 14 + read latency (7) = 21 | 19 (24 with both crossings); doorbell-cam 19 | `test_latency` | met |
| Urgent display reads, five ports saturating: worst case <= 160 | 1x refresh mode: 171.2 (ARURGENT sideband), 143.2 (port marked urgent); 100.0 / 91.2 without a refresh in the window; background utilization 0.62 / 0.59 | `test_perf_urgent` | missed in 1x mode (known issue: a display AR just after a REF start) |
| same, fixed 2x and 4x refresh modes (tRFC2 260 ns, tRFC4 160 ns), a display read timed 1 to 4 cycles after each REF besides the random stream | 2x: 148.0 (sideband), 150.4 (port marked urgent); 4x: 127.2, 120.0; 87.2 / 77.6 / 84.0 / 80.0 without a refresh; background utilization 0.60 / 0.63 / 0.61 / 0.62 | `test_perf_urgent_fgr` | met (also at seeds 612 to 616, `--seed`, `doc/units/refresh.rst`) |
| Q-channel wake from self-refresh to the first command: <= tXS + 16 = 160 | 156 (doorbell-cam 156) | `test_perf_wake` | met |
| (write buffer) forward-hit read, AR FIFO to R FIFO: <= 12 (read budget with the buffer's forward latency) | 11 (camera-soc) | `test_wbuf_perf` | met |

Other figures of the same run: an urgent read behind a 4 KB non-urgent read of another ID on
its port 31.5 cycles mean (28.5 on the idle port; `test_urgent_hol`); a read waiting on the
fill of a partial line 23.1 cycles mean idle and 31.3 mean, 54 worst with five ports streaming
reads (`test_fill_wait`); a DRAM frequency change from the FREQ_CTRL write to the first RD or
WR after it 763 and 757 cycles with both sets at DDR4-3200 (`test_freq_smoke`, in
`make bench`), 1,438 cycles for DDR4-3200 to DDR4-1600 with the clocks changed
(`test_freq_switch`); single-beat write bursts one per 1.001 core cycles (camera-soc) and one
per 1.998 (doorbell-cam; `test_single_beat_wr`).

Port arbiter fairness (camera-soc, `test_arb_qos_fair`, the same run): one port at AxQOS 15 among five at 0, every port saturating
256-byte bursts in a bank of its own, arbiter registers at reset: the five AxQOS-0 ports get
0.143 of the read grants each (worst AR to RLAST 609 cycles) and 0.145 of the write grants
each (503 cycles) with port 3 high, 0.139 each (818 cycles) with port 5 high; the port
arbiter page's floor is 1/38.

DMA copy throughput (no statement-of-work target; `test_perf_dma`, in `make bench`): a DMA
engine copies region A to region B 16 MiB above it (the same banks in another row), reads of
one burst size with the port's read limit open, each burst written once its data has arrived,
data checked against the reference model. camera-soc, 64 KiB: 256-byte bursts 11.4 bytes per
core cycle on one port (11.0 with reads and writes on two ports), 4 KB bursts 11.0 (10.9),
data-bus utilization 0.34 to 0.35, a direction switch every 19 to 21 column commands, 26 to 32 %
of column commands needing an ACT. doorbell-cam, 2 KB bursts, 32 KiB: 3.79 bytes per core cycle
(3.53 on two ports), utilization 0.236 (0.220), a switch every 6.4 to 7.4 column commands with
36 to 43 nCK per turnaround, 29 % needing an ACT (below the test's floor of 0.25, known issue).
Before the scheduler bounded its row-hit protection the same copies ran at 0.85 (doorbell-cam)
and 1.7 to 2.6 (camera-soc) bytes per cycle: reads waited about 2,000 cycles for rows held open
by write-queue hits below the drain watermark. Reads alone on one doorbell-cam port reach about
6.6 bytes per cycle, near the port's ROB cap of 8 lines over the read latency, which bounds the
copy's read half.

Verification figures (from the `.ci/run` of commit 08fef8b, in a fresh clone of main with an
empty HOME on this 8-core machine with nothing else running, 17:50 to 18:12 UTC on 2026-12-22;
every stage passed, exit status 0; the next commit changes only these figures):

| Figure | Value | Make target |
|---|---|---|
| Top-level suite, both configurations | 205 simulations: 202 passed, 0 failed, 3 known failures; 74 model unit tests passed (14.9 min) | `make test` |
| Write buffer unit testbench (pyuvm) | 10 of 10 (5 per configuration) | `make test` |
| RTL line / branch / toggle coverage, both configurations merged | 99.3 % (1,974 of 1,988) / 98.7 % (1,330 of 1,348) / 96.7 % (289,151 of 298,998; no target) | `make coverage` |
| Test plan cover points | 104 of 104 bins hit (`fl.refresh.postponed` 0 to 8 included) | `make coverage` |
| Formal proofs (arbiters and the per-class round robin, FIFOs, the register slice, credit counter, ROB free list, Q-channel state machine, read admission at both configurations' sizes) | 52 tasks, all complete proofs (62 s, two at a time beside the suite) | `make formal` |
| Mutation check (30 one-line faults in copies, deliberate test bugs; drawn on commit cdd7e85, a row in every unit folder; m17 moved to the line that now holds its function; and rows r01, r02, two faults outside the draw that passed every test on commit c1b21ae) | 31 killed (29 of the 30 drawn, r01, r02), 1 waived (m06), no open survivor; 437 s, three copies at a time beside the suite | `make mutants` |
| `.ci/run` (lint, elab, test, coverage, formal, mutants) | every stage passed, 21.1 min | `.ci/run` |

What the coverage figures count (`make coverage`, from the data of `make test`, RTL files only,
points of one source position merged over instances and configurations): line, Verilator's line
points of procedural code (a block of statements entered); branch, each arm of an `if` or
`case`; toggle, each bit of each design signal and port up to 256 bits wide (Verilator's
`--coverage-max-width`) in each direction, 0 to 1 and 1 to 0 (the testbench and the checkers
are not instrumented, `dv/coverage/fl_coverage.vlt`). Line and branch have the statement of
work's 90 % target; toggle has none and is reported only. Toggle points make a doorbell-cam
simulation about 27 % slower: `test_bw_regulator` 284.6 s against 221.6 s and the whole register
walk (the former single `test_regmap_rdl`, 216,636 core cycles) 622.9 s against 491.3 s, each
pair run side by side on the same loaded machine from builds with and without
`--coverage-toggle`; the generated C++ grows from 29.9 MB to 54.7 MB. Not measured at
camera-soc.

Synthesis and layout (`doc/signoff.rst` has the details and what each run used): `make pnr`
fails: 9 of the 18 doorbell-cam units have a passing layout of this tree's RTL, budgets and
constraints (every net routed, no router DRC violation, setup and hold met at WC and BC); 8
passed on the RTL or budgets before this tree's changes and were not run again, and `fl_wbuf`
(60,529 cells) has no routed result (known issues). `make synth` was not run. `make gls`
passes on this tree's RTL (commit 4c90297; later commits change no RTL): the doorbell-cam
netlist, 236,489 cells, started from X in Icarus, leaves reset with 0 of its 67 control
outputs unknown, then the directed writes and reads pass against the reference model.
Clock gating, `make -C syn clock-gating`:
91.8 % of camera-soc's flop bits and 91.5 % of doorbell-cam's behind a gate. Line storage,
flops or macros chosen per array by area (`doc/signoff.rst`, "RAM macros and area").

## Known issues

One list: each line is a test that fails, a target missed, a check not run or a limit found.
Failing tests run in `make test` and are reported as KNOWN FAIL only when they fail with the
expected message (`dv/run.py`, KNOWN_FAIL); any other failure of them fails the run. This is
not release 1.0: a release has every feature and no known data corruption or hang, and the
sign-off targets below are not met.

Tests that fail (KNOWN_FAIL in `dv/run.py`):

- `test_bandwidth` (camera-soc): four sequential streams 16 MiB apart in the same four banks
  stay below 85 % read utilization over the test's window, the 8,000 cycles after a 1,500-cycle
  warm-up (figure in the table above; no longer window is measured). Localized from the device
  model's command log: a row visit serves about 3.5 lines of a stream (28 read-queue entries
  for non-urgent reads over 16 bank-and-stream pairs), and tRC per row visit then bounds four
  banks near 65 %; 85 % needs more than 4.3 lines per visit. With URGENT_RSV = 0 and ROB caps
  of 64 the same RTL reached 73.3 % (a diagnostic run, no make target). Two attempts at the
  scheduler did not reach the target; it needs a deeper read queue or an admission that
  favours lines to open rows.
- `test_perf_urgent` (camera-soc): in the 1x refresh mode an all-bank REF leaves a floor above
  the statement of work's 160 cycles: a display read whose AR comes just after a REF of its
  rank waits the rest of tRFC (141 cycles at DDR4-3200, 8 Gb) and its read path, about 170 to
  179 cycles (`doc/units/refresh.rst`, "Urgent reads and the forced refresh"); whether the
  test's random arrivals meet a REF start decides its figure (worst 171.2 with the ARURGENT
  sideband in the last full run, 155.2 with the port marked urgent in another). Before, a
  forced REF could also split an urgent burst whose lines were queued (204.0); a refresh hold
  now waits for them. In the 2x and 4x fine-granularity modes the target holds
  (`test_perf_urgent_fgr`). Two attempts; the 1x miss is listed.
- `test_perf_dma` (doorbell-cam): a DMA copy between two regions in the same banks reaches
  data-bus utilization 0.22 to 0.24 against the test's floor of 0.25 (3.5 to 3.8 bytes per
  core cycle; camera-soc passes at 11.0 to 11.4): the read/write direction switches every 6 to
  7 column commands (the 8-entry write queue's drains at its watermarks), 36 to 43 nCK per
  turnaround, and 29 % of the column commands need an ACT (auto-precharge closes a stream's row
  before its next line is queued). Before the scheduler bounded its row-hit protection the
  copy ran at 0.85 bytes per cycle (reads waiting about 2,000 cycles for a row held open by
  write hits).
Built but not landed, not built, or limits found:

- Seed sweep (`dv/run.py -t test_state_soak --seed N`, not part of `make test`): on the RTL
  before the two mends of the self-refresh entry below, doorbell-cam seeds 1001 to 1200 and
  camera-soc 1001 to 1020 were run; doorbell-cam 1008, 1018 and 1199 failed in the device
  model with an SRX 576 nCK after a REF under a timing set applied at the SRE between them,
  whose tRFC is 600 nCK (the REF waited the old set's 560 before the SRE). Decided for the
  controller, and the device model changed: JESD79-4 "Self-Refresh Operation" asks for every
  timing of earlier operations, tRFC among them, to be met before the SRE, so those rules are
  checked at the SRE under the set in force there, and none measures a command before the SRE
  against the SRX or later; tCKSRX, tXS and tXSDLL bind from the SRX under the set in force
  then (model unit test `test_timing_set_across_self_refresh`; the text was read in a vendor
  datasheet that follows JESD79-4's section titles, not in JESD79-4 itself). The three seeds
  pass now. The soak's alternate timing set raises tRFC to 600 nCK and keeps tXS at 576, a
  pair no device has (tXS is tRFC + 10 ns); not changed. The sweep also found the grant
  monitor taking a burst issued after a port reset for a drained one (mended in the
  testbench) and two RTL defects, mended: an SRE in the first cycle after an SRX with no REF
  between them (camera-soc 1006), and a ZQCS owed after an exit waiting behind the owed
  refreshes below the limit, so a quiesce soon after a wake was denied (camera-soc
  `test_rready_hold_lp` seeds 2001, 2002). Repeated on the mended RTL (before the port's stop
  re-arming of commit 905c515): camera-soc `test_rready_hold_lp` 2001 to 2008,
  `test_state_soak` 1001 to 1016, `test_random` and `test_reset_traffic` 3001 to 3004,
  doorbell-cam `test_rready_hold_lp` 2001 to 2008 and `test_state_soak` 1001 to 1060: 99 of
  100 passed, doorbell-cam 1018 failing in the case decided above. A second sweep on the RTL
  before this tree's self-refresh entry change (commit 7fa6de2): camera-soc `test_state_soak`
  1021 to 1070, `test_rready_hold_lp` 2009 to 2030, `test_reset_traffic` 3005 to 3020;
  doorbell-cam `test_state_soak` 1201 to 1380, `test_rready_hold_lp` 2009 to 2040,
  `test_port_reset_quiesce` and `test_race_quiesce` 3001 to 3020 (350 runs): no RTL defect
  found. Failures: the case decided above, before the model change (doorbell-cam 1203, 1279,
  1325, 1341; camera-soc 1026 and 1033, so not doorbell-cam only); two testbench defects,
  mended: the soak's row-hit window read REF_STATUS once per APB poll and missed a count at
  the limit held only from the expiry to the forced REF (1226; it now samples the register's
  value every cycle), and a port reset landing inside the hand-over of a burst to the driver
  left that port's driver waiting for ever (1307); one open: doorbell-cam 1319 fails "no
  power-down entry", because the schedule's only power-down gap began with a refresh owed
  whose tRFC outlasted it (the power manager page has a power-down entry wait for owed
  maintenance), and the schedule has no forced power-down gap. Not seen failing but the same
  hazard: `test_reset_traffic` cancels its sequences the same way as the soak did; the soak's
  per-port progress watchdog counts only ports with work open (1307 was caught by the global
  watchdog after 280,000 cycles).
- Built and not landed: clock gates of the interrupt block and the Q-channel state machines,
  the DFI datapath reading write data from the write buffer just in time for the write latency
  (line indexes instead of a 6-line FIFO of encoded lines: `fl_dfi_wr` 2,822 to 714 flop bits
  at doorbell-cam), the forward credit and forward release registered (the credit is now a
  level compare in this tree, in another form), a scrubber hold (one like it is in this tree
  now) and a timing set applied only while no rank is leaving self-refresh. Their merged tree
  passed the doorbell-cam suite, but its `.ci/run` failed two camera-soc tests that pass here:
  `test_freq_switch` (seed 461: no response for 20,000 core cycles with 26 transactions
  outstanding after the first frequency change) and `test_rready_hold_lp` (the controller
  quiesce after the release denied: one rank never entered self-refresh, its ZQCS after the
  exit not issued before the time-out: the symptom of the ZQCS-behind-REF defect mended in
  this tree, not confirmed on that tree), and
  `test_state_soak_b` at camera-soc with its schedule shortened. Not localized to one of the
  changes.

- Core reset before a port reset: a core reset (`core_rst_n`) asserted while a port's
  `s_axi_aresetn` is still high withdraws that port's waiting BVALID or RVALID, which AMBA AXI4
  ("Handshake process") forbids outside the master's reset; the integration guide asks for
  the port resets together with the core reset, and the bound AXI checker is disabled by the
  port's copy of the core reset for that case (`test_core_port_reset` asserts them apart).
- Q-channel checkers: the controller and port channels' reset rule (`fl_qch_chk`) is always
  on; the power manager's own device reset rule (`fl_power_qch_chk` r_*) runs only with
  `+fl_qch_reset_rule`, in `test_qch_reset_rule`.
- `test_qch_maint` accepts a scrubber write-back owed at a controller quiesce either in the
  drain or after the wake; the power manager page now has it after the wake, which the test
  does not require.
- `fl_skid` (common cells, not instantiated in the shipped RTL): no output of `fl_ddrc` shows
  a fault in it, and its bound checker `fl_skid_chk` runs in no simulation, so its properties
  are not run in Verilator as the statement of work asks of a formal proof's properties; they
  are proved on the cell alone by `dv/formal/fl_skid` (`make formal`).
- `fl_sync_pulse` (common cells, not instantiated in the shipped RTL): its bound checker turns
  its extra-pulse rule off while either reset is high, so a destination reset released more
  than the synchronizer depth after the source reset (a spurious pulse, common cells page) is
  not caught.
- Sign-off: `make pnr` fails, after six attempts (commits 32a03c0/7421e85, 6d75c21, fea828d,
  ac65c25, 905c515 and this tree; `doc/signoff.rst`). With this tree's RTL, budgets and
  constraints 9 of the 18 doorbell-cam units have a passing layout (every net routed, no
  router DRC violation, setup and hold met at WC and BC): this tree's runs of `fl_power`
  (1,362 cells, +569.1 ps WC) and `fl_refresh` (1,279 cells, +789.6 ps WC), and the earlier
  runs of `fl_init`, `fl_arb`, `fl_arb_bw`, `fl_arb_admit`, both address mappers and
  `fl_bank`. Eight passed on the tree of commit 905c515 (`fl_regs`, `fl_dfi`, `fl_axi_port`,
  `fl_rob`, `fl_sched`, `fl_rdq`) or earlier (`fl_scrub`, `fl_wrq`) and were not run again:
  this tree changes the RTL of `fl_rob` and `fl_dfi` (the reset indexes), and the
  regenerated budgets move ports of `fl_axi_port`, `fl_dfi`,
  `fl_power`, `fl_rdq`, `fl_regs`, `fl_rob`, `fl_sched`, `fl_scrub`, `fl_wbuf` and `fl_wrq` by
  one logic level (30 ps; `cfg_ref_postpone_max` by four), within the worst slack those runs
  had (+284.5 ps or more at WC) but not checked. `fl_wbuf` (60,529 cells and 9,764 flops at
  doorbell-cam, its line storage in flops, more than the 40,000 cells at which the statement
  of work splits a layout) was placed, clock-tree synthesized and globally routed (no negative
  setup slack in the flow's estimate, +255 ps); its detailed routing, resumed alone on four
  threads, needed 20.6 GB at its peak and left 18,486 violations after its first pass and
  4,284 after its second (48 minutes); it was stopped in the third, at 4,118, to free the
  machine for the suite, so it has no routed result. Camera-soc's unit budget files were not regenerated since the chip-facing ports got
  their own constraints, so `make -C syn place-<unit> PNR_CONFIG=camera_soc` judges those
  ports by the internal rule. `make synth` (camera-soc whole) was not run: estimated 6 hours
  of synthesis at the machine's load and about 18 GB for placement; the scheduler alone at
  camera-soc went through hierarchical synthesis (90 minutes, 151,262 cells) and missed its
  unit input budgets by 452 ps without wires (input registered since, not re-timed), with
  +74 ps flop to flop; it has no timing after placement. The unit I/O budgets are estimates
  from logic levels; 477 camera-soc unit ports need more than a cycle across both sides of
  their boundary in that estimate.
- Structure: the top level is split into subsystems (`fl_ddrc_port` per port, `fl_ddrc_req`,
  `fl_ddrc_queue`, `fl_ddrc_cmd`; `doc/architecture.rst`, "Subsystems", lists every boundary
  signal, registered or combinational with its reason), but `fl_ddrc.v` is still 1,274 lines
  (about 180 of them its port list, the rest configuration wires and instances), `fl_ddrc_cmd.v`
  639 and `fl_regs.v` 771 (523 without comments and ports). The split of the top and of
  `fl_regs` was checked by the suite and by identical unit budgets, not by an equivalence
  proof (eqy did not finish); the scheduler's split was proved equivalent by eqy at doorbell-cam
  (530 of 530 partitions, `abc pdr`) and not at camera-soc (156 of 994 when stopped).
- Clock gating: the Q-channel state machines and the interrupt block run on the free clock;
  `test_en` forces every gate open, there is no scan chain. Planted faults in three gate
  enables are each caught by a test written for them (`test_map_apply_next`,
  `test_freq_apply_list`, `test_idle_saturate`); `test_idle_saturate` (2^24 idle cycles, 31
  minutes at doorbell-cam) runs in `make test-long`, not in `make test` or `.ci/run`, and was
  not run at camera-soc.
- Write buffer: the landing RAM was not measured against a copy without it (fills would be
  lost there); the second bank is measured (`doc/units/wbuf.rst`). The DFI write queue keeps 6
  ECC-encoded lines (about 2,100 flops at doorbell-cam, 3,900 at camera-soc) where a write
  buffer read timed to the write latency would need none (not built). In in-order mode a fill
  RD is still served with the writes. The ROB forward FIFO went from 8 to 6 lines on the write
  buffer's two-cycle forward latency; `test_fwd_fifo_full` fills it (6 lines in 3 of its 42
  rounds at doorbell-cam, a small margin there; 25 at camera-soc) and a planted copy sized for
  one cycle (5 lines) fails it at both configurations (`a_fwd_no_overrun`).
- Single-beat writes at doorbell-cam run at one per 2.0 core cycles: the 4 outstanding writes
  of a port against the AW-to-B round trip (20 ns per 4 bursts, measured per stage in
  `doc/units/axi_port.rst`); shortening it needs the AW and W pop in one cycle or fewer
  synchronizer stages (not done).
- Urgent reads after a REF (seen in `test_perf_urgent_fgr`, within the target): a refresh the
  scheduler has started is kept when an urgent read arrives after it; another port's miss may
  open a row in the urgent read's bank first.
- Bandwidth regulators: a bucket of one piece (burst 0 or 1) loses the tokens of its grant
  wait and stays below its rate under contention (the specification's accuracy rule has no
  lower bound there; `doc/units/arb.rst`).
- Exclusive monitor is per port: a write from another port between an exclusive read and write
  does not make the write fail; software keeps every sharer of a lock on one port.
- Port reset: a write burst over several lines cut by the reset can leave a prefix of whole
  pieces written (a multi-line WRAP burst's start line possibly with its first visit only). A core reset without the port resets loses the ports' outstanding
  transactions; no test covers it (the bound AXI checkers count such transactions as
  outstanding for ever), so the core reset's own reset of the port-domain counts is not
  checked: a copy without the core reset's port hold but with READY held low by port_stop
  passes `test_core_reset_alone` and `test_core_port_reset`.
- Quiesce drain condition: a copy without wrq_empty only, or without wb_idle only, passes
  `test_qch_rmw` with `fl_power_drain_chk` (the other term covers the queued writes); not
  proved equivalent.
- Refresh: from half the postponement limit owed an unforced REF goes when no row hit of the
  rank is queued, so the rank's queued misses wait tRFC (`doc/units/refresh.rst`,
  "Placement"). The first read after a self-refresh exit waits for the extra REF (tXS +
  tRFC). With
  SCRUB.interval below PWR0.pd_idle a rank leaves and re-enters power-down for each scrub read.
  Fine-granularity refresh: `test_refresh_fgr` changes the mode from 2x to 4x only; a fault
  that closes REF4x groups at two was not caught (the JESD79-4 group rule before a rate change
  is kept by completing the group before every low-power entry, `doc/units/refresh.rst`).
- Frequency change: a PHY still not ready after the time-out raises phy_lost, the ports
  reopen and the ranks stay in self-refresh until the PHY is back.
- DFI datapath: a timing set with CL below CWL is not refused (its read ODT would start too
  late). `test_wrlat_sweep` runs the write latency range (tphy_wrdata up to 7); the line write
  FIFO's depth is not reached at doorbell-cam (a copy one line short is caught at camera-soc
  only), and a merge into a line in the cycle of its drain request is caught by no test
  (harmless while the data is read at the WR, not proved).
- Device model: ODT high outside the required windows is not flagged; non-target termination
  during writes follows the programmed map without a JEDEC rule to check it against.
- Verification: same-address order is checked on read data by grant order, not on the DFI
  command order. Every bound checker property of `doc/testplan.rst`'s list was
  shown failing by a planted fault except `a_cap` (a grant over the cap fails `a_cap_grant`
  first); `fl_wbuf_chk` `a_fwd_credit` fails in `test_fwd_fifo_full` on a write buffer that
  ignores the credit. `fl_sched_chk` holds the power manager's rank block (`test_rank_block`
  catches a scheduler that ignores it), but the scheduler checks the block in its candidate
  stage and again in its pick, and a fault that removes one of the two is hidden by the
  other (three such copies passed). The state soak does not catch an owed refresh count
  cleared at a self-refresh exit at doorbell-cam (caught at camera-soc) nor a missing extra
  REF after an exit. The grant monitor, after a port reset, can credit a new write to the
  line of a lost write still in its drain queue (false data errors; `test_state_soak` sends a
  reset port's first write to a scratch line).
- Register description: the generated C header and IP-XACT carry camera-soc reset values only;
  IP-XACT shows write-1-to-pulse fields as read-write volatile.
- Performance counters: the register map does not define a row hit or miss; the RTL counts every
  queued entry that saw its row closed as a miss.
- Next-release features not built: per-bank refresh, a second channel with interleaving,
  inline ECC.
