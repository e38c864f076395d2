#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover point figures per RTL file
# =============================================================================
"""Read the merged coverage data, apply the exclusions and print the figures.

Points are merged over instances, parameter sets and benches by file, line,
column and kind. The lines of a file are those that a line or branch point
names, and a line counts as covered when every point that names it has been
reached, as in the annotated sources. Branches are the arms of if, case and
conditional operators in procedural code.
"""

import argparse
import collections
import os
import re
import sys

KIND_LINE = "line"
KIND_BRANCH = "branch"
KIND_USER = "user"


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_points(path, only=None):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#") or (only and only not in text):
                continue
            match = pattern.match(text)
            if not match:
                sys.exit(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_sources(path, seen=None):
    """Source files named by a file list and the lists it includes."""
    seen = seen if seen is not None else set()
    files = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.split("//")[0].strip()
            if not text or text.startswith("+"):
                continue
            if text.startswith("-f "):
                nested = text[3:].strip()
                if nested not in seen:
                    seen.add(nested)
                    files += read_sources(nested, seen)
            elif text.startswith("-v ") or text.startswith("-y "):
                continue
            else:
                files.append(os.path.normpath(text))
    return files


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 3)
            if len(parts) < 4 or not parts[3].strip():
                sys.exit(f"{path}:{number}: needs file, lines, kind and a reason")
            file_name, lines, kind, reason = parts
            if kind not in ("line", "branch", "all"):
                sys.exit(f"{path}:{number}: kind must be line, branch or all")
            if lines == "*":
                low, high = 0, 1 << 30
            elif re.fullmatch(r"\d+(-\d+)?", lines):
                low, _, high = lines.partition("-")
                low, high = int(low), int(high or low)
            else:
                sys.exit(f"{path}:{number}: lines must be N, N-M or *")
            rules.append({"file": os.path.normpath(file_name), "low": low, "high": high,
                          "kind": kind, "reason": reason, "where": f"{path}:{number}",
                          "used": 0})
    return rules


def read_user_hits(path):
    """Cover points hit by each run, from the data file of every run."""
    hits = collections.defaultdict(list)
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            parts = text.split()
            if len(parts) != 2:
                continue
            name, data = parts
            for point in read_points(data, "\x01t\x02user\x01"):
                if point["count"]:
                    hits[point.get("h", "")].append(name)
    return hits


def read_known_misses(path):
    """Listed misses of the coverage target, each with its figure and reason."""
    misses = {"figure": {}, "cover": {}, "run": {}}
    if not path or not os.path.exists(path):
        return misses
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 3)
            if len(parts) < 4 or parts[0] not in misses:
                sys.exit(f"{path}:{number}: needs figure, cover or run, a name, a figure and a reason")
            kind, name, figure, reason = parts
            if kind == "figure":
                if name not in ("lines", "branches") or not re.fullmatch(r"\d+(\.\d+)?", figure):
                    sys.exit(f"{path}:{number}: a figure names lines or branches and a percentage")
                figure = float(figure)
            misses[kind][name] = {"figure": figure, "reason": reason, "where": f"{path}:{number}"}
    return misses


