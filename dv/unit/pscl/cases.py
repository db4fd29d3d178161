import argparse
import os
import sys

import numpy as np
import py3gpp

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import sfec_model as model  # noqa: E402

parser = argparse.ArgumentParser()
parser.add_argument("--lanes", type=int, default=model.SHIPPED.pscl_lanes)
parser.add_argument("--max-log2n", type=int, default=model.SHIPPED.pscl_max_log2_n)
args = parser.parse_args()
sizes = model.BuildSizes(model.SHIPPED.lanes, args.lanes, args.max_log2n)
reduced = sizes != model.SHIPPED
max_n = 1 << args.max_log2n

rng = np.random.default_rng(20261221)
lines = []
covered = set()


def fits(kind):
    return len(kind) <= max_n


# Scaled to the channel's LLR unless a fixed scale is given. A small fixed scale keeps the
# magnitudes apart, so that the list decoder's choices depend on its rate-1 nodes.
def channel_llrs(bits, snr_db, scale=None):
    sigma = np.sqrt(0.5 / 10 ** (snr_db / 10))
    rx = (1 - 2 * bits.astype(float)) + sigma * rng.standard_normal(bits.size)
    return np.clip(np.round(rx * (scale or 4 / sigma ** 2)), -128, 127).astype(np.int8)


def codeword(name, a, e, snr_db=None, flags="", shape=None, scale=None):
    crc_len = 6 if a <= 19 else 11
    k = a + crc_len
    kind, mode = model.polar_construct_uci(a, k, e)
    payload = rng.integers(0, 2, a)
    c = np.asarray(py3gpp.nrCRCEncode(payload, str(crc_len))).reshape(-1).astype(np.uint8)
    _, channel = model.polar_encode_uci(a, k, e, c)
    if shape == "ties":
        flips = rng.random(e) < 0.08
        llrs = np.where((channel == 1) ^ flips, -8, 8).astype(np.int8)
    elif shape == "flips":
        flips = rng.random(e) < 0.15
        llrs = (np.where((channel == 1) ^ flips, -1, 1) * rng.integers(10, 32, e)).astype(np.int8)
    elif shape == "zero":
        llrs = np.zeros(e, np.int8)
    elif shape == "random":
        llrs = rng.integers(-128, 128, e).astype(np.int8)
    else:
        llrs = channel_llrs(channel, snr_db, scale)
    lam = model.polar_rate_recover_uci(a, k, e, llrs)
    if not fits(kind):
        return False
    has_pc = int(np.any(kind == model.POLAR_PC))
    log2_n = len(kind).bit_length() - 1
    covered.add((len(kind), has_pc))
    lines.append(f"C {name} {log2_n} {k} {int(crc_len == 11)} {has_pc} {flags or '-'}")
    lines.append("K " + "".join(str(x) for x in kind))
    lines.append("L " + "".join(f"{int(x) & 0xFF:02x}" for x in lam))
    return True


# The all-zero codeword, firm on the first E positions of the mother code and barely seen
# past them. A path that flips an early information bit falls more than 1,023 behind the
# best one before the list is full, so its metric saturates after the subtraction.
def strong_prefix(name, a, e):
    k = a + (6 if a <= 19 else 11)
    kind, _ = model.polar_construct_uci(a, k, e)
    if not fits(kind):
        return
    lam = np.where(np.arange(len(kind)) < e, 31, 1)
    lines.append(f"C {name} {len(kind).bit_length() - 1} {k} {int(k - a == 11)} 0 saturate")
    lines.append("K " + "".join(str(x) for x in kind))
    lines.append("L " + "".join(f"{int(x) & 0xFF:02x}" for x in lam))


# EVERY N, WITH AND WITHOUT PC BITS, HIGH AND LOW SNR
for a, e in ((12, 24), (12, 40), (19, 60), (19, 100), (12, 150), (19, 214), (19, 215), (12, 300), (12, 700),
             (20, 31), (20, 64), (40, 100), (60, 128), (100, 200), (100, 400), (200, 400), (150, 512),
             (200, 900), (500, 1024), (853, 1100), (1012, 1087)):
    codeword(f"a{a}_e{e}_high", a, e, snr_db=2.0)
    codeword(f"a{a}_e{e}_low", a, e, snr_db=-1.0 if e < 3 * a else -5.0)

