#!/usr/bin/env python3
# BUILD register of the reduced top

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from otf_model import formats as fmt  # noqa: E402
from otf_model import regs  # noqa: E402

WORKER_SHIFT = 16
WORKER_MASK = 0xFF << WORKER_SHIFT


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: gate_top_build.py <case dir> <workers>")
    folder, workers = sys.argv[1], int(sys.argv[2])
    path = os.path.join(folder, "apb.vec")
    build = format(regs.BUILD, "04x")

    # Replace the worker count in every expected BUILD read, keeping the model's other fields
    with open(path) as handle:
        lines = handle.read().splitlines()
    changed = 0
    out = []
    for line in lines:
        parts = line.split()
        if len(parts) == 5 and parts[1] == "R" and parts[2] == build:
            value = int(parts[3], 16)
            if (value & WORKER_MASK) >> WORKER_SHIFT != fmt.NUM_WORKERS:
                raise SystemExit("gate_top_build: BUILD read {} does not carry {} workers".format(
                    parts[3], fmt.NUM_WORKERS))
            parts[3] = format((value & ~WORKER_MASK) | (workers << WORKER_SHIFT), "08x")
            line = " ".join(parts)
            changed += 1
        out.append(line)
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print("gate_top_build: {} BUILD reads expect {} worker(s)".format(changed, workers))


if __name__ == "__main__":
    main()
