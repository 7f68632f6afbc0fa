#!/usr/bin/env python3
"""Mutation check: every row of dv/mutants/mutants.tsv is a one-line fault planted in a copy
of the tree (build/mutants/<id>/), built with dv/run.py of that copy for the row's
configuration and run against the row's test. Killed = the test fails; survived = it passes;
a fault text that does not match exactly once, a build failure, a missing result or a
wall-clock time-out is an error (never a kill). The unmutated copy is run first with the same
tests (a test that fails there makes its rows errors). Prints one table and
'N killed, N survived, N errors'; exits non-zero on an error, a survivor that the table does not
mark equivalent or waived, or more than two waivers.

  python dv/mutants/run.py                 # every row, one copy per core at a time
  python dv/mutants/run.py -j 2 m03 m17    # some rows
"""

import argparse
import concurrent.futures
import importlib.util
import json
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(REPO, "dv/mutants/mutants.tsv")
ROOT = os.path.join(REPO, "build/mutants")
SNAP = os.path.join(ROOT, "src")
BUILD_JOBS = 2  # C++ compile jobs per build (several builds run at once)


def read_table():
    head, rows = None, []
    with open(TABLE) as f:
        for line in f:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            cols = line.split("\t")
            if head is None:
                head = cols
                continue
            r = dict(zip(head, cols + [""] * (len(head) - len(cols))))
            r["old"] = r["old"].replace("\\n", "\n")
            r["new"] = r["new"].replace("\\n", "\n")
            rows.append(r)
    return rows


def snapshot():
    """One copy of rtl/ and dv/ that every mutant and the baseline start from, so that the
    run sees one tree even while the working tree changes."""
    if os.path.exists(SNAP):
        shutil.rmtree(SNAP)
    ign = shutil.ignore_patterns("__pycache__", "*.pyc")
    for d in ("rtl", "dv"):
        shutil.copytree(os.path.join(REPO, d), os.path.join(SNAP, d), ignore=ign)


def failure_text(res):
    try:
        for tc in ET.parse(res).getroot().iter("testcase"):
            for fl in list(tc.iter("failure")) + list(tc.iter("error")):
                msg = (fl.get("message") or fl.text or "").strip().splitlines()
                return msg[0][:160] if msg else "failure"
    except (OSError, ET.ParseError):
        pass
    return ""


def one(job):
    """Child process: copy, patch, build, run. job = {id, config, tests, old, new, file}.
    Prints one JSON line per test: {test, status: pass|fail|error, note, seconds}."""
    dest = os.path.join(ROOT, job["id"])
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    for d in ("rtl", "dv"):
        shutil.copytree(os.path.join(SNAP, d), os.path.join(dest, d), symlinks=True)

    lock = threading.Lock()

    def out(test, status, note, dt=0.0):
        with lock:
            print(json.dumps({"test": test, "status": status, "note": note, "seconds": dt}),
                  flush=True)

    if not job.get("file"):
        shutil.copytree(os.path.join(dest, "rtl"), os.path.join(dest, "orig", "rtl"))
    else:
        path = os.path.join(dest, job["file"])
        try:
            text = open(path).read()
        except OSError as e:
            for t in job["tests"]:
                out(t, "error", f"file: {e}")
            return
        n = text.count(job["old"])
        if n != 1:
            for t in job["tests"]:
                out(t, "error", f"old text matches {n} times in {job['file']}")
            return
        with open(path, "w") as f:
            f.write(text.replace(job["old"], job["new"]))
        # The unmutated file, for equivalence proofs (orig/<file>).
        os.makedirs(os.path.dirname(os.path.join(dest, "orig", job["file"])), exist_ok=True)
        with open(os.path.join(dest, "orig", job["file"]), "w") as f:
            f.write(text)
    sims = [t for t in job["tests"] if not t.startswith("sby:")]
    for t in job["tests"]:
        if t.startswith("sby:"):
            formal(dest, t, out)
    if not sims:
        return
    sys.path.insert(0, dest)
    spec = importlib.util.spec_from_file_location("fl_dv_run", os.path.join(dest, "dv/run.py"))
    flrun = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(flrun)
    # Source paths relative to the build folder: every copy then generates the same C++ for
    # the modules its fault does not touch, and a compiler cache (OBJCACHE=ccache, see the
    # Makefile) serves those object files from the first copy built.
    args = argparse.Namespace(build_root=os.path.join(dest, "build/sim"), coverage=False,
                              waves=False, trace_build=False, extra=[], replace=[],
                              relative_paths=True)
    try:
        flrun.build(job["config"], args, job.get("build_jobs", BUILD_JOBS))
    except Exception as e:  # a build error is never a kill
        for t in job["tests"]:
            out(t, "error", f"build: {type(e).__name__}: {str(e)[:200]}")
        return
    with lock:
        print(json.dumps({"built": job["config"]}), flush=True)
    seeds = {t: s for t, s, _ in flrun.TESTS}

    def sim(spec_t):
        test, _, seed = spec_t.partition(":")
        seed = int(seed) if seed else seeds.get(test)
        if seed is None:
            out(spec_t, "error", f"{test} has no seed (not in dv/run.py TESTS, none in table)")
            return
        if not os.path.exists(os.path.join(dest, "dv/tests", test + ".py")):
            out(spec_t, "error", f"dv/tests/{test}.py missing")
            return
        _, _, _, ok, dt, note = flrun.run_one(job["config"], test, seed, args)
        res = os.path.join(args.build_root, flrun.cfg_dir(job["config"]), "run", test,
                           "results.xml")
        if "results.xml" in note or "no test ran" in note:
            out(spec_t, "error", note, dt)
        elif ok:
            out(spec_t, "pass", note, dt)
        else:
            out(spec_t, "fail", failure_text(res) or note, dt)

    # The unmutated copy runs every test of its configuration's rows: several at once (each
    # simulation is its own process and its own folder; the thread only waits on it).
    try:
        with concurrent.futures.ThreadPoolExecutor(
                max_workers=max(1, job.get("sim_jobs", 1))) as ex:
            list(ex.map(sim, sims))
    finally:
        # The copy's build (about 200 MB) is not read again: the verdicts are printed above
        # and the compiler cache keeps the object files. Thirty copies would otherwise hold
        # about 6 GB at the end of the run.
        shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)


