#!/usr/bin/env python3
"""The units of one configuration as the top level fl_ddrc instantiates them, for make pnr.

Usage: unit_params.py CONFIG_F [--ast FILE] [--mk OUT]

slang elaborates fl_ddrc with the configuration list CONFIG_F (rtl/cfg/<config>.f) and dumps
its AST; every instance of a unit module under fl_ddrc and under its subsystems (fl_ddrc_port,
fl_ddrc_req, fl_ddrc_queue, fl_ddrc_cmd: wiring and glue cells only, so their units are listed
in their place; also inside generate blocks) is listed with the parameter values it gets, by
its instance path from fl_ddrc (u_req.u_arb). Instances of one module with equal parameters are
one unit (run once): the AXI port of each port, the two address mappers. The common cells
instantiated by the top level or a subsystem itself (reset and bit synchronizers, clock gates)
are glue and not units. Prints one line per unit:
    <run name> <module> <instance paths joined by ','> <PARAM VALUE ...>
The run name is the module's, or module__instance where one module has two parameter sets.
With --mk, also writes a make fragment: FL_UNITS (run names), FL_MODULE_<run>,
FL_PARAMS_<run>, FL_INSTS_<run>.
"""
import argparse
import json
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
# Common cells the top level instantiates directly: glue, not units.
GLUE = {"fl_rst_sync", "fl_sync_bit", "fl_sync_pulse", "fl_clk_gate"}
# Subsystems of fl_ddrc: their instances are searched for units, not run themselves.
SUBSYSTEMS = {"fl_ddrc_port", "fl_ddrc_req", "fl_ddrc_queue", "fl_ddrc_cmd"}


def elaborate(config_f, ast_path):
    cmd = ["slang", "-q", "--timescale", "1ns/1ps", "-f", str(config_f), "-f", "rtl/fl_ddrc.f",
           "--top", "fl_ddrc", "--ast-json", str(ast_path)]
    res = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if res.returncode != 0:
        sys.exit(f"unit_params.py: slang failed:\n{res.stdout}{res.stderr}")
    return json.loads(Path(ast_path).read_text())


def index_bodies(node, index):
    """Every instance body by address: slang writes a body shared by equal instances once."""
    if isinstance(node, dict):
        if node.get("kind") == "InstanceBody" or ("definition" in node and "members" in node):
            index[str(node.get("addr"))] = node
        for value in node.values():
            index_bodies(value, index)
    elif isinstance(node, list):
        for value in node:
            index_bodies(value, index)


def instances(body, path, index, descend=True):
    """(path, module, parameters, ports) of each instance under body, generate blocks
    included; the units inside a subsystem in its place, or with descend False the subsystem
    instance itself."""
    for m in body.get("members", []):
        kind = m.get("kind")
        if kind == "Instance":
            inst = m["body"]
            if isinstance(inst, str):
                inst = index[inst.split()[0]]
            module = inst["definition"].split()[-1]
            if module in SUBSYSTEMS and descend:
                yield from instances(inst, path + m["name"] + ".", index)
                continue
            params = [(p["name"], p["value"]) for p in inst.get("members", [])
                      if p.get("kind") == "Parameter" and not p.get("isLocal")]
            ports = [(p["name"], "in" if p["direction"] == "In" else "out")
                     for p in inst.get("members", []) if p.get("kind") == "Port"]
            yield path + m["name"], module, params, ports
        elif kind == "GenerateBlockArray":
            for i, block in enumerate(m.get("members", [])):
                if block.get("kind") == "GenerateBlock" and not block.get("isUninstantiated"):
                    yield from instances(block, f"{path}{m['name']}[{i}].", index, descend)
        elif kind == "GenerateBlock":
            if m.get("isUninstantiated"):
                continue
            name = m.get("name", "")
            yield from instances(m, path + (name + "." if name else ""), index, descend)


def units_and_ports(config_f, subsystems=False):
    """[(run name, module, instance paths, parameters)] and {run name: [(port, in|out)]}; with
    subsystems, the same for the subsystem instances of fl_ddrc instead of the units."""
    with tempfile.TemporaryDirectory() as tmp:
        ast = elaborate(Path(config_f).resolve(), Path(tmp) / "ast.json")
    index = {}
    index_bodies(ast, index)
    tops = [m for m in ast["design"]["members"] if m.get("kind") == "Instance"]
    if len(tops) != 1 or tops[0]["name"] != "fl_ddrc":
        sys.exit("unit_params.py: fl_ddrc is not the only top")
    units, ports = {}, {}
    for path, module, params, port_list in instances(tops[0]["body"], "", index,
                                                     not subsystems):
        if module in GLUE or subsystems != (module in SUBSYSTEMS):
            continue
        key = (module, tuple(params))
        units.setdefault(key, []).append(path)
        ports[key] = port_list
    # The run of a unit is named after its module, or module__instance (first instance) where
    # one module is instantiated with two parameter sets.
    sets = {}
    for module, _ in units:
        sets[module] = sets.get(module, 0) + 1
    result, by_name = [], {}
    for (module, params), paths in units.items():
        name = module if sets[module] == 1 else f"{module}__{paths[0].split('.')[-1]}"
        result.append((name, module, paths, params))
        by_name[name] = ports[(module, params)]
    return result, by_name


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("config_f", type=Path)
    ap.add_argument("--mk", type=Path)
    args = ap.parse_args()
    units, _ = units_and_ports(args.config_f)
    names, lines = [], []
    for name, module, paths, params in units:
        values = " ".join(f"{n} {v}" for n, v in params)
        print(f"{name} {module} {','.join(paths)} {values}")
        names.append(name)
        lines.append(f"FL_MODULE_{name} := {module}")
        lines.append(f"FL_PARAMS_{name} := {values}")
        lines.append(f"FL_INSTS_{name} := {','.join(paths)}")
    if args.mk:
        head = f"# Generated by syn/unit_params.py from {args.config_f} and rtl/top/\n"
        args.mk.write_text(head + f"FL_UNITS := {' '.join(names)}\n" + "\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
