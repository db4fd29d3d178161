import math
import pathlib
import sys

import numpy as np
from py3gpp import nrCodeBlockSegmentLDPC, nrCRCEncode, nrPolarEncode, nrRateMatchPolar
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrDLSCHInfo import getZlist
from py3gpp.nrRateMatchPolar import subblock_interleaving

import ldpc_image
from ldpc_image import Image, attach_crc, encode_blocks, pack_bits, parse, plan, rate_match

COOKIE_BASE = 0x2000


# LDPC ENCODE WITH PY3GPP
def ldpc_expected(payload, tbs, bg, qm, layers, rv, g, lbrm=0, tbs_lbrm=0):
    crc = "24A" if tbs > 3824 else "16"
    blocks = nrCodeBlockSegmentLDPC(attach_crc(payload, crc), bg)
    p = plan(tbs, bg, qm, layers, rv, g, lbrm, tbs_lbrm)
    coded = encode_blocks(blocks, bg, p["z"])
    # nrRateMatchLDPC takes one layer and the full buffer, so each block is matched alone with
    # its own E_r, and a limited Ncb goes through py3gpp's inner selection routine.
    bits = np.concatenate([np.asarray(rate_match(coded, p, r, rv, qm)) for r in range(p["c"])])
    if bits.size != g:
        raise SystemExit(f"py3gpp rate matching gives {bits.size} bits, G is {g}")
    return bits.astype(np.uint8), p


def ldpc_descriptor(cookie, tbs, bg, qm, layers, rv, g, lbrm, tbs_lbrm, in_addr, out_addr, junk=None):
    words = [0] * 16
    words[0] = cookie
    words[1] = tbs & 0x1FFFFF
    words[2] = ((bg - 1) & 1) | ((qm & 0xF) << 4) | ((layers & 7) << 8) | ((rv & 3) << 12) | ((lbrm & 1) << 27)
    words[3] = g & 0xFFFFFFFF
    words[4] = tbs_lbrm & 0xFFFFFFFF
    words[6], words[7] = in_addr & 0xFFFFFFFF, (in_addr >> 32) & 0xFF
    words[8], words[9] = out_addr & 0xFFFFFFFF, (out_addr >> 32) & 0xFF
    if junk is not None:
        # Reserved fields: max_iter, early_term and the HARQ flags, the HARQ span and address
        used = {0: 0xFFFF, 1: 0x1FFFFF, 2: 0x08003FF1, 3: 0xFFFFFFFF, 4: 0xFFFFFFFF, 6: 0xFFFFFFFF, 7: 0xFF,
                8: 0xFFFFFFFF, 9: 0xFF}
        for w in range(16):
            words[w] |= int(junk.integers(0, 1 << 32)) & ~used.get(w, 0) & 0xFFFFFFFF
    return words


# POLAR ENCODE WITH PY3GPP
def ceil_log2(x):
    return (x - 1).bit_length()


def mother_code_log2(k, e, n_max=9):
    # TS 38.212 section 5.3.1: py3gpp's nrPolarEncode takes N = 2^nmax as given
    m = ceil_log2(e)
    n1 = m - 1 if 8 * e <= 9 * 2 ** (m - 1) and 16 * k < 9 * e else m
    n2 = ceil_log2(8 * k)
    return max(min(n1, n2, n_max), 5)


def polar_crc_block(payload, pbch, rnti):
    if pbch:
        return nrCRCEncode(np.asarray(payload), "24C")[:, 0]
    padded = np.concatenate((payload, np.zeros(max(0, 12 - payload.size), int)))
    return nrCRCEncode(np.concatenate((np.ones(24, int), padded)), "24C", rnti)[24:, 0]


