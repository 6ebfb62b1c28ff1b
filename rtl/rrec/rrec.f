rtl/rrec/shm_rrec_buf.sv
rtl/rrec/shm_rrec_fill.sv
rtl/rrec/shm_rrec_read.sv
rtl/rrec/shm_rrec.sv
