# ============================================================================
# known_list.py : lists of known failing runs and cover points
# ============================================================================
"""A line names a test, then the seeds that fail (single seeds or ranges such
as 3-5), then the failure it is listed for as a quoted regular expression,
then a reason after '#'. A line without seeds covers every seed of the test.
A test may stand on several lines whose seeds do not overlap, one for each
failure.
The coverage list may also name a cover point as cover:NAME, without an
expression.

A listed run counts as a known failure only when its log holds at least one
failure line and every failure line matches the expression. Any other
failure line, a crash without one, or a time-out fails the run as usual."""

import re

ENTRY = re.compile(r'^(cover:\w+|[\w.-]+)((?:\s+\d+(?:-\d+)?)*)\s*(?:"((?:[^"\\]|\\.)*)")?\s*$')

# Lines that report a failure, from either simulator or the run script
FAILURE_LINE = re.compile(r"^\s*(\[\d+\] )?(%Error|%Fatal)|^\s*(ERROR|FATAL)\b|time-out")

# The closing count repeats the errors already printed one by one
ERROR_COUNT = re.compile(r"TEST FAILED with (\d+) errors")


def failure_lines(log_text):
    """Lines of a log that report a failure, without the closing count."""
    return [line.strip() for line in log_text.splitlines()
            if FAILURE_LINE.search(line) and not ERROR_COUNT.search(line)]


class KnownList:
    def __init__(self, path):
        self.path = path
        self.seeds = {}
        self.entries = {}
        self.errors = []
        if not path.exists():
            return
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            body, hash_mark, reason = self.split_reason(raw)
            if not body.strip():
                continue
            where = f"{path.name}:{number}"
            match = ENTRY.match(body.strip())
            if not match:
                self.errors.append(f"{where}: expected a test name, seeds, a quoted failure "
                                   "and a reason")
                continue
            name, text = match.group(1), match.group(3)
            if not hash_mark or not reason.strip():
                self.errors.append(f"{where}: {name} has no reason")
            seeds = set()
            for field in match.group(2).split():
                first, _, last = field.partition("-")
                seeds.update(range(int(first), int(last or first) + 1))
            seeds = seeds or None
            if name in self.seeds and (seeds is None or self.seeds[name] is None
                                       or seeds & self.seeds[name]):
                self.errors.append(f"{where}: {name} is listed twice for one seed")
                continue
            pattern = None
            if name.startswith("cover:"):
                if text is not None:
                    self.errors.append(f"{where}: {name} is a cover point and takes no failure")
            elif not text:
                self.errors.append(f"{where}: {name} names no failure to match")
            else:
                try:
                    pattern = re.compile(text.replace('\\"', '"'))
                except re.error as exc:
                    self.errors.append(f"{where}: {name}: bad expression ({exc})")
            self.seeds[name] = seeds if name not in self.seeds else self.seeds[name] | seeds
            self.entries.setdefault(name, []).append((seeds, pattern))

    @staticmethod
    def split_reason(raw):
        # A '#' inside the quoted expression does not start the reason
        quoted = False
        for index, char in enumerate(raw):
            if char == '"' and (index == 0 or raw[index - 1] != "\\"):
                quoted = not quoted
            elif char == "#" and not quoted:
                return raw[:index], "#", raw[index + 1:]
        return raw, "", ""

    def tests(self):
        return [name for name in self.seeds if not name.startswith("cover:")]

    def covers(self):
        return {name[len("cover:"):] for name in self.seeds if name.startswith("cover:")}

    def whole(self, test):
        return test in self.seeds and self.seeds[test] is None

    def lists(self, test, seed):
        return test in self.seeds and (self.seeds[test] is None or seed in self.seeds[test])

    def explains(self, test, seed, log_text):
        """Failure lines of a failed run that its listed failure does not
        explain; an empty list means a known failure."""
        patterns = [pattern for seeds, pattern in self.entries.get(test, [])
                    if seeds is None or seed in seeds]
        pattern = patterns[0] if patterns else None
        lines = failure_lines(log_text)
        if pattern is None:
            return lines or ["no failure line in the log"]
        if not lines:
            return ["no failure line in the log"]
        # A time-out is never a listed failure
        return [line for line in lines if "time-out" in line or not pattern.search(line)]

    def unused_seeds(self, test, seeds):
        """Listed seeds of a test that are not among the seeds it runs on."""
        listed = self.seeds.get(test) or set()
        return sorted(listed - set(seeds))
