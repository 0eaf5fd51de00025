#!/usr/bin/env python3
"""Layout figures and verdicts"""

import glob
import hashlib
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
TILES = 4
FOLD_UNITS = 64

# Both ends of the PE chain must lie in the quarter of the array next to its ring edge
FOLD_SHARE = 0.25

# Flow stages in order, by the name of their log
STAGES = (
    "1_2_yosys",
    "1_synth",
    "2_1_floorplan",
    "2_2_floorplan_macro",
    "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io",
    "3_2_place_iop",
    "3_3_place_gp",
    "3_4_place_resized",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "5_3_fillcell",
    "6_1_merge",
    "6_report",
)

# Start, end and slack of the first path of a report section
PATH = re.compile(r"Startpoint: (\S+).*?Endpoint: (\S+).*?^\s*(-?[\d.]+)\s+slack", re.MULTILINE | re.DOTALL)

ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class Report:
    def __init__(self):
        self.failed = False

    def figure(self, name, value):
        print(f"  {name:<44} {value}")

    def verdict(self, name, passed, detail):
        print(f"{'PASS' if passed else 'FAIL'}  {name}  ({detail})")
        if not passed:
            self.failed = True


def read_figures(path, report):
    """Read the figures that the flow's final hook wrote, or None"""
    if not os.path.isfile(path):
        report.verdict("figures", False, f"{path} not found")
        return None
    figures = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            try:
                value = float(words[-1])
            except ValueError:
                report.verdict("figures", False, f"{path}:{number} cannot be read: {line.strip()}")
                return None
            figures[" ".join(words[:-1])] = value
    return figures


def count_drc(path, report):
    """Count the violations of the router's last DRC report, or None"""
    if not os.path.isfile(path):
        report.verdict("drc", False, f"{path} not found")
        return None
    with open(path) as handle:
        text = handle.read()
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def read_times(log_dir):
    """Elapsed seconds and peak memory of each stage log"""
    times = {}
    for path in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        stage = os.path.basename(path)[:-4]
        with open(path, errors="replace") as handle:
            for line in handle:
                match = ELAPSED.search(line)
                if match:
                    hours, minutes, seconds, memory_kb = match.groups()
                    elapsed = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                    times[stage] = (elapsed, int(memory_kb) / 1e6)
    return times


def last_stage(times):
    reached = [stage for stage in STAGES if stage in times]
    return reached[-1] if reached else None


def last_metrics(log_dir, times):
    """Slack, cell and area metrics of the latest stage JSON that has them"""
    wanted = ("__timing__setup__ws", "__timing__hold__ws", "__count__stdcell", "__count__macros",
              "__core__area", "__utilization")
    for stage in reversed([stage for stage in STAGES if stage in times]):
        path = os.path.join(log_dir, stage + ".json")
        try:
            with open(path) as handle:
                data = json.load(handle)
        except (OSError, ValueError):
            continue
        metrics = {key: value for key, value in data.items() if key.endswith(wanted)}
        if metrics:
            return metrics
    return {}


def report_text(path, check, report):
    """The text of a report, or None after a failed verdict of the check when it is missing"""
    if not os.path.isfile(path):
        report.verdict(check, False, f"{path} not found")
        return None
    with open(path) as handle:
        return handle.read()


def read_ring(path, report):
    """Start, end and slack of each path of the ring report"""
    text = report_text(path, "ring-path", report)
    if text is None:
        return
    paths = re.findall(
        r"Startpoint: (\S+).*?Endpoint: (\S+).*?Path Type: (\w+).*?(?:Corner|Scene): (\w+).*?^\s*(-?[\d.]+)\s+slack",
        text,
        re.MULTILINE | re.DOTALL,
    )
    if not paths:
        report.verdict("ring-path", False, f"no path in {path}")
        return
    for start, end, kind, corner, slack in paths:
        report.figure(f"ring {kind} {corner}", f"{float(slack):.1f} ps, {start} -> {end}")
    worst = min(float(slack) for *_, slack in paths)
    report.verdict("ring-path", worst >= 0, f"worst {worst:.1f} ps, {len(paths)} paths")


