#!/usr/bin/env python3
"""Regression runner: builds each testbench once per simulator, runs the test list, prints a summary."""

import argparse
import atexit
import concurrent.futures
import functools
import os
import pathlib
import re
import select
import shutil
import subprocess
import sys
import tempfile
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
RUN_TIMES = ROOT / "dv/tests/run_times.tsv"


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


def cost_table(own):
    # the last local run's times, else those of the committed table, order the work
    times = read_times(RUN_TIMES)
    times.update(read_times(own))
    return times


def estimate(times, sim, name, fallback, others=True):
    # an entry's own time, else its time under another simulator, else the fallback
    if (sim, name) in times:
        return times[(sim, name)]
    known = [seconds for (_, entry), seconds in times.items() if entry == name] if others else []
    return max(known) if known else fallback


def testbench_cost(times, sims, tests):
    # a test new to the table costs as much as the longest known run of its testbench
    longest = {}
    for test in tests:
        key = (test["filelist"], test["top"])
        known = [times[(sim, test["name"])] for sim in sims if (sim, test["name"]) in times]
        longest[key] = max(known + [longest.get(key, 0.0)])
    return {key: seconds or source_size(key[0]) / 10000 for key, seconds in longest.items()}


def write_times(path, times):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(f"{sim}\t{name}\t{seconds:.1f}\n" for (sim, name), seconds in sorted(times.items())))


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


class JobSlots:
    """Job slots of the make jobserver named in MAKEFLAGS, or of a jobserver of its own for JOBS jobs.

    The process holds one slot itself and takes a token from the jobserver for every further job. The
    simulator's build and the proofs join the same jobserver through MAKEFLAGS."""

    def __init__(self, jobs):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            path = match.group(1)
        else:
            folder = tempfile.mkdtemp(prefix="jobs.")
            atexit.register(shutil.rmtree, folder, True)
            path = os.path.join(folder, "fifo")
            os.mkfifo(path)
            os.environ["MAKEFLAGS"] = f"-j{jobs} --jobserver-auth=fifo:{path}"
        self.pipe = os.open(path, os.O_RDWR | os.O_NONBLOCK)
        if not match:
            os.write(self.pipe, b"+" * (jobs - 1))
        self.own_free = True
        self.lock = threading.Lock()

    def take(self, seconds):
        with self.lock:
            if self.own_free:
                self.own_free = False
                return b""
        ready, _, _ = select.select([self.pipe], [], [], seconds)
        try:
            return os.read(self.pipe, 1) if ready else None
        except BlockingIOError:
            return None

    def give(self, token):
        if token:
            os.write(self.pipe, token)
        else:
            with self.lock:
                self.own_free = True


