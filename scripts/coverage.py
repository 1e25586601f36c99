#!/usr/bin/env python3
# ============================================================================
# coverage.py : line and branch coverage of the RTL
# ============================================================================
"""Build every test folder with Verilator, run it on its first seed, merge
the coverage and report line and branch coverage of rtl/ per unit."""

import argparse
import collections
import concurrent.futures
import fnmatch
import pathlib
import re
import shutil
import subprocess
import sys
import time

from bounded import bounded
from known_list import KnownList, failure_lines

ROOT = pathlib.Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests"
BUILD = ROOT / "build" / "coverage"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
KNOWN_FAIL = TESTS / "known_fail.list"
# Tests that fail only under the coverage build, and cover points that no
# passing run reaches, each listed there with its reason
KNOWN_COVERAGE = TESTS / "known_fail_coverage.list"
# Full-length runs outside CI, left out here as in make test
LONG_RUNS = TESTS / "long.list"
PASS_MARK = "TEST PASSED"
THRESHOLD = 90.0

# Simulation models of the memory macros are not design RTL.
EXCLUDED_DIRS = ("rtl/common/macros/",)

# The coverage counters make the clocked functions of the top level long
# enough that the compiler spends most of a build on a few of them, so they
# are split. The split leaves the model's behaviour and its counts as they
# were.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--output-split-cfuncs", "2000",
    "-Wno-fatal", "--top-module", "tb", "-o", "Vtb",
]

# ----------------------------------------------------------------------------
# Units, by file name
# ----------------------------------------------------------------------------

UNITS = [
    ("input_cond",    r"amr_input_cond"),
    ("frame_detect",  r"amr_det_|amr_frame_detect"),
    ("delay_line",    r"amr_delay_line|amr_dly_"),
    ("iq_estimator",  r"amr_est_|amr_iq_estimator"),
    ("corrector",     r"amr_corr"),
    ("symbol_align",  r"amr_symbol_align"),
    ("fft",           r"amr_fft"),
    ("channel_est",   r"amr_ch_|amr_channel_est"),
    ("equalizer",     r"amr_eq_|amr_equalizer"),
    ("demapper",      r"amr_dmp_|amr_demapper"),
    ("out_buffer",    r"amr_out_buffer"),
    ("frame_ctrl",    r"amr_ctrl_|amr_frame_ctrl"),
    ("regs",          r"amr_regs"),
    ("top",           r"rtl/top/"),
    ("common",        r"rtl/common/"),
]


def unit_of(path):
    for name, pattern in UNITS:
        if re.search(pattern, path):
            return name
    return "other"


# ----------------------------------------------------------------------------
# Test folders
# ----------------------------------------------------------------------------

def first_seed(test):
    path = TESTS / test / "seeds"
    if path.exists():
        seeds = path.read_text().split()
        if seeds:
            return int(seeds[0])
    return 1


def list_sources(file_list, seen=None):
    """Expand a file list, nested lists included, into its source paths."""
    seen = seen if seen is not None else set()
    sources = []
    for raw in (ROOT / file_list).read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line or line.startswith("+"):
            continue
        words = line.split()
        if words[0] == "-f" and len(words) > 1 and words[1] not in seen:
            seen.add(words[1])
            sources += list_sources(words[1], seen)
        elif not words[0].startswith("-"):
            sources.append(words[0])
    return sources


def has_rtl(test):
    return any(s.startswith("rtl/") for s in list_sources(f"dv/tests/{test}/files.f"))


# ----------------------------------------------------------------------------
# Shared top-level build
# ----------------------------------------------------------------------------

# Top-level tests differ only in their test.sv, which holds amr_test_pkg. They
# are built once, with each package renamed and the test chosen by +TEST,
# because one build of the whole design takes most of the target's time.
TB_FILE = "dv/tb/tb.sv"
TB_CALL = "amr_test_pkg::amr_test::run(env);"


