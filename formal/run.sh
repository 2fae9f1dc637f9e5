#!/usr/bin/env bash
# =============================================================================
# run.sh : SymbiYosys proofs of the scheduling core
# =============================================================================

set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
suite=${1:-ci}
jobs=${JOBS:-4}
shift $(($# > 0))

# Task sets and the wall-clock limit of each task in seconds. A prove task
# runs its base case and step side by side, on two processors.
case $suite in
  ci)
    tasks=(hard soft cover wait_inv soft_inv order_hard order_soft wait_ind)
    limit=${FORMAL_LIMIT:-570}
    ;;
  deep)
    tasks=(hard_deep soft_deep cover_deep wait_cover)
    limit=${FORMAL_LIMIT:-28800}
    ;;
  wait)
    tasks=(wait_hard wait_soft)
    limit=${FORMAL_LIMIT:-14400}
    ;;
  induction)
    tasks=(wait_inv wait_serve wait_ind soft_inv soft_serve soft_ind open_serve open_ind order_hard
      order_soft)
    limit=${FORMAL_LIMIT:-14400}
    jobs=${JOBS:-2}
    ;;
  reach)
    tasks=(wait_most wait_sane soft_most soft_sane)
    limit=${FORMAL_LIMIT:-14400}
    ;;
  *)
    echo "usage: run.sh [ci|deep|wait|induction|reach] [task...]" >&2
    exit 2
    ;;
