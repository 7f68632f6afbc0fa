#!/usr/bin/env python3
"""Top-level regression of Flint-DDRC: one Verilator build per configuration in
build/sim/<config>/, then every test of the list in its own simulation (isolation: a failed
assertion stops only its own run), each checked through its results.xml; a configuration's
simulations start when its build is done, longest first (dv/sim_seconds.tsv). Also runs the
model unit tests (pytest), beside the builds. Exits non-zero on any failure or missing result;
the last line is 'N passed, N failed'.

  python dv/run.py                                  # both configurations, every test
  python dv/run.py --configs camera_soc doorbell_cam   # the same (make test)
  python dv/run.py -c doorbell-cam -t test_smoke    # a subset
  python dv/run.py --configs camera_soc --bench     # the performance measurements (make bench)
  python dv/run.py -t test_x --no-build --waves     # re-run one test with an FST dump
  python dv/run.py --list
"""

import argparse
import concurrent.futures
import glob
import gzip
import json
import os
import re
import shutil
import subprocess
import sys
import textwrap
import time
from pathlib import Path

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
sys.path.insert(0, REPO)

from dv.model.fl_cfg import FlCfg  # noqa: E402

CONFIGS = ["camera-soc", "doorbell-cam"]

# (test module, fixed named seed, configurations it runs in)
TESTS = [
    ("test_smoke", 11, CONFIGS),
    ("test_regs", 151, CONFIGS),
    ("test_bursts", 21, CONFIGS),
    ("test_strobes", 31, CONFIGS),
    ("test_decerr", 41, CONFIGS),
    ("test_id_order", 51, CONFIGS),
    ("test_row_policy", 61, CONFIGS),
    ("test_refresh", 71, CONFIGS),
    ("test_random", 81, CONFIGS),
    ("test_race_drain", 91, CONFIGS),
    ("test_race_rmw", 101, CONFIGS),
    ("test_reset_traffic", 111, CONFIGS),
    ("test_ecc", 121, CONFIGS),
    ("test_qchannel", 161, CONFIGS),
    ("test_latency", 131, CONFIGS),
    ("test_bandwidth", 141, ["camera-soc"]),
    ("test_race_refresh", 171, CONFIGS),
    ("test_race_quiesce", 181, CONFIGS),
    ("test_race_table", 191, CONFIGS),
    ("test_power", 201, CONFIGS),
    ("test_timing_apply", 211, CONFIGS),
    ("test_scrub", 221, CONFIGS),
    ("test_train", 231, CONFIGS),
    ("test_ctrlupd", 241, CONFIGS),
    # Tests written to kill planted faults of the mutation table (dv/mutants/mutants.tsv).
    ("test_mut_lowpower", 171, CONFIGS),
    ("test_mut_reset_idle", 191, CONFIGS),
    ("test_mut_addr_map", 181, CONFIGS),
    ("test_mut_quiesce_cg", 211, CONFIGS),
    ("test_mut_init_seq_reset", 221, CONFIGS),
    ("test_mut_row_counters", 231, CONFIGS),
    ("test_mut_rdq_full", 241, CONFIGS),
    ("test_mut_irq", 501, CONFIGS),
    ("test_mut_sr_timer_hold", 511, CONFIGS),
    ("test_mut_inorder", 531, CONFIGS),
    ("test_mut_scrub_store", 541, CONFIGS),
    ("test_mut_pd_exit", 551, CONFIGS),
    ("test_mut_ecc_triple", 581, CONFIGS),
    ("test_mut_phyupd_sleep", 591, CONFIGS),
    ("test_mut_fill_rd_class", 601, CONFIGS),
    # Round robin of one arbiter class (ARB qos_en off and on, aging off, weight 1).
    ("test_mut_arb_rr", 651, CONFIGS),
    ("test_pd_cke_high", 561, CONFIGS),
    ("test_sched_policy", 251, CONFIGS),
    ("test_wbuf_perf", 261, CONFIGS),
    # Performance measurements of the statement of work; seeds as measured in the README.
    ("test_perf_seq", 171, ["camera-soc"]),
    ("test_perf_adaptive", 181, ["camera-soc"]),
    ("test_perf_urgent", 191, ["camera-soc"]),
    ("test_perf_wake", 201, CONFIGS),
    # Urgent display reads in the 2x and 4x fine-granularity refresh modes; DMA copy throughput.
    ("test_perf_urgent_fgr", 611, ["camera-soc"]),
    ("test_perf_dma", 621, CONFIGS),
    # ECC sweep over every bit position, per-port reset under traffic, one port's R held back.
    ("test_ecc_sweep", 271, CONFIGS),
    ("test_port_reset", 281, CONFIGS),
    ("test_rready_hold", 291, CONFIGS),
    # JEDEC DDR4 device rules and AMBA Q-channel cases of the stricter device model.
    ("test_sr_refresh_debt", 301, CONFIGS),
    ("test_qch_autosr", 311, CONFIGS),
    ("test_qch_tied_low", 321, CONFIGS),
    ("test_apply_range", 331, CONFIGS),
    ("test_init_timing", 341, CONFIGS),
    ("test_sr_clock_stop", 351, CONFIGS),
    # Register description (rtl/regs/fl_ddrc_regs.rdl) and register-file error paths.
    ("test_regmap_rdl", 271, CONFIGS),
    ("test_regmap_rw", 271, CONFIGS),
    ("test_regmap_pprot", 271, CONFIGS),
    ("test_regmap_unmap", 271, CONFIGS),
    ("test_init_errors", 281, CONFIGS),
    ("test_ctrlupd_forced", 291, CONFIGS),
    ("test_ecc_log", 301, CONFIGS),
    ("test_map_program", 311, CONFIGS),
    # Refresh postponement to the largest limit (8) with row hits pending.
    ("test_refresh_postpone8", 421, CONFIGS),
    # AXI4 port: exclusive access, FIXED bursts, single-beat write rate, port reset hold.
    ("test_exclusive", 271, CONFIGS),
    ("test_fixed", 281, CONFIGS),
    ("test_single_beat_wr", 291, CONFIGS),
    ("test_port_hold", 301, CONFIGS),
    # Features built beside release 1.0 (bandwidth regulators, fine-granularity refresh, AxQOS in
    # the scheduler, dual timing sets and frequency change) and the post-apply list.
    ("test_bw_regulator", 431, CONFIGS),
    ("test_refresh_fgr", 441, CONFIGS),
    ("test_qos_sched", 451, CONFIGS),
    ("test_freq_switch", 461, CONFIGS),
    ("test_apply_seq", 471, CONFIGS),
    # Dual timing sets and DRAM frequency change: smoke test (0 -> 1 -> 0, same timing).
    ("test_freq_smoke", 481, CONFIGS),
    # Write buffer: a read that waits on the fill of a partial line (fill priority, progress).
    ("test_fill_wait", 361, CONFIGS),
    # Write recovery before the internal precharge of a RDA, tWR above its reset value.
    ("test_wr_rda", 371, CONFIGS),
    # Urgent read behind a long read of another ID on the same port: the overtake bound.
    ("test_urgent_hol", 381, CONFIGS),
    # AMBA Q-channel device reset rule of the bound Q-channel checker.
    ("test_qch_reset_rule", 491, CONFIGS),
    # States the product lives in: an urgent read of the ID being split, a port reset while an
    # urgent read overtakes, the core reset alone, a port reset in a quiesce, RREADY held low
    # across low-power entry, a controller quiesce with partial lines in the write buffer.
    ("test_urgent_same_id", 631, CONFIGS),
    ("test_port_reset_urgent", 641, CONFIGS),
    ("test_core_reset_alone", 651, CONFIGS),
    ("test_port_reset_quiesce", 661, CONFIGS),
    ("test_rready_hold_lp", 671, CONFIGS),
    ("test_qch_rmw", 681, CONFIGS),
    # The core reset with the port resets under traffic, asserted at different times and
    # released in either order.
    ("test_core_port_reset", 721, CONFIGS),
    # The system reset at a core clock edge with the bound checkers on, every Q-channel in
    # Q_RUN, the controller's or a port's in Q_STOPPED, a port's in Q_DENIED.
    ("test_system_reset", 741, CONFIGS),
    # Write buffer: write-in while the drain runs at the full WR rate (RAM bank figures).
    ("test_wbuf_stream", 651, CONFIGS),
    # Clock-gate enables of the register file and the power manager: an address-map apply as
    # the very next APB access, the mode-register lists after a frequency change, an idle
    # counter that saturates (2^24 idle cycles: about half an hour at doorbell-cam) and
    # restarts.
    ("test_map_apply_next", 691, CONFIGS),
    ("test_freq_apply_list", 701, CONFIGS),
    # ROB forward FIFO filled to its depth (the forward credit falls under DRAM lines that hold
    # the ROB's RAM port); commands to a rank while the power manager blocks it.
    ("test_fwd_fifo_full", 721, CONFIGS),
    ("test_rank_block", 731, CONFIGS),
    # DFI write latencies across the register map's range (tphy_wrlat, tphy_wrdata, CWL) and
    # the drain race timed from the WR at the largest write latency.
    ("test_wrlat_sweep", 721, CONFIGS),
    ("test_race_drain_lat", 731, CONFIGS),
    # Soak of those states mixed: random traffic on every port with a schedule drawn from the
    # seed of gaps (power-down, self-refresh), quiesces, port resets, RREADY/BREADY held, row
    # hits to the refresh limit, scrubbing and timing-set applies; two seeds.
    ("test_state_soak", 721, CONFIGS),
    ("test_state_soak_b", 722, CONFIGS),
    # Background scrubbing across a controller quiesce: nothing to DRAM while stopped, with
    # and without clock gating, with a corrected error and a frequency change request.
    ("test_qch_maint", 741, CONFIGS),
    # Background scrubber pacing: the first read after the core reset, interval + 2 after a
    # grant, a new interval at the next reload, interval + 1 after a quiesce's hold falls.
    ("test_scrub_pacing", 761, CONFIGS),
    # Port arbiter: five ports of AxQOS 0 and one of AxQOS 15 saturating reads, then writes:
    # the aging floor of every port's share, the ports of one class served alike (camera-soc:
    # doorbell-cam has one AxQOS-0 port beside the high one).
    ("test_arb_qos_fair", 741, ["camera-soc"]),
    # Self-refresh exit and entry: the automatic idle count reaching PWR1.sr_idle in the first
    # cycle back in ACTIVE after an SRX (swept; the extra REF before the next SRE), and a
    # controller quiesce soon after an exit with refreshes owed and the exit's ZQCS not yet
    # issued (accepted after the extra REF and the ZQCS only, the owed refreshes paid later).
    ("test_srx_sre_race", 781, CONFIGS),
    ("test_quiesce_zq_owed", 791, CONFIGS),
    # A controller quiesce requested again 0 to 23 cycles after the wake of the last one.
    ("test_qch_rerequest", 801, CONFIGS),
    # Self-refresh entries with refreshes owed up to the postponement limit (REF.postpone_max
    # 1, 2, 8), each swept a few cycles around an interval expiry of its rank.
    ("test_sre_at_limit", 821, CONFIGS),
]
# Tests too long for the per-landing suite, run by make test-long (not by .ci/run): the power
# manager's idle counters saturated (2^24 idle cycles in self-refresh, about 31 minutes at
# doorbell-cam; the counters are the same RTL in both configurations).
LONG = [("test_idle_saturate", 711, ["doorbell-cam"])]
# The statement of work's performance measurements (make bench).
BENCH = ["test_latency", "test_wbuf_perf", "test_bandwidth", "test_perf_seq",
         "test_perf_adaptive", "test_perf_urgent", "test_perf_urgent_fgr", "test_perf_wake",
         "test_freq_smoke", "test_perf_dma"]
