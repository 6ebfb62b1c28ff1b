[tasks]
job
maint
cover

[options]
job: mode prove
job: depth 8
maint: mode prove
maint: depth 8
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
job: read_slang -D SYNTHESIS -f sources.f --top shm_fv_ring -G RING=1 -G PROGRESS=1 -G BOUND=60
maint: read_slang -D SYNTHESIS -f sources.f --top shm_fv_ring -G RING=3 -G PROGRESS=1 -G BOUND=60
cover: read_slang -D SYNTHESIS -f sources.f --top shm_fv_ring -G RING=1 -G PROGRESS=1 -G BOUND=60
prep -top shm_fv_ring

[files]
sources.f
