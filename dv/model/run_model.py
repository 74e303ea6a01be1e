#!/usr/bin/env python3
# Reference model command line

import argparse
import os
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from otf_model import chain, formats as fmt, regs  # noqa: E402
from otf_model.formats import Flag  # noqa: E402

FLAG_NAMES = {getattr(Flag, name): name for name in dir(Flag) if not name.startswith("_")}


def flag_text(flags):
    names = [FLAG_NAMES[bit] for bit in sorted(FLAG_NAMES) if flags >> bit & 1]
    return ",".join(names) if names else "-"


def describe(kind, word):
    if kind == "K":
        track = fmt.TRACK_WORD.unpack(word)
        return ("  track cand {cand:3d} qopt {qopt:6d} phi0 {phi0:7d} cot {cot_theta:6d} z0 {z0:6d} "
                "chi2 {chi2_rphi:5d} {chi2_rz:5d} mask {layer_mask:02x} sat {flag_sat} "
                "overlap {flag_overlap}").format(**track)
    trailer = fmt.TRAILER_WORD.unpack(word)
    return ("trailer tag {tag:3d} tracks {track_count:3d} cands {cand_count:3d} hits {hit_count:4d} "
            "bank {bank} late {late_links:03x} ").format(**trailer) + flag_text(trailer["flags"])


def write_words(path, words):
    with open(path, "w") as out:
        for item in words:
            if item[0] == "S":
                out.write("S\n")
            elif item[0] == "M":
                out.write("M {:032x} {:032x}\n".format(item[1], item[2]))
            else:
                out.write("{} {:032x}\n".format(item[0], item[1]))


def command_gen(args):
    import otf_gen as gen

    print("run_model: geometry seed {}".format(args.seed))
    geometry = gen.build_geometry(args.seed)
    options = {}
    if args.tracks is not None:
        options["n_tracks"] = args.tracks
    if args.noise is not None:
        options["noise"] = args.noise
    start = time.time()
    events = gen.generate_events(geometry, args.events, args.seed, **options)
    print("run_model: {} events generated in {:.1f} s".format(len(events), time.time() - start))

    streams = [[(1, fmt.marker_beat(events[0].tag - 1))] for _ in range(fmt.NUM_LINKS)]
    for event in events:
        for link in range(fmt.NUM_LINKS):
            streams[link].extend(event.links[link])
    registers = {regs.SECTOR_PHI: geometry.sector_phi_code}
    start = time.time()
    words, model = chain.run(geometry.table, geometry.blk_layer, registers, streams)
    elapsed = time.time() - start

    tracks = 0
    cands = 0
    for item in words:
        if item[0] == "S":
            continue
        kind, word = item[0], item[1]
        if args.verbose or kind != "K":
            print(describe(kind, word))
        if kind != "K":
            trailer = fmt.TRAILER_WORD.unpack(word)
            tracks += trailer["track_count"]
            cands += trailer["cand_count"]
    print("run_model: {} events, {} candidates, {} tracks in {:.1f} s".format(
        args.events, cands, tracks, elapsed))
    for name, value in model.counter_values().items():
        if value:
            print("run_model: counter {} = {}".format(name, value))
    if args.out:
        write_words(args.out, words)
        print("run_model: {} words written to {}".format(len(words), args.out))
    return 0


