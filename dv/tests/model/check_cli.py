#!/usr/bin/env python3
"""Job files through the model command line."""

import os
import subprocess
import sys

import numpy as np

RE_BASE = 0x10000
CH_BASE = 0x200000
LLR_BASE = (0x400000, 0x500000)


def qam_pam(bits):
    """PAM value of one dimension, first bit first (TS 38.211 5.1)."""
    value = 1 - 2 * bits[-1]
    for i in range(len(bits) - 2, -1, -1):
        value = (1 - 2 * bits[i]) * (2 ** (len(bits) - 1 - i) - value)
    return value


def write_job(path, rng, layers, prb, symbols, modulation, seed, errors, linear=False):
    antennas = 8
    qm = 2 * modulation + 2
    c_m = np.sqrt(3.0 / (2.0 * (2 ** qm - 1)))
    subcarriers = 12 * prb
    gran = 12
    re_stride = (32 + 32 * subcarriers + 31) // 32 * 32
    ch_stride = (subcarriers // gran * layers * 32 + 31) // 32 * 32
    noise = [0.01, 0.003, 0.001, 0.0004][modulation]
    noise_exp = int(np.floor(np.log2(noise))) - 15
    noise_mant = int(np.floor(noise * 2.0 ** -noise_exp + 0.5))

    word0 = (2 if linear else 0) | (4 if seed else 0) | (layers << 8) | (1 << 12)
    word0 |= (3 << 14) | (modulation << 16) | (0x10 << 24)
    word1 = prb | (symbols << 12) | (0xBEEF << 16)
    descriptor = [word0, word1, RE_BASE, re_stride, CH_BASE, ch_stride, *LLR_BASE]

    memory = {}
    bits_sent = []
    for symbol in range(symbols):
        block = RE_BASE + symbol * re_stride
        header = [0xF4, 0xF3, noise_mant & 0xFF, noise_mant >> 8, noise_exp & 0xFF]
        memory[block] = header + [0] * 27
        channel = (rng.standard_normal((subcarriers // gran, antennas, layers)) +
                   1j * rng.standard_normal((subcarriers // gran, antennas, layers))) / np.sqrt(2)
        channel_q = np.round(channel * 2 ** 13)
        channel = channel_q / 2 ** 13
        chan_bytes = []
        for group in range(subcarriers // gran):
            for layer in range(layers):
                for antenna in range(antennas):
                    value = channel_q[group, antenna, layer]
                    for part in (value.real, value.imag):
                        chan_bytes += list(int(part).to_bytes(2, "little", signed=True))
        memory[CH_BASE + symbol * ch_stride] = chan_bytes

        records = []
        for k in range(subcarriers):
            bits = rng.integers(0, 2, size=(layers, qm))
            bits_sent += list(bits.reshape(-1))
            x = np.array([c_m * (qam_pam(list(b[0::2])) + 1j * qam_pam(list(b[1::2]))) for b in bits])
            noise_vec = np.sqrt(noise / 2) * (rng.standard_normal(antennas) +
                                               1j * rng.standard_normal(antennas))
            y = channel[k // gran] @ x + noise_vec
            for value in y:
                for part in (value.real, value.imag):
                    q = int(np.clip(np.round(part * 2 ** 12), -32768, 32767))
                    records += list(q.to_bytes(2, "little", signed=True))
        memory[block + 32] = records

    with open(path, "w") as out:
        out.write("build 4 8 2 16 273 1\n")
        out.write("registers 0x0001 -30 100\n")
        out.write("descriptor " + " ".join(f"0x{w:08x}" for w in descriptor) + "\n")
        out.write("sequence 41\nslot 17\n")
        for address, data in memory.items():
            for offset in range(0, len(data), 32):
                chunk = data[offset:offset + 32]
                out.write(f"memory 0x{address + offset:08x} " +
                          " ".join(f"{b:02x}" for b in chunk) + "\n")
        for beat in errors:
            out.write(f"error 0x{beat:08x}\n")
    return bits_sent


def read_result(text):
    lines = text.strip().split("\n")
    record = [int(w, 16) for w in lines[0].split()[1:]]
    streams = []
    index = 1
    for _ in range(2):
        count = int(lines[index].split()[1])
        index += 1
        values = []
        while len(values) < count:
            values += [int(b, 16) for b in lines[index].split()]
            index += 1
        streams.append([v - 256 if v >= 128 else v for v in values])
    return record, streams


def main():
    if len(sys.argv) != 3:
        print("usage: check_cli.py <aly_model_cli executable> <work folder>")
        return 1
    cli, work = sys.argv[1], sys.argv[2]
    os.makedirs(work, exist_ok=True)
    rng = np.random.default_rng(5)
    passed = failed = 0

    def check(condition, name):
        nonlocal passed, failed
        passed += bool(condition)
        failed += not condition
        print(("PASS " if condition else "FAIL ") + name, flush=True)

    for layers, modulation, seed, linear in [(2, 0, False, False), (4, 1, True, False),
                                             (3, 2, False, False), (2, 3, True, False),
                                             (1, 1, False, False), (3, 1, False, True)]:
        path = os.path.join(work, f"cli_job_{layers}_{modulation}.txt")
        bits = write_job(path, rng, layers, 2, 2, modulation, seed, [])
        run = subprocess.run([cli, path], capture_output=True, text=True)
        if run.returncode != 0:
            check(False, f"{layers} layers mod {modulation}: {run.stderr.strip()}")
            continue
        record, streams = read_result(run.stdout)
        wrong = sum((b == 0) != (v > 0) for b, v in zip(bits, streams[0]))
        check(record[0] == 0xBEEF and record[1] == 41 and record[4] == 17 and
              record[2] == len(bits) == len(streams[0]) and record[3] == 0,
              f"{layers} layers mod {modulation}: record fields and stream length")
        check(wrong == 0, f"{layers} layers mod {modulation}: LLR signs match sent bits "
                          f"({len(bits)} LLRs, {wrong} wrong)")

    # beat error on an RE record
    path = os.path.join(work, "cli_job_error.txt")
    write_job(path, rng, 2, 1, 1, 1, False, [RE_BASE + 32 * 4])
    run = subprocess.run([cli, path], capture_output=True, text=True)
    record, streams = read_result(run.stdout) if run.returncode == 0 else ([0] * 8, [[], []])
    check(run.returncode == 0 and (record[0] >> 16) & 7 == 2 and record[4] & 0x100 and
          len(streams[0]) == 12 * 2 * 4, "beat error gives READ_ERROR with every LLR written")

    # an invalid descriptor
    with open(path) as job:
        text = job.read().replace("descriptor 0x", "descriptor 0x0", 1)
    lines = text.split("\n")
    for i, line in enumerate(lines):
        if line.startswith("descriptor"):
            words = line.split()
            words[2] = f"0x{int(words[2], 16) | 0xE00:08x}"
            lines[i] = " ".join(words)
    with open(path, "w") as job:
        job.write("\n".join(lines))
    run = subprocess.run([cli, path], capture_output=True, text=True)
    record, streams = read_result(run.stdout) if run.returncode == 0 else ([0] * 8, [[], []])
    check(run.returncode == 0 and (record[0] >> 16) & 7 == 1 and record[0] >> 24 == 10 and
          streams == [[], []], "reserved bits give INVALID with field code 10")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
