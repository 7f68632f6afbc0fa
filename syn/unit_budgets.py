#!/usr/bin/env python3
"""Input and output delay budgets of every unit port, taken from the flattened top level.

Usage: unit_budgets.py CONFIG OUT_DIR [--json FILE] [--ps-per-level PS] [--boundaries FILE]

Yosys reads fl_ddrc with rtl/cfg/CONFIG.f (generic cells), flattens it, keeps the unit port
nets by name (slang names them <instance>.<port>) and maps it to generic two-input gates. On
that netlist every net gets
  arrival   the most logic levels from a flop output or a chip input to the net, and
  required  the most logic levels from the net to a flop input or a chip output,
counting every gate as one level and inverters and buffers as none. For each port of each unit
(syn/unit_params.py lists the units; a repeated unit takes the worst of its instances) the
budget is what the rest of the top level uses of the cycle at that port:
  input   BUDGET_REG + PS_PER_LEVEL * arrival   (the driving side's share)
  output  BUDGET_REG + PS_PER_LEVEL * required  (the receiving side's share)
where a path from or to a chip port starts from that port's own budget (IO_PCT of its clock's
period, as syn/fl_ddrc.sdc sets it) plus the wire BUDGET_WIRE. The worst bit of a port gives
the port's budget, capped at CAP_PCT of the port clock's period (capped ports are listed, and
so is every port whose top-level path, both sides together, exceeds the period).
The arrival seen at an input includes a path through the unit itself only where the unit's
own output comes back to it through the top level's logic. A port with a combinational path
from or to a chip port (any path, not only the worst) is chip-facing: a line
  chip in|out PORT CHIP_PORT...
after the budgets names those chip ports, whose interfaces' minimum delay, driving cell and load
the SDC applies to it. Writes OUT_DIR/<run name>.txt, the format syn/fl_ddrc.sdc reads
(fl_unit_port_delays).
With --boundaries, also writes FILE: every port of every subsystem of fl_ddrc (fl_ddrc_port,
fl_ddrc_req, fl_ddrc_queue, fl_ddrc_cmd) with the logic levels between the port and the
nearest flop or chip input on its driving side (the worst bit and instance): 0 from a flop is
a registered boundary signal (inverters and buffers count no level), more is combinational.
"""
import argparse
import json
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import unit_params  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
# Registered boundary: clock-to-Q of DFFHQx4 at the slow corner (about 60 ps) plus the wire and
# repeaters between two units (190 ps, a route of about 300 um, the side of the doorbell-cam
# core at 40 % utilization); on the receiving side setup (about 40 ps) plus the same wire.
BUDGET_WIRE = 190
BUDGET_REG = 250
# One generic gate level at the slow corner with its share of wire (see --ps-per-level).
PS_PER_LEVEL = 30
IO_PCT = 0.2
CAP_PCT = 0.6
PERIODS = {"core_clk": 2500, "s_axi_aclk0": 2000, "apb_pclk": 10000}
FREE = {"$_NOT_", "$_BUF_"}


def port_clock(port):
    """The clock a unit port is timed against, by the rule of fl_port_clock in the SDC."""
    if port.startswith("s_axi_"):
        return "s_axi_aclk0"
    if port.startswith("s_apb_") or port in ("apb_presetn", "apb_rst"):
        return "apb_pclk"
    return "core_clk"


def chip_budget(port):
    """External delay of a chip port (syn/fl_ddrc.sdc, fl_top_port_delays), ps."""
    return IO_PCT * PERIODS[port_clock(port)]


def flatten(config, json_path):
    script = (f"read_slang --timescale 1ns/1ps -D SYNTHESIS --ignore-assertions --top fl_ddrc "
              f"-f rtl/cfg/{config}.f -f rtl/fl_ddrc.f; hierarchy -top fl_ddrc; proc; "
              f"opt -fast; wreduce; alumacc; opt -fast; memory; opt -fast; techmap; opt -fast; "
              f"write_json {json_path}")
    res = subprocess.run(["yosys", "-q", "-p", script], cwd=ROOT, capture_output=True,
                         text=True)
    if res.returncode != 0:
        sys.exit(f"unit_budgets.py: yosys failed:\n{res.stdout[-4000:]}{res.stderr[-4000:]}")


