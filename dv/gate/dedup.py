#!/usr/bin/env python3
"""Merge identical copies of a module in an RTLIL design and keep the hierarchy of the named modules."""

import argparse
import re
import sys

# Names that Yosys numbers from a counter of the whole design, such as
# $procmux$8984_Y. Copies of one module differ only in these numbers.
AUTO_NAME = re.compile(r"\$[^\s$]*\$\S*")
CELL = re.compile(r"^(\s*cell )(\S+)( .*)$")


class Module:
    def __init__(self, attributes, name, body):
        self.attributes = attributes
        self.name = name
        self.body = body

    def base(self):
        return self.name.lstrip("\\").split("$")[0]

    def blackbox(self):
        return any(line.startswith(("attribute \\blackbox", "attribute \\whitebox")) for line in self.attributes)


def read_design(path):
    header, modules, attributes, current = [], [], [], None
    for line in open(path).read().splitlines():
        if current is not None:
            if line == "end":
                modules.append(current)
                current = None
            else:
                current.body.append(line)
        elif line.startswith("attribute "):
            attributes.append(line)
        elif line.startswith("module "):
            current = Module(attributes, line[len("module "):], [])
            attributes = []
        else:
            header.append(line)
    return header, modules


def cell_type(line):
    match = CELL.match(line)
    return match.group(2) if match else None


def retype(line, merged):
    match = CELL.match(line)
    if match and match.group(2) in merged:
        return match.group(1) + merged[match.group(2)] + match.group(3)
    return line


def signature(module, merged):
    """The body with its numbered names replaced in order of first use and source lines left out."""
    numbers = {}
    lines = []
    for line in module.body:
        if line.strip().startswith("attribute \\src "):
            continue
        line = retype(line, merged)
        kind = cell_type(line)
        if kind is not None:
            match = CELL.match(line)
            rest = AUTO_NAME.sub(lambda found: numbers.setdefault(found.group(0), f"$n{len(numbers)}"),
                                 match.group(3))
            lines.append(match.group(1) + kind + rest)
        else:
            lines.append(AUTO_NAME.sub(lambda found: numbers.setdefault(found.group(0), f"$n{len(numbers)}"),
                                       line))
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("design", help="RTLIL design as Yosys wrote it")
    parser.add_argument("out", help="RTLIL design to write")
    parser.add_argument("--keep", nargs="*", default=[], help="modules to keep, by their RTL name")
    args = parser.parse_args()

    header, modules = read_design(args.design)

    # Merging a module can make its parents equal, so repeat until nothing changes
    merged = {}
    while True:
        first = {}
        found = False
        for module in modules:
            if module.blackbox() or module.name in merged:
                continue
            key = (module.base(), signature(module, merged))
            if key in first:
                merged[module.name] = first[key]
                found = True
            else:
                first[key] = module.name
        if not found:
            break

        # A module merged into a copy that has now been merged in turn points
        # at the last one, so no cell keeps the name of a removed module
        for name, target in merged.items():
            while target in merged:
                target = merged[target]
            merged[name] = target
    modules = [module for module in modules if module.name not in merged]

    # Kept modules get plain names, numbered where one RTL module has several versions
    kept = {}
    for module in modules:
        if module.base() in args.keep and not module.blackbox():
            kept.setdefault(module.base(), []).append(module)
    existing = {module.name.lstrip("\\") for module in modules}
    renamed = {}
    for base, versions in kept.items():
        for number, module in enumerate(versions, 1):
            name = base if len(versions) == 1 else f"{base}_{number}"
            if name != module.name.lstrip("\\") and name in existing:
                print(f"dedup: {name} is taken")
                return 1
            renamed[module.name] = "\\" + name
    merged = {name: renamed.get(target, target) for name, target in merged.items()}
    merged.update(renamed)

    missing = sorted(set(args.keep) - set(kept))
    if missing:
        print(f"dedup: no module {' '.join(missing)} in the design")
        return 1

    lines = list(header)
    for module in modules:
        attributes = list(module.attributes)
        if module.name in renamed:
            attributes.append("attribute \\keep_hierarchy 1")
        lines += attributes
        lines.append("module " + merged.get(module.name, module.name))
        lines += [retype(line, merged) for line in module.body]
        lines.append("end")
    with open(args.out, "w") as design:
        design.write("\n".join(lines) + "\n")

    for base, versions in sorted(kept.items()):
        print(f"dedup: {base} kept, {len(versions)} version(s)")
    print(f"dedup: {len(merged) - len(renamed)} copies merged, {len(modules)} modules left")
    return 0


if __name__ == "__main__":
    sys.exit(main())
