#!/usr/bin/env python3
"""Unit regression of the write data buffer (fl_wbuf): one Verilator build per shipped
configuration in build/wbuf-tb/<config>/ (the configuration's -G values on the wrapper
fl_wbuf_tb, which derives the buffer's parameters as the top level does), then every test
in its own simulation, each checked through its results.xml. Exits non-zero on any failure
or missing result; the last line is 'N passed, N failed'.

  python dv/units/wbuf/run_wbuf.py                          # both configurations, all tests
  python dv/units/wbuf/run_wbuf.py -c doorbell-cam -t test_wbuf_merge
"""

import argparse
import concurrent.futures
import os
import sys
import time
from pathlib import Path

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, REPO)

from dv.model.fl_cfg import FlCfg  # noqa: E402

CONFIGS = ["camera-soc", "doorbell-cam"]

# (test module, fixed seed)
TESTS = [
    ("test_wbuf_merge", 201),
    ("test_wbuf_forward", 211),
    ("test_wbuf_rmw", 221),
    ("test_wbuf_hazard", 231),
    ("test_wbuf_random", 241),
]

# Bound checkers of the cells inside the buffer and of the buffer itself (bound by
# fl_wbuf_tb_bind.sv), and of its pool and fill path (each file carries its own bind).
CHECKERS = ["fl_ram_sp_chk.sv", "fl_wbuf_pool_chk.sv", "fl_wbuf_land_chk.sv", "fl_wbuf_chk.sv",
            "fl_wbuf_data_chk.sv"]


def read_list(path):
    """Source files of a file list (paths relative to the repository)."""
    out = []
    with open(path) as f:
        for line in f:
            line = line.split("//")[0].strip()
            if line and not line.startswith(("#", "-", "+")):
                out.append(os.path.join(REPO, line))
    return out


def sources():
    srcs = read_list(os.path.join(REPO, "rtl/common/common.f"))
    srcs += read_list(os.path.join(REPO, "rtl/wbuf/wbuf.f"))
    srcs += [os.path.join(REPO, "dv/assertions", c) for c in CHECKERS]
    srcs.append(os.path.join(HERE, "fl_wbuf_tb_bind.sv"))
    srcs.append(os.path.join(HERE, "fl_wbuf_tb.sv"))
    missing = [s for s in srcs if not os.path.exists(s)]
    if missing:
        raise FileNotFoundError("missing sources: " + ", ".join(missing))
    return srcs


def cfg_dir(name):
    return name.replace("-", "_")


def build(name, args):
    from cocotb_tools.runner import get_runner
    cfg = FlCfg(name)
    bdir = os.path.join(args.build_root, cfg_dir(name))
    os.makedirs(bdir, exist_ok=True)
    r = get_runner("verilator")
    build_args = ["--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint",
                  "-Wno-style", "--timescale", "1ns/1ps", "-O3"]
    if args.waves:
        build_args += ["--trace-fst", "--trace-structs"]
    t0 = time.time()
    inc = [os.path.join(REPO, "rtl/include")]
    r.build(sources=sources(), hdl_toplevel="fl_wbuf_tb", build_dir=bdir,
            parameters=dict(cfg.params), includes=inc, build_args=build_args,
            waves=args.waves, timescale=("1ns", "1ps"),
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
    if os.path.exists(res):
        os.remove(res)
    env = {"FL_CFG": cfg_dir(name), "FL_SEED": str(seed),
           "PYTHONPATH": HERE + os.pathsep + REPO,
           "PYTHONWARNINGS": "ignore::DeprecationWarning"}
    if args.cycles:
        env["FL_WBUF_CYCLES"] = str(args.cycles)
    os.environ["PYTHONPATH"] = HERE + os.pathsep + REPO + os.pathsep + \
        os.environ.get("PYTHONPATH", "")
    plus = [f"+verilator+rand+reset+{args.rand_reset}", f"+verilator+seed+{seed}"]
    plus += args.plusarg
    t0 = time.time()
    note = ""
    try:
        r = get_runner("verilator")
        r.test(test_module=test, hdl_toplevel="fl_wbuf_tb", hdl_toplevel_lang="verilog",
               build_dir=bdir, test_dir=tdir, results_xml=res, extra_env=env, plusargs=plus,
               waves=args.waves, log_file=os.path.join(tdir, "sim.log"), seed=seed)
    except Exception as e:  # the runner raises on some failures; results.xml decides
        note = f"runner: {type(e).__name__}"
    dt = time.time() - t0
    if not os.path.exists(res):
        return name, test, seed, False, dt, (note + " no results.xml").strip()
    try:
        ntests, nfail = get_results(Path(res))
    except Exception as e:
        return name, test, seed, False, dt, f"results.xml unreadable: {e}"
    if ntests == 0:
        return name, test, seed, False, dt, "no test ran"
    return name, test, seed, nfail == 0, dt, note


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("-c", "--config", nargs="+", default=CONFIGS)
    ap.add_argument("-t", "--tests", default="", help="comma-separated test names")
    ap.add_argument("-j", "--jobs", type=int, default=4)
    ap.add_argument("--seed", type=int, default=None, help="override every test's seed")
    ap.add_argument("--cycles", type=int, default=0, help="override the random test length")
    ap.add_argument("--rand-reset", type=int, default=2,
                    help="Verilator initial state: 0 zeros, 1 ones, 2 random (default)")
    ap.add_argument("--plusarg", action="append", default=[],
                    help="extra simulator plusarg (debugging only)")
    ap.add_argument("--no-build", action="store_true")
    ap.add_argument("--waves", action="store_true")
    ap.add_argument("--build-root", default=os.path.join(REPO, "build/wbuf-tb"))
    args = ap.parse_args()
    configs = []
    for c in ",".join(args.config).split(","):
        c = c.strip().replace("_", "-")
        if c:
            if c not in CONFIGS:
                ap.error(f"unknown configuration {c!r} (known: {', '.join(CONFIGS)})")
            configs.append(c)
    args.build_root = os.path.abspath(args.build_root)
    wanted = [t for t in args.tests.split(",") if t]
    unknown = [t for t in wanted if t not in [x[0] for x in TESTS]]
    if unknown:
        ap.error(f"unknown tests: {', '.join(unknown)}")
    jobs = [(c, t, args.seed if args.seed is not None else s)
            for c in configs for t, s in TESTS if not wanted or t in wanted]
    results = []
    build_ok = {}
    for c in configs:
        if args.no_build:
            build_ok[c] = True
            continue
        try:
            print(f"build {c}: {build(c, args):.1f} s", flush=True)
            build_ok[c] = True
        except Exception as e:
            print(f"build {c}: FAILED ({type(e).__name__}: {e})", flush=True)
            build_ok[c] = False
    for j in jobs:
        if not build_ok.get(j[0]):
            results.append((j[0], j[1], j[2], False, 0.0, "build failed"))
    runnable = [j for j in jobs if build_ok.get(j[0])]
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as ex:
        futs = [ex.submit(run_one, c, t, s, args) for c, t, s in runnable]
        for f in concurrent.futures.as_completed(futs):
            try:
                r = f.result()
            except Exception as e:
                r = ("?", "?", 0, False, 0.0, f"runner crashed: {e}")
            results.append(r)
            print(f"{'PASS' if r[3] else 'FAIL'} {r[0]:13s} {r[1]:20s} seed {r[2]:5d} "
                  f"{r[4]:7.1f} s {r[5]}", flush=True)
    passed = sum(1 for r in results if r[3])
    failed = len(results) - passed
    if not results:
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
