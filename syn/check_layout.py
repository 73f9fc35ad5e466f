#!/usr/bin/env python3
"""Reads the OpenROAD flow's reports of one or more layouts, prints their
figures and fails on a timing, routing or constraint miss, or on a report it
can't read."""

import argparse
import json
import re
import sys
from pathlib import Path

CLOCK_PERIOD_PS = 2083.0
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return metrics


def clock_period(sdc_text):
    periods = re.findall(r"^create_clock\b.*-period\s+([0-9.]+)", sdc_text, re.M)
    if len(periods) != 1:
        raise ReportError(f"expected one create_clock in the final SDC, found {len(periods)}")
    return float(periods[0])


def netlist_ports(verilog_text, design):
    """Port bits of the design's module in the final netlist."""
    module = re.search(rf"^module\s+{re.escape(design)}\b(.*?)^endmodule", verilog_text, re.M | re.S)
    if not module:
        raise ReportError(f"no module {design} in the final netlist")
    ports = {}
    for direction, msb, lsb, names in re.findall(
        r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);", module.group(1), re.M
    ):
        for name in (word.strip() for word in names.split(",")):
            if msb:
                low, high = sorted((int(msb), int(lsb)))
                for bit in range(low, high + 1):
                    ports[f"{name}[{bit}]"] = direction
            else:
                ports[name] = direction
    if not ports:
        raise ReportError(f"module {design} in the final netlist has no ports")
    return ports


def port_delay_gaps(sdc_text, ports):
    """Ports that lack a minimum or a maximum delay in the final SDC. Clock
    inputs need none."""
    clock_ports = set()
    for braced, plain in re.findall(r"^create_clock\b.*\[get_ports\s+(?:\{([^}]*)\}|([^\s\]]+))\]", sdc_text, re.M):
        clock_ports.update((braced or plain).split())
    delays = {}
    for line in sdc_text.splitlines():
        match = re.match(r"^set_(input|output)_delay\b(.*)\[get_ports\s+(?:\{([^}]*)\}|([^\s\]]+))\]\s*$", line)
        if not match:
            if line.startswith(("set_input_delay", "set_output_delay")):
                raise ReportError(f"final SDC: unparsed line {line!r}")
            continue
        kind, options, braced, plain = match.groups()
        names = braced or plain
        bounds = {"min", "max"} & set(re.findall(r"-(min|max)\b", options)) or {"min", "max"}
        for name in names.split():
            delays.setdefault(name, {"input": set(), "output": set()})[kind] |= bounds
    gaps = []
    for name, direction in sorted(ports.items()):
        if name in clock_ports:
            continue
        missing = {"min", "max"} - delays.get(name, {}).get(direction, set())
        if missing:
            gaps.append(f"{name} ({direction}, no {' or '.join(sorted(missing))})")
    return gaps


def split_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
        elif line.strip():
            raise ReportError(f"line before the first section: {line!r}")
    return sections


def section(sections, name):
    if name not in sections:
        raise ReportError(f"no section '{name}' in the final checks report")
    return sections[name]


def group_slack(lines, name):
    slacks = []
    for line in lines:
        match = re.match(r"^clk\s+(-?[0-9.]+)\s*$", line)
        if match:
            slacks.append(float(match.group(1)))
    if len(slacks) != 1:
        raise ReportError(f"section '{name}': expected one slack of clock clk, found {len(slacks)}")
    return slacks[0]


def drc_count(text):
    return len(re.findall(r"^\s*violation type:", text, re.M))


def check_design(work, design, platform, variant):
    subdir = Path(platform) / design / variant
    logs = work / "logs" / subdir
    reports = work / "reports" / subdir
    results = work / "results" / subdir

    figures = []
    misses = []

    def figure(name, value, ok=True):
        figures.append((name, value))
        if not ok:
            misses.append(name)

    def show():
        print(f"== {design}")
        for name, value in figures:
            print(f"{name:32s}{value}")

    try:
        final_sdc = read_text(results / "6_final.sdc")
        period = clock_period(final_sdc)
        figure("clock period", f"{period:g} ps", period == CLOCK_PERIOD_PS)

        finish = read_metrics(
            logs / "6_report.json",
            [
                "finish__design__core__area",
                "finish__design__instance__utilization",
                "finish__design__instance__count__stdcell",
                "finish__design__instance__count__macros",
            ],
        )
        figure("core area", f"{finish['finish__design__core__area']:.1f} um2")
        figure("utilization", f"{100 * finish['finish__design__instance__utilization']:.1f} %")
        figure("cells after layout", f"{finish['finish__design__instance__count__stdcell']} (without fill)")
        figure("macros", f"{finish['finish__design__instance__count__macros']}")

        checks = split_sections(read_text(reports / "6_finish_checks.rpt"))
        for corner in CORNERS:
            for delay, label in (("max", "setup"), ("min", "hold")):
                name = f"slack {corner} {delay}"
                slack = group_slack(section(checks, name), name)
                figure(f"worst {label} slack {corner}", f"{slack:.2f} ps", slack >= 0.0)

        route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        violations = route["detailedroute__route__drc_errors"]
        drc_text = read_text(reports / "5_route_drc.rpt")
        listed = drc_count(drc_text)
        if listed == 0 and drc_text.strip():
            raise ReportError("router DRC report is not empty but lists no violation type")
        if listed != violations:
            raise ReportError(f"router DRC report lists {listed} violations, its metric says {violations}")
        figure("router DRC violations", f"{violations}", violations == 0)

        wiring = section(checks, "wiring")
        counts = {}
        for line in wiring:
            match = re.match(r"^(signal nets|unrouted nets) ([0-9]+)$", line)
            if match:
                counts[match.group(1)] = int(match.group(2))
            elif line.strip():
                raise ReportError(f"section 'wiring': unparsed line {line!r}")
        if set(counts) != {"signal nets", "unrouted nets"}:
            raise ReportError("section 'wiring': net counts missing")
        figure("unrouted nets", f"{counts['unrouted nets']} of {counts['signal nets']}",
               counts["unrouted nets"] == 0)

        ports = netlist_ports(read_text(results / "6_final.v"), design)
        gaps = port_delay_gaps(final_sdc, ports)
        figure("ports without min or max delay", f"{len(gaps)} of {len(ports)}", not gaps)
        for gap in gaps:
            print(f"{design} port without delay: {gap}")

        section(checks, "end check_setup")
        gaps = [line for line in section(checks, "check_setup") if line.strip()]
        figure("constraint gaps", f"{len(gaps)}", not gaps)
        for line in gaps:
            print(f"{design} check_setup: {line}")
    except ReportError as error:
        show()
        print(f"layout check {design}: {error}")
        return False

    show()
    if misses:
        print(f"layout check {design}: missed {', '.join(misses)}")
        return False
    print(f"layout check {design}: passed")
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("layouts", nargs="+", metavar="WORK DESIGN",
                        help="pairs of the flow's WORK_HOME and the design name")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()
    if len(args.layouts) % 2:
        parser.error("give a design name after each WORK_HOME")

    passed = True
    for index in range(0, len(args.layouts), 2):
        work, design = Path(args.layouts[index]), args.layouts[index + 1]
        passed = check_design(work, design, args.platform, args.variant) and passed
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
