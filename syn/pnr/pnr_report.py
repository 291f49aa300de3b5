#!/usr/bin/env python3
"""Per-unit layout figures from the flow's reports, with a pass or fail for each unit."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)")
AREA = re.compile(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization")
DRC_COUNT = re.compile(r"Number of violations = (\d+)\.")
# Register inputs, ports (including paths from input to output) and the reset pins
PATH_GROUPS = ("clk", "clk_ports", "asynchronous")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s.*\[get_ports \{([^}]*)\}\]\s*$")
ANNOTATION = re.compile(r"^Found (\d+) (partially )?unannotated drivers\.$")
CLOCK_PORT = re.compile(r"^create_clock\s.*\[get_ports \{([^}]*)\}\]\s*$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def worst_slack(path, corner=None):
    """Worst slack of a path report. With a corner, every path must be of that corner and the
    report must hold a path of each group in PATH_GROUPS."""
    slacks = []
    groups = []
    corners = []
    for line in read(path).splitlines():
        if m := SLACK.match(line):
            slacks.append(float(m.group(1)))
        elif "slack (" in line:
            raise ReportError(f"unparsed slack line '{line.strip()}' in {path}")
        elif line.startswith("Path Group:"):
            groups.append(line.split(":", 1)[1].strip())
        elif line.startswith("Corner:"):
            corners.append(line.split(":", 1)[1].strip())
    if not slacks:
        raise ReportError(f"no slack line in {path}")
    if corner is not None:
        if len(groups) != len(slacks) or len(corners) != len(slacks):
            raise ReportError(f"{len(slacks)} slacks, {len(groups)} path groups and "
                              f"{len(corners)} corners in {path}")
        if any(name != corner for name in corners):
            raise ReportError(f"a path of another corner than {corner} in {path}")
        missing = [group for group in PATH_GROUPS if group not in groups]
        if missing:
            raise ReportError(f"no path of group {', '.join(missing)} in {path}")
    return min(slacks)


COUNT_KEYS = ("cells", "macros", "unrouted_nets", "wiring_faults", "unannotated_loaded_drivers")
AREA_KEYS = ("cell_area_um2", "macro_area_um2")
AREA_VALUE = re.compile(r"^\d+\.\d+$")


def summary_fields(path):
    fields = {}
    for line in read(path).splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in AREA_KEYS and AREA_VALUE.match(words[1]):
            fields[words[0]] = float(words[1])
        elif len(words) == 2 and words[1].isdigit():
            fields[words[0]] = int(words[1])
        else:
            raise ReportError(f"unparsed line '{line}' in {path}")
    for key in COUNT_KEYS + AREA_KEYS:
        if key not in fields:
            raise ReportError(f"no {key} in {path}")
    if fields["cell_area_um2"] <= 0:
        raise ReportError(f"no standard-cell area in {path}")
    if (fields["macros"] > 0) != (fields["macro_area_um2"] > 0):
        raise ReportError(f"{fields['macros']} macros with {fields['macro_area_um2']} um2 in {path}")
    return fields


def check_macro_timing(report_dir):
    """Each corner's copies of the macro libraries must have been read, and a macro path timed.

    The report lists every library in the run, so this shows that the copies were read, not which
    copy the timer bound at that corner. A skipped copy is caught by the layout's own log check.
    """
    for corner in CORNERS:
        path = report_dir / f"macro_{corner}.rpt"
        text = read(path)
        if not re.search(rf"^library \S+_{corner}$", text, re.MULTILINE):
            raise ReportError(f"the macro libraries of corner {corner} were not read ({path})")
        worst_slack(path)


def port_delays(path):
    """Ports with a delay in a written SDC, as the set of (direction, port, edge, min or max)
    that it gives, and the ports that are clock sources."""
    given = set()
    clock_ports = set()
    for line in read(path).splitlines():
        if m := CLOCK_PORT.match(line):
            clock_ports.update(m.group(1).split())
        elif line.startswith(("set_input_delay", "set_output_delay")):
            m = PORT_DELAY.match(line)
            if not m:
                raise ReportError(f"unparsed port delay '{line}' in {path}")
            words = line.split()
            edges = [edge for edge in ("rise", "fall") if f"-{edge}" in words] or ["rise", "fall"]
            bounds = [bound for bound in ("min", "max") if f"-{bound}" in words] or ["both"]
            for port in m.group(2).split():
                for edge in edges:
                    for bound in bounds:
                        given.add((m.group(1), port, edge, bound))
    return given, clock_ports


def constraint_faults(report_dir):
    """Every signal port needs its own min and max delay at each corner, and the timer's own
    check of the constraints must find nothing."""
    ports = []
    for line in read(report_dir / "ports.txt").splitlines():
        words = line.split()
        if len(words) != 2 or words[0] not in ("input", "output", "inout"):
            raise ReportError(f"unparsed line '{line}' in {report_dir / 'ports.txt'}")
        ports.append(words)
    if not ports:
        raise ReportError(f"no ports in {report_dir / 'ports.txt'}")
    found = []
    for corner in CORNERS:
        given, clock_ports = port_delays(report_dir / f"constraints_{corner}.sdc")
        if not clock_ports:
            raise ReportError(f"no clock port in {report_dir / f'constraints_{corner}.sdc'}")
        lacking = []
        for direction, port in ports:
            sides = {"input": ["input"], "output": ["output"], "inout": ["input", "output"]}
            for side in sides[direction]:
                if side == "input" and port in clock_ports:
                    continue
                for bound in ("min", "max"):
                    if any((side, port, edge, bound) not in given for edge in ("rise", "fall")):
                        lacking.append(f"{port} {bound}")
        if lacking:
            found.append(f"{corner}: {len(lacking)} missing port delays ({', '.join(lacking[:3])}"
                         f"{', ...' if len(lacking) > 3 else ''})")
        check = [line.strip() for line in read(report_dir / f"check_setup_{corner}.rpt").splitlines()
                 if line.strip()]
        if check:
            found.append(f"{corner}: constraint check: {' '.join(check)[:160]}")
    return found


def check_annotation(path):
    """The report of report_parasitic_annotation must hold both counts and nothing but pins."""
    counts = [m for line in read(path).splitlines() if (m := ANNOTATION.match(line))]
    if sorted(bool(m.group(2)) for m in counts) != [False, True]:
        raise ReportError(f"no count of unannotated drivers in {path}")
    listed = sum(1 for line in read(path).splitlines() if line.startswith(" "))
    if listed != sum(int(m.group(1)) for m in counts):
        raise ReportError(f"{listed} pins listed against the counts in {path}")


def router_drc(log_path, drc_path):
    counts = DRC_COUNT.findall(read(log_path))
    if not counts:
        raise ReportError(f"no violation count in {log_path}")
    listed = sum(1 for line in read(drc_path).splitlines() if line.startswith("violation type"))
    return max(int(counts[-1]), listed)


def unit_figures(build, unit):
    base = build / unit / "flow"
    reports = base / "reports" / "asap7" / unit / "base"
    logs = base / "logs" / "asap7" / unit / "base"
    figures = {}
    for corner in CORNERS:
        figures[f"setup_{corner}"] = worst_slack(reports / "unit_report" / f"setup_{corner}.rpt",
                                                 corner)
        figures[f"hold_{corner}"] = worst_slack(reports / "unit_report" / f"hold_{corner}.rpt",
                                                corner)
    figures["constraints"] = constraint_faults(reports / "unit_report")
    area = [m for line in read(reports / "unit_report" / "area.rpt").splitlines()
            if (m := AREA.match(line))]
    if not area:
        raise ReportError(f"no design area in {reports / 'unit_report' / 'area.rpt'}")
    figures["area"] = float(area[0].group(1))
    figures["utilization"] = float(area[0].group(2))
    fields = summary_fields(reports / "unit_report" / "summary.txt")
    figures["cells"] = fields["cells"]
    figures["macros"] = fields["macros"]
    figures["cell_area"] = fields["cell_area_um2"]
    figures["macro_area"] = fields["macro_area_um2"]
    if fields["macros"]:
        check_macro_timing(reports / "unit_report")
    figures["unrouted"] = fields["unrouted_nets"] + fields["wiring_faults"]
    check_annotation(reports / "unit_report" / "parasitics.rpt")
    figures["unannotated"] = fields["unannotated_loaded_drivers"]
    figures["drc"] = router_drc(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    return figures


def faults(figures):
    found = [f"{key} slack {value:.2f} ps" for key, value in figures.items()
             if key.startswith(("setup_", "hold_")) and value < 0]
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets or wiring faults")
    if figures["drc"]:
        found.append(f"{figures['drc']} router DRC violations")
    if figures["unannotated"]:
        found.append(f"{figures['unannotated']} loaded drivers without extracted parasitics")
    found.extend(figures["constraints"])
    return found


def instance_counts(text, units):
    """Instances per unit from words such as tl_ingress=4. A unit not named has one, and a
    named unit that is not laid out in this run is passed over."""
    counts = {unit: 1 for unit in units}
    for word in text.split():
        unit, _, count = word.partition("=")
        if not unit or not count.isdigit() or int(count) < 1:
            raise ReportError(f"bad instance count '{word}'")
        if unit in counts:
            counts[unit] = int(count)
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, type=Path, help="the layout build folder")
    parser.add_argument("--units", required=True, help="units, separated by spaces")
    parser.add_argument("--instances", default="",
                        help="instances of a unit in the block, for example tl_ingress=4")
    parser.add_argument("--results", type=Path,
                        help="folder for the result of each unit's figures (UNIT.figures)")
    args = parser.parse_args()

    units = args.units.split()
    if not units:
        print("pnr: no units given")
        return 1
    try:
        instances = instance_counts(args.instances, units)
    except ReportError as error:
        print(f"pnr: {error}")
        return 1

    header = ("unit", "setup WC", "hold WC", "setup BC", "hold BC", "cells um2", "macros um2",
              "total um2", "util %", "cells", "macros", "unrouted", "DRC", "result")
    rows = []
    failed = 0
    areas = {}
    if args.results:
        args.results.mkdir(parents=True, exist_ok=True)
    for unit in units:
        try:
            figures = unit_figures(args.build, unit)
        except ReportError as error:
            rows.append((unit,) + ("-",) * (len(header) - 2) + (f"FAIL: {error}",))
            failed += 1
            if args.results:
                (args.results / f"{unit}.figures").write_text(f"failed: {error}\n")
            continue
        areas[unit] = (figures["cell_area"], figures["macro_area"])
        found = faults(figures)
        failed += bool(found)
        if args.results:
            (args.results / f"{unit}.figures").write_text(
                f"failed: {', '.join(found)}\n" if found else "pass\n")
        rows.append((
            unit,
            f"{figures['setup_WC']:.2f}", f"{figures['hold_WC']:.2f}",
            f"{figures['setup_BC']:.2f}", f"{figures['hold_BC']:.2f}",
            f"{figures['cell_area']:.1f}", f"{figures['macro_area']:.1f}",
            f"{figures['cell_area'] + figures['macro_area']:.1f}",
            f"{figures['utilization']:.0f}",
            str(figures["cells"]), str(figures["macros"]), str(figures["unrouted"]),
            str(figures["drc"]),
            "FAIL: " + ", ".join(found) if found else "pass",
        ))

    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())

    # The total counts every instance of a unit, and is left out when any unit has no area
    missing = [unit for unit in units if unit not in areas]
    if missing:
        print(f"pnr: no area total, because {' '.join(missing)} gave no area")
    else:
        cell_total = sum(areas[unit][0] * instances[unit] for unit in units)
        macro_total = sum(areas[unit][1] * instances[unit] for unit in units)
        repeated = ", ".join(f"{unit} x{count}" for unit, count in instances.items() if count > 1)
        print(f"pnr: area of the {len(units)} units{f' ({repeated})' if repeated else ''}: "
              f"cells {cell_total:.1f} um2, macros {macro_total:.1f} um2, "
              f"total {cell_total + macro_total:.1f} um2")
    print(f"pnr: {failed} of {len(units)} units failed (slack in ps, clock period 2220 ps)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
