import os
import sys
import time

import numpy as np
from py3gpp import nrCodeBlockSegmentLDPC, nrCRCEncode, nrPolarEncode, nrRateMatchPolar
from py3gpp.nrDLSCHInfo import getZlist

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "tests"))
import encode_image  # noqa: E402
import sfec_model as model  # noqa: E402
from ldpc_image import attach_crc, encode_blocks, plan  # noqa: E402

passed = 0
failed = 0


def check(condition, what):
    global passed, failed
    if condition:
        passed += 1
    else:
        failed += 1
        print(f"FAIL: {what}")


def run_encode(sim, desc, ring, payload_bytes=b"", in_addr=0x1000):
    if payload_bytes:
        sim.write(in_addr, payload_bytes)
    return sim.run_job(desc, ring=ring)


def status_of(result):
    return result["words"][0] >> 16 & 0xFF


# LDPC CODEWORDS, EVERY LIFTING SIZE OF BOTH GRAPHS
def test_ldpc_codewords(rng):
    for bg in (1, 2):
        largest = {}
        for tbs in range(24, 3841 if bg == 2 else 8425, 8):
            p = plan(tbs, bg, 1, 1, 0, 1)
            if p["c"] == 1:
                largest[p["z"]] = tbs
        # In BG2 a TB of at least 24 bits takes Z of 7 or more, and no B that is a multiple of 8
        # falls in 6Z - 5 to 6Z for Z of 9 or 13.
        reachable = [int(z) for z in getZlist() if bg == 1 or z not in (2, 3, 4, 5, 6, 9, 13)]
        check(sorted(largest) == reachable, f"BG{bg} sizes reach {len(reachable)} lifting sizes")
        for z, tbs in sorted(largest.items()):
            payload = rng.integers(0, 2, tbs)
            blocks = nrCodeBlockSegmentLDPC(attach_crc(payload, "24A" if tbs > 3824 else "16"), bg)
            coded = encode_blocks(blocks, bg, z)[:, 0]
            desc = model.encode_descriptor(tbs, bg - 1, 2, 1, 0, 4 * tbs)
            info = blocks[:, 0].copy()
            k_prime = int(np.sum(info != -1))
            ours = model.ldpc_encode_block(desc, info[:k_prime].astype(np.uint8))
            fillers = coded == -1
            ok = ours.size == coded.size + 2 * z and np.array_equal(ours[:2 * z], info[:2 * z].astype(np.uint8))
            ok = ok and np.array_equal(ours[2 * z:][~fillers], coded[~fillers].astype(np.uint8))
            ok = ok and not ours[2 * z:][fillers].any()
            check(ok, f"BG{bg} Z={z} codeword equals py3gpp's")


# LDPC ENCODE JOBS
def ldpc_job_case(sim, index, tbs, bg, qm, layers, rv, g, lbrm=0, tbs_lbrm=0, seed=0):
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, tbs)
    expected, p = encode_image.ldpc_expected(payload, tbs, bg, qm, layers, rv, g, lbrm, tbs_lbrm)
    in_addr = 0x10_0000 * (index + 1) + int(rng.integers(0, 64))
    out_addr = 0x80_0000_0000 + 0x40_0000 * index + int(rng.integers(0, 64))
    desc = model.encode_descriptor(tbs, bg - 1, qm, layers, rv, g, lbrm, tbs_lbrm, in_addr, out_addr, cookie=index)
    result = run_encode(sim, desc, 1, np.packbits(payload.astype(np.uint8)).tobytes(), in_addr)
    what = f"encode A={tbs} BG{bg} Qm={qm} NL={layers} RV{rv} G={g} LBRM={lbrm}"
    check(status_of(result) == 0, f"{what}: status OK")
    check((result["words"][2] >> 8 & 0xFF) == p["c"] and all(w == 0 for w in result["words"][3:]),
          f"{what}: result words")
    writes = result["writes"]
    single = len(writes) == 1 and writes[0][1] == out_addr and writes[0][2].size == (g + 7) // 8
    check(single, f"{what}: one write of ceil(G/8) bytes")
    if single:
        check(np.array_equal(np.unpackbits(writes[0][2])[:g], expected), f"{what}: coded bits equal py3gpp's")
        check(not np.unpackbits(writes[0][2])[g:].any(), f"{what}: zeros after the last bit")


