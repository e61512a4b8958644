#!/usr/bin/env python3
"""Polar test frames for DCI and PBCH"""

import argparse
import math
import sys
from dataclasses import dataclass

import numpy as np
import py3gpp
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

# Constant tables taken from the installed py3gpp package
RELIABILITY = np.asarray(frozen_pos_table, dtype=np.int64)
IIL_MAX = np.asarray(polar_precode_interleave(164), dtype=np.int64)
SUBBLOCK_PERM = np.asarray(subblock_interleaving(np.arange(32)), dtype=np.int64)

N_MAX_LOG2 = 9
N_MIN_LOG2 = 5
CRC_LENGTH = 24
PBCH_PAYLOAD_SIZE = 32
PBCH_AGGREGATION_LEVEL = 8
LLRS_PER_CCE = 108
AGGREGATION_LEVELS = (1, 2, 4, 8, 16)
SHORTENED_VALUE = 511


@dataclass(frozen=True)
class CodeParams:
    pbch: bool
    payload_size: int
    padded_size: int
    aggregation_level: int
    K: int
    E: int
    N: int
    n: int
    mode: str
    frozen: np.ndarray
    info_positions: np.ndarray
    interleaver: np.ndarray
    subblock_map: np.ndarray


def subblock_map(N):
    """J(n) for one mother code length, so that y[n] = d[J(n)]"""
    return np.asarray(subblock_interleaving(np.arange(N)), dtype=np.int64)


def mother_code_log2(K, E):
    ceil_log2_e = math.ceil(math.log2(E))
    if E <= (9 / 8) * 2 ** (ceil_log2_e - 1) and K / E < 9 / 16:
        n1 = ceil_log2_e - 1
    else:
        n1 = ceil_log2_e
    n2 = math.ceil(math.log2(8 * K))
    return max(min(n1, n2, N_MAX_LOG2), N_MIN_LOG2)


def rate_matching_mode(K, E, N):
    if E >= N:
        return "repetition"
    if K / E <= 7 / 16:
        return "puncturing"
    return "shortening"


def prefrozen_positions(K, E, N, mode, jmap):
    if mode == "repetition":
        return np.zeros(0, dtype=np.int64)
    if mode == "shortening":
        return jmap[E:N]

    # Puncturing freezes the punctured bits and a low-index block
    positions = list(jmap[: N - E])
    if 4 * E >= 3 * N:
        low = math.ceil(3 * N / 4 - E / 2)
    else:
        low = math.ceil(9 * N / 16 - E / 4)
    positions.extend(range(low))
    return np.unique(np.asarray(positions, dtype=np.int64))


def code_params(payload_size, aggregation_level, pbch=False):
    """Code construction of 3GPP TS 38.212, 5.3.1 and 7.1 or 7.3"""
    if pbch:
        if payload_size != PBCH_PAYLOAD_SIZE or aggregation_level != PBCH_AGGREGATION_LEVEL:
            raise ValueError("PBCH needs A = 32 at aggregation level 8")
        padded_size = payload_size
    else:
        if not 1 <= payload_size <= 140:
            raise ValueError(f"DCI payload size {payload_size} outside 1..140")
        padded_size = max(payload_size, 12)
    if aggregation_level not in AGGREGATION_LEVELS:
        raise ValueError(f"aggregation level {aggregation_level} not in {AGGREGATION_LEVELS}")

    K = padded_size + CRC_LENGTH
    E = LLRS_PER_CCE * aggregation_level
    if K > E:
        raise ValueError(f"K = {K} exceeds E = {E}")
    n = mother_code_log2(K, E)
    N = 1 << n
    mode = rate_matching_mode(K, E, N)
    jmap = subblock_map(N)

    # Drop prefrozen bits, then take the K most reliable
    order = RELIABILITY[RELIABILITY < N]
    prefrozen = prefrozen_positions(K, E, N, mode, jmap)
    candidates = order[~np.isin(order, prefrozen)]
    info = np.sort(candidates[-K:])
    frozen = np.ones(N, dtype=bool)
    frozen[info] = False

    return CodeParams(
        pbch=pbch,
        payload_size=payload_size,
        padded_size=padded_size,
        aggregation_level=aggregation_level,
        K=K,
        E=E,
        N=N,
        n=n,
        mode=mode,
        frozen=frozen,
        info_positions=info,
        interleaver=np.asarray(polar_precode_interleave(K), dtype=np.int64),
        subblock_map=jmap,
    )


