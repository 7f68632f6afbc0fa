#!/usr/bin/env python3
"""Summary of one OpenROAD flow run of fl_ddrc: cells, area, worst slack per clock, worst paths.

Usage: report.py RUN_DIR NICKNAME [--routed] [--paths N]

RUN_DIR is the flow's WORK_HOME (build/syn/<config>), NICKNAME its DESIGN_NICKNAME. Without
--routed the timing is the floorplan's (after synthesis, before placement; setup only); with
--routed it is the final report's (setup and hold, all corners). The worst paths come from
the floorplan hook syn/worst_paths.tcl: the worst path of each distinct pair of start and end
signals (all [n] indices and flop suffixes dropped), N of them. A missing report, section or value is an error.
"""
import argparse
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report: {path}")
    return path.read_text()


def section(text, title, path):
    """Body of the report_metrics section whose heading ends with title."""
    pat = re.compile(r"^=+\n[^\n]*" + re.escape(title) + r"\n-+\n(.*?)(?=^=+\n|\Z)",
                     re.M | re.S)
    m = pat.search(text)
    if not m:
        raise ReportError(f"{path}: no section '{title}'")
    return m.group(1)


def synth_stat(path):
    text = read(path)
    cells = re.search(r"^\s*(\d+)\s+[\d.E+e-]*\s*cells$", text, re.M)
    if not cells:
        cells = re.search(r"Number of cells:\s+(\d+)", text)
    area = re.search(r"Chip area for (?:top )?module '[^']+':\s+([\d.]+)", text)
    if not cells or not area:
        raise ReportError(f"{path}: cell count or chip area not found")
    return int(cells.group(1)), float(area.group(1))


def stage_metrics(path, stage):
    data = json.loads(read(path))
    out = {}
    for key in ("design__instance__count", "design__instance__area",
                "design__instance__count__macros", "design__instance__utilization"):
        full = f"{stage}__{key}"
        if full not in data:
            raise ReportError(f"{path}: no metric {full}")
        out[key] = data[full]
    return out


def worst_per_group(body, path):
    """Worst path of each path group in a report_checks section: group -> (slack, start, end)."""
    groups = {}
    for chunk in body.split("Startpoint: ")[1:]:
        start = chunk.split("\n", 1)[0].strip()
        end = re.search(r"^Endpoint: (.*)$", chunk, re.M)
        group = re.search(r"^Path Group: (.+)$", chunk, re.M)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", chunk, re.M)
        if not (end and group and slack):
            raise ReportError(f"{path}: a path without endpoint, group or slack")
        corner = re.search(r"^Corner: (\S+)", chunk, re.M)
        value = float(slack.group(1))
        name = group.group(1).strip()
        if name not in groups or value < groups[name][0]:
            groups[name] = (value, start, end.group(1).strip(),
                            corner.group(1) if corner else "-")
    return groups


def clocks(text, path):
    body = section(text, "report_clock_min_period", path)
    found = re.findall(r"^(\S+) period_min = ([\d.]+) fmax = ([\d.]+)", body, re.M)
    if not found:
        raise ReportError(f"{path}: no clock in report_clock_min_period")
    return [(name, float(pmin), float(fmax)) for name, pmin, fmax in found]


def print_timing(text, path, kind, clock_list):
    body = section(text, f"report_checks -path_delay {kind}", path)
    groups = worst_per_group(body, path)
    label = "setup" if kind == "max" else "hold"
    print(f"worst {label} slack per path group (ps; a clock's group holds the paths it "
          f"captures, 'path delay' the clock crossings bounded by set_max_delay):")
    missing = []
    for name, _, _ in clock_list:
        if name not in groups:
            missing.append(name)
            continue
        slack, start, end, corner = groups.pop(name)
        print(f"  {name:14s} {slack:10.2f}  corner {corner}  {start} -> {end}")
    for name, (slack, start, end, corner) in sorted(groups.items()):
        print(f"  {name:14s} {slack:10.2f}  corner {corner}  {start} -> {end}")
    if missing:
        raise ReportError(f"{path}: no {label} path reported for clock(s) {' '.join(missing)}")


