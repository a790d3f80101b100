#!/usr/bin/env python3
"""Gives every escaped identifier of a yosys netlist a plain name, because Verilator cannot
declare ports such as \\csr.enable in the wrappers of hierarchy blocks, and writes a Verilator
configuration that makes a hierarchy block of every module of at least a given number of
statements, so that no single verilation holds the whole design."""

import re
import sys

ESCAPED = re.compile(r"\\(\S+)\s")
DECLARED = re.compile(r"^\s*(?:input|output|inout|wire|reg)\b[^;]*?(\w+)\s*;", re.M)
MODULE = re.compile(r"^module (\w+)\s*\(", re.M)


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: plain_names.py NETLIST OUT_NETLIST OUT_VLT MIN_STATEMENTS")
    source, target, config, minimum = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
    with open(source) as handle:
        text = handle.read()

    # new names avoid the plain names already declared and each other
    taken = set(DECLARED.findall(text))
    taken.update(re.findall(r"^module (\w+)", text, re.M))
    renames = {}
    for name in set(ESCAPED.findall(text)):
        base = re.sub(r"[^A-Za-z0-9_]", "_", name)
        if not re.match(r"[A-Za-z_]", base):
            base = "n_" + base
        new = base
        suffix = 0
        while new in taken:
            suffix += 1
            new = f"{base}_e{suffix}"
        taken.add(new)
        renames[name] = new
    text = ESCAPED.sub(lambda match: renames[match.group(1)] + match.group(0)[-1], text)
    with open(target, "w") as handle:
        handle.write(text)

    # statements per module
    starts = [(match.start(), match.group(1)) for match in MODULE.finditer(text)]
    sizes = {}
    for index, (position, name) in enumerate(starts):
        end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
        sizes[name] = text.count(";", position, end)
    with open(config, "w") as handle:
        handle.write("`verilator_config\n")
        for name, size in sorted(sizes.items(), key=lambda item: -item[1]):
            if size >= minimum:
                handle.write(f'hier_block -module "{name}"\n')
    for name, size in sorted(sizes.items(), key=lambda item: -item[1]):
        print(f"{name:70s} {size:9d}{'  hierarchy block' if size >= minimum else ''}")


if __name__ == "__main__":
    main()