def run_tasks(tasks, slots, jobs, finished):
    """Runs each task on a job slot, the longest path to the end first. A task with "after" waits for that
    task, and is dropped when finished() returns False for it."""
    children = {}
    for task in tasks:
        if task.get("after"):
            children.setdefault(task["after"], []).append(task)
    for task in tasks:
        task["level"] = task["cost"] + max((child["cost"] for child in children.get(task["key"], [])), default=0)

    def call(task, token):
        try:
            return task["action"]()
        finally:
            slots.give(token)

    waiting = [task for task in tasks if not task.get("after")]
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while waiting or running:
            room = bool(waiting) and len(running) < jobs
            if room:
                token = slots.take(0.5)
                if token is not None:
                    task = max(waiting, key=lambda task: task["level"])
                    waiting.remove(task)
                    running[pool.submit(call, task, token)] = task
                    continue
            done, _ = concurrent.futures.wait(running, timeout=0 if room else None,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                task = running.pop(future)
                if finished(task, future.result()):
                    waiting += children.get(task["key"], [])


def build_folder(build_root, sim, filelist, top):
    # one folder per file list and top, since one top may be built from several lists
    return build_root / sim / (top + "." + re.sub(r"[^A-Za-z0-9]+", "_", filelist))


def build(driver, filelist, top, folder, threads, options="", optimize=True):
    environment = dict(os.environ, JOBS=str(threads), SIM_OPTIMIZE="1" if optimize else "0")
    if options:
        environment["VERILATOR_EXTRA"] = options
    start = time.time()
    result = subprocess.run([driver, "build", filelist, top, str(folder)], cwd=ROOT, env=environment,
                            capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr, time.time() - start


def run(driver, test, folder, log, timeout, module, data=None):
    # an entry may name its own module, such as a unit testbench's design
    module = test.get("module") or module
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    # a list entry may name the testbench's own test with +test=; the entry's name stays unique
    given = [arg for arg in test["args"] if arg.startswith("+test=")]
    label = given[0][len("+test="):] if given else test["name"]
    command = [driver, "run", test["filelist"], test["top"], str(folder), test["seed"]] \
        + ([] if given else [f"+test={test['name']}"]) + test["args"]
    if data:
        data.parent.mkdir(parents=True, exist_ok=True)
        if data.exists():
            data.unlink()
        command.append(f"+verilator+coverage+file+{data}")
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
    elif data and not data.exists():
        passed, reason = False, "no coverage data"
    return bool(passed), reason, time.time() - start, str(log.relative_to(ROOT) if log.is_relative_to(ROOT) else log)


def arguments(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", default=[], help="test list, dv/tests/cases/regression.list if none")
    parser.add_argument("--known", default="dv/tests/known_failures.list")
    parser.add_argument("--sim", action="append", required=True, help="NAME:DRIVER")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--start-module", default="sbr_top sbr_lbist",
                        help="modules whose state start= sets, separated by spaces")
    parser.add_argument("--optimize", default="tb_chain dv/unit/link_port/files.f",
                        help="tops or file lists, separated by spaces, whose runs outweigh their build, so that "
                             "their model is compiled with optimization; the others build faster without")
    parser.add_argument("--coverage", default="",
                        help="folder of coverage data; the open simulator builds with coverage and also runs the "
                             "entries that except=coverage leaves in")
    parser.add_argument("--coverage-only", action="store_true",
                        help="the open simulator runs only the entries that except=coverage leaves in")
    parser.add_argument("--coverage-timeout", type=int, default=1800)
    parser.add_argument("--extra", action="append", default=[],
                        help="TOP=FILE added to that testbench's coverage build, * for every one")
    parser.add_argument("--skip", action="append", default=[], help="entry whose coverage data is not kept")
    return parser.parse_args(argv)


def main(argv=None):
    options = arguments(argv)
    tests = []
    for path in options.list or ["dv/tests/cases/regression.list"]:
        tests += read_list(ROOT / path)
    if options.only:
        tests = [test for test in tests if re.search(options.only, test["name"])]
    unknown = sorted(set(options.skip) - {test["name"] for test in tests})
    if unknown:
        sys.exit(f"skipped tests not in the list: {', '.join(unknown)}")
    known = read_known(ROOT / options.known)
    build_root = ROOT / options.build
    sims = [entry.split(":", 1) for entry in options.sim]
    coverage = ROOT / options.coverage if options.coverage else None
    extra = {}
    for entry in options.extra:
        top, _, path = entry.partition("=")
        extra.setdefault(top, []).append(path)
    if coverage:
        for stale in (coverage / "dat").glob("*.dat"):
            stale.unlink()

    # the open simulator's coverage build takes the entries of both make test and make coverage
    def covered(sim):
        return coverage is not None and sim == "verilator"

    def selected(sim, test):
        if not covered(sim):
            return sim not in test["except"]
        if options.coverage_only:
            return "coverage" not in test["except"] and test["name"] not in options.skip
        return "coverage" not in test["except"] or sim not in test["except"]

    results = []
    builds = {}
    for sim, driver in sims:
        for test in tests:
            if not selected(sim, test):
                print(f"left out of {sim}: {test['name']}")
                continue
            key = (sim, test["filelist"], test["top"])
            builds.setdefault(key, {"driver": driver, "tests": []})["tests"].append(test)
    for test in tests:
        if not options.coverage_only and not any(selected(sim, test) for sim, _ in sims):
            results.append(("-", test["name"], False, "left out of every simulator of this run", 0.0, ""))

    # the last run's times order the work, the table's on a clean tree
    times = cost_table(build_root / "times.tsv")
    labels = {sim: "coverage" if covered(sim) else sim for sim, _ in sims}
    fallback = testbench_cost(times, list(labels.values()), tests)
    slots = JobSlots(options.jobs)
    measured = {}
    tasks = []
    for key, entry in builds.items():
        sim, filelist, top = key
        label = labels[sim]
        name = "build " + top + " " + filelist
        if covered(sim):
            folder = coverage / "obj" / build_folder(pathlib.Path(), "", filelist, top).name
            flags = " ".join(["--coverage-line --coverage-user"] + extra.get("*", []) + extra.get(top, []))
        else:
            folder = build_folder(build_root, sim, filelist, top)
            flags = ""
        # a build's time is the same simulator's, with or without coverage, since another one builds differently
        cost = estimate(times, "verilator", name, source_size(filelist) / 500, False) if covered(sim) \
            else source_size(filelist) / 500
        tasks.append({"key": key, "kind": "build", "cost": estimate(times, label, name, cost, False),
                      "action": functools.partial(build, entry["driver"], filelist, top, folder, options.jobs, flags,
                                                  bool({top, filelist} & set(options.optimize.split())))})
        for test in entry["tests"]:
            if covered(sim):
                data = coverage / ("skipped" if test["name"] in options.skip else "dat") / f"{test['name']}.dat"
                log = coverage / "logs" / f"{test['name']}.log"
                timeout = options.timeout if sim not in test["except"] and not options.coverage_only \
                    else options.coverage_timeout
            else:
                data, log, timeout = None, build_root / sim / "logs" / f"{test['name']}.log", options.timeout
            tasks.append({"key": (sim, test["name"]), "kind": "run", "after": key, "test": test,
                          "cost": estimate(times, label, test["name"], fallback[(filelist, top)]),
                          "action": functools.partial(run, entry["driver"], test, folder, log, timeout,
                                                      options.start_module, data)})

    def finished(task, result):
        sim = task["key"][0]
        if task["kind"] == "build":
            _, filelist, top = task["key"]
            code, output, seconds = result
            measured[(labels[sim], "build " + top + " " + filelist)] = seconds
            print(f"build {sim} {top}: {'ok' if code == 0 else 'FAILED'} ({seconds:.0f} s)", flush=True)
            if code != 0:
                print(output[-3000:])
                first = (output.strip().splitlines()[-1:] or ["build failed"])[0]
                for test in builds[task["key"]]["tests"]:
                    results.append((sim, test["name"], False, "build failed: " + first, 0.0, ""))
            return code == 0
        name = task["test"]["name"]
        passed, reason, seconds, log = result
        measured[(labels[sim], name)] = seconds
        results.append((sim, name, passed, reason, seconds, log))
        print(f"{'PASS' if passed else 'FAIL'} {sim} {name} ({seconds:.1f} s)"
              f"{'' if passed else ': ' + reason}", flush=True)
        return True

    run_tasks(tasks, slots, options.jobs, finished)
    own = read_times(build_root / "times.tsv")
    own.update(measured)
    write_times(build_root / "times.tsv", own)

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