def read_fold(path, report):
    """Check that both ends of the PE chain sit near the ring edge"""
    text = report_text(path, "fold", report)
    if text is None:
        return
    die = None
    units = {}
    for number, line in enumerate(text.splitlines(), 1):
        words = line.split()
        if words[:1] == ["die_um"] and len(words) == 5:
            die = [float(word) for word in words[1:]]
        elif words[:1] == ["unit"] and len(words) == 9:
            units[int(words[1])] = (float(words[5]), float(words[6]), float(words[8]))
        elif words != ["ring_edge", "bottom"]:
            report.verdict("fold", False, f"{path}:{number} cannot be read: {line.strip()}")
            return
    if die is None or len(units) != FOLD_UNITS:
        report.verdict("fold", False, f"{path} has no die line or {len(units)} of {FOLD_UNITS} units")
        return
    height = die[3] - die[1]
    for unit in (0, FOLD_UNITS // 2 - 1, FOLD_UNITS // 2, FOLD_UNITS - 1):
        x, y, distance = units[unit]
        report.figure(f"PE {unit} centre", f"{x:.1f} um, {y:.1f} um, {distance:.1f} um from the ring edge")
    ends = max(units[0][2], units[FOLD_UNITS - 1][2])
    report.verdict("fold", ends <= height * FOLD_SHARE,
                   f"PE 0 and PE {FOLD_UNITS - 1} at most {ends:.1f} um from the ring edge, "
                   f"limit {height * FOLD_SHARE:.1f} um")


def read_crossings(path, report):
    """Start, end and slack of each crossing between tiles"""
    text = report_text(path, "crossing", report)
    if text is None:
        return
    tiles = re.search(r"^tiles (\d+)$", text, re.MULTILINE)
    if tiles is None or int(tiles.group(1)) != TILES:
        report.verdict("crossing", False, f"{path} does not list {TILES} tiles")
        return
    sections = re.split(r"^crossing (\d+) (\d+) (\w+) (max|min)$", text, flags=re.MULTILINE)
    found = {}
    for start in range(1, len(sections), 5):
        source, sink, corner, kind, body = sections[start:start + 5]
        path_match = PATH.search(body)
        if path_match is None:
            continue
        found[(int(source), int(sink), corner, kind)] = path_match.groups()
    worst = None
    missing = 0
    for corner in CORNERS:
        for kind in ("max", "min"):
            for source in range(TILES):
                sink = (source + 1) % TILES
                key = (source, sink, corner, kind)
                if key not in found:
                    report.figure(f"crossing {source}->{sink} {kind} {corner}", "no path")
                    missing += 1
                    continue
                start, end, slack = found[key]
                slack = float(slack)
                worst = slack if worst is None else min(worst, slack)
                report.figure(f"crossing {source}->{sink} {kind} {corner}", f"{slack:.1f} ps, {start} -> {end}")
    if missing or worst is None:
        report.verdict("crossing", False, f"{missing} of {TILES * 4} crossing paths missing")
    else:
        report.verdict("crossing", worst >= 0, f"worst {worst:.1f} ps, {TILES * 4} paths")


def read_edges(path, names, report):
    """Worst path into and out of each tile edge at each corner"""
    text = report_text(path, "tile-edge", report)
    if text is None:
        return
    edges = re.search(r"^edges (\d+)$", text, re.MULTILINE)
    if edges is None or int(edges.group(1)) != len(names):
        report.verdict("tile-edge", False, f"{path} does not list {len(names)} edges")
        return
    sections = re.split(r"^edge (\w+) (in|out) (\w+) (max|min)$", text, flags=re.MULTILINE)
    found = {}
    for start in range(1, len(sections), 5):
        name, direction, corner, kind, body = sections[start:start + 5]
        path_match = PATH.search(body)
        if path_match is not None:
            found[(name, direction, corner, kind)] = path_match.groups()
    worst = None
    missing = 0
    for corner in CORNERS:
        for kind in ("max", "min"):
            for name in names:
                for direction in ("in", "out"):
                    label = f"edge {name} {direction} {kind} {corner}"
                    key = (name, direction, corner, kind)
                    if key not in found:
                        report.figure(label, "no path")
                        missing += 1
                        continue
                    start, end, slack = found[key]
                    slack = float(slack)
                    worst = slack if worst is None else min(worst, slack)
                    report.figure(label, f"{slack:.1f} ps, {start} -> {end}")
    total = len(names) * 2 * 2 * len(CORNERS)
    if missing or worst is None:
        report.verdict("tile-edge", False, f"{missing} of {total} edge paths missing")
    else:
        report.verdict("tile-edge", worst >= 0, f"worst {worst:.1f} ps, {total} paths")


def check_constraints(path, report):
    """Compare the constraints that the layout used with the file as it is now"""
    if not os.path.isfile(path):
        report.verdict("constraints", False, f"{path} not found")
        return
    with open(path) as handle:
        record = dict(line.rstrip("\n").split(" ", 1) for line in handle if " " in line)
    sdc = record.get("sdc_path")
    used = record.get("sdc_sha256")
    if not sdc or not used:
        report.verdict("constraints", False, f"{path} has no sdc_path or sdc_sha256 line")
        return
    report.figure("constraints", f"{sdc} sha256 {used}")
    if not os.path.isfile(sdc):
        report.verdict("constraints", False, f"{sdc} not found")
        return
    with open(sdc, "rb") as handle:
        now = hashlib.sha256(handle.read()).hexdigest()
    report.verdict("constraints", now == used,
                   "unchanged since the layout" if now == used else f"changed since the layout, now sha256 {now}")


def read_layout(work):
    """Print the figures of one layout, and return True when every check passes"""
    work = work.rstrip("/")
    design = os.path.basename(work)
    reports_dir = os.path.join(work, "reports", "asap7", design, "base")
    log_dir = os.path.join(work, "logs", "asap7", design, "base")
    report = Report()
    print(f"pnr-report: {design} in {work}")

    # Run time and memory
    times = read_times(log_dir)
    stage = last_stage(times)
    if stage is None:
        report.verdict("flow", False, f"no stage log in {log_dir}")
    else:
        total = sum(elapsed for elapsed, _ in times.values())
        peak = max(memory for _, memory in times.values())
        slowest = max(times, key=lambda name: times[name][0])
        report.figure("last stage", stage)
        report.figure("layout run time", f"{total / 60:.1f} min (longest {slowest}, {times[slowest][0] / 60:.1f} min)")
        report.figure("layout peak memory", f"{peak:.2f} GB")
        for key, value in sorted(last_metrics(log_dir, times).items()):
            report.figure(key, value)
    summary = os.path.join(work, "synth", "summary.txt")
    if os.path.isfile(summary):
        with open(summary) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2 and words[0] in ("worst_slack_ps", "cells", "macros", "run_s"):
                    report.figure(f"synthesis {words[0]}", words[1])

    # Constraints of the layout
    check_constraints(os.path.join(work, "constraints.txt"), report)

    # Final figures
    figures = read_figures(os.path.join(reports_dir, "6_figures.rpt"), report)
    drc = count_drc(os.path.join(reports_dir, "5_route_drc.rpt"), report)
    if figures is not None:
        for name in ("cells", "macros", "core_area_um2", "die_area_um2", "utilization_pct", "signal_nets"):
            if name not in figures:
                report.verdict("figures", False, f"no {name} line")
            else:
                report.figure(name, f"{figures[name]:g}")
        for check in CHECKS:
            for corner in CORNERS:
                slack = figures.get(f"slack {corner} {check}")
                tns = figures.get(f"tns {corner} {check}")
                if slack is None or tns is None:
                    report.verdict(f"{check}-{corner}", False, "no slack line")
                    continue
                report.verdict(f"{check}-{corner}", slack >= 0, f"worst slack {slack:.1f} ps, total negative {tns:.1f} ps")
        unrouted = figures.get("unrouted_nets")
        if unrouted is None:
            report.verdict("unrouted", False, "no unrouted_nets line")
        else:
            report.verdict("unrouted", unrouted == 0, f"{unrouted:g} unrouted nets")
    else:
        for check in CHECKS:
            for corner in CORNERS:
                report.verdict(f"{check}-{corner}", False, "no final figures")
        report.verdict("unrouted", False, "no final figures")
    if drc is not None:
        report.verdict("drc", drc == 0, f"{drc} violations")

    # Ring links, fold, crossings and tile edges, where the design has them
    if design == "rds_chain_array":
        read_ring(os.path.join(reports_dir, "6_ring.rpt"), report)
    elif design == "rds_tile":
        read_fold(os.path.join(reports_dir, "6_fold.rpt"), report)
        read_edges(os.path.join(reports_dir, "6_edge.rpt"), ["ports"], report)
    elif design == "rds_top":
        read_crossings(os.path.join(reports_dir, "6_crossing.rpt"), report)
        read_edges(os.path.join(reports_dir, "6_edge.rpt"), [str(tile) for tile in range(TILES)], report)

    return not report.failed


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_report.py WORK_FOLDER...", file=sys.stderr)
        return 2
    results = [read_layout(work) for work in sys.argv[1:]]
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
