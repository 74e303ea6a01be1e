#!/usr/bin/env python3
# Parallel ABC mapping

import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

USAGE = """usage: abc_parallel.py DIR JOBS YOSYS ABC_ARGS...
Reads DIR/design.il, maps its modules in JOBS Yosys processes with "abc ABC_ARGS" and writes DIR/merged.il,
in which every mapped module replaces its original. Fails when a part fails or a module is missing after
mapping."""


def parse(path):
    """Header lines and the modules of an RTLIL file, each as (name, lines with its attributes)."""
    header, modules, pending, current = [], [], [], None
    with open(path) as handle:
        for line in handle:
            if current is not None:
                current[1].append(line)
                if line.rstrip("\n") == "end":
                    modules.append(current)
                    current = None
            elif line.startswith("module "):
                current = (line.split()[1], pending + [line])
                pending = []
            elif line.startswith("attribute "):
                pending.append(line)
            elif line.strip():
                header.append(line)
    if current is not None or pending:
        raise SystemExit(f"abc_parallel: {path} ends inside a module")
    return header, modules


def is_box(lines):
    """True for a blackbox or whitebox module, which ABC leaves alone."""
    for line in lines:
        if line.startswith("module "):
            return False
        if re.match(r"attribute \\(blackbox|whitebox) ", line):
            return True
    return False


def autoidx(header):
    for line in header:
        if line.startswith("autoidx "):
            return int(line.split()[1])
    return 0


def main():
    if len(sys.argv) < 4 or not sys.argv[2].isdigit():
        raise SystemExit(USAGE)
    work, jobs, yosys = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    abc_args = sys.argv[4:]
    header, modules = parse(os.path.join(work, "design.il"))
    logic = [m for m in modules if not is_box(m[1])]
    print(f"abc_parallel: {len(modules)} modules, {len(logic)} to map, {jobs} processes", flush=True)

    # Balance the parts by size, largest first
    count = min(len(logic), jobs * 6)
    parts = [[] for _ in range(count)]
    sizes = [0] * count
    for name, lines in sorted(logic, key=lambda m: -len(m[1])):
        index = sizes.index(min(sizes))
        parts[index].append((name, lines))
        sizes[index] += len(lines)
    order = sorted(range(count), key=lambda i: -sizes[i])

    # Write each part and its script
    for index in range(count):
        with open(os.path.join(work, f"part{index}.il"), "w") as handle:
            handle.writelines(header)
            for _, lines in parts[index]:
                handle.writelines(lines)
        with open(os.path.join(work, f"part{index}.tcl"), "w") as handle:
            handle.write(f"yosys read_rtlil {work}/part{index}.il\n")
            handle.write("yosys abc " + " ".join("{" + a + "}" for a in abc_args) + "\n")
            handle.write(f"yosys write_rtlil {work}/mapped{index}.il\n")

    # Map the parts
    start = time.time()

    def run(index):
        log = os.path.join(work, f"part{index}.log")
        with open(log, "w") as handle:
            code = subprocess.call([yosys, "-c", os.path.join(work, f"part{index}.tcl")],
                                   stdout=handle, stderr=subprocess.STDOUT)
        print(f"abc_parallel: part {index} ({len(parts[index])} modules, {sizes[index]} lines) "
              f"finished with {code} after {time.time() - start:.0f} s", flush=True)
        return code

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        codes = list(pool.map(run, order))
    failed = [order[i] for i, code in enumerate(codes) if code != 0]
    if failed:
        raise SystemExit(f"abc_parallel: parts {failed} failed, see {work}/part<N>.log")

    # Merge the mapped modules into the design
    mapped, index_max = {}, autoidx(header)
    for index in range(count):
        part_header, part_modules = parse(os.path.join(work, f"mapped{index}.il"))
        index_max = max(index_max, autoidx(part_header))
        for name, lines in part_modules:
            mapped[name] = lines
    missing = [name for name, _ in logic if name not in mapped]
    if missing:
        raise SystemExit(f"abc_parallel: {len(missing)} modules missing after mapping, first {missing[0]}")
    with open(os.path.join(work, "merged.il"), "w") as handle:
        for line in header:
            handle.write(f"autoidx {index_max + 1}\n" if line.startswith("autoidx ") else line)
        for name, lines in modules:
            handle.writelines(mapped.get(name, lines))
    print(f"abc_parallel: merged {len(mapped)} mapped modules after {time.time() - start:.0f} s", flush=True)


if __name__ == "__main__":
    main()
