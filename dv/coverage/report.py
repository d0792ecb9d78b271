#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover-point coverage report
# =============================================================================

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
PLAN_ROW = re.compile(r"^(c_[a-z0-9_]+)\s")

failures = []
results = []


def item(ok, text):
    results.append(("PASS" if ok else "FAIL", text))
    if not ok:
        failures.append(text)


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_list(path):
    entries = []
    for raw in Path(path).read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            build, test, seed = line.split()[:3]
            entries.append((build, test, seed))
    return entries


# A line is "build test seed | expected failure | reason", as the test
# runner reads it. The pattern may hold " | ", the reason may not.
def read_known(path):
    known = {}
    if not Path(path).is_file():
        return known
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        head, _, rest = raw.partition(" | ")
        pattern, _, reason = rest.rpartition(" | ")
        fields = head.split()
        if len(fields) != 3 or not pattern.strip() or not reason.strip():
            item(False, f"known issue {path}:{number} cannot be read")
            continue
        try:
            known[tuple(fields)] = re.compile(pattern)
        except re.error:
            item(False, f"known issue {path}:{number}: \"{pattern}\" is not a pattern")
    return known


def read_filelist(path):
    files = set()
    for raw in Path(path).read_text().splitlines():
        line = re.sub(r"(//|#).*", "", raw).strip()
        if line.startswith("rtl/") and line.endswith(".sv"):
            files.add(line)
    return files


def read_plan(path):
    names = []
    for raw in Path(path).read_text().splitlines():
        match = PLAN_ROW.match(raw)
        if match and match.group(1) not in names:
            names.append(match.group(1))
    return names


def read_exclusions(path):
    code, cover = [], {}
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in raw.split("|")]
        if len(fields) != 3 or not all(fields):
            item(False, f"exclusion {path}:{number} cannot be read")
        elif fields[0] == "cover":
            cover[fields[1]] = fields[2]
        else:
            code.append((fields[0], fields[1], fields[2], number))
    return code, cover


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def merge(files, target):
    if not files:
        return {}
    cmd = ["verilator_coverage", "--write", str(target)] + [str(f) for f in files]
    run = subprocess.run(cmd, capture_output=True, text=True)
    if run.returncode != 0:
        item(False, f"verilator_coverage could not merge into {target}: {run.stderr.strip()[:200]}")
        return {}
    return parse(target)


def parse(path):
    points = {}
    lines = Path(path).read_text().splitlines()
    if not lines or lines[0] != HEADER:
        item(False, f"{path}: not a coverage data file")
        return points
    for number, raw in enumerate(lines[1:], 2):
        match = POINT.match(raw)
        if not match:
            item(False, f"{path}:{number}: line not parsed")
            continue
        fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if f)
        points[match.group(1)] = (fields, int(match.group(2)))
    return points


def source_lines(fields):
    if "S" not in fields:
        return set()
    lines = set()
    for part in fields["S"].split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def location(fields):
    return (fields.get("f"), int(fields.get("l", 0)), fields.get("n"), fields.get("t"),
            fields.get("o"))


# -----------------------------------------------------------------------------
# Exclusions resolved to source lines
# -----------------------------------------------------------------------------
def resolve(code_exclusions, root, build):
    excluded = defaultdict(dict)
    for target, text, reason, number in code_exclusions:
        only, _, path = target.rpartition(":")
        if only and only != build:
            continue
        source = root / path
        if not source.is_file():
            item(False, f"exclusion line {number}: {path} not found")
            continue
        if text == "*":
            excluded[path]["*"] = (reason, number)
            continue
        wanted = " ".join(text.split())
        hits = [i for i, line in enumerate(source.read_text().splitlines(), 1)
                if wanted in " ".join(line.split())]
        if len(hits) != 1:
            item(False, f"exclusion line {number}: \"{text}\" found on {len(hits)} lines of {path}")
            continue
        excluded[path][hits[0]] = (reason, number)
    return excluded


