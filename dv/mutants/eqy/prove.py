#!/usr/bin/env python3
"""Equivalence proofs of surviving mutants with Yosys EQY."""

import argparse
import csv
import re
import subprocess
from concurrent.futures import ThreadPoolExecutor
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
TABLE = HERE.parent / "table.tsv"

sys.path.insert(0, str(HERE.parent))
from mutants import relocate  # noqa: E402


EDIT = re.compile(r"^#! (gold|gate|both) (.+?) => (.*)$")


def edits(mutant):
    """Copy edits of a proof, as (side, old, new), from its lines starting with #!."""
    found = []
    for config in configs(mutant):
        for line in config.read_text().splitlines():
            match = EDIT.match(line)
            if match and match.groups() not in found:
                found.append(match.groups())
    return found


def edit(text, old, new, where):
    if text.count(old) != 1:
        sys.exit(f"{where}: the copy edit '{old}' matches {text.count(old)} times, not once")
    return text.replace(old, new)


def mutate(row, work):
    """Writes the mutated copy for the gate side and, where the proof edits it, a gold copy.

    A proof may declare an array one element larger on both sides, or on the gate side
    alone, so that a write past its end lands in an element that no logic reads.
    """
    if relocate([row]):
        sys.exit(f"{row['id']}: the line of {row['file']} is gone or not unique")
    original = (ROOT / row["file"]).read_text()
    lines = original.splitlines(keepends=True)
    index = int(row["line"]) - 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    gate, gold = "".join(lines), original
    for side, old, new in edits(row["id"]):
        if side in ("gate", "both"):
            gate = edit(gate, old, new, f"{row['id']} gate")
        if side in ("gold", "both"):
            gold = edit(gold, old, new, f"{row['id']} gold")
    work.mkdir(parents=True, exist_ok=True)
    (work / Path(row["file"]).name).write_text(gate)
    (work / "gold").mkdir(exist_ok=True)
    (work / "gold" / Path(row["file"]).name).write_text(gold)


def prove(mutant, config):
    out = ROOT / "build" / "mutants" / "eqy" / mutant / config.stem
    out.mkdir(parents=True, exist_ok=True)
    try:
        proc = subprocess.run(["eqy", "-f", "-j", "1", "-d", str(out / "eqy"), str(config)],
                              cwd=ROOT, capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    (out / "eqy.log").write_text(proc.stdout + proc.stderr)
    marks = [m for m in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR") if (out / "eqy" / m).exists()]
    if not marks or (marks[0] == "PASS" and proc.returncode != 0):
        return "ERROR"
    return marks[0]


def configs(mutant):
    return sorted(HERE.glob(f"{mutant}.eqy")) + sorted(HERE.glob(f"{mutant}_*.eqy"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--jobs", type=int, default=2, help="proofs run side by side")
    args = parser.parse_args()

    with open(TABLE) as handle:
        rows = {r["id"]: r for r in csv.DictReader(handle, delimiter="\t")}
    ids = args.ids or sorted({p.stem.split("_")[0] for p in HERE.glob("*.eqy")})

    # A mutant with several configurations (one per parameter set) is proved if all pass.
    for mutant in ids:
        mutate(rows[mutant], ROOT / "build" / "mutants" / "eqy" / mutant)
    runs = [(m, c) for m in ids for c in configs(m)]
    with ThreadPoolExecutor(args.jobs) as pool:
        verdicts = dict(zip(runs, pool.map(lambda run: prove(*run), runs)))
    failed = 0
    for mutant in ids:
        own = [v for (m, _), v in verdicts.items() if m == mutant]
        proved = bool(own) and all(v == "PASS" for v in own)
        failed += not proved
        shown = "PROVED" if proved else next((v for v in own if v != "PASS"), "NO CONFIG")
        print(f"{mutant}  {shown:8} {ROOT / 'build' / 'mutants' / 'eqy' / mutant}")
    print(f"{len(ids) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
