import sys

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode

POLYS = ["24A", "24B", "24C", "16", "11", "6"]
WIDTHS = {"24A": 24, "24B": 24, "24C": 24, "16": 16, "11": 11, "6": 6}

rng = np.random.default_rng(38212)
lengths = [1, 2, 7, 8, 63, 64, 65, 127, 128, 129, 200, 511, 1000]
lengths += [int(n) for n in rng.integers(1, 1200, 20)]

out = sys.stdout
for code, poly in enumerate(POLYS):
    width = WIDTHS[poly]
    for length in lengths:
        bits = rng.integers(0, 2, length)
        coded = nrCRCEncode(bits.astype(int), poly).flatten()
        crc = 0
        for bit in coded[length:]:
            crc = (crc << 1) | int(bit)
        words = []
        padded = list(bits) + [0] * (-length % 64)
        for start in range(0, len(padded), 64):
            value = 0
            for bit in padded[start:start + 64]:
                value = (value << 1) | int(bit)
            words.append(f"{value:016x}")
        out.write(f"{code} {length} {crc:06x} {' '.join(words)}\n")
