#!/usr/bin/env python3
# ============================================================================
# pnr_report.py
# Summary of the layout reports of each piece
# ============================================================================

import argparse
import csv
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(
    r"corner (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+) power_w (\S+)$"
)
COUNT_LINE = re.compile(r"(cells|macros|unrouted_nets) (\d+)$")
AREA_LINE = re.compile(r"Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.")
DRC_LINE = re.compile(r"Number of violations = (\d+)\.?$")
POWER_CORNER = re.compile(r"Corner: (\S+)$")
POWER_TOTAL = re.compile(r"Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+")
ELAPSED_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace").splitlines()


def section(lines, title):
    """Lines of one titled section of a flow metrics report."""
    for index, line in enumerate(lines):
        if line.strip() == title:
            body = []
            for rest in lines[index + 2 :]:
                if rest.startswith("====="):
                    break
                body.append(rest)
            return body
    raise ReportError(f"section '{title}' is missing")


# ----------------------------------------------------------------------------
# One piece
# ----------------------------------------------------------------------------


def read_piece(work, preset, piece, corners):
    reports = work / "reports" / "asap7" / piece / preset
    logs = work / "logs" / "asap7" / piece / preset
    figures = {"piece": piece}

    # Counts and per-corner slack written after the flow
    corner_figures = {}
    for line in read_text(reports / "6_corners.rpt"):
        line = line.strip()
        if not line:
            continue
        match = COUNT_LINE.match(line)
        if match:
            figures[match.group(1)] = int(match.group(2))
            continue
        match = CORNER_LINE.match(line)
        if match:
            values = [float(value) for value in match.groups()[1:]]
            corner_figures[match.group(1)] = dict(
                zip(["setup_ws", "setup_tns", "hold_ws", "hold_tns", "power_w"], values)
            )
            continue
        raise ReportError(f"{reports / '6_corners.rpt'}: cannot parse '{line}'")
    for key in ("cells", "macros", "unrouted_nets"):
        if key not in figures:
            raise ReportError(f"{piece}: {key} missing from 6_corners.rpt")
    for corner in corners:
        if corner not in corner_figures:
            raise ReportError(f"{piece}: corner {corner} missing from 6_corners.rpt")
    figures["corners"] = corner_figures

    # Area and utilization of the final report
    area = [AREA_LINE.search(line) for line in read_text(logs / "6_report.log")]
    area = [match for match in area if match]
    if not area:
        raise ReportError(f"{piece}: no design area line in 6_report.log")
    figures["area"] = float(area[-1].group(1))
    figures["utilization"] = float(area[-1].group(2))

    # Power per corner of the final report, checked against the corner file
    power_lines = section(read_text(reports / "6_finish.rpt"), "finish report_power")
    corner = None
    power = {}
    for line in power_lines:
        match = POWER_CORNER.match(line.strip())
        if match:
            corner = match.group(1)
            continue
        match = POWER_TOTAL.match(line.strip())
        if match and corner is not None:
            try:
                power[corner] = float(match.group(4))
            except ValueError as error:
                raise ReportError(f"{piece}: power line '{line.strip()}'") from error
            corner = None
    for corner in corners:
        if corner not in power:
            raise ReportError(f"{piece}: no total power for corner {corner} in 6_finish.rpt")
        figures["corners"][corner]["power_w"] = power[corner]

    # Detailed routing violations after the last iteration
    drc = [DRC_LINE.search(line) for line in read_text(logs / "5_2_route.log")]
    drc = [match for match in drc if match]
    if not drc:
        raise ReportError(f"{piece}: no violation count in 5_2_route.log")
    figures["drc"] = int(drc[-1].group(1))

    # Run time and peak memory over the steps of the flow
    seconds = 0.0
    peak_kb = 0
    for log in sorted(logs.glob("[1-6]_*.log")):
        for line in read_text(log):
            match = ELAPSED_LINE.search(line)
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(memory))
    if peak_kb == 0:
        raise ReportError(f"{piece}: no run time in the flow logs")
    figures["minutes"] = seconds / 60.0
    figures["peak_gb"] = peak_kb / 1024.0**2
    return figures


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------


def passes(figures, corners):
    if figures["drc"] != 0 or figures["unrouted_nets"] != 0:
        return False
    return all(
        figures["corners"][corner][key] >= 0.0
        for corner in corners
        for key in ("setup_ws", "hold_ws")
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--preset", required=True)
    parser.add_argument("--pieces", required=True, type=Path)
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    corners = args.corners.split()

    with args.pieces.open() as handle:
        rows = list(csv.DictReader(handle))
    not_laid_out = [row for row in rows if row["layout"] != "yes"]

    failed = False
    header = f"{'piece':<20} {'cells':>8} {'macros':>6} {'area um2':>10} {'util':>6}"
    for corner in corners:
        header += f" {corner + ' setup':>10} {corner + ' tns':>10} {corner + ' hold':>9}"
        header += f" {corner + ' tns':>9} {corner + ' mW':>8}"
    header += f" {'drc':>5} {'open':>5} {'min':>6} {'GB':>5}  result"
    print(header)
    for unit in args.units:
        try:
            figures = read_piece(args.work, args.preset, unit, corners)
        except ReportError as error:
            print(f"{unit:<20} FAIL: {error}")
            failed = True
            continue
        line = (
            f"{unit:<20} {figures['cells']:>8} {figures['macros']:>6}"
            f" {figures['area']:>10.1f} {figures['utilization']:>5.1f}%"
        )
        for corner in corners:
            values = figures["corners"][corner]
            line += f" {values['setup_ws']:>10.1f} {values['setup_tns']:>10.1f}"
            line += f" {values['hold_ws']:>9.1f} {values['hold_tns']:>9.1f}"
            line += f" {values['power_w'] * 1e3:>8.3f}"
        result = "pass" if passes(figures, corners) else "FAIL"
        failed = failed or result != "pass"
        line += f" {figures['drc']:>5} {figures['unrouted_nets']:>5}"
        line += f" {figures['minutes']:>6.1f} {figures['peak_gb']:>5.2f}  {result}"
        print(line)

    print()
    print("Not laid out:")
    for row in not_laid_out:
        if not row["reason"].strip():
            print(f"{row['piece']:<20} FAIL: no reason given")
            failed = True
        else:
            print(f"{row['piece']:<20} {row['reason']}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
