[tasks]
job
maint
cover

[options]
job: mode bmc
job: depth 44
maint: mode bmc
maint: depth 44
cover: mode cover
cover: depth 30

[engines]
job: abc bmc3
maint: abc bmc3
cover: smtbmc yices

[script]
job: read_slang -D SYNTHESIS -f sources.f --top shm_fv_ring -G RING=1 -G PROGRESS=1 -G BOUND=36
maint: read_slang -D SYNTHESIS -f sources.f --top shm_fv_ring -G RING=3 -G PROGRESS=1 -G BOUND=36
cover: read_slang -D SYNTHESIS -f sources.f --top shm_fv_ring -G RING=1 -G PROGRESS=1 -G BOUND=36
prep -top shm_fv_ring

[files]
sources.f
