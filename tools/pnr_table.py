#!/usr/bin/env python3
# =============================================================================
# pnr_table.py : layout and equivalence results of every block
# =============================================================================

import json
import re
import sys
from pathlib import Path

CHECKS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]


class Missing(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise Missing(f"{path} missing or empty")
    return path.read_text()


def field(text, label, path):
    match = re.search(rf"^{re.escape(label)}\s+(-?[0-9.]+)", text, re.M)
    if not match:
        raise Missing(f"{path}: no '{label}'")
    return float(match.group(1))


def metric(path, key):
    data = json.loads(read(path))
    if key not in data:
        raise Missing(f"{path}: no {key}")
    return data[key]


def block_row(root, block):
    base = root / block
    flow = base / "flow"
    reports = flow / "reports/asap7" / block / "base"
    logs = flow / "logs/asap7" / block / "base"

    synth = read(base / "synth/summary.rpt")
    row = {
        "block": block,
        "syn_cells": int(field(synth, "Cells", "summary.rpt")),
        "cells": int(metric(logs / "6_report.json",
                            "finish__design__instance__count__stdcell"))
        - int(metric(logs / "6_report.json",
                     "finish__design__instance__count__class:tap_cell")),
        "area": metric(logs / "6_report.json",
                       "finish__design__instance__area__stdcell"),
        "macros": int(metric(logs / "6_report.json",
                             "finish__design__instance__count__macros")),
        "drc": int(metric(logs / "5_2_route.json",
                          "detailedroute__route__drc_errors")),
    }

    signoff_path = reports / "6_signoff.rpt"
    signoff = read(signoff_path)
    for corner, check in CHECKS:
        match = re.search(
            rf"^{corner}\s+{check}\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+([0-9]+)",
            signoff, re.M)
        if not match:
            raise Missing(f"{signoff_path}: no {corner} {check} line")
        row[f"{corner}_{check}_wns"] = float(match.group(1))
        row[f"{corner}_{check}_tns"] = float(match.group(2))
    row["unrouted"] = int(field(signoff, "Unrouted nets", signoff_path))

    status = read(base / "eq/status").strip()
    row["eq"] = "pass" if status == "0" else f"fail ({status})"

    gls = base / "gls/status"
    if gls.is_file():
        row["gls"] = "pass" if read(gls).strip() == "0" else "fail"
    else:
        row["gls"] = "-"

    start = int(read(base / "start"))
    routed = int(read(base / "routed"))
    proved = int(read(base / "eq/done"))
    row["layout_min"] = (routed - start) / 60.0
    row["eq_min"] = (proved - routed) / 60.0

    row["pass"] = (row["drc"] == 0 and row["unrouted"] == 0
                   and row["eq"] == "pass" and row["gls"] != "fail"
                   and all(row[f"{c}_{k}_wns"] >= 0 for c, k in CHECKS))
    return row


def main():
    root = Path(sys.argv[1])
    blocks = sys.argv[2:]
    head = (f"{'Block':<12} {'Synth':>7} {'Cells':>7} {'Cell um2':>9} {'Macros':>6} "
            f"{'WC setup':>15} {'WC hold':>15} {'BC setup':>15} {'BC hold':>15} "
            f"{'DRC':>4} {'Open':>4} {'Equivalence':>11} {'Reset':>5} {'Layout':>7} {'Proof':>6}  Result")
    lines = [
        "Cells after synthesis and after layout (taps and fill left out), "
        "slack as WNS/TNS in ps, times in minutes",
        "",
        head,
        "-" * len(head),
    ]
    failed = False
    for block in blocks:
        try:
            row = block_row(root, block)
        except Missing as error:
            lines.append(f"{block:<12} incomplete: {error}")
            failed = True
            continue
        slacks = " ".join(
            f"{row[f'{c}_{k}_wns']:.1f}/{row[f'{c}_{k}_tns']:.1f}".rjust(15)
            for c, k in CHECKS)
        lines.append(
            f"{block:<12} {row['syn_cells']:>7} {row['cells']:>7} {row['area']:>9.1f} {row['macros']:>6} "
            f"{slacks} {row['drc']:>4} {row['unrouted']:>4} {row['eq']:>11} {row['gls']:>5} "
            f"{row['layout_min']:>7.1f} {row['eq_min']:>6.1f}  "
            f"{'pass' if row['pass'] else 'FAIL'}")
        failed |= not row["pass"]

    text = "\n".join(lines) + "\n"
    (root / "pnr.rpt").write_text(text)
    print(text, end="")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
