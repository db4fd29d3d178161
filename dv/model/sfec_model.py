import ctypes
import os
import struct
from collections import namedtuple

import numpy as np

CRC_KINDS = {"6": 0, "11": 1, "16": 2, "24A": 3, "24B": 4, "24C": 5}
CRC_SEL_CB24B, CRC_SEL_TB24A, CRC_SEL_TB16 = 0, 1, 2

STATUS_NAMES = ["OK", "CRC_FAIL", "INVALID_PARAM", "AXI_ERROR", "FETCH_ERROR", "HARQ_DEP", "UNSUPPORTED"]

# Parameters of sfec_top, as shipped unless a smaller build is modelled
BuildSizes = namedtuple("BuildSizes", "lanes pscl_lanes pscl_max_log2_n")
SHIPPED = BuildSizes(lanes=384, pscl_lanes=64, pscl_max_log2_n=10)

ERROR_LLR_READ, ERROR_HARQ_READ, ERROR_HARQ_WRITE, ERROR_PAYLOAD_WRITE, ERROR_FETCH = 1, 2, 4, 8, 16
WRITEBACK_INCOMPLETE = 32


def _library_path():
    path = os.environ.get("SFEC_MODEL_SO")
    if path:
        return path
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    return os.path.join(root, "build", "model", "libsfec_model.so")


class Plan(ctypes.Structure):
    _fields_ = [("valid", ctypes.c_int32)] + [
        (name, ctypes.c_uint32)
        for name in ("bg", "a", "l", "b", "c", "k_prime", "kb", "kb_graph", "z", "z_set", "k", "f", "n", "nref",
                     "ncb", "g", "stored_span", "new_span", "rows", "stride_beats", "crc_sel")
    ] + [("harq_region_end", ctypes.c_uint64)]


class Block(ctypes.Structure):
    _fields_ = [(name, ctypes.c_uint32) for name in ("index", "first", "last", "e", "k0", "reach")] + [
        ("llr_addr", ctypes.c_uint64), ("harq_addr", ctypes.c_uint64)]


class JobInfo(ctypes.Structure):
    _fields_ = [(name, ctypes.c_uint32) for name in ("status", "result_defined", "writes_exact", "tb_crc_ok",
                                                     "iter_max", "iter_sum", "poisoned", "num_writes")]


_lib = ctypes.CDLL(_library_path())
_i8p = np.ctypeslib.ndpointer(np.int8, flags="C_CONTIGUOUS")
_u8p = np.ctypeslib.ndpointer(np.uint8, flags="C_CONTIGUOUS")
_u32p = np.ctypeslib.ndpointer(np.uint32, flags="C_CONTIGUOUS")
_u32, _u64, _sz = ctypes.c_uint32, ctypes.c_uint64, ctypes.c_size_t

_lib.sfec_base_graph_folder.restype = ctypes.c_char_p
_lib.sfec_crc.argtypes = [_u8p, _sz, _u32, _u32]
_lib.sfec_crc.restype = _u32
_lib.sfec_lifting_set.argtypes = [_u32]
_lib.sfec_choose_base_graph.argtypes = [_u32, ctypes.c_double]
_lib.sfec_choose_base_graph.restype = _u32
_lib.sfec_shift.argtypes = [_u32, _u32, _u32, _u32]
_lib.sfec_plan.argtypes = [ctypes.c_char_p, _u32, ctypes.POINTER(Plan), ctypes.POINTER(Block), _u32, ctypes.c_char_p,
                           _sz]
_lib.sfec_accumulate_block.argtypes = [ctypes.c_char_p, _u32, _i8p, _i8p]
_lib.sfec_rate_recover_block.argtypes = [ctypes.c_char_p, _u32, _i8p, ctypes.c_void_p, _i8p]
_lib.sfec_harq_image.argtypes = [ctypes.c_char_p, _i8p, _u8p, _sz]
_lib.sfec_decode_many.argtypes = [_i8p, _u32] + [_u32] * 8 + [_u8p, _u32p, _u32p]
_lib.sfec_model_create.restype = ctypes.c_void_p
_lib.sfec_model_destroy.argtypes = [ctypes.c_void_p]
_lib.sfec_model_set_sizes.argtypes = [ctypes.c_void_p, _u32, _u32, _u32]
_lib.sfec_mem_write.argtypes = [ctypes.c_void_p, _u64, ctypes.c_char_p, _sz]
_lib.sfec_mem_read.argtypes = [ctypes.c_void_p, _u64, _u8p, _sz]
_lib.sfec_run_job.argtypes = [ctypes.c_void_p, _u32, ctypes.c_char_p, ctypes.c_uint16, _u32, _u8p,
                              ctypes.POINTER(JobInfo)]
