#!/usr/bin/env python3
"""Write a copy of a planted fault's file with the fault applied and its module renamed."""
import argparse
import pathlib

parser = argparse.ArgumentParser()
parser.add_argument("ident")
parser.add_argument("output")
parser.add_argument("--table", default="dv/mutants/mutants.tsv")
args = parser.parse_args()

rows = [line.split("\t") for line in pathlib.Path(args.table).read_text().splitlines()
        if line.startswith(args.ident + "\t")]
if len(rows) != 1:
    raise SystemExit(f"{args.ident}: expected one row in {args.table}")
_ident, _unit, path, line, _kind, old, new, _test = rows[0]

lines = pathlib.Path(path).read_text().splitlines(keepends=True)
index = int(line) - 1
if lines[index].count(old) != 1:
    raise SystemExit(f"{args.ident}: line {line} of {path} does not hold the text to replace")
lines[index] = lines[index].replace(old, new)

# The copy sits beside the original in one elaboration, so its module takes the fault's name
module = pathlib.Path(path).stem
renamed = [text.replace(f"module {module}", f"module {module}_{args.ident.lower()}", 1)
           if text.startswith(f"module {module}") else text for text in lines]
if renamed == lines:
    raise SystemExit(f"{args.ident}: no module {module} in {path}")
pathlib.Path(args.output).write_text("".join(renamed))
