# =============================================================================
# m053.eqy
# Proof settings of row m053
# =============================================================================

# seg_m1 is combinational, so every register stays a matched point.
[strategy induction]
use sat
depth 4
