import argparse
import hashlib
import pathlib
import re
import subprocess

# Fixed operator list, tried in this order; the first one found in the line's expression is used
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
    (" << ", " >> "),
    (" >> ", " << "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'1", "'0"),
    ("'0", "'1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]
DECLARATION = re.compile(r"^\s*((localparam|parameter|typedef|logic|wire|reg|bit|int|integer|genvar|"
                         r"input|output|inout|import|export|function|task|automatic)\b|(\w+::)?\w+_t\s*[\w\[])")
SKIPPED = re.compile(r"^\s*(\.|`|module|interface|package|endmodule|endpackage|endinterface|for\b|"
                     r"assert|assume|cover|\$)")
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+|[\w']+\s*:\s*)?"
                        r"(?:\{[^}]*\}|\w+(?:\[(?:[^\[\]]|\[[^\]]*\])*\]|\.\w+)*)\s*<?=)(?!=)(.*)$")
GENERATE = re.compile(r"\bbegin\s*:")
CONDITION = re.compile(r"\b(if|case)\s*\(")
CONTROL_WORDS = ("valid ready state busy done last first start pending active count ptr credit full "
                 "empty error take fire stall grant req request ack acked enable en select sel finish "
                 "issue accept push pop flush abort hold wait idle retire irq halt level room free head "
                 "tail turn pointer steps remaining stored occupancy awready wready arready rready "
                 "bready awvalid wvalid arvalid rvalid bvalid").split()


def code_lines(path):
    """Yield number, prefix, expression, suffix and statement of each line of run-time logic.

    Only the expression may be mutated: the right-hand side of an assignment, the condition of
    an if, or the whole of a continuation line.
    """
    lines = path.read_text().splitlines()
    functions = {}  # name: (first line, last line)
    for number, text in enumerate(lines):
        match = re.match(r"^\s*function\b.*?(\w+)\s*\(", text)
        if match:
            end = next(index for index in range(number, len(lines)) if "endfunction" in lines[index])
            functions[match.group(1)] = (number, end)
    constant = set()
    for _ in range(2):  # a function called only from declarations or constant functions
        for name, (first, last) in functions.items():
            calls = [index for index, text in enumerate(lines) if re.search(rf"\b{name}\s*\(", text)
                     and not first <= index <= last]
            if calls and all(DECLARATION.match(lines[index]) or GENERATE.search(lines[index]) or any(
                    functions[other][0] <= index <= functions[other][1] for other in constant)
                   for index in calls):
                constant.add(name)
    elaboration = {index for name in constant for index in range(functions[name][0],
                                                                  functions[name][1] + 1)}

    in_block_comment = in_header = in_declaration = False
    owner, statement_done = "", True
    for number, raw in enumerate(lines, 1):
        text = raw
        if in_block_comment:
            if "*/" not in text:
                continue
            text, in_block_comment = text.split("*/", 1)[1], False
        if "/*" in text:
            in_block_comment = "*/" not in text.split("/*", 1)[1]
            text = text.split("/*", 1)[0]
        text = text.split("//")[0].rstrip()
        if not text.strip() or number - 1 in elaboration:
            continue
        if re.match(r"^\s*(module|interface)\b", text):
            in_header = True
        if in_header:
            in_header = not re.search(r"\)\s*;\s*$", text)
            continue
        if in_declaration or DECLARATION.match(text):
            in_declaration = not text.endswith(";")
            continue
        if SKIPPED.match(text) or GENERATE.search(text):
            continue
        owner = text if statement_done else owner
        statement_done = bool(re.search(r"(;|\bbegin|\bend|\bendcase)$", text))
        condition = CONDITION.search(text)
        match = ASSIGNMENT.match(text)
        if condition:  # only the condition of a one-line if
            depth, end = 0, len(text)
            for index in range(condition.end() - 1, len(text)):
                depth += {"(": 1, ")": -1}.get(text[index], 0)
                if depth == 0:
                    end = index + 1
                    break
            yield number, "", text[:end], text[end:], owner
        elif match:
            yield number, match.group(1), match.group(2), "", owner
        else:
            yield number, "", text, "", owner


def in_width(text, position):
    """True inside a cast width, (Width + 1)'(value), or a repeat count, {(Width - 1) {bit}}."""
    depth = 0
    for index in range(position, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth < 0:
            return text[index + 1:].lstrip()[:1] in ("'", "{")
    return False


def mutate(prefix, expression, suffix):
    for old, new in OPERATORS:
        pattern = re.escape(old) + (r"(?![\w'])" if old[-1].isdigit() else "")
        for match in re.finditer(pattern, expression):
            if not in_width(expression, match.start()):
                return prefix + expression[:match.start()] + new + expression[match.end():] + suffix
    return None


def kind_of(owner):
    """Branch conditions and control signals (by the words of their names) are control logic."""
    match = ASSIGNMENT.match(owner)
    name = re.sub(r"\[[^\]]*\]", "", match.group(1)) if match else owner
    named = any(token == word or len(word) > 3 and token.startswith(word)
                for token in re.split(r"[^a-z]+", name.lower()) for word in CONTROL_WORDS)
    return "control" if CONDITION.search(owner) or named else "data"


parser = argparse.ArgumentParser(description="Draw one-line RTL faults for a unit")
parser.add_argument("unit")
parser.add_argument("count", type=int)
parser.add_argument("test")
parser.add_argument("--control", type=int, help="rows in control logic (default: half, rounded up)")
parser.add_argument("--seed", default="soltau-fec")
parser.add_argument("--table", default="dv/mutants/mutants.tsv")
parser.add_argument("--files", default="*.sv", help="file names to draw from (default: all)")
parser.add_argument("--work", default="build/mutants", help="folder for the candidate lists")
parser.add_argument("--list", action="store_true", help="print the candidates and stop")
parser.add_argument("--since", help="draw only from lines added or changed since this commit")
args = parser.parse_args()

table = pathlib.Path(args.table)
rows = table.read_text().splitlines() if table.is_file() else [
    "# Deliberate test bugs: run.py applies each row to a copy under build/mutants, never to the "
    "product RTL",
    "id\tunit\tfile\tline\tkind\told\tnew\ttest"]
drawn = {(row.split("\t")[2], row.split("\t")[5]) for row in rows[2:]}

generated = {"sfec_order_pkg.sv", "sfec_tables_pkg.sv"}
files = sorted(f for f in pathlib.Path("rtl", args.unit).glob(args.files)
               if "chk" not in f.name and f.name not in generated and not f.name.endswith("_if.sv"))


def changed_lines(path):
    diff = subprocess.run(["git", "diff", "-U0", args.since, "--", str(path)],
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for first, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        lines.update(range(int(first), int(first) + int(count or 1)))
    return lines


pool = {"control": [], "data": []}
for path in files:
    allowed = changed_lines(path) if args.since else None
    for number, prefix, expression, suffix, owner in code_lines(path):
        text = (prefix + expression + suffix).strip()
        if allowed is not None and number not in allowed:
            continue
        if mutate(prefix, expression, suffix) and (str(path), text) not in drawn:
            pool[kind_of(owner)].append(f"{path}\t{number}")
if args.list:
    for kind, lines in pool.items():
        print("\n".join(f"{kind}\t{line}" for line in lines))
    raise SystemExit(0)

build = pathlib.Path(args.work)
build.mkdir(parents=True, exist_ok=True)
control = (args.count + 1) // 2 if args.control is None else args.control
picked = []
for kind, want in (("control", control), ("data", args.count - control)):
    source = build / f"{args.unit}-{kind}.txt"
    source.write_text("".join(f"{line}\n" for line in pool[kind]))
    random = build / f"{args.unit}-{kind}.random"
    random.write_bytes(hashlib.shake_256(f"{args.seed}/{args.unit}/{kind}".encode()).digest(1 << 16))
    out = subprocess.run(["shuf", "-n", str(want), f"--random-source={random}", str(source)],
                         capture_output=True, text=True, check=True).stdout
    picked += [(kind, line) for line in out.splitlines() if line]

next_id = max([int(row.split("\t")[0][1:]) for row in rows[2:]] or [0]) + 1
for kind, line in picked:
    path, number = line.split("\t")
    for candidate, prefix, expression, suffix, _owner in code_lines(pathlib.Path(path)):
        if candidate == int(number):
            rows.append(f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind}\t"
                        f"{(prefix + expression + suffix).strip()}\t"
                        f"{mutate(prefix, expression, suffix).strip()}\t{args.test}")
            next_id += 1
table.write_text("\n".join(rows) + "\n")
