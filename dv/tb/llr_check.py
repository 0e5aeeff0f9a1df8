#!/usr/bin/env python3
"""Channel LLRs of soft groups, as each combiner hands its columns to the dispatcher, against
the reference model.

The generator writes llr_expect.txt with the columns of every checked group, and the
testbench's monitor writes llr_seen.txt with every soft column it saw accepted. Both hold a
column's hard bits and its lanes of 5-bit LLRs as hexadecimal numbers, lane 0 lowest.

usage: llr_check.py test-folder
"""

import sys
from collections import deque
from pathlib import Path

import numpy as np

Z_MAX = 512
LLR_W = 5
LLR_MAX = 15
EXPECT = "llr_expect.txt"
SEEN = "llr_seen.txt"
REPORT_LIMIT = 40
LANES_PER_COLUMN = 4


def pack_bits(bits):
    bits = np.asarray(bits, dtype=np.uint8).reshape(-1)
    assert bits.size == Z_MAX
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def unpack_bits(value):
    data = np.frombuffer(value.to_bytes(Z_MAX // 8, "little"), dtype=np.uint8)
    return np.unpackbits(data, bitorder="little").astype(np.int64)


def pack_llr(values):
    values = np.asarray(values, dtype=np.int64).reshape(-1)
    assert values.size == Z_MAX and np.all(np.abs(values) <= LLR_MAX)
    raw = values & ((1 << LLR_W) - 1)
    bits = ((raw[:, None] >> np.arange(LLR_W)) & 1).astype(np.uint8).reshape(-1)
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def unpack_llr(value):
    data = np.frombuffer(value.to_bytes(Z_MAX * LLR_W // 8, "little"), dtype=np.uint8)
    bits = np.unpackbits(data, bitorder="little").reshape(Z_MAX, LLR_W).astype(np.int64)
    raw = bits @ (1 << np.arange(LLR_W))
    return np.where(raw >= 1 << (LLR_W - 1), raw - (1 << LLR_W), raw)


def group_columns(code, llr, center):
    """Columns of a soft group from the model's N channel LLRs and the center sense's N - S
    bits: block columns from the first one holding a position at or above S, positions below
    S with hard bit 0 (their LLR is the model's +15), lanes at or above Z zero."""
    llr = np.asarray(llr, dtype=np.int64).reshape(-1)
    center = np.asarray(center, dtype=np.uint8).reshape(-1)
    if llr.size != code.n or center.size != code.n - code.shorten:
        raise ValueError(f"{llr.size} LLRs and {center.size} center bits for code {code.name}")
    hard = np.concatenate([np.zeros(code.shorten, dtype=np.uint8), center])
    columns = []
    for col in range(code.shorten // code.z, code.nb):
        lanes = slice(col * code.z, (col + 1) * code.z)
        column_llr = np.zeros(Z_MAX, dtype=np.int64)
        column_hard = np.zeros(Z_MAX, dtype=np.uint8)
        column_llr[:code.z] = llr[lanes]
        column_hard[:code.z] = hard[lanes]
        columns.append((col, pack_bits(column_hard), pack_llr(column_llr)))
    return columns


def write_expect(path, groups):
    """groups: dicts of job, stream, tag, bank, code, senses, positions and columns."""
    with open(path, "w") as handle:
        for group in groups:
            columns = group["columns"]
            handle.write(f"group {group['job']} {group['stream']} {group['tag']} {group['bank']} "
                         f"{group['code']} {group['senses']} {group['positions']} "
                         f"{len(columns)}\n")
            for col, hard, llr in columns:
                handle.write(f"{col} {hard:0{Z_MAX // 4}x} {llr:0{Z_MAX * LLR_W // 4}x}\n")


class Group:

    def __init__(self, fields):
        (self.job, self.stream, self.tag, self.bank, self.code, self.senses, self.positions,
         count) = (int(v) for v in fields)
        self.columns = []
        self.count = count


def read_expect(path):
    groups = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if fields and fields[0] == "group" and len(fields) == 9:
                groups.append(Group(fields[1:]))
            elif len(fields) == 3 and groups:
                groups[-1].columns.append((int(fields[0]), int(fields[1], 16),
                                           int(fields[2], 16)))
            else:
                raise ValueError(f"{path}:{number}: unparsed line")
    for group in groups:
        if len(group.columns) != group.count:
            raise ValueError(f"{path}: job {group.job} lists {len(group.columns)} of "
                             f"{group.count} columns")
    return groups


def read_seen(path):
    seen = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 11:
                raise ValueError(f"{path}:{number}: unparsed line")
            stream, tag, bank, code, col, first, last, error = (int(v) for v in fields[:8])
            seen.append(dict(stream=stream, tag=tag, bank=bank, code=code, col=col, first=first,
                             last=last, error=error, hard=int(fields[8], 16),
                             llr=int(fields[9], 16), cycle=int(fields[10])))
    return seen


class Checker:

    def __init__(self, groups):
        self.waiting = {}
        for group in groups:
            self.waiting.setdefault((group.stream, group.tag), deque()).append(group)
        self.open = {}
        self.failures = 0
        self.columns = 0
        self.lanes = 0

    def fail(self, text):
        self.failures += 1
        if self.failures <= REPORT_LIMIT:
            print(f"LLR {text}")

    def missing(self, group, columns):
        for col, _, _ in columns:
            self.fail(f"stream {group.stream} tag {group.tag} job {group.job} column {col}: "
                      f"missing")

    def take(self, column):
        key = (column["stream"], column["tag"])
        where = f"stream {column['stream']} tag {column['tag']} column {column['col']}"
        state = self.open.get(key)
        # a group that starts again has lost the rest of the one before
        if state is not None and column["first"] and state[1] > 0:
            self.missing(state[0], state[0].columns[state[1]:])
            del self.open[key]
            state = None
        if state is None:
            if not self.waiting.get(key):
                self.fail(f"{where} (cycle {column['cycle']}): extra, no soft group expected")
                return
            state = self.open[key] = [self.waiting[key].popleft(), 0]
        group, position = state
        expected = group.columns
        if expected[position][0] != column["col"]:
            later = [k for k in range(position, len(expected)) if expected[k][0] == column["col"]]
            if not later:
                self.fail(f"{where} job {group.job} (cycle {column['cycle']}): extra, expected "
                          f"column {expected[position][0]}")
                return
            self.missing(group, expected[position:later[0]])
            position = later[0]
        self.compare(group, position, column, where)
        position += 1
        if position == len(expected):
            del self.open[key]
        else:
            state[1] = position

    def compare(self, group, position, column, where):
        col, hard, llr = group.columns[position]
        where = f"{where} job {group.job} ({group.senses} senses, cycle {column['cycle']})"
        self.columns += 1
        self.lanes += Z_MAX
        flags = (int(position == 0), int(position == len(group.columns) - 1), 0,
                 group.bank, group.code)
        got = (column["first"], column["last"], column["error"], column["bank"], column["code"])
        if flags != got:
            self.fail(f"{where}: first, last, error, bank, code expected {flags}, seen {got}")
        if hard == column["hard"] and llr == column["llr"]:
            return
        want_llr, got_llr = unpack_llr(llr), unpack_llr(column["llr"])
        want_hard, got_hard = unpack_bits(hard), unpack_bits(column["hard"])
        lanes = np.flatnonzero((want_llr != got_llr) | (want_hard != got_hard))
        for lane in lanes[:LANES_PER_COLUMN]:
            self.fail(f"{where} lane {lane}: expected LLR {want_llr[lane]} hard "
                      f"{want_hard[lane]}, seen LLR {got_llr[lane]} hard {got_hard[lane]}")
        if lanes.size > LANES_PER_COLUMN:
            self.fail(f"{where}: {lanes.size - LANES_PER_COLUMN} more lanes differ")

    def finish(self):
        for group, position in self.open.values():
            self.missing(group, group.columns[position:])
        for queue in self.waiting.values():
            for group in queue:
                self.missing(group, group.columns)


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__.strip().splitlines()[-1])
    folder = Path(sys.argv[1])
    try:
        groups = read_expect(folder / EXPECT)
        seen = read_seen(folder / SEEN)
    except (OSError, ValueError) as error:
        print(f"LLR check cannot run: {error}")
        return 1
    if not groups:
        print("LLR check cannot run: no soft group expected")
        return 1
    if not seen:
        print("LLR check cannot run: the monitor saw no soft column")
        return 1
    checker = Checker(groups)
    for column in seen:
        checker.take(column)
    checker.finish()
    positions = sum(group.positions for group in groups)
    summary = (f"{len(groups)} soft groups, {checker.columns} of {sum(g.count for g in groups)} "
               f"columns and {positions} codeword positions ({checker.lanes} lanes) compared, "
               f"{len(seen)} columns seen")
    if checker.failures:
        print(f"LLR check FAIL: {checker.failures} failures, {summary}")
        return 1
    print(f"LLR check PASS: {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
