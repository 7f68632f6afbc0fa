#!/usr/bin/env python3
"""Code and functional coverage report of a `dv/run.py --coverage` run.

Merges every test's Verilator coverage data of both configurations (coverage.dat.gz, as
dv/run.py leaves it; verilator_coverage reads each through a pipe),
counts line, branch and toggle points apart (--filter-type), keeps the RTL files only (lcov
--extract),
drops the points listed in dv/coverage/exclusions.txt, prints lcov's figures, the 20
least-covered RTL files and the test plan's cover points (build root's coverage.json) as
hit/missed. A parameterized module gets one Verilator module name per parameter set; its
points are merged per source position, so a branch counts as covered when either
configuration takes it. What the figures count: line, Verilator's line points of procedural
code (a statement block entered); branch, each arm of an if or case; toggle, each bit of each
design signal up to 256 bits wide in each direction (0 to 1 and 1 to 0), from signals and
ports. Line and branch have the statement of work's target; toggle has none and is reported
only. Exits non-zero when a test left no coverage data, an exclusion has no reason or matches
nothing, a line or branch figure is below the target, or a cover point bin is missed.

  python dv/coverage/report.py --build-root build/coverage
"""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "../.."))
sys.path.insert(0, REPO)

from dv.run import CONFIGS, TESTS, cfg_dir  # noqa: E402

TARGET = 90.0
# Figures with the statement of work's target; the toggle figure is reported only.
TARGETED = ("line", "branch")


def sh(*cmd):
    p = subprocess.run(cmd, capture_output=True, text=True)
    if p.returncode != 0:
        sys.exit(f"failed: {' '.join(cmd)}\n{p.stdout}{p.stderr}")
    return p.stdout


def merge_compressed(dst, paths):
    """verilator_coverage --write dst over the compressed files: each is read through a named
    pipe fed by gzip, so the raw data (about 40 MB a test) never lands on disk."""
    with tempfile.TemporaryDirectory(prefix="flcov") as tmp:
        pipes, feeders = [], []
        for i, p in enumerate(paths):
            fifo = os.path.join(tmp, f"{i}.dat")
            os.mkfifo(fifo)
            pipes.append(fifo)
            feeders.append(subprocess.Popen(["sh", "-c", 'exec gzip -dc "$0" > "$1"', p, fifo]))
        r = subprocess.run(["verilator_coverage", "--write", dst] + pipes,
                           capture_output=True, text=True)
        bad = []
        for p, f in zip(paths, feeders):
            try:
                if f.wait(timeout=60) != 0:
                    bad.append(p)
            except subprocess.TimeoutExpired:  # a pipe that was never opened
                f.kill()
                f.wait()
                bad.append(p)
        if r.returncode != 0 or bad:
            sys.exit(f"failed: verilator_coverage --write {dst} ({len(paths)} files)\n"
                     f"{r.stdout}{r.stderr}" + "".join(f"not read: {p}\n" for p in bad))


def normalize(src, dst):
    """One point per source position: drop the parameter suffix of the module name
    (fl_x__N7 -> fl_x) and the instance path, so verilator_coverage adds them up."""
    with open(src, errors="replace") as f, open(dst, "w") as o:
        for ln in f:
            if ln.startswith("C '"):
                ln = re.sub(r"(\x01page\x02[^\x01']*?)__[^\x01']*", r"\1", ln)
                ln = re.sub(r"\x01h\x02[^\x01']*", "", ln)
            o.write(ln)


def function_lines(path, name):
    """First and last line of 'function ... name;' up to its endfunction, or None."""
    lo = None
    for n, ln in enumerate(open(path), 1):
        if lo is None and re.search(r"\bfunction\b.*\b" + re.escape(name) + r"\s*;", ln):
            lo = n
        elif lo is not None and re.search(r"\bendfunction\b", ln):
            return lo, n
    return None


def read_exclusions(path):
    """Lines 'rtl/file.v:first[-last] reason' or 'rtl/file.v function NAME reason'
    (the whole function); '#' starts a comment."""
    out, bad = [], []
    for n, ln in enumerate(open(path), 1):
        ln = ln.split("#")[0].strip()
        if not ln:
            continue
        parts = ln.split(None, 1)
        m = re.fullmatch(r"([^:]+):(\d+)(?:-(\d+))?", parts[0])
        f = re.fullmatch(r"function\s+(\w+)\s+(.+)", parts[1]) if len(parts) > 1 else None
        src = os.path.join(REPO, parts[0].split(":")[0])
        rng = None
        if m and len(parts) > 1:
            rng = (int(m.group(2)), int(m.group(3) or m.group(2))), parts[1]
        elif f and os.path.exists(src):
            lines = function_lines(src, f.group(1))
            rng = (lines, f.group(2)) if lines else None
        if not rng or not rng[0]:
            bad.append(f"{path}:{n}: needs 'file:first[-last] reason' or "
                       "'file function NAME reason' naming an existing function")
            continue
        out.append([src, rng[0][0], rng[0][1], rng[1], 0])
    return out, bad


