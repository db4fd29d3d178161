import argparse
import concurrent.futures
import fcntl
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import time

parser = argparse.ArgumentParser(description="Apply each planted fault to a copy and run its test")
parser.add_argument("--table", default="dv/mutants/mutants.tsv")
parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
parser.add_argument("--results", help="results file (default: build/mutants/results-<units>.tsv)")
parser.add_argument("--units", nargs="*", help="only these units")
parser.add_argument("--ids", nargs="*", help="only these rows")
parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
parser.add_argument("--timeout", type=int,
                    help="seconds per run (default: four times the clean run, or 1800 without it)")
parser.add_argument("--work", default="build/mutants", help="folder for the copies")
parser.add_argument("--model", help="built model folder to share instead of building one")
parser.add_argument("--no-clean", action="store_true",
                    help="skip the clean runs, whose tests the caller runs itself")
parser.add_argument("--relocate", action="store_true", help="write moved line numbers to the table")
parser.add_argument("--keep", action="store_true", help="keep the copies")
parser.add_argument("--ccache", help="compiler cache folder for the copies' C++ builds")
parser.add_argument("--warm", help="make target built once in a clean copy to fill the compiler cache")
parser.add_argument("--warm-only", action="store_true", help="fill the compiler cache and stop")
parser.add_argument("--make-args", nargs="*", default=[],
                    help="variables for every make run in a copy, such as the caller's COVERAGE=1")
args = parser.parse_args()

root = pathlib.Path.cwd()
work = root / args.work
name = "-".join(args.units or ["all"])
rows = [line.split("\t") for line in pathlib.Path(args.table).read_text().splitlines()[2:] if line]
rows = [row for row in rows if (not args.units or row[1] in args.units)
        and (not args.ids or row[0] in args.ids)]
if not rows:
    raise SystemExit("mutants: no rows drawn for these units")
waivers = {}
PROOFS = ("eqy", "sby")
if pathlib.Path(args.waivers).is_file():
    for line in pathlib.Path(args.waivers).read_text().splitlines()[1:]:
        ident, basis, reason = line.split("\t")
        waivers[ident] = (basis, reason)
# A caller's BUILD reaches run.py through make's environment. It is left out, so every copy
# builds in its own build folder, the one the warm target and the build logs are looked up in.
# A proof run in the tree itself keeps it.
environment = {key: value for key, value in os.environ.items()
               if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "BUILD")}
caller_build = [f"BUILD={os.environ['BUILD']}"] if os.environ.get("BUILD") else []
# With the tree's root as ccache's base folder, a compiler run in a copy's build folder sees
# the same relative paths as in the tree's own, so a copy reuses every object that the caller's
# clean build with the same make variables left in the cache, and recompiles only the files its
# fault changes. The top's Verilator flags (TOPTB_FLAGS) come from the caller's environment and
# are not set here, because a copy built with other flags than the clean top misses the cache
# in every file.
if args.ccache:
    environment.update(OBJCACHE="ccache", CCACHE_DIR=str(pathlib.Path(args.ccache).resolve()),
                       CCACHE_BASEDIR=str(root), CCACHE_NOHASHDIR="1", CCACHE_MAXSIZE="8G")


def copy_tree(destination):
    """Copy the tree without its history and build folders, the copies' own among them."""
    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(root, destination, symlinks=True,
                    ignore=lambda folder, names: [name for name in names if folder == str(root)
                                                  and (name == ".git" or name.startswith("build")
                                                       and (root / name).is_dir())])