# Known failures: each is a line of the known-issues list in README.md, given as (reason,
# expected failure): the expected failure is a regular expression that the test's failure
# message must match (searched in its sim.log). Such a test still runs and is reported (KNOWN
# FAIL) without failing the run only when it fails with that message; any other failure of it
# fails the run. When it passes, the entry is stale (reported).
KNOWN_FAIL = {
    ("test_perf_urgent", "camera-soc"):
        ("1x refresh mode: a display read whose AR comes just after a REF of its rank waits the "
         "rest of tRFC (141 cycles) and its read path, about 170 to 179 cycles; whether the "
         "test's random arrivals meet a REF start decides the figure (171.2 sideband in one run, "
         "155.2 in another); 2x and 4x modes: test_perf_urgent_fgr",
         r"FlTestFailure: urgent display read latency above 160 core cycles"),
    ("test_perf_dma", "doorbell-cam"):
        ("DMA copy between regions in the same banks at doorbell-cam: data-bus utilization 0.22 "
         "to 0.24 against the floor 0.25; direction switches every 6 to 7 column commands (the "
         "8-entry write queue's drains) with 36 to 43 nCK per turnaround, 29 % of column "
         "commands needing an ACT",
         r"FlTestFailure: DMA copy: data-bus utilization below the floor 0\.25"),
    ("test_bandwidth", "camera-soc"):
        ("four streams in the same four banks: the read queue holds about 3.5 lines of a stream "
         "per bank when its row opens, and tRC per row visit bounds read utilization near 0.65",
         r"FlTestFailure: DFI read-data utilization 0\.\d+ below the target 0\.85"),
}
# Plusargs of one test: the Q-channel checker's device reset rule (fl_power_qch_chk r_*) holds
# only for a channel whose QREQn is low from reset, which test_qch_reset_rule sets up.
TEST_PLUSARGS = {"test_qch_reset_rule": ["+fl_qch_reset_rule"]}
MODEL_TESTS = ["dv/tests/test_model_ddr4.py", "dv/tests/test_model_secded.py",
               "dv/tests/test_model_ref.py", "dv/tests/test_model_fgr.py",
               "dv/tests/test_model_freq.py", "dv/tests/test_model_bw.py",
               "dv/tests/test_grant_monitor_drain.py"]


