import os
import sys

import numpy as np
from py3gpp import nrCodeBlockSegmentLDPC, nrCRCEncode, nrDLSCHInfo, nrLDPCEncode, nrRateMatchLDPC
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph
from py3gpp.nrRateMatchLDPC import _rateMatch
from py3gpp.nrRateRecoverLDPC import _rateRecover

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import sfec_model  # noqa: E402

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


# TS 38.212 FORMULAS, WRITTEN OUT FOR THE TESTS
def lifting_set(z):
    for index, sizes in enumerate(getZarray()):
        if z in sizes:
            return index
    raise ValueError(z)


def tb_crc_name(a):
    return "24A" if a > 3824 else "16"


def block_lengths(g, c, layers, qm):
    symbols = g // (layers * qm)
    return [layers * qm * (symbols // c if r <= c - 1 - symbols % c else -(-symbols // c)) for r in range(c)]


def start_position(bg, rv, ncb, z):
    numerator = ([0, 17, 33, 56] if bg == 0 else [0, 13, 25, 43])[rv]
    return (numerator * ncb // ((66 if bg == 0 else 50) * z)) * z


def circular_buffer(bg, z, c, lbrm, tbs_lbrm):
    n = (66 if bg == 0 else 50) * z
    return min(n, 3 * tbs_lbrm // (2 * c)) if lbrm else n


# PY3GPP TRANSMIT CHAIN
def ldpc_encode(cbs, bg):
    """nrLDPCEncode, except for BG2 with Z <= 64 where py3gpp 0.6.0 derives the submatrix width
    from K = 10Z instead of B and fails; there py3gpp's own row-by-row encoder runs with the
    lifting set of Z."""
    k = cbs.shape[0]
    z = k // (22 if bg == 0 else 10)
    if bg == 0 or z > 64:
        return nrLDPCEncode(cbs.copy(), bg + 1)
    graph = _load_basegraph(lifting_set(z), 2)
    fillers = cbs[:, 0] == -1
    coded = np.zeros((52 * z, cbs.shape[1]), np.int8)
    for r in range(cbs.shape[1]):
        message = np.where(fillers, 0, cbs[:, r])
        coded[:, r] = _encode_thangaraj(graph, z, message)
    coded[:k][fillers] = -1
    return coded[2 * z:]


def transmit(tb, bg, qm, layers, rv, g, lbrm=False, tbs_lbrm=0):
    """Channel bits of one transport block, py3gpp from CRC attachment to bit selection."""
    a = len(tb)
    blk = nrCRCEncode(np.asarray(tb, int), tb_crc_name(a))[:, 0]
    cbs = nrCodeBlockSegmentLDPC(blk, bg + 1)
    coded = ldpc_encode(cbs, bg)
    c = coded.shape[1]
    z = coded.shape[0] // (66 if bg == 0 else 50)
    if layers == 1 and not lbrm:
        bits = nrRateMatchLDPC(coded, g, rv, MODULATION[qm], 1)
    else:
        # nrRateMatchLDPC takes one layer and no Ncb, so the chain calls its per-block step
        ncb = circular_buffer(bg, z, c, lbrm, tbs_lbrm)
        k0 = start_position(bg, rv, ncb, z)
        bits = np.concatenate([_rateMatch(coded[:ncb, r], e, k0, ncb, qm)
                               for r, e in enumerate(block_lengths(g, c, layers, qm))])
    return np.asarray(bits, np.int64), cbs, coded


def rate_recover(llrs, a, bg, qm, layers, rv, lbrm=False, tbs_lbrm=0):
    """py3gpp's per-block rate recovery; fillers come back as inf, positions past Ncb as 0."""
    info = segmentation(a, bg)
    z, c = info["Zc"], info["C"]
    ncb = circular_buffer(bg, z, c, lbrm, tbs_lbrm)
    k0 = start_position(bg, rv, ncb, z)
    info["N"] = (66 if bg == 0 else 50) * z
    out, offset = [], 0
    for e in block_lengths(len(llrs), c, layers, qm):
        out.append(_rateRecover(np.asarray(llrs[offset:offset + e], float), info, k0, ncb, qm))
        offset += e
    return out


def segmentation(a, bg):
    """nrDLSCHInfo with the base graph forced: a rate that makes TS 38.212 section 7.2.2 pick it."""
    rate = 0.9 if bg == 0 else 0.2
    info = nrDLSCHInfo(a, rate)
    if info["BGN"] != bg + 1:
        from py3gpp.nrDLSCHInfo import getCBSInfo
        cbs = getCBSInfo(a + (24 if a > 3824 else 16), bg + 1)
        info = {"C": cbs["C"], "Zc": cbs["Zc"], "K": cbs["K"], "F": cbs["F"], "BGN": bg + 1,
                "L": 24 if a > 3824 else 16}
    return info


def to_llrs(bits, magnitude, sigma, rng):
    """Signed 8-bit LLRs, positive for bit 0"""
    values = magnitude * (1 - 2 * bits.astype(float))
    if sigma > 0:
        values = values + rng.normal(0.0, sigma, bits.size)
    return np.clip(np.rint(values), -128, 127).astype(np.int8)