_lib.sfec_job_write.argtypes = [ctypes.c_void_p, _u32, ctypes.POINTER(_u64), ctypes.POINTER(_u32),
                                ctypes.POINTER(_u32), ctypes.c_void_p, _sz]
_lib.sfec_job_block.argtypes = [ctypes.c_void_p, _u32, ctypes.POINTER(_u32), ctypes.POINTER(_u32),
                                ctypes.POINTER(_u32)]
_lib.sfec_harq_clear.argtypes = [ctypes.c_void_p]
_lib.sfec_harq_sticky.argtypes = [ctypes.c_void_p]
_lib.sfec_harq_regions.argtypes = [ctypes.c_void_p, np.ctypeslib.ndpointer(np.uint64, flags="C_CONTIGUOUS"), _u32]


def _check(code, what):
    if code < 0:
        raise RuntimeError(f"sfec model: {what} failed")
    return code


# DESCRIPTORS
def decode_descriptor(tbs, bg, qm, layers, rv, g, max_iter=8, early_term=False, harq_combine=False,
                      harq_writeback=False, lbrm=False, tbs_lbrm=0, harq_span=0, llr_addr=0, out_addr=0,
                      harq_addr=0, cookie=0):
    words = [0] * 16
    words[0] = cookie & 0xFFFF
    words[1] = tbs & 0x1FFFFF
    words[2] = ((bg & 1) | ((qm & 0xF) << 4) | ((layers & 7) << 8) | ((rv & 3) << 12) | ((max_iter & 0x1F) << 16)
                | (int(early_term) << 24) | (int(harq_combine) << 25) | (int(harq_writeback) << 26)
                | (int(lbrm) << 27))
    words[3] = g & 0xFFFFFFFF
    words[4] = tbs_lbrm & 0xFFFFFFFF
    words[5] = harq_span & 0xFFFF
    for w, addr in ((6, llr_addr), (8, out_addr), (10, harq_addr)):
        words[w] = addr & 0xFFFFFFFF
        words[w + 1] = (addr >> 32) & 0xFF
    return struct.pack("<16I", *words)


def record_words(record):
    return struct.unpack("<16I", bytes(record))


# TABLES AND CRC
def base_graph_folder():
    return _lib.sfec_base_graph_folder().decode()


def lifting_set(z):
    return _lib.sfec_lifting_set(z)


def shift(bg, z_set, row, column):
    value = _lib.sfec_shift(bg, z_set, row, column)
    if value < -1:
        raise RuntimeError("sfec model: base graph tables not loaded")
    return value


def crc(bits, kind, init=0):
    bits = np.ascontiguousarray(bits, dtype=np.uint8)
    return _lib.sfec_crc(bits, bits.size, CRC_KINDS[kind], init)


def choose_base_graph(tbs, rate):
    return _lib.sfec_choose_base_graph(tbs, rate)


# PLANNER, RATE RECOVERY, HARQ
def plan(desc, sizes=SHIPPED):
    p = Plan()
    blocks = (Block * 152)()
    reason = ctypes.create_string_buffer(64)
    _check(_lib.sfec_plan(desc, sizes.lanes, ctypes.byref(p), blocks, 152, reason, 64), "plan")
    result = {name: getattr(p, name) for name, _ in Plan._fields_}
    result["reason"] = reason.value.decode()
    result["blocks"] = [{name: getattr(blocks[r], name) for name, _ in Block._fields_}
                        for r in range(p.c if p.valid else 0)]
    return result


def accumulate_block(desc, r, llrs):
    p = plan(desc)
    sums = np.zeros(p["ncb"], np.int8)
    _check(_lib.sfec_accumulate_block(desc, r, np.ascontiguousarray(llrs, np.int8), sums), "accumulate_block")
    return sums


def rate_recover_block(desc, r, llrs, stored=None):
    p = plan(desc)
    bits = (p["kb_graph"] + (42 if p["bg"] else 46)) * p["z"]
    out = np.zeros(bits, np.int8)
    stored_ptr = None
    if stored is not None:
        stored = np.ascontiguousarray(stored, np.int8)
        stored_ptr = stored.ctypes.data
    _check(_lib.sfec_rate_recover_block(desc, r, np.ascontiguousarray(llrs, np.int8), stored_ptr, out),
           "rate_recover_block")
    return out


