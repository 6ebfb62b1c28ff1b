rtl/pkg/shm_pkg.sv
