import os
import sys

import numpy as np
import py3gpp
from py3gpp import helper
from py3gpp.nrRateMatchPolar import subblock_interleaving

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "tests"))
import sfec_model as model  # noqa: E402
from polar_image import (channel_interleave, construct, crc_attach, encode_u, rate_match, rate_recover,  # noqa: E402
                         uci_encode)

FAILURES = []


def check(condition, message):
    if not condition:
        FAILURES.append(message)
        print("FAIL", message)


# TRANSCRIPTION OF THE LIST DECODER RULES OF THE INTERFACE SPECIFICATION
def scl_reference(kind, lam, crc_len, rate_one_max=64):
    n = len(kind)
    has_pc = model.POLAR_PC in kind
    sat = lambda x: max(-127, min(127, x))  # noqa: E731
    paths = [{"m": 0, "u": [0] * n, "y": [0] * 5}]

    def renormalize():
        low = min(p["m"] for p in paths)
        for p in paths:
            p["m"] = min(1023, p["m"] - low)

    def add(m, cost):
        return min(4095, m + cost)

    def rank(cands):
        order = sorted(range(len(cands)), key=lambda c: (cands[c]["m"], c))
        return [cands[c] for c in order[:8]]

    # alpha per path is a dict keyed by (start, size); beta likewise
    def node(start, size, alphas):
        nonlocal paths
        kinds = kind[start:start + size]
        if all(x == model.POLAR_FROZEN for x in kinds):
            for p, a in zip(paths, alphas):
                p["m"] = add(p["m"], sum(-x for x in a if x < 0))
                for i in range(size):
                    p["y"] = p["y"][1:] + p["y"][:1]
                    p["u"][start + i] = 0
                p["beta"] = [0] * size
            renormalize()
            return
        if size == 1:
            if kinds[0] == model.POLAR_PC:
                for p, a in zip(paths, alphas):
                    p["y"] = p["y"][1:] + p["y"][:1]
                    bit = p["y"][0]
                    if bit != (1 if a[0] < 0 else 0):
                        p["m"] = add(p["m"], abs(a[0]))
                    p["u"][start] = bit
                    p["beta"] = [bit]
                renormalize()
                return
            cands = []
            for p, a in zip(paths, alphas):
                for bit in (0, 1):
                    c = dict(p, u=list(p["u"]), y=p["y"][1:] + p["y"][:1])
                    if bit != (1 if a[0] < 0 else 0):
                        c["m"] = add(c["m"], abs(a[0]))
                    c["u"][start] = bit
                    c["y"][0] ^= bit
                    c["beta"] = [bit]
                    cands.append(c)
            paths = rank(cands)
            renormalize()
            return
        if not has_pc and size <= rate_one_max and all(x == model.POLAR_INFO for x in kinds):
            for p, a in zip(paths, alphas):
                p["beta"] = [1 if x < 0 else 0 for x in a]
                p["order"] = sorted(range(size), key=lambda i: (abs(a[i]), i))
                p["alpha"] = list(a)
            for t in range(min(7, size)):
                cands = []
                for p in paths:
                    keep = dict(p, beta=list(p["beta"]))
                    flip = dict(p, beta=list(p["beta"]))
                    i = p["order"][t]
                    flip["beta"][i] ^= 1
                    flip["m"] = add(flip["m"], abs(p["alpha"][i]))
                    cands += [keep, flip]
                paths = rank(cands)
                paths = [dict(p, u=list(p["u"])) for p in paths]
                renormalize()
            for p in paths:
                x = np.array(p["beta"], np.uint8)
                half = 1
                while half < size:
                    for i in range(size):
                        if not i & half:
                            x[i] ^= x[i | half]
                    half *= 2
                for i in range(size):
                    p["u"][start + i] = int(x[i])
            return
        half = size // 2
        for p, a in zip(paths, alphas):
            p["stack"] = p["stack"] + [list(a)]
        lefts = []
        for p in paths:
            a = p["stack"][-1]
            lefts.append([(-1 if (a[i] < 0) != (a[i + half] < 0) else 1) * min(abs(a[i]), abs(a[i + half]))
                          for i in range(half)])
        node(start, half, lefts)
        for p in paths:
            p["left_stack"] = p["left_stack"] + [p["beta"]]
        rights = []
        for p in paths:
            a = p["stack"][-1]
            bl = p["left_stack"][-1]
            rights.append([sat(a[i + half] - a[i]) if bl[i] else sat(a[i + half] + a[i]) for i in range(half)])
        node(start + half, half, rights)
        for p in paths:
            bl = p["left_stack"][-1]
            br = p["beta"]
            p["beta"] = [bl[i] ^ br[i] for i in range(half)] + list(br)
            p["left_stack"] = p["left_stack"][:-1]
            p["stack"] = p["stack"][:-1]

    paths[0]["stack"] = []
    paths[0]["left_stack"] = []
    node(0, n, [list(lam)])
    info = [i for i in range(n) if kind[i] == model.POLAR_INFO]
    ok = [model.crc(np.array([p["u"][i] for i in info], np.uint8), str(crc_len)) == 0 for p in paths]
    pool = [i for i in range(len(paths)) if ok[i]] or list(range(len(paths)))
    best = min(pool, key=lambda i: (paths[i]["m"], i))
    return (np.array([paths[best]["u"][i] for i in info], np.uint8), bool(ok[best]), paths[best]["m"], sum(ok))