def test_ldpc_jobs(rng):
    sim = model.Model()
    cases = [
        (1000, 1, 2, 1, 0, 3000), (1000, 1, 4, 2, 1, 3000), (1000, 1, 6, 3, 2, 3006), (1000, 1, 8, 4, 3, 3008),
        (1000, 1, 1, 1, 3, 5001), (504, 2, 2, 1, 0, 1500), (504, 2, 2, 1, 3, 9000), (48, 2, 1, 1, 2, 97),
        (96, 2, 2, 1, 1, 400), (200, 2, 4, 1, 0, 800), (3824, 2, 6, 2, 2, 12000), (3816, 2, 2, 1, 1, 8000),
        (8424, 1, 2, 1, 0, 25344), (8424, 1, 4, 1, 2, 9388), (20496, 1, 6, 2, 1, 30000), (25248, 1, 4, 4, 3, 40000),
        (11496, 2, 2, 1, 0, 33002), (60008, 1, 8, 2, 2, 80000),
    ]
    for index, case in enumerate(cases):
        ldpc_job_case(sim, index, *case, seed=index)
    # Limited buffer with every RV, and a TB whose E_r differ
    base = len(cases)
    for rv in range(4):
        ldpc_job_case(sim, base + rv, 25248, 1, 4, 2, rv, 52000, lbrm=1, tbs_lbrm=40000, seed=50 + rv)
        ldpc_job_case(sim, base + 4 + rv, 3000, 2, 2, 1, rv, 6000, lbrm=1, tbs_lbrm=5000, seed=60 + rv)
    ldpc_job_case(sim, base + 8, 16848, 1, 2, 3, 0, 20004, seed=70)
    # CRC16 and CRC24A either side of 3,824
    ldpc_job_case(sim, base + 9, 3824, 1, 2, 1, 0, 8000, seed=71)
    ldpc_job_case(sim, base + 10, 3832, 1, 2, 1, 0, 8000, seed=72)


def test_ldpc_invalid():
    sim = model.Model()
    base = dict(tbs=1000, bg=0, qm=2, layers=1, rv=0, g=3000)
    for name, changes in [("tbs 16", dict(tbs=16)), ("tbs not multiple of 8", dict(tbs=1004)),
                          ("qm 3", dict(qm=3)), ("layers 0", dict(layers=0)), ("layers 5", dict(layers=5)),
                          ("C above 152", dict(tbs=600000, bg=1, g=1200000)), ("B not multiple of 8C",
                                                                                dict(tbs=10000, g=30000)),
                          ("G 0", dict(g=0)), ("G not multiple of NL.Qm", dict(g=3001)),
                          ("a block with E 0", dict(tbs=16848, g=4)), ("Nref too small", dict(lbrm=True, tbs_lbrm=100))]:
        fields = dict(base, **changes)
        result = sim.run_job(model.encode_descriptor(**fields), ring=1)
        check(status_of(result) == 2 and not result["writes"] and not any(result["words"][2:]),
              f"encode INVALID_PARAM: {name}")
    # Reserved fields of ring 1, max_iter 0 among them, are ignored
    desc = bytearray(model.decode_descriptor(1000, 0, 2, 1, 0, 3000, max_iter=31, early_term=True, harq_combine=True,
                                             harq_span=0xFFFF, harq_addr=0x1001))
    check(status_of(sim.run_job(bytes(desc), ring=1)) == 0, "reserved fields of ring 1 are ignored")


