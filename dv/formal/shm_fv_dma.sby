[tasks]
bursts
delivery

[options]
mode bmc
bursts: depth 16
delivery: depth 12

[engines]
abc bmc3

[script]
bursts: read_slang -D SYNTHESIS -f sources.f --top shm_fv_dma -G DELIVERY=0
delivery: read_slang -D SYNTHESIS -f sources.f --top shm_fv_dma -G DELIVERY=1
prep -top shm_fv_dma

[files]
sources.f
