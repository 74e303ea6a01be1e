#!/usr/bin/env python3
"""Register map of the cfg unit test."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
INDEX_RANGES = {"p": range(5), "l": range(6), "k": range(16), "j": range(4), "i": range(12), "m": range(4)}


def list_rows(text, header):
    """Rows of the list-table that follows a line containing header."""
    start = text.index(header)
    rows = []
    for block in re.split(r"\n   \* -", text[start:])[1:]:
        cells = [block.split("\n")[0].strip()]
        for line in block.split("\n")[1:]:
            if line.startswith("     - ") or line == "     -":
                cells.append(line[7:].strip())
            elif line.startswith("       ") and cells:
                cells[-1] += " " + line.strip()
            elif line.strip() == "" or not line.startswith(" "):
                break
        rows.append(cells)
        if "\n\n" in block and not block.split("\n\n")[1].startswith("   *"):
            break
    return rows


def field_mask(bits):
    if ":" in bits:
        hi, lo = (int(x) for x in bits.split(":"))
    else:
        hi = lo = int(bits)
    return ((1 << (hi - lo + 1)) - 1) << lo


def kalman_defaults():
    text = (ROOT / "doc" / "kalman.rst").read_text()
    seed = int(re.search(r"Every SEED_COV\[p\] defaults to 2\^24 \((0x[0-9A-Fa-f]+)\)", text).group(1), 16)
    hit_var = {}
    for name in ("HIT_VAR_RPHI[l]", "HIT_VAR_Z[l]"):
        defaults = text[text.index("Defaults\n~~~~"):]
        block = defaults[defaults.index("   * - " + name + "\n"):]
        hit_var[name] = [int(v) for v in re.findall(r"\n     - (\d+)", block)[:6]]
    ms = {}
    for name in ("MS_RPHI", "MS_Z"):
        block = text[text.index(".. list-table:: %s[l][b]" % name):]
        values = re.findall(r"\n     - ((?:\d+ ){15}\d+)", block)[:6]
        ms[name] = [[int(v) for v in row.split()] for row in values]
    return seed, hit_var, ms


def vertex_weights(text):
    """Reset value of each PV_WEIGHT register, checked against the weights listed beside it."""
    values = {}
    for cells in list_rows(text, ".. list-table::\n   :header-rows: 1\n   :widths: 16 40 44"):
        if cells[0] == "Register":
            continue
        m = re.fullmatch(r"PV_WEIGHT\[(\d)\]", cells[0])
        if not m:
            raise SystemExit("gen_vectors: vertex weight row not understood: %r" % cells[0])
        value = int(cells[1], 16)
        weights = [int(w) for w in cells[2].split(",")]
        if [(value >> (8 * j)) & 0xFF for j in range(4)] != weights:
            raise SystemExit("gen_vectors: %s = %s does not hold the weights %s" % (cells[0], cells[1], cells[2]))
        values[int(m.group(1))] = value
    if sorted(values) != list(INDEX_RANGES["m"]):
        raise SystemExit("gen_vectors: the vertex weight table does not list PV_WEIGHT[0] to [3]")
    return values


def accepted_ranges(text):
    """Register name to (low, high) from the accepted ranges, None for a whole field."""
    ranges = {}
    for cells in list_rows(text, ".. list-table::\n   :header-rows: 1\n   :widths: 22 30 48"):
        if cells[0] == "Register":
            continue
        names, cell = cells[0].split(", "), cells[1]
        if cell == "Whole field":
            limits = None
        else:
            m = re.fullmatch(r"([\d,]+) to ([\d,]+)", cell)
            if not m:
                raise SystemExit("gen_vectors: accepted range of %s not understood: %r" % (cells[0], cell))
            limits = tuple(int(v.replace(",", "")) for v in m.groups())
        for name in names:
            ranges[name] = limits
    if not ranges:
        raise SystemExit("gen_vectors: no accepted ranges found in the register document")
    return ranges


def expand(addr_text):
    """Addresses named by an address cell, with the index values that produced them."""
    addr_text = addr_text.replace(" ", "")
    m = re.fullmatch(r"0x([0-9A-Fa-f]+)\+4\(16l\+b\)", addr_text)
    if m:
        base = int(m.group(1), 16)
        return [(base + 4 * (16 * l + b), (l, b)) for l in range(6) for b in range(16)]
    m = re.fullmatch(r"0x([0-9A-Fa-f]+)\+4([a-z])", addr_text)
    if m:
        base = int(m.group(1), 16)
        return [(base + 4 * n, (n,)) for n in INDEX_RANGES[m.group(2)]]
    m = re.fullmatch(r"0x([0-9A-Fa-f]+)", addr_text)
    if m:
        return [(int(m.group(1), 16), ())]
    return None


def check_model(regs):
    """Compare the map read from the document with the register model of the bit-exact model."""
    from otf_model import regs as model

    errors = []
    if regs[model.ID]["reset"] != model.ID_VALUE:
        errors.append("ID %08x, model %08x" % (regs[model.ID]["reset"], model.ID_VALUE))
    for addr, (_, width, default) in sorted(model.SHADOWS.items()):
        reg = regs.get(addr)
        if reg is None or reg["access"] != "SH":
            errors.append("shadow %03x of the model is not a shadow in the document" % addr)
        elif reg["rw"] != (1 << width) - 1 or reg["reset"] != default:
            errors.append("shadow %03x: field %x reset %x, model %x reset %x" % (
                addr, reg["rw"], reg["reset"], (1 << width) - 1, default))
    clamped = {a for a, r in regs.items() if r["ranged"] and (r["low"] != 0 or r["high"] != r["rw"])}
    for addr in sorted(clamped | set(model.ACCEPTED)):
        limits = (regs[addr]["low"], regs[addr]["high"]) if addr in regs else None
        if limits != model.ACCEPTED.get(addr, (0, regs[addr]["rw"]) if addr in regs else None):
            errors.append("range of %03x: %s, model %s" % (addr, limits, model.ACCEPTED.get(addr)))
    for name, addr in model.COUNTERS.items():
        if regs.get(addr, {}).get("access") != "RO":
            errors.append("counter %s at %03x is not a counter in the document" % (name, addr))
    if errors:
        raise SystemExit("gen_vectors: the document and the model's register map differ:\n  " + "\n  ".join(errors))
    return len(model.SHADOWS), len(model.ACCEPTED)


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")

    # Read the expected map from the register and Kalman documents
    text = (ROOT / "doc" / "registers.rst").read_text()
    seed, hit_var, ms = kalman_defaults()
    weights = vertex_weights(text)
    regs = {}
    names = {}
    current = None
    for cells in list_rows(text, ".. list-table::\n   :header-rows: 1\n   :widths: 10 20 8 10 14 38"):
        if cells[0] == "Address":
            continue
        addr_cell, name, bits, access, reset = cells[:5]
        if addr_cell:
            current = expand(addr_cell)
        if current is None:
            continue
        names[name] = [addr for addr, _ in current]
        mask = field_mask(bits)
        for addr, index in current:
            reg = regs.setdefault(addr, {"reset": 0, "rw": 0, "w1": 0, "access": access, "dynamic": 0})
            if access in ("RW", "SH"):
                reg["rw"] |= mask
            if access == "W1":
                reg["w1"] |= mask
                continue
            if reg["access"] in ("RW", "SH", "W1") and access in ("RW", "SH"):
                reg["access"] = access
            value = None
            lo = (mask & -mask).bit_length() - 1
            if reset.startswith("0x"):
                value = int(reset.split(",")[0], 16)
            elif re.fullmatch(r"\d+(, power-on only| at power-on)?", reset):
                value = int(reset.split(",")[0].split()[0])
            elif reset == "Kalman default":
                if name.startswith("SEED_COV"):
                    value = seed
                elif name.startswith("HIT_VAR_RPHI"):
                    value = hit_var["HIT_VAR_RPHI[l]"][index[0]]
                elif name.startswith("HIT_VAR_Z"):
                    value = hit_var["HIT_VAR_Z[l]"][index[0]]
                elif name.startswith("MS_RPHI"):
                    value = ms["MS_RPHI"][index[0]][index[1]]
                elif name.startswith("MS_Z"):
                    value = ms["MS_Z"][index[0]][index[1]]
            elif reset == "See below" and name == "PV_WEIGHT[m]":
                value = weights[index[0]]
            if value is None:
                reg["dynamic"] |= mask
            else:
                reg["reset"] |= (value << lo) & mask
    for cells in list_rows(text, ".. list-table::\n   :header-rows: 1\n   :widths: 14 22 64"):
        if cells[0] == "Address":
            continue
        for addr, _ in expand(cells[0]):
            regs[addr] = {"reset": 0, "rw": 0, "w1": 0, "access": "RO", "dynamic": 0}
    for reg in regs.values():
        reg.update(low=0, high=0xFFFFFFFF, ranged=0)
    clamped = 0
    for name, limits in accepted_ranges(text).items():
        if name not in names:
            raise SystemExit("gen_vectors: %s has an accepted range but is not in the register map" % name)
        for addr in names[name]:
            reg = regs[addr]
            low, high = limits if limits else (0, reg["rw"])
            if reg["rw"] & (reg["rw"] + 1) or high > reg["rw"] or low > high:
                raise SystemExit("gen_vectors: accepted range of %s does not fit its field" % name)
            if not low <= reg["reset"] <= high:
                raise SystemExit("gen_vectors: reset value of %s is outside its accepted range" % name)
            reg.update(low=low, high=high, ranged=1)
            if limits:
                clamped += 1
    shadows, ranges = check_model(regs)
    print("gen_vectors: the document agrees with the model on %d shadows, %d accepted ranges and the counters" % (
        shadows, ranges))
    codes = {"RO": 0, "RW": 1, "SH": 1, "WO": 2, "W1": 1}
    with open(out_dir / "regs.vec", "w") as f:
        f.write("# addr reset rw_mask w1_mask dynamic_mask access (0 RO, 1 RW, 2 WO) range_low range_high ranged\n")
        for addr in sorted(regs):
            r = regs[addr]
            f.write("%04x %08x %08x %08x %08x %d %08x %08x %d\n" % (
                addr, r["reset"], r["rw"], r["w1"], r["dynamic"], codes[r["access"]], r["low"], r["high"],
                r["ranged"]))
    print("gen_vectors: %d registers written to %s, %d of them clamped to an accepted range" % (
        len(regs), out_dir / "regs.vec", clamped))


if __name__ == "__main__":
    main()