def harq_image(desc, decoder_input):
    image = np.zeros(64 * 400, np.uint8)
    size = _check(_lib.sfec_harq_image(desc, np.ascontiguousarray(decoder_input, np.int8), image, image.size),
                  "harq_image")
    return image[:size].copy()


# DECODER
def decode(inputs, bg, z, rows, max_iter, early_term=False, crc_sel=CRC_SEL_CB24B, k_prime=None):
    """inputs: one codeword or a (count, (Kb'+rows)*Z) array in codeword order"""
    inputs = np.ascontiguousarray(np.atleast_2d(inputs), np.int8)
    count = inputs.shape[0]
    columns = (10 if bg else 22) + rows
    if inputs.shape[1] != columns * z:
        raise ValueError("input length must be (Kb' + rows) * Z")
    if k_prime is None:
        k_prime = (10 if bg else 22) * z
    bits = np.zeros((count, k_prime), np.uint8)
    iterations = np.zeros(count, np.uint32)
    converged = np.zeros(count, np.uint32)
    _check(_lib.sfec_decode_many(inputs, count, bg, z, lifting_set(z), rows, max_iter, int(early_term), crc_sel,
                                 k_prime, bits, iterations, converged), "decode")
    return bits, iterations, converged


# JOB-LEVEL MODEL
class Model:
    def __init__(self, sizes=SHIPPED):
        self._handle = _lib.sfec_model_create()
        _check(_lib.sfec_model_set_sizes(self._handle, *sizes), f"build sizes {tuple(sizes)}")
        self.sizes = sizes

    def __del__(self):
        if getattr(self, "_handle", None):
            _lib.sfec_model_destroy(self._handle)
            self._handle = None

    def write(self, addr, data):
        data = bytes(data)
        _lib.sfec_mem_write(self._handle, addr, data, len(data))

    def read(self, addr, count):
        out = np.zeros(count, np.uint8)
        _lib.sfec_mem_read(self._handle, addr, out, count)
        return out

    def run_job(self, desc, index=0, errors=0, ring=0):
        record = np.zeros(64, np.uint8)
        info = JobInfo()
        _check(_lib.sfec_run_job(self._handle, ring, desc, index, errors, record, ctypes.byref(info)), "run_job")
        result = {name: getattr(info, name) for name, _ in JobInfo._fields_}
        result["record"] = record
        result["words"] = record_words(record)
        result["writes"] = []
        for i in range(info.num_writes):
            addr, count, kind = _u64(), _u32(), _u32()
            _check(_lib.sfec_job_write(self._handle, i, ctypes.byref(addr), ctypes.byref(count), ctypes.byref(kind),
                                       None, 0), "job_write")
            data = np.zeros(count.value, np.uint8)
            _check(_lib.sfec_job_write(self._handle, i, ctypes.byref(addr), ctypes.byref(count), ctypes.byref(kind),
                                       data.ctypes.data, data.size), "job_write")
            result["writes"].append(("harq" if kind.value else "payload", addr.value, data))
        result["blocks"] = []
        r = 0
        while True:
            iterations, converged, crc_ok = _u32(), _u32(), _u32()
            if _lib.sfec_job_block(self._handle, r, ctypes.byref(iterations), ctypes.byref(converged),
                                   ctypes.byref(crc_ok)) < 0:
                break
            result["blocks"].append((iterations.value, converged.value, crc_ok.value))
            r += 1
        return result

    def harq_clear(self):
        _lib.sfec_harq_clear(self._handle)

    def harq_sticky(self):
        return bool(_lib.sfec_harq_sticky(self._handle))

    def harq_regions(self):
        buffer = np.zeros(16, np.uint64)
        count = _lib.sfec_harq_regions(self._handle, buffer, 8)
        return [(int(buffer[2 * i]), int(buffer[2 * i + 1])) for i in range(count)]


# POLAR CODES
POLAR_FROZEN, POLAR_INFO, POLAR_PC = 0, 1, 2
POLAR_REPEAT, POLAR_PUNCTURE, POLAR_SHORTEN = 0, 1, 2