def read_f(path, incdirs, missing):
    """Source files of a Verilator file list (paths relative to the repository), following
    nested -f lists; +incdir+ directories are collected into incdirs, nested lists that do
    not exist into missing."""
    out = []
    with open(path) as f:
        for line in f:
            line = line.split("//")[0].strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("+incdir+"):
                for d in line[len("+incdir+"):].split("+"):
                    if d:
                        incdirs.append(os.path.join(REPO, d))
            elif line.startswith("-f "):
                sub = os.path.join(REPO, line[3:].strip())
                if os.path.exists(sub):
                    out += read_f(sub, incdirs, missing)
                else:
                    missing.append(sub)
            elif not line.startswith(("-", "+")):
                out.append(os.path.join(REPO, line))
    return out


def rtl_sources(incdirs, extra=(), replace=()):
    """The design from rtl/fl_ddrc.f (the list that lint and elab use), any extra sources
    (a private stand-in for a unit whose list is missing), then the bound checkers and the
    testbench wrapper. A missing nested list fails the build unless extra sources are given."""
    missing = []
    srcs = [os.path.join(REPO, "dv/tb/fl_ddrc_tb.vlt")]
    srcs += read_f(os.path.join(REPO, "rtl/fl_ddrc.f"), incdirs, missing)
    if missing and not extra:
        raise FileNotFoundError("file lists missing: " + ", ".join(missing))
    srcs += [os.path.abspath(e) for e in extra]
    srcs += sorted(glob.glob(os.path.join(REPO, "dv/assertions/*.sv")))
    srcs.append(os.path.join(REPO, "dv/tb/fl_ddrc_tb.sv"))
    # A replacement takes the place of the source of the same name: design, checker or
    # testbench file.
    for rp in replace:
        base = os.path.basename(rp)
        hit = [i for i, x in enumerate(srcs) if os.path.basename(x) == base]
        if not hit:
            raise FileNotFoundError(f"--replace {rp}: no source named {base}")
        for i in hit:
            srcs[i] = os.path.abspath(rp)
    seen = set()
    return [s for s in srcs if not (s in seen or seen.add(s))]