def read_cover_points(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or parts[1] not in ("required", "planned"):
                sys.exit(f"{path}:{number}: needs name, required or planned, and the plan's text")
            entries.append({"name": parts[0], "status": parts[1], "text": parts[2]})
    return entries


# -----------------------------------------------------------------------------
# Classification
# -----------------------------------------------------------------------------
def kind_of(point):
    return {"line": KIND_LINE, "branch": KIND_BRANCH, "user": KIND_USER}.get(point.get("t"))


def lines_of(point):
    spec = point.get("S", "")
    lines = set()
    for part in filter(None, spec.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def excluded(rules, file_name, line, kind):
    for rule in rules:
        if rule["file"] == file_name and rule["low"] <= line <= rule["high"] \
                and rule["kind"] in (kind, "all"):
            rule["used"] += 1
            return True
    return False


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--sources", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--limit", type=float, required=True)
    parser.add_argument("--uncovered", help="file for the list of uncovered lines and branches")
    parser.add_argument("--runs", help="file of run names and their data files, to name the runs "
                        "that hit each cover point")
    parser.add_argument("--known-misses", help="listed misses of the target, with figure and reason")
    arguments = parser.parse_args()

    points = read_points(arguments.data)
    sources = read_sources(arguments.sources)
    rules = read_exclusions(arguments.exclusions)
    plan = read_cover_points(arguments.cover_points)
    known = read_known_misses(arguments.known_misses)
    failed = False
    listed_misses = []

    # Merge over instances and benches
    merged = collections.defaultdict(int)
    user = collections.defaultdict(int)
    for point in points:
        kind = kind_of(point)
        if kind is None:
            continue
        if kind == KIND_USER:
            user[point.get("h", "")] += point["count"]
            continue
        file_name = os.path.normpath(point.get("f", ""))
        if file_name not in sources:
            continue
        key = (file_name, int(point.get("l", 0)), point.get("n", ""), kind,
               point.get("o", ""), tuple(sorted(lines_of(point))))
        merged[key] += point["count"]

    # Per file tallies
    line_counts = collections.defaultdict(dict)
    branches = collections.defaultdict(list)
    excluded_count = collections.Counter()
    for (file_name, line, column, kind, comment, lines), count in merged.items():
        for each in lines:
            if excluded(rules, file_name, each, KIND_LINE):
                excluded_count[KIND_LINE] += 1
                continue
            line_counts[file_name][each] = min(line_counts[file_name].get(each, count), count)
        if kind == KIND_LINE:
            continue
        if excluded(rules, file_name, line, KIND_BRANCH):
            excluded_count[KIND_BRANCH] += 1
        else:
            branches[file_name].append((line, column, comment, count))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'File':<32} {'Lines':>13} {'%':>7} {'Branches':>13} {'%':>7}")
    total = collections.Counter()
    for file_name in sources:
        lines = line_counts.get(file_name, {})
        arms = branches.get(file_name, [])
        line_hit = sum(1 for count in lines.values() if count > 0)
        arm_hit = sum(1 for arm in arms if arm[3] > 0)
        total.update(lines=len(lines), lines_hit=line_hit, arms=len(arms), arms_hit=arm_hit)
        if not lines and not arms:
            print(f"{file_name:<32} {'no points':>13}")
            continue
        print(f"{file_name:<32} {line_hit:>6}/{len(lines):<6} {percent(line_hit, len(lines)):>6.1f}%"
              f" {arm_hit:>6}/{len(arms):<6} {percent(arm_hit, len(arms)):>6.1f}%")
    line_total = percent(total["lines_hit"], total["lines"])
    arm_total = percent(total["arms_hit"], total["arms"])
    print(f"{'Total':<32} {total['lines_hit']:>6}/{total['lines']:<6} {line_total:>6.1f}%"
          f" {total['arms_hit']:>6}/{total['arms']:<6} {arm_total:>6.1f}%")
    print(f"excluded: {excluded_count[KIND_LINE]} line points, "
          f"{excluded_count[KIND_BRANCH]} branch points")

    if total["lines"] == 0 or total["arms"] == 0:
        print("no line or branch point of the RTL was found in the data")
        failed = True
    # A figure below the limit passes only as a listed miss, and only while it
    # stays at or above the listed figure, so that a loss of coverage fails.
    for name, figure in (("lines", line_total), ("branches", arm_total)):
        entry = known["figure"].get(name)
        shown = round(figure, 1)
        if shown >= arguments.limit:
            if entry:
                print(f"{name}: {shown:.1f}% reaches the specification's {arguments.limit:.0f}%, "
                      f"so the miss of {entry['where']} no longer holds and must be removed")
                failed = True
            continue
        text = f"{name}: {shown:.1f}% is below the specification's {arguments.limit:.0f}%"
        if not entry:
            print(f"{text}, and the miss is not listed")
            failed = True
        elif shown < entry["figure"]:
            print(f"{text} and below the {entry['figure']:.1f}% of the listed miss ({entry['where']})")
            failed = True
        else:
            print(f"{text}: KNOWN MISS, listed at {entry['figure']:.1f}% ({entry['where']}): "
                  f"{entry['reason']}")
            listed_misses.append(f"{name} {shown:.1f}%")
    for rule in rules:
        if rule["used"] == 0:
            print(f"{rule['where']}: exclusion matches no point")
            failed = True

    # Uncovered lines and branches
    if arguments.uncovered:
        with open(arguments.uncovered, "w", encoding="utf-8") as handle:
            for file_name in sources:
                missed = sorted(line for line, count in line_counts.get(file_name, {}).items()
                                if count == 0)
                arms = sorted(arm for arm in branches.get(file_name, []) if arm[3] == 0)
                if not missed and not arms:
                    continue
                with open(file_name, encoding="utf-8", errors="replace") as source:
                    text = source.read().split("\n")
                handle.write(f"== {file_name}\n")
                def source(line):
                    return text[line - 1].strip() if line <= len(text) else "(past the end)"
                for line in missed:
                    handle.write(f"line   {line:>5}: {source(line)}\n")
                for line, column, comment, _ in arms:
                    handle.write(f"branch {line:>5} {comment:<6}: {source(line)}\n")

    # Cover points of the test plan
    run_hits = read_user_hits(arguments.runs) if arguments.runs else {}
    print()
    print("Cover points of the test plan")
    listed = set()
    missed_required = 0
    for entry in plan:
        names = [name for name in user if name.endswith(entry["name"])]
        listed.update(names)
        if not names:
            print(f"  {entry['name']:<44} NOT IN THE DATA  {entry['text']}")
            if entry["status"] == "required":
                missed_required += 1
            continue
        count = sum(user[name] for name in names)
        state = "hit" if count else ("MISSED" if entry["status"] == "required" else "missed, planned")
        known_entry = known["cover"].get(entry["name"])
        if not count and entry["status"] == "required":
            if known_entry:
                state = "KNOWN MISS"
                listed_misses.append(entry["name"])
            else:
                missed_required += 1
        elif count and known_entry:
            print(f"  {entry['name']} is hit, so the miss of {known_entry['where']} must be removed")
            failed = True
        print(f"  {entry['name']:<44} {count:>9} {state:<16} {entry['text']}")
        if state == "KNOWN MISS":
            print(f"  {'':<44} listed: {known_entry['reason']}")
        if arguments.runs and count:
            tests = sorted({run for name in names for run in run_hits.get(name, [])})
            print(f"  {'':<44} hit by {', '.join(tests) if tests else 'no single run'}")
    if missed_required:
        print(f"{missed_required} required cover points missed")
        failed = True
    for name, entry in known["cover"].items():
        if not any(point["name"] == name for point in plan):
            print(f"{entry['where']}: {name} is no cover point of the test plan")
            failed = True

    others = sorted(name for name in user if name not in listed)
    hit = sum(1 for name in others if user[name])
    print(f"other cover points of the checkers: {hit} of {len(others)} hit")
    for name in others:
        if not user[name]:
            print(f"  missed: {name}")

    print()
    if failed:
        print(f"coverage: FAILED, lines {line_total:.1f}%, branches {arm_total:.1f}%")
    elif listed_misses:
        print(f"coverage: lines {line_total:.1f}%, branches {arm_total:.1f}%, specification "
              f"{arguments.limit:.0f}% NOT REACHED, passing only on the known misses of "
              f"{arguments.known_misses}: {', '.join(listed_misses)}")
    else:
        print(f"coverage: lines {line_total:.1f}%, branches {arm_total:.1f}%, every required "
              "cover point hit")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
