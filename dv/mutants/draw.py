import argparse
import pathlib
import re
import subprocess

# Fixed operator list, tried in this order on the drawn line; the first that applies is used.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + 1", " + 2"),
    (" - 1", " - 2"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|state|last|sop|eop|busy|done|error|full|empty)\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|function|localparam|parameter|typedef|logic|input|output|assert|assume|cover|\.)")


def candidates(files):
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.search(text) or "<=" not in text and "=" not in text and "if" not in text:
                continue
            body = text.split("//")[0]
            for old, new in OPERATORS:
                if old in body and not (old == "<=" and re.search(r"^\s*\w[\w\[\].]*\s*<=", body)
                                        and body.count("<=") == 1):
                    kind = "control" if CONTROL.search(body) else "data"
                    yield f"{path}\t{number}\t{kind}\t{old}\t{new}"
                    break


parser = argparse.ArgumentParser(description="Draw one-line RTL faults for a unit")
parser.add_argument("unit")
parser.add_argument("count", type=int)
parser.add_argument("test")
parser.add_argument("--seed", default="soltau-fec")
parser.add_argument("--table", default="dv/mutants/mutants.tsv")
args = parser.parse_args()

files = sorted(f for f in pathlib.Path("rtl", args.unit).glob("*.sv") if not f.name.endswith("_chk.sv"))
pool = pathlib.Path("build/mutants")
pool.mkdir(parents=True, exist_ok=True)
lines = list(candidates(files))
picked = []
for kind in ("control", "data"):
    subset = [line for line in lines if f"\t{kind}\t" in line]
    want = (args.count + 1) // 2 if kind == "control" else args.count // 2
    source = pool / f"{args.unit}-{kind}.txt"
    source.write_text("\n".join(subset) + "\n")
    seed_file = pool / "seed"
    seed_file.write_bytes((args.seed + args.unit + kind).encode() * 4096)
    out = subprocess.run(["shuf", "-n", str(want), f"--random-source={seed_file}", str(source)],
                         capture_output=True, text=True, check=True).stdout
    picked += [line for line in out.splitlines() if line]

table = pathlib.Path(args.table)
rows = table.read_text().splitlines() if table.is_file() else [
    "id\tunit\tfile\tline\tkind\told\tnew\ttest"]
next_id = len(rows)
for line in picked:
    path, number, kind, old, new = line.split("\t")
    text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
    body = text.split("//")[0]
    mutated = body.replace(old, new, 1)
    rows.append(f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind}\t{body.strip()}\t"
                f"{mutated.strip()}\t{args.test}")
    next_id += 1
table.write_text("\n".join(rows) + "\n")
