#!/usr/bin/env python3
"""Layout report check"""

import argparse
import glob
import json
import os
import re
import sys


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8") as handle:
        data = json.load(handle)
    missing = [key for key in keys if key not in data]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return {key: data[key] for key in keys}


def read_signoff(path, corners):
    """Per-corner slacks, reset checks, net counts, clock periods, port delays
    and clock tree latencies of the sign-off hook."""
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    number = r"(-?[0-9]+(?:\.[0-9]+)?)"
    optional = r"(-?[0-9]+(?:\.[0-9]+)?|none)"
    corner_line = re.compile(rf"corner (\w+) setup_ws {number} hold_ws {number} "
                             rf"recovery_ws {optional} removal_ws {optional}$")
    ports_line = re.compile(r"timed_reset_ports (.+)$")
    reset_line = re.compile(rf"reset (\w+) corner (\w+) recovery_ws {number} removal_ws {number}$")
    total_line = re.compile(rf"(setup_tns|hold_tns) {number}$")
    count_line = re.compile(r"(signal_nets|unrouted_nets) ([0-9]+)$")
    clock_line = re.compile(rf"clock (\S+) period {number}$")
    no_clock_line = re.compile(r"clock none$")
    delay_count_line = re.compile(r"delay_ports ([0-9]+)$")
    delay_missing_line = re.compile(r"ports_without_(min|max)_delay (.+)$")
    tree_line = re.compile(rf"clock_tree (\S+) corner (\w+) sinks ([0-9]+) min_latency {optional} "
                           rf"max_latency {optional} skew {optional}$")
    sinks_line = re.compile(r"clock_sinks corner (\w+) total ([0-9]+) unreached ([0-9]+) (.+)$")

    def figure(text):
        return None if text == "none" else float(text)

    figures = {"corners": {}, "reset": {}, "clocks": {}, "clock_tree": {}, "without_delay": {},
               "sinks": {}}
    seen = set()

    # Refuse a second line of the same kind and subject, which would hide the first
    def once(key):
        if key in seen:
            raise ReportError(f"{path}:{number_of_line}: a second '{' '.join(key)}' line")
        seen.add(key)

    with open(path, encoding="utf-8") as handle:
        for number_of_line, line in enumerate(handle, 1):
            line = line.strip()
            match = corner_line.match(line)
            if match:
                once(("corner", match.group(1)))
                figures["corners"][match.group(1)] = {
                    "setup_ws": float(match.group(2)), "hold_ws": float(match.group(3)),
                    "recovery_ws": figure(match.group(4)), "removal_ws": figure(match.group(5))}
                continue
            match = ports_line.match(line)
            if match:
                once(("timed_reset_ports",))
                words = match.group(1).split()
                figures["reset_ports"] = [] if words == ["none"] else words
                continue
            match = reset_line.match(line)
            if match:
                once(("reset", match.group(1), match.group(2)))
                figures["reset"][(match.group(1), match.group(2))] = {
                    "recovery_ws": float(match.group(3)), "removal_ws": float(match.group(4))}
                continue
            match = total_line.match(line)
            if match:
                once((match.group(1),))
                figures[match.group(1)] = float(match.group(2))
                continue
            match = count_line.match(line)
            if match:
                once((match.group(1),))
                figures[match.group(1)] = int(match.group(2))
                continue
            match = clock_line.match(line)
            if match:
                once(("clock", match.group(1)))
                figures["clocks"][match.group(1)] = float(match.group(2))
                continue
            if no_clock_line.match(line):
                once(("clock none",))
                figures["no_clock"] = True
                continue
            match = delay_count_line.match(line)
            if match:
                once(("delay_ports",))
                figures["delay_ports"] = int(match.group(1))
                continue
            match = delay_missing_line.match(line)
            if match:
                once(("ports_without_delay", match.group(1)))
                words = match.group(2).split()
                figures["without_delay"][match.group(1)] = [] if words == ["none"] else words
                continue
            match = tree_line.match(line)
            if match:
                once(("clock_tree", match.group(1), match.group(2)))
                values = [figure(match.group(group)) for group in (4, 5, 6)]
                sinks = int(match.group(3))
                if (sinks == 0) != (values.count(None) == 3) or values.count(None) not in (0, 3):
                    raise ReportError(f"{path}:{number_of_line}: cannot read '{line}'")
                if sinks and abs(values[2] - (values[1] - values[0])) > 0.011:
                    raise ReportError(f"{path}:{number_of_line}: skew is not the latency range "
                                      f"in '{line}'")
                figures["clock_tree"][(match.group(1), match.group(2))] = {
                    "sinks": sinks, "min_latency": values[0], "max_latency": values[1], "skew": values[2]}
                continue
            match = sinks_line.match(line)
            if match:
                once(("clock_sinks", match.group(1)))
                total, unreached = int(match.group(2)), int(match.group(3))
                names = match.group(4).split()
                if unreached > total or (names == ["none"]) != (unreached == 0) \
                        or (unreached and len(names) != min(unreached, 10)):
                    raise ReportError(f"{path}:{number_of_line}: cannot read '{line}'")
                figures["sinks"][match.group(1)] = {
                    "total": total, "unreached": unreached, "names": [] if unreached == 0 else names}
                continue
            raise ReportError(f"{path}:{number_of_line}: cannot read '{line}'")
    for corner in corners:
        if corner not in figures["corners"]:
            raise ReportError(f"{path}: no line for corner {corner}")
    for key in ("reset_ports", "setup_tns", "hold_tns", "signal_nets", "unrouted_nets"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    for port in figures["reset_ports"]:
        for corner in corners:
            if (port, corner) not in figures["reset"]:
                raise ReportError(f"{path}: no recovery and removal line of {port} at corner {corner}")
    if not figures["clocks"] and "no_clock" not in figures:
        raise ReportError(f"{path}: no clock line")
    if figures["clocks"] and "no_clock" in figures:
        raise ReportError(f"{path}: clock lines beside 'clock none'")
    if "delay_ports" not in figures:
        raise ReportError(f"{path}: no delay_ports line")
    for limit in ("min", "max"):
        if limit not in figures["without_delay"]:
            raise ReportError(f"{path}: no ports_without_{limit}_delay line")
    for clock in figures["clocks"]:
        for corner in corners:
            if (clock, corner) not in figures["clock_tree"]:
                raise ReportError(f"{path}: no clock_tree line of {clock} at corner {corner}")
    for clock, corner in figures["clock_tree"]:
        if clock not in figures["clocks"]:
            raise ReportError(f"{path}: clock_tree line of {clock}, which has no clock line")
    for corner in corners:
        if corner not in figures["sinks"]:
            raise ReportError(f"{path}: no clock_sinks line at corner {corner}")
    return figures


def count_drc(path):
    """Violations in the detailed router's DRC report; an empty report has none."""
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    known = re.compile(r"(violation type:|srcs:|bbox = |congestion information|comment:)")
    violations = 0
    with open(path, encoding="utf-8") as handle:
        for number_of_line, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            if not known.match(text):
                raise ReportError(f"{path}:{number_of_line}: cannot read '{text}'")
            if text.startswith("violation type:"):
                violations += 1
    return violations


def read_times(path):
    times = {}
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"(\w+) ([0-9]+)$", line.strip())
            if not match:
                raise ReportError(f"{path}: cannot read '{line.strip()}'")
            times[match.group(1)] = int(match.group(2))
    return times


