#!/usr/bin/env python3
"""Line, branch and cover-point summary of Verilator coverage files."""

import pathlib
import re
import sys

TARGET = 90.0
CHECKER = re.compile(r"_checks\.sv$")


def read_points(path, points):
    for text in path.read_text().splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = {}
        for token in key.split("\x01"):
            name, _, value = token.partition("\x02")
            fields[name] = value
        point = (fields["f"], int(fields["l"]), fields["n"], fields["t"], fields.get("o", ""))
        hier = fields.get("h", "")
        entry = points.setdefault(point, [0, hier])
        entry[0] += int(count)


def read_waivers(path):
    waivers = []
    for text in pathlib.Path(path).read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        where, reason = text.split(None, 1)
        file, _, lines = where.partition(":")
        first, _, last = lines.partition("-")
        if not reason.strip():
            raise SystemExit(f"coverage: waiver without a reason: {text}")
        waivers.append((file, int(first), int(last or first), [0]))
    return waivers


def main():
    build = pathlib.Path(sys.argv[1])
    files = sorted(p for p in build.rglob("coverage.dat") if "mutants" not in p.relative_to(build).parts)
    if not files:
        print("coverage: no coverage files found")
        return 1
    points = {}
    for path in files:
        read_points(path, points)
    waivers = read_waivers(sys.argv[2])
    print(f"coverage: {len(files)} coverage files, {len(points)} points")

    # Count design lines and branches by unit
    totals = {}
    cover = []
    missed = []
    for (file, line, _col, kind, comment), (count, hier) in sorted(points.items()):
        if kind == "user":
            if file.startswith("rtl/") or file.startswith("dv/checkers/"):
                cover.append((file, line, comment, count))
            continue
        if not file.startswith("rtl/") or CHECKER.search(file):
            continue
        waived = next((w for w in waivers if w[0] == file and w[1] <= line <= w[2]), None)
        if waived:
            waived[3][0] += 1
            continue
        unit = file.split("/")[1]
        hit = totals.setdefault((unit, kind), [0, 0])
        hit[1] += 1
        if count > 0:
            hit[0] += 1
        else:
            missed.append(f"{file}:{line} {kind} {comment}")
    for file, first, last, used in waivers:
        if used[0] == 0:
            print(f"coverage: waiver {file}:{first}-{last} matches no point")
            return 1
    print(f"coverage: {sum(w[3][0] for w in waivers)} points excluded by {len(waivers)} waivers")

    # Report per unit and in total
    units = sorted({unit for unit, _ in totals})
    print(f"{'unit':12s} {'lines':>16s} {'branches':>16s}")
    result = {}
    for kind in ("line", "branch"):
        result[kind] = [sum(totals.get((u, kind), [0, 0])[0] for u in units),
                        sum(totals.get((u, kind), [0, 0])[1] for u in units)]
    for unit in units:
        cells = []
        for kind in ("line", "branch"):
            hit, total = totals.get((unit, kind), [0, 0])
            cells.append(f"{hit}/{total} {100.0 * hit / max(total, 1):5.1f}%")
        print(f"{unit:12s} {cells[0]:>16s} {cells[1]:>16s}")
    (missed_path := build / "missed.txt").write_text("\n".join(missed) + "\n")
    print(f"coverage: {len(missed)} points not hit, listed in {missed_path}")

    # Check the cover points of the checkers
    unhit = [c for c in cover if c[3] == 0]
    for file, line, comment, count in cover:
        print(f"cover {file}:{line} {comment}: {count}")

    line_pct = 100.0 * result["line"][0] / max(result["line"][1], 1)
    branch_pct = 100.0 * result["branch"][0] / max(result["branch"][1], 1)
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
          f"cover points {len(cover) - len(unhit)} of {len(cover)} hit (target {TARGET:.0f}% and every point)")
    met = line_pct >= TARGET and branch_pct >= TARGET and not unhit and cover
    print("1 passed, 0 failed" if met else "0 passed, 1 failed")
    return 0 if met else 2


if __name__ == "__main__":
    sys.exit(main())
