# =============================================================================
# m024.eqy
# Proof settings of row m024
# =============================================================================

# s1_last_q reaches an output only through done_o, gated by s1_valid_q. Both
# flops stay out of the matched points and wr_en_o, which aliases s1_valid_q,
# is kept inside the done_o partition, so the pair is proved as one sequence.
[match *]
gold-nomatch s1_last_q
gate-nomatch s1_last_q
gold-nomatch s1_valid_q
gate-nomatch s1_valid_q

[collect *]
bind wr_en_o

[strategy induction]
use sat
depth 4
