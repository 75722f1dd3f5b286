#!/usr/bin/env python3
"""Merge the coverage data of the last test run and report it per unit.

Reads every build/<testbench>/cov/<test>.dat, merges them with verilator_coverage, applies the
exclusions of dv/coverage_exclusions.txt, and prints line and branch coverage per RTL file and
for the whole design, then the hits of every cover point. It ends with the line
'coverage: N passed, M failed'. A run of a CI test list without its data file, a module of the
design without coverage points, and a unit short of the target that the exclusion file does not
list all fail.
"""

import argparse
import collections
import glob
import os
import re
import shutil
import subprocess
import sys

TARGET = 90.0
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


class Result:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.known = 0

    def ok(self, text):
        self.passed += 1
        print(f"PASS {text}")

    def fail(self, text):
        self.failed += 1
        print(f"FAIL {text}")

    def known_fail(self, text):
        self.known += 1
        print(f"KNOWN-FAIL {text}")


def finish(result):
    if result.known:
        print(f"{result.known} known failures")
    print(f"coverage: {result.passed} passed, {result.failed} failed")
    return 0 if result.failed == 0 else 1


def parse_key(key):
    """Split a Verilator coverage key into its fields."""
    fields = {}
    for part in key.split("\x01"):
        if not part:
            continue
        name, sep, value = part.partition("\x02")
        if not sep:
            return None
        fields[name] = value
    return fields


def read_data(path):
    """Return the points of one data file as (fields, count), and the lines it could not read."""
    points = []
    bad = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            fields = parse_key(match.group(1)) if match else None
            if fields is None or "t" not in fields:
                bad.append(f"{path}:{number}: {line[:80]!r}")
                continue
            points.append((fields, int(match.group(2))))
    return points, bad


def rtl_file(path):
    """Return rtl/<name> for a file of the design, or None for any other file."""
    index = path.rfind("/rtl/")
    if index < 0:
        return "rtl/" + path[4:] if path.startswith("rtl/") else None
    return path[index + 1:]


def read_exclusions(path, result):
    """Read 'file | source text | reason', 'cover | bin | reason' and 'short | unit kind | reason'
    lines."""
    code = []
    cover = {}
    short = {}
    if not os.path.isfile(path):
        result.fail(f"exclusion file {os.path.relpath(path, ROOT)} is missing")
        return None, None, None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            if len(parts) != 3 or not all(parts):
                result.fail(f"exclusion line {number} is not 'file | source text | reason': {text}")
                continue
            if parts[0] == "cover":
                cover[parts[1]] = parts[2]
            elif parts[0] == "short":
                if not re.fullmatch(r"\S+ (line|branch)", parts[1]):
                    result.fail(f"exclusion line {number} is not 'short | <unit> line|branch | "
                                f"reason': {text}")
                    continue
                short[parts[1]] = parts[2]
            else:
                code.append({"file": parts[0], "text": parts[1], "reason": parts[2],
                             "line": number, "used": 0})
    return code, cover, short


def ci_lists():
    """Return (list file, build folder names, test name) for every run of the CI test lists that
    must leave a data file. Known failures may stop before the data is written, so they are left
    out. The two-node and cluster lists share one testbench, whose builds may be named or merged
    in other ways, so their data may sit in any build folder that is not a unit's."""
    runs = []
    lists = [(os.path.join(ROOT, "dv", name, "tests.txt"), None) for name in ("top", "cluster")]
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "tests.txt"))):
        lists.append((path, (os.path.basename(os.path.dirname(path)),)))
    for path, folders in lists:
        if not os.path.isfile(path):
            continue
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                text = line.strip()
                if not text or text.startswith("#") or text.startswith("known:"):
                    continue
                runs.append((os.path.relpath(path, ROOT), folders, text.split()[0]))
    return runs


def design_modules():
    """Return rtl/<file> for every file of the design's file list that declares a module with
    procedural blocks or continuous assignments. A module of instances alone has no points."""
    names = []
    with open(os.path.join(ROOT, "rtl", "stg_ttcc.f"), encoding="utf-8") as handle:
        for line in handle:
            text = line.strip()
            if not text.endswith(".sv"):
                continue
            name = rtl_file(text.replace("${STG_ROOT}/", ""))
            with open(os.path.join(ROOT, name), encoding="utf-8") as source:
                body = source.read()
            if re.search(r"^\s*module\s", body, re.MULTILINE) and \
                    re.search(r"^\s*(always\w*|assign)\b", body, re.MULTILINE):
                names.append(name)
    return names


