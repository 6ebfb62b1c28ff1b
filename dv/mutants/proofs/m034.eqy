# =============================================================================
# m034.eqy
# Proof settings of row m034
# =============================================================================

# count_shifted is combinational, so every register stays a matched point.
[strategy induction]
use sat
depth 4
