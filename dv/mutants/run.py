import argparse
import pathlib
import shutil
import subprocess

parser = argparse.ArgumentParser(description="Apply each planted fault to a copy and run its test")
parser.add_argument("--table", default="dv/mutants/mutants.tsv")
parser.add_argument("--units", nargs="*", help="only these units")
parser.add_argument("--timeout", type=int, default=1200)
args = parser.parse_args()

root = pathlib.Path.cwd()
rows = [line.split("\t") for line in pathlib.Path(args.table).read_text().splitlines()[1:] if line]
killed = survived = broken = 0
for ident, unit, path, number, _kind, old, new, test in rows:
    if args.units and unit not in args.units:
        continue
    copy = root / "build" / "mutants" / ident
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(root, copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = copy / path
    lines = target.read_text().splitlines(keepends=True)
    line = lines[int(number) - 1]
    if old not in line:
        print(f"{ident} GONE line no longer holds the drawn text")
        broken += 1
        continue
    indent = line[:len(line) - len(line.lstrip())]
    lines[int(number) - 1] = indent + new + "\n"
    target.write_text("".join(lines))
    log = copy / "mutant.log"
    files = subprocess.run(["python3", "dv/scripts/flist.py", "rtl/sfec_sim.f"], cwd=copy,
                           capture_output=True, text=True).stdout.split()
    build = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                            "--top-module", "sfec_top", "rtl/lint.vlt", *files], cwd=copy,
                           capture_output=True, text=True)
    if build.returncode != 0:
        broken += 1
        print(f"{ident} DOES NOT BUILD {path}:{number}")
        shutil.rmtree(copy, ignore_errors=True)
        continue
    try:
        with log.open("w") as out:
            result = subprocess.run(["make", "--no-print-directory", test], cwd=copy, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=args.timeout)
        if result.returncode == 0:
            survived += 1
            print(f"{ident} SURVIVED {unit} {path}:{number} ({test})")
        else:
            killed += 1
            print(f"{ident} killed by {test}")
    except subprocess.TimeoutExpired:
        broken += 1
        print(f"{ident} TIME-OUT (not a kill)")
    shutil.rmtree(copy, ignore_errors=True)

print(f"{killed} killed, {survived} survived, {broken} not run to a verdict")
raise SystemExit(1 if survived or broken else 0)