esac
(($#)) && tasks=("$@")

out=$(realpath -m "${OUT:-$root/build}/formal_$suite")
rm -rf "$out"
mkdir -p "$out"

# =============================================================================
# Sources from the unit file lists
# =============================================================================
# SymbiYosys copies every file into one folder, so the lists are flattened
# here and sources.f names each file by its base name.
python3 - "$root" "$root/formal/vd_arb.sby" "$out/vd_arb.sby" "$limit" <<'EOF' || exit 1
import os
import sys

root, template, target, limit = sys.argv[1:5]
files, headers = [], []


def add(path):
    path = os.path.normpath(path)
    if not os.path.isfile(path):
        sys.exit(f"formal: missing source {path}")
    if path not in files:
        files.append(path)


def read_list(name):
    base = os.path.dirname(name)
    with open(name, encoding="utf-8") as source:
        for line in source:
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("+incdir+"):
                folder = os.path.join(base, line[len("+incdir+"):])
                for entry in sorted(os.listdir(folder)):
                    if entry.endswith((".svh", ".vh")):
                        headers.append(os.path.normpath(os.path.join(folder, entry)))
            elif line.startswith(("-F ", "-f ")):
                read_list(os.path.join(base, line[3:].strip()))
            elif line.startswith(("+", "-")):
                sys.exit(f"formal: option {line!r} in {name} is not handled")
            else:
                add(os.path.join(base, line))


for header in sorted(os.listdir(os.path.join(root, "rtl/include"))):
    headers.append(os.path.join(root, "rtl/include", header))
for package in ("vd_pkg.sv", "vd_axi_pkg.sv", "vd_reg_pkg.sv"):
    add(os.path.join(root, "rtl/pkg", package))
add(os.path.join(root, "dv/model/vd_ref_pkg.sv"))
read_list(os.path.join(root, "rtl/units/vd_timing.f"))
read_list(os.path.join(root, "rtl/units/vd_arb.f"))
add(os.path.join(root, "formal/vd_arb_props.sv"))
add(os.path.join(root, "formal/vd_arb_formal.sv"))
add(os.path.join(root, "formal/vd_arb_wait_inv.sv"))

names = [os.path.basename(f) for f in files + headers]
clash = {n for n in names if names.count(n) > 1}
if clash:
    sys.exit(f"formal: files share a base name: {' '.join(sorted(clash))}")

with open(template, encoding="utf-8") as source:
    text = source.read()
text = text.replace("[options]\n", f"[options]\ntimeout {limit}\n", 1)
text += "\n[files]\n" + "".join(f"{f}\n" for f in dict.fromkeys(headers + files))
text += "\n[file sources.f]\n" + "".join(f"{os.path.basename(f)}\n" for f in files)
with open(target, "w", encoding="utf-8") as sink:
    sink.write(text)
EOF

# =============================================================================
# Tasks in parallel, each stopped at its limit
# =============================================================================
# Each task runs in its own SymbiYosys process, so its CPU time, children
# included, can be measured.
start=$SECONDS
for task in "${tasks[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  /usr/bin/time -f "%e %U %S" -o "$out/$task.time" \
    timeout -k 30 $((limit + 120)) sby -f -d "$out/$task" "$out/vd_arb.sby" "$task" \
    >"$out/$task.log" 2>&1 &
done
wait
secs=$((SECONDS - start))

# =============================================================================
# Result of every property and task
# =============================================================================
# Each property keeps the last row written for it. A bounded proof that ran
# to its depth, a prove task that closed and a cover that was reached pass.
# A task that failed, timed out, stayed undecided or left no status fails the
# run, and so does a task without property results.
for task in "${tasks[@]}"; do
  sby --status --statusfmt csv "$out/$task" >"$out/$task.csv" 2>>"$out/$task.log"
done

python3 - "$out" "${tasks[@]}" <<'EOF'
import csv
import os
import sys

out, tasks = sys.argv[1], sys.argv[2:]


def read(name):
    try:
        with open(os.path.join(out, name), encoding="utf-8") as source:
            return source.read()
    except OSError:
        return ""


# Mode, depth and engine of a task, from the configuration its folder keeps
def setting(task, key):
    for line in read(f"{task}/config.sby").splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == key:
            return words[1]
    return "?"


def engine(task):
    section = ""
    for line in read(f"{task}/config.sby").splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
        elif section == "[engines]" and line:
            words = line.split()
            return " ".join(w for w in words if not w.startswith("-"))
    return "?"


# The CSV follows a short summary in the same output
def results(task):
    text = read(f"{task}.csv").splitlines()
    header = next((i for i, line in enumerate(text) if line.startswith("time,")), len(text))
    rows = {}
    for row in csv.DictReader(text[header:]):
        name = row["name"].replace("\\", "").split(".")[-1].strip()
        if name not in rows or float(row["time"]) >= float(rows[name]["time"]):
            rows[name] = row
    return rows


bad = 0
# A prove task by induction gives its k, one by PDR has no depth
print(f"{'task':<12}{'property':<24}{'kind':<8}{'result':<10}{'step':>5}  {'depth':<11}"
      f"{'engine':<16}")
for task in tasks:
    mode = setting(task, "mode")
    used = engine(task)
    depth = setting(task, "depth")
    if mode == "prove":
        depth = f"k {depth if depth != '?' else 20}" if used.startswith("smtbmc") else "unbounded"
    rows = results(task)
    for name, row in sorted(rows.items()):
        print(f"{task:<12}{name:<24}{row['kind'].lower():<8}{row['status']:<10}"
              f"{row['depth'] or '-':>5}  {depth:<11}{used:<16}")
        bad += row["status"] != "PASS"
    words = read(f"{task}/status").split()
    status = words[0] if words else "NONE"
    lines = read(f"{task}.time").splitlines()
    times = lines[-1].split() if lines else []
    took = "no time"
    if len(times) == 3:
        took = f"wall {float(times[0]):.0f} s, cpu {float(times[1]) + float(times[2]):.0f} s"
    print(f"{task:<12}{'(task)':<24}{mode:<8}{status:<10}{'':>5}  {depth:<11}{used:<16}{took}")
    if status != "PASS" or not rows:
        bad += 1
print()
print(f"{len(tasks)} tasks, {bad} results failed, undecided or missing")
sys.exit(1 if bad else 0)
EOF
rc=$?

echo "run time ${secs} s, load $(cut -d' ' -f1-3 /proc/loadavg), logs in $out"
if ((rc != 0)); then
  for task in "${tasks[@]}"; do
    grep -hE 'DONE|Assert failed|Unreached cover|ERROR' "$out/$task.log" | sed 's/^/  /'
  done
  echo "formal: FAILED"
  exit 1
fi
echo "formal: PASSED"
