[tasks]
bursts
delivery
cover

[options]
bursts: mode prove
bursts: depth 4
delivery: mode prove
delivery: depth 3
cover: mode cover
cover: depth 10

[engines]
bursts: smtbmc yices
delivery: smtbmc bitwuzla
cover: smtbmc yices

[script]
bursts: read_slang -D SYNTHESIS -f sources.f --top shm_fv_dma -G DELIVERY=0
delivery: read_slang -D SYNTHESIS -f sources.f --top shm_fv_dma -G DELIVERY=1
cover: read_slang -D SYNTHESIS -f sources.f --top shm_fv_dma -G DELIVERY=1
prep -top shm_fv_dma

[files]
sources.f
