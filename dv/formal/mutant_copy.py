import argparse
import pathlib
import re

parser = argparse.ArgumentParser(description="Write one planted fault's file with its module renamed")
parser.add_argument("ident")
parser.add_argument("output")
parser.add_argument("--table", default="dv/mutants/mutants.tsv")
args = parser.parse_args()

rows = [line.split("\t") for line in pathlib.Path(args.table).read_text().splitlines()[2:] if line]
row = next((row for row in rows if row[0] == args.ident), None)
if row is None:
    raise SystemExit(f"{args.ident}: no such row")
_ident, _unit, path, number, _kind, old, new = row[:7]

# The line is taken at the nearest place holding its text, as the planted-fault runner does
lines = pathlib.Path(path).read_text().splitlines(keepends=True)
found = sorted((abs(index + 1 - int(number)), index) for index, line in enumerate(lines)
               if line.split("//")[0].strip() == old)
if not found or len(found) > 1 and found[0][0] == found[1][0]:
    raise SystemExit(f"{args.ident}: line not found in {path}")
index = found[0][1]
line = lines[index]
lines[index] = line[:len(line) - len(line.lstrip())] + new + "\n"

module = pathlib.Path(path).stem
text = re.sub(rf"\bmodule\s+{module}\b", f"module {module}_mutant", "".join(lines), count=1)
pathlib.Path(args.output).parent.mkdir(parents=True, exist_ok=True)
pathlib.Path(args.output).write_text(text)
