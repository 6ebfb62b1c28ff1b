rtl/top/shm_top.sv
