#!/usr/bin/env python3
"""Fixed-point loss at uncoded BER 1e-2, 4x8, for every waveform, modulation and profile"""

import argparse
import math
import subprocess
import sys
from concurrent.futures import ProcessPoolExecutor, as_completed
from pathlib import Path

import channel

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "target3"
DRIVER = BUILD / "fxp_loss"

TARGET_BER = 1e-2
LOSS_LIMIT_DB = 0.3
PRB = 4
DFTS_PRB = 32
SYMBOLS = 14
BATCH_PRB = 32

# waveform, modulation and delay spread
CASES = [
    ("cp", 64, "low"),
    ("cp", 64, "medium"),
    ("cp", 64, "high"),
    ("cp", 256, "low"),
    ("cp", 256, "medium"),
    ("cp", 256, "high"),
    ("dfts", 64, "low"),
    ("dfts", 64, "medium"),
    ("dfts", 64, "high"),
    ("dfts", 256, "low"),
    ("dfts", 256, "medium"),
    ("dfts", 256, "high"),
]
WAVEFORM_NAMES = {"cp": "CP-OFDM", "dfts": "DFT-s"}

# SNR in dB near BER 1e-2 per case, for each kind of channel estimate
CENTRES = {
    "average": [19.5, 20.0, 20.5, 25.5, 26.5, 30.0, 20.0, 20.5, 21.5, 26.0, 27.5, 30.0],
    "exact": [19.5, 19.5, 19.5, 25.5, 25.5, 25.5, 20.0, 20.5, 20.5, 26.0, 26.5, 26.5],
}

MODES = {
    "quick": {"batches": 6, "offsets": [-1.5, -1.0, -0.5, 0.0, 0.5, 1.0, 1.5]},
    "full": {"batches": 16, "offsets": [-2.0, -1.5, -1.0, -0.5, 0.0, 0.5, 1.0, 1.5, 2.0]},
}


def build_driver():
    BUILD.mkdir(parents=True, exist_ok=True)
    command = [
        "g++", "-std=c++17", "-O2", "-Wall", "-Wextra",
        f"-I{ROOT / 'dv' / 'model'}", "-o", str(DRIVER),
        str(ROOT / "dv" / "tests" / "target3" / "fxp_loss.cpp"),
        str(ROOT / "dv" / "model" / "aly_model.cpp"),
    ]
    print("building", DRIVER.relative_to(ROOT), flush=True)
    return subprocess.run(command).returncode == 0


