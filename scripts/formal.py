#!/usr/bin/env python3
# Run the formal proofs

import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PROOFS = ROOT / "dv" / "formal"
TIME_LIMIT = 600
MEMORY_LIMIT_KB = 4 * 1024 * 1024


def run_proof(sby_file, out):
    """Run one .sby file with its default tasks and return its summary."""
    name = sby_file.parent.name + "/" + sby_file.stem
    work = out / sby_file.parent.name / sby_file.stem
    work.parent.mkdir(parents=True, exist_ok=True)
    log_path = out / sby_file.parent.name / (sby_file.stem + ".log")

    # Limit every process of the proof, so the solver is held to the memory
    # budget as well as sby and yosys.
    command = (f"ulimit -v {MEMORY_LIMIT_KB}; exec timeout -k 10 {TIME_LIMIT} "
               f"sby -f --prefix {shlex.quote(str(work))} {shlex.quote(sby_file.name)}")
    print(f"formal: {name} started", flush=True)
    begin = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(["bash", "-c", command], cwd=sby_file.parent,
                                   stdout=log, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
    seconds = time.monotonic() - begin
    code = os.waitstatus_to_exitcode(status)
    text = log_path.read_text(errors="replace")

    # pass only on a clean exit with every task reported as passed
    done = [line for line in text.splitlines() if "DONE (" in line]
    passed = code == 0 and done and all("DONE (PASS" in line for line in done)
    if code == 124:
        verdict = f"TIMEOUT after {TIME_LIMIT} s"
    elif passed:
        verdict = "PASS"
    else:
        reason = done[-1].split("DONE ")[-1] if done else "no result"
        verdict = f"FAIL (exit {code}, {reason})"
    return name, verdict, passed, seconds, usage.ru_maxrss, log_path


def main():
    out = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/formal").resolve()
    out.mkdir(parents=True, exist_ok=True)
    chosen = set(sys.argv[2:])

    # collect the proof folders, leaving out those marked for outside CI
    proofs = []
    for folder in sorted(path for path in PROOFS.iterdir() if path.is_dir()):
        sby_files = sorted(folder.glob("*.sby"))
        if not sby_files or (chosen and folder.name not in chosen):
            continue
        outside = folder / "OUTSIDE_CI"
        if outside.exists():
            reason = " ".join(outside.read_text().split())
            print(f"formal: {folder.name} runs outside CI: {reason or 'no reason given'}")
            continue
        proofs.extend(sby_files)
    if not proofs:
        print("formal: no proof found under dv/formal" + (f" named {' '.join(sorted(chosen))}" if chosen else ""))
        return 1

    # run the proofs side by side, one per core
    cores = int(os.environ.get("ALY_BUILD_JOBS", os.cpu_count() or 1))
    failed = 0
    begin = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, cores)) as pool:
        futures = []
        for sby_file in proofs:
            futures.append(pool.submit(run_proof, sby_file, out))
        for future in concurrent.futures.as_completed(futures):
            name, verdict, passed, seconds, memory_kb, log_path = future.result()
            print(f"formal: {name} {verdict} in {seconds:.0f} s, "
                  f"{memory_kb / 1024:.0f} MB peak", flush=True)
            if not passed:
                print(f"formal: log in {log_path}")
                failed += 1

    print(f"formal: {len(proofs) - failed} passed, {failed} failed "
          f"in {time.monotonic() - begin:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
