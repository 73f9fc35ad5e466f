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
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent


USAGE = "expected NAME FILELIST TOP SEED [PLUSARGS] [except=SIM] [start=x|random[:SEED]] [module=NAME]"


def read_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 4:
            sys.exit(f"{path}:{number}: {USAGE}")
        name, filelist, top, seed = fields[:4]
        args = [field for field in fields[4:] if field.startswith("+")]
        excluded = [field[len("except="):] for field in fields[4:] if field.startswith("except=")]
        starts = [field[len("start="):] for field in fields[4:] if field.startswith("start=")]
        modules = [field[len("module="):] for field in fields[4:] if field.startswith("module=")]
        if len(args) + len(excluded) + len(starts) + len(modules) != len(fields) - 4 \
                or not all(excluded) or len(starts) > 1 or len(modules) > 1 or not all(modules):
            sys.exit(f"{path}:{number}: {USAGE}")
        start, start_seed = "", ""
        if starts:
            start, _, start_seed = starts[0].partition(":")
            if start not in ("x", "random") or (start_seed and (start == "x" or not start_seed.isdigit())):
                sys.exit(f"{path}:{number}: start= takes x, random or random:SEED")
            # a random start without its own seed draws one from the entry's name, so every run differs
            if start == "random" and not start_seed:
                start_seed = str(zlib.crc32(name.encode()) & 0x7fffffff)
        tests.append({"name": name, "filelist": filelist, "top": top, "seed": seed, "args": args,
                      "except": set(excluded), "start": start, "start_seed": start_seed,
                      "module": modules[0] if modules else ""})
    return tests


def start_environment(test, module):
    # the driver maps the start of the design's state to its simulator; without start= it keeps its own default
    if not test.get("start"):
        return {}
    return {"SIM_START": test["start"], "SIM_START_SEED": test["start_seed"], "SIM_START_MODULE": module}


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason.strip()
    return known


def read_times(path):
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 3:
                try:
                    times[(fields[0], fields[1])] = float(fields[2])
                except ValueError:
                    pass
    return times


def source_size(filelist, seen=None):
    # static cost of a testbench when no earlier run was timed
    seen = set() if seen is None else seen
    total = 0
    path = ROOT / filelist
    if path in seen or not path.exists():
        return 0
    seen.add(path)
    fields = path.read_text().split()
    for index, field in enumerate(fields):
        if field == "-f" and index + 1 < len(fields):
            total += source_size(fields[index + 1], seen)
        elif not field.startswith(("-", "+")) and (index == 0 or fields[index - 1] != "-f"):
            source = ROOT / field
            total += source.stat().st_size if source.is_file() else 0
    return total


def build_folder(build_root, sim, filelist, top):
    # one folder per file list and top, since one top may be built from several lists
    return build_root / sim / (top + "." + re.sub(r"[^A-Za-z0-9]+", "_", filelist))