def polar_expected(payload, pbch, rnti, e):
    c = polar_crc_block(np.asarray(payload, int), pbch, rnti)
    k = c.size
    n = 2 ** mother_code_log2(k, e)
    if e >= n:
        return nrRateMatchPolar(nrPolarEncode(c, e, nmax=n.bit_length() - 1, iil=True), k, e).astype(np.uint8), n

    # nrPolarEncode has no pre-frozen set and nrRateMatchPolar only repeats, so the code below
    # builds the information set of TS 38.212 section 5.4.1.1 from py3gpp's reliability order
    # and sub-block interleaver, and selects the punctured or shortened bits of section 5.4.1.2.
    order = generate_5g_ranking(0, n, sort=False)[0]
    pattern = subblock_interleaving(np.arange(n))
    frozen = set()
    puncture = 16 * k <= 7 * e
    if puncture:
        frozen.update(int(j) for j in pattern[: n - e])
        edge = math.ceil(3 * n / 4 - e / 2) if 4 * e >= 3 * n else math.ceil(9 * n / 16 - e / 4)
        frozen.update(range(edge))
    else:
        frozen.update(int(j) for j in pattern[e:])
    info = np.sort([int(i) for i in order[::-1] if int(i) not in frozen][:k])
    u = np.zeros(n, int)
    u[info] = c[polar_precode_interleave(k)]
    kernel = np.array([[1]])
    for _ in range(n.bit_length() - 1):
        kernel = np.kron(kernel, np.array([[1, 0], [1, 1]]))
    d = u @ kernel % 2
    y = d[pattern]
    return (y[n - e:] if puncture else y[:e]).astype(np.uint8), n


def polar_descriptor(cookie, a, pbch, rnti, e, payload_field, out_addr, junk=None):
    words = [0] * 16
    words[0] = cookie
    words[1] = (a & 0xFF) | (int(pbch) << 8) | ((rnti & 0xFFFF) << 16)
    words[2] = e & 0x7FF
    field = np.packbits(np.asarray(payload_field, np.uint8)).tobytes()
    for i in range(5):
        words[3 + i] = int.from_bytes(field[4 * i: 4 * i + 4], "little")
    words[8], words[9] = out_addr & 0xFFFFFFFF, (out_addr >> 32) & 0xFF
    if junk is not None:
        used = {0: 0xFFFF, 1: 0xFFFF01FF, 2: 0x7FF, 3: 0xFFFFFFFF, 4: 0xFFFFFFFF, 5: 0xFFFFFFFF, 6: 0xFFFFFFFF,
                7: 0xFFFFFFFF, 8: 0xFFFFFFFF, 9: 0xFF}
        for w in range(16):
            words[w] |= int(junk.integers(0, 1 << 32)) & ~used.get(w, 0) & 0xFFFFFFFF
    return words


# CASE ENTRIES
def lifting_jobs(fields):
    bg = int(fields["bg"])
    qm = int(fields.get("qm", 2))
    rate = float(fields.get("rate", 0.5))
    largest = {}
    for tbs in range(24, 3841 if bg == 2 else 8425, 8):
        p = plan(tbs, bg, 1, 1, 0, 1)
        if p["c"] == 1:
            largest[p["z"]] = tbs
    # In BG2 a TB of at least 24 bits takes Z of 7 or more, and Z of 9 and 13 take no B that is a
    # multiple of 8.
    reachable = [int(z) for z in getZlist() if bg == 1 or z not in (2, 3, 4, 5, 6, 9, 13)]
    if sorted(largest) != reachable:
        raise SystemExit(f"BG{bg} sweep reaches {len(largest)} lifting sizes, not {len(reachable)}")
    entries = []
    for index, (z, tbs) in enumerate(sorted(largest.items())):
        g = qm * max(1, int((tbs + 24) / rate / qm))
        entries.append(dict(kind="enc", name=f"{fields['name']}{z}", tbs=str(tbs), bg=str(bg), qm=str(qm),
                            rv=str(index % 4), g=str(g), seed=str(700 + index)))
    return entries


def polar_sweep(fields):
    entries = []
    first, last = (int(x) for x in fields["a"].split(".."))
    rng = np.random.default_rng(int(fields.get("seed", 1)))
    for a in range(first, last + 1):
        k = max(a, 12) + 24
        e = int(fields["e"]) if "e" in fields else int(rng.integers(k, 1729))
        entries.append(dict(kind="penc", name=f"{fields['name']}{a}", a=str(a), e=str(e),
                            rnti=str(int(rng.integers(0, 1 << 16))), seed=str(900 + a), junk=str(a % 2)))
    return entries


def polar_al_jobs(fields):
    entries = []
    for al in (1, 2, 4, 8, 16):
        for a in (int(x) for x in fields.get("a", "12,40,140").split(",")):
            if max(a, 12) + 24 > 108 * al:
                continue
            entries.append(dict(kind="penc", name=f"{fields['name']}{al}_{a}", a=str(a), e=str(108 * al),
                                rnti=str((0x1234 * al + a) & 0xFFFF), seed=str(al * 1000 + a)))
    return entries