# -----------------------------------------------------------------------------
# Line and branch figures of one build
# -----------------------------------------------------------------------------
def figures(build, top, unit, files, excluded, out, per_file_target):
    hit = defaultdict(int)
    for data in (top, unit):
        for fields, count in data.values():
            hit[location(fields)] += count

    points = {}
    for fields, _ in top.values():
        if fields.get("t") in ("line", "branch") and fields.get("f") in files:
            points[location(fields)] = fields

    # Interfaces and the package hold declarations and functions, which carry
    # no points. A file with a process and no point was not elaborated.
    used = set()
    seen_files = {loc[0] for loc in points}
    for path in sorted(files - seen_files):
        if "*" in excluded.get(path, {}):
            used.add((path, "*"))
            print(f"{build}: {path} has no coverage points, excluded: {excluded[path]['*'][0]}")
        elif re.search(r"\balways(_ff|_comb)?\b", Path(path).read_text()):
            item(False, f"{build}: no coverage points of {path} in the data")
        else:
            print(f"{build}: {path} has no coverage points (no process), not counted")

    lines = defaultdict(bool)
    branches = {}
    # An excluded line leaves out every point that starts on it, with the lines
    # of its block, and its own line count
    dropped = set()
    for loc, fields in points.items():
        if loc[1] in excluded.get(loc[0], {}):
            used.add((loc[0], loc[1]))
            dropped.update((loc[0], n) for n in source_lines(fields))
    for loc, fields in points.items():
        path, number = loc[0], loc[1]
        covered = hit[loc] > 0
        marks = excluded.get(path, {})
        if "*" in marks:
            used.add((path, "*"))
            continue
        if number in marks:
            continue
        if fields.get("o") != "block":
            branches[loc] = covered
        for n in source_lines(fields):
            if n in marks:
                used.add((path, n))
            elif (path, n) not in dropped:
                lines[(path, n)] |= covered

    for path, marks in excluded.items():
        for n, (_, number) in marks.items():
            if path in files and (path, n) not in used:
                item(False, f"{build}: exclusion line {number} matches no coverage point "
                            f"({path}:{n})")

    missed = sorted([f"{p}:{n} line" for (p, n), ok in lines.items() if not ok] +
                    [f"{l[0]}:{l[1]} {l[4]} (column {l[2]})" for l, ok in branches.items()
                     if not ok], key=lambda s: (s.split(":")[0], int(s.split(":")[1].split()[0])))
    missed_file = out / f"coverage_{build.replace(':', '_')}_missed.txt"
    missed_file.write_text("\n".join(missed) + "\n")

    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (p, _), ok in lines.items():
        per_file[p][0] += ok
        per_file[p][1] += 1
    for loc, ok in branches.items():
        per_file[loc[0]][2] += ok
        per_file[loc[0]][3] += 1
    print(f"coverage of the {build} build, per file (lines hit/all, branches hit/all):")
    width = max([32] + [len(p) for p in per_file])
    for p in sorted(per_file):
        lh, la, bh, ba = per_file[p]
        print(f"  {p:{width}s} {lh:5d}/{la:<5d} {bh:5d}/{ba:<5d}")

    # Each file against the target as well, where the block asks for it
    if per_file_target:
        for p in sorted(per_file):
            lh, la, bh, ba = per_file[p]
            for kind, covered, total in (("lines", lh, la), ("branches", bh, ba)):
                pct = 100.0 * covered / total if total else 0.0
                item(total > 0 and pct >= TARGET,
                     f"{build} {p} {kind} {pct:.1f} % ({covered} of {total}), target {TARGET:.0f} %")

    for kind, table in (("lines", lines), ("branches", branches)):
        total = len(table)
        covered = sum(table.values())
        pct = 100.0 * covered / total if total else 0.0
        text = f"{build} {kind} {pct:.1f} % ({covered} of {total}), target {TARGET:.0f} %"
        item(total > 0 and pct >= TARGET, text)
    print(f"missed {build} lines and branches: {missed_file}")


# -----------------------------------------------------------------------------
# Cover points of the test plan
# -----------------------------------------------------------------------------
def cover_points(data_sets, plan, unreachable, cover_dir):
    counts = defaultdict(int)
    places = defaultdict(set)
    for data in data_sets:
        for fields, count in data.values():
            if fields.get("t") == "user" and fields.get("f", "").startswith(cover_dir):
                name = fields.get("o")
                counts[name] += count
                places[name].add((fields.get("f"), fields.get("l")))

    for name in sorted(set(counts) - set(plan)):
        item(False, f"cover {name} is not in the test plan")
    for name in sorted(set(unreachable) - set(plan)):
        item(False, f"exclusion of cover {name}, which is not in the test plan")
    for name in plan:
        if name not in counts:
            item(False, f"cover {name}: no data")
        elif len(places[name]) > 1:
            item(False, f"cover {name} is declared in more than one place")
        elif name in unreachable:
            item(counts[name] == 0,
                 f"cover {name} listed unreachable ({unreachable[name]}), hit {counts[name]}")
        else:
            item(counts[name] > 0, f"cover {name} hit {counts[name]}")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    # A build named here gives the coverage points of the RTL files in its
    # list. Every other build of the test list only adds hits to them.
    parser.add_argument("--build", nargs=2, action="append", required=True,
                        metavar=("BUILD", "FILELIST"))
    parser.add_argument("--cover-dir", required=True)
    parser.add_argument("--per-file-target", action="store_true")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    args = parser.parse_args()

    root = Path.cwd()
    out = Path(args.out)
    known = read_known(args.known)
    builds = dict(args.build)

    runs = defaultdict(list)
    for entry in read_list(args.list):
        build, test, seed = entry
        group = build if build in builds else "unit"
        data = out / build.replace(":", "_") / f"{test}.{seed}.dat"
        record = out / build.replace(":", "_") / f"{test}.{seed}.result"
        fields = record.read_text().rstrip("\n").split("\t") if record.is_file() else []
        passed = fields[:1] == ["PASS"]
        failure = fields[2] if len(fields) == 3 and not passed else None
        if data.is_file() and passed:
            runs[group].append(data)
        elif entry in known and failure is not None and known[entry].fullmatch(failure):
            print(f"no passing run of {build} {test} seed {seed}, a known issue, not counted")
        elif entry in known:
            item(False, f"{build} {test} seed {seed} did not fail as its known issue expects: "
                        f"{failure or 'no result record'}")
        else:
            item(False, f"no data from a passing run of {build} {test} seed {seed} ({data})")

    merged = {group: merge(runs[group], out / f"coverage_{group.replace(':', '_')}.dat")
              for group in list(builds) + ["unit"]}
    code_exclusions, unreachable = read_exclusions(args.exclusions)
    for build, filelist in builds.items():
        figures(build, merged[build], merged["unit"], read_filelist(filelist),
                resolve(code_exclusions, root, build), out, args.per_file_target)
    cover_points(merged.values(), read_plan(args.plan), unreachable, args.cover_dir)

    for status, text in results:
        print(f"{status}  {text}")
    print(f"{len(results) - len(failures)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