def run(copy, command, limit, log_name):
    """Return the exit code, or None when the command ran past the limit."""
    with (copy / log_name).open("w") as log:
        process = subprocess.Popen(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def run_make(copy, target, limit):
    return run(copy, ["make", "--no-print-directory", *args.make_args, target], limit, f"{target}.log")


def formal_catch(copy, test):
    """Return the failed assertion of a formal job, or None after a pass, an error or a time-out."""
    log = copy / "build" / "formal" / f"{test.removeprefix('formal-')}.log"
    text = log.read_text() if log.is_file() else ""
    if re.search(r"DONE \((ERROR|TIMEOUT|UNKNOWN)", text):
        return None
    # A task that expects to fail ends with rc=0, so its assertion is not a catch
    failed = set(re.findall(r"\[([^]]+)\] DONE \(FAIL, rc=2\)", text))
    return next((line for task, line in re.findall(r"\[([^]]+)\] summary: +(failed assertion .*)", text)
                 if task in failed), None)


def build_failed(copy, test):
    if test.startswith("formal-"):
        return formal_catch(copy, test) is None
    logs = (copy / "build" / test.removeprefix("test-")).glob("**/build.log")
    return any("%Error" in log.read_text() or ": error:" in log.read_text() for log in logs)


# CLEAN COPY
# The model library is built once and shared by every copy through a link. Without a clean
# run the unmodified tree is the reference for eqy, and its tests are the caller's to run.
tests = sorted({row[7] for row in rows})
if args.no_clean:
    base = root
    limits = {test: args.timeout or 1800 for test in tests}
else:
    base = work / f"base-{name}"
    copy_tree(base)
model = pathlib.Path(args.model).resolve() if args.model else base / "build" / "model"
if args.model and not args.no_clean:
    (base / "build").mkdir()
    (base / "build" / "model").symlink_to(model)
elif not args.model and run_make(base, "model-lib", 600) != 0:
    raise SystemExit("mutants: the reference model library does not build")


def clean_run(test):
    start = time.time()
    return run_make(base, test, 1800), time.time() - start


if not args.no_clean:
    limits = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test, (code, seconds) in zip(tests, pool.map(clean_run, tests)):
            print(f"clean {test}: {'passes' if code == 0 else 'FAILS'} in {seconds:.0f} s",
                  flush=True)
            limits[test] = (args.timeout or max(300, 4 * int(seconds))) if code == 0 else None


def prove(copy, basis):
    """Run the row's eqy proof against the unmodified tree, or its SymbiYosys job in that tree."""
    if basis == "sby":
        target = f"formal-{copy.name.lower()}"
        build = caller_build if base == root else []
        return run(copy, ["make", "--no-print-directory", "-C", str(base), *build, *args.make_args,
                          target], 1800, f"{target}.log") == 0
    (copy / "gold").symlink_to(base)
    return run(copy, ["eqy", "-j", "2", "-f", f"dv/mutants/eqy/{copy.name}.eqy", "-d",
                      "build/eqy"], 1800, "eqy.log") == 0


# COMPILER CACHE
def warm_cache():
    """Build the warm target once in a clean copy, under a lock that parallel runs share."""
    digest = hashlib.sha256(" ".join(args.make_args + [environment.get("TOPTB_FLAGS", "")]).encode())
    for path in sorted(root.glob("rtl/**/*")) + [root / "dv/tb/top.mk"]:
        if path.is_file():
            digest.update(path.as_posix().encode() + path.read_bytes())
    stamp = work / "warm.done"
    work.mkdir(parents=True, exist_ok=True)
    with (work / "warm.lock").open("w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.is_file() and stamp.read_text() == digest.hexdigest():
            return
        copy = work / "warm"
        copy_tree(copy)
        (copy / "build").mkdir()
        (copy / "build" / "model").symlink_to(model)
        start = time.time()
        code = run(copy, ["make", "--no-print-directory", *args.make_args, args.warm], 3600, "warm.log")
        print(f"compiler cache filled by {args.warm} in {time.time() - start:.0f} s", flush=True)
        if code != 0:
            raise SystemExit(f"mutants: {args.warm} does not build on the clean tree (log {copy}/warm.log)")
        shutil.rmtree(copy, ignore_errors=True)
        stamp.write_text(digest.hexdigest())


if args.ccache and args.warm:
    warm_cache()
if args.warm_only:
    raise SystemExit(0)


# MUTANTS
def run_mutant(row):
    ident, _unit, path, number, _kind, old, new, test = row[:8]
    if limits[test] is None:
        return "no-verdict", 0, "clean run fails", number
    copy = work / ident
    copy_tree(copy)
    (copy / "build").mkdir()
    (copy / "build" / "model").symlink_to(model)
    target = copy / path
    lines = target.read_text().splitlines(keepends=True)
    code = [line.split("//")[0].strip() for line in lines]
    # A line that moved is taken at the nearest place that holds its text, if that is unique
    found = sorted((abs(index + 1 - int(number)), index) for index, text in enumerate(code)
                   if text == old)
    if not found or len(found) > 1 and found[0][0] == found[1][0]:
        shutil.rmtree(copy, ignore_errors=True)
        return "gone", 0, "line no longer in the file", number
    number = str(found[0][1] + 1)
    line = lines[found[0][1]]
    lines[found[0][1]] = line[:len(line) - len(line.lstrip())] + new + "\n"
    target.write_text("".join(lines))
    start = time.time()

    # A fault proved equivalent cannot be caught, so its test is not run
    basis = waivers.get(ident, ("",))[0]
    proved = basis in PROOFS and prove(copy, basis)
    result = 0 if proved else run_make(copy, test, limits[test])
    seconds = time.time() - start
    if proved:
        verdict, note = "equivalent", f"{basis} proves it"
    elif result is None:
        verdict, note = "no-verdict", f"time-out after {limits[test]} s"
    elif result == 0 and basis in PROOFS:
        verdict, note = "survived", f"{basis} does not prove it"
    elif result == 0:
        verdict, note = "survived", waivers.get(ident, ("", ""))[1]
    elif build_failed(copy, test):
        verdict, note = "no-build", ""
    elif test.startswith("formal-"):
        verdict, note = "killed", formal_catch(copy, test)[:200]
    else:
        log = (copy / f"{test}.log").read_text().splitlines() or [""]
        # The harness's own notes may name injected errors, so a failure line is looked for first
        first = next((text for text in log if re.search(r"^FAIL|%Error|%Fatal|^ERROR", text)), None)
        first = first or next((text for text in log if re.search(r"error|fail|mismatch|watchdog|timeout|"
                                                                 r"expected", text, re.IGNORECASE)), log[-1])
        verdict, note = "killed", first.strip()[:200]
    if not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return verdict, seconds, note, number


results = []
moved = {}
with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
    for row, (verdict, seconds, note, number) in zip(rows, pool.map(run_mutant, rows)):
        print(f"{row[0]} {row[1]} {verdict} ({seconds:.0f} s) {note}", flush=True)
        results.append(f"{row[0]}\t{row[1]}\t{row[7]}\t{verdict}\t{seconds:.0f}\t{note}")
        if number != row[3]:
            moved[row[0]] = number

# The table follows lines that moved
for ident, number in moved.items():
    print(f"{ident} found at line {number}", flush=True)
if moved and args.relocate:
    table = pathlib.Path(args.table).read_text().splitlines()
    for index, line in enumerate(table[2:], 2):
        fields = line.split("\t")
        fields[3] = moved.get(fields[0], fields[3])
        table[index] = "\t".join(fields)
    pathlib.Path(args.table).write_text("".join(f"{line}\n" for line in table))

# Rows of other runs in the same results file are kept
output = pathlib.Path(args.results or work / f"results-{name}.tsv")
output.parent.mkdir(parents=True, exist_ok=True)
merged = {line.split("\t")[0]: line for line in
          (output.read_text().splitlines()[1:] if output.is_file() else [])}
merged.update({line.split("\t")[0]: line for line in results})
output.write_text("id\tunit\ttest\tverdict\tseconds\tnote\n"
                  + "".join(f"{merged[key]}\n" for key in sorted(merged)))

# VERDICT
# A survivor passes only with a waiver; at most two waivers may rest on an argument alone.
verdicts = [line.split("\t") for line in results]
unexplained = [v[0] for v in verdicts if v[3] == "survived"
               and waivers.get(v[0], ("eqy",))[0] in PROOFS]
unrun = [v[0] for v in verdicts if v[3] in ("no-verdict", "no-build", "gone")]
argued = [ident for ident, (basis, _reason) in waivers.items() if basis not in PROOFS]
killed = sum(v[3] == "killed" for v in verdicts)
proved = sum(v[3] == "equivalent" for v in verdicts)
print(f"{killed} killed, {proved} proved equivalent, "
      f"{len(verdicts) - killed - proved - len(unrun)} survived ({len(unexplained)} unexplained), "
      f"{len(unrun)} without a verdict {' '.join(unrun)}")
if len(argued) > 2:
    print(f"more than two argued waivers: {' '.join(argued)}")
raise SystemExit(1 if unexplained or unrun or len(argued) > 2 else 0)
