"""Check a finished layout against its pass criteria and write its summary, per corner."""
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PERIOD_PS = 3000.0
STAGES = ("1_synth", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
          "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
          "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
          "5_3_fillcell", "6_1_fill", "6_1_merge", "6_report")
SDC_COMMANDS = ("current_design", "create_clock", "set_propagated_clock", "set_clock_uncertainty",
                "set_clock_latency", "set_clock_transition", "set_input_delay", "set_output_delay",
                "set_false_path", "set_load", "set_driving_cell", "set_input_transition",
                "set_max_transition", "set_max_capacitance", "set_max_fanout")

END_HEADER = re.compile(r"^\S+ group \S+$|^\s+Required\s+Actual$|^Endpoint\s+Delay\s+Delay\s+Slack$|^-+$")
END_ROW = re.compile(r"^(\S+) \(([^)]*)\)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+) \((MET|VIOLATED)\)$")
DELAY = re.compile(r"^(set_input_delay|set_output_delay) (-?[0-9.]+) (.*)\[get_ports \{([^}]*)\}\]$")


class LayoutError(Exception):
    pass


def need(path):
    if not path.is_file():
        raise LayoutError(f"missing report {path}")
    return path


def metrics(path):
    values = json.loads(need(path).read_text())
    if not isinstance(values, dict):
        raise LayoutError(f"{path.name} holds no metrics")
    return values


def metric(values, key, source):
    if key not in values:
        raise LayoutError(f"{source} has no {key}")
    return float(values[key])


def read_units(path):
    units = {}
    for line in need(path).read_text().splitlines():
        if not line.strip():
            continue
        match = re.match(r"^\s*(\w+) (\S+)$", line)
        if not match:
            raise LayoutError(f"{path.name}: unparsed line: {line}")
        units[match.group(1)] = match.group(2)
    if units.get("time") != "1ps":
        raise LayoutError(f"{path.name}: time unit is {units.get('time')}, not 1ps")
    return units


def read_failing(path):
    """Total negative slack and count of the endpoints of a -format end report, in ps."""
    total, count = 0.0, 0
    for line in need(path).read_text().splitlines():
        if not line.strip() or END_HEADER.match(line) or line == "No paths found.":
            continue
        match = END_ROW.match(line)
        if not match:
            raise LayoutError(f"{path.name}: unparsed line: {line}")
        if match.group(6) == "VIOLATED":
            total += float(match.group(5))
            count += 1
    return total, count


def read_worst(path):
    """Paths of a -format json report, worst first, with slack in ps."""
    try:
        checks = json.loads(need(path).read_text())["checks"]
    except (ValueError, KeyError) as error:
        raise LayoutError(f"{path.name}: not a path report ({error})")
    if not checks:
        raise LayoutError(f"{path.name}: no timed path")
    paths = []
    for check in checks:
        try:
            paths.append((check["slack"] * 1e12, check["startpoint"], check["endpoint"],
                          check["path_group"]))
        except KeyError as error:
            raise LayoutError(f"{path.name}: path without {error}")
    return sorted(paths)


def read_unrouted(path):
    values = {}
    names = []
    for line in need(path).read_text().splitlines():
        match = re.match(r"^(signal nets|unrouted nets) (\d+)$", line)
        if match:
            values[match.group(1)] = int(match.group(2))
        elif line.startswith("unrouted "):
            names.append(line.split(" ", 1)[1])
        else:
            raise LayoutError(f"{path.name}: unparsed line: {line}")
    if set(values) != {"signal nets", "unrouted nets"} or values["unrouted nets"] != len(names):
        raise LayoutError(f"{path.name}: incomplete")
    return values["signal nets"], names