def apply_exclusions(src, dst, excl):
    """Drops DA/BRDA records inside an exclusion and the stale per-file totals."""
    sf = None
    with open(src) as f, open(dst, "w") as o:
        for ln in f:
            if ln.startswith("SF:"):
                sf = ln[3:].strip()
            elif ln.startswith(("LF:", "LH:", "BRF:", "BRH:")):
                continue
            elif ln.startswith(("DA:", "BRDA:")):
                line = int(ln.split(":", 1)[1].split(",")[0])
                hit = [e for e in excl if e[0] == sf and e[1] <= line <= e[2]]
                for e in hit:
                    e[4] += 1
                if hit:
                    continue
            o.write(ln)


def per_file(info):
    """{file: [lines, lines hit, branches, branches hit]} from DA/BRDA records."""
    out, sf = {}, None
    for ln in open(info):
        if ln.startswith("SF:"):
            sf = os.path.relpath(ln[3:].strip(), REPO)
            out.setdefault(sf, [0, 0, 0, 0])
        elif ln.startswith("DA:"):
            out[sf][0] += 1
            out[sf][1] += int(ln.split(",")[1]) > 0
        elif ln.startswith("BRDA:"):
            cnt = ln.strip().split(",")[3]
            out[sf][2] += 1
            out[sf][3] += cnt not in ("-", "0")
    return out


def pct(hit, tot):
    return 100.0 * hit / tot if tot else 100.0