def read_equivalence(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8") as handle:
        data = json.load(handle)
    if "verdict" not in data:
        raise ReportError(f"{path}: no verdict")
    rule = data.get("mode", {}).get("control_rule")
    if rule is None:
        raise ReportError(f"{path}: no control rule in its mode")
    return data["verdict"], data.get("exit_code"), rule


# Exits 1 when a figure misses its target, and 2 when a report or one of its
# sections is missing or a line cannot be read
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="layout folder, such as build/pnr/bk_router")
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--clock-period", type=float, required=True,
                        help="period in ps that every clock must have")
    parser.add_argument("--skew-limit", type=float, required=True,
                        help="largest clock tree skew in ps over all sinks at each corner")
    args = parser.parse_args()
    design = os.path.basename(os.path.normpath(args.folder))
    corners = args.corners.split()

    # Find the flow's folders
    logs = os.path.join(args.folder, "flow", "logs", "asap7", design, "base")
    reports = os.path.join(args.folder, "flow", "reports", "asap7", design, "base")
    try:
        finish = read_json(os.path.join(logs, "6_report.json"), [
            "finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell",
            "finish__design__instance__utilization", "finish__design__core__area"])
        route = read_json(os.path.join(logs, "5_2_route.json"),
                          ["detailedroute__route__drc_errors", "detailedroute__route__net"])
        signoff = read_signoff(os.path.join(reports, "6_signoff.rpt"), corners)
        drc = count_drc(os.path.join(reports, "5_route_drc.rpt"))
        verdict, eq_exit, control_rule = read_equivalence(os.path.join(args.folder, "eq", "report.json"))
        times = read_times(os.path.join(args.folder, "times.txt"))
    except (ReportError, ValueError, OSError) as error:
        print(f"pnr_report: {design}: {error}")
        return 2
    if glob.glob(os.path.join(reports, "5_route_drc.rpt-*")) and drc:
        print(f"pnr_report: {design}: the router kept earlier DRC reports")

    # Print the figures
    print(f"pnr_report: {design}")
    print(f"  cells (without fill, with taps) {finish['finish__design__instance__count__stdcell']}")
    print(f"  cell area {finish['finish__design__instance__area__stdcell']:.1f} um2, "
          f"core {finish['finish__design__core__area']:.1f} um2, "
          f"utilization {100 * finish['finish__design__instance__utilization']:.1f} %")
    for corner in corners:
        figures = signoff["corners"][corner]
        print(f"  {corner}: worst setup slack {figures['setup_ws']:.2f} ps, "
              f"worst hold slack {figures['hold_ws']:.2f} ps")
        for check in ("recovery_ws", "removal_ws"):
            if figures[check] is None:
                print(f"  {corner}: no {check[:-3]} check")
            else:
                print(f"  {corner}: worst {check[:-3]} slack {figures[check]:.2f} ps")
    for (port, corner), figures in sorted(signoff["reset"].items()):
        print(f"  {port} at {corner}: worst recovery slack {figures['recovery_ws']:.2f} ps, "
              f"worst removal slack {figures['removal_ws']:.2f} ps")
    print(f"  total negative slack over both corners: setup {signoff['setup_tns']:.2f} ps, "
          f"hold {signoff['hold_tns']:.2f} ps")
    print(f"  DRC violations {drc} (router count {route['detailedroute__route__drc_errors']})")
    print(f"  unrouted nets {signoff['unrouted_nets']} of {signoff['signal_nets']}")
    for clock, period in sorted(signoff["clocks"].items()):
        print(f"  clock {clock}: period {period:.2f} ps (required {args.clock_period:.2f} ps)")
    if not signoff["clocks"]:
        print("  no clock")
    print(f"  ports with delays checked {signoff['delay_ports']}, "
          f"without a minimum delay {len(signoff['without_delay']['min'])}, "
          f"without a maximum delay {len(signoff['without_delay']['max'])}")
    for (clock, corner), tree in sorted(signoff["clock_tree"].items()):
        if tree["sinks"]:
            print(f"  clock {clock} at {corner}: {tree['sinks']} sinks, latency {tree['min_latency']:.2f} "
                  f"to {tree['max_latency']:.2f} ps, skew {tree['skew']:.2f} ps "
                  f"(limit {args.skew_limit:.2f} ps)")
        else:
            print(f"  clock {clock} at {corner}: no sinks")
    for corner in corners:
        sinks = signoff["sinks"][corner]
        print(f"  clock sinks at {corner}: {sinks['total']}, reached by no clock {sinks['unreached']}")
    print(f"  equivalence {verdict}, control rule {'on' if control_rule else 'off'}")
    for name, seconds in times.items():
        print(f"  {name} {seconds}")

    # Judge
    failures = []
    for corner in corners:
        figures = signoff["corners"][corner]
        if figures["setup_ws"] < 0:
            failures.append(f"setup slack {figures['setup_ws']} at {corner}")
        if figures["hold_ws"] < 0:
            failures.append(f"hold slack {figures['hold_ws']} at {corner}")
        for check in ("recovery_ws", "removal_ws"):
            if figures[check] is not None and figures[check] < 0:
                failures.append(f"{check[:-3]} slack {figures[check]} at {corner}")
    for (port, corner), figures in sorted(signoff["reset"].items()):
        for check in ("recovery_ws", "removal_ws"):
            if figures[check] < 0:
                failures.append(f"{check[:-3]} slack {figures[check]} from {port} at {corner}")
    if drc or route["detailedroute__route__drc_errors"]:
        failures.append("DRC violations")
    if signoff["unrouted_nets"]:
        failures.append("unrouted nets")
    if verdict != "EQUIVALENT" or eq_exit != 0:
        failures.append(f"equivalence {verdict}")
    if not signoff["clocks"]:
        failures.append("no clock")
    for clock, period in sorted(signoff["clocks"].items()):
        if abs(period - args.clock_period) > 1e-3:
            failures.append(f"clock {clock} period {period} ps, not {args.clock_period} ps")
    if signoff["delay_ports"] == 0:
        failures.append("no port checked for delays")
    for limit in ("min", "max"):
        ports = signoff["without_delay"][limit]
        if ports:
            shown = " ".join(ports[:10]) + (f" and {len(ports) - 10} more" if len(ports) > 10 else "")
            failures.append(f"{len(ports)} ports without a {limit}imum delay: {shown}")
    for corner in corners:
        if not any(tree["sinks"] for (_, tree_corner), tree in signoff["clock_tree"].items()
                   if tree_corner == corner):
            failures.append(f"no clock sink at {corner}")
    for corner in corners:
        sinks = signoff["sinks"][corner]
        if sinks["unreached"]:
            shown = " ".join(sinks["names"]) + (" and more" if sinks["unreached"] > 10 else "")
            failures.append(f"{sinks['unreached']} clock sinks at {corner} reached by no clock: {shown}")
    for (clock, corner), tree in sorted(signoff["clock_tree"].items()):
        if tree["sinks"] and tree["skew"] > args.skew_limit:
            failures.append(f"clock {clock} tree skew {tree['skew']} ps at {corner}, "
                            f"over {args.skew_limit} ps")
    for failure in failures:
        print(f"pnr_report: {design}: FAIL {failure}")
    if failures:
        return 1
    print(f"pnr_report: {design}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