def build(sim, driver, filelist, top, build_root, threads):
    folder = build_folder(build_root, sim, filelist, top)
    environment = dict(os.environ, JOBS=str(threads))
    start = time.time()
    result = subprocess.run([driver, "build", filelist, top, str(folder)], cwd=ROOT, env=environment,
                            capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr, time.time() - start


def run(sim, driver, test, build_root, timeout, module):
    # an entry may name its own module, such as a unit testbench's design
    module = test.get("module") or module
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
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout,
                                env=dict(os.environ, **start_environment(test, module)))
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        output += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    if test["start"]:
        output = f"start={test['start']}" + (f" seed {test['start_seed']}" if test["start_seed"] else "") \
            + (f" in {module}" if test["start"] == "random" else "") + "\n" + output
    log.write_text(output)
    passed = code == 0 and re.search(rf"^PASS {re.escape(label)}\b", output, re.M) \
        and not re.search(r"^FAIL\b", output, re.M)
    reason = ""
    if not passed:
        match = re.search(r"^FAIL.*$|^.*(Error|error|Assertion|assert|time-out).*$", output, re.M)
        reason = match.group(0).strip()[:160] if match else f"exit {code}, no PASS line"
    return bool(passed), reason, time.time() - start, str(log.relative_to(ROOT) if log.is_relative_to(ROOT) else log)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests/cases/regression.list")
    parser.add_argument("--known", default="dv/tests/known_failures.list")
    parser.add_argument("--sim", action="append", required=True, help="NAME:DRIVER")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--start-module", default="sbr_top sbr_lbist",
                        help="modules whose state start= sets, separated by spaces")
    options = parser.parse_args()

    tests = read_list(ROOT / options.list)
    if options.only:
        tests = [test for test in tests if re.search(options.only, test["name"])]
    known = read_known(ROOT / options.known)
    build_root = ROOT / options.build
    sims = [entry.split(":", 1) for entry in options.sim]
    times = read_times(build_root / "times.tsv")

    # earlier timings order the work when present, else the testbench's source size
    def build_cost(key):
        return times.get((key[0], "build " + key[2] + " " + key[1]), source_size(key[1]))

    def run_cost(sim, test):
        return times.get((sim, test["name"]), source_size(test["filelist"]))

    results = []
    builds = {}
    for sim, driver in sims:
        for test in tests:
            key = (sim, test["filelist"], test["top"])
            if sim in test["except"]:
                print(f"left out of {sim}: {test['name']}")
                continue
            builds.setdefault(key, {"driver": driver, "tests": []})["tests"].append(test)
    for test in tests:
        if all(sim in test["except"] for sim, _ in sims):
            results.append(("-", test["name"], False, "left out of every simulator of this run", 0.0, ""))

    # builds start first, longest first, and hold at most half the slots because each one compiles in parallel.
    # a testbench's runs queue as soon as its own build is done.
    waiting = [(1, build_cost(key), order, "build", key) for order, key in enumerate(builds)]
    running = {}
    measured = {}
    order = len(waiting)
    build_slots = max(1, options.jobs // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        while waiting or running:
            waiting.sort(key=lambda entry: (-entry[0], -entry[1], entry[2]))
            while len(running) < options.jobs:
                building = sum(1 for kind, _ in running.values() if kind == "build")
                ready = [entry for entry in waiting if entry[3] == "run" or building < build_slots]
                if not ready:
                    break
                waiting.remove(ready[0])
                _, _, _, kind, item = ready[0]
                if kind == "build":
                    sim, filelist, top = item
                    future = pool.submit(build, sim, builds[item]["driver"], filelist, top, build_root,
                                         options.jobs)
                else:
                    sim, test = item
                    future = pool.submit(run, sim, builds[(sim, test["filelist"], test["top"])]["driver"], test,
                                         build_root, options.timeout, options.start_module)
                running[future] = (kind, item)
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = running.pop(future)
                if kind == "build":
                    sim, filelist, top = item
                    code, output, seconds = future.result()
                    measured[(sim, "build " + top + " " + filelist)] = seconds
                    print(f"build {sim} {top}: {'ok' if code == 0 else 'FAILED'} ({seconds:.0f} s)", flush=True)
                    if code != 0:
                        print(output[-3000:])
                        first = (output.strip().splitlines()[-1:] or ["build failed"])[0]
                        for test in builds[item]["tests"]:
                            results.append((sim, test["name"], False, "build failed: " + first, 0.0, ""))
                        continue
                    for test in builds[item]["tests"]:
                        order += 1
                        waiting.append((0, run_cost(sim, test), order, "run", (sim, test)))
                else:
                    sim, test = item
                    passed, reason, seconds, log = future.result()
                    measured[(sim, test["name"])] = seconds
                    results.append((sim, test["name"], passed, reason, seconds, log))
                    print(f"{'PASS' if passed else 'FAIL'} {sim} {test['name']} ({seconds:.1f} s)"
                          f"{'' if passed else ': ' + reason}", flush=True)

    times.update(measured)
    build_root.mkdir(parents=True, exist_ok=True)
    (build_root / "times.tsv").write_text("".join(f"{sim}\t{name}\t{seconds:.1f}\n"
                                                  for (sim, name), seconds in sorted(times.items())))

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
