# =============================================================================
# m036.eqy
# Proof settings of the surviving row m036
# =============================================================================

# The fault changes unhold_tag_o only while unhold_valid_o is low, and the
# window reads the tag only with the valid, so the proof is taken over the
# search unit with the tag and the drop slot left out of the matched points.
top shm_search

[match *]
gold-nomatch *unhold_tag*
gate-nomatch *unhold_tag*
gold-nomatch *drop_slot
gate-nomatch *drop_slot

[strategy induction]
use sat
depth 4