# SORTER TIES, ALL-ZERO INPUT, METRICS PAST 1,023 BEFORE AND AFTER THE SUBTRACTION
codeword("ties_pc", 19, 120, shape="ties")
codeword("ties_rate1", 80, 128, shape="ties")
codeword("ties_n1024", 300, 1000, shape="ties")
codeword("zero_input", 40, 100, shape="zero")
codeword("big_metric", 300, 1000, flags="big", shape="random")
codeword("big_metric_flips", 300, 1000, flags="big", shape="flips")
strong_prefix("saturated_metric", 40, 100)

# RANDOM CODES
index = 0
while index < 40:
    a = int(rng.integers(12, 1013 if not reduced else min(120, max_n - 20)))
    k = a + (6 if a <= 19 else 11)
    e = int(rng.integers(k + 3, min(4 * k + 200, 3000 if not reduced else max_n)))
    index += codeword(f"random{index}_a{a}_e{e}", a, e, snr_db=float(rng.uniform(-6.0, 4.0)))

# RATE-1 NODES ABOVE THE BUILD'S LIMIT
# High-rate codes whose all-information nodes of 16 to 64 positions a reduced build splits, at
# N = 256 and, for a build of codes up to 128, at N = 128. Their own generator keeps the
# shipped list as it was.
if reduced:
    shipped_rng = rng
    rng = np.random.default_rng(20261222)
    if max_n >= 256:
        noisy, single, channel = ((122, 143), (203, 220), (230, 250)), ((80, 128), (180, 200)), (203, 220)
    else:
        noisy, single, channel = ((90, 110), (100, 120), (110, 127)), ((80, 128), (85, 100)), (100, 120)
    for a, e in noisy:
        for snr_db in (0.0, 2.0, 4.0):
            codeword(f"rate1_a{a}_e{e}_snr{snr_db:g}", a, e, snr_db=snr_db, scale=2.0)
    for a, e in single:
        codeword(f"rate1_a{a}_e{e}_snr1", a, e, snr_db=1.0, scale=2.0)
    codeword(f"rate1_a{channel[0]}_e{channel[1]}_channel", *channel, snr_db=3.0)
    codeword("rate1_ties", *channel, shape="ties")
    rng = shipped_rng

mother_sizes = [n for n in (32, 64, 128, 256, 512, 1024) if n <= max_n]
wanted = {(n, 0) for n in mother_sizes} | {(n, 1) for n in mother_sizes if n <= 256}
missing = wanted - covered
if missing:
    sys.exit(f"pscl cases miss N and PC combinations {sorted(missing)}")

# A reduced list must hold, for every other number of lanes, codewords that the model decodes
# otherwise with it, so that a decoder built with other lanes than the model's fails.
if reduced:
    words = [lines[i:i + 3] for i in range(0, len(lines), 3)]
    for other in (8, 16, 32, 64):
        other_sizes = sizes._replace(pscl_lanes=other)
        if other == args.lanes or args.max_log2n < other.bit_length() + 1:
            continue
        differ = 0
        for header, kind_line, llr_line in words:
            kind = np.array([int(x) for x in kind_line[2:]], np.uint8)
            lam = np.frombuffer(bytes.fromhex(llr_line[2:]), np.int8)
            crc11 = header.split()[4] == "1"
            ours = model.polar_decode(kind, lam, crc11, sizes)
            theirs = model.polar_decode(kind, lam, crc11, other_sizes)
            differ += any(not np.array_equal(x, y) for x, y in zip(ours, theirs))
        if differ < 3:
            sys.exit(f"pscl reduced cases: only {differ} codewords decode otherwise with {other} lanes")
        print(f"{differ} of {len(words)} codewords decode otherwise with {other} lanes", file=sys.stderr)

# CYCLE TARGET
# A reduced build reports the cycles of its largest code instead.
lines.append("P")
if not reduced:
    codeword("target_a300_e1000", 300, 1000, snr_db=1.0, flags="target")
    codeword("target_a300_e1000_noisy", 300, 1000, snr_db=-2.0, flags="target")
else:
    for a, e in ((19, max_n - 6), (40, max_n - 6)):
        if not codeword(f"largest_a{a}_e{e}", a, e, snr_db=1.0):
            sys.exit(f"pscl reduced cases: A = {a}, E = {e} does not fit")

print(f"S {args.lanes} {args.max_log2n}")
print("\n".join(lines))
