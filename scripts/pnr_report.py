#!/usr/bin/env python3
"""Summarise a layout run and check it against the release criteria."""

import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report: {path}")
    return path.read_text()


def field(text, pattern, path, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no {what} in {path}")
    return match.groups()


def parse_signoff(path, corners):
    text = read(path)
    figures = {}
    figures["cells"] = int(field(text, r"^cells (\d+)$", path, "cell count")[0])
    figures["physical_cells"] = int(field(text, r"^physical_cells (\d+)$", path, "physical cell count")[0])
    area, utilisation = field(text, r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", path, "design area")
    figures["area"] = float(area)
    figures["utilisation"] = float(utilisation)
    figures["unrouted"] = int(field(text, r"^unrouted_nets (\d+)$", path, "unrouted net count")[0])
    figures["setup_violations"] = int(field(text, r"^setup_violations (\d+)$", path, "setup violations")[0])
    figures["hold_violations"] = int(field(text, r"^hold_violations (\d+)$", path, "hold violations")[0])
    slack = {}
    for corner in corners:
        for check in ("setup", "hold"):
            value = field(text, rf"^slack {corner} {check} (\S+)$", path, f"{check} slack at {corner}")[0]
            if value == "none":
                raise ReportError(f"no timed path for {check} at {corner} in {path}")
            slack[(corner, check)] = float(value)
    figures["slack"] = slack
    return figures


def count_drc(path):
    text = read(path)
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="work folder of the flow (WORK_HOME)")
    parser.add_argument("--design", default="shp_prcm_top")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    args = parser.parse_args()

    reports = args.work / "reports" / args.platform / args.design / args.variant
    try:
        figures = parse_signoff(reports / "6_signoff.rpt", args.corners)
        drc = count_drc(reports / "5_route_drc.rpt")
    except ReportError as error:
        print(f"pnr report: {error}")
        return 1

    rows = [
        ("cells (logic, clock tree and buffers)", str(figures["cells"])),
        ("fill, decap and tap cells", str(figures["physical_cells"])),
        ("cell area (um2)", f"{figures['area']:.0f}"),
        ("utilisation (%)", f"{figures['utilisation']:.1f}"),
    ]
    for corner in args.corners:
        for check in ("setup", "hold"):
            rows.append((f"worst {check} slack at {corner} (ps)", f"{figures['slack'][(corner, check)]:.1f}"))
    rows += [
        ("endpoints failing setup / hold", f"{figures['setup_violations']} / {figures['hold_violations']}"),
        ("router DRC violations", str(drc)),
        ("unrouted nets", str(figures["unrouted"])),
    ]
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")

    failures = []
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} unrouted nets")
    if drc:
        failures.append(f"{drc} DRC violations")
    for (corner, check), value in figures["slack"].items():
        if value < 0:
            failures.append(f"negative {check} slack at {corner}")
    if failures:
        print("pnr: FAIL (" + ", ".join(failures) + ")")
        return 1
    print("pnr: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
