# ============================================================================
# known_list.py : lists of known failing runs and cover points
# ============================================================================
"""A line names a test, then the seeds that fail (single seeds or ranges such
as 3-5), then a reason after '#'. A line without seeds covers every seed of
the test. The coverage list may also name a cover point as cover:NAME."""

import re

ENTRY = re.compile(r"^(cover:\w+|[\w.-]+)((?:\s+\d+(?:-\d+)?)*)\s*$")


class KnownList:
    def __init__(self, path):
        self.path = path
        self.seeds = {}
        self.errors = []
        if not path.exists():
            return
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            body, hash_mark, reason = raw.partition("#")
            if not body.strip():
                continue
            where = f"{path.name}:{number}"
            match = ENTRY.match(body.strip())
            if not match:
                self.errors.append(f"{where}: expected a test name, seeds and a reason")
                continue
            name = match.group(1)
            if not hash_mark or not reason.strip():
                self.errors.append(f"{where}: {name} has no reason")
            if name in self.seeds:
                self.errors.append(f"{where}: {name} is listed twice")
                continue
            seeds = set()
            for field in match.group(2).split():
                first, _, last = field.partition("-")
                seeds.update(range(int(first), int(last or first) + 1))
            self.seeds[name] = seeds or None

    def tests(self):
        return [name for name in self.seeds if not name.startswith("cover:")]

    def covers(self):
        return {name[len("cover:"):] for name in self.seeds if name.startswith("cover:")}

    def whole(self, test):
        return test in self.seeds and self.seeds[test] is None

    def lists(self, test, seed):
        return test in self.seeds and (self.seeds[test] is None or seed in self.seeds[test])

    def unused_seeds(self, test, seeds):
        """Listed seeds of a test that are not among the seeds it runs on."""
        listed = self.seeds.get(test) or set()
        return sorted(listed - set(seeds))
