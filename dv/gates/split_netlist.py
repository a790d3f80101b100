#!/usr/bin/env python3
"""Splits a yosys netlist into one file per module for Verilator's -y search, gives every
escaped identifier a plain name, because Verilator cannot declare ports such as \\csr.enable in
the wrappers of hierarchy blocks, and writes a Verilator configuration that makes a hierarchy
block of every module of at least a given number of statements, so that no single verilation
holds the whole design."""

import os
import re
import sys

ESCAPED = re.compile(r"\\(\S+)(\s)")
DECLARED = re.compile(r"^\s*(?:input|output|inout|wire|reg)\b[^;]*?(\w+)\s*;", re.M)
MODULE = re.compile(r"^module (\S+)\s*\(", re.M)


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: split_netlist.py NETLIST OUT_DIR MIN_STATEMENTS")
    source, target, minimum = sys.argv[1], sys.argv[2], int(sys.argv[3])
    with open(source) as handle:
        text = handle.read()

    # new names avoid the plain names already declared and each other
    taken = set(DECLARED.findall(text))
    taken.update(name for name in MODULE.findall(text) if not name.startswith("\\"))
    renames = {}
    for name in sorted(set(match.group(1) for match in ESCAPED.finditer(text))):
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
    text = ESCAPED.sub(lambda match: renames[match.group(1)] + match.group(2), text)

    # one file per module, named after it
    os.makedirs(target, exist_ok=True)
    starts = [(match.start(), match.group(1)) for match in MODULE.finditer(text)]
    if not starts:
        sys.exit(f"split_netlist.py: no module in {source}")
    sizes = {}
    for index, (position, name) in enumerate(starts):
        end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
        body = text[position:end]
        stop = body.find("endmodule")
        if stop < 0:
            sys.exit(f"split_netlist.py: module {name} has no endmodule")
        sizes[name] = body.count(";")
        with open(os.path.join(target, name + ".v"), "w") as handle:
            handle.write(body[: stop + len("endmodule")] + "\n")

    with open(os.path.join(target, "blocks.vlt"), "w") as handle:
        handle.write("`verilator_config\n")
        for name, size in sorted(sizes.items(), key=lambda item: -item[1]):
            if size >= minimum:
                handle.write(f'hier_block -module "{name}"\n')
    with open(os.path.join(target, "modules.txt"), "w") as handle:
        for name, size in sorted(sizes.items(), key=lambda item: -item[1]):
            handle.write(f"{name} {size}{' hierarchy block' if size >= minimum else ''}\n")


if __name__ == "__main__":
    main()
