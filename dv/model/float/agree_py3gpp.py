#!/usr/bin/env python3
"""Float model against the py3gpp decoder"""

import argparse
import sys
import time
from pathlib import Path

import numpy as np
import py3gpp

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "gen"))

import cb_float  # noqa: E402
import cb_frames as frames  # noqa: E402

# py3gpp decodes at N = 512 without pre-freezing, so only repetition codes compare
CODES = [(size, level) for level in (8, 16) for size in (12, 31, 40, 64, 100, 140)]
CODES.append((frames.PBCH_PAYLOAD_SIZE, "pbch"))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=500)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--low", type=float, default=-7.0, help="lowest Es/N0 in dB")
    parser.add_argument("--high", type=float, default=-1.0, help="highest Es/N0 in dB")
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    agree = 0
    exact_agree = 0
    crc_pass = 0
    start = time.time()
    print(f"Decoding {args.frames} frames with py3gpp SC and the float model at L = 1")
    for frame in range(args.frames):
        size, level = CODES[frame % len(CODES)]
        pbch = level == "pbch"
        level = frames.PBCH_AGGREGATION_LEVEL if pbch else level
        params = frames.code_params(size, level, pbch=pbch)
        rnti = None if pbch else int(rng.integers(0, 1 << 16))

        # Encode, rate-match and mask with py3gpp itself
        payload = rng.integers(0, 2, size)
        c = frames.crc_attach(frames.pad_payload(payload, params), rnti)
        coded = py3gpp.nrPolarEncode(c, params.E, nmax=9, iil=True)
        e = py3gpp.nrRateMatchPolar(coded, params.K, params.E)

        # Send over AWGN and recover with py3gpp
        es_n0 = rng.uniform(args.low, args.high)
        llrs = frames.qpsk_awgn_llrs(e, es_n0, rng)
        recovered = py3gpp.nrRateRecoverPolar(llrs, params.K, params.N, discardRepetition=False)

        reference = np.asarray(py3gpp.nrPolarDecode(recovered, params.K, params.E, 1, iil=True))
        rntis = [] if pbch else [rnti]
        ours = cb_float.decode(recovered, params, rntis, list_size=1, min_sum=True)
        exact = cb_float.decode(recovered, params, rntis, list_size=1, min_sum=False)

        same = np.array_equal(reference, ours.bits)
        agree += int(same)
        exact_agree += int(np.array_equal(reference, exact.bits))
        crc_pass += int(ours.passed)
        if not same:
            differing = np.flatnonzero(reference != ours.bits)
            print(f"frame {frame}: A={size} AL={level} Es/N0={es_n0:.2f} dB differs at c bits "
                  f"{differing[:8].tolist()}")
        if (frame + 1) % 100 == 0:
            print(f"{frame + 1} frames, {agree} agree, {time.time() - start:.1f} s", flush=True)

    print(f"min-sum agreement: {agree}/{args.frames}")
    print(f"exact-f agreement (for information): {exact_agree}/{args.frames}")
    print(f"CRC passes at L = 1: {crc_pass}/{args.frames}")
    print(f"{agree} passed, {args.frames - agree} failed")
    return 0 if agree == args.frames else 1


if __name__ == "__main__":
    sys.exit(main())
