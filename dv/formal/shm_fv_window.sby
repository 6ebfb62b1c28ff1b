[tasks]
order
outcome

[options]
order: mode prove
order: depth 6
outcome: mode bmc
outcome: depth 14

[engines]
order: smtbmc yices
outcome: abc bmc3

[script]
order: read_slang -D SYNTHESIS -f sources.f --top shm_fv_window -G OUTCOME=0
outcome: read_slang -D SYNTHESIS -f sources.f --top shm_fv_window -G OUTCOME=1
prep -top shm_fv_window

[files]
sources.f
