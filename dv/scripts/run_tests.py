import argparse
import concurrent.futures
import os
import pathlib
import subprocess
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


def run(target, log_dir, timeout):
    log = log_dir / f"{target}.log"
    start = time.monotonic()
    with log.open("w") as out:
        try:
            result = subprocess.run(["make", "--no-print-directory", target], stdout=out,
                                    stderr=subprocess.STDOUT, timeout=timeout)
            passed = result.returncode == 0
        except subprocess.TimeoutExpired:
            out.write(f"\ntime-out after {timeout} s\n")
            passed = False
    return target, passed, time.monotonic() - start, log


parser = argparse.ArgumentParser(description="Run make test targets and count the results")
parser.add_argument("targets", nargs="+")
parser.add_argument("--known", default="dv/known_failures.txt")
parser.add_argument("--timeout", type=int, default=1200)
parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
args = parser.parse_args()

log_dir = pathlib.Path("build/logs")
log_dir.mkdir(parents=True, exist_ok=True)
known = known_failures(pathlib.Path(args.known))
passed = failed = expected = 0

with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
    jobs = [pool.submit(run, t, log_dir, args.timeout) for t in args.targets]
    for job in concurrent.futures.as_completed(jobs):
        target, ok, seconds, log = job.result()
        if ok:
            passed += 1
            note = " (listed as a known failure, now passing)" if target in known else ""
            print(f"PASS {target} {seconds:.0f} s{note}", flush=True)
        elif target in known:
            expected += 1
            print(f"KNOWN FAIL {target}: {known[target]} (log {log})", flush=True)
        else:
            failed += 1
            print(f"FAIL {target} (log {log})", flush=True)
            print("".join(log.read_text().splitlines(keepends=True)[-25:]), flush=True)

if expected:
    print(f"{expected} known failures, each listed with its reason in the README")
print(f"{passed} passed, {failed} failed")
raise SystemExit(1 if failed else 0)
