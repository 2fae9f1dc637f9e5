#!/usr/bin/env bash
# =============================================================================
# run.sh : SymbiYosys proofs of the scheduling core
# =============================================================================

set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=$(realpath -m "${OUT:-$here/../build}/formal")
jobs=${JOBS:-4}

rm -rf "$out"
mkdir -p "$out"

# sby reads the file list relative to the folder it is started in
start=$SECONDS
(cd "$here" && sby -f -j "$jobs" --prefix "$out/vd_arb" vd_arb.sby) >"$out/sby.log" 2>&1
sby_rc=$?
secs=$((SECONDS - start))

# =============================================================================
# Result of every property, from the status database of the run
# =============================================================================
# Each property keeps the last row written for it. Step is the last step
# checked by a bounded proof, or the step at which a cover was reached,
# counted from 0. A bounded proof that ran to its depth is a pass. Anything
# else, or a task that did not finish, fails the run.
sby --status --statusfmt csv "$out/vd_arb_hard" >"$out/status.csv" 2>>"$out/sby.log"

python3 - "$out/status.csv" "$here/vd_arb.sby" <<'EOF'
import csv
import re
import sys

# The CSV follows a short summary in the same output
rows = {}
with open(sys.argv[1], encoding="utf-8") as source:
    text = source.read().splitlines()
    header = next((i for i, line in enumerate(text) if line.startswith("time,")), len(text))
    for row in csv.DictReader(text[header:]):
        name = row["name"].replace("\\", "").split(".")[-1].strip()
        key = (row["task_name"], name)
        if key not in rows or float(row["time"]) >= float(rows[key]["time"]):
            rows[key] = row

depths = {}
with open(sys.argv[2], encoding="utf-8") as source:
    for text in source:
        match = re.match(r"^(\w+):\s*depth\s+(\d+)", text)
        if match:
            depths[match.group(1)] = int(match.group(2))

bad = 0
print(f"{'task':<8}{'property':<22}{'kind':<8}{'result':<10}{'step':>6}{'depth':>7}")
for (task, name), row in sorted(rows.items()):
    status = row["status"]
    step = row["depth"] or "-"
    want = depths.get(task, 0)
    ok = status == "PASS"
    print(f"{task:<8}{name:<22}{row['kind'].lower():<8}{status:<10}{step:>6}{want:>7}")
    if not ok:
        bad += 1
print()
print(f"{len(rows)} results, {bad} failed or undecided")
sys.exit(1 if bad else 0)
EOF
report_rc=$?

echo "run time: ${secs}s, log $out/sby.log"
if ((sby_rc != 0)); then
  grep -E 'DONE|Assert failed|Unreached cover|ERROR' "$out/sby.log" | sed 's/^/  /'
  echo "formal: FAILED (sby exit $sby_rc)"
  exit 1
fi
((report_rc == 0)) || { echo "formal: FAILED"; exit 1; }
echo "formal: PASSED"
