[tasks]
order
outcome
cover

[options]
order: mode prove
order: depth 6
outcome: mode prove
outcome: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
order: read_slang -D SYNTHESIS -f sources.f --top shm_fv_window -G OUTCOME=0
outcome: read_slang -D SYNTHESIS -f sources.f --top shm_fv_window -G OUTCOME=1
cover: read_slang -D SYNTHESIS -f sources.f --top shm_fv_window -G OUTCOME=1
prep -top shm_fv_window

[files]
sources.f