def run_batch(case_index, batch, snrs, kbest, estimate, llr_scale, prb):
    """Generate one batch of jobs at every SNR and count errors in both precisions"""
    waveform, modulation, profile = CASES[case_index]
    folder = BUILD / f"jobs_k{kbest}_{estimate}_s{llr_scale}_p{prb}"
    folder.mkdir(parents=True, exist_ok=True)

    # write job files, same drops at every SNR
    files = []
    for job in range(max(1, BATCH_PRB // prb)):
        seed = 100000 * (case_index + 1) + 100 * batch + job
        drops = channel.Drops(profile, modulation, prb, SYMBOLS, seed, estimate, waveform == "dfts")
        for point, snr in enumerate(snrs):
            path = folder / f"case{case_index}_b{batch}_j{job}_p{point}.job"
            drops.job_file(path, snr, kbest, llr_scale)
            files.append((point, path))

    # run the driver over every file
    result = subprocess.run([str(DRIVER)] + [str(path) for _, path in files],
                            capture_output=True, text=True)
    for _, path in files:
        path.unlink()
    if result.returncode != 0:
        raise RuntimeError(result.stdout + result.stderr)

    # sum counts per SNR point
    counts = [[0, 0, 0, 0] for _ in snrs]
    lines = result.stdout.splitlines()
    if len(lines) != len(files):
        raise RuntimeError("driver gave %d lines for %d jobs" % (len(lines), len(files)))
    for (point, _), line in zip(files, lines):
        fields = line.split()
        values = [int(fields[2]), int(fields[4]), int(fields[6]), int(fields[8])]
        counts[point] = [a + b for a, b in zip(counts[point], values)]
    return case_index, batch, counts


def case_name(case_index):
    waveform, modulation, profile = CASES[case_index]
    return f"{WAVEFORM_NAMES[waveform]} {modulation}-QAM {profile}"


def channel_size_ok(prb):
    """12 PRB subcarriers of the form 12 * 2^a * 3^b * 5^c, at most 3,240"""
    rest = prb
    for factor in (2, 3, 5):
        while rest % factor == 0:
            rest //= factor
    return rest == 1 and 12 * prb <= 3240


def crossing(snrs, bers):
    """SNR at the target BER by log-BER interpolation between bracketing points"""
    for i in range(len(snrs) - 1):
        upper, lower = bers[i], bers[i + 1]
        if upper >= TARGET_BER > lower and lower > 0:
            slope = (math.log10(lower) - math.log10(upper)) / (snrs[i + 1] - snrs[i])
            return snrs[i] + (math.log10(TARGET_BER) - math.log10(upper)) / slope
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", choices=sorted(MODES), default="quick")
    parser.add_argument("--kbest", type=int, choices=[8, 16], default=8)
    parser.add_argument("--estimate", choices=sorted(CENTRES), default="average")
    parser.add_argument("--llr-scale", type=int, default=channel.LLR_SCALE,
                        help="descriptor LLR_SCALE, 4 fraction bits")
    parser.add_argument("--prb", type=int, default=PRB, help="allocation of each CP-OFDM job")
    parser.add_argument("--dfts-prb", type=int, default=DFTS_PRB,
                        help="allocation of each DFT-spread job, 12 PRB a valid transform size")
    parser.add_argument("--waveform", choices=["cp", "dfts", "both"], default="both")
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--no-build", action="store_true")
    args = parser.parse_args()
    mode = MODES[args.mode]
    if not channel_size_ok(args.dfts_prb):
        print(f"FAIL {args.dfts_prb} PRB is not a DFT-spread size")
        return 1
    selected = [c for c, case in enumerate(CASES) if args.waveform in ("both", case[0])]

    if not args.no_build and not build_driver():
        print("FAIL build of the driver")
        return 1
    if not DRIVER.exists():
        print("FAIL driver missing")
        return 1

    # run every batch of every case in parallel
    grids = [[centre + offset for offset in mode["offsets"]] for centre in CENTRES[args.estimate]]
    totals = [[[0, 0, 0, 0] for _ in grid] for grid in grids]
    tasks = [(c, b) for c in selected for b in range(mode["batches"])]
    print(f"running {len(tasks)} batches, mode {args.mode}, K = {args.kbest}, "
          f"{args.estimate} estimate, LLR_SCALE {args.llr_scale}, {args.prb} PRB CP-OFDM, "
          f"{args.dfts_prb} PRB DFT-spread", flush=True)
    failed_cases = set()
    with ProcessPoolExecutor(max_workers=args.processes) as pool:
        futures = [pool.submit(run_batch, c, b, grids[c], args.kbest, args.estimate,
                               args.llr_scale, args.dfts_prb if CASES[c][0] == "dfts" else args.prb)
                   for c, b in tasks]
        for done, future in enumerate(as_completed(futures), 1):
            case_index, batch = tasks[futures.index(future)]
            try:
                _, _, counts = future.result()
            except Exception as error:
                failed_cases.add(case_index)
                print(f"FAIL case {case_index} batch {batch}: {error}", flush=True)
                continue
            for point, values in enumerate(counts):
                totals[case_index][point] = [a + b for a, b in zip(totals[case_index][point], values)]
            print(f"[{done}/{len(tasks)}] {case_name(case_index)} batch {batch} done", flush=True)

    # print the BER of every point
    print()
    print(f"{'case':<22}{'SNR dB':>8}{'bits':>10}{'BER fixed':>12}{'BER double':>12}{'zero LLRs':>11}")
    results = []
    for case_index in selected:
        name = case_name(case_index)
        fixed_bers = []
        double_bers = []
        for snr, (bits, fixed_half, double_half, zeros) in zip(grids[case_index], totals[case_index]):
            fixed_bers.append(fixed_half / 2 / bits if bits else float("nan"))
            double_bers.append(double_half / 2 / bits if bits else float("nan"))
            print(f"{name:<22}{snr:>8.1f}{bits:>10}{fixed_bers[-1]:>12.3e}{double_bers[-1]:>12.3e}{zeros:>11}")
        results.append((case_index, name, crossing(grids[case_index], fixed_bers),
                        crossing(grids[case_index], double_bers), totals[case_index][0][0]))

    # print the loss of every case
    print()
    print(f"{'case':<22}{'SNR double':>12}{'SNR fixed':>12}{'loss dB':>10}{'bits/point':>12}  result")
    for case_index, name, fixed_snr, double_snr, bits in results:
        if case_index in failed_cases:
            print(f"{name:<22}{'-':>12}{'-':>12}{'-':>10}{bits:>12}  FAIL batch failed")
            continue
        if fixed_snr is None or double_snr is None:
            failed_cases.add(case_index)
            print(f"{name:<22}{'-':>12}{'-':>12}{'-':>10}{bits:>12}  FAIL no crossing of {TARGET_BER:g}")
            continue
        loss = fixed_snr - double_snr
        verdict = "pass" if loss <= LOSS_LIMIT_DB else "FAIL"
        if verdict == "FAIL":
            failed_cases.add(case_index)
        print(f"{name:<22}{double_snr:>12.2f}{fixed_snr:>12.2f}{loss:>10.3f}{bits:>12}  {verdict}")

    print()
    print(f"{len(selected) - len(failed_cases)} passed, {len(failed_cases)} failed")
    return 1 if failed_cases else 0


if __name__ == "__main__":
    sys.exit(main())