def cfg_dir(name):
    return name.replace("-", "_")


def _runner(jobs=None, relative=False):
    """cocotb's Verilator runner without --public-flat-rw: every signal public makes the
    build slow and keeps Verilator from splitting vectors (dv/tb/fl_ddrc_tb.vlt names the
    signals the testbench reads). With relative, the sources and include folders of the
    repository are given to Verilator relative to the build folder (its working folder):
    Verilator writes source names into the C++ (assertion messages), so two copies of the
    tree at different places then generate the same C++ and share compiler cache entries."""
    import cocotb_tools.runner as cr

    class FlVerilator(cr.Verilator):
        def _build_command(self):
            cmds = super()._build_command()
            cmds[0] = [a for a in cmds[0] if a != "--public-flat-rw"]
            if relative:
                cmds[0] = [_relative_arg(a, str(self.build_dir)) for a in cmds[0]]
            return cmds

    cr.MAX_PARALLEL_BUILD_JOBS = jobs or os.cpu_count() or 2
    return FlVerilator()


def _relative_arg(arg, build_dir):
    """A source path or -I folder inside the repository, relative to build_dir."""
    pre = "-I" if arg.startswith("-I") else ""
    path = os.path.realpath(arg[len(pre):]) if os.path.isabs(arg[len(pre):]) else ""
    if (path + os.sep).startswith(os.path.realpath(REPO) + os.sep):
        return pre + os.path.relpath(path, os.path.realpath(build_dir))
    return arg


