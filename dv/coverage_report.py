#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the regression, measured with Verilator."""

import argparse
import collections
import fnmatch
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

DRIVER = "dv/sim/verilator.sh"
RTL_PATTERN = re.compile(r"^rtl/[^/]+\.sv$")

COVER_PAGES = ("v_user", "v_covergroup")

# points that only count executed blocks; every other comment is one arm of a decision
BLOCK_COMMENTS = {"block"}


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, _, value = part.partition("\x02")
            fields[name] = value
    return fields


def span_lines(text, line):
    lines = set()
    for part in filter(None, (text or "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in path.read_text(errors="replace").splitlines():
        match = pattern.match(text)
        if match:
            fields = parse_key(match.group(1))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def cover_name(point):
    if point.get("page", "").startswith("v_covergroup"):
        return point.get("h", "")
    return f"{point.get('o', '')} ({point.get('f', '')}:{point.get('l', '')})"


def cover_tests(datas):
    reached = collections.defaultdict(set)
    for path in datas:
        for point in read_points(path):
            if point["count"] and point.get("page", "").startswith(COVER_PAGES):
                reached[cover_name(point)].add(path.stem)
    return reached


def read_exclusions(path):
    exclusions = []
    if not path.exists():
        return exclusions
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or not re.fullmatch(r"\d+(-\d+)?", fields[1]):
            sys.exit(f"{path}:{number}: expected FILE LINE[-LINE] REASON")
        first, _, last = fields[1].partition("-")
        exclusions.append({"file": fields[0], "first": int(first), "last": int(last or first),
                           "reason": fields[2], "used": False})
    return exclusions


def excluded(exclusions, file, line):
    for rule in exclusions:
        if fnmatch.fnmatch(file, rule["file"]) and rule["first"] <= line <= rule["last"]:
            rule["used"] = True
            return True
    return False


def source_line(file, line):
    try:
        return (ROOT / file).read_text().splitlines()[line - 1].strip()
    except (OSError, IndexError):
        return ""


def required_points(paths):
    # every labelled cover property of these files must be reached
    labels = []
    for path in paths:
        names = re.findall(r"^\s*(c_\w+)\s*:\s*$", (ROOT / path).read_text(), re.M)
        if not names:
            sys.exit(f"coverage: no cover property in {path}")
        labels += [(path, name) for name in names]
    return labels


def report(points, exclusions, threshold, out, reached, required):
    # a point stands for its module, whichever instance or test hit it
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    users = collections.defaultdict(int)
    for point in points:
        file = point.get("f", "")
        if point.get("page", "").startswith(COVER_PAGES):
            users[cover_name(point)] += point["count"]
            continue
        if not RTL_PATTERN.match(file):
            continue
        line = int(point.get("l", 0))
        for covered in span_lines(point.get("S"), line) | {line}:
            lines[file][covered] = max(lines[file][covered], point["count"])
        if point.get("o") not in BLOCK_COMMENTS:
            branches[file][(line, int(point.get("n", 0)), point.get("o", ""))] += point["count"]

    rows = []
    missed_lines = []
    missed_branches = []
    totals = [0, 0, 0, 0]
    for file in sorted(set(lines) | set(branches)):
        kept_lines = {line: count for line, count in lines[file].items() if not excluded(exclusions, file, line)}
        kept_branches = {key: count for key, count in branches[file].items()
                         if not excluded(exclusions, file, key[0])}
        hit_lines = sum(1 for count in kept_lines.values() if count)
        hit_branches = sum(1 for count in kept_branches.values() if count)
        rows.append((file, hit_lines, len(kept_lines), hit_branches, len(kept_branches)))
        for index, value in enumerate((hit_lines, len(kept_lines), hit_branches, len(kept_branches))):
            totals[index] += value
        missed_lines += [(file, line) for line, count in sorted(kept_lines.items()) if not count]
        missed_branches += [(file, key) for key, count in sorted(kept_branches.items()) if not count]

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    text = []
    text.append(f"{'file':28} {'lines':>15} {'branches':>15}")
    for file, hit_lines, all_lines, hit_branches, all_branches in rows + [("total", *totals)]:
        text.append(f"{file:28} {hit_lines:5}/{all_lines:<5} {percent(hit_lines, all_lines):5.1f}% "
                    f"{hit_branches:5}/{all_branches:<5} {percent(hit_branches, all_branches):5.1f}%")
    text.append("")
    text.append("uncovered lines:")
    text += [f"  {file}:{line}: {source_line(file, line)}" for file, line in missed_lines]
    text.append("uncovered branches:")
    text += [f"  {file}:{line} {kind}: {source_line(file, line)}" for file, (line, _, kind) in missed_branches]
    text.append("exclusions:")
    for rule in exclusions:
        span = str(rule["first"]) if rule["first"] == rule["last"] else f"{rule['first']}-{rule['last']}"
        text.append(f"  {rule['file']}:{span}: {rule['reason']}{'' if rule['used'] else ' (matches no point)'}")
    if users:
        text.append("cover points:")
        for name, count in sorted(users.items()):
            tests = sorted(reached.get(name, ()))
            shown = ", ".join(tests[:6]) + (f" and {len(tests) - 6} more" if len(tests) > 6 else "")
            text.append(f"  {name}: {count}{'  (' + shown + ')' if tests else '  not reached'}")
    print("\n".join(text))
    (out / "summary.txt").write_text("\n".join(text) + "\n")

    failed = []
    counts = collections.defaultdict(int)
    for point in points:
        if point.get("page", "").startswith(COVER_PAGES):
            counts[(point.get("f", ""), point.get("o", ""))] += point["count"]
    for path, name in required:
        if (path, name) not in counts:
            failed.append(f"cover point {name} of {path} not in the coverage data")
        elif not counts[(path, name)]:
            failed.append(f"cover point {name} of {path} not reached")
    if not totals[1] and not totals[3]:
        failed.append("no RTL coverage data")
    elif percent(totals[0], totals[1]) < threshold:
        failed.append(f"line coverage {percent(totals[0], totals[1]):.1f}% below {threshold}%")
    if totals[3] and percent(totals[2], totals[3]) < threshold:
        failed.append(f"branch coverage {percent(totals[2], totals[3]):.1f}% below {threshold}%")
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", default=[])
    parser.add_argument("--known", default="dv/tests/known_failures.list")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--extra", action="append", default=[], help="TOP=FILE added to that testbench's build, * for every one")
    parser.add_argument("--skip", action="append", default=[], help="test left out of the run, by name")
    parser.add_argument("--only", help="run only the tests whose names match this expression")
    parser.add_argument("--report-only", action="store_true", help="merge and report the data already there")
    parser.add_argument("--require", action="append", default=[],
                        help="cover point file whose every point must be reached")
    options = parser.parse_args()

    out = ROOT / options.build
    out.mkdir(parents=True, exist_ok=True)
    failed = []
    if not options.report_only:
        # the runner builds and runs the open simulator's coverage pass; its data goes to dat/
        argv = ["--sim", f"verilator:{DRIVER}", "--build", options.build, "--coverage", options.build,
                "--coverage-only", "--jobs", str(options.jobs), "--coverage-timeout", str(options.timeout),
                "--known", options.known]
        for flag, values in (("--list", options.list), ("--extra", options.extra), ("--skip", options.skip)):
            for value in values:
                argv += [flag, value]
        if options.only:
            argv += ["--only", options.only]
        if run_tests.main(argv) != 0:
            failed.append("a test failed or produced no coverage data")

    datas = sorted((out / "dat").glob("*.dat"))
    if not datas:
        print("coverage: FAILED: no coverage data")
        return 1
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in datas],
                   cwd=ROOT, check=True, capture_output=True)

    # keep only the design's points for the annotated sources
    rtl = out / "rtl.dat"
    kept = [text for text in merged.read_text(errors="replace").splitlines()
            if not text.startswith("C ") or re.search(r"\x01f\x02rtl/[^/\x01]+\.sv\x01", text)]
    rtl.write_text("\n".join(kept) + "\n")
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotate"), "--annotate-min", "1",
                    "--annotate-points", str(rtl)], cwd=ROOT, capture_output=True)

    failed += report(read_points(merged), read_exclusions(ROOT / options.exclusions), options.threshold, out,
                     cover_tests(datas), required_points(options.require))
    for reason in failed:
        print(f"coverage: FAILED: {reason}")
    if not failed:
        print("coverage: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