def own_test_file(test):
    return f"dv/tests/{test}/test.sv"


def include_lines(test):
    path = TESTS / test / "files.f"
    return [line.strip() for line in path.read_text().splitlines()
            if line.strip().startswith("+incdir+")]


def shared_lines(test):
    """The test's file list with its own test file as TEST and without its
    include folders, which a shared build takes from all its tests: they
    only widen the search for the files that a test includes."""
    path = TESTS / test / "files.f"
    lines = [line.strip() for line in path.read_text().splitlines() if line.strip()]
    if own_test_file(test) not in lines or TB_FILE not in lines:
        return None
    return tuple(line if line != own_test_file(test) else "TEST" for line in lines
                 if not line.startswith("+incdir+"))


def group_tests(tests):
    """Groups of tests that can share one build, largest first, and the rest."""
    groups = collections.defaultdict(list)
    for test in tests:
        key = shared_lines(test)
        if key and TB_CALL in (ROOT / TB_FILE).read_text():
            groups[key].append(test)
    # A file name found in two include folders of a group could be read from
    # another folder than its test's: such a group is split by its tests'
    # own include folders.
    for key, group in list(groups.items()):
        folders = {line for test in group for line in include_lines(test)}
        names = [p.name for line in folders for p in (ROOT / line[len("+incdir+"):]).glob("*")]
        if len(names) != len(set(names)):
            del groups[key]
            for test in group:
                groups[key + tuple(include_lines(test))].append(test)
    shared = sorted((sorted(g) for g in groups.values() if len(g) >= 2), key=len, reverse=True)
    grouped = {t for g in shared for t in g}
    return shared, [t for t in tests if t not in grouped]


def write_shared_sources(tests, folder):
    source = folder / "src"
    source.mkdir(parents=True)
    packages = []
    for test in tests:
        text = (ROOT / own_test_file(test)).read_text()
        path = source / f"{test}_test.sv"
        path.write_text(re.sub(r"\bamr_test_pkg\b", f"amr_test_{test}_pkg", text))
        packages.append(str(path))

    calls = ["    string test_name;",
             '    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");',
             "    case (test_name)"]
    calls += [f'      "{test}": amr_test_{test}_pkg::amr_test::run(env);' for test in tests]
    calls += ['      default: $fatal(1, "unknown test %s", test_name);', "    endcase"]
    tb_text = (ROOT / TB_FILE).read_text()
    lines = tb_text.splitlines()
    index = next(i for i, line in enumerate(lines) if TB_CALL in line)
    # The call follows the block's declarations, so test_name can be declared
    # in its place.
    body = lines[:index] + calls + lines[index + 1:]
    tb_path = source / "tb.sv"
    tb_path.write_text("\n".join(body) + "\n")

    # Include folders of all the tests, in their first order, ahead of the
    # sources
    listing = []
    for test in tests:
        listing += [line for line in include_lines(test) if line not in listing]
    for line in shared_lines(tests[0]):
        if line == "TEST":
            listing += packages
        elif line == TB_FILE:
            listing.append(str(tb_path))
        else:
            listing.append(line)
    (folder / "files.f").write_text("\n".join(listing) + "\n")
    return folder / "files.f"


# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------

def build(name, file_list, build_jobs, timeout):
    """Verilate and compile one file list into build/coverage/NAME/obj."""
    folder = BUILD / name
    log = folder / "build.log"
    start = time.time()
    command = ["verilator", *VERILATOR_FLAGS, "--build-jobs", str(build_jobs),
               "--Mdir", str(folder / "obj"), "-f", str(file_list)]
    out, code = bounded(command, timeout, "build time-out")
    built = code == 0
    log.write_text(out)
    warnings = sum(1 for line in log.read_text().splitlines() if line.startswith("%Warning"))
    return built, time.time() - start, warnings