_u16p = np.ctypeslib.ndpointer(np.uint16, flags="C_CONTIGUOUS")
_lib.sfec_polar_reliability.argtypes = [_u16p]
_lib.sfec_polar_subblock.argtypes = [_u32, _u16p]
_lib.sfec_polar_channel.argtypes = [_u32, _u32p]
_lib.sfec_polar_construct.argtypes = [_u32] * 5 + [_u8p, ctypes.POINTER(_u32)]
_lib.sfec_polar_construct_uci.argtypes = [_u32] * 3 + [_u8p, ctypes.POINTER(_u32)]
_lib.sfec_polar_encode_uci.argtypes = [_u32] * 3 + [_u8p, _u8p, _u8p]
_lib.sfec_polar_rate_recover_uci.argtypes = [_u32] * 3 + [_i8p, _i8p]
_lib.sfec_polar_decode_many.argtypes = [_u32, _u8p, _i8p, _u32, _u32, _u32, _u32, _u8p, _u32p, _u32p, _u32p]
_lib.sfec_polar_job_segment.argtypes = [ctypes.c_void_p, _u32, _i8p, _u8p, ctypes.POINTER(_u32),
                                        ctypes.POINTER(_u32), ctypes.POINTER(_u32)]


def polar_descriptor(a, e, llr_addr=0, out_addr=0, cookie=0):
    words = [0] * 16
    words[0] = cookie & 0xFFFF
    words[1] = a & 0x7FF
    words[2] = e & 0x7FFF
    for w, addr in ((3, llr_addr), (5, out_addr)):
        words[w] = addr & 0xFFFFFFFF
        words[w + 1] = (addr >> 32) & 0xFF
    return struct.pack("<16I", *words)


def polar_reliability():
    out = np.zeros(1024, np.uint16)
    _lib.sfec_polar_reliability(out)
    return out


def polar_subblock(n):
    out = np.zeros(n, np.uint16)
    _lib.sfec_polar_subblock(n, out)
    return out


def polar_channel(e):
    out = np.zeros(e, np.uint32)
    _lib.sfec_polar_channel(e, out)
    return out


def polar_construct(k, e, n_max=10, n_pc=0, n_pc_wm=0):
    """Returns (kind per position, mode)"""
    kind = np.zeros(1024, np.uint8)
    mode = _u32()
    log2_n = _check(_lib.sfec_polar_construct(k, e, n_max, n_pc, n_pc_wm, kind, ctypes.byref(mode)), "construct")
    return kind[:1 << log2_n].copy(), mode.value


def polar_construct_uci(a, k, e):
    kind = np.zeros(1024, np.uint8)
    mode = _u32()
    log2_n = _check(_lib.sfec_polar_construct_uci(a, k, e, kind, ctypes.byref(mode)), "construct_uci")
    return kind[:1 << log2_n].copy(), mode.value


def polar_encode_uci(a, k, e, c):
    """K bits c to (codeword, channel bits) of one UCI segment"""
    codeword = np.zeros(1024, np.uint8)
    channel = np.zeros(e, np.uint8)
    log2_n = _check(_lib.sfec_polar_encode_uci(a, k, e, np.ascontiguousarray(c, np.uint8), codeword, channel),
                    "encode_uci")
    return codeword[:1 << log2_n].copy(), channel


def polar_rate_recover_uci(a, k, e, llrs):
    out = np.zeros(1024, np.int8)
    log2_n = _check(_lib.sfec_polar_rate_recover_uci(a, k, e, np.ascontiguousarray(llrs, np.int8), out),
                    "rate_recover_uci")
    return out[:1 << log2_n].copy()


def polar_decode(kind, lambdas, crc11, sizes=SHIPPED):
    """lambdas: one input or a (count, N) array; returns (bits, crc_ok, metric, crc_paths)"""
    kind = np.ascontiguousarray(kind, np.uint8)
    lambdas = np.ascontiguousarray(np.atleast_2d(lambdas), np.int8)
    n = kind.size
    log2_n = n.bit_length() - 1
    count = lambdas.shape[0]
    k = int(np.sum(kind == POLAR_INFO))
    bits = np.zeros((count, k), np.uint8)
    crc_ok, metric, crc_paths = (np.zeros(count, np.uint32) for _ in range(3))
    _check(_lib.sfec_polar_decode_many(log2_n, kind, lambdas, count, int(crc11), sizes.pscl_lanes,
                                       sizes.pscl_max_log2_n, bits, crc_ok, metric, crc_paths), "polar_decode")
    return bits, crc_ok, metric, crc_paths


