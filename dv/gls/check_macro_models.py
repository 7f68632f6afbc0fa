#!/usr/bin/env python3
"""Check of the gate-level macro models (dv/gls/asap7_macros_gls.v), in Icarus.

Usage: check_macro_models.py [--models FILE] [--build-root DIR] [--cycles N]

1. Every macro of syn/asap7_macros.txt has a model whose pins (names, directions, widths) are
   those of the macro's LEF in the flow's platform ($FLOW_HOME/platforms/asap7/lef).
2. dv/gls/fl_ram_models_tb.v: the ASAP7 RAM wrappers tiled onto the models against the generic
   RAMs of rtl/common (renamed copies in the build folder), random traffic, for RAM sizes that
   together make the wrappers instantiate every macro, and the sizes of the shipped
   configurations' macro RAMs; each case names the macro size it expects the wrapper to pick.
3. dv/gls/fl_ram_models_xtb.v: directed checks of the unknown-value and hold behaviour.
--models runs the same checks on another copy of the models (a planted fault). Exit status 0
only when every check passed.
"""
import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
LEF = FLOW_HOME / "platforms" / "asap7" / "lef"
TECH = REPO / "rtl" / "tech" / "asap7"

# (wrapper, depth, width, the macro it must tile onto). The first twelve are each macro's own
# size; then banked and sliced tilings, and doorbell-cam's read reorder buffer line RAM.
CASES = [
    ("sp", 64, 21, "fakeram7_64x21"), ("sp", 64, 25, "fakeram7_64x25"),
    ("sp", 64, 28, "fakeram7_64x28"), ("sp", 64, 256, "fakeram7_64x256"),
    ("sp", 128, 64, "fakeram7_128x64"), ("sp", 256, 32, "fakeram7_256x32"),
    ("sp", 256, 34, "fakeram7_256x34"), ("sp", 256, 256, "fakeram7_256x256"),
    ("sp", 2048, 39, "fakeram7_2048x39"), ("1r1w", 32, 46, "fakeregfile_32x46"),
    ("1r1w", 64, 64, "fakeregfile_64x64"), ("1r1w", 128, 64, "fakeregfile_128x64"),
    ("sp", 200, 50, "fakeram7_128x64"), ("1r1w", 100, 70, "fakeregfile_128x64"),
    ("1r1w", 16, 256, "fakeregfile_64x64"),
]


def run(cmd, cwd):
    res = subprocess.run(cmd, cwd=cwd, capture_output=True, text=True)
    return res.returncode, res.stdout + res.stderr


def lef_pins(macro):
    """{pin: (direction, width)} of a macro's LEF; bus bits name[i] are one pin."""
    path = LEF / f"{macro}.lef"
    if not path.is_file():
        sys.exit(f"check_macro_models.py: no LEF {path}")
    pins = {}
    for name, body in re.findall(r"^\s*PIN\s+(\S+)(.*?)^\s*END\s+\1", path.read_text(),
                                 re.M | re.S):
        use = re.search(r"\bUSE\s+(\w+)", body)
        if use and use.group(1) in ("POWER", "GROUND"):
            continue
        direction = re.search(r"\bDIRECTION\s+(\w+)", body).group(1).lower()
        base = re.sub(r"\[\d+\]$", "", name)
        width = pins.get(base, (direction, 0))[1] + 1
        pins[base] = (direction, width)
    return pins


