#!/usr/bin/env python3
import re
import sys
from collections import defaultdict

FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF|DHL|DLL)")
MACRO = re.compile(r"^fake(ram|regfile)")


def fail(message):
    sys.exit(f"synth report: {message}")


# local cells, area, flop bits and macros of every module, from the per-module sections
def read_modules(text):
    modules = {}
    for section in re.split(r"^=== ", text, flags=re.M)[1:]:
        name, _, body = section.partition(" ===\n")
        if name == "design hierarchy":
            continue
        area = re.search(r"^\s*Chip area for module '\\(.+)': ([0-9.]+)$", body, re.M)
        cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", body, re.M)
        if not area or area.group(1) != name or (not cells and float(area.group(2)) != 0):
            fail(f"no cell count or area in the section of {name}")
        module = {"cells": 0, "area": float(area.group(2)), "flops": 0, "macros": 0}
        # a partition top holds no cell of its own, and its section has no cell count
        if not cells:
            modules[name] = module
            continue
        module["cells"] = int(cells.group(1))
        for line in body[cells.end():].splitlines()[1:]:
            if not line.strip():
                break
            fields = line.split()
            if len(fields) != 3 or not fields[0].isdigit():
                fail(f"unparsable cell line in the section of {name}: {line.strip()}")
            if FLOP.match(fields[2]):
                module["flops"] += int(fields[0])
            elif MACRO.match(fields[2]):
                module["macros"] += int(fields[0])
        modules[name] = module
    return modules


# instance that holds a module, under nfe_top or under the unit of a partition top; generate
# scopes on the way are kept without their index, so that their instances form one row
def unit_of(name, depth):
    path = name.partition("$")[2].split(".")
    if len(path) <= depth:
        return f"({path[-1]})" if path[-1] else "(top)"
    scopes = []
    for part in path[depth:]:
        scopes.append(part.partition("[")[0])
        if not part.startswith("g_"):
            break
    return ".".join(scopes)


def main():
    stat_file, paths_file, top = sys.argv[1:4]
    depth = 2 if top.endswith("_part") else 1
    try:
        with open(stat_file) as stat:
            text = stat.read()
    except OSError as error:
        fail(str(error))
    # totals follow the last heading, the design hierarchy when modules are kept
    total = text.split("=== design hierarchy ===")[-1]
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", total, re.M)
    area = re.search(rf"^\s*Chip area for (?:top )?module '\\{re.escape(top)}': ([0-9.]+)$", total, re.M)
    macros = re.findall(r"^\s*(\d+)\s+\S+\s+fake(?:ram|regfile)\S*$", total, re.M)
    if not cells or not area:
        fail(f"no cell count or area for {top} in {stat_file}")

    units = defaultdict(lambda: {"cells": 0, "area": 0.0, "flops": 0, "macros": 0})
    for name, module in read_modules(text).items():
        for key, value in module.items():
            units[unit_of(name, depth)][key] += value
    if not units or int(cells.group(1)) != sum(unit["cells"] for unit in units.values()):
        fail(f"the module sections of {stat_file} do not add up to the total cell count")

    paths = []
    try:
        with open(paths_file) as report:
            lines = report.readlines()
    except OSError as error:
        fail(str(error))
    for line in lines:
        fields = line.split()
        if len(fields) != 6 or fields[0] != "path":
            fail(f"unparsable line in {paths_file}: {line.rstrip()}")
        paths.append((float(fields[2]), fields[1], fields[3], fields[4], fields[5]))
    if not paths:
        fail(f"no timed path in {paths_file}")
    slack, _, start, end, path_units = min(paths)
    failing = sum(1 for path in paths if path[0] < 0)

    print(f"cells          {cells.group(1)}")
    print(f"area           {float(area.group(1)):.1f} um2")
    print(f"macros         {sum(int(count) for count in macros)}")
    print(f"flop bits      {sum(unit['flops'] for unit in units.values())}")
    print(f"worst slack    {slack:.1f} ps at WC, setup, data pins")
    print(f"  start        {start}")
    print(f"  end          {end}")
    print(f"  units        {path_units}")
    print(f"failing paths  {failing} of the {len(paths)} endpoints listed in {paths_file},")
    print("               the 20 worst of each group")

    # failing endpoints of each group, or its worst one when none fails
    groups = defaultdict(list)
    for path in paths:
        groups[path[1]].append(path)
    print()
    print(f"{'group':<9}{'slack ps':>10}  worst path of each endpoint, start -> end (units passed)")
    for group, members in groups.items():
        members.sort()
        shown = [path for path in members if path[0] < 0] or members[:1]
        for slack, _, start, end, path_units in shown:
            print(f"{group:<9}{slack:>10.1f}  {start} -> {end} ({path_units})")
    print()
    heading = "unit" if depth == 1 else "submodule"
    width = max(16, 2 + max(len(name) for name in units))
    print(f"{heading:<{width}}{'cells':>10}{'area um2':>12}{'flop bits':>11}{'macros':>8}")
    for name, unit in sorted(units.items(), key=lambda item: -item[1]["area"]):
        print(f"{name:<{width}}{unit['cells']:>10}{unit['area']:>12.1f}{unit['flops']:>11}{unit['macros']:>8}")


if __name__ == "__main__":
    main()
