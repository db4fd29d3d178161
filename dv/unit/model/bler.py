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


DECODER = sys.modules["py3gpp.nrLDPCDecode"]
FULL_GRAPH = DECODER._load_basegraph


def float_decode(soft, bg, rows):
    """py3gpp's decoder on the first rows of the base graph, or on all of them for rows = 0.
    Past the rows that the transmitted bits reach, every row holds a degree-one parity
    whose LLR is zero, so those rows send only zero messages and change no decision.
    Leaving them out runs about six times faster, and same_decisions() checks it."""
    DECODER._load_basegraph = (lambda i_ls, bgn: FULL_GRAPH(i_ls, bgn)[:rows]) if rows else FULL_GRAPH
    bits, _ = nrLDPCDecode(soft[:, None].copy(), bg + 1, ITERATIONS, Algorithm="Normalized min-sum",
                           ScalingFactor=0.75)
    return bits[:, 0]


def float_inputs(case, ebn0_db, rng, pool, p):
    name, bg, a, g = case
    pick = rng.integers(0, POOL)
    soft = chain.rate_recover(channel(pool[pick][0], ebn0_db, p["k_prime"] / g, rng), a, bg, 2, 1, 0)[0]
    return np.where(np.isinf(soft), 1e3, soft), pool[pick][1][:p["k_prime"]]


def py3gpp_frames(args):
    case, ebn0_db, seed, frames = args
    name, bg, a, g = case
    pool = codewords(bg, a, g, 1)
    p = model.plan(model.decode_descriptor(a, bg, 2, 1, 0, g))
    rng = np.random.default_rng(seed)
    errors = 0
    for _ in range(frames):
        soft, sent = float_inputs(case, ebn0_db, rng, pool, p)
        errors += int(np.any(float_decode(soft, bg, p["rows"])[:p["k_prime"]] != sent))
    return errors


def same_decisions(case, ebn0_db, frames=12):
    name, bg, a, g = case
    pool = codewords(bg, a, g, 1)
    p = model.plan(model.decode_descriptor(a, bg, 2, 1, 0, g))
    rng = np.random.default_rng(5)
    for _ in range(frames):
        soft, _ = float_inputs(case, ebn0_db, rng, pool, p)
        if not np.array_equal(float_decode(soft, bg, p["rows"]), float_decode(soft, bg, 0)):
            return False
    return True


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


# FINE CURVE
PRECISION = 0.02  # dB, one standard deviation of each point next to the target
GRID = 0.1
MIN_ERRORS = 30


def log_sigma(errors, frames):
    """Standard deviation of log10 BLER for a binomial error count"""
    return math.sqrt((1.0 - errors / frames) / errors) / math.log(10)


def bracket(points):
    """The points either side of the target, the slope between them in decades per dB, and
    the crossing with its standard deviation, propagated to first order from both counts"""
    for (s0, e0, f0), (s1, e1, f1) in zip(points, points[1:]):
        if e1 and e0 / f0 >= TARGET > e1 / f1:
            l0, l1 = math.log10(e0 / f0), math.log10(e1 / f1)
            slope = (l0 - l1) / (s1 - s0)
            t = (l0 - math.log10(TARGET)) / (l0 - l1)
            sigma = math.hypot((1 - t) * log_sigma(e0, f0), t * log_sigma(e1, f1)) / slope
            return (s0, s1), slope, s0 + t * (s1 - s0), sigma
    return None


