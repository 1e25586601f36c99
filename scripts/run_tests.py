#!/usr/bin/env python3
"""Run every test folder under dv/tests on its seeds and print a summary."""

import argparse
import concurrent.futures
import pathlib
import sys

from bounded import bounded
from known_list import KnownList, failure_lines

ROOT = pathlib.Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests"
BUILD = ROOT / "build" / "sim"
PASS_MARK = "TEST PASSED"


def read_long(path):
    """Tests of long.list with the seeds given after each name as ranges
    (1-66), or none where the test's seeds file applies."""
    runs = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                runs[words[0]] = []
                for field in words[1:]:
                    first, _, last = field.partition("-")
                    runs[words[0]] += range(int(first), int(last or first) + 1)
    return runs


def seeds_of(test):
    path = TESTS / test / "seeds"
    if not path.exists():
        return [1]
    return [int(s) for s in path.read_text().split()]


def run_one(test, seed, timeout):
    log = BUILD / f"{test}.{seed}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    out, code = bounded(["make", "-s", "--no-print-directory", "sim-one", f"TEST={test}",
                         f"SEED={seed}"], timeout)
    ok = code == 0 and PASS_MARK in out
    post = TESTS / test / "post.py"
    if ok and post.exists():
        # A post step checks files that the simulation wrote into its folder.
        post_out, code = bounded([sys.executable, str(post), str(BUILD / test)], timeout)
        out += post_out
        ok = code == 0 and PASS_MARK in post_out
    log.write_text(out)
    return test, seed, ok, log


def cause_of(log):
    """The first failure line of a failed run's log, or what else it lacked."""
    text = log.read_text(errors="replace")
    lines = failure_lines(text)
    if lines:
        return lines[0][:200]
    return f"no {PASS_MARK} line" if PASS_MARK not in text else "no failure line"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--long", action="store_true",
                        help="run the tests of long.list, which are left out by default")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    found = sorted(p.parent.name for p in TESTS.glob("*/files.f"))
    # A long run given with seeds of its own also runs in make test, on its
    # seeds file
    long_runs = read_long(TESTS / "long.list")
    if args.tests:
        tests = args.tests
    elif args.long:
        tests = [t for t in found if t in long_runs]
    else:
        tests = [t for t in found if t not in long_runs or long_runs[t]]
    missing = [t for t in tests if t not in found]
    if missing:
        print("unknown tests: " + " ".join(missing))
        return 2
    known = KnownList(TESTS / "known_fail.list")
    for error in known.errors:
        print(error)

    # A listed seed that no run uses, in make test or in make test-long,
    # would keep the list from being checked
    stale = []
    for test in known.tests():
        if test not in found:
            if not args.tests:
                stale.append(f"{test} (no such test)")
            continue
        if test in tests:
            for seed in known.unused_seeds(test, seeds_of(test) + long_runs.get(test, [])):
                stale.append(f"{test} seed {seed} (not among its seeds)")

    jobs = [(t, s) for t in tests
            for s in (args.long and long_runs.get(t)) or seeds_of(t)]
    # An empty seeds file would leave its test out without a word
    unseeded = [t for t in tests if t not in {test for test, _ in jobs}]
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, s, args.timeout) for t, s in jobs]
        for fut in concurrent.futures.as_completed(futures):
            test, seed, ok, log = fut.result()
            listed = known.lists(test, seed)
            note = ""
            if ok:
                tag = "LISTED-PASS" if listed else "PASS"
            elif listed:
                # A listed run must fail for its listed reason and no other
                unexplained = known.explains(test, seed, log.read_text(errors="replace"))
                if unexplained:
                    listed = False
                    note = f"  not the listed failure: {unexplained[0]}"
                tag = "FAIL" if unexplained else "KNOWN-FAIL"
            else:
                tag = "FAIL"
                note = f"  {cause_of(log)}"
            print(f"{tag:11s} {test} seed {seed}  ({log.relative_to(ROOT)}){note}", flush=True)
            results.append((test, seed, ok, listed, note.strip()))

    # A listed run that passes counts as failed, so that the list stays true
    passed = sum(1 for _, _, ok, listed, _ in results if ok and not listed)
    known_failed = sum(1 for _, _, ok, listed, _ in results if not ok and listed)
    listed_passed = sorted((t, s) for t, s, ok, listed, _ in results if ok and listed)
    failures = sorted((t, s, note) for t, s, ok, listed, note in results if not ok and not listed)
    failed = len(failures) + len(listed_passed)
    if known_failed:
        print(f"{known_failed} runs failed that are listed as known issues")
    # The failed runs again, with their causes, where the log's tail shows them
    for test, seed, note in failures:
        print(f"FAILED {test} seed {seed}: {note}")
    if listed_passed:
        print(f"{len(listed_passed)} runs passed that are listed as known failures, "
              "take them off dv/tests/known_fail.list: "
              + ", ".join(f"{t} seed {s}" for t, s in listed_passed))
    if stale:
        print("dv/tests/known_fail.list names runs that are not made: " + ", ".join(stale))
    if unseeded:
        print("tests without seeds, not run: " + " ".join(unseeded))
    if not results:
        print("no test was run")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or stale or unseeded or known.errors or not results else 0


if __name__ == "__main__":
    sys.exit(main())
