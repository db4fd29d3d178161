import os
import pathlib
import sys

import numpy as np
from py3gpp import helper, nrCRCEncode

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ldpc_image  # noqa: E402

FROZEN, INFO, PC = 0, 1, 2
REPEAT, PUNCTURE, SHORTEN = 0, 1, 2

SUBBLOCK = [0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19, 12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28,
            27, 29, 30, 31]


# UCI CODING CHAIN (TS 38.212 SECTIONS 5.2.1, 5.3.1, 5.4.1 AND 6.3.1)
def segmentation(a, e):
    c = 2 if a >= 1013 or (a >= 360 and e >= 1088) else 1
    a_prime = c * -(-a // c)
    crc_len = 6 if a <= 19 else 11
    return dict(c=c, a_prime=a_prime, crc_len=crc_len, k=a_prime // c + crc_len, e=e // c,
                n_pc=3 if a <= 19 else 0)


def mother_size(k, e, n_max=10):
    ceil_log2_e = int(np.ceil(np.log2(e)))
    if e <= (9 / 8) * 2 ** (ceil_log2_e - 1) and k / e < 9 / 16:
        n1 = ceil_log2_e - 1
    else:
        n1 = ceil_log2_e
    n2 = int(np.ceil(np.log2(k / (1 / 8))))
    return max(min(n1, n2, n_max), 5)


def subblock_j(n):
    return [SUBBLOCK[(32 * i) // n] * (n // 32) + i % (n // 32) for i in range(n)]


def construct(a, k, e):
    """(N, kind of every u position, rate-matching mode)"""
    n = 2 ** mother_size(k, e)
    j = subblock_j(n)
    pre = set()
    if e < n:
        if k / e <= 7 / 16:
            mode = PUNCTURE
            pre |= {j[i] for i in range(n - e)}
            if e >= 3 * n / 4:
                pre |= set(range(int(np.ceil(3 * n / 4 - e / 2))))
            else:
                pre |= set(range(int(np.ceil(9 * n / 16 - e / 4))))
        else:
            mode = SHORTEN
            pre |= {j[i] for i in range(e, n)}
    else:
        mode = REPEAT
    n_pc = 3 if a <= 19 else 0
    n_wm = 1 if n_pc and e - k + 3 > 192 else 0
    order = [q for q in helper.frozen_pos_table if q < n and q not in pre]  # increasing reliability
    info = order[len(order) - (k + n_pc):]
    kind = [FROZEN] * n
    for q in info:
        kind[q] = INFO
    for q in info[:n_pc - n_wm]:
        kind[q] = PC
    if n_wm:
        top = info[len(info) - k:][::-1]  # K most reliable, best first
        weight = [bin(q).count("1") for q in top]
        kind[top[int(np.argmin(weight))]] = PC
    return n, kind, mode


def channel_interleave(e_bits):
    e = len(e_bits)
    t = 0
    while t * (t + 1) // 2 < e:
        t += 1
    v = {}
    k = 0
    for i in range(t):
        for j in range(t - i):
            if k < e:
                v[(i, j)] = e_bits[k]
            k += 1
    return np.array([v[(i, j)] for j in range(t) for i in range(t - j) if (i, j) in v])


def encode_u(kind, c):
    """u vector with its PC bits, and the codeword u·G_N"""
    n = len(kind)
    u = np.zeros(n, np.uint8)
    y = [0] * 5
    k = 0
    for i in range(n):
        y = y[1:] + y[:1]
        if kind[i] == INFO:
            u[i] = c[k]
            k += 1
            y[0] ^= int(u[i])
        elif kind[i] == PC:
            u[i] = y[0]
    x = u.copy()
    half = 1
    while half < n:
        for i in range(n):
            if not i & half:
                x[i] ^= x[i | half]
        half *= 2
    return u, x


def rate_match(n, mode, d, e):
    y = np.asarray(d)[subblock_j(n)]
    if mode == REPEAT:
        e_bits = np.array([y[k % n] for k in range(e)])
    elif mode == PUNCTURE:
        e_bits = y[n - e:]
    else:
        e_bits = y[:e]
    return channel_interleave(e_bits)


def rate_recover(n, mode, llrs):
    e = len(llrs)
    pattern = channel_interleave(np.arange(e))
    e_llr = np.zeros(e, int)
    e_llr[pattern] = np.clip(llrs, -31, 31)
    buffer = np.zeros(n, int)
    if mode == SHORTEN:
        buffer[e:] = 31
    for k in range(e):
        q = k % n if mode == REPEAT else (k + n - e if mode == PUNCTURE else k)
        buffer[q] = min(31, max(-31, buffer[q] + e_llr[k]))
    lam = np.zeros(n, int)
    lam[subblock_j(n)] = buffer
    return lam


def crc_attach(bits, length):
    return np.asarray(nrCRCEncode(np.asarray(bits, int), str(length))).reshape(-1).astype(np.uint8)


def uci_encode(payload, e):
    """Channel bits of an A-bit UCI message over E bits, segment 0 first"""
    a = len(payload)
    s = segmentation(a, e)
    padded = np.concatenate([np.zeros(s["a_prime"] - a, np.uint8), np.asarray(payload, np.uint8)])
    per = s["a_prime"] // s["c"]
    n, kind, mode = construct(a, s["k"], s["e"])
    out = []
    for r in range(s["c"]):
        c = crc_attach(padded[r * per:(r + 1) * per], s["crc_len"])
        _, x = encode_u(kind, c)
        out.append(rate_match(n, mode, x, s["e"]))
    return np.concatenate(out), dict(s, n=n, mode=mode)


# CHANNEL
def channel(bits, rng, fields):
    noise = fields.get("noise", "awgn")
    e = bits.size
    symbols = 1.0 - 2.0 * bits
    if noise == "zero":
        return np.zeros(e, np.int8)
    if noise == "random":
        return rng.integers(-128, 128, e).astype(np.int8)
    if noise == "flips":
        flips = np.where(rng.random(e) < float(fields.get("flip", 0.3)), -1, 1)
        return (symbols * flips * rng.integers(20, 128, e)).clip(-128, 127).astype(np.int8)
    snr = float(fields.get("snr", 10.0))
    scale = float(fields.get("scale", 8.0))
    sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (snr / 10.0)))
    received = symbols + sigma * rng.standard_normal(e)
    return np.clip(np.rint(received * scale), -128, 127).astype(np.int8)


# CASE FILE
def polar_job(fields, image, out_dir):
    a = int(fields["a"])
    e = int(fields["e"])
    rng = np.random.default_rng(int(fields.get("seed", 1)))
    payload = rng.integers(0, 2, a).astype(np.uint8)
    bits, s = uci_encode(payload, e)
    llrs = channel(bits, rng, fields)
    if e > s["c"] * s["e"]:
        llrs = np.concatenate([llrs, rng.integers(-128, 128, e - s["c"] * s["e"]).astype(np.int8)])
    llr_addr = image.llr_buffer(llrs)
    out_addr = image.out_buffer(a)
    payload_file = f"payload_{fields['name']}.bin"
    (out_dir / payload_file).write_bytes(ldpc_image.pack_bits(payload))
    keys = dict(name=fields["name"], a=a, e=e, llr_addr=llr_addr, out_addr=out_addr, c=s["c"],
                k=s["k"], log2_n=int(np.log2(s["n"])), payload_file=payload_file,
                expect_ok=int(fields.get("expect_ok", 0)))
    consumed = {"kind", "name", "a", "e", "seed", "noise", "snr", "scale", "flip", "expect_ok"}
    keys.update({k: v for k, v in fields.items() if k not in consumed})
    return "polar " + " ".join(f"{k}={v}" for k, v in keys.items())


def polar_raw(fields, image):
    trap = [image.trap() for _ in range(2)]
    keys = dict(name=fields["name"], a=int(fields["a"]), e=int(fields["e"]), llr_addr=trap[0] + 3,
                out_addr=trap[1] + 5, trap=1)
    return "polar " + " ".join(f"{k}={v}" for k, v in keys.items())


def build(case_path, out_dir):
    out_dir = pathlib.Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    image = ldpc_image.Image(out_dir)
    tbs = {}
    processes = {}
    lines = []
    for fields in ldpc_image.parse(case_path):
        kind = fields["kind"]
        if kind == "pjob":
            lines.append(polar_job(fields, image, out_dir))
        elif kind == "praw":
            lines.append(polar_raw(fields, image))
        elif kind == "tb":
            tbs[fields["name"]] = dict(tbs=int(fields["tbs"]), bg=int(fields["bg"]),
                                       seed=int(fields.get("seed", 1)), coded=None)
        elif kind == "job":
            lines.append(ldpc_image.job_line(fields, tbs, processes, image, out_dir))
        elif kind == "sync":
            lines.append("sync")
        else:
            sys.exit(f"{case_path}: unknown entry {kind}")
    image.write()
    (out_dir / "manifest.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    build(sys.argv[1], sys.argv[2])