def polar_job_segments(model):
    """Decoder input and chosen path of every segment of the model's last ring 2 job"""
    segments = []
    s = 0
    while True:
        lam = np.zeros(1024, np.int8)
        bits = np.zeros(1024, np.uint8)
        metric, crc_paths, crc_ok = _u32(), _u32(), _u32()
        if _lib.sfec_polar_job_segment(model._handle, s, lam, bits, ctypes.byref(metric), ctypes.byref(crc_paths),
                                       ctypes.byref(crc_ok)) < 0:
            return segments
        segments.append({"lambda": lam, "bits": bits, "metric": metric.value, "crc_paths": crc_paths.value,
                         "crc_ok": crc_ok.value})
        s += 1


# ENCODERS
class PencPlan(ctypes.Structure):
    _fields_ = [("valid", ctypes.c_int32)] + [
        (name, ctypes.c_uint32) for name in ("a_padded", "k", "e", "log2_n", "n", "mode", "pre_frozen")]


_lib.sfec_ldenc_block.argtypes = [ctypes.c_char_p, _u8p, _u8p, _sz]
_lib.sfec_ldenc_rate_match.argtypes = [ctypes.c_char_p, _u32, _u8p, _u8p, _sz]
_lib.sfec_penc_plan.argtypes = [ctypes.c_char_p, ctypes.POINTER(PencPlan),
                                np.ctypeslib.ndpointer(np.uint16, flags="C_CONTIGUOUS"), _u32]
_lib.sfec_penc_crc_block.argtypes = [ctypes.c_char_p, _u8p, _sz]
_lib.sfec_penc_bits.argtypes = [ctypes.c_char_p, _u8p, _sz]


def encode_descriptor(tbs, bg, qm, layers, rv, g, lbrm=False, tbs_lbrm=0, in_addr=0, out_addr=0, cookie=0):
    return decode_descriptor(tbs, bg, qm, layers, rv, g, max_iter=0, lbrm=lbrm, tbs_lbrm=tbs_lbrm,
                             llr_addr=in_addr, out_addr=out_addr, cookie=cookie)


def polar_encode_descriptor(payload, e, pbch=False, rnti=0, out_addr=0, cookie=0, payload_bits=None):
    payload = np.asarray(payload, np.uint8)
    field = np.zeros(160, np.uint8)
    field[:payload.size] = payload
    words = [0] * 16
    words[0] = cookie & 0xFFFF
    words[1] = ((payload.size if payload_bits is None else payload_bits) & 0xFF) | (int(pbch) << 8) \
        | ((rnti & 0xFFFF) << 16)
    words[2] = e & 0x7FF
    words[8] = out_addr & 0xFFFFFFFF
    words[9] = (out_addr >> 32) & 0xFF
    raw = bytearray(struct.pack("<16I", *words))
    raw[12:32] = np.packbits(field).tobytes()
    return bytes(raw)


def ldpc_encode_block(desc, info):
    codeword = np.zeros(68 * 384, np.uint8)
    count = _check(_lib.sfec_ldenc_block(desc, np.ascontiguousarray(info, np.uint8), codeword, codeword.size),
                   "ldpc_encode_block")
    return codeword[:count].copy()


def ldpc_rate_match(desc, r, codeword):
    bits = np.zeros(1 << 24, np.uint8)
    count = _check(_lib.sfec_ldenc_rate_match(desc, r, np.ascontiguousarray(codeword, np.uint8), bits, bits.size),
                   "ldpc_rate_match")
    return bits[:count].copy()


def polar_encode_plan(desc):
    p = PencPlan()
    info = np.zeros(1024, np.uint16)
    _check(_lib.sfec_penc_plan(desc, ctypes.byref(p), info, info.size), "polar_encode_plan")
    result = {name: getattr(p, name) for name, _ in PencPlan._fields_}
    result["info"] = info[:p.k].astype(int) if p.valid else None
    return result


def polar_crc_block(desc):
    bits = np.zeros(256, np.uint8)
    count = _check(_lib.sfec_penc_crc_block(desc, bits, bits.size), "polar_crc_block")
    return bits[:count].copy()


def polar_encode_bits(desc):
    bits = np.zeros(2048, np.uint8)
    count = _check(_lib.sfec_penc_bits(desc, bits, bits.size), "polar_encode_bits")
    return bits[:count].copy()