# CHECKS
def check_tables():
    check(np.array_equal(model.polar_reliability(), helper.frozen_pos_table), "reliability sequence")
    for log2_n in range(5, 11):
        n = 2 ** log2_n
        check(np.array_equal(model.polar_subblock(n), subblock_interleaving(np.arange(n))),
              f"sub-block interleaver N={n}")
    for e in (18, 31, 100, 1000, 1001, 4095, 8192, 16383):
        check(np.array_equal(model.polar_channel(e), channel_interleave(np.arange(e))), f"channel interleaver E={e}")
    print("tables: reliability, sub-block interleaver and channel interleaver checked")


def check_crc(rng):
    for length in (6, 11):
        for size in (1, 7, 12, 19, 64, 300, 853):
            bits = rng.integers(0, 2, size)
            coded = crc_attach(bits, length)
            check(model.crc(coded, str(length)) == 0, f"CRC{length} of {size} bits from nrCRCEncode")
            coded[rng.integers(0, coded.size)] ^= 1
            check(model.crc(coded, str(length)) != 0, f"CRC{length} misses a flipped bit")
    print("crc: CRC6 and CRC11 against nrCRCEncode")


def check_construction(rng):
    checked = 0
    cases = [(a, e) for a in (12, 13, 19, 20, 21, 100, 300, 359) for e in (a + 9, a + 20, 195 + a, 196 + a, 2 * a + 40,
                                                                        3 * a, 1000, 1087)]
    cases += [(int(rng.integers(12, 400)), int(rng.integers(30, 9000))) for _ in range(400)]
    for a, e in cases:
        k = a + (6 if a <= 19 else 11)
        if e < k + (3 if a <= 19 else 0):
            continue
        kind, mode = model.polar_construct_uci(a, k, e)
        n, want, want_mode = construct(a, k, e)
        check(len(kind) == n and mode == want_mode and list(kind) == want, f"construction A={a} E={e}")
        checked += 1
    # Against py3gpp where it carries the step: no PC bits and no pre-frozen positions
    for log2_n in range(5, 11):
        n = 2 ** log2_n
        for k in sorted({20 + 11, n // 4, n // 2, n - 1} - {0}):
            if k < 31 or 8 * k < n:  # N = 2^n needs 8K >= N
                continue
            kind, mode = model.polar_construct(k, n, 10, 0, 0)
            if len(kind) != n:
                continue
            _, info = helper.generate_5g_ranking(k, n)
            check(mode == model.POLAR_REPEAT and np.array_equal(np.nonzero(kind == model.POLAR_INFO)[0], info),
                  f"information set K={k} N={n} against generate_5g_ranking")
            checked += 1
    print(f"construction: {checked} codes")


def check_encoder(rng):
    checked = 0
    for log2_n in range(5, 11):
        n = 2 ** log2_n
        for a in (20, 40, n // 4, 400):
            k = a + 11
            if a < 20 or k > n or a > 1012 or 8 * k < n:
                continue
            c = crc_attach(rng.integers(0, 2, a), 11)
            e = n + int(rng.integers(0, n))
            kind, mode = model.polar_construct_uci(a, k, e)
            if len(kind) != n:
                continue
            codeword, channel = model.polar_encode_uci(a, k, e, c)
            want = py3gpp.nrPolarEncode(c.astype(int), e, nmax=log2_n, iil=False)
            check(np.array_equal(codeword, want), f"codeword A={a} N={n} against nrPolarEncode")
            matched = py3gpp.nrRateMatchPolar(want, k, e)
            check(np.array_equal(channel, channel_interleave(matched)),
                  f"rate matching A={a} N={n} E={e} against nrRateMatchPolar and the channel interleaver")
            checked += 1
    for a, e in ((12, 40), (12, 300), (19, 214), (19, 215), (20, 60), (100, 150), (300, 1000), (200, 700),
                 (506, 1087), (853, 1300)):
        k = a + (6 if a <= 19 else 11)
        c = crc_attach(rng.integers(0, 2, a), 6 if a <= 19 else 11)
        n, kind, mode = construct(a, k, e)
        _, want = encode_u(kind, c)
        codeword, channel = model.polar_encode_uci(a, k, e, c)
        check(np.array_equal(codeword, want), f"codeword A={a} E={e} against the transcription")
        check(np.array_equal(channel, rate_match(n, mode, want, e)), f"rate matching A={a} E={e}")
        checked += 1
    print(f"encoder: {checked} codewords")


def check_rate_recovery(rng):
    checked = 0
    for a, e in ((20, 100), (300, 1000), (300, 2000), (12, 300), (100, 150), (19, 9000), (853, 1100)):
        k = a + (6 if a <= 19 else 11)
        n, kind, mode = construct(a, k, e)
        for scale in (3, 40, 127):
            llrs = rng.integers(-scale, scale + 1, e).astype(np.int8)
            if scale == 127:
                llrs[0] = -128
            got = model.polar_rate_recover_uci(a, k, e, llrs)
            check(np.array_equal(got, rate_recover(n, mode, llrs.astype(int))), f"rate recovery A={a} E={e}")
            if mode == model.POLAR_REPEAT and scale == 3 and e <= 4 * n:
                e_llr = np.zeros(e)
                e_llr[channel_interleave(np.arange(e))] = llrs
                want = py3gpp.nrRateRecoverPolar(e_llr, k, n, discardRepetition=False)
                check(np.array_equal(got, want), f"rate recovery A={a} E={e} against nrRateRecoverPolar")
            checked += 1
    print(f"rate recovery: {checked} cases")


def noisy(rng, channel, snr_db):
    sigma = np.sqrt(0.5 / 10 ** (snr_db / 10))
    rx = (1 - 2 * channel.astype(float)) + sigma * rng.standard_normal(channel.size)
    return np.clip(np.round(rx * 2 / sigma ** 2 * 2), -128, 127).astype(np.int8)


def check_noiseless(rng):
    cases = [(20, 40), (12, 32), (12, 64), (19, 100), (20, 64), (40, 128), (100, 256), (12, 300), (150, 512),
             (300, 1000), (19, 2000), (500, 1024), (853, 1024), (1012, 1087), (60, 100), (30, 60)]
    seen = set()
    for a, e in cases:
        k = a + (6 if a <= 19 else 11)
        kind, mode = model.polar_construct_uci(a, k, e)
        c = crc_attach(rng.integers(0, 2, a), 6 if a <= 19 else 11)
        _, channel = model.polar_encode_uci(a, k, e, c)
        llrs = np.where(channel == 1, -20, 20).astype(np.int8)
        lam = model.polar_rate_recover_uci(a, k, e, llrs)
        bits, crc_ok, metric, crc_paths = model.polar_decode(kind, lam, a > 19)
        check(np.array_equal(bits[0], c) and crc_ok[0] and metric[0] == 0,
              f"noiseless decode A={a} E={e} N={len(kind)} mode {mode}")
        seen.add(len(kind))
    check(seen == {32, 64, 128, 256, 512, 1024}, f"noiseless decodes cover N {sorted(seen)}")
    print(f"noiseless: {len(cases)} codewords, N {sorted(seen)}")


def check_list_decoder(rng):
    cases = [(12, 32, 1.0), (12, 60, -4.0), (19, 40, 0.0), (20, 48, -1.0), (20, 40, 3.0), (25, 64, 0.0),
             (40, 64, 0.0), (50, 128, 0.0), (12, 250, -10.0), (30, 128, -5.0), (80, 128, 0.0), (100, 256, 1.0),
             (19, 215, -9.0), (300, 400, 2.0)]
    count = failed = metrics = 0
    for a, e, snr in cases:
        k = a + (6 if a <= 19 else 11)
        kind, mode = model.polar_construct_uci(a, k, e)
        for trial in range(6 if len(kind) <= 128 else 2):
            c = crc_attach(rng.integers(0, 2, a), 6 if a <= 19 else 11)
            _, channel = model.polar_encode_uci(a, k, e, c)
            llrs = noisy(rng, channel, snr)
            if trial == 0:
                llrs = (np.sign(llrs) * 8).astype(np.int8)  # equal magnitudes
            lam = model.polar_rate_recover_uci(a, k, e, llrs)
            bits, crc_ok, metric, crc_paths = model.polar_decode(kind, lam, a > 19)
            want = scl_reference(list(kind), [int(x) for x in lam], 6 if a <= 19 else 11)
            got = (bits[0], bool(crc_ok[0]), int(metric[0]), int(crc_paths[0]))
            same = np.array_equal(got[0], want[0]) and got[1:] == want[1:]
            check(same, f"list decoder A={a} E={e} SNR {snr} trial {trial}: model {got[1:]}, transcription {want[1:]}")
            count += 1
            failed += not want[1]
            metrics += want[2] > 0
    check(failed > 0 and metrics > 5, "list decoder cases reach CRC failures and nonzero final metrics")
    print(f"list decoder: {count} codewords against the transcription, {failed} CRC failures, "
          f"{metrics} nonzero final metrics")


def check_reduced_sizes(rng):
    """Rate-1 nodes of at most min(64, PsclLanes) positions, and no N above 2^PsclMaxLog2N"""
    def against_transcription(kind, lam, sizes, what):
        bits, crc_ok, metric, crc_paths = model.polar_decode(kind, lam, True, sizes)
        want = scl_reference(list(kind), [int(x) for x in lam], 11, min(64, sizes.pscl_lanes))
        got = (bits[0], bool(crc_ok[0]), int(metric[0]), int(crc_paths[0]))
        check(np.array_equal(got[0], want[0]) and got[1:] == want[1:],
              f"list decoder at {sizes.pscl_lanes} lanes, {what}: model {got[1:]}, transcription {want[1:]}")

    count = 0
    for sizes in (model.BuildSizes(384, 16, 8), model.BuildSizes(384, 8, 7)):
        for a, e, snr in ((80, 128, 0.0), (120, 256, 2.0), (60, 128, -1.0), (200, 256, 3.0)):
            kind, _ = model.polar_construct_uci(a, a + 11, e)
            if len(kind) > 1 << sizes.pscl_max_log2_n:
                continue
            c = crc_attach(rng.integers(0, 2, a), 11)
            _, channel = model.polar_encode_uci(a, a + 11, e, c)
            against_transcription(kind, model.polar_rate_recover_uci(a, a + 11, e, noisy(rng, channel, snr)), sizes,
                                  f"A={a} E={e}")
            count += 1

    # The shorter rate-1 nodes change the chosen path of a few random inputs in a hundred
    differ = 0
    sizes = model.BuildSizes(384, 16, 8)
    for a, e in ((203, 220), (122, 143)):
        kind, _ = model.polar_construct_uci(a, a + 11, e)
        lams = rng.integers(-20, 21, (200, len(kind))).astype(np.int8)
        reduced = model.polar_decode(kind, lams, True, sizes)
        shipped = model.polar_decode(kind, lams, True)
        changed = [i for i in range(len(lams)) if not (np.array_equal(reduced[0][i], shipped[0][i]) and
                                                      reduced[2][i] == shipped[2][i] and reduced[3][i] == shipped[3][i])]
        for i in changed[:2]:
            against_transcription(kind, lams[i], sizes, f"A={a} E={e} random input {i}")
            count += 1
        differ += len(changed)
    check(differ > 0, "the rate-1 limit changes some decode")

    kind, _ = model.polar_construct_uci(40, 51, 400)
    try:
        model.polar_decode(kind, np.zeros(len(kind), np.int8), True, model.BuildSizes(384, 16, 8))
        check(False, f"N = {len(kind)} decoded by a build of N up to 256")
    except RuntimeError:
        pass

    for sizes in ((384, 64, 11), (384, 64, 6), (384, 64, 7), (384, 24, 10), (384, 128, 10), (384, 32, 6)):
        try:
            model.Model(model.BuildSizes(*sizes))
            check(False, f"build sizes {sizes} accepted")
        except RuntimeError:
            pass
    for sizes in ((384, 8, 7), (384, 32, 7), (384, 64, 8)):
        model.Model(model.BuildSizes(*sizes))

    m = model.Model(model.BuildSizes(32, 16, 8))
    for a, e, log2_n in ((40, 400, 9), (300, 1000, 10), (40, 250, 8)):
        desc = model.polar_descriptor(a, e, llr_addr=0x1000, out_addr=0x9000, cookie=0x77)
        m.write(0x1000, bytes(e))
        result = m.run_job(desc, index=5, ring=2)
        check(len(model.polar_construct_uci(a, a + 11, e)[0]) == 1 << log2_n, f"job A={a} E={e}: N is 2^{log2_n}")
        if log2_n > 8:
            check(result["status"] == 2 and not any(result["words"][2:]) and not result["writes"],
                  f"job A={a} E={e} at N up to 256: INVALID_PARAM touching nothing")
        else:
            check(result["status"] in (0, 1) and result["writes"], f"job A={a} E={e} at N up to 256 decodes")
    print(f"reduced sizes: {count} codewords against the transcription, {differ} of 400 random inputs decode "
          "otherwise than in the shipped build; N limit and allowed sizes checked")


def check_job():
    m = model.Model()
    rng = np.random.default_rng(77)
    for a, e, c_want in ((12, 100, 1), (300, 1000, 1), (360, 1088, 2), (1013, 2100, 2), (1013, 2101, 2),
                         (1706, 2200, 2), (11, 100, 0), (1707, 4000, 0), (19, 27, 0), (19, 28, 1),
                         (359, 1100, 1), (360, 1087, 1), (700, 1089, 2)):
        desc = model.polar_descriptor(a, e, llr_addr=0x1000, out_addr=0x9000, cookie=0x55)
        c_segments = 2 if a >= 1013 or (a >= 360 and e >= 1088) else 1
        if c_want == 0:
            result = m.run_job(desc, index=3, ring=2)
            check(result["status"] == 2 and all(w == 0 for w in result["words"][2:]), f"INVALID_PARAM A={a} E={e}")
            continue
        check(c_segments == c_want, "segmentation rule in the test")
        a_prime = c_segments * -(-a // c_segments)
        k = a_prime // c_segments + (6 if a <= 19 else 11)
        e_r = e // c_segments
        payload = rng.integers(0, 2, a).astype(np.uint8)
        channel, plan = uci_encode(payload, e)
        check(plan["c"] == c_segments and plan["k"] == k and plan["e"] == e_r and len(channel) == c_segments * e_r,
              f"generator plan A={a} E={e}")
        llrs = np.where(channel == 1, -30, 30).astype(np.int8).tobytes() + bytes(e - len(channel))
        m.write(0x1000, llrs)
        result = m.run_job(desc, index=3, ring=2)
        words = result["words"]
        packed = np.packbits(payload).tobytes()
        got = bytes(result["writes"][0][2])
        log2_n = len(model.polar_construct_uci(a, k, e_r)[0]).bit_length() - 1
        check(result["status"] == 0 and got == packed, f"job A={a} E={e}: status {result['status']}")
        check(words[2] == c_segments | (0x30 if c_segments == 2 else 0x10) | (log2_n << 8),
              f"job A={a} E={e}: word 2 0x{words[2]:x}")
        check(words[3] >> 20 == k and (words[4] >> 20 == (k if c_segments == 2 else 0)),
              f"job A={a} E={e}: K fields")
    print("job: segmentation, payload, record and INVALID_PARAM checked")


def main():
    rng = np.random.default_rng(2026)
    check_tables()
    check_crc(rng)
    check_construction(rng)
    check_encoder(rng)
    check_rate_recovery(rng)
    check_noiseless(rng)
    check_list_decoder(rng)
    check_reduced_sizes(rng)
    check_job()
    if FAILURES:
        print(f"{len(FAILURES)} polar model checks failed")
        sys.exit(1)
    print("PASS polar model checks")


if __name__ == "__main__":
    main()
