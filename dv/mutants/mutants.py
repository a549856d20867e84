#!/usr/bin/env python3
"""One-line RTL mutants: draw rows into table.tsv, or run them against their tests."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.tsv"
UNITS = Path(__file__).resolve().parent / "units.tsv"
EQY = Path(__file__).resolve().parent / "eqy"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order on the drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"!(?=[a-z_(])", ""),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
]
CONTROL = re.compile(r"\b(if|case|state|valid|ready|last|first|busy|done|full|empty|count|ptr)\w*")


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def unit_tests():
    rows = {}
    for line in UNITS.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            pattern, test = line.split()
            rows[pattern] = test
    return rows


def candidates(files):
    lines = []
    for path in files:
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            code = text.split("//")[0]
            if "assert" in code or "LBF_" in code or code.strip().startswith(("`", "import", "localparam", "parameter")):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    mutated = re.sub(pattern, replacement, code, count=1)
                    if "<=" in pattern + replacement and "<=" in code and "if" not in code:
                        continue
                    kind = "control" if CONTROL.search(code) else "data"
                    lines.append((path, number, kind, text, mutated + text[len(code):]))
                    break
    return lines


def draw(count, seed, kind=None):
    tests = unit_tests()
    files = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("lbf_*.sv")
                   if any(re.fullmatch(pat, p.name) for pat in tests))
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates(files) if (c[0], str(c[1])) not in taken]
    listing = "\n".join(f"{i}" for i in range(len(pool)))
    source = f"/tmp/lbf_mutant_seed_{seed}"
    Path(source).write_bytes((str(seed) * 4096).encode())
    order = subprocess.run(["shuf", f"--random-source={source}"], input=listing, text=True,
                           capture_output=True, check=True).stdout.split()
    picked = {"control": [], "data": []}
    quota = {"control": count // 2, "data": count - count // 2} if kind is None else {kind: count}
    for index in order:
        path, number, line_kind, old, new = pool[int(index)]
        if len(picked[line_kind]) < quota.get(line_kind, 0):
            picked[line_kind].append((path, number, line_kind, old, new))
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for path, number, kind, old, new in picked["control"] + picked["data"]:
        test = next(t for pat, t in tests.items() if re.fullmatch(pat, Path(path).name))
        rows.append(dict(id=f"M{next_id:02d}", file=path, line=str(number), kind=kind,
                         old=old.strip(), new=new.strip(), test=test))
        next_id += 1
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def run_one(row):
    work = ROOT / "build" / "mutants" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "Makefile"):
        src = ROOT / item
        (shutil.copytree if src.is_dir() else shutil.copy)(src, work / item)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row["id"], "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    lint = subprocess.run(["slang", "-q", "-f", "rtl/lbf.f", "--top", "lbf_top", "-G", "NUM_CHANNELS=16"],
                          cwd=work, capture_output=True, text=True)
    if lint.returncode != 0:
        return row["id"], "does not build"
    proc = subprocess.run([sys.executable, "dv/run.py", "--jobs", "1", row["test"]], cwd=work,
                          capture_output=True, text=True)
    log = proc.stdout
    if "build failed" in log:
        return row["id"], "does not build"
    return row["id"], "killed" if proc.returncode != 0 else "SURVIVED"


def run(ids, jobs):
    rows = [r for r in read_table() if not ids or r["id"] in ids]
    if not rows:
        sys.exit("mutant table is empty")
    with ThreadPoolExecutor(jobs) as pool:
        results = list(pool.map(run_one, rows))

    # A survivor with an equivalence proof in eqy/ counts only if the proof passes.
    provable = [m for (m, v) in results if v == "SURVIVED" and (EQY / f"{m}.eqy").exists()]
    if provable:
        proof = subprocess.run([sys.executable, str(EQY / "prove.py"), "--jobs", str(jobs), *provable],
                               cwd=ROOT, capture_output=True, text=True)
        print(proof.stdout, end="")
        proved = {line.split()[0] for line in proof.stdout.splitlines() if " PROVED " in f"{line} "}
        results = [(m, "proved equivalent" if m in proved else v) for (m, v) in results]
    killed = survived = equivalent = 0
    for (mutant, verdict), row in zip(results, rows):
        print(f"{mutant}  {verdict:17} {row['test']:28} {row['file']}:{row['line']}")
        killed += verdict == "killed"
        survived += verdict == "SURVIVED"
        equivalent += verdict == "proved equivalent"
    waived = {line.split()[0] for line in (Path(__file__).parent / "waived.txt").read_text().splitlines()
              if line.strip() and not line.startswith("#")}
    unwaived = [m for (m, v) in results if v == "SURVIVED" and m not in waived]
    gone = [m for (m, v) in results if v in ("does not build", "line gone")]
    other = [m for (m, v) in results if v not in ("killed", "SURVIVED", "proved equivalent", "does not build", "line gone")]
    print(f"{killed} killed, {equivalent} proved equivalent, {survived} survived "
          f"({len(unwaived)} not waived), {len(gone)} do not build, {len(other)} not run")
    return 1 if unwaived or other else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", type=int, default=20261220)
    draw_cmd.add_argument("--kind", choices=["control", "data"])
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("ids", nargs="*")
    run_cmd.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed, args.kind)
        return 0
    return run(args.ids, args.jobs)


if __name__ == "__main__":
    sys.exit(main())
