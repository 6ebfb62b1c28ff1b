# =============================================================================
# m036.eqy
# Proof settings of row m036
# =============================================================================

# The fault changes unhold_tag only while unhold_valid is low. The window is
# its only reader, so the proof is taken over m036.sv, which joins the
# dispatch to the window as the search unit does. The store reference return
# of a dropped slot reads the drop slot too, so m036.sv compares each return
# as its valid and its entry under the valid, as the store reads them. The
# drop search, the returns and the unhold port stay out of the matched points,
# so that each partition that reads the drop slot also computes the drop flag.
# Every register and every other port of both modules is compared.
top shm_mutant_m036

[match *]
gold-nomatch *.drop
gate-nomatch *.drop
gold-nomatch *.drop_engine
gate-nomatch *.drop_engine
gold-nomatch *.drop_slot
gate-nomatch *.drop_slot
gold-nomatch *unhold_*
gate-nomatch *unhold_*
gold-nomatch *unref_entry
gate-nomatch *unref_entry
gold-nomatch u_dispatch.unref_entry_o
gate-nomatch u_dispatch.unref_entry_o
gold-nomatch *.drop_unref
gate-nomatch *.drop_unref
gold-nomatch u_dispatch.unref_valid_o
gate-nomatch u_dispatch.unref_valid_o
gold-nomatch *unref_valid
gate-nomatch *unref_valid

[strategy induction]
use sat
depth 4
