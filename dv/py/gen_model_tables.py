#!/usr/bin/env python3
# =============================================================================
# gen_model_tables.py
# 38.212 polar tables for the model, from py3gpp
# =============================================================================

import sys

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving


def column(values, per_line=16):
    lines = []
    for start in range(0, len(values), per_line):
        chunk = values[start:start + per_line]
        lines.append("    " + ", ".join(f"{int(v):4d}" for v in chunk) + ",")
    return "\n".join(lines)


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen_model_tables.py OUTPUT.cpp")

    reliability = np.asarray(frozen_pos_table, dtype=int)
    interleaver = polar_precode_interleave(164)
    subblock = subblock_interleaving(np.arange(32))

    assert sorted(reliability.tolist()) == list(range(1024))
    assert sorted(interleaver.tolist()) == list(range(164))
    assert sorted(subblock.tolist()) == list(range(32))

    text = f"""// =============================================================================
// shm_tables.cpp
// 38.212 tables, written by dv/py/gen_model_tables.py
// =============================================================================

// Generated from py3gpp 0.6.0. Do not edit, run the generator instead.

#include "shm_tables.h"

namespace shm {{

// reliability sequence Q_0^1023, least reliable first
const int kReliability[1024] = {{
{column(reliability)}
}};

// input-bit interleaver pattern for K = 164
const int kInterleaverMax[164] = {{
{column(interleaver)}
}};

// sub-block interleaver pattern P(i)
const int kSubblock[32] = {{
{column(subblock)}
}};

}}  // namespace shm
"""
    with open(sys.argv[1], "w") as out:
        out.write(text)


if __name__ == "__main__":
    main()
