#!/usr/bin/env python3
"""Writes LDPC engine test blocks: py3gpp codewords with NumPy noise, as decoder inputs."""

import argparse
import pathlib
import sys

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _encode, nrLDPCEncode

# The image generators keep py3gpp's lifted matrices for the process
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "tests"))
from ldpc_image import _gen_submat, _load_basegraph  # noqa: E402

CRC_NAMES = {0: "24B", 1: "24A", 2: "16"}
CRC_LENGTHS = {0: 24, 1: 24, 2: 16}


def lifting_set(z):
    for index, sizes in enumerate(getZarray()):
        if z in sizes:
            return index
    raise ValueError(f"Z = {z} is not a lifting size")


def parity_ok(bg, z, codeword, rows):
    matrix = _load_basegraph(lifting_set(z), bg)
    for row in range(rows):
        check = np.zeros(z, dtype=np.int64)
        for column in range(matrix.shape[1]):
            shift = int(matrix[row, column])
            if shift >= 0:
                check ^= np.roll(codeword[column * z:(column + 1) * z], -(shift % z))
        if check.any():
            return False
    return True


def make_block(generator, bg, z, rows, k_prime, crc_sel, sigma):
    info_columns = 22 if bg == 1 else 10
    k = info_columns * z
    data = generator.integers(0, 2, k_prime - CRC_LENGTHS[crc_sel])
    protected = nrCRCEncode(data.astype(np.int64), CRC_NAMES[crc_sel])[:, 0]
    message = np.full(k, -1, dtype=np.int64)
    message[:k_prime] = protected
    if bg == 2 and k <= 640:
        # nrLDPCEncode takes its lifting set from Kb = 6, 8 or 9 here although K = 10Z, so
        # its own encoder is called with the set of Z
        graph = _load_basegraph(lifting_set(z), bg)
        parts = _gen_submat(graph, info_columns, z, bg)
        codeword = _encode(np.maximum(message, 0), *parts).astype(np.int64)
    else:
        coded = nrLDPCEncode(message.reshape(-1, 1), bg)[:, 0].astype(np.int64)
        codeword = np.concatenate([message[:2 * z], coded])
    codeword[codeword < 0] = 0
    columns = info_columns + rows
    codeword = codeword[:columns * z]
    symbols = 1.0 - 2.0 * codeword
    received = symbols + sigma * generator.standard_normal(symbols.shape)
    llr = np.clip(np.round(6.0 * received), -31, 31).astype(np.int64)
    llr[:2 * z] = 0
    llr[k_prime:k] = 31
    return llr, parity_ok(bg, z, codeword, rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("spec", help="one case a line: bg z rows max_iter early_term crc_sel k_prime sigma")
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    generator = np.random.default_rng(args.seed)
    lines = []
    with open(args.spec, encoding="ascii") as handle:
        specs = [line.split() for line in handle if line.strip() and not line.startswith("#")]
    for index, fields in enumerate(specs):
        bg, z, rows, max_iter, early_term, crc_sel, k_prime = (int(v) for v in fields[:7])
        sigma = float(fields[7])
        info_columns = 22 if bg == 1 else 10
        if k_prime <= 0:
            k_prime = info_columns * z + k_prime
        llr, valid = make_block(generator, bg, z, rows, k_prime, crc_sel, sigma)
        if not valid:
            raise SystemExit(f"case {index}: py3gpp codeword fails the parity check (BG{bg}, Z={z})")
        lines.append(f"block {bg - 1} {z} {lifting_set(z)} {rows} {max_iter} {early_term} "
                     f"{crc_sel} {k_prime}")
        lines.append(" ".join(str(v) for v in llr))
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
