#!/usr/bin/env python3
# Shared job slots for builds and runs

import os
import pathlib
import signal
import subprocess
import sys
import time


class Job:
    def __init__(self, name, after, seconds, width, command, order):
        self.name = name
        self.after = after
        self.seconds = seconds
        self.width = width
        self.command = command
        self.order = order
        self.process = None
        self.begin = 0.0


def read_jobs(stream):
    jobs = []
    for number, line in enumerate(stream, 1):
        line = line.rstrip("\n")
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t", 4)
        if len(fields) != 5:
            sys.exit(f"pool: line {number} needs name, after, seconds, slots and command")
        name, after, seconds, width, command = fields
        jobs.append(Job(name, [] if after == "-" else after.split(","), float(seconds),
                        int(width), command, number))
    names = {job.name for job in jobs}
    if len(names) != len(jobs):
        sys.exit("pool: job names repeat")
    for job in jobs:
        for other in job.after:
            if other not in names:
                sys.exit(f"pool: {job.name} waits for {other}, which is not listed")
    return jobs


def last_line(path):
    lines = [line for line in path.read_text(errors="replace").splitlines() if line.strip()]
    return lines[-1][:160] if lines else "no output"


def main():
    # Each line of stdin names a job, the jobs it waits for (comma-separated,
    # or -), its expected seconds, the slots it holds and its command.
    if len(sys.argv) != 3 or not sys.argv[1].isdigit():
        print("usage: pool.py <slots> <log folder> < jobs.tsv")
        return 2
    slots = max(1, int(sys.argv[1]))
    logs = pathlib.Path(sys.argv[2])
    logs.mkdir(parents=True, exist_ok=True)
    jobs = read_jobs(sys.stdin)
    if not jobs:
        print("pool: no job listed")
        return 1

    # Make reads a FIFO jobserver from version 4.4 on, and an older one would
    # quietly build on one core.
    try:
        version = subprocess.run(["make", "--version"], capture_output=True, text=True).stdout
    except FileNotFoundError:
        print("pool: make not found")
        return 1
    words = version.split()
    number = words[2] if len(words) > 2 and words[:2] == ["GNU", "Make"] else "0"
    if tuple(int(part) for part in number.split(".")[:2] if part.isdigit()) < (4, 4):
        print(f"pool: GNU make 4.4 or later is needed for its jobserver, found {number}")
        return 1

    # Hand the slots out as GNU make jobserver tokens. A job holds one token
    # while it runs, and any make it starts takes more from the same FIFO.
    fifo = logs / "jobserver.fifo"
    if fifo.exists():
        fifo.unlink()
    os.mkfifo(fifo)
    tokens = os.open(fifo, os.O_RDWR | os.O_NONBLOCK)
    os.write(tokens, b"+" * slots)
    environment = dict(os.environ)
    environment["MAKEFLAGS"] = f" -j{slots} --jobserver-auth=fifo:{fifo.resolve()}"
    environment["ALY_JOBSERVER"] = "1"

    # stop every job's process group on an interrupt
    def stop(signum, _frame):
        for job in jobs:
            if job.process and job.process.poll() is None:
                os.killpg(job.process.pid, signal.SIGTERM)
        sys.exit(128 + signum)

    signal.signal(signal.SIGINT, stop)
    signal.signal(signal.SIGTERM, stop)

    waiting = list(jobs)
    running = []
    finished = {}
    failed = 0
    begin = time.monotonic()
    times = open(logs / "times.tsv", "w")
    times.write("job\twall-clock seconds\tprocessor seconds\texit\n")
    print(f"pool: {len(jobs)} jobs in {slots} slots", flush=True)
    while waiting or running:
        # start the longest ready job for every free token
        ready = sorted((job for job in waiting if all(other in finished for other in job.after)),
                       key=lambda job: (-job.seconds, job.order))
        for job in ready:
            width = min(job.width, slots)
            try:
                token = os.read(tokens, width)
            except BlockingIOError:
                break
            if len(token) < width:
                os.write(tokens, token)
                break
            job.token = token
            job.begin = time.monotonic()
            with open(logs / f"{job.name}.out", "w") as out:
                job.process = subprocess.Popen(["bash", "-c", job.command], stdout=out,
                                               stderr=subprocess.STDOUT, env=environment,
                                               start_new_session=True)
            waiting.remove(job)
            running.append(job)

        # Refill the FIFO whenever nothing runs, because a make that was
        # killed can leave with tokens it took and the pool would then stall.
        if not running:
            try:
                while os.read(tokens, 64):
                    pass
            except BlockingIOError:
                pass
            os.write(tokens, b"+" * slots)
            if waiting and not ready:
                print("pool: jobs wait for jobs that are not listed as running")
                return 1
            continue

        # poll for a job that ended
        time.sleep(0.2)
        for job in list(running):
            pid, status, usage = os.wait4(job.process.pid, os.WNOHANG)
            if pid == 0:
                continue
            status = os.waitstatus_to_exitcode(status)
            seconds = time.monotonic() - job.begin
            processor = usage.ru_utime + usage.ru_stime
            running.remove(job)
            finished[job.name] = status
            os.write(tokens, job.token)
            if status != 0:
                failed += 1
            times.write(f"{job.name}\t{seconds:.1f}\t{processor:.1f}\t{status}\n")
            times.flush()
            print(f"pool: [{len(finished)}/{len(jobs)}] {job.name} "
                  f"{'done' if status == 0 else f'exit {status}'} in {seconds:.0f} s "
                  f"({processor:.0f} s of processor time): "
                  f"{last_line(logs / f'{job.name}.out')}", flush=True)

    os.close(tokens)
    fifo.unlink()
    print(f"pool: {len(jobs) - failed} of {len(jobs)} jobs exited 0 "
          f"in {time.monotonic() - begin:.0f} s", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
