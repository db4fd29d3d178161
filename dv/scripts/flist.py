import argparse
import pathlib
import sys


def expand(path, seen):
    for raw in pathlib.Path(path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            yield from expand(line[3:].strip(), seen)
        elif line not in seen:
            seen.add(line)
            yield line


parser = argparse.ArgumentParser(description="Flatten nested .f file lists")
parser.add_argument("filelist")
parser.add_argument("--no-checkers", action="store_true", help="drop bound checker files")
args = parser.parse_args()

files = [f for f in expand(args.filelist, set())
         if not (args.no_checkers and (f.endswith("_chk.sv") or "/sfec_chk_" in f))]
missing = [f for f in files if not pathlib.Path(f).is_file()]
if missing:
    sys.exit("missing files: " + " ".join(missing))
print("\n".join(files))
