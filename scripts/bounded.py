# ============================================================================
# bounded.py : run a command under a wall-clock limit
# ============================================================================

import os
import pathlib
import signal
import subprocess

ROOT = pathlib.Path(__file__).resolve().parent.parent


def bounded(command, timeout, label="wall-clock time-out"):
    """Output and exit code of a command run from the project root, or its
    output so far with a time-out line and -1 after the limit."""
    # The command gets a process group of its own, so that a time-out also
    # stops the simulator or compilers that make starts under it.
    proc = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, errors="replace", start_new_session=True)
    try:
        return proc.communicate(timeout=timeout)[0], proc.returncode
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        return proc.communicate()[0] + f"\n{label} after {timeout} s\n", -1