def signal(name):
    """Register or port name without the pin, the [n] indices and the flop cell suffix."""
    name = name.replace("\\", "")
    name = re.sub(r"/\w+$", "", name)
    name = re.sub(r"\$_\w+_$", "", name)
    name = re.sub(r"\[\d+\]", "", name)
    return name


def summary_paths(path):
    """(slack, startpoint, endpoint) of each line of a report_checks -format summary table."""
    rows = []
    for line in read(path).splitlines():
        m = re.match(r"^(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+(-?[\d.]+)$", line)
        if m:
            rows.append((float(m.group(3)), m.group(1), m.group(2)))
    if not rows:
        raise ReportError(f"{path}: no paths")
    return rows


def print_paths(reports, count):
    rows = summary_paths(reports / "2_worst_paths_summary.rpt")
    details = {}
    data = json.loads(read(reports / "2_worst_paths.json"))
    for check in data.get("checks", []):
        details[check["endpoint"]] = check
    pairs = {}
    for slack, start, end in sorted(rows):
        key = (signal(start), signal(end))
        if key in pairs:
            pairs[key][3] += 1
        else:
            pairs[key] = [slack, start, end, 1]
    worst = sorted(pairs.values())[:count]
    print(f"{len(worst)} worst setup paths, one per start/end signal pair (from the "
          f"{len(rows)} worst endpoints; ps):")
    for rank, (slack, start, end, same) in enumerate(worst, 1):
        check = details.get(end)
        if check:
            extra = (f"arrival {check['data_arrival_time'] * 1e12:7.1f}  "
                     f"cells {len(check.get('source_path', [])) // 2:3d}  "
                     f"clocks {check.get('source_clock', '?')} -> "
                     f"{check.get('target_clock', '?')}")
        else:
            extra = "(not in the JSON report)"
        print(f"{rank:3d}. slack {slack:8.2f}  {extra}  endpoints of this pair: {same}")
        print(f"     from {start}")
        print(f"     to   {end}")


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("run_dir", type=Path)
    ap.add_argument("nickname")
    ap.add_argument("--routed", action="store_true")
    ap.add_argument("--paths", type=int, default=10)
    args = ap.parse_args()
    reports = args.run_dir / "reports" / "asap7" / args.nickname / "base"
    logs = args.run_dir / "logs" / "asap7" / args.nickname / "base"
    try:
        cells, area = synth_stat(reports / "synth_stat.txt")
        print(f"{args.nickname}: synthesis {cells} cells, {area:.1f} um2 (Yosys, macros included)")
        if args.routed:
            stage, rpt, metrics = "finish", reports / "6_finish.rpt", logs / "6_report.json"
        else:
            stage, rpt = "floorplan", reports / "2_floorplan_final.rpt"
            metrics = logs / "2_1_floorplan.json"
        m = stage_metrics(metrics, stage)
        print(f"{stage}: {m['design__instance__count']} instances "
              f"({m['design__instance__count__macros']} macros), "
              f"{m['design__instance__area']:.1f} um2, "
              f"utilization {m['design__instance__utilization']:.3f}")
        text = read(rpt)
        tns = re.search(r"^tns max (\S+)", section(text, "report_tns", rpt), re.M)
        wns = re.search(r"^worst slack max (\S+)", section(text, "report_worst_slack", rpt),
                        re.M)
        if not tns or not wns:
            raise ReportError(f"{rpt}: no tns or worst slack value")
        print(f"setup: worst slack {float(wns.group(1)):.2f} ps, "
              f"total negative slack {float(tns.group(1)):.2f} ps")
        clock_list = clocks(text, rpt)
        for name, pmin, fmax in clock_list:
            print(f"  clock {name}: minimum period {pmin:.2f} ps (fmax {fmax:.2f} MHz)")
        print_timing(text, rpt, "max", clock_list)
        if args.routed:
            hold = re.search(r"^worst slack min (\S+)", section(text, "report_worst_slack", rpt),
                             re.M)
            if not hold:
                raise ReportError(f"{rpt}: no hold worst slack value")
            print(f"hold: worst slack {float(hold.group(1)):.2f} ps")
            print_timing(text, rpt, "min", clock_list)
        else:
            print_paths(reports, args.paths)
    except (ReportError, KeyError, ValueError) as err:
        print(f"report.py: {err}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
