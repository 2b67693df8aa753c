#!/usr/bin/env python3
"""aly_qr accuracy check against NumPy"""

import json
import sys

import numpy as np

SCALE = 512.0


def off_index(row, col):
    return row * (2 * 4 - row - 1) // 2 + col - row - 1


def check_group(group):
    """Return (failures, ratios) for one decomposition as the port gave it."""
    layers = group["layers"]
    antennas = group["antennas"]
    failures = []
    h = np.array([complex(re, im) for re, im in group["h"]]).reshape(antennas, layers)
    a = np.vstack([h / SCALE, np.eye(layers)])
    perm = group["perm"][:layers]

    # permutation and diagonal
    if sorted(perm) != list(range(layers)):
        return [f"perm {perm} is not a permutation of {layers} layers"], {}
    for k in range(layers):
        if group["r_diag"][k] < 512:
            failures.append(f"r_diag[{k}] = {group['r_diag'][k]} below 512 (R_kk < 1)")

    # column-norm rule, in double precision
    residual = a.astype(complex).copy()
    remaining = list(range(layers))
    for k in range(layers):
        norms = {j: float(np.vdot(residual[:, j], residual[:, j]).real) for j in remaining}
        smallest = min(norms.values())
        if norms[perm[k]] > (1 + 2**-10) * smallest + 2**-10:
            failures.append(
                f"step {k}: column {perm[k]} has norm {norms[perm[k]]:.6g}, smallest is {smallest:.6g}"
            )
        pivot = residual[:, perm[k]] / np.sqrt(norms[perm[k]])
        remaining.remove(perm[k])
        for j in remaining:
            residual[:, j] -= pivot * np.vdot(pivot, residual[:, j])

    # NumPy QR of the permuted matrix, with a real positive diagonal
    permuted = a[:, perm]
    q, r = np.linalg.qr(permuted)
    phase = np.diag(r) / np.abs(np.diag(r))
    r = np.conj(phase)[:, None] * r
    q = q * phase[None, :]
    norm_a = np.linalg.norm(permuted, 2)

    r_hw = np.zeros((layers, layers), dtype=complex)
    for i in range(layers):
        r_hw[i, i] = group["r_diag"][i] / SCALE
        for c in range(i + 1, layers):
            re, im = group["r_off"][off_index(i, c)]
            r_hw[i, c] = complex(re, im) / SCALE

    ratios = {}
    error_r = np.max(np.abs(r_hw - r)) / norm_a
    ratios["R"] = error_r / 2**-7
    if error_r > 2**-7:
        failures.append(f"|R_hw - R| = {error_r:.3g} ||A||, bound 2^-7")
    gram = r_hw.conj().T @ r_hw - permuted.conj().T @ permuted
    error_gram = np.max(np.abs(gram)) / norm_a**2
    ratios["R^H R"] = error_gram / 2**-8
    if error_gram > 2**-8:
        failures.append(f"|R_hw^H R_hw - A^H A| = {error_gram:.3g} ||A||^2, bound 2^-8")
    error_inv = max(
        abs(group["r_diag_inv"][k] / 2**17 - 1 / r[k, k].real) for k in range(layers)
    )
    ratios["r_diag_inv"] = error_inv / 2**-7
    if error_inv > 2**-7:
        failures.append(f"|r_diag_inv - 1/R_kk| = {error_inv:.3g}, bound 2^-7")

    # rotated REs
    q1 = q[:antennas, :]
    worst_y = 0.0
    for re_item in group["res"]:
        y = np.array([complex(re, im) for re, im in re_item["y"]]) / SCALE
        y_hw = np.array([complex(re, im) for re, im in re_item["y_rot"][:layers]]) / SCALE
        bound = 2**-9 * norm_a * max(1.0, np.linalg.norm(y))
        error_y = np.max(np.abs(y_hw - q1.conj().T @ y))
        worst_y = max(worst_y, error_y / bound)
        if error_y > bound:
            failures.append(f"|y_hw - Q1^H y| = {error_y:.3g}, bound {bound:.3g}")
    ratios["y_rot"] = worst_y
    return failures, ratios


def main():
    if len(sys.argv) != 2:
        print("usage: check_qr.py DUMP")
        return 2
    print(f"NumPy check of {sys.argv[1]}")
    with open(sys.argv[1], encoding="ascii") as dump:
        groups = [json.loads(line) for line in dump if line.strip()]
    if not groups:
        print("FAIL numpy: the dump holds no decomposition")
        return 1
    failed = 0
    worst = {}
    for number, group in enumerate(groups):
        failures, ratios = check_group(group)
        for name, value in ratios.items():
            worst[name] = max(worst.get(name, 0.0), value)
        if failures:
            failed += 1
            if failed <= 10:
                print(f"FAIL numpy: group {number}: {'; '.join(failures[:3])}")
    summary = ", ".join(f"{name} {value:.3f}" for name, value in worst.items())
    print(f"RESULT numpy: {len(groups)} groups, largest error over bound: {summary}")
    print(f"{len(groups) - failed} groups passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
