import math
import multiprocessing
import os
import sys
import time

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "tests"))
import sfec_model as model  # noqa: E402
import polar_image as uci  # noqa: E402

LIST = 8
TARGET = 1e-2
GAP_LIMIT = 0.25
LLR_SCALE = 2.0  # the model gets round(2 L) for the channel LLR L = 2y/sigma^2, one fractional bit
BATCH = 200
WORKERS = int(os.environ.get("BLER_WORKERS", "2"))
CASES = [("UCI A=12 E=64", 12, 64), ("UCI A=19 E=240", 19, 240), ("UCI A=300 E=1000", 300, 1000)]


# FLOATING-POINT LIST DECODER
# Plain LLR-domain SCL with L = 8 over the transcription's code construction: f = sign·sign·min,
# exact path-metric increments ln(1 + e^-x), no node shortcuts and no saturation. PC bits follow
# the length-5 register. The final choice is the best metric among paths whose CRC passes.
class FloatScl:
    def __init__(self, kind, crc_len):
        self.kind = list(kind)
        self.n = len(kind)
        self.depth = self.n.bit_length() - 1
        self.crc_len = crc_len
        self.info = [i for i in range(self.n) if self.kind[i] == uci.INFO]

    def decode(self, lam):
        batch = lam.shape[0]
        self.alpha = [np.zeros((batch, LIST, 1 << d)) for d in range(self.depth)] + [
            np.broadcast_to(lam[:, None, :], (batch, LIST, self.n))]
        self.beta = [np.zeros((batch, LIST, 1 << d), np.uint8) for d in range(self.depth + 1)]
        self.left = [np.zeros((batch, LIST, 1 << d), np.uint8) for d in range(self.depth + 1)]
        self.u = np.zeros((batch, LIST, self.n), np.uint8)
        self.y = np.zeros((batch, LIST, 5), np.uint8)
        self.pm = np.full((batch, LIST), np.inf)
        self.pm[:, 0] = 0.0
        self.node(self.depth, 0)
        bits = self.u[:, :, self.info]
        crc_ok = np.zeros((batch, LIST), bool)
        for b in range(batch):
            for p in range(LIST):
                crc_ok[b, p] = np.isfinite(self.pm[b, p]) and model.crc(bits[b, p], str(self.crc_len)) == 0
        score = np.where(crc_ok, self.pm, np.inf)
        best = np.where(crc_ok.any(axis=1), np.argmin(score, axis=1), np.argmin(self.pm, axis=1))
        return bits[np.arange(batch), best]

    def permute(self, parents):
        batch = parents.shape[0]
        rows = (parents + LIST * np.arange(batch)[:, None]).reshape(-1)
        for arrays in (self.alpha[:self.depth], self.beta, self.left, [self.u, self.y]):
            for array in arrays:
                flat = array.reshape(batch * LIST, -1)
                flat[:] = flat[rows]

    def node(self, depth, start):
        if depth == 0:
            self.leaf(start)
            return
        half = 1 << (depth - 1)
        a = self.alpha[depth]
        first, second = a[..., :half], a[..., half:]
        self.alpha[depth - 1][:] = np.sign(first) * np.sign(second) * np.minimum(np.abs(first), np.abs(second))
        self.node(depth - 1, start)
        a = self.alpha[depth]
        self.left[depth][..., :half] = self.beta[depth - 1]
        held = self.left[depth][..., :half]
        self.alpha[depth - 1][:] = a[..., half:] + (1.0 - 2.0 * held) * a[..., :half]
        self.node(depth - 1, start + half)
        held = self.left[depth][..., :half]
        self.beta[depth][..., :half] = held ^ self.beta[depth - 1]
        self.beta[depth][..., half:] = self.beta[depth - 1]

    def leaf(self, i):
        self.y[:] = np.roll(self.y, -1, axis=2)
        a = self.alpha[0][..., 0]
        kind = self.kind[i]
        if kind != uci.INFO:
            bit = self.y[..., 0].copy() if kind == uci.PC else np.zeros_like(self.y[..., 0])
            self.pm += np.logaddexp(0.0, -(1.0 - 2.0 * bit) * a)
            self.u[..., i] = bit
            self.beta[0][..., 0] = bit
            return
        candidates = np.stack([self.pm + np.logaddexp(0.0, -a), self.pm + np.logaddexp(0.0, a)], axis=2)
        candidates = candidates.reshape(a.shape[0], 2 * LIST)
        order = np.argsort(candidates, axis=1, kind="stable")[:, :LIST]
        self.pm = np.take_along_axis(candidates, order, axis=1)
        self.permute(order // 2)
        bit = (order % 2).astype(np.uint8)
        self.u[..., i] = bit
        self.beta[0][..., 0] = bit
        self.y[..., 0] ^= bit


def generator(a, e):
    """The UCI chain is linear over GF(2), so its rows are the encodings of unit payloads"""
    rows = [uci.uci_encode(np.eye(a, dtype=np.uint8)[i], e)[0] for i in range(a)]
    return np.array(rows, np.uint8)


def float_rate_recover(n, mode, llrs, pattern):
    """Unquantized rate recovery: repetitions summed, punctured 0, shortened certain"""
    e = llrs.shape[1]
    e_llr = np.zeros_like(llrs)
    e_llr[:, pattern] = llrs
    buffer = np.zeros((llrs.shape[0], n))
    if mode == uci.SHORTEN:
        buffer[:, e:] = 1e9
    for k in range(e):
        q = k % n if mode == uci.REPEAT else (k + n - e if mode == uci.PUNCTURE else k)
        buffer[:, q] += e_llr[:, k]
    lam = np.zeros_like(buffer)
    lam[:, uci.subblock_j(n)] = buffer
    return lam


# ONE SNR POINT
def point(args):
    name, a, e, snr_db, seed, max_frames, max_errors = args
    s = uci.segmentation(a, e)
    n, kind, mode = uci.construct(a, s["k"], s["e"])
    model_kind = np.array(kind, np.uint8)
    decoder = FloatScl(kind, s["crc_len"])
    matrix = generator(a, e).astype(np.int64)
    pattern = uci.channel_interleave(np.arange(e))
    rng = np.random.default_rng(seed)
    sigma = math.sqrt(1.0 / (2.0 * 10 ** (snr_db / 10)))
    frames = errors_model = errors_float = 0
    while frames < max_frames and max(errors_model, errors_float) < max_errors:
        payloads = rng.integers(0, 2, (BATCH, a)).astype(np.uint8)
        bits = (payloads.astype(np.int64) @ matrix % 2).astype(np.uint8)
        y = (1.0 - 2.0 * bits) + sigma * rng.standard_normal(bits.shape)
        llr = 2.0 * y / sigma ** 2
        quantized = np.clip(np.rint(LLR_SCALE * llr), -128, 127).astype(np.int8)
        lam = np.stack([model.polar_rate_recover_uci(a, s["k"], e, q) for q in quantized])
        decoded, _, _, _ = model.polar_decode(model_kind, lam, s["crc_len"] == 11)
        errors_model += int(np.sum(np.any(decoded[:, :a] != payloads, axis=1)))
        decoded_float = decoder.decode(float_rate_recover(n, mode, llr, pattern))
        errors_float += int(np.sum(np.any(decoded_float[:, :a] != payloads, axis=1)))
        frames += BATCH
    return name, snr_db, frames, errors_model, errors_float


def crossing(snrs, blers):
    """Es/N0 where BLER falls through the target, by log-linear interpolation"""
    for i in range(len(snrs) - 1):
        if blers[i] >= TARGET > blers[i + 1] and blers[i + 1] > 0:
            t = (math.log10(blers[i]) - math.log10(TARGET)) / (math.log10(blers[i]) - math.log10(blers[i + 1]))
            return snrs[i] + t * (snrs[i + 1] - snrs[i])
    return None


def main():
    quick = "--quick" in sys.argv
    max_frames = 3000 if quick else 20000
    max_errors = 50 if quick else 100
    grids = {12: np.arange(-6.0, -2.99, 0.5), 19: np.arange(-10.5, -7.99, 0.5), 300: np.arange(-4.75, -3.24, 0.25)}
    jobs = []
    for name, a, e in CASES:
        for index, snr in enumerate(grids[a]):
            jobs.append((name, a, e, float(snr), 1000 * a + index, max_frames, max_errors))
    start = time.time()
    results = []
    with multiprocessing.Pool(WORKERS) as pool:
        for result in pool.imap_unordered(point, jobs):
            name, snr, frames, errors_model, errors_float = result
            print(f"{name} at {snr:.2f} dB: {frames} frames, {errors_model} model and {errors_float} float errors",
                  flush=True)
            results.append(result)
    results.sort(key=lambda r: (r[0], r[1]))
    print(f"UCI BLER, bit-exact model against a floating-point SCL decoder, L = {LIST}, BPSK on AWGN, "
          f"{time.time() - start:.0f} s")
    failed = False
    for name, a, e in CASES:
        rows = [r for r in results if r[0] == name]
        print(f"\n{name}")
        print(f"{'Es/N0 dB':>9} {'frames':>7} {'model BLER':>11} {'float BLER':>11}")
        for _, snr, frames, em, ef in rows:
            print(f"{snr:9.2f} {frames:7d} {em / frames:11.2e} {ef / frames:11.2e}")
        snrs = [r[1] for r in rows]
        at_model = crossing(snrs, [r[3] / r[2] for r in rows])
        at_float = crossing(snrs, [r[4] / r[2] for r in rows])
        if at_model is None or at_float is None:
            print(f"{name}: BLER {TARGET:g} not bracketed by the grid")
            failed = True
            continue
        gap = at_model - at_float
        verdict = "within" if gap <= GAP_LIMIT else "OUTSIDE"
        print(f"{name}: BLER {TARGET:g} at {at_model:.2f} dB (model) and {at_float:.2f} dB (float), "
              f"gap {gap:+.2f} dB, {verdict} {GAP_LIMIT} dB")
        failed = failed or gap > GAP_LIMIT
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
