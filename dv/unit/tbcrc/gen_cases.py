import argparse
import os
import struct
import sys

import numpy as np
from py3gpp import nrCodeBlockSegmentLDPC, nrCRCDecode, nrCRCEncode, nrDLSCHInfo, nrRateMatchLDPC

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import sfec_model  # noqa: E402

TBS_MAX = 1277992
LIFT_SIZES = sorted(a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a << j <= 384)
LIFT_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
START = {0: (0, 17, 33, 56), 1: (0, 13, 25, 43)}
STATUS = {"OK": 0, "CRC_FAIL": 1, "INVALID_PARAM": 2, "AXI_ERROR": 3, "FETCH_ERROR": 4,
          "HARQ_DEP": 5}
INJECT_NONE, INJECT_LLR, INJECT_HARQ_READ, INJECT_HARQ_DEP, INJECT_PAYLOAD = range(5)


def lift_set(z):
    for index, base in enumerate(LIFT_BASES):
        if z % base == 0 and (z // base) & (z // base - 1) == 0:
            return index
    raise ValueError(z)


def plan(d):
    """Segmentation and rate-matching plan of a descriptor, or None when it is invalid."""
    a, bg, qm, nl = d["tbs"], d["bg"], d["qm"], d["layers"]
    if a < 24 or a > TBS_MAX or a % 8:
        return None
    if qm not in (1, 2, 4, 6, 8) or nl == 0 or nl > 4:
        return None
    if d["max_iter"] == 0 or d["max_iter"] > 20:
        return None
    if (d["combine"] or d["writeback"]) and d["harq_addr"] % 64:
        return None
    crc_len = 24 if a > 3824 else 16
    b = a + crc_len
    kcb = 8448 if bg == 0 else 3840
    if b <= kcb:
        c, kp = 1, b
    else:
        c = -(-b // (kcb - 24))
        if c > 152 or b % (8 * c):
            return None
        kp = b // c + 24
    if bg == 0:
        kb = 22
    else:
        kb = 10 if b > 640 else 9 if b > 560 else 8 if b > 192 else 6
    z = min(s for s in LIFT_SIZES if kb * s >= kp)
    k = (22 if bg == 0 else 10) * z
    n = (66 if bg == 0 else 50) * z
    ncb = n
    if d["lbrm"]:
        nref = 3 * d["tbs_lbrm"] // (2 * c)
        if nref < k - 2 * z + 1:
            return None
        ncb = min(n, nref)
    if d["combine"] and d["harq_span"] > ncb:
        return None
    g = d["coded_bits"]
    if g == 0 or g >= 1 << 24 or g % (nl * qm):
        return None
    symbols = g // (nl * qm)
    if symbols // c == 0:
        return None
    e = [nl * qm * (symbols // c) if r <= c - 1 - symbols % c else
         nl * qm * (-(-symbols // c)) for r in range(c)]
    k0 = (START[bg][d["rv"]] * ncb // n) * z
    fill_start, fill_end = kp - 2 * z, k - 2 * z

    def reach(count):
        position = k0
        while count:
            if position >= ncb:
                return ncb
            if not fill_start <= position < fill_end:
                count -= 1
            position += 1
        return position

    span = max(reach(x) for x in set(e))
    if d["combine"]:
        span = max(span, d["harq_span"])
    info_columns = 22 if bg == 0 else 10
    rows = -(-(span + 2 * z) // z) - info_columns
    rows = min(max(rows, 4), 46 if bg == 0 else 42)
    stride = -(-ncb * 6 // 512)
    return dict(crc_len=crc_len, b=b, c=c, kp=kp, kb=kb, z=z, k=k, n=n, ncb=ncb, e=e, k0=k0,
                span=span, rows=rows, stride=stride,
                crc_sel=0 if c > 1 else (1 if crc_len == 24 else 2))


def cross_check(d, p):
    """Compares the plan with py3gpp where py3gpp covers the case."""
    if d["bg"] == 0 and d["tbs"] <= 292:
        return
    info = nrDLSCHInfo(d["tbs"], 0.9 if d["bg"] == 0 else 0.2)
    assert info["BGN"] == d["bg"] + 1
    assert info["C"] == p["c"], (info["C"], p["c"])
    assert info["Zc"] == p["z"] and info["K"] == p["k"], (info, p["z"], p["k"])
    assert info["F"] == p["k"] - p["kp"]
    if d["layers"] == 1 and not d["lbrm"] and p["c"] <= 16 and d["coded_bits"] < 1 << 18:
        modulation = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}[d["qm"]]
        marks = np.tile(np.arange(p["c"]), (p["n"], 1))
        out = nrRateMatchLDPC(marks, d["coded_bits"], d["rv"], modulation, 1)
        assert list(np.bincount(out.astype(int), minlength=p["c"])) == p["e"]
        # Reach over positions, fillers removed as py3gpp does
        for r in (0, p["c"] - 1):
            positions = np.arange(p["n"])
            positions[p["kp"] - 2 * p["z"]:p["k"] - 2 * p["z"]] = -1
            picked = nrRateMatchLDPC(positions[:, None], p["e"][r], d["rv"], modulation, 1)
            wraps = p["e"][r] > p["ncb"] - (p["k"] - p["kp"]) or picked.min() < p["k0"]
            expected = p["ncb"] if wraps else int(picked.max()) + 1
            assert expected <= p["span"]
            assert r != p["c"] - 1 or d["combine"] or expected == p["span"]


def model_check(d, p, words):
    """Compares the plan with the reference model's planner on the same descriptor bytes."""
    ref = sfec_model.plan(struct.pack("<16I", *words))
    assert bool(ref["valid"]) == (p is not None), (d, ref["reason"])
    if p is None:
        return
    assert (ref["c"], ref["k_prime"], ref["z"], ref["k"], ref["ncb"], ref["new_span"], ref["rows"],
            ref["stride_beats"], ref["crc_sel"]) == (p["c"], p["kp"], p["z"], p["k"], p["ncb"],
                                                   p["span"], p["rows"], p["stride"],
                                                   p["crc_sel"]), (d, ref)
    assert [b["e"] for b in ref["blocks"]] == p["e"]
    assert all(b["k0"] == p["k0"] for b in ref["blocks"])


def random_descriptor(rng, kind):
    d = dict(tbs=0, bg=int(rng.integers(2)), qm=int(rng.choice([1, 2, 4, 6, 8])),
             layers=int(rng.integers(1, 5)), rv=int(rng.integers(4)),
             max_iter=int(rng.integers(1, 21)), early_term=int(rng.integers(2)),
             combine=int(rng.random() < 0.3), writeback=int(rng.random() < 0.5), lbrm=0,
             coded_bits=0, tbs_lbrm=0, harq_span=0,
             llr_addr=int(rng.integers(0, 1 << 39)),
             harq_addr=int(rng.integers(0, 1 << 33)) * 64, cookie=int(rng.integers(1 << 16)))
    kcb = 8448 if d["bg"] == 0 else 3840
    if kind == "big":
        d["bg"], kcb = 0, 8448
        c = 152 if rng.random() < 0.5 else int(rng.integers(100, 153))
        tb_bits = 8 * int(rng.integers(-(-(kcb - 24) * (c - 1) // (8 * c)), (kcb - 24) // 8 + 1))
        d["tbs"] = min(c * tb_bits - 24, TBS_MAX)
        d["tbs"] -= d["tbs"] % 8
    elif rng.random() < 0.45:
        crc_len = 16
        d["tbs"] = 8 * int(rng.integers(3, (kcb - 16) // 8 + 1))
        if d["tbs"] > 3824:
            d["tbs"] = min(d["tbs"], kcb - 24)
    else:
        c = int(rng.integers(2, 9)) if rng.random() < 0.9 else int(rng.integers(2, 40))
        low = -(-(kcb - 24) * (c - 1) // (8 * c)) + 1
        tb_bits = 8 * int(rng.integers(low, (kcb - 24) // 8 + 1))
        d["tbs"] = c * tb_bits - 24
        if d["tbs"] <= 3824:
            d["tbs"] = 8 * int(rng.integers(3, 400))
    nlqm = d["layers"] * d["qm"]
    probe = plan(dict(d, combine=0, writeback=0, coded_bits=nlqm * 64, harq_addr=0))
    c = probe["c"] if probe else 1
    kp = probe["kp"] if probe else d["tbs"]
    if rng.random() < 0.05:
        per_block = int(kp * rng.uniform(8, 20))
    else:
        per_block = int(kp * rng.uniform(1.02, 4.0))
    symbols = c * max(1, per_block // nlqm) + int(rng.integers(0, c))
    d["coded_bits"] = min(nlqm * symbols, (((1 << 24) - 1) // nlqm) * nlqm)
    if rng.random() < 0.3 and probe:
        d["lbrm"] = 1
        if rng.random() < 0.2:
            d["tbs_lbrm"] = int(rng.integers(1 << 22, 1 << 32))
        else:
            floor = probe["k"] - 2 * probe["z"] + 1
            nref = int(rng.integers(floor, int(probe["n"] * 1.3) + 2))
            d["tbs_lbrm"] = -(-nref * 2 * c // 3)
    if probe:
        ncb = probe["n"]
        if d["lbrm"]:
            ncb = min(ncb, 3 * d["tbs_lbrm"] // (2 * c))
        d["harq_span"] = int(rng.integers(0, max(ncb, 0) + 1))
    return d


def break_descriptor(rng, d):
    rule = int(rng.integers(11))
    if rule == 0:
        d["tbs"] = int(rng.choice([0, 8, 16, 20, 1277992 + 8, (1 << 21) - 8]))
    elif rule == 1:
        d["tbs"] += int(rng.integers(1, 8))
    elif rule == 2:
        d["qm"] = int(rng.choice([0, 3, 5, 7, 9, 15]))
    elif rule == 3:
        d["layers"] = int(rng.choice([0, 5, 6, 7]))
    elif rule == 4:
        d["max_iter"] = int(rng.choice([0, 21, 25, 31]))
    elif rule == 5:
        d["bg"], d["tbs"] = 1, 8 * int(rng.integers(72000, 159749))
    elif rule == 6:
        d["coded_bits"] = int(rng.choice([0, 1 << 24, (1 << 32) - 1]))
    elif rule == 7:
        d["coded_bits"] = d["coded_bits"] + 1 if d["layers"] * d["qm"] > 1 else 0
    elif rule == 8:
        d["lbrm"], d["tbs_lbrm"] = 1, int(rng.integers(0, 200))
    elif rule == 9:
        d["combine"], d["harq_span"] = 1, 0xFFFF
    else:
        d["writeback"], d["harq_addr"] = 1, d["harq_addr"] + int(rng.integers(1, 64))
    return d


POLYS = {"24A": (0x864CFB, 24), "24B": (0x800063, 24), "16": (0x1021, 16)}


def crc_table(poly, width):
    table = []
    for byte in range(256):
        state = byte << (width - 8)
        for _ in range(8):
            state = (state << 1) ^ (poly if state >> (width - 1) & 1 else 0)
        table.append(state & ((1 << width) - 1))
    return table


TABLES = {name: crc_table(*value) for name, value in POLYS.items()}


def crc_bytes(data, name):
    """CRC of a byte string, MSB first, zero start, as TS 38.212 section 5.1 attaches it."""
    width = POLYS[name][1]
    table, state, mask = TABLES[name], 0, (1 << width) - 1
    for byte in data:
        state = ((state << 8) & mask) ^ table[(state >> (width - 8)) ^ byte]
    return state


def crc_passes(bits, poly):
    return not np.any(np.asarray(nrCRCDecode(bits, poly)[1]))


def bits_to_bytes(bits):
    return bytes(np.packbits(np.asarray(bits, dtype=np.uint8)))


def descriptor_words(d, rng, scramble):
    words = [0] * 16
    words[0] = d["cookie"]
    words[1] = d["tbs"] & 0x1FFFFF
    words[2] = ((d["bg"] & 1) | (d["qm"] & 15) << 4 | (d["layers"] & 7) << 8 |
                (d["rv"] & 3) << 12 | (d["max_iter"] & 31) << 16 | d["early_term"] << 24 |
                d["combine"] << 25 | d["writeback"] << 26 | d["lbrm"] << 27)
    words[3] = d["coded_bits"] & 0xFFFFFFFF
    words[4] = d["tbs_lbrm"] & 0xFFFFFFFF
    words[5] = d["harq_span"] & 0xFFFF
    for index, name in ((6, "llr_addr"), (8, "out_addr"), (10, "harq_addr")):
        words[index] = d[name] & 0xFFFFFFFF
        words[index + 1] = d[name] >> 32 & 0xFF
    if scramble:
        reserved = {0: 0xFFFF0000, 1: 0xFFE00000, 2: 0xF0C0C80E, 5: 0xFFFF0000, 7: 0xFFFFFF00,
                    9: 0xFFFFFF00, 11: 0xFFFFFF00, 12: ~0, 13: ~0, 14: ~0, 15: ~0}
        for index, mask in reserved.items():
            words[index] |= int(rng.integers(0, 1 << 32)) & mask & 0xFFFFFFFF
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=60)
    parser.add_argument("--big", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    lines = []
    out_addr = (1 << 36) + int(rng.integers(0, 4096))
    kinds = ["big"] * args.big + ["normal"] * (args.jobs - args.big)
    rng.shuffle(kinds)
    for ring_index, kind in enumerate(kinds):
        fetch_error = kind != "big" and rng.random() < 0.08
        d = random_descriptor(rng, kind)
        d["out_addr"] = out_addr
        if kind != "big" and rng.random() < 0.15:
            d = break_descriptor(rng, d)
        p = None if fetch_error else plan(d)
        inject = INJECT_NONE
        if p and rng.random() < 0.2:
            inject = int(rng.integers(1, 5))
        lines.append(f"job {int(fetch_error)} {ring_index & 0xFFFF} {inject}")
        words = [0] * 16 if fetch_error else descriptor_words(d, rng, rng.random() < 0.3)
        lines.append("desc " + " ".join(f"{w:08x}" for w in words))
        if not fetch_error:
            model_check(d, p, words)
        if fetch_error or p is None:
            status = "FETCH_ERROR" if fetch_error else "INVALID_PARAM"
            cookie = 0 if fetch_error else d["cookie"]
            lines.append(f"expect {cookie} {STATUS[status]} 0 0 0 0 0 " + " ".join(["0"] * 5))
            lines.append("commands 0")
            lines.append("blocks 0")
            lines.append(f"payload {d['out_addr']:x} 0 -")
            continue
        cross_check(d, p)
        c, kp, crc_len = p["c"], p["kp"], p["crc_len"]

        # TRANSPORT BLOCK
        # Segmentation and CRCs run on bytes; py3gpp repeats them bit by bit on small TBs.
        tb_poly = "24A" if crc_len == 24 else "16"
        payload = rng.integers(0, 256, d["tbs"] // 8, dtype=np.uint8).tobytes()
        tb = payload + crc_bytes(payload, tb_poly).to_bytes(crc_len // 8, "big")
        tb_bits = kp - 24 if c > 1 else kp
        chunk = tb_bits // 8
        if c > 1:
            blocks = [tb[r * chunk:(r + 1) * chunk] for r in range(c)]
            blocks = [x + crc_bytes(x, "24B").to_bytes(3, "big") for x in blocks]
        else:
            blocks = [tb]
        if p["b"] <= 24000:
            bits = np.unpackbits(np.frombuffer(payload, dtype=np.uint8)).astype(int)
            reference = nrCodeBlockSegmentLDPC(nrCRCEncode(bits, tb_poly)[:, 0], d["bg"] + 1)
            assert reference.shape == (p["k"], c)
            for r in range(c):
                assert bits_to_bytes(reference[:kp, r]) == blocks[r]
        decoded = [bytearray(x) for x in blocks]
        if rng.random() < 0.25:
            for _ in range(int(rng.integers(1, 3))):
                r = int(rng.integers(c))
                decoded[r][int(rng.integers(kp // 8))] ^= 1 << int(rng.integers(8))
        iterations = [int(rng.integers(1, d["max_iter"] + 1)) for _ in range(c)]

        # EXPECTED RESULT
        received = b"".join(bytes(x[:chunk]) for x in decoded)
        tb_ok = int(crc_bytes(received, tb_poly) == 0)
        cb_ok = [int(crc_bytes(bytes(x), "24B") == 0) for x in decoded] if c > 1 else [tb_ok]
        if p["b"] <= 24000:
            received_bits = np.unpackbits(np.frombuffer(received, dtype=np.uint8)).astype(int)
            assert tb_ok == int(crc_passes(received_bits, tb_poly))
        bitmap = sum(bit << r for r, bit in enumerate(cb_ok))
        if inject in (INJECT_LLR, INJECT_HARQ_READ, INJECT_PAYLOAD):
            status = "AXI_ERROR"
        elif inject == INJECT_HARQ_DEP:
            status = "HARQ_DEP"
        elif tb_ok and all(cb_ok):
            status = "OK"
        else:
            status = "CRC_FAIL"
        words = " ".join(f"{bitmap >> (32 * w) & 0xFFFFFFFF:x}" for w in range(5))
        lines.append(f"expect {d['cookie']} {STATUS[status]} {tb_ok} {c} {max(iterations)} "
                     f"{sum(iterations)} {p['span']} {words}")

        # COMMANDS
        lines.append(f"commands {c}")
        llr = d["llr_addr"]
        stride_bytes = p["stride"] * 64
        region_end = d["harq_addr"] + c * stride_bytes
        for r in range(c):
            fields = [r, int(r == 0), int(r == c - 1), d["bg"], p["z"], lift_set(p["z"]), kp,
                      p["k"], p["ncb"], p["k0"], p["e"][r], d["qm"], p["rows"], d["max_iter"],
                      d["early_term"], p["crc_sel"], d["combine"], d["writeback"],
                      d["harq_span"] if d["combine"] else 0, p["span"]]
            lines.append("cmd " + " ".join(str(x) for x in fields) +
                         f" {llr:x} {d['harq_addr'] + r * stride_bytes:x} {region_end:x}")
            llr += p["e"][r]

        # BLOCKS
        lines.append(f"blocks {c}")
        for r in range(c):
            padded = bytes(decoded[r]) + bytes(-len(decoded[r]) % 8)
            chunks = [padded[i:i + 8].hex() for i in range(0, len(padded), 8)]
            lines.append(f"block {r} {iterations[r]} {len(chunks)} " + " ".join(chunks))

        # PAYLOAD
        data = received[:d["tbs"] // 8]
        lines.append(f"payload {d['out_addr']:x} {len(data)} {data.hex()}")
        out_addr += len(data) + int(rng.integers(0, 300))
    with open(args.out, "w") as handle:
        handle.write(f"jobs {len(kinds)}\n")
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
