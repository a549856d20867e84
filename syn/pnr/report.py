#!/usr/bin/env python3
import argparse
import glob
import json
import os
import re
import subprocess
import sys
import time

STAGES = [
    ("6_final.odb", "finish"),
    ("5_route.odb", "fill"),
    ("5_3_fillcell.odb", "fill"),
    ("5_2_route.odb", "detailed route"),
    ("5_1_grt.odb", "global route"),
    ("4_cts.odb", "clock tree"),
    ("4_1_cts.odb", "clock tree"),
    ("3_place.odb", "placement"),
    ("3_5_place_dp.odb", "placement"),
    ("3_4_place_resized.odb", "global placement"),
    ("3_3_place_gp.odb", "global placement"),
    ("2_floorplan.odb", "floorplan"),
    ("2_1_floorplan.odb", "floorplan"),
]
CORNERS = ("slow", "fast")
TABLE_START = "<!-- pnr table start -->"
TABLE_END = "<!-- pnr table end -->"


class ReportError(Exception):
    pass


def read_record(path):
    if not os.path.exists(path):
        raise ReportError(f"no run record {path}")
    record = {}
    with open(path) as text:
        for line in text:
            key, _, value = line.strip().partition(" ")
            record[key] = value
    for key in ("top", "channels", "revision", "rtl_clean", "started"):
        if key not in record:
            raise ReportError(f"{path}: no '{key}' line")
    return record


def flow_dirs(work):
    """The flow's folders of a run and the design nickname they are filed under."""
    found = sorted(glob.glob(os.path.join(work, "results", "ihp-sg13g2", "*", "base")))
    if len(found) != 1:
        raise ReportError(f"{work}: expected one results folder, found {len(found)}")
    nickname = found[0].split(os.sep)[-2]
    dirs = {}
    for kind in ("results", "logs", "reports"):
        path = os.path.join(work, kind, "ihp-sg13g2", nickname, "base")
        if not os.path.isdir(path):
            raise ReportError(f"no {kind} folder {path}")
        dirs[kind] = path
    return nickname, dirs


def read_metrics(work, nickname, record, odb):
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
    command = [
        "make", "-s", "-f", os.path.join(os.environ["FLOW_HOME"], "Makefile"),
        f"DESIGN_CONFIG={root}/syn/pnr/config.mk", f"WORK_HOME={work}",
        f"DESIGN_NICKNAME={nickname}", f"UNIT={record['top']}",
        "NUM_CHANNELS=" + ("" if record["channels"] == "default" else record["channels"]),
        f"LBF_ODB={odb}", f"RUN_SCRIPT={root}/syn/pnr/metrics.tcl", "RUN_LOG_NAME_STEM=metrics",
        "run",
    ]
    result = subprocess.run(command, capture_output=True, text=True)
    figures = {}
    for line in result.stdout.splitlines():
        match = re.match(r"^LBF (\S+) (\S+)$", line)
        if match:
            figures[match.group(1)] = match.group(2)
    wanted = ["stage", "parasitics", "cells", "macros", "area", "utilization", "unrouted"]
    wanted += [f"{check}_{kind}_{corner}" for corner in CORNERS
               for check in ("setup", "hold") for kind in ("wns", "tns")]
    missing = [key for key in wanted if key not in figures]
    if result.returncode != 0 or missing:
        raise ReportError(f"{nickname}: metrics.tcl failed (exit {result.returncode}, "
                          f"missing {', '.join(missing) or 'nothing'})")
    return figures


def drc_count(logs, reached):
    route_json = os.path.join(logs, "5_2_route.json")
    if reached not in ("finish", "fill", "detailed route"):
        return "not routed"
    if not os.path.exists(route_json):
        raise ReportError(f"no detailed route metrics {route_json}")
    with open(route_json) as text:
        metrics = json.load(text)
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{route_json}: no {key}")
    return str(metrics[key])