def read_drc(path, errors):
    lines = [line for line in need(path).read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    if errors == 0 and lines:
        raise LayoutError(f"{path.name}: unparsed line under a count of 0: {lines[0]}")
    return errors


def read_ports(netlist, design):
    """Port bits of the top module of the routed netlist, by direction."""
    ports = {"input": set(), "output": set()}
    text = need(netlist).read_text()
    top = re.search(rf"^module {design}\b", text, re.M)
    if not top:
        raise LayoutError(f"{netlist.name}: no module {design}")
    # A netlist that keeps its units holds their modules too, so only the top module's own text is read.
    end = text.find("\nendmodule", top.end())
    if end < 0:
        raise LayoutError(f"{netlist.name}: {design} has no endmodule")
    for match in re.finditer(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", text[top.end():end], re.M):
        direction, name = match.group(1), match.group(4)
        if direction == "inout":
            raise LayoutError(f"{netlist.name}: inout port {name}")
        if match.group(2) is None:
            ports[direction].add(name)
        else:
            high, low = int(match.group(2)), int(match.group(3))
            ports[direction].update(f"{name}[{bit}]" for bit in range(min(high, low), max(high, low) + 1))
    if not ports["input"] or not ports["output"]:
        raise LayoutError(f"{netlist.name}: no ports found")
    return ports


def read_constraints(path):
    """Clock ports, period and the sides (min, max) each port's delay covers."""
    lines, pending = [], ""
    for line in need(path).read_text().splitlines():
        if line.endswith("\\"):
            pending += line[:-1] + " "
            continue
        lines.append(pending + line)
        pending = ""
    clocks, period = set(), None
    covered = {"set_input_delay": {}, "set_output_delay": {}}
    for line in lines:
        if not line.strip() or line.startswith("#"):
            continue
        command = line.split()[0]
        if command not in SDC_COMMANDS:
            raise LayoutError(f"{path.name}: unparsed line: {line}")
        if command == "create_clock":
            match = re.match(r"^create_clock -name (\S+) -period ([0-9.]+) .*\[get_ports \{(\S+)\}\]$", line)
            if not match:
                raise LayoutError(f"{path.name}: unparsed line: {line}")
            clocks.add(match.group(3))
            period = float(match.group(2))
        elif command in covered:
            match = DELAY.match(line)
            if not match:
                raise LayoutError(f"{path.name}: unparsed line: {line}")
            options = match.group(3).split()
            sides = {side for side in ("min", "max") if f"-{side}" in options} or {"min", "max"}
            for port in match.group(4).split():
                covered[command].setdefault(port, set()).update(sides)
    if period is None:
        raise LayoutError(f"{path.name}: no clock")
    return clocks, period, covered


def check_ports(ports, clocks, covered):
    faults = []
    for direction, command in (("input", "set_input_delay"), ("output", "set_output_delay")):
        for port in sorted(ports[direction] - clocks):
            sides = covered[command].get(port, set())
            if sides != {"min", "max"}:
                missing = " and ".join(sorted({"min", "max"} - sides))
                faults.append(f"{direction} {port} has no {missing} delay")
    return faults


def read_latency(path):
    """Earliest and latest rising clock arrival at the register clock pins, in ps"""
    lines = need(path).read_text().splitlines()
    rising = False
    for line in lines:
        if line.strip() == "rise -> rise":
            rising = True
        match = re.match(r"^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$", line)
        if rising and match:
            return float(match.group(1)), float(match.group(2))
    raise LayoutError(f"{path.name} has no rising latency line")


def stage_times(logs):
    times = {}
    for stage in STAGES:
        text = need(logs / f"{stage}.log").read_text()
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec", text)
        if not match:
            raise LayoutError(f"{stage}.log has no elapsed time")
        hours = int(match.group(1) or 0)
        times[stage] = hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
    return times


def summarize(folder, design):
    work = folder / "flow"
    logs = work / f"logs/asap7/{design}/base"
    reports = work / f"reports/asap7/{design}/base"
    params_file = need(folder / "params.txt")
    params = params_file.read_text().strip() or "default build"

    finish = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    read_units(reports / "6_units.rpt")
    clocks, period, covered = read_constraints(reports / "6_constraints.sdc")
    ports = read_ports(folder / f"{design}_routed.v", design)
    drc = read_drc(reports / "5_route_drc.rpt", int(metric(route, "detailedroute__route__drc_errors", "5_2_route.json")))
    signal_nets, unrouted = read_unrouted(reports / "6_unrouted.rpt")
    times = stage_times(logs)

    port_faults = check_ports(ports, clocks, covered)
    faults = port_faults[:5] + ([f"{len(port_faults) - 5} more ports without a delay"] if len(port_faults) > 5 else [])
    if period != PERIOD_PS:
        faults.append(f"clock period {period} ps, not {PERIOD_PS:.0f}")
    if drc:
        faults.append(f"{drc} router DRC violations")
    if unrouted:
        faults.append(f"{len(unrouted)} unrouted nets, first {unrouted[0]}")

    name = folder.name
    lines = [
        f"layout                    {name}, {design} ({params})",
        f"clock period (ps)         {period:.0f}",
        f"cells                     {metric(finish, 'finish__design__instance__count__stdcell', '6_report.json'):.0f} (without fill)",
        f"macros                    {metric(finish, 'finish__design__instance__count__macros', '6_report.json'):.0f}",
        f"cell area (um2)           {metric(finish, 'finish__design__instance__area', '6_report.json'):.0f} (macros {metric(finish, 'finish__design__instance__area__macros', '6_report.json'):.0f})",
        f"core area (um2)           {metric(finish, 'finish__design__core__area', '6_report.json'):.0f}",
        f"die area (um2)            {metric(finish, 'finish__design__die__area', '6_report.json'):.0f}",
        f"utilization               {100 * metric(finish, 'finish__design__instance__utilization', '6_report.json'):.1f}%",
        f"router DRC violations     {drc}",
        f"signal nets               {signal_nets}",
        f"unrouted nets             {len(unrouted)}",
        f"ports without min or max  {len(port_faults)} of {len((ports['input'] | ports['output']) - clocks)} data ports",
    ]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            worst = read_worst(reports / f"6_{corner}_{check}_worst.json")
            tns, failing = read_failing(reports / f"6_{corner}_{check}_failing.rpt")
            slack = worst[0][0]
            lines.append(f"{corner} {check:<5} worst slack {slack:9.1f} ps, TNS {tns:10.1f} ps, "
                         f"{failing} failing endpoints")
            if slack < 0:
                faults.append(f"{corner} {check} slack {slack:.1f} ps")
                for path_slack, start, end, group in worst:
                    if path_slack < 0:
                        lines.append(f"  {path_slack:8.1f} ps  {start} -> {end} ({group})")
    for corner in CORNERS:
        early, late = read_latency(reports / f"6_{corner}_clock_latency.rpt")
        lines.append(f"{corner} clock latency          {early:.1f} to {late:.1f} ps at the register clock pins")
    lines.append("stage times (s)           " + ", ".join(f"{stage} {seconds:.0f}" for stage, seconds in times.items()))
    lines.append(f"total flow time (min)     {sum(times.values()) / 60:.1f}")
    lines.append("result                    " + ("PASS" if not faults else "FAIL: " + "; ".join(faults)))
    summary = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(summary)
    print(summary, end="")
    return not faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", default="stn_top", help="top level of the layouts")
    parser.add_argument("folders", nargs="+", help="layout folders")
    args = parser.parse_args()
    passed = True
    for folder in args.folders:
        try:
            passed &= summarize(Path(folder), args.design)
        except LayoutError as error:
            print(f"layout {Path(folder).name}: FAIL: {error}")
            passed = False
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
