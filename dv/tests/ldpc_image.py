import math
import pathlib
import struct
import sys

import numpy as np
from py3gpp import nrCRCEncode, nrCodeBlockSegmentLDPC, nrLDPCEncode, nrRateMatchLDPC
from py3gpp.nrDLSCHInfo import getZarray, getZlist
from py3gpp.nrRateMatchLDPC import _rateMatch

# PY3GPP MATRIX CACHE
# nrLDPCEncode reads the base graph from its CSV file, lifts it and inverts the parity part
# again for every call, which took three quarters of the time of a 200-block image. Each
# result depends only on its arguments, so it is kept for the process, in py3gpp's own
# module, where nrLDPCEncode looks it up. The encoding itself is still py3gpp's.
py3gpp_encoder = sys.modules["py3gpp.nrLDPCEncode"]
py3gpp_functions = {name: getattr(py3gpp_encoder, name)
                    for name in ("_load_basegraph", "_lift_basegraph", "_gen_submat")}
_encode = py3gpp_encoder._encode
matrix_cache = {}


def cached(name, *arguments):
    key = (name,) + tuple((a.shape, a.tobytes()) if isinstance(a, np.ndarray) else a for a in arguments)
    if key not in matrix_cache:
        matrix_cache[key] = py3gpp_functions[name](*arguments)
    return matrix_cache[key]


def _load_basegraph(i_ls, bgn):
    return cached("_load_basegraph", i_ls, bgn).copy()


def _lift_basegraph(bm, z):
    return cached("_lift_basegraph", bm, z)


def _gen_submat(bm, k_b, z, bgn):
    return cached("_gen_submat", bm, k_b, z, bgn)


py3gpp_encoder._load_basegraph = _load_basegraph
py3gpp_encoder._lift_basegraph = _lift_basegraph
py3gpp_encoder._gen_submat = _gen_submat

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
RV_STEP = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}

LLR_BASE = 0x12_0000_0000
OUT_BASE = 0x34_0000_0000
HARQ_BASE = 0x56_0000_0000
TRAP_BASE = 0xE0_0000_0000
TRAP_SIZE = 0x10_0000


