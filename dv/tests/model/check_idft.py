#!/usr/bin/env python3
"""Model inverse DFT against numpy.fft.ifft."""

import os
import subprocess
import sys

import numpy as np

FULL_SCALE = 2**17 - 1
BOUND = 2.0**-9
TRIALS = ("uniform", "gauss", "saturated", "qam", "tone")


def sizes():
    """M = 12 * 2^a 3^b 5^c up to 3,240."""
    result = []
    for m in range(12, 3241, 12):
        rest = m
        for p in (2, 3, 5):
            while rest % p == 0:
                rest //= p
        if rest == 1:
            result.append(m)
    return result


def stimulus(rng, m, kind):
    if kind == "uniform":
        return rng.integers(-FULL_SCALE, FULL_SCALE, size=(m, 2), endpoint=True)
    if kind == "gauss":
        v = np.round(rng.standard_normal((m, 2)) * FULL_SCALE / 4)
        return np.clip(v, -FULL_SCALE, FULL_SCALE).astype(np.int64)
    if kind == "saturated":
        return rng.choice([-FULL_SCALE, FULL_SCALE], size=(m, 2))
    if kind == "qam":
        return (2 * rng.integers(0, 16, size=(m, 2)) - 15) * 1260
    x = np.zeros((m, 2), dtype=np.int64)
    x[rng.integers(0, m)] = [FULL_SCALE, -FULL_SCALE // 3]
    return x


def main():
    if len(sys.argv) != 3:
        print("usage: check_idft.py IDFT_CLI WORKDIR")
        return 2
    cli, work = sys.argv[1], sys.argv[2]
    os.makedirs(work, exist_ok=True)
    rng = np.random.default_rng(9)
    blocks = []
    print("writing %d sizes x %d inputs" % (len(sizes()), len(TRIALS)))
    with open(os.path.join(work, "idft_in.txt"), "w") as f:
        for m in sizes():
            for kind in TRIALS:
                x = stimulus(rng, m, kind)
                blocks.append((m, kind, x))
                f.write("%d\n" % m)
                f.write("".join("%d %d\n" % (a, b) for a, b in x))
    print("running the model")
    run = subprocess.run([cli, os.path.join(work, "idft_in.txt"),
                          os.path.join(work, "idft_out.txt")])
    if run.returncode != 0:
        print("FAIL model command line exited with %d" % run.returncode)
        return 1
    with open(os.path.join(work, "idft_out.txt")) as f:
        lines = f.read().split("\n")
    passed = failed = 0
    row = 0
    worst = {}
    for m, kind, x in blocks:
        exponent = int(lines[row])
        z = np.array([[int(v) for v in line.split()] for line in lines[row + 1:row + 1 + m]])
        row += 1 + m
        exact = np.fft.ifft(x[:, 0] + 1j * x[:, 1]) * m
        seen = (z[:, 0] + 1j * z[:, 1]) * 2.0**exponent
        error = np.linalg.norm(seen - exact) / np.linalg.norm(exact)
        if error > worst.get(m, (0.0, ""))[0]:
            worst[m] = (error, kind)
        if np.abs(z).max() > FULL_SCALE or not 0 <= exponent < 32:
            print("FAIL size %d %s: mantissa or exponent out of range" % (m, kind))
            failed += 1
    for m in sizes():
        error, kind = worst[m]
        ok = error <= BOUND
        print("%s size %4d: worst error %.3e = 2^%.2f (%s)" %
              ("PASS" if ok else "FAIL", m, error, np.log2(error), kind))
        if ok:
            passed += 1
        else:
            failed += 1
    overall = max(worst.values())
    print("worst over all sizes 2^%.2f (size %d)" %
          (np.log2(overall[0]), max(worst, key=lambda m: worst[m][0])))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