def build_cause(name):
    """The first error line of a failed build's log, or its last line: a
    compiler killed for want of memory or a time-out shows there."""
    lines = [line.strip() for line in (BUILD / name / "build.log").read_text(
        errors="replace").splitlines() if line.strip()]
    errors = [line for line in lines if re.search(r"%Error|error:|Killed|time-out|Error \d", line)]
    return f"{name}/build.log: " + ((errors or lines or ["empty"])[0])[:200]


def run(test, binary, seed, timeout, extra=()):
    folder = BUILD / test
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    data.unlink(missing_ok=True)
    (folder / "failed.dat").unlink(missing_ok=True)
    # Random initial state from the seed, as the simulator does for the dut.
    # The run goes on after an error, as in the simulator, so that a failing
    # test still writes its data for diagnosis.
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               "+verilator+error+limit+1000", f"+verilator+coverage+file+{data}", *extra]
    start = time.time()
    out, code = bounded(command, timeout)
    (folder / "run.log").write_text(out)
    errors = re.search(r"^(\[\d+\] )?%(Error|Fatal)", out, re.MULTILINE)
    ok = code == 0 and PASS_MARK in out and not errors and data.exists()
    if not ok and data.exists():
        data.rename(folder / "failed.dat")
    return ok, time.time() - start, "" if ok else run_cause(out, code, data)


def run_cause(out, code, data):
    """The first failure line of a failed run, or what else it lacked."""
    lines = failure_lines(out)
    if lines:
        return lines[0][:200]
    if code != 0:
        return f"exit code {code} without a failure line"
    if PASS_MARK not in out:
        return f"no {PASS_MARK} line"
    return "no coverage data written"


def own_build(test, seed, build_jobs, timeout):
    folder = BUILD / test
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    built, build_time, warnings = build(test, f"dv/tests/{test}/files.f", build_jobs, timeout)
    if not built:
        return [(test, "BUILD", build_time, 0.0, warnings, build_cause(test))]
    ok, run_time, cause = run(test, folder / "obj" / "Vtb", seed, timeout)
    return [(test, "PASS" if ok else "FAIL", build_time, run_time, warnings, cause)]


def shared_build(name, tests, build_jobs, run_pool, timeout):
    folder = BUILD / name
    shutil.rmtree(folder, ignore_errors=True)
    for test in tests:
        shutil.rmtree(BUILD / test, ignore_errors=True)
    folder.mkdir(parents=True)
    file_list = write_shared_sources(tests, folder)
    built, build_time, warnings = build(name, file_list, build_jobs, timeout)
    if not built:
        cause = build_cause(name)
        return [(test, "BUILD", build_time, 0.0, warnings, cause) for test in tests]
    futures = {test: run_pool.submit(run, test, folder / "obj" / "Vtb", first_seed(test), timeout,
                                     [f"+TEST={test}"]) for test in tests}
    results = []
    for test in tests:
        ok, run_time, cause = futures[test].result()
        results.append((test, "PASS" if ok else "FAIL", build_time, run_time, warnings, cause))
    return results


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------

def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if part:
            name, value = part.split("\x02", 1) if "\x02" in part else (part[0], part[1:])
            fields[name] = value
    return fields


def read_points(path):
    """Coverage points of a .dat file as (fields, count), and the lines that
    are neither a point nor a comment."""
    points, unread = [], []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if match:
            points.append((parse_key(match.group(1)), int(match.group(2))))
        elif line.strip() and not line.startswith("#"):
            unread.append(line)
    return points, unread


def expand_lines(spec, fallback):
    lines = set()
    for part in (spec or "").split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines or {fallback}


def relative(path):
    path = path.replace("\\", "/")
    root = str(ROOT) + "/"
    return path[len(root):] if path.startswith(root) else path


def in_scope(path):
    return path.startswith("rtl/") and not path.startswith(EXCLUDED_DIRS)


# ----------------------------------------------------------------------------
# Waivers: file pattern, line, range or "return", reason
# ----------------------------------------------------------------------------

