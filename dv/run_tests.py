#!/usr/bin/env python3
"""Regression runner: builds each testbench once per simulator, runs the test list, prints a summary."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


def read_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 4:
            sys.exit(f"{path}:{number}: expected NAME FILELIST TOP SEED [PLUSARGS]")
        name, filelist, top, seed = fields[:4]
        tests.append({"name": name, "filelist": filelist, "top": top, "seed": seed, "args": fields[4:]})
    return tests


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason.strip()
    return known


def build_folder(build_root, sim, filelist, top):
    # one folder per file list and top, since one top may be built from several lists
    return build_root / sim / (top + "." + re.sub(r"[^A-Za-z0-9]+", "_", filelist))


def build(sim, driver, filelist, top, build_root):
    folder = build_folder(build_root, sim, filelist, top)
    start = time.time()
    result = subprocess.run([driver, "build", filelist, top, str(folder)], cwd=ROOT,
                            capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr, time.time() - start


def run(sim, driver, test, build_root, timeout):
    folder = build_folder(build_root, sim, test["filelist"], test["top"])
    log = build_root / sim / "logs" / f"{test['name']}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    # a list entry may name the testbench's own test with +test=; the entry's name stays unique
    given = [arg for arg in test["args"] if arg.startswith("+test=")]
    label = given[0][len("+test="):] if given else test["name"]
    command = [driver, "run", test["filelist"], test["top"], str(folder), test["seed"]] \
        + ([] if given else [f"+test={test['name']}"]) + test["args"]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        output += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    log.write_text(output)
    passed = code == 0 and re.search(rf"^PASS {re.escape(label)}\b", output, re.M) \
        and not re.search(r"^FAIL\b", output, re.M)
    reason = ""
    if not passed:
        match = re.search(r"^FAIL.*$|^.*(Error|error|Assertion|assert|time-out).*$", output, re.M)
        reason = match.group(0).strip()[:160] if match else f"exit {code}, no PASS line"
    return bool(passed), reason, time.time() - start, str(log.relative_to(ROOT))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests/cases/regression.list")
    parser.add_argument("--known", default="dv/tests/known_failures.list")
    parser.add_argument("--sim", action="append", required=True, help="NAME:DRIVER")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="", help="regular expression on test names")
    options = parser.parse_args()

    tests = read_list(ROOT / options.list)
    if options.only:
        tests = [test for test in tests if re.search(options.only, test["name"])]
    known = read_known(ROOT / options.known)
    build_root = ROOT / options.build
    sims = [entry.split(":", 1) for entry in options.sim]

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        builds = {}
        for sim, driver in sims:
            for test in tests:
                key = (sim, test["filelist"], test["top"])
                if key not in builds:
                    builds[key] = pool.submit(build, sim, driver, test["filelist"], test["top"], build_root)
        broken = {}
        for key, future in builds.items():
            code, output, seconds = future.result()
            print(f"build {key[0]} {key[2]}: {'ok' if code == 0 else 'FAILED'} ({seconds:.0f} s)", flush=True)
            if code != 0:
                broken[key] = output.strip().splitlines()[-1:] or ["build failed"]
                print(output[-3000:])
        runs = {}
        for sim, driver in sims:
            for test in tests:
                key = (sim, test["filelist"], test["top"])
                if key in broken:
                    results.append((sim, test["name"], False, "build failed: " + broken[key][0], 0.0, ""))
                else:
                    runs[pool.submit(run, sim, driver, test, build_root, options.timeout)] = (sim, test["name"])
        for future in concurrent.futures.as_completed(runs):
            sim, name = runs[future]
            passed, reason, seconds, log = future.result()
            results.append((sim, name, passed, reason, seconds, log))
            print(f"{'PASS' if passed else 'FAIL'} {sim} {name} ({seconds:.1f} s){'' if passed else ': ' + reason}",
                  flush=True)

    failed = []
    expected = []
    passed = 0
    for sim, name, ok, reason, _, log in sorted(results):
        if ok:
            passed += 1
            for key in (f"{sim}:{name}", name):
                if key in known:
                    print(f"note: {sim} {name} passes but is listed as a known failure")
        elif f"{sim}:{name}" in known or name in known:
            expected.append((sim, name, known.get(f"{sim}:{name}", known.get(name)), log))
        else:
            failed.append((sim, name, reason, log))
    for sim, name, reason, log in expected:
        print(f"known failure: {sim} {name}: {reason} ({log})")
    for sim, name, reason, log in failed:
        print(f"failed: {sim} {name}: {reason} ({log})")
    print(f"known failures: {len(expected)}")
    print(f"test: {passed} passed, {len(failed)} failed")
    if not results:
        print("no test ran")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
