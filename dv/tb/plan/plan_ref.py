#!/usr/bin/env python3
"""Reference code plans (node schedule and info map) for the cb_plan testbench"""

import argparse
import functools
import math
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrRateMatchPolar import subblock_interleaving

CRC_LENGTH = 24
LLRS_PER_CCE = 108
AGGREGATION_LOG2 = (0, 1, 2, 3, 4)
DCI_PADDED_SIZES = range(12, 141)
PBCH_PAYLOAD_SIZE = 32
PBCH_AGGREGATION_LOG2 = 3
FAST_NODE_MAX = 32
MAX_K = 164
MAX_A = 140
CODE_LOG2 = range(5, 10)
NUM_CHECKPOINTS = 3

# Encodings of node_class_e and rm_mode_e
RATE0, RATE1, REP, SPC, LEAF = range(5)
REPETITION, PUNCTURE, SHORTEN = range(3)


def mother_code_log2(K, E):
    """n of 3GPP TS 38.212, 5.3.1, with n_max = 9"""
    ceil_log2_e = math.ceil(math.log2(E))
    if Fraction(E) <= Fraction(9, 8) * 2 ** (ceil_log2_e - 1) and Fraction(K, E) < Fraction(9, 16):
        n1 = ceil_log2_e - 1
    else:
        n1 = ceil_log2_e
    n2 = math.ceil(math.log2(8 * K))
    return max(min(n1, n2, 9), 5)


def rate_matching_mode(K, E, N):
    if E >= N:
        return REPETITION
    if Fraction(K, E) <= Fraction(7, 16):
        return PUNCTURE
    return SHORTEN


def info_set(K, E, N, mode):
    """Q_I of 3GPP TS 38.212, 5.3.1.2, with the rate-matching pre-freezing"""
    jmap = [int(v) for v in subblock_interleaving(np.arange(N))]
    prefrozen = set()
    if mode == PUNCTURE:
        prefrozen.update(jmap[: N - E])
        if 4 * E >= 3 * N:
            low = math.ceil(Fraction(3 * N, 4) - Fraction(E, 2))
        else:
            low = math.ceil(Fraction(9 * N, 16) - Fraction(E, 4))
        prefrozen.update(range(low))
    elif mode == SHORTEN:
        prefrozen.update(jmap[E:N])
    ordered = [int(q) for q in frozen_pos_table if q < N and q not in prefrozen]
    if len(ordered) < K:
        raise ValueError(f"only {len(ordered)} channels left for K = {K}")
    return set(ordered[-K:])


def classify(frozen, start, size):
    """Class of a node by the first matching rule, None for a generic node"""
    bits = [not frozen[i] for i in range(start, start + size)]
    if not any(bits):
        return RATE0
    if size == 1:
        return LEAF
    if size > FAST_NODE_MAX:
        return None
    if all(bits):
        return RATE1
    if not any(bits[:-1]):
        return REP
    if size >= 4 and not bits[0] and all(bits[1:]):
        return SPC
    return None


def schedule(frozen, n):
    """Terminal nodes in leaf order as (class, level, offset)"""
    nodes = []

    def walk(level, start):
        cls = classify(frozen, start, 1 << level)
        if cls is None:
            walk(level - 1, start)
            walk(level - 1, start + (1 << (level - 1)))
        else:
            nodes.append((cls, level, start))

    walk(n, 0)
    return nodes


def checkpoint(start, level, N):
    mark = 0
    for c in range(1, NUM_CHECKPOINTS + 1):
        boundary = c * N // 4
        if start < boundary <= start + (1 << level):
            mark = c
    return mark


def code_class(n, K):
    """Termination class 3(n - 7) + r of the decoder algorithm"""
    if n < 7:
        raise ValueError(f"no code class for N = {1 << n}")
    if K <= 56:
        r = 0
    elif K <= 100:
        r = 1
    else:
        r = 2
    return 3 * (n - 7) + r


@functools.lru_cache(maxsize=None)
def crc_column(distance):
    """Parity of a single payload 1 followed by distance 0s, p_0 in bit 23"""
    payload = np.zeros(distance + 1, dtype=int)
    payload[0] = 1
    parity = np.asarray(nrCRCEncode(payload, "24C"), dtype=int).ravel()[distance + 1:]
    value = 0
    for bit in parity:
        value = (value << 1) | int(bit)
    return value


def plan(a_len, pbch, al_log2):
    K = a_len + CRC_LENGTH
    E = LLRS_PER_CCE << al_log2
    n = mother_code_log2(K, E)
    N = 1 << n
    mode = rate_matching_mode(K, E, N)
    info = info_set(K, E, N, mode)
    frozen = [i not in info for i in range(N)]
    nodes = schedule(frozen, n)
    entries = [(cls, level, checkpoint(start, level, N)) for cls, level, start in nodes]

    # Each info leaf carries c'_k = c_Pi(k)
    pi = [int(v) for v in polar_precode_interleave(K)]
    info_map = []
    for j in pi:
        if j < a_len:
            info_map.append((0, j, crc_column(a_len - 1 - j)))
        else:
            # A CRC bit carries the one-hot of the accumulator bit it is checked against
            info_map.append((1, j, 1 << (CRC_LENGTH - 1 - (j - a_len))))
    return {
        "a_len": a_len,
        "pbch": int(pbch),
        "al_log2": al_log2,
        "n_log2": n,
        "rm_mode": mode,
        "k": K,
        "code_class": code_class(n, K),
        "frozen": frozen,
        "nodes": entries,
        "offsets": [start for _, _, start in nodes],
        "info": info_map,
    }