def source_lines(name, cache):
    if name not in cache:
        path = os.path.join(ROOT, name)
        try:
            with open(path, encoding="utf-8") as handle:
                cache[name] = [line.strip() for line in handle]
        except OSError:
            cache[name] = None
    return cache[name]


def excluded(entry_list, name, line_number, cache):
    lines = source_lines(name, cache)
    if lines is None or not 1 <= line_number <= len(lines):
        return None
    text = lines[line_number - 1]
    for entry in entry_list:
        if entry["file"] == name and entry["text"] in text:
            entry["used"] += 1
            return entry
    return None


def source_numbers(spec):
    """Expand an S field such as '105,107-110' into line numbers."""
    numbers = []
    for part in spec.split(","):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=os.path.join(ROOT, "build"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage_exclusions.txt"))
    parser.add_argument("--unhit", action="store_true", help="list every unhit line and branch")
    args = parser.parse_args()
    result = Result()

    # Find the data of the last run
    files = sorted(glob.glob(os.path.join(args.build, "*", "cov", "*.dat")))
    if not files:
        print(f"coverage: no data in {args.build}/*/cov, run make test first (it builds with "
              "STG_COVERAGE=1)")
        result.fail("coverage data present")
        return finish(result)
    builds = sorted({os.path.basename(os.path.dirname(os.path.dirname(f))) for f in files})
    print(f"== coverage of {len(files)} runs in {len(builds)} builds: {', '.join(builds)}")

    # Every run of the CI lists must have left its data file
    present = {(os.path.basename(os.path.dirname(os.path.dirname(f))),
                os.path.basename(f)[:-4]) for f in files}
    units = {os.path.basename(path) for path in glob.glob(os.path.join(ROOT, "dv", "unit", "*"))}
    other = sorted({folder for folder, _ in present} - units)
    missing = [(path, name) for path, folders, name in ci_lists()
               if not any((folder, name) in present for folder in (folders or other))]
    for path, name in missing[:20]:
        print(f"    no data file for {name} of {path}")
    if missing:
        result.fail(f"data files of the CI test lists ({len(missing)} runs without one)")
    else:
        result.ok("every run of the CI test lists left a data file")

    # Merge them
    tool = shutil.which("verilator_coverage")
    if tool is None:
        result.fail("verilator_coverage is on the PATH")
        return finish(result)
    out_dir = os.path.join(args.build, "coverage")
    os.makedirs(out_dir, exist_ok=True)
    merged = os.path.join(out_dir, "merged.dat")
    with open(os.path.join(out_dir, "inputs.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(files) + "\n")
    run = subprocess.run([tool, "--write", merged] + files, capture_output=True, text=True,
                         check=False)
    if run.returncode != 0 or not os.path.isfile(merged):
        print(run.stdout[-2000:] + run.stderr[-2000:])
        result.fail("verilator_coverage merges the data files")
        return finish(result)
    points, bad = read_data(merged)
    if bad or not points:
        for line in bad[:10]:
            print(f"    unparsed: {line}")
        result.fail(f"merged report parses ({len(bad)} unparsed lines, {len(points)} points)")
        return finish(result)
    result.ok(f"merged report parses ({len(points)} points)")

    # Sum the points of the design over instances and builds. A line point is a block, and its
    # S field lists the source lines of the block, so line coverage counts those lines.
    code, cover_known, short_known = read_exclusions(args.exclusions, result)
    if code is None:
        return finish(result)
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    cover = collections.defaultdict(int)
    for fields, count in points:
        kind = fields["t"]
        if kind == "covergroup":
            cover[fields.get("h", "?")] += count
            continue
        name = rtl_file(fields.get("f", ""))
        if name is None:
            continue
        if kind == "line":
            for number in source_numbers(fields.get("S", fields.get("l", "0"))):
                lines[(name, number)] += count
        elif kind == "branch":
            key = (name, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
            branches[key] += count

    # Apply the exclusions
    cache = {}
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    unhit = collections.defaultdict(list)
    items = [((name, number, "line", ""), count) for (name, number), count in lines.items()]
    items += [((name, number, "branch", what), count)
              for (name, number, _, what), count in branches.items()]
    for (name, number, kind, what), count in sorted(items):
        stats = per_file[name]
        if excluded(code, name, number, cache):
            stats["excluded"] += 1
            continue
        stats[kind][1] += 1
        if count > 0:
            stats[kind][0] += 1
        else:
            unhit[name].append(f"{kind} {number}" + (f" {what}" if kind == "branch" else ""))
    for entry in code:
        if entry["used"] == 0:
            result.fail(f"exclusion line {entry['line']} ({entry['file']}: {entry['text']}) "
                        "matches no coverage point")

    # Every module of the design must have coverage points
    absent = [name for name in design_modules() if name not in per_file]
    if absent:
        result.fail(f"coverage points of every module ({', '.join(absent)} without any)")

    # Report the figures per unit and for the design
    print(f"== line and branch coverage per unit, target {TARGET:.0f}% "
          "(points hit / points, excluded points apart)")
    print(f"{'unit':28} {'lines':>17} {'branches':>17} {'excluded':>9}")
    total = {"line": [0, 0], "branch": [0, 0]}
    short = []
    for name in sorted(per_file):
        stats = per_file[name]
        row = f"{os.path.basename(name)[:-3]:28}"
        for kind in ("line", "branch"):
            hit, count = stats[kind]
            total[kind][0] += hit
            total[kind][1] += count
            row += f" {hit:6}/{count:<5} {percent(hit, count):5.1f}%"
            if percent(hit, count) < TARGET:
                short.append((name, kind, percent(hit, count)))
        print(f"{row} {stats['excluded']:9}")
    row = f"{'design':28}"
    for kind in ("line", "branch"):
        hit, count = total[kind]
        row += f" {hit:6}/{count:<5} {percent(hit, count):5.1f}%"
        if percent(hit, count) < TARGET:
            short.append(("design", kind, percent(hit, count)))
    print(row)
    if args.unhit:
        for name in sorted(unhit):
            print(f"unhit {name}: {', '.join(unhit[name])}")
    with open(os.path.join(out_dir, "unhit.txt"), "w", encoding="utf-8") as handle:
        for name in sorted(unhit):
            handle.write(f"{name}: {', '.join(unhit[name])}\n")

    # A figure short of the target fails unless the exclusion file lists it with its reason, and
    # a listed one that reaches the target fails until its line is removed
    short_seen = set()
    for name, kind, value in short:
        unit = name if name == "design" else os.path.basename(name)[:-3]
        key = f"{unit} {kind}"
        short_seen.add(key)
        if key in short_known:
            result.known_fail(f"{key} coverage {value:.1f}% is below {TARGET:.0f}%: "
                              f"{short_known[key]}")
        else:
            result.fail(f"{key} coverage {value:.1f}% is below {TARGET:.0f}%, and the exclusion "
                        "file gives no reason")
    for key in sorted(set(short_known) - short_seen):
        result.fail(f"{key} coverage is listed short in the exclusion file but reaches "
                    f"{TARGET:.0f}%, so remove the line")
    if not short:
        result.ok(f"every unit and the design reach {TARGET:.0f}% of lines and branches")

    # Every cover point bin must be hit
    print(f"== cover points ({len(cover)} bins)")
    if not cover:
        result.fail("cover point data present (the top-level and cluster builds bind them)")
    for name in sorted(cover):
        hits = cover[name]
        if hits > 0 and name in cover_known:
            result.fail(f"cover {name}: {hits} hits, but marked known in the exclusion file, so "
                        "remove the mark")
        elif hits > 0:
            result.ok(f"cover {name}: {hits} hits")
        elif name in cover_known:
            result.known_fail(f"cover {name}: not hit, {cover_known[name]}")
        else:
            result.fail(f"cover {name}: not hit, and the exclusion file gives no reason")
    for name in sorted(set(cover_known) - set(cover)):
        result.fail(f"exclusion names cover bin {name}, which the data does not hold")
    return finish(result)


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # a crash is a failed check, never a pass
        print(f"FAIL coverage.py crashed: {error!r}")
        print("coverage: 0 passed, 1 failed")
        sys.exit(1)