def model_pins(text, macro):
    """{pin: (direction, width)} of a macro's model (its FL_GLS_* line and the macro body)."""
    m = re.search(r"^`(FL_GLS_FAKERAM7|FL_GLS_FAKEREGFILE)\(" + macro + r",\s*(\d+),\s*(\d+)\)",
                  text, re.M)
    if not m:
        return None
    kind, depth, width = m.group(1), int(m.group(2)), int(m.group(3))
    body = re.search(r"`define " + kind + r"\(NAME, D, W\)(.*?)\);", text, re.S).group(1)
    aw = (depth - 1).bit_length()
    pins = {}
    for d, rng, name in re.findall(r"(input|output)\s+wire\s+(\[[^\]]*\])?\s*(\w+)", body):
        w = 1
        if rng:
            w = aw if "$clog2(D)" in rng else width if "W-1" in rng else None
        pins[name] = (d, w)
    return pins


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--models", type=Path, default=REPO / "dv" / "gls" / "asap7_macros_gls.v")
    ap.add_argument("--build-root", type=Path, default=REPO / "build" / "gls" / "models")
    ap.add_argument("--cycles", type=int, default=3000)
    args = ap.parse_args()
    models = args.models.resolve()
    bdir = args.build_root.resolve()
    bdir.mkdir(parents=True, exist_ok=True)
    fails = []

    macros = [ln.strip() for ln in (REPO / "syn" / "asap7_macros.txt").read_text().splitlines()
              if ln.strip() and not ln.startswith("#")]
    text = models.read_text()
    for macro in macros:
        got, want = model_pins(text, macro), lef_pins(macro)
        if got != want:
            fails.append(f"pins of {macro}: model {got}, LEF {want}")
    print(f"pins: {len(macros)} macros of syn/asap7_macros.txt against their LEF: "
          f"{'FAIL' if fails else 'PASS'}")

    # The generic RAMs under other names, so that both RAMs of a kind compile together.
    refs = []
    for kind in ("sp", "1r1w"):
        src = (REPO / "rtl" / "common" / f"fl_ram_{kind}.v").read_text()
        src, n = re.subn(rf"^module fl_ram_{kind}\b", f"module fl_ref_ram_{kind}", src, flags=re.M)
        if n != 1:
            sys.exit(f"check_macro_models.py: no module fl_ram_{kind} in rtl/common")
        refs.append(bdir / f"fl_ref_ram_{kind}.v")
        refs[-1].write_text(src)
    srcs = [str(models)] + [str(TECH / f) for f in ("fl_ram_sp.v", "fl_ram_sp_macro.v",
                                                     "fl_ram_1r1w.v", "fl_ram_1r1w_macro.v")]
    srcs += [str(r) for r in refs]
    covered = set()
    for i, (kind, depth, width, macro) in enumerate(CASES):
        top = "fl_ram_models_tb"
        params = {"KIND": 0 if kind == "sp" else 1, "DEPTH": depth, "WIDTH": width,
                  "CYCLES": args.cycles, "SEED": 11 + i}
        vvp = bdir / f"tb_{kind}_{depth}x{width}.vvp"
        rc, out = run(["iverilog", "-g2012", "-gno-specify", f"-I{TECH}", "-o", str(vvp)]
                      + [f"-P{top}.{k}={v}" for k, v in params.items()]
                      + srcs + [str(REPO / "dv" / "gls" / f"{top}.v")], bdir)
        if rc == 0:
            rc, out = run(["vvp", "-n", str(vvp)], bdir)
        tiling = re.search(r"use_macro (\d+), (\d+) x (\d+) macros of (\d+) x (\d+)", out)
        picked = None
        if tiling and tiling.group(1) == "1":
            picked = f"{'fakeram7' if kind == 'sp' else 'fakeregfile'}_" \
                     f"{tiling.group(4)}x{tiling.group(5)}"
        ok = rc == 0 and re.search(r"^PASS:", out, re.M) and picked == macro
        if ok:
            covered.add(macro)
        else:
            fails.append(f"fl_ram_{kind} {depth} x {width}")
        summary = [ln for ln in out.splitlines() if re.match(r"(PASS|FAIL)", ln)]
        print(f"fl_ram_{kind} {depth} x {width} on {picked}: {'PASS' if ok else 'FAIL'}"
              f" ({'; '.join(summary[:3]) or out.strip()[-300:]})")
    missing = sorted(set(macros) - covered)
    if missing:
        fails.append(f"macros not exercised: {' '.join(missing)}")

    vvp = bdir / "xtb.vvp"
    rc, out = run(["iverilog", "-g2012", "-gno-specify", "-o", str(vvp), str(models),
                   str(REPO / "dv" / "gls" / "fl_ram_models_xtb.v")], bdir)
    if rc == 0:
        rc, out = run(["vvp", "-n", str(vvp)], bdir)
    ok = rc == 0 and re.search(r"^PASS:", out, re.M)
    if not ok:
        fails.append("directed checks")
    lines = [ln for ln in out.splitlines() if ln.startswith(("PASS", "FAIL"))]
    print("directed checks (fl_ram_models_xtb.v): " + ("PASS" if ok else "FAIL") + "\n  "
          + "\n  ".join(lines[:12] or [out.strip()[-300:]]))

    print(f"check_macro_models.py ({models}): " + ("PASS" if not fails else
                                                    "FAIL: " + "; ".join(fails)))
    return 0 if not fails else 1


if __name__ == "__main__":
    sys.exit(main())
