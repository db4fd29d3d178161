import importlib
import sys
from collections import defaultdict

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrDLSCHInfo import getZarray, getZlist
from py3gpp.nrLDPCEncode import _load_basegraph
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateMatchPolar import subblock_interleaving

rate_recover_polar = importlib.import_module("py3gpp.nrRateRecoverPolar")

errors = []


def check(condition, message):
    if not condition:
        errors.append(message)


dump = defaultdict(dict)
counts = {}
for line in open(sys.argv[1]):
    fields = line.split()
    if not fields or fields[0].startswith("-"):
        continue
    kind = fields[0]
    if kind == "COUNT":
        counts[fields[1]] = int(fields[2])
    elif kind in ("Z", "REL", "SUB", "CRCIL"):
        dump[kind][int(fields[1])] = [int(v) for v in fields[2:]]
    elif kind in ("RV", "BG", "START", "DEGREE"):
        dump[kind][(int(fields[1]), int(fields[2]))] = [int(v) for v in fields[3:]]

# LIFTING SIZES
sets = {z: index for index, group in enumerate(getZarray()) for z in group}
expected = [(int(z), sets[int(z)]) for z in sorted(getZlist())]
check(counts.get("lifting") == len(expected), "lifting-size count")
for index, (z, set_index) in enumerate(expected):
    check(dump["Z"].get(index) == [z, set_index], f"lifting size {index}: {dump['Z'].get(index)}")

# RV START POINTS
# With Qm = 1 and the codeword holding its own indices, the first output is k0 = n * Z
for bgn, columns in ((1, 66), (2, 50)):
    z = 384
    codeword = np.arange(columns * z).reshape(-1, 1)
    for rv in range(4):
        k0 = int(nrRateMatchLDPC(codeword, 1, rv, "BPSK", 1)[0])
        check(dump["RV"].get((bgn, rv)) == [k0 // z], f"BG{bgn} RV{rv} start")

# BASE GRAPHS
for bgn, rows, columns in ((1, 46, 68), (2, 42, 52)):
    reference = [_load_basegraph(set_index, bgn) for set_index in range(8)]
    entries = counts.get(f"bg{bgn}")
    check(entries == int(np.sum(reference[0] >= 0)), f"BG{bgn} entry count {entries}")
    starts = [dump["START"].get((bgn, row), [None])[0] for row in range(rows + 1)]
    check(starts[0] == 0 and starts[rows] == entries, f"BG{bgn} row starts span")
    rebuilt = [np.full((rows, columns), -1.0) for _ in range(8)]
    for row in range(rows):
        degree = dump["DEGREE"].get((bgn, row), [None])[0]
        check(degree == int(np.sum(reference[0][row] >= 0)), f"BG{bgn} row {row} degree")
        if starts[row] is None or starts[row + 1] is None:
            check(False, f"BG{bgn} row {row} start missing")
            continue
        check(starts[row + 1] - starts[row] == degree, f"BG{bgn} row {row} start offsets")
        previous = -1
        for index in range(starts[row], starts[row + 1]):
            entry = dump["BG"].get((bgn, index))
            if entry is None or len(entry) != 9:
                check(False, f"BG{bgn} entry {index} missing")
                continue
            column = entry[0]
            check(column > previous, f"BG{bgn} row {row} columns not in order")
            previous = column
            for set_index in range(8):
                rebuilt[set_index][row, column] = entry[1 + set_index]
    for set_index in range(8):
        differ = np.argwhere(rebuilt[set_index] != reference[set_index])
        check(len(differ) == 0, f"BG{bgn} set {set_index} differs at {differ[:5].tolist()}")

# POLAR TABLES
check(counts.get("reliability") == len(frozen_pos_table), "reliability length")
for index, value in enumerate(frozen_pos_table):
    check(dump["REL"].get(index) == [int(value)], f"reliability {index}")

# Both of py3gpp's copies of the pattern, in its rate matcher and its rate recovery
pattern = subblock_interleaving(np.arange(32))
recover_pattern = rate_recover_polar.subblock_interleaving(np.arange(32))
for index in range(32):
    check(dump["SUB"].get(index) == [int(pattern[index])], f"sub-block pattern {index}")
    check(dump["SUB"].get(index) == [int(recover_pattern[index])],
          f"sub-block pattern {index} against py3gpp's rate recovery")

crc_pattern = polar_precode_interleave(164)
check(counts.get("crc_interleave") == len(crc_pattern), "CRC interleaver length")
for index, value in enumerate(crc_pattern):
    check(dump["CRCIL"].get(index) == [int(value)], f"CRC interleaver {index}")

total = sum(len(values) for values in dump.values())
graph_entries = sum(int(np.sum(_load_basegraph(0, bgn) >= 0)) for bgn in (1, 2))
expected_total = len(expected) + 8 + graph_entries + (46 * 2 + 1) + (42 * 2 + 1) + \
    len(frozen_pos_table) + 32 + len(crc_pattern)
check(total == expected_total, f"{total} entries read, expected {expected_total}")
for message in errors[:20]:
    print("FAIL:", message)
if errors:
    print(f"test-tables: 0 passed, 1 failed ({len(errors)} mismatches, {total} entries read)")
    sys.exit(1)
print(f"test-tables: {total} entries match py3gpp")
print("1 passed, 0 failed")
