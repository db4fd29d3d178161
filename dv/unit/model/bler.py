import math
import multiprocessing
import os
import sys
import time

# One BLAS thread per worker process, or the workers oversubscribe the cores
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402
from py3gpp import nrLDPCDecode  # noqa: E402

import chain  # noqa: E402
from chain import sfec_model as model  # noqa: E402

ITERATIONS = 8
TARGET = 1e-2
LLR_SCALE = 4.0  # the model gets round(4 L) for the channel LLR L = 2y/sigma^2, two fractional bits
POOL = 16       # random transport blocks per case, reused with fresh noise
CASES = [
    ("BG1 R=1/3", 0, 1000, 3048),
    ("BG1 R=1/2", 0, 1000, 2032),
    ("BG1 R=0.9", 0, 1000, 1130),
    ("BG2 R=1/3", 1, 1000, 3048),
    ("BG2 R=1/2", 1, 1000, 2032),
    ("BG2 R=0.9", 1, 1000, 1130),
]


def codewords(bg, a, g, seed):
    rng = np.random.default_rng(seed)
    pool = []
    for _ in range(POOL):
        tb = rng.integers(0, 2, a)
        bits, cbs, _ = chain.transmit(tb, bg, 2, 1, 0, g)
        pool.append((bits, cbs[:, 0]))
    return pool


def channel(bits, ebn0_db, rate, rng):
    """LLRs of QPSK on AWGN, seen per bit as BPSK at Ec/N0 = R Eb/N0"""
    sigma = math.sqrt(1.0 / (2.0 * rate * 10 ** (ebn0_db / 10)))
    y = (1.0 - 2.0 * bits) + rng.normal(0.0, sigma, bits.size)
    return 2.0 * y / sigma ** 2


def model_point(case, ebn0_db, seed, max_frames=40000, max_errors=200, batch=200):
    name, bg, a, g = case
    pool = codewords(bg, a, g, 1)
    desc = model.decode_descriptor(a, bg, 2, 1, 0, g, max_iter=ITERATIONS)
    p = model.plan(desc)
    rate = p["k_prime"] / g
    length = (p["kb_graph"] + p["rows"]) * p["z"]
    rng = np.random.default_rng(seed)
    frames = errors = 0
    while frames < max_frames and errors < max_errors:
        picks = rng.integers(0, POOL, batch)
        inputs = np.zeros((batch, length), np.int8)
        for i, pick in enumerate(picks):
            llrs = np.clip(np.rint(LLR_SCALE * channel(pool[pick][0], ebn0_db, rate, rng)), -128, 127)
            llrs = llrs.astype(np.int8)
            inputs[i] = model.rate_recover_block(desc, 0, llrs)[:length]
        bits, _, _ = model.decode(inputs, bg, p["z"], p["rows"], ITERATIONS, False, p["crc_sel"], p["k_prime"])
        for i, pick in enumerate(picks):
            errors += int(np.any(bits[i] != pool[pick][1][:p["k_prime"]]))
        frames += batch
    return frames, errors


def py3gpp_frames(args):
    case, ebn0_db, seed, frames = args
    name, bg, a, g = case
    pool = codewords(bg, a, g, 1)
    p = model.plan(model.decode_descriptor(a, bg, 2, 1, 0, g))
    rate = p["k_prime"] / g
    rng = np.random.default_rng(seed)
    errors = 0
    for _ in range(frames):
        pick = rng.integers(0, POOL)
        soft = chain.rate_recover(channel(pool[pick][0], ebn0_db, rate, rng), a, bg, 2, 1, 0)[0]
        soft = np.where(np.isinf(soft), 1e3, soft)
        bits, _ = nrLDPCDecode(soft[:, None], bg + 1, ITERATIONS, Algorithm="Normalized min-sum",
                               ScalingFactor=0.75)
        errors += int(np.any(bits[:p["k_prime"], 0] != pool[pick][1][:p["k_prime"]]))
    return errors


def py3gpp_point(workers, case, ebn0_db, seed, frames=1400):
    share = frames // workers
    jobs = [(case, ebn0_db, seed * 1000 + w, share) for w in range(workers)]
    return share * workers, sum(workers_pool.map(py3gpp_frames, jobs))


def dB(value):
    return "none" if value is None else f"{value:.2f}"


def crossing(points):
    """Eb/N0 where log10(BLER) crosses the target, interpolated between the bracketing points.
    A point without errors counts as half an error, so that it still brackets."""
    points = sorted(points)
    for (s0, e0, f0), (s1, e1, f1) in zip(points, points[1:]):
        b0, b1 = e0 / f0, max(e1, 0.5) / f1
        if b0 >= TARGET > e1 / f1:
            t = (math.log10(b0) - math.log10(TARGET)) / (math.log10(b0) - math.log10(b1))
            return s0 + min(1.0, t) * (s1 - s0)
    return None


def search(measure, start, step=0.2, limit=16):
    points = []
    snr = start
    for _ in range(limit):
        frames, errors = measure(snr)
        bler = errors / frames
        points.append((snr, errors, frames))
        print(f"    {snr:5.2f} dB  BLER {bler:.4f}  ({errors}/{frames})", flush=True)
        value = crossing(points)
        if value is not None:
            return value, points
        above = [s for s, e, f in points if e / f >= TARGET]
        below = [s for s, e, f in points if e / f < TARGET]
        snr = max(above) + step if above and not below else min(below) - step
    return None, points


workers_pool = None


def main():
    global workers_pool
    workers = max(1, min(8, multiprocessing.cpu_count()) - 1)
    workers_pool = multiprocessing.Pool(workers)
    model_only = "--model-only" in sys.argv
    only = [name for name in sys.argv[1:] if not name.startswith("--")]
    rows = []
    start_time = time.time()
    for index, case in enumerate(CASES):
        if only and case[0] not in only:
            continue
        name = case[0]
        print(f"{name}: model", flush=True)
        ours, _ = search(lambda snr: model_point(case, snr, 100 + index), 1.0 if "0.9" not in name else 3.5)
        if model_only:
            rows.append((name, ours, None, None))
            continue
        print(f"{name}: py3gpp nrLDPCDecode, normalized min-sum 0.75, float", flush=True)
        theirs = None
        if ours is not None:
            theirs, _ = search(lambda snr: py3gpp_point(workers, case, snr, 200 + index), round(ours * 5) / 5 - 0.2)
        gap = None if ours is None or theirs is None else ours - theirs
        rows.append((name, ours, theirs, gap))
        print(f"{name}: model {dB(ours)} dB, py3gpp {dB(theirs)} dB, gap {dB(gap)} dB", flush=True)

    print(f"\nEb/N0 at BLER 1e-2, {ITERATIONS} iterations, QPSK AWGN ({time.time() - start_time:.0f} s)")
    print("| case | model (dB) | py3gpp float (dB) | gap (dB) |")
    print("| --- | --- | --- | --- |")
    worst = 0.0
    for name, ours, theirs, gap in rows:
        print(f"| {name} | {dB(ours)} | {'not run' if model_only else dB(theirs)} | {dB(gap)} |")
        if gap is not None:
            worst = max(worst, gap)
    if model_only:
        return 0
    within = all(gap is not None and gap <= 0.25 for _, _, _, gap in rows)
    print(f"largest gap {worst:+.2f} dB, target 0.25 dB: {'met' if within else 'NOT met'}")
    return 0 if within else 1


if __name__ == "__main__":
    raise SystemExit(main())
