#!/usr/bin/env python3
# =============================================================================
# unique.py : points that only one coverage run reaches
# =============================================================================
"""For each run of a coverage target's data.txt, count the RTL lines,
branches and cover points that no other run reaches. A run with none adds
nothing to the merged figures and can be left out of the target."""

import argparse
import collections
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import report  # noqa: E402


def reached(path, sources, rules):
    """Keys of the RTL lines, branches and cover points that a run reached."""
    hits = set()
    merged = collections.defaultdict(int)
    for point in report.read_points(path):
        kind = report.kind_of(point)
        if kind is None:
            continue
        if kind == report.KIND_USER:
            merged[("user", point.get("h", ""))] += point["count"]
            continue
        file_name = os.path.normpath(point.get("f", ""))
        if file_name not in sources:
            continue
        key = (file_name, int(point.get("l", 0)), point.get("n", ""), kind, point.get("o", ""),
               tuple(sorted(report.lines_of(point))))
        merged[key] += point["count"]
    for key, count in merged.items():
        if not count:
            continue
        if key[0] == "user":
            hits.add(key)
            continue
        file_name, line, _, kind, _, lines = key
        if kind == report.KIND_BRANCH and not report.excluded(rules, file_name, line, kind):
            hits.add(("branch",) + key)
        for each in lines:
            if not report.excluded(rules, file_name, each, report.KIND_LINE):
                hits.add(("line", file_name, each))
    return hits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", help="data.txt of a coverage target: run name and data file")
    parser.add_argument("--sources", default="rtl/dnb_acl.f")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    arguments = parser.parse_args()

    sources = report.read_sources(arguments.sources)
    rules = report.read_exclusions(arguments.exclusions)
    runs = []
    with open(arguments.runs, encoding="utf-8") as handle:
        for text in handle:
            parts = text.split()
            if len(parts) == 2:
                runs.append((parts[0], os.path.basename(parts[1]), reached(parts[1], sources, rules)))
    if not runs:
        print(f"{arguments.runs}: no runs")
        return 1

    owners = collections.Counter()
    for _, _, hits in runs:
        owners.update(hits)
    print(f"{'Run':<44} {'Lines':>6} {'Branches':>9} {'Points':>7}  cover points only this run hits")
    for _, data, hits in runs:
        alone = [key for key in hits if owners[key] == 1]
        kinds = collections.Counter(key[0] for key in alone)
        points = sorted(key[1].rsplit(".", 1)[-1] for key in alone if key[0] == "user")
        print(f"{data:<44} {kinds['line']:>6} {kinds['branch']:>9} {kinds['user']:>7}  "
              f"{' '.join(points)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
