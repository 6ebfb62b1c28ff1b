# =============================================================================
# m051.sby
# Proof settings of row m051
# =============================================================================

# One task for each ring, because the ring number sets the descriptor words
# and the fence logic.
[tasks]
search
pbch
uci
maint

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
search: read_slang -D SYNTHESIS -f sources.f --top shm_mutant_m051 -G RING=0
pbch:   read_slang -D SYNTHESIS -f sources.f --top shm_mutant_m051 -G RING=1
uci:    read_slang -D SYNTHESIS -f sources.f --top shm_mutant_m051 -G RING=2
maint:  read_slang -D SYNTHESIS -f sources.f --top shm_mutant_m051 -G RING=3
prep -top shm_mutant_m051
techmap -map aload_hold.v t:$aldff

[files]
sources.f
aload_hold.v
