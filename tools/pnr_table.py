#!/usr/bin/env python3
# =============================================================================
# pnr_table.py : layout, equivalence and gate-level results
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


def metric(path, key):
    data = json.loads(read(path))
    if key not in data:
        raise Missing(f"{path}: no {key}")
    return data[key]


def stamp(root, name):
    return int(read(root / name).strip())


def status(path):
    text = read(path).strip()
    if not text.isdigit():
        raise Missing(f"{path}: '{text}' is no exit status")
    return int(text)


def collect(root, top):
    reports = root / "flow/reports/asap7" / top / "base"
    logs = root / "flow/logs/asap7" / top / "base"
    final = logs / "6_report.json"
    rows = []
    good = True

    synth = read(root / "synth/summary.rpt")
    match = re.search(r"^Cells\s+([0-9]+)", synth, re.M)
    if not match:
        raise Missing("synth/summary.rpt: no Cells line")
    rows.append(("Cells after synthesis", f"{int(match.group(1)):,}"))

    cells = int(metric(final, "finish__design__instance__count__stdcell"))
    taps = int(metric(final, "finish__design__instance__count__class:tap_cell"))
    rows.append(("Standard cells after layout, taps left out", f"{cells - taps:,}"))
    rows.append(("Macros", str(int(metric(final, "finish__design__instance__count__macros")))))
    rows.append(("Standard-cell area (um2)",
                 f"{metric(final, 'finish__design__instance__area__stdcell'):,.1f}"))

    signoff_path = reports / "6_signoff.rpt"
    signoff = read(signoff_path)
    for corner, check in CHECKS:
        match = re.search(
            rf"^{corner}\s+{check}\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+([0-9]+)", signoff, re.M)
        if not match:
            raise Missing(f"{signoff_path}: no {corner} {check} line")
        wns, tns, failing = float(match.group(1)), float(match.group(2)), int(match.group(3))
        rows.append((f"{corner} {check} WNS / TNS (ps), failing ends",
                     f"{wns:.1f} / {tns:.1f}, {failing}"))
        good &= wns >= 0

    for corner in ("WC", "BC"):
        for check, label in (("clk>pclk", "clk_i to pclk_i"), ("pclk>clk", "pclk_i to clk_i")):
            match = re.search(
                rf"^{corner}\s+{re.escape(check)}\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+([0-9]+)",
                signoff, re.M)
            if not match:
                raise Missing(f"{signoff_path}: no {corner} {check} line")
            wns, failing = float(match.group(1)), int(match.group(3))
            rows.append((f"{corner} crossing bound, {label} (ps), failing ends",
                         f"{wns:.1f}, {failing}"))
            good &= wns >= 0
        match = re.search(rf"^{corner}\s+words\s+(-?[0-9.]+)\s+\S+\s+([0-9]+)", signoff, re.M)
        if not match:
            raise Missing(f"{signoff_path}: no {corner} words line")
        wns, bounded = float(match.group(1)), int(match.group(2))
        rows.append((f"{corner} handshake words under the bound (ps), ends",
                     f"{wns:.1f}, {bounded}"))
        good &= wns >= 0 and bounded > 0

    drc = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    rows.append(("Router DRC violations", str(drc)))
    match = re.search(r"^Unrouted nets\s+([0-9]+)", signoff, re.M)
    if not match:
        raise Missing(f"{signoff_path}: no Unrouted nets line")
    unrouted = int(match.group(1))
    rows.append(("Unrouted nets", str(unrouted)))
    good &= drc == 0 and unrouted == 0

    for label, path in (("Equivalence, routed netlist and RTL", root / "eq/status"),
                        ("Reset from X, synthesized netlist", root / "gls/status"),
                        ("Smoke test, synthesized netlist", root / "smoke/status")):
        code = status(path)
        rows.append((label, "pass" if code == 0 else f"FAIL (exit {code})"))
        good &= code == 0

    start = stamp(root, "start")
    synthesized = stamp(root, "synthesized")
    simulated = stamp(root, "simulated")
    routed = stamp(root, "routed")
    proved = stamp(root, "proved")
    steps = [("synthesis", synthesized - start),
             ("gate-level runs", simulated - synthesized),
             ("layout", routed - synthesized),
             ("equivalence", proved - max(routed, simulated))]
    detail = ", ".join(f"{name} {seconds / 60:.0f}" for name, seconds in steps)
    rows.append(("Run time (min)", f"{(proved - start) / 60:.0f} ({detail})"))
    return rows, good


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_table.py PNR_DIR TOP")
    root = Path(sys.argv[1])
    top = sys.argv[2]
    try:
        rows, good = collect(root, top)
    except (Missing, ValueError) as error:
        print(f"pnr: incomplete, {error}", file=sys.stderr)
        sys.exit(1)

    width = max(len(label) for label, _ in rows)
    value_width = max(len(value) for _, value in rows)
    rule = f"{'=' * width}  {'=' * value_width}"
    lines = [rule, f"{'Figure':<{width}}  Value", rule]
    lines += [f"{label:<{width}}  {value}" for label, value in rows]
    lines += [rule]
    text = "\n".join(lines) + "\n"
    (root / "pnr.rst").write_text(text)
    print(text, end="")
    print("pnr: pass" if good else "pnr: FAIL")
    sys.exit(0 if good else 1)


if __name__ == "__main__":
    main()
