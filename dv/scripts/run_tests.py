import argparse
import concurrent.futures
import os
import pathlib
import shlex
import signal
import subprocess
import threading
import time


def known_failures(path):
    known = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def stop(group):
    try:
        os.killpg(group, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run(target, log_dir, timeout, make_args):
    """Run one target and return its verdict, wall time and processor time."""
    log = log_dir / f"{target}.log"
    start = time.monotonic()
    with log.open("w") as out:
        process = subprocess.Popen(["make", "--no-print-directory", *make_args, target], stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        timer = threading.Timer(timeout, stop, (process.pid,))
        timer.start()
        _pid, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        passed = process.returncode == 0
        if time.monotonic() - start >= timeout:
            out.write(f"\ntime-out after {timeout} s\n")
            passed = False
    return target, passed, time.monotonic() - start, usage.ru_utime + usage.ru_stime, log


parser = argparse.ArgumentParser(description="Run make test targets and count the results")
parser.add_argument("targets", nargs="+")
parser.add_argument("--last", action="append", default=[],
                    help="a target run once every other target has finished, such as a coverage merge")
parser.add_argument("--known", default="dv/known_failures.txt")
parser.add_argument("--timeout", type=int, default=1200)
parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
parser.add_argument("--logs", default="build/logs")
parser.add_argument("--make-args", default="", help="variables passed to every make run")
args = parser.parse_args()

log_dir = pathlib.Path(args.logs)
log_dir.mkdir(parents=True, exist_ok=True)
known = known_failures(pathlib.Path(args.known))
passed = failed = expected = 0
total_processor = 0.0
start = time.monotonic()


def report(result):
    global passed, failed, expected, total_processor
    target, ok, seconds, processor, log = result
    total_processor += processor
    if ok:
        passed += 1
        note = " (listed as a known failure, now passing)" if target in known else ""
        print(f"PASS {target} {seconds:.0f} s, {processor:.0f} s processor{note}", flush=True)
    elif target in known:
        expected += 1
        print(f"KNOWN FAIL {target} {seconds:.0f} s, {processor:.0f} s processor: {known[target]} (log {log})",
              flush=True)
    else:
        failed += 1
        print(f"FAIL {target} {seconds:.0f} s, {processor:.0f} s processor (log {log})", flush=True)
        print("".join(log.read_text().splitlines(keepends=True)[-25:]), flush=True)


# Targets start in the order given, so the longest should come first
with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
    jobs = [pool.submit(run, t, log_dir, args.timeout, shlex.split(args.make_args))
            for t in args.targets]
    for job in concurrent.futures.as_completed(jobs):
        report(job.result())
for target in args.last:
    report(run(target, log_dir, args.timeout, shlex.split(args.make_args)))

print(f"{time.monotonic() - start:.0f} s, {total_processor / 60:.1f} processor-minutes in all targets")
if expected:
    print(f"{expected} known failures, each listed with its reason in the README")
print(f"{passed} passed, {failed} failed")
raise SystemExit(1 if failed else 0)