def pad_payload(payload, params):
    payload = np.asarray(payload, dtype=np.int64) & 1
    if payload.size != params.payload_size:
        raise ValueError(f"payload has {payload.size} bits, expected {params.payload_size}")
    padded = np.zeros(params.padded_size, dtype=np.int64)
    padded[: payload.size] = payload
    return padded


def crc_attach(padded, rnti=None):
    """c = [a, p] with the CRC24C of 38.212 7.3.2 (DCI) or 7.1.3 (PBCH, rnti None)"""
    padded = np.asarray(padded, dtype=np.int64)
    if rnti is None:
        return np.asarray(py3gpp.nrCRCEncode(padded, "24C"), dtype=np.int64).ravel()
    if not 0 <= rnti <= 0xFFFF:
        raise ValueError("RNTI must be 16 bits")

    # Leading ones take part in the CRC only
    block = np.concatenate([np.ones(CRC_LENGTH, dtype=np.int64), padded])
    coded = np.asarray(py3gpp.nrCRCEncode(block, "24C", rnti), dtype=np.int64).ravel()
    return coded[CRC_LENGTH:]


def crc_remainder(padded, pbch):
    """Unmasked CRC bits p0..p23 of a padded payload, by direct polynomial division"""
    poly = 0
    for power in (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0):
        poly |= 1 << power
    register = 0
    bits = list(np.asarray(padded, dtype=np.int64))
    if not pbch:
        bits = [1] * CRC_LENGTH + bits
    for bit in bits + [0] * CRC_LENGTH:
        register = (register << 1) | int(bit)
        if register >> CRC_LENGTH:
            register ^= poly
    return np.array([(register >> (23 - i)) & 1 for i in range(CRC_LENGTH)], dtype=np.int64)


def polar_transform(u):
    d = np.array(u, dtype=np.int64) & 1
    half = 1
    while half < d.size:
        for start in range(0, d.size, 2 * half):
            d[start : start + half] ^= d[start + half : start + 2 * half]
        half *= 2
    return d


def polar_encode(c, params):
    """u from c' and the info set, then d = u G_N"""
    u = np.zeros(params.N, dtype=np.int64)
    u[params.info_positions] = np.asarray(c, dtype=np.int64)[params.interleaver]
    return polar_transform(u)


def rate_match(d, params):
    y = np.asarray(d, dtype=np.int64)[params.subblock_map]
    k = np.arange(params.E)
    if params.mode == "repetition":
        return y[k % params.N]
    if params.mode == "puncturing":
        return y[k + params.N - params.E]
    return y[k]


def encode(payload, rnti, aggregation_level):
    """Rate-matched bits e of one DCI (rnti given) or PBCH (rnti None) payload"""
    pbch = rnti is None
    params = code_params(len(payload), aggregation_level, pbch=pbch)
    c = crc_attach(pad_payload(payload, params), rnti)
    return rate_match(polar_encode(c, params), params)


def qpsk_awgn_llrs(bits, es_n0_db, rng):
    """LLRs of QPSK over AWGN, positive favouring bit 0, at unit symbol energy"""
    bits = np.asarray(bits, dtype=np.int64)
    n0 = 10.0 ** (-es_n0_db / 10.0)
    amplitude = (1.0 - 2.0 * bits) / math.sqrt(2.0)
    received = amplitude + rng.normal(0.0, math.sqrt(n0 / 2.0), size=bits.size)
    return 2.0 * math.sqrt(2.0) * received / n0


def noise_llrs(E, es_n0_db, rng):
    """LLRs of a candidate that carries no transmission (noise at the same N0)"""
    n0 = 10.0 ** (-es_n0_db / 10.0)
    received = rng.normal(0.0, math.sqrt(n0 / 2.0), size=E)
    return 2.0 * math.sqrt(2.0) * received / n0


