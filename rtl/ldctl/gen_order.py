#!/usr/bin/env python3
"""Writes sfec_order_pkg.sv, the circulant read and write order of every base-graph row."""

import argparse
import random
import re

import pathlib

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

MAX_DEGREE = 19
READ_TO_WRITE = 5  # decision cycles from a layer's last read to its first write
WRITE_TO_READ = 5  # decision cycles from a write to a read of the same column from the bank
BYPASS_TO_READ = 1  # the same for a read that takes the value from the write path
SLOTS = 3


def base_graph_rows(bg):
    matrix = _load_basegraph(0, bg)
    return [[c for c in range(matrix.shape[1]) if matrix[r, c] >= 0] for r in range(matrix.shape[0])]


def schedule_cycles(rows, reads, writes, num_rows, iterations, write_to_read=BYPASS_TO_READ):
    """Cycle model of the engine scheduler for one unpacked block.

    The first read is issued in cycle 0. Returns the number of cycles up to and including the
    last write decision.
    """
    visible = {}
    slot_free = [0] * SLOTS
    read_time = 0
    write_time = 0  # first free write decision cycle
    layer = 0
    for _ in range(iterations):
        for row in range(num_rows):
            slot = layer % SLOTS
            read_time = max(read_time, slot_free[slot])
            for column in reads[row]:
                read_time = max(read_time, visible.get(column, 0))
                visible[column] = 1 << 40
                read_time += 1
            write_time = max(write_time, read_time - 1 + READ_TO_WRITE)
            for column in writes[row]:
                visible[column] = write_time + write_to_read
                write_time += 1
            slot_free[slot] = write_time
            layer += 1
    return write_time


def initial_order(rows):
    reads, writes = [], []
    for m, columns in enumerate(rows):
        previous = set(rows[m - 1]) if m > 0 else set()
        following = set(rows[m + 1]) if m + 1 < len(rows) else set()
        after = set(rows[m + 2]) if m + 2 < len(rows) else set()
        if m > 0:
            shared = [c for c in writes[m - 1] if c in columns]
        else:
            shared = []
        read = [c for c in columns if c not in previous] + shared
        write = ([c for c in read if c in following] +
                 [c for c in read if c not in following and c in after] +
                 [c for c in read if c not in following and c not in after])
        reads.append(read)
        writes.append(write)
    return reads, writes


def cost(rows, reads, writes, targets):
    return sum(weight * schedule_cycles(rows, reads, writes, num_rows, iterations)
               for num_rows, iterations, weight in targets)


def improve(rows, reads, writes, targets, rounds, seed):
    generator = random.Random(seed)
    best = cost(rows, reads, writes, targets)
    searched_rows = max(num_rows for num_rows, _, _ in targets)
    for _ in range(rounds):
        row = generator.randrange(searched_rows)
        order = generator.choice((reads, writes))
        first, second = generator.sample(range(len(rows[row])), 2)
        order[row][first], order[row][second] = order[row][second], order[row][first]
        trial = cost(rows, reads, writes, targets)
        if trial <= best:
            best = trial
        else:
            order[row][first], order[row][second] = order[row][second], order[row][first]
    return best


def read_package(path, prefix):
    """Read orders and write orders of one base graph back from a generated package."""
    text = pathlib.Path(path).read_text(encoding="ascii")
    tables = {}
    for name in ("ReadEntry", "WritePosition"):
        body = re.search(prefix + name + r"\[\d+\]\[\d+\] = '\{(.*?)\n  \};", text, re.S).group(1)
        tables[name] = [[int(v) for v in row.split(",")] for row in re.findall(r"'\{([^{}]*)\}", body)]
    rows = base_graph_rows(1 if prefix == "Bg1" else 2)
    reads, writes = [], []
    for columns, entries, positions in zip(rows, tables["ReadEntry"], tables["WritePosition"]):
        read = [columns[e] for e in entries[:len(columns)]]
        write = [None] * len(columns)
        for column, position in zip(read, positions[:len(columns)]):
            write[position] = column
        reads.append(read)
        writes.append(write)
    return rows, reads, writes


def emit_table(name, width, entries, comment):
    lines = [f"  // {comment}",
             f"  localparam logic [{width - 1}:0] {name}[{len(entries)}][{MAX_DEGREE}] = '{{"]
    body = []
    for row in entries:
        padded = list(row) + [0] * (MAX_DEGREE - len(row))
        body.append("      '{" + ", ".join(str(v) for v in padded) + "}")
    lines.append(",\n".join(body))
    lines.append("  };")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", help="package to write, or to read with --cycles")
    parser.add_argument("--rounds", type=int, default=60000)
    parser.add_argument("--cycles", nargs=3, type=int, metavar=("BG", "ROWS", "ITERATIONS"),
                        help="print the cycle model's count for the orders of an existing package")
    parser.add_argument("--no-bypass", action="store_true",
                        help="with --cycles, every read waits for the bank")
    args = parser.parse_args()

    if args.cycles:
        bg, num_rows, iterations = args.cycles
        rows, reads, writes = read_package(args.output, f"Bg{bg}")
        distance = WRITE_TO_READ if args.no_bypass else BYPASS_TO_READ
        print(schedule_cycles(rows, reads, writes, num_rows, iterations, distance))
        return

    sections = []
    report = []
    for bg, prefix, targets in ((1, "Bg1", [(5, 8, 4), (4, 8, 1), (8, 4, 1), (46, 2, 1)]),
                                (2, "Bg2", [(4, 8, 1), (8, 4, 1), (42, 2, 1)])):
        rows = base_graph_rows(bg)
        reads, writes = initial_order(rows)
        start = [schedule_cycles(rows, reads, writes, n, i) for n, i, _ in targets]
        improve(rows, reads, writes, targets, args.rounds, seed=bg)
        end = [schedule_cycles(rows, reads, writes, n, i) for n, i, _ in targets]
        report.append(f"BG{bg} rows/iterations {[(n, i) for n, i, _ in targets]}: {start} -> {end}")
        write_position = []
        read_entry = []
        for columns, read, write in zip(rows, reads, writes):
            write_position.append([write.index(c) for c in read])
            read_entry.append([columns.index(c) for c in read])
        sections.append(emit_table(f"{prefix}ReadEntry", 5, read_entry,
                                   "entry of each read position, counted in column order"))
        sections.append(emit_table(f"{prefix}WritePosition", 5, write_position,
                                   "write position of each read position"))

    text = ["// Circulant read and write order of every base-graph row, generated by gen_order.py.",
            "package sfec_order_pkg;", ""]
    text.append("\n\n".join(sections))
    text += ["", "endpackage", ""]
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("\n".join(text))
    print("\n".join(report))


if __name__ == "__main__":
    main()
