#!/usr/bin/env python3
import re
import sys


def fail(message):
    sys.exit(f"synth report: {message}")


def main():
    stat_file, paths_file = sys.argv[1:3]
    with open(stat_file) as stat:
        # totals follow the last heading, the design hierarchy when modules are kept
        total = stat.read().split("=== design hierarchy ===")[-1]
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", total, re.M)
    area = re.search(r"^\s*Chip area for (?:top )?module '\\nfe_top': ([0-9.]+)$", total, re.M)
    macros = re.findall(r"^\s*(\d+)\s+\S+\s+fake(?:ram|regfile)\S*$", total, re.M)
    if not cells or not area:
        fail(f"no cell count or area for nfe_top in {stat_file}")

    paths = []
    with open(paths_file) as report:
        for line in report:
            fields = line.split()
            if len(fields) != 5 or fields[0] != "path":
                fail(f"unparsable line in {paths_file}: {line.rstrip()}")
            paths.append((float(fields[1]), fields[2], fields[3], fields[4]))
    if not paths:
        fail(f"no timed path in {paths_file}")
    slack, start, end, units = paths[0]
    failing = sum(1 for path in paths if path[0] < 0)

    print(f"cells          {cells.group(1)}")
    print(f"area           {float(area.group(1)):.1f} um2")
    print(f"macros         {sum(int(count) for count in macros)}")
    print(f"worst slack    {slack:.1f} ps at WC, setup, data pins")
    print(f"  start        {start}")
    print(f"  end          {end}")
    print(f"  units        {units}")
    print(f"failing paths  {failing} of the {len(paths)} worst endpoints, listed in {paths_file}")


if __name__ == "__main__":
    main()