def read_known_misses(errors):
    """dv/coverage/known_misses.txt: {point: (set of bins, reason)}; a line without a reason is
    an error."""
    out = {}
    path = os.path.join(REPO, "dv/coverage/known_misses.txt")
    if not os.path.exists(path):
        return out
    with open(path) as f:
        for n, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                errors.append(f"known_misses.txt line {n}: no reason")
                continue
            out[parts[0]] = (set(parts[1].split(",")), parts[2])
    return out


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--build-root", default=os.path.join(REPO, "build/coverage"))
    ap.add_argument("--configs", nargs="+", default=CONFIGS,
                    help="configurations of the run (camera_soc or camera-soc)")
    ap.add_argument("--exclusions", default=os.path.join(REPO, "dv/coverage/exclusions.txt"))
    args = ap.parse_args()
    root = os.path.abspath(args.build_root)
    out = os.path.join(root, "report")
    os.makedirs(out, exist_ok=True)
    errors = []

    configs = [c.replace("_", "-") for c in args.configs]
    dats = []
    for c in configs:
        for t, _, cfs in TESTS:
            if c in cfs:
                p = os.path.join(root, cfg_dir(c), "run", t, "coverage.dat.gz")
                if os.path.exists(p):
                    dats.append(p)
                else:
                    errors.append(f"no coverage data: {c} {t}")
    if not dats:
        sys.exit("no coverage data at all under " + root)
    merge_compressed(os.path.join(out, "tests.dat"), dats)
    normalize(os.path.join(out, "tests.dat"), os.path.join(out, "norm.dat"))
    sh("verilator_coverage", "--write", os.path.join(out, "merged.dat"),
       os.path.join(out, "norm.dat"))
    for f in ("tests.dat", "norm.dat"):
        os.remove(os.path.join(out, f))

    excl, bad = read_exclusions(args.exclusions)
    errors += bad
    figures = {}
    files = {}
    for kind in ("line", "branch", "toggle"):
        raw = os.path.join(out, f"{kind}.info")
        rtl = os.path.join(out, f"{kind}_rtl.info")
        sh("verilator_coverage", "--filter-type", kind, "--write-info", raw,
           os.path.join(out, "merged.dat"))
        sh("lcov", "--quiet", "--rc", "branch_coverage=1", "--extract", raw,
           os.path.join(REPO, "rtl", "*"), "-o", rtl)
        apply_exclusions(rtl, rtl + ".tmp", excl)
        sh("lcov", "--quiet", "--rc", "branch_coverage=1", "--add-tracefile", rtl + ".tmp",
           "-o", os.path.join(out, f"{kind}_final.info"))
        s = sh("lcov", "--summary", "--rc", "branch_coverage=1",
               os.path.join(out, f"{kind}_final.info"))
        # lcov keeps a toggle point as a branch record (BRDA, one per bit and direction).
        key = "lines" if kind == "line" else "branches"
        m = re.search(key + r"\.*: ([\d.]+)% \((\d+) of (\d+)", s)
        if not m:
            errors.append(f"no {kind} coverage points in the data")
            figures[kind] = (0.0, 0, 0)
            continue
        figures[kind] = (float(m.group(1)), int(m.group(2)), int(m.group(3)))
        for f, v in per_file(os.path.join(out, f"{kind}_final.info")).items():
            r = files.setdefault(f, [0, 0, 0, 0, 0, 0])
            if kind == "line":
                r[0], r[1] = v[0], v[1]
            elif kind == "branch":
                r[2], r[3] = v[2], v[3]
            else:
                r[4], r[5] = v[2], v[3]
    # The HTML view is a reading aid: it needs the sources as simulated, so an edited file
    # only costs the view, not the figures.
    p = subprocess.run(["genhtml", "--quiet", "--rc", "branch_coverage=1", "-o",
                        os.path.join(out, "html"), os.path.join(out, "line_final.info")],
                       capture_output=True, text=True)
    if p.returncode != 0:
        print("warning: no HTML view (genhtml: " + (p.stderr.strip().splitlines() or ["?"])[0]
              + ")")
    for e in excl:
        if e[4] == 0:
            errors.append(f"exclusion matches no point: {os.path.relpath(e[0], REPO)}:{e[1]}")

    print(f"coverage data: {len(dats)} tests, configurations {', '.join(configs)}")
    print(f"exclusions: {len(excl)} ranges, {sum(e[4] for e in excl)} records "
          f"({os.path.relpath(args.exclusions, REPO)})")
    for kind, (p, h, t) in figures.items():
        if kind not in TARGETED:
            print(f"RTL {kind} coverage: {p:.1f} % ({h} of {t}), no target")
            continue
        flag = "" if p >= TARGET else f"   BELOW TARGET {TARGET:.0f} %"
        print(f"RTL {kind} coverage: {p:.1f} % ({h} of {t}){flag}")
        if p < TARGET:
            errors.append(f"{kind} coverage {p:.1f} % below {TARGET:.0f} %")

    print("\n20 least-covered RTL files (by line coverage)")
    print(f"{'file':36s} {'lines':>7s} {'uncov':>6s} {'branch':>7s} {'uncov':>6s} "
          f"{'toggle':>7s} {'uncov':>6s}")
    rank = sorted(files.items(), key=lambda kv: (pct(kv[1][1], kv[1][0]), kv[1][1] - kv[1][0]))
    for f, (lt, lh, bt, bh, tt, th) in rank[:20]:
        print(f"{f:36s} {pct(lh, lt):6.1f}% {lt - lh:6d} {pct(bh, bt):6.1f}% {bt - bh:6d} "
              f"{pct(th, tt):6.1f}% {tt - th:6d}")

    print("\ntest plan cover points (merged over tests and configurations)")
    cj = os.path.join(root, "coverage.json")
    if not os.path.exists(cj):
        errors.append("no functional coverage (coverage.json)")
    else:
        known = read_known_misses(errors)
        for pt, bins in sorted(json.load(open(cj)).items()):
            miss = [b for b, h in bins.items() if not h]
            listed = known.get(pt, (set(), ""))[0]
            print(f"  {pt:24s} {len(bins) - len(miss):3d} of {len(bins):3d} hit"
                  + (f"; missed: {', '.join(miss)}" if miss else ""))
            new_miss = [b for b in miss if b not in listed]
            if new_miss:
                errors.append(f"cover point {pt}: {len(new_miss)} bins missed")
            if set(miss) & listed:
                print(f"    known miss (README.md, Known issues): {known[pt][1]}")
            stale = sorted(listed - set(miss))
            if stale:
                print(f"    stale known-miss entry, bins now hit: {', '.join(stale)}")
    print(f"\nreport: {os.path.relpath(out, REPO)} (html/index.html, *_final.info)")
    for e in errors:
        print("FAIL: " + e)
    print("coverage: " + ("FAILED" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