def formal(dest, spec_t, out):
    """A SymbiYosys proof of the copy (test column sby:<file>.sby, run from the copy's root):
    a failed property is a kill, a proof that passes a survival, anything else an error."""
    sby = spec_t[len("sby:"):]
    if not os.path.exists(os.path.join(dest, sby)):
        out(spec_t, "error", f"{sby} missing")
        return
    t0 = time.time()
    p = subprocess.run(["sby", "-f", sby], cwd=dest, capture_output=True, text=True)
    dt = time.time() - t0
    done = [ln for ln in p.stdout.splitlines() if "DONE (" in ln]
    last = done[-1].split("DONE ")[-1] if done else f"no result (rc {p.returncode})"
    failed = [ln.split("summary:")[-1].strip() for ln in p.stdout.splitlines()
              if "failed assertion" in ln]
    if any("DONE (ERROR" in ln or "DONE (UNKNOWN" in ln or "DONE (TIMEOUT" in ln
           for ln in done) or not done:
        out(spec_t, "error", f"sby: {last}", dt)
    elif any("DONE (FAIL" in ln for ln in done):
        out(spec_t, "fail", (failed[0] if failed else "property failed")[:160], dt)
    else:
        out(spec_t, "pass", "all tasks passed", dt)


def spawn(job, timeout, built=None, wait_for=None):
    """Runs one() in a new session; on a wall-clock time-out the whole session is killed.
    built (an Event) is set once the copy's build is done or the copy has ended; the copy
    starts only once wait_for (an Event) is set."""
    if wait_for is not None:
        wait_for.wait()
    log = os.path.join(ROOT, f"{job['id']}.log")
    t0 = time.time()
    lines = []
    with open(log, "w") as lf:
        p = subprocess.Popen([sys.executable, os.path.abspath(__file__), "--one",
                              json.dumps(job)], stdout=subprocess.PIPE, stderr=lf, text=True,
                             start_new_session=True, cwd=REPO)

        def read():
            for line in p.stdout:
                lines.append(line)
                if built is not None and line.startswith('{"built"'):
                    built.set()
        reader = threading.Thread(target=read, daemon=True)
        reader.start()
        try:
            p.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(p.pid, signal.SIGKILL)
            p.wait()
            reader.join()
            if built is not None:
                built.set()
            return job, {t: ("error", f"wall-clock time-out {timeout} s") for t in job["tests"]}, \
                time.time() - t0
        reader.join()
    if built is not None:
        built.set()
    got = {}
    for line in lines:
        try:
            d = json.loads(line)
        except ValueError:
            continue
        if isinstance(d, dict) and "test" in d:
            got[d["test"]] = (d["status"], d["note"])
    res = {t: got.get(t, ("error", f"no result (exit {p.returncode}, see {log})"))
           for t in job["tests"]}
    return job, res, time.time() - t0


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("ids", nargs="*", help="row ids (default: every row)")
    ap.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 4,
                    help="copies built and run at once (default: one per core)")
    ap.add_argument("--timeout", type=int, default=2400, help="wall-clock seconds per copy")
    ap.add_argument("--one", help=argparse.SUPPRESS)
    ap.add_argument("--sweep", action="store_true",
                    help="run every dv/run.py test of the row's configuration instead of the "
                         "row's test (to find a test that kills a survivor); no verdict")
    ap.add_argument("--record", action="store_true",
                    help="write the outcome into the table's result column")
    a = ap.parse_args()
    if a.one:
        one(json.loads(a.one))
        return 0
    rows = read_table()
    if a.ids:
        unknown = set(a.ids) - {r["id"] for r in rows}
        if unknown:
            ap.error(f"unknown rows: {' '.join(sorted(unknown))}")
        rows = [r for r in rows if r["id"] in a.ids]
    t_all = time.time()
    os.makedirs(ROOT, exist_ok=True)
    snapshot()
    if a.sweep:
        spec = importlib.util.spec_from_file_location("fl_dv_run",
                                                      os.path.join(SNAP, "dv/run.py"))
        flrun = importlib.util.module_from_spec(spec)
        sys.path.insert(0, SNAP)
        spec.loader.exec_module(flrun)
        for r in rows:
            r["test"] = ",".join(t for t, _, cf in flrun.TESTS if r["config"] in cf)
    jobs = []
    cfgs = sorted({r["config"] for r in rows})
    for cfg in cfgs:
        tests = sorted({t for r in rows if r["config"] == cfg for t in r["test"].split(",")})
        # The unmutated copy runs many tests; half the jobs' worth run side by side. Its build
        # runs before any mutant copy's, on the cores of the copies that wait for it.
        jobs.append({"id": "base-" + cfg, "config": cfg, "tests": tests,
                     "sim_jobs": max(1, a.jobs // 2),
                     "build_jobs": max(BUILD_JOBS, a.jobs // len(cfgs))})
    for r in rows:
        jobs.append({"id": r["id"], "config": r["config"], "tests": r["test"].split(","),
                     "file": r["file"], "old": r["old"], "new": r["new"]})
    # A mutant copy starts once the unmutated copy of its configuration is built: with a
    # compiler cache (OBJCACHE=ccache) it then compiles only the files its fault changes.
    built = {cfg: threading.Event() for cfg in cfgs}
    done = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, a.jobs)) as ex:
        futs = []
        for j in jobs:
            ev = built[j["config"]]
            base = j["id"].startswith("base-")
            futs.append(ex.submit(spawn, j, a.timeout, ev if base else None,
                                  None if base else ev))
        for f in concurrent.futures.as_completed(futs):
            job, res, dt = f.result()
            done[job["id"]] = (res, dt)
            st = ", ".join(f"{t} {s}" for t, (s, _) in res.items())
            print(f"  {job['id']:22s} {dt:6.0f} s  {st}", flush=True)
    if a.sweep:
        for r in rows:
            res = done[r["id"]][0]
            base = done["base-" + r["config"]][0]
            kill = [t for t, (st, _) in res.items() if st == "fail" and base[t][0] == "pass"]
            err = [t for t, (st, _) in res.items() if st == "error" or base[t][0] != "pass"]
            print(f"{r['id']}: killed by {' '.join(kill) or '-'}; errors {' '.join(err) or '-'}")
            for t in kill:
                print(f"    {t}: {res[t][1][:120]}")
        return 0
    killed = survived = errors = n_eq = n_wv = 0
    bad_surv = []
    waived = [r["id"] for r in rows if r["expect"].startswith("waive")]
    print()
    print(f"{'id':4s} {'class':8s} {'config':12s} {'test':20s} {'outcome':9s} {'s':>5s}  "
          f"file:line / note")
    for r in rows:
        base = done["base-" + r["config"]][0][r["test"]]
        res, dt = done[r["id"]]
        status, note = res[r["test"]]
        if base[0] != "pass":
            outcome, note = "error", f"unmutated copy: {base[0]} ({base[1]})"
        else:
            outcome = {"fail": "killed", "pass": "survived"}.get(status, "error")
        if outcome == "killed":
            killed += 1
        elif outcome == "survived":
            survived += 1
            if r["expect"].startswith("equivalent"):
                outcome = "survived (equivalent)"
                n_eq += 1
            elif r["expect"].startswith("waive"):
                outcome = "survived (waived)"
                n_wv += 1
            else:
                bad_surv.append(r["id"])
        else:
            errors += 1
        r["outcome"] = outcome
        print(f"{r['id']:4s} {r['class']:8s} {r['config']:12s} {r['test'][:20]:20s} {outcome:9s} "
              f"{dt:5.0f}  {r['file']}:{r['line']}  {note[:100]}")
    print(f"total time {time.time() - t_all:.0f} s")
    print(f"{killed} killed, {survived} survived, {errors} errors "
          f"({n_eq} of the survivors proved equivalent, {n_wv} waived)")
    if a.record:
        record({r["id"]: r["outcome"] for r in rows})
    fail = errors > 0 or bad_surv or len(waived) > 2
    if bad_surv:
        print("survivors neither equivalent nor waived: " + " ".join(bad_surv))
    if len(waived) > 2:
        print(f"more than two waivers: {' '.join(waived)}")
    return 1 if fail else 0


def record(outcome):
    with open(TABLE) as f:
        lines = f.read().split("\n")
    head = None
    for i, line in enumerate(lines):
        if not line or line.startswith("#"):
            continue
        cols = line.split("\t")
        if head is None:
            head = cols
            continue
        if cols[0] in outcome:
            cols[head.index("result")] = outcome[cols[0]]
            lines[i] = "\t".join(cols)
    with open(TABLE, "w") as f:
        f.write("\n".join(lines))


if __name__ == "__main__":
    sys.exit(main())
