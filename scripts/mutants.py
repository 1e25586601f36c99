#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv and run them."""

import argparse
import concurrent.futures
import os
import csv
import pathlib
import re
import shutil
import subprocess
import sys

from bounded import bounded
from known_list import failure_lines

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
UNITS = ROOT / "dv" / "mutants" / "units.tsv"
BUILD = ROOT / "build" / "mutants"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "note"]

# Fixed operator list, tried in this order on a drawn line
CONTROL_OPS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    ("<=", "<"), (">=", ">"), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
]
DATA_OPS = [
    (" + ", " - "), (" - ", " + "), (">>>", ">>"), (" ^ ", " | "),
    (" & ", " | "), ("+ 1", "+ 2"), ("- 1", "- 2"),
]
CONTROL_HINT = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||valid|ready|start|first|last|state|count|\ben\b")
SKIP = re.compile(r"^\s*(//|$|module\b|endmodule|import\b|input\b|output\b|localparam\b|parameter\b|"
                  r"typedef\b|logic\b|end\b|begin\b|always|else\s*begin|\)|\(|assert|`)")


def load(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def save(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def units():
    return {row["unit"]: row for row in load(UNITS)}


def operator_for(text, kind):
    ops = CONTROL_OPS if kind == "control" else DATA_OPS
    for old, new in ops:
        # Leave '<=' of a nonblocking assignment alone
        if old == "<=" and re.search(r"^\s*[\w\[\]\.:+ ]+<=", text):
            continue
        if old in text:
            return old, new
    return None


def candidates(files, kind):
    out = []
    for name in files:
        for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
            if SKIP.match(text):
                continue
            is_control = bool(CONTROL_HINT.search(text))
            if (kind == "control") != is_control:
                continue
            if operator_for(text, kind):
                out.append(f"{name}:{number}")
    return out


def shuf(items, count, seed):
    # The draw uses shuf with a fixed random source, so a draw can be repeated
    source = BUILD / f"shuf.{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 131 + i * 17) % 256 for i in range(1 << 16)))
    proc = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                          input="\n".join(items) + "\n", text=True, stdout=subprocess.PIPE,
                          check=True)
    return [line for line in proc.stdout.splitlines() if line]


def draw(unit_name, more_kind=None):
    unit = units()[unit_name]
    rows = load(TABLE)
    drawn = [row for row in rows if row["unit"] == unit_name]
    if drawn and not more_kind:
        print(f"{unit_name}: already drawn")
        return 0
    files = unit["files"].split()
    share = int(unit["share"])
    plan = (("control", (share + 1) // 2), ("data", share // 2))
    if more_kind:
        # A replacement row for one whose line has gone, drawn with a new seed
        plan = ((more_kind, 1),)
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    taken = {(row["file"], row["line"]) for row in rows}
    for kind, count in plan:
        pool = [c for c in candidates(files, kind) if tuple(c.split(":")) not in taken]
        seed = int(unit["seed"]) + (kind == "data") + 100 * len(drawn) * bool(more_kind)
        for pick in shuf(pool, count, seed):
            name, number = pick.split(":")
            text = (ROOT / name).read_text().splitlines()[int(number) - 1]
            old, new = operator_for(text, kind)
            mutated = text.replace(old, new, 1)
            rows.append({"id": f"M{next_id:02d}", "unit": unit_name, "kind": kind, "file": name,
                         "line": number, "old": text.strip(), "new": mutated.strip(),
                         "test": unit["test"], "note": ""})
            next_id += 1
    save(rows)
    print(f"{unit_name}: drawn")
    return 0


def make(target, **variables):
    """Output and exit code of a make target, or -1 after a time-out, which
    stops the simulator under make as well."""
    args = ["make", "-s", "--no-print-directory", target] + [f"{k}={v}" for k, v in variables.items()]
    return bounded(args, 1800)


def expand(listing):
    """Source files of a file list, nested lists flattened."""
    out = []
    for line in listing.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            out += expand(ROOT / line[3:].strip())
        else:
            out.append(line)
    return out


def run_one(row):
    work = BUILD / row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line moved by later edits is found again by its text, once
        places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return "line gone"
        index = places[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    sources = expand(ROOT / "dv" / "tests" / row["test"] / "files.f")
    if row["file"] not in sources:
        return "not in the test's file list"
    prefix = f"{work.relative_to(ROOT)}/"
    files = work / "files.f"
    files.write_text("".join(prefix + s + "\n" if s.startswith("rtl/") else s + "\n" for s in sources))
    variables = {"TEST": row["test"], "SEED": 1, "SIM_FILES": files.relative_to(ROOT)}
    out, code = make("sim-elab", **variables)
    (work / "elab.log").write_text(out)
    if code == -1:
        return "elab time-out"
    if code != 0:
        return "does not build"
    out, code = make("sim-one", **variables)
    (work / "sim.log").write_text(out)
    if code == -1:
        return "survived (wall-clock time-out)"
    # A run that stops without a failure line, as on a crash or a lack of
    # memory, has not shown that its test catches the fault.
    if code != 0 or "TEST PASSED" not in out:
        return "killed" if failure_lines(out) or "TEST FAILED" in out else "no verdict"
    return "survived"


def cause(row, outcome):
    """First failure line, or else last line, of the log behind an outcome."""
    log = BUILD / row["id"] / ("sim.log" if outcome == "no verdict" else "elab.log")
    if not log.exists():
        return outcome
    text = log.read_text(errors="replace")
    lines = failure_lines(text) or [line.strip() for line in text.splitlines() if line.strip()]
    return f"{outcome}: {(lines or ['empty log'])[0][:160]}"


def run(selected, jobs):
    rows = load(TABLE)
    unit_rows = units()
    enabled = {name for name, unit in unit_rows.items() if unit["enabled"] == "yes"}
    # A unit marked neither yes nor no, or a row of no unit, would leave its
    # mutants out without a word
    unclear = [f"unit {name} enabled '{unit['enabled']}'" for name, unit in unit_rows.items()
               if unit["enabled"] not in ("yes", "no")]
    unclear += [f"{row['id']} of no unit" for row in rows if row["unit"] not in unit_rows]
    chosen = [row for row in rows
              if row["unit"] in enabled and (not selected or row["id"] in selected)]
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome in zip(chosen, pool.map(run_one, chosen)):
            results.append((row, outcome))
            print(f"{row['id']}  {row['unit']:12s} {outcome:14s} {row['file']}:{row['line']}",
                  flush=True)
    # An equivalent mutant's proof is run by the formal target, so its note
    # must name a proof that is there
    proved = [r for r, o in results if o.startswith("survived") and r["note"].startswith("equivalent:")
              and any((ROOT / name).exists()
                      for name in re.findall(r"formal/[\w.-]+\.(?:eqy|sby)\b", r["note"]))]
    waived = [r for r, o in results if o.startswith("survived") and r["note"].startswith("waived:")]
    survivors = [r for r, o in results
                 if o.startswith("survived") and r not in waived and r not in proved]
    broken = [(r, o) for r, o in results if o in ("does not build", "elab time-out", "line gone",
                                                  "not in the test's file list", "no verdict")]
    killed = sum(1 for _, o in results if o == "killed")
    if survivors:
        print("survived: " + " ".join(r["id"] for r in survivors))
    if broken:
        print("not applicable: " + ", ".join(f"{r['id']} ({cause(r, o)})" for r, o in broken))
    if unclear:
        print(f"{UNITS.relative_to(ROOT)}: " + ", ".join(unclear))
    print(f"mutants: {killed} killed, {len(survivors)} survived, {len(proved)} proved equivalent, "
          f"{len(waived)} waived, "
          f"{len(broken)} not applicable, {len(rows) - len(results)} not run (not selected or unit not enabled)")
    if len(waived) > 2:
        print("more than two waivers")
        return 1
    return 1 if survivors or broken or unclear or not results else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("--more", choices=["control", "data"])
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.cmd == "draw":
        return draw(args.unit, args.more)
    return run(set(args.ids), args.jobs)


if __name__ == "__main__":
    sys.exit(main())