def build(name, args, jobs=None):
    cfg = FlCfg(name)
    bdir = os.path.join(args.build_root, cfg_dir(name))
    r = _runner(jobs, getattr(args, "relative_paths", False))
    build_args = ["--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint",
                  "-Wno-style", "--timescale", "1ns/1ps", "-O3"]
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-user", "--coverage-toggle"]
    trace = args.waves or args.trace_build
    if trace:
        build_args += ["--trace-fst", "--trace-structs"]
    t0 = time.time()
    inc = [os.path.join(REPO, "rtl/include")]
    srcs = rtl_sources(inc, args.extra, args.replace)
    if args.coverage:
        # Coverage of the design only: the testbench and the checkers are not instrumented.
        srcs.insert(1, os.path.join(REPO, "dv/coverage/fl_coverage.vlt"))
    r.build(sources=srcs, hdl_toplevel="fl_ddrc_tb", build_dir=bdir,
            parameters=cfg.verilator_params(), includes=inc,
            build_args=build_args, waves=trace, timescale=("1ns", "1ps"),
            log_file=os.path.join(bdir, "build.log"))
    return time.time() - t0


def run_one(name, test, seed, args):
    """One simulation; returns (config, test, seed, passed, seconds, note)."""
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner
    bdir = os.path.join(args.build_root, cfg_dir(name))
    tdir = os.path.join(bdir, "run", test)
    os.makedirs(tdir, exist_ok=True)
    res = os.path.join(tdir, "results.xml")
    for f in (res, os.path.join(tdir, "coverage.json"), os.path.join(tdir, "fl_metrics.txt"),
              os.path.join(tdir, "coverage.dat"), os.path.join(tdir, "coverage.dat.gz")):
        if os.path.exists(f):
            os.remove(f)
    env = {"FL_CFG": cfg_dir(name), "FL_SEED": str(seed), "PYTHONPATH": REPO,
           "PYTHONWARNINGS": "ignore::DeprecationWarning", "PYTHONUNBUFFERED": "1"}
    os.environ["PYTHONPATH"] = REPO + os.pathsep + os.environ.get("PYTHONPATH", "")
    plus = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + TEST_PLUSARGS.get(test, [])
    if args.coverage:
        plus.append(f"+verilator+coverage+file+{os.path.join(tdir, 'coverage.dat')}")
    t0 = time.time()
    note = ""
    try:
        r = get_runner("verilator")
        log = os.path.join(tdir, "sim.log")
        r.test(test_module=f"dv.tests.{test}", hdl_toplevel="fl_ddrc_tb",
               hdl_toplevel_lang="verilog", build_dir=bdir, test_dir=tdir, results_xml=res,
               extra_env=env, plusargs=plus, waves=args.waves, log_file=log, seed=seed)
    except Exception as e:  # the runner raises on some failures; results.xml decides
        note = f"runner: {type(e).__name__}"
    dt = time.time() - t0
    cov = os.path.join(tdir, "coverage.dat")
    if os.path.exists(cov):
        # Compressed at once (about 40 MB to 1.5 MB at camera-soc): the suite's raw coverage
        # data would fill several GB. dv/coverage/report.py reads the compressed files.
        with open(cov, "rb") as fi, gzip.open(cov + ".gz", "wb", compresslevel=1) as fo:
            shutil.copyfileobj(fi, fo, 1 << 20)
        os.remove(cov)
    if not os.path.exists(res):
        return name, test, seed, False, dt, (note + " no results.xml").strip()
    try:
        ntests, nfail = get_results(Path(res))
    except Exception as e:
        return name, test, seed, False, dt, f"results.xml unreadable: {e}"
    if ntests == 0:
        return name, test, seed, False, dt, "no test ran"
    if nfail and (test, name) in KNOWN_FAIL:
        pattern = KNOWN_FAIL[(test, name)][1]
        try:
            with open(os.path.join(tdir, "sim.log"), errors="replace") as f:
                text = f.read()
        except OSError:
            text = ""
        if re.search(pattern, text):
            note = (note + " expected failure").strip()
        else:
            note = (note + " not the expected failure").strip()
    return name, test, seed, nfail == 0, dt, note


