import argparse
import os
import sys

import numpy as np
import py3gpp

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import sfec_model as model  # noqa: E402

parser = argparse.ArgumentParser()
parser.add_argument("--lanes", type=int, default=64)
parser.add_argument("--max-n", type=int, default=1024)
args = parser.parse_args()
reduced = args.lanes != 64 or args.max_n != 1024

rng = np.random.default_rng(20261221)
lines = []
covered = set()


# A decoder with fewer lanes takes rate-1 nodes only up to one word, where the model takes
# them up to 64 positions. Codes with a larger all-information node differ, so they are left
# out of reduced case lists.
def fits(kind):
    if len(kind) > args.max_n:
        return False
    if np.any(kind == model.POLAR_PC) or args.lanes >= 64:
        return True
    blocks = (kind == model.POLAR_INFO).reshape(-1, min(2 * args.lanes, len(kind)))
    return not np.any(np.all(blocks, axis=1))


def channel_llrs(bits, snr_db):
    sigma = np.sqrt(0.5 / 10 ** (snr_db / 10))
    rx = (1 - 2 * bits.astype(float)) + sigma * rng.standard_normal(bits.size)
    return np.clip(np.round(rx * 4 / sigma ** 2), -128, 127).astype(np.int8)


def codeword(name, a, e, snr_db=None, flags="", shape=None):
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
        llrs = channel_llrs(channel, snr_db)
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
    a = int(rng.integers(12, 1013 if not reduced else 120))
    k = a + (6 if a <= 19 else 11)
    e = int(rng.integers(k + 3, min(4 * k + 200, 3000 if not reduced else args.max_n)))
    index += codeword(f"random{index}_a{a}_e{e}", a, e, snr_db=float(rng.uniform(-6.0, 4.0)))

sizes = [n for n in (32, 64, 128, 256, 512, 1024) if n <= args.max_n]
wanted = {(n, 0) for n in sizes} | {(n, 1) for n in sizes if n <= 256}
missing = wanted - covered
if missing:
    sys.exit(f"pscl cases miss N and PC combinations {sorted(missing)}")

# CYCLE TARGET
# A reduced build reports the cycles of its largest code instead.
lines.append("P")
if not reduced:
    codeword("target_a300_e1000", 300, 1000, snr_db=1.0, flags="target")
    codeword("target_a300_e1000_noisy", 300, 1000, snr_db=-2.0, flags="target")
else:
    for a, e in ((19, 250), (40, 250)):
        if not codeword(f"largest_a{a}_e{e}", a, e, snr_db=1.0):
            sys.exit(f"pscl reduced cases: A = {a}, E = {e} does not fit")

print("\n".join(lines))
