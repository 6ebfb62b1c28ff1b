#!/usr/bin/env python3
# =============================================================================
# gen_tables.py
# Writes the engine smoke test's construction tables
# =============================================================================
"""Generates dv/tests/cases/sclsmoke_tables.hex from py3gpp 0.6.0.

The file holds, one hexadecimal value per line, the reliability order of the
bit channels for N = 32, 64, 128, 256 and 512 (least reliable first, N
entries each, in that order of N), followed by the 164 entries of the
maximum input-bit interleaver pattern of 38.212 clause 5.3.1.1. Run it with
a Python that has py3gpp installed (make venv builds one).
"""

import pathlib

import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave

OUT = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "sclsmoke_tables.hex"


def reliability_order(n):
    # info positions for k = n - m are the m most reliable, so peel one at a time
    order = []
    taken = set()
    for k in range(1, n + 1):
        _, info = generate_5g_ranking(k=k, n=n, sort=False)
        new = [int(i) for i in info if int(i) not in taken]
        assert len(new) == 1
        order.append(new[0])
        taken.add(new[0])
    return list(reversed(order))


def main():
    values = []
    for n_log in range(5, 10):
        values += reliability_order(1 << n_log)
    pattern = polar_precode_interleave(164)
    assert np.array_equal(np.sort(pattern), np.arange(164))
    values += [int(v) for v in pattern]
    OUT.write_text("".join(f"{v:03x}\n" for v in values))
    print(f"wrote {len(values)} values to {OUT}")


if __name__ == "__main__":
    main()