def to_int8(llrs, scale):
    """Signed 8-bit LLRs, saturated to +-127 so that -128 never appears"""
    values = np.rint(np.asarray(llrs, dtype=np.float64) * scale)
    return np.clip(values, -127, 127).astype(np.int64)


def rate_recover(llrs, params):
    """The design's 10-bit d-domain values from 8-bit LLRs (-128 read as -127)"""
    llrs = np.maximum(np.asarray(llrs, dtype=np.int64), -127)
    if llrs.size != params.E:
        raise ValueError(f"{llrs.size} LLRs, expected E = {params.E}")
    y = np.zeros(params.N, dtype=np.int64)
    k = np.arange(params.E)
    if params.mode == "repetition":
        np.add.at(y, k % params.N, llrs)
    elif params.mode == "puncturing":
        y[k + params.N - params.E] = llrs
    else:
        y[:] = SHORTENED_VALUE
        y[k] = llrs
    d = np.zeros(params.N, dtype=np.int64)
    d[params.subblock_map] = y
    return d


def rate_recover_float(llrs, params):
    """Floating-point d-domain LLRs, shortened positions at +infinity"""
    llrs = np.asarray(llrs, dtype=np.float64)
    y = np.zeros(params.N, dtype=np.float64)
    k = np.arange(params.E)
    if params.mode == "repetition":
        for start in range(0, params.E, params.N):
            stop = min(start + params.N, params.E)
            y[: stop - start] += llrs[start:stop]
    elif params.mode == "puncturing":
        y[k + params.N - params.E] = llrs
    else:
        y[:] = np.inf
        y[k] = llrs
    d = np.zeros(params.N, dtype=np.float64)
    d[params.subblock_map] = y
    return d


def check_crc(c, params, rntis):
    """Index of the first RNTI whose mask passes, None on failure (PBCH returns 0 on pass)"""
    c = np.asarray(c, dtype=np.int64)
    a = c[: params.padded_size]
    received = c[params.padded_size :]
    syndrome = received ^ crc_remainder(a, params.pbch)
    if params.pbch:
        return 0 if not syndrome.any() else None
    if syndrome[:8].any():
        return None
    masked = int("".join(str(bit) for bit in syndrome[8:]), 2)
    for index, rnti in enumerate(rntis):
        if masked == rnti:
            return index
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--payload-size", type=int, default=40)
    parser.add_argument("--aggregation-level", type=int, default=4)
    parser.add_argument("--pbch", action="store_true")
    parser.add_argument("--rnti", type=lambda text: int(text, 0), default=0x4601)
    parser.add_argument("--es-n0", type=float, default=0.0, help="Es/N0 in dB")
    parser.add_argument("--scale", type=float, default=8.0, help="8-bit LLR units per LLR")
    parser.add_argument("--frames", type=int, default=1)
    parser.add_argument("--noise-only", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--output", help="text file, one frame a line")
    args = parser.parse_args(argv)

    payload_size = PBCH_PAYLOAD_SIZE if args.pbch else args.payload_size
    level = PBCH_AGGREGATION_LEVEL if args.pbch else args.aggregation_level
    params = code_params(payload_size, level, pbch=args.pbch)
    print(f"K={params.K} E={params.E} N={params.N} mode={params.mode}", file=sys.stderr)

    # Write payload and LLRs as hex and decimal text
    rng = np.random.default_rng(args.seed)
    lines = []
    for _ in range(args.frames):
        payload = rng.integers(0, 2, payload_size)
        if args.noise_only:
            llrs = noise_llrs(params.E, args.es_n0, rng)
        else:
            bits = encode(payload, None if args.pbch else args.rnti, level)
            llrs = qpsk_awgn_llrs(bits, args.es_n0, rng)
        payload_text = "".join(str(bit) for bit in payload)
        llr_text = " ".join(str(value) for value in to_int8(llrs, args.scale))
        lines.append(f"{payload_text} {llr_text}")

    text = "\n".join(lines) + "\n"
    if args.output:
        with open(args.output, "w", encoding="ascii") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
