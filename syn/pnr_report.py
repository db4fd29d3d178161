import argparse
import json
import pathlib
import re
import sys

CORNER_LINE = re.compile(r"(\w+) (setup|hold) worst_ps (-?[\d.]+) total_ps (-?[\d.]+)")
UNROUTED_LINE = re.compile(r"unrouted_nets (\d+)")
CELLS_LINE = re.compile(r"cells (\d+) macros (\d+)")
AREA_LINE = re.compile(r"area_um2 ([\d.]+)")
# A folder is the module name, then its sizes (a lane count, or parameter names and values),
# then the sub-modules left out.
FOLDER_NAME = re.compile(r"(sfec_[a-z0-9_]*?)((?:_(?:\d+|[A-Z]\w*?))*)(?:_no_([\w-]+))?")


class ReportError(Exception):
    pass


def stage_file(folder, kind, name):
    matches = sorted(folder.glob(f"{kind}/asap7/*/base/{name}"))
    if len(matches) != 1:
        logs = sorted(path.name for path in folder.glob("logs/asap7/*/base/*.log"))
        last = f"last log {logs[-1]}" if logs else "no logs"
        raise ReportError(f"{folder.name}: {kind}/{name} missing, {last}")
    return matches[0]


def metric(path, key):
    values = json.loads(path.read_text())
    if key not in values:
        raise ReportError(f"{path}: no {key}")
    return values[key]


def corners(path):
    values = {}
    slacks = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := UNROUTED_LINE.fullmatch(line):
            values["unrouted"] = int(match[1])
        elif match := CELLS_LINE.fullmatch(line):
            values["cells"] = int(match[1])
            values["macros"] = int(match[2])
        elif match := AREA_LINE.fullmatch(line):
            values["area"] = float(match[1])
        elif match := CORNER_LINE.fullmatch(line):
            if (match[1], match[2]) in slacks:
                raise ReportError(f"{path}:{number}: second {match[1]} {match[2]} line")
            slacks[(match[1], match[2])] = (float(match[3]), float(match[4]))
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    expected = {(corner, check) for corner in ("WC", "BC") for check in ("setup", "hold")}
    if len(values) != 4 or set(slacks) != expected:
        raise ReportError(f"{path}: incomplete")
    return values, slacks


def unit_row(folder):
    name = FOLDER_NAME.fullmatch(folder.name)
    if name is None:
        raise ReportError(f"{folder}: not a unit folder")
    report = stage_file(folder, "reports", "6_corners.rpt")
    route = stage_file(folder, "logs", "5_2_route.json")
    # A rerun that stopped early leaves the corner report of the run before it.
    for stage in (route, stage_file(folder, "results", "6_final.odb")):
        if stage.stat().st_mtime > report.stat().st_mtime:
            raise ReportError(f"{report}: older than {stage.name}")
    values, slacks = corners(report)
    drc = int(metric(route, "detailedroute__route__drc_errors"))
    unrouted = values["unrouted"]
    sizes = name[2].lstrip("_").replace("_", " ")
    size = f"{sizes} lanes" if sizes.isdigit() else sizes or "whole"
    if name[3]:
        cuts = name[3].split("-")
        size += ", without " + ", ".join(cut if cut.startswith("u_") else f"sfec_{cut}" for cut in cuts)
    row = [name[1], size, f"{values['cells']:,}", f"{values['macros']}", f"{values['area']:,.0f}",
           "yes" if unrouted == 0 else f"no ({unrouted} nets)", f"{drc}"]
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            worst, total = slacks[(corner, check)]
            row.append(f"{worst:.0f} / {total:.0f}")
    clean = unrouted == 0 and drc == 0 and all(worst >= 0 for worst, _ in slacks.values())
    return row, clean


parser = argparse.ArgumentParser(description="Layout results of the given build folders")
parser.add_argument("folders", type=pathlib.Path, nargs="+")
args = parser.parse_args()

header = ["unit", "size", "cells", "macros", "area (um2)", "routed", "DRC"] + [
    f"{corner} {check} worst / TNS (ps)" for corner in ("WC", "BC") for check in ("setup", "hold")]
rows = []
errors = []
unclean = []
for folder in args.folders:
    try:
        row, clean = unit_row(folder)
    except (ReportError, ValueError) as error:
        errors.append(str(error))
        continue
    rows.append(row)
    if not clean:
        unclean.append(folder.name)

print("| " + " | ".join(header) + " |")
print("|" + "---|" * len(header))
for row in rows:
    print("| " + " | ".join(row) + " |")
for error in errors:
    print(f"error: {error}", file=sys.stderr)
for name in unclean:
    print(f"not clean: {name}", file=sys.stderr)
sys.exit(1 if errors or unclean else 0)