# POLAR ENCODE
def polar_case(sim, a, e, pbch=0, rnti=0, seed=0, junk=False):
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, a)
    expected, n = encode_image.polar_expected(payload, pbch, rnti, e)
    field = np.zeros(160, np.uint8)
    field[:a] = payload
    if junk:
        field[a:] = rng.integers(0, 2, 160 - a)
    desc = model.polar_encode_descriptor(field, e, pbch=pbch, rnti=rnti, out_addr=0x9000 + seed % 64, cookie=seed,
                                         payload_bits=a)
    result = sim.run_job(desc, ring=3)
    what = f"polar A={a} E={e} PBCH={pbch} RNTI=0x{rnti:04x}"
    k = (32 if pbch else max(a, 12)) + 24
    check(status_of(result) == 0, f"{what}: status OK")
    words = result["words"]
    check(words[2] == (n.bit_length() - 1) | (k << 16) and not any(words[3:]), f"{what}: log2_n and K")
    got = np.unpackbits(result["writes"][0][2])[:e]
    check(np.array_equal(got, expected), f"{what}: coded bits equal the py3gpp chain")
    crc = model.polar_crc_block(desc)
    check(np.array_equal(crc, encode_image.polar_crc_block(payload, pbch, rnti)), f"{what}: CRC and RNTI mask")
    return model.polar_encode_plan(desc)


def test_polar(rng):
    sim = model.Model()
    modes = set()
    for a in range(1, 141):
        k = max(a, 12) + 24
        for e in sorted({k, int(rng.integers(k, 1729)), 108 * int(rng.choice([1, 2, 4, 8, 16]))}):
            if e < k:
                continue
            p = polar_case(sim, a, e, rnti=int(rng.integers(0, 1 << 16)), seed=a * 7 + e, junk=bool(a % 2))
            modes.add(p["mode"])
    check(modes == {0, 1, 2}, "sweep reached repetition, puncturing and shortening")
    for e in (864, 56, 100, 300, 511, 512, 1728):
        polar_case(sim, 32, e, pbch=1, seed=e)

    # PBCH against py3gpp's own BCH chain tail: nrBCH encodes at N = 512 and E = 864
    payload = rng.integers(0, 2, 32)
    tail = nrRateMatchPolar(nrPolarEncode(nrCRCEncode(payload, "24C")[:, 0], 0, nmax=9, iil=True), 0, 864)
    desc = model.polar_encode_descriptor(payload, 864, pbch=1)
    check(np.array_equal(model.polar_encode_bits(desc), tail), "PBCH equals nrBCH's CRC, polar and rate-matching steps")

    # Mother code sizes of the aggregation levels
    for al, log2_n in ((1, 7), (2, 8), (4, 9), (8, 9), (16, 9)):
        p = model.polar_encode_plan(model.polar_encode_descriptor(np.ones(40, np.uint8), 108 * al))
        check(p["log2_n"] == log2_n, f"AL{al}: N = 2^{p['log2_n']}, expected 2^{log2_n}")


def test_polar_invalid():
    sim = model.Model()
    for name, payload_bits, e, pbch in [("A 0", 0, 200, 0), ("A 141", 141, 500, 0), ("A 255", 255, 1000, 0),
                                        ("PBCH A 31", 31, 864, 1), ("PBCH A 33", 33, 864, 1),
                                        ("E below K", 30, 53, 0), ("E below K for small A", 1, 35, 0),
                                        ("E 1729", 40, 1729, 0), ("E 0", 40, 0, 0), ("PBCH E 55", 32, 55, 1)]:
        desc = model.polar_encode_descriptor(np.ones(160, np.uint8), e, pbch=pbch, payload_bits=payload_bits)
        result = sim.run_job(desc, ring=3)
        check(status_of(result) == 2 and not result["writes"] and not any(result["words"][2:]),
              f"polar INVALID_PARAM: {name}")
    for payload_bits, e in ((140, 164), (1, 36), (12, 36), (32, 1728)):
        desc = model.polar_encode_descriptor(np.ones(160, np.uint8), e, payload_bits=payload_bits)
        check(status_of(sim.run_job(desc, ring=3)) == 0, f"polar A={payload_bits} E={e} is legal")


def main():
    rng = np.random.default_rng(2027)
    for test in (test_ldpc_codewords, test_ldpc_jobs, test_ldpc_invalid, test_polar, test_polar_invalid):
        start = time.monotonic()
        if test.__code__.co_argcount:
            test(rng)
        else:
            test()
        print(f"{test.__name__}: {time.monotonic() - start:.1f} s")
    print(f"encoder model checks: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
