# =============================================================================
# m043.sby
# Proof settings of row m043
# =============================================================================

# The mutated line writes index 2 of a two-entry array. The simulator and
# synthesis drop such a write and warn, and slang refuses it unless the
# index check is only a warning, so the reader is told to warn. The pool
# takes only reorder_depth from its configuration, which both builds share,
# so the miter runs once. The stop flag rule it assumes is checked on
# shm_search in both builds.
[tasks]
miter
stop_large
stop_small

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
miter:      read_slang -D SYNTHESIS -Wno-error=index-oob -f sources.f --top shm_mutant_m043
stop_large: read_slang -D SYNTHESIS -Wno-error=index-oob -f sources.f --top shm_mutant_m043_stop -G BUILD=0
stop_small: read_slang -D SYNTHESIS -Wno-error=index-oob -f sources.f --top shm_mutant_m043_stop -G BUILD=1
miter:      prep -top shm_mutant_m043
stop_large: prep -top shm_mutant_m043_stop
stop_small: prep -top shm_mutant_m043_stop

[files]
sources.f
