#!/usr/bin/env python3
# ============================================================================
# post.py : model FFT output against numpy.fft
# ============================================================================

import pathlib
import sys

import numpy as np

# Relative error allowed against the largest output value
TOLERANCE = 1e-12


def blocks(path):
    lines = path.read_text().split("\n")
    pos = 0
    while pos < len(lines) and lines[pos].strip():
        n, inverse = (int(v) for v in lines[pos].split())
        rows = np.array([[float(v) for v in line.split()] for line in lines[pos + 1:pos + 1 + n]])
        yield n, inverse, rows[:, 0] + 1j * rows[:, 1]
        pos += n + 1


def main():
    folder = pathlib.Path(sys.argv[1])
    inputs = list(blocks(folder / "fft_in.txt"))
    outputs = list(blocks(folder / "fft_out.txt"))
    if not inputs or len(inputs) != len(outputs):
        print(f"vector count differs: {len(inputs)} in, {len(outputs)} out")
        return 1
    worst = 0.0
    for (n, inverse, x), (n_out, inverse_out, y) in zip(inputs, outputs):
        if (n, inverse) != (n_out, inverse_out) or len(x) != n or len(y) != n:
            print(f"block header mismatch at size {n}")
            return 1
        ref = np.fft.ifft(x) * n if inverse else np.fft.fft(x)
        err = np.max(np.abs(y - ref)) / max(np.max(np.abs(ref)), 1e-300)
        print(f"size {n:5d} {'inverse' if inverse else 'forward'}  relative error {err:.2e}")
        worst = max(worst, err)
    if worst > TOLERANCE:
        print(f"worst relative error {worst:.2e} above {TOLERANCE:.0e}")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
