#!/usr/bin/env python3
"""Merge identical module bodies in an elaborated RTLIL file.

The SystemVerilog frontend names every kept instance after its hierarchical path, so
replicated units would be synthesized once per instance. Modules whose bodies are equal
after renumbering the generated names and after merging their own children are replaced
by one module named after the source module.
"""

import re
import sys
from collections import OrderedDict

AUTO_ID = re.compile(r"\$(\d+)")
CELL = re.compile(r"^(\s*cell\s+\\)(\S+)(\s+\S+\s*)$")


def read_modules(path):
    """Return the header lines and an ordered map of module name to (attributes, body)."""
    header = []
    modules = OrderedDict()
    pending = []
    name = None
    body = []
    with open(path) as handle:
        for line in handle:
            if name is None:
                if line.startswith("module "):
                    name = line.split()[1][1:]
                    body = []
                elif line.startswith("attribute "):
                    pending.append(line)
                else:
                    header.extend(pending)
                    pending = []
                    header.append(line)
            elif line.startswith("end") and line.strip() == "end":
                modules[name] = (pending, body)
                pending = []
                name = None
            else:
                body.append(line)
    if name is not None:
        sys.exit(f"dedup: module {name} has no end")
    return header, modules


def canonical(body, rename):
    """Body with child types renamed, generated numbers blanked and items sorted.

    The frontend emits the items of identical instances in different orders and numbers
    its generated names globally, so neither the order nor the numbers take part.
    """
    items = []
    current = []
    for line in body:
        cell = CELL.match(line)
        if cell and cell.group(2) in rename:
            line = cell.group(1) + rename[cell.group(2)] + cell.group(3)
        line = AUTO_ID.sub("$", line)
        starts_item = line.startswith("  ") and not line.startswith("   ")
        if starts_item and not line.startswith("  end") and current:
            if not current[-1].startswith("  attribute"):
                items.append("".join(current))
                current = []
        current.append(line)
    if current:
        items.append("".join(current))
    return "".join(sorted(items))


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: dedup.py <in.il> <out.il>")
    header, modules = read_modules(sys.argv[1])
    blackboxes = {name for name, (attributes, _) in modules.items()
                  if any(line.startswith("attribute \\blackbox") for line in attributes)}
    for name in blackboxes:
        del modules[name]

    # MERGE BOTTOM UP
    # Each pass maps every module to the first module with the same canonical body. A
    # parent only matches once its children have been merged, so repeat until stable.
    rename = {}
    while True:
        first = {}
        new_rename = {}
        for name, (_, body) in modules.items():
            key = canonical(body, rename)
            new_rename[name] = first.setdefault(key, name)
        new_rename = {k: v for k, v in new_rename.items() if k != v}
        if new_rename == rename:
            break
        rename = new_rename

    for name, target in rename.items():
        if name.split("$", 1)[0] != target.split("$", 1)[0]:
            sys.exit(f"dedup: {name} matches {target} of another source module")

    # NAME THE SURVIVORS
    survivors = [name for name in modules if name not in rename]
    base_count = {}
    for name in survivors:
        base = name.split("$", 1)[0]
        base_count[base] = base_count.get(base, 0) + 1
    final = {}
    base_index = {}
    for name in survivors:
        base = name.split("$", 1)[0]
        if base_count[base] == 1:
            final[name] = base
        else:
            index = base_index.get(base, 0)
            base_index[base] = index + 1
            final[name] = f"{base}_v{index}"
    for name, target in rename.items():
        final[name] = final[target]

    with open(sys.argv[2], "w") as out:
        out.writelines(header)
        for name in survivors:
            attributes, body = modules[name]
            out.writelines(attributes)
            out.write(f"module \\{final[name]}\n")
            for line in body:
                cell = CELL.match(line)
                if cell and cell.group(2) in final:
                    line = cell.group(1) + final[cell.group(2)] + cell.group(3)
                out.write(line)
            out.write("end\n")

    print(f"dedup: {len(modules)} modules, {len(survivors)} after merging identical bodies")


if __name__ == "__main__":
    main()
