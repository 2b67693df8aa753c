#!/usr/bin/env python3
"""QAM mapping of the reference model against py3gpp."""

import math
import subprocess
import sys

import numpy as np
from py3gpp import nrSymbolModulate

NAMES = ["qpsk", "16qam", "64qam", "256qam"]

# symbol energy per |a| = 1, 3, 5, ... as the aly_llr section lists it
ENERGY_TABLE = [[32], [6, 58], [2, 14, 38, 75], [0, 3, 9, 18, 30, 46, 64, 85]]


def spec_dimension_bits(a, count):
    """Dimension bits of PAM value a by the rule of the aly_llr section."""
    bits = [1 if a < 0 else 0]
    v = 2 ** (count - 1) - abs(a)
    for j in range(1, count):
        if j > 1:
            v = 2 ** (count - j) - abs(v)
        bits.append(1 if v < 0 else 0)
    return bits


def main():
    if len(sys.argv) != 2:
        print("usage: check_qam.py <aly_qam_table executable>")
        return 1
    table = subprocess.run([sys.argv[1]], check=True, capture_output=True,
                           text=True).stdout.split("\n")
    rows = [list(map(int, line.split())) for line in table if line.strip()]

    passed = 0
    failed = 0
    for modulation, name in enumerate(NAMES):
        bits = 2 * modulation + 2
        mine = [r for r in rows if r[0] == modulation]
        if len(mine) != 2 ** bits:
            print(f"{name}: {len(mine)} patterns printed, {2 ** bits} expected")
            failed += 1
            continue

        # map every pattern with py3gpp, bit b0 first
        stream = []
        for pattern in range(2 ** bits):
            stream += [(pattern >> b) & 1 for b in range(bits)]
        reference = np.asarray(nrSymbolModulate(np.array(stream), name))
        c_m = math.sqrt(3.0 / (2.0 * (2 ** bits - 1)))

        errors = 0
        for row, symbol in zip(mine, reference):
            _, pattern, a_re, a_im, scale, rebuilt, energy, denominator = row
            if abs(symbol - c_m * complex(a_re, a_im)) > 1e-9:
                errors += 1
                print(f"{name} pattern {pattern:#x}: model {a_re}{a_im:+d}j, "
                      f"py3gpp {symbol / c_m:.6f}")
            if rebuilt != pattern:
                errors += 1
                print(f"{name} pattern {pattern:#x}: bits rebuilt as {rebuilt:#x}")
            if math.floor(64.0 * a_re * a_re * c_m * c_m + 0.5) != energy:
                errors += 1
                print(f"{name} a={a_re}: energy {energy}")
            if ENERGY_TABLE[modulation][(abs(a_re) - 1) // 2] != energy:
                errors += 1
                print(f"{name} a={a_re}: energy {energy} not in the aly_llr table")
            spec_bits = [0] * bits
            for i, bit in enumerate(spec_dimension_bits(a_re, bits // 2)):
                spec_bits[2 * i] = bit
            for i, bit in enumerate(spec_dimension_bits(a_im, bits // 2)):
                spec_bits[2 * i + 1] = bit
            if sum(bit << b for b, bit in enumerate(spec_bits)) != pattern:
                errors += 1
                print(f"{name} pattern {pattern:#x}: aly_llr bit rule gives {spec_bits}")
        if scale != math.floor(65536.0 * c_m + 0.5):
            errors += 1
            print(f"{name}: C_m {scale}, formula gives {65536.0 * c_m:.3f}")
        if abs(np.mean(np.abs(reference) ** 2) - 1.0) > 1e-12:
            errors += 1
            print(f"{name}: mean energy {np.mean(np.abs(reference) ** 2)}")

        status = "ok" if errors == 0 else f"{errors} mismatches"
        print(f"{name}: {2 ** bits} patterns, {status}")
        if errors == 0:
            passed += 1
        else:
            failed += 1

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