def levels(module):
    """Per net bit: (arrival levels, from a chip port or None) and (required levels, to a chip
    port or None), over the generic gate netlist."""
    drivers = {}
    loads = defaultdict(list)
    comb = []
    seq_d, seq_q = set(), set()
    for name, cell in module["cells"].items():
        kind = cell["type"]
        dirs = cell["port_directions"]
        ins = [b for p, bits in cell["connections"].items() if dirs[p] == "input"
               for b in bits if isinstance(b, int)]
        outs = [b for p, bits in cell["connections"].items() if dirs[p] == "output"
                for b in bits if isinstance(b, int)]
        if not kind.startswith("$_") or "DFF" in kind or "LATCH" in kind or "SR_" in kind:
            seq_d.update(ins)
            seq_q.update(outs)
            continue
        if len(outs) != 1:
            sys.exit(f"unit_budgets.py: gate {name} ({kind}) with {len(outs)} outputs")
        cost = 0 if kind in FREE else 1
        comb.append((ins, outs[0], cost))
        drivers[outs[0]] = len(comb) - 1
        for b in ins:
            loads[b].append(len(comb) - 1)
    chip_in, chip_out = {}, {}
    for pname, port in module["ports"].items():
        for b in port["bits"]:
            if isinstance(b, int):
                (chip_in if port["direction"] == "input" else chip_out)[b] = pname
    # Arrival in topological order (Kahn), ps: flop output BUDGET_REG, chip input its budget
    # plus the wire; each level adds PS_PER_LEVEL later (levels kept as an integer here).
    arrival = {}
    for b in seq_q:
        arrival[b] = (0.0, None)
    for b, pname in chip_in.items():
        arrival[b] = (0.0, pname)
    indeg = [sum(1 for b in ins if b in drivers) for ins, _, _ in comb]
    ready = [i for i, d in enumerate(indeg) if d == 0]
    order = []
    while ready:
        i = ready.pop()
        order.append(i)
        out = comb[i][1]
        for j in loads.get(out, []):
            indeg[j] -= 1
            if indeg[j] == 0:
                ready.append(j)
    if len(order) != len(comb):
        sys.exit("unit_budgets.py: combinational loop in the flattened netlist")
    return comb, order, arrival, seq_d, chip_out


def budgets_per_bit(module, ps_per_level):
    comb, order, start, seq_d, chip_out = levels(module)

    def worse(a, b):
        return a if a[0] >= b[0] else b

    # Arrival in ps at every bit.
    arr = {}
    for b, (_, pname) in start.items():
        arr[b] = (chip_budget(pname) + BUDGET_WIRE, pname) if pname else (BUDGET_REG, None)
    for i in order:
        ins, out, cost = comb[i]
        best = (0.0, "constant")
        for b in ins:
            if b in arr:
                best = worse(best, arr[b])
        arr[out] = (best[0] + cost * ps_per_level, best[1])
    # Required share in ps at every bit, backwards.
    req = {}
    for b in seq_d:
        req[b] = worse(req.get(b, (0.0, None)), (BUDGET_REG, None))
    for b, pname in chip_out.items():
        req[b] = worse(req.get(b, (0.0, None)), (chip_budget(pname) + BUDGET_WIRE, pname))
    for i in reversed(order):
        ins, out, cost = comb[i]
        if out not in req:
            continue
        value = (req[out][0] + cost * ps_per_level, req[out][1])
        for b in ins:
            req[b] = worse(req.get(b, (0.0, None)), value)
    return arr, req


def chip_reach(module):
    """Per net bit: the chip inputs with a combinational path to it and the chip outputs it
    reaches combinationally (port names), whether or not that path is the worst one."""
    comb, order, start, _, chip_out = levels(module)
    src = {b: frozenset([pname]) for b, (_, pname) in start.items() if pname}
    for i in order:
        ins, out, _ = comb[i]
        reach = frozenset().union(*(src[b] for b in ins if b in src))
        if reach:
            src[out] = reach
    dst = {b: frozenset([pname]) for b, pname in chip_out.items()}
    for i in reversed(order):
        ins, out, _ = comb[i]
        if out not in dst:
            continue
        for b in ins:
            dst[b] = dst.get(b, frozenset()) | dst[out]
    return src, dst


