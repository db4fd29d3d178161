import argparse
import collections
import fnmatch
import pathlib
import re

parser = argparse.ArgumentParser(description="Line and branch coverage per unit from merged data")
parser.add_argument("data")
parser.add_argument("--exclusions", required=True)
parser.add_argument("--plan", required=True, help="document that lists the cover points")
parser.add_argument("--target", type=float, default=90.0)
args = parser.parse_args()

exclusions = [line.split("\t") for line in pathlib.Path(args.exclusions).read_text().splitlines()
              if line.strip()]

# A source point counts once however many instances carry it, and is hit if any instance hits it
lines = collections.defaultdict(int)
covers = collections.defaultdict(int)
for text in pathlib.Path(args.data).read_text().splitlines():
    match = re.match(r"C '(.*)' (\d+)$", text)
    if not match:
        continue
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
    count = int(match.group(2))
    if fields.get("page", "").startswith("v_user"):
        name = fields.get("o", "")
        covers[name] = max(covers[name], count)
        continue
    key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
    lines[key] = max(lines[key], count)

units = collections.defaultdict(lambda: [0, 0])
excluded = collections.Counter()
for (path, _line, _column, _kind), count in lines.items():
    path = re.sub(r"^.*?(?=(rtl|dv)/)", "", path)
    reason = next((reason for pattern, reason in exclusions if fnmatch.fnmatch(path, pattern)), None)
    if reason:
        excluded[reason] += 1
        continue
    unit = path.split("/")[1] if path.startswith("rtl/") else path
    units[unit][0] += count > 0
    units[unit][1] += 1

print(f"{'unit':<12} {'points':>8} {'hit':>8} {'coverage':>9}")
for unit, (hit, total) in sorted(units.items()):
    print(f"{unit:<12} {total:>8} {hit:>8} {100.0 * hit / total:>8.1f}%")
hit = sum(value[0] for value in units.values())
total = sum(value[1] for value in units.values())
figure = 100.0 * hit / total if total else 0.0
print(f"{'total':<12} {total:>8} {hit:>8} {figure:>8.1f}%  (target {args.target:.0f}%)")
for reason, count in excluded.items():
    print(f"excluded: {count} points, {reason}")

# COVER POINTS
planned = sorted(set(re.findall(r"``(c_\w+)``", pathlib.Path(args.plan).read_text())))
missed = []
for name in planned:
    count = next((value for key, value in covers.items() if key.endswith(name)), None)
    print(f"cover {name}: {'not in the build' if count is None else count}")
    if not count:
        missed.append(name)

if figure < args.target or missed or not planned:
    print(f"coverage below target: {figure:.1f}% of lines and branches"
          + (f", cover points missed: {' '.join(missed)}" if missed else "")
          + ("" if planned else ", no cover points in the plan"))
    raise SystemExit(1)
