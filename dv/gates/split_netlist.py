#!/usr/bin/env python3
"""Splits a yosys netlist into one file per module for Verilator's -y search, gives every
escaped identifier a plain name, because Verilator cannot declare ports such as \\csr.enable in
the wrappers of its libraries, and writes a make file that builds every module of at least a
given number of statements below the top as a library of its own, after the libraries below
it, so that no single verilation holds the whole design."""

import os
import re
import sys

ESCAPED = re.compile(r"\\(\S+)(\s)")
DECLARED = re.compile(r"^\s*(?:input|output|inout|wire|reg)\b[^;]*?(\w+)\s*;", re.M)
MODULE = re.compile(r"^module (\S+)\s*\(", re.M)
LONG_LINE = 10000
INSTANCE = re.compile(r"^\s*(\w+)\s+\w+\s*\(", re.M)


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: split_netlist.py NETLIST TOP OUT_DIR MIN_STATEMENTS")
    source, top, target, minimum = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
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

    # Verilator's lexer stops inside a line of about 400,000 characters, which a concatenation of
    # a wide port reaches, so long lines are broken after their commas
    text = "\n".join(line.replace(", ", ",\n") if len(line) > LONG_LINE else line for line in text.split("\n"))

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

    # the blocks below each block, found through the modules that are not blocks
    children = {}
    for index, (position, name) in enumerate(starts):
        end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
        types = set(INSTANCE.findall(text, position, end))
        children[name] = sorted(kind for kind in types if kind in sizes and kind != name)
    blocks = [name for name, size in sizes.items() if size >= minimum and name != top]

    def blocks_below(name):
        found = set()
        for child in children[name]:
            if child in blocks:
                found.add(child)
            else:
                found |= blocks_below(child)
        return found

    # a make file that builds each block as a library after the blocks below it
    with open(os.path.join(target, "blocks.mk"), "w") as handle:
        handle.write(f"GATES_BLOCK_NAMES := {' '.join(sorted(blocks))}\n\n")
        for name in sorted(blocks):
            below = " ".join(f"$(GATES_BLOCKS)/{child}/done" for child in sorted(blocks_below(name)))
            handle.write(f"$(GATES_BLOCKS)/{name}/done: {below}\n\tdv/gates/block.sh {name}\n\n")
    with open(os.path.join(target, "modules.txt"), "w") as handle:
        for name, size in sorted(sizes.items(), key=lambda item: -item[1]):
            handle.write(f"{name} {size}{' library' if name in blocks else ''}\n")


if __name__ == "__main__":
    main()