def check_plan(p):
    """Internal consistency of one reference plan"""
    N = 1 << p["n_log2"]
    covered = sum(1 << level for _, level, _ in p["nodes"])
    assert covered == N, f"schedule covers {covered} of {N} leaves"
    info_leaves = 0
    for (cls, level, _), start in zip(p["nodes"], p["offsets"]):
        size = 1 << level
        leaves = [not p["frozen"][i] for i in range(start, start + size)]
        info_leaves += sum(leaves)
        expected = {RATE0: 0, LEAF: 1, RATE1: size, REP: 1, SPC: size - 1}[cls]
        assert sum(leaves) == expected, f"class {cls} at {start} has {sum(leaves)} info leaves"
    assert info_leaves == p["k"], "info leaves differ from K"
    assert sorted(j for _, j, _ in p["info"]) == list(range(p["k"])), "Pi is not a permutation"


def cross_check(p):
    """Frozen set against the frame generator, so plans match the test frames"""
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "gen"))
    import cb_frames  # pylint: disable=import-outside-toplevel

    level = 1 << p["al_log2"]
    payload = PBCH_PAYLOAD_SIZE if p["pbch"] else p["a_len"]
    params = cb_frames.code_params(payload, level, pbch=bool(p["pbch"]))
    assert params.N == 1 << p["n_log2"], "N differs from the frame generator"
    assert list(params.frozen) == p["frozen"], "frozen set differs from the frame generator"


def sweep():
    """Every valid DCI code (K <= E) at every level, then PBCH"""
    codes = []
    for al_log2 in AGGREGATION_LOG2:
        for a_len in DCI_PADDED_SIZES:
            if a_len + CRC_LENGTH <= LLRS_PER_CCE << al_log2:
                codes.append((a_len, 0, al_log2))
    codes.append((PBCH_PAYLOAD_SIZE, 1, PBCH_AGGREGATION_LOG2))
    return codes


def write_rom(path):
    """Reference of the tables that the plan builds at elaboration"""
    out_path = Path(path)
    out_path.parent.mkdir(parents=True, exist_ok=True)
    subblock = [int(v) for v in subblock_interleaving(np.arange(32))]
    pattern = [int(v) for v in polar_precode_interleave(MAX_K)]
    with out_path.open("w") as out:
        out.write("# Written by dv/tb/plan/plan_ref.py --rom, do not edit\n")

        # Block that each sub-block position is sent from
        out.write("subblock 32\n")
        for block in range(32):
            out.write(f"{subblock.index(block)}\n")

        # Code lengths and pre-freezing limits, the last two only where E < N
        out.write(f"limits {len(CODE_LOG2) * len(AGGREGATION_LOG2)}\n")
        for n in CODE_LOG2:
            for al_log2 in AGGREGATION_LOG2:
                N = 1 << n
                E = LLRS_PER_CCE << al_log2
                punctured = low = -1
                if E < N:
                    punctured = N - E
                    if 4 * E >= 3 * N:
                        low = math.ceil(Fraction(3 * N, 4) - Fraction(E, 2))
                    else:
                        low = math.ceil(Fraction(9 * N, 16) - Fraction(E, 4))
                out.write(f"{n} {al_log2} {N} {E} {n - 5} {N // 32 - 1} {punctured} {low}\n")

        # Interleaving pattern in stream order, from its last entry down
        out.write(f"pattern {MAX_K}\n")
        for index in range(MAX_K):
            entry = pattern[MAX_K - 1 - index]
            if entry < MAX_A:
                out.write(f"{entry} 0 {crc_column(MAX_A - 1 - entry):06x}\n")
            else:
                out.write(f"{entry} 1 {1 << (CRC_LENGTH - 1 - (entry - MAX_A)):06x}\n")
    print(f"plan_ref: wrote {out_path}")


def write_plan(out, p):
    out.write(
        f"{p['a_len']} {p['pbch']} {p['al_log2']} {p['n_log2']} {p['rm_mode']} "
        f"{p['k']} {len(p['nodes'])} {p['code_class']}\n"
    )
    for cls, level, chk in p["nodes"]:
        out.write(f"{cls} {level} {chk}\n")
    for is_crc, pos, col in p["info"]:
        out.write(f"{is_crc} {pos} {col:06x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-o", "--output", help="vector file for the testbench")
    parser.add_argument("--rom", help="reference file of the tables built at elaboration")
    parser.add_argument("--cross-check", action="store_true",
                        help="compare every frozen set with the frame generator")
    args = parser.parse_args()
    if not args.output and not args.rom:
        parser.error("give --output, --rom or both")
    if args.rom:
        write_rom(args.rom)
    if not args.output:
        return

    codes = sweep()
    print(f"plan_ref: {len(codes)} codes")
    largest = 0
    out_path = Path(args.output)
    out_path.parent.mkdir(parents=True, exist_ok=True)
    with out_path.open("w") as out:
        out.write(f"{len(codes)}\n")
        for index, code in enumerate(codes):
            p = plan(*code)
            check_plan(p)
            if args.cross_check:
                cross_check(p)
            largest = max(largest, len(p["nodes"]))
            write_plan(out, p)
            if (index + 1) % 100 == 0:
                print(f"plan_ref: {index + 1} codes written")
    print(f"plan_ref: largest schedule has {largest} nodes")
    print(f"plan_ref: wrote {out_path}")


if __name__ == "__main__":
    main()