def read_items(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def command_case(args):
    """Replay a case folder through the model and compare with its expect.vec."""
    folder = args.folder
    links = read_items(os.path.join(folder, "links.vec"))
    apb = read_items(os.path.join(folder, "apb.vec"))
    ctrl = read_items(os.path.join(folder, "ctrl.vec"))
    expect = read_items(os.path.join(folder, "expect.vec"))

    # Merge link beats, register writes and resets into one timeline
    timeline = []
    for cycle, link, tlast, data in links:
        timeline.append((int(cycle), 2, ("beat", int(link), int(tlast), int(data, 16))))
    for order, item in enumerate(apb):
        if item[1] == "W":
            timeline.append((int(item[0]), 1, ("write", int(item[2], 16), int(item[3], 16))))
    for item in ctrl:
        if item[1] in ("RST_N", "PRESETN") and item[2] == "0":
            timeline.append((int(item[0]), 0, ("reset", item[1])))
    timeline.sort(key=lambda entry: (entry[0], entry[1]))

    # spec: a write is taken to act before every event whose beats follow it
    model = chain.Chain()
    words = []
    pending = [[] for _ in range(fmt.NUM_LINKS)]

    def flush():
        if any(pending):
            words.extend(model.run_events(pending))
            for beats in pending:
                beats.clear()

    for _, _, entry in timeline:
        if entry[0] == "beat":
            pending[entry[1]].append((entry[2], entry[3]))
            continue
        flush()
        if entry[0] == "write":
            model.apb_write(entry[1], entry[2])
        elif entry[1] == "RST_N":
            model.reset_datapath()
        else:
            model.reset_apb()
    flush()
    words = [("K" if item[0] == "K" else "T", item[1]) for item in words if item[0] != "S"]

    mismatches = 0
    position = 0
    for item in expect:
        if item[0] == "S":
            while position < len(words) and words[position][0] == "K":
                position += 1
            continue
        if position >= len(words):
            print("run_model: missing word for {}".format(" ".join(item)))
            mismatches += 1
            continue
        wanted = int(item[1], 16)
        if item[0] != "K" and (wanted >> (74 + Flag.DROPPED)) & 1:
            # Drops depend on output timing, so the replay skips the whole event
            while position < len(words) and words[position][0] == "K":
                position += 1
            kind, word = words[position]
            position += 1
            if fmt.TRAILER_WORD.get(word, "tag") != fmt.TRAILER_WORD.get(wanted, "tag"):
                mismatches += 1
            continue
        kind, word = words[position]
        position += 1
        mask = int(item[2], 16) if item[0] == "M" else (1 << 128) - 1
        if (word & mask) != (wanted & mask) or (item[0] == "K") != (kind == "K"):
            mismatches += 1
            if mismatches <= 10:
                print("run_model: word {} differs".format(position - 1))
                print("  expected " + describe("K" if item[0] == "K" else "T", wanted))
                print("  replayed " + describe(kind, word))
    if position != len(words):
        print("run_model: {} extra replayed words".format(len(words) - position))
        mismatches += 1
    print("run_model: {} expected items, {} replayed words, {} mismatches".format(
        len(expect), len(words), mismatches))
    print("TEST PASSED" if mismatches == 0 else "TEST FAILED: replay differs from expect.vec")
    return 0 if mismatches == 0 else 1


def command_out(args):
    """Write out.txt of a case folder from its expected words, to score the model without the RTL."""
    folder = args.folder
    last_hit = {}
    counts = {}
    markers = []
    closes = {}
    for cycle, link, tlast, data in read_items(os.path.join(folder, "links.vec")):
        cycle, link = int(cycle), int(link)
        if tlast == "0":
            last_hit[link] = cycle
            continue
        tag = int(data, 16) & 0xFF
        markers.append((cycle, link, tag, last_hit.pop(link, -1)))
        number = counts.get(link, 0)
        counts[link] = number + 1
        close = closes.setdefault(number, [tag, cycle])
        close[1] = max(close[1], cycle)

    # Place each event's words one per cycle after its last marker
    lines = ["{} E {} {:02x} {}".format(cycle, link, tag, hit) for cycle, link, tag, hit in markers]
    order = [closes[number] for number in sorted(closes)]
    position = 0
    group = []
    for item in read_items(os.path.join(folder, "expect.vec")):
        if item[0] == "S":
            continue
        group.append(("K" if item[0] == "K" else "T", item[1]))
        if group[-1][0] == "K":
            continue
        tag = fmt.TRAILER_WORD.get(int(item[1], 16), "tag")
        while position < len(order) and order[position][0] != tag:
            position += 1
        edge = order[position][1] if position < len(order) else 0
        position += 1
        for offset, (kind, word) in enumerate(group):
            lines.append("{} {} {}".format(edge + 1 + offset, kind, word))
        group = []
    with open(os.path.join(folder, "out.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")
    print("run_model: {} markers and {} words written to {}".format(
        len(markers), len(lines) - len(markers), os.path.join(folder, "out.txt")))
    return 0


def command_write(args):
    import otf_gen as gen
    from otf_model import scenarios, vectors

    if args.name not in scenarios.SCENARIOS:
        print("run_model: scenarios are {}".format(", ".join(sorted(scenarios.SCENARIOS))))
        return 1
    scenario = scenarios.SCENARIOS[args.name](gen)
    print("run_model: writing {} to {}".format(args.name, args.folder))
    words = vectors.write_case(scenario, args.folder)
    print("run_model: {} expected items".format(len(words)))
    return 0


def main():
    parser = argparse.ArgumentParser(description="Otoro-TF reference model")
    sub = parser.add_subparsers(dest="command", required=True)
    gen_parser = sub.add_parser("gen", help="run generated events through the model")
    gen_parser.add_argument("--seed", type=int, default=1)
    gen_parser.add_argument("--events", type=int, default=5)
    gen_parser.add_argument("--tracks", type=int)
    gen_parser.add_argument("--noise", type=int)
    gen_parser.add_argument("--out", help="file for the expected output words")
    gen_parser.add_argument("--verbose", action="store_true", help="print every track")
    case_parser = sub.add_parser("case", help="replay a case folder and compare with expect.vec")
    case_parser.add_argument("folder")
    out_parser = sub.add_parser("out", help="write out.txt of a case folder from its expected words")
    out_parser.add_argument("folder")
    write_parser = sub.add_parser("write", help="write a directed scenario as a case folder")
    write_parser.add_argument("name")
    write_parser.add_argument("folder")
    args = parser.parse_args()
    if args.command == "gen":
        return command_gen(args)
    if args.command == "write":
        return command_write(args)
    if args.command == "out":
        return command_out(args)
    return command_case(args)


if __name__ == "__main__":
    sys.exit(main())
