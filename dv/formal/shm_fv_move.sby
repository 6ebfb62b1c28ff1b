[tasks]
prove
cover
feed

[options]
# The invariants close by 1-induction. A base case needs 10 steps to reach
# a move, so feed runs deeper to give a full trace. Feed is listed last,
# because with one job a task started after a failed one never starts.
prove: mode prove
prove: depth 4
feed: mode prove
feed: depth 12
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -f sources.f --top shm_fv_move -G FEED_FIRST=0
feed: read_slang -D SYNTHESIS -f sources.f --top shm_fv_move -G FEED_FIRST=1
cover: read_slang -D SYNTHESIS -f sources.f --top shm_fv_move -G FEED_FIRST=0
prep -top shm_fv_move

[files]
sources.f