def fine_curve(measure, guess, max_frames):
    """Grid points are added until two bracket the target, then each of those two runs until
    its log10 BLER, divided by the slope between them, is good to PRECISION"""
    low = round(math.floor(guess / GRID) * GRID, 2)
    counts = {low: [0, 0], round(low + GRID, 2): [0, 0]}
    for chunk in range(100000):
        points = [(s, e, f) for s, (e, f) in sorted(counts.items())]
        ready = all(e >= MIN_ERRORS or f >= max_frames for _, e, f in points)
        found = bracket(points) if ready else None
        if ready and found is None:
            above = all(f and e / f >= TARGET for _, e, f in points)
            counts[round(max(counts) + GRID if above else min(counts) - GRID, 2)] = [0, 0]
            continue
        if found:
            pair, slope, _, _ = found
            need = [s for s in pair if log_sigma(*counts[s]) / slope > PRECISION and counts[s][1] < max_frames]
            if not need:
                return points, found
        else:
            need = [s for s, e, f in points if e < MIN_ERRORS and f < max_frames]
        for s, (errors, frames) in zip(need, measure(need, chunk)):
            counts[s][0] += errors
            counts[s][1] += frames
            print(f"    {s:5.2f} dB  {counts[s][0]}/{counts[s][1]}", flush=True)
    raise RuntimeError("fine curve did not settle")


def report_fine(label, points, found):
    pair, slope, value, sigma = found
    print(f"  {label}: slope {slope:.2f} decades per dB between {pair[0]:.2f} and {pair[1]:.2f} dB")
    print("  | Eb/N0 (dB) | frames | errors | BLER | one sigma (dB) |")
    print("  | --- | --- | --- | --- | --- |")
    for s, e, f in points:
        spread = f"{log_sigma(e, f) / slope:.3f}" if e else "none"
        print(f"  | {s:.2f} | {f} | {e} | {e / f:.2e} | {spread} |")
    print(f"  {label}: BLER {TARGET:g} at {value:.3f} +/- {sigma:.3f} dB", flush=True)


def precise(names, workers=2):
    """The named curves on both sides with each point next to BLER 1e-2 good to PRECISION"""
    pool = multiprocessing.Pool(workers)
    failed = False
    for index, case in enumerate(CASES):
        if case[0] not in names:
            continue
        name = case[0]
        start_time = time.time()

        def model_measure(snrs, chunk):
            counts = [model_point(case, s, (index * 1000 + round(s * 100)) * 1000 + chunk, max_frames=20000,
                                  max_errors=10 ** 9) for s in snrs]
            return [(errors, frames) for frames, errors in counts]

        print(f"{name}: model, coarse", flush=True)
        guess, _ = search(lambda snr: model_point(case, snr, 100 + index), 3.5)
        points, ours = fine_curve(model_measure, guess, 2_000_000)
        report_fine(f"{name} model", points, ours)

        if not same_decisions(case, ours[2]):
            print(f"{name}: py3gpp's decoder on the needed rows differs from the full graph")
            return 1

        def float_measure(snrs, chunk, frames=400):
            jobs = [(case, s, ((index * 1000 + round(s * 100)) * 1000 + chunk) * 10 + w, frames // workers)
                    for s in snrs for w in range(workers)]
            errors = pool.map(py3gpp_frames, jobs)
            return [(sum(errors[i * workers:(i + 1) * workers]), frames) for i in range(len(snrs))]

        points, theirs = fine_curve(float_measure, ours[2] + 0.24, 60000)
        report_fine(f"{name} py3gpp", points, theirs)

        gap, sigma = ours[2] - theirs[2], math.hypot(ours[3], theirs[3])
        failed = failed or gap > 0.25
        print(f"{name}: gap {gap:+.3f} +/- {sigma:.3f} dB, target 0.25 dB, {time.time() - start_time:.0f} s")
    return 1 if failed else 0


workers_pool = None


def main():
    global workers_pool
    only = [name for name in sys.argv[1:] if not name.startswith("--")]
    if "--precise" in sys.argv:
        return precise(only or ["BG2 R=0.9"])
    workers = max(1, min(8, multiprocessing.cpu_count()) - 1)
    workers_pool = multiprocessing.Pool(workers)
    model_only = "--model-only" in sys.argv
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
        if ours is not None and not same_decisions(case, ours):
            print(f"{name}: py3gpp's decoder on the needed rows differs from the full graph")
            return 1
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
