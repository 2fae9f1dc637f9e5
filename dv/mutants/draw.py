#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and pick each one's fault
# =============================================================================
"""Draw RTL lines with shuf and apply the first operator that fits.

Rows already in the table are kept; a new draw only adds rows. Half of the
rows come from control lines (conditions, state updates), half from the
rest. The table lists deliberate test bugs, never product options.
"""

import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
SEED_FILE = Path(__file__).with_name("draw_seed.txt")

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", ">="),     # skips nonblocking assignment below
    (r">=", "<="),
    (r"(?<![<>=!])<(?![<=])", ">"),
    (r"(?<![<>=!-])>(?![>=])", "<"),
    (r"\+ 1'b1", "- 1'b1"),
    (r"\+ 1", "- 1"),
    (r"- 1", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\|(?![|=])", "&"),
    (r"&(?![&=])", "|"),
]

CONTROL = re.compile(r"\b(if|case|else if)\b|_state|state_|_d\s*=|valid|ready|_q\s*<=")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|input|output|logic\s|end\b|begin\b|\)|\()|VD_ASSERT|VD_COVER|assert|\$")


def candidate_lines(units):
    lines = []
    for unit in units:
        for path in sorted(ROOT.glob(f"rtl/{unit}*.sv")):
            depth = 0
            for number, text in enumerate(path.read_text().splitlines(), 1):
                # Lines of an assertion macro call are checks, not logic
                if depth > 0 or re.search(r"`VD_(ASSERT|COVER)", text):
                    call = text[text.find("`VD_"):] if depth == 0 else text
                    depth += call.count("(") - call.count(")")
                    depth = max(depth, 0)
                    continue
                if not text.strip() or SKIP.search(text):
                    continue
                if mutate(text) not in (None, text):
                    lines.append((path.relative_to(ROOT).as_posix(), number, text))
    return lines


NONBLOCKING = re.compile(r"^(\s*[\w.\[\]:+\-' ]+?<=\s*)(.*)$")


def mutate(text):
    match = NONBLOCKING.match(text)
    if match and not re.match(r"\s*(if|else|assign)\b", text):
        head, tail = match.group(1), match.group(2)
    else:
        head, tail = "", text
    for pattern, repl in OPERATORS:
        new_tail, count = re.subn(pattern, repl, tail, count=1)
        if count:
            return head + new_tail
    return None


def shuf(items, count, seed):
    data = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    Path("/tmp/vd_shuf_source").write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/vd_shuf_source"],
                            input=data, capture_output=True, text=True, check=True)
    return [items[int(x)] for x in result.stdout.split()]


def relocate():
    """Follow rows whose line moved; drop rows whose line is gone."""
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    kept = []
    for row in rows:
        path = ROOT / row["file"]
        lines = [text.strip() for text in path.read_text().splitlines()] if path.exists() else []
        number = int(row["line"])
        if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
            kept.append(row)
            continue
        hits = [i + 1 for i, text in enumerate(lines) if text == row["old"]]
        if len(hits) == 1:
            print(f"{row['id']}: line {number} moved to {hits[0]}")
            row["line"] = str(hits[0])
            kept.append(row)
        elif hits:
            nearest = min(hits, key=lambda hit: abs(hit - number))
            print(f"{row['id']}: line {number} moved to {nearest} (nearest of {len(hits)})")
            row["line"] = str(nearest)
            kept.append(row)
        else:
            print(f"{row['id']}: line gone from {row['file']}, row leaves the table")
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "file", "line", "old", "new", "test"],
                                delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(kept)


def main():
    if sys.argv[1:] == ["--relocate"]:
        relocate()
        return
    if len(sys.argv) < 3:
        sys.exit("usage: draw.py COUNT UNIT:TEST [UNIT:TEST ...] | draw.py --relocate")
    count = int(sys.argv[1])
    unit_tests = dict(arg.split(":") for arg in sys.argv[2:])
    seed = SEED_FILE.read_text().strip()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}

    pool = [item for item in candidate_lines(unit_tests) if (item[0], str(item[1])) not in taken]
    control = [item for item in pool if CONTROL.search(item[2])]
    other = [item for item in pool if not CONTROL.search(item[2])]
    drawn = shuf(control, count - count // 2, seed + "c") + shuf(other, count // 2, seed + "o")

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for path, number, text in drawn:
        new = mutate(text)
        if new is None or new == text:
            continue
        unit = Path(path).stem
        test = next(t for u, t in unit_tests.items() if unit.startswith(u))
        rows.append({"id": f"M{next_id:02d}", "file": path, "line": str(number),
                     "old": text.strip(), "new": new.strip(), "test": test})
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "file", "line", "old", "new", "test"],
                                delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE.name}")


if __name__ == "__main__":
    main()
