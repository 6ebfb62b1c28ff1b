rtl/common/shm_fifo.sv
rtl/common/shm_skid.sv
rtl/common/shm_arb_prio.sv
rtl/common/shm_arb_rr.sv
rtl/common/shm_ram_macro_1r1w.sv
rtl/common/shm_ram_macro_1rw.sv
rtl/common/shm_ram_1r1w.sv
rtl/common/shm_ram_1rw.sv
