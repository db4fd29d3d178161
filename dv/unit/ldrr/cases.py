import math
import sys

import numpy as np
from py3gpp import nrDLSCHInfo, nrRateRecoverLDPC

MODULATIONS = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
LIFTING_SIZES = sorted({a * 2**j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8)
                        if a * 2**j <= 384})
RV_STARTS = {0: (0, 17, 33, 56), 1: (0, 13, 25, 43)}

rng = np.random.default_rng(20261220)
next_addr = 0x10_0000_0013
out = []


def lifting_set(z):
    for index, a in enumerate((2, 3, 5, 7, 9, 11, 13, 15)):
        if z % a == 0 and (z // a) & (z // a - 1) == 0:
            return index
    raise ValueError(z)


def k0_of(bg, rv, ncb, z):
    n = 66 * z if bg == 0 else 50 * z
    return (RV_STARTS[bg][rv] * ncb // n) * z


def block_sizes(g, c, qm, layers):
    step = qm * layers
    symbols = g // step
    sizes = []
    for r in range(c):
        if r <= c - 1 - (symbols % c):
            sizes.append(step * (symbols // c))
        else:
            sizes.append(step * -(-symbols // c))
    return sizes


def reach(k0, e, ncb, fs, fe):
    """Smallest x <= Ncb with E non-filler positions from k0 up to x, or Ncb on a wrap."""
    position, count = k0, 0
    while count < e:
        if position >= ncb:
            return ncb
        if not fs <= position < fe:
            count += 1
        position += 1
    return position


def rows_for(bg, span, z):
    kb = 22 if bg == 0 else 10
    rows = math.ceil((span + 2 * z) / z) - kb
    return max(4, min(rows, 46 if bg == 0 else 42))


def add_job(tag, bg, z, k_prime, ncb, rv, qm, sizes, llr_limit=127, skip=False, abort=False,
            error_block=None, error_offset=None, reference=None, values=None):
    """Appends one job; reference holds py3gpp's values per block or None."""
    # A J line, then per block a B line of command fields, an L line of LLR bytes in hex and,
    # when checked against py3gpp, an R line of its circular buffer (F marks a filler)
    global next_addr
    k = (22 if bg == 0 else 10) * z
    fs, fe = k_prime - 2 * z, k - 2 * z
    k0 = k0_of(bg, rv, ncb, z)
    span = max(reach(k0, e, ncb, fs, fe) for e in sizes)
    rows = rows_for(bg, span, z)
    base = next_addr
    next_addr += sum(sizes) + 8192 + int(rng.integers(0, 4096))
    llrs = []
    error_addr = 0
    offset = 0
    for r, e in enumerate(sizes):
        if values is None:
            block = rng.integers(-llr_limit, llr_limit + 1, size=e)
        else:
            block = values[offset:offset + e]
        llrs.append(np.clip(block, -128, 127))
        if r == error_block:
            error_addr = base + offset + (e // 2 if error_offset is None else error_offset)
        offset += e
    out.append(f"J {tag} {error_addr:x}")
    offset = 0
    for r, e in enumerate(sizes):
        fields = {
            "job": tag, "index": r, "first": int(r == 0), "last": int(r == len(sizes) - 1),
            "skip": int(skip), "abort": int(abort), "base_graph": bg, "z": z,
            "z_set": lifting_set(z), "k_prime": k_prime, "k": k, "ncb": ncb, "k0": k0,
            "e": e, "qm": qm, "rows": rows, "max_iter": int(rng.integers(1, 21)),
            "early_term": int(rng.integers(0, 2)), "crc_sel": int(rng.integers(0, 3)),
            "harq_combine": int(rng.integers(0, 2)), "harq_writeback": int(rng.integers(0, 2)),
            "stored_span": int(rng.integers(0, ncb + 1)), "new_span": span,
            "llr_addr": base + offset, "harq_addr": int(rng.integers(0, 1 << 34)) << 6,
            "harq_region_end": int(rng.integers(0, 1 << 40)),
        }
        out.append("B " + " ".join(f"{key}={value}" for key, value in fields.items()))
        out.append("L " + bytes(np.uint8(v & 0xFF) for v in llrs[r]).hex())
        if reference is not None:
            column = reference[:, r]
            out.append("R " + " ".join("F" if math.isinf(v) else str(int(v)) for v in column))
        offset += e
    return llrs


def add_py3gpp_job(tag, tbs, rate, rv, qm, layers, g):
    """A job whose segmentation comes from py3gpp, with LLRs small enough never to saturate."""
    info = nrDLSCHInfo(tbs, rate)
    bg = int(info["BGN"]) - 1
    z, k, n, c = int(info["Zc"]), int(info["K"]), int(info["N"]), int(info["C"])
    k_prime = k - int(info["F"])
    sizes = block_sizes(g, c, qm, layers)
    fs, fe = k_prime - 2 * z, k - 2 * z
    repeats = max(math.ceil(e / (n - (fe - fs))) for e in sizes)
    limit = max(1, min(3, 31 // repeats))
    llrs = rng.integers(-limit, limit + 1, size=sum(sizes))
    reference = nrRateRecoverLDPC(llrs.astype(float), tbs, rate, rv, MODULATIONS[qm], layers, c)
    finite = reference[np.isfinite(reference)]
    assert finite.size == 0 or np.abs(finite).max() <= 31
    add_job(tag, bg, z, k_prime, n, rv, qm, sizes, reference=reference, values=llrs)


def add_random_job(tag):
    bg = int(rng.integers(0, 2))
    z = int(rng.choice(LIFTING_SIZES))
    kb = 22 if bg == 0 else 10
    k = kb * z
    n = (66 if bg == 0 else 50) * z
    k_prime = int(rng.integers(2 * z + 1, k + 1))
    ncb = n if rng.random() < 0.6 else int(rng.integers(k - 2 * z + 1, n + 1))
    qm = int(rng.choice([1, 2, 4, 6, 8]))
    layers = int(rng.integers(1, 5))
    c = int(rng.integers(1, 4))
    buffer = ncb - (k - k_prime)
    g = qm * layers * max(c, int(rng.integers(1, max(2, 2 * buffer * c // (qm * layers)))))
    add_job(tag, bg, z, k_prime, ncb, int(rng.integers(0, 4)), qm, block_sizes(g, c, qm, layers))


tag_counter = 0


def tag():
    global tag_counter
    tag_counter += 1
    return (tag_counter - 1) % 16


# py3gpp cross-check, every Qm and every RV, BG1 and BG2, shortened BG2, repetition
PY3GPP_CASES = [
    (4000, 0.5), (200, 0.3), (600, 0.5), (8000, 0.8), (1000, 0.2), (300, 0.6), (20000, 0.9),
    (3000, 0.4), (120, 0.5), (12000, 0.7),
]
for index, qm in enumerate([1, 2, 4, 6, 8]):
    for rv in range(4):
        tbs, rate = PY3GPP_CASES[(index * 4 + rv) % len(PY3GPP_CASES)]
        info = nrDLSCHInfo(tbs, rate)
        layers = 1 + (index + rv) % 2
        g = int(round(tbs / rate)) // (qm * layers) * qm * layers
        add_py3gpp_job(tag(), tbs, rate, rv, qm, layers, g)

# E above 3 Ncb (BG2, Z = 28), against py3gpp
add_py3gpp_job(tag(), 200, 0.3, 2, 2, 1, 5002)

# Repetition order: BG2, Z = 72, Ncb = 3600, RV0, Qm = 2, E = 14,402, saturating LLRs
add_job(tag(), 1, 72, 616, 3600, 0, 2, [14402])
ORDER_CASE = tag_counter - 1

# Limited Ncb with fillers, every RV
for rv in range(4):
    add_job(tag(), 0, 208, 4200, 9000 + 250 * rv, rv, 6, [6000, 6006])

# RV3 wrap with E above a limited Ncb
add_job(tag(), 0, 96, 2000, 4500, 3, 4, [5400])
add_job(tag(), 1, 64, 500, 2100, 3, 8, [2600, 2608])

# E above 3 Ncb at a small Z, and a low-MCS block with E far above Ncb
add_job(tag(), 1, 16, 120, 800, 1, 2, [2900])
add_job(tag(), 1, 104, 1000, 5200, 0, 2, [78624])

# BG2 shortened below 10 systematic columns
add_job(tag(), 1, 40, 230, 2000, 0, 4, [800])
add_job(tag(), 1, 24, 140, 1200, 2, 1, [500])

# Z = 2 and Z = 384
add_job(tag(), 1, 2, 12, 100, 0, 2, [96])
add_job(tag(), 0, 2, 40, 132, 3, 4, [400])
add_job(tag(), 1, 2, 20, 100, 1, 1, [150])
add_job(tag(), 0, 384, 8448, 25344, 0, 4, [9600])
add_job(tag(), 0, 384, 8000, 25344, 2, 8, [20000])

# Fewer than 32 non-filler positions below a limited Ncb, k0 inside the filler range
add_job(tag(), 1, 7, 40, 57, 2, 2, [200])
add_job(tag(), 1, 7, 40, 60, 1, 1, [90, 91])

# Limited Ncb without fillers
add_job(tag(), 0, 64, 1408, 3000, 3, 4, [3600])

# Single-symbol and short blocks
add_job(tag(), 1, 10, 60, 500, 1, 8, [8])
add_job(tag(), 0, 7, 100, 462, 2, 6, [6, 12, 18])

# Skipped blocks, a forwarded abort, and an injected read error
add_job(tag(), 0, 120, 2500, 7920, 1, 2, [3000, 3000], skip=True)
add_job(tag(), 1, 52, 450, 2600, 0, 4, [1600], abort=True)
add_job(tag(), 0, 320, 6699, 21120, 0, 2, [6400, 6400, 6400], error_block=1)
add_job(tag(), 1, 96, 800, 4800, 1, 4, [4000])
add_job(tag(), 1, 40, 300, 2000, 2, 2, [700] * 5, error_block=0, error_offset=0)
add_job(tag(), 0, 20, 400, 1320, 0, 8, [1600])

for _ in range(40):
    add_random_job(tag())

# THROUGHPUT PHASE
out.append("P")
for _ in range(2):
    add_job(tag(), 0, 384, 8448, 25344, 0, 4, [9600] * 6)

# Accumulation-bound: 500 runs a block against a 312-beat read-out
add_job(tag(), 0, 384, 8448, 7681, 0, 4, [16000] * 6)

# The O line names the repetition-order job
print(f"O {ORDER_CASE}")
print("\n".join(out))
sys.stdout.flush()