def write_boundaries(out, config_f, nets, arr, args):
    """The driving side of every subsystem port: logic levels from a flop (or a chip input)."""
    subsystems, ports = unit_params.units_and_ports(config_f, subsystems=True)
    rows = []
    for name, _, paths, _ in subsystems:
        for port, direction in ports[name]:
            worst, found = None, False
            for path in paths:
                net = nets.get(f"{path}.{port}")
                if net is None:
                    continue
                found = True
                for b in net["bits"]:
                    if isinstance(b, int) and b in arr and (worst is None or
                                                             arr[b][0] > worst[0]):
                        worst = arr[b]
            if not found:
                kind = "not in the flattened netlist (unused or constant)"
            elif worst is None or worst[1] == "constant":
                kind = "constant"
            elif worst[1]:
                nlev = round((worst[0] - chip_budget(worst[1]) - BUDGET_WIRE) /
                             args.ps_per_level)
                kind = f"chip port {worst[1]}" + (f", {nlev} levels" if nlev else "")
            else:
                nlev = round((worst[0] - BUDGET_REG) / args.ps_per_level)
                kind = "flop" if nlev == 0 else f"{nlev} levels from a flop"
            rows.append(f"{name:14s} {direction:3s} {port:26s} {kind}")
    head = (f"# Generated by syn/unit_budgets.py --boundaries from the flattened top level of "
            f"{args.config}.\n# Subsystem, direction, port, driving side (logic levels from "
            f"the nearest flop; worst bit).\n")
    out.write_text(head + "\n".join(rows) + "\n")


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("config")
    ap.add_argument("out_dir", type=Path)
    ap.add_argument("--json", type=Path,
                    help="a flattened netlist Yosys wrote before (default: flatten now)")
    ap.add_argument("--ps-per-level", type=float, default=PS_PER_LEVEL)
    ap.add_argument("--boundaries", type=Path,
                    help="also write the driving side of every subsystem port to this file")
    args = ap.parse_args()
    config_f = ROOT / "rtl" / "cfg" / f"{args.config}.f"
    units, ports = unit_params.units_and_ports(config_f)
    units = [(n, m, paths) for n, m, paths, _ in units]
    json_path = args.json
    if json_path is None:
        json_path = ROOT / "build" / "syn" / f"{args.config}_flat.json"
        json_path.parent.mkdir(parents=True, exist_ok=True)
        flatten(args.config, json_path)
    netlist = json.loads(json_path.read_text())
    module = netlist["modules"]["fl_ddrc"]
    arr, req = budgets_per_bit(module, args.ps_per_level)
    chip_src, chip_dst = chip_reach(module)
    nets = module["netnames"]
    args.out_dir.mkdir(parents=True, exist_ok=True)
    capped, removed, over = [], [], set()
    for name, _, paths in units:
        rows, chip_rows = [], []
        for port, direction in ports[name]:
            if port in ("clk", "s_axi_aclk", "apb_pclk"):
                continue
            worst = (0.0, "constant")
            chip = frozenset()
            for path in paths:
                if not any(k.startswith(path + ".") for k in nets):
                    sys.exit(f"unit_budgets.py: no net of instance {path} in the flat netlist")
                net = nets.get(f"{path}.{port}")
                if net is None:
                    # Removed by optimization: nothing at the top level reads it (an output)
                    # or it is a constant (an input).
                    removed.append(f"{path}.{port}")
                    continue
                table = arr if direction == "in" else req
                reach = chip_src if direction == "in" else chip_dst
                for b in net["bits"]:
                    if isinstance(b, int):
                        chip |= reach.get(b, frozenset())
                    if isinstance(b, int) and b in table:
                        if table[b][0] > worst[0]:
                            worst = table[b]
                    # The whole top-level path through this bit: both sides, the registered
                    # base counted once.
                    if isinstance(b, int) and b in arr and b in req:
                        through = arr[b][0] + req[b][0] - BUDGET_REG
                        if through > PERIODS[port_clock(port)]:
                            over.add(f"{name} {port}: {through:.0f} ps through the boundary")
            cap = CAP_PCT * PERIODS[port_clock(port)]
            budget = worst[0]
            if worst[1] == "constant" or budget == 0.0:
                reason = "constant or unused at the top level"
                budget = BUDGET_REG
            elif worst[1]:
                reason = f"chip port {worst[1]}"
            else:
                reason = "from a flop" if direction == "in" else "to a flop"
            nlev = round((budget - BUDGET_REG) / args.ps_per_level) if not worst[1] else "-"
            if budget > cap:
                capped.append(f"{name} {direction} {port} {budget:.0f} ps")
                reason += f", capped from {budget:.0f}"
                budget = cap
            rows.append(f"{direction:3s} {port:28s} {budget:6.0f}  {nlev!s:>4s}  {reason}")
            if chip:
                chip_rows.append(f"chip {direction:3s} {port:28s} {' '.join(sorted(chip))}")
        head = (f"# Generated by syn/unit_budgets.py from the flattened top level of "
                f"{args.config}\n# ({','.join(paths)}).\n# Direction, port, budget (ps), logic "
                f"levels on the top level's side ({args.ps_per_level:.0f} ps a level),\n"
                f"# where the worst path starts or ends. Read by syn/fl_ddrc.sdc.\n")
        text = head + "\n".join(rows) + "\n"
        if chip_rows:
            text += ("# Chip-facing ports: direction, port, the chip ports with a combinational "
                     "path from or to it\n# (their interfaces' minimum delay, driving cell and "
                     "load apply).\n" + "\n".join(chip_rows) + "\n")
        (args.out_dir / f"{name}.txt").write_text(text)
    if args.boundaries:
        write_boundaries(args.boundaries, config_f, nets, arr, args)
    for line in capped:
        print(f"capped: {line}")
    for line in sorted(over):
        print(f"over the cycle (generic estimate): {line}")
    for line in removed:
        print(f"not in the flattened netlist (unused or constant): {line}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
