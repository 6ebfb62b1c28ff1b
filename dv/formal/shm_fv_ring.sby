[tasks]
job
maint
cover_job
cover_maint

[options]
job: mode prove
job: depth 8
maint: mode prove
maint: depth 8
cover_job: mode cover
cover_job: depth 30
cover_maint: mode cover
cover_maint: depth 30

[engines]
smtbmc yices

[script]
job: read_slang -D SYNTHESIS -f sources.f --top shm_fv_ring -G RING=1
maint: read_slang -D SYNTHESIS -f sources.f --top shm_fv_ring -G RING=3
cover_job: read_slang -D SYNTHESIS -f sources.f --top shm_fv_ring -G RING=1
cover_maint: read_slang -D SYNTHESIS -f sources.f --top shm_fv_ring -G RING=3
prep -top shm_fv_ring

[files]
sources.f
