#!/usr/bin/env python3
# ============================================================================
# flow_report.py : one line of figures for a block layout run
# ============================================================================

import json
import math
import re
import sys
from pathlib import Path


def read(path):
    try:
        return Path(path).read_text()
    except OSError:
        return ""


def metrics(path):
    try:
        return json.loads(Path(path).read_text())
    except (OSError, ValueError):
        return {}


def number(text):
    try:
        value = float(text)
    except ValueError:
        return None
    return value if math.isfinite(value) else None


# A slack printed as -0.0 is a miss rounded to zero, so the sign decides.
def negative(value):
    return value < 0 or math.copysign(1.0, value) < 0


def main():
    run_dir = Path(sys.argv[1])
    unit = sys.argv[2]
    logs = run_dir / "logs" / "asap7" / unit / "base"
    figures = {"unit": unit}

    # Synthesis estimate
    found = re.search(r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+);"
                      r".*?(met|missed) (?:with|by) (-?\d+) ps",
                      read(run_dir / "syn" / "synth.log"))
    if found:
        slack = int(found.group(5))
        figures["synth_cells"] = int(found.group(1))
        figures["synth_area_um2"] = float(found.group(3))
        figures["synth_slack_ps"] = slack if found.group(4) == "met" else -abs(slack)

    # Layout
    final = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    figures["layout_cells"] = final.get("finish__design__instance__count__stdcell")
    figures["layout_area_um2"] = final.get("finish__design__instance__area")
    figures["die_area_um2"] = final.get("finish__design__die__area")
    figures["drc"] = route.get("detailedroute__route__drc_errors")
    figures["drc_uncounted"] = route.get("detailedroute__route__drc_errors_not_counted")

    corners = read(run_dir / "corner_report.log")
    for corner, setup, hold in re.findall(r"^corner (\w+) setup (\S+) hold (\S+)$", corners, re.M):
        figures[f"setup_{corner}_ps"] = number(setup)
        figures[f"hold_{corner}_ps"] = number(hold)
    warnings = re.search(r"^constraint warnings (\d+)$", corners, re.M)
    figures["constraint_warnings"] = int(warnings.group(1)) if warnings else None

    # Reset recovery and removal; a corner that has none leaves a gap, which
    # only a block without asynchronous register pins may have
    reset_pins = re.search(r"^reset pins (\d+)$", corners, re.M)
    figures["reset_pins"] = int(reset_pins.group(1)) if reset_pins else None
    for corner, recovery, removal in re.findall(r"^corner (\w+) recovery (\S+) removal (\S+)$",
                                                corners, re.M):
        figures[f"recovery_{corner}_ps"] = number(recovery)
        figures[f"removal_{corner}_ps"] = number(removal)
    open_nets = re.search(r"^open nets (\d+)$", corners, re.M)
    joined = re.search(r"^routed (\d+)$", corners, re.M)
    figures["routed"] = (bool(open_nets) and int(open_nets.group(1)) == 0
                         and bool(joined) and joined.group(1) == "1")
    final_drc = re.search(r"^final drc (\d+)$", corners, re.M)
    figures["final_drc"] = int(final_drc.group(1)) if final_drc else None

    # Equivalence: only exit 0 passes
    exit_code = read(run_dir / "eq" / "exit_code").strip()
    figures["eqcheck"] = {"0": "pass", "": "not run"}.get(exit_code, f"fail (exit {exit_code})")

    # Sources of the run
    figures["commit"] = read(run_dir / "commit").strip() or "unknown"
    status = run_dir / "source_status"
    figures["sources_clean"] = status.exists() and read(status).strip() == ""

    times = read(run_dir / "times").split()
    if len(times) >= 2:
        figures["run_time_s"] = int(times[-1]) - int(times[0])

    # Sign-off: all nets routed, no router or final rule violation, every
    # port and endpoint constrained, no negative slack, reset recovery and
    # removal timed at both corners, equivalence proved. A missing figure is
    # None, which fails.
    slacks = [value for key, value in figures.items() if key.startswith(("setup_", "hold_"))]
    resets = [value for key, value in figures.items() if key.startswith(("recovery_", "removal_"))]
    if figures["reset_pins"] == 0:
        resets_timed = len(resets) == 4 and all(value is None for value in resets)
        resets = [0.0]
    else:
        resets_timed = (figures["reset_pins"] is not None and len(resets) == 4
                        and None not in resets)
    figures["signed_off"] = (figures["routed"] and figures["drc"] == 0
                             and figures["drc_uncounted"] == 0 and figures["final_drc"] == 0
                             and figures["constraint_warnings"] == 0
                             and len(slacks) == 4 and None not in slacks
                             and not any(negative(value) for value in slacks)
                             and resets_timed and not any(negative(value) for value in resets)
                             and figures["eqcheck"] == "pass")

    (run_dir / "summary.json").write_text(json.dumps(figures, indent=1) + "\n")
    print(" ".join(f"{key}={value}" for key, value in figures.items()))
    return 0 if figures["signed_off"] else 1


# ============================================================================
# Release table
# ============================================================================

COLUMNS = [("Unit", "unit"), ("Cells", "layout_cells"), ("Setup WC", "setup_WC_ps"),
           ("Hold WC", "hold_WC_ps"), ("Setup BC", "setup_BC_ps"), ("Hold BC", "hold_BC_ps"),
           ("Rec WC", "recovery_WC_ps"), ("Rem WC", "removal_WC_ps"),
           ("Rec BC", "recovery_BC_ps"), ("Rem BC", "removal_BC_ps"), ("DRC", "drc"),
           ("Routed", "routed"), ("Equivalence", "eqcheck"), ("Time (s)", "run_time_s"),
           ("Commit", "commit"), ("Signed off", "signed_off")]


def cell(value):
    if value is None:
        return "-"
    if isinstance(value, float):
        return f"{value:.1f}"
    return str(value)


def table(pnr_dir, units):
    """One row for each run of the release; every run must sign off on one clean commit."""
    rows = []
    faults = []
    commits = set()
    signed = 0
    for unit in units:
        summary = metrics(pnr_dir / unit / "summary.json")
        if not summary:
            faults.append(f"{unit}: no summary, the run did not finish")
            summary = {"unit": unit, "signed_off": False}
        else:
            if not summary.get("signed_off"):
                faults.append(f"{unit}: not signed off")
            else:
                signed += 1
            if summary.get("commit", "unknown") == "unknown":
                faults.append(f"{unit}: commit not recorded")
            else:
                commits.add(summary["commit"][:7])
            if summary.get("sources_clean") is not True:
                faults.append(f"{unit}: sources had uncommitted changes or were not checked")
        summary["commit"] = str(summary.get("commit", "unknown"))[:7]
        rows.append([cell(summary.get(key)) for _, key in COLUMNS])

    if not units:
        faults.append("no runs named")

    if len(commits) > 1:
        faults.append("runs started on different commits: " + " ".join(sorted(commits)))

    widths = [max([len(title)] + [len(row[i]) for row in rows]) for i, (title, _) in enumerate(COLUMNS)]
    lines = ["  ".join(title.ljust(width) for (title, _), width in zip(COLUMNS, widths))]
    lines += ["  ".join(value.ljust(width) for value, width in zip(row, widths)) for row in rows]
    lines.append(f"{signed} of {len(units)} runs signed off")
    lines += faults
    text = "\n".join(lines) + "\n"
    (pnr_dir / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if faults else 0


if __name__ == "__main__":
    if len(sys.argv) > 2 and sys.argv[1] == "--table":
        sys.exit(table(Path(sys.argv[2]), sys.argv[3:]))
    sys.exit(main())
