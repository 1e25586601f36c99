#!/usr/bin/env python3
"""Run every test folder under dv/tests on its seeds and print a summary."""

import argparse
import concurrent.futures
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests"
BUILD = ROOT / "build" / "sim"
PASS_MARK = "TEST PASSED"


def read_list(path):
    if not path.exists():
        return set()
    names = set()
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line.split()[0])
    return names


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
    cmd = ["make", "-s", "--no-print-directory", "sim-one", f"TEST={test}", f"SEED={seed}"]
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        out, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        partial = exc.stdout or b""
        if isinstance(partial, bytes):
            partial = partial.decode(errors="replace")
        out, code = partial + "\nwall-clock time-out\n", -1
    ok = code == 0 and PASS_MARK in out
    post = TESTS / test / "post.py"
    if ok and post.exists():
        # A post step checks files that the simulation wrote into its folder.
        proc = subprocess.run([sys.executable, str(post), str(BUILD / test)], cwd=ROOT,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              timeout=timeout)
        out += proc.stdout
        ok = proc.returncode == 0 and PASS_MARK in proc.stdout
    log.write_text(out)
    return test, seed, ok, log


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
    known = read_list(TESTS / "known_fail.list")

    jobs = [(t, s) for t in tests
            for s in (args.long and long_runs.get(t)) or seeds_of(t)]
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, s, args.timeout) for t, s in jobs]
        for fut in concurrent.futures.as_completed(futures):
            test, seed, ok, log = fut.result()
            tag = "PASS" if ok else ("KNOWN-FAIL" if test in known else "FAIL")
            print(f"{tag:10s} {test} seed {seed}  ({log.relative_to(ROOT)})", flush=True)
            results.append((test, ok))

    passed = sum(1 for _, ok in results if ok)
    failed = sum(1 for t, ok in results if not ok and t not in known)
    known_failed = sum(1 for t, ok in results if not ok and t in known)
    if known_failed:
        print(f"{known_failed} runs failed that are listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