def model_tests():
    """The model unit tests (pytest), started at once and collected at the end of the run:
    returns a function that waits for them, prints their summary and returns True on a pass."""
    t0 = time.time()
    p = subprocess.Popen([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider"]
                         + [os.path.join(REPO, m) for m in MODEL_TESTS], cwd=REPO,
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    # The pipe is drained by a thread: a full pipe would stop pytest until the end of the run.
    reader = concurrent.futures.ThreadPoolExecutor(max_workers=1)
    out = reader.submit(lambda: (p.communicate()[0] or "", time.time()))

    def collect():
        stdout, t1 = out.result()
        reader.shutdown()
        last = [ln for ln in stdout.splitlines() if ln.strip()][-1:] or ["?"]
        print(f"model unit tests: {last[0]} ({t1 - t0:.1f} s, beside the simulations)")
        if p.returncode != 0:
            print(stdout[-3000:])
        return p.returncode == 0
    return collect


# Wall-clock seconds of each simulation from a recorded run (dv/sim_seconds.tsv): the order
# in which the simulations start, longest first.
SECONDS = os.path.join(REPO, "dv/sim_seconds.tsv")


def read_seconds(path=SECONDS):
    """{(config, test): seconds} of the recorded run; empty when the file is missing."""
    out = {}
    try:
        with open(path) as f:
            for line in f:
                cols = line.split()
                if len(cols) == 3 and not line.startswith("#") and cols[2] != "seconds":
                    out[(cols[0], cols[1])] = float(cols[2])
    except OSError:
        pass
    return out


def write_seconds(results, path, cmd):
    """The table of read_seconds from this run's results; a simulation that did not run (its
    build failed) is left out, so that it starts first next time."""
    rows = sorted((r for r in results if r[5] != "build failed"), key=lambda r: (r[0], r[1]))
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as f:
        f.write("# Wall-clock seconds of each top-level simulation in one run, generated by\n")
        for ln in textwrap.wrap(cmd, 90, break_on_hyphens=False):
            f.write(f"#   {ln}\n")
        f.write("# dv/run.py starts the simulations in this order, longest first, so that the\n"
                "# run does not end on one long simulation; a test not listed in a configuration\n"
                "# takes its longest seconds in the others, and one not listed at all starts\n"
                "# first. The figures decide the order only (no check uses them).\n"
                "config\ttest\tseconds\n")
        for c, t, s, ok, dt, note in rows:
            f.write(f"{c}\t{t}\t{dt:.1f}\n")


def _known(test, config, note):
    """A failure that is the expected failure of a KNOWN_FAIL entry."""
    return (test, config) in KNOWN_FAIL and note.endswith("expected failure") and \
        not note.endswith("not the expected failure")


def merge_coverage(paths, out):
    merged = {}
    for pth in paths:
        try:
            with open(pth) as f:
                d = json.load(f)
        except (OSError, ValueError):
            continue
        for pt, bins in d.items():
            m = merged.setdefault(pt, {})
            for b, h in bins.items():
                m[b] = m.get(b, 0) + h
    with open(out, "w") as f:
        json.dump(merged, f, indent=1, sort_keys=True)
    total = sum(len(b) for b in merged.values())
    hit = sum(1 for b in merged.values() for h in b.values() if h)
    return hit, total, merged


# Bookkeeping lines of fl_metrics.txt that are not measurements of the design.
SIM_KEYS = ("sim_cycles", "model_cycles", "model_cps", "wall_s")


def print_figures(results, args):
    """One table of the figures the tests measured (their fl_metrics.txt, written before a
    test checks its target), also written to <build root>/figures.txt."""
    rows = []
    for c, t, s, ok, dt, note in sorted(results, key=lambda r: (r[1], r[0])):
        path = os.path.join(args.build_root, cfg_dir(c), "run", t, "fl_metrics.txt")
        if not os.path.exists(path):
            continue
        verdict = "pass" if ok else ("known failure" if _known(t, c, note) else "FAIL")
        with open(path) as f:
            for line in f:
                parts = line.split()
                if len(parts) == 2 and parts[0] not in SIM_KEYS:
                    rows.append(f"{t:22s} {c:13s} {parts[0]:42s} {parts[1]:>10s}  {verdict}")
    if not rows:
        return
    head = f"{'test':22s} {'configuration':13s} {'figure':42s} {'value':>10s}  test result"
    text = "\n".join(["measured figures:", head] + rows)
    print(text)
    with open(os.path.join(args.build_root, "figures.txt"), "w") as f:
        f.write(text + "\n")


def run_jobs(jobs, configs, args):
    """Builds the configurations of jobs and runs the simulations, at most args.jobs at once.
    A configuration's simulations start as soon as its build is done, longest first by the
    recorded seconds (a test without a record in any configuration first of all), so that the
    run's tail is short ones. While builds run, their compile jobs take simulation slots.
    Returns one result tuple per job; a job whose build failed is a failure."""
    seconds = read_seconds()
    unknown = max(seconds.values(), default=0.0) + 1.0
    # A test without a record in its configuration takes the longest of its records in the
    # others (a test's length comes mostly from its traffic); one without any starts first.
    by_test = {}
    for (c, t), sec in seconds.items():
        by_test[t] = max(by_test.get(t, 0.0), sec)

    def estimate(j):
        return seconds.get((j[0], j[1]), by_test.get(j[1], unknown))
    results = []
    to_build = [c for c in configs if any(j[0] == c for j in jobs)]
    # The configurations build in parallel, sharing the cores (Verilator's own step is
    # single-threaded, the C++ compile is not), or args.build_jobs compile jobs each.
    per = args.build_jobs or max(1, (os.cpu_count() or 2) // max(1, len(to_build)))
    ready = []
    building = {}

    def release(c):
        ready.extend(j for j in jobs if j[0] == c)
        ready.sort(key=lambda j: -estimate(j))

    def report(r):
        results.append(r)
        if args.write_seconds:  # kept up to date, so that a stopped run leaves its table
            write_seconds(results, args.write_seconds, "python dv/run.py " + " ".join(sys.argv[1:]))
        c, t, s, ok, dt, note = r
        tag = "PASS" if ok else ("KNOWN FAIL" if _known(t, c, note) else "FAIL")
        print(f"  {tag:10s}  {c:13s} {t:22s} seed {s:5d} {dt:6.1f} s {note}", flush=True)

    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, len(to_build))) as bex, \
            concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as sex:
        for c in to_build:
            if args.no_build:
                release(c)
            else:
                building[bex.submit(build, c, args, per)] = c
        running = {}
        while building or ready or running:
            slots = max(1, args.jobs - per * len(building))
            while ready and len(running) < slots:
                c, t, s = ready.pop(0)
                running[sex.submit(run_one, c, t, s, args)] = (c, t, s)
            done, _ = concurrent.futures.wait(set(building) | set(running),
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for f in done:
                if f in building:
                    c = building.pop(f)
                    try:
                        print(f"build {c}: {f.result():.1f} s", flush=True)
                        release(c)
                    except Exception as e:
                        print(f"build {c}: FAILED ({type(e).__name__}: {e})", flush=True)
                        for j in jobs:
                            if j[0] == c:
                                results.append((j[0], j[1], j[2], False, 0.0, "build failed"))
                else:
                    c, t, s = running.pop(f)
                    try:
                        r = f.result()
                    except Exception as e:  # a simulation worker that died is a failure
                        r = (c, t, s, False, 0.0, f"worker: {type(e).__name__}: {e}")
                    report(r)
    return results


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("-c", "--config", "--configs", dest="config", nargs="+",
                    default=CONFIGS, help="configurations (camera_soc or camera-soc; several "
                    "names separated by spaces or commas)")
    ap.add_argument("-t", "--tests", default="")
    ap.add_argument("-j", "--jobs", type=int, default=max(2, os.cpu_count() or 2),
                    help="simulations in parallel (default: one per core)")
    ap.add_argument("--build-jobs", type=int, default=0, help="C++ compile jobs of each "
                    "configuration's build (default: the cores shared by the builds)")
    ap.add_argument("--seed", type=int, default=None, help="override every test's seed")
    ap.add_argument("--no-build", action="store_true")
    ap.add_argument("--no-model-tests", action="store_true")
    ap.add_argument("--waves", action="store_true", help="build with FST tracing and dump "
                    "dump.fst in each test folder")
    ap.add_argument("--trace-build", action="store_true", help="build with FST tracing (so "
                    "that a later --no-build --waves run can dump) without dumping now")
    ap.add_argument("--coverage", action="store_true",
                    help="Verilator line, branch, toggle and user coverage of the design")
    ap.add_argument("--list", action="store_true")
    ap.add_argument("--write-seconds", metavar="FILE", default="",
                    help="write each simulation's wall-clock seconds of this run to FILE "
                         "(the start order of later runs is read from dv/sim_seconds.tsv)")
    ap.add_argument("--long", action="store_true",
                    help="only the tests too long for the suite (LONG list)")
    ap.add_argument("--bench", action="store_true",
                    help="only the performance measurements (BENCH list)")
    ap.add_argument("--build-root", default=os.path.join(REPO, "build/sim"),
                    help="folder of the per-configuration builds (default build/sim)")
    ap.add_argument("--replace", action="append", default=[],
                    help="private patched copy of a source file (same file name); not for CI")
    ap.add_argument("--extra", action="append", default=[],
                    help="extra Verilog source (private stand-in for a unit whose file list "
                         "is missing); not for CI")
    args = ap.parse_args()
    configs = []
    for c in ",".join(args.config).split(","):
        c = c.strip().replace("_", "-")
        if not c:
            continue
        if c not in CONFIGS:
            ap.error(f"unknown configuration {c!r} (known: {', '.join(CONFIGS)})")
        configs.append(c)
    args.build_root = os.path.abspath(args.build_root)
    wanted = [t for t in args.tests.split(",") if t]
    if args.bench and not wanted:
        wanted = list(BENCH)
    if args.long and not wanted:
        wanted = [x[0] for x in LONG]
    long_names = {x[0] for x in LONG}
    listed = [x[0] for x in TESTS + LONG]
    unknown = [t for t in wanted if t not in listed and
               not os.path.exists(os.path.join(REPO, "dv", "tests", t + ".py"))]
    if unknown:
        ap.error(f"unknown tests (no dv/tests/<name>.py): {', '.join(unknown)}")
    # A module that exists but is not listed runs once in each configuration asked for, with
    # the --seed given or seed 1.
    extra_tests = [(t, 1, CONFIGS) for t in wanted if t not in listed]
    if args.list:
        for t, s, cf in TESTS:
            print(f"{t:24s} seed {s:5d}  {' '.join(cf)}")
        return 0
    t_all = time.time()
    passed = failed = 0
    # The model unit tests need no build: they run beside the builds and simulations.
    model_done = None
    if not args.no_model_tests and not wanted:
        model_done = model_tests()
    jobs = []
    for c in configs:
        for t, s, cf in TESTS + LONG + extra_tests:
            if c in cf and (t in wanted if wanted else t not in long_names):
                jobs.append((c, t, args.seed if args.seed is not None else s))
    results = run_jobs(jobs, configs, args)
    if model_done is not None:
        if model_done():
            passed += 1
        else:
            failed += 1
    known = 0
    for c, t, s, ok, dt, note in results:
        if ok:
            passed += 1
            if (t, c) in KNOWN_FAIL:
                print(f"note: {t} at {c} passes but is listed as a known failure")
        elif _known(t, c, note):
            known += 1
            print(f"known failure: {t} at {c}: {KNOWN_FAIL[(t, c)][0]}")
        else:
            failed += 1
            if (t, c) in KNOWN_FAIL:
                print(f"FAIL: {t} at {c} is a known failure, but did not fail with the expected "
                      f"message /{KNOWN_FAIL[(t, c)][1]}/ (see its sim.log)")
    covs = [os.path.join(args.build_root, cfg_dir(c), "run", t, "coverage.json")
            for c, t, s, ok, dt, note in results if note != "build failed"]
    covs = [c for c in covs if os.path.exists(c)]
    if covs:
        cov_out = os.path.join(args.build_root, "coverage.json")
        hit, total, _ = merge_coverage(covs, cov_out)
        print(f"functional coverage: {hit} of {total} bins hit "
              f"({os.path.relpath(cov_out, REPO)})")
    print_figures(results, args)
    print(f"total time {time.time() - t_all:.1f} s")
    if known:
        print(f"{known} known failures (README.md, Known issues), not counted below")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
