#!/usr/bin/env python3
"""Figures of finished layout runs: python3 syn/pnr_report.py PNR_DIR UNIT..."""
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")


class Missing(Exception):
    pass


def metrics(path, keys):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    data = json.loads(path.read_text())
    for key in keys:
        if key not in data:
            raise Missing(f"no {key} in {path.name}")
    return [data[key] for key in keys]


def signoff(path):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    text = path.read_text()
    figures = {}
    match = re.search(r"^unrouted nets (\d+)$", text, re.M)
    if not match:
        raise Missing(f"no unrouted net count in {path.name}")
    figures["unrouted"] = int(match.group(1))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            match = re.search(
                rf"^{corner} {check} worst (\S+) total (\S+) failing (\d+)", text, re.M
            )
            if not match:
                raise Missing(f"no {corner} {check} in {path.name}")
            figures[(corner, check)] = float(match.group(1))
            match = re.search(rf"^{corner} reset {check} (worst (\S+)|no path$)", text, re.M)
            if not match:
                raise Missing(f"no {corner} reset {check} in {path.name}")
            if match.group(2) is not None:
                figures[(corner, "reset " + check)] = float(match.group(2))
    return figures


def unit_figures(root, unit):
    logs = root / "logs" / PLATFORM / unit / "base"
    reports = root / "reports" / PLATFORM / unit / "base"
    (drc,) = metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    cells, area = metrics(
        logs / "6_report.json",
        ["finish__design__instance__count__stdcell", "finish__design__instance__area"],
    )
    figures = signoff(reports / "6_signoff.rpt")
    figures.update(drc=drc, cells=cells, area=area)
    return figures


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    root = Path(sys.argv[1])
    slacks = [(corner, check) for corner in CORNERS for check in ("setup", "hold")]
    header = ["unit", "unrouted", "drc"] + [f"{c} {k}" for c, k in slacks]
    resets = [(corner, "reset " + check) for corner, check in slacks]
    header += ["reset at macros", "cells", "area um2", "result"]
    print(" | ".join(header))
    missing = failing = 0
    for unit in sys.argv[2:]:
        try:
            figures = unit_figures(root, unit)
        except Missing as error:
            print(f"{unit} | missing: {error}")
            missing += 1
            continue
        reset = [figures[slack] for slack in resets if slack in figures]
        met = (
            figures["unrouted"] == 0
            and figures["drc"] == 0
            and all(figures[slack] >= 0 for slack in slacks)
            and all(slack >= 0 for slack in reset)
        )
        failing += not met
        row = [unit, str(figures["unrouted"]), str(figures["drc"])]
        row += [f"{figures[slack]:.3f}" for slack in slacks]
        row += [f"{min(reset):.3f}" if reset else "no path"]
        row += [str(figures["cells"]), f"{figures['area']:.0f}", "met" if met else "not met"]
        print(" | ".join(row))
    if missing:
        sys.exit(1)
    if failing:
        sys.exit(3)


if __name__ == "__main__":
    main()
