#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

SIGNOFF_KEYS = ["nets", "unrouted", "setup WC", "hold WC", "setup BC", "hold BC", "hold_inputs BC"]
COLUMNS = ["design", "cells", "nets", "unrouted", "DRC", "setup WC", "hold WC", "setup BC", "hold BC",
           "input hold BC", "result"]


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


def synth_cells(path):
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"\s*(\d+)\s+[\d.Ee+-]+\s+cells", line)
        if match:
            return int(match.group(1))
    raise ReportError(f"{path}: no cell count")


def signoff(path):
    values = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"(nets|unrouted) (\d+)", line)
        if match:
            values[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"(setup WC|hold WC|setup BC|hold BC|hold_inputs BC) (-?\d+(?:\.\d+)?)", line)
        if match:
            values[match.group(1)] = float(match.group(2))
            continue
        raise ReportError(f"{path}: unparsed line '{line}'")
    missing = [key for key in SIGNOFF_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


# the router lists one violation per unindented line, with indented detail
# lines below it, and leaves the file empty when clean
def drc_count(report_path, metrics_path):
    count = 0
    for line in read_text(report_path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{report_path}: unparsed line '{line}'")
    metrics = json.loads(read_text(metrics_path))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{metrics_path}: missing {key}")
    if metrics[key] != count:
        raise ReportError(f"{report_path}: {count} violations listed, {metrics[key]} in {metrics_path.name}")
    return count


def unit_row(work, design):
    reports = work / "reports/asap7" / design / "base"
    logs = work / "logs/asap7" / design / "base"
    values = signoff(reports / "6_signoff.rpt")
    drc = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.json")
    slacks = [values[key] for key in SIGNOFF_KEYS[2:]]
    met = values["unrouted"] == 0 and drc == 0 and min(slacks) >= 0
    return [design, synth_cells(reports / "synth_stat.txt"), values["nets"], values["unrouted"], drc] + \
        [f"{slack:+.1f}" for slack in slacks] + ["met" if met else "missed"]


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py work_dir design...")
    work = Path(sys.argv[1])
    rows = []
    errors = []
    for design in sys.argv[2:]:
        try:
            rows.append(unit_row(work, design))
        except (ReportError, json.JSONDecodeError) as error:
            errors.append(str(error))
            rows.append([design] + ["-"] * (len(COLUMNS) - 2) + ["no report"])

    widths = [max(len(str(row[i])) for row in rows + [COLUMNS]) for i in range(len(COLUMNS))]
    for row in [COLUMNS] + rows:
        print("  ".join(str(cell).rjust(width) if i else str(cell).ljust(width)
                        for i, (cell, width) in enumerate(zip(row, widths))))
    for error in errors:
        print(error, file=sys.stderr)
    if errors or any(row[-1] != "met" for row in rows):
        sys.exit(1)


if __name__ == "__main__":
    main()
