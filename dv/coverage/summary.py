import argparse
import collections
import fnmatch
import pathlib
import re

parser = argparse.ArgumentParser(description="Line and branch coverage per unit from the data of every test")
parser.add_argument("--folder", required=True, help="folder that holds <target>.dat for every test")
parser.add_argument("--tests", required=True, help="test targets that must have written data")
parser.add_argument("--exclusions", required=True)
parser.add_argument("--plan", required=True, help="document that lists the cover points")
parser.add_argument("--target", type=float, default=90.0)
parser.add_argument("--missed", help="file for the source points no test reached")
parser.add_argument("--known", default="dv/known_failures.txt", help="failing tests, each with its reason")
args = parser.parse_args()

folder = pathlib.Path(args.folder)
exclusions = [line.split("\t", 1) for line in pathlib.Path(args.exclusions).read_text().splitlines()
              if line.strip() and not line.startswith("#")]
problems = []

# DATA FILES
# A test listed as a known failure stops before it writes its data. Its absence is reported
# with the reason and does not fail the check.
known = {}
if pathlib.Path(args.known).is_file():
    for line in pathlib.Path(args.known).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
tests = args.tests.split()
missing = [test for test in tests if not (folder / f"{test}.dat").is_file()]
for test in missing:
    if test in known:
        print(f"no coverage data from {test}, a known failure: {known[test]}")
missing = [test for test in missing if test not in known]
if missing:
    problems.append(f"no coverage data from {' '.join(missing)}")
if not tests:
    problems.append("no tests named")


def source_lines(text):
    for part in text.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


# MERGE
# A source point counts once however many instances carry it, and is hit if any instance
# in any test hits it. A line is hit if any line point that spans it is hit.
lines = collections.defaultdict(bool)
branches = collections.defaultdict(bool)
covers = collections.defaultdict(int)
for test in tests:
    path = folder / f"{test}.dat"
    if not path.is_file():
        continue
    for text in path.read_text().splitlines():
        if text.startswith("#"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            problems.append(f"{path.name}: unparsed line {text[:60]!r}")
            break
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        count = int(match.group(2))
        kind = fields.get("t", "")
        source = re.sub(r"^.*?(?=(rtl|dv)/)", "", fields.get("f", ""))
        if kind == "user":
            covers[fields.get("o", "")] += count
        elif kind == "line":
            for line in source_lines(fields.get("S", fields["l"])):
                lines[(source, line)] |= count > 0
        elif kind == "branch":
            branches[(source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] |= count > 0
        else:
            problems.append(f"{path.name}: point of unknown type {kind!r}")
            break

# FIGURES PER UNIT
def reason_for(source):
    return next((reason for pattern, reason in exclusions if fnmatch.fnmatch(source, pattern)), None)


units = collections.defaultdict(lambda: [0, 0, 0, 0])
excluded = collections.Counter()
missed = []
for column, points in ((0, lines), (2, branches)):
    for key, hit in points.items():
        reason = reason_for(key[0])
        if reason:
            excluded[reason] += 1
            continue
        unit = key[0].split("/")[1] if key[0].startswith("rtl/") else key[0]
        units[unit][column] += hit
        units[unit][column + 1] += 1
        if not hit:
            missed.append(("line" if column == 0 else "branch", *key))


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


print(f"{'unit':<8} {'lines':>7} {'hit':>7} {'%':>6}  {'branches':>8} {'hit':>7} {'%':>6}")
for unit, (line_hit, line_total, branch_hit, branch_total) in sorted(units.items()):
    print(f"{unit:<8} {line_total:>7} {line_hit:>7} {percent(line_hit, line_total):>6.1f}  "
          f"{branch_total:>8} {branch_hit:>7} {percent(branch_hit, branch_total):>6.1f}")
line_hit, line_total, branch_hit, branch_total = (sum(value[i] for value in units.values()) for i in range(4))
line_figure = percent(line_hit, line_total)
branch_figure = percent(branch_hit, branch_total)
print(f"{'total':<8} {line_total:>7} {line_hit:>7} {line_figure:>6.1f}  "
      f"{branch_total:>8} {branch_hit:>7} {branch_figure:>6.1f}  (target {args.target:.0f}% of each)")
for reason, count in sorted(excluded.items()):
    print(f"excluded: {count} points, {reason}")
if args.missed:
    pathlib.Path(args.missed).write_text("".join(" ".join(str(item) for item in point) + "\n"
                                                 for point in sorted(missed)))

if line_figure < args.target:
    problems.append(f"lines at {line_figure:.1f}%")
if branch_figure < args.target:
    problems.append(f"branches at {branch_figure:.1f}%")

# COVER POINTS
planned = sorted(set(re.findall(r"``(c_\w+)``", pathlib.Path(args.plan).read_text())))
if not planned:
    problems.append("no cover points in the plan")
for name in planned:
    count = sum(value for key, value in covers.items() if key == name or key.endswith("." + name))
    present = any(key == name or key.endswith("." + name) for key in covers)
    print(f"cover {name}: {count if present else 'not in the build'}")
    if not count:
        problems.append(f"cover point {name} missed")

if problems:
    print("coverage check failed: " + "; ".join(problems))
    raise SystemExit(1)
print("coverage check passed")
