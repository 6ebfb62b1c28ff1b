#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py
# PDCCH DCI and SC decoder vectors from py3gpp
# =============================================================================

import argparse
import os

import numpy as np
import py3gpp

# =============================================================================
# Settings
# =============================================================================

AGGREGATION_E = (864, 1728)  # aggregation levels 8 and 16
N_LOG_MAX     = 9
DCI_SIZES     = (1, 5, 11, 12, 13, 20, 31, 39, 40, 41, 57, 64, 80, 99, 100, 128, 139, 140)
SC_FRAMES     = 200


def dci_bits(payload, rnti):
    # CRC24C over 24 ones and the padded payload, RNTI on the last 16 parity bits
    padded = np.concatenate([payload, np.zeros(max(0, 12 - len(payload)), int)])
    block  = np.concatenate([np.ones(24, int), padded])
    coded  = py3gpp.nrCRCEncode(block, "24C", rnti)[:, 0]
    return coded[24:].astype(int)


def encode(payload, rnti, e):
    c   = dci_bits(payload, rnti)
    enc = py3gpp.nrPolarEncode(c, e, nmax=N_LOG_MAX, iil=True)
    return c, py3gpp.nrRateMatchPolar(enc, len(c), e).astype(int)


def bits(values):
    return "".join(str(int(v)) for v in values)


def write_dci(path, rng):
    with open(path, "w") as out:
        out.write("# A RNTI E payload coded\n")
        for e in AGGREGATION_E:
            for a in DCI_SIZES:
                for _ in range(2):
                    payload = rng.integers(0, 2, a)
                    rnti = int(rng.integers(0, 1 << 16))
                    _, coded = encode(payload, rnti, e)
                    out.write(f"{a} {rnti} {e} {bits(payload)} {bits(coded)}\n")


def write_sc(path, rng):
    n = 1 << N_LOG_MAX
    with open(path, "w") as out:
        out.write("# A E RNTI decoded_c, then N rate-recovered LLRs\n")
        for frame in range(SC_FRAMES):
            a = int(rng.integers(12, 141))
            e = AGGREGATION_E[frame % 2]
            payload = rng.integers(0, 2, a)
            rnti = int(rng.integers(0, 1 << 16))
            c, coded = encode(payload, rnti, e)

            snr_db = rng.uniform(-9.0, -3.0)
            sigma2 = 1.0 / (2.0 * 10.0 ** (snr_db / 10.0))
            y = (1.0 - 2.0 * coded) + np.sqrt(sigma2) * rng.standard_normal(e)
            llr = 2.0 * y / sigma2

            rec = py3gpp.nrRateRecoverPolar(llr, len(c), n, discardRepetition=False)
            decoded = py3gpp.nrPolarDecode(rec, len(c), e, 1, nmax=N_LOG_MAX, iil=True)
            out.write(f"{a} {e} {rnti} {bits(decoded)}\n")
            out.write(" ".join(repr(float(v)) for v in rec) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=20)
    args = parser.parse_args()

    os.makedirs(args.outdir, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    write_dci(os.path.join(args.outdir, "dci_al8_al16.txt"), rng)
    write_sc(os.path.join(args.outdir, "sc_min_sum.txt"), rng)


if __name__ == "__main__":
    main()