def report_run(base, run):
    """The table row of a run and the reasons it is incomplete."""
    work = os.path.join(base, run)
    record = read_record(os.path.join(work, "run.txt"))
    nickname, dirs = flow_dirs(work)
    for odb, reached in STAGES:
        if os.path.exists(os.path.join(dirs["results"], odb)):
            break
    else:
        if os.path.exists(os.path.join(dirs["results"], "1_synth.odb")):
            raise ReportError(f"{run}: no stage after synthesis finished")
        raise ReportError(f"{run}: no stage finished")
    figures = read_metrics(work, nickname, record, odb)
    drc = drc_count(dirs["logs"], reached)
    unrouted = figures["unrouted"] if reached in ("finish", "fill", "detailed route") else "not routed"
    revision = record["revision"] + ("" if record["rtl_clean"] == "yes" else " (RTL modified)")
    last = reached
    unfinished = []
    if "finished" not in record or "status" not in record:
        minutes = (time.time() - int(record["started"])) / 60
        last = f"{reached} (running, no end record)"
        unfinished.append(f"{run}: no end record in run.txt, the run has not finished")
    else:
        minutes = (int(record["finished"]) - int(record["started"])) / 60
        if record["status"] != "0":
            logs = sorted(glob.glob(os.path.join(dirs["logs"], "[1-6]_*.log")), key=os.path.getmtime)
            stopped = os.path.basename(logs[-1]).split(".")[0] if logs else "unknown"
            last = f"{reached} (stopped in {stopped}, exit {record['status']})"
    timing = []
    for corner in CORNERS:
        timing.append(f"{figures[f'setup_wns_{corner}']} / {figures[f'setup_tns_{corner}']}")
        timing.append(f"{figures[f'hold_wns_{corner}']} / {figures[f'hold_tns_{corner}']}")
    row = [
        f"`{run}`", f"`{record['top']}`", record["channels"], figures["cells"],
        f"{int(figures['area']) / 1e6:.3f}", figures["utilization"], figures["macros"],
        *timing, drc, unrouted, last, figures["parasitics"], f"{minutes:.0f}", f"`{revision}`",
    ]
    return row, unfinished


def misses(row):
    """Goals of a run that its row does not meet."""
    found = []
    for column, label in ((7, "setup slow"), (8, "hold slow"), (9, "setup fast"), (10, "hold fast")):
        wns = float(row[column].split(" / ")[0])
        if wns < 0:
            found.append(f"{label} WNS {wns}")
    if row[11] != "0":
        found.append(f"router DRC {row[11]}")
    if row[12] != "0":
        found.append(f"unrouted nets {row[12]}")
    if row[13] != "finish":
        found.append(f"last stage {row[13]}")
    return found


def write_readme(path, header, rows):
    """Rewrites the rows of these runs in the table of path and keeps the rows of other runs,
    whose work folders may be gone."""
    with open(path) as text:
        lines = text.read().split("\n")
    if lines.count(TABLE_START) != 1 or lines.count(TABLE_END) != 1:
        raise ReportError(f"{path}: needs exactly one '{TABLE_START}' and one '{TABLE_END}' line")
    start, end = lines.index(TABLE_START), lines.index(TABLE_END)
    if end < start:
        raise ReportError(f"{path}: '{TABLE_END}' comes before '{TABLE_START}'")
    kept = [line for line in lines[start + 1:end] if line.startswith("| `")]
    table = {line.split(" | ")[0][2:]: line for line in kept}
    for row in rows:
        table[row[0]] = format_row(row)
    lines[start + 1:end] = [""] + format_table(header, []) + list(table.values()) + [""]
    with open(path, "w") as text:
        text.write("\n".join(lines))


def format_row(cells):
    return "| " + " | ".join(cells) + " |"


def format_table(header, rows):
    return [format_row(header), "|" + "---|" * len(header)] + [format_row(row) for row in rows]


def main():
    parser = argparse.ArgumentParser(description="Table of the layout runs")
    parser.add_argument("--check", action="store_true",
                        help="also fail on negative slack, DRC, unrouted nets or a short run")
    parser.add_argument("--readme", help="rewrite the rows of these runs in the table between the marker lines "
                        "of this file, keeping the rows of other runs")
    parser.add_argument("pnr_dir")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()
    if "FLOW_HOME" not in os.environ:
        sys.exit("report.py: FLOW_HOME is not set")

    header = ["Run", "Top", "NUM_CHANNELS", "Cells", "Area (mm^2)", "Utilization (%)", "Macros",
              "Setup slow WNS / TNS (ns)", "Hold slow WNS / TNS (ns)",
              "Setup fast WNS / TNS (ns)", "Hold fast WNS / TNS (ns)",
              "Router DRC", "Unrouted nets", "Last stage", "Parasitics", "Minutes", "Revision"]
    rows = []
    failed = []
    incomplete = False
    for run in args.runs:
        try:
            row, unfinished = report_run(os.path.abspath(args.pnr_dir), run)
            rows.append(row)
            failed += unfinished
            incomplete = incomplete or bool(unfinished)
            if args.check:
                failed += [f"{run}: {miss}" for miss in misses(row)]
        except ReportError as error:
            failed.append(str(error))
            rows.append([f"`{run}`"] + ["no report"] * (len(header) - 1))
            incomplete = True

    print("\n".join(format_table(header, rows)))
    if args.readme:
        if incomplete:
            failed.append(f"{args.readme} left as it was, because a run has no final report")
        else:
            try:
                write_readme(args.readme, header, rows)
            except ReportError as error:
                failed.append(str(error))
    for error in failed:
        print(f"report.py: {error}", file=sys.stderr)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
