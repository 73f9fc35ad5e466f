#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of rtl/ and runs its test there; a mutant must fail it or be proved equivalent."""

import argparse
import functools
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402


def table_rows(path):
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def test_entry(name):
    for line in (ROOT / "dv/tests/cases/regression.list").read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields and fields[0] == name:
            return fields
    return None


def apply(row, work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    for name in ("dv", "tools"):
        (work / name).symlink_to(ROOT / name)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return "line gone"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return ""


def run_one(row, driver, build_root, timeout):
    work = build_root / row["id"]
    problem = apply(row, work)
    if problem:
        return row["id"], "error", problem
    entry = test_entry(row["test"])
    if entry is None:
        return row["id"], "error", f"test {row['test']} not in the test list"
    name, filelist, top, seed = entry[:4]
    args = [field for field in entry[4:] if field.startswith("+")]
    folder = work / "build" / top
    built = subprocess.run([str(ROOT / driver), "build", filelist, top, str(folder)], cwd=work,
                           capture_output=True, text=True)
    if built.returncode != 0:
        return row["id"], "error", "mutant does not build"
    given = [arg for arg in args if arg.startswith("+test=")]
    label = given[0][len("+test="):] if given else name
    try:
        result = subprocess.run([str(ROOT / driver), "run", filelist, top, str(folder), seed]
                                + ([] if given else [f"+test={name}"]) + args, cwd=work,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "error", f"wall-clock time-out after {timeout} s (no kill)"
    output = result.stdout + result.stderr
    (work / "run.log").write_text(output)
    passed = result.returncode == 0 and re.search(rf"^PASS {re.escape(label)}\b", output, re.M) \
        and not re.search(r"^FAIL\b", output, re.M)
    if not passed:
        return row["id"], "killed", ""
    proof = ROOT / "dv/mutants/proofs" / f"{row['id']}.eqy"
    if proof.exists():
        return (row["id"],) + prove(proof, work, timeout)
    return row["id"], "survived", ""


def timed(action, *args):
    start = time.time()
    return action(*args), time.time() - start


# a survivor with a proof file is checked for equivalence with the design, which gold/ links to
def prove(proof, work, timeout):
    (work / "gold").symlink_to(ROOT / "rtl")
    try:
        result = subprocess.run(["eqy", "-j", "1", "-f", "-d", "eqy", str(proof)], cwd=work,
                                capture_output=True, text=True, timeout=timeout)
    except FileNotFoundError:
        return "error", "eqy not found"
    except subprocess.TimeoutExpired:
        return "error", f"proof time-out after {timeout} s"
    (work / "proof.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", result.stdout):
        return "equivalent", f"proved by {proof.relative_to(ROOT)}"
    return "survived", f"proof failed, see {work / 'proof.log'}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.list")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--driver", required=True)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--ids", help="comma-separated rows to run (M53,M54) or a range (M53-M66); all enabled rows if not given")
    options = parser.parse_args()

    enabled = {line.split()[0] for line in (ROOT / options.enabled).read_text().splitlines()
               if line.strip() and not line.startswith("#")}
    waived = {}
    if (ROOT / options.waivers).exists():
        for line in (ROOT / options.waivers).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition("\t")
                waived[key] = reason
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    rows = [row for row in table_rows(ROOT / options.table) if row["file"] in enabled]
    if options.ids:
        known = {int(row["id"][1:]) for row in rows}
        named = set()
        spans = []
        for item in options.ids.split(","):
            first, _, last = item.strip().partition("-")
            if last:
                spans.append((int(first[1:]), int(last[1:])))
            else:
                named.add(int(first[1:]))
        # a range may span ids that left the table, a named id must be there
        if not named <= known:
            print("not an enabled row: " + " ".join(f"M{ident:02d}" for ident in sorted(named - known)))
            return 1
        rows = [row for row in rows if int(row["id"][1:]) in named
                or any(low <= int(row["id"][1:]) <= high for low, high in spans)]
    if not rows:
        print("no mutant enabled")
        return 1
    # the longest first, from the test's time in the second simulator until a run of its own was timed
    times = run_tests.cost_table(ROOT / options.build / "times.tsv")
    measured = {}
    tasks = []
    for row in rows:
        cost = times.get(("mutant", row["id"]), run_tests.estimate(times, "event", row["test"], 0.0))
        tasks.append({"key": row["id"], "cost": cost,
                      "action": functools.partial(timed, run_one, row, options.driver, ROOT / options.build,
                                                  options.timeout)})
    results = {}

    def finished(task, result):
        (ident, outcome, note), seconds = result
        results[ident] = (outcome, note)
        measured[("mutant", ident)] = seconds
        print(f"{ident} {outcome} {note}".rstrip(), flush=True)
        return True

    run_tests.run_tasks(tasks, run_tests.JobSlots(options.jobs), options.jobs, finished)
    own = run_tests.read_times(ROOT / options.build / "times.tsv")
    own.update(measured)
    run_tests.write_times(ROOT / options.build / "times.tsv", own)
    bad = 0
    for row in rows:
        outcome, note = results[row["id"]]
        if outcome == "killed":
            continue
        if outcome == "equivalent":
            print(f"{row['id']} equivalent, {note}")
            continue
        if outcome == "survived" and row["id"] in waived:
            print(f"{row['id']} survived, waived: {waived[row['id']]}")
            continue
        bad += 1
        print(f"{row['id']} {outcome}: {row['file']}:{row['line']} {row['old']} -> {row['new']} ({row['test']}) {note}")
    killed = sum(1 for outcome, _ in results.values() if outcome == "killed")
    proved = sum(1 for outcome, _ in results.values() if outcome == "equivalent")
    print(f"mutants: {killed} killed, {proved} proved equivalent, {bad} not killed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