# IMAGE
class EncodeImage:
    def __init__(self, out_dir):
        self.out_dir = out_dir
        self.image = Image(out_dir)
        self.cookie = COOKIE_BASE
        self.lines = []
        self.tbs = {}
        self.processes = {}

    def next_cookie(self):
        self.cookie = (self.cookie + 0x13) & 0xFFFF
        return self.cookie

    def line(self, keys, words):
        text = " ".join(f"{k}={v}" for k, v in keys.items())
        self.lines.append(f"encode {text} desc=" + ",".join(f"{w:08x}" for w in words))

    def ldpc(self, fields):
        tbs, bg, qm = int(fields["tbs"]), int(fields["bg"]), int(fields["qm"])
        layers, rv, g = int(fields.get("layers", 1)), int(fields.get("rv", 0)), int(fields["g"])
        lbrm, tbs_lbrm = int(fields.get("lbrm", 0)), int(fields.get("tbs_lbrm", 0))
        check = plan(tbs, bg, qm, layers, rv, g, lbrm, tbs_lbrm)
        valid = (24 <= tbs <= 1277992 and tbs % 8 == 0 and check["c"] <= 152 and g % (qm * layers) == 0
                 and (check["c"] == 1 or check["b"] % (8 * check["c"]) == 0) and min(check["e"]) > 0
                 and (not lbrm or check["ncb"] > check["k"] - 2 * check["z"]))
        if not valid:
            raise SystemExit(f"{fields['name']}: the case asks for a descriptor that fails its checks")
        rng = np.random.default_rng(int(fields.get("seed", 1)))
        payload = rng.integers(0, 2, tbs)
        expected, p = ldpc_expected(payload, tbs, bg, qm, layers, rv, g, lbrm, tbs_lbrm)
        in_addr = self.image.llr_buffer(np.frombuffer(pack_bits(payload), np.uint8))
        out_addr = self.image.out_buffer(g)
        name = fields["name"]
        (self.out_dir / f"expect_{name}.bin").write_bytes(pack_bits(expected))
        (self.out_dir / f"payload_{name}.bin").write_bytes(pack_bits(payload))
        junk = np.random.default_rng(int(fields.get("seed", 1)) + 77) if int(fields.get("junk", 0)) else None
        words = ldpc_descriptor(self.next_cookie(), tbs, bg, qm, layers, rv, g, lbrm, tbs_lbrm, in_addr, out_addr,
                                junk)
        keys = dict(name=name, ring=1, in_addr=in_addr, in_bytes=tbs // 8, out_addr=out_addr,
                    out_bytes=(g + 7) // 8, c=p["c"], z=p["z"], ncb=p["ncb"], e_min=min(p["e"]),
                    expect=f"expect_{name}.bin",
                    payload=f"payload_{name}.bin")
        self.line(keys, words)
        return dict(payload=payload, expected=expected, plan=p, keys=keys)

    def polar(self, fields):
        a, e = int(fields["a"]), int(fields["e"])
        pbch = int(fields.get("pbch", 0))
        rnti = int(fields.get("rnti", "0"), 0)
        k = (32 if pbch else max(a, 12)) + 24
        if (a != 32 if pbch else not 1 <= a <= 140) or not k <= e <= 1728:
            raise SystemExit(f"{fields['name']}: the case asks for a descriptor that fails its checks")
        rng = np.random.default_rng(int(fields.get("seed", 1)))
        payload = rng.integers(0, 2, a)
        expected, n = polar_expected(payload, pbch, rnti, e)
        field = np.zeros(160, np.uint8)
        field[:a] = payload
        junk = None
        if int(fields.get("junk", 0)):
            # Bits past A in the payload field and the reserved fields carry random values
            junk = np.random.default_rng(int(fields.get("seed", 1)) + 55)
            field[a:] = junk.integers(0, 2, 160 - a)
        out_addr = self.image.out_buffer(e)
        name = fields["name"]
        (self.out_dir / f"expect_{name}.bin").write_bytes(pack_bits(expected))
        words = polar_descriptor(self.next_cookie(), a, pbch, rnti, e, field, out_addr, junk)
        keys = dict(name=name, ring=3, out_addr=out_addr, out_bytes=(e + 7) // 8, log2_n=n.bit_length() - 1, k=k,
                    expect=f"expect_{name}.bin")
        self.line(keys, words)

    def invalid(self, fields, ring):
        trap_in, trap_out = self.image.trap(), self.image.trap()
        if ring == 1:
            f = dict(tbs=1000, bg=1, qm=2, layers=1, rv=0, g=3000, lbrm=0, tbs_lbrm=0)
            f.update({k: int(v, 0) for k, v in fields.items() if k in f})
            words = ldpc_descriptor(self.next_cookie(), f["tbs"], f["bg"], f["qm"], f["layers"], f["rv"], f["g"],
                                    f["lbrm"], f["tbs_lbrm"], trap_in + 3, trap_out + 7)
        else:
            f = dict(a=20, e=216, pbch=0, rnti=0)
            f.update({k: int(v, 0) for k, v in fields.items() if k in f})
            field = np.ones(160, np.uint8)
            words = polar_descriptor(self.next_cookie(), f["a"], f["pbch"], f["rnti"], f["e"], field, trap_out + 9)
        keys = dict(name=fields["name"], ring=ring, in_addr=trap_in, out_addr=trap_out, trap=1)
        self.line(keys, words)

    def loop(self, fields):
        # Encoded on ring 1, the design's coded bits are turned into LLRs by the testbench with
        # this noise and decoded on ring 0 with the same descriptor fields.
        encoded = self.ldpc(fields)
        p = encoded["plan"]
        g = int(fields["g"])
        snr = float(fields.get("snr", 6.0))
        scale = float(fields.get("scale", 12.0))
        rng = np.random.default_rng(int(fields.get("noise_seed", 5)))
        sigma = math.sqrt(1.0 / (2.0 * 10.0 ** (snr / 10.0)))
        noise = (sigma * rng.standard_normal(g)).astype(np.float32)
        name = fields["name"]
        (self.out_dir / f"noise_{name}.bin").write_bytes(noise.tobytes())
        llr_addr = self.image.llr_buffer(np.zeros(g, np.int8))
        out_addr = self.image.out_buffer(int(fields["tbs"]))
        decode = dict(name=f"{name}_dec", tbs=fields["tbs"], bg=fields["bg"], qm=fields["qm"],
                      layers=fields.get("layers", 1), rv=fields.get("rv", 0), g=g, iter=fields.get("iter", 8),
                      et=1, combine=0, writeback=0, lbrm=fields.get("lbrm", 0), tbs_lbrm=fields.get("tbs_lbrm", 0),
                      span=0, llr_addr=llr_addr, out_addr=out_addr, harq_addr=0, c=p["c"], ncb=p["ncb"],
                      stride=-(-p["ncb"] * 6 // 512), tb_file=f"payload_{name}.bin", expect_ok=1)
        self.lines.append("job " + " ".join(f"{k}={v}" for k, v in decode.items()))
        self.lines[-2] += f" loop={name}_dec noise=noise_{name}.bin scale={scale}"

    def decode(self, fields):
        kind = fields["kind"]
        if kind == "tb":
            self.tbs[fields["name"]] = dict(tbs=int(fields["tbs"]), bg=int(fields["bg"]),
                                            seed=int(fields.get("seed", 1)), coded=None)
        elif kind == "job":
            self.lines.append(ldpc_image.job_line(fields, self.tbs, self.processes, self.image, self.out_dir))
        elif kind == "sync":
            self.lines.append("sync")

    def write(self):
        self.image.write()
        (self.out_dir / "manifest.txt").write_text("\n".join(self.lines) + "\n")


def build(case_path, out_dir):
    out_dir = pathlib.Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    image = EncodeImage(out_dir)
    for fields in parse(case_path):
        kind = fields["kind"]
        if kind == "enc":
            image.ldpc(fields)
        elif kind == "enc-sweep":
            for entry in lifting_jobs(fields):
                image.ldpc(entry)
        elif kind == "penc":
            image.polar(fields)
        elif kind == "penc-sweep":
            for entry in polar_sweep(fields):
                image.polar(entry)
        elif kind == "penc-al":
            for entry in polar_al_jobs(fields):
                image.polar(entry)
        elif kind == "enc-invalid":
            image.invalid(fields, 1)
        elif kind == "penc-invalid":
            image.invalid(fields, 3)
        elif kind == "loop":
            image.loop(fields)
        elif kind in ("pjob", "praw"):
            import polar_image
            if kind == "pjob":
                image.lines.append(polar_image.polar_job(fields, image.image, out_dir))
            else:
                image.lines.append(polar_image.polar_raw(fields, image.image))
        elif kind == "mix":
            for entry in ldpc_image.random_mix(fields):
                if entry["kind"] != "raw":
                    image.decode(entry)
        else:
            image.decode(fields)
    image.write()


if __name__ == "__main__":
    build(sys.argv[1], sys.argv[2])
