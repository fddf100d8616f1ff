#!/usr/bin/env python3
"""Check each laid-out unit: flow finished, every net routed, no router DRC
violation, no negative setup, hold, recovery or removal slack at any corner."""
import json
import pathlib
import re
import sys

PLATFORM = "ihp-sg13g2"
CHECKS = [corner + " " + check for corner in ("slow", "fast")
          for check in ("setup", "hold", "recovery", "removal")]


def read_unit(folder, unit):
    base = pathlib.Path(folder) / unit
    logs = base / "logs" / PLATFORM / unit / "base"
    reports = base / "reports" / PLATFORM / unit / "base"
    row = {"unit": unit, "faults": []}
    status = base / "flow.status"
    if not status.exists() or status.read_text().strip() != "0":
        row["faults"].append("flow failed, see %s" % (base / "flow.log"))
    route = logs / "5_2_route.json"
    if route.exists():
        metrics = json.loads(route.read_text())
        row["drc"] = metrics.get("detailedroute__route__drc_errors")
    signoff = reports / "6_signoff.rpt"
    if signoff.exists():
        for line in signoff.read_text().splitlines():
            match = re.fullmatch(r"slack (\S+) +(\S+) +(-?[0-9.]+)(?: pins (\d+))?", line.strip())
            if match:
                row["%s %s" % (match[1], match[2])] = float(match[3])
                if match[4]:
                    row["%s %s pins" % (match[1], match[2])] = int(match[4])
            match = re.fullmatch(r"unrouted (\d+)", line.strip())
            if match:
                row["unrouted"] = int(match[1])
    final = logs / "6_report.json"
    if final.exists():
        metrics = json.loads(final.read_text())
        row["cells"] = metrics.get("finish__design__instance__count__stdcell")
        row["util"] = metrics.get("finish__design__instance__utilization")
        row["area"] = metrics.get("finish__design__die__area")
    for key in ["drc", "unrouted"] + CHECKS:
        if row.get(key) is None:
            row["faults"].append("no figure for %s" % key)
    if row.get("drc"):
        row["faults"].append("%d router DRC violations" % row["drc"])
    if row.get("unrouted"):
        row["faults"].append("%d unrouted nets" % row["unrouted"])
    for key in CHECKS:
        if row.get(key) is not None and row[key] < 0:
            row["faults"].append("negative %s slack" % key)
    return row


def show(value, form):
    return "-" if value is None else form % value


def main():
    folder, units = sys.argv[1], sys.argv[2:]
    rows = [read_unit(folder, unit) for unit in units]
    form = "%-14s %8s %6s" + " %9s" * len(CHECKS) + " %6s %5s %8s  %s"
    heads = [key.replace("setup", "set").replace("recovery", "rec").replace("removal", "rem")
             for key in CHECKS]
    lines = [form % ("unit", "cells", "util", *heads, "resets", "DRC", "unrouted", "result")]
    for row in rows:
        lines.append(form % (
            row["unit"], show(row.get("cells"), "%d"), show(row.get("util"), "%.2f"),
            *[show(row.get(key), "%.3f") for key in CHECKS],
            show(row.get("slow recovery pins"), "%d"),
            show(row.get("drc"), "%d"), show(row.get("unrouted"), "%d"),
            "pass" if not row["faults"] else "FAIL: " + "; ".join(row["faults"])))
    text = "\n".join(lines) + "\n"
    (pathlib.Path(folder) / "summary.rpt").write_text(text)
    print(text, end="")
    failed = [row["unit"] for row in rows if row["faults"]]
    print("%d of %d units pass" % (len(rows) - len(failed), len(rows)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
