#!/usr/bin/env python3
# Covariance invariant count

import contextlib
import importlib.util
import io
import json
import os
import sys
from collections import Counter

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from otf_model import chain, formats as fmt, kfsched, kfupd  # noqa: E402

COV = kfupd.COV


def broken(cov, nump):
    """Pairs (i, i) with a variance below 1 and (i, j) with a negative 2 x 2 principal minor."""
    pairs = [(i, i) for i in range(nump) if cov[COV[(i, i)]] < 1]
    for i in range(nump):
        for j in range(i + 1, nump):
            if cov[COV[(i, i)]] * cov[COV[(j, j)]] < cov[COV[(i, j)]] ** 2:
                pairs.append((i, j))
    return pairs


def describe(where, req, child, pairs):
    """One failing update: event, candidate, layer, hit, and the parent and child words of each pair."""
    hit = fmt.GPOS.unpack(req.hit)
    parent = req.state
    text = ["minor_count: tag {} config bank {} {} cand ({}, {}) layer {} hit r {} phi {} z {} sat {} -> {}".format(
        where.get("tag"), req.bank, where.get("pass", "fit"), where.get("col"), where.get("row"), req.layer,
        hit["r"], hit["phi"], hit["z"], parent.sat, child.sat)]
    for i, j in pairs:
        text.append("    pair {}{}: parent P{}{} {} P{}{} {} P{}{} {}, child {} {} {}".format(
            i, j, i, i, parent.cov[COV[(i, i)]], j, j, parent.cov[COV[(j, j)]], i, j, parent.cov[COV[(i, j)]],
            child.cov[COV[(i, i)]], child.cov[COV[(j, j)]], child.cov[COV[(i, j)]]))
    return "\n".join(text)


def main():
    listing = "--list" in sys.argv
    sys.argv = [arg for arg in sys.argv if arg != "--list"]
    if len(sys.argv) != 3:
        raise SystemExit("usage: minor_count.py [--list] <case name or json> <out dir>\n"
                         "Counts the worker updates of a top-level case that break a covariance invariant in the "
                         "model.")
    stats = Counter()
    failures = []
    where = {}
    update = kfupd.update
    process = chain.Chain.process
    fit = kfsched.fit
    refit = kfsched.refit

    # Note the event and the candidate of each update, for the listing
    def process_noted(self, record, *args, **kwargs):
        where["tag"] = record.tag
        return process(self, record, *args, **kwargs)

    def fit_noted(candidate, *args, **kwargs):
        where.update(col=candidate.col, row=candidate.row)
        where["pass"] = "fit"
        return fit(candidate, *args, **kwargs)

    def refit_noted(candidate, *args, **kwargs):
        where.update(col=candidate.col, row=candidate.row)
        where["pass"] = "refit"
        return refit(candidate, *args, **kwargs)

    # The worker's checker counts a child without sat whose parent had no sat and kept the invariants
    def counted(req, bank, fit_d0=None):
        result = update(req, bank, fit_d0)
        nump = kfupd.num_params(fit_d0)
        parent, child = req.state, result.state
        stats["updates"] += 1
        stats["sat"] += child.sat
        if not broken(parent.cov, nump):
            pairs = broken(child.cov, nump)
            # Both covariance checkers test the minors only without sat; the first count also takes flagged updates
            stats["broken any"] += bool(pairs)
            if pairs and listing:
                failures.append(describe(where, req, result.state, pairs))
            if not parent.sat and not child.sat:
                stats["broken"] += bool(pairs)
                for i, j in pairs:
                    stats["pair {}{}".format(i, j)] += 1
        return result

    kfupd.update = counted
    kfsched.kfupd.update = counted
    chain.Chain.process = process_noted
    kfsched.fit = fit_noted
    kfsched.refit = refit_noted
    spec = importlib.util.spec_from_file_location("make_case", os.path.join(HERE, "make_case.py"))
    make_case = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(make_case)
    sys.argv = sys.argv[:3]
    with contextlib.redirect_stdout(io.StringIO()):
        make_case.main()
    for text in failures:
        print(text)
    print("minor_count: {} updates, {} with sat, {} break an invariant ({} of them without sat) {}".format(
        stats["updates"], stats["sat"], stats["broken any"], stats["broken"],
        json.dumps({k: v for k, v in sorted(stats.items()) if k.startswith("pair")})))


if __name__ == "__main__":
    main()