# A point whose first statement is a return, as in "if (x) return y;", a case
# item "A: return y;" or an if-begin block that opens with a return, is
# matched by the line field "return".
RETURN_POINT = re.compile(r"(\)|:|\belse)\s*return\b")


WAIVER_LINE = re.compile(r'^(\S+)\s+(\d+(?:-\d+)?)\s+"([^"]+)"\s+(\S.*)$')
WAIVER_RETURN = re.compile(r"^(\S+)\s+return\s+(\S.*)$")


def load_waivers():
    """A line or range waiver quotes the text of its first line, which must
    still stand there, so that a waiver left behind by an edit fails."""
    waivers, errors = [], []
    if not WAIVERS.exists():
        return waivers, errors
    for number, raw in enumerate(WAIVERS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{WAIVERS.name}:{number}"
        returns = WAIVER_RETURN.match(line)
        lines = WAIVER_LINE.match(line)
        if returns:
            waivers.append({"file": returns.group(1), "span": "return",
                            "reason": returns.group(2), "used": 0, "return": True})
            continue
        if not lines:
            errors.append(f"{where}: needs file, then return or a line or range with the "
                          "quoted text of its first line, and a reason")
            continue
        path, span, text, reason = lines.groups()
        low, _, high = span.partition("-")
        waiver = {"file": path, "span": span, "reason": reason, "used": 0, "return": False,
                  "low": int(low), "high": int(high or low)}
        if text not in source_line(path, waiver["low"]):
            errors.append(f'{where}: line {low} of {path} does not read "{text}"')
        waivers.append(waiver)
    return waivers, errors


SOURCES = {}


def source_line(path, number):
    if path not in SOURCES:
        try:
            SOURCES[path] = (ROOT / path).read_text().splitlines()
        except OSError:
            SOURCES[path] = []
    lines = SOURCES[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def is_return_point(path, fields):
    # The else of a one-line "if (x) return y;" has no lines of its own and
    # is counted.
    if fields.get("o") not in ("if", "elsif", "else", "case") or not fields.get("S"):
        return False
    line = int(fields.get("l", "0") or 0)
    for number in sorted(expand_lines(fields.get("S"), line) | {line}):
        text = source_line(path, number).split("//", 1)[0].strip()
        if text.startswith("return") or RETURN_POINT.search(text):
            return True
        if not text.endswith("begin"):
            return False
    return False


def waiver_for(waivers, path, lines, fields=None):
    for waiver in waivers:
        if not fnmatch.fnmatch(path, waiver["file"]):
            continue
        if waiver["return"]:
            if fields and is_return_point(path, fields):
                return waiver
        elif any(waiver["low"] <= n <= waiver["high"] for n in lines):
            return waiver
    return None


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def analyse(points, waivers):
    """Fold instance points onto source lines and branches of the RTL."""
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    user_hits = collections.defaultdict(int)
    for fields, count in points:
        path = relative(fields.get("f", ""))
        page = fields.get("page", "")
        line = int(fields.get("l", "0") or 0)
        if page.startswith("v_user") or page.startswith("v_covergroup"):
            name = fields.get("o", "") or f"{path}:{line}"
            user_hits[(path, line, fields.get("h", ""), name)] += count
            continue
        if not in_scope(path):
            continue
        waiver = waiver_for([w for w in waivers if w["return"]], path, [], fields)
        if waiver:
            waiver["used"] += 1
            continue
        if page.startswith("v_branch"):
            key = (path, line, fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] += count
        elif page.startswith("v_line"):
            for number in expand_lines(fields.get("S"), line):
                line_hits[(path, number)] += count

    stats = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = collections.defaultdict(list)
    missed_branches = collections.defaultdict(list)
    for (path, number), count in sorted(line_hits.items()):
        waiver = waiver_for([w for w in waivers if not w["return"]], path, [number])
        if waiver:
            waiver["used"] += 1
            continue
        entry = stats[path]
        entry[1] += 1
        if count:
            entry[0] += 1
        else:
            missed_lines[path].append(number)
    for (path, number, column, kind), count in sorted(branch_hits.items()):
        waiver = waiver_for([w for w in waivers if not w["return"]], path, [number])
        if waiver:
            waiver["used"] += 1
            continue
        entry = stats[path]
        entry[3] += 1
        if count:
            entry[2] += 1
        else:
            missed_branches[path].append(f"{number}:{kind}")
    return stats, missed_lines, missed_branches, user_hits


def ranges(numbers):
    out, start, last = [], None, None
    for number in sorted(set(numbers)):
        if start is None:
            start = last = number
        elif number == last + 1:
            last = number
        else:
            out.append(f"{start}" if start == last else f"{start}-{last}")
            start = last = number
    if start is not None:
        out.append(f"{start}" if start == last else f"{start}-{last}")
    return ",".join(out)


def report(stats, missed_lines, missed_branches, user_hits, waivers, text):
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, entry in stats.items():
        for index in range(4):
            units[unit_of(path)][index] += entry[index]
    total = [sum(e[i] for e in stats.values()) for i in range(4)]

    text.append("")
    text.append(f"{'Unit':16s} {'Lines':>15s} {'%':>6s} {'Branches':>15s} {'%':>6s}")
    for name, _ in UNITS + [("other", "")]:
        if name not in units:
            continue
        e = units[name]
        text.append(f"{name:16s} {e[0]:>7d}/{e[1]:<7d} {percent(e[0], e[1]):6.1f} "
                    f"{e[2]:>7d}/{e[3]:<7d} {percent(e[2], e[3]):6.1f}")
    text.append(f"{'total':16s} {total[0]:>7d}/{total[1]:<7d} {percent(total[0], total[1]):6.1f} "
                f"{total[2]:>7d}/{total[3]:<7d} {percent(total[2], total[3]):6.1f}")

    detail = ["Per file: lines hit/total, branches hit/total, missed lines and branches", ""]
    for path in sorted(stats):
        e = stats[path]
        detail.append(f"{path}  lines {e[0]}/{e[1]}  branches {e[2]}/{e[3]}")
        if missed_lines.get(path):
            detail.append(f"    missed lines    {ranges(missed_lines[path])}")
        if missed_branches.get(path):
            detail.append(f"    missed branches {' '.join(missed_branches[path])}")
    (BUILD / "uncovered.txt").write_text("\n".join(detail) + "\n")

    text.append("")
    text.append(f"Exclusions ({WAIVERS.relative_to(ROOT)}):")
    for waiver in waivers:
        flag = f"  ({waiver['used']} points)" if waiver["used"] else "  (matches no point)"
        text.append(f"  {waiver['file']}:{waiver['span']}  {waiver['reason']}{flag}")
    if not waivers:
        text.append("  none")

    text.append("")
    text.append("Cover points (hits over all tests):")
    names = collections.defaultdict(int)
    # Every cover property of the bound checkers is listed, hit or not, as a
    # checker that no passing test reaches writes no point.
    for checker in sorted((ROOT / "dv" / "checkers").glob("*.sv")):
        source = checker.read_text()
        for match in re.finditer(r"(\w+)\s*:\s*cover\s+property", source):
            line = source.count("\n", 0, match.end(0) - 1) + 1
            names[(relative(str(checker)), line, match.group(1))] += 0
    for (path, line, _, name), count in user_hits.items():
        if path.startswith("dv/checkers/") or path.startswith("rtl/"):
            names[(path, line, name)] += count
    unhit, hit = [], set()
    for (path, line, name), count in sorted(names.items()):
        text.append(f"  {count:>9d}  {name}  ({path}:{line})")
        if count == 0:
            unhit.append(name)
        else:
            hit.add(name)
    return total, unhit, hit - set(unhit)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=1500)
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of the last run")
    parser.add_argument("--with-failed", action="store_true",
                        help="also merge the data of failed runs, for diagnosis only")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    # A long run given with seeds of its own also runs in make test, and so
    # here
    long_runs = set()
    if LONG_RUNS.exists():
        for line in LONG_RUNS.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) == 1:
                long_runs.add(words[0])
    found = sorted(p.parent.name for p in TESTS.glob("*/files.f"))
    tests = args.tests or [t for t in found if t not in long_runs]
    missing = [t for t in tests if t not in found]
    if missing:
        print("unknown tests: " + " ".join(missing))
        return 2
    # The coverage build draws its own stimulus, so a seed of its list names
    # the run of this build on that seed. Of known_fail.list only the lines
    # without seeds apply here, and a pass there is not an error.
    known_coverage = KnownList(KNOWN_COVERAGE)
    known_fail = KnownList(KNOWN_FAIL)
    known_unhit = known_coverage.covers()
    waivers, errors = load_waivers()
    for error in errors + known_coverage.errors + known_fail.errors:
        print(error)
    errors += known_coverage.errors + known_fail.errors

    def listed(test):
        return known_coverage.lists(test, first_seed(test)) or known_fail.whole(test)

    def unexplained(test):
        """Failure lines of a listed run that its listed failure does not
        explain."""
        known = known_coverage if known_coverage.lists(test, first_seed(test)) else known_fail
        log = BUILD / test / "run.log"
        text = log.read_text(errors="replace") if log.exists() else ""
        return known.explains(test, first_seed(test), text)

    failed = {}
    unbuilt = collections.defaultdict(list)
    listed_passed = []
    stale = []
    if not args.report_only:
        BUILD.mkdir(parents=True, exist_ok=True)
        skipped = [t for t in tests if not has_rtl(t)]
        runs = [t for t in tests if t not in skipped]
        for test in skipped:
            print(f"{'SKIP':10s} {test}  (no RTL in its file list)")
        for test in known_coverage.tests():
            if test not in found:
                if not args.tests:
                    stale.append(f"{test} (no such test)")
            elif test in runs:
                for seed in known_coverage.unused_seeds(test, [first_seed(test)]):
                    stale.append(f"{test} seed {seed} (this build runs seed {first_seed(test)})")
            elif test in skipped:
                stale.append(f"{test} (not built here)")

        shared, alone = group_tests(runs)
        # The shared builds split the compile jobs between them, because each
        # compiler of the whole design takes up to 1.9 GB beside the unit
        # builds and runs that start with them.
        shared_jobs = max(1, args.jobs // max(1, len(shared)))
        runs_pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = []
            # The shared top-level builds are the longest, so they start first.
            for index, group in enumerate(shared):
                futures.append(pool.submit(shared_build, f"top_shared_{index}", group, shared_jobs,
                                           runs_pool, args.timeout))
            futures += [pool.submit(own_build, t, first_seed(t), 1, args.timeout) for t in alone]
            for future in concurrent.futures.as_completed(futures):
                for test, status, build_time, run_time, warnings, cause in future.result():
                    note = f"  {cause}" if cause else ""
                    if status != "PASS":
                        # A build failure is never a known one, and a listed
                        # run must fail for its listed reason alone
                        known = status == "FAIL" and listed(test)
                        if known:
                            lines = unexplained(test)
                            if lines:
                                known = False
                                note = f"  not the listed failure: {lines[0]}"
                        tag = "KNOWN-" + status if known else status
                        if not known and status == "BUILD":
                            unbuilt[cause].append(test)
                        elif not known:
                            failed[test] = note.strip()
                    elif known_coverage.lists(test, first_seed(test)):
                        tag = "LISTED-PASS"
                        listed_passed.append(test)
                    else:
                        tag = status
                    print(f"{tag:10s} {test:18s} build {build_time:5.0f} s  run {run_time:6.0f} s  "
                          f"warnings {warnings}{note}", flush=True)
        runs_pool.shutdown()

    verdict = []
    if failed:
        verdict.append(f"{len(failed)} tests failed: {' '.join(sorted(failed))}")
    for test, cause in sorted(failed.items()):
        verdict.append(f"{test} failed: {cause} ({(BUILD / test / 'run.log').relative_to(ROOT)})")
    for cause, tests_of in sorted(unbuilt.items()):
        verdict.append(f"{len(tests_of)} tests did not build: {' '.join(sorted(tests_of))} ({cause})")
    if listed_passed:
        verdict.append(f"{len(listed_passed)} runs listed as known failures passed, take them off "
                       f"{KNOWN_COVERAGE.relative_to(ROOT)}: {' '.join(sorted(listed_passed))}")
    if stale:
        verdict.append(f"{KNOWN_COVERAGE.relative_to(ROOT)} names runs that are not made: "
                       + ", ".join(stale))
    if errors:
        verdict.append("exclusions or list lines without file, line, seeds or reason")

    # Data left by an earlier run of a test outside this one is not merged
    names = ["coverage.dat", "failed.dat"] if args.with_failed else ["coverage.dat"]
    data = sorted(p for name in names for p in BUILD.glob(f"*/{name}") if p.parent.name in tests)
    if not data:
        for line in verdict + ["no coverage data"]:
            print("COVERAGE FAILED: " + line)
        return 1
    merged = BUILD / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    text = [f"Merged {len(data)} runs into {merged.relative_to(ROOT)}"]
    points, unread = read_points(merged)
    stats, missed_lines, missed_branches, user_hits = analyse(points, waivers)
    total, unhit, hit = report(stats, missed_lines, missed_branches, user_hits, waivers, text)
    text.append("")
    text.append(f"Uncovered lines and branches per file: {(BUILD / 'uncovered.txt').relative_to(ROOT)}")
    (BUILD / "report.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))

    line_pct, branch_pct = percent(total[0], total[1]), percent(total[2], total[3])
    if unread:
        verdict.append(f"{len(unread)} lines of {merged.relative_to(ROOT)} not read, "
                       f"the first: {unread[0][:100]}")
    # A merge that holds no point of rtl/ would otherwise read as 100 %
    if not total[1] or not total[3]:
        verdict.append(f"no line or branch of rtl/ in {merged.relative_to(ROOT)}")
    if line_pct < THRESHOLD:
        verdict.append(f"line coverage {line_pct:.1f} % is below {THRESHOLD:.0f} %")
    if branch_pct < THRESHOLD:
        verdict.append(f"branch coverage {branch_pct:.1f} % is below {THRESHOLD:.0f} %")
    listed = [name for name in unhit if name in known_unhit]
    if listed:
        print(f"{len(listed)} cover points not hit, listed as known issues: {' '.join(listed)}")
    unlisted = [name for name in unhit if name not in known_unhit]
    if unlisted:
        verdict.append(f"{len(unlisted)} cover points not hit: {' '.join(unlisted)}")
    reached = sorted(known_unhit & hit)
    if reached:
        verdict.append(f"{len(reached)} cover points listed as not hit were hit, take them off "
                       f"{KNOWN_COVERAGE.relative_to(ROOT)}: {' '.join(reached)}")
    unknown = sorted(known_unhit - hit - set(unhit))
    if unknown:
        verdict.append(f"{KNOWN_COVERAGE.relative_to(ROOT)} names no cover point of the "
                       f"checkers: {' '.join(unknown)}")
    if args.with_failed:
        verdict.append("data of failed runs merged, figures are for diagnosis only")
    print("")
    if verdict:
        for line in verdict:
            print("COVERAGE FAILED: " + line)
        return 1
    print(f"COVERAGE PASSED: lines {line_pct:.1f} %, branches {branch_pct:.1f} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
