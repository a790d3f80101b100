#!/usr/bin/env python3
import collections
import re
import sys

TARGET = 90.0


def fail(message):
    sys.exit(f"coverage: {message}")


def read_exclusions(path):
    excluded = set()
    with open(path) as table:
        for number, line in enumerate(table, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                fail(f"{path} line {number} has no reason")
            excluded.add(fields[0])
    return excluded


def read_points(path):
    # points of every instance of a source line count as one
    points = collections.defaultdict(int)
    with open(path) as data:
        for line in data:
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if field)
            points[(keys["f"], int(keys["l"]), keys["n"], keys.get("o", ""), keys["t"])] += int(match.group(2))
    return points


def main():
    data_file, exclusion_file = sys.argv[1:3]
    excluded = read_exclusions(exclusion_file)
    points = read_points(data_file)

    # [hit, total] per unit and kind
    figures = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (source, line, _, _, kind), count in points.items():
        match = re.search(r"(?:^|/)rtl/(\w+)/", source)
        if not match or kind not in ("line", "branch"):
            continue
        relative = source[match.start():].lstrip("/")
        if relative in excluded or f"{relative}:{line}" in excluded:
            continue
        for unit in (match.group(1), "total"):
            figures[unit][kind][0] += count > 0
            figures[unit][kind][1] += 1
    if not figures["total"]["line"][1] or not figures["total"]["branch"][1]:
        fail(f"no line or branch points of rtl/ in {data_file}")

    def percent(hit_total):
        return 100.0 * hit_total[0] / hit_total[1] if hit_total[1] else 100.0

    print(f"{'unit':8} {'lines':>18} {'branches':>18}")
    for unit in sorted(figures, key=lambda name: (name == "total", name)):
        line, branch = figures[unit]["line"], figures[unit]["branch"]
        below = "  below 90%" if min(percent(line), percent(branch)) < TARGET else ""
        print(f"{unit:8} {line[0]:6}/{line[1]:<5} {percent(line):5.1f}% "
              f"{branch[0]:6}/{branch[1]:<5} {percent(branch):5.1f}%{below}")

    total = figures["total"]
    if percent(total["line"]) < TARGET or percent(total["branch"]) < TARGET:
        fail(f"line or branch coverage below {TARGET:.0f}%")


if __name__ == "__main__":
    main()