# SEGMENTATION AND RATE-MATCHING PLAN
def plan(tbs, bg, qm, layers, rv, coded_bits, lbrm=0, tbs_lbrm=0):
    crc_bits = 24 if tbs > 3824 else 16
    b = tbs + crc_bits
    kcb = 8448 if bg == 1 else 3840
    if b <= kcb:
        c = 1
        k_prime = b
    else:
        c = math.ceil(b / (kcb - 24))
        k_prime = b // c + 24
    if bg == 1:
        kb = 22
    elif b > 640:
        kb = 10
    elif b > 560:
        kb = 9
    elif b > 192:
        kb = 8
    else:
        kb = 6
    z = min(x for x in getZlist() if kb * x >= k_prime)
    k = (22 if bg == 1 else 10) * z
    n = (66 if bg == 1 else 50) * z
    ncb = min(n, (3 * tbs_lbrm) // (2 * c)) if lbrm else n
    k0 = (RV_STEP[bg][rv] * ncb // n) * z
    unit = layers * qm
    symbols = coded_bits // unit
    e = []
    for r in range(c):
        if r <= c - 1 - symbols % c:
            e.append(unit * (coded_bits // (unit * c)))
        else:
            e.append(unit * -(-coded_bits // (unit * c)))
    return dict(b=b, c=c, k_prime=k_prime, z=z, k=k, n=n, ncb=ncb, k0=k0, e=e, crc_bits=crc_bits)


def reach(p, e):
    filler_start = p["k_prime"] - 2 * p["z"]
    filler_end = p["k"] - 2 * p["z"]
    k0 = p["k0"]
    if k0 >= filler_end or k0 + e <= filler_start:
        end = k0 + e
    elif k0 < filler_start:
        end = k0 + e + filler_end - filler_start
    else:
        end = filler_end + e
    return min(end, p["ncb"])


def new_span(p, combine, stored):
    span = max(reach(p, e) for e in p["e"])
    return max(span, stored) if combine else span


def stride_beats(p):
    return -(-p["ncb"] * 6 // 512)


# ENCODING WITH PY3GPP
def lifting_set(z):
    return next(i for i, sizes in enumerate(getZarray()) if z in sizes)


def encode_blocks(blocks, bg, z):
    # nrLDPCEncode picks the systematic column count from K instead of B and fails for BG2
    # with Z of 64 or less, so those sizes run the same py3gpp steps over all ten columns.
    base = _load_basegraph(lifting_set(z), bg)
    if bg == 1 or z >= 72:
        coded = nrLDPCEncode(blocks, bg)
    else:
        info = blocks.copy()
        info[info == -1] = 0
        parts = _gen_submat(base, 10, z, bg)
        coded = np.zeros((52 * z, blocks.shape[1]), dtype=np.int8)
        for r in range(blocks.shape[1]):
            coded[:, r] = _encode(info[:, r], *parts)
        coded[: 10 * z][blocks == -1] = -1
        coded = coded[2 * z :]
    words = np.concatenate((blocks[: 2 * z], coded)).astype(np.int64)
    words[words == -1] = 0
    syndrome = _lift_basegraph(base, z) @ words % 2
    if syndrome.any():
        raise SystemExit(f"py3gpp codeword fails the parity check (BG{bg}, Z={z})")
    return coded


CRC_POLY = {"16": (16, 0x1021), "24A": (24, 0x864CFB)}


def crc_linear(bits, name):
    width, poly = CRC_POLY[name]
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    table = []
    for byte in range(256):
        reg = byte << (width - 8)
        for _ in range(8):
            reg = ((reg << 1) ^ poly) & mask if reg & top else (reg << 1) & mask
        table.append(reg)
    reg = 0
    whole = bits.size // 8 * 8
    for byte in np.packbits(bits[:whole].astype(np.uint8)).tolist():
        reg = ((reg << 8) & mask) ^ table[(reg >> (width - 8)) ^ byte]
    for bit in bits[whole:].tolist():
        reg = ((reg << 1) ^ poly) & mask if bool(reg & top) != bool(bit) else (reg << 1) & mask
    return np.array([(reg >> (width - 1 - i)) & 1 for i in range(width)])


def attach_crc(payload, name):
    # nrCRCEncode lets its register grow without bound, so its time is quadratic in the
    # length. Long blocks use a table-driven CRC, checked against nrCRCEncode on a prefix.
    if payload.size <= 20000:
        return nrCRCEncode(payload, name)[:, 0]
    prefix = payload[:20000]
    if not np.array_equal(nrCRCEncode(prefix, name)[-CRC_POLY[name][0]:, 0], crc_linear(prefix, name)):
        raise SystemExit("table-driven CRC disagrees with nrCRCEncode")
    return np.concatenate((payload, crc_linear(payload, name)))


def transport_block(tbs, bg, seed):
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, tbs)
    crc = "24A" if tbs > 3824 else "16"
    with_crc = attach_crc(payload, crc)
    blocks = nrCodeBlockSegmentLDPC(with_crc, bg)
    p = plan(tbs, bg, 1, 1, 0, 1)
    return payload, encode_blocks(blocks, bg, p["z"])


def rate_match(coded, p, r, rv, qm):
    e = p["e"][r]
    if p["ncb"] == p["n"]:
        return nrRateMatchLDPC(coded[:, [r]], e, rv, MODULATION[qm], 1)
    return _rateMatch(coded[: p["ncb"], r], e, p["k0"], p["ncb"], qm)


def channel(bits, rng, snr, scale, mode):
    symbols = 1.0 - 2.0 * bits
    if mode == "extreme":
        magnitude = rng.integers(20, 128, bits.size)
        flips = np.where(rng.random(bits.size) < 0.3, -1, 1)
        return np.clip(symbols * magnitude * flips, -128, 127).astype(np.int8)
    sigma = math.sqrt(1.0 / (2.0 * 10.0 ** (snr / 10.0)))
    received = symbols + sigma * rng.standard_normal(bits.size)
    return np.clip(np.rint(received * scale), -128, 127).astype(np.int8)


# CASE FILE
def parse(path):
    entries = []
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split("#")[0].split()
        if not words:
            continue
        fields = {"kind": words[0]}
        if len(words) > 1 and "=" not in words[1]:
            fields["name"] = words[1]
            words = words[1:]
        for word in words[1:]:
            key, value = word.split("=", 1)
            fields[key] = value
        entries.append(fields)
    return entries


def random_mix(fields):
    rng = np.random.default_rng(int(fields["seed"]))
    count = int(fields["count"])
    max_tbs = int(fields.get("max_tbs", 24000))
    entries = []
    processes = {}
    for index in range(count):
        name = f"{fields['name']}{index}"
        roll = rng.random()
        if roll < 0.06:
            entries.append(dict(kind="raw", name=name, tbs="100", bg="1", qm="4", layers="1", rv="0",
                                g="4000", iter="4"))
            continue
        if processes and roll < 0.3:
            proc = list(processes)[int(rng.integers(len(processes)))]
            tb = processes[proc]
            rv = int(rng.choice([2, 3, 1]))
            entries.append(dict(kind="job", name=name, tb=tb["name"], qm=tb["qm"], layers=tb["layers"],
                                rv=str(rv), g=tb["g"], snr=str(rng.uniform(-1.0, 2.0)),
                                seed=str(1000 + index), iter=str(int(rng.integers(2, 7))),
                                et=str(int(rng.integers(2))), combine="1", writeback="1",
                                proc=proc, span="auto"))
            if rng.random() < 0.3:
                entries.append(dict(kind="sync"))
            continue
        bg = int(rng.integers(1, 3))
        while True:
            tbs = 8 * int(rng.integers(3, max_tbs // 8))
            if bg == 2 and tbs > 3824 * 3:
                continue
            p = plan(tbs, bg, 1, 1, 0, 1)
            if p["c"] == 1 or p["b"] % (8 * p["c"]) == 0:
                break
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        layers = int(rng.integers(1, 5))
        rate = rng.uniform(0.3, 0.9)
        unit = qm * layers
        g = max(unit * p["c"], unit * int(tbs / rate / unit))
        tb_name = f"{name}tb"
        entries.append(dict(kind="tb", name=tb_name, tbs=str(tbs), bg=str(bg), seed=str(500 + index)))
        job = dict(kind="job", name=name, tb=tb_name, qm=str(qm), layers=str(layers), rv="0", g=str(g),
                   snr=str(rng.uniform(0.0, 6.0)), seed=str(2000 + index),
                   iter=str(int(rng.integers(1, 9))), et=str(int(rng.integers(2))))
        if rng.random() < 0.4:
            proc = f"{name}p"
            job.update(writeback="1", proc=proc)
            processes[proc] = dict(name=tb_name, qm=str(qm), layers=str(layers), g=str(g))
        entries.append(job)
    return entries


def lifting_sweep(fields):
    bg = int(fields["bg"])
    rate = float(fields.get("rate", 0.6))
    qm = int(fields.get("qm", 2))
    largest = {}
    for tbs in range(24, 3841 if bg == 2 else 8425, 8):
        p = plan(tbs, bg, 1, 1, 0, 1)
        if p["c"] == 1:
            largest[p["z"]] = tbs
    entries = []
    for index, (z, tbs) in enumerate(sorted(largest.items())):
        name = f"{fields['name']}{z}"
        g = qm * max(1, int((tbs + 24) / rate / qm))
        entries.append(dict(kind="tb", name=f"{name}tb", tbs=str(tbs), bg=str(bg), seed=str(300 + index)))
        entries.append(dict(kind="job", name=name, tb=f"{name}tb", qm=str(qm), rv="0", g=str(g),
                            snr=fields.get("snr", "6"), seed=str(600 + index), iter=fields.get("iter", "4"),
                            et=fields.get("et", "1"), expect_ok=fields.get("expect_ok", "0")))
    return entries


# IMAGE
class Image:
    def __init__(self, out_dir):
        self.out_dir = out_dir
        self.segments = []
        self.llr_next = LLR_BASE
        self.out_next = OUT_BASE
        self.harq_next = HARQ_BASE
        self.trap_next = TRAP_BASE
        self.rng = np.random.default_rng(7)

    def llr_buffer(self, data):
        address = self.llr_next + int(self.rng.integers(0, 64))
        self.segments.append((address, data.tobytes()))
        self.llr_next = (address + data.size + 4095) // 4096 * 4096 + 0x1000
        return address

    def out_buffer(self, bits):
        address = self.out_next + int(self.rng.integers(0, 64))
        self.out_next = (address + bits // 8 + 4096) // 4096 * 4096 + 0x1000
        return address

    def harq_region(self, size):
        address = self.harq_next
        self.harq_next = (address + size + 4095) // 4096 * 4096 + 0x1000
        return address

    def trap(self):
        address = self.trap_next
        self.trap_next += TRAP_SIZE
        return address

    def write(self):
        with open(self.out_dir / "mem.bin", "wb") as handle:
            for address, data in self.segments:
                handle.write(struct.pack("<QQ", address, len(data)))
                handle.write(data)


def pack_bits(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


def build(case_path, out_dir):
    out_dir = pathlib.Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    entries = []
    for fields in parse(case_path):
        if fields["kind"] == "mix":
            entries.extend(random_mix(fields))
        elif fields["kind"] == "sweep":
            entries.extend(lifting_sweep(fields))
        else:
            entries.append(fields)

    image = Image(out_dir)
    tbs = {}
    processes = {}
    lines = []
    for fields in entries:
        kind = fields["kind"]
        if kind == "tb":
            tbs[fields["name"]] = dict(tbs=int(fields["tbs"]), bg=int(fields["bg"]),
                                       seed=int(fields.get("seed", 1)), coded=None)
        elif kind == "sync":
            lines.append("sync")
        elif kind == "area":
            processes[fields["name"]] = dict(addr=image.harq_region(int(fields["size"], 0)), span=0)
        elif kind == "raw":
            trap = [image.trap() for _ in range(3)]
            harq = trap[2] + int(fields.get("harq_offset", 0))
            keys = dict(tbs=0, bg=1, qm=4, layers=1, rv=0, g=0, iter=4, et=0, combine=0, writeback=0,
                        lbrm=0, tbs_lbrm=0, span=0)
            keys.update({k: int(v, 0) for k, v in fields.items() if k in keys})
            keys.update(llr_addr=trap[0], out_addr=trap[1] + 5, harq_addr=harq, trap=1)
            lines.append(f"job name={fields['name']} " + " ".join(f"{k}={v}" for k, v in keys.items()))
        elif kind == "job":
            lines.append(job_line(fields, tbs, processes, image, out_dir))
    image.write()
    (out_dir / "manifest.txt").write_text("\n".join(lines) + "\n")


def job_line(fields, tbs, processes, image, out_dir):
    tb = tbs[fields["tb"]]
    qm = int(fields["qm"])
    layers = int(fields.get("layers", 1))
    rv = int(fields.get("rv", 0))
    g = int(fields["g"])
    lbrm = int(fields.get("lbrm", 0))
    tbs_lbrm = int(fields.get("tbs_lbrm", 0))
    combine = int(fields.get("combine", 0))
    writeback = int(fields.get("writeback", 0))
    p = plan(tb["tbs"], tb["bg"], qm, layers, rv, g, lbrm, tbs_lbrm)

    if tb["coded"] is None:
        payload, coded = transport_block(tb["tbs"], tb["bg"], tb["seed"])
        tb["coded"] = coded
        tb["file"] = f"tb_{fields['tb']}.bin"
        (out_dir / tb["file"]).write_bytes(pack_bits(payload))

    rng = np.random.default_rng(int(fields.get("seed", 1)))
    mode = fields.get("noise", "awgn")
    snr = float(fields.get("snr", 20.0))
    scale = float(fields.get("scale", 12.0))
    llrs = [channel(np.asarray(rate_match(tb["coded"], p, r, rv, qm)), rng, snr, scale, mode)
            for r in range(p["c"])]
    llr_addr = image.llr_buffer(np.concatenate(llrs))
    out_addr = image.out_buffer(tb["tbs"])

    span_field = 0
    harq_addr = 0
    if combine or writeback:
        proc_name = fields.get("proc", fields["name"])
        size = 64 * p["c"] * stride_beats(p)
        proc = processes.get(proc_name)
        if proc is None and "base" in fields:
            # A process placed at an offset inside another, so that regions overlap in part
            proc = dict(addr=processes[fields["base"]]["addr"] + int(fields.get("offset", "0"), 0), span=0)
            processes[proc_name] = proc
        if proc is None:
            proc = dict(addr=image.harq_region(max(size, int(fields.get("region", 0)))), span=0)
            processes[proc_name] = proc
        harq_addr = proc["addr"]
        stored = fields.get("span", "auto")
        span_field = proc["span"] if stored == "auto" else int(stored)
        if writeback and not int(fields.get("fails", 0)):
            proc["span"] = new_span(p, combine, span_field)
    expected_span = new_span(p, combine, span_field)

    keys = dict(name=fields["name"], tbs=tb["tbs"], bg=tb["bg"], qm=qm, layers=layers, rv=rv, g=g,
                iter=int(fields.get("iter", 8)), et=int(fields.get("et", 0)), combine=combine,
                writeback=writeback, lbrm=lbrm, tbs_lbrm=tbs_lbrm, span=span_field,
                llr_addr=llr_addr, out_addr=out_addr, harq_addr=harq_addr, c=p["c"], ncb=p["ncb"],
                stride=stride_beats(p), new_span=expected_span, tb_file=tb["file"],
                expect_ok=int(fields.get("expect_ok", 0)))
    consumed = {"kind", "name", "tb", "qm", "layers", "rv", "g", "lbrm", "tbs_lbrm", "combine", "writeback",
                "proc", "span", "seed", "noise", "snr", "scale", "iter", "et", "expect_ok", "region", "fails",
                "base", "offset"}
    keys.update({k: v for k, v in fields.items() if k not in consumed})
    return "job " + " ".join(f"{k}={v}" for k, v in keys.items())


if __name__ == "__main__":
    build(sys.argv[1], sys.argv[2])
